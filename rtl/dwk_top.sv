// =============================================================================
// dwk_top.sv : GNSS baseband top level
// =============================================================================

module dwk_top
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS       = 2,
    parameter int NUM_CHANNELS    = CHANNELS,
    parameter int NUM_CORRELATORS = ACQ_CORRELATORS
) (
    input logic clk,
    input logic rst_n,

    // Front end
    input logic [NUM_BANDS-1:0]      fe_strobe,
    input logic [NUM_BANDS-1:0][3:0] fe_i,
    input logic [NUM_BANDS-1:0][3:0] fe_q,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Time
    output logic pps_out,
    output logic epoch_out,
    input  logic event_in
);

  // ===========================================================================
  // Reset distribution
  // ===========================================================================
  localparam int unsigned RESET_FE = 0;
  localparam int unsigned RESET_TRK = 1;
  localparam int unsigned RESET_ACQ = 2;
  localparam int unsigned RESET_TM = 3;
  localparam int unsigned RESET_REGS = 4;
  localparam int unsigned RESET_BAND = 5;
  localparam int unsigned RESET_COPIES = RESET_BAND + NUM_BANDS;

  logic [RESET_COPIES-1:0] unit_rst_n;

  dwk_reset_tree #(
      .COPIES(RESET_COPIES)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n)
  );

  // ===========================================================================
  // Unit connections
  // ===========================================================================
  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_commit_if #(.NUM_BANDS(NUM_BANDS)) commit_bus ();
  dwk_loop_if #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) loop_bus ();
  dwk_latch_if #(.NUM_BANDS(NUM_BANDS)) latch_bus ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) band_regs ();
  dwk_bus_if #(.PORTS(1)) loop_regs ();
  dwk_bus_if #(.PORTS(1)) tm_regs ();
  dwk_bus_if #(.PORTS(1)) acq_regs ();
  dwk_bus_if #(.PORTS(1)) hist_regs ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) code_regs ();
  dwk_dec_if dec_bus ();
  dwk_fill_if #(.NUM_BANDS(NUM_BANDS)) fill_bus ();

  logic                                   strobe_fault;
  logic                                   strobe_skew;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_done;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss;
  logic                                   loop_overrun;
  logic                                   epoch_late;
  logic                                   meas_ready;
  logic                                   meas_overflow;
  logic                                   pps_late;
  logic                                   pps_fired;
  logic                                   event_tagged;
  logic                                   event_overflow;
  logic                                   hist_ready;
  logic                                   acq_done;
  logic                                   acq_queue_full;
  logic [NUM_BANDS-1:0]                   ecc_single;
  logic [NUM_BANDS-1:0]                   ecc_double;
  logic [NUM_BANDS-1:0]                   code_underrun;
  logic [NUM_BANDS-1:0]                   code_ready;

  // ===========================================================================
  // Front end
  // ===========================================================================
  dwk_fe #(
      .NUM_BANDS(NUM_BANDS)
  ) u_fe (
      .clk         (clk),
      .rst_n       (unit_rst_n[RESET_FE]),
      .fe_strobe   (fe_strobe),
      .fe_i        (fe_i),
      .fe_q        (fe_q),
      .time_out    (time_bus),
      .dec         (dec_bus),
      .regs        (hist_regs),
      .strobe_fault(strobe_fault),
      .strobe_skew (strobe_skew),
      .hist_ready  (hist_ready)
  );

  // ===========================================================================
  // Bands
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    dwk_band #(
        .NUM_BANDS   (NUM_BANDS),
        .BAND        (b),
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_band (
        .clk          (clk),
        .rst_n        (unit_rst_n[RESET_BAND+b]),
        .time_in      (time_bus),
        .commit       (commit_bus),
        .loops        (loop_bus),
        .latch        (latch_bus),
        .regs         (band_regs),
        .code_regs    (code_regs),
        .fill         (fill_bus),
        .dump_done    (dump_done[b]),
        .ecc_single   (ecc_single[b]),
        .ecc_double   (ecc_double[b]),
        .code_underrun(code_underrun[b]),
        .code_ready   (code_ready[b])
    );
  end

  // ===========================================================================
  // Tracking loops
  // ===========================================================================
  dwk_trk #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_trk (
      .clk      (clk),
      .rst_n    (unit_rst_n[RESET_TRK]),
      .commit   (commit_bus),
      .loops    (loop_bus),
      .regs     (loop_regs),
      .lock_loss(lock_loss),
      .overrun  (loop_overrun)
  );

  // ===========================================================================
  // Acquisition
  // ===========================================================================
  dwk_acq #(
      .NUM_BANDS      (NUM_BANDS),
      .NUM_CORRELATORS(NUM_CORRELATORS)
  ) u_acq (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_ACQ]),
      .time_in       (time_bus),
      .dec           (dec_bus),
      .fill          (fill_bus),
      .regs          (acq_regs),
      .acq_done      (acq_done),
      .acq_queue_full(acq_queue_full)
  );

  // ===========================================================================
  // Time and measurements
  // ===========================================================================
  dwk_tm #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_tm (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_TM]),
      .time_in       (time_bus),
      .latch         (latch_bus),
      .regs          (tm_regs),
      .event_in      (event_in),
      .pps_out       (pps_out),
      .epoch_out     (epoch_out),
      .epoch_late    (epoch_late),
      .meas_ready    (meas_ready),
      .meas_overflow (meas_overflow),
      .pps_late      (pps_late),
      .pps_fired     (pps_fired),
      .event_tagged  (event_tagged),
      .event_overflow(event_overflow)
  );

  // ===========================================================================
  // Registers and interrupts
  // ===========================================================================
  dwk_regs #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (unit_rst_n[RESET_REGS]),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .time_in       (time_bus),
      .commit        (commit_bus),
      .band_regs     (band_regs),
      .loop_regs     (loop_regs),
      .tm_regs       (tm_regs),
      .acq_regs      (acq_regs),
      .hist_regs     (hist_regs),
      .code_regs     (code_regs),
      .strobe_fault  (strobe_fault),
      .strobe_skew   (strobe_skew),
      .dump_done     (dump_done),
      .lock_loss     (lock_loss),
      .loop_overrun  (loop_overrun),
      .epoch_late    (epoch_late),
      .meas_ready    (meas_ready),
      .meas_overflow (meas_overflow),
      .pps_late      (pps_late),
      .pps_fired     (pps_fired),
      .event_tagged  (event_tagged),
      .event_overflow(event_overflow),
      .hist_ready    (hist_ready),
      .acq_done      (acq_done),
      .acq_queue_full(acq_queue_full),
      .ecc_single    (ecc_single),
      .ecc_double    (ecc_double),
      .code_underrun (code_underrun),
      .code_ready    (code_ready)
  );

endmodule
