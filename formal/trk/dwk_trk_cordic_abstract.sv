// =============================================================================
// dwk_trk_cordic_abstract.sv : CORDIC reduced to its proved latency
// =============================================================================

// Stands in for dwk_trk_cordic in the service proof. The magnitude and the
// angle are left undriven, and the proof script turns them into free inputs.
// Busy and done keep the timing that the latency proof shows for the real
// unit.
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

  localparam int CYCLES = 83;
  localparam int COUNT_W = 7;

  logic [COUNT_W-1:0] left;

  assign busy = left != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left <= '0;
      done <= 1'b0;
    end else begin
      done <= left == COUNT_W'(1) && !start;
      if (start) begin
        left <= COUNT_W'(CYCLES);
      end else if (busy) begin
        left <= left - 1'b1;
      end
    end
  end

endmodule
