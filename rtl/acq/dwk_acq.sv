// =============================================================================
// dwk_acq.sv : assisted acquisition engine
// =============================================================================

module dwk_acq
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
#(
    parameter int NUM_BANDS       = 2,
    parameter int NUM_CORRELATORS = ACQ_CORRELATORS
) (
    input  logic              clk,
    input  logic              rst_n,
           dwk_time_if.sink   time_in,
           dwk_dec_if.sink    dec,
           dwk_fill_if.master fill,
           dwk_bus_if.slave   regs,
    output logic              acq_done,
    output logic              acq_queue_full
);

  localparam int JOB_W = $bits(acq_job_t);
  localparam int RESULT_W = $bits(acq_result_t);
  localparam int LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] QUEUE_FULL = LEVEL_W'(4);
  localparam logic [CHIP_W-1:0] MEMORY_LENGTH_MAX = CHIP_W'(CODE_MEMORY_MAX);

  if (NUM_CORRELATORS < GROUP_SIZE || NUM_CORRELATORS > ACQ_CORRELATORS ||
      NUM_CORRELATORS % GROUP_SIZE != 0) begin : g_correlators_check
    $error("dwk_acq needs a multiple of %0d correlators, at most %0d", GROUP_SIZE,
           ACQ_CORRELATORS);
  end

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_PREPARE,
    ENGINE_SEARCH,
    ENGINE_RESULT
  } engine_state_e;

  // ===========================================================================
  // Register access
  // ===========================================================================
  logic          [          11:0] offset;
  logic          [APB_DATA_W-1:0] mask;
  logic                           take;
  logic                           bus_busy;
  logic                           ack;
  logic                           access_err;
  logic          [APB_DATA_W-1:0] access_rdata;
  logic                           command_take;
  logic                           command_run;
  logic          [           2:0] command_bits;
  logic                           write_fire;
  logic          [APB_DATA_W-1:0] read_value;
  logic                           read_err;
  logic                           write_err;

  acq_job_t                       job_regs;
  logic                           job_ok;
  acq_job_t                       run_job;
  acq_job_t                       queue_head;
  acq_result_t                    result_head;
  acq_result_t                    result;
  logic          [   LEVEL_W-1:0] job_level;
  logic          [   LEVEL_W-1:0] result_level;
  engine_state_e                  state;
  logic                           snap_valid;
  logic                           snap_band;
  logic          [    TIME_W-1:0] snap_t0;

  assign offset = regs.addr[11:0];
  assign take = regs.req[0] && !bus_busy;
  assign mask = {{8{regs.strb[3]}}, {8{regs.strb[2]}}, {8{regs.strb[1]}}, {8{regs.strb[0]}}};
  assign command_take = take && regs.write && offset == ACQ_CMD && regs.strb == 4'hF;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] stored);
    merge = (stored & ~mask) | (regs.wdata & mask);
  endfunction

  // Job register words
  function automatic logic [APB_DATA_W-1:0] job_word(input acq_job_t job, input logic [11:0] at);
    job_word = '0;
    case (at)
      ACQ_JOB_CODE: begin
        job_word[13:0]  = job.length;
        job_word[19:16] = job.stages;
        job_word[24]    = job.memory;
      end
      ACQ_JOB_TAPS: begin
        job_word[13:0]  = job.taps1;
        job_word[29:16] = job.taps2;
      end
      ACQ_JOB_INIT: begin
        job_word[13:0]  = job.init1;
        job_word[29:16] = job.init2;
      end
      ACQ_JOB_BASE:      job_word[11:0] = job.base;
      ACQ_JOB_MODE: begin
        job_word[0]     = job.band;
        job_word[4]     = job.boc;
        job_word[8]     = job.reuse;
        job_word[15:12] = job.shift;
      end
      ACQ_JOB_DOPPLER:   job_word = job.doppler;
      ACQ_JOB_STEP:      job_word = job.step;
      ACQ_JOB_BINS:      job_word[7:0] = job.bin_count;
      ACQ_JOB_HYP: begin
        job_word[14:0]  = job.first;
        job_word[30:16] = job.count;
      end
      ACQ_JOB_THRESHOLD: job_word[15:0] = job.threshold;
      ACQ_JOB_TAG:       job_word[15:0] = job.tag;
      default:           ;
    endcase
  endfunction

  // Read values and errors
  always_comb begin
    read_value = '0;
    read_err   = 1'b0;
    case (offset)
      ACQ_STATUS: begin
        read_value[2:0] = job_level;
        read_value[6:4] = result_level;
        read_value[8]   = state != ENGINE_IDLE;
        read_value[9]   = snap_valid;
        read_value[10]  = snap_valid && snap_band;
      end
      ACQ_CMD: ;
      ACQ_SNAP_T0_LO: read_value = snap_valid ? snap_t0[31:0] : '0;
      ACQ_SNAP_T0_HI: read_value = snap_valid ? snap_t0[63:32] : '0;
      ACQ_JOB_CODE, ACQ_JOB_TAPS, ACQ_JOB_INIT, ACQ_JOB_BASE, ACQ_JOB_MODE, ACQ_JOB_DOPPLER,
      ACQ_JOB_STEP, ACQ_JOB_BINS, ACQ_JOB_HYP, ACQ_JOB_THRESHOLD, ACQ_JOB_TAG:
      read_value = job_word(job_regs, offset);
      ACQ_RES_STATUS: begin
        read_value[0]     = 1'b1;
        read_value[1]     = result_head.detected;
        read_value[2]     = result_head.aborted;
        read_value[3]     = result_head.band;
        read_value[4]     = result_head.boc;
        read_value[31:16] = result_head.tag;
      end
      ACQ_RES_MAIN: read_value = result_head.main;
      ACQ_RES_SECOND: read_value = result_head.second;
      ACQ_RES_HYP: begin
        read_value[14:0]  = result_head.hyp;
        read_value[15]    = result_head.quarter;
        read_value[23:16] = result_head.bin;
      end
      ACQ_RES_SECOND_HYP: read_value[14:0] = result_head.second_hyp;
      ACQ_RES_T0_LO: read_value = result_head.t0[31:0];
      ACQ_RES_T0_HI: read_value = result_head.t0[63:32];
      default: read_err = 1'b1;
    endcase
    if (result_level == '0 && offset >= ACQ_RES_STATUS) begin
      read_value = '0;
    end
  end

  // ACQ_CMD takes whole words, and the status and result registers are read only
  always_comb begin
    case (offset)
      ACQ_CMD: write_err = regs.strb != 4'hF;
      ACQ_JOB_CODE, ACQ_JOB_TAPS, ACQ_JOB_INIT, ACQ_JOB_BASE, ACQ_JOB_MODE, ACQ_JOB_DOPPLER,
      ACQ_JOB_STEP, ACQ_JOB_BINS, ACQ_JOB_HYP, ACQ_JOB_THRESHOLD, ACQ_JOB_TAG:
      write_err = 1'b0;
      default: write_err = 1'b1;
    endcase
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  // A command is decided in the cycle after its request and answered in the
  // cycle after that, so the decision sees the engine and the queues as they
  // are when the command takes effect.
  logic command_abort;
  logic command_push;
  logic command_pop;
  logic running;
  logic abort_result;
  logic push_full;
  logic refused;
  logic do_abort;
  logic do_push;
  logic do_pop;
  logic engine_push;
  logic engine_start;

  assign running = state == ENGINE_PREPARE || state == ENGINE_SEARCH;
  assign command_abort = command_run && command_bits[1];
  assign command_push = command_run && command_bits[0];
  assign command_pop = command_run && command_bits[2];
  assign abort_result = command_abort && running && result_level != QUEUE_FULL;
  assign push_full = command_push && !command_abort && job_level == QUEUE_FULL;
  assign refused = push_full || (command_push && !job_ok) ||
      (command_pop && result_level == '0 && !abort_result);
  assign do_abort = command_abort && !refused;
  assign do_push = command_push && !refused;
  assign do_pop = command_pop && !refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_busy       <= 1'b0;
      ack            <= 1'b0;
      access_err     <= 1'b0;
      access_rdata   <= '0;
      command_run    <= 1'b0;
      command_bits   <= '0;
      acq_queue_full <= 1'b0;
    end else begin
      bus_busy       <= take || (bus_busy && !ack);
      ack            <= (take && !command_take) || command_run;
      command_run    <= command_take;
      acq_queue_full <= push_full;
      if (take) begin
        access_err   <= regs.write ? write_err : read_err;
        access_rdata <= (regs.write || read_err) ? '0 : read_value;
        command_bits <= regs.wdata[2:0];
      end
      if (command_run) begin
        access_err <= refused;
      end
    end
  end

  assign write_fire = ack && regs.write && !access_err && offset != ACQ_CMD;
  assign regs.ack[0] = ack;
  assign regs.err[0] = ack && access_err;
  assign regs.rdata[0] = ack ? access_rdata : '0;

  // ===========================================================================
  // Job registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_regs <= '0;
    end else if (write_fire) begin
      case (offset)
        ACQ_JOB_CODE: begin
          job_regs.length <= merge(job_word(job_regs, offset)) [13:0];
          job_regs.stages <= merge(job_word(job_regs, offset)) [19:16];
          job_regs.memory <= merge(job_word(job_regs, offset)) [24];
        end
        ACQ_JOB_TAPS: begin
          job_regs.taps1 <= merge(job_word(job_regs, offset)) [13:0];
          job_regs.taps2 <= merge(job_word(job_regs, offset)) [29:16];
        end
        ACQ_JOB_INIT: begin
          job_regs.init1 <= merge(job_word(job_regs, offset)) [13:0];
          job_regs.init2 <= merge(job_word(job_regs, offset)) [29:16];
        end
        ACQ_JOB_BASE: job_regs.base <= merge(job_word(job_regs, offset)) [11:0];
        ACQ_JOB_MODE: begin
          job_regs.band  <= merge(job_word(job_regs, offset)) [0];
          job_regs.boc   <= merge(job_word(job_regs, offset)) [4];
          job_regs.reuse <= merge(job_word(job_regs, offset)) [8];
          job_regs.shift <= merge(job_word(job_regs, offset)) [15:12];
        end
        ACQ_JOB_DOPPLER: job_regs.doppler <= merge(job_regs.doppler);
        ACQ_JOB_STEP: job_regs.step <= merge(job_regs.step);
        ACQ_JOB_BINS: job_regs.bin_count <= merge(job_word(job_regs, offset)) [7:0];
        ACQ_JOB_HYP: begin
          job_regs.first <= merge(job_word(job_regs, offset)) [14:0];
          job_regs.count <= merge(job_word(job_regs, offset)) [30:16];
        end
        ACQ_JOB_THRESHOLD: job_regs.threshold <= merge(job_word(job_regs, offset)) [15:0];
        ACQ_JOB_TAG: job_regs.tag <= merge(job_word(job_regs, offset)) [15:0];
        default: ;
      endcase
    end
  end

  // Job checks, one cycle behind the registers
  logic [HYP_W-1:0] two_l;
  logic             gold_ok;
  logic             memory_ok;
  logic             window_ok;
  logic             band_ok;
  logic [ CHIP_W:0] memory_end;

  assign two_l = {job_regs.length, 1'b0};
  assign memory_end = (CHIP_W + 1)'(job_regs.base) +
      (({1'b0, job_regs.length} + (CHIP_W + 1)'(REPLICA_WORD_W - 1)) >> CHIP_BIT_W);

  always_comb begin
    gold_ok = job_regs.stages >= 4'(STAGES_MIN) && job_regs.stages <= 4'(STAGES_MAX) &&
        job_regs.length != '0;
    for (int position = 0; position < STAGES_MAX; position++) begin
      if (position >= 32'(job_regs.stages) && (job_regs.taps1[position] ||
          job_regs.taps2[position] || job_regs.init1[position] || job_regs.init2[position])) begin
        gold_ok = 1'b0;
      end
      if (position + 1 == 32'(job_regs.stages) &&
          !(job_regs.taps1[position] && job_regs.taps2[position])) begin
        gold_ok = 1'b0;
      end
    end
  end

  assign memory_ok = job_regs.length != '0 && job_regs.length <= MEMORY_LENGTH_MAX &&
      memory_end <= (CHIP_W + 1)'(CODE_WORDS);
  assign window_ok = job_regs.bin_count != '0 && job_regs.count != '0 && job_regs.count <= two_l &&
      job_regs.first < two_l;
  assign band_ok = NUM_BANDS > 1 || !job_regs.band;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ok <= 1'b0;
    end else begin
      job_ok <= band_ok && window_ok && (job_regs.memory ? memory_ok : gold_ok);
    end
  end

  // ===========================================================================
  // Queues
  // ===========================================================================
  dwk_acq_queue #(
      .DEPTH(ACQ_JOBS),
      .WIDTH(JOB_W)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (do_abort),
      .push     (do_push),
      .push_data(job_regs),
      .pop      (engine_start),
      .head     (queue_head),
      .level    (job_level)
  );

  acq_result_t aborted_result;
  acq_result_t result_in;

  always_comb begin
    aborted_result         = '0;
    aborted_result.aborted = 1'b1;
    aborted_result.band    = run_job.band;
    aborted_result.boc     = run_job.boc;
    aborted_result.tag     = run_job.tag;
  end

  assign result_in = abort_result ? aborted_result : result;

  dwk_acq_queue #(
      .DEPTH(ACQ_RESULTS),
      .WIDTH(RESULT_W)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (engine_push || (abort_result && !refused)),
      .push_data(result_in),
      .pop      (do_pop),
      .head     (result_head),
      .level    (result_level)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================
  logic               capture_start;
  logic               capture_active;
  logic               capture_done;
  logic [ TIME_W-1:0] capture_t0;
  logic               captured;
  logic               fill_start;
  logic               fill_ready;
  logic               fill_done;
  logic               fill_started;
  logic               filled;
  logic               search_start;
  logic               peak_done;
  logic               detected;
  logic [POWER_W-1:0] main_power;
  logic [  HYP_W-1:0] main_hyp;
  logic               main_quarter;
  logic [  BIN_W-1:0] main_bin;
  logic [POWER_W-1:0] second_power;
  logic [  HYP_W-1:0] second_hyp;
  logic [ TIME_W-1:0] t_start;
  logic               reuse;
  logic               unused_reuse;

  assign engine_start = state == ENGINE_IDLE && job_level != '0 && fill_ready && !command_abort;
  assign reuse = queue_head.reuse && snap_valid && snap_band == queue_head.band;
  assign capture_start = engine_start && !reuse;
  assign unused_reuse = run_job.reuse;
  assign fill_start = state == ENGINE_PREPARE && !fill_started && fill_ready && !do_abort;
  assign search_start = state == ENGINE_PREPARE && captured && filled && !do_abort;
  assign engine_push = state == ENGINE_RESULT && result_level != QUEUE_FULL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ENGINE_IDLE;
      run_job      <= '0;
      t_start      <= '0;
      captured     <= 1'b0;
      fill_started <= 1'b0;
      filled       <= 1'b0;
      snap_valid   <= 1'b0;
      snap_band    <= 1'b0;
      snap_t0      <= '0;
      result       <= '0;
      acq_done     <= 1'b0;
    end else begin
      acq_done <= engine_push || (abort_result && !refused);

      if (capture_done) begin
        captured   <= 1'b1;
        snap_valid <= 1'b1;
        snap_band  <= run_job.band;
        snap_t0    <= capture_t0;
      end
      if (fill_start) begin
        fill_started <= 1'b1;
      end
      if (fill_done) begin
        filled <= 1'b1;
      end

      if (do_abort && running) begin
        state <= ENGINE_IDLE;
      end else begin
        case (state)
          ENGINE_IDLE: begin
            if (engine_start) begin
              state        <= ENGINE_PREPARE;
              run_job      <= queue_head;
              t_start      <= time_in.t_now;
              captured     <= reuse;
              fill_started <= 1'b0;
              filled       <= 1'b0;
              if (!reuse) begin
                snap_valid <= 1'b0;
              end
            end
          end
          ENGINE_PREPARE: begin
            if (search_start) begin
              state <= ENGINE_SEARCH;
            end
          end
          ENGINE_SEARCH: begin
            if (peak_done) begin
              state             <= ENGINE_RESULT;
              result            <= '0;
              result.detected   <= detected;
              result.band       <= run_job.band;
              result.boc        <= run_job.boc;
              result.tag        <= run_job.tag;
              result.main       <= main_power;
              result.second     <= second_power;
              result.hyp        <= main_hyp;
              result.quarter    <= main_quarter;
              result.bin        <= main_bin;
              result.second_hyp <= second_hyp;
              result.t0         <= snap_t0;
            end
          end
          ENGINE_RESULT: begin
            if (engine_push) begin
              state <= ENGINE_IDLE;
            end
          end
          default: state <= ENGINE_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Snapshot capture and RAM
  // ===========================================================================
  logic                   engine_abort;
  logic                   capture_en;
  logic [SNAP_ADDR_W-1:0] capture_addr;
  logic [SNAP_WORD_W-1:0] capture_wdata;
  logic                   snap_read_en;
  logic [SNAP_ADDR_W-1:0] snap_read_addr;
  logic [SNAP_WORD_W-1:0] snap_rdata;

  assign engine_abort = do_abort && running;

  dwk_acq_capture u_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (capture_start),
      .abort      (engine_abort),
      .t_start    (t_start),
      .dec_valid  (dec.valid),
      .dec_first  (dec.first),
      .dec_i      (dec.sample_i),
      .dec_q      (dec.sample_q),
      .dec_t_first(dec.t_first),
      .ram_en     (capture_en),
      .ram_addr   (capture_addr),
      .ram_wdata  (capture_wdata),
      .active     (capture_active),
      .done       (capture_done),
      .t0         (capture_t0)
  );

  dwk_ram_1p #(
      .WORDS(SNAP_WORDS),
      .WIDTH(SNAP_WORD_W)
  ) u_snapshot (
      .clk  (clk),
      .en   (capture_en || snap_read_en),
      .we   (capture_en),
      .addr (capture_en ? capture_addr : snap_read_addr),
      .wdata(capture_wdata),
      .rdata(snap_rdata)
  );

  assign dec.band  = (state != ENGINE_IDLE) && run_job.band;
  assign dec.shift = (state != ENGINE_IDLE) ? run_job.shift : '0;

  // ===========================================================================
  // Replica fill, feed and buffer
  // ===========================================================================
  logic                      code_req;
  logic                      code_grant;
  logic                      code_valid;
  logic [   CODE_WORD_W-1:0] code_data;
  logic [   CODE_ADDR_W-1:0] code_addr;
  logic                      fill_en;
  logic [REPLICA_ADDR_W-1:0] fill_addr;
  logic [REPLICA_WORD_W-1:0] fill_wdata;
  logic                      feed_en;
  logic [REPLICA_ADDR_W-1:0] feed_addr;
  logic [REPLICA_WORD_W-1:0] replica_rdata;
  logic                      feed_seek;
  logic [         HYP_W-1:0] feed_half;
  logic                      feed_step;
  logic                      feed_ready;
  logic                      feed_chip;
  logic                      feed_mark;

  dwk_acq_fill u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (fill_start),
      .abort     (engine_abort),
      .memory    (run_job.memory),
      .length    (run_job.length),
      .stages    (run_job.stages),
      .taps1     (run_job.taps1),
      .taps2     (run_job.taps2),
      .init1     (run_job.init1),
      .init2     (run_job.init2),
      .base      (run_job.base),
      .ready     (fill_ready),
      .done      (fill_done),
      .ram_en    (fill_en),
      .ram_addr  (fill_addr),
      .ram_wdata (fill_wdata),
      .code_req  (code_req),
      .code_addr (code_addr),
      .code_grant(code_grant),
      .code_valid(code_valid),
      .code_data (code_data)
  );

  if (NUM_BANDS > 1) begin : g_fill_select
    assign code_grant = fill.grant[run_job.band];
    assign code_valid = fill.valid[run_job.band];
    assign code_data  = fill.data[run_job.band];
  end else begin : g_fill_single
    assign code_grant = fill.grant[0];
    assign code_valid = fill.valid[0];
    assign code_data  = fill.data[0];
  end

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_fill_req
    assign fill.req[band] = code_req && run_job.band == 1'(band);
  end
  assign fill.addr = code_addr;

  dwk_acq_feed u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .seek     (feed_seek),
      .seek_half(feed_half),
      .length   (run_job.length),
      .step     (feed_step),
      .ready    (feed_ready),
      .chip     (feed_chip),
      .mark     (feed_mark),
      .ram_en   (feed_en),
      .ram_addr (feed_addr),
      .ram_rdata(replica_rdata)
  );

  dwk_ram_1p #(
      .WORDS(REPLICA_WORDS),
      .WIDTH(REPLICA_WORD_W)
  ) u_replica (
      .clk  (clk),
      .en   (fill_en || feed_en),
      .we   (fill_en),
      .addr (fill_en ? fill_addr : feed_addr),
      .wdata(fill_wdata),
      .rdata(replica_rdata)
  );

  // ===========================================================================
  // Search
  // ===========================================================================
  acq_op_t                   op;
  logic signed [VALUE_W-1:0] value_i;
  logic signed [VALUE_W-1:0] value_q;
  acq_tag_t                  op_tag;
  acq_sums_t                 drained;
  acq_tag_t                  drained_tag;
  logic        [POWER_W-1:0] power;
  logic                      power_quarter;
  acq_tag_t                  power_tag;
  logic                      search_busy;

  dwk_acq_seq #(
      .NUM_CORRELATORS(NUM_CORRELATORS)
  ) u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (search_start),
      .abort     (engine_abort),
      .length    (run_job.length),
      .first     (run_job.first),
      .count     (run_job.count),
      .bin_count (run_job.bin_count),
      .doppler   (run_job.doppler),
      .step      (run_job.step),
      .boc       (run_job.boc),
      .busy      (search_busy),
      .feed_seek (feed_seek),
      .feed_half (feed_half),
      .feed_step (feed_step),
      .feed_ready(feed_ready),
      .feed_chip (feed_chip),
      .feed_mark (feed_mark),
      .snap_en   (snap_read_en),
      .snap_addr (snap_read_addr),
      .snap_rdata(snap_rdata),
      .op        (op),
      .value_i   (value_i),
      .value_q   (value_q),
      .tag       (op_tag)
  );

  dwk_acq_array #(
      .NUM_CORRELATORS(NUM_CORRELATORS)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .boc        (run_job.boc),
      .op         (op),
      .value_i    (value_i),
      .value_q    (value_q),
      .tag        (op_tag),
      .drained    (drained),
      .drained_tag(drained_tag)
  );

  dwk_acq_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (engine_abort),
      .boc          (run_job.boc),
      .sums         (drained),
      .sums_tag     (drained_tag),
      .power        (power),
      .power_quarter(power_quarter),
      .power_tag    (power_tag)
  );

  dwk_acq_peak u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (search_start || engine_abort),
      .two_l        ({run_job.length, 1'b0}),
      .threshold    (run_job.threshold),
      .count        (run_job.count),
      .power        (power),
      .power_quarter(power_quarter),
      .power_tag    (power_tag),
      .done         (peak_done),
      .detected     (detected),
      .main_power   (main_power),
      .main_hyp     (main_hyp),
      .main_quarter (main_quarter),
      .main_bin     (main_bin),
      .second_power (second_power),
      .second_hyp   (second_hyp)
  );

endmodule
