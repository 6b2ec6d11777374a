// =============================================================================
// dwk_corr_carrier.sv : fine carrier table and channel wipe-off
// =============================================================================

module dwk_corr_carrier
  import dwk_pkg::*;
#(
    localparam int TABLE_W = 10,
    localparam int WIPE_W  = 14
) (
    input  logic                              clk,
    input  logic        [CARRIER_INDEX_W-1:0] phase_index,
    input  logic signed [       SAMPLE_W-1:0] sample_i,
    input  logic signed [       SAMPLE_W-1:0] sample_q,
    output logic signed [         WIPE_W-1:0] wiped_i,
    output logic signed [         WIPE_W-1:0] wiped_q
);

  localparam int QUARTER_W = CARRIER_INDEX_W - 2;

  // ===========================================================================
  // Table read
  // ===========================================================================

  // Sine is the cosine of the mirrored bin, so both read one quarter table
  logic [QUARTER_W-1:0] quarter;
  logic [TABLE_W-2:0] base_cos;
  logic [TABLE_W-2:0] base_sin;
  logic signed [TABLE_W-1:0] plus_cos;
  logic signed [TABLE_W-1:0] plus_sin;
  logic signed [TABLE_W-1:0] cosine_next;
  logic signed [TABLE_W-1:0] sine_next;
  logic signed [TABLE_W-1:0] cosine;
  logic signed [TABLE_W-1:0] sine;

  assign quarter = phase_index[QUARTER_W-1:0];

  dwk_corr_cos u_cos (
      .index(quarter),
      .value(base_cos)
  );

  dwk_corr_cos u_sin (
      .index(~quarter),
      .value(base_sin)
  );

  assign plus_cos = signed'({1'b0, base_cos});
  assign plus_sin = signed'({1'b0, base_sin});

  // The rounding has no ties, so the other quadrants are exact rotations
  always_comb begin
    case (phase_index[CARRIER_INDEX_W-1-:2])
      2'd0: begin
        cosine_next = plus_cos;
        sine_next   = plus_sin;
      end
      2'd1: begin
        cosine_next = -plus_sin;
        sine_next   = plus_cos;
      end
      2'd2: begin
        cosine_next = -plus_cos;
        sine_next   = -plus_sin;
      end
      default: begin
        cosine_next = plus_sin;
        sine_next   = -plus_cos;
      end
    endcase
  end

  // The phase holds from the cycle after its tick until the next tick, so
  // the entry is registered at every edge without an enable.
  always_ff @(posedge clk) begin
    cosine <= cosine_next;
    sine   <= sine_next;
  end

  // ===========================================================================
  // Wipe-off
  // ===========================================================================

  // |x| reaches 8,145 where |cos| + |sin| is 543, so 14 bits are needed
  logic signed [WIPE_W-1:0] wide_i;
  logic signed [WIPE_W-1:0] wide_q;
  logic signed [WIPE_W-1:0] wide_cos;
  logic signed [WIPE_W-1:0] wide_sin;

  assign wide_i   = WIPE_W'(sample_i);
  assign wide_q   = WIPE_W'(sample_q);
  assign wide_cos = WIPE_W'(cosine);
  assign wide_sin = WIPE_W'(sine);

  assign wiped_i  = wide_i * wide_cos + wide_q * wide_sin;
  assign wiped_q  = wide_q * wide_cos - wide_i * wide_sin;

endmodule
