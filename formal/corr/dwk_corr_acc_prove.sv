// =============================================================================
// dwk_corr_acc_prove.sv : accumulator range over the longest integration
// =============================================================================

module dwk_corr_acc_prove
  import dwk_pkg::*;
#(
    // The longest integration, at the lower rate clamp of 127/128 BASE_RATE
    parameter  int LIMIT = int'((INTEG_MAX_SAMPLES * 128 + 126) / 127),
    localparam int STEPS = 3,
    localparam int ACCS  = 2 * TAPS,
    localparam int LANES = ACCS / STEPS
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             wipe_load,
    input logic        [CARRIER_INDEX_W-1:0]                phase_index,
    input logic signed [       SAMPLE_W-1:0]                sample_i,
    input logic signed [       SAMPLE_W-1:0]                sample_q,
    input logic        [          STEPS-1:0]                step,
    input logic                                             accumulate,
    input logic                                             clear_request,
    input logic        [           TAPS-1:0][REPLICA_W-1:0] replica
);

  logic [ACCS-1:0][ACC_W-1:0] acc;
  logic sat;
  logic [STEPS-1:0] written;

  dwk_corr_acc u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .wipe_load    (wipe_load),
      .phase_index  (phase_index),
      .sample_i     (sample_i),
      .sample_q     (sample_q),
      .step         (step),
      .accumulate   (accumulate),
      .clear_request(clear_request),
      .replica      (replica),
      .acc          (acc),
      .sat          (sat),
      .written      (written)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic started = 1'b0;
  logic warm = 1'b0;
  logic clear;
  logic cleared;

  // The accumulators clear in the cycle after a request
  always_ff @(posedge clk) begin
    started <= 1'b1;
    warm    <= started;
    if (!rst_n) begin
      clear   <= 1'b0;
      cleared <= 1'b0;
    end else begin
      clear   <= clear_request;
      cleared <= cleared || clear;
    end
  end

  // Steps come from three delayed ticks at least three cycles apart, so at
  // most one is high. A channel accumulates only out of reset and after its
  // start, which clears. The add of a step follows it by two cycles.
  always_comb begin
    // Two reset cycles empty the product and add stages
    if (!warm) begin
      assume (!rst_n);
    end
    assume ((step & (step - 1'b1)) == '0);
    assume (sample_i[0] && sample_q[0]);
    for (int tap = 0; tap < TAPS; tap++) begin
      assume ($signed(replica[tap]) <= 24 && $signed(replica[tap]) >= -24);
    end
    if (accumulate && |step) begin
      assume (rst_n && (cleared || clear || clear_request));
    end
  end

  // ===========================================================================
  // Sample counters
  // ===========================================================================
  // One count per step group of the samples in its accumulators since the
  // last clear, kept in units of the full-scale product so the bound below
  // is linear. A clear in a group's own add starts it at one sample.
  localparam int BOUND_W = ACC_W + 1;
  localparam logic signed [BOUND_W-1:0] PRODUCT_MAX = 15 * 543 * 24;
  localparam logic signed [BOUND_W-1:0] BOUND_MAX = BOUND_W'(PRODUCT_MAX * LIMIT);

  logic signed [BOUND_W-1:0] bound[STEPS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < STEPS; s++) begin
      if (!rst_n) begin
        bound[s] <= '0;
      end else if (written[s]) begin
        bound[s] <= (clear ? BOUND_W'(0) : bound[s]) + PRODUCT_MAX;
      end else if (clear) begin
        bound[s] <= '0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // In the terms of the datapath specification: with |xI|, |xQ| <= 8,145 and
  // |r| <= 24 a product is at most 195,480, so after n <= 618,666 samples
  // |ACC| <= 195,480 n <= 120,936,829,680 < 2^37 and sat_38 never acts. The
  // bound is an invariant against the sample count, so k-induction proves it
  // for every n without unrolling the integration.
  logic signed [BOUND_W-1:0] value[ACCS];
  logic signed [BOUND_W-1:0] past_value[ACCS];
  logic [ACCS-1:0] past_step;

  always_ff @(posedge clk) begin
    for (int index = 0; index < ACCS; index++) begin
      past_value[index] <= value[index];
      past_step[index]  <= written[index/LANES] && !clear;
    end
  end

  always_comb begin
    for (int index = 0; index < ACCS; index++) begin
      value[index] = BOUND_W'($signed(acc[index]));
    end
  end

  always_comb begin
    if (LIMIT != 0 && rst_n) begin
      for (int s = 0; s < STEPS; s++) begin
        assume (bound[s] <= BOUND_MAX);
      end
    end

    // The saturate task proves that one step moves an accumulator by at most
    // one product, over a wider environment. The limit task takes that as
    // given, which keeps the multiplier out of its induction.
    if (LIMIT != 0 && started) begin
      for (int index = 0; index < ACCS; index++) begin
        if (past_step[index]) begin
          assume (value[index] - past_value[index] <= PRODUCT_MAX);
          assume (value[index] - past_value[index] >= -PRODUCT_MAX);
        end
      end
    end

    if (LIMIT != 0 && started && rst_n && cleared) begin
      assert (!sat);
      for (int index = 0; index < ACCS; index++) begin
        assert (value[index] <= bound[index/LANES] && value[index] >= -bound[index/LANES]);
      end
    end
  end

endmodule

bind dwk_corr_acc dwk_corr_acc_props u_acc_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .wipe_load    (wipe_load),
    .step         (step),
    .accumulate   (accumulate),
    .clear        (clear),
    .x_i          (x_i),
    .x_q          (x_q),
    .products     (products),
    .lane_replicas(lane_replicas),
    .currents     (currents),
    .product_steps(product_steps),
    .written      (adds),
    .acc          (acc),
    .sat          (sat)
);

bind dwk_corr_carrier dwk_corr_carrier_props u_carrier_props (
    .clk   (clk),
    .cosine(cosine),
    .sine  (sine)
);
