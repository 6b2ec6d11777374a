// =============================================================================
// dwk_nco_aid.sv : pipelined carrier aiding multiplier
// =============================================================================

module dwk_nco_aid
  import dwk_pkg::*;
#(
    parameter int TAG_W = 5,
    localparam int AID_TERM_W = 32 + AID_W - AID_SHIFT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic        [     TAG_W-1:0] in_tag,
    input  logic signed [          31:0] in_carrier,
    input  logic signed [     AID_W-1:0] in_scale,
    output logic                         out_valid,
    output logic        [     TAG_W-1:0] out_tag,
    output logic signed [          31:0] out_carrier,
    output logic signed [AID_TERM_W-1:0] out_term
);

  // The scale bits are added as rows in carry-save form, eight rows a stage.
  // The final add then runs in 14-bit chunks, one a stage, so no cycle holds
  // a carry chain longer than a chunk.
  localparam int PRODUCT_W = 32 + AID_W;
  localparam int ROWS_PER_STAGE = 8;
  localparam int ROW_STAGES = AID_W / ROWS_PER_STAGE;
  localparam int CHUNK_W = 14;
  localparam int CHUNKS = PRODUCT_W / CHUNK_W;
  localparam int LOW_CHUNKS = AID_SHIFT / CHUNK_W;
  localparam int STAGES = ROW_STAGES + CHUNKS;

  if (ROW_STAGES * ROWS_PER_STAGE != AID_W || CHUNKS * CHUNK_W != PRODUCT_W ||
      LOW_CHUNKS * CHUNK_W != AID_SHIFT) begin : g_size_check
    $error("dwk_nco_aid: %0d x 32 product does not cut into stages", AID_W);
  end

  logic [STAGES-1:0] stage_valid;
  logic [ TAG_W-1:0] stage_tag    [STAGES];
  logic [      31:0] stage_carrier[STAGES];

  // ===========================================================================
  // Tag and carrier
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_valid  <= {stage_valid[STAGES-2:0], in_valid};
      stage_tag[0] <= in_tag;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_carrier[0] <= in_carrier;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_carrier[stage] <= stage_carrier[stage-1];
    end
  end

  // ===========================================================================
  // Carry-save rows
  // ===========================================================================

  // The top scale bit weighs -2^23 and its row is the inverted carrier. The
  // +1 of its negation starts in the carry vector and the rounding 2^27 in the sum.
  for (genvar stage = 0; stage < ROW_STAGES; stage++) begin : g_rows
    logic [    AID_W-1:0] scale_in;
    logic [         31:0] carrier_in;
    logic [PRODUCT_W-1:0] sum_in;
    logic [PRODUCT_W-1:0] carry_in;
    logic [PRODUCT_W-1:0] sum_next;
    logic [PRODUCT_W-1:0] carry_next;
    logic [PRODUCT_W-1:0] sum_held;
    logic [PRODUCT_W-1:0] carry_held;

    if (stage == 0) begin : g_first
      assign scale_in   = in_scale;
      assign carrier_in = in_carrier;
      assign sum_in     = PRODUCT_W'(1) << (AID_SHIFT - 1);
      assign carry_in   = PRODUCT_W'(in_scale[AID_W-1]) << (AID_W - 1);
    end else begin : g_next
      assign scale_in   = g_rows[stage-1].g_scale.scale_held;
      assign carrier_in = stage_carrier[stage-1];
      assign sum_in     = g_rows[stage-1].sum_held;
      assign carry_in   = g_rows[stage-1].carry_held;
    end

    always_comb begin
      logic [PRODUCT_W-1:0] carrier_wide;
      logic [PRODUCT_W-1:0] row;
      logic [PRODUCT_W-1:0] sum;
      logic [PRODUCT_W-1:0] carry;

      carrier_wide = PRODUCT_W'($signed(carrier_in));
      sum = sum_in;
      carry = carry_in;
      for (int index = stage * ROWS_PER_STAGE; index < (stage + 1) * ROWS_PER_STAGE; index++) begin
        if (!scale_in[index]) begin
          row = '0;
        end else if (index == AID_W - 1) begin
          row = ~carrier_wide << index;
        end else begin
          row = carrier_wide << index;
        end
        {sum, carry} = {sum ^ carry ^ row, ((sum & carry) | (sum & row) | (carry & row)) << 1};
      end
      sum_next   = sum;
      carry_next = carry;
    end

    always_ff @(posedge clk) begin
      sum_held   <= sum_next;
      carry_held <= carry_next;
    end

    if (stage < ROW_STAGES - 1) begin : g_scale
      logic [AID_W-1:0] scale_held;

      always_ff @(posedge clk) begin
        scale_held <= scale_in;
      end
    end
  end

  // ===========================================================================
  // Chunked final add
  // ===========================================================================

  // The chunks below bit 28 only pass their carry on
  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int REST_W = PRODUCT_W - chunk * CHUNK_W;
    // The top chunk drops its carry out
    localparam int SUM_W = (chunk < CHUNKS - 1) ? CHUNK_W + 1 : CHUNK_W;

    logic [REST_W-1:0] sum_in;
    logic [REST_W-1:0] carry_in;
    logic              chunk_carry;
    logic [ SUM_W-1:0] chunk_sum;

    if (chunk == 0) begin : g_first
      assign sum_in      = g_rows[ROW_STAGES-1].sum_held;
      assign carry_in    = g_rows[ROW_STAGES-1].carry_held;
      assign chunk_carry = 1'b0;
    end else begin : g_next
      assign sum_in      = g_chunk[chunk-1].g_pass.sum_held;
      assign carry_in    = g_chunk[chunk-1].g_pass.carry_held;
      assign chunk_carry = g_chunk[chunk-1].g_pass.carry_out;
    end

    if (chunk < CHUNKS - 1) begin : g_carry
      assign chunk_sum = SUM_W'(sum_in[CHUNK_W-1:0]) + SUM_W'(carry_in[CHUNK_W-1:0]) +
          SUM_W'(chunk_carry);
    end else begin : g_top
      assign chunk_sum = sum_in + carry_in + SUM_W'(chunk_carry);
    end

    if (chunk < CHUNKS - 1) begin : g_pass
      logic [REST_W-CHUNK_W-1:0] sum_held;
      logic [REST_W-CHUNK_W-1:0] carry_held;
      logic                      carry_out;

      always_ff @(posedge clk) begin
        sum_held   <= sum_in[REST_W-1:CHUNK_W];
        carry_held <= carry_in[REST_W-1:CHUNK_W];
        carry_out  <= chunk_sum[CHUNK_W];
      end
    end

    if (chunk >= LOW_CHUNKS) begin : g_result
      logic [CHUNK_W-1:0] result_held;

      always_ff @(posedge clk) begin
        result_held <= chunk_sum[CHUNK_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic [AID_TERM_W-1:0] term_bits;

  // Chunks finish one stage apart, so the earlier ones are delayed to line up
  for (genvar chunk = LOW_CHUNKS; chunk < CHUNKS; chunk++) begin : g_term
    localparam int DELAY = CHUNKS - 1 - chunk;

    logic [CHUNK_W-1:0] delayed[DELAY+1];

    assign delayed[0] = g_chunk[chunk].g_result.result_held;
    for (genvar step = 1; step <= DELAY; step++) begin : g_delay
      always_ff @(posedge clk) begin
        delayed[step] <= delayed[step-1];
      end
    end

    assign term_bits[(chunk-LOW_CHUNKS)*CHUNK_W+:CHUNK_W] = delayed[DELAY];
  end

  assign out_valid   = stage_valid[STAGES-1];
  assign out_tag     = stage_tag[STAGES-1];
  assign out_carrier = stage_carrier[STAGES-1];
  assign out_term    = term_bits;

endmodule
