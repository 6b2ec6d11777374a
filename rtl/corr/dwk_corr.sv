// =============================================================================
// dwk_corr.sv : correlators and channel control of one band
// =============================================================================

module dwk_corr
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int BAND         = 0,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           dwk_time_if.sink                      time_in,
           dwk_chan_if.corr                      chan,
           dwk_commit_if.band                    commit,
           dwk_loop_if.corr                      loops,
           dwk_latch_if.band                     latch,
           dwk_bus_if.slave                      regs,
    output logic              [NUM_CHANNELS-1:0] dump_done
);

  localparam int STEPS = 3;
  localparam int WINDOW_CHANNEL_W = 5;
  localparam int QUARTERS = 4;
  localparam int QUARTER_W = TIME_W / QUARTERS;

  // Whether a value lies below the count plus START_MARGIN, without forming
  // the sum. The carry into each byte only selects between the compares
  // with the byte and with the byte plus one.
  function automatic logic below_margin(input logic [TIME_W-1:0] value,
                                        input logic [TIME_W-1:0] count);
    logic [7:0] low_limit;
    logic [7:0] step_mask;
    logic       carry;
    logic       byte_less;
    logic       byte_equal;
    low_limit    = count[7:0] + 8'(START_MARGIN);
    carry        = count[7:0] >= 8'(256 - START_MARGIN);
    below_margin = value[7:0] < low_limit;
    for (int index = 1; index < TIME_W / 8; index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        step_mask[bit_index] = &(count[index*8+:8] | ~(8'hFF >> (8 - bit_index)));
      end
      if (carry) begin
        byte_less  = value[index*8+:8] <= count[index*8+:8] && count[index*8+:8] != 8'hFF;
        byte_equal = (value[index*8+:8] ^ count[index*8+:8]) == step_mask;
      end else begin
        byte_less  = value[index*8+:8] < count[index*8+:8];
        byte_equal = value[index*8+:8] == count[index*8+:8];
      end
      below_margin = byte_less || byte_equal && below_margin;
      carry        = carry && count[index*8+:8] == 8'hFF;
    end
  endfunction

  if (BAND >= NUM_BANDS || NUM_CHANNELS > CHANNELS) begin : g_size_check
    $error("dwk_corr needs BAND below NUM_BANDS and at most CHANNELS channels");
  end

  // ===========================================================================
  // Sample timing
  // ===========================================================================

  logic tick;
  logic tick_d1;
  logic tick_d2;
  logic tick_d3;
  logic tick_d4;
  logic [STEPS-1:0] step;
  logic signed [SAMPLE_W-1:0] sample_i;
  logic signed [SAMPLE_W-1:0] sample_q;
  logic [TIME_W-1:0] sample_time;
  logic [TIME_W-1:0] next_time;
  logic [QUARTERS-1:0][QUARTER_W-1:0] quarter_plus;
  logic [QUARTERS-2:0] quarter_full;
  logic [QUARTERS-1:0] quarter_carry;
  logic latch_capture;

  assign tick = rst_n && time_in.tick;
  assign step = {tick_d4, tick_d3, tick_d2};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_d1       <= 1'b0;
      tick_d2       <= 1'b0;
      tick_d3       <= 1'b0;
      tick_d4       <= 1'b0;
      latch_capture <= 1'b0;
    end else begin
      tick_d1       <= tick;
      tick_d2       <= tick_d1;
      tick_d3       <= tick_d2;
      tick_d4       <= tick_d3;
      latch_capture <= latch.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      sample_i <= time_in.sample_i[BAND];
      sample_q <= time_in.sample_q[BAND];
    end
  end

  assign quarter_carry[0] = 1'b1;

  for (genvar quarter = 1; quarter < QUARTERS; quarter++) begin : g_quarter_carry
    assign quarter_carry[quarter] = quarter_carry[quarter-1] && quarter_full[quarter-1];
  end

  // The latest sample counts as -1 before the first tick, for the late check.
  // The next sample count is formed over two edges, quarters plus one at
  // the tick and the carries between them one edge later. Starts only use
  // it at the next tick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_time  <= '1;
      next_time    <= '0;
      quarter_plus <= '0;
      quarter_full <= '0;
    end else begin
      if (tick) begin
        sample_time <= time_in.t_now;
        for (int quarter = 0; quarter < QUARTERS; quarter++) begin
          quarter_plus[quarter] <= time_in.t_now[quarter*QUARTER_W+:QUARTER_W] + 1'b1;
        end
        for (int quarter = 0; quarter < QUARTERS - 1; quarter++) begin
          quarter_full[quarter] <= &time_in.t_now[quarter*QUARTER_W+:QUARTER_W];
        end
      end
      if (tick_d1) begin
        for (int quarter = 0; quarter < QUARTERS; quarter++) begin
          if (quarter_carry[quarter]) begin
            next_time[quarter*QUARTER_W+:QUARTER_W] <= quarter_plus[quarter];
          end else begin
            next_time[quarter*QUARTER_W+:QUARTER_W] <= sample_time[quarter*QUARTER_W+:QUARTER_W];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pending commit
  // ===========================================================================

  logic commit_pending;
  logic [CHANNEL_W-1:0] commit_channel;
  dwk_commit_mode_e commit_mode;
  logic commit_late;
  logic commit_missing;
  logic missing_done;
  logic any_decide;
  dwk_commit_result_e commit_result;
  logic [NUM_CHANNELS-1:0] commit_select;
  logic [NUM_CHANNELS-1:0] commit_decide;
  logic [NUM_CHANNELS-1:0] commit_done;

  // The start time is compared one cycle ahead against the limit that will
  // hold in the deciding cycle. commit.cfg is stable from the request on.
  always_ff @(posedge clk) begin
    if (tick) begin
      commit_late <= below_margin(commit.cfg[BAND].start_time, time_in.t_now);
    end else begin
      commit_late <= below_margin(commit.cfg[BAND].start_time, sample_time);
    end
  end

  // A channel that a reduced build leaves out ends its commit at once
  assign commit_missing = commit_pending && 32'(commit_channel) >= NUM_CHANNELS;
  assign any_decide = |commit_decide || commit_missing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      commit_channel <= '0;
      commit_mode    <= COMMIT_UPDATE;
      commit_result  <= RESULT_APPLIED;
      missing_done   <= 1'b0;
    end else begin
      missing_done <= commit_missing;
      if (commit.req[BAND] && !commit_pending) begin
        commit_pending <= 1'b1;
        commit_channel <= commit.channel[BAND];
        commit_mode    <= commit.mode[BAND];
      end else if (any_decide) begin
        commit_pending <= 1'b0;
        if (commit_mode == COMMIT_START && commit_late) begin
          commit_result <= RESULT_START_LATE;
        end else begin
          commit_result <= RESULT_APPLIED;
        end
      end
    end
  end

  assign commit.applied[BAND] = |commit_done || missing_done;
  assign commit.result[BAND]  = commit_result;

  // ===========================================================================
  // Channels
  // ===========================================================================

  dwk_chan_state_e [NUM_CHANNELS-1:0] state;
  logic [NUM_CHANNELS-1:0] start;
  logic [NUM_CHANNELS-1:0] boundary;
  logic [NUM_CHANNELS-1:0] running;
  logic [NUM_CHANNELS-1:0] accumulate;
  logic [NUM_CHANNELS-1:0] slew_busy;
  logic [NUM_CHANNELS-1:0][SEQ_W-1:0] seq;
  logic [NUM_CHANNELS-1:0][31:0] chan_dump_data;
  logic [NUM_CHANNELS-1:0][31:0] chan_latch_data;
  logic [DUMP_WORD_W-1:0] port_word;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    assign commit_select[ch] = commit_pending && commit_channel == CHANNEL_W'(ch);
    assign slew_busy[ch] = chan.slew_pending[ch] || chan.slew_active[ch];

    dwk_corr_chan u_chan (
        .clk           (clk),
        .rst_n         (rst_n),
        .tick          (tick),
        .tick_d1       (tick_d1),
        .step          (step),
        .sample_time   (sample_time),
        .next_time     (next_time),
        .sample_i      (sample_i),
        .sample_q      (sample_q),
        .commit_select (commit_select[ch]),
        .commit_mode   (commit_mode),
        .commit_cfg    (commit.cfg[BAND]),
        .commit_late   (commit_late),
        .commit_decide (commit_decide[ch]),
        .commit_done   (commit_done[ch]),
        .state         (state[ch]),
        .start         (start[ch]),
        .boundary      (boundary[ch]),
        .running       (running[ch]),
        .arm           (chan.arm[ch]),
        .cfg           (chan.cfg[ch]),
        .code_frac     (chan.code_frac[ch]),
        .carrier_phase (chan.carrier_phase[ch]),
        .carrier_cycles(chan.carrier_cycles[ch]),
        .active_carrier(chan.active_carrier[ch]),
        .active_code   (chan.active_code[ch]),
        .slew_busy     (slew_busy[ch]),
        .replica       (chan.replica[ch]),
        .pilot_epoch   (chan.pilot_epoch[ch]),
        .data_epoch    (chan.data_epoch[ch]),
        .pilot_chip    (chan.pilot_chip[ch]),
        .data_chip     (chan.data_chip[ch]),
        .carrier_lock  (loops.carrier_lock[BAND][ch]),
        .code_lock     (loops.code_lock[BAND][ch]),
        .dump_done     (dump_done[ch]),
        .seq           (seq[ch]),
        .dump_word     (port_word),
        .dump_data     (chan_dump_data[ch]),
        .latch_capture (latch_capture),
        .latch_word    (latch.rd_word),
        .latch_data    (chan_latch_data[ch]),
        .accumulate    (accumulate[ch])
    );

    assign chan.start[ch]             = start[ch];
    assign chan.boundary[ch]          = boundary[ch];
    assign chan.running[ch]           = running[ch];
    assign loops.req_dump[BAND][ch]   = dump_done[ch];
    assign loops.req_commit[BAND][ch] = commit_done[ch];
  end

  // ===========================================================================
  // Register window decode
  // ===========================================================================

  logic regs_ack;
  logic access;
  logic [13:2] offset;
  logic in_channel_window;
  logic in_dump_window;
  logic [WINDOW_CHANNEL_W-1:0] window_channel;
  logic [WINDOW_CHANNEL_W-1:0] dump_channel;
  logic [DUMP_WORD_W-1:0] dump_index;
  logic window_channel_ok;
  logic dump_ok;
  logic [3:0] window_word;

  // A request is held until its ack, so the ack cycle never starts another
  assign access = rst_n && regs.req[BAND] && !regs_ack;
  assign offset = regs.addr[13:2];
  assign in_channel_window = offset[13:11] == 3'b001;
  assign in_dump_window = offset[13:12] == 2'b01;
  assign window_channel = offset[10:6];
  assign window_word = offset[5:2];
  assign dump_channel = offset[11:7];
  assign dump_index = offset[6:2];
  assign window_channel_ok = 32'(window_channel) < NUM_CHANNELS;
  assign dump_ok = 32'(dump_channel) < NUM_CHANNELS && dump_index < DUMP_WORD_W'(DUMP_WORDS);

  // ===========================================================================
  // Dump read port
  // ===========================================================================

  logic apb_dump;
  logic port_use;
  logic [WINDOW_CHANNEL_W-1:0] port_channel;
  logic [31:0] port_read;
  logic [31:0] port_data;
  logic rd_valid;

  always_comb begin
    port_read = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (port_channel == WINDOW_CHANNEL_W'(ch)) begin
        port_read = chan_dump_data[ch];
      end
    end
  end

  // APB takes the port first
  assign apb_dump = access && !regs.write && in_dump_window && dump_ok;
  assign loops.rd_gnt[BAND] = rst_n && loops.rd_req[BAND] && !apb_dump;
  assign port_use = apb_dump || loops.rd_gnt[BAND];
  assign port_channel = apb_dump ? dump_channel : WINDOW_CHANNEL_W'(loops.rd_channel);
  assign port_word = apb_dump ? dump_index : loops.rd_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_data <= '0;
      rd_valid  <= 1'b0;
    end else begin
      rd_valid <= loops.rd_gnt[BAND];
      if (port_use) begin
        port_data <= port_read;
      end
    end
  end

  assign loops.rd_valid[BAND] = rd_valid;
  assign loops.rd_data[BAND]  = port_data;

  // ===========================================================================
  // Measurement latch read port
  // ===========================================================================

  logic [31:0] latch_read;
  logic [31:0] latch_data;

  always_comb begin
    latch_read = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (latch.rd_channel == CHANNEL_W'(ch)) begin
        latch_read = chan_latch_data[ch];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_data <= '0;
    end else if (latch.rd_req) begin
      latch_data <= latch_read;
    end
  end

  assign latch.rd_data[BAND] = latch_data;

  // ===========================================================================
  // Channel window
  // ===========================================================================

  logic [NUM_CHANNELS-1:0][31:0] channel_read;
  logic [NUM_CHANNELS-1:0][31:0] channel_override;
  logic [NUM_CHANNELS-1:0][CHIP_W-1:0] channel_length;
  logic [31:0] window_read;
  logic window_error;
  logic [31:0] strobe_mask;
  logic [31:0] override_word;
  logic signed [SLEW_W-1:0] slew_value;
  logic [SLEW_W-1:0] slew_magnitude;
  logic [CHIP_W-1:0] slew_length;
  logic slew_pending;
  logic loop_slew;
  logic slew_accept;
  logic write_override;
  logic write_slew;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_window
    always_comb begin
      channel_read[ch] = '0;
      case (window_word)
        CHW_STATUS[5:2]: begin
          channel_read[ch][1:0]   = state[ch];
          channel_read[ch][4]     = loops.carrier_lock[BAND][ch];
          channel_read[ch][5]     = loops.code_lock[BAND][ch];
          channel_read[ch][8]     = slew_busy[ch];
          channel_read[ch][31:16] = seq[ch];
        end
        CHW_OVR_CARRIER[5:2]: channel_read[ch] = chan.ovr_carrier[ch];
        CHW_OVR_CODE[5:2]:    channel_read[ch] = chan.ovr_code[ch];
        CHW_SLEW[5:2]: begin
          channel_read[ch][SLEW_W-1:0] = chan.slew_pending[ch] ? chan.slew_command[ch] : '0;
          channel_read[ch][24]         = chan.slew_pending[ch];
          channel_read[ch][25]         = chan.slew_active[ch];
        end
        CHW_CARRIER[5:2]:     channel_read[ch] = chan.active_carrier[ch];
        CHW_CODE_RATE[5:2]:   channel_read[ch] = chan.active_rate[ch];
        default:              ;
      endcase
    end

    assign channel_override[ch] = window_word == CHW_OVR_CODE[5:2] ? chan.ovr_code[ch]
                                                                   : chan.ovr_carrier[ch];
    assign channel_length[ch] = chan.cfg[ch].ref_data ? chan.cfg[ch].data.length
                                                      : chan.cfg[ch].pilot.length;
  end

  always_comb begin
    window_read   = '0;
    override_word = '0;
    slew_length   = '0;
    slew_pending  = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (window_channel == WINDOW_CHANNEL_W'(ch)) begin
        window_read   = channel_read[ch];
        override_word = channel_override[ch];
        slew_length   = channel_length[ch];
        slew_pending  = chan.slew_pending[ch];
      end
    end
  end

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_strobe
    assign strobe_mask[8*byte_index+:8] = {8{regs.strb[byte_index]}};
  end

  // A slew is at most half a period of the reference code. A loop slew to
  // the same channel in the write's cycle already holds the slot, because the
  // write only completes in the next cycle.
  assign slew_value = regs.wdata[SLEW_W-1:0];
  assign slew_magnitude = slew_value[SLEW_W-1] ? -slew_value : slew_value;
  assign loop_slew = loops.wr_req[BAND] && loops.wr_slew_en
                   && WINDOW_CHANNEL_W'(loops.wr_channel) == window_channel;
  assign slew_accept = regs.strb == 4'hF && !slew_pending && !loop_slew
                     && slew_magnitude <= SLEW_W'({slew_length, 7'b0});

  // Writes
  assign write_override = access && regs.write && in_channel_window && window_channel_ok
                        && (window_word == CHW_OVR_CARRIER[5:2] || window_word == CHW_OVR_CODE[5:2]);
  assign write_slew = access && regs.write && in_channel_window && window_channel_ok
                    && window_word == CHW_SLEW[5:2] && slew_accept;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_window_write
    logic selected;

    assign selected = window_channel == WINDOW_CHANNEL_W'(ch);
    assign chan.ovr_carrier_wr[ch] = write_override && selected
                                   && window_word == CHW_OVR_CARRIER[5:2];
    assign chan.ovr_code_wr[ch] = write_override && selected && window_word == CHW_OVR_CODE[5:2];
    assign chan.slew_wr[ch] = write_slew && selected;
  end

  // Byte strobes merge into the override word, and a slew is taken whole
  assign chan.reg_wdata = write_slew ? regs.wdata
                                     : (override_word & ~strobe_mask) | (regs.wdata & strobe_mask);

  // Which accesses fail
  always_comb begin
    window_error = 1'b1;
    if (in_dump_window) begin
      window_error = regs.write || !dump_ok;
    end else if (in_channel_window && window_channel_ok) begin
      case (window_word)
        CHW_STATUS[5:2], CHW_CARRIER[5:2], CHW_CODE_RATE[5:2]: window_error = regs.write;
        CHW_OVR_CARRIER[5:2], CHW_OVR_CODE[5:2]: window_error = 1'b0;
        CHW_SLEW[5:2]: window_error = regs.write && !slew_accept;
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Register window response
  // ===========================================================================

  logic regs_err;
  logic ack_from_port;
  logic [31:0] regs_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs_ack      <= 1'b0;
      regs_err      <= 1'b0;
      ack_from_port <= 1'b0;
      regs_rdata    <= '0;
    end else begin
      regs_ack <= access;
      if (access) begin
        regs_err      <= window_error;
        ack_from_port <= apb_dump;
        regs_rdata    <= (window_error || regs.write) ? '0 : window_read;
      end
    end
  end

  assign regs.ack[BAND]   = regs_ack;
  assign regs.err[BAND]   = regs_err;
  assign regs.rdata[BAND] = ack_from_port ? port_data : regs_rdata;

endmodule
