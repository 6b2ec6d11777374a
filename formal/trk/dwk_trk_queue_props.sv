// =============================================================================
// dwk_trk_queue_props.sv : order and wait properties of the loop queue
// =============================================================================

module dwk_trk_queue_props
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter  int NUM_BANDS    = 2,
    parameter  int NUM_CHANNELS = 3,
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

  localparam int COUNT_W = $clog2(SLOTS + 1);

  function automatic int pair(int i, int j);
    return i * SLOTS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  // ===========================================================================
  // Watched channel
  // ===========================================================================
  // One channel, any of them, is followed from the arrival of its request
  // to its service. Every pop of another channel in between is counted.
  // The choice comes from free wires latched in reset, because read_slang
  // drops the anyconst attribute.
  logic [BAND_W-1:0] free_band;
  logic [CHANNEL_W-1:0] free_channel;
  logic [BAND_W-1:0] watch_band;
  logic [CHANNEL_W-1:0] watch_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_band    <= free_band;
      watch_channel <= free_channel;
    end
  end

  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] watch;
  logic watched;
  logic watch_arrival;
  logic watch_popped;
  logic other_popped;
  logic [COUNT_W-1:0] passed;

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        watch[b][c] = watch_band == BAND_W'(b) && watch_channel == CHANNEL_W'(c);
      end
    end
  end

  assign watch_arrival = |((req_dump | req_commit) & watch);
  assign watch_popped  = pop && |(head_select & watch);
  assign other_popped  = pop && !watch_popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= 1'b0;
      passed  <= '0;
    end else begin
      if (watch_arrival && (!watched || watch_popped)) begin
        watched <= 1'b1;
        passed  <= '0;
      end else if (watch_popped) begin
        watched <= 1'b0;
      end else if (watched && other_popped) begin
        passed <= passed + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Order
  // ===========================================================================
  // Slot i is ahead of slot j when the order bit says so. The invariants
  // below make the wait bound inductive: the order of the queued slots is
  // transitive, the head is ahead of every other queued slot, and the slots
  // ahead of the watched one plus the pops since its arrival stay below
  // SLOTS.
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] slot_head;
  logic [SLOTS-1:0] slot_watch;
  logic order_transitive;
  logic head_oldest;
  logic [COUNT_W-1:0] older;
  logic head_single;

  assign slot_queued = queued;
  assign slot_head   = head_select;
  assign slot_watch  = watch;
  assign head_single = head_select != '0 && (head_select & (head_select - 1'b1)) == '0;

  function automatic logic is_ahead(int i, int j);
    if (i < j) begin
      return ahead[pair(i, j)];
    end else if (i > j) begin
      return !ahead[pair(j, i)];
    end
    return 1'b0;
  endfunction

  always_comb begin
    order_transitive = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_queued[i] && slot_queued[j] && slot_queued[k] && i != j && j != k && i != k &&
              is_ahead(
                  i, j
              ) && is_ahead(
                  j, k
              ) && !is_ahead(
                  i, k
              )) begin
            order_transitive = 1'b0;
          end
        end
      end
    end

    head_oldest = 1'b1;
    older = '0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (slot_head[i] && slot_queued[j] && is_ahead(j, i)) begin
          head_oldest = 1'b0;
        end
        if (slot_watch[i] && slot_queued[j] && is_ahead(j, i)) begin
          older = older + 1'b1;
        end
      end
    end
  end

  // Arrival order itself: a slot is ahead of the watched one exactly when
  // its entry came first, or in the same cycle on a lower slot.
  logic [SLOTS-1:0] slot_popped;
  logic [SLOTS-1:0] slot_new;
  logic [SLOTS-1:0] earlier;
  logic order_matches;

  assign slot_popped = pop ? slot_head : '0;
  assign slot_new    = (req_dump | req_commit) & (~queued | slot_popped);

  always_ff @(posedge clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (|(slot_new & slot_watch)) begin
        earlier[j] <= (slot_queued[j] && !slot_popped[j]) || (slot_new[j] && j < int'(
            watch_band) * NUM_CHANNELS + int'(watch_channel));
      end else if (slot_new[j]) begin
        earlier[j] <= 1'b0;
      end
    end
  end

  always_comb begin
    order_matches = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (watched && slot_watch[i] && slot_queued[j] && i != j && is_ahead(
                j, i
            ) != earlier[j]) begin
          order_matches = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_band) < NUM_BANDS && 32'(watch_channel) < NUM_CHANNELS);

      // At most every other channel is served ahead of a waiting request
      assert (32'(passed) < SLOTS);
      assert (!watched || 32'(passed) + 32'(older) < SLOTS);
      assert (order_transitive);
      assert (order_matches);
      assert (!head_valid || head_oldest);

      // Requests of one channel are one entry, and only queued ones leave
      assert (watched == |(queued & watch));
      assert (!pop || |(head_select & queued));
      assert (!head_valid || head_single);
      assert (!head_valid || (head_select & ~queued) == '0);
      assert (!pop || head_dump == |(dump_flag & head_select));
    end
  end

endmodule
