// =============================================================================
// dwk_trk_queue.sv : per-channel loop requests served in arrival order
// =============================================================================

module dwk_trk_queue
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump,
    input  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit,
    input  logic                                   pop,
    output logic                                   head_valid,
    output logic [   BAND_W-1:0]                   head_band,
    output logic [CHANNEL_W-1:0]                   head_channel,
    output logic                                   head_dump,
    output logic                                   head_commit,
    output logic                                   overrun
);

  localparam int SLOTS = NUM_BANDS * NUM_CHANNELS;
  localparam int PAIRS = SLOTS * (SLOTS - 1) / 2;

  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] queued;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_flag;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] commit_flag;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] popped;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] arrival;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] new_entry;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] head_select;
  logic [PAIRS-1:0] ahead;
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0] slot_new;
  logic [SLOTS-1:0] slot_oldest;
  logic [BAND_W-1:0] oldest_band;
  logic [CHANNEL_W-1:0] oldest_channel;

  // Slots count in channel order, band 0 first. Bit pair(i, j) of ahead,
  // for slot i below slot j, is set when i arrived first.
  function automatic int pair(int i, int j);
    return i * SLOTS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  // ===========================================================================
  // Arrivals and removal
  // ===========================================================================
  assign popped = pop ? head_select : '0;

  assign arrival = req_dump | req_commit;
  assign new_entry = arrival & (~queued | popped);
  assign overrun = |(req_dump & dump_flag & ~popped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued      <= '0;
      dump_flag   <= '0;
      commit_flag <= '0;
    end else begin
      queued      <= (queued & ~popped) | new_entry;
      dump_flag   <= (dump_flag & ~popped) | req_dump;
      commit_flag <= (commit_flag & ~popped) | req_commit;
    end
  end

  // ===========================================================================
  // Arrival order
  // ===========================================================================
  // A new entry goes behind every queued one, and simultaneous entries go
  // in slot order. Order bits are only read while both slots are queued.
  assign slot_queued = queued;
  assign slot_new = new_entry;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        if (slot_new[i] || slot_new[j]) begin
          ahead[pair(i, j)] <= slot_new[j];
        end
      end
    end
  end

  // The oldest entry is the one queued behind no other
  always_comb begin
    oldest_band    = '0;
    oldest_channel = '0;
    for (int i = 0; i < SLOTS; i++) begin
      logic behind;
      behind = 1'b0;
      for (int j = 0; j < SLOTS; j++) begin
        if (j < i) begin
          behind = behind || (slot_queued[j] && ahead[pair(j, i)]);
        end else if (j > i) begin
          behind = behind || (slot_queued[j] && !ahead[pair(i, j)]);
        end
      end
      slot_oldest[i] = slot_queued[i] && !behind;
      if (slot_oldest[i]) begin
        oldest_band    = oldest_band | BAND_W'(i / NUM_CHANNELS);
        oldest_channel = oldest_channel | CHANNEL_W'(i % NUM_CHANNELS);
      end
    end
  end

  // The head is dropped for the cycle after a pop, because it was chosen
  // before the popped channel left the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_band    <= '0;
      head_channel <= '0;
      head_select  <= '0;
    end else begin
      head_valid   <= slot_oldest != '0 && !pop;
      head_band    <= oldest_band;
      head_channel <= oldest_channel;
      head_select  <= pop ? '0 : slot_oldest;
    end
  end

  assign head_dump   = |(dump_flag & head_select);
  assign head_commit = |(commit_flag & head_select);

endmodule
