// =============================================================================
// dwk_corr_binds.sv : checker bind of the correlators, simulation only
// =============================================================================

bind dwk_corr dwk_corr_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_corr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tick          (tick),
    .tick_d1       (tick_d1),
    .step          (step),
    .state         (state),
    .start         (start),
    .boundary      (boundary),
    .running       (running),
    .accumulate    (accumulate),
    .arm           (chan.arm),
    .dump_done     (dump_done),
    .commit_decide (commit_decide),
    .commit_done   (commit_done),
    .commit_req    (commit.req[BAND]),
    .commit_pending(commit_pending),
    .commit_applied(commit.applied[BAND]),
    .rd_req        (loops.rd_req[BAND]),
    .rd_gnt        (loops.rd_gnt[BAND]),
    .rd_valid      (loops.rd_valid[BAND]),
    .apb_dump      (apb_dump),
    .regs_req      (regs.req[BAND]),
    .regs_ack      (regs.ack[BAND]),
    .latch_epoch   (latch.epoch),
    .latch_capture (latch_capture),
    .latch_word    (latch.rd_word),
    .latch_read    (chan_latch_data)
);

bind dwk_corr_chan dwk_corr_chan_chk u_chan_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .epoch_seen    (epoch_seen),
    .epochs_done   (epochs_done),
    .epochs_last   (epochs_last),
    .dump_copy     (dump_copy),
    .written       (written),
    .latch_capture (latch_capture),
    .latch_run     (latch_run),
    .state_next    (state_next),
    .code_lock     (code_lock),
    .carrier_lock  (carrier_lock),
    .latch_epochs  (latch_epochs),
    .ref_chip      (ref_chip),
    .code_frac     (code_frac),
    .carrier_cycles(carrier_cycles),
    .carrier_phase (carrier_phase),
    .latch_status  (latch_status),
    .latch_code    (latch_code),
    .latch_frac    (latch_frac),
    .latch_cycles  (latch_cycles),
    .latch_phase   (latch_phase)
);

bind dwk_corr_acc dwk_corr_acc_chk u_acc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cosine       (u_carrier.cosine),
    .sine         (u_carrier.sine),
    .wipe_load    (wipe_load),
    .written      (adds),
    .clear        (clear),
    .x_i          (x_i),
    .x_q          (x_q),
    .products     (products),
    .lane_replicas(lane_replicas),
    .product_steps(product_steps),
    .currents     (currents),
    .lane_sum     (lane_sum),
    .lane_sat     (lane_sat),
    .acc          (acc),
    .sat          (sat)
);
