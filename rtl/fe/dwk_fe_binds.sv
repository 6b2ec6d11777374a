// =============================================================================
// dwk_fe_binds.sv : checker bind of the front end, simulation only
// =============================================================================

bind dwk_fe dwk_fe_chk #(
    .NUM_BANDS(NUM_BANDS)
) u_fe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .strobe      (fe_strobe[0]),
    .tick        (tick),
    .phase       (phase),
    .counting    (counting),
    .low_full    (low_full),
    .t_now       ({count_high, count_low}),
    .sample_i    (sample_i),
    .sample_q    (sample_q),
    .strobe_fault(strobe_fault),
    .strobe_skew (strobe_skew)
);

bind dwk_fe dwk_fe_acq_chk u_fe_acq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tick          (tick),
    .position      (u_dec.position),
    .at_first      (u_dec.at_first),
    .at_middle     (u_dec.at_middle),
    .at_last       (u_dec.at_last),
    .dec_valid     (dec.valid),
    .dec_first     (dec.first),
    .dec_t_first   (dec.t_first),
    .hist_req      (regs.req[0]),
    .hist_ack      (regs.ack[0]),
    .hist_running  (u_hist.running),
    .hist_remaining(u_hist.remaining),
    .hist_ready    (hist_ready)
);
