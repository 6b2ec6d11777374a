// =============================================================================
// dwk_trk_mult.sv : pipelined 32 x 32 signed Booth multiplier
// =============================================================================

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

  localparam int WIDTH = 32;
  localparam int FULL_W = 2 * WIDTH;
  localparam int DIGITS = WIDTH / 2;
  localparam int ROWS = DIGITS + 1;
  localparam int CHUNK_W = 16;
  localparam int CHUNKS = FULL_W / CHUNK_W;
  localparam int STAGES = 3 + CHUNKS;

  typedef logic [FULL_W-1:0] row_set_t[ROWS];

  // Rows left after one level of 3:2 compressors
  function automatic int after_level(int rows);
    return rows / 3 * 2 + rows % 3;
  endfunction

  localparam int EARLY_ROWS = after_level(after_level(after_level(ROWS)));

  // One level of 3:2 compressors over the first count rows
  function automatic row_set_t compress(row_set_t rows, int count);
    row_set_t reduced;
    reduced = '{default: '0};
    for (int group = 0; group < ROWS / 3; group++) begin
      if (group < count / 3) begin
        reduced[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
        reduced[2*group+1] = ((rows[3*group] & rows[3*group+1]) |
                             (rows[3*group] & rows[3*group+2]) |
                             (rows[3*group+1] & rows[3*group+2])) << 1;
      end
    end
    for (int rest = 0; rest < 2; rest++) begin
      if (rest < count % 3) begin
        reduced[count/3*2+rest] = rows[count/3*3+rest];
      end
    end
    return reduced;
  endfunction

  logic signed [WIDTH-1:0] a_held;
  logic signed [WIDTH-1:0] b_held;
  row_set_t booth_rows;
  row_set_t early_tree;
  row_set_t late_rows;
  row_set_t late_tree;
  logic [FULL_W-1:0] early_held[EARLY_ROWS];
  logic [FULL_W-1:0] pair_sum;
  logic [FULL_W-1:0] pair_carry;
  logic [FULL_W-1:0] rest_sum[CHUNKS];
  logic [FULL_W-1:0] rest_carry[CHUNKS];
  logic [FULL_W-1:0] summed[CHUNKS];
  logic chunk_carry[CHUNKS];
  logic [STAGES-1:0] stage_valid;
  logic [TAG_W-1:0] stage_tag[STAGES];

  // ===========================================================================
  // Valid and tag pipeline
  // ===========================================================================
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
  assign product   = summed[CHUNKS-1];

  // ===========================================================================
  // Booth rows
  // ===========================================================================
  // Radix-4 digits of b select 0, a or 2a, inverted when negative. The +1
  // of each negation sits in the last row at the digit's weight.
  always_comb begin
    logic [FULL_W-1:0] multiple;
    logic [2:0] triple;

    booth_rows = '{default: '0};
    for (int digit = 0; digit < DIGITS; digit++) begin
      triple = {b_held[2*digit+1], b_held[2*digit], (digit == 0) ? 1'b0 : b_held[2*digit-1]};
      case (triple)
        3'b001, 3'b010, 3'b101, 3'b110: multiple = FULL_W'(a_held);
        3'b011, 3'b100:                 multiple = FULL_W'(a_held) << 1;
        default:                        multiple = '0;
      endcase
      if (triple[2] && triple != 3'b111) begin
        booth_rows[digit]           = ~multiple << (2 * digit);
        booth_rows[DIGITS][2*digit] = 1'b1;
      end else begin
        booth_rows[digit] = multiple << (2 * digit);
      end
    end
  end

  // ===========================================================================
  // Compressor tree
  // ===========================================================================
  // Three levels in each of two stages take the 17 rows to six and then to
  // a sum and a carry row, so no carry ripples before the final add.
  assign early_tree = compress(
      compress(compress(booth_rows, ROWS), after_level(ROWS)), after_level(after_level(ROWS))
  );

  always_comb begin
    late_rows = '{default: '0};
    for (int row = 0; row < EARLY_ROWS; row++) begin
      late_rows[row] = early_held[row];
    end
  end

  assign late_tree = compress(
      compress(
          compress(late_rows, EARLY_ROWS), after_level(EARLY_ROWS)
      ),
      after_level(
          after_level(EARLY_ROWS))
  );

  // Data stages load every cycle and are read only with their valid bit,
  // which keeps enables off the wide stage registers.
  always_ff @(posedge clk) begin
    a_held     <= a;
    b_held     <= b;
    early_held <= early_tree[0:EARLY_ROWS-1];
    pair_sum   <= late_tree[0];
    pair_carry <= late_tree[1];
  end

  // ===========================================================================
  // Final add
  // ===========================================================================
  // The 64-bit sum of the two rows is split into 16-bit chunks with their
  // carries registered, to shorten the carry chain of the product.
  always_ff @(posedge clk) begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      logic [FULL_W-1:0] sum_in;
      logic [FULL_W-1:0] carry_in;
      logic [FULL_W-1:0] summed_in;
      logic carry_bit;
      logic [CHUNK_W:0] chunk_sum;

      sum_in = (chunk == 0) ? pair_sum : rest_sum[(chunk==0)?0 : chunk-1];
      carry_in = (chunk == 0) ? pair_carry : rest_carry[(chunk==0)?0 : chunk-1];
      summed_in = (chunk == 0) ? '0 : summed[(chunk==0)?0 : chunk-1];
      carry_bit = (chunk == 0) ? 1'b0 : chunk_carry[(chunk==0)?0 : chunk-1];
      chunk_sum = {1'b0, sum_in[CHUNK_W-1:0]} + {1'b0, carry_in[CHUNK_W-1:0]} +
          (CHUNK_W + 1)'(carry_bit);

      rest_sum[chunk]                       <= sum_in >> CHUNK_W;
      rest_carry[chunk]                     <= carry_in >> CHUNK_W;
      summed[chunk]                         <= summed_in;
      summed[chunk][chunk*CHUNK_W+:CHUNK_W] <= chunk_sum[CHUNK_W-1:0];
      chunk_carry[chunk]                    <= chunk_sum[CHUNK_W];
    end
  end

endmodule
