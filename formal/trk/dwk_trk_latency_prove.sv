// =============================================================================
// dwk_trk_latency_prove.sv : busy and done timing of the loop engines
// =============================================================================

module dwk_trk_latency_prove
  import dwk_trk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cordic_start,
    input logic                         four_quadrant,
    input logic signed [          31:0] x_in,
    input logic signed [          31:0] y_in,
    input logic                         div_start,
    input logic        [ DIVISOR_W-1:0] first,
    input logic        [ DIVISOR_W-1:0] second,
    input logic                         mult_in_valid,
    input logic signed [          31:0] mult_a,
    input logic signed [          31:0] mult_b,
    input logic        [ MUL_TAG_W-1:0] mult_in_tag
);

  localparam int CORDIC_CYCLES = 83;
  localparam int DIV_CYCLES = 85;
  localparam int MULT_STAGES = 7;
  localparam int COUNT_W = 7;

  // ===========================================================================
  // Engines
  // ===========================================================================
  logic cordic_busy;
  logic cordic_done;
  logic [MAG_W-1:0] magnitude;
  logic signed [ANGLE_W-1:0] angle;
  logic div_busy;
  logic div_done;
  logic signed [QUOTIENT_W-1:0] quotient;
  logic mult_busy;
  logic mult_out_valid;
  logic signed [PRODUCT_W-1:0] product;
  logic [MUL_TAG_W-1:0] mult_out_tag;

  dwk_trk_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cordic_start),
      .four_quadrant(four_quadrant),
      .x_in         (x_in),
      .y_in         (y_in),
      .busy         (cordic_busy),
      .done         (cordic_done),
      .magnitude    (magnitude),
      .angle        (angle)
  );

  dwk_trk_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .first   (first),
      .second  (second),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(quotient)
  );

  dwk_trk_mult #(
      .TAG_W(MUL_TAG_W)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_in_valid),
      .a        (mult_a),
      .b        (mult_b),
      .in_tag   (mult_in_tag),
      .busy     (mult_busy),
      .out_valid(mult_out_valid),
      .product  (product),
      .out_tag  (mult_out_tag)
  );

  // ===========================================================================
  // Reference timing
  // ===========================================================================
  // A start loads the cycles left, and done follows the last busy cycle. A
  // CORDIC start drops a done that would fall in the same cycle, a divider
  // start does not.
  logic started = 1'b0;
  logic [COUNT_W-1:0] cordic_left;
  logic cordic_finish;
  logic [COUNT_W-1:0] div_left;
  logic div_finish;
  logic [MULT_STAGES-1:0] mult_valid;
  logic [MUL_TAG_W-1:0] mult_tag[MULT_STAGES];

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      cordic_left   <= '0;
      cordic_finish <= 1'b0;
      div_left      <= '0;
      div_finish    <= 1'b0;
      mult_valid    <= '0;
    end else begin
      cordic_finish <= cordic_left == COUNT_W'(1) && !cordic_start;
      if (cordic_start) begin
        cordic_left <= COUNT_W'(CORDIC_CYCLES);
      end else if (cordic_left != '0) begin
        cordic_left <= cordic_left - 1'b1;
      end

      div_finish <= div_left == COUNT_W'(1);
      if (div_start) begin
        div_left <= COUNT_W'(DIV_CYCLES);
      end else if (div_left != '0) begin
        div_left <= div_left - 1'b1;
      end

      mult_valid <= {mult_valid[MULT_STAGES-2:0], mult_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    mult_tag[0] <= mult_in_tag;
    for (int stage = 1; stage < MULT_STAGES; stage++) begin
      mult_tag[stage] <= mult_tag[stage-1];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end

    if (started && rst_n) begin
      assert (cordic_busy == (cordic_left != '0));
      assert (cordic_done == cordic_finish);
      assert (div_busy == (div_left != '0));
      assert (div_done == div_finish);
      assert (mult_busy == (mult_valid != '0));
      assert (mult_out_valid == mult_valid[MULT_STAGES-1]);
      assert (!mult_out_valid || mult_out_tag == mult_tag[MULT_STAGES-1]);
    end
  end

endmodule
