// =============================================================================
// dwk_corr_acc.sv : wipe-off and the twelve accumulators of one channel
// =============================================================================

module dwk_corr_acc
  import dwk_pkg::*;
#(
    localparam int STEPS = 3,
    localparam int ACCS  = 2 * TAPS,
    localparam int LANES = ACCS / STEPS
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             wipe_load,
    input  logic        [CARRIER_INDEX_W-1:0]                phase_index,
    input  logic signed [       SAMPLE_W-1:0]                sample_i,
    input  logic signed [       SAMPLE_W-1:0]                sample_q,
    input  logic        [          STEPS-1:0]                step,
    input  logic                                             accumulate,
    input  logic                                             clear_request,
    input  logic        [           TAPS-1:0][REPLICA_W-1:0] replica,
    output logic        [           ACCS-1:0][    ACC_W-1:0] acc,
    output logic                                             sat,
    output logic        [          STEPS-1:0]                written
);

  localparam int WIPE_W = 14;
  localparam int PRODUCT_W = WIPE_W + REPLICA_W;

  // A product is below 2^18 in size, so the upper part of a sum is the
  // accumulator's upper part moved by at most one
  localparam int LOW_W = 19;
  localparam int FIRST_W = 10;
  localparam int SECOND_W = LOW_W - FIRST_W;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam logic signed [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic signed [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // ===========================================================================
  // Wipe-off
  // ===========================================================================

  logic signed [WIPE_W-1:0] wiped_i;
  logic signed [WIPE_W-1:0] wiped_q;
  logic signed [WIPE_W-1:0] x_i;
  logic signed [WIPE_W-1:0] x_q;

  dwk_corr_carrier u_carrier (
      .clk        (clk),
      .phase_index(phase_index),
      .sample_i   (sample_i),
      .sample_q   (sample_q),
      .wiped_i    (wiped_i),
      .wiped_q    (wiped_q)
  );

  // Held until the next sample's wipe, which is after its last product
  always_ff @(posedge clk) begin
    if (wipe_load) begin
      x_i <= wiped_i;
      x_q <= wiped_q;
    end
  end

  // ===========================================================================
  // Step lanes
  // ===========================================================================

  // Step s updates accumulators 4s to 4s+3, the I and Q of taps 2s and 2s+1.
  // Every lane keeps its own one-hot copies of the step and of the clear and
  // its own replica register, and the keep attribute stops synthesis from
  // merging them with the copies of other lanes, channels and bands. The
  // replica of a step is picked into the lane in the cycle before its product,
  // and the accumulator that the add reads is picked beside the product, with
  // the clear already applied. It was last written by the previous sample's
  // add two cycles or more before.
  logic                                   clear;
  logic signed [LANES-1:0][PRODUCT_W-1:0] products;
  logic        [LANES-1:0][REPLICA_W-1:0] lane_replicas;
  logic        [LANES-1:0][    ACC_W-1:0] currents;
  logic        [LANES-1:0][    STEPS-1:0] product_steps;
  logic signed [LANES-1:0][    ACC_W-1:0] lane_sum;
  logic        [LANES-1:0]                lane_sat;
  logic        [LANES-1:0]                lane_clear;
  logic        [LANES-1:0][    STEPS-1:0] adds;
  logic                                   written_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear <= 1'b0;
    end else begin
      clear <= clear_request;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    (* keep *)logic        [    STEPS-1:0] product_step;
    (* keep *)logic        [    STEPS-1:0] add_step;
    (* keep *)logic                        cleared;
    logic        [    STEPS-1:0] take_step;
    logic signed [REPLICA_W-1:0] tap_replica;
    (* keep *)logic signed [REPLICA_W-1:0] lane_replica;
    logic signed [PRODUCT_W-1:0] wide_x;
    logic signed [PRODUCT_W-1:0] wide_replica;
    logic signed [PRODUCT_W-1:0] product;
    logic signed [    ACC_W-1:0] current_next;
    logic signed [    ACC_W-1:0] current;
    logic        [      LOW_W:0] low_sum;
    logic        [    FIRST_W:0] first_sum;
    (* keep *)logic        [   SECOND_W:0] second_sum;
    (* keep *)logic        [   SECOND_W:0] second_sum_carried;
    (* keep *)logic        [   HIGH_W-1:0] high_up;
    (* keep *)logic        [   HIGH_W-1:0] high_down;
    logic        [   HIGH_W-1:0] high_sum;
    logic                        product_negative;
    logic                        carry;
    logic                        over_max;
    logic                        over_min;

    assign take_step = accumulate ? step : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        product_step <= '0;
        add_step     <= '0;
        cleared      <= 1'b0;
      end else begin
        product_step <= take_step;
        add_step     <= product_step;
        cleared      <= clear_request;
      end
    end

    assign product_steps[lane] = product_step;
    assign adds[lane] = add_step;
    assign lane_clear[lane] = cleared;

    // Replica of the step
    always_comb begin
      tap_replica = '0;
      for (int owner = 0; owner < STEPS; owner++) begin
        if (take_step[owner]) begin
          tap_replica = tap_replica | replica[2*owner+lane/2];
        end
      end
    end

    always_ff @(posedge clk) begin
      lane_replica <= tap_replica;
    end

    assign lane_replicas[lane] = lane_replica;

    // Product, a step ahead of its add
    assign wide_x = PRODUCT_W'((lane % 2 == 0) ? x_i : x_q);
    assign wide_replica = PRODUCT_W'(lane_replica);

    always_ff @(posedge clk) begin
      product <= wide_x * wide_replica;
    end

    assign products[lane] = product;

    // Accumulator read, masked in the cycles of a clear
    always_comb begin
      current_next = '0;
      for (int owner = 0; owner < STEPS; owner++) begin
        if (product_step[owner]) begin
          current_next = current_next | acc[owner*LANES+lane];
        end
      end
      if (clear_request || cleared) begin
        current_next = '0;
      end
    end

    always_ff @(posedge clk) begin
      current <= current_next;
    end

    assign currents[lane] = current;

    // Add
    // The upper part is chosen from the accumulator's upper part and its
    // neighbours, and the second part of the low sum from two sums with and
    // without a carry. The candidates are formed side by side and the keep
    // attribute holds them apart, so the late carries only select. Only an
    // upper part at a limit can pass it.
    assign first_sum = {1'b0, current[FIRST_W-1:0]} + {1'b0, product[FIRST_W-1:0]};
    assign second_sum = {1'b0, current[LOW_W-1:FIRST_W]} + {1'b0, product[LOW_W-1:FIRST_W]};
    assign second_sum_carried = {1'b0, current[LOW_W-1:FIRST_W]} + {1'b0, product[LOW_W-1:FIRST_W]}
                              + 1'b1;
    assign low_sum = {first_sum[FIRST_W] ? second_sum_carried : second_sum, first_sum[FIRST_W-1:0]};
    assign high_up = current[ACC_W-1:LOW_W] + 1'b1;
    assign high_down = current[ACC_W-1:LOW_W] - 1'b1;
    assign product_negative = product[PRODUCT_W-1];
    assign carry = low_sum[LOW_W];

    always_comb begin
      if (carry && !product_negative) begin
        high_sum = high_up;
      end else if (!carry && product_negative) begin
        high_sum = high_down;
      end else begin
        high_sum = current[ACC_W-1:LOW_W];
      end
    end

    assign over_max = current[ACC_W-1:LOW_W] == HIGH_MAX && carry && !product_negative;
    assign over_min = current[ACC_W-1:LOW_W] == HIGH_MIN && !carry && product_negative;

    // Saturate instead of wrapping
    always_comb begin
      lane_sat[lane] = |add_step && (over_max || over_min);
      if (over_max) begin
        lane_sum[lane] = ACC_MAX;
      end else if (over_min) begin
        lane_sum[lane] = ACC_MIN;
      end else begin
        lane_sum[lane] = {high_sum, low_sum[LOW_W-1:0]};
      end
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  for (genvar index = 0; index < ACCS; index++) begin : g_acc
    localparam int OWNER = index / LANES;
    localparam int LANE = index % LANES;

    always_ff @(posedge clk) begin
      if (adds[LANE][OWNER]) begin
        acc[index] <= lane_sum[LANE];
      end else if (lane_clear[LANE]) begin
        acc[index] <= '0;
      end
    end
  end

  assign written = adds[0];
  assign written_sat = |lane_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else if (clear) begin
      sat <= written_sat;
    end else if (written_sat) begin
      sat <= 1'b1;
    end
  end

endmodule
