// =============================================================================
// dwk_trk_binds.sv : checker binds of the tracking loops, simulation only
// =============================================================================

bind dwk_trk dwk_trk_chk #(
    .NUM_BANDS   (NUM_BANDS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_trk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_dump     (req_dump),
    .req_commit   (req_commit),
    .pop          (pop),
    .service_busy (u_seq.busy),
    .band         (band),
    .channel      (channel),
    .head_band    (head_band),
    .head_channel (head_channel),
    .head_dump    (head_dump),
    .head_commit  (head_commit),
    .queue_overrun(queue_overrun),
    .taken        (taken),
    .rd_req       (rd_req),
    .rd_gnt       (rd_gnt),
    .rd_valid     (rd_valid),
    .wr_req       (wr_req),
    .state_valid  (state_valid),
    .carrier_lock (carrier_lock),
    .code_lock    (code_lock),
    .lock_loss    (lock_loss),
    .bus_req      (bus_req),
    .bus_ack      (bus_ack),
    .bus_err      (bus_err),
    .bus_rdata    (bus_rdata)
);

bind dwk_trk_queue dwk_trk_queue_chk #(
    .NUM_BANDS   (NUM_BANDS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_dump   (req_dump),
    .req_commit (req_commit),
    .pop        (pop),
    .head_valid (head_valid),
    .head_select(head_select),
    .head_dump  (head_dump),
    .queued     (queued),
    .dump_flag  (dump_flag),
    .ahead      (ahead)
);

bind dwk_trk_seq dwk_trk_seq_chk u_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (busy),
    .state         (state),
    .word          (word),
    .run           (run),
    .pop           (pop),
    .service_cycles(service_cycles),
    .taken         (taken),
    .rd_req        (rd_req),
    .rd_word       (rd_word),
    .rd_gnt        (rd_gnt),
    .rd_valid      (rd_valid),
    .port_pending  (port_pending),
    .wr_req        (wr_req),
    .wr_carrier_en (wr_carrier_en),
    .wr_code_en    (wr_code_en),
    .wr_slew_en    (wr_slew_en),
    .wr_carrier    (wr_carrier),
    .wr_code       (wr_code),
    .wr_slew       (wr_slew),
    .wr_gnt        (wr_gnt),
    .ram_req       (ram_req),
    .ram_gnt       (ram_gnt),
    .ram_write     (ram_write),
    .ram_word      (ram_word),
    .cordic_start  (cordic_start),
    .cordic_busy   (cordic_busy),
    .copy_last     (last_word),
    .cordic_done   (u_path.cordic_done),
    .div_start     (u_path.div_start),
    .finished_run  (u_path.finished_run),
    .runs_finished (u_path.runs_finished)
);

bind dwk_trk_path dwk_trk_path_chk u_path_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cordic_start  (cordic_start),
    .cordic_busy   (cordic_busy),
    .cordic_done   (cordic_done),
    .div_start     (div_start),
    .div_busy      (div_busy),
    .div_done      (div_done),
    .mult_busy     (mult_busy),
    .mult_out_tag  (mult_out_tag),
    .filter_busy   (filter_busy),
    .port_capture  (port_capture),
    .ram_capture   (ram_capture),
    .ram_read_word (ram_read_word),
    .preload       (preload),
    .mult_out_valid(mult_out_valid),
    .mult_in_valid (mult_in_valid),
    .mult_in_tag   (mult_in_tag),
    .filter_sum    (filter_sum),
    .filter_words  (filter_words),
    .update_begin  (update_begin),
    .runs_finished (runs_finished)
);
