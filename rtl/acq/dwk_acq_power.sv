// =============================================================================
// dwk_acq_power.sv : pipelined hypothesis and quarter cell powers
// =============================================================================

module dwk_acq_power
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    abort,
    input  logic                    boc,
    input  acq_sums_t               sums,
    input  acq_tag_t                sums_tag,
    output logic      [POWER_W-1:0] power,
    output logic                    power_quarter,
    output acq_tag_t                power_tag
);

  localparam int PARTS = 4;
  localparam int CELLS = 2;
  localparam int TERMS = 2 * PARTS;
  localparam int HALF_W = MAG_W / 2;
  localparam int LOWER_W = 6;
  localparam int STAGES = 16;
  localparam int WIDE_W = SUM_W + 1;
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int CELL_W = PAIR_W + 2;
  localparam int SPLIT = SQUARE_W / 2;
  localparam int COMPARE_SPLIT = CELL_W / 2;

  typedef enum int {
    SIN_I,
    SIN_Q,
    COS_I,
    COS_Q
  } part_e;

  typedef enum int {
    OWN,
    QUARTER
  } cell_e;

  // ===========================================================================
  // Held correlator
  // ===========================================================================

  // A drained correlator waits for the next one, its neighbour h(i + 1),
  // which may come a pass later. The last hypothesis of a bin has none and
  // leaves in the cycle after it arrives. ABORT drops the held correlator,
  // so a later job never pairs with it.
  acq_sums_t held;
  acq_tag_t  held_tag;
  logic      emit;
  logic      neighbour;

  assign emit      = held_tag.valid && (sums_tag.valid || held_tag.bin_last);
  assign neighbour = boc && sums_tag.valid && !held_tag.bin_last;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      held_tag <= '0;
    end else if (sums_tag.valid) begin
      held_tag <= sums_tag;
    end else if (emit) begin
      held_tag <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_tag.valid) begin
      held <= sums;
    end
  end

  // ===========================================================================
  // Tags and cell enables
  // ===========================================================================
  acq_tag_t stage_tag    [1:STAGES];
  logic     stage_quarter[1:STAGES];
  logic     stage_whole  [     1:2];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        stage_tag[stage]     <= '0;
        stage_quarter[stage] <= 1'b0;
      end
      stage_whole[1] <= 1'b0;
      stage_whole[2] <= 1'b0;
    end else begin
      stage_tag[1]     <= emit ? held_tag : '0;
      stage_quarter[1] <= emit && neighbour;
      stage_whole[1]   <= emit && neighbour && sums_tag.hyp == '0;
      for (int stage = 2; stage <= STAGES; stage++) begin
        stage_tag[stage]     <= stage_tag[stage-1];
        stage_quarter[stage] <= stage_quarter[stage-1];
      end
      stage_whole[2] <= stage_whole[1];
    end
  end

  // ===========================================================================
  // Whole sums of the held correlator and its neighbour
  // ===========================================================================

  // first holds S1, or S when the wrap never came
  logic signed [SUM_W-1:0] own_total [PARTS];
  logic signed [SUM_W-1:0] own_first [PARTS];
  logic signed [SUM_W-1:0] next_total[PARTS];
  logic signed [SUM_W-1:0] next_first[PARTS];

  function automatic logic [SUM_W-1:0] whole(input acq_sum_t sum);
    whole = {sum.high + HIGH_W'(signed'(sum.step)), sum.low};
  endfunction

  // Whole sum of one part, or its first partial sum when that is asked for
  function automatic logic [SUM_W-1:0] part_sum(input acq_sums_t from, input int part,
                                                input logic first);
    logic split;
    split = first && from.split;
    case (part)
      SIN_I:   part_sum = whole(split ? from.first_sin_i : from.sin_i);
      SIN_Q:   part_sum = whole(split ? from.first_sin_q : from.sin_q);
      COS_I:   part_sum = whole(split ? from.first_cos_i : from.cos_i);
      default: part_sum = whole(split ? from.first_cos_q : from.cos_q);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      own_total[part]  <= part_sum(held, part, 1'b0);
      own_first[part]  <= part_sum(held, part, 1'b1);
      next_total[part] <= part_sum(sums, part, 1'b0);
      next_first[part] <= part_sum(sums, part, 1'b1);
    end
  end

  // ===========================================================================
  // Quarter cell sums
  // ===========================================================================

  // S' = (S(h) + S(g) + C(h) - C(g)) / 2 and C' = (S(g) - S(h) - C(h) - C(g)) / 2,
  // each numerator even, for the I and Q parts and for the whole and first sums
  localparam int NUMERATOR_W = SUM_W + 2;

  typedef enum int {
    KIND_TOTAL,
    KIND_FIRST
  } kind_e;

  logic signed [  SUM_W:0] sum_sine  [2][2];
  logic signed [  SUM_W:0] diff_sine [2][2];
  logic signed [  SUM_W:0] sum_cos   [2][2];
  logic signed [  SUM_W:0] diff_cos  [2][2];
  logic signed [SUM_W-1:0] own_late  [2][PARTS];
  logic signed [SUM_W-1:0] own_later [2][PARTS];
  logic signed [SUM_W-1:0] quarter   [2][PARTS];

  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      // side 0 the I parts, side 1 the Q parts
      sum_sine[KIND_TOTAL][side] <= (SUM_W + 1)'(own_total[SIN_I+side]) +
          (SUM_W + 1)'(own_total[COS_I+side]);
      diff_sine[KIND_TOTAL][side] <= (SUM_W + 1)'(next_total[SIN_I+side]) -
          (SUM_W + 1)'(next_total[COS_I+side]);
      sum_cos[KIND_TOTAL][side] <= (SUM_W + 1)'(next_total[SIN_I+side]) -
          (SUM_W + 1)'(own_total[SIN_I+side]);
      diff_cos[KIND_TOTAL][side] <= (SUM_W + 1)'(own_total[COS_I+side]) +
          (SUM_W + 1)'(next_total[COS_I+side]);
      sum_sine[KIND_FIRST][side] <= (SUM_W + 1)'(own_first[SIN_I+side]) +
          (SUM_W + 1)'(own_first[COS_I+side]);
      diff_sine[KIND_FIRST][side] <= (SUM_W + 1)'(next_first[SIN_I+side]) -
          (SUM_W + 1)'(next_first[COS_I+side]);
      sum_cos[KIND_FIRST][side] <= (SUM_W + 1)'(next_first[SIN_I+side]) -
          (SUM_W + 1)'(own_first[SIN_I+side]);
      diff_cos[KIND_FIRST][side] <= (SUM_W + 1)'(own_first[COS_I+side]) +
          (SUM_W + 1)'(next_first[COS_I+side]);
    end
    for (int part = 0; part < PARTS; part++) begin
      own_late[KIND_TOTAL][part]  <= own_total[part];
      own_late[KIND_FIRST][part]  <= own_first[part];
      own_later[KIND_TOTAL][part] <= own_late[KIND_TOTAL][part];
      own_later[KIND_FIRST][part] <= own_late[KIND_FIRST][part];
    end
  end

  // The halves are below 2^22 in magnitude, so the top bits are dropped.
  // The cell before hypothesis 0 takes the whole sums as its first sums.
  logic signed [NUMERATOR_W-1:0] numerator[2][PARTS];

  always_comb begin
    for (int kind = 0; kind < 2; kind++) begin
      for (int side = 0; side < 2; side++) begin
        numerator[kind][SIN_I+side] = NUMERATOR_W'(sum_sine[kind][side]) +
            NUMERATOR_W'(diff_sine[kind][side]);
        numerator[kind][COS_I+side] = NUMERATOR_W'(sum_cos[kind][side]) -
            NUMERATOR_W'(diff_cos[kind][side]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      quarter[KIND_TOTAL][part] <= numerator[KIND_TOTAL][part][SUM_W:1];
      quarter[KIND_FIRST][part] <= stage_whole[2] ? numerator[KIND_TOTAL][part][SUM_W:1] :
          numerator[KIND_FIRST][part][SUM_W:1];
    end
  end

  // ===========================================================================
  // Sum and difference of the partial sums
  // ===========================================================================

  // Terms 0 to 3 are the whole sums S1 + S2 of a cell and terms 4 to 7 the
  // differences S1 - S2 = 2 * S1 - S
  logic signed [WIDE_W-1:0] term[CELLS][TERMS];

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      term[OWN][part] <= WIDE_W'(own_later[KIND_TOTAL][part]);
      term[OWN][PARTS+part] <= (WIDE_W'(own_later[KIND_FIRST][part]) <<< 1) -
          WIDE_W'(own_later[KIND_TOTAL][part]);
      term[QUARTER][part] <= WIDE_W'(quarter[KIND_TOTAL][part]);
      term[QUARTER][PARTS+part] <= (WIDE_W'(quarter[KIND_FIRST][part]) <<< 1) -
          WIDE_W'(quarter[KIND_TOTAL][part]);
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

  logic [   MAG_W-1:0] magnitude[CELLS][TERMS];
  logic [  HALF_W-1:0] factor_a [CELLS][TERMS][3];
  logic [  HALF_W-1:0] factor_b [CELLS][TERMS][3];
  logic [  PART_W-1:0] part_high[CELLS][TERMS][3];
  logic [  PART_W-1:0] part_low [CELLS][TERMS][3];
  logic [   MAG_W-1:0] product  [CELLS][TERMS][3];
  logic [SQUARE_W-1:0] square   [CELLS][TERMS];

  always_comb begin
    for (int number = 0; number < CELLS; number++) begin
      for (int index = 0; index < TERMS; index++) begin
        factor_a[number][index][HIGH_HIGH] = magnitude[number][index][MAG_W-1-:HALF_W];
        factor_b[number][index][HIGH_HIGH] = magnitude[number][index][MAG_W-1-:HALF_W];
        factor_a[number][index][HIGH_LOW]  = magnitude[number][index][MAG_W-1-:HALF_W];
        factor_b[number][index][HIGH_LOW]  = magnitude[number][index][HALF_W-1:0];
        factor_a[number][index][LOW_LOW]   = magnitude[number][index][HALF_W-1:0];
        factor_b[number][index][LOW_LOW]   = magnitude[number][index][HALF_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int number = 0; number < CELLS; number++) begin
      for (int index = 0; index < TERMS; index++) begin
        magnitude[number][index] <= MAG_W'(term[number][index][WIDE_W-1] ?
                                         -term[number][index] : term[number][index]);
        for (int kind = 0; kind < 3; kind++) begin
          part_high[number][index][kind] <= PART_W'(factor_a[number][index][kind]) *
              PART_W'(factor_b[number][index][kind][HALF_W-1:LOWER_W]);
          part_low[number][index][kind] <= PART_W'(factor_a[number][index][kind]) *
              PART_W'(factor_b[number][index][kind][LOWER_W-1:0]);
          product[number][index][kind] <= (MAG_W'(part_high[number][index][kind]) << LOWER_W) +
              MAG_W'(part_low[number][index][kind]);
        end
        square[number][index] <= (SQUARE_W'(product[number][index][HIGH_HIGH]) << MAG_W) +
            (SQUARE_W'(product[number][index][HIGH_LOW]) << (HALF_W + 1)) +
            SQUARE_W'(product[number][index][LOW_LOW]);
      end
    end
  end

  // ===========================================================================
  // Cell powers
  // ===========================================================================

  // Pair p of a cell sums the squares of terms 2p and 2p + 1: the sine and
  // cosine powers of the sum, then of the difference. Every wide add and
  // compare is split into a low and a high half in consecutive stages, with
  // the carry or the partial result registered between them, to keep each
  // carry chain near 22 bits.
  logic [           SPLIT:0] pair_low  [CELLS][4];
  logic [SQUARE_W-SPLIT-1:0] pair_high [CELLS][4] [2];
  logic [        PAIR_W-1:0] pair_sum  [CELLS][4];
  logic [           SPLIT:0] side_low  [CELLS][2];
  logic [  CELL_W-SPLIT-1:0] side_high [CELLS][2] [2];
  logic [        CELL_W-1:0] side_power[CELLS][2];

  always_ff @(posedge clk) begin
    for (int number = 0; number < CELLS; number++) begin
      for (int pair = 0; pair < 4; pair++) begin
        pair_low[number][pair] <= {1'b0, square[number][2*pair][SPLIT-1:0]} +
            {1'b0, square[number][2*pair+1][SPLIT-1:0]};
        pair_high[number][pair][0] <= square[number][2*pair][SQUARE_W-1:SPLIT];
        pair_high[number][pair][1] <= square[number][2*pair+1][SQUARE_W-1:SPLIT];
        pair_sum[number][pair] <= {
          (PAIR_W - SPLIT)'(pair_high[number][pair][0]) +
              (PAIR_W - SPLIT)'(pair_high[number][pair][1]) +
              (PAIR_W - SPLIT)'(pair_low[number][pair][SPLIT]),
          pair_low[number][pair][SPLIT-1:0]
        };
      end

      // Twice the sine power plus the cosine power, of the sum and of the difference
      for (int side = 0; side < 2; side++) begin
        side_low[number][side] <= {pair_sum[number][2*side][SPLIT-2:0], 1'b0} +
            {1'b0, pair_sum[number][2*side+1][SPLIT-1:0]};
        side_high[number][side][0] <= (CELL_W - SPLIT)'(pair_sum[number][2*side][PAIR_W-1:SPLIT-1]);
        side_high[number][side][1] <= (CELL_W - SPLIT)'(pair_sum[number][2*side+1][PAIR_W-1:SPLIT]);
        side_power[number][side] <= {
          side_high[number][side][0] + side_high[number][side][1] +
              (CELL_W - SPLIT)'(side_low[number][side][SPLIT]),
          side_low[number][side][SPLIT-1:0]
        };
      end
    end
  end

  // ===========================================================================
  // Larger side, then larger cell
  // ===========================================================================
  logic [CELL_W-1:0] held_side            [CELLS] [2];
  logic              high_greater         [CELLS];
  logic              high_equal           [CELLS];
  logic              low_not_less         [CELLS];
  logic [CELL_W-1:0] cell_power           [CELLS];
  logic [CELL_W-1:0] held_cell            [CELLS];
  logic              quarter_high_greater;
  logic              quarter_high_equal;
  logic              quarter_low_greater;

  always_ff @(posedge clk) begin
    for (int number = 0; number < CELLS; number++) begin
      held_side[number][0] <= side_power[number][0];
      held_side[number][1] <= side_power[number][1];
      high_greater[number] <= side_power[number][0][CELL_W-1:COMPARE_SPLIT] >
          side_power[number][1][CELL_W-1:COMPARE_SPLIT];
      high_equal[number] <= side_power[number][0][CELL_W-1:COMPARE_SPLIT] ==
          side_power[number][1][CELL_W-1:COMPARE_SPLIT];
      low_not_less[number] <= side_power[number][0][COMPARE_SPLIT-1:0] >=
          side_power[number][1][COMPARE_SPLIT-1:0];
    end

    for (int number = 0; number < CELLS; number++) begin
      if (high_greater[number] || (high_equal[number] && low_not_less[number])) begin
        cell_power[number] <= held_side[number][0];
      end else begin
        cell_power[number] <= held_side[number][1];
      end
    end

    // A missing quarter cell has power 0, so the own cell is kept
    if (!stage_quarter[13]) begin
      cell_power[QUARTER] <= '0;
    end

    held_cell[OWN] <= cell_power[OWN];
    held_cell[QUARTER] <= cell_power[QUARTER];
    quarter_high_greater <= cell_power[QUARTER][CELL_W-1:COMPARE_SPLIT] >
        cell_power[OWN][CELL_W-1:COMPARE_SPLIT];
    quarter_high_equal <= cell_power[QUARTER][CELL_W-1:COMPARE_SPLIT] ==
        cell_power[OWN][CELL_W-1:COMPARE_SPLIT];
    quarter_low_greater <= cell_power[QUARTER][COMPARE_SPLIT-1:0] >
        cell_power[OWN][COMPARE_SPLIT-1:0];
  end

  // The power is below 2^44, so bits 43:12 hold all of it
  always_ff @(posedge clk) begin
    if (quarter_high_greater || (quarter_high_equal && quarter_low_greater)) begin
      power         <= held_cell[QUARTER][POWER_SHIFT+:POWER_W];
      power_quarter <= 1'b1;
    end else begin
      power         <= held_cell[OWN][POWER_SHIFT+:POWER_W];
      power_quarter <= 1'b0;
    end
  end

  assign power_tag = stage_tag[STAGES];

endmodule
