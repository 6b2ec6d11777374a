// =============================================================================
// dwk_trk_queue_chk.sv : bound assertions for dwk_trk_queue
// =============================================================================

module dwk_trk_queue_chk
  import dwk_pkg::*;
#(
    parameter  int NUM_BANDS    = 2,
    parameter  int NUM_CHANNELS = CHANNELS,
    localparam int SLOTS        = NUM_BANDS * NUM_CHANNELS,
    localparam int PAIRS        = SLOTS * (SLOTS - 1) / 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit,
    input logic                                   pop,
    input logic                                   head_valid,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] head_select,
    input logic                                   head_dump,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] queued,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_flag,
    input logic [    PAIRS-1:0]                   ahead
);

  `include "dwk_check_start.svh"

  localparam int COUNT_W = $clog2(SLOTS + 1);

  function automatic int pair(int i, int j);
    return i * SLOTS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  function automatic logic is_ahead(logic [PAIRS-1:0] order, int i, int j);
    if (i < j) begin
      return order[pair(i, j)];
    end else if (i > j) begin
      return !order[pair(j, i)];
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Slots and arrivals
  // ===========================================================================
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] slot_head;
  logic [SLOTS-1:0] slot_popped;
  logic [SLOTS-1:0] slot_arrival;
  logic [SLOTS-1:0] slot_new;
  logic [SLOTS-1:0] model_queued;

  assign slot_queued  = queued;
  assign slot_head    = head_select;
  assign slot_popped  = pop ? slot_head : '0;
  assign slot_arrival = req_dump | req_commit;
  assign slot_new     = slot_arrival & (~slot_queued | slot_popped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_queued <= '0;
    end else begin
      model_queued <= (model_queued & ~slot_popped) | slot_arrival;
    end
  end

  // ===========================================================================
  // Arrival order
  // ===========================================================================
  // Bit j of earlier[i] is set when slot j entered before slot i, or in the
  // same cycle on a lower slot. It is only read while both are queued.
  logic [SLOTS-1:0][SLOTS-1:0] earlier;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (slot_new[i]) begin
          earlier[i][j] <= (slot_queued[j] && !slot_popped[j]) || (slot_new[j] && j < i);
        end else if (slot_new[j]) begin
          earlier[i][j] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Order over the age matrix
  // ===========================================================================
  // The order of the queued slots is transitive exactly when no two of them
  // have the same number of queued slots ahead, because every pair is ordered
  // one way. The distinct counts are checked, which costs SLOTS squared steps
  // where the triples cost SLOTS cubed.
  logic [SLOTS-1:0][COUNT_W-1:0] older;
  logic order_transitive;
  logic order_matches;
  logic head_oldest;

  always_comb begin
    logic [SLOTS-1:0] counts_seen;

    order_matches = 1'b1;
    head_oldest   = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      older[i] = '0;
      for (int j = 0; j < SLOTS; j++) begin
        if (slot_queued[i] && slot_queued[j] && i != j) begin
          if (is_ahead(ahead, j, i)) begin
            older[i] = older[i] + 1'b1;
          end
          if (is_ahead(ahead, j, i) != earlier[i][j]) begin
            order_matches = 1'b0;
          end
          if (head_valid && slot_head[i] && is_ahead(ahead, j, i)) begin
            head_oldest = 1'b0;
          end
        end
      end
    end

    order_transitive = 1'b1;
    counts_seen = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_queued[i]) begin
        if (counts_seen[older[i]]) begin
          order_transitive = 1'b0;
        end
        counts_seen[older[i]] = 1'b1;
      end
    end
  end

  a_order_transitive :
  assert property (@(posedge clk) disable iff (!checking) order_transitive)
  else $error("loop queue order is not transitive over queued slots %b", slot_queued);

  a_order_arrival :
  assert property (@(posedge clk) disable iff (!checking) order_matches)
  else $error("loop queue order differs from arrival order");

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!checking) head_valid |-> head_oldest)
  else $error("loop queue head %b has a queued slot ahead of it", slot_head);

  // ===========================================================================
  // Entries and head
  // ===========================================================================
  a_queued_model :
  assert property (@(posedge clk) disable iff (!checking) slot_queued == model_queued)
  else $error("loop queue holds %b where requests left %b", slot_queued, model_queued);

  a_head_single :
  assert property (@(posedge clk) disable iff (!checking) head_valid |-> $onehot(slot_head))
  else $error("loop queue head %b is not one slot", slot_head);

  a_head_queued :
  assert property (@(posedge clk) disable iff (!checking)
      head_valid |-> (slot_head & ~slot_queued) == '0)
  else $error("loop queue head %b is not queued", slot_head);

  a_pop_head_queued :
  assert property (@(posedge clk) disable iff (!checking) pop |-> (slot_head & slot_queued) != '0)
  else $error("loop queue popped without a queued head");

  a_pop_dump :
  assert property (@(posedge clk) disable iff (!checking)
      pop |-> head_dump == |(dump_flag & head_select))
  else $error("loop queue head dump flag lost");

  // ===========================================================================
  // Wait bound
  // ===========================================================================
  // The pops of other slots since an entry, and the slots still ahead of it,
  // stay below SLOTS together
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_wait
    logic [COUNT_W-1:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n || slot_new[slot]) begin
        passed <= '0;
      end else if (slot_queued[slot] && pop && !slot_popped[slot]) begin
        passed <= passed + 1'b1;
      end
    end

    a_wait_ahead :
    assert property (@(posedge clk) disable iff (!checking)
        slot_queued[slot] |-> 32'(passed) + 32'(older[slot]) < SLOTS)
    else $error("loop queue slot %0d passed by %0d with %0d ahead", slot, passed, older[slot]);
  end

endmodule
