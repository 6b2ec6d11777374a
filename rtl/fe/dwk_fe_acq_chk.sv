// =============================================================================
// dwk_fe_acq_chk.sv : bound assertions for decimator and histograms
// =============================================================================

module dwk_fe_acq_chk
  import dwk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              tick,
    input logic [       3:0] position,
    input logic              at_first,
    input logic              at_middle,
    input logic              at_last,
    input logic              dec_valid,
    input logic              dec_first,
    input logic [TIME_W-1:0] dec_t_first,
    input logic              hist_req,
    input logic              hist_ack,
    input logic              hist_running,
    input logic [      23:0] hist_remaining,
    input logic              hist_ready
);

  `include "dwk_check_start.svh"

  logic last_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_first <= 1'b0;
    end else if (dec_valid) begin
      last_first <= dec_first;
    end
  end

  // Decimator
  a_position_range :
  assert property (@(posedge clk) disable iff (!checking) position < 4'd15)
  else $error("decimator position %0d out of range", position);

  a_position_flags :
  assert property (@(posedge clk) disable iff (!checking)
                   at_first == (position == 4'd0) && at_middle == (position == 4'd7) &&
                   at_last == (position == 4'd14))
  else $error("decimator position flags disagree with position %0d", position);

  a_output_after_tick :
  assert property (@(posedge clk) disable iff (!checking) dec_valid |-> $past(tick))
  else $error("decimator output without a tick");

  a_outputs_alternate :
  assert property (@(posedge clk) disable iff (!checking) rst_n && dec_valid && $past(
      rst_n, 1
  ) |-> dec_first != last_first)
  else $error("decimator outputs A and B out of turn");

  a_pair_held :
  assert property (@(posedge clk) disable iff (!checking)
                   dec_valid && !dec_first |-> dec_t_first == $past(
      dec_t_first
  ))
  else $error("pair start changed between outputs A and B");

  // Histograms
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!checking) hist_ack |-> hist_req)
  else $error("histogram answer without a request");

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) hist_ack |=> !hist_ack)
  else $error("histogram answer held");

  a_window_counts :
  assert property (@(posedge clk) disable iff (!checking) hist_running |-> hist_remaining != '0)
  else $error("histogram window running with nothing left");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!checking) hist_ready |=> !hist_ready)
  else $error("HIST_READY longer than one cycle");

endmodule
