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
  localparam int STAGES = 7;
  localparam int WIDE_W = SUM_W + 1;
  localparam int PAIR_W = SQUARE_W + 1;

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

  // Terms 0 to 3 are the whole sums S1 + S2 and terms 4 to 7 the differences
  // S1 - S2 = 2 * S1 - S, with S1 the whole sum when the wrap never came.
  logic signed [ SUM_W-1:0] total[PARTS];
  logic signed [ SUM_W-1:0] first[PARTS];
  logic signed [WIDE_W-1:0] term [TERMS];

  assign total[0] = sums.sin_i;
  assign total[1] = sums.sin_q;
  assign total[2] = sums.cos_i;
  assign total[3] = sums.cos_q;
  assign first[0] = sums.split ? sums.first_sin_i : sums.sin_i;
  assign first[1] = sums.split ? sums.first_sin_q : sums.sin_q;
  assign first[2] = sums.split ? sums.first_cos_i : sums.cos_i;
  assign first[3] = sums.split ? sums.first_cos_q : sums.cos_q;

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      term[part]       <= WIDE_W'(total[part]);
      term[PARTS+part] <= (WIDE_W'(first[part]) <<< 1) - WIDE_W'(total[part]);
    end
  end

  // ===========================================================================
  // Squares
  // ===========================================================================

  // Each magnitude is below 2^22 and is squared from its two 11-bit halves
  logic [MAG_W-1:0] magnitude[TERMS];
  logic [MAG_W-1:0] high_high[TERMS];
  logic [MAG_W-1:0] high_low[TERMS];
  logic [MAG_W-1:0] low_low[TERMS];
  logic [SQUARE_W-1:0] square[TERMS];

  always_ff @(posedge clk) begin
    for (int index = 0; index < TERMS; index++) begin
      magnitude[index] <= MAG_W'(term[index][WIDE_W-1] ? -term[index] : term[index]);
      high_high[index] <= MAG_W'(magnitude[index][MAG_W-1-:HALF_W]) *
          MAG_W'(magnitude[index][MAG_W-1-:HALF_W]);
      high_low[index] <= MAG_W'(magnitude[index][MAG_W-1-:HALF_W]) *
          MAG_W'(magnitude[index][HALF_W-1:0]);
      low_low[index] <= MAG_W'(magnitude[index][HALF_W-1:0]) * MAG_W'(magnitude[index][HALF_W-1:0]);
      square[index] <= (SQUARE_W'(high_high[index]) << MAG_W) +
          (SQUARE_W'(high_low[index]) << (HALF_W + 1)) + SQUARE_W'(low_low[index]);
    end
  end

  // ===========================================================================
  // Powers of the sum and of the difference
  // ===========================================================================
  logic [PAIR_W-1:0] pair_sum[4];
  logic [POWER_FULL_W-1:0] power_plus;
  logic [POWER_FULL_W-1:0] power_minus;

  always_ff @(posedge clk) begin
    pair_sum[0] <= PAIR_W'(square[0]) + PAIR_W'(square[1]);
    pair_sum[1] <= PAIR_W'(square[2]) + PAIR_W'(square[3]);
    pair_sum[2] <= PAIR_W'(square[4]) + PAIR_W'(square[5]);
    pair_sum[3] <= PAIR_W'(square[6]) + PAIR_W'(square[7]);
    power_plus  <= POWER_FULL_W'(pair_sum[0]) + POWER_FULL_W'(pair_sum[1]);
    power_minus <= POWER_FULL_W'(pair_sum[2]) + POWER_FULL_W'(pair_sum[3]);
  end

  // The power is below 2^43, so bits 42:11 hold all of it
  always_ff @(posedge clk) begin
    if (power_plus >= power_minus) begin
      power <= power_plus[POWER_SHIFT+:POWER_W];
    end else begin
      power <= power_minus[POWER_SHIFT+:POWER_W];
    end
  end

  assign power_tag = stage_tag[STAGES];

endmodule
