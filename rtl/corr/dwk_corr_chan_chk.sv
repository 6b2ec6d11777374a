// =============================================================================
// dwk_corr_chan_chk.sv : bound assertions for dwk_corr_chan
// =============================================================================

module dwk_corr_chan_chk
  import dwk_pkg::*;
#(
    localparam int STEPS         = 3,
    localparam int EPOCH_COUNT_W = 16,
    localparam int LATCH_W       = 2 + 2 + EPOCH_COUNT_W + CHIP_W + FRAC_W + 32 + 32,
    localparam int PAD_W         = 2 + 16 - CHIP_W
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     epoch_seen,
    input logic                     epochs_done,
    input logic                     epochs_last,
    input logic                     dump_copy,
    input logic [        STEPS-1:0] written,
    input logic                     latch_capture,
    input logic                     latch_run,
    input logic [              1:0] state_next,
    input logic                     code_lock,
    input logic                     carrier_lock,
    input logic [EPOCH_COUNT_W-1:0] latch_epochs,
    input logic [       CHIP_W-1:0] ref_chip,
    input logic [       FRAC_W-1:0] code_frac,
    input logic [             31:0] carrier_cycles,
    input logic [             31:0] carrier_phase,
    input logic [              5:0] latch_status,
    input logic [             31:0] latch_code,
    input logic [             31:0] latch_frac,
    input logic [             31:0] latch_cycles,
    input logic [             31:0] latch_phase
);

  `include "dwk_check_start.svh"

  // ===========================================================================
  // Epoch compare
  // ===========================================================================
  a_epochs_ahead :
  assert property (@(posedge clk) disable iff (!checking) epoch_seen |-> epochs_last == epochs_done)
  else $error("epoch compare registered ahead differs from the current count");

  // ===========================================================================
  // Dump copy
  // ===========================================================================
  // The copy reads the accumulators after the last add of the previous
  // sample, so only the first add of the boundary sample may meet it
  a_copy_after_adds :
  assert property (@(posedge clk) disable iff (!checking) dump_copy |-> written == '0 || written == STEPS'(1))
  else $error("dump copy meets an add of the previous sample");

  // ===========================================================================
  // Measurement latch
  // ===========================================================================
  // The registers take the channel's state of the capture cycle, its counts
  // and phases only while it runs, and hold it until the next capture
  logic [LATCH_W-1:0] capture;
  logic [LATCH_W-1:0] latched;
  logic [  PAD_W-1:0] latched_pad;

  assign capture = {
    state_next,
    code_lock,
    carrier_lock,
    latch_run ? {latch_epochs, ref_chip, code_frac, carrier_cycles, carrier_phase} : '0
  };
  assign latched = {
    latch_status[5:4],
    latch_status[1:0],
    latch_code[31:16],
    latch_code[CHIP_W-1:0],
    latch_frac,
    latch_cycles,
    latch_phase
  };
  assign latched_pad = {latch_status[3:2], latch_code[15:CHIP_W]};

  a_capture_reset :
  assert property (@(posedge clk) !rst_n |=> latched == '0)
  else $error("measurement latch not cleared by reset");

  a_capture_take :
  assert property (@(posedge clk) rst_n && latch_capture |=> latched == $past(capture))
  else $error("measurement latch missed the state of the capture cycle");

  a_capture_hold :
  assert property (@(posedge clk) rst_n && !latch_capture |=> $stable(latched))
  else $error("measurement latch changed without a capture");

  a_capture_pad :
  assert property (@(posedge clk) disable iff (!checking) latched_pad == '0)
  else $error("measurement latch padding %h is not zero", latched_pad);

endmodule
