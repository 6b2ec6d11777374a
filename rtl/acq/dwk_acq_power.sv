// =============================================================================
// dwk_acq_power.sv : pipelined hypothesis power from the drained sums
// =============================================================================

module dwk_acq_power
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    abort,
    input  acq_sums_t               sums,
    input  acq_tag_t                sums_tag,
    output logic      [POWER_W-1:0] power,
    output acq_tag_t                power_tag
);

  localparam int PARTS = 4;
  localparam int TERMS = 2 * PARTS;
  localparam int HALF_W = MAG_W / 2;
  localparam int LOWER_W = 6;
  localparam int STAGES = 12;
  localparam int WIDE_W = SUM_W + 1;
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int SPLIT = SQUARE_W / 2;
  localparam int COMPARE_SPLIT = POWER_FULL_W / 2;

  acq_tag_t stage_tag[1:STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_tag[1] <= sums_tag;
      for (int stage = 2; stage <= STAGES; stage++) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // ===========================================================================
  // Sum and difference of the partial sums
  // ===========================================================================

  // The split sums are first made whole. Terms 0 to 3 are then the whole
  // sums S1 + S2 and terms 4 to 7 the differences S1 - S2 = 2 * S1 - S, with
  // S1 the whole sum when the wrap never came.
  logic signed [ SUM_W-1:0] total[PARTS];
  logic signed [ SUM_W-1:0] first[PARTS];
  logic signed [WIDE_W-1:0] term [TERMS];

  function automatic logic [SUM_W-1:0] whole(input acq_sum_t sum);
    whole = {sum.high + HIGH_W'(signed'(sum.step)), sum.low};
  endfunction

  always_ff @(posedge clk) begin
    total[0] <= whole(sums.sin_i);
    total[1] <= whole(sums.sin_q);
    total[2] <= whole(sums.cos_i);
    total[3] <= whole(sums.cos_q);
    first[0] <= whole(sums.split ? sums.first_sin_i : sums.sin_i);
    first[1] <= whole(sums.split ? sums.first_sin_q : sums.sin_q);
    first[2] <= whole(sums.split ? sums.first_cos_i : sums.cos_i);
    first[3] <= whole(sums.split ? sums.first_cos_q : sums.cos_q);
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      term[part]       <= WIDE_W'(total[part]);
      term[PARTS+part] <= (WIDE_W'(first[part]) <<< 1) - WIDE_W'(total[part]);
    end
  end

  // ===========================================================================
  // Squares
  // ===========================================================================

  // Each magnitude is below 2^22 and is squared from its two 11-bit halves.
  // Every 11-bit product is formed from the upper 5 and the lower 6 bits of
  // one factor in one stage and summed in the next.
  localparam int PART_W = HALF_W + LOWER_W;

  typedef enum int {
    HIGH_HIGH,
    HIGH_LOW,
    LOW_LOW
  } product_e;

  logic [   MAG_W-1:0] magnitude[TERMS];
  logic [  HALF_W-1:0] factor_a [TERMS][3];
  logic [  HALF_W-1:0] factor_b [TERMS][3];
  logic [  PART_W-1:0] part_high[TERMS][3];
  logic [  PART_W-1:0] part_low [TERMS][3];
  logic [   MAG_W-1:0] product  [TERMS][3];
  logic [SQUARE_W-1:0] square   [TERMS];

  always_comb begin
    for (int index = 0; index < TERMS; index++) begin
      factor_a[index][HIGH_HIGH] = magnitude[index][MAG_W-1-:HALF_W];
      factor_b[index][HIGH_HIGH] = magnitude[index][MAG_W-1-:HALF_W];
      factor_a[index][HIGH_LOW]  = magnitude[index][MAG_W-1-:HALF_W];
      factor_b[index][HIGH_LOW]  = magnitude[index][HALF_W-1:0];
      factor_a[index][LOW_LOW]   = magnitude[index][HALF_W-1:0];
      factor_b[index][LOW_LOW]   = magnitude[index][HALF_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < TERMS; index++) begin
      magnitude[index] <= MAG_W'(term[index][WIDE_W-1] ? -term[index] : term[index]);
      for (int kind = 0; kind < 3; kind++) begin
        part_high[index][kind] <= PART_W'(factor_a[index][kind]) *
            PART_W'(factor_b[index][kind][HALF_W-1:LOWER_W]);
        part_low[index][kind] <= PART_W'(factor_a[index][kind]) *
            PART_W'(factor_b[index][kind][LOWER_W-1:0]);
        product[index][kind] <= (MAG_W'(part_high[index][kind]) << LOWER_W) +
            MAG_W'(part_low[index][kind]);
      end
      square[index] <= (SQUARE_W'(product[index][HIGH_HIGH]) << MAG_W) +
          (SQUARE_W'(product[index][HIGH_LOW]) << (HALF_W + 1)) +
          SQUARE_W'(product[index][LOW_LOW]);
    end
  end

  // ===========================================================================
  // Powers of the sum and of the difference
  // ===========================================================================

  // Every wide add and compare is split into a low and a high half in
  // consecutive stages, with the carry or the partial result registered
  // between them, to keep each carry chain near 22 bits.
  logic [           SPLIT:0] pair_low     [4];
  logic [SQUARE_W-SPLIT-1:0] pair_high    [4] [2];
  logic [        PAIR_W-1:0] pair_sum     [4];
  logic [           SPLIT:0] power_low    [2];
  logic [  PAIR_W-SPLIT-1:0] power_high   [2] [2];
  logic [  POWER_FULL_W-1:0] power_plus;
  logic [  POWER_FULL_W-1:0] power_minus;
  logic [       POWER_W-1:0] held_plus;
  logic [       POWER_W-1:0] held_minus;
  logic                      high_greater;
  logic                      high_equal;
  logic                      low_not_less;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < 4; pair++) begin
      pair_low[pair] <= {1'b0, square[2*pair][SPLIT-1:0]} + {1'b0, square[2*pair+1][SPLIT-1:0]};
      pair_high[pair][0] <= square[2*pair][SQUARE_W-1:SPLIT];
      pair_high[pair][1] <= square[2*pair+1][SQUARE_W-1:SPLIT];
      pair_sum[pair] <= {
        (PAIR_W - SPLIT)'(pair_high[pair][0]) + (PAIR_W - SPLIT)'(pair_high[pair][1]) +
            (PAIR_W - SPLIT)'(pair_low[pair][SPLIT]),
        pair_low[pair][SPLIT-1:0]
      };
    end

    for (int side = 0; side < 2; side++) begin
      power_low[side] <= {1'b0, pair_sum[2*side][SPLIT-1:0]} +
          {1'b0, pair_sum[2*side+1][SPLIT-1:0]};
      power_high[side][0] <= pair_sum[2*side][PAIR_W-1:SPLIT];
      power_high[side][1] <= pair_sum[2*side+1][PAIR_W-1:SPLIT];
    end
    power_plus <= {
      (POWER_FULL_W - SPLIT)'(power_high[0][0]) + (POWER_FULL_W - SPLIT)'(power_high[0][1]) +
          (POWER_FULL_W - SPLIT)'(power_low[0][SPLIT]),
      power_low[0][SPLIT-1:0]
    };
    power_minus <= {
      (POWER_FULL_W - SPLIT)'(power_high[1][0]) + (POWER_FULL_W - SPLIT)'(power_high[1][1]) +
          (POWER_FULL_W - SPLIT)'(power_low[1][SPLIT]),
      power_low[1][SPLIT-1:0]
    };

    held_plus <= power_plus[POWER_SHIFT+:POWER_W];
    held_minus <= power_minus[POWER_SHIFT+:POWER_W];
    high_greater <= power_plus[POWER_FULL_W-1:COMPARE_SPLIT] >
        power_minus[POWER_FULL_W-1:COMPARE_SPLIT];
    high_equal <= power_plus[POWER_FULL_W-1:COMPARE_SPLIT] ==
        power_minus[POWER_FULL_W-1:COMPARE_SPLIT];
    low_not_less <= power_plus[COMPARE_SPLIT-1:0] >= power_minus[COMPARE_SPLIT-1:0];
  end

  // The power is below 2^43, so bits 42:11 hold all of it
  always_ff @(posedge clk) begin
    if (high_greater || (high_equal && low_not_less)) begin
      power <= held_plus;
    end else begin
      power <= held_minus;
    end
  end

  assign power_tag = stage_tag[STAGES];

endmodule
