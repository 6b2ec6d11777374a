// =============================================================================
// dwk_trk_service_prove.sv : a loop request served within one integration
// =============================================================================

module dwk_trk_service_prove
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter int NUM_BANDS    = 1,
    parameter int NUM_CHANNELS = 2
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

  // The queue lemmas below hold for two channels of one band only
  if (NUM_BANDS != 1 || NUM_CHANNELS != 2) begin : g_size_check
    $error("the service proof runs at two channels of one band");
  end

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
  // The channel, chosen freely in reset, is followed from its request to the
  // end of its service, which is the cycle in which the sequence goes idle
  // again.
  localparam int SERVE_LIMIT = SLOTS * 1000;
  localparam int SERVE_W = $clog2(SERVE_LIMIT + 1);

  logic [BAND_W-1:0] watch_band;
  logic [CHANNEL_W-1:0] watch_channel;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] watch;
  logic watch_arrival;
  logic watch_popped;
  logic watch_served;
  logic waiting;
  logic [SERVE_W-1:0] elapsed;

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
  assign watch_served  = u_seq.busy && band == watch_band && channel == watch_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      elapsed <= '0;
    end else begin
      if (watch_arrival) begin
        waiting <= 1'b1;
      end else if (watch_popped) begin
        waiting <= 1'b0;
      end

      if (watch_arrival) begin
        elapsed <= SERVE_W'(1);
      end else if ((waiting || watch_served) && elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end else if (!waiting && !watch_served) begin
        elapsed <= '0;
      end
    end
  end

  // ===========================================================================
  // Steps of a service
  // ===========================================================================
  // A step is a state with its RAM word and correlator run. The stay counts
  // the cycles spent in the current step, and every step has a limit.
  localparam int STAY_W = 7;

  logic [4:0] step_state;
  logic [LOOP_WORD_W-1:0] step_word;
  logic [2:0] step_run;
  logic step_changed;
  logic [STAY_W-1:0] stay_count;
  logic [STAY_W-1:0] stay;

  assign step_changed = u_seq.state != step_state || u_seq.word != step_word ||
      u_seq.run != step_run;
  assign stay = step_changed ? '0 : stay_count;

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
  function automatic logic [STAY_W-1:0] step_limit(input logic [4:0] state);
    case (state)
      5'd0:                           return 7'd0;
      5'd1, 5'd3, 5'd4, 5'd18, 5'd21: return 7'd1;
      5'd8:                           return 7'd5;
      5'd11:                          return 7'd87;
      5'd15:                          return 7'd89;
      5'd17:                          return 7'd36;
      5'd19:                          return 7'd33;
      5'd20:                          return 7'd97;
      default:                        return 7'd2;
    endcase
  endfunction

  // Every service visits its steps in the order below, skipping some: the
  // decision, up to 24 copied words, the pending words of a start, the take,
  // the first reads, six runs of two reads and a CORDIC start each, the last
  // reads, the torn check, 23 loaded words, the filter steps, the jump, the
  // pending words and 12 stored words. The limits of the steps ahead of the
  // current one therefore bound the cycles a service has taken.
  localparam int AT_START_WORDS = 1 + 2 * (int'(W_LAST_STATE) + 1);
  localparam int AT_CHECK = AT_START_WORDS + 1 + 1 + 2 + 2 + 2;
  localparam int RUN_STEPS = 2 + 2 + 87;
  localparam int AT_CARRIER = AT_CHECK + 5 + 6 * RUN_STEPS;
  localparam int AT_LOAD = AT_CARRIER + 2 + 2 + 2 + 89;
  localparam int AT_FILTER = AT_LOAD + 2 * (int'(W_LAST_STATE) - int'(W_PLL1) + 1);
  localparam int AT_PENDING = AT_FILTER + 36 + 1 + 33 + 97;
  localparam int AT_STORE = AT_PENDING + 1;

  function automatic int ahead_of(input logic [4:0] state, input int word, input int run);
    case (state)
      5'd2:    return 1 + 2 * word;
      5'd3:    return AT_START_WORDS;
      5'd4:    return AT_START_WORDS + 1;
      5'd5:    return AT_START_WORDS + 2;
      5'd6:    return AT_START_WORDS + 4;
      5'd7:    return AT_START_WORDS + 6;
      5'd8:    return AT_CHECK;
      5'd9:    return AT_CHECK + 5 + run * RUN_STEPS;
      5'd10:   return AT_CHECK + 5 + run * RUN_STEPS + 2;
      5'd11:   return AT_CHECK + 5 + run * RUN_STEPS + 4;
      5'd12:   return AT_CARRIER;
      5'd13:   return AT_CARRIER + 2;
      5'd14:   return AT_CARRIER + 4;
      5'd15:   return AT_CARRIER + 6;
      5'd16:   return AT_LOAD + 2 * (int'(W_LAST_STATE) - word);
      5'd17:   return AT_FILTER;
      5'd18:   return AT_FILTER + 36;
      5'd19:   return AT_FILTER + 37;
      5'd20:   return AT_FILTER + 70;
      5'd21:   return AT_PENDING;
      5'd22:   return AT_STORE + 2 * (word - int'(W_CF_LO));
      default: return 0;
    endcase
  endfunction

  // The budget adds the limit of every step left since the pop
  localparam int BUDGET_W = 11;

  logic [STAY_W-1:0] stay_limit;
  logic [BUDGET_W-1:0] budget_held;
  logic [BUDGET_W-1:0] budget;
  logic step_legal;

  assign stay_limit = step_limit(u_seq.state);
  assign budget = budget_held + (step_changed ? BUDGET_W'(step_limit(step_state)) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || pop) begin
      budget_held <= '0;
    end else if (budget != '1) begin
      budget_held <= budget;
    end
  end

  // Words and runs stay in the ranges of their steps
  always_comb begin
    case (u_seq.state)
      5'd2: step_legal = u_seq.word <= u_seq.last_word && u_seq.last_word <= W_LAST_STATE;
      5'd9, 5'd10, 5'd11: step_legal = u_seq.run <= RUN_VERY_LATE;
      5'd16: step_legal = u_seq.word >= W_PLL1 && u_seq.word <= W_LAST_STATE;
      5'd22: step_legal = u_seq.word >= W_CF_LO && u_seq.word <= W_LAST_STATE;
      default: step_legal = u_seq.state <= 5'd22;
    endcase
  end

  // ===========================================================================
  // Waits on the engines
  // ===========================================================================
  // A CORDIC run starts only in RUN, so the reads of the next pair find it at
  // most 83 cycles from its end. The divider is idle or counting down when
  // the torn check begins. After the last start the runs end with a done that
  // sets runs_finished before the jump step.
  logic [6:0] cordic_left;
  logic [6:0] div_left;
  logic after_last_run;
  logic engine_waits;

  assign cordic_left    = u_seq.u_path.u_cordic.left;
  assign div_left       = u_seq.u_path.u_div.left;
  assign after_last_run = u_seq.state >= 5'd12 && u_seq.state <= 5'd20;

  always_comb begin
    engine_waits = cordic_left <= 7'd83 && div_left <= 7'd85 && u_seq.port_pending == rd_valid;
    case (u_seq.state)
      5'd9: engine_waits &= 32'(stay) + 32'(cordic_left) <= 83;
      5'd10: engine_waits &= 32'(stay) + 32'(cordic_left) <= 82;
      5'd11:
      engine_waits &= 32'(stay) + 32'(cordic_left) <= 81 || cordic_left == '0 && stay <= 7'd82;
      5'd15: engine_waits &= 32'(stay) + 32'(div_left) <= 86 || div_left == '0 && stay <= 7'd87;
      5'd20:
      engine_waits &= 32'(stay) + 32'(cordic_left) <= 85 || cordic_left == '0 && stay <= 7'd96;
      default: ;
    endcase
    if (after_last_run) begin
      engine_waits &= u_seq.u_path.finished_run == RUN_VERY_LATE &&
          (cordic_left != '0 || u_seq.u_path.u_cordic.done || u_seq.u_path.runs_finished);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The bound is proved by k-induction. The lemmas that make it inductive are
  // part of the one assertion, so that each one strengthens the others: every
  // step ends within its limit, the cycles of a service stay within its
  // budget and the budget within the limits of the steps ahead, and the
  // watched request waits behind at most one service of the other channel.
  // ===========================================================================
  // Wait behind the other channel
  // ===========================================================================
  // While the watched request waits, the cycles since its arrival stay within
  // the cycles of the services that ended, each at most SERVICE_CYCLES, the
  // idle cycles, and the current service. The other channel is served at
  // most once before it, either in service at the arrival or queued ahead,
  // because a later request of the other channel queues behind it.
  localparam int SERVICE_CYCLES = AT_STORE + 2 * (int'(W_LAST_STATE) - int'(W_CF_LO) + 1);

  logic [1:0] other_slot;
  logic [1:0] watch_slot;
  logic other_ahead;
  logic [1:0] ended;
  logic [1:0] ended_now;
  logic [1:0] idle;
  logic [SERVE_W-1:0] spent;
  logic busy_before;
  logic service_end;

  assign watch_slot = watch[0][1] ? 2'd1 : 2'd0;
  assign other_slot = 2'd1 - watch_slot;
  assign other_ahead = u_queue.queued[0][other_slot[0]] &&
      (other_slot == 2'd0 ? u_queue.ahead[0] : !u_queue.ahead[0]);
  assign service_end = busy_before && !u_seq.busy;
  assign ended_now = ended + 2'(service_end);
  assign spent = SERVE_W'(32'(ended_now) * (SERVICE_CYCLES + 1) + 32'(idle));

  always_ff @(posedge clk) begin
    busy_before <= u_seq.busy;
    if (!rst_n || watch_arrival) begin
      ended <= '0;
      idle  <= '0;
    end else if (waiting) begin
      if (service_end && ended != '1) begin
        ended <= ended + 1'b1;
      end
      if (!u_seq.busy && idle != '1) begin
        idle <= idle + 1'b1;
      end
    end
  end

  logic queue_lemmas;
  logic [1:0] head_slot;

  assign head_slot = u_queue.head_select[0][1] ? 2'd1 : 2'd0;

  always_comb begin
    queue_lemmas = waiting == |(u_queue.queued & watch);
    queue_lemmas &= !u_queue.head_valid || (u_queue.head_select == 2'b01 || u_queue.head_select == 2'b10) &&
        (u_queue.head_select & ~u_queue.queued) == '0;
    queue_lemmas &= !u_queue.head_valid || !(&u_queue.queued) ||
        head_slot == (u_queue.ahead[0] ? 2'd0 : 2'd1);
    queue_lemmas &= !u_seq.busy || !u_queue.queued[0][channel[0]];
    queue_lemmas &= !u_seq.busy || channel <= CHANNEL_W'(1);
    if (waiting) begin
      queue_lemmas &= 32'(elapsed) <= 32'(spent) + (u_seq.busy ? 32'(u_seq.service_cycles) + 1 : 0) + 1;
      queue_lemmas &= 32'(ended_now) + 32'(u_seq.busy) + 32'(other_ahead) <= 1;
      queue_lemmas &= 32'(idle) <= 32'(ended_now) + 2;
      queue_lemmas &= !u_seq.busy || !watch_served;
      queue_lemmas &= u_seq.busy || u_queue.head_valid || idle == '0 && 32'(elapsed) <= 1;
    end
  end

  logic lemmas;

  assign lemmas = engine_waits && queue_lemmas && (!u_seq.busy || stay < stay_limit && step_legal &&
      32'(u_seq.service_cycles) <= 32'(budget) + 32'(stay) &&
      32'(budget) <= ahead_of(
      u_seq.state, int'(u_seq.word), int'(u_seq.run)
  )) && (!watch_served || 32'(elapsed) <= 32'(u_seq.service_cycles) + SERVICE_CYCLES + 6);

  always_comb begin
    if (rst_n) begin
      assume (32'(watch_band) < NUM_BANDS && 32'(watch_channel) < NUM_CHANNELS);
    end

    if (started && rst_n) begin
      assert (32'(elapsed) < SERVE_LIMIT && lemmas);
    end
  end

endmodule
