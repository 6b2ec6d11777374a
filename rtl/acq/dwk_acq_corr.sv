// =============================================================================
// dwk_acq_corr.sv : one search correlator and its delay line entry
// =============================================================================

module dwk_acq_corr
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
#(
    parameter bit ODD = 1'b0
) (
    input  logic                      clk,
    input  logic                      drain,
    input  logic                      accumulate,
    input  logic                      odd,
    input  logic                      mark_enable,
    input  logic                      parity,
    input  logic                      boc,
    input  logic signed [VALUE_W-1:0] value_i,
    input  logic signed [VALUE_W-1:0] value_q,
    input  logic                      line_chip_in,
    input  logic                      line_mark_in,
    input  acq_sums_t                 sums_in,
    output logic                      line_chip,
    output logic                      line_mark,
    output acq_sums_t                 sums
);

  logic     negate;
  logic     split_now;
  acq_sum_t next_i;
  acq_sum_t next_q;

  // One update of a split sum. The low half takes the value with its carry,
  // and the high half only the step left by the last update, so neither
  // carry chain is longer than twelve bits.
  function automatic acq_sum_t add(input acq_sum_t sum, input logic signed [VALUE_W-1:0] value,
                                   input logic minus);
    logic [LOW_W-1:0] addend;
    logic [  LOW_W:0] low_sum;
    addend   = LOW_W'(value) ^ {LOW_W{minus}};
    low_sum  = {1'b0, sum.low} + {1'b0, addend} + (LOW_W + 1)'(minus);
    add.low  = low_sum[LOW_W-1:0];
    add.high = sum.high + HIGH_W'(signed'(sum.step));
    add.step = {1'b0, low_sum[LOW_W]} - {1'b0, value[VALUE_W-1] ^ minus};
  endfunction

  // Sine and cosine sums take turns at one adder: the sum in the sine slot
  // is updated into the cosine slot while the other moves across, so after
  // an even and an odd sample both are back in place.
  assign negate    = line_chip ^ (boc & (parity ^ ODD));
  assign split_now = accumulate && !odd && mark_enable && line_mark && !sums.split;
  assign next_i    = add(sums.sin_i, value_i, negate);
  assign next_q    = add(sums.sin_q, value_q, negate);

  // Data only, cleared by the drain that precedes every pass
  always_ff @(posedge clk) begin
    if (drain) begin
      sums      <= sums_in;
      line_chip <= line_chip_in;
      line_mark <= line_mark_in;
    end else if (accumulate) begin
      sums.sin_i <= sums.cos_i;
      sums.cos_i <= next_i;
      sums.sin_q <= sums.cos_q;
      sums.cos_q <= next_q;
      if (split_now) begin
        sums.split       <= 1'b1;
        sums.first_sin_i <= sums.sin_i;
        sums.first_sin_q <= sums.sin_q;
        sums.first_cos_i <= sums.cos_i;
        sums.first_cos_q <= sums.cos_q;
      end
      if (odd) begin
        line_chip <= line_chip_in;
        line_mark <= line_mark_in;
      end
    end
  end

endmodule
