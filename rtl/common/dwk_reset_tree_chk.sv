// =============================================================================
// dwk_reset_tree_chk.sv : assertions of the reset distribution
// =============================================================================

module dwk_reset_tree_chk #(
    parameter int unsigned COPIES = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [COPIES-1:0] unit_rst_n
);

  // Every copy is rst_n of two cycles before, once two edges have passed
  a_copy_delay :
  assert property (@(posedge clk) ##2 unit_rst_n == {COPIES{$past(rst_n, 2)}});

endmodule
