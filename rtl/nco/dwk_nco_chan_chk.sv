// =============================================================================
// dwk_nco_chan_chk.sv : bound assertions for dwk_nco_chan
// =============================================================================

module dwk_nco_chan_chk
  import dwk_pkg::*;
#(
    parameter int LEFT_W = 48,
    parameter int STEP_W = 30
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tick,
    input logic              tick_settled,
    input logic              arm,
    input logic              start,
    input logic              boundary,
    input logic              slew_write,
    input logic              live,
    input logic              slot_take,
    input logic              slew_pending,
    input logic [LEFT_W-1:0] slew_left,
    input logic [STEP_W-1:0] step,
    input logic [      32:0] increment,
    input logic              chip_advance
);

  `include "dwk_check_start.svh"

  localparam logic [STEP_W-1:0] STEP_MAX = STEP_W'(1) << 29;

  logic               was_tick;
  logic               was_start;
  logic               left_may_grow;
  logic               advance_may_change;
  logic               last_advance;
  logic [ LEFT_W-1:0] last_left;
  logic [LEFT_W+35:0] state;

  assign state = {live, chip_advance, slew_pending, slew_left, increment};

  // Values of the cycle before
  always_ff @(posedge clk) begin
    was_tick           <= tick;
    was_start          <= start;
    left_may_grow      <= !rst_n || slot_take || start;
    advance_may_change <= !rst_n || tick_settled || arm;
    last_advance       <= chip_advance;
    last_left          <= slew_left;
  end

  // Sample pipeline order
  a_start_on_tick :
  assert property (@(posedge clk) disable iff (!checking) start |-> tick)
  else $error("start outside a tick cycle");

  a_start_after_arm :
  assert property (@(posedge clk) disable iff (!checking) start |-> !live && !arm)
  else $error("start without an arm before it");

  a_boundary_after_tick :
  assert property (@(posedge clk) disable iff (!checking) boundary |-> was_tick && !was_start)
  else $error("boundary outside the cycle after a tick, or on a start sample");

  // Code increment
  a_increment_below_chip :
  assert property (@(posedge clk) disable iff (!checking) !increment[32])
  else $error("code increment %0h reaches one chip", increment);

  // The registered step lags the tick's decrement by one cycle, in which
  // nothing uses it
  a_step_limit :
  assert property (@(posedge clk) disable iff (!checking)
                   step <= STEP_MAX && (was_tick || LEFT_W'(step) <= slew_left))
  else $error("slew step %0h above 2^29 or the remainder", step);

  // Slew remainder
  a_remainder_falls :
  assert property (@(posedge clk) disable iff (!checking) !left_may_grow |-> slew_left <= last_left)
  else $error("slew remainder grew without a new command");

  a_take_when_empty :
  assert property (@(posedge clk) disable iff (!checking) slot_take |-> slew_left == '0)
  else $error("slew moved in while the remainder was not zero");

  a_software_slot_free :
  assert property (@(posedge clk) disable iff (!checking) slew_write |-> !slew_pending || start)
  else $error("software slew written into a full slot");

  // Chip advance
  a_advance_when_live :
  assert property (@(posedge clk) disable iff (!checking) chip_advance |-> live)
  else $error("chip advance on a channel that is not running");

  a_advance_settled :
  assert property (@(posedge clk) disable iff (!checking)
                   !advance_may_change |-> chip_advance == last_advance)
  else $error("chip advance changed outside its update edge");

  a_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(state))
  else $error("channel NCO state unknown");

endmodule
