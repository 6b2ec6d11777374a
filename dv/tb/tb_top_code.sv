// =============================================================================
// tb_top_code.sv : code SRAM checks bound into the top-level testbench
// =============================================================================

bind tb_top tb_code_checks #(
    .NUM_BANDS(NUM_BANDS)
) u_code_checks (
    .*
);

bind dwk_code_sram tb_code_wait #(
    .GENERATORS(GENERATORS)
) u_code_wait (
    .clk       (clk),
    .rst_n     (rst_n),
    .ready     (ready),
    .locked    (locked),
    .gen_req   (gen_req),
    .gen_grant (gen_grant),
    .host_req  (host_req),
    .host_grant(host_grant)
);
