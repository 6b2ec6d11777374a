// =============================================================================
// dwk_code_gen_chk.sv : bound assertions for dwk_code_gen
// =============================================================================

module dwk_code_gen_chk
  import dwk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  load,
    input logic                  advance,
    input logic [           3:0] stages,
    input logic [    CHIP_W-1:0] length,
    input logic [STAGES_MAX-1:0] taps1,
    input logic [STAGES_MAX-1:0] init1,
    input logic [STAGES_MAX-1:0] taps2,
    input logic [STAGES_MAX-1:0] init2,
    input logic [STAGES_MAX-1:0] register1,
    input logic [STAGES_MAX-1:0] register2,
    input logic                  chip,
    input logic                  last,
    input logic [    CHIP_W-1:0] index,
    input logic [    CHIP_W-1:0] index_plus
);

  `include "dwk_check_start.svh"

  // Loaded since reset
  // In the load cycle the length is already the new one and the index is not.
  logic loaded;
  logic idle;

  assign idle = rst_n && !load && !advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (load) begin
      loaded <= 1'b1;
    end
  end

  // disable iff reads rst_n after the edge, so the properties that look one
  // edge ahead also take the sampled rst_n into their antecedent.
  a_index_range :
  assert property (@(posedge clk) disable iff (!checking)
      loaded && !load && length != '0 |-> index < length)
  else $error("generator chip index %0d not below length %0d", index, length);

  a_reload :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && loaded && !load && advance && index == length - 1'b1 |=> index == '0)
  else $error("generator did not reload after chip %0d", length - 1'b1);

  a_index_held :
  assert property (@(posedge clk) disable iff (!checking) idle |=> $stable(index))
  else $error("generator chip index moved without an advance");

  // ===========================================================================
  // Reference shift registers
  // ===========================================================================
  // The proof's reference at any stage count: stage k is element k, every
  // stage moves up by one at each chip, and stage 1 takes the XOR of the
  // stages whose coefficient of X^k is one. The printed initial vector has
  // stage 1 at its left. As in the proof, a code is followed from its load
  // while its fields stay as loaded and are ones that the commit check
  // admits.
  logic [STAGES_MAX:1] stage1;
  logic [STAGES_MAX:1] stage2;
  logic [  CHIP_W-1:0] count;
  localparam int FIELDS_W = 4 + CHIP_W + 4 * STAGES_MAX;

  logic followed;
  logic following;
  logic fields_legal;
  logic [FIELDS_W-1:0] fields;
  logic [FIELDS_W-1:0] loaded_fields;
  logic reference_chip;
  logic stages_match;

  function automatic logic [STAGES_MAX:1] initial_stages(input logic [STAGES_MAX-1:0] init,
                                                         input int count_stages);
    initial_stages = '0;
    for (int k = 1; k <= STAGES_MAX; k++) begin
      if (k <= count_stages) begin
        initial_stages[k] = init[count_stages-k];
      end
    end
  endfunction

  function automatic logic [STAGES_MAX:1] shifted(
      input logic [STAGES_MAX:1] stage, input logic [STAGES_MAX-1:0] taps, input int count_stages);
    logic feedback;
    feedback = 1'b0;
    shifted  = '0;
    for (int k = 1; k <= STAGES_MAX; k++) begin
      if (k <= count_stages) begin
        feedback = feedback ^ (taps[k-1] & stage[k]);
      end
    end
    shifted[1] = feedback;
    for (int k = 2; k <= STAGES_MAX; k++) begin
      if (k <= count_stages) begin
        shifted[k] = stage[k-1];
      end
    end
  endfunction

  always_comb begin
    logic [STAGES_MAX-1:0] field_mask;

    field_mask = STAGES_MAX'((1 << stages) - 1);
    fields_legal = stages >= 4'(STAGES_MIN) && stages <= 4'(STAGES_MAX) && length != '0 &&
        (taps1 & ~field_mask) == '0 && taps1[stages-1] && (taps2 & ~field_mask) == '0 &&
        taps2[stages-1] && (init1 & ~field_mask) == '0 && (init2 & ~field_mask) == '0;

    reference_chip = stage1[stages] ^ stage2[stages];
    stages_match = 1'b1;
    for (int k = 1; k <= STAGES_MAX; k++) begin
      if (k <= int'(stages) && (register1[k-1] != stage1[k] || register2[k-1] != stage2[k])) begin
        stages_match = 1'b0;
      end
    end
  end

  assign fields    = {stages, length, taps1, init1, taps2, init2};
  assign following = followed && fields == loaded_fields;

  always_ff @(posedge clk) begin
    if (load) begin
      loaded_fields <= fields;
    end
    if (!rst_n) begin
      followed <= 1'b0;
    end else begin
      followed <= load ? fields_legal : following;
      if (load || (advance && count == length - 1'b1)) begin
        stage1 <= initial_stages(init1, int'(stages));
        stage2 <= initial_stages(init2, int'(stages));
        count  <= '0;
      end else if (advance) begin
        stage1 <= shifted(stage1, taps1, int'(stages));
        stage2 <= shifted(stage2, taps2, int'(stages));
        count  <= count + 1'b1;
      end
    end
  end

  a_reference_chip :
  assert property (@(posedge clk) disable iff (!checking) following |-> chip == reference_chip)
  else $error("generator chip %0b, reference %0b at chip %0d", chip, reference_chip, count);

  a_reference_stages :
  assert property (@(posedge clk) disable iff (!checking) following |-> stages_match)
  else $error("generator registers differ from the reference at chip %0d", count);

  a_reference_index :
  assert property (@(posedge clk) disable iff (!checking)
      following |-> index == count && last == (count == length - 1'b1))
  else $error("generator chip index %0d, reference %0d", index, count);

  a_reference_index_plus :
  assert property (@(posedge clk) disable iff (!checking) following |-> index_plus == count + 1'b1)
  else $error("generator next index %0d, reference %0d", index_plus, count + 1'b1);

endmodule
