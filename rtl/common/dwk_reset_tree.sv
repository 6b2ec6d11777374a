// =============================================================================
// dwk_reset_tree.sv : registered and voted reset distribution
// =============================================================================

module dwk_reset_tree #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] unit_rst_n
);

  localparam int unsigned VOTES = 3;

  if (COPIES < 1) begin : g_copies_check
    $error("dwk_reset_tree needs at least one copy");
  end

  function automatic logic majority(input logic [VOTES-1:0] votes);
    return (votes[0] & votes[1]) | (votes[0] & votes[2]) | (votes[1] & votes[2]);
  endfunction

  // ===========================================================================
  // Root stage
  // ===========================================================================
  // The tree registers carry the reset rather than take it, so they have no
  // reset of their own and are known once rst_n has been sampled. Each stage
  // is held three times and voted, because an upset in a single register
  // would otherwise reset one unit alone while its neighbours run on.
  (* keep *)logic [VOTES-1:0] root_votes;
  logic             root_rst_n;

  always_ff @(posedge clk) begin
    root_votes <= {VOTES{rst_n}};
  end

  assign root_rst_n = majority(root_votes);

  // ===========================================================================
  // Unit copies
  // ===========================================================================
  // The keep attribute stops synthesis from merging the registers, which
  // always hold equal values, back into one register that drives every unit.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *) logic [VOTES-1:0] copy_votes;

    always_ff @(posedge clk) begin
      copy_votes <= {VOTES{root_rst_n}};
    end

    assign unit_rst_n[copy] = majority(copy_votes);
  end

endmodule
