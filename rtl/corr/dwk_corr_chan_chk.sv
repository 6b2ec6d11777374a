// =============================================================================
// dwk_corr_chan_chk.sv : bound assertions for dwk_corr_chan
// =============================================================================

module dwk_corr_chan_chk #(
    localparam int STEPS = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             epoch_seen,
    input logic             epochs_done,
    input logic             epochs_last,
    input logic             dump_copy,
    input logic [STEPS-1:0] written
);

  // ===========================================================================
  // Epoch compare
  // ===========================================================================
  a_epochs_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_seen |-> epochs_last == epochs_done)
  else $error("epoch compare registered ahead differs from the current count");

  // ===========================================================================
  // Dump copy
  // ===========================================================================
  // The copy reads the accumulators after the last add of the previous
  // sample, so only the first add of the boundary sample may meet it
  a_copy_after_adds :
  assert property (@(posedge clk) disable iff (!rst_n) dump_copy |-> written == '0 || written == STEPS'(1))
  else $error("dump copy meets an add of the previous sample");

endmodule
