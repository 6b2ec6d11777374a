// =============================================================================
// dwk_code_gen.sv : truncated Gold code generator
// =============================================================================

module dwk_code_gen
  import dwk_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  load,
    input  logic                  advance,
    input  logic [           3:0] stages,
    input  logic [    CHIP_W-1:0] length,
    input  logic [STAGES_MAX-1:0] taps1,
    input  logic [STAGES_MAX-1:0] init1,
    input  logic [STAGES_MAX-1:0] taps2,
    input  logic [STAGES_MAX-1:0] init2,
    output logic                  chip,
    output logic                  last
);

  // Stage k of a register sits in bit k - 1, so TAPS lines up with the state
  // unchanged and the shift is a plain left shift. INIT is printed stage 1
  // first and is reversed over the active stages when it is loaded.
  logic [STAGES_MAX-1:0] register1;
  logic [STAGES_MAX-1:0] register2;
  logic [STAGES_MAX-1:0] start1;
  logic [STAGES_MAX-1:0] start2;
  logic                  output1;
  logic                  output2;
  logic                  feedback1;
  logic                  feedback2;
  logic                  reload;
  logic [    CHIP_W-1:0] index;
  logic [    CHIP_W-1:0] index_plus;

  function automatic logic [STAGES_MAX-1:0] stage_order(input logic [STAGES_MAX-1:0] init,
                                                        input logic [3:0] count);
    logic [STAGES_MAX-1:0] reversed;
    for (int position = 0; position < STAGES_MAX; position++) begin
      reversed[position] = init[STAGES_MAX-1-position];
    end
    case (count)
      4'd10:   stage_order = STAGES_MAX'(reversed[STAGES_MAX-1-:10]);
      4'd11:   stage_order = STAGES_MAX'(reversed[STAGES_MAX-1-:11]);
      4'd12:   stage_order = STAGES_MAX'(reversed[STAGES_MAX-1-:12]);
      4'd13:   stage_order = STAGES_MAX'(reversed[STAGES_MAX-1-:13]);
      4'd14:   stage_order = reversed;
      default: stage_order = '0;
    endcase
  endfunction

  // Stages STAGES_MIN to STAGES_MAX, the only ones that can be the output
  function automatic logic last_stage(input logic [STAGES_MAX-STAGES_MIN:0] high_stages,
                                      input logic [3:0] count);
    case (count)
      4'd10:   last_stage = high_stages[0];
      4'd11:   last_stage = high_stages[1];
      4'd12:   last_stage = high_stages[2];
      4'd13:   last_stage = high_stages[3];
      4'd14:   last_stage = high_stages[4];
      default: last_stage = 1'b0;
    endcase
  endfunction

  // Output and feedback
  assign start1 = stage_order(init1, stages);
  assign start2 = stage_order(init2, stages);
  assign output1 = last_stage(register1[STAGES_MAX-1:STAGES_MIN-1], stages);
  assign output2 = last_stage(register2[STAGES_MAX-1:STAGES_MIN-1], stages);
  assign feedback1 = ^(register1 & taps1);
  assign feedback2 = ^(register2 & taps2);
  assign chip = output1 ^ output2;

  // The next index has its own register, so the last chip is found without
  // a decrement of the length ahead of the reload
  assign last = (index_plus == length);
  assign reload = load || (advance && last);

  // Registers and chip index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register1  <= '0;
      register2  <= '0;
      index      <= '0;
      index_plus <= CHIP_W'(1);
    end else if (reload) begin
      register1  <= start1;
      register2  <= start2;
      index      <= '0;
      index_plus <= CHIP_W'(1);
    end else if (advance) begin
      register1  <= {register1[STAGES_MAX-2:0], feedback1};
      register2  <= {register2[STAGES_MAX-2:0], feedback2};
      index      <= index_plus;
      index_plus <= index_plus + 1'b1;
    end
  end

endmodule
