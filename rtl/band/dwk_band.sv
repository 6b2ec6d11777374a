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
    output logic                                 code_underrun
);

  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();
  logic unused_code;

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
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .time_in(time_in),
      .chan   (chan)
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

  // ===========================================================================
  // Code SRAM
  // ===========================================================================
  assign code_regs.ack[BAND] = code_regs.req[BAND];
  assign code_regs.err[BAND] = 1'b1;
  assign code_regs.rdata[BAND] = '0;
  assign fill.grant[BAND] = 1'b0;
  assign fill.valid[BAND] = 1'b0;
  assign fill.data[BAND] = '0;
  assign ecc_single = 1'b0;
  assign ecc_double = 1'b0;
  assign code_underrun = 1'b0;
  assign unused_code = ^{
      fill.req, fill.addr, code_regs.write, code_regs.addr, code_regs.wdata, code_regs.strb
  };

endmodule
