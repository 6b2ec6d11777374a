// =============================================================================
// dwk_fe_chk.sv : bound assertions for dwk_fe
// =============================================================================

module dwk_fe_chk
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               strobe,
    input logic                               tick,
    input logic [  PHASE_W-1:0]               phase,
    input logic                               counting,
    input logic                               low_full,
    input logic [   TIME_W-1:0]               t_now,
    input logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_i,
    input logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_q,
    input logic                               strobe_fault,
    input logic                               strobe_skew
);

  `include "dwk_check_start.svh"

  localparam logic [PHASE_W-1:0] PHASE_MAX = '1;

  logic [PHASE_W+TIME_W+2:0]               outputs;
  logic [     NUM_BANDS-1:0]               sample_lsb;
  logic                                    was_running;
  logic                                    was_counting;
  logic                                    was_strobe;
  logic [       PHASE_W-1:0]               next_phase;
  logic [        TIME_W-1:0]               last_t_now;
  logic [     NUM_BANDS-1:0][SAMPLE_W-1:0] last_sample_i;
  logic [     NUM_BANDS-1:0][SAMPLE_W-1:0] last_sample_q;

  assign outputs = {tick, phase, t_now, strobe_fault, strobe_skew};

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      sample_lsb[band] = sample_i[band][0] && sample_q[band][0];
    end
  end

  // Values of the cycle before
  always_ff @(posedge clk) begin
    was_running   <= rst_n;
    was_counting  <= counting;
    was_strobe    <= strobe;
    next_phase    <= (phase == PHASE_MAX) ? PHASE_MAX : phase + 1'b1;
    last_t_now    <= t_now;
    last_sample_i <= sample_i;
    last_sample_q <= sample_q;
  end

  // Reset
  a_reset_state :
  assert property (@(posedge clk)
                   !rst_n |=> !tick && phase == PHASE_MAX && t_now == '0 && !counting)
  else $error("front end not in its reset state after a reset edge");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !strobe_fault && !strobe_skew)
  else $error("strobe flag in the cycle after a reset edge");

  // Tick spacing and phase
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!checking) tick && rst_n |=> !tick ##1 !tick)
  else $error("ticks closer than three cycles");

  a_phase_on_tick :
  assert property (@(posedge clk) disable iff (!checking) tick == (phase == '0))
  else $error("phase %0d with tick %0b", phase, tick);

  a_phase_counts :
  assert property (@(posedge clk) disable iff (!checking) was_running && !tick |-> phase == next_phase)
  else $error("phase %0d did not count on", phase);

  a_fault_without_tick :
  assert property (@(posedge clk) disable iff (!checking) strobe_fault |-> !tick)
  else $error("strobe fault on a tick");

  a_fault_cause :
  assert property (@(posedge clk) disable iff (!checking) was_running && strobe_fault |-> was_strobe)
  else $error("strobe fault without a strobe");

  // Sample count
  a_count_first :
  assert property (@(posedge clk) disable iff (!checking)
                   was_running && tick && !was_counting |-> t_now == '0)
  else $error("first tick after reset has sample count %0d", t_now);

  a_count_step :
  assert property (@(posedge clk) disable iff (!checking)
                   was_running && tick && was_counting |-> t_now == last_t_now + 1'b1)
  else $error("sample count %0h after %0h", t_now, last_t_now);

  a_count_zero_before_first :
  assert property (@(posedge clk) disable iff (!checking) !counting |-> t_now == '0)
  else $error("sample count %0d before the first tick", t_now);

  a_carry_ready :
  assert property (@(posedge clk) disable iff (!checking) !tick |-> low_full == &t_now[TIME_W/2-1:0])
  else $error("low-word carry flag out of step with the count");

  a_count_held :
  assert property (@(posedge clk) disable iff (!checking) was_running && !tick |-> t_now == last_t_now)
  else $error("sample count changed between ticks");

  // Samples
  a_samples_odd :
  assert property (@(posedge clk) disable iff (!checking) tick |-> &sample_lsb)
  else $error("captured sample is not an odd level");

  a_samples_held :
  assert property (@(posedge clk) disable iff (!checking)
                   was_running && !tick |-> sample_i == last_sample_i && sample_q == last_sample_q)
  else $error("samples changed between ticks");

  a_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(outputs))
  else $error("front end output unknown");

endmodule
