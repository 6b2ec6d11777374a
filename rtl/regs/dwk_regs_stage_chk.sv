// =============================================================================
// dwk_regs_stage_chk.sv : staging write assertions of one band
// =============================================================================

module dwk_regs_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic stage_write,
    input logic commit_write
);

  `include "dwk_check_start.svh"

  // The commit checks form the rate limits and the length product from the
  // staged fields ahead of their start, so no staging write may land in the
  // cycle before a COMMIT write.
  a_stage_quiet :
  assert property (@(posedge clk) disable iff (!checking) stage_write |=> !commit_write)
  else $error("COMMIT write in the cycle after a staging write");

endmodule
