// =============================================================================
// tb_time.sv : top-level directed tests of PPS, event tags and epochs
// =============================================================================

module tb_time;

  import dwk_pkg::*;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned TRANSFER_LIMIT = 2_000;
  localparam int unsigned FORWARD_LIMIT = TRANSFER_LIMIT;
  localparam bit SCRAMBLE_IDLE = 1'b1;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned ATTEMPTS = 40;
  localparam logic [31:0] ALL_CAUSES = 32'h001F_FFFC;

  // Triggers of an interrupt cause
  localparam int TRIGGER_EVENT = 0;
  localparam int TRIGGER_STROBE = 1;

  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = APB_ADDR_W'(REG_IRQ_STATUS);
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = APB_ADDR_W'(REG_IRQ_ENABLE);

  function automatic logic [APB_ADDR_W-1:0] tm(logic [11:0] offset);
    return ADDR_TM + APB_ADDR_W'(offset);
  endfunction

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  tb_time_checks #(
      .NUM_BANDS    (NUM_BANDS),
      .IDLE_CHANNELS(1'b1)
  ) u_checks (
      .clk      (clk),
      .rst_n    (rst_n),
      .fe_strobe(fe_strobe),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .pps_out  (pps_out),
      .epoch_out(epoch_out),
      .event_in (event_in)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 64'd20_000_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  `include "tb_apb.svh"

  // ===========================================================================
  // Front end
  // ===========================================================================

  // Strobe spacing after the tick of a sample, three cycles unless listed
  int unsigned spacing_after[longint unsigned];
  bit strobes_on = 1'b0;
  bit rst_before = 1'b0;
  longint unsigned drive_sample = 0;
  int unsigned countdown = 0;
  longint unsigned extra_strobe_edge = 0;

  always @(posedge clk) begin
    if (!rst_n || !rst_before) begin
      // Strobes keep coming up to the edge after the one that samples rst_n
      // high, the last edge of the reset in the block, and must be ignored
      fe_strobe <= (cycle % 3 == 0) ? '1 : '0;
      countdown = 0;
    end else if (!strobes_on) begin
      fe_strobe <= '0;
      countdown = 0;
    end else if (countdown == 0) begin
      fe_strobe <= '1;
      countdown = spacing_after.exists(drive_sample) ? spacing_after[drive_sample] - 1 : 2;
      drive_sample++;
    end else begin
      fe_strobe <= '0;
      countdown--;
    end

    // A stray strobe sampled at extra_strobe_edge, outside the schedule
    if (rst_n && extra_strobe_edge != 0 && cycle + 2 == extra_strobe_edge) begin
      fe_strobe <= '1;
    end
    rst_before = rst_n;
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                       input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    if (error !== expect_error) begin
      fail($sformatf("write %08x to %05x: PSLVERR %b, expected %b", data, address, error,
                     expect_error));
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] value);
    logic error;
    apb(1'b0, address, '0, value, error);
  endtask

  task automatic check(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                       input logic [31:0] mask = '1, input bit expect_error = 1'b0);
    logic [31:0] value;
    logic error;
    apb(1'b0, address, '0, value, error);
    if (error !== expect_error || ((value ^ expected) & mask) != 0) begin
      fail($sformatf("read of %05x: %08x (PSLVERR %b), expected %08x mask %08x (PSLVERR %b)",
                     address, value, error, expected, mask, expect_error));
    end
  endtask

  // ===========================================================================
  // Resets, sample count and waits
  // ===========================================================================

  // Setup edge of the first read after each reset, in turn, counted from the
  // first edge r that samples rst_n high. Setups at r and r + 1 are decoded at
  // r + 2, the first edge out of reset, so all three complete at one edge,
  // which the port model checks.
  localparam int unsigned SETUP_AFTER_RISE[3] = '{2, 0, 1};
  int unsigned resets = 0;

  // Reset with a read at its end, then strobes from sample base
  task automatic reset_block(input logic [APB_ADDR_W-1:0] first_read,
                             input logic [31:0] expected, input longint unsigned base = 0);
    logic [31:0] value;
    logic error;
    int unsigned setup = SETUP_AFTER_RISE[resets % 3];
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    strobes_on = 1'b0;
    spacing_after.delete();
    step(RESET_CYCLES);
    rst_n = 1'b1;
    resets++;
    step(setup);
    apb(1'b0, first_read, '0, value, error);
    if (error || value !== expected) begin
      fail($sformatf("first access after reset to %05x: %08x (PSLVERR %b), expected %08x",
                     first_read, value, error, expected));
    end

    if (base != 0) begin
      checker_off();
      preset(base);
    end
    drive_sample = base;
    strobes_on = 1'b1;
    step(12);
    checker_on();
  endtask

  // 2^32 samples cannot be simulated, so the front end's counter is deposited
  // after reset and ahead of the first tick. low_full must match the low word.
  longint unsigned deposit = 0;

  task automatic preset(input longint unsigned base);
    deposit = base;
    force u_dut.u_fe.count_low = deposit[31:0];
    force u_dut.u_fe.count_high = deposit[63:32];
    force u_dut.u_fe.low_full = &deposit[31:0];
    #0;
    release u_dut.u_fe.count_low;
    release u_dut.u_fe.count_high;
    release u_dut.u_fe.low_full;
    u_checks.preset(base);
    $display("sample count preset to %0d", base);
  endtask

  // The front end's own checker expects a count of zero at the first tick after
  // reset, so it is held off until the deposited count has ticked twice.
  task automatic checker_off();
    $assertoff(0, u_dut.u_fe);
  endtask

  task automatic checker_on();
    $asserton(0, u_dut.u_fe);
  endtask

  task automatic wait_sample(input longint unsigned sample);
    while (u_checks.sample_now < sample) begin
      step();
    end
  endtask

  task automatic wait_phase(input int unsigned phase);
    do begin
      step();
    end while (u_checks.phase_now != phase);
  endtask

  // TIME_LO latches TIME_HI, the value lies between the samples around the read
  task automatic read_time();
    longint unsigned earliest = u_checks.sample_now;
    logic [31:0] low;
    logic [31:0] high;
    read(APB_ADDR_W'(REG_TIME_LO), low);
    read(APB_ADDR_W'(REG_TIME_HI), high);
    if ({high, low} < earliest || {high, low} > u_checks.sample_now) begin
      fail($sformatf("TIME %0d, expected %0d to %0d", {high, low}, earliest, u_checks.sample_now));
    end
  endtask

  // Cycles from the phase at which a forwarded write starts to the phase of its completion
  int unsigned completion_offset = 0;

  task automatic learn_offset();
    wait_phase(0);
    write(tm(TM_PPS_WIDTH), 2);
    completion_offset = u_checks.write_phase;
  endtask

  task automatic clear_causes();
    write(IRQ_STATUS, ALL_CAUSES);
  endtask

  // ===========================================================================
  // PPS
  // ===========================================================================

  // One commanded edge, checked cycle by cycle by the port model
  task automatic pps_edge(input logic [31:0] fraction, input logic [31:0] width,
                          input int unsigned gap_after = 0, input int unsigned fall_gap = 0,
                          input longint unsigned distance = 30,
                          input longint unsigned absolute = 0);
    longint unsigned target;
    longint unsigned high;
    int unsigned edges;
    clear_causes();
    write(tm(TM_PPS_FRAC), fraction);
    write(tm(TM_PPS_WIDTH), width);
    target = absolute != 0 ? absolute : u_checks.sample_now + distance;
    high = width == 0 ? 1 : longint'(width);
    if (gap_after != 0) begin
      spacing_after[target] = gap_after;
    end
    if (fall_gap != 0) begin
      spacing_after[target + high] = fall_gap;
    end
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    edges = u_checks.pps_edges;
    write(tm(TM_PPS_CTRL), 1);
    if (!u_checks.pps_armed) begin
      fail($sformatf("PPS for sample %0d not armed by the model", target));
    end
    check(tm(TM_PPS_CTRL), 1, 1);
    wait_sample(target + high + 2);
    step(8);
    if (u_checks.pps_edges != edges + 1) begin
      fail($sformatf("PPS for sample %0d: %0d edges", target, u_checks.pps_edges - edges));
    end
    check(tm(TM_PPS_RESIDUAL), u_checks.pps_residual);
    check(tm(TM_PPS_CTRL), 0, 1);
    check(IRQ_STATUS, 32'(1) << IRQ_PPS_FIRED,
          (32'(1) << IRQ_PPS_FIRED) | (32'(1) << IRQ_PPS_LATE));
    $display("PPS sample %0d fraction %08x width %0d gaps %0d/%0d: residual %08x", target,
             fraction, width, gap_after, fall_gap, u_checks.pps_residual);
  endtask

  // A command whose sample lies margin samples ahead at the edge that completes it,
  // completed at the given cycle phase. Attempts vary the phase at which it starts.
  task automatic pps_margin(input longint margin, input int unsigned phase);
    longint adjust[3] = '{0, 0, 0};
    clear_causes();
    write(tm(TM_PPS_FRAC), 32'h8000_0000);
    learn_offset();
    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      longint unsigned target;
      int unsigned start = (phase + 3 - completion_offset + attempt / 4) % 3;
      int unsigned edges = u_checks.pps_edges;
      int unsigned late = u_checks.pps_late_count;
      target = u_checks.sample_now + longint'(margin + adjust[start]) + 4;
      write(tm(TM_PPS_LO), target[31:0]);
      write(tm(TM_PPS_HI), target[63:32]);
      wait_phase(start);
      write(tm(TM_PPS_CTRL), 1);
      adjust[start] += margin - u_checks.pps_last_margin;
      $display("PPS command %0d samples ahead completed at phase %0d", u_checks.pps_last_margin,
               u_checks.write_phase);
      wait_sample(target + 6);
      step(6);
      if (u_checks.pps_last_margin == margin && u_checks.write_phase == phase) begin
        bit expect_late = margin < PPS_MARGIN;
        if (expect_late != (u_checks.pps_late_count == late + 1)
            || (u_checks.pps_edges == edges) != expect_late) begin
          fail($sformatf("PPS margin %0d: model late count %0d, edges %0d", margin,
                         u_checks.pps_late_count - late, u_checks.pps_edges - edges));
        end
        check(IRQ_STATUS, expect_late ? 32'(1) << IRQ_PPS_LATE : 32'(1) << IRQ_PPS_FIRED,
              (32'(1) << IRQ_PPS_FIRED) | (32'(1) << IRQ_PPS_LATE));
        check(tm(TM_PPS_CTRL), 0, 1);
        $display("PPS margin %0d completed at phase %0d: %s", margin, phase,
                 expect_late ? "late" : "taken");
        return;
      end
      clear_causes();
    end
    fail($sformatf("PPS margin %0d at phase %0d never hit", margin, phase));
  endtask

  task automatic test_pps();
    localparam logic [31:0] FRACTIONS[6] = '{
        32'h0000_0000,
        32'h5555_5555,
        32'h5555_5556,
        32'hAAAA_AAAA,
        32'hAAAA_AAAB,
        32'hFFFF_FFFF
    };
    longint unsigned target;
    reset_block(tm(TM_PPS_CTRL), 0);

    // Commanded fractions with regular strobes, then a gap after S and after S + W
    foreach (FRACTIONS[index]) begin
      pps_edge(FRACTIONS[index], 4);
    end
    foreach (FRACTIONS[index]) begin
      pps_edge(FRACTIONS[index], 3, 8, 0);
      pps_edge(FRACTIONS[index], 5, 5, 7);
    end

    // Widths
    pps_edge(32'h0000_0000, 0);
    pps_edge(32'h5555_5555, 1);
    pps_edge(32'h0000_0001, 1, 9, 0);
    pps_edge(32'h4000_0000, 40, 0, 11);

    // Late and just in time, off the tick edge (on it in a test of its own)
    for (int unsigned phase = 1; phase < 3; phase++) begin
      pps_margin(1, phase);
      pps_margin(2, phase);
    end
    pps_margin(0, 1);
    pps_margin(-5, 2);

    // A new command replaces an armed one, earlier or later
    clear_causes();
    write(tm(TM_PPS_FRAC), 0);
    write(tm(TM_PPS_WIDTH), 2);
    for (int order = 0; order < 2; order++) begin
      longint unsigned first = u_checks.sample_now + (order == 0 ? 200 : 60);
      longint unsigned second = u_checks.sample_now + (order == 0 ? 80 : 150);
      int unsigned edges = u_checks.pps_edges;
      write(tm(TM_PPS_LO), first[31:0]);
      write(tm(TM_PPS_HI), first[63:32]);
      write(tm(TM_PPS_CTRL), 1);
      write(tm(TM_PPS_FRAC), 32'h5555_5555);
      write(tm(TM_PPS_LO), second[31:0]);
      write(tm(TM_PPS_HI), second[63:32]);
      write(tm(TM_PPS_CTRL), 1);
      wait_sample((first > second ? first : second) + 10);
      if (u_checks.pps_edges != edges + 1) begin
        fail($sformatf("replaced PPS command: %0d edges", u_checks.pps_edges - edges));
      end
      check(tm(TM_PPS_RESIDUAL), 1);
      write(tm(TM_PPS_FRAC), 0);
    end

    // Interrupt line on PPS_FIRED
    clear_causes();
    write(IRQ_ENABLE, 32'(1) << IRQ_PPS_FIRED);
    target = u_checks.sample_now + 20;
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    @(posedge pps_out);
    step(3);
    if (irq !== 1'b1) begin
      fail("irq low two cycles after the PPS edge with PPS_FIRED enabled");
    end
    clear_causes();
    step(2);
    if (irq !== 1'b0) begin
      fail("irq high after PPS_FIRED was cleared");
    end
    write(IRQ_ENABLE, 0);

    // Reset while the output is high, and a command left armed by the reset
    write(tm(TM_PPS_WIDTH), 60);
    target = u_checks.sample_now + 20;
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    wait (pps_out === 1'b1);
    step(10);
    reset_block(tm(TM_PPS_CTRL), 0);
    check(tm(TM_PPS_RESIDUAL), 0);
    check(tm(TM_PPS_WIDTH), 1);
    check(IRQ_STATUS, 0);
    target = u_checks.sample_now + 100;
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    step(20);
    reset_block(tm(TM_PPS_CTRL), 0);
    wait_sample(target + 20);
    pps_edge(32'hAAAA_AAAB, 3);

    // Rollover of the low word of the sample count, a pulse across it
    reset_block(tm(TM_PPS_CTRL), 0, 64'h0000_0000_FFFF_FF00);
    check(tm(TM_PPS_RESIDUAL), 0);
    pps_edge(32'h5555_5556, 3, 0, 0, 0, 64'h0_FFFF_FFFF);
    read_time();
    pps_edge(32'h0000_0000, 4, 0, 0, 0, 64'h1_0000_0020);

    // Edges on the first sample of the new low word
    reset_block(tm(TM_PPS_CTRL), 0, 64'h0000_0000_FFFF_FF00);
    read_time();
    pps_edge(32'hFFFF_FFFF, 3, 7, 0, 0, 64'h1_0000_0000);
    read_time();
    reset_block(tm(TM_PPS_CTRL), 0, 64'h0000_0000_FFFF_FF00);
    pps_edge(32'h5555_5555, 1, 0, 0, 0, 64'h1_0000_0000);
    reset_block(tm(TM_PPS_CTRL), 0, 64'h0000_0001_FFFF_FF80);
    pps_edge(32'h0000_0000, 2, 0, 0, 0, 64'h2_0000_0000);
    read_time();

    // Only a full 64-bit compare finds this command late
    clear_causes();
    target = 64'h0000_0001_FFFF_FFF0;
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    step(30);
    check(IRQ_STATUS, 32'(1) << IRQ_PPS_LATE,
          (32'(1) << IRQ_PPS_FIRED) | (32'(1) << IRQ_PPS_LATE));
    check(tm(TM_PPS_CTRL), 0, 1);
    pps_margin(2, 1);
    pps_margin(1, 2);
    step(100);
  endtask

  // Commands completed on the tick edge of a sample, also across the rollover
  task automatic test_pps_tick();
    reset_block(tm(TM_PPS_CTRL), 0);
    pps_margin(2, 0);
    pps_margin(1, 0);
    pps_margin(0, 0);
    reset_block(tm(TM_PPS_CTRL), 0, 64'h0000_0000_FFFF_FFF0);
    pps_margin(2, 0);
    pps_margin(1, 0);
    step(100);
  endtask

  // ===========================================================================
  // Event tags
  // ===========================================================================

  // High from the cycle after this edge, so the tag is that of this cycle
  task automatic mark(input int unsigned high = 1);
    event_in = 1'b1;
    step(high);
    event_in = 1'b0;
    step(2);
  endtask

  task automatic pop_events(input int unsigned count);
    logic [31:0] unused;
    step(20);
    check(tm(TM_EVENT_LEVEL), count, 32'hF);
    for (int index = 0; index < count; index++) begin
      read(tm(TM_EVENT_LO), unused);
      read(tm(TM_EVENT_HI), unused);
      read(tm(TM_EVENT_PHASE), unused);
    end
    check(tm(TM_EVENT_LEVEL), 0);
  endtask

  task automatic event_sweep();
    int unsigned count = 0;

    // Regular strobes, every phase of a slot and random high times
    for (int round = 0; round < 3; round++) begin
      for (int unsigned phase = 0; phase < 3; phase++) begin
        wait_phase(phase);
        mark($urandom_range(1, 4));
        count++;
        step($urandom_range(0, 5));
      end
      pop_events(count);
      count = 0;
    end

    // Phases 3 to 15 and saturated, in long gaps between ticks
    for (int unsigned phase = 0; phase <= 20; phase++) begin
      longint unsigned sample = u_checks.sample_now + 3;
      spacing_after[sample] = 22;
      wait_sample(sample);
      while (u_checks.edge_count - u_checks.last_tick != phase) begin
        step();
      end
      mark();
      count++;
      if (count == 7) begin
        pop_events(count);
        count = 0;
      end
    end
    pop_events(count);

    // Back to back, low for the two edges between
    for (int unsigned phase = 0; phase < 3; phase++) begin
      wait_phase(phase);
      event_in = 1'b1;
      step();
      event_in = 1'b0;
      step(2);
      event_in = 1'b1;
      step(2);
      event_in = 1'b0;
      step(2);
    end
    pop_events(6);
  endtask

  // event_in rises after edge r + after, r being the first edge that samples
  // rst_n high, and stays high for two edges. The synchronizer is held high in
  // reset, so only a rise first sampled at r + 3 or later is an event.
  task automatic event_at_release(input int unsigned after);
    logic [31:0] unused;
    bit counted = after >= 2;
    fork
      reset_block(tm(TM_EVENT_LEVEL), 0);
      begin
        @(posedge rst_n);
        repeat (after + 1) @(posedge clk);
        #1;
        event_in = 1'b1;
        repeat (2) @(posedge clk);
        #1;
        event_in = 1'b0;
      end
    join
    step(20);
    check(tm(TM_EVENT_LEVEL), counted, 32'hF);

    // Phase left unread, as no tick has come yet
    if (counted) begin
      read(tm(TM_EVENT_LO), unused);
      read(tm(TM_EVENT_HI), unused);
    end
    $display("event_in first sampled high at edge r + %0d: %s", after + 1,
             counted ? "tagged" : "no event");
  endtask

  task automatic test_events();
    logic [31:0] unused;
    reset_block(tm(TM_EVENT_LEVEL), 0);
    clear_causes();
    check(tm(TM_EVENT_LO), 0, '1, 1'b1);

    // One tag and its cause
    mark();
    step(20);
    check(IRQ_STATUS, 32'(1) << IRQ_EVENT, (32'(1) << IRQ_EVENT) | (32'(1) << IRQ_EVENT_OVERFLOW));
    pop_events(1);
    clear_causes();
    event_sweep();

    // Nine tags without a pop: the ninth is dropped
    for (int index = 0; index < 9; index++) begin
      mark($urandom_range(1, 3));
      step($urandom_range(0, 6));
    end
    step(20);
    if (u_checks.event_drops != 1) begin
      fail($sformatf("model dropped %0d tags", u_checks.event_drops));
    end
    check(IRQ_STATUS, (32'(1) << IRQ_EVENT) | (32'(1) << IRQ_EVENT_OVERFLOW),
          (32'(1) << IRQ_EVENT) | (32'(1) << IRQ_EVENT_OVERFLOW));
    pop_events(8);
    check(tm(TM_EVENT_LO), 0, '1, 1'b1);
    check(tm(TM_EVENT_LEVEL), 0);
    clear_causes();

    // Tags across the rollover of the low word
    reset_block(tm(TM_EVENT_LEVEL), 0, 64'h0000_0000_FFFF_FFE0);
    clear_causes();
    for (int round = 0; round < 4; round++) begin
      for (int index = 0; index < 6; index++) begin
        mark($urandom_range(1, 2));
        step($urandom_range(0, 9));
      end
      pop_events(6);
    end
    event_sweep();

    // Tags held over a reset are gone
    for (int index = 0; index < 3; index++) begin
      mark();
    end
    step(20);
    reset_block(tm(TM_EVENT_LEVEL), 0);
    check(tm(TM_EVENT_LO), 0, '1, 1'b1);
    mark();
    pop_events(1);
    read(tm(TM_EVENT_HI), unused);

    // A level held high through the release is no event
    event_in = 1'b1;
    step(20);
    reset_block(tm(TM_EVENT_LEVEL), 0);
    event_in = 1'b0;
    step(20);
    check(tm(TM_EVENT_LEVEL), 0, 32'hF);
    mark();
    pop_events(1);

    // Rises around the first edge out of reset
    for (int unsigned after = 0; after <= 3; after++) begin
      event_at_release(after);
    end
  endtask

  // ===========================================================================
  // Measurement epochs (channels idle)
  // ===========================================================================

  localparam int EPOCH_WORDS = HEADER_WORDS + LATCH_WORDS * NUM_BANDS * CHANNELS;
  localparam int FIFO_WORDS = 512;
  localparam int EVENT_SLOTS = 8;
  localparam logic [31:0] SHORT_PERIODS[4] = '{1, 2, 64, 127};

  task automatic arm_epoch(input longint unsigned epoch, input logic [31:0] period);
    write(tm(TM_EPOCH_PERIOD), period);
    write(tm(TM_EPOCH_LO), epoch[31:0]);
    write(tm(TM_EPOCH_HI), epoch[63:32]);
    write(tm(TM_EPOCH_CTRL), 1);
  endtask

  task automatic pop_words(input int unsigned count);
    logic [31:0] unused;
    for (int index = 0; index < count; index++) begin
      read(tm(TM_MEAS_DATA), unused);
    end
  endtask

  // An epoch command whose sample lies margin samples ahead at its completing edge,
  // completed at the given cycle phase
  task automatic epoch_margin(input longint margin, input int unsigned phase);
    longint adjust[3] = '{0, 0, 0};
    learn_offset();
    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      longint unsigned epoch;
      int unsigned start = (phase + 3 - completion_offset + attempt / 4) % 3;
      int unsigned late = u_checks.epoch_late_count;
      int unsigned number = u_checks.epoch_sequence;
      longint ahead;
      clear_causes();
      epoch = u_checks.sample_now + longint'(margin + adjust[start]) + 3;
      write(tm(TM_EPOCH_PERIOD), 0);
      write(tm(TM_EPOCH_LO), epoch[31:0]);
      write(tm(TM_EPOCH_HI), epoch[63:32]);
      wait_phase(start);
      write(tm(TM_EPOCH_CTRL), 1);
      ahead = longint'(epoch - u_checks.write_sample);
      adjust[start] += margin - ahead;
      $display("epoch command %0d samples ahead completed at phase %0d", ahead,
               u_checks.write_phase);
      wait_sample(epoch + 80);
      if (ahead == margin && u_checks.write_phase == phase) begin
        bit expect_late = margin < EPOCH_MARGIN;
        if ((u_checks.epoch_late_count == late + 1) != expect_late
            || (u_checks.epoch_sequence == number) != expect_late) begin
          fail($sformatf("epoch margin %0d: model late count %0d", margin,
                         u_checks.epoch_late_count - late));
        end
        check(IRQ_STATUS, expect_late ? 32'(1) << IRQ_EPOCH_LATE : 32'(1) << IRQ_MEAS_READY,
              (32'(1) << IRQ_EPOCH_LATE) | (32'(1) << IRQ_MEAS_READY));
        check(tm(TM_EPOCH_CTRL), 0, 1);
        if (u_checks.epoch_sequence != number) begin
          pop_words(EPOCH_WORDS);
        end
        $display("epoch margin %0d completed at phase %0d: %s", margin, phase,
                 expect_late ? "late" : "taken");
        return;
      end
      if (u_checks.epoch_sequence != number) begin
        pop_words(EPOCH_WORDS);
      end
    end
    fail($sformatf("epoch margin %0d at phase %0d never hit", margin, phase));
  endtask

  // Pops at full rate through a run at the minimum period, clearing MEAS_READY per epoch
  task automatic full_rate_run(input int unsigned epochs);
    logic [31:0] value;
    logic error;
    longint unsigned first;
    int unsigned popped;
    clear_causes();
    write(IRQ_ENABLE, 32'(1) << IRQ_MEAS_READY);
    first = u_checks.sample_now + 200;
    arm_epoch(first, EPOCH_PERIOD_MIN);
    popped = u_checks.epochs_popped;
    while (u_checks.epoch_sequence < epochs || u_checks.fifo_epochs.size() != 0) begin
      if (u_checks.epoch_sequence >= epochs && u_checks.epoch_active) begin
        write(tm(TM_EPOCH_CTRL), 2);
      end
      apb(1'b0, tm(TM_MEAS_DATA), '0, value, error);
      if (u_checks.epochs_popped != popped) begin
        popped = u_checks.epochs_popped;
        write(IRQ_STATUS, 32'(1) << IRQ_MEAS_READY);
      end
    end
    write(IRQ_ENABLE, 0);
    if (u_checks.collection_count == 0) begin
      fail("no collection was timed on irq");
    end
    $display("full-rate run: %0d epochs, %0d dropped, %0d collections timed", epochs,
             u_checks.epoch_drops, u_checks.collection_count);
  endtask

  task automatic test_epochs();
    int unsigned fit = FIFO_WORDS / EPOCH_WORDS;
    int unsigned free;
    longint unsigned epoch;
    reset_block(tm(TM_EPOCH_SEQ), 0);
    clear_causes();

    // Period limits
    foreach (SHORT_PERIODS[index]) begin
      write(tm(TM_EPOCH_PERIOD), SHORT_PERIODS[index], 1'b1);
      check(tm(TM_EPOCH_PERIOD), 0);
    end
    write(tm(TM_EPOCH_PERIOD), 128);
    check(tm(TM_EPOCH_PERIOD), 128);
    write(tm(TM_EPOCH_PERIOD), 32'h8000_0000);
    write(tm(TM_EPOCH_PERIOD), 127, 1'b1);
    check(tm(TM_EPOCH_PERIOD), 32'h8000_0000);
    write(tm(TM_EPOCH_PERIOD), 0);
    check(tm(TM_MEAS_DATA), 0, '1, 1'b1);

    // Late and just in time, off the tick edge (on it in a test of its own)
    for (int unsigned phase = 1; phase < 3; phase++) begin
      epoch_margin(EPOCH_MARGIN - 1, phase);
      epoch_margin(EPOCH_MARGIN, phase);
    end
    epoch_margin(EPOCH_MARGIN - 40, 2);
    check(tm(TM_EPOCH_SEQ), u_checks.epoch_sequence);

    // A single epoch timed on the interrupt line
    clear_causes();
    write(IRQ_ENABLE, 32'(1) << IRQ_MEAS_READY);
    epoch = u_checks.sample_now + 300;
    arm_epoch(epoch, 0);
    wait_sample(epoch + 100);
    check(tm(TM_MEAS_LEVEL), EPOCH_WORDS);
    pop_words(EPOCH_WORDS);
    check(tm(TM_MEAS_LEVEL), 0);
    write(IRQ_ENABLE, 0);

    // Pops at full rate during collection at the minimum period
    full_rate_run(u_checks.epoch_sequence + 12);
    check(tm(TM_MEAS_DROPS), u_checks.epoch_drops);

    // FIFO full: the epochs that do not fit are dropped whole
    clear_causes();
    epoch = u_checks.sample_now + 200;
    arm_epoch(epoch, EPOCH_PERIOD_MIN);
    wait_sample(epoch + (fit + 1) * EPOCH_PERIOD_MIN + 70);
    write(tm(TM_EPOCH_CTRL), 2);
    step(400);
    check(tm(TM_EPOCH_CTRL), 0, 1);
    check(tm(TM_MEAS_LEVEL), fit * EPOCH_WORDS);
    check(tm(TM_MEAS_DROPS), u_checks.epoch_drops);
    check(IRQ_STATUS, (32'(1) << IRQ_MEAS_READY) | (32'(1) << IRQ_MEAS_OVERFLOW),
          (32'(1) << IRQ_MEAS_READY) | (32'(1) << IRQ_MEAS_OVERFLOW));
    if (u_checks.epoch_drops < 2) begin
      fail($sformatf("model dropped only %0d epochs", u_checks.epoch_drops));
    end

    // One word short of an epoch, then exactly one epoch free
    free = FIFO_WORDS - fit * EPOCH_WORDS;
    pop_words(EPOCH_WORDS - 1 - free);
    clear_causes();
    arm_epoch(u_checks.sample_now + 200, 0);
    wait_sample(u_checks.sample_now + 300);
    check(IRQ_STATUS, 32'(1) << IRQ_MEAS_OVERFLOW,
          (32'(1) << IRQ_MEAS_READY) | (32'(1) << IRQ_MEAS_OVERFLOW));
    pop_words(1);
    clear_causes();
    arm_epoch(u_checks.sample_now + 200, 0);
    wait_sample(u_checks.sample_now + 300);
    check(IRQ_STATUS, 32'(1) << IRQ_MEAS_READY,
          (32'(1) << IRQ_MEAS_READY) | (32'(1) << IRQ_MEAS_OVERFLOW));
    check(tm(TM_MEAS_LEVEL), FIFO_WORDS);
    check(tm(TM_MEAS_DROPS), u_checks.epoch_drops);
    pop_words(FIFO_WORDS);
    check(tm(TM_MEAS_DATA), 0, '1, 1'b1);
    check(tm(TM_EPOCH_SEQ), u_checks.epoch_sequence);

    // Reset in the middle of a collection, then a clean restart
    arm_epoch(u_checks.sample_now + 200, EPOCH_PERIOD_MIN);
    wait (epoch_out === 1'b1);
    step(40);
    reset_block(tm(TM_MEAS_LEVEL), 0);
    check(tm(TM_EPOCH_SEQ), 0);
    check(tm(TM_EPOCH_CTRL), 0);
    check(tm(TM_MEAS_DROPS), 0);
    check(tm(TM_MEAS_DATA), 0, '1, 1'b1);
    check(IRQ_STATUS, 0);
    step(3 * 3 * EPOCH_PERIOD_MIN);
    epoch = u_checks.sample_now + 400;
    arm_epoch(epoch, EPOCH_PERIOD_MIN);
    wait_sample(epoch + EPOCH_PERIOD_MIN + 100);
    write(tm(TM_EPOCH_CTRL), 2);
    check(tm(TM_EPOCH_SEQ), 2);
    pop_words(2 * EPOCH_WORDS);
    check(tm(TM_MEAS_LEVEL), 0);
  endtask

  // Commands completed on the tick edge of a sample
  task automatic test_epochs_tick();
    reset_block(tm(TM_EPOCH_SEQ), 0);
    epoch_margin(EPOCH_MARGIN, 0);
    epoch_margin(EPOCH_MARGIN - 1, 0);
    step(100);
  endtask

  // ===========================================================================
  // Requests that meet in one cycle
  // ===========================================================================

  // A write whose setup cycle is placed so that it completes at complete_edge,
  // two edges after the setup for the register unit and three for a forwarded
  // register of dwk_tm
  task automatic write_at(input longint unsigned complete_edge,
                          input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    int unsigned lead = address >= ADDR_TM ? 3 : 2;
    while (u_checks.edge_count + lead < complete_edge) begin
      step();
    end
    if (u_checks.edge_count + lead != complete_edge) begin
      fail($sformatf("bench: write for edge %0d started after edge %0d", complete_edge,
                     u_checks.edge_count));
    end
    write(address, data);
    if (u_checks.edge_count != complete_edge) begin
      fail($sformatf("bench: write for edge %0d completed at edge %0d", complete_edge,
                     u_checks.edge_count));
    end
  endtask

  // A PPS edge with no clear near it, which leaves PPS_FIRED set
  task automatic pps_quiet(input longint unsigned target);
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    wait_sample(target + 4);
    step(4);
  endtask

  // Edge of the tick of target, with regular strobes from the tick of the sample before
  task automatic wait_before(input longint unsigned target, output longint unsigned tick_edge);
    wait_sample(target - 1);
    tick_edge = u_checks.last_tick + 3;
  endtask

  // W1C of PPS_FIRED completed at offset edges from the edge that sets it, with
  // the bit clear or already set before. A clear at or before the setting edge
  // leaves the bit set, a later one clears it. The setting edge is taken from
  // irq on a pulse with no clear and must be the edge after the rise.
  task automatic test_irq_clear();
    localparam logic [31:0] FIRED = 32'(1) << IRQ_PPS_FIRED;
    localparam int unsigned RISE_AFTER_TICK = 4;
    logic [31:0] value;
    longint unsigned target;
    longint unsigned tick_edge;
    longint unsigned irq_edge;
    int unsigned set_after_rise;
    reset_block(tm(TM_PPS_CTRL), 0);
    write(IRQ_ENABLE, FIRED);

    // A fraction next to one sample puts the rise four cycles after the tick
    write(tm(TM_PPS_FRAC), 32'hFFFF_FFFF);
    write(tm(TM_PPS_WIDTH), 2);

    // Setting edge, from the first cycle with irq high
    target = u_checks.sample_now + 20;
    write(tm(TM_PPS_LO), target[31:0]);
    write(tm(TM_PPS_HI), target[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    wait_before(target, tick_edge);
    while (irq !== 1'b1 && u_checks.edge_count < tick_edge + 20) begin
      step();
    end
    irq_edge = u_checks.edge_count;
    if (u_checks.pps_rise != tick_edge + RISE_AFTER_TICK) begin
      fail($sformatf("bench: PPS rise expected at edge %0d, model has %0d",
                     tick_edge + RISE_AFTER_TICK, u_checks.pps_rise));
    end
    if (irq !== 1'b1 || irq_edge < u_checks.pps_rise + 1 || irq_edge > u_checks.pps_rise + 2) begin
      fail($sformatf("irq %b at edge %0d with pps_out rising at edge %0d", irq, irq_edge,
                     u_checks.pps_rise));
    end
    set_after_rise = int'(irq_edge - 1 - u_checks.pps_rise);
    if (set_after_rise != 1) begin
      fail($sformatf("PPS_FIRED set %0d edges after the rise, expected 1", set_after_rise));
    end
    $display("PPS_FIRED reads set %0d cycles after pps_out rises, irq one cycle later",
             set_after_rise);
    wait_sample(target + 6);

    for (int offset = -3; offset <= 2; offset++) begin
      for (int held = 0; held < 2; held++) begin
        longint unsigned set_edge;
        bit expected = offset <= 0;
        if (held != 0) begin
          pps_quiet(u_checks.sample_now + 20);
          check(IRQ_STATUS, FIRED, FIRED);
        end else begin
          clear_causes();
          check(IRQ_STATUS, 0, FIRED);
        end
        target = u_checks.sample_now + 20;
        write(tm(TM_PPS_LO), target[31:0]);
        write(tm(TM_PPS_HI), target[63:32]);
        write(tm(TM_PPS_CTRL), 1);
        wait_before(target, tick_edge);
        set_edge = tick_edge + RISE_AFTER_TICK + set_after_rise;
        write_at(set_edge + longint'(offset), IRQ_STATUS, FIRED);
        if (offset <= 0) begin
          while (u_checks.edge_count < set_edge + 1) begin
            step();
          end
          if (irq !== 1'b1) begin
            fail($sformatf("clear %0d edges from the PPS_FIRED edge (held %0d): irq %b in the cycle after",
                           offset, held, irq));
          end
        end
        step(6);
        read(IRQ_STATUS, value);
        if (value[IRQ_PPS_FIRED] !== expected || irq !== expected) begin
          fail($sformatf("clear %0d edges from the PPS_FIRED edge (held %0d): PPS_FIRED %b irq %b, expected %b",
                         offset, held, value[IRQ_PPS_FIRED], irq, expected));
        end else begin
          $display("clear %0d edges from the PPS_FIRED edge (held %0d): PPS_FIRED %b", offset,
                   held, expected);
        end
        wait_sample(target + 6);
      end
    end

    // The same for a tag written to the event FIFO and for a stray strobe
    clear_sweep(TRIGGER_EVENT, IRQ_EVENT);
    clear_sweep(TRIGGER_STROBE, IRQ_STROBE_FAULT);
    write(IRQ_ENABLE, 0);
    clear_causes();
  endtask

  // Event tag or stray strobe sampled at edge trigger_edge
  task automatic trigger_at(input int kind, input longint unsigned trigger_edge);
    if (kind == TRIGGER_STROBE) begin
      extra_strobe_edge = trigger_edge;
      while (u_checks.edge_count < trigger_edge) begin
        step();
      end
      extra_strobe_edge = 0;
    end else begin
      while (u_checks.edge_count + 1 < trigger_edge) begin
        step();
      end
      event_in = 1'b1;
      step();
      event_in = 1'b0;
    end
  endtask

  // A trigger edge at least lead edges ahead, one cycle after a tick so that a
  // stray strobe there is a fault
  function automatic longint unsigned trigger_edge(input int unsigned lead);
    longint unsigned edge_number = u_checks.last_tick + 1;
    while (edge_number < u_checks.edge_count + lead) begin
      edge_number += 3;
    end
    return edge_number;
  endfunction

  task automatic drain_events();
    logic [31:0] level;
    logic [31:0] unused;
    step(20);
    read(tm(TM_EVENT_LEVEL), level);
    for (int index = 0; index < level[3:0]; index++) begin
      read(tm(TM_EVENT_LO), unused);
      read(tm(TM_EVENT_HI), unused);
      read(tm(TM_EVENT_PHASE), unused);
    end
  endtask

  // The same sweep of a W1C clear for EVENT and STROBE_FAULT, whose setting
  // edge is measured from irq after a trigger at a known edge
  task automatic clear_sweep(input int kind, input int cause);
    logic [31:0] bit_mask = 32'(1) << cause;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned irq_edge;
    int unsigned latency;
    string name = kind == TRIGGER_STROBE ? "STROBE_FAULT" : "EVENT";
    clear_causes();
    write(IRQ_ENABLE, bit_mask);

    // Latency from the trigger to the setting edge
    start = trigger_edge(8);
    trigger_at(kind, start);
    while (irq !== 1'b1 && u_checks.edge_count < start + 40) begin
      step();
    end
    if (irq !== 1'b1) begin
      fail($sformatf("%s: irq still low %0d edges after the trigger", name, 40));
      return;
    end
    irq_edge = u_checks.edge_count;
    latency = int'(irq_edge - 1 - start);
    $display("%s reads set %0d cycles after the edge that samples its trigger", name, latency);
    if (latency != (kind == TRIGGER_STROBE ? 1 : 3)) begin
      fail($sformatf("%s set %0d edges after its trigger, expected %0d", name, latency,
                     kind == TRIGGER_STROBE ? 1 : 3));
    end
    if (kind == TRIGGER_EVENT) begin
      drain_events();
    end

    for (int offset = -3; offset <= 2; offset++) begin
      for (int held = 0; held < 2; held++) begin
        longint unsigned set_edge;
        bit expected = offset <= 0;
        if (held != 0) begin
          trigger_at(kind, trigger_edge(4));
          step(40);
          check(IRQ_STATUS, bit_mask, bit_mask);
        end else begin
          clear_causes();
          check(IRQ_STATUS, 0, bit_mask);
        end
        start = trigger_edge(12);
        set_edge = start + latency;
        fork
          trigger_at(kind, start);
          write_at(set_edge + longint'(offset), IRQ_STATUS, bit_mask);
        join
        step(6);
        read(IRQ_STATUS, value);
        if (value[cause] !== expected || irq !== expected) begin
          fail($sformatf("clear %0d edges from the %s edge (held %0d): %s %b irq %b, expected %b",
                         offset, name, held, name, value[cause], irq, expected));
        end else begin
          $display("clear %0d edges from the %s edge (held %0d): %s %b", offset, name, held, name,
                   expected);
        end
        if (kind == TRIGGER_EVENT) begin
          drain_events();
        end
      end
    end
    write(IRQ_ENABLE, 0);
    clear_causes();
  endtask

  // PPS commands applied after the tick of an armed sample: between the tick and
  // the rise, the earlier edge proceeds and the new command waits for its own
  // sample; a new sample that ticks while the output is high extends the pulse
  task automatic test_pps_overlap();
    longint unsigned first;
    longint unsigned second;
    longint unsigned tick_edge;
    int unsigned edges;
    reset_block(tm(TM_PPS_CTRL), 0);
    clear_causes();
    for (int unsigned after = 1; after <= 4; after++) begin
      edges = u_checks.pps_edges;
      write(tm(TM_PPS_FRAC), 32'hFFFF_FFFF);
      write(tm(TM_PPS_WIDTH), 3);
      first = u_checks.sample_now + 30;
      second = first + 12;
      write(tm(TM_PPS_LO), first[31:0]);
      write(tm(TM_PPS_HI), first[63:32]);
      write(tm(TM_PPS_CTRL), 1);

      // The armed command holds its own sample and fraction
      write(tm(TM_PPS_LO), second[31:0]);
      write(tm(TM_PPS_HI), second[63:32]);
      write(tm(TM_PPS_FRAC), 32'h5555_5555);
      wait_before(first, tick_edge);
      write_at(tick_edge + after, tm(TM_PPS_CTRL), 1);
      check(tm(TM_PPS_CTRL), 1, 1);
      wait_sample(second + 8);
      step(6);
      if (u_checks.pps_edges != edges + 2) begin
        fail($sformatf("command applied %0d cycles after the tick of an armed sample: %0d edges",
                       after, u_checks.pps_edges - edges));
      end
      check(tm(TM_PPS_RESIDUAL), u_checks.pps_residual);
      check(tm(TM_PPS_CTRL), 0, 1);
      $display("command applied %0d cycles after the tick of an armed sample: two edges", after);
    end

    // Extension: the second sample ticks inside the first pulse and ends later
    for (int unsigned depth = 4; depth <= 8; depth += 4) begin
      int unsigned extensions = u_checks.pps_extensions;
      edges = u_checks.pps_edges;
      write(tm(TM_PPS_FRAC), 0);
      write(tm(TM_PPS_WIDTH), 10);
      first = u_checks.sample_now + 30;
      second = first + depth;
      write(tm(TM_PPS_LO), first[31:0]);
      write(tm(TM_PPS_HI), first[63:32]);
      write(tm(TM_PPS_CTRL), 1);
      write(tm(TM_PPS_LO), second[31:0]);
      write(tm(TM_PPS_HI), second[63:32]);
      wait_sample(first);
      write(tm(TM_PPS_WIDTH), 12);
      write(tm(TM_PPS_CTRL), 1);
      if (u_checks.sample_now + 2 > second) begin
        fail("bench: second PPS command completed too late");
      end
      wait_sample(second + 16);
      step(6);
      if (u_checks.pps_edges != edges + 1 || u_checks.pps_extensions != extensions + 1) begin
        fail($sformatf("PPS sample ticking %0d samples into a pulse: %0d edges, %0d extensions",
                       depth, u_checks.pps_edges - edges,
                       u_checks.pps_extensions - extensions));
      end
      check(tm(TM_PPS_CTRL), 0, 1);
      $display("PPS sample ticking %0d samples into a pulse: one pulse to sample %0d", depth,
               second + 12);
    end
  endtask

  // A read placed so that it completes at complete_edge, as write_at
  task automatic read_at(input longint unsigned complete_edge,
                         input logic [APB_ADDR_W-1:0] address, output logic [31:0] value,
                         output logic error);
    int unsigned lead = address >= ADDR_TM ? 3 : 2;
    while (u_checks.edge_count + lead < complete_edge) begin
      step();
    end
    if (u_checks.edge_count + lead != complete_edge) begin
      fail($sformatf("bench: read for edge %0d started after edge %0d", complete_edge,
                     u_checks.edge_count));
    end
    apb(1'b0, address, '0, value, error);
  endtask

  // Edge at which the one enabled cause is set, from the first cycle with irq
  // high. It leaves the bench's step() alone, so it can run beside a transfer.
  task automatic watch_irq(input longint unsigned limit, output longint unsigned set_edge);
    set_edge = 0;
    while (u_checks.edge_count < limit) begin
      @(posedge clk);
      #1;
      if (irq === 1'b1) begin
        set_edge = u_checks.edge_count - 1;
        return;
      end
    end
  endtask

  function automatic void expect_set_edge(input string name, input longint unsigned set_edge,
                                          input longint unsigned expected);
    if (set_edge != expected) begin
      fail($sformatf("%s set at edge %0d, expected %0d", name, set_edge, expected));
    end else begin
      $display("%s set at edge %0d as expected", name, set_edge);
    end
  endfunction

  // Every edge of a tag is sampled at trigger, with the event FIFO full or empty
  task automatic tag_against_pop(input bit full, input longint offset);
    localparam logic [31:0] OVERFLOW = 32'(1) << IRQ_EVENT_OVERFLOW;
    logic [31:0] value;
    logic error;
    longint unsigned trigger;
    longint unsigned complete;
    longint unsigned set_edge;
    bit kept;
    int unsigned level;
    drain_events();
    if (full) begin
      repeat (EVENT_SLOTS) mark();
    end
    step(20);
    clear_causes();
    write(IRQ_ENABLE, OVERFLOW);
    trigger = u_checks.edge_count + 12;
    complete = trigger + 2 + longint'(offset);
    fork
      trigger_at(TRIGGER_EVENT, trigger);
      read_at(complete, tm(TM_EVENT_LO), value, error);
      watch_irq(trigger + 12, set_edge);
    join
    step(20);
    if (full) begin
      // A pop completing at or before the tag write makes room for it
      kept = offset <= 0;
      level = kept ? EVENT_SLOTS : EVENT_SLOTS - 1;
      check(tm(TM_EVENT_LEVEL), level, 32'hF);
      check(IRQ_STATUS, kept ? 0 : OVERFLOW, OVERFLOW);
      if (error) begin
        fail("EVENT_LO on a full FIFO got PSLVERR");
      end
      if (!kept) begin
        expect_set_edge("EVENT_OVERFLOW", set_edge, trigger + 3);
      end
      $display("tag written at edge %0d, pop completed at edge %0d of a full FIFO: tag %s",
               trigger + 2, complete, kept ? "kept" : "dropped");
    end else begin
      // A read sees the tag when its setup cycle ends at or after the tag write
      kept = complete >= trigger + 4;
      if (error == kept) begin
        fail($sformatf("EVENT_LO completed at edge %0d, tag written at edge %0d: PSLVERR %0d",
                       complete, trigger + 2, error));
      end
      check(tm(TM_EVENT_LEVEL), kept ? 0 : 1, 32'hF);
      $display("tag written at edge %0d, pop completed at edge %0d of an empty FIFO: %s",
               trigger + 2, complete, kept ? "that tag" : "PSLVERR");
    end
    write(IRQ_ENABLE, 0);
    drain_events();
  endtask

  // A MEAS_DATA pop completing at the tick edge of an epoch that needs its word,
  // or one edge later
  task automatic epoch_against_pop(input int unsigned late_by);
    localparam logic [31:0] DROPPED = 32'(1) << IRQ_MEAS_OVERFLOW;
    logic [31:0] level;
    logic [31:0] drops;
    logic [31:0] value;
    logic error;
    longint unsigned epoch;
    longint unsigned tick_edge;
    longint unsigned set_edge;
    int unsigned latched_before;
    bit kept = late_by == 0;

    // Fill to one word less than an epoch of room
    read(tm(TM_MEAS_LEVEL), level);
    while (FIFO_WORDS - int'(level[9:0]) >= EPOCH_WORDS) begin
      epoch = u_checks.sample_now + EPOCH_MARGIN + 8;
      arm_epoch(epoch, 0);
      wait_sample(epoch + 80);
      read(tm(TM_MEAS_LEVEL), level);
    end
    pop_words(int'(level[9:0]) - (FIFO_WORDS - EPOCH_WORDS + 1));
    check(tm(TM_MEAS_LEVEL), FIFO_WORDS - EPOCH_WORDS + 1, 32'h3FF);
    read(tm(TM_MEAS_DROPS), drops);
    clear_causes();
    write(IRQ_ENABLE, DROPPED);

    latched_before = u_checks.epoch_sequence;
    epoch = u_checks.sample_now + EPOCH_MARGIN + 8;
    arm_epoch(epoch, 0);
    wait_before(epoch, tick_edge);
    fork
      read_at(tick_edge + late_by, tm(TM_MEAS_DATA), value, error);
      watch_irq(tick_edge + 12, set_edge);
    join
    if (kept) begin
      check(IRQ_STATUS, 0, DROPPED);
    end else begin
      expect_set_edge("MEAS_OVERFLOW", set_edge, tick_edge + 2);
    end
    wait_sample(epoch + 80);
    if (u_checks.epoch_sequence != latched_before + 1) begin
      fail("bench: epoch not latched");
    end
    check(tm(TM_MEAS_DROPS), drops + (kept ? 0 : 1));
    check(tm(TM_MEAS_LEVEL), kept ? FIFO_WORDS : FIFO_WORDS - EPOCH_WORDS, 32'h3FF);
    $display("MEAS_DATA pop completed %0d edges after the tick of an epoch that needs its word: epoch %s",
             late_by, kept ? "kept" : "dropped");
    write(IRQ_ENABLE, 0);
  endtask

  // Requests that complete at the tick edge of the sample they act on, and the
  // setting edges of the time unit's interrupt causes
  task automatic test_meets();
    localparam logic [31:0] FIRED = 32'(1) << IRQ_PPS_FIRED;
    longint unsigned first;
    longint unsigned second;
    longint unsigned tick_edge;
    longint unsigned set_edge;
    int unsigned edges;
    int unsigned number;
    reset_block(tm(TM_PPS_CTRL), 0);
    clear_causes();

    // PPS_CTRL.ARM completed at the tick edge of the armed sample replaces it
    write(tm(TM_PPS_FRAC), 0);
    write(tm(TM_PPS_WIDTH), 2);
    edges = u_checks.pps_edges;
    first = u_checks.sample_now + 30;
    write(tm(TM_PPS_LO), first[31:0]);
    write(tm(TM_PPS_HI), first[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    second = first + 6;
    write(tm(TM_PPS_LO), second[31:0]);
    wait_before(first, tick_edge);
    write_at(tick_edge, tm(TM_PPS_CTRL), 1);
    check(tm(TM_PPS_CTRL), 1, 1);
    wait_sample(second + 8);
    if (u_checks.pps_edges != edges + 1 || u_checks.pps_rise < tick_edge + 18) begin
      fail($sformatf("PPS command completed at the tick edge of the armed sample: %0d edges",
                     u_checks.pps_edges - edges));
    end else begin
      $display("PPS command completed at the tick edge of sample %0d replaced it", first);
    end

    // A late command at that edge is refused, so the armed edge goes ahead
    write(IRQ_ENABLE, 32'(1) << IRQ_PPS_LATE);
    edges = u_checks.pps_edges;
    first = u_checks.sample_now + 30;
    write(tm(TM_PPS_LO), first[31:0]);
    write(tm(TM_PPS_HI), first[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    clear_causes();
    wait_before(first, tick_edge);
    fork
      write_at(tick_edge, tm(TM_PPS_CTRL), 1);
      watch_irq(tick_edge + 12, set_edge);
    join
    expect_set_edge("PPS_LATE", set_edge, tick_edge + 1);
    wait_sample(first + 8);
    if (u_checks.pps_edges != edges + 1) begin
      fail("late PPS command at the tick edge removed the armed edge");
    end

    // PPS_FIRED is set at the edge after the rise
    write(IRQ_ENABLE, FIRED);
    clear_causes();
    first = u_checks.sample_now + 20;
    write(tm(TM_PPS_FRAC), 32'hAAAA_AAAB);
    write(tm(TM_PPS_LO), first[31:0]);
    write(tm(TM_PPS_HI), first[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    wait_before(first, tick_edge);
    watch_irq(tick_edge + 12, set_edge);
    expect_set_edge("PPS_FIRED", set_edge, tick_edge + 1 + 3 + 1);
    wait_sample(first + 6);

    // A new sample inside a high pulse with an earlier end: the pulse ends with
    // the new command, and the extension neither sets PPS_FIRED nor writes PPS_RESIDUAL
    write(tm(TM_PPS_FRAC), 32'h5555_5556);
    write(tm(TM_PPS_WIDTH), 16);
    first = u_checks.sample_now + 30;
    second = first + 8;
    write(tm(TM_PPS_LO), first[31:0]);
    write(tm(TM_PPS_HI), first[63:32]);
    write(tm(TM_PPS_CTRL), 1);
    write(tm(TM_PPS_LO), second[31:0]);
    write(tm(TM_PPS_HI), second[63:32]);
    edges = u_checks.pps_edges;
    number = u_checks.pps_extensions;
    wait_sample(first);
    write(tm(TM_PPS_WIDTH), 2);
    write(tm(TM_PPS_FRAC), 32'hAAAA_AAAB);
    write(tm(TM_PPS_CTRL), 1);
    if (u_checks.sample_now + 2 > second) begin
      fail("bench: extending PPS command completed too late");
    end
    check(IRQ_STATUS, FIRED, FIRED);
    clear_causes();
    wait_sample(second + 2);
    if (pps_out !== 1'b1) begin
      fail("pps_out low before the tick of the new end");
    end
    wait_sample(second + 3);
    step(2);
    if (pps_out !== 1'b0) begin
      fail("pps_out still high after the new end");
    end
    if (u_checks.pps_edges != edges + 1 || u_checks.pps_extensions != number + 1) begin
      fail($sformatf("shortening PPS command: %0d edges, %0d extensions",
                     u_checks.pps_edges - edges, u_checks.pps_extensions - number));
    end
    check(IRQ_STATUS, 0, FIRED);
    check(tm(TM_PPS_RESIDUAL), 32'hFFFF_FFFE);
    write(IRQ_ENABLE, 0);
    write(tm(TM_PPS_WIDTH), 1);
    write(tm(TM_PPS_FRAC), 0);

    // EPOCH_CTRL at the tick edge of the scheduled epoch: STOP and a new ARM
    // come first, so that epoch is not latched; one edge later it is
    for (int unsigned kind = 0; kind < 3; kind++) begin
      longint unsigned moved;
      number = u_checks.epoch_sequence;
      first = u_checks.sample_now + EPOCH_MARGIN + 20;
      moved = first + EPOCH_MARGIN + 4;
      arm_epoch(first, 0);
      if (kind == 1) begin
        write(tm(TM_EPOCH_LO), moved[31:0]);
        write(tm(TM_EPOCH_HI), moved[63:32]);
      end
      wait_before(first, tick_edge);
      write_at(tick_edge + (kind == 2 ? 1 : 0), tm(TM_EPOCH_CTRL), kind == 1 ? 1 : 2);
      wait_sample(first + 80);
      if (u_checks.epoch_sequence != number + (kind == 2 ? 1 : 0)) begin
        fail($sformatf("EPOCH_CTRL %s at the tick edge of the epoch plus %0d: %0d epochs",
                       kind == 1 ? "ARM" : "STOP", kind == 2 ? 1 : 0,
                       u_checks.epoch_sequence - number));
      end
      if (kind == 1) begin
        wait_sample(moved + 80);
        if (u_checks.epoch_sequence != number + 1) begin
          fail("epoch moved at the tick edge not latched at its new sample");
        end
      end
      if (u_checks.epoch_sequence != number) begin
        pop_words(EPOCH_WORDS);
      end
      check(tm(TM_EPOCH_CTRL), 0, 1);
    end
    $display("EPOCH_CTRL at the tick edge of its epoch: ARM and STOP act first");

    // EPOCH_LATE at the edge after the write
    write(IRQ_ENABLE, 32'(1) << IRQ_EPOCH_LATE);
    clear_causes();
    first = u_checks.sample_now + 10;
    write(tm(TM_EPOCH_LO), first[31:0]);
    write(tm(TM_EPOCH_HI), first[63:32]);
    fork
      write(tm(TM_EPOCH_CTRL), 1);
      watch_irq(u_checks.edge_count + 16, set_edge);
    join
    expect_set_edge("EPOCH_LATE", set_edge, u_checks.write_edge + 1);
    write(IRQ_ENABLE, 0);

    // Tags against pops of a full and of an empty event FIFO
    u_checks.event_settle_guard = 1'b0;
    for (longint offset = -1; offset <= 2; offset++) begin
      tag_against_pop(1'b1, offset);
    end
    for (longint offset = 0; offset <= 3; offset++) begin
      tag_against_pop(1'b0, offset);
    end
    u_checks.event_settle_guard = 1'b1;

    // An epoch that needs the word of a pop at its tick edge
    epoch_against_pop(0);
    epoch_against_pop(1);
    pop_words(FIFO_WORDS - EPOCH_WORDS);

    meas_ready_edge();
    acq_queue_full_edge();
    clear_causes();
    step(100);
  endtask

  // MEAS_READY is set at the edge after the one that makes the epoch visible.
  // The collection time of idle channels is fixed, so it is measured once and
  // MEAS_LEVEL reads are then placed around the visible edge.
  task automatic meas_ready_edge();
    localparam logic [31:0] READY = 32'(1) << IRQ_MEAS_READY;
    longint unsigned latency = 0;
    write(IRQ_ENABLE, READY);
    for (int trial = -1; trial <= 2; trial++) begin
      longint unsigned epoch;
      longint unsigned tick_edge;
      longint unsigned set_edge;
      logic [31:0] level;
      logic error;
      clear_causes();
      epoch = u_checks.sample_now + EPOCH_MARGIN + 8;
      arm_epoch(epoch, 0);
      wait_before(epoch, tick_edge);
      if (trial < 0) begin
        watch_irq(tick_edge + 300, set_edge);
        latency = set_edge - tick_edge;
        $display("MEAS_READY set %0d edges after the tick of the epoch sample", latency);
      end else begin
        read_at(tick_edge + latency + longint'(trial), tm(TM_MEAS_LEVEL), level, error);
        if (level[9:0] != (trial >= 1 ? EPOCH_WORDS : 0)) begin
          fail($sformatf("MEAS_LEVEL %0d read at edge %0d, MEAS_READY at edge %0d", level[9:0],
                         tick_edge + latency + longint'(trial), tick_edge + latency));
        end
      end
      wait_sample(epoch + 80);
      pop_words(EPOCH_WORDS);
    end
    write(IRQ_ENABLE, 0);
  endtask

  // ACQ_QUEUE_FULL is set at the edge before the one that completes the refused PUSH
  task automatic acq_queue_full_edge();
    localparam logic [31:0] QUEUE_FULL = 32'(1) << IRQ_ACQ_QUEUE_FULL;
    logic [31:0] unused;
    logic error;
    longint unsigned set_edge;
    int unsigned pushes = 0;
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_JOB_CODE), 32'h000A_03FF);
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_JOB_TAPS), 32'h03A6_0204);
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_JOB_INIT), 32'h03FF_03FF);
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_JOB_BINS), 1);
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_JOB_HYP), 32'h0001_0000);
    clear_causes();
    write(IRQ_ENABLE, QUEUE_FULL);
    do begin
      fork
        apb(1'b1, ADDR_ACQ + APB_ADDR_W'(ACQ_CMD), 1, unused, error);
        watch_irq(u_checks.edge_count + 12, set_edge);
      join
      pushes++;
    end while (!error && pushes < 8);
    if (!error) begin
      fail("bench: the acquisition job queue never filled");
    end else begin
      expect_set_edge("ACQ_QUEUE_FULL", set_edge, u_checks.edge_count - 1);
    end
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_CMD), 2);
    step(20);
    write(ADDR_ACQ + APB_ADDR_W'(ACQ_CMD), 4);
    write(IRQ_ENABLE, 0);
  endtask

  // A CODE_CLEAR of CODE_ECC_SINGLE swept across the edge at which a scrub read
  // counts a single-bit error. The clear acts at the edge before its own
  // completing edge, and on the error's edge it clears first and then counts.
  task automatic test_code_clear();
    localparam logic [APB_ADDR_W-1:0] CODE_BASE = ADDR_CODE_CTRL;
    localparam logic [31:0] SINGLE = 32'(1) << IRQ_ECC_SINGLE;
    localparam int unsigned INTERVAL = 40;
    localparam int unsigned READY_WAIT = 4_200;
    logic [31:0] value;
    longint unsigned scrub_edge;
    longint unsigned error_edge;
    longint unsigned distance;
    reset_block(CODE_BASE + APB_ADDR_W'(CODE_STATUS), 0);
    step(READY_WAIT);
    check(CODE_BASE + APB_ADDR_W'(CODE_STATUS), 1, 1);
    write(IRQ_ENABLE, SINGLE);

    // Distance from the CODE_SCRUB write to the count, on a trial with no clear
    for (int trial = -3; trial <= 2; trial++) begin
      longint unsigned clear_edge;
      bit counted;
      read(CODE_BASE + APB_ADDR_W'(CODE_SCRUB_ADDR), value);
      u_dut.g_band[0].u_band.u_code.u_sram.u_array.g_flops.memory[value[11:0]][5] ^= 1'b1;
      clear_causes();
      write(CODE_BASE + APB_ADDR_W'(CODE_SCRUB), INTERVAL);
      scrub_edge = u_checks.edge_count;
      if (trial == -3) begin
        watch_irq(scrub_edge + INTERVAL + 40, error_edge);
        write(CODE_BASE + APB_ADDR_W'(CODE_SCRUB), 0);
        if (error_edge == 0) begin
          fail("no single-bit error counted by the scrubber");
          return;
        end
        distance = error_edge - scrub_edge;
        $display("scrub read counts its error %0d edges after the CODE_SCRUB write", distance);
        check(CODE_BASE + APB_ADDR_W'(CODE_ECC_SINGLE), 1);
        continue;
      end

      // The clear acts at clear_edge - 1, trial edges from the error
      error_edge = scrub_edge + distance;
      clear_edge = error_edge + 1 + longint'(trial);
      fork
        write_at(clear_edge, CODE_BASE + APB_ADDR_W'(CODE_CLEAR), 1);
        watch_irq(error_edge + 8, scrub_edge);
      join
      write(CODE_BASE + APB_ADDR_W'(CODE_SCRUB), 0);
      if (scrub_edge != error_edge) begin
        fail($sformatf("error counted at edge %0d, expected %0d", scrub_edge, error_edge));
      end
      counted = trial <= 0;
      check(CODE_BASE + APB_ADDR_W'(CODE_ECC_SINGLE), counted ? 1 : 0);
      $display("CODE_CLEAR acting %0d edges from the error: count %0d", trial, counted);
    end
    write(IRQ_ENABLE, 0);
    clear_causes();
  endtask

  // EVENT_LO pops with their setup cycle swept across the arrival of a new tag,
  // one older tag held. The pop returns the older tag and the new one stays.
  task automatic test_event_pop();
    logic [31:0] unused;
    reset_block(tm(TM_EVENT_LEVEL), 0);
    clear_causes();
    u_checks.event_settle_guard = 1'b0;
    for (int offset = -4; offset <= 28; offset++) begin
      longint unsigned base;
      mark();
      step(20);
      check(tm(TM_EVENT_LEVEL), 1, 32'hF);
      base = u_checks.edge_count + 8;
      fork
        begin
          while (u_checks.edge_count + 1 < base) begin
            step();
          end
          event_in = 1'b1;
          step();
          event_in = 1'b0;
        end
        begin
          while (u_checks.edge_count < base + longint'(offset)) begin
            step();
          end
          read(tm(TM_EVENT_LO), unused);
        end
      join
      step(20);
      check(tm(TM_EVENT_LEVEL), 1, 32'hF);
      read(tm(TM_EVENT_LO), unused);
      read(tm(TM_EVENT_HI), unused);
      read(tm(TM_EVENT_PHASE), unused);
      check(tm(TM_EVENT_LEVEL), 0, 32'hF);
    end
    check(IRQ_STATUS, 32'(1) << IRQ_EVENT, (32'(1) << IRQ_EVENT) | (32'(1) << IRQ_EVENT_OVERFLOW));
    u_checks.event_settle_guard = 1'b1;
    $display("%0d pops swept across a tag, %0d tags", 33, u_checks.event_tags);
  endtask

  // TIME_LO read with its setup cycle on the current edge, then TIME_HI and STATUS
  task automatic time_at_edge();
    longint unsigned sample = u_checks.sample_now;
    int unsigned phase = u_checks.phase_now;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    read(APB_ADDR_W'(REG_TIME_LO), low);
    read(APB_ADDR_W'(REG_TIME_HI), high);
    read(APB_ADDR_W'(REG_STATUS), status);
    if ({high, low} !== sample || status[3:0] !== 4'(phase)) begin
      fail($sformatf("TIME %0d STATUS %0d read in a cycle of sample %0d phase %0d", {high, low},
                     status[3:0], sample, phase));
    end
  endtask

  // Time reads against the tick, at every phase and across the rollover of the low word
  task automatic time_sweep(input int unsigned samples);
    for (int round = 0; round < samples; round++) begin
      for (int unsigned phase = 0; phase < 3; phase++) begin
        wait_phase(phase);
        time_at_edge();
      end
    end
  endtask

  task automatic test_time_read();
    localparam longint unsigned ROLLOVERS[2] = '{64'h0000_0001_0000_0000, 64'h0000_0002_0000_0000};
    reset_block(APB_ADDR_W'(REG_TIME_LO), 0);
    time_sweep(4);

    // Phases 3 to 15 and saturated, in a long gap between ticks
    for (int unsigned phase = 0; phase <= 20; phase++) begin
      longint unsigned sample = u_checks.sample_now + 3;
      spacing_after[sample] = 22;
      wait_sample(sample);
      while (u_checks.edge_count - u_checks.last_tick != phase) begin
        step();
      end
      time_at_edge();
    end

    // A TIME_LO setup on the tick of the first sample of a new low word and
    // on the samples around it, at every phase
    for (int unsigned phase = 0; phase < 3; phase++) begin
      foreach (ROLLOVERS[index]) begin
        reset_block(APB_ADDR_W'(REG_TIME_LO), 0, ROLLOVERS[index] - 16);
        for (longint offset = -3; offset <= 3; offset += 3) begin
          wait_sample(ROLLOVERS[index] + offset);
          step(phase);
          time_at_edge();
        end
      end
    end
    time_sweep(4);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      $fatal(1, "no +test given");
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    step(2);
    case (name)
      "pps": test_pps();
      "events": test_events();
      "epochs": test_epochs();
      "pps_tick": test_pps_tick();
      "epochs_tick": test_epochs_tick();
      "irq_clear": test_irq_clear();
      "event_pop": test_event_pop();
      "time_read": test_time_read();
      "pps_overlap": test_pps_overlap();
      "meets": test_meets();
      "code_clear": test_code_clear();
      default: $fatal(1, "unknown test %s", name);
    endcase
    step(20);
    $display("%0d cycles", cycle);
    if (errors == 0 && u_checks.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors + u_checks.errors);
    end
    $finish;
  end

endmodule
