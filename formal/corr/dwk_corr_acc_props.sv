// =============================================================================
// dwk_corr_acc_props.sv : wipe-off range and saturating accumulation
// =============================================================================

module dwk_corr_acc_props
  import dwk_pkg::*;
#(
    localparam int STEPS     = 3,
    localparam int ACCS      = 2 * TAPS,
    localparam int LANES     = ACCS / STEPS,
    localparam int WIPE_W    = 14,
    localparam int PRODUCT_W = WIPE_W + REPLICA_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    wipe_load,
    input logic        [ STEPS-1:0]                step,
    input logic                                    accumulate,
    input logic                                    clear,
    input logic signed [WIPE_W-1:0]                x_i,
    input logic signed [WIPE_W-1:0]                x_q,
    input logic        [ LANES-1:0][PRODUCT_W-1:0] products,
    input logic        [ LANES-1:0][REPLICA_W-1:0] lane_replicas,
    input logic        [ LANES-1:0][    ACC_W-1:0] currents,
    input logic        [ LANES-1:0][    STEPS-1:0] product_steps,
    input logic        [ LANES-1:0][    STEPS-1:0] written,
    input logic        [  ACCS-1:0][    ACC_W-1:0] acc,
    input logic                                    sat
);

  localparam int DIFF_W = ACC_W + 2;
  localparam int WIPE_MAX = 15 * 543;
  localparam int PRODUCT_MAX = WIPE_MAX * 24;

  logic wiped;
  logic past_valid = 1'b0;
  logic settled = 1'b0;
  logic [ACCS-1:0] past_update;
  logic [ACCS-1:0][ACC_W-1:0] past_acc;
  logic [ACCS-1:0] update;

  always_comb begin
    for (int index = 0; index < ACCS; index++) begin
      update[index] = settled && written[index%LANES][index/LANES] && !clear;
    end
  end

  // The add registers hold their start value for one cycle after the first
  // reset edge, so the add checks begin a cycle later
  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    settled     <= past_valid;
    past_update <= update;
    past_acc    <= acc;
  end

  // The first wipe-off after reset comes with or before the first step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wiped <= 1'b0;
    end else begin
      wiped <= wiped || wipe_load;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (accumulate && |step) begin
      assume (wiped || wipe_load);
    end

    // Ticks are at least three cycles apart, so a step never follows itself
    if (accumulate) begin
      assume ((step & product_steps[0]) == '0);
    end

    // Every entry of the carrier table keeps |x| within 8,145
    if (past_valid && wiped) begin
      assert (x_i <= WIPE_MAX && x_i >= -WIPE_MAX);
      assert (x_q <= WIPE_MAX && x_q >= -WIPE_MAX);
    end

    // A product is only formed from a wiped-off sample and one step at a
    // time, every lane on the same step, so an add never takes more than one
    // full-scale product
    if (past_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert ((product_steps[lane] & (product_steps[lane] - 1'b1)) == '0);
        assert (product_steps[lane] == product_steps[0]);
        assert ($signed(lane_replicas[lane]) <= 24 && $signed(lane_replicas[lane]) >= -24);
        if (settled) begin
          assert (written[lane] == written[0]);
          assert ((product_steps[lane] & written[lane]) == '0);
          for (int owner = 0; owner < STEPS; owner++) begin
            if (written[lane][owner]) begin
              assert (currents[lane] == acc[owner*LANES+lane] || clear);
            end
          end
        end
        if (|product_steps[lane]) begin
          assert (wiped);
        end
        if (settled) begin
          assert ((written[lane] & (written[lane] - 1'b1)) == '0);
        end
        if (settled && |written[lane]) begin
          assert ($signed(products[lane]) <= PRODUCT_MAX);
          assert ($signed(products[lane]) >= -PRODUCT_MAX);
        end
      end
    end

    // A step moves an accumulator by at most one full-scale product, so it
    // never wraps, and at the limit it stays within one product of it
    if (past_valid) begin
      for (int index = 0; index < ACCS; index++) begin
        if (past_update[index]) begin
          assert (DIFF_W'($signed(acc[index])) - DIFF_W'($signed(past_acc[index])) <= PRODUCT_MAX);
          assert (DIFF_W'($signed(acc[index])) - DIFF_W'($signed(past_acc[index])) >= -PRODUCT_MAX);
        end
      end
    end
  end

endmodule
