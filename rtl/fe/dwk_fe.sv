// =============================================================================
// dwk_fe.sv : band sample capture, strobe checks and sample count
// =============================================================================

module dwk_fe
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic              [NUM_BANDS-1:0]      fe_strobe,
    input  logic              [NUM_BANDS-1:0][3:0] fe_i,
    input  logic              [NUM_BANDS-1:0][3:0] fe_q,
           dwk_time_if.source                      time_out,
           dwk_dec_if.source                       dec,
           dwk_bus_if.slave                        regs,
    output logic                                   strobe_fault,
    output logic                                   strobe_skew,
    output logic                                   hist_ready
);

  localparam int HALF_W = TIME_W / 2;
  localparam int QUARTER_W = HALF_W / 2;
  localparam logic [PHASE_W-1:0] PHASE_MAX = '1;
  localparam logic [PHASE_W-1:0] PHASE_READY = PHASE_W'(2);

  logic                               accept;
  logic                               skew;
  logic                               tick;
  logic [  PHASE_W-1:0]               phase;
  logic                               counting;
  logic [   HALF_W-1:0]               count_low;
  logic [   HALF_W-1:0]               count_high;
  logic                               low_full;
  logic                               low_carry;
  logic [   HALF_W-1:0]               low_plus;
  logic                               high_carry;
  logic [   HALF_W-1:0]               high_plus;
  logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_i;
  logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_q;

  // ===========================================================================
  // Strobe checks
  // ===========================================================================

  // phase still shows the previous cycle here, so 2 means the last tick was
  // three edges ago.
  assign accept = fe_strobe[0] && (phase >= PHASE_READY);

  always_comb begin
    skew = 1'b0;
    for (int band = 1; band < NUM_BANDS; band++) begin
      skew |= fe_strobe[band] != accept;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick         <= 1'b0;
      strobe_fault <= 1'b0;
      strobe_skew  <= 1'b0;
    end else begin
      tick         <= accept;
      strobe_fault <= fe_strobe[0] && !accept;
      strobe_skew  <= skew;
    end
  end

  // ===========================================================================
  // Cycle phase
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_MAX;
    end else if (accept) begin
      phase <= '0;
    end else if (phase != PHASE_MAX) begin
      phase <= phase + 1'b1;
    end
  end

  // ===========================================================================
  // Sample count
  // ===========================================================================

  // Both halves plus one are formed ahead in 16-bit steps over the two edges
  // after each change, and the late strobe only selects them. The carry into
  // the high half is the registered all-ones flag of the low half. This is
  // safe because the count only changes at a tick and ticks are at least
  // three edges apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting   <= 1'b0;
      count_low  <= '0;
      count_high <= '0;
      low_full   <= 1'b0;
      low_carry  <= 1'b0;
      low_plus   <= '0;
      high_carry <= 1'b0;
      high_plus  <= '0;
    end else begin
      low_full <= &count_low;
      {low_carry, low_plus[QUARTER_W-1:0]} <= count_low[QUARTER_W-1:0] + 1'b1;
      low_plus[HALF_W-1:QUARTER_W] <= count_low[HALF_W-1:QUARTER_W] + QUARTER_W'(low_carry);
      {high_carry, high_plus[QUARTER_W-1:0]} <= count_high[QUARTER_W-1:0] + 1'b1;
      high_plus[HALF_W-1:QUARTER_W] <= count_high[HALF_W-1:QUARTER_W] + QUARTER_W'(high_carry);
      if (accept) begin
        counting <= 1'b1;
        if (counting) begin
          count_low  <= low_plus;
          count_high <= low_full ? high_plus : count_high;
        end
      end
    end
  end

  // ===========================================================================
  // Sample capture
  // ===========================================================================

  // Code c stands for the odd level 2c + 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_i <= '0;
      sample_q <= '0;
    end else if (accept) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        sample_i[band] <= {fe_i[band], 1'b1};
        sample_q[band] <= {fe_q[band], 1'b1};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign time_out.tick     = tick;
  assign time_out.t_now    = {count_high, count_low};
  assign time_out.phase    = phase;
  assign time_out.sample_i = sample_i;
  assign time_out.sample_q = sample_q;

  // ===========================================================================
  // Decimator and histograms
  // ===========================================================================
  dwk_fe_dec #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .tick    (tick),
      .t_now   ({count_high, count_low}),
      .sample_i(sample_i),
      .sample_q(sample_q),
      .dec     (dec)
  );

  dwk_fe_hist #(
      .NUM_BANDS(NUM_BANDS)
  ) u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .sample_i  (sample_i),
      .sample_q  (sample_q),
      .regs      (regs),
      .hist_ready(hist_ready)
  );

endmodule
