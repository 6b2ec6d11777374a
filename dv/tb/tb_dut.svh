// =============================================================================
// tb_dut.svh : dwk_top ports, clock and instance for top-level testbenches
// =============================================================================

  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  logic [NUM_BANDS-1:0]                         fe_strobe = '0;
  logic [NUM_BANDS-1:0][                   3:0] fe_i = '0;
  logic [NUM_BANDS-1:0][                   3:0] fe_q = '0;
  logic [dwk_pkg::APB_ADDR_W-1:0]               paddr = '0;
  logic                                         psel = 1'b0;
  logic                                         penable = 1'b0;
  logic                                         pwrite = 1'b0;
  logic [dwk_pkg::APB_DATA_W-1:0]               pwdata = '0;
  logic [                    3:0]               pstrb = '0;
  logic [                    2:0]               pprot = '0;
  logic [dwk_pkg::APB_DATA_W-1:0]               prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;
  logic                                         pps_out;
  logic                                         epoch_out;
  logic                                         event_in = 1'b0;

  // Clock
  always #5 clk = ~clk;

  dwk_top #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .fe_strobe(fe_strobe),
      .fe_i     (fe_i),
      .fe_q     (fe_q),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .pps_out  (pps_out),
      .epoch_out(epoch_out),
      .event_in (event_in)
  );

  // Outputs in reset
  `include "tb_reset_watch.svh"
