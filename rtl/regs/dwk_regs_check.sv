// =============================================================================
// dwk_regs_check.sv : commit checks of a staged channel configuration
// =============================================================================

module dwk_regs_check
  import dwk_pkg::*;
  import dwk_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  dwk_gen_cfg_t                   pilot,
    input  dwk_gen_cfg_t                   data,
    input  logic         [SPACING_E_W-1:0] early_spacing,
    input  logic         [SPACING_V_W-1:0] very_early_spacing,
    input  logic         [   EPOCHS_W-1:0] epochs,
    input  logic                           ref_data,
    input  logic         [           31:0] base_rate,
    input  logic         [  CHANNEL_W-1:0] channel,
    input  logic         [            1:0] mode,
    input  logic                           code_ready,
    output logic                           done,
    output logic         [     CHECKS-1:0] failed,
    output logic                           not_ready
);

  localparam int PRODUCT_W = EPOCHS_W + CHIP_W;
  localparam int FACTOR_W = $clog2(INTEG_MAX_SAMPLES + 1);
  localparam int LIMIT_W = FACTOR_W + 32;
  localparam int CHUNKS = 4;
  localparam int CHUNK_W = LIMIT_W / CHUNKS;

  // Chunk sums of a carry-save pair without and with a carry in, each with
  // its own carry out
  function automatic logic [CHUNKS-1:0][1:0][CHUNK_W:0] chunk_sums(input logic [LIMIT_W-1:0] sum,
                                                                   input logic [LIMIT_W-1:0] carry);
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_sums[chunk][0] = {1'b0, sum[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, carry[chunk*CHUNK_W+:CHUNK_W]};
      chunk_sums[chunk][1] = {1'b0, sum[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, carry[chunk*CHUNK_W+:CHUNK_W]}
                           + (CHUNK_W + 1)'(1);
    end
  endfunction

  // Carries between the chunks select the sums
  function automatic logic [LIMIT_W-1:0] chunks_joined(
      input logic [CHUNKS-1:0][1:0][CHUNK_W:0] chunks);
    logic carry_in;
    carry_in = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunks_joined[chunk*CHUNK_W+:CHUNK_W] = chunks[chunk][carry_in][CHUNK_W-1:0];
      carry_in = chunks[chunk][carry_in][CHUNK_W];
    end
  endfunction

  // ===========================================================================
  // Generator fields
  // ===========================================================================
  localparam int WORD_CHIPS_W = 6;
  localparam int WORD_SPAN_W = CHIP_W - WORD_CHIPS_W + 1;
  localparam int WORD_END_W = CODE_BASE_W + 1;

  function automatic logic generator_ok(
      input logic [3:0] stages, input logic [CHIP_W-1:0] length, input logic [STAGES_MAX-1:0] taps1,
      input logic [STAGES_MAX-1:0] taps2, input logic [STAGES_MAX-1:0] init1,
      input logic [STAGES_MAX-1:0] init2, input logic [SEC_W-1:0] sec_length,
      input logic [SEC_W-1:0] sec_start, input logic memory, input logic [CODE_BASE_W-1:0] base);
    logic [ STAGES_MAX-1:0] above;
    logic [ STAGES_MAX-1:0] top;
    logic                   stages_ok;
    logic                   taps_ok;
    logic                   init_ok;
    logic                   sec_ok;
    logic [WORD_SPAN_W-1:0] words;
    logic [ WORD_END_W-1:0] word_end;
    logic                   gold_ok;
    logic                   memory_ok;

    stages_ok = stages >= 4'(STAGES_MIN) && stages <= 4'(STAGES_MAX);
    for (int bit_index = 0; bit_index < STAGES_MAX; bit_index++) begin
      above[bit_index] = bit_index >= int'(stages);
      top[bit_index]   = bit_index == int'(stages) - 1;
    end

    taps_ok = (taps1 & above) == '0 && (taps2 & above) == '0
           && (taps1 & top) != '0 && (taps2 & top) != '0;
    init_ok = (init1 & above) == '0 && (init2 & above) == '0;
    sec_ok = sec_length <= SEC_W'(SEC_MAX) && (sec_length == '0 || sec_start < sec_length);

    // A memory code must end within the code SRAM, ceil(LENGTH / 64) words from BASE
    words = WORD_SPAN_W'(({1'b0, length} + (CHIP_W + 1)'(2 ** WORD_CHIPS_W - 1)) >> WORD_CHIPS_W);
    word_end = WORD_END_W'(base) + WORD_END_W'(words);
    gold_ok = stages_ok && taps_ok && init_ok;
    memory_ok = length <= CHIP_W'(CODE_MEMORY_MAX) && word_end <= WORD_END_W'(CODE_WORDS);

    generator_ok = length != '0 && sec_ok && (memory ? memory_ok : gold_ok);
  endfunction

  // The secondary bits need no check
  logic unused_fields;

  assign unused_fields = ^{pilot.sec_bits, data.sec_bits};

  // ===========================================================================
  // Rate limits
  // ===========================================================================
  // The limits are formed from the staged rate without waiting for a start,
  // over three edges: carry-save products, chunk sums, joined chunks. The
  // staged rate cannot change within two cycles of the COMMIT write, because
  // both are APB writes, so the limits are valid when stage 1 would have
  // taken them.
  logic [LIMIT_W-1:0] low_sum_next;
  logic [LIMIT_W-1:0] low_carry_next;
  logic [LIMIT_W-1:0] high_sum_next;
  logic [LIMIT_W-1:0] high_carry_next;
  logic [LIMIT_W-1:0] low_sum;
  logic [LIMIT_W-1:0] low_carry;
  logic [LIMIT_W-1:0] high_sum;
  logic [LIMIT_W-1:0] high_carry;
  logic [CHUNKS-1:0][1:0][CHUNK_W:0] low_chunks;
  logic [CHUNKS-1:0][1:0][CHUNK_W:0] high_chunks;
  logic [LIMIT_W-1:0] low_limit;
  logic [LIMIT_W-1:0] high_limit;

  dwk_regs_scale #(
      .FACTOR_W(FACTOR_W),
      .WIDTH   (LIMIT_W),
      .FACTOR  (FACTOR_W'(INTEG_MIN_SAMPLES))
  ) u_low_scale (
      .value(base_rate),
      .sum  (low_sum_next),
      .carry(low_carry_next)
  );

  dwk_regs_scale #(
      .FACTOR_W(FACTOR_W),
      .WIDTH   (LIMIT_W),
      .FACTOR  (FACTOR_W'(INTEG_MAX_SAMPLES))
  ) u_high_scale (
      .value(base_rate),
      .sum  (high_sum_next),
      .carry(high_carry_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_sum     <= '0;
      low_carry   <= '0;
      high_sum    <= '0;
      high_carry  <= '0;
      low_chunks  <= '0;
      high_chunks <= '0;
      low_limit   <= '0;
      high_limit  <= '0;
    end else begin
      low_sum     <= low_sum_next;
      low_carry   <= low_carry_next;
      high_sum    <= high_sum_next;
      high_carry  <= high_carry_next;
      low_chunks  <= chunk_sums(low_sum, low_carry);
      high_chunks <= chunk_sums(high_sum, high_carry);
      low_limit   <= chunks_joined(low_chunks);
      high_limit  <= chunks_joined(high_chunks);
    end
  end

  // ===========================================================================
  // Length product
  // ===========================================================================
  // The product is also formed from the staged fields without waiting for a
  // start, over two edges (operands, then two partial products), which stage
  // 1 adds. This relies on the same two quiet cycles as the limits.
  localparam int LENGTH_SPLIT = CHIP_W / 2;

  logic [ EPOCHS_W-1:0] epochs_held;
  logic [   CHIP_W-1:0] length_held;
  logic [PRODUCT_W-1:0] low_product;
  logic [PRODUCT_W-1:0] high_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epochs_held  <= '0;
      length_held  <= '0;
      low_product  <= '0;
      high_product <= '0;
    end else begin
      epochs_held  <= epochs;
      length_held  <= ref_data ? data.length : pilot.length;
      low_product  <= PRODUCT_W'(epochs_held) * PRODUCT_W'(length_held[LENGTH_SPLIT-1:0]);
      high_product <= PRODUCT_W'(epochs_held) * PRODUCT_W'(length_held[CHIP_W-1:LENGTH_SPLIT]);
    end
  end

  // ===========================================================================
  // Stage 1: field checks and products
  // ===========================================================================
  logic [   CHECKS-1:0] field_failed;
  logic [PRODUCT_W-1:0] length_product;
  logic                 memory_not_ready;
  logic                 stage1_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid     <= 1'b0;
      field_failed     <= '0;
      length_product   <= '0;
      memory_not_ready <= 1'b0;
    end else begin
      stage1_valid <= start;
      if (start) begin
        field_failed[CHECK_PILOT] <= !generator_ok(
            pilot.stages,
            pilot.length,
            pilot.taps1,
            pilot.taps2,
            pilot.init1,
            pilot.init2,
            pilot.sec_length,
            pilot.sec_start,
            pilot.memory,
            pilot.base
        );
        field_failed[CHECK_DATA] <= !generator_ok(
            data.stages,
            data.length,
            data.taps1,
            data.taps2,
            data.init1,
            data.init2,
            data.sec_length,
            data.sec_start,
            data.memory,
            data.base
        );
        field_failed[CHECK_SPACING] <= early_spacing == '0
                                    || early_spacing > SPACING_E_W'(16)
                                    || SPACING_V_W'(early_spacing) > very_early_spacing
                                    || very_early_spacing > SPACING_V_W'(32);
        field_failed[CHECK_EPOCHS] <= epochs == '0 || epochs > EPOCHS_W'(EPOCHS_MAX);
        field_failed[CHECK_RATE] <= base_rate == '0 || base_rate >= RATE_LIMIT;
        field_failed[CHECK_INTEGRATION] <= 1'b0;
        field_failed[CHECK_COMMAND] <= 32'(channel) >= NUM_CHANNELS || mode == 2'd3;
        length_product <= low_product + (high_product << LENGTH_SPLIT);

        // Memory-code start before READY
        memory_not_ready <= mode == COMMIT_START && (pilot.memory || data.memory) && !code_ready;
      end
    end
  end

  // ===========================================================================
  // Stage 2: integration length
  // ===========================================================================
  // The scaled length is a whole multiple of 2^32, so its upper bits are
  // compared with those of the limits, and a fraction rounds the low limit up.
  logic [FACTOR_W-1:0] length_whole;
  logic [FACTOR_W-1:0] low_whole;
  logic                low_fraction;
  logic [FACTOR_W-1:0] high_whole;
  logic                unused_high_fraction;
  logic                integration_failed;

  assign length_whole = FACTOR_W'(length_product);
  assign low_whole = low_limit[LIMIT_W-1:32];
  assign low_fraction = low_limit[31:0] != '0;
  assign high_whole = high_limit[LIMIT_W-1:32];
  assign unused_high_fraction = ^high_limit[31:0];
  assign integration_failed = length_whole < low_whole
                           || length_whole == low_whole && low_fraction
                           || length_whole > high_whole;

  assign done = stage1_valid;
  assign failed = field_failed | (CHECKS'(integration_failed) << CHECK_INTEGRATION);
  assign not_ready = memory_not_ready;

endmodule
