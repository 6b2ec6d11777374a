// =============================================================================
// dwk_acq_seq.sv : pass sequence, snapshot stream and carrier wipe-off
// =============================================================================

module dwk_acq_seq
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
#(
    parameter int NUM_CORRELATORS = ACQ_CORRELATORS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          abort,
    input  logic        [     CHIP_W-1:0] length,
    input  logic        [      HYP_W-1:0] first,
    input  logic        [      HYP_W-1:0] count,
    input  logic        [      BIN_W-1:0] bin_count,
    input  logic        [     FREQ_W-1:0] doppler,
    input  logic        [     FREQ_W-1:0] step,
    input  logic                          boc,
    output logic                          busy,
    // Replica feed
    output logic                          feed_seek,
    output logic        [      HYP_W-1:0] feed_half,
    output logic                          feed_step,
    input  logic                          feed_ready,
    input  logic                          feed_chip,
    input  logic                          feed_mark,
    // Snapshot reads
    output logic                          snap_en,
    output logic        [SNAP_ADDR_W-1:0] snap_addr,
    input  logic        [SNAP_WORD_W-1:0] snap_rdata,
    // Array operations
    output acq_op_t                       op,
    output logic signed [    VALUE_W-1:0] value_i,
    output logic signed [    VALUE_W-1:0] value_q,
    output acq_tag_t                      tag
);

  localparam int PASS_HYPS = NUM_CORRELATORS;
  localparam int PASS_COUNT_W = $clog2(PASS_HYPS + 1);
  localparam logic [PASS_COUNT_W-1:0] FULL_PASS = PASS_COUNT_W'(PASS_HYPS);
  localparam logic [SNAP_COUNT_W-1:0] LAST_SAMPLE = SNAP_COUNT_W'(ACQ_SNAPSHOT - 1);
  localparam logic [SNAP_COUNT_W-1:0] LAST_LOAD = SNAP_COUNT_W'(PASS_HYPS - 1);
  localparam int STAGES = 5;
  localparam int PHASE_HALF = FREQ_W / 2;
  localparam int TABLE_INDEX_W = 6;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SEEK,
    SEQ_LOAD,
    SEQ_STREAM,
    SEQ_FINAL
  } seq_state_e;

  // ===========================================================================
  // Pass bookkeeping
  // ===========================================================================
  seq_state_e                    state;
  logic                          seek_sent;
  logic       [       HYP_W-1:0] two_l;
  logic       [       BIN_W-1:0] bin;
  logic       [      FREQ_W-1:0] frequency;
  logic                          frequency_carry;
  logic                          frequency_high_due;
  logic       [  PHASE_HALF-1:0] theta_low;
  logic                          theta_carry;
  logic       [  PHASE_HALF-1:0] theta_high;
  logic       [SNAP_COUNT_W-1:0] index;
  logic                          parity;

  logic       [       HYP_W-1:0] pass_start;
  logic       [       HYP_W-1:0] left;
  logic       [PASS_COUNT_W-1:0] pass_count;
  logic                          pass_bin_first;

  logic                          prev_valid;
  logic       [PASS_COUNT_W-1:0] prev_count;
  logic       [       BIN_W-1:0] prev_bin;
  logic                          prev_bin_first;
  logic                          prev_bin_last;
  logic                          prev_job_last;
  logic       [       HYP_W-1:0] drain_hyp;

  logic                          pass_end;
  logic                          draining;
  logic                          final_drain;
  logic       [PASS_COUNT_W-1:0] drain_index;
  logic                          bin_last;
  logic                          job_last;
  logic       [         HYP_W:0] start_plus;
  logic       [       HYP_W-1:0] next_start;
  logic       [       HYP_W-1:0] next_left;
  logic       [PASS_COUNT_W-1:0] next_count;
  logic                          next_bin;

  assign bin_last = left == '0;
  assign job_last = bin_last && bin == bin_count - 1'b1;
  assign pass_end = state == SEQ_STREAM && index == LAST_SAMPLE;
  assign next_bin = bin_last;

  // Start of the next pass, modulo 2L
  assign start_plus = {1'b0, pass_start} + (HYP_W + 1)'(PASS_HYPS);
  assign next_start = next_bin ? first :
      (start_plus >= {1'b0, two_l}) ? HYP_W'(start_plus - {1'b0, two_l}) : HYP_W'(start_plus);

  // Hypotheses of the next pass and those left after it
  always_comb begin
    logic [HYP_W-1:0] remaining;
    remaining = next_bin ? count : left;
    if (remaining >= HYP_W'(PASS_HYPS)) begin
      next_count = FULL_PASS;
      next_left  = remaining - HYP_W'(PASS_HYPS);
    end else begin
      next_count = PASS_COUNT_W'(remaining);
      next_left  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state              <= SEQ_IDLE;
      seek_sent          <= 1'b0;
      two_l              <= '0;
      bin                <= '0;
      frequency          <= '0;
      frequency_carry    <= 1'b0;
      frequency_high_due <= 1'b0;
      theta_low          <= '0;
      theta_carry        <= 1'b0;
      theta_high         <= '0;
      index              <= '0;
      parity             <= 1'b0;
      pass_start         <= '0;
      left               <= '0;
      pass_count         <= '0;
      pass_bin_first     <= 1'b0;
      prev_valid         <= 1'b0;
      prev_count         <= '0;
      prev_bin           <= '0;
      prev_bin_first     <= 1'b0;
      prev_bin_last      <= 1'b0;
      prev_job_last      <= 1'b0;
      drain_hyp          <= '0;
    end else if (abort) begin
      state              <= SEQ_IDLE;
      frequency_high_due <= 1'b0;
    end else begin
      // The high half of the next bin's frequency follows a cycle after the
      // low half, long before the next stream reads it
      if (frequency_high_due) begin
        frequency[FREQ_W-1:PHASE_HALF] <= frequency[FREQ_W-1:PHASE_HALF] +
            step[FREQ_W-1:PHASE_HALF] + PHASE_HALF'(frequency_carry);
        frequency_high_due <= 1'b0;
      end

      case (state)
        SEQ_IDLE: begin
          if (start) begin
            state          <= SEQ_SEEK;
            seek_sent      <= 1'b0;
            two_l          <= {length, 1'b0};
            bin            <= '0;
            frequency      <= doppler;
            pass_start     <= first;
            pass_bin_first <= 1'b1;
            prev_valid     <= 1'b0;
            if (count >= HYP_W'(PASS_HYPS)) begin
              pass_count <= FULL_PASS;
              left       <= count - HYP_W'(PASS_HYPS);
            end else begin
              pass_count <= PASS_COUNT_W'(count);
              left       <= '0;
            end
          end
        end

        SEQ_SEEK: begin
          seek_sent <= 1'b1;
          if (seek_sent && feed_ready) begin
            state <= SEQ_LOAD;
            index <= '0;
          end
        end

        SEQ_LOAD, SEQ_FINAL: begin
          index     <= index + 1'b1;
          drain_hyp <= (drain_hyp + 1'b1 == two_l) ? '0 : drain_hyp + 1'b1;
          // The final drain stops at the job's last hypothesis. The engine
          // ends the job when that power reaches the peak search, and a next
          // job started while this drain still ran would find no sequence.
          if (final_drain && drain_index + 1'b1 == prev_count) begin
            state <= SEQ_IDLE;
          end else if (index == LAST_LOAD) begin
            state <= SEQ_STREAM;
            index <= '0;
            theta_low <= '0;
            theta_carry <= 1'b0;
            theta_high <= '0;
            parity <= !pass_start[0];
          end
        end

        SEQ_STREAM: begin
          index <= index + 1'b1;
          // The high half of the carrier phase takes the low half's carry a
          // sample later, so it holds the phase of the sample one stage down
          // the stream, where the wipe-off reads it.
          {theta_carry, theta_low} <= {1'b0, theta_low} + {1'b0, frequency[PHASE_HALF-1:0]};
          if (index != '0) begin
            theta_high <= theta_high + frequency[FREQ_W-1:PHASE_HALF] + PHASE_HALF'(theta_carry);
          end
          if (index[0]) begin
            parity <= !parity;
          end
          if (pass_end) begin
            prev_valid     <= 1'b1;
            prev_count     <= pass_count;
            prev_bin       <= bin;
            prev_bin_first <= pass_bin_first;
            prev_bin_last  <= bin_last;
            prev_job_last  <= job_last;
            drain_hyp      <= pass_start;
            index          <= '0;
            seek_sent      <= 1'b0;
            state          <= job_last ? SEQ_FINAL : SEQ_SEEK;
            pass_start     <= next_start;
            pass_count     <= next_count;
            left           <= next_left;
            pass_bin_first <= next_bin;
            if (next_bin) begin
              bin <= bin + 1'b1;
              {frequency_carry, frequency[PHASE_HALF-1:0]} <=
                  {1'b0, frequency[PHASE_HALF-1:0]} + {1'b0, step[PHASE_HALF-1:0]};
              frequency_high_due <= 1'b1;
            end
          end
        end

        default: state <= SEQ_IDLE;
      endcase
    end
  end

  assign busy      = state != SEQ_IDLE;
  assign feed_seek = state == SEQ_SEEK && !seek_sent;
  assign feed_half = pass_start;
  assign feed_step = state == SEQ_LOAD || (state == SEQ_STREAM && index[0]);
  assign snap_en   = state == SEQ_STREAM && index[2:0] == '0;
  assign snap_addr = index[SNAP_COUNT_W-1:3];

  // ===========================================================================
  // Issue
  // ===========================================================================
  acq_op_t  issue_op;
  acq_tag_t issue_tag;

  assign final_drain = state == SEQ_FINAL;
  assign draining    = state == SEQ_LOAD || final_drain;
  assign drain_index = PASS_COUNT_W'(index);

  always_comb begin
    issue_op             = '0;
    issue_op.drain       = draining;
    issue_op.accumulate  = state == SEQ_STREAM;
    issue_op.odd         = index[0];
    issue_op.mark_enable = index[SNAP_COUNT_W-1:1] != '0;
    issue_op.parity      = parity;
    issue_op.line_chip   = feed_chip;
    issue_op.line_mark   = feed_mark;

    issue_tag            = '0;
    issue_tag.valid      = draining && prev_valid && drain_index < prev_count;
    issue_tag.bin_first  = prev_bin_first && drain_index == '0;
    issue_tag.bin_last   = prev_bin_last && drain_index + 1'b1 == prev_count;
    issue_tag.job_last   = prev_job_last && drain_index + 1'b1 == prev_count;
    issue_tag.hyp        = drain_hyp;
    issue_tag.bin        = prev_bin;
  end

  // ===========================================================================
  // Stream pipeline
  // ===========================================================================
  acq_op_t                         stage_op    [1:STAGES];
  acq_tag_t                        stage_tag   [1:STAGES];
  logic        [TABLE_INDEX_W-1:0] phase_index;
  logic        [              2:0] lane;
  logic signed [     SAMPLE_W-1:0] sample_i;
  logic signed [     SAMPLE_W-1:0] sample_q;
  logic signed [       WIPE_W-1:0] wiped_i;
  logic signed [       WIPE_W-1:0] wiped_q;
  logic signed [       WIPE_W-1:0] pair_i      [     3:4];
  logic signed [       WIPE_W-1:0] pair_q      [     3:4];
  logic signed [      VALUE_W-1:0] held_i;
  logic signed [      VALUE_W-1:0] held_q;
  logic        [SAMPLE_CODE_W-1:0] lane_code;

  // Operation valid bits are control and are cleared by reset and abort
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        stage_op[stage]  <= '0;
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_op[1]  <= issue_op;
      stage_tag[1] <= issue_tag;
      for (int stage = 2; stage <= STAGES; stage++) begin
        stage_op[stage]  <= stage_op[stage-1];
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // Lane of the snapshot word and carrier phase
  assign lane_code = snap_rdata[lane*SAMPLE_CODE_W+:SAMPLE_CODE_W];

  always_ff @(posedge clk) begin
    lane        <= index[2:0];
    phase_index <= theta_high[PHASE_HALF-1-:TABLE_INDEX_W];
    sample_i    <= {lane_code[DEC_CODE_W-1:0], 1'b1};
    sample_q    <= {lane_code[SAMPLE_CODE_W-1:DEC_CODE_W], 1'b1};
  end

  dwk_corr_wipe u_wipe (
      .phase_index(phase_index),
      .sample_i   (sample_i),
      .sample_q   (sample_q),
      .wiped_i    (wiped_i),
      .wiped_q    (wiped_q)
  );

  // Pair sums: the even sample of a pair waits one stage for the odd one,
  // then the sum goes out with the even operation and the difference with
  // the odd one. A BPSK job has no cosine phase, so the difference is zero.
  always_ff @(posedge clk) begin
    pair_i[3] <= wiped_i;
    pair_q[3] <= wiped_q;
    pair_i[4] <= pair_i[3];
    pair_q[4] <= pair_q[3];
    if (stage_op[4].accumulate && !stage_op[4].odd) begin
      value_i <= VALUE_W'(pair_i[4]) + VALUE_W'(pair_i[3]);
      value_q <= VALUE_W'(pair_q[4]) + VALUE_W'(pair_q[3]);
      held_i  <= boc ? VALUE_W'(pair_i[4]) - VALUE_W'(pair_i[3]) : '0;
      held_q  <= boc ? VALUE_W'(pair_q[4]) - VALUE_W'(pair_q[3]) : '0;
    end else if (stage_op[4].accumulate) begin
      value_i <= held_i;
      value_q <= held_q;
    end else begin
      value_i <= '0;
      value_q <= '0;
    end
  end

  assign op  = stage_op[STAGES];
  assign tag = stage_tag[STAGES];

endmodule
