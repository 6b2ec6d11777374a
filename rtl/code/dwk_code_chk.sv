// =============================================================================
// dwk_code_chk.sv : bound assertions for dwk_code
// =============================================================================

module dwk_code_chk
  import dwk_pkg::*;
#(
    parameter int NUM_CHANNELS = CHANNELS
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        tick,
    input logic          [NUM_CHANNELS-1:0]                            arm,
    input logic          [NUM_CHANNELS-1:0]                            start,
    input logic          [NUM_CHANNELS-1:0]                            boundary,
    input logic          [NUM_CHANNELS-1:0]                            running,
    input dwk_chan_cfg_t [NUM_CHANNELS-1:0]                            cfg,
    input logic          [NUM_CHANNELS-1:0][  TAPS-1:0][REPLICA_W-1:0] replica,
    input logic          [NUM_CHANNELS-1:0]                            pilot_epoch,
    input logic          [NUM_CHANNELS-1:0]                            data_epoch,
    input logic          [NUM_CHANNELS-1:0][CHIP_W-1:0]                pilot_chip,
    input logic          [NUM_CHANNELS-1:0][CHIP_W-1:0]                data_chip
);

  `include "dwk_check_start.svh"

  // The window fill runs for three cycles after arm
  localparam int FILL_CYCLES = 3;
  localparam logic signed [REPLICA_W-1:0] REPLICA_MAX = 6'sd24;
  localparam int COUNT_W = 3;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int OUTPUT_W = TAPS * REPLICA_W + 2 * CHIP_W + 2;
  localparam int FIELDS_W = 2 * $bits(dwk_gen_cfg_t);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    logic                   armed;
    logic [    COUNT_W-1:0] since_arm;
    logic                   run;
    logic [SPACING_E_W-1:0] early;
    logic [SPACING_V_W-1:0] very_early;
    logic                   steady;
    logic                   settled;
    logic                   boundary_before;
    logic [   FIELDS_W-1:0] code_fields;
    logic [   FIELDS_W-1:0] code_fields_before;
    logic                   between_ticks;
    logic [            1:0] epochs;
    logic [            1:0] epochs_before;
    logic                   epoch_rise;
    logic [   OUTPUT_W-1:0] outputs;

    assign run = running[channel];
    assign early = cfg[channel].early_spacing;
    assign very_early = cfg[channel].very_early_spacing;
    assign steady = run && settled && !arm[channel] && !boundary[channel] && !boundary_before;
    assign code_fields = {cfg[channel].pilot, cfg[channel].data};
    assign between_ticks = rst_n && !tick;
    assign epochs = {pilot_epoch[channel], data_epoch[channel]};
    assign epoch_rise = |(epochs & ~epochs_before);
    assign outputs = {replica[channel], epochs, pilot_chip[channel], data_chip[channel]};

    // Arm, start and epoch history
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed              <= 1'b0;
        since_arm          <= '0;
        epochs_before      <= '0;
        settled            <= 1'b0;
        boundary_before    <= 1'b0;
        code_fields_before <= '0;
      end else begin
        epochs_before      <= epochs;
        settled            <= 1'b1;
        boundary_before    <= boundary[channel];
        code_fields_before <= code_fields;

        if (arm[channel]) begin
          armed     <= 1'b1;
          since_arm <= '0;
        end else begin
          if (start[channel]) begin
            armed <= 1'b0;
          end

          if (since_arm != COUNT_MAX) begin
            since_arm <= since_arm + 1'b1;
          end
        end
      end
    end

    // Start
    a_start_armed :
    assert property (@(posedge clk) disable iff (!checking) start[channel] |-> armed)
    else $error("channel %0d started without an arm", channel);

    a_start_after_fill :
    assert property (@(posedge clk) disable iff (!checking)
        start[channel] |-> since_arm >= COUNT_W'(FILL_CYCLES))
    else $error("channel %0d started before its window was filled", channel);

    a_start_not_arm :
    assert property (@(posedge clk) disable iff (!checking) !(start[channel] && arm[channel]))
    else $error("channel %0d armed and started in one cycle", channel);

    // Configuration while running
    // The generators read their code fields straight from the configuration,
    // so these may change only with an arm or in the two cycles of a boundary.
    a_code_fields_stable :
    assert property (@(posedge clk) disable iff (!checking)
        steady |-> code_fields == code_fields_before)
    else $error("channel %0d code fields changed while running", channel);

    a_spacing_range :
    assert property (@(posedge clk) disable iff (!checking)
        run |-> early >= 5'd1 && early <= 5'd16 && very_early >= 6'(early) && very_early <= 6'd32)
    else $error("channel %0d tap spacing %0d, %0d out of range", channel, early, very_early);

    // Replicas
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      logic signed [REPLICA_W-1:0] value;

      assign value = $signed(replica[channel][tap]);

      a_replica_range :
      assert property (@(posedge clk) disable iff (!checking)
          value >= -REPLICA_MAX && value <= REPLICA_MAX)
      else $error("channel %0d tap %0d replica %0d beyond 24", channel, tap, value);
    end

    // Epochs
    a_pilot_epoch_at_zero :
    assert property (@(posedge clk) disable iff (!checking)
        pilot_epoch[channel] |-> pilot_chip[channel] == '0)
    else $error("channel %0d pilot epoch at chip %0d", channel, pilot_chip[channel]);

    a_data_epoch_at_zero :
    assert property (@(posedge clk) disable iff (!checking)
        data_epoch[channel] |-> data_chip[channel] == '0)
    else $error("channel %0d data epoch at chip %0d", channel, data_chip[channel]);

    a_epoch_on_tick :
    assert property (@(posedge clk) disable iff (!checking) between_ticks |=> !epoch_rise)
    else $error("channel %0d epoch raised outside a tick", channel);

    a_known :
    assert property (@(posedge clk) disable iff (!checking) !$isunknown(outputs))
    else $error("channel %0d code outputs unknown", channel);
  end

endmodule
