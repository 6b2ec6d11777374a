// =============================================================================
// dwk_trk_cordic.sv : iterative vectoring CORDIC, magnitude and angle
// =============================================================================

module dwk_trk_cordic
  import dwk_trk_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      four_quadrant,
    input  logic signed [       31:0] x_in,
    input  logic signed [       31:0] y_in,
    output logic                      busy,
    output logic                      done,
    output logic        [  MAG_W-1:0] magnitude,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int ITERATIONS = 20;
  localparam int ITERATION_W = $clog2(ITERATIONS);
  localparam int ANGLE_SUM_W = 26;
  localparam logic signed [ANGLE_SUM_W-1:0] HALF_CYCLE = 26'sd8388608;

  // ===========================================================================
  // Angle table, atan(2^-i) in 2^-24 cycle
  // ===========================================================================
  // The table holds both signs, so no negation follows it.
  function automatic logic signed [ANGLE_SUM_W-1:0] step_angle(input logic [ITERATION_W-1:0] index,
                                                               input logic negative);
    case (index)
      0: return negative ? -26'sd2097152 : 26'sd2097152;
      1: return negative ? -26'sd1238021 : 26'sd1238021;
      2: return negative ? -26'sd654136 : 26'sd654136;
      3: return negative ? -26'sd332050 : 26'sd332050;
      4: return negative ? -26'sd166669 : 26'sd166669;
      5: return negative ? -26'sd83416 : 26'sd83416;
      6: return negative ? -26'sd41718 : 26'sd41718;
      7: return negative ? -26'sd20860 : 26'sd20860;
      8: return negative ? -26'sd10430 : 26'sd10430;
      9: return negative ? -26'sd5215 : 26'sd5215;
      10: return negative ? -26'sd2608 : 26'sd2608;
      11: return negative ? -26'sd1304 : 26'sd1304;
      12: return negative ? -26'sd652 : 26'sd652;
      13: return negative ? -26'sd326 : 26'sd326;
      14: return negative ? -26'sd163 : 26'sd163;
      15: return negative ? -26'sd81 : 26'sd81;
      16: return negative ? -26'sd41 : 26'sd41;
      17: return negative ? -26'sd20 : 26'sd20;
      18: return negative ? -26'sd10 : 26'sd10;
      19: return negative ? -26'sd5 : 26'sd5;
      default: return '0;
    endcase
  endfunction

  typedef enum logic [1:0] {
    PHASE_SHIFT,
    PHASE_LOW,
    PHASE_MIDDLE,
    PHASE_HIGH
  } phase_e;

  localparam int PART_W = MAG_W / 3;
  localparam int ANGLE_PART_W = ANGLE_SUM_W / 2;

  phase_e phase;
  logic folding;
  logic signed [MAG_W-1:0] x;
  logic signed [MAG_W-1:0] y;
  logic signed [ANGLE_SUM_W-1:0] z;
  logic [ITERATION_W-1:0] iteration;
  logic signed [MAG_W-1:0] x_start;
  logic signed [MAG_W-1:0] y_start;
  logic signed [MAG_W-1:0] x_shifted;
  logic signed [MAG_W-1:0] y_shifted;
  logic rotate_down;

  // Addends of the iteration, inverted for a subtract
  logic [MAG_W-1:0] x_step;
  logic [MAG_W-1:0] y_step;
  logic signed [ANGLE_SUM_W-1:0] z_step;
  logic x_carry;
  logic y_carry;
  logic z_carry;

  // One part of each sum with its carry
  function automatic logic [PART_W:0] part_sum(input logic [PART_W-1:0] a,
                                               input logic [PART_W-1:0] b, input logic carry);
    return {1'b0, a} + {1'b0, b} + (PART_W + 1)'(carry);
  endfunction

  function automatic logic [ANGLE_PART_W:0] angle_sum(
      input logic [ANGLE_PART_W-1:0] a, input logic [ANGLE_PART_W-1:0] b, input logic carry);
    return {1'b0, a} + {1'b0, b} + (ANGLE_PART_W + 1)'(carry);
  endfunction

  // ===========================================================================
  // Control
  // ===========================================================================

  // Each iteration takes four cycles: the shift, then the three 12-bit parts
  // of the add, to keep the barrel shifter and each carry chain in cycles of
  // their own. The fold negation runs first through the same three add
  // cycles, so a run takes 83 cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      done      <= 1'b0;
      phase     <= PHASE_SHIFT;
      folding   <= 1'b0;
      iteration <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy      <= 1'b1;
        phase     <= PHASE_LOW;
        folding   <= 1'b1;
        iteration <= '0;
      end else if (busy) begin
        case (phase)
          PHASE_SHIFT:  phase <= PHASE_LOW;
          PHASE_LOW:    phase <= PHASE_MIDDLE;
          PHASE_MIDDLE: phase <= PHASE_HIGH;
          default: begin
            phase   <= PHASE_SHIFT;
            folding <= 1'b0;
            if (!folding) begin
              iteration <= iteration + 1'b1;
              if (iteration == ITERATION_W'(ITERATIONS - 1)) begin
                busy <= 1'b0;
                done <= 1'b1;
              end
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  // Left half-plane folded onto the right, the +1 of the negation waiting
  // in the carries
  assign x_start     = x_in[31] ? ~MAG_W'(x_in) : MAG_W'(x_in);
  assign y_start     = x_in[31] ? ~MAG_W'(y_in) : MAG_W'(y_in);
  assign x_shifted   = x >>> iteration;
  assign y_shifted   = y >>> iteration;
  assign rotate_down = !y[MAG_W-1];

  // The sums of x and y are split into 12-bit parts and the angle sum into
  // 13-bit parts, each carry registered, to shorten the iteration's chains.
  always_ff @(posedge clk) begin
    if (start) begin
      x       <= x_start;
      y       <= y_start;
      z       <= (x_in[31] && four_quadrant) ? HALF_CYCLE : '0;
      x_step  <= '0;
      y_step  <= '0;
      z_step  <= '0;
      x_carry <= x_in[31];
      y_carry <= x_in[31];
      z_carry <= 1'b0;
    end else if (busy) begin
      case (phase)
        PHASE_SHIFT: begin
          x_step  <= rotate_down ? y_shifted : ~y_shifted;
          y_step  <= rotate_down ? ~x_shifted : x_shifted;
          z_step  <= step_angle(iteration, !rotate_down);
          x_carry <= !rotate_down;
          y_carry <= rotate_down;
          z_carry <= 1'b0;
        end
        PHASE_LOW: begin
          {x_carry, x[PART_W-1:0]} <= part_sum(x[PART_W-1:0], x_step[PART_W-1:0], x_carry);
          {y_carry, y[PART_W-1:0]} <= part_sum(y[PART_W-1:0], y_step[PART_W-1:0], y_carry);
          {z_carry, z[ANGLE_PART_W-1:0]} <= angle_sum(
              z[ANGLE_PART_W-1:0], z_step[ANGLE_PART_W-1:0], z_carry
          );
        end
        PHASE_MIDDLE: begin
          {x_carry, x[2*PART_W-1:PART_W]} <= part_sum(
              x[2*PART_W-1:PART_W], x_step[2*PART_W-1:PART_W], x_carry
          );
          {y_carry, y[2*PART_W-1:PART_W]} <= part_sum(
              y[2*PART_W-1:PART_W], y_step[2*PART_W-1:PART_W], y_carry
          );
          z[ANGLE_SUM_W-1:ANGLE_PART_W] <= ANGLE_PART_W'(angle_sum(
              z[ANGLE_SUM_W-1:ANGLE_PART_W], z_step[ANGLE_SUM_W-1:ANGLE_PART_W], z_carry
          ));
        end
        default: begin
          x[MAG_W-1:2*PART_W] <= PART_W'(part_sum(
              x[MAG_W-1:2*PART_W], x_step[MAG_W-1:2*PART_W], x_carry
          ));
          y[MAG_W-1:2*PART_W] <= PART_W'(part_sum(
              y[MAG_W-1:2*PART_W], y_step[MAG_W-1:2*PART_W], y_carry
          ));
        end
      endcase
    end
  end

  // x is never negative after the fold
  assign magnitude = x;
  assign angle     = z[ANGLE_W-1:0];

endmodule
