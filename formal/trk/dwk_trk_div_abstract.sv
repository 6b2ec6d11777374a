// =============================================================================
// dwk_trk_div_abstract.sv : divider reduced to its proved latency
// =============================================================================

// Stands in for dwk_trk_div in the service proof. The quotient is left
// undriven, and the proof script turns it into a free input. Busy and done
// keep the timing that the latency proof shows for the real unit.
module dwk_trk_div
  import dwk_trk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic        [ DIVISOR_W-1:0] first,
    input  logic        [ DIVISOR_W-1:0] second,
    output logic                         busy,
    output logic                         done,
    output logic signed [QUOTIENT_W-1:0] quotient
);

  localparam int CYCLES = 85;
  localparam int COUNT_W = 7;

  logic [COUNT_W-1:0] left;

  assign busy = left != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left <= '0;
      done <= 1'b0;
    end else begin
      done <= left == COUNT_W'(1);
      if (start) begin
        left <= COUNT_W'(CYCLES);
      end else if (busy) begin
        left <= left - 1'b1;
      end
    end
  end

endmodule
