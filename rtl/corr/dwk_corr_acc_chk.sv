// =============================================================================
// dwk_corr_acc_chk.sv : bound assertions for dwk_corr_acc
// =============================================================================

module dwk_corr_acc_chk
  import dwk_pkg::*;
#(
    localparam int STEPS     = 3,
    localparam int ACCS      = 2 * TAPS,
    localparam int LANES     = ACCS / STEPS,
    localparam int WIPE_W    = 14,
    localparam int PRODUCT_W = WIPE_W + REPLICA_W,
    localparam int TABLE_W   = 10
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic signed [TABLE_W-1:0]                cosine,
    input logic signed [TABLE_W-1:0]                sine,
    input logic                                     wipe_load,
    input logic        [  LANES-1:0][    STEPS-1:0] written,
    input logic                                     clear,
    input logic signed [ WIPE_W-1:0]                x_i,
    input logic signed [ WIPE_W-1:0]                x_q,
    input logic signed [  LANES-1:0][PRODUCT_W-1:0] products,
    input logic        [  LANES-1:0][REPLICA_W-1:0] lane_replicas,
    input logic        [  LANES-1:0][    STEPS-1:0] product_steps,
    input logic        [  LANES-1:0][    ACC_W-1:0] currents,
    input logic        [  LANES-1:0][    ACC_W-1:0] lane_sum,
    input logic        [  LANES-1:0]                lane_sat,
    input logic        [   ACCS-1:0][    ACC_W-1:0] acc,
    input logic                                     sat
);

  `include "dwk_check_start.svh"

  localparam longint AMPLITUDE = 384;
  localparam longint SUM_MAX = 543;
  localparam longint WIPE_MAX = 15 * SUM_MAX;
  localparam longint PRODUCT_MAX = WIPE_MAX * 24;
  localparam longint ACC_HIGH = (longint'(1) <<< (ACC_W - 1)) - 1;

  // The longest integration at the lower rate clamp of 127/128 BASE_RATE
  localparam longint SAMPLE_LIMIT = (longint'(INTEG_MAX_SAMPLES) * 128 + 126) / 127;

  // ===========================================================================
  // Samples since the clear
  // ===========================================================================
  logic wiped;
  logic cleared;
  longint samples[STEPS];
  logic within_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wiped   <= 1'b0;
      cleared <= 1'b0;
      for (int s = 0; s < STEPS; s++) begin
        samples[s] <= 0;
      end
    end else begin
      wiped   <= wiped || wipe_load;
      cleared <= cleared || clear;
      for (int s = 0; s < STEPS; s++) begin
        if (written[0][s]) begin
          samples[s] <= (clear ? 0 : samples[s]) + 1;
        end else if (clear) begin
          samples[s] <= 0;
        end
      end
    end
  end

  always_comb begin
    within_limit = 1'b1;
    for (int s = 0; s < STEPS; s++) begin
      within_limit = within_limit && samples[s] <= SAMPLE_LIMIT;
    end
  end

  // ===========================================================================
  // Carrier entry
  // ===========================================================================
  // Every registered entry bounds the wipe-off at 15 times SUM_MAX
  longint cosine_size;
  longint sine_size;

  assign cosine_size = cosine < 0 ? -longint'(cosine) : longint'(cosine);
  assign sine_size   = sine < 0 ? -longint'(sine) : longint'(sine);

  a_carrier_amplitude :
  assert property (@(posedge clk) disable iff (!checking)
      cosine_size <= AMPLITUDE && sine_size <= AMPLITUDE)
  else $error("carrier entry %0d, %0d beyond %0d", cosine, sine, AMPLITUDE);

  a_carrier_sum :
  assert property (@(posedge clk) disable iff (!checking) cosine_size + sine_size <= SUM_MAX)
  else $error("carrier entry %0d, %0d sums beyond %0d", cosine, sine, SUM_MAX);

  // ===========================================================================
  // Range
  // ===========================================================================
  longint wide_x_i;
  longint wide_x_q;

  assign wide_x_i = longint'(x_i);
  assign wide_x_q = longint'(x_q);

  a_wipe_range :
  assert property (@(posedge clk) disable iff (!checking) wiped |-> wide_x_i >= -WIPE_MAX
                   && wide_x_i <= WIPE_MAX && wide_x_q >= -WIPE_MAX && wide_x_q <= WIPE_MAX)
  else $error("wiped-off sample beyond %0d", WIPE_MAX);

  // Every lane's one-hot copies agree, and a step never follows itself
  for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
    a_lanes_agree :
    assert property (@(posedge clk) disable iff (!checking)
        written[lane] == written[0] && product_steps[lane] == product_steps[0])
    else $error("lane %0d adds another step than lane 0", lane);
  end

  a_steps_apart :
  assert property (@(posedge clk) disable iff (!checking) (product_steps[0] & written[0]) == '0)
  else $error("a step follows itself");

  a_product_one_step :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(product_steps[0]))
  else $error("products formed for more than one step at once");

  a_product_wiped :
  assert property (@(posedge clk) disable iff (!checking) |product_steps[0] |-> wiped)
  else $error("product formed before the first wipe-off");

  // The add reads the accumulator of the step that it writes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_current
    for (genvar owner = 0; owner < STEPS; owner++) begin : g_owner
      a_current_source :
      assert property (@(posedge clk) disable iff (!checking)
          written[lane][owner] |-> currents[lane] == acc[owner*LANES+lane] || clear)
      else $error("lane %0d adds to another accumulator than step %0d's", lane, owner);
    end
  end

  // Every picked replica is within the replica range
  for (genvar lane = 0; lane < LANES; lane++) begin : g_replica
    longint replica_value;

    assign replica_value = longint'($signed(lane_replicas[lane]));

    a_replica_range :
    assert property (@(posedge clk) disable iff (!checking)
        replica_value >= -24 && replica_value <= 24)
    else $error("lane %0d replica %0d beyond 24", lane, replica_value);
  end

  // The split add and its early limit agree with a whole saturating sum
  for (genvar lane = 0; lane < LANES; lane++) begin : g_limit
    longint whole;
    longint limited;
    bit over;

    always_comb begin
      whole = longint'($signed(currents[lane])) + longint'($signed(products[lane]));
      over = whole > ACC_HIGH || whole < -ACC_HIGH - 1;
      limited = whole > ACC_HIGH ? ACC_HIGH : whole < -ACC_HIGH - 1 ? -ACC_HIGH - 1 : whole;
    end

    a_split_add :
    assert property (@(posedge clk) disable iff (!checking) |written[lane] |-> longint'($signed(
        lane_sum[lane]
    )) == limited && lane_sat[lane] == over)
    else $error("lane %0d add differs from a whole saturating sum", lane);
  end

  a_written_one_hot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(written[0]))
  else $error("more than one step adds at once");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    longint product_value;

    assign product_value = longint'($signed(products[lane]));

    a_product_range :
    assert property (@(posedge clk) disable iff (!checking)
        |written[lane] |-> product_value >= -PRODUCT_MAX && product_value <= PRODUCT_MAX)
    else $error("lane %0d product beyond %0d", lane, PRODUCT_MAX);
  end

  a_no_sat :
  assert property (@(posedge clk) disable iff (!checking) cleared && within_limit |-> !sat)
  else $error("accumulator saturated within %0d samples", SAMPLE_LIMIT);

  for (genvar index = 0; index < ACCS; index++) begin : g_acc
    longint value;
    longint past_value;

    assign value = longint'($signed(acc[index]));

    always_ff @(posedge clk) begin
      past_value <= value;
    end

    a_range :
    assert property (@(posedge clk) disable iff (!checking)
        cleared && within_limit |-> value <= PRODUCT_MAX * samples[index/LANES]
                                    && value >= -PRODUCT_MAX * samples[index/LANES])
    else $error("accumulator %0d beyond %0d samples of full scale", index, samples[index/LANES]);

    // One step moves an accumulator by one product at most, so it never wraps
    a_step :
    assert property (@(posedge clk) disable iff (!checking)
        written[index%LANES][index/LANES] && !clear |=> value - past_value <= PRODUCT_MAX
                                                      && value - past_value >= -PRODUCT_MAX)
    else $error("accumulator %0d moved by more than one product", index);
  end

endmodule
