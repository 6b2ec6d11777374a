// =============================================================================
// dwk_fe_dec.sv : 7.5 to 1 decimator for acquisition
// =============================================================================

module dwk_fe_dec
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           tick,
    input logic             [   TIME_W-1:0]               t_now,
    input logic             [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_i,
    input logic             [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_q,
          dwk_dec_if.source                               dec
);

  localparam int PAIR_SAMPLES = 15;
  localparam int MIDDLE = 7;
  localparam int POSITION_W = 4;
  localparam int SUM_W = 9;  // |A| <= 2 * 7 * 15 + 15
  localparam int CODE_MAX = 7;
  localparam int CODE_MIN = -8;

  logic        [ POSITION_W-1:0] position;
  logic                          at_first;
  logic                          at_middle;
  logic                          at_last;
  logic                          pair_band;
  logic        [DEC_SHIFT_W-1:0] pair_shift;
  logic        [     TIME_W-1:0] pair_start;
  logic signed [      SUM_W-1:0] sum_i;
  logic signed [      SUM_W-1:0] sum_q;
  logic signed [   SAMPLE_W-1:0] level_i;
  logic signed [   SAMPLE_W-1:0] level_q;
  logic signed [   SAMPLE_W-1:0] pair_level_i;
  logic signed [   SAMPLE_W-1:0] pair_level_q;
  logic signed [      SUM_W-1:0] pair_single_i;
  logic signed [      SUM_W-1:0] pair_single_q;
  logic signed [      SUM_W-1:0] pair_double_i;
  logic signed [      SUM_W-1:0] pair_double_q;
  logic signed [      SUM_W-1:0] double_i;
  logic signed [      SUM_W-1:0] double_q;
  logic signed [      SUM_W-1:0] single_i;
  logic signed [      SUM_W-1:0] single_q;
  logic signed [      SUM_W-1:0] output_i;
  logic signed [      SUM_W-1:0] output_q;
  logic                          pair_open;
  logic                          emit;
  logic                          band;

  // ===========================================================================
  // Band and shift of the pair
  // ===========================================================================
  // Both are taken at the first sample of a pair, so a change from the
  // acquisition engine never splits a pair.
  assign pair_open = tick && at_first;
  assign band      = pair_open ? dec.band : pair_band;

  always_comb begin
    level_i = '0;
    level_q = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (32'(band) == b) begin
        level_i = sample_i[b];
        level_q = sample_q[b];
      end
    end
  end

  assign single_i = SUM_W'(level_i);
  assign single_q = SUM_W'(level_q);
  assign double_i = single_i <<< 1;
  assign double_q = single_q <<< 1;

  // Outputs are only formed inside a pair, where the band is the stored one.
  // Selecting by the stored band alone keeps the pair's first-sample decode
  // out of the output path.
  always_comb begin
    pair_level_i = '0;
    pair_level_q = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (32'(pair_band) == b) begin
        pair_level_i = sample_i[b];
        pair_level_q = sample_q[b];
      end
    end
  end

  assign pair_single_i = SUM_W'(pair_level_i);
  assign pair_single_q = SUM_W'(pair_level_q);
  assign pair_double_i = pair_single_i <<< 1;
  assign pair_double_q = pair_single_q <<< 1;

  // ===========================================================================
  // Pair sums
  // ===========================================================================
  // The shared middle sample goes half to each output, so every sum is kept
  // in units of half a level.
  // Position flags are registered beside the position, one tick ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position   <= '0;
      at_first   <= 1'b1;
      at_middle  <= 1'b0;
      at_last    <= 1'b0;
      pair_band  <= 1'b0;
      pair_shift <= '0;
      pair_start <= '0;
      sum_i      <= '0;
      sum_q      <= '0;
    end else if (tick) begin
      position  <= at_last ? '0 : position + 1'b1;
      at_first  <= at_last;
      at_middle <= position == POSITION_W'(MIDDLE - 1);
      at_last   <= position == POSITION_W'(PAIR_SAMPLES - 2);
      if (pair_open) begin
        pair_band  <= dec.band;
        pair_shift <= dec.shift;
        pair_start <= t_now;
        sum_i      <= double_i;
        sum_q      <= double_q;
      end else if (at_middle) begin
        sum_i <= single_i;
        sum_q <= single_q;
      end else begin
        sum_i <= sum_i + double_i;
        sum_q <= sum_q + double_q;
      end
    end
  end

  assign emit = tick && (at_middle || at_last);
  assign output_i = sum_i + (at_middle ? pair_single_i : pair_double_i);
  assign output_q = sum_q + (at_middle ? pair_single_q : pair_double_q);

  // ===========================================================================
  // Requantization
  // ===========================================================================
  function automatic logic [DEC_CODE_W-1:0] requantize(input logic signed [SUM_W-1:0] value,
                                                       input logic [DEC_SHIFT_W-1:0] amount);
    logic signed [SUM_W-1:0] scaled;
    scaled = value >>> ({1'b0, amount} + 5'd1);
    if (scaled > signed'(SUM_W'(CODE_MAX))) begin
      requantize = DEC_CODE_W'(CODE_MAX);
    end else if (scaled < signed'(SUM_W'(CODE_MIN))) begin
      requantize = DEC_CODE_W'(CODE_MIN);
    end else begin
      requantize = scaled[DEC_CODE_W-1:0];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec.valid    <= 1'b0;
      dec.first    <= 1'b0;
      dec.sample_i <= '0;
      dec.sample_q <= '0;
      dec.t_first  <= '0;
    end else begin
      dec.valid <= emit;
      if (emit) begin
        dec.first    <= at_middle;
        dec.sample_i <= requantize(output_i, pair_shift);
        dec.sample_q <= requantize(output_q, pair_shift);
        dec.t_first  <= pair_start;
      end
    end
  end

endmodule
