// =============================================================================
// dwk_code_binds.sv : checker binds of the code unit, simulation only
// =============================================================================

bind dwk_code dwk_code_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_code_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tick       (time_in.tick),
    .arm        (chan.arm),
    .start      (chan.start),
    .boundary   (chan.boundary),
    .running    (chan.running),
    .cfg        (chan.cfg),
    .replica    (chan.replica),
    .pilot_epoch(chan.pilot_epoch),
    .data_epoch (chan.data_epoch),
    .pilot_chip (chan.pilot_chip),
    .data_chip  (chan.data_chip)
);

bind dwk_code_window dwk_code_window_chk #(
    .WINDOW(WINDOW),
    .FILL_W(FILL_W)
) u_window_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .arm         (arm),
    .tick        (tick),
    .step        (step),
    .length      (length),
    .sec_length  (sec_length),
    .fill_count  (fill_count),
    .window_valid(window_valid),
    .sec_index   (sec_index),
    .prompt_index(prompt_index),
    .epoch       (epoch)
);

bind dwk_code_gen dwk_code_gen_chk u_gen_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .advance   (advance),
    .stages    (stages),
    .length    (length),
    .taps1     (taps1),
    .init1     (init1),
    .taps2     (taps2),
    .init2     (init2),
    .register1 (register1),
    .register2 (register2),
    .chip      (chip),
    .last      (last),
    .index     (index),
    .index_plus(index_plus)
);

bind dwk_code_mem dwk_code_mem_chk u_mem_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .load       (load),
    .active     (active),
    .advance    (advance),
    .fetch_req  (fetch_req),
    .fetch_grant(fetch_grant),
    .fetch_valid(fetch_valid),
    .in_flight  (in_flight),
    .loaded     (loaded),
    .next_valid (next_valid),
    .arriving   (arriving),
    .crossing   (crossing),
    .index      (index),
    .index_plus (index_plus)
);

bind dwk_code_sram dwk_code_sram_chk #(
    .GENERATORS(GENERATORS)
) u_sram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .gen_req    (gen_req),
    .gen_grant  (gen_grant),
    .gen_valid  (gen_valid),
    .gen_addr   (gen_addr),
    .host_req   (host_req),
    .host_write (host_write),
    .host_grant (host_grant),
    .host_valid (host_valid),
    .fill_req   (fill_req),
    .fill_addr  (fill_addr),
    .fill_grant (fill_grant),
    .fill_valid (fill_valid),
    .scrub_req  (scrub_req),
    .scrub_grant(scrub_grant),
    .scrub_addr (scrub_addr),
    .locked     (locked),
    .writeback  (writeback),
    .ready      (ready),
    .ram_en     (ram_en),
    .ram_we     (ram_we),
    .ram_addr   (ram_addr),
    .check_addr (check_addr),
    .rotate_mask(rotate_mask)
);

bind dwk_code_ctrl dwk_code_ctrl_chk #(
    .GENERATORS(GENERATORS)
) u_ctrl_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .req     (req),
    .ack     (ack),
    .host_req(host_req),
    .served  (served),
    .underrun(underrun)
);
