// =============================================================================
// dwk_trk_path.sv : discriminators and loop filters of an update
// =============================================================================

module dwk_trk_path
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Steps of the sequence
    input  logic         update_begin,
    input  logic         cordic_start,
    input  dwk_trk_run_e run,
    input  logic         filter_sum,
    input  logic         filter_words,
    input  logic         jump_step,
    output logic         runs_finished,
    output logic         cordic_busy,
    output logic         div_busy,
    output logic         filter_busy,

    // Dump words
    input logic                 port_capture,
    input dwk_trk_port_e        port_tag,
    input logic          [31:0] rd_data,

    // Loop RAM words
    input  logic                   ram_capture,
    input  logic [LOOP_WORD_W-1:0] ram_read_word,
    input  logic [           31:0] ram_rdata,
    input  logic [LOOP_WORD_W-1:0] store_word,
    input  logic [   CYCLES_W-1:0] service_cycles,
    output logic [           31:0] store_data,

    // Mode and checks
    output logic carrier_open,
    output logic code_open,
    output logic costas,
    output logic seq_changed,
    output logic seq_served,

    // Results
    output logic signed [31:0] carrier_word,
    output logic signed [31:0] code_word,
    output logic               jump,
    output logic               jump_late,
    input  logic               carrier_lock,
    input  logic               code_lock,
    output logic               carrier_lock_next,
    output logic               code_lock_next
);

  localparam int FILTER_CHUNKS = (FILTER_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PADDED_W = FILTER_CHUNKS * CHUNK_W;
  localparam int LAST_CHUNK = FILTER_CHUNKS - 1;
  localparam int TARGETS = 5;

  // Filter sums and the NCO word sums, by the state they are summed into
  typedef enum logic [2:0] {
    TARGET_CARRIER,
    TARGET_RATE,
    TARGET_CODE,
    TARGET_CARRIER_SUM,
    TARGET_CODE_SUM
  } filter_target_e;

  // Mode and dump fields
  logic [SHIFT_W-1:0] pll_scale;
  logic [SHIFT_W-1:0] fll_scale;
  logic [SHIFT_W-1:0] dll_scale;
  logic [SEQ_W-1:0] seq_first;
  logic [SEQ_W-1:0] seq_last;
  logic [SEQ_W-1:0] last_seq;
  logic last_seq_valid;
  logic slew_flag;
  logic signed [31:0] pair_x;
  logic signed [31:0] pair_y;
  logic signed [31:0] dump_carrier;
  logic signed [31:0] dump_code;

  // Discriminators
  dwk_trk_run_e finished_run;
  logic signed [ANGLE_W-1:0] phase_error;
  logic signed [ANGLE_W-1:0] frequency_error;
  logic signed [QUOTIENT_W-1:0] code_error;
  logic signed [QUOTIENT_W-1:0] carrier_ratio;
  logic [MAG_W-1:0] prompt_magnitude;
  logic [MAG_W-1:0] early_magnitude;
  logic [31:0] code_power;
  logic very_early_ahead;
  logic very_late_ahead;
  logic [SQUARE_W-1:0] square_i;

  // Filters
  logic signed [FILTER_W-1:0] filter_state[TARGETS];
  logic signed [FILTER_W-1:0] filter_next[TARGETS];
  logic signed [FILTER_W-1:0] carrier_rate;
  logic signed [FILTER_W-1:0] carrier_frequency;
  logic signed [FILTER_W-1:0] code_frequency;
  logic signed [FILTER_W-1:0] carrier_term;
  logic signed [FILTER_W-1:0] code_term;
  logic signed [FILTER_W-1:0] carrier_saturated;
  logic signed [FILTER_W-1:0] code_saturated;
  logic signed [FILTER_W-1:0] rate_saturated;
  logic signed [FILTER_W-1:0] carrier_sum;
  logic signed [FILTER_W-1:0] code_sum;
  logic signed [FILTER_W-WORD_SHIFT-1:0] carrier_shifted;
  logic signed [FILTER_W-WORD_SHIFT-1:0] code_shifted;
  logic [1:0] word_steps;
  logic words_pending;
  logic filter_busy_sums;

  // Filter sums, one chunk a cycle
  logic term_valid;
  logic [MUL_TAG_W-1:0] term_tag;
  logic [SHIFT_W-1:0] term_scale;
  logic signed [FILTER_W-1:0] term;
  logic add_valid;
  filter_target_e add_target;
  logic signed [FILTER_W-1:0] add_term;
  logic [TARGETS-1:0] add_select;
  logic [FILTER_CHUNKS-1:0] chunk_valid;
  logic [TARGETS-1:0] chunk_select[FILTER_CHUNKS];
  logic [PADDED_W-1:0] chunk_term[FILTER_CHUNKS];
  logic chunk_carry[FILTER_CHUNKS];
  logic [CHUNK_W:0] chunk_sum[FILTER_CHUNKS];

  // Lock results and the angle step
  logic signed [31:0] carrier_metric;
  logic [31:0] code_metric;
  logic [CHUNK_W:0] angle_low;
  logic angle_borrow;
  logic angle_step_valid;
  logic prev_valid;
  logic [ANGLE_W-CHUNK_W-1:0] prev_high;
  logic [CHUNK_W-1:0] angle_step;
  logic [ANGLE_W-CHUNK_W-1:0] angle_high;
  logic [31:0] loop_status_next;
  logic [COUNT_W-1:0] update_count;

  // Loop RAM word and engines
  logic [31:0] ram_data;
  logic cordic_done;
  logic four_quadrant;
  logic [MAG_W-1:0] cordic_magnitude;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic div_start;
  logic div_from_square;
  logic div_for_code;
  logic [DIVISOR_W-1:0] div_first;
  logic [DIVISOR_W-1:0] div_second;
  logic div_done;
  logic signed [QUOTIENT_W-1:0] div_quotient;
  logic mult_in_valid;
  logic signed [31:0] mult_a;
  logic signed [31:0] mult_b;
  logic [MUL_TAG_W-1:0] mult_in_tag;
  logic mult_busy;
  logic mult_out_valid;
  logic signed [PRODUCT_W-1:0] mult_product;
  logic [MUL_TAG_W-1:0] mult_out_tag;
  logic preload;

  // ===========================================================================
  // Saturation
  // ===========================================================================
  localparam int SHIFTED_W = FILTER_W - WORD_SHIFT;
  localparam logic signed [FILTER_W-1:0] STATE_MAX = FILTER_W'({(STATE_W - 1) {1'b1}});
  localparam logic signed [FILTER_W-1:0] STATE_MIN = -STATE_MAX - 1'b1;
  localparam logic signed [SHIFTED_W-1:0] WORD_MAX = SHIFTED_W'(32'sh7FFF_FFFF);
  localparam logic signed [SHIFTED_W-1:0] WORD_MIN = SHIFTED_W'(32'sh8000_0000);
  localparam logic signed [FILTER_W-1:0] WORD_HALF = FILTER_W'(1) <<< (WORD_SHIFT - 1);

  function automatic logic signed [FILTER_W-1:0] saturate_state(
      input logic signed [FILTER_W-1:0] value);
    if (value > STATE_MAX) begin
      return STATE_MAX;
    end else if (value < STATE_MIN) begin
      return STATE_MIN;
    end
    return value;
  endfunction

  // NCO word from a filter sum already shifted right by 16
  function automatic logic signed [31:0] nco_word(input logic signed [SHIFTED_W-1:0] shifted);
    if (shifted > WORD_MAX) begin
      return 32'sh7FFF_FFFF;
    end else if (shifted < WORD_MIN) begin
      return 32'sh8000_0000;
    end
    return 32'(shifted);
  endfunction

  // Loop state is held as its low word and its sign-extended high word
  function automatic logic [31:0] state_high(input logic [STATE_W-33:0] high);
    return 32'(signed'(high));
  endfunction

  function automatic logic signed [FILTER_W-1:0] nco_state(input logic signed [31:0] value);
    return FILTER_W'(value) <<< WORD_SHIFT;
  endfunction

  // ===========================================================================
  // Dump fields
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (port_capture) begin
      case (port_tag)
        PORT_STATUS_FIRST: begin
          seq_first <= rd_data[DST_SEQ_LSB+:SEQ_W];
          slew_flag <= rd_data[DST_SLEW];
        end
        PORT_STATUS_LAST:            seq_last <= rd_data[DST_SEQ_LSB+:SEQ_W];
        PORT_PAIR_I, PORT_TRACKED_I: pair_x <= rd_data;
        PORT_PAIR_Q, PORT_TRACKED_Q: pair_y <= rd_data;
        PORT_CARRIER:                dump_carrier <= rd_data;
        default:                     dump_code <= rd_data;
      endcase
    end
  end

  assign seq_changed = seq_last != seq_first;
  assign seq_served = last_seq_valid && last_seq == seq_first;

  // ===========================================================================
  // CORDIC runs
  // ===========================================================================
  assign four_quadrant = !costas;

  dwk_trk_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cordic_start),
      .four_quadrant(four_quadrant),
      .x_in         (pair_x),
      .y_in         (pair_y),
      .busy         (cordic_busy),
      .done         (cordic_done),
      .magnitude    (cordic_magnitude),
      .angle        (cordic_angle)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_run  <= RUN_TRACKED;
      runs_finished <= 1'b0;
    end else begin
      if (cordic_start) begin
        finished_run <= run;
      end
      // A run of a torn update can still end after the next update begins,
      // so every start clears the flag as well.
      if (update_begin || cordic_start) begin
        runs_finished <= 1'b0;
      end else if (cordic_done && finished_run == RUN_VERY_LATE) begin
        runs_finished <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_done) begin
      case (finished_run)
        RUN_TRACKED: begin
          phase_error <= cordic_angle;
          code_power  <= 32'(cordic_magnitude >> POWER_SHIFT);
          if (!costas) begin
            prompt_magnitude <= cordic_magnitude;
          end
        end
        RUN_PROMPT:     prompt_magnitude <= cordic_magnitude;
        RUN_EARLY:      early_magnitude <= cordic_magnitude;
        RUN_VERY_EARLY: very_early_ahead <= cordic_magnitude > prompt_magnitude;
        RUN_VERY_LATE:  very_late_ahead <= cordic_magnitude > prompt_magnitude;
        default:        ;
      endcase
    end
  end

  // ===========================================================================
  // Normalized errors
  // ===========================================================================
  // The carrier-lock ratio starts from the prompt squares, the code error
  // when the late run ends. At least two runs separate the two, so the
  // divider is always free.
  assign div_from_square = mult_out_valid && mult_out_tag == MUL_SQUARE_Q;
  assign div_start = div_from_square || (cordic_done && finished_run == RUN_LATE);

  // The divider takes (first - second) / (first + second)
  always_comb begin
    if (div_from_square) begin
      div_first  = DIVISOR_W'(square_i);
      div_second = mult_product;
    end else begin
      div_first  = DIVISOR_W'(early_magnitude);
      div_second = DIVISOR_W'(cordic_magnitude);
    end
  end

  dwk_trk_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .first   (div_first),
      .second  (div_second),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(div_quotient)
  );

  always_ff @(posedge clk) begin
    if (div_start) begin
      div_for_code <= !div_from_square;
    end
    if (div_done) begin
      if (div_for_code) begin
        code_error <= div_quotient;
      end else begin
        carrier_ratio <= div_quotient;
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================
  // Squares of the tracked prompt come from the dump port, filter terms from
  // the coefficient reads. The two never meet.
  always_comb begin
    if (port_capture) begin
      mult_in_valid = port_tag == PORT_TRACKED_I || port_tag == PORT_TRACKED_Q;
      mult_a        = rd_data;
      mult_b        = rd_data;
      mult_in_tag   = (port_tag == PORT_TRACKED_I) ? MUL_SQUARE_I : MUL_SQUARE_Q;
    end else begin
      mult_in_valid = ram_capture && ram_read_word >= W_PLL1 && ram_read_word <= W_DLL2;
      mult_a        = ram_data;
      mult_in_tag   = MUL_TAG_W'(ram_read_word);
      if (ram_read_word == W_DLL1 || ram_read_word == W_DLL2) begin
        mult_b = 32'(code_error);
      end else if (ram_read_word == W_FLL1 || ram_read_word == W_FLL2) begin
        mult_b = 32'(frequency_error);
      end else begin
        mult_b = 32'(phase_error);
      end
    end
  end

  dwk_trk_mult #(
      .TAG_W(MUL_TAG_W)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_in_valid),
      .a        (mult_a),
      .b        (mult_b),
      .in_tag   (mult_in_tag),
      .busy     (mult_busy),
      .out_valid(mult_out_valid),
      .product  (mult_product),
      .out_tag  (mult_out_tag)
  );

  // Each product is registered as its filter term before it is summed,
  // shifted by the scale of its loop
  always_comb begin
    case (mult_out_tag)
      MUL_TAG_W'(W_FLL1), MUL_TAG_W'(W_FLL2): term_scale = fll_scale;
      MUL_TAG_W'(W_DLL1), MUL_TAG_W'(W_DLL2): term_scale = dll_scale;
      default:                                term_scale = pll_scale;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= mult_out_valid && mult_out_tag <= MUL_TAG_W'(W_DLL2);
    end
  end

  always_ff @(posedge clk) begin
    if (mult_out_valid) begin
      term     <= FILTER_W'(mult_product >>> (TERM_SHIFT - int'(term_scale)));
      term_tag <= mult_out_tag;
    end
  end

  // ===========================================================================
  // Loop RAM words
  // ===========================================================================
  always_ff @(posedge clk) begin
    ram_data <= ram_rdata;
  end

  assign angle_low = {1'b0, phase_error[CHUNK_W-1:0]} - {1'b0, ram_data[CHUNK_W-1:0]};

  always_ff @(posedge clk) begin
    if (ram_capture) begin
      case (ram_read_word)
        W_LOOP: begin
          carrier_open <= ram_data[LOOP_CARRIER_OPEN];
          code_open    <= ram_data[LOOP_CODE_OPEN];
          costas       <= ram_data[LOOP_COSTAS];
          dll_scale    <= ram_data[LOOP_DLL_SCALE_LSB+:SHIFT_W];
          pll_scale    <= ram_data[LOOP_PLL_SCALE_LSB+:SHIFT_W];
          fll_scale    <= ram_data[LOOP_FLL_SCALE_LSB+:SHIFT_W];
        end
        W_LAST_SEQ: begin
          last_seq       <= ram_data[SEQ_W-1:0];
          last_seq_valid <= ram_data[LAST_SEQ_VALID];
        end
        W_UPDATES: update_count <= ram_data[COUNT_W-1:0];
        W_PREV: begin
          angle_step[CHUNK_W-1:0] <= angle_low[CHUNK_W-1:0];
          angle_borrow            <= angle_low[CHUNK_W];
          prev_high               <= ram_data[ANGLE_W-1:CHUNK_W];
          prev_valid              <= ram_data[PREV_VALID];
        end
        default:   ;
      endcase
    end
  end

  // The angle difference is split after bit 16 with its borrow registered,
  // to shorten the carry chain from the loop RAM word to the FLL error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_step_valid <= 1'b0;
    end else begin
      angle_step_valid <= ram_capture && ram_read_word == W_PREV;
    end
  end

  assign angle_high = phase_error[ANGLE_W-1:CHUNK_W] - prev_high -
      (ANGLE_W - CHUNK_W)'(angle_borrow);

  always_ff @(posedge clk) begin
    if (angle_step_valid) begin
      if (!prev_valid) begin
        frequency_error <= '0;
      end else if (costas) begin
        frequency_error <= ANGLE_W'(signed'({angle_high[ANGLE_W-CHUNK_W-2:0], angle_step}));
      end else begin
        frequency_error <= {angle_high, angle_step};
      end
    end
  end

  // ===========================================================================
  // Lock detectors and bump-jump
  // ===========================================================================
  dwk_trk_lock u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .ram_capture      (ram_capture),
      .ram_read_word    (ram_read_word),
      .ram_data         (ram_data),
      .code_power       (code_power),
      .carrier_ratio    (carrier_ratio),
      .very_early_ahead (very_early_ahead),
      .very_late_ahead  (very_late_ahead),
      .slew_flag        (slew_flag),
      .carrier_lock     (carrier_lock),
      .code_lock        (code_lock),
      .carrier_lock_next(carrier_lock_next),
      .code_lock_next   (code_lock_next),
      .jump_step        (jump_step),
      .jump             (jump),
      .jump_late        (jump_late),
      .carrier_metric   (carrier_metric),
      .code_metric      (code_metric),
      .loop_status_next (loop_status_next)
  );

  // ===========================================================================
  // Loop filters
  // ===========================================================================
  // State words come in well before the first product.
  assign preload           = ram_capture && ram_read_word >= W_CF_LO && ram_read_word <= W_DF_HI;
  assign carrier_frequency = filter_state[TARGET_CARRIER];
  assign carrier_rate      = filter_state[TARGET_RATE];
  assign code_frequency    = filter_state[TARGET_CODE];
  assign carrier_sum       = filter_state[TARGET_CARRIER_SUM];
  assign code_sum          = filter_state[TARGET_CODE_SUM];
  assign rate_saturated    = saturate_state(carrier_rate);
  assign carrier_saturated = saturate_state(carrier_frequency);
  assign code_saturated    = saturate_state(code_frequency);
  assign carrier_shifted   = SHIFTED_W'(carrier_sum >>> WORD_SHIFT);
  assign code_shifted      = SHIFTED_W'(code_sum >>> WORD_SHIFT);

  // Terms summed into a state: products, the rate into the frequency, and
  // the proportional terms and the code word's rounding into the NCO word sums
  always_comb begin
    add_valid  = 1'b0;
    add_target = TARGET_CARRIER;
    add_term   = term;
    if (term_valid) begin
      case (term_tag)
        MUL_TAG_W'(W_PLL2), MUL_TAG_W'(W_FLL1): add_valid = 1'b1;
        MUL_TAG_W'(W_PLL3), MUL_TAG_W'(W_FLL2): begin
          add_valid  = 1'b1;
          add_target = TARGET_RATE;
        end
        MUL_TAG_W'(W_DLL2): begin
          add_valid  = 1'b1;
          add_target = TARGET_CODE;
        end
        default: ;
      endcase
    end else if (filter_sum) begin
      add_valid = 1'b1;
      add_term  = rate_saturated;
    end else if (filter_words) begin
      // The half is added here rather than after the shift, to keep an
      // increment out of the word load. Its first chunk reads the code sum a
      // cycle later, once this step has seeded it.
      add_valid  = 1'b1;
      add_target = TARGET_CODE_SUM;
      add_term   = WORD_HALF;
    end else if (word_steps[0]) begin
      add_valid  = 1'b1;
      add_target = TARGET_CARRIER_SUM;
      add_term   = carrier_term;
    end else if (word_steps[1]) begin
      add_valid  = 1'b1;
      add_target = TARGET_CODE_SUM;
      add_term   = code_term;
    end
  end

  // Every 50-bit sum runs over 16-bit chunks, one a cycle with its carry
  // registered, to shorten the carry chains of the filter sums. A sum into
  // the state that the sum before changed still finds each chunk updated.
  // The request is registered with its state as a one-hot select.
  always_comb begin
    add_select = '0;
    add_select[add_target] = 1'b1;
  end

  always_comb begin
    for (int chunk = 0; chunk < FILTER_CHUNKS; chunk++) begin
      logic [PADDED_W-1:0] state;

      state = '0;
      for (int target = 0; target < TARGETS; target++) begin
        if (chunk_select[chunk][target]) begin
          state = state | PADDED_W'(filter_state[target]);
        end
      end
      chunk_sum[chunk] = {1'b0, state[chunk*CHUNK_W+:CHUNK_W]} +
          {1'b0, chunk_term[chunk][chunk*CHUNK_W+:CHUNK_W]} + (CHUNK_W + 1)'(chunk_carry[chunk]);
    end

    for (int target = 0; target < TARGETS; target++) begin
      filter_next[target] = filter_state[target];
      for (int chunk = 0; chunk < FILTER_CHUNKS - 1; chunk++) begin
        if (chunk_valid[chunk] && chunk_select[chunk][target]) begin
          filter_next[target][chunk*CHUNK_W+:CHUNK_W] = chunk_sum[chunk][CHUNK_W-1:0];
        end
      end
      if (chunk_valid[LAST_CHUNK] && chunk_select[LAST_CHUNK][target]) begin
        filter_next[target][FILTER_W-1:LAST_CHUNK*CHUNK_W] =
            chunk_sum[LAST_CHUNK][FILTER_W-LAST_CHUNK*CHUNK_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid   <= '0;
      word_steps    <= '0;
      words_pending <= 1'b0;
    end else begin
      chunk_valid <= {chunk_valid[FILTER_CHUNKS-2:0], add_valid};
      word_steps  <= {word_steps[0], filter_words};
      if (filter_words) begin
        words_pending <= 1'b1;
      end else if (!filter_busy_sums) begin
        words_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    chunk_select[0] <= add_select;
    chunk_term[0]   <= PADDED_W'(add_term);
    chunk_carry[0]  <= 1'b0;
    for (int chunk = 1; chunk < FILTER_CHUNKS; chunk++) begin
      chunk_select[chunk] <= chunk_select[chunk-1];
      chunk_term[chunk]   <= chunk_term[chunk-1];
      chunk_carry[chunk]  <= chunk_sum[chunk-1][CHUNK_W];
    end
  end

  assign filter_busy_sums = mult_busy || term_valid || chunk_valid != '0 || word_steps != '0;
  assign filter_busy      = filter_busy_sums || words_pending;

  // NCO words once the word sums are complete
  always_ff @(posedge clk) begin
    if (words_pending && !filter_busy_sums) begin
      carrier_word <= nco_word(carrier_shifted);
      code_word    <= nco_word(code_shifted);
    end
  end

  // Filter terms and the square of the tracked I
  always_ff @(posedge clk) begin
    if (term_valid && term_tag == MUL_TAG_W'(W_PLL1)) begin
      carrier_term <= term;
    end
    if (term_valid && term_tag == MUL_TAG_W'(W_DLL1)) begin
      code_term <= term;
    end
    if (mult_out_valid && mult_out_tag == MUL_SQUARE_I) begin
      square_i <= SQUARE_W'(mult_product);
    end
  end

  // States: preload, the chunks of sums, and the step that takes the
  // saturated frequencies into the NCO word sums
  always_ff @(posedge clk) begin
    if (preload) begin
      case (ram_read_word)
        W_CF_LO: filter_state[TARGET_CARRIER][31:0] <= ram_data;
        W_CF_HI:
        filter_state[TARGET_CARRIER][FILTER_W-1:32] <=
            (FILTER_W - 32)'(signed'(ram_data[STATE_W-33:0]));
        W_CR_LO: filter_state[TARGET_RATE][31:0] <= ram_data;
        W_CR_HI:
        filter_state[TARGET_RATE][FILTER_W-1:32] <= (FILTER_W - 32)'(signed'(ram_data[STATE_W-33:0]));
        W_DF_LO: filter_state[TARGET_CODE][31:0] <= ram_data;
        default:
        filter_state[TARGET_CODE][FILTER_W-1:32] <= (FILTER_W - 32)'(signed'(ram_data[STATE_W-33:0]));
      endcase
    end else if (filter_words) begin
      filter_state[TARGET_CARRIER_SUM] <= carrier_saturated;
      filter_state[TARGET_CODE_SUM]    <= code_saturated;
      if (carrier_open) begin
        filter_state[TARGET_CARRIER] <= nco_state(dump_carrier);
      end else begin
        filter_state[TARGET_CARRIER] <= carrier_saturated;
      end
      if (code_open) begin
        filter_state[TARGET_CODE] <= nco_state(dump_code);
      end else begin
        filter_state[TARGET_CODE] <= code_saturated;
      end
    end else begin
      filter_state <= filter_next;
      if (filter_sum) begin
        filter_state[TARGET_RATE] <= carrier_open ? '0 : rate_saturated;
      end
    end
  end

  // ===========================================================================
  // State written back
  // ===========================================================================
  always_comb begin
    case (store_word)
      W_CF_LO:        store_data = carrier_frequency[31:0];
      W_CF_HI:        store_data = state_high(carrier_frequency[STATE_W-1:32]);
      W_CR_LO:        store_data = carrier_rate[31:0];
      W_CR_HI:        store_data = state_high(carrier_rate[STATE_W-1:32]);
      W_DF_LO:        store_data = code_frequency[31:0];
      W_DF_HI:        store_data = state_high(code_frequency[STATE_W-1:32]);
      W_PREV:         store_data = {1'b1, 7'b0, phase_error};
      W_LAST_SEQ:     store_data = {15'b0, 1'b1, seq_first};
      W_LOOP_STATUS:  store_data = loop_status_next;
      W_CARRIER_LOCK: store_data = carrier_metric;
      W_CODE_LOCK:    store_data = code_metric;
      default:        store_data = {service_cycles, update_count + 1'b1};
    endcase
  end

endmodule
