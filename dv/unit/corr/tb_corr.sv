// =============================================================================
// tb_corr.sv : unit testbench of the correlators and channel control
// =============================================================================

module tb_corr;
  import dwk_pkg::*;

  parameter int NUM_BANDS = 2;
  parameter int BAND = 1;
  parameter int NUM_CHANNELS = 12;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ACCS = 2 * TAPS;
  localparam int ACK_LIMIT = 32;
  localparam int MAX_ERRORS = 20;
  localparam real PI = 3.14159265358979323846;
  localparam longint unsigned FIRST_SAMPLE = 64'h0000_0000_FFFF_F400;

  // Saturation run: full-scale wipe-off (8,145) times a replica of 24
  // saturates after 703,097 samples, inside one integration of
  // 20 x 12,000 x 3 samples.
  localparam int SATURATION_LENGTH = 12_000;
  localparam int SATURATION_SCALE = 3;
  localparam int SATURATION_PHASE = 124;
  localparam int CARRIER_BINS = 1024;
  localparam real CARRIER_AMPLITUDE = 384.0;
  localparam int ACC_LIMIT_W = 38;
  localparam int DUMP_SHIFT = 6;

  int unsigned random_cycles = 100_000;
  int unsigned cycle_limit = 300_000;
  int period_min = 4;
  int period_max = 24;
  int period_scale = 1;
  int epochs_max = 4;
  bit saturation_run = 1'b0;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int unsigned errors = 0;
  int reset_hold = 5;
  bit reset_request = 1'b0;
  bit rst_next;

  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "stopped after %0d mismatches", errors);
    end
  endfunction

  // ===========================================================================
  // Interfaces and design
  // ===========================================================================

  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();
  dwk_commit_if #(.NUM_BANDS(NUM_BANDS)) commit ();
  dwk_loop_if #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) loops ();
  dwk_latch_if #(.NUM_BANDS(NUM_BANDS)) latch ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) regs ();
  logic [NUM_CHANNELS-1:0] dump_done;

  dwk_corr #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (BAND),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_in  (time_bus),
      .chan     (chan),
      .commit   (commit),
      .loops    (loops),
      .latch    (latch),
      .regs     (regs),
      .dump_done(dump_done)
  );

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  int carrier_cos[CARRIER_BINS];
  int carrier_sin[CARRIER_BINS];

  initial begin
    for (int k = 0; k < CARRIER_BINS; k++) begin
      carrier_cos[k] =
          $rtoi($floor(CARRIER_AMPLITUDE * $cos(2.0 * PI * (k + 0.5) / CARRIER_BINS) + 0.5));
      carrier_sin[k] =
          $rtoi($floor(CARRIER_AMPLITUDE * $sin(2.0 * PI * (k + 0.5) / CARRIER_BINS) + 0.5));
    end
  end

  function automatic longint saturate_acc(longint value, inout bit flag);
    longint high;
    high = (64'sd1 <<< (ACC_LIMIT_W - 1)) - 1;
    if (value > high) begin
      flag = 1'b1;
      return high;
    end
    if (value < -high - 1) begin
      flag = 1'b1;
      return -high - 1;
    end
    return value;
  endfunction

  function automatic int signed_value(logic [31:0] bits, int width);
    logic [31:0] extended;
    extended = bits << (32 - width);
    return $signed(extended) >>> (32 - width);
  endfunction

  function automatic int random_level();
    return 2 * (int'($urandom_range(15)) - 8) + 1;
  endfunction

  function automatic logic [31:0] merge_strobes(logic [31:0] old_word, logic [31:0] new_word,
                                                logic [3:0] strb);
    logic [31:0] merged;
    merged = old_word;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strb[byte_index]) begin
        merged[8*byte_index+:8] = new_word[8*byte_index+:8];
      end
    end
    return merged;
  endfunction

  function automatic int ref_length(dwk_chan_cfg_t cfg);
    return cfg.ref_data ? int'(cfg.data.length) : int'(cfg.pilot.length);
  endfunction

  // ===========================================================================
  // State of the world
  // ===========================================================================

  // Front end
  bit tick_now;
  bit tick_previous;
  bit tick_upcoming;
  longint unsigned sample_now;
  longint unsigned sample_previous;
  longint unsigned sample_next;
  longint signed latest_sample;
  int cycles_since_tick;
  int planned_gap;
  int level_i;
  int level_q;
  bit first_tick_done;

  // Code and oscillator stand-ins
  int code_count[NUM_CHANNELS];
  bit code_pilot_epoch[NUM_CHANNELS];
  bit code_data_epoch[NUM_CHANNELS];
  int code_pilot_chip[NUM_CHANNELS];
  int code_data_chip[NUM_CHANNELS];
  logic [31:0] code_frac[NUM_CHANNELS];
  logic [31:0] code_phase[NUM_CHANNELS];
  logic [31:0] code_cycles[NUM_CHANNELS];
  int code_replica[NUM_CHANNELS][TAPS];
  logic [31:0] nco_pending_carrier[NUM_CHANNELS];
  logic [31:0] nco_pending_code[NUM_CHANNELS];
  logic [31:0] nco_active_carrier[NUM_CHANNELS];
  logic [31:0] nco_active_code[NUM_CHANNELS];
  logic [31:0] nco_rate[NUM_CHANNELS];
  logic [31:0] nco_ovr_carrier[NUM_CHANNELS];
  logic [31:0] nco_ovr_code[NUM_CHANNELS];
  logic [SLEW_W-1:0] nco_slew_command[NUM_CHANNELS];
  bit nco_slew_pending[NUM_CHANNELS];
  bit nco_slew_active[NUM_CHANNELS];
  int nco_slew_timer[NUM_CHANNELS];
  bit lock_carrier[NUM_CHANNELS];
  bit lock_code[NUM_CHANNELS];

  // Channel model
  dwk_chan_state_e model_state[NUM_CHANNELS];
  dwk_chan_cfg_t model_cfg[NUM_CHANNELS];
  int model_epoch_count[NUM_CHANNELS];
  int model_since_start[NUM_CHANNELS];
  longint model_acc[NUM_CHANNELS][ACCS];
  bit model_sat[NUM_CHANNELS];
  bit model_first[NUM_CHANNELS];
  int model_seq[NUM_CHANNELS];

  // Dumps: words visible now, the next dump and the cycles of its steps
  logic [31:0] dump_visible[NUM_CHANNELS][DUMP_WORDS];
  logic [31:0] dump_next[NUM_CHANNELS][DUMP_WORDS];
  int dump_next_cycle[NUM_CHANNELS];
  int dump_time_cycle[NUM_CHANNELS];

  // A dump still in flight when the next boundary comes, which only the
  // short integrations of this testbench reach
  logic [31:0] dump_older[NUM_CHANNELS][DUMP_WORDS];
  int older_next_cycle[NUM_CHANNELS];
  int older_time_cycle[NUM_CHANNELS];
  int older_done_cycle[NUM_CHANNELS];
  int dump_finish_cycle[NUM_CHANNELS];
  int dump_done_cycle[NUM_CHANNELS];
  int req_commit_cycle[NUM_CHANNELS];
  int arm_cycle[NUM_CHANNELS];

  // Latches
  logic [31:0] latch_visible[NUM_CHANNELS][LATCH_WORDS];
  logic [31:0] latch_next[NUM_CHANNELS][LATCH_WORDS];
  int latch_next_cycle;
  bit latch_now;
  bit latch_previous;
  bit latch_upcoming;
  int latch_reads_left;
  bit latch_read_pending;
  int latch_read_channel;
  int latch_read_word;
  logic [31:0] latch_read_expected;
  int samples_since_latch;
  int latch_trigger;
  int latch_channel;
  longint signed latch_at_sample;
  bit latch_first_after_reset;

  // Commit
  bit commit_busy;
  bit commit_model_pending;
  int commit_req_cycle;
  int commit_channel;
  dwk_commit_mode_e commit_mode;
  dwk_chan_cfg_t commit_cfg;
  int commit_applied_cycle;
  dwk_commit_result_e commit_result;
  dwk_commit_result_e last_result;
  bit result_valid;
  int commit_release;
  int commits_done;
  bit commit_first_after_reset;

  // Dump read port, loops side
  int reader_queue[$];
  bit reader_request;
  int reader_channel;
  int reader_word;
  int reader_words_left;
  bit reader_valid_expected;
  logic [31:0] reader_expected;
  bit reader_first_after_reset;

  // Register window
  bit bus_request;
  bit bus_write;
  logic [13:0] bus_offset;
  logic [31:0] bus_wdata;
  logic [3:0] bus_strb;
  int bus_start_cycle;
  int bus_kind;
  int bus_channel;
  int bus_strobes;
  bit bus_candidate_error[$];
  logic [31:0] bus_candidate_data[$];
  bit bus_dump_read;
  bit bus_contended;
  bit bus_first_after_reset;

  // Directed control
  localparam int TIMING_ANY = 0;
  localparam int TIMING_BOUNDARY_TICK = 1;
  localparam int TIMING_AFTER_BOUNDARY = 2;
  localparam int TIMING_ON_START = 3;
  localparam int TIMING_BEFORE_START = 4;
  longint signed directed_offset = -1;
  bit random_traffic;
  bit random_commits;
  bit directed_commit;
  int directed_timing;
  int directed_channel;
  dwk_commit_mode_e directed_mode;
  dwk_chan_cfg_t directed_cfg;

  // Coverage
  int outcome_hits[3][3];
  int late_hits[3];
  int hits_first;
  int hits_last;
  int hits_sat;
  int hits_latch_start;
  int hits_latch_epoch;
  int hits_latch_stop;
  int hits_contention;
  int hits_slew_strobe_error;
  int hits_slew_pending_error;
  int hits_slew_size_error;
  int hits_slew_accept;
  int hits_partial_strobe;
  int hits_read_only_error;
  int hits_unknown_error;
  int hits_dump_bad;
  int hits_reset;
  int hits_first_access;
  int hits_boundary_tick_commit;
  int hits_commit_meets_start;
  int hits_simultaneous_dumps;
  int dumps_seen;
  int dump_words_read;
  int latch_words_read;
  int apb_dump_latency_quiet;
  int apb_dump_latency_contended;
  int bus_latency_max;
  int max_dump_delay;

  // ===========================================================================
  // Random configuration
  // ===========================================================================

  function automatic dwk_chan_cfg_t random_cfg(longint unsigned start_time);
    logic [$bits(dwk_chan_cfg_t)-1:0] raw;
    dwk_chan_cfg_t cfg;
    for (int bit_index = 0; bit_index < $bits(raw); bit_index++) begin
      raw[bit_index] = 1'($urandom_range(1));
    end
    cfg = dwk_chan_cfg_t'(raw);
    cfg.pilot.length = CHIP_W'($urandom_range(period_max, period_min));
    cfg.data.length = CHIP_W'($urandom_range(period_max, period_min));
    cfg.epochs = EPOCHS_W'($urandom_range(epochs_max, 1));
    cfg.start_time = start_time;
    return cfg;
  endfunction

  // ===========================================================================
  // Reset of the world
  // ===========================================================================

  task automatic reset_world();
    tick_previous = 1'b0;
    latest_sample = -1;
    sample_next = first_tick_done ? 64'd0 : FIRST_SAMPLE;
    // The first tick after reset comes on its third cycle, so a commit in the
    // first cycle is decided before any sample
    cycles_since_tick = 0;
    planned_gap = 3;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      code_count[ch] = 0;
      nco_pending_carrier[ch] = '0;
      nco_pending_code[ch] = '0;
      nco_active_carrier[ch] = '0;
      nco_active_code[ch] = '0;
      nco_rate[ch] = '0;
      nco_ovr_carrier[ch] = '0;
      nco_ovr_code[ch] = '0;
      nco_slew_command[ch] = '0;
      nco_slew_pending[ch] = 1'b0;
      nco_slew_active[ch] = 1'b0;
      nco_slew_timer[ch] = 0;
      model_state[ch] = CH_IDLE;
      model_cfg[ch] = '0;
      model_epoch_count[ch] = 0;
      model_since_start[ch] = 0;
      model_sat[ch] = 1'b0;
      model_first[ch] = 1'b0;
      model_seq[ch] = 0;
      for (int index = 0; index < ACCS; index++) begin
        model_acc[ch][index] = 0;
      end
      for (int word = 0; word < DUMP_WORDS; word++) begin
        dump_visible[ch][word] = '0;
      end
      for (int word = 0; word < LATCH_WORDS; word++) begin
        latch_visible[ch][word] = '0;
      end
      dump_next_cycle[ch] = -1;
      dump_time_cycle[ch] = -1;
      older_next_cycle[ch] = -1;
      older_time_cycle[ch] = -1;
      older_done_cycle[ch] = -1;
      dump_finish_cycle[ch] = -1;
      dump_done_cycle[ch] = -1;
      req_commit_cycle[ch] = -1;
      arm_cycle[ch] = -1;
    end
    latch_next_cycle = -1;
    latch_previous = 1'b0;
    latch_reads_left = 0;
    latch_read_pending = 1'b0;
    samples_since_latch = 0;
    commit_busy = 1'b0;
    commit_model_pending = 1'b0;
    commit_applied_cycle = -1;
    result_valid = 1'b1;
    last_result = RESULT_APPLIED;
    reader_queue.delete();
    reader_request = 1'b0;
    reader_words_left = 0;
    reader_valid_expected = 1'b0;
    bus_request = 1'b0;
    bus_candidate_error.delete();
    bus_candidate_data.delete();
    if (hits_reset > 0) begin
      bus_first_after_reset = 1'b1;
      commit_first_after_reset = 1'b1;
      reader_first_after_reset = 1'b1;
      latch_first_after_reset = 1'b1;
    end
  endtask

  // ===========================================================================
  // Expected values
  // ===========================================================================

  function automatic logic [31:0] dump_expected(int ch, int word);
    if (ch >= NUM_CHANNELS || word >= DUMP_WORDS) begin
      return '0;
    end
    return dump_visible[ch][word];
  endfunction

  function automatic logic [31:0] latch_expected(int ch, int word);
    if (ch >= NUM_CHANNELS || word >= LATCH_WORDS) begin
      return '0;
    end
    return latch_visible[ch][word];
  endfunction

  // Response of the band window to the current request, from this cycle's state
  task automatic window_expected(output bit error, output logic [31:0] data);
    int ch;
    int word;
    int value;
    error = 1'b1;
    data  = '0;
    if (bus_offset[13:12] == 2'b01) begin
      ch   = int'(bus_offset[11:7]);
      word = int'(bus_offset[6:2]);
      if (!bus_write && ch < NUM_CHANNELS && word < DUMP_WORDS) begin
        error = 1'b0;
        data  = dump_expected(ch, word);
      end
    end else if (bus_offset[13:11] == 3'b001 && int'(bus_offset[10:6]) < NUM_CHANNELS) begin
      ch = int'(bus_offset[10:6]);
      case ({
        bus_offset[5:2], 2'b00
      })
        CHW_STATUS: begin
          error       = bus_write;
          data[1:0]   = model_state[ch];
          data[4]     = lock_carrier[ch];
          data[5]     = lock_code[ch];
          data[8]     = nco_slew_pending[ch] || nco_slew_active[ch];
          data[31:16] = dump_visible[ch][DUMP_STATUS][15:0];
        end
        CHW_OVR_CARRIER: begin
          error = 1'b0;
          data  = nco_ovr_carrier[ch];
        end
        CHW_OVR_CODE: begin
          error = 1'b0;
          data  = nco_ovr_code[ch];
        end
        CHW_SLEW: begin
          value = signed_value(bus_wdata, SLEW_W);
          if (value < 0) begin
            value = -value;
          end
          error = bus_write && (bus_strb != 4'hF || nco_slew_pending[ch]
                                || value > 128 * ref_length(model_cfg[ch]));
          data[SLEW_W-1:0] = nco_slew_pending[ch] ? nco_slew_command[ch] : '0;
          data[24] = nco_slew_pending[ch];
          data[25] = nco_slew_active[ch];
        end
        CHW_CARRIER: begin
          error = bus_write;
          data  = nco_active_carrier[ch];
        end
        CHW_CODE_RATE: begin
          error = bus_write;
          data  = nco_rate[ch];
        end
        default: ;
      endcase
    end
    if (error || bus_write) begin
      data = '0;
    end
  endtask

  // ===========================================================================
  // Output checks, one cycle
  // ===========================================================================

  task automatic check_outputs();
    bit start_expected;
    bit boundary_expected;
    bit ref_epoch;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      start_expected = tick_now && model_state[ch] == CH_ARMED
                     && model_cfg[ch].start_time == sample_now;
      boundary_expected = 1'b0;
      if (tick_previous && model_state[ch] == CH_RUN) begin
        ref_epoch = model_cfg[ch].ref_data ? code_data_epoch[ch] : code_pilot_epoch[ch];
        boundary_expected = ref_epoch && model_epoch_count[ch] + 1 == int'(model_cfg[ch].epochs);
      end
      if (chan.start[ch] !== start_expected) begin
        fail($sformatf("channel %0d start %b, expected %b", ch, chan.start[ch], start_expected));
      end
      if (chan.boundary[ch] !== boundary_expected) begin
        fail($sformatf(
             "channel %0d boundary %b, expected %b", ch, chan.boundary[ch], boundary_expected));
      end
      if (chan.running[ch] !== (model_state[ch] == CH_RUN)) begin
        fail($sformatf(
             "channel %0d running %b in state %s", ch, chan.running[ch], model_state[ch].name()));
      end
      if (chan.cfg[ch] !== model_cfg[ch]) begin
        fail($sformatf("channel %0d configuration differs from the model", ch));
      end
      if (chan.arm[ch] !== (arm_cycle[ch] == cycle)) begin
        fail($sformatf("channel %0d arm %b, expected %b", ch, chan.arm[ch], arm_cycle[ch] == cycle
             ));
      end
      if (dump_done[ch] !== (dump_done_cycle[ch] == cycle || older_done_cycle[ch] == cycle)) begin
        fail(
            $sformatf(
            "channel %0d dump_done %b, expected %b", ch, dump_done[ch], dump_done_cycle[ch] == cycle
            ));
      end
      if (loops.req_dump[BAND][ch] !== dump_done[ch]) begin
        fail($sformatf("channel %0d req_dump differs from dump_done", ch));
      end
      if (loops.req_commit[BAND][ch] !== (req_commit_cycle[ch] == cycle)) begin
        fail($sformatf(
             "channel %0d req_commit %b, expected %b",
             ch,
             loops.req_commit[BAND][ch],
             req_commit_cycle[ch] == cycle
             ));
      end
    end

    // Commit completion and result
    if (commit.applied[BAND] !== (commit_applied_cycle == cycle)) begin
      fail($sformatf(
           "commit applied %b, expected %b", commit.applied[BAND], commit_applied_cycle == cycle));
    end
    if (commit_applied_cycle == cycle && commit.result[BAND] !== commit_result) begin
      fail($sformatf(
           "commit result %s, expected %s", commit.result[BAND].name(), commit_result.name()));
    end
    if (result_valid && commit.result[BAND] !== last_result) begin
      fail($sformatf(
           "commit result %s changed from %s before the next request",
           commit.result[BAND].name(),
           last_result.name()
           ));
    end

    // Dump read port
    if (loops.rd_valid[BAND] !== reader_valid_expected) begin
      fail($sformatf("rd_valid %b, expected %b", loops.rd_valid[BAND], reader_valid_expected));
    end else if (reader_valid_expected && loops.rd_data[BAND] !== reader_expected) begin
      fail($sformatf("dump read %h, expected %h", loops.rd_data[BAND], reader_expected));
    end
    if (loops.rd_gnt[BAND] && !loops.rd_req[BAND]) begin
      fail("dump port granted without a request");
    end

    // Latch read port
    if (latch_read_pending && latch.rd_data[BAND] !== latch_read_expected) begin
      fail($sformatf(
           "latch channel %0d word %0d read %h, expected %h",
           latch_read_channel,
           latch_read_word,
           latch.rd_data[BAND],
           latch_read_expected
           ));
    end
  endtask

  // ===========================================================================
  // Commit decisions of the model
  // ===========================================================================

  task automatic apply_commit(int ch, bit at_boundary);
    bit late;

    // latest_sample is -1 before the first tick
    late = commit_cfg.start_time < unsigned'(latest_sample + START_MARGIN);
    commit_model_pending = 1'b0;
    commit_result = (commit_mode == COMMIT_START && late) ? RESULT_START_LATE : RESULT_APPLIED;
    commit_applied_cycle = cycle + (at_boundary ? 4 : 1);
    if (ch >= NUM_CHANNELS) begin
      return;
    end

    outcome_hits[model_state[ch]][commit_mode]++;
    if (commit_mode == COMMIT_START && late) begin
      late_hits[model_state[ch]]++;
    end
    req_commit_cycle[ch] = commit_applied_cycle;
    case (commit_mode)
      COMMIT_START: begin
        if (late) begin
          model_state[ch] = CH_IDLE;
        end else begin
          model_state[ch] = CH_ARMED;
          model_cfg[ch]   = commit_cfg;
          arm_cycle[ch]   = cycle + 1;
        end
      end
      COMMIT_STOP: model_state[ch] = CH_IDLE;
      default: begin
        model_cfg[ch].pilot_weights = commit_cfg.pilot_weights;
        model_cfg[ch].data_weights = commit_cfg.data_weights;
        model_cfg[ch].early_spacing = commit_cfg.early_spacing;
        model_cfg[ch].very_early_spacing = commit_cfg.very_early_spacing;
        model_cfg[ch].epochs = commit_cfg.epochs;
        model_cfg[ch].ref_data = commit_cfg.ref_data;
        model_cfg[ch].aid_scale = commit_cfg.aid_scale;
        model_cfg[ch].loop = commit_cfg.loop;
      end
    endcase
  endtask

  // ===========================================================================
  // Model, one cycle
  // ===========================================================================

  task automatic model_cycle();
    bit ref_epoch;
    bit boundary[NUM_CHANNELS];
    bit ended[NUM_CHANNELS];
    bit ref_before[NUM_CHANNELS];
    int dumps_now;
    int x_i;
    int x_q;
    int index;

    // Starts
    if (tick_now) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (model_state[ch] == CH_ARMED && model_cfg[ch].start_time == sample_now) begin
          if (commit_model_pending && commit_channel == ch && cycle > commit_req_cycle) begin
            hits_commit_meets_start++;
          end
          model_state[ch] = CH_RUN;
          model_epoch_count[ch] = 0;
          model_since_start[ch] = 0;
          model_sat[ch] = 1'b0;
          model_first[ch] = 1'b1;
          for (int acc = 0; acc < ACCS; acc++) begin
            model_acc[ch][acc] = 0;
          end
        end
      end
    end

    // Boundaries of the sample ticked last cycle
    dumps_now = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      boundary[ch] = 1'b0;
      ended[ch] = 1'b0;
      ref_before[ch] = model_cfg[ch].ref_data;
      if (tick_previous && model_state[ch] == CH_RUN) begin
        ref_epoch = model_cfg[ch].ref_data ? code_data_epoch[ch] : code_pilot_epoch[ch];
        if (ref_epoch) begin
          model_epoch_count[ch]++;
          model_since_start[ch] = (model_since_start[ch] + 1) % 65536;
        end
        if (ref_epoch && model_epoch_count[ch] == int'(model_cfg[ch].epochs)) begin
          boundary[ch] = 1'b1;
          dumps_now++;
          model_epoch_count[ch] = 0;
          model_seq[ch] = (model_seq[ch] + 1) % 65536;
          if (dump_next_cycle[ch] >= 0) begin
            dump_older[ch] = dump_next[ch];
            older_next_cycle[ch] = dump_next_cycle[ch];
            older_time_cycle[ch] = dump_time_cycle[ch];
            older_done_cycle[ch] = dump_done_cycle[ch];
          end
          dump_next[ch][DUMP_STATUS] = '0;
          dump_next[ch][DUMP_STATUS][DST_SEQ_LSB+:SEQ_W] = SEQ_W'(model_seq[ch]);
          dump_next[ch][DUMP_STATUS][DST_EPOCHS_LSB+:EPOCHS_W] = model_cfg[ch].epochs;
          dump_next[ch][DUMP_STATUS][DST_FIRST] = model_first[ch];
          dump_next[ch][DUMP_STATUS][DST_SAT] = model_sat[ch];
          dump_next[ch][DUMP_STATUS][DST_REF_DATA] = model_cfg[ch].ref_data;
          for (int acc = 0; acc < ACCS; acc++) begin
            dump_next[ch][DUMP_VE_I+acc] = 32'(model_acc[ch][acc] >>> DUMP_SHIFT);
            model_acc[ch][acc] = 0;
          end
          dump_next[ch][DUMP_T_LO] = sample_previous[31:0];
          dump_next[ch][DUMP_T_HI] = sample_previous[63:32];
          hits_first += int'(model_first[ch]);
          hits_sat += int'(model_sat[ch]);
          model_first[ch] = 1'b0;
          model_sat[ch] = 1'b0;
          dump_finish_cycle[ch] = cycle + 1;
          dump_next_cycle[ch] = cycle + 4;
          dump_time_cycle[ch] = cycle + 3;
          dump_done_cycle[ch] = cycle + 4;
          dumps_seen++;

          // A waiting commit for this channel is applied at its boundary
          if (commit_model_pending && commit_channel == ch && cycle > commit_req_cycle) begin
            ended[ch] = commit_mode != COMMIT_UPDATE;
            dump_next[ch][DUMP_STATUS][DST_LAST] = ended[ch];
            hits_last += int'(ended[ch]);
            if (commit_req_cycle == cycle - 1) begin
              hits_boundary_tick_commit++;
            end
            apply_commit(ch, 1'b1);
          end
        end
      end
    end
    if (dumps_now > 1) begin
      hits_simultaneous_dumps++;
    end

    // Commits applied at once
    if (commit_model_pending && cycle > commit_req_cycle) begin
      if (commit_channel >= NUM_CHANNELS) begin
        apply_commit(commit_channel, 1'b0);
      end else if (model_state[commit_channel] != CH_RUN) begin
        apply_commit(commit_channel, 1'b0);
      end
    end

    // Latch of the sample ticked last cycle, after that sample's decisions
    if (latch_previous) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        latch_next[ch][LATCH_STATUS] = '0;
        latch_next[ch][LATCH_STATUS][5:4] = model_state[ch];
        latch_next[ch][LATCH_STATUS][1] = lock_code[ch];
        latch_next[ch][LATCH_STATUS][0] = lock_carrier[ch];
        for (int word = LATCH_CODE; word < LATCH_WORDS; word++) begin
          latch_next[ch][word] = '0;
        end
        if (model_state[ch] == CH_RUN) begin
          latch_next[ch][LATCH_CODE][31:16] = 16'(model_since_start[ch]);
          latch_next[ch][LATCH_CODE][13:0] = CHIP_W'(ref_before[ch] ? code_data_chip[ch]
                                                                    : code_pilot_chip[ch]);
          latch_next[ch][LATCH_FRAC] = code_frac[ch];
          latch_next[ch][LATCH_CYCLES] = code_cycles[ch];
          latch_next[ch][LATCH_PHASE] = code_phase[ch];
          if (model_cfg[ch].start_time == sample_previous && code_count[ch] == 0) begin
            hits_latch_start++;
          end
          if (ref_before[ch] ? code_data_epoch[ch] : code_pilot_epoch[ch]) begin
            hits_latch_epoch++;
          end
        end
        if (ended[ch]) begin
          hits_latch_stop++;
        end
      end
      latch_next_cycle = cycle + 1;
    end

    // Accumulation of the sample ticked last cycle
    if (tick_previous) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (model_state[ch] == CH_RUN) begin
          index = int'(code_phase[ch][31:22]);
          x_i   = level_i * carrier_cos[index] + level_q * carrier_sin[index];
          x_q   = level_q * carrier_cos[index] - level_i * carrier_sin[index];
          for (int tap = 0; tap < TAPS; tap++) begin
            model_acc[ch][2*tap] = saturate_acc(
                model_acc[ch][2*tap] + longint'(x_i * code_replica[ch][tap]), model_sat[ch]);
            model_acc[ch][2*tap+1] = saturate_acc(
                model_acc[ch][2*tap+1] + longint'(x_q * code_replica[ch][tap]), model_sat[ch]);
          end
        end
      end
    end

    // Words of a dump taken after the oscillator update
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (dump_finish_cycle[ch] == cycle) begin
        dump_next[ch][DUMP_STATUS][DST_SLEW] = nco_slew_pending[ch] || nco_slew_active[ch];
        dump_next[ch][DUMP_CARRIER] = nco_active_carrier[ch];
        dump_next[ch][DUMP_CODE] = nco_active_code[ch];
      end
    end

    if (tick_now) begin
      latest_sample = longint'(sample_now);
    end
  endtask

  // ===========================================================================
  // Visibility of registered state
  // ===========================================================================

  task automatic promote();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      // The boundary time lands a cycle ahead of the other words
      if (older_time_cycle[ch] == cycle) begin
        dump_visible[ch][DUMP_T_LO] = dump_older[ch][DUMP_T_LO];
        dump_visible[ch][DUMP_T_HI] = dump_older[ch][DUMP_T_HI];
        older_time_cycle[ch] = -1;
      end
      if (older_next_cycle[ch] == cycle) begin
        for (int word = 0; word < DUMP_WORDS; word++) begin
          if (word != DUMP_T_LO && word != DUMP_T_HI || older_time_cycle[ch] < 0) begin
            dump_visible[ch][word] = dump_older[ch][word];
          end
        end
        older_next_cycle[ch] = -1;
      end
      if (dump_time_cycle[ch] == cycle) begin
        dump_visible[ch][DUMP_T_LO] = dump_next[ch][DUMP_T_LO];
        dump_visible[ch][DUMP_T_HI] = dump_next[ch][DUMP_T_HI];
        dump_time_cycle[ch] = -1;
      end
      if (dump_next_cycle[ch] == cycle) begin
        for (int word = 0; word < DUMP_WORDS; word++) begin
          dump_visible[ch][word] = dump_next[ch][word];
        end
        dump_next_cycle[ch] = -1;
      end
      if (latch_next_cycle == cycle) begin
        for (int word = 0; word < LATCH_WORDS; word++) begin
          latch_visible[ch][word] = latch_next[ch][word];
        end
      end
    end
    if (latch_next_cycle == cycle) begin
      latch_next_cycle = -1;
    end
  endtask

  // ===========================================================================
  // Ports, one cycle
  // ===========================================================================

  // Expected window answers, taken before the model moves on
  task automatic sample_window();
    bit error;
    logic [31:0] data;
    if (bus_request && !regs.ack[BAND]) begin
      window_expected(error, data);
      bus_candidate_error.push_back(error);
      bus_candidate_data.push_back(data);
    end
  endtask

  task automatic observe_ports();
    logic [31:0] data;
    bit matched;
    bit apb_on_port;
    int latency;

    // Dump read port
    reader_valid_expected = 1'b0;
    if (loops.rd_gnt[BAND]) begin
      reader_valid_expected = 1'b1;
      reader_expected = dump_expected(int'(loops.rd_channel), int'(loops.rd_word));
      reader_request = 1'b0;
      dump_words_read++;
    end

    // APB first on the port, and the loops granted whenever APB leaves it
    apb_on_port = bus_request && bus_dump_read && cycle == bus_start_cycle;
    if (apb_on_port && loops.rd_req[BAND]) begin
      hits_contention++;
      bus_contended = 1'b1;
    end
    if (loops.rd_req[BAND] && loops.rd_gnt[BAND] !== !apb_on_port) begin
      fail($sformatf(
           "dump port grant %b with an APB dump read %s",
           loops.rd_gnt[BAND],
           apb_on_port ? "on the port" : "absent"
           ));
    end

    // Latch read port
    latch_read_pending = 1'b0;
    if (latch.rd_req) begin
      latch_read_pending  = 1'b1;
      latch_read_channel  = int'(latch.rd_channel);
      latch_read_word     = int'(latch.rd_word);
      latch_read_expected = latch_expected(latch_read_channel, latch_read_word);
      latch_words_read++;
    end

    // Window writes towards the oscillators
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (chan.ovr_carrier_wr[ch] || chan.ovr_code_wr[ch] || chan.slew_wr[ch]) begin
        if (!bus_request || !bus_write || bus_channel != ch || regs.ack[BAND]) begin
          fail($sformatf("channel %0d window write strobe without a matching access", ch));
        end else if (chan.ovr_carrier_wr[ch]) begin
          data = merge_strobes(nco_ovr_carrier[ch], bus_wdata, bus_strb);
          if (bus_kind != 1) begin
            fail("carrier override strobe for another register");
          end else if (chan.reg_wdata !== data) begin
            fail($sformatf("carrier override word %h, expected %h", chan.reg_wdata, data));
          end
          bus_strobes++;
        end else if (chan.ovr_code_wr[ch]) begin
          data = merge_strobes(nco_ovr_code[ch], bus_wdata, bus_strb);
          if (bus_kind != 2) begin
            fail("code override strobe for another register");
          end else if (chan.reg_wdata !== data) begin
            fail($sformatf("code override word %h, expected %h", chan.reg_wdata, data));
          end
          bus_strobes++;
        end else begin
          if (bus_kind != 3) begin
            fail("slew strobe for another register");
          end else if (chan.reg_wdata !== bus_wdata) begin
            fail($sformatf("slew word %h, expected %h", chan.reg_wdata, bus_wdata));
          end
          bus_strobes++;
        end
      end
    end

    // Register window response
    if (regs.ack[BAND] && !bus_request) begin
      fail("window ack without a request");
    end
    if (bus_request && regs.ack[BAND]) begin
      matched = 1'b0;
      foreach (bus_candidate_error[index]) begin
        if (regs.err[BAND] === bus_candidate_error[index]
            && (bus_write || regs.rdata[BAND] === bus_candidate_data[index])) begin
          matched = 1'b1;
        end
      end
      if (!matched) begin
        fail($sformatf(
             "window %s at %h: err %b data %h, expected err %b data %h",
             bus_write ? "write" : "read",
             bus_offset,
             regs.err[BAND],
             regs.rdata[BAND],
             bus_candidate_error[0],
             bus_candidate_data[0]
             ));
      end
      if (bus_kind != 0 && bus_strobes != int'(!regs.err[BAND])) begin
        fail($sformatf(
             "window write to channel %0d gave %0d strobes with err %b",
             bus_channel,
             bus_strobes,
             regs.err[BAND]
             ));
      end

      latency = cycle - bus_start_cycle;
      if (latency > bus_latency_max) begin
        bus_latency_max = latency;
      end
      if (bus_dump_read && bus_contended && latency > apb_dump_latency_contended) begin
        apb_dump_latency_contended = latency;
      end
      if (bus_dump_read && !bus_contended && latency > apb_dump_latency_quiet) begin
        apb_dump_latency_quiet = latency;
      end

      if (bus_kind == 3) begin
        if (!regs.err[BAND]) begin
          hits_slew_accept++;
        end else if (bus_strb != 4'hF) begin
          hits_slew_strobe_error++;
        end else if (nco_slew_pending[bus_channel]) begin
          hits_slew_pending_error++;
        end else begin
          hits_slew_size_error++;
        end
      end
      bus_request = 1'b0;
    end else if (bus_request && cycle - bus_start_cycle >= ACK_LIMIT) begin
      fail($sformatf("window access at %h not answered within %0d cycles", bus_offset, ACK_LIMIT));
      bus_request = 1'b0;
    end
  endtask

  // ===========================================================================
  // Oscillator and code stand-ins, one cycle
  // ===========================================================================

  function automatic bit bus_slew_in_flight(int ch);
    return bus_request && bus_kind == 3 && bus_channel == ch;
  endfunction

  task automatic observe_units();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (chan.start[ch]) begin
        nco_active_carrier[ch] = chan.cfg[ch].init_carrier;
        nco_active_code[ch] = '0;
        nco_pending_carrier[ch] = chan.cfg[ch].init_carrier;
        nco_pending_code[ch] = '0;
        nco_rate[ch] = chan.cfg[ch].base_rate;
        nco_slew_pending[ch] = 1'b0;
        nco_slew_active[ch] = 1'b0;
      end
      if (chan.boundary[ch]) begin
        nco_active_carrier[ch] = nco_pending_carrier[ch];
        nco_active_code[ch] = nco_pending_code[ch];
        nco_rate[ch] = $urandom;
        if (nco_slew_pending[ch] && !nco_slew_active[ch] && !bus_slew_in_flight(ch)) begin
          nco_slew_pending[ch] = 1'b0;
          nco_slew_active[ch]  = 1'b1;
          nco_slew_timer[ch]   = $urandom_range(200, 10);
        end
      end
      if (chan.ovr_carrier_wr[ch]) begin
        nco_ovr_carrier[ch] = chan.reg_wdata;
      end
      if (chan.ovr_code_wr[ch]) begin
        nco_ovr_code[ch] = chan.reg_wdata;
      end
      if (chan.slew_wr[ch]) begin
        nco_slew_command[ch] = chan.reg_wdata[SLEW_W-1:0];
        nco_slew_pending[ch] = 1'b1;
      end

      // Loop writes, slews and lock changes at random times
      if (random_traffic) begin
        if ($urandom_range(99) == 0) begin
          nco_pending_carrier[ch] = $urandom;
          nco_pending_code[ch] = $urandom;
        end
        if (nco_slew_active[ch]) begin
          nco_slew_timer[ch]--;
          if (nco_slew_timer[ch] <= 0) begin
            nco_slew_active[ch] = 1'b0;
          end
        end
        if (!nco_slew_pending[ch] && !bus_slew_in_flight(ch) && $urandom_range(999) == 0) begin
          nco_slew_command[ch] = SLEW_W'($urandom_range(255));
          nco_slew_pending[ch] = 1'b1;
        end
        if ($urandom_range(199) == 0) begin
          lock_carrier[ch] = !lock_carrier[ch];
        end
        if ($urandom_range(199) == 0) begin
          lock_code[ch] = !lock_code[ch];
        end
      end

      // Dumps queued for the loops
      if (dump_done[ch] && reader_queue.size() < 2 * NUM_CHANNELS) begin
        reader_queue.push_back(ch);
      end
    end

    // Commit completion
    if (commit.applied[BAND]) begin
      last_result  = commit_result;
      result_valid = 1'b1;
      commits_done++;
      commit_release = cycle + $urandom_range(12);
    end
  endtask

  // ===========================================================================
  // Code values
  // ===========================================================================

  // Values of the sample just ticked, as the code unit presents them
  task automatic code_values();
    bit active;
    int pilot_period;
    int data_period;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      active = chan.start[ch] || chan.running[ch];
      if (chan.start[ch]) begin
        code_count[ch] = 0;
      end else if (active) begin
        code_count[ch]++;
      end
      pilot_period = int'(chan.cfg[ch].pilot.length) * period_scale;
      data_period  = int'(chan.cfg[ch].data.length) * period_scale;
      if (active && pilot_period > 0 && data_period > 0) begin
        code_pilot_epoch[ch] = code_count[ch] > 0 && code_count[ch] % pilot_period == 0;
        code_data_epoch[ch]  = code_count[ch] > 0 && code_count[ch] % data_period == 0;
        code_pilot_chip[ch]  = code_count[ch] % pilot_period;
        code_data_chip[ch]   = code_count[ch] % data_period;
      end else begin
        code_pilot_epoch[ch] = 1'($urandom_range(1));
        code_data_epoch[ch]  = 1'($urandom_range(1));
        code_pilot_chip[ch]  = $urandom_range(16383);
        code_data_chip[ch]   = $urandom_range(16383);
      end
      code_frac[ch]   = $urandom;
      code_phase[ch]  = $urandom;
      code_cycles[ch] = $urandom;
      for (int tap = 0; tap < TAPS; tap++) begin
        code_replica[ch][tap] = int'($urandom_range(48)) - 24;
      end
      if (saturation_run) begin
        code_phase[ch][31:22] = 10'(SATURATION_PHASE);
        for (int tap = 0; tap < TAPS; tap++) begin
          code_replica[ch][tap] = (tap % 2 == 0) ? 24 : -24;
        end
      end
    end
  endtask

  // What the next sample brings for a channel: 1 start, 2 reference epoch,
  // 3 boundary, 4 boundary that ends the assignment
  function automatic int next_event(int ch);
    int count;
    bit ref_epoch;
    if (model_state[ch] == CH_ARMED && model_cfg[ch].start_time == sample_next) begin
      return 1;
    end
    if (model_state[ch] == CH_RUN) begin
      count = code_count[ch] + 1;
      ref_epoch = count % (ref_length(model_cfg[ch]) * period_scale) == 0;
      if (ref_epoch && model_epoch_count[ch] + 1 == int'(model_cfg[ch].epochs)) begin
        if (commit_model_pending && commit_channel == ch && commit_mode != COMMIT_UPDATE) begin
          return 4;
        end
        return 3;
      end
      if (ref_epoch) begin
        return 2;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Commit and register stimulus
  // ===========================================================================

  task automatic start_commit(int ch, dwk_commit_mode_e mode, dwk_chan_cfg_t cfg);
    commit_busy = 1'b1;
    commit_model_pending = 1'b1;
    commit_req_cycle = cycle + 1;
    commit_channel = ch;
    commit_mode = mode;
    commit_cfg = cfg;
    commit_release = cycle + 1_000_000_000;
    result_valid = 1'b0;
    commit.req[BAND] <= 1'b1;
    commit.channel[BAND] <= CHANNEL_W'(ch);
    commit.mode[BAND] <= mode;
    commit.cfg[BAND] <= cfg;
  endtask

  task automatic random_commit();
    int ch;
    int choice;
    longint signed offset;
    dwk_commit_mode_e mode;
    ch = $urandom_range(CHANNELS - 1);
    if (ch >= NUM_CHANNELS && $urandom_range(3) != 0) begin
      ch = $urandom_range(NUM_CHANNELS - 1);
    end
    choice = $urandom_range(99);
    mode   = choice < 40 ? COMMIT_START : choice < 75 ? COMMIT_UPDATE : COMMIT_STOP;
    if ($urandom_range(99) < 15) begin
      offset = longint'($urandom_range(17)) - 2;
    end else begin
      offset = longint'($urandom_range(120, 16));
    end
    start_commit(ch, mode, random_cfg(unsigned'(latest_sample + offset)));
  endtask

  task automatic random_access();
    int choice;
    int ch;
    int word;
    logic [13:0] offset;
    bus_write = 1'($urandom_range(1));
    bus_wdata = $urandom;
    bus_strb  = $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
    bus_kind  = 0;
    ch        = $urandom_range(NUM_CHANNELS - 1);
    choice    = $urandom_range(99);
    if (choice < 30) begin
      word = $urandom_range(DUMP_WORDS - 1);
      bus_write = $urandom_range(9) == 0;
      offset = BAND_DUMP + 14'(DUMP_STRIDE * ch) + 14'(4 * word);
    end else if (choice < 36) begin
      if ($urandom_range(1) == 0) begin
        word = $urandom_range(31, DUMP_WORDS);
      end else begin
        ch   = $urandom_range(31, NUM_CHANNELS);
        word = $urandom_range(DUMP_WORDS - 1);
      end
      offset = BAND_DUMP + 14'(DUMP_STRIDE * ch) + 14'(4 * word);
      hits_dump_bad++;
    end else if (choice < 80) begin
      word   = $urandom_range(5);
      offset = BAND_CHANNEL + 14'(CHANNEL_STRIDE * ch) + 14'(4 * word);
      if (bus_write && (word == 0 || word == 4 || word == 5)) begin
        hits_read_only_error++;
      end
      if (bus_write && (word == 1 || word == 2) && bus_strb != 4'hF) begin
        hits_partial_strobe++;
      end
      if (bus_write && word == 1) begin
        bus_kind = 1;
      end else if (bus_write && word == 2) begin
        bus_kind = 2;
      end else if (bus_write && word == 3) begin
        bus_kind = 3;
        if ($urandom_range(1) == 0) begin
          bus_wdata = $urandom_range(1) != 0 ? $urandom_range(4000) : -$urandom_range(4000);
        end
      end
    end else if (choice < 92) begin
      word   = $urandom_range(15, 6);
      offset = BAND_CHANNEL + 14'(CHANNEL_STRIDE * ch) + 14'(4 * word);
      hits_unknown_error++;
    end else if (choice < 96) begin
      ch     = $urandom_range(31, NUM_CHANNELS);
      offset = BAND_CHANNEL + 14'(CHANNEL_STRIDE * ch) + 14'(4 * $urandom_range(5));
      hits_unknown_error++;
    end else begin
      offset = 14'($urandom_range(16'h07FF)) | (14'($urandom_range(1)) << 13);
      hits_unknown_error++;
    end
    bus_offset = offset;
    bus_channel = ch;
    bus_dump_read = !bus_write && offset[13:12] == 2'b01 && ch < NUM_CHANNELS
                  && int'(offset[6:2]) < DUMP_WORDS;
    bus_request = 1'b1;
    bus_start_cycle = cycle + 1;
    bus_strobes = 0;
    bus_contended = 1'b0;
    bus_candidate_error.delete();
    bus_candidate_data.delete();
    regs.req[BAND] <= 1'b1;
    regs.write <= bus_write;
    regs.addr <= ADDR_BAND + APB_ADDR_W'(BAND) * BAND_STRIDE + APB_ADDR_W'(offset);
    regs.wdata <= bus_wdata;
    regs.strb <= bus_strb;
  endtask

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================

  task automatic drive_next();
    bit send;
    int event_kind;
    int ticks_ahead;

    // Reset
    if (reset_hold > 0) begin
      reset_hold--;
      rst_next = 1'b0;
    end else if (reset_request) begin
      reset_request = 1'b0;
      reset_hold = $urandom_range(3);
      rst_next = 1'b0;
      hits_reset++;
    end else begin
      rst_next = 1'b1;
    end
    rst_n <= rst_next;

    // Tick, and a latch epoch riding on it
    tick_upcoming  = 1'b0;
    latch_upcoming = 1'b0;
    cycles_since_tick++;
    if (rst_next && cycles_since_tick >= planned_gap) begin
      tick_upcoming = 1'b1;
      cycles_since_tick = 0;
      planned_gap = $urandom_range(99) < 85 ? 3 : $urandom_range(7, 4);
      samples_since_latch++;
      if (latch_trigger != 0 && latch_reads_left == 0 && latch_next_cycle < 0) begin
        event_kind = next_event(latch_channel);
        if (latch_trigger == 1 && longint'(sample_next) == latch_at_sample
            || latch_trigger > 1 && event_kind >= latch_trigger) begin
          latch_upcoming = 1'b1;
          latch_trigger  = 0;
        end
      end else if (random_traffic && samples_since_latch > 30 && latch_reads_left == 0
                   && latch_next_cycle < 0) begin
        event_kind = 0;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (next_event(ch) != 0) begin
            event_kind = next_event(ch);
          end
        end
        latch_upcoming = event_kind != 0 && $urandom_range(3) == 0 || $urandom_range(60) == 0;
      end
      if (latch_upcoming) begin
        samples_since_latch = 0;
      end
    end

    time_bus.tick  <= tick_upcoming;
    time_bus.phase <= '0;
    if (tick_upcoming) begin
      level_i = saturation_run ? 15 : random_level();
      level_q = saturation_run ? 15 : random_level();
      time_bus.t_now <= sample_next;
      for (int band = 0; band < NUM_BANDS; band++) begin
        time_bus.sample_i[band] <= SAMPLE_W'(band == BAND ? level_i : random_level());
        time_bus.sample_q[band] <= SAMPLE_W'(band == BAND ? level_q : random_level());
      end
    end else begin
      time_bus.t_now <= {$urandom, $urandom};
      for (int band = 0; band < NUM_BANDS; band++) begin
        time_bus.sample_i[band] <= SAMPLE_W'(random_level());
        time_bus.sample_q[band] <= SAMPLE_W'(random_level());
      end
    end
    latch.epoch <= latch_upcoming;

    // Code values from the cycle after a tick, replicas from the cycle after that
    if (tick_now) begin
      code_values();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        chan.pilot_epoch[ch] <= code_pilot_epoch[ch];
        chan.data_epoch[ch] <= code_data_epoch[ch];
        chan.pilot_chip[ch] <= CHIP_W'(code_pilot_chip[ch]);
        chan.data_chip[ch] <= CHIP_W'(code_data_chip[ch]);
        chan.code_frac[ch] <= code_frac[ch];
        chan.carrier_phase[ch] <= code_phase[ch];
        chan.carrier_cycles[ch] <= code_cycles[ch];
      end
    end
    if (tick_previous) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          chan.replica[ch][tap] <= REPLICA_W'(code_replica[ch][tap]);
        end
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      chan.active_carrier[ch] <= nco_active_carrier[ch];
      chan.active_code[ch] <= nco_active_code[ch];
      chan.active_rate[ch] <= nco_rate[ch];
      chan.ovr_carrier[ch] <= nco_ovr_carrier[ch];
      chan.ovr_code[ch] <= nco_ovr_code[ch];
      chan.slew_command[ch] <= nco_slew_command[ch];
      chan.slew_pending[ch] <= nco_slew_pending[ch];
      chan.slew_active[ch] <= nco_slew_active[ch];
      chan.chip_advance[ch] <= 1'b0;
      loops.carrier_lock[BAND][ch] <= lock_carrier[ch];
      loops.code_lock[BAND][ch] <= lock_code[ch];
    end

    // Commit requests
    commit.req[BAND] <= 1'b0;
    if (commit_busy && !commit_model_pending && commit_applied_cycle < cycle
        && cycle >= commit_release) begin
      commit_busy = 1'b0;
    end
    if (!commit_busy && rst_next) begin
      if (directed_commit) begin
        ticks_ahead = tick_upcoming ? 0 : planned_gap - cycles_since_tick;
        case (directed_timing)
          TIMING_BOUNDARY_TICK: send = tick_upcoming && next_event(directed_channel) >= 3;
          TIMING_AFTER_BOUNDARY: send = tick_previous && chan.boundary[directed_channel];
          TIMING_ON_START: send = ticks_ahead == 1 && next_event(directed_channel) == 1;
          TIMING_BEFORE_START: send = ticks_ahead == 2 && next_event(directed_channel) == 1;
          default: send = 1'b1;
        endcase
        if (send) begin
          directed_commit = 1'b0;
          if (directed_offset >= 0) begin
            directed_cfg.start_time = unsigned'((tick_upcoming ? longint'(sample_next) : latest_sample)
                                          + directed_offset);
          end
          start_commit(directed_channel, directed_mode, directed_cfg);
        end
      end else if (commit_first_after_reset) begin
        commit_first_after_reset = 1'b0;
        hits_first_access++;
        start_commit(0, COMMIT_START, random_cfg(unsigned'(latest_sample + START_MARGIN)));
      end else if (random_commits && $urandom_range(40) == 0) begin
        random_commit();
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (band != BAND) begin
        commit.req[band] <= 1'($urandom_range(1));
        commit.channel[band] <= CHANNEL_W'($urandom);
        commit.mode[band] <= dwk_commit_mode_e'($urandom_range(2));
      end
    end

    // Loops reading dumps, the status word first
    if (!reader_request && rst_next) begin
      if (reader_words_left == 0 && reader_queue.size() > 0) begin
        reader_channel = reader_queue.pop_front();
        reader_words_left = DUMP_WORDS;
      end
      if (reader_words_left > 0 && $urandom_range(5) != 0) begin
        reader_word = DUMP_WORDS - reader_words_left;
        reader_words_left--;
        reader_request = 1'b1;
      end else if (reader_words_left == 0 && (reader_first_after_reset
                                              || random_traffic && $urandom_range(
              30
          ) == 0)) begin
        reader_first_after_reset = 1'b0;
        reader_channel = $urandom_range(15);
        reader_word = $urandom_range(31);
        reader_request = 1'b1;
      end
    end
    loops.rd_req[BAND] <= reader_request;
    loops.rd_channel <= reader_request ? CHANNEL_W'(reader_channel) : CHANNEL_W'($urandom);
    loops.rd_word <= reader_request ? DUMP_WORD_W'(reader_word) : DUMP_WORD_W'($urandom);
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (band != BAND) begin
        loops.rd_req[band] <= 1'($urandom_range(1));
      end
    end

    // Loop slews of other bands only, which the band must ignore
    loops.wr_req <= NUM_BANDS'($urandom) & ~(NUM_BANDS'(1) << BAND);
    loops.wr_channel <= CHANNEL_W'($urandom);
    loops.wr_slew_en <= 1'($urandom_range(1));

    // Latch reads once a latch has landed
    if (latch_previous) begin
      latch_reads_left = NUM_CHANNELS * LATCH_WORDS;
    end
    latch.rd_req <= 1'b0;
    latch.rd_channel <= CHANNEL_W'($urandom);
    latch.rd_word <= LATCH_WORD_W'($urandom);
    if (rst_next && latch_next_cycle < 0 && !latch_previous) begin
      if (latch_reads_left > 0 && $urandom_range(3) != 0) begin
        latch_reads_left--;
        latch.rd_req <= 1'b1;
        latch.rd_channel <= CHANNEL_W'(latch_reads_left / LATCH_WORDS);
        latch.rd_word <= LATCH_WORD_W'(latch_reads_left % LATCH_WORDS);
      end else if (latch_first_after_reset || random_traffic && $urandom_range(40) == 0) begin
        latch_first_after_reset = 1'b0;
        latch.rd_req <= 1'b1;
      end
    end

    // Register window
    if (bus_request) begin
      regs.req[BAND] <= 1'b1;
    end else if (rst_next && (bus_first_after_reset || random_traffic && $urandom_range(
            4
        ) == 0)) begin
      if (bus_first_after_reset) begin
        hits_first_access++;
      end
      bus_first_after_reset = 1'b0;
      random_access();
    end else begin
      regs.req[BAND] <= 1'b0;
      regs.write <= 1'($urandom_range(1));
      regs.addr <= APB_ADDR_W'($urandom);
      regs.wdata <= $urandom;
      regs.strb <= 4'($urandom);
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (band != BAND) begin
        regs.req[band] <= !bus_request && $urandom_range(1) != 0;
      end
    end

    // Requests during reset are junk, and nothing is in flight after it
    if (!rst_next) begin
      commit.req[BAND] <= 1'($urandom_range(1));
      regs.req[BAND] <= 1'($urandom_range(1));
      loops.rd_req[BAND] <= 1'($urandom_range(1));
      latch.rd_req <= 1'($urandom_range(1));
    end
  endtask

  // ===========================================================================
  // World process
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (chan.start[ch] || chan.boundary[ch] || chan.ovr_carrier_wr[ch] || chan.ovr_code_wr[ch]
            || chan.slew_wr[ch]) begin
          fail($sformatf("channel %0d strobe during reset", ch));
        end
      end
      if (loops.rd_gnt[BAND]) begin
        fail("dump port granted during reset");
      end
      reset_world();
      tick_now  = 1'b0;
      latch_now = 1'b0;
    end else begin
      promote();
      check_outputs();
      sample_window();
      model_cycle();
      observe_ports();
      observe_units();
    end
    drive_next();

    tick_previous  = tick_now;
    latch_previous = latch_now;
    if (tick_now) begin
      sample_previous = sample_now;
    end
    tick_now  = tick_upcoming;
    latch_now = latch_upcoming;
    if (tick_upcoming) begin
      sample_now = sample_next;
      sample_next++;
      first_tick_done = 1'b1;
    end

    cycle++;
    if (cycle >= int'(cycle_limit)) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Directed sequence
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_samples(int count);
    longint signed target;
    target = latest_sample + count;
    while (latest_sample < target) begin
      @(negedge clk);
    end
  endtask

  task automatic commit_now(int ch, dwk_commit_mode_e mode, dwk_chan_cfg_t cfg,
                            int timing = TIMING_ANY, longint signed offset = -1);
    int done_before;
    while (commit_busy || directed_commit) begin
      @(negedge clk);
    end
    done_before = commits_done;
    directed_channel = ch;
    directed_mode = mode;
    directed_cfg = cfg;
    directed_timing = timing;
    directed_offset = offset;
    directed_commit = 1'b1;
    while (commits_done == done_before) begin
      @(negedge clk);
    end
  endtask

  task automatic expect_outcome(string row, int ch, dwk_chan_state_e state,
                                dwk_commit_result_e result);
    if (model_state[ch] != state || last_result != result) begin
      fail($sformatf(
           "%s: channel %0d %s with %s, expected %s with %s",
           row,
           ch,
           model_state[ch].name(),
           last_result.name(),
           state.name(),
           result.name()
           ));
    end
  endtask

  task automatic wait_state(int ch, dwk_chan_state_e state);
    while (model_state[ch] != state) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_dumps(int ch, int count);
    int target;
    target = (model_seq[ch] + count) % 65536;
    while (model_seq[ch] != target) begin
      @(negedge clk);
    end
  endtask

  function automatic longint unsigned ahead(int samples);
    return unsigned'(latest_sample + samples);
  endfunction

  task automatic require(string name, int hits);
    if (hits == 0) begin
      fail($sformatf("never covered: %s", name));
    end
  endtask

  task automatic run_outcome_table();
    dwk_chan_cfg_t cfg;

    // IDLE channel
    commit_now(0, COMMIT_UPDATE, random_cfg(ahead(400)));
    expect_outcome("IDLE update", 0, CH_IDLE, RESULT_APPLIED);
    commit_now(0, COMMIT_STOP, random_cfg(ahead(400)));
    expect_outcome("IDLE stop", 0, CH_IDLE, RESULT_APPLIED);
    commit_now(0, COMMIT_START, random_cfg(0), TIMING_ANY, START_MARGIN - 1);
    expect_outcome("IDLE start one sample late", 0, CH_IDLE, RESULT_START_LATE);
    commit_now(0, COMMIT_START, random_cfg(0), TIMING_ANY, START_MARGIN);
    expect_outcome("IDLE start at the margin", 0, CH_ARMED, RESULT_APPLIED);
    commit_now(0, COMMIT_STOP, random_cfg(0));
    commit_now(0, COMMIT_START, random_cfg(ahead(3)));
    expect_outcome("IDLE start late", 0, CH_IDLE, RESULT_START_LATE);
    commit_now(0, COMMIT_START, random_cfg(ahead(400)));
    expect_outcome("IDLE start", 0, CH_ARMED, RESULT_APPLIED);

    // ARMED channel
    commit_now(0, COMMIT_UPDATE, random_cfg(ahead(20)));
    expect_outcome("ARMED update", 0, CH_ARMED, RESULT_APPLIED);
    commit_now(0, COMMIT_START, random_cfg(ahead(500)));
    expect_outcome("ARMED start", 0, CH_ARMED, RESULT_APPLIED);
    commit_now(0, COMMIT_START, random_cfg(0), TIMING_ANY, START_MARGIN - 1);
    expect_outcome("ARMED start one sample late", 0, CH_IDLE, RESULT_START_LATE);
    commit_now(0, COMMIT_START, random_cfg(ahead(500)));
    commit_now(0, COMMIT_START, random_cfg(ahead(2)));
    expect_outcome("ARMED start late", 0, CH_IDLE, RESULT_START_LATE);

    // A new start decided one cycle before the old start tick replaces it
    commit_now(0, COMMIT_START, random_cfg(ahead(30)));
    commit_now(0, COMMIT_START, random_cfg(ahead(400)), TIMING_BEFORE_START);
    expect_outcome("ARMED start just before the old start", 0, CH_ARMED, RESULT_APPLIED);

    // A stop that meets the start tick waits for the first boundary
    commit_now(0, COMMIT_START, random_cfg(ahead(30)));
    commit_now(0, COMMIT_STOP, random_cfg(0), TIMING_ON_START);
    expect_outcome("stop on the start tick", 0, CH_IDLE, RESULT_APPLIED);
    require("commit meeting a start", hits_commit_meets_start);
    commit_now(0, COMMIT_START, random_cfg(ahead(300)));
    commit_now(0, COMMIT_STOP, random_cfg(ahead(300)));
    expect_outcome("ARMED stop", 0, CH_IDLE, RESULT_APPLIED);

    // Running channel, with a neighbour started on the same sample
    cfg = random_cfg(ahead(40));
    commit_now(0, COMMIT_START, cfg);
    if (NUM_CHANNELS > 1) begin
      commit_now(1, COMMIT_START, cfg);
    end
    wait_state(0, CH_RUN);
    wait_dumps(0, 2);
    commit_now(0, COMMIT_UPDATE, random_cfg(ahead(40)));
    expect_outcome("RUN update", 0, CH_RUN, RESULT_APPLIED);
    wait_dumps(0, 1);
    commit_now(0, COMMIT_START, random_cfg(ahead(400)));
    expect_outcome("RUN start", 0, CH_ARMED, RESULT_APPLIED);
    wait_state(0, CH_RUN);
    wait_dumps(0, 1);
    commit_now(0, COMMIT_START, random_cfg(0));
    expect_outcome("RUN start late", 0, CH_IDLE, RESULT_START_LATE);
    commit_now(0, COMMIT_START, random_cfg(ahead(30)));
    wait_state(0, CH_RUN);
    commit_now(0, COMMIT_STOP, random_cfg(0));
    expect_outcome("RUN stop", 0, CH_IDLE, RESULT_APPLIED);

    // A commit in the tick cycle of a boundary, and one in the cycle after
    if (NUM_CHANNELS > 1) begin
      commit_now(1, COMMIT_UPDATE, random_cfg(0), TIMING_BOUNDARY_TICK);
      expect_outcome("update on the boundary tick", 1, CH_RUN, RESULT_APPLIED);
      commit_now(1, COMMIT_UPDATE, random_cfg(0), TIMING_AFTER_BOUNDARY);
      expect_outcome("update after the boundary tick", 1, CH_RUN, RESULT_APPLIED);
      commit_now(1, COMMIT_STOP, random_cfg(0), TIMING_BOUNDARY_TICK);
      expect_outcome("stop on the boundary tick", 1, CH_IDLE, RESULT_APPLIED);
    end
  endtask

  task automatic run_latch_corners();
    dwk_chan_cfg_t cfg;
    int ch;
    ch  = NUM_CHANNELS - 1;

    // Start sample
    cfg = random_cfg(ahead(40));
    commit_now(ch, COMMIT_START, cfg);
    latch_channel   = ch;
    latch_at_sample = longint'(cfg.start_time);
    latch_trigger   = 1;
    wait_state(ch, CH_RUN);
    wait_samples(2);

    // Reference epoch of the channel
    latch_trigger = 2;
    while (latch_trigger != 0) begin
      @(negedge clk);
    end
    wait_samples(2);

    // Stop at a boundary, once the earlier latch has been read. The stop can
    // land on the very next boundary, before the trigger sees it pending, so
    // the attempt is repeated.
    for (int attempt = 0; attempt < 8 && hits_latch_stop == 0; attempt++) begin
      commit_now(ch, COMMIT_STOP, random_cfg(0));
      wait_samples(2);
      cfg = random_cfg(ahead(20));
      commit_now(ch, COMMIT_START, cfg);
      wait_state(ch, CH_RUN);
      while (latch_reads_left != 0 || latch_next_cycle >= 0) begin
        @(negedge clk);
      end
      latch_trigger = 4;
      commit_now(ch, COMMIT_STOP, random_cfg(0));
      wait_samples(4);
      latch_trigger = 0;
    end
    require("latch on a stop boundary", hits_latch_stop);
  endtask

  task automatic run_saturation();
    dwk_chan_cfg_t cfg;
    int words_before;
    cfg = random_cfg(ahead(400));
    cfg.pilot.length = CHIP_W'(SATURATION_LENGTH);
    cfg.data.length = CHIP_W'(SATURATION_LENGTH);
    cfg.epochs = EPOCHS_W'(20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      commit_now(ch, COMMIT_START, cfg);
    end
    wait_state(0, CH_RUN);
    wait_dumps(0, 1);
    words_before = dump_words_read;
    for (int wait_count = 0; wait_count < 4000; wait_count++) begin
      if (dump_words_read - words_before >= NUM_CHANNELS * DUMP_WORDS) begin
        break;
      end
      @(negedge clk);
    end
    if (dump_visible[0][DUMP_VE_I] != 32'h7FFF_FFFF || dump_visible[0][DUMP_E_I] != 32'h8000_0000
        || !dump_visible[0][DUMP_STATUS][DST_SAT]) begin
      fail($sformatf(
           "saturated dump shows VE_I %h, E_I %h, status %h",
           dump_visible[0][DUMP_VE_I],
           dump_visible[0][DUMP_E_I],
           dump_visible[0][DUMP_STATUS]
           ));
    end
    if (dump_words_read - words_before < NUM_CHANNELS * DUMP_WORDS) begin
      fail("saturated dumps not read back");
    end
  endtask

  initial begin
    time_bus.tick = 1'b0;
    chan.carrier_phase = '0;
    chan.replica = '0;
    commit.req = '0;
    regs.req = '0;
    loops.rd_req = '0;
    loops.wr_req = '0;
    loops.wr_channel = '0;
    loops.wr_slew_en = 1'b0;
    latch.epoch = 1'b0;
    latch.rd_req = 1'b0;
    void'($value$plusargs("cycles=%d", random_cycles));
    void'($value$plusargs("limit=%d", cycle_limit));
    saturation_run  = $test$plusargs("saturation");
    latch_at_sample = -1;
    if (saturation_run) begin
      period_scale = SATURATION_SCALE;
      cycle_limit  = 3_000_000;
    end

    wait_cycles(40);
    if (saturation_run) begin
      run_saturation();
      require("saturated dump", hits_sat);
    end else begin
      random_traffic = 1'b1;
      run_outcome_table();
      run_latch_corners();

      // Random traffic with one reset in the middle
      random_commits = 1'b1;
      wait_cycles(random_cycles / 2);
      reset_request = 1'b1;
      wait_cycles(random_cycles / 2);
      random_commits = 1'b0;
      wait_cycles(400);

      // Coverage of the outcome table and the corners
      for (int state = 0; state < 3; state++) begin
        for (int mode = 0; mode < 3; mode++) begin
          require($sformatf("commit %s on %s", dwk_commit_mode_e'(mode), dwk_chan_state_e'(state)),
                  outcome_hits[state][mode]);
        end
        require($sformatf("late start on %s", dwk_chan_state_e'(state)), late_hits[state]);
      end
      require("first dump", hits_first);
      require("last dump", hits_last);
      require("latch on a start sample", hits_latch_start);
      require("latch on a reference epoch", hits_latch_epoch);
      require("APB dump read against the loops", hits_contention);
      require("slew refused for its strobes", hits_slew_strobe_error);
      require("slew refused while pending", hits_slew_pending_error);
      require("slew refused for its size", hits_slew_size_error);
      require("slew accepted", hits_slew_accept);
      require("override written with partial strobes", hits_partial_strobe);
      require("write to a read-only word", hits_read_only_error);
      require("unknown offset", hits_unknown_error);
      require("dump window outside the dumps", hits_dump_bad);
      require("reset in traffic", hits_reset);
      require("access in the first cycle after reset", hits_first_access);
      require("commit in a boundary tick cycle", hits_boundary_tick_commit);
      if (NUM_CHANNELS > 1) begin
        require("dumps of two channels on one sample", hits_simultaneous_dumps);
      end
      if (apb_dump_latency_contended > apb_dump_latency_quiet) begin
        fail($sformatf(
             "APB dump reads take %0d cycles against the loops, %0d alone",
             apb_dump_latency_contended,
             apb_dump_latency_quiet
             ));
      end
    end

    $display("dumps %0d, dump words read %0d, latch words read %0d, commits %0d", dumps_seen,
             dump_words_read, latch_words_read, commits_done);
    $display("window latency at most %0d cycles, APB dump read %0d alone and %0d contended",
             bus_latency_max, apb_dump_latency_quiet, apb_dump_latency_contended);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
