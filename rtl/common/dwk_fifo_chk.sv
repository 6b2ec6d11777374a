// =============================================================================
// dwk_fifo_chk.sv : bound assertions for dwk_fifo
// =============================================================================

module dwk_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [LEVEL_WIDTH-1:0] level
);

  `include "dwk_check_start.svh"

  localparam int unsigned POINTER_WIDTH = $clog2(DEPTH);
  localparam logic [POINTER_WIDTH-1:0] LAST_SLOT = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] FULL_LEVEL = LEVEL_WIDTH'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic pop_stall;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;
  assign pop_stall = pop_valid && !pop_ready;

  // Scoreboard
  logic [WIDTH-1:0] expected[DEPTH];
  logic [POINTER_WIDTH-1:0] expected_head;
  logic [POINTER_WIDTH-1:0] expected_tail;
  logic [LEVEL_WIDTH-1:0] expected_count;
  logic [WIDTH-1:0] expected_word;

  assign expected_word = expected[expected_head];

  always_ff @(posedge clk) begin
    if (push_fire) begin
      expected[expected_tail] <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head  <= '0;
      expected_tail  <= '0;
      expected_count <= '0;
    end else begin
      if (push_fire) begin
        expected_tail <= (expected_tail == LAST_SLOT) ? '0 : expected_tail + 1'b1;
      end

      if (pop_fire) begin
        expected_head <= (expected_head == LAST_SLOT) ? '0 : expected_head + 1'b1;
      end

      expected_count <= expected_count + LEVEL_WIDTH'(push_fire) - LEVEL_WIDTH'(pop_fire);
    end
  end

  // Reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid)
  else $error("FIFO handshake open during reset");

  // Handshake
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!checking) level == FULL_LEVEL |-> !push_ready)
  else $error("FIFO ready while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!checking) level == '0 |-> !pop_valid)
  else $error("FIFO valid while empty");

  // disable iff reads rst_n after the edge, so at the edge that ends reset
  // these two also test the sampled rst_n.
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!checking) rst_n && level != FULL_LEVEL |-> push_ready)
  else $error("FIFO not ready with room left");

  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (!checking) rst_n && level != '0 |-> pop_valid)
  else $error("FIFO not valid with data held");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!checking) pop_stall |=> pop_valid && $stable(
      pop_data
  ))
  else $error("FIFO output changed while stalled");

  a_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {push_ready, pop_valid, level}
  ))
  else $error("FIFO control unknown");

  // Level
  a_level_range :
  assert property (@(posedge clk) disable iff (!checking) level <= FULL_LEVEL)
  else $error("FIFO level %0d above depth", level);

  a_level_count :
  assert property (@(posedge clk) disable iff (!checking) level == expected_count)
  else $error("FIFO level %0d, expected %0d", level, expected_count);

  // Order
  a_pop_order :
  assert property (@(posedge clk) disable iff (!checking) pop_fire |-> pop_data == expected_word)
  else $error("FIFO popped %0h, expected %0h", pop_data, expected_word);

endmodule
