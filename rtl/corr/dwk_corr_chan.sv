// =============================================================================
// dwk_corr_chan.sv : one correlator channel with its control and dumps
// =============================================================================

module dwk_corr_chan
  import dwk_pkg::*;
#(
    localparam int STEPS = 3
) (
    input logic clk,
    input logic rst_n,

    // Sample timing
    input logic                       tick,
    input logic                       tick_d1,
    input logic        [   STEPS-1:0] step,
    input logic        [  TIME_W-1:0] sample_time,
    input logic        [  TIME_W-1:0] next_time,
    input logic signed [SAMPLE_W-1:0] sample_i,
    input logic signed [SAMPLE_W-1:0] sample_q,

    // Commit
    input  logic             commit_select,
    input  dwk_commit_mode_e commit_mode,
    input  dwk_chan_cfg_t    commit_cfg,
    input  logic             commit_late,
    output logic             commit_decide,
    output logic             commit_done,

    // Channel control
    output dwk_chan_state_e state,
    output logic            start,
    output logic            boundary,
    output logic            running,
    output logic            arm,
    output dwk_chan_cfg_t   cfg,

    // Oscillator and code state
    input logic [FRAC_W-1:0]                code_frac,
    input logic [      31:0]                carrier_phase,
    input logic [      31:0]                carrier_cycles,
    input logic [      31:0]                active_carrier,
    input logic [      31:0]                active_code,
    input logic                             slew_busy,
    input logic [  TAPS-1:0][REPLICA_W-1:0] replica,
    input logic                             pilot_epoch,
    input logic                             data_epoch,
    input logic [CHIP_W-1:0]                pilot_chip,
    input logic [CHIP_W-1:0]                data_chip,
    input logic                             carrier_lock,
    input logic                             code_lock,

    // Dump
    output logic                   dump_done,
    output logic [      SEQ_W-1:0] seq,
    input  logic [DUMP_WORD_W-1:0] dump_word,
    output logic [           31:0] dump_data,

    // Measurement latch
    input  logic                    latch_capture,
    input  logic [LATCH_WORD_W-1:0] latch_word,
    output logic [            31:0] latch_data,

    // Checker view
    output logic accumulate
);

  localparam int ACCS = 2 * TAPS;
  localparam int EPOCH_COUNT_W = 16;

  // ===========================================================================
  // Channel state
  // ===========================================================================

  dwk_chan_state_e state_next;
  logic start_due;
  logic ref_epoch;
  logic epoch_seen;
  logic epochs_done;
  logic epochs_last;
  logic [EPOCHS_W-1:0] epoch_count;
  logic [EPOCH_COUNT_W-1:0] epochs_since_start;
  logic commit_now;
  logic commit_at_boundary;
  logic load_start;
  logic load_update;

  assign running = state == CH_RUN;
  assign start = rst_n && tick && state == CH_ARMED && start_due;

  // Boundary on the K-th reference epoch of the integration
  assign ref_epoch = cfg.ref_data ? data_epoch : pilot_epoch;
  assign epoch_seen = rst_n && tick_d1 && running && ref_epoch;
  assign epochs_done = {1'b0, epoch_count} + 1'b1 == {1'b0, cfg.epochs};
  assign boundary = epoch_seen && epochs_last;

  // A channel in its start cycle already counts as running
  assign commit_now = commit_select && state != CH_RUN && !start;
  assign commit_at_boundary = commit_select && boundary;
  assign commit_decide = commit_now || commit_at_boundary;
  assign load_start = commit_decide && commit_mode == COMMIT_START && !commit_late;
  assign load_update = commit_decide && commit_mode == COMMIT_UPDATE;

  always_comb begin
    state_next = state;
    if (start) begin
      state_next = CH_RUN;
    end
    if (commit_decide) begin
      if (commit_mode == COMMIT_START) begin
        state_next = commit_late ? CH_IDLE : CH_ARMED;
      end else if (commit_mode == COMMIT_STOP) begin
        state_next = CH_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CH_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // The compare is registered between ticks, so the start pulse is shallow.
  // It is cleared while a new start time loads, which is always at least
  // START_MARGIN samples ahead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_due <= 1'b0;
    end else begin
      start_due <= !load_start && cfg.start_time == next_time;
    end
  end

  // The epoch compare is registered a cycle ahead, so the boundary that
  // selects the NCO step comes straight from registers. The count and K
  // never change in the cycle before a reference epoch, and the count is
  // already zero at a start because a channel only leaves RUN at a boundary.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epochs_last <= 1'b0;
    end else begin
      epochs_last <= epochs_done;
    end
  end

  // Epoch counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count        <= '0;
      epochs_since_start <= '0;
    end else if (start) begin
      epoch_count        <= '0;
      epochs_since_start <= '0;
    end else if (epoch_seen) begin
      epoch_count        <= boundary ? '0 : epoch_count + 1'b1;
      epochs_since_start <= epochs_since_start + 1'b1;
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // An update loads the running fields only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (load_start) begin
      cfg <= commit_cfg;
    end else if (load_update) begin
      cfg.pilot_weights      <= commit_cfg.pilot_weights;
      cfg.data_weights       <= commit_cfg.data_weights;
      cfg.early_spacing      <= commit_cfg.early_spacing;
      cfg.very_early_spacing <= commit_cfg.very_early_spacing;
      cfg.epochs             <= commit_cfg.epochs;
      cfg.ref_data           <= commit_cfg.ref_data;
      cfg.aid_scale          <= commit_cfg.aid_scale;
      cfg.loop               <= commit_cfg.loop;
    end
  end

  // Commit completion: at once, or with the dump of the boundary
  logic applied_now;
  logic applied_at_boundary;
  logic applied_at_boundary_d1;
  logic applied_at_boundary_d2;
  logic applied_at_boundary_d3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm                    <= 1'b0;
      applied_now            <= 1'b0;
      applied_at_boundary    <= 1'b0;
      applied_at_boundary_d1 <= 1'b0;
      applied_at_boundary_d2 <= 1'b0;
      applied_at_boundary_d3 <= 1'b0;
    end else begin
      arm                    <= load_start;
      applied_now            <= commit_now;
      applied_at_boundary    <= commit_at_boundary;
      applied_at_boundary_d1 <= applied_at_boundary;
      applied_at_boundary_d2 <= applied_at_boundary_d1;
      applied_at_boundary_d3 <= applied_at_boundary_d2;
    end
  end

  assign commit_done = applied_now || applied_at_boundary_d3;

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  logic [ACCS-1:0][ACC_W-1:0] acc;
  logic sat;
  logic [STEPS-1:0] written;
  logic dump_wait;
  logic dump_time_take;
  logic dump_copy;

  // Decided on the sample's first cycle, after any stop at its boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulate <= 1'b0;
    end else if (tick_d1) begin
      accumulate <= state_next == CH_RUN;
    end
  end

  // The replicas of a sample hold from the second to the fourth cycle after
  // its tick, where its steps pick them, and the adds follow two cycles
  // later. The last add of the previous sample can meet the third cycle after
  // a boundary tick, so the accumulators clear at the end of the fourth
  // cycle, after the copy has read them.
  dwk_corr_acc u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .wipe_load    (step[0]),
      .phase_index  (carrier_phase[31-:CARRIER_INDEX_W]),
      .sample_i     (sample_i),
      .sample_q     (sample_q),
      .step         (step),
      .accumulate   (accumulate),
      .clear_request(start || dump_time_take),
      .replica      (replica),
      .acc          (acc),
      .sat          (sat),
      .written      (written)
  );

  // ===========================================================================
  // Dump
  // ===========================================================================

  logic first;
  logic dump_slew;
  logic dump_last;
  logic dump_ref_data;
  logic [EPOCHS_W-1:0] dump_epochs;
  logic [31:0] dump_status;
  logic [ACCS-1:0][31:0] dump_acc;
  logic [TIME_W-1:0] dump_time;
  logic [31:0] dump_carrier;
  logic [31:0] dump_code;

  // Fields of the ending integration, taken before the boundary updates them.
  // SLEW is sampled in the second cycle after the tick and the boundary time
  // in the third, the last one before the next tick. The copy reads the
  // accumulators in the fourth cycle, once the last add of the previous
  // sample has landed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_wait      <= 1'b0;
      dump_time_take <= 1'b0;
      dump_copy      <= 1'b0;
      dump_slew      <= 1'b0;
      dump_last      <= 1'b0;
      dump_ref_data  <= 1'b0;
      dump_epochs    <= '0;
    end else begin
      dump_wait      <= boundary;
      dump_time_take <= dump_wait;
      dump_copy      <= dump_time_take;
      if (dump_wait) begin
        dump_slew <= slew_busy;
      end
      if (boundary) begin
        dump_last     <= commit_at_boundary && commit_mode != COMMIT_UPDATE;
        dump_ref_data <= cfg.ref_data;
        dump_epochs   <= cfg.epochs;
      end
    end
  end

  logic [31:0] status_word;

  always_comb begin
    status_word                           = '0;
    status_word[DST_SEQ_LSB+:SEQ_W]       = seq + 1'b1;
    status_word[DST_EPOCHS_LSB+:EPOCHS_W] = dump_epochs;
    status_word[DST_FIRST]                = first;
    status_word[DST_LAST]                 = dump_last;
    status_word[DST_SAT]                  = sat;
    status_word[DST_SLEW]                 = dump_slew;
    status_word[DST_REF_DATA]             = dump_ref_data;
  end

  // The boundary time is written a cycle ahead of the status word, so a read
  // that meets it still sees the sequence number change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first        <= 1'b0;
      seq          <= '0;
      dump_done    <= 1'b0;
      dump_status  <= '0;
      dump_acc     <= '0;
      dump_time    <= '0;
      dump_carrier <= '0;
      dump_code    <= '0;
    end else begin
      dump_done <= dump_copy;
      if (start) begin
        first <= 1'b1;
      end else if (dump_copy) begin
        first <= 1'b0;
      end
      if (dump_time_take) begin
        dump_time <= sample_time;
      end
      if (dump_copy) begin
        seq         <= seq + 1'b1;
        dump_status <= status_word;
        for (int index = 0; index < ACCS; index++) begin
          dump_acc[index] <= acc[index][ACC_W-1:DUMP_LSB];
        end
        dump_carrier <= active_carrier;
        dump_code    <= active_code;
      end
    end
  end

  always_comb begin
    dump_data = '0;
    if (dump_word == DUMP_WORD_W'(DUMP_STATUS)) begin
      dump_data = dump_status;
    end else if (dump_word <= DUMP_WORD_W'(DUMP_DP_Q)) begin
      for (int index = 0; index < ACCS; index++) begin
        if (dump_word == DUMP_WORD_W'(DUMP_VE_I + index)) begin
          dump_data = dump_acc[index];
        end
      end
    end else if (dump_word == DUMP_WORD_W'(DUMP_T_LO)) begin
      dump_data = dump_time[31:0];
    end else if (dump_word == DUMP_WORD_W'(DUMP_T_HI)) begin
      dump_data = dump_time[63:32];
    end else if (dump_word == DUMP_WORD_W'(DUMP_CARRIER)) begin
      dump_data = dump_carrier;
    end else if (dump_word == DUMP_WORD_W'(DUMP_CODE)) begin
      dump_data = dump_code;
    end
  end

  // ===========================================================================
  // Measurement latch
  // ===========================================================================

  logic latch_run;
  logic [CHIP_W-1:0] ref_chip;
  logic [EPOCH_COUNT_W-1:0] latch_epochs;
  logic [5:0] latch_status;
  logic [31:0] latch_code;
  logic [31:0] latch_frac;
  logic [31:0] latch_cycles;
  logic [31:0] latch_phase;

  // A stop at this boundary is latched as its outcome, and an epoch on the
  // latch sample is already counted
  assign latch_run = state_next == CH_RUN;
  assign ref_chip = cfg.ref_data ? data_chip : pilot_chip;
  assign latch_epochs = epochs_since_start + EPOCH_COUNT_W'(epoch_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_status <= '0;
      latch_code   <= '0;
      latch_frac   <= '0;
      latch_cycles <= '0;
      latch_phase  <= '0;
    end else if (latch_capture) begin
      latch_status <= {state_next, 2'b00, code_lock, carrier_lock};
      latch_code   <= latch_run ? {latch_epochs, 2'b00, ref_chip} : '0;
      latch_frac   <= latch_run ? code_frac : '0;
      latch_cycles <= latch_run ? carrier_cycles : '0;
      latch_phase  <= latch_run ? carrier_phase : '0;
    end
  end

  always_comb begin
    case (latch_word)
      LATCH_WORD_W'(LATCH_STATUS): latch_data = 32'(latch_status);
      LATCH_WORD_W'(LATCH_CODE):   latch_data = latch_code;
      LATCH_WORD_W'(LATCH_FRAC):   latch_data = latch_frac;
      LATCH_WORD_W'(LATCH_CYCLES): latch_data = latch_cycles;
      LATCH_WORD_W'(LATCH_PHASE):  latch_data = latch_phase;
      default:                     latch_data = '0;
    endcase
  end

endmodule
