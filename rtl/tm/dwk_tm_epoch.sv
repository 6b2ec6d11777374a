// =============================================================================
// dwk_tm_epoch.sv : measurement epoch scheduler and strobe
// =============================================================================

module dwk_tm_epoch
  import dwk_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              tick,
    input  logic [TIME_W-1:0] t_now,
    input  logic [TIME_W-1:0] next_time,
    input  logic              arm,
    input  logic              stop,
    input  logic [TIME_W-1:0] next_epoch,
    input  logic [      31:0] period,
    output logic              epoch,
    output logic              epoch_out,
    output logic              late,
    output logic              active,
    output logic [      31:0] sequence_number,
    output logic [      15:0] header_sequence
);

  localparam int QUARTER_W = TIME_W / 4;

  logic [TIME_W-1:0] scheduled;
  logic [       2:0] advance_step;
  logic              advance_carry;
  logic              match;
  logic              late_same;
  logic              late_step;
  logic              last_lsb;
  logic              arm_late;
  logic              arm_accept;
  logic [      31:0] next_sequence_number;

  // ===========================================================================
  // Arm and late check
  // ===========================================================================
  // The compare is made a cycle ahead, as in the PPS unit, against both the
  // count and the count plus one. Bit 0 of the count picks the one in force.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_same <= 1'b0;
      late_step <= 1'b0;
      last_lsb  <= 1'b0;
    end else begin
      late_same <= below_margin(next_epoch, t_now, 8'(EPOCH_MARGIN));
      late_step <= below_margin(next_epoch, next_time, 8'(EPOCH_MARGIN));
      last_lsb  <= t_now[0];
    end
  end

  assign arm_late = (t_now[0] != last_lsb) ? late_step : late_same;
  assign arm_accept = arm && !arm_late;

  // ===========================================================================
  // Epoch detection
  // ===========================================================================
  // match is the sample-count compare made one cycle ahead, so the latch
  // strobe to every channel is only tick AND match. It is cleared whenever
  // the scheduled sample changes, which is safe because a new value always
  // lies more than one sample ahead. The period is added over four edges,
  // a quarter at each, and match stays clear until the sum is whole. The
  // next epoch is at least EPOCH_PERIOD_MIN samples away.
  assign epoch = active && tick && match;
  assign next_sequence_number = sequence_number + 32'd1;
  assign header_sequence = next_sequence_number[15:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scheduled       <= '0;
      advance_step    <= '0;
      advance_carry   <= 1'b0;
      active          <= 1'b0;
      match           <= 1'b0;
      epoch_out       <= 1'b0;
      late            <= 1'b0;
      sequence_number <= '0;
    end else begin
      epoch_out <= epoch;
      late      <= arm && arm_late;
      match     <= advance_step == '0 && scheduled == next_time;

      if (epoch) begin
        sequence_number <= next_sequence_number;
      end

      // Schedule
      if (arm_accept) begin
        scheduled    <= next_epoch;
        advance_step <= '0;
        active       <= 1'b1;
        match        <= 1'b0;
      end else if (stop) begin
        active <= 1'b0;
      end else if (epoch) begin
        {advance_carry, scheduled[QUARTER_W-1:0]} <= scheduled[QUARTER_W-1:0] + period[QUARTER_W-1:0];
        advance_step <= 3'd1;
        active <= period != '0;
        match <= 1'b0;
      end

      // Rest of the advance
      if (!arm_accept && advance_step == 3'd1) begin
        {advance_carry, scheduled[2*QUARTER_W-1:QUARTER_W]} <= scheduled[2*QUARTER_W-1:QUARTER_W]
            + period[2*QUARTER_W-1:QUARTER_W] + QUARTER_W'(advance_carry);
        advance_step <= 3'd2;
      end else if (!arm_accept && advance_step == 3'd2) begin
        {advance_carry, scheduled[3*QUARTER_W-1:2*QUARTER_W]} <= scheduled[3*QUARTER_W-1:2*QUARTER_W]
            + QUARTER_W'(advance_carry);
        advance_step <= 3'd3;
      end else if (!arm_accept && advance_step == 3'd3) begin
        scheduled[TIME_W-1:3*QUARTER_W] <= scheduled[TIME_W-1:3*QUARTER_W] + QUARTER_W'(advance_carry);
        advance_step <= 3'd0;
      end
    end
  end

endmodule
