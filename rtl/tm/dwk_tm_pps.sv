// =============================================================================
// dwk_tm_pps.sv : PPS edge on a commanded sample and cycle
// =============================================================================

module dwk_tm_pps
  import dwk_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              tick,
    input  logic [TIME_W-1:0] t_now,
    input  logic [TIME_W-1:0] next_time,
    input  logic              arm,
    input  logic [TIME_W-1:0] pps_time,
    input  logic [      31:0] fraction,
    input  logic [      31:0] width,
    output logic              pps_out,
    output logic              late,
    output logic              fired,
    output logic              armed,
    output logic [      31:0] residual
);

  // ===========================================================================
  // Command
  // ===========================================================================
  // c = ceil(3f / 2^32) is found from 3f by comparing with 2^32 and 2^33.
  // The residual c * 2^32 - 3f is then the two's complement of the low word
  // of 3f. 3f is summed over two edges after the command, and c and the
  // residual over two more. The tick of S is at least PPS_MARGIN samples, so
  // four edges, after the command.
  localparam int LOW_W = 17;

  logic [31:LOW_W-1] fraction_high;
  logic [   LOW_W:0] three_low;
  logic [      33:0] three_f;
  logic [       1:0] cycles;
  logic              sum_low_valid;
  logic              sum_valid;
  logic              negate_valid;
  logic [       1:0] cycles_held;
  logic [      15:0] residual_low;
  logic              residual_low_zero;
  logic [      15:0] residual_high;
  logic [      15:0] residual_high_less;
  logic              late_same;
  logic              late_step;
  logic              last_lsb;
  logic              arm_late;
  logic              arm_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_low_valid      <= 1'b0;
      sum_valid          <= 1'b0;
      negate_valid       <= 1'b0;
      cycles_held        <= '0;
      residual_low       <= '0;
      residual_low_zero  <= 1'b0;
      residual_high      <= '0;
      residual_high_less <= '0;
      fraction_high      <= '0;
      three_low          <= '0;
      three_f            <= '0;
    end else begin
      sum_low_valid <= arm_accept;
      sum_valid     <= sum_low_valid && !arm_accept;
      negate_valid  <= sum_valid && !arm_accept;
      if (sum_valid) begin
        cycles_held        <= cycles;
        residual_low       <= -three_f[15:0];
        residual_low_zero  <= three_f[15:0] == '0;
        residual_high      <= -three_f[31:16];
        residual_high_less <= ~three_f[31:16];
      end
      if (arm_accept) begin
        fraction_high <= fraction[31:LOW_W-1];
        three_low     <= {1'b0, fraction[LOW_W-1:0]} + {1'b0, fraction[LOW_W-2:0], 1'b0};
      end
      if (sum_low_valid) begin
        three_f <= {
          {1'b0, fraction_high[31:LOW_W]} + fraction_high + (34 - LOW_W)'(three_low[LOW_W]),
          three_low[LOW_W-1:0]
        };
      end
    end
  end

  // Late check
  // The compare is made a cycle ahead against both the count and the count
  // plus one, and a change of bit 0 shows that the count has stepped since.
  // Writes to this unit are at least two cycles apart, so the command
  // registers never change at the edge before an ARM.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_same <= 1'b0;
      late_step <= 1'b0;
      last_lsb  <= 1'b0;
    end else begin
      late_same <= below_margin(pps_time, t_now, 8'(PPS_MARGIN));
      late_step <= below_margin(pps_time, next_time, 8'(PPS_MARGIN));
      last_lsb  <= t_now[0];
    end
  end

  assign arm_late   = (t_now[0] != last_lsb) ? late_step : late_same;
  assign arm_accept = arm && !arm_late;

  always_comb begin
    if (three_f == '0) begin
      cycles = 2'd0;
    end else if (three_f <= 34'h1_0000_0000) begin
      cycles = 2'd1;
    end else if (three_f <= 34'h2_0000_0000) begin
      cycles = 2'd2;
    end else begin
      cycles = 2'd3;
    end
  end

  // ===========================================================================
  // Sample, cycle delay and width
  // ===========================================================================
  logic [TIME_W-1:0] target;
  logic              match;
  logic [       1:0] delay;
  logic [      31:0] command_residual;
  logic [      31:0] edge_residual;
  logic              waiting;
  logic              counting;
  logic [       1:0] countdown;
  logic              width_counting;
  logic [      31:0] ticks_left;
  logic [      15:0] low_less;
  logic              low_empty;
  logic [      15:0] high_less;
  logic [      31:0] ticks_less;
  logic              last_tick;
  logic              fall_pending;
  logic              start;
  logic              rise;
  logic              fall;

  // The tick of S commits the edge, even with a new command accepted in the
  // same cycle, because that command was completed after the tick. A tick of
  // S while the pulse is high only restarts the width from the new command.
  assign start = waiting && tick && match;
  assign rise  = (start && delay == 2'd0) || (counting && countdown == 2'd1);
  assign fall  = (width_counting && tick && last_tick && !start) || fall_pending;
  assign armed = waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target           <= '0;
      match            <= 1'b0;
      delay            <= '0;
      command_residual <= '0;
      edge_residual    <= '0;
      waiting          <= 1'b0;
      counting         <= 1'b0;
      countdown        <= '0;
      width_counting   <= 1'b0;
      ticks_left       <= '0;
      low_less         <= '0;
      low_empty        <= 1'b0;
      high_less        <= '0;
      ticks_less       <= '0;
      last_tick        <= 1'b0;
      fall_pending     <= 1'b0;
      pps_out          <= 1'b0;
      late             <= 1'b0;
      fired            <= 1'b0;
      residual         <= '0;
    end else begin
      late  <= arm && arm_late;
      fired <= rise && !pps_out;
      match <= target == next_time;

      // Command, then the tick of sample S
      if (arm_accept) begin
        target  <= pps_time;
        waiting <= 1'b1;
        match   <= 1'b0;
      end else if (start) begin
        waiting <= 1'b0;
      end
      if (negate_valid) begin
        delay            <= cycles_held;
        command_residual <= {residual_low_zero ? residual_high : residual_high_less, residual_low};
      end

      // Cycle delay c
      if (start) begin
        counting      <= delay != 2'd0;
        countdown     <= delay;
        edge_residual <= command_residual;
      end else if (counting) begin
        countdown <= countdown - 2'd1;
        counting  <= countdown != 2'd1;
      end

      // Width in ticks from the tick of S
      if (start) begin
        width_counting <= 1'b1;
        ticks_left     <= (width == '0) ? 32'd1 : width;
      end else if (width_counting && tick) begin
        ticks_left     <= ticks_less;
        width_counting <= !last_tick;
      end

      // Count less one, in halves over the two edges after each change
      low_less   <= ticks_left[15:0] - 16'd1;
      low_empty  <= ticks_left[15:0] == '0;
      high_less  <= ticks_left[31:16] - 16'd1;
      ticks_less <= {low_empty ? high_less : ticks_left[31:16], low_less};
      last_tick  <= ticks_left == 32'd1;

      // Output
      // A fall that meets the rise (c = 3 with a width of one regular
      // sample) is held for one cycle, so the pulse is never empty. The rise
      // of a command that extends a high pulse is not an edge, so it leaves
      // the residual and PPS_FIRED alone.
      if (rise && !pps_out) begin
        pps_out      <= 1'b1;
        residual     <= (start) ? command_residual : edge_residual;
        fall_pending <= fall;
      end else if (fall) begin
        pps_out      <= 1'b0;
        fall_pending <= 1'b0;
      end
    end
  end

endmodule
