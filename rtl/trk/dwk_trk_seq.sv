// =============================================================================
// dwk_trk_seq.sv : service sequence of one loop request
// =============================================================================

module dwk_trk_seq
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue
    input  logic                 head_valid,
    input  logic [   BAND_W-1:0] head_band,
    input  logic [CHANNEL_W-1:0] head_channel,
    input  logic                 head_dump,
    input  logic                 head_commit,
    output logic                 pop,

    // Request in service
    output logic [   BAND_W-1:0] band,
    output logic [CHANNEL_W-1:0] channel,

    // Commit of the band in service
    input  dwk_commit_mode_e          commit_mode,
    input  dwk_commit_result_e        commit_result,
    input  dwk_loop_cfg_t             loop_cfg,
    input  logic               [31:0] init_carrier,
    output logic                      taken,

    // Dump read port of the band in service
    output logic                   rd_req,
    output logic [DUMP_WORD_W-1:0] rd_word,
    input  logic                   rd_gnt,
    input  logic                   rd_valid,
    input  logic [           31:0] rd_data,

    // Pending words
    output logic                     wr_req,
    output logic                     wr_carrier_en,
    output logic                     wr_code_en,
    output logic                     wr_slew_en,
    output logic signed [      31:0] wr_carrier,
    output logic signed [      31:0] wr_code,
    output logic signed [SLEW_W-1:0] wr_slew,
    input  logic                     wr_gnt,

    // Loop RAM
    output logic                   ram_req,
    output logic                   ram_write,
    output logic [LOOP_WORD_W-1:0] ram_word,
    output logic [           31:0] ram_wdata,
    input  logic                   ram_gnt,
    input  logic [           31:0] ram_rdata,

    // Channel flags
    input  logic state_valid,
    input  logic carrier_lock,
    input  logic code_lock,
    output logic state_set,
    output logic state_clear,
    output logic lock_write,
    output logic carrier_lock_next,
    output logic code_lock_next,
    output logic torn
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_DECIDE,
    S_COPY,
    S_START_WORDS,
    S_TAKE,
    S_STATUS,
    S_MODE,
    S_LAST_SEQ,
    S_CHECK,
    S_PAIR_I,
    S_PAIR_Q,
    S_RUN,
    S_CARRIER,
    S_CODE,
    S_STATUS_LAST,
    S_TORN,
    S_LOAD,
    S_FILTER_WAIT,
    S_FILTER_SUM,
    S_FILTER_WORDS,
    S_JUMP,
    S_PENDING,
    S_STORE
  } state_e;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_UPDATE,
    KIND_START,
    KIND_CLEAR
  } kind_e;

  state_e state;
  kind_e kind;
  logic busy;
  logic has_dump;
  logic has_commit;
  logic [CYCLES_W-1:0] service_cycles;
  logic [LOOP_WORD_W-1:0] word;
  logic [LOOP_WORD_W-1:0] last_word;
  dwk_trk_run_e run;
  dwk_trk_run_e next_run;

  // Read tags
  dwk_trk_port_e port_next_tag;
  dwk_trk_port_e port_tag;
  logic port_pending;
  logic port_capture;
  logic [LOOP_WORD_W-1:0] ram_out_word;
  logic [LOOP_WORD_W-1:0] ram_read_word;
  logic ram_read_out;
  logic ram_read_pending;
  logic ram_reads_open;

  // Carrier frequency state of a start
  logic [STATE_W-1:0] init_state;

  // Datapath
  logic update_begin;
  logic filter_sum;
  logic filter_words;
  logic jump_step;
  logic runs_finished;
  logic cordic_start;
  logic cordic_busy;
  logic div_busy;
  logic filter_busy;
  logic carrier_open;
  logic code_open;
  logic costas;
  logic seq_changed;
  logic seq_served;
  logic signed [31:0] carrier_word;
  logic signed [31:0] code_word;
  logic jump;
  logic jump_late;
  logic [31:0] store_data;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always_comb begin
    case (run)
      RUN_PROMPT:     next_run = RUN_EARLY;
      RUN_EARLY:      next_run = RUN_LATE;
      RUN_LATE:       next_run = RUN_VERY_EARLY;
      RUN_VERY_EARLY: next_run = RUN_VERY_LATE;
      default:        next_run = costas ? RUN_PROMPT : RUN_EARLY;
    endcase
  end

  assign pop = state == S_IDLE && head_valid;
  assign busy = state != S_IDLE;
  assign cordic_start = state == S_RUN && !port_pending && !cordic_busy;
  assign update_begin = state == S_CHECK;
  assign filter_sum = state == S_FILTER_SUM;
  assign filter_words = state == S_FILTER_WORDS && !filter_busy;
  assign jump_step = state == S_JUMP && runs_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= S_IDLE;
      kind           <= KIND_NONE;
      has_dump       <= 1'b0;
      has_commit     <= 1'b0;
      band           <= '0;
      channel        <= '0;
      word           <= '0;
      last_word      <= '0;
      run            <= RUN_TRACKED;
      service_cycles <= '0;
    end else begin
      if (pop) begin
        service_cycles <= '0;
      end else if (busy && service_cycles != '1) begin
        service_cycles <= service_cycles + 1'b1;
      end

      case (state)
        S_IDLE: begin
          if (head_valid) begin
            band       <= head_band;
            channel    <= head_channel;
            has_dump   <= head_dump;
            has_commit <= head_commit;
            state      <= S_DECIDE;
          end
        end

        // Commit kind
        S_DECIDE: begin
          word <= '0;
          if (!has_commit) begin
            kind  <= KIND_NONE;
            state <= (has_dump && state_valid) ? S_STATUS : S_IDLE;
          end else if (commit_result == RESULT_INVALID) begin
            kind  <= KIND_NONE;
            state <= S_TAKE;
          end else if (commit_mode == COMMIT_START && commit_result == RESULT_APPLIED) begin
            kind      <= KIND_START;
            last_word <= W_LAST_STATE;
            state     <= S_COPY;
          end else if (commit_mode == COMMIT_UPDATE) begin
            kind      <= KIND_UPDATE;
            last_word <= W_LAST_COEFFICIENT;
            state     <= S_COPY;
          end else begin
            kind  <= KIND_CLEAR;
            state <= S_TAKE;
          end
        end

        // Coefficient copy, and the initial state of a start
        S_COPY: begin
          if (ram_gnt) begin
            word <= word + 1'b1;
            if (word == last_word) begin
              state <= (kind == KIND_START) ? S_START_WORDS : S_TAKE;
            end
          end
        end

        S_START_WORDS: begin
          if (wr_gnt) begin
            state <= S_TAKE;
          end
        end

        S_TAKE: begin
          if ((kind == KIND_UPDATE || kind == KIND_NONE) && has_dump && state_valid) begin
            state <= S_STATUS;
          end else begin
            state <= S_IDLE;
          end
        end

        // Status, mode and the last SEQ served
        S_STATUS: begin
          if (rd_gnt) begin
            state <= S_MODE;
          end
        end

        S_MODE: begin
          if (ram_gnt) begin
            state <= S_LAST_SEQ;
          end
        end

        S_LAST_SEQ: begin
          if (ram_gnt) begin
            state <= S_CHECK;
          end
        end

        // A dump that arrived between the pop and the first status read is
        // served by this request, so its own request is dropped later.
        S_CHECK: begin
          if (!port_pending && !ram_reads_open) begin
            run   <= RUN_TRACKED;
            state <= seq_served ? S_IDLE : S_PAIR_I;
          end
        end

        // Correlator pairs, each read while the previous run iterates
        S_PAIR_I: begin
          if (rd_gnt) begin
            state <= S_PAIR_Q;
          end
        end

        S_PAIR_Q: begin
          if (rd_gnt) begin
            state <= S_RUN;
          end
        end

        S_RUN: begin
          if (cordic_start) begin
            run   <= next_run;
            state <= (run == RUN_VERY_LATE) ? S_CARRIER : S_PAIR_I;
          end
        end

        // Open-loop words and the second status read
        S_CARRIER: begin
          if (rd_gnt) begin
            state <= S_CODE;
          end
        end

        S_CODE: begin
          if (rd_gnt) begin
            state <= S_STATUS_LAST;
          end
        end

        S_STATUS_LAST: begin
          if (rd_gnt) begin
            state <= S_TORN;
          end
        end

        // Nothing is written before this check
        S_TORN: begin
          if (!port_pending) begin
            if (seq_changed) begin
              state <= S_IDLE;
            end else if (!div_busy) begin
              word  <= W_LAST_STATE;
              state <= S_LOAD;
            end
          end
        end

        // State, thresholds and coefficients, last word first
        S_LOAD: begin
          if (ram_gnt) begin
            word <= word - 1'b1;
            if (word == W_PLL1) begin
              state <= S_FILTER_WAIT;
            end
          end
        end

        S_FILTER_WAIT: begin
          if (!ram_reads_open && !filter_busy) begin
            state <= S_FILTER_SUM;
          end
        end

        S_FILTER_SUM: begin
          state <= S_FILTER_WORDS;
        end

        // Each filter step waits for the split sums of the one before
        S_FILTER_WORDS: begin
          if (!filter_busy) begin
            state <= S_JUMP;
          end
        end

        S_JUMP: begin
          if (runs_finished && !filter_busy) begin
            state <= S_PENDING;
          end
        end

        S_PENDING: begin
          if (wr_gnt || !wr_req) begin
            word  <= W_CF_LO;
            state <= S_STORE;
          end
        end

        S_STORE: begin
          if (ram_gnt) begin
            word <= word + 1'b1;
            if (word == W_LAST_STATE) begin
              state <= S_IDLE;
            end
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Commit and channel flags
  assign taken       = state == S_TAKE;
  assign state_set   = state == S_TAKE && kind == KIND_START;
  assign state_clear = state == S_TAKE && kind == KIND_CLEAR;
  assign torn        = state == S_TORN && !port_pending && seq_changed;
  assign lock_write  = state == S_STORE && ram_gnt && word == W_LAST_STATE;

  // Dump reads
  always_comb begin
    logic [DUMP_WORD_W-1:0] pair_word;

    case (run)
      RUN_TRACKED:    pair_word = DUMP_WORD_W'(costas ? DUMP_DP_I : DUMP_P_I);
      RUN_PROMPT:     pair_word = DUMP_WORD_W'(DUMP_P_I);
      RUN_EARLY:      pair_word = DUMP_WORD_W'(DUMP_E_I);
      RUN_LATE:       pair_word = DUMP_WORD_W'(DUMP_L_I);
      RUN_VERY_EARLY: pair_word = DUMP_WORD_W'(DUMP_VE_I);
      default:        pair_word = DUMP_WORD_W'(DUMP_VL_I);
    endcase

    rd_req = 1'b1;
    case (state)
      S_STATUS: begin
        rd_word       = DUMP_WORD_W'(DUMP_STATUS);
        port_next_tag = PORT_STATUS_FIRST;
      end
      S_PAIR_I: begin
        rd_word       = pair_word;
        port_next_tag = (run == RUN_TRACKED) ? PORT_TRACKED_I : PORT_PAIR_I;
      end
      S_PAIR_Q: begin
        rd_word       = pair_word + 1'b1;
        port_next_tag = (run == RUN_TRACKED) ? PORT_TRACKED_Q : PORT_PAIR_Q;
      end
      S_CARRIER: begin
        rd_word       = DUMP_WORD_W'(DUMP_CARRIER);
        port_next_tag = PORT_CARRIER;
      end
      S_CODE: begin
        rd_word       = DUMP_WORD_W'(DUMP_CODE);
        port_next_tag = PORT_CODE;
      end
      S_STATUS_LAST: begin
        rd_word       = DUMP_WORD_W'(DUMP_STATUS);
        port_next_tag = PORT_STATUS_LAST;
      end
      default: begin
        rd_req        = 1'b0;
        rd_word       = DUMP_WORD_W'(DUMP_STATUS);
        port_next_tag = PORT_STATUS_FIRST;
      end
    endcase
  end

  // Loop RAM
  assign init_state = {init_carrier, {WORD_SHIFT{1'b0}}};

  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_word  = word;
    ram_wdata = store_data;
    case (state)
      S_COPY: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        case (word)
          W_LOOP: begin
            ram_wdata                              = '0;
            ram_wdata[LOOP_CARRIER_OPEN]           = loop_cfg.carrier_open;
            ram_wdata[LOOP_CODE_OPEN]              = loop_cfg.code_open;
            ram_wdata[LOOP_COSTAS]                 = loop_cfg.costas;
            ram_wdata[LOOP_SHIFT_LSB+:SHIFT_W]     = loop_cfg.lock_shift;
            ram_wdata[LOOP_DLL_SCALE_LSB+:SHIFT_W] = loop_cfg.dll_scale;
            ram_wdata[LOOP_JUMP_LSB+:JUMP_W]       = loop_cfg.jump_count;
            ram_wdata[LOOP_PLL_SCALE_LSB+:SHIFT_W] = loop_cfg.pll_scale;
            ram_wdata[LOOP_FLL_SCALE_LSB+:SHIFT_W] = loop_cfg.fll_scale;
          end
          W_PLL1:      ram_wdata = loop_cfg.pll1;
          W_PLL2:      ram_wdata = loop_cfg.pll2;
          W_PLL3:      ram_wdata = loop_cfg.pll3;
          W_FLL1:      ram_wdata = loop_cfg.fll1;
          W_FLL2:      ram_wdata = loop_cfg.fll2;
          W_DLL1:      ram_wdata = loop_cfg.dll1;
          W_DLL2:      ram_wdata = loop_cfg.dll2;
          W_CLOCK_ON:  ram_wdata = loop_cfg.carrier_lock_on;
          W_CLOCK_OFF: ram_wdata = loop_cfg.carrier_lock_off;
          W_PLOCK_ON:  ram_wdata = loop_cfg.code_lock_on;
          W_PLOCK_OFF: ram_wdata = loop_cfg.code_lock_off;
          W_CF_LO:     ram_wdata = init_state[31:0];
          W_CF_HI:     ram_wdata = 32'(signed'(init_state[STATE_W-1:32]));
          default:     ram_wdata = '0;
        endcase
      end
      S_MODE: begin
        ram_req  = 1'b1;
        ram_word = W_LOOP;
      end
      S_LAST_SEQ: begin
        ram_req  = 1'b1;
        ram_word = W_LAST_SEQ;
      end
      S_LOAD: begin
        ram_req = 1'b1;
      end
      S_STORE: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
      end
      default: ;
    endcase
  end

  // Pending words
  always_comb begin
    wr_req        = 1'b0;
    wr_carrier_en = 1'b0;
    wr_code_en    = 1'b0;
    wr_slew_en    = 1'b0;
    wr_carrier    = carrier_word;
    wr_code       = code_word;
    wr_slew       = jump_late ? SLEW_W'(SLEW_HALF_CHIP) : -SLEW_W'(SLEW_HALF_CHIP);
    if (state == S_START_WORDS) begin
      wr_req        = 1'b1;
      wr_carrier_en = 1'b1;
      wr_code_en    = 1'b1;
      wr_carrier    = init_carrier;
      wr_code       = '0;
    end else if (state == S_PENDING) begin
      wr_carrier_en = !carrier_open;
      wr_code_en    = !code_open;
      wr_slew_en    = jump;
      wr_req        = wr_carrier_en || wr_code_en || wr_slew_en;
    end
  end

  // ===========================================================================
  // Read tags
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_pending     <= 1'b0;
      port_tag         <= PORT_STATUS_FIRST;
      ram_read_out     <= 1'b0;
      ram_out_word     <= '0;
      ram_read_pending <= 1'b0;
      ram_read_word    <= '0;
    end else begin
      if (rd_req && rd_gnt) begin
        port_pending <= 1'b1;
        port_tag     <= port_next_tag;
      end else if (rd_valid) begin
        port_pending <= 1'b0;
      end
      ram_read_out  <= ram_req && ram_gnt && !ram_write;
      ram_out_word  <= ram_word;
      ram_read_pending <= ram_read_out;
      ram_read_word    <= ram_out_word;
    end
  end

  // Loop RAM words reach the datapath a cycle after the macro outputs them,
  // because the macro leaves too little of the cycle for arithmetic.
  assign port_capture   = rd_valid && port_pending;
  assign ram_reads_open = ram_read_out || ram_read_pending;

  // ===========================================================================
  // Datapath
  // ===========================================================================
  dwk_trk_path u_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .update_begin     (update_begin),
      .cordic_start     (cordic_start),
      .run              (run),
      .filter_sum       (filter_sum),
      .filter_words     (filter_words),
      .jump_step        (jump_step),
      .runs_finished    (runs_finished),
      .cordic_busy      (cordic_busy),
      .div_busy         (div_busy),
      .filter_busy      (filter_busy),
      .port_capture     (port_capture),
      .port_tag         (port_tag),
      .rd_data          (rd_data),
      .ram_capture      (ram_read_pending),
      .ram_read_word    (ram_read_word),
      .ram_rdata        (ram_rdata),
      .store_word       (word),
      .service_cycles   (service_cycles),
      .store_data       (store_data),
      .carrier_open     (carrier_open),
      .code_open        (code_open),
      .costas           (costas),
      .seq_changed      (seq_changed),
      .seq_served       (seq_served),
      .carrier_word     (carrier_word),
      .code_word        (code_word),
      .jump             (jump),
      .jump_late        (jump_late),
      .carrier_lock     (carrier_lock),
      .code_lock        (code_lock),
      .carrier_lock_next(carrier_lock_next),
      .code_lock_next   (code_lock_next)
  );

endmodule
