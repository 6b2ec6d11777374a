// =============================================================================
// dwk_check_start.svh : checker start after the first reset of a unit
// =============================================================================

  // Checks start once the unit has been reset, because it runs from unknown
  // or random state until the reset tree delivers its reset. The flags are
  // checker variables with a start value, so random start states leave them.
  // Checking starts one edge after the reset edge, because disable iff reads
  // the flags after an edge and the values sampled at the reset edge itself
  // are still those of the start state.
  bit   reset_seen;
  bit   reset_settled;
  logic checking;

  initial begin
    reset_seen = 1'b0;
    reset_settled = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end
    reset_settled <= reset_seen;
  end

  assign checking = reset_settled && rst_n === 1'b1;
