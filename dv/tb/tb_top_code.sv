// =============================================================================
// tb_top_code.sv : code SRAM checks bound into the top-level testbench
// =============================================================================

bind tb_top tb_code_checks #(
    .NUM_BANDS(NUM_BANDS)
) u_code_checks (
    .*
);
