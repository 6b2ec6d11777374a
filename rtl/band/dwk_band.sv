// =============================================================================
// dwk_band.sv : one band of tracking channels
// =============================================================================

module dwk_band
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int BAND         = 0,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           dwk_time_if.sink                      time_in,
           dwk_commit_if.band                    commit,
           dwk_loop_if                           loops,
           dwk_latch_if.band                     latch,
           dwk_bus_if.slave                      regs,
           dwk_bus_if.slave                      code_regs,
           dwk_fill_if.slave                     fill,
    output logic              [NUM_CHANNELS-1:0] dump_done,
    output logic                                 ecc_single,
    output logic                                 ecc_double,
    output logic                                 code_underrun,
    output logic                                 code_ready
);

  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();

  // ===========================================================================
  // Oscillators
  // ===========================================================================
  dwk_nco #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (BAND),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_nco (
      .clk    (clk),
      .rst_n  (rst_n),
      .time_in(time_in),
      .chan   (chan),
      .loops  (loops)
  );

  // ===========================================================================
  // Code generators and replicas
  // ===========================================================================
  dwk_code #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (BAND),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_in      (time_in),
      .chan         (chan),
      .code_regs    (code_regs),
      .fill         (fill),
      .ecc_single   (ecc_single),
      .ecc_double   (ecc_double),
      .code_underrun(code_underrun),
      .code_ready   (code_ready)
  );

  // ===========================================================================
  // Correlators and channel control
  // ===========================================================================
  dwk_corr #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (BAND),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_in  (time_in),
      .chan     (chan),
      .commit   (commit),
      .loops    (loops),
      .latch    (latch),
      .regs     (regs),
      .dump_done(dump_done)
  );

endmodule
