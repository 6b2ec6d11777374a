// =============================================================================
// dwk_common_binds.sv : checker binds of the common pieces, simulation only
// =============================================================================

bind dwk_fifo dwk_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .level     (level)
);

bind dwk_ram_1p dwk_ram_1p_chk #(
    .WORDS(WORDS)
) u_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind dwk_ram_2p dwk_ram_2p_chk #(
    .WORDS(WORDS)
) u_ram_2p_chk (
    .clk       (clk),
    .write_en  (write_en),
    .write_addr(write_addr),
    .read_en   (read_en),
    .read_addr (read_addr)
);

bind dwk_reset_tree dwk_reset_tree_chk #(
    .COPIES(COPIES)
) u_reset_tree_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .unit_rst_n(unit_rst_n)
);
