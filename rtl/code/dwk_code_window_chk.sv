// =============================================================================
// dwk_code_window_chk.sv : bound assertions for dwk_code_window
// =============================================================================

module dwk_code_window_chk
  import dwk_pkg::*;
#(
    parameter int WINDOW = 5,
    parameter int FILL_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              arm,
    input logic              tick,
    input logic              step,
    input logic [CHIP_W-1:0] length,
    input logic [ SEC_W-1:0] sec_length,
    input logic [FILL_W-1:0] fill_count,
    input logic [WINDOW-1:0] window_valid,
    input logic [ SEC_W-1:0] sec_index,
    input logic [CHIP_W-1:0] prompt_index,
    input logic              epoch
);

  `include "dwk_check_start.svh"

  localparam int CENTRE = WINDOW / 2;

  // Armed since reset
  // Indices are only bounded by the code once an arm has loaded them. In the
  // arm cycle itself the configuration is already new and the indices are not.
  logic armed;
  logic between_ticks;
  logic [CHIP_W:0] presented;

  assign between_ticks = rst_n && !tick && !arm;
  assign presented = {epoch, prompt_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (arm) begin
      armed <= 1'b1;
    end
  end

  // Fill
  a_no_step_while_filling :
  assert property (@(posedge clk) disable iff (!checking) step |-> fill_count == '0)
  else $error("code window stepped before its fill ended");

  a_step_on_tick :
  assert property (@(posedge clk) disable iff (!checking) step |-> tick)
  else $error("code window stepped outside a tick");

  // Window entries
  for (genvar entry = 0; entry < WINDOW - 1; entry++) begin : g_valid_order
    a_valid_order :
    assert property (@(posedge clk) disable iff (!checking)
        window_valid[entry] |-> window_valid[entry+1])
    else $error("code window entry %0d valid below an empty entry", entry);
  end

  a_prompt_filled :
  assert property (@(posedge clk) disable iff (!checking)
      armed && fill_count == '0 |-> &window_valid[WINDOW-1:CENTRE])
  else $error("code window prompt or later entry empty after the fill");

  // Chip and secondary indices
  a_prompt_index_range :
  assert property (@(posedge clk) disable iff (!checking)
      armed && !arm && length != '0 |-> prompt_index < length)
  else $error("prompt chip index %0d not below length %0d", prompt_index, length);

  a_sec_index_range :
  assert property (@(posedge clk) disable iff (!checking)
      armed && !arm && sec_length != '0 |-> sec_index < sec_length)
  else $error("secondary index %0d not below length %0d", sec_index, sec_length);

  // Epoch flag
  a_epoch_at_zero :
  assert property (@(posedge clk) disable iff (!checking) epoch |-> prompt_index == '0)
  else $error("code epoch flagged at chip index %0d", prompt_index);

  a_epoch_held :
  assert property (@(posedge clk) disable iff (!checking) between_ticks |=> $stable(presented))
  else $error("code epoch or chip index changed outside a tick");

endmodule
