// =============================================================================
// dwk_code_ctrl_chk.sv : bound assertions for dwk_code_ctrl
// =============================================================================

module dwk_code_ctrl_chk
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int GENERATORS = 2 * CHANNELS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req,
    input logic                  ack,
    input logic                  host_req,
    input logic                  served,
    input logic [GENERATORS-1:0] underrun
);

  `include "dwk_check_start.svh"

  localparam int ANSWER_LIMIT = 32;
  localparam int WAIT_W = $clog2(ANSWER_LIMIT + 1);

  logic [WAIT_W-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else if (!req || ack) begin
      waiting <= '0;
    end else if (waiting != '1) begin
      waiting <= waiting + 1'b1;
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!checking) ack |-> req)
  else $error("code register acknowledge without a request");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!checking) ack |=> !ack)
  else $error("code register acknowledge held for two cycles");

  a_answer_time :
  assert property (@(posedge clk) disable iff (!checking) waiting < WAIT_W'(ANSWER_LIMIT))
  else $error("code register access not answered within %0d cycles", ANSWER_LIMIT);

  a_one_array_access :
  assert property (@(posedge clk) disable iff (!checking) served |-> !host_req)
  else $error("window access asked the array twice");

  // ===========================================================================
  // Generators
  // ===========================================================================
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!checking) underrun == '0)
  else $error("memory code generator underrun %b", underrun);

endmodule
