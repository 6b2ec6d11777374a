// =============================================================================
// dwk_trk_mult_abstract.sv : multiplier reduced to its proved latency
// =============================================================================

// Stands in for dwk_trk_mult in the service proof. The product is left
// undriven, and the proof script turns it into a free input. The valid bits
// and tags move down the pipeline as the latency proof shows for the real
// unit.
module dwk_trk_mult #(
    parameter int TAG_W = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [     31:0] a,
    input  logic signed [     31:0] b,
    input  logic        [TAG_W-1:0] in_tag,
    output logic                    busy,
    output logic                    out_valid,
    output logic signed [     63:0] product,
    output logic        [TAG_W-1:0] out_tag
);

  localparam int STAGES = 7;

  logic [STAGES-1:0] stage_valid;
  logic [TAG_W-1:0] stage_tag[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= in_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_tag[stage] <= stage_tag[stage-1];
    end
  end

  assign busy      = |stage_valid;
  assign out_valid = stage_valid[STAGES-1];
  assign out_tag   = stage_tag[STAGES-1];

endmodule
