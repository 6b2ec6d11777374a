// =============================================================================
// dwk_acq_binds.sv : checker bind of dwk_acq, simulation only
// =============================================================================

bind dwk_acq dwk_acq_chk #(
    .NUM_BANDS      (NUM_BANDS),
    .NUM_CORRELATORS(NUM_CORRELATORS)
) u_acq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req            (regs.req[0]),
    .ack            (regs.ack[0]),
    .job_push       (do_push),
    .job_flush      (do_abort),
    .job_pop        (engine_start),
    .job_level      (job_level),
    .result_push    (u_results.push),
    .result_pop     (do_pop),
    .result_level   (result_level),
    .acq_done       (acq_done),
    .engine_start   (engine_start),
    .engine_abort   (engine_abort),
    .busy           (state != ENGINE_IDLE),
    .capture_active (capture_active),
    .capture_begin  (u_capture.begin_capture),
    .capture_t_first(u_capture.sample_t_first),
    .capture_t_start(t_start),
    .capture_en     (capture_en),
    .snap_read_en   (snap_read_en),
    .fill_en        (fill_en),
    .feed_en        (feed_en),
    .search_start   (search_start),
    .search_busy    (search_busy),
    .search_done    (peak_done),
    .bin_count      (run_job.bin_count),
    .hyp_count      (run_job.count),
    .pass_start     (u_seq.feed_seek || u_seq.final_drain),
    .dec_band       (dec.band),
    .dec_shift      (dec.shift),
    .fill_req       (fill.req),
    .fill_addr      (fill.addr),
    .fill_grant     (fill.grant)
);
