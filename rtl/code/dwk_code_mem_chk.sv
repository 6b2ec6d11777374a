// =============================================================================
// dwk_code_mem_chk.sv : bound assertions for dwk_code_mem
// =============================================================================

module dwk_code_mem_chk
  import dwk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic active,
    input logic advance,
    input logic fetch_req,
    input logic fetch_grant,
    input logic fetch_valid,
    input logic in_flight,
    input logic loaded,
    input logic next_valid,
    input logic arriving,
    input logic crossing,
    input logic [CHIP_W-1:0] index,
    input logic [CHIP_W-1:0] index_plus
);

  `include "dwk_check_start.svh"

  a_one_fetch :
  assert property (@(posedge clk) disable iff (!checking) fetch_req |-> !in_flight)
  else $error("memory code fetch asked while one is in flight");

  // The grant arrives one cycle after the arbiter took the request
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) fetch_grant |-> $past(
      fetch_req && !fetch_grant
  ))
  else $error("memory code fetch granted without a request");

  // A request left by a stop or by the previous arm is withdrawn before any
  // later grant can serve it
  a_withdrawn :
  assert property (@(posedge clk) disable iff (!checking) load || !active |=> !fetch_req)
  else $error("memory code fetch still asked after an arm or a stop");

  a_valid_in_flight :
  assert property (@(posedge clk) disable iff (!checking) fetch_valid |-> in_flight)
  else $error("memory code word delivered with no fetch in flight");

  a_word_ready :
  assert property (@(posedge clk) disable iff (!checking)
      active && advance && !load |-> loaded && (!crossing || next_valid || arriving))
  else $error("memory code stepped into a word not yet received");

  a_index_plus :
  assert property (@(posedge clk) disable iff (!checking) index_plus == index + 1'b1)
  else $error("memory code next index %0d out of step with index %0d", index_plus, index);

endmodule
