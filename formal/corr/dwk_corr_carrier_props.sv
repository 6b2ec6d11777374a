// =============================================================================
// dwk_corr_carrier_props.sv : range of the registered carrier entry
// =============================================================================

module dwk_corr_carrier_props #(
    localparam int TABLE_W = 10
) (
    input logic                      clk,
    input logic signed [TABLE_W-1:0] cosine,
    input logic signed [TABLE_W-1:0] sine
);

  localparam int AMPLITUDE = 384;
  localparam int SUM_MAX = 543;

  logic past_valid = 1'b0;
  logic [TABLE_W-1:0] cosine_size;
  logic [TABLE_W-1:0] sine_size;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign cosine_size = cosine[TABLE_W-1] ? -cosine : cosine;
  assign sine_size   = sine[TABLE_W-1] ? -sine : sine;

  // Every entry bounds the wipe-off at 15 * 543
  always_comb begin
    if (past_valid) begin
      assert (cosine_size <= AMPLITUDE && sine_size <= AMPLITUDE);
      assert ({1'b0, cosine_size} + {1'b0, sine_size} <= SUM_MAX);
    end
  end

endmodule
