// =============================================================================
// dwk_corr_chan_chk.sv : bound assertions for dwk_corr_chan
// =============================================================================

module dwk_corr_chan_chk (
    input logic clk,
    input logic rst_n,
    input logic epoch_seen,
    input logic epochs_done,
    input logic epochs_last
);

  // ===========================================================================
  // Epoch compare
  // ===========================================================================
  a_epochs_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_seen |-> epochs_last == epochs_done)
  else $error("epoch compare registered ahead differs from the current count");

endmodule
