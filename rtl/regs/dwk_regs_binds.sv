// =============================================================================
// dwk_regs_binds.sv : checker bind of dwk_regs, simulation only
// =============================================================================

bind dwk_regs dwk_regs_chk #(
    .NUM_BANDS(NUM_BANDS)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .decode_fire(decode_fire),
    .decode_local  (!(decode.target inside {dwk_regs_pkg::TARGET_BAND, dwk_regs_pkg::TARGET_LOOP,
                                             dwk_regs_pkg::TARGET_TM, dwk_regs_pkg::TARGET_ACQ,
                                             dwk_regs_pkg::TARGET_HIST, dwk_regs_pkg::TARGET_CODE})),
    .busy(u_apb.busy),
    .forward_req({
      code_regs.req, hist_regs.req[0], acq_regs.req[0], tm_regs.req[0], loop_regs.req[0],
      band_regs.req
    }),
    .forward_ack({
      code_regs.ack, hist_regs.ack[0], acq_regs.ack[0], tm_regs.ack[0], loop_regs.ack[0],
      band_regs.ack
    }),
    .forward_addr(band_regs.addr),
    .forward_wdata(band_regs.wdata),
    .forward_strb(band_regs.strb),
    .forward_write(band_regs.write),
    .pending(pending),
    .commit_req(commit.req),
    .commit_cfg(commit.cfg),
    .commit_channel(commit.channel),
    .cause_set(cause_set),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);

bind dwk_regs_stage dwk_regs_stage_chk u_stage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .stage_write (stage_write),
    .commit_write(commit_write)
);
