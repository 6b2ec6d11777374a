// =============================================================================
// dwk_top_gates.sv : top-level ports around the synthesized netlist
// =============================================================================

// The netlist has no parameters, so its module is renamed dwk_top_netlist and
// this module takes the place of dwk_top in the testbenches.
module dwk_top
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS       = 1,
    parameter int NUM_CHANNELS    = 1,
    parameter int NUM_CORRELATORS = 16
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

  dwk_top_netlist u_gates (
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

endmodule
