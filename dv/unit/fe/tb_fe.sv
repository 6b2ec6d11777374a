// =============================================================================
// tb_fe.sv : testbench of the front-end capture and sample count
// =============================================================================

module tb_fe;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_BANDS = 2;
  localparam int unsigned TRAFFIC_CYCLES = 60_000;
  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned MODE_CYCLES = 2_000;
  localparam int unsigned RESET_ODDS = 4_000;
  localparam int unsigned NEVER = 1_000;
  localparam logic [PHASE_W-1:0] PHASE_MAX = '1;

  typedef enum int {
    MODE_REGULAR,
    MODE_JITTER,
    MODE_EARLY,
    MODE_SKEW
  } mode_e;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [NUM_BANDS-1:0]      fe_strobe = '0;
  logic [NUM_BANDS-1:0][3:0] fe_i = '0;
  logic [NUM_BANDS-1:0][3:0] fe_q = '0;
  logic                      strobe_fault;
  logic                      strobe_skew;

  logic                      hist_ready;
  logic                      dec_band = 1'b0;
  logic [   DEC_SHIFT_W-1:0] dec_shift = '0;

  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_dec_if dec_bus ();
  dwk_bus_if #(.PORTS(1)) hist_regs ();

  assign dec_bus.band  = dec_band;
  assign dec_bus.shift = dec_shift;

  dwk_fe #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_strobe   (fe_strobe),
      .fe_i        (fe_i),
      .fe_q        (fe_q),
      .time_out    (time_bus),
      .dec         (dec_bus),
      .regs        (hist_regs),
      .strobe_fault(strobe_fault),
      .strobe_skew (strobe_skew),
      .hist_ready  (hist_ready)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Values expected in the cycle after each edge, written from the interface
  // specification (Section 2.1).
  logic                                          expect_tick = 1'b0;
  logic                                          expect_fault = 1'b0;
  logic                                          expect_skew = 1'b0;
  logic            [  PHASE_W-1:0]               expect_phase = PHASE_MAX;
  longint unsigned                               expect_t = 0;
  logic            [NUM_BANDS-1:0][SAMPLE_W-1:0] expect_i = '0;
  logic            [NUM_BANDS-1:0][SAMPLE_W-1:0] expect_q = '0;
  logic                                          checking = 1'b0;

  int unsigned                                   since_tick = NEVER;
  longint unsigned                               ticks = 0;

  // Coverage of the cases
  int unsigned                                   count_ticks = 0;
  int unsigned                                   count_faults = 0;
  int unsigned                                   count_skews = 0;
  int unsigned                                   count_saturated = 0;
  int unsigned                                   count_resets = 0;
  int unsigned                                   count_first_ticks = 0;
  int unsigned                                   count_long_gaps = 0;

  task automatic check_outputs();
    if (time_bus.tick !== expect_tick) begin
      fail($sformatf("tick %0b, expected %0b", time_bus.tick, expect_tick));
    end
    if (strobe_fault !== expect_fault) begin
      fail($sformatf("strobe_fault %0b, expected %0b", strobe_fault, expect_fault));
    end
    if (strobe_skew !== expect_skew) begin
      fail($sformatf("strobe_skew %0b, expected %0b", strobe_skew, expect_skew));
    end
    if (time_bus.phase !== expect_phase) begin
      fail($sformatf("phase %0d, expected %0d", time_bus.phase, expect_phase));
    end
    if (time_bus.t_now !== expect_t) begin
      fail($sformatf("t_now %0h, expected %0h", time_bus.t_now, expect_t));
    end
    if (time_bus.sample_i !== expect_i || time_bus.sample_q !== expect_q) begin
      fail($sformatf(
           "samples %h %h, expected %h %h", time_bus.sample_i, time_bus.sample_q, expect_i, expect_q
           ));
    end
  endtask

  task automatic model_edge();
    logic accept;

    if (!rst_n) begin
      expect_tick  = 1'b0;
      expect_fault = 1'b0;
      expect_skew  = 1'b0;
      expect_phase = PHASE_MAX;
      expect_t     = 0;
      expect_i     = '0;
      expect_q     = '0;
      since_tick   = NEVER;
      ticks        = 0;
      return;
    end

    if (since_tick != NEVER) begin
      since_tick++;
    end
    accept = fe_strobe[0] && since_tick >= 3;

    expect_tick = accept;
    expect_fault = fe_strobe[0] && !accept;
    expect_skew = 1'b0;
    for (int band = 1; band < NUM_BANDS; band++) begin
      if (fe_strobe[band] != accept) begin
        expect_skew = 1'b1;
      end
    end

    if (accept) begin
      if (since_tick == NEVER) begin
        count_first_ticks++;
      end
      if (since_tick > 16 && since_tick != NEVER) begin
        count_long_gaps++;
      end
      since_tick = 0;
      expect_t   = ticks;
      ticks++;
      for (int band = 0; band < NUM_BANDS; band++) begin
        expect_i[band] = SAMPLE_W'(2 * int'(signed'(fe_i[band])) + 1);
        expect_q[band] = SAMPLE_W'(2 * int'(signed'(fe_q[band])) + 1);
      end
      count_ticks++;
    end
    expect_phase = (since_tick >= 15) ? PHASE_MAX : PHASE_W'(since_tick);
    if (expect_phase == PHASE_MAX && since_tick != NEVER && since_tick == 15) begin
      count_saturated++;
    end
    count_faults += expect_fault;
    count_skews += expect_skew;
  endtask

  // The DUT updates with nonblocking assignments, so the values read here
  // are those of the cycle before the edge.
  always @(posedge clk) begin
    if (checking) begin
      check_outputs();
    end
    model_edge();
  end


  // ===========================================================================
  // Decimator and histogram reference
  // ===========================================================================
  // Written from the acquisition specification (decimator) and the interface
  // specification (histograms). Both take the checked sample bus as input.
  int unsigned dec_position = 0;
  int dec_sum_i = 0;
  int dec_sum_q = 0;
  int dec_pair_band = 0;
  int unsigned dec_pair_shift = 0;
  longint unsigned dec_pair_start = 0;
  logic dec_expect_valid = 1'b0;
  logic dec_expect_first = 1'b0;
  int dec_expect_i = 0;
  int dec_expect_q = 0;
  longint unsigned dec_expect_t = 0;
  bit dec_aligned = 1'b1;
  int unsigned count_dec_outputs = 0;
  int unsigned count_dec_clamps = 0;

  function automatic int requantize(int value, int unsigned shift);
    int scaled;
    scaled = value >>> (shift + 1);
    if (scaled > 7) begin
      count_dec_clamps++;
      return 7;
    end
    if (scaled < -8) begin
      count_dec_clamps++;
      return -8;
    end
    return scaled;
  endfunction

  function automatic int level(logic [SAMPLE_W-1:0] sample);
    return int'(signed'(sample));
  endfunction

  always @(posedge clk) begin
    if (checking) begin
      if (dec_bus.valid !== dec_expect_valid) begin
        fail($sformatf("decimator valid %0b, expected %0b", dec_bus.valid, dec_expect_valid));
      end else if (dec_expect_valid) begin
        count_dec_outputs++;
        if (dec_bus.first !== dec_expect_first || dec_bus.t_first !== dec_expect_t
            || int'(signed'(dec_bus.sample_i)) != dec_expect_i
            || int'(signed'(dec_bus.sample_q)) != dec_expect_q) begin
          fail($sformatf("decimator output %0b %0d %0d %0h, expected %0b %0d %0d %0h",
                         dec_bus.first, signed'(dec_bus.sample_i), signed'(dec_bus.sample_q),
                         dec_bus.t_first, dec_expect_first, dec_expect_i, dec_expect_q,
                         dec_expect_t));
        end
        if (dec_aligned && dec_bus.t_first % 15 != 0) begin
          fail($sformatf("pair starts at %0d, not a multiple of 15", dec_bus.t_first));
        end
      end
    end

    dec_expect_valid = 1'b0;
    if (!rst_n) begin
      dec_position = 0;
    end else if (time_bus.tick) begin
      int x_i;
      int x_q;
      if (dec_position == 0) begin
        dec_pair_band  = dec_band;
        dec_pair_shift = dec_shift;
        dec_pair_start = time_bus.t_now;
      end
      x_i = level(time_bus.sample_i[dec_pair_band]);
      x_q = level(time_bus.sample_q[dec_pair_band]);
      if (dec_position == 0) begin
        dec_sum_i = 2 * x_i;
        dec_sum_q = 2 * x_q;
      end else if (dec_position == 7) begin
        dec_expect_valid = 1'b1;
        dec_expect_first = 1'b1;
        dec_expect_i = requantize(dec_sum_i + x_i, dec_pair_shift);
        dec_expect_q = requantize(dec_sum_q + x_q, dec_pair_shift);
        dec_expect_t = dec_pair_start;
        dec_sum_i = x_i;
        dec_sum_q = x_q;
      end else if (dec_position == 14) begin
        dec_expect_valid = 1'b1;
        dec_expect_first = 1'b0;
        dec_expect_i = requantize(dec_sum_i + 2 * x_i, dec_pair_shift);
        dec_expect_q = requantize(dec_sum_q + 2 * x_q, dec_pair_shift);
        dec_expect_t = dec_pair_start;
      end else begin
        dec_sum_i += 2 * x_i;
        dec_sum_q += 2 * x_q;
      end
      dec_position = (dec_position + 1) % 15;
    end
  end

  // Histogram windows
  int unsigned hist_counts[NUM_BANDS][HIST_LEVELS];
  int unsigned hist_copies[NUM_BANDS][HIST_LEVELS];
  bit hist_enable = 1'b0;
  int unsigned hist_length = 0;
  bit hist_running = 1'b0;
  int unsigned hist_remaining = 0;
  int unsigned hist_windows = 0;
  logic hist_expect_ready = 1'b0;
  int unsigned count_hist_windows = 0;

  function automatic int unsigned magnitude_level(logic [SAMPLE_W-1:0] sample);
    int value;
    value = level(sample);
    return (value < 0 ? -value : value) / 2;
  endfunction

  task automatic hist_restart_check(int unsigned offset, logic [31:0] written);
    bit restart;
    if (offset == HIST_CTRL) hist_enable = written[0];
    else hist_length = written[23:0];
    restart = hist_enable && hist_length != 0;
    hist_running = restart;
    hist_remaining = hist_length;
    foreach (hist_counts[b, k]) hist_counts[b][k] = 0;
  endtask

  // HIST_READY follows the last tick of a window by two cycles
  logic hist_ready_delay = 1'b0;

  always @(posedge clk) begin
    if (checking && hist_ready !== hist_ready_delay) begin
      fail($sformatf("hist_ready %0b, expected %0b", hist_ready, hist_ready_delay));
    end
    hist_ready_delay = rst_n && hist_expect_ready;
    hist_expect_ready = 1'b0;
    if (!rst_n) begin
      hist_enable = 1'b0;
      hist_length = 0;
      hist_running = 1'b0;
      hist_windows = 0;
      foreach (hist_counts[b, k]) begin
        hist_counts[b][k] = 0;
        hist_copies[b][k] = 0;
      end
    end else begin
      if (time_bus.tick && hist_running) begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          hist_counts[b][magnitude_level(time_bus.sample_i[b])]++;
          hist_counts[b][magnitude_level(time_bus.sample_q[b])]++;
        end
        hist_remaining--;
        if (hist_remaining == 0) begin
          hist_copies = hist_counts;
          foreach (hist_counts[b, k]) hist_counts[b][k] = 0;
          hist_remaining = hist_length;
          hist_windows++;
          hist_expect_ready = 1'b1;
          count_hist_windows++;
        end
      end
      if (hist_regs.req[0] && hist_regs.ack[0] && hist_regs.write && !hist_regs.err[0]) begin
        hist_restart_check(int'(hist_regs.addr[11:0]), hist_regs.wdata);
      end
    end
  end

  // Register access on the forwarding bus, as the register unit makes it
  logic [31:0] hist_rdata;
  logic hist_err;

  initial begin
    hist_regs.req = '0;
    hist_regs.write = 1'b0;
    hist_regs.addr = '0;
    hist_regs.wdata = '0;
    hist_regs.strb = '0;
  end

  task automatic hist_access(bit write, int unsigned offset, logic [31:0] data);
    @(posedge clk);
    hist_regs.req   <= 1'b1;
    hist_regs.write <= write;
    hist_regs.addr  <= APB_ADDR_W'(ADDR_FE + offset);
    hist_regs.wdata <= data;
    hist_regs.strb  <= write ? 4'hF : 4'h0;
    do @(posedge clk); while (!hist_regs.ack[0]);
    hist_rdata = hist_regs.rdata[0];
    hist_err = hist_regs.err[0];
    hist_regs.req <= 1'b0;
  endtask

  task automatic hist_check_read(int unsigned offset, logic [31:0] expected, bit expect_err);
    hist_access(1'b0, offset, '0);
    if (hist_err !== expect_err || (!expect_err && hist_rdata !== expected)) begin
      fail($sformatf("histogram read %03h: %0h err %0b, expected %0h err %0b", offset,
                     hist_rdata, hist_err, expected, expect_err));
    end
  endtask

  task automatic hist_check_copies();
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int k = 0; k < HIST_LEVELS; k++) begin
        hist_check_read(HIST_COUNT + HIST_BAND_STRIDE * b + 4 * k, hist_copies[b][k], 1'b0);
      end
    end
    hist_check_read(HIST_STATUS, {16'b0, 8'(hist_windows), 7'b0, hist_running}, 1'b0);
  endtask

  task automatic regular_ticks(int unsigned count);
    repeat (count) begin
      fe_strobe <= '1;
      for (int band = 0; band < NUM_BANDS; band++) begin
        fe_i[band] <= 4'($urandom);
        fe_q[band] <= 4'($urandom);
      end
      @(posedge clk);
      fe_strobe <= '0;
      @(posedge clk);
      @(posedge clk);
    end
  endtask

  task automatic decimator_and_histograms();
    // Band and shift changes in mid-pair, every shift value
    for (int round = 0; round < 40; round++) begin
      dec_band  <= 1'($urandom_range(NUM_BANDS - 1));
      dec_shift <= DEC_SHIFT_W'(round % 16);
      regular_ticks(7 + $urandom_range(40));
    end
    dec_shift <= '0;

    // Histogram windows back to back, a restart in mid-window, a stop, a reset
    hist_check_read(HIST_CTRL, 32'h0, 1'b0);
    hist_check_read(12'h00C, 32'h0, 1'b1);
    hist_check_read(HIST_COUNT + HIST_BAND_STRIDE * NUM_BANDS, 32'h0, 1'b1);
    hist_access(1'b1, HIST_STATUS, 32'h1);
    if (!hist_err) fail("write to HIST_STATUS accepted");
    hist_access(1'b1, HIST_WINDOW, 32'h0000_0100);
    hist_access(1'b1, HIST_CTRL, 32'h1);
    fork
      regular_ticks(900);
      begin
        repeat (3) begin
          @(posedge hist_ready);
          @(posedge clk);
          hist_check_copies();
        end
      end
    join
    hist_check_read(HIST_WINDOW, 32'h100, 1'b0);
    hist_access(1'b1, HIST_WINDOW, 32'h0000_0033);
    regular_ticks(100);
    hist_check_copies();
    hist_access(1'b1, HIST_CTRL, 32'h0);
    regular_ticks(100);
    hist_check_copies();
    hist_access(1'b1, HIST_CTRL, 32'h1);
    regular_ticks(20);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    hist_check_copies();
    hist_check_read(HIST_CTRL, 32'h0, 1'b0);
    if (count_hist_windows < 4) fail($sformatf("only %0d histogram windows", count_hist_windows));
    repeat (5) tick_once();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  mode_e mode = MODE_REGULAR;
  int unsigned wait_cycles = 0;
  int unsigned reset_hold = 0;
  logic stimulus_on = 1'b0;

  always @(posedge clk) begin
    if (stimulus_on) begin
      logic strobe;
      logic [NUM_BANDS-1:0] strobes;

      if (cycle % MODE_CYCLES == 0) begin
        mode <= mode_e'($urandom_range(MODE_SKEW));
      end

      // Band 0
      if (wait_cycles != 0) begin
        wait_cycles <= wait_cycles - 1;
        strobe = (mode == MODE_EARLY) && ($urandom_range(3) == 0);
      end else begin
        strobe = 1'b1;
        case (mode)
          MODE_JITTER:
          wait_cycles <= ($urandom_range(9) == 0) ? $urandom_range(40, 10) : $urandom_range(4, 2);
          default: wait_cycles <= 2;
        endcase
      end

      // Other bands follow band 0, except in the skew mode
      strobes = {NUM_BANDS{strobe}};
      if (mode == MODE_SKEW && $urandom_range(4) == 0) begin
        strobes[NUM_BANDS-1:1] = (NUM_BANDS - 1)'($urandom);
      end
      fe_strobe <= strobes;
      for (int band = 0; band < NUM_BANDS; band++) begin
        fe_i[band] <= 4'($urandom);
        fe_q[band] <= 4'($urandom);
      end

      // Mid-traffic resets, each followed by a strobe in the first cycle
      // after it
      if (reset_hold > 1) begin
        reset_hold <= reset_hold - 1;
      end else if (reset_hold == 1) begin
        reset_hold  <= 0;
        rst_n       <= 1'b1;
        fe_strobe   <= '1;
        wait_cycles <= 2;
      end else if ($urandom_range(RESET_ODDS - 1) == 0) begin
        reset_hold <= $urandom_range(4, 1);
        rst_n <= 1'b0;
        count_resets++;
      end
    end
  end

  // ===========================================================================
  // Directed sequences
  // ===========================================================================

  task automatic tick_once();
    @(posedge clk);
    fe_strobe <= '1;
    @(posedge clk);
    fe_strobe <= '0;
    @(posedge clk);
  endtask

  // The count is loaded through the simulator, with the bound checker off
  // for the two edges around it, because the jump is not a legal step.
  longint unsigned load_value;

  task automatic load_count(longint unsigned value);
    load_value = value;
    @(posedge clk);
    $assertoff(0, tb_fe.u_dut.u_fe_chk);
    #1;
    force u_dut.count_low = load_value[31:0];
    force u_dut.count_high = load_value[63:32];
    #1;
    release u_dut.count_low;
    release u_dut.count_high;
    expect_t = value;
    ticks    = value + 1;
    @(posedge clk);
    @(posedge clk);
    $asserton(0, tb_fe.u_dut.u_fe_chk);
  endtask

  task automatic run_across(longint unsigned start, int unsigned count);
    load_count(start);
    repeat (count) begin
      tick_once();
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    checking = 1'b1;

    // Random traffic with resets
    stimulus_on = 1'b1;
    wait (cycle >= TRAFFIC_CYCLES);
    stimulus_on = 1'b0;
    @(posedge clk);
    fe_strobe <= '0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) tick_once();
    decimator_and_histograms();
    dec_aligned = 1'b0;

    // Carry out of the low word and wrap of the whole count
    run_across(64'h0000_0000_FFFF_FFFC, 8);
    if (expect_t != 64'h1_0000_0004) begin
      fail($sformatf("low-word carry ended at %0h", expect_t));
    end
    run_across(64'h0000_0001_FFFF_FFFE, 4);
    run_across(64'h1234_5678_7FFF_FFFE, 4);
    run_across(64'h0000_0000_0000_FFFE, 4);
    run_across(64'hFFFF_FFFF_FFFF_FFFD, 6);
    if (expect_t != 64'h3) begin
      fail($sformatf("count wrap ended at %0h", expect_t));
    end
    repeat (20) @(posedge clk);

    // Every case must have been reached
    if (count_faults < 100 || count_skews < 100 || count_saturated < 20 ||
        count_resets < 5 || count_first_ticks < 5 || count_long_gaps < 20) begin
      fail($sformatf(
           "missed: %0d faults, %0d skews, %0d saturations, %0d resets, %0d first ticks, %0d gaps",
           count_faults,
           count_skews,
           count_saturated,
           count_resets,
           count_first_ticks,
           count_long_gaps
           ));
    end
    $display("ticks %0d, faults %0d, skews %0d, saturations %0d, resets %0d, long gaps %0d",
             count_ticks, count_faults, count_skews, count_saturated, count_resets,
             count_long_gaps);
    $display("decimator outputs %0d (clamped %0d), histogram windows %0d", count_dec_outputs,
             count_dec_clamps, count_hist_windows);
    if (count_dec_outputs < 500 || count_dec_clamps < 20) begin
      fail("decimator cases not reached");
    end
    finish_test();
  end

endmodule
