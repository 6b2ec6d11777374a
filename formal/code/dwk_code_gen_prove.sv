// =============================================================================
// dwk_code_gen_prove.sv : Gold generator against a plain shift register
// =============================================================================

module dwk_code_gen_prove
  import dwk_pkg::*;
#(
    parameter int STAGES       = 10,
    parameter int COVER_LENGTH = 0
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic advance
);

  // ===========================================================================
  // Free code
  // ===========================================================================
  // Registers that only hold their value start from any value the solver
  // picks, so each is one free constant for the whole trace.
  logic [    CHIP_W-1:0] length;
  logic [STAGES_MAX-1:0] taps1;
  logic [STAGES_MAX-1:0] init1;
  logic [STAGES_MAX-1:0] taps2;
  logic [STAGES_MAX-1:0] init2;

  always_ff @(posedge clk) begin
    length <= length;
    taps1  <= taps1;
    init1  <= init1;
    taps2  <= taps2;
    init2  <= init2;
  end

  localparam logic [STAGES_MAX-1:0] FIELD_MASK = STAGES_MAX'((1 << STAGES) - 1);
  localparam logic [STAGES_MAX-1:0] TOP_TAP = STAGES_MAX'(1 << (STAGES - 1));

  // Fields as the commit check admits them
  always_comb begin
    assume (length != '0);
    assume ((taps1 & ~FIELD_MASK) == '0 && (taps1 & TOP_TAP) != '0);
    assume ((taps2 & ~FIELD_MASK) == '0 && (taps2 & TOP_TAP) != '0);
    assume ((init1 & ~FIELD_MASK) == '0);
    assume ((init2 & ~FIELD_MASK) == '0);
    if (COVER_LENGTH != 0) begin
      assume (length == CHIP_W'(COVER_LENGTH));
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic chip;
  logic last;

  dwk_code_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load),
      .advance(advance),
      .stages (4'(STAGES)),
      .length (length),
      .taps1  (taps1),
      .init1  (init1),
      .taps2  (taps2),
      .init2  (init2),
      .chip   (chip),
      .last   (last)
  );

  // ===========================================================================
  // Reference shift registers
  // ===========================================================================
  // Stage k is element k. At each chip every stage moves up by one and stage 1
  // takes the XOR of the stages whose coefficient of X^k is one. The printed
  // initial vector has stage 1 at its left.
  logic [1:STAGES] stage1;
  logic [1:STAGES] stage2;
  logic [CHIP_W-1:0] count;
  logic loaded = 1'b0;
  logic first_cycle = 1'b1;

  function automatic logic [1:STAGES] initial_stages(input logic [STAGES_MAX-1:0] init);
    for (int k = 1; k <= STAGES; k++) begin
      initial_stages[k] = init[STAGES-k];
    end
  endfunction

  function automatic logic [1:STAGES] shifted(input logic [1:STAGES] stage,
                                              input logic [STAGES_MAX-1:0] taps);
    logic feedback;
    feedback = 1'b0;
    for (int k = 1; k <= STAGES; k++) begin
      feedback = feedback ^ (taps[k-1] & stage[k]);
    end
    shifted[1] = feedback;
    for (int k = 2; k <= STAGES; k++) begin
      shifted[k] = stage[k-1];
    end
  endfunction

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (load || (advance && count == length - 1'b1)) begin
      loaded <= loaded || load;
      stage1 <= initial_stages(init1);
      stage2 <= initial_stages(init2);
      count  <= '0;
    end else if (advance) begin
      stage1 <= shifted(stage1, taps1);
      stage2 <= shifted(stage2, taps2);
      count  <= count + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end

    if (loaded) begin
      assert (chip == (stage1[STAGES] ^ stage2[STAGES]));
      assert (u_gen.index == count);
      assert (u_gen.index_plus == count + 1'b1);
      assert (last == (count == length - 1'b1));
      for (int k = 1; k <= STAGES; k++) begin
        assert (u_gen.register1[k-1] == stage1[k]);
        assert (u_gen.register2[k-1] == stage2[k]);
      end
    end

    if (COVER_LENGTH != 0) begin
      cover (loaded && advance && last && rst_n);
    end
  end

endmodule
