// =============================================================================
// dwk_trk_service_prove.sv : every loop request served within its bound
// =============================================================================

module dwk_trk_service_prove
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter int NUM_BANDS    = 1,
    parameter int NUM_CHANNELS = 2,
    parameter bit STAY_TASK    = 0
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic               [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump,
    input logic               [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit,
    input dwk_commit_mode_e                                     commit_mode,
    input dwk_commit_result_e                                   commit_result,
    input dwk_loop_cfg_t                                        loop_cfg,
    input logic               [         31:0]                   init_carrier,
    input logic                                                 apb_dump,
    input logic                                                 window_ram,
    input logic               [         31:0]                   rd_data,
    input logic               [         31:0]                   ram_rdata,
    input logic                                                 state_valid,
    input logic                                                 carrier_lock,
    input logic                                                 code_lock,
    input logic               [   BAND_W-1:0]                   free_band,
    input logic               [CHANNEL_W-1:0]                   free_channel
);

  localparam int SLOTS = NUM_BANDS * NUM_CHANNELS;
  localparam int COUNT_W = $clog2(SLOTS + 1);

  // ===========================================================================
  // Queue and sequence
  // ===========================================================================
  logic head_valid;
  logic [BAND_W-1:0] head_band;
  logic [CHANNEL_W-1:0] head_channel;
  logic head_dump;
  logic head_commit;
  logic pop;
  logic overrun;
  logic [BAND_W-1:0] band;
  logic [CHANNEL_W-1:0] channel;
  logic taken;
  logic rd_req;
  logic [DUMP_WORD_W-1:0] rd_word;
  logic rd_gnt;
  logic rd_valid;
  logic wr_req;
  logic wr_carrier_en;
  logic wr_code_en;
  logic wr_slew_en;
  logic signed [31:0] wr_carrier;
  logic signed [31:0] wr_code;
  logic signed [SLEW_W-1:0] wr_slew;
  logic ram_req;
  logic ram_write;
  logic [LOOP_WORD_W-1:0] ram_word;
  logic [31:0] ram_wdata;
  logic state_set;
  logic state_clear;
  logic lock_write;
  logic carrier_lock_next;
  logic code_lock_next;
  logic torn;

  dwk_trk_queue #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_dump    (req_dump),
      .req_commit  (req_commit),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_band   (head_band),
      .head_channel(head_channel),
      .head_dump   (head_dump),
      .head_commit (head_commit),
      .overrun     (overrun)
  );

  dwk_trk_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_valid       (head_valid),
      .head_band        (head_band),
      .head_channel     (head_channel),
      .head_dump        (head_dump),
      .head_commit      (head_commit),
      .pop              (pop),
      .band             (band),
      .channel          (channel),
      .commit_mode      (commit_mode),
      .commit_result    (commit_result),
      .loop_cfg         (loop_cfg),
      .init_carrier     (init_carrier),
      .taken            (taken),
      .rd_req           (rd_req),
      .rd_word          (rd_word),
      .rd_gnt           (rd_gnt),
      .rd_valid         (rd_valid),
      .rd_data          (rd_data),
      .wr_req           (wr_req),
      .wr_carrier_en    (wr_carrier_en),
      .wr_code_en       (wr_code_en),
      .wr_slew_en       (wr_slew_en),
      .wr_carrier       (wr_carrier),
      .wr_code          (wr_code),
      .wr_slew          (wr_slew),
      .wr_gnt           (wr_req),
      .ram_req          (ram_req),
      .ram_write        (ram_write),
      .ram_word         (ram_word),
      .ram_wdata        (ram_wdata),
      .ram_gnt          (!window_ram),
      .ram_rdata        (ram_rdata),
      .state_valid      (state_valid),
      .carrier_lock     (carrier_lock),
      .code_lock        (code_lock),
      .state_set        (state_set),
      .state_clear      (state_clear),
      .lock_write       (lock_write),
      .carrier_lock_next(carrier_lock_next),
      .code_lock_next   (code_lock_next),
      .torn             (torn)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The band grants the dump port one cycle later with rd_valid. An APB read
  // of a dump or of the loop window takes one cycle of its port, and the
  // next one cannot follow in the next cycle. The pending words are always
  // granted.
  logic started = 1'b0;
  logic apb_dump_before;
  logic window_ram_before;

  assign rd_gnt = rst_n && rd_req && !apb_dump;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      rd_valid          <= 1'b0;
      apb_dump_before   <= 1'b0;
      window_ram_before <= 1'b0;
    end else begin
      rd_valid          <= rd_gnt;
      apb_dump_before   <= apb_dump;
      window_ram_before <= window_ram;
    end
  end

  // A channel raises at most one request per integration, 46,000 cycles at
  // the shortest. The proof takes the stronger rule that a channel raises no
  // request while its last one waits or is in service, which holds because
  // the bound proved below is far shorter than an integration.
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] serving;

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        serving[b][c] = u_seq.busy && band == BAND_W'(b) && channel == CHANNEL_W'(c);
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (apb_dump_before) begin
      assume (!apb_dump);
    end
    if (window_ram_before) begin
      assume (!window_ram);
    end
    if (rst_n) begin
      assume (((req_dump | req_commit) & (u_queue.queued | serving)) == '0);
    end
  end

  // ===========================================================================
  // Watched channel
  // ===========================================================================
  // One channel, chosen freely in reset, is followed from its request to its
  // pop. Every pop of another channel in between is counted.
  logic [BAND_W-1:0] watch_band;
  logic [CHANNEL_W-1:0] watch_channel;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] watch;
  logic watch_arrival;
  logic watch_popped;
  logic waiting;
  logic [COUNT_W-1:0] passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_band    <= free_band;
      watch_channel <= free_channel;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        watch[b][c] = watch_band == BAND_W'(b) && watch_channel == CHANNEL_W'(c);
      end
    end
  end

  assign watch_arrival = |((req_dump | req_commit) & watch);
  assign watch_popped  = pop && head_band == watch_band && head_channel == watch_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      passed  <= '0;
    end else if (watch_arrival) begin
      waiting <= 1'b1;
      passed  <= '0;
    end else if (watch_popped) begin
      waiting <= 1'b0;
    end else if (waiting && pop) begin
      passed <= passed + 1'b1;
    end
  end

  // ===========================================================================
  // Stay in each step
  // ===========================================================================
  // Cycles spent in one step of the sequence, where a step is a state with
  // its RAM word and correlator run. The limits below add up, over the
  // longest service (an update commit copying 12 words, six runs, 23 loaded
  // and 12 stored words), to 916 cycles.
  localparam int STAY_W = 7;

  logic [4:0] step_state;
  logic [LOOP_WORD_W-1:0] step_word;
  logic [2:0] step_run;
  logic [STAY_W-1:0] stay_count;
  logic [STAY_W-1:0] stay;
  logic [STAY_W-1:0] stay_limit;

  assign stay = (u_seq.state != step_state || u_seq.word != step_word || u_seq.run != step_run)
              ? '0 : stay_count;

  always_ff @(posedge clk) begin
    step_state <= u_seq.state;
    step_word  <= u_seq.word;
    step_run   <= u_seq.run;
    if (!rst_n) begin
      stay_count <= '0;
    end else if (stay != '1) begin
      stay_count <= stay + 1'b1;
    end else begin
      stay_count <= stay;
    end
  end

  // States in declaration order: IDLE, DECIDE, COPY, START_WORDS, TAKE,
  // STATUS, MODE, LAST_SEQ, CHECK, PAIR_I, PAIR_Q, RUN, CARRIER, CODE,
  // STATUS_LAST, TORN, LOAD, FILTER_WAIT, FILTER_SUM, FILTER_WORDS, JUMP,
  // PENDING, STORE
  always_comb begin
    case (u_seq.state)
      5'd1, 5'd3, 5'd4, 5'd18, 5'd21: stay_limit = 7'd1;
      5'd8:                           stay_limit = 7'd5;
      5'd11:                          stay_limit = 7'd87;
      5'd15:                          stay_limit = 7'd89;
      5'd17:                          stay_limit = 7'd36;
      5'd19:                          stay_limit = 7'd33;
      5'd20:                          stay_limit = 7'd97;
      default:                        stay_limit = 7'd2;
    endcase
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The stay task bounds one service at 916 cycles, and the order task
  // bounds the services ahead of a waiting request. A request is therefore
  // served within SLOTS services of at most 916 cycles plus a few cycles of
  // queue latency each, under 23,000 cycles for 24 channels. That is far
  // below the 46,000 cycles of the shortest integration, which discharges
  // the request rule above.
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_band) < NUM_BANDS && 32'(watch_channel) < NUM_CHANNELS);
    end

    if (started && rst_n) begin
      if (STAY_TASK) begin
        assert (!u_seq.busy || stay < stay_limit);
      end else begin
        assert (!waiting || 32'(passed) < SLOTS);
        assert (waiting == |(u_queue.queued & watch));
        assert (!pop || |(u_queue.head_select & u_queue.queued));
        assert (!pop || (head_dump == |(u_queue.dump_flag & u_queue.head_select)
                         && head_commit == |(u_queue.commit_flag & u_queue.head_select)));
      end
    end
  end

endmodule
