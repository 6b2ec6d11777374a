// =============================================================================
// tb_gls_reset.sv : netlist leaves reset from X with known controls
// =============================================================================

module tb;

  import dwk_pkg::*;

  parameter int NUM_BANDS = 1;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 400;
  localparam int unsigned REPORT_LIMIT = 20;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic [NUM_BANDS-1:0]           fe_strobe = '0;
  logic [NUM_BANDS-1:0][     3:0] fe_i = '0;
  logic [NUM_BANDS-1:0][     3:0] fe_q = '0;
  logic [APB_ADDR_W-1:0]          paddr = '0;
  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic [APB_DATA_W-1:0]          pwdata = '0;
  logic [           3:0]          pstrb = '0;
  logic [           2:0]          pprot = '0;
  logic [APB_DATA_W-1:0]          prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  logic                           pps_out;
  logic                           epoch_out;
  logic                           event_in = 1'b0;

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

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned unknown_registers = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR: %s", message);
    end
  endfunction

  function automatic void check_register(string name, logic value);
    if ($isunknown(value)) begin
      unknown_registers++;
      fail($sformatf("register %s is unknown at %0t", name, $time));
    end
  endfunction

  // Every register that the RTL resets, one line each
  function automatic void check_reset_registers();
    `include "gls_reset_points.svh"
  endfunction

  // The same without those that load RAM words
  function automatic void check_held_registers();
    `include "gls_held_points.svh"
  endfunction

  function automatic void check_outputs(string when);
    if ($isunknown({pready, pslverr, irq, pps_out, epoch_out})) begin
      fail($sformatf("%s: control output unknown: pready %b pslverr %b irq %b pps_out %b epoch_out %b",
                     when, pready, pslverr, irq, pps_out, epoch_out));
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    check_outputs("in reset");
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0 || irq !== 1'b0 ||
        pps_out !== 1'b0 || epoch_out !== 1'b0) begin
      fail("outputs not low in reset");
    end
    check_reset_registers();
    $display("registers unknown at the end of reset: %0d", unknown_registers);

    @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1;
      check_outputs("after reset");
    end
    unknown_registers = 0;
    check_held_registers();
    $display("registers unknown %0d cycles after reset: %0d", IDLE_CYCLES, unknown_registers);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
