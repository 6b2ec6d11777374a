// =============================================================================
// tb_tm.sv : unit testbench of the time and measurement unit
// =============================================================================

module tb_tm;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int NUM_BANDS = 2;
  localparam int NUM_CHANNELS = CHANNELS;
  localparam int RECORDS = NUM_BANDS * NUM_CHANNELS;
  localparam int EPOCH_WORDS = HEADER_WORDS + LATCH_WORDS * RECORDS;
  localparam int FIFO_WORDS = 512;
  localparam int EVENT_DEPTH = 8;
  localparam int COLLECT_LIMIT = 200;
  localparam int CYCLE_LIMIT = 400_000;
  localparam longint unsigned ROLLOVER = 64'h1_0000_0000;
  localparam int HOLD_GAP = 12;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CYCLE_LIMIT) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================
  // The sample count starts at time_origin at each reset, so the low-word
  // rollover is reached in a few hundred cycles. Gaps between ticks are
  // three cycles, or random when irregular is set, long_gap cycles after
  // the tick of long_gap_sample and HOLD_GAP cycles after hold_sample.
  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();

  longint unsigned time_origin = 64'd1000;
  bit irregular = 1'b0;
  longint unsigned long_gap_sample = '1;
  int unsigned long_gap = 3;
  longint unsigned hold_sample = '1;
  int unsigned wait_cycles = 3;

  function automatic int unsigned pick_gap(longint unsigned sample);
    if (sample == long_gap_sample) begin
      return long_gap;
    end
    if (sample == hold_sample) begin
      return HOLD_GAP;
    end
    if (!irregular) begin
      return 3;
    end
    return ($urandom_range(9) == 0) ? 3 + $urandom_range(12) : 3 + $urandom_range(2);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      time_bus.tick  <= 1'b0;
      time_bus.t_now <= time_origin;
      time_bus.phase <= '0;
      wait_cycles = 3;
    end else if (wait_cycles == 1) begin
      time_bus.tick  <= 1'b1;
      time_bus.t_now <= time_bus.t_now + 1;
      time_bus.phase <= '0;
      wait_cycles = pick_gap(time_bus.t_now + 1);
    end else begin
      time_bus.tick  <= 1'b0;
      time_bus.phase <= (time_bus.phase == 4'd15) ? 4'd15 : time_bus.phase + 4'd1;
      wait_cycles--;
    end
  end

  assign time_bus.sample_i = '0;
  assign time_bus.sample_q = '0;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  dwk_latch_if #(.NUM_BANDS(NUM_BANDS)) latch_bus ();
  dwk_bus_if #(.PORTS(1)) regs ();

  logic event_in = 1'b0;
  logic pps_out;
  logic epoch_out;
  logic epoch_late;
  logic meas_ready;
  logic meas_overflow;
  logic pps_late;
  logic pps_fired;
  logic event_tagged;
  logic event_overflow;

  dwk_tm #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_in       (time_bus),
      .latch         (latch_bus),
      .regs          (regs),
      .event_in      (event_in),
      .pps_out       (pps_out),
      .epoch_out     (epoch_out),
      .epoch_late    (epoch_late),
      .meas_ready    (meas_ready),
      .meas_overflow (meas_overflow),
      .pps_late      (pps_late),
      .pps_fired     (pps_fired),
      .event_tagged  (event_tagged),
      .event_overflow(event_overflow)
  );

  // ===========================================================================
  // Band latch responder
  // ===========================================================================
  // Each band copies fresh values into its latch registers at the edge after
  // the epoch strobe, and answers a read with a register one cycle later.
  // Between reads rd_data carries noise.
  logic [31:0] latch_word[NUM_BANDS][NUM_CHANNELS][LATCH_WORDS];
  logic [31:0] fresh_word[NUM_BANDS][NUM_CHANNELS][LATCH_WORDS];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (latch_bus.rd_req) begin
        latch_bus.rd_data[b] <= latch_word[b][latch_bus.rd_channel][latch_bus.rd_word];
      end else begin
        latch_bus.rd_data[b] <= $urandom;
      end
    end
    if (!rst_n) begin
      new_words();
    end else if (latch_bus.epoch) begin
      latch_word <= fresh_word;
      new_words();
    end
  end

  // The words of the next epoch are drawn ahead, so the scoreboard reads
  // them at the epoch edge without a race.
  task automatic new_words();
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int w = 0; w < LATCH_WORDS; w++) begin
          fresh_word[b][c][w] <= (w == LATCH_STATUS) ? $urandom & 32'h0000_0033 : $urandom;
        end
      end
    end
  endtask


  // ===========================================================================
  // Register bus driver
  // ===========================================================================
  logic req = 1'b0;
  logic write = 1'b0;
  logic [APB_ADDR_W-1:0] addr = '0;
  logic [31:0] wdata = '0;
  logic [3:0] strb = '0;

  assign regs.req[0] = req;
  assign regs.write  = write;
  assign regs.addr   = addr;
  assign regs.wdata  = wdata;
  assign regs.strb   = strb;

  int unsigned accesses = 0;
  int unsigned ack_latency = 1;
  logic [31:0] reply;
  bit reply_err;

  // PPS fractions: zero, 1/3, 2/3 plus one LSB and the largest
  localparam logic [31:0] FRACTIONS[4] = '{32'h0, 32'h5555_5555, 32'hAAAA_AAAB, 32'hFFFF_FFFF};

  // Stimulus is driven 1 ns after an edge and sampled at the edge. The
  // request drops after the edge that samples the answer and stays low for
  // one cycle, as in the register unit. Tasks are entered at an edge.
  task automatic bus_access(input bit is_write, input logic [11:0] offset, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [31:0] rdata, output bit err);
    int unsigned request_cycle;
    request_cycle = cycle;
    #1;
    req   = 1'b1;
    write = is_write;
    addr  = ADDR_TM | APB_ADDR_W'(offset);
    wdata = data;
    strb  = is_write ? strobes : 4'h0;
    do begin
      @(posedge clk);
    end while (!regs.ack[0]);
    rdata       = regs.rdata[0];
    err         = regs.err[0];
    ack_latency = cycle - request_cycle - 1;
    #1 req = 1'b0;
    @(posedge clk);
    accesses++;
  endtask

  task automatic write_reg(input logic [11:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, offset, data, 4'hF, rdata, err);
  endtask

  task automatic read_reg(input logic [11:0] offset, output logic [31:0] data);
    bit err;
    bus_access(1'b0, offset, '0, 4'h0, data, err);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    longint unsigned t;
    logic [3:0]      phase;
  } tag_t;

  // Registers
  logic [31:0] m_epoch_low, m_epoch_high, m_epoch_period;
  logic [31:0] m_pps_low, m_pps_high, m_pps_fraction, m_pps_width;
  logic [31:0] m_event_high;
  logic [3:0] m_event_phase;

  // Epoch scheduler
  bit m_epoch_active;
  longint unsigned m_epoch_next;
  logic [31:0] m_epoch_sequence;
  bit m_epoch_late_due;
  bit m_epoch_out_due;

  // Measurement FIFO
  logic [31:0] m_visible[$];
  logic [31:0] m_collecting[$];
  bit m_collection_open;
  int unsigned m_collection_start;
  logic [31:0] m_drops;
  bit m_overflow_due;

  // PPS
  bit m_pps_armed;
  longint unsigned m_pps_sample;
  int unsigned m_pps_cycles;
  logic [31:0] m_pps_residual_command;
  logic [31:0] m_pps_residual;
  bit m_pps_late_due;
  bit m_pulse;
  longint unsigned m_rise_cycle;
  longint unsigned m_fired_cycle;
  longint unsigned m_fall_sample;
  bit m_fall_known;
  longint unsigned m_fall_cycle;
  logic [31:0] m_pulse_residual;

  // Events
  tag_t m_events[$];
  bit m_event_last_in;
  bit m_event_waiting[2];
  tag_t m_event_waiting_tag[2];
  bit m_event_tagged_due;
  bit m_event_overflow_due;

  // t of the last command
  longint unsigned m_command_t;

  // Access in flight
  bit m_busy;
  logic [31:0] m_expected_data;
  bit m_expected_err;

  // Counters for the summary
  int unsigned epochs_seen = 0;
  int unsigned epochs_collected = 0;
  int unsigned epochs_dropped = 0;
  int unsigned epoch_late_count = 0;
  int unsigned pps_edges = 0;
  int unsigned pps_late_count = 0;
  int unsigned pps_gap_edges = 0;
  int unsigned pps_extended = 0;
  int unsigned tags_stored = 0;
  int unsigned tags_dropped = 0;
  int unsigned tags_on_pop = 0;
  bit event_popped;
  int unsigned words_popped = 0;
  int unsigned pops_in_collection = 0;
  int unsigned empty_pops = 0;
  int unsigned period_refusals = 0;
  int unsigned busy_resets = 0;
  int unsigned first_cycle_accesses = 0;
  int unsigned collect_cycles_max = 0;
  int unsigned pps_cases_seen[4];

  function automatic void model_reset();
    m_epoch_low = '0;
    m_epoch_high = '0;
    m_epoch_period = '0;
    m_pps_low = '0;
    m_pps_high = '0;
    m_pps_fraction = '0;
    m_pps_width = '0;
    m_event_high = '0;
    m_event_phase = '0;
    m_epoch_active = 1'b0;
    m_epoch_next = '0;
    m_epoch_sequence = '0;
    m_epoch_late_due = 1'b0;
    m_epoch_out_due = 1'b0;
    m_visible.delete();
    m_collecting.delete();
    m_collection_open = 1'b0;
    m_drops = '0;
    m_overflow_due = 1'b0;
    m_pps_armed = 1'b0;
    m_pps_late_due = 1'b0;
    m_pps_residual = '0;
    m_pulse = 1'b0;
    m_fall_known = 1'b0;
    m_events.delete();
    m_event_last_in = 1'b1;
    m_event_waiting = '{1'b0, 1'b0};
    m_event_tagged_due = 1'b0;
    m_event_overflow_due = 1'b0;
    m_busy = 1'b0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] stored, logic [31:0] data,
                                        logic [3:0] strobes);
    logic [31:0] mask;
    mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    return (stored & ~mask) | (data & mask);
  endfunction

  // c = ceil(3f / 2^32) and the residual c * 2^32 - 3f
  function automatic int unsigned pps_cycles(logic [31:0] fraction);
    longint unsigned three_f;
    three_f = 3 * longint'(fraction);
    return int'((three_f + 64'hFFFF_FFFF) >> 32);
  endfunction

  function automatic logic [31:0] pps_residual(logic [31:0] fraction);
    longint unsigned three_f;
    three_f = 3 * longint'(fraction);
    return 32'((longint'(pps_cycles(fraction)) << 32) - three_f);
  endfunction

  function automatic void expected_read(logic [11:0] offset, output logic [31:0] value,
                                        output bit err);
    value = '0;
    err   = 1'b0;
    case (offset)
      TM_EPOCH_LO:     value = m_epoch_low;
      TM_EPOCH_HI:     value = m_epoch_high;
      TM_EPOCH_PERIOD: value = m_epoch_period;
      TM_EPOCH_CTRL:   value = 32'(m_epoch_active);
      TM_EPOCH_SEQ:    value = m_epoch_sequence;
      TM_MEAS_DATA: begin
        if (m_visible.size() == 0) begin
          err = 1'b1;
        end else begin
          value = m_visible[0];
        end
      end
      TM_MEAS_LEVEL:   value = m_visible.size();
      TM_MEAS_DROPS:   value = m_drops;
      TM_PPS_LO:       value = m_pps_low;
      TM_PPS_HI:       value = m_pps_high;
      TM_PPS_FRAC:     value = m_pps_fraction;
      TM_PPS_WIDTH:    value = (m_pps_width == 0) ? 1 : m_pps_width;
      TM_PPS_CTRL:     value = 32'(m_pps_armed);
      TM_PPS_RESIDUAL: value = m_pps_residual;
      TM_EVENT_LO: begin
        if (m_events.size() == 0) begin
          err = 1'b1;
        end else begin
          value = m_events[0].t[31:0];
        end
      end
      TM_EVENT_HI:     value = m_event_high;
      TM_EVENT_PHASE:  value = 32'(m_event_phase);
      TM_EVENT_LEVEL:  value = m_events.size();
      default:         err = 1'b1;
    endcase
  endfunction

  function automatic bit expected_write_err(logic [11:0] offset, logic [31:0] data,
                                            logic [3:0] strobes);
    logic [31:0] period;
    case (offset)
      TM_EPOCH_LO, TM_EPOCH_HI, TM_PPS_LO, TM_PPS_HI, TM_PPS_FRAC, TM_PPS_WIDTH: return 1'b0;
      TM_EPOCH_PERIOD: begin
        period = merge(m_epoch_period, data, strobes);
        return period != 0 && period < EPOCH_PERIOD_MIN;
      end
      TM_EPOCH_CTRL, TM_PPS_CTRL: return strobes != 4'hF;
      TM_EPOCH_SEQ, TM_MEAS_DATA, TM_MEAS_LEVEL, TM_MEAS_DROPS, TM_PPS_RESIDUAL,
      TM_EVENT_LO, TM_EVENT_HI, TM_EVENT_PHASE, TM_EVENT_LEVEL:
      return 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  // Words of one epoch as the bands latched them
  function automatic void queue_epoch(longint unsigned sample, logic [15:0] sequence_number);
    m_collecting.delete();
    m_collecting.push_back({sequence_number, 8'(RECORDS), HEADER_MARK});
    m_collecting.push_back(sample[31:0]);
    m_collecting.push_back(sample[63:32]);
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int w = 0; w < LATCH_WORDS; w++) begin
          if (w == LATCH_STATUS) begin
            m_collecting.push_back(
                fresh_word[b][c][w] | {sequence_number, 3'b000, 1'(b), 4'(c), 8'h00});
          end else begin
            m_collecting.push_back(fresh_word[b][c][w]);
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Every check samples the values of the cycle that ends at this edge. The
  // steps follow the design: flags raised at the start of the cycle, then
  // reads and decisions made on the state of the cycle, then the updates
  // that land at this edge.
  logic [11:0] bus_offset;
  longint unsigned t_cycle;
  bit in_reset = 1'b0;

  assign bus_offset = regs.addr[11:0];

  always @(posedge clk) begin
    bit complete;
    logic [31:0] width_cycle;

    event_popped = 1'b0;
    t_cycle = time_bus.t_now;
    width_cycle = m_pps_width;

    if (!rst_n) begin
      if (in_reset && (pps_out !== 1'b0 || epoch_out !== 1'b0 || regs.ack[0] !== 1'b0)) begin
        fail("outputs not low in reset");
      end
      if (!in_reset && (m_collection_open || m_visible.size() != 0)) begin
        busy_resets++;
      end
      model_reset();
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;

      // Pulses due from the previous edge
      if (epoch_late !== m_epoch_late_due) fail("epoch_late mismatch");
      if (pps_late !== m_pps_late_due) fail("pps_late mismatch");
      if (meas_overflow !== m_overflow_due) fail("meas_overflow mismatch");
      if (event_tagged !== m_event_tagged_due) fail("event_tagged mismatch");
      if (event_overflow !== m_event_overflow_due) fail("event_overflow mismatch");
      if (epoch_out !== m_epoch_out_due) fail("epoch_out mismatch");
      m_epoch_late_due     = 1'b0;
      m_pps_late_due       = 1'b0;
      m_overflow_due       = 1'b0;
      m_event_tagged_due   = 1'b0;
      m_event_overflow_due = 1'b0;

      // Epoch made visible at the start of this cycle
      if (meas_ready) begin
        if (!m_collection_open) begin
          fail("meas_ready without an epoch in collection");
        end else begin
          if (cycle - m_collection_start > COLLECT_LIMIT) begin
            fail($sformatf("collection took %0d cycles", cycle - m_collection_start));
          end
          if (cycle - m_collection_start > collect_cycles_max) begin
            collect_cycles_max = cycle - m_collection_start;
          end
          foreach (m_collecting[i]) m_visible.push_back(m_collecting[i]);
          m_collection_open = 1'b0;
          epochs_collected++;
        end
      end

      // Expected answer, from the state of the first cycle of a request
      if (req && !m_busy) begin
        if (write) begin
          m_expected_err  = expected_write_err(bus_offset, wdata, strb);
          m_expected_data = '0;
        end else begin
          expected_read(bus_offset, m_expected_data, m_expected_err);
        end
        m_busy = 1'b1;
      end

      // Epoch decision on the level of this cycle, before its pop
      check_epoch();

      // Answer, with writes, pops and commands at this edge
      if (regs.ack[0] && !req) begin
        fail("ack without a request");
      end
      complete = req && regs.ack[0];
      if (complete) begin
        m_busy = 1'b0;
        if (regs.err[0] !== m_expected_err) begin
          fail($sformatf(
               "offset %03h %s: err %0b, expected %0b",
               bus_offset,
               write ? "write" : "read",
               regs.err[0],
               m_expected_err
               ));
        end
        if (!write && regs.rdata[0] !== m_expected_data) begin
          fail($sformatf(
               "offset %03h read: %08h, expected %08h", bus_offset, regs.rdata[0], m_expected_data
               ));
        end
        if (write && !m_expected_err) begin
          apply_write(bus_offset, wdata, strb);
        end
        if (!write && bus_offset == TM_MEAS_DATA) begin
          if (m_expected_err) begin
            empty_pops++;
          end else begin
            void'(m_visible.pop_front());
            words_popped++;
            if (m_collection_open) pops_in_collection++;
          end
        end
        if (!write && !m_expected_err && bus_offset == TM_EVENT_LO) begin
          event_popped  = m_events.size() == EVENT_DEPTH;
          m_event_high  = m_events[0].t[63:32];
          m_event_phase = m_events[0].phase;
          void'(m_events.pop_front());
        end
        if (write && m_expected_err && bus_offset == TM_EPOCH_PERIOD) begin
          period_refusals++;
        end
      end

      // A tag takes the slot of a pop in the same cycle
      check_events();
      check_pps(complete && write && !m_expected_err && bus_offset == TM_PPS_CTRL && wdata[0],
                width_cycle);
    end
  end

  // Register writes and commands that complete at this edge, with t of this cycle
  function automatic void apply_write(logic [11:0] offset, logic [31:0] data, logic [3:0] strobes);
    longint unsigned scheduled;
    case (offset)
      TM_EPOCH_LO:     m_epoch_low = merge(m_epoch_low, data, strobes);
      TM_EPOCH_HI:     m_epoch_high = merge(m_epoch_high, data, strobes);
      TM_EPOCH_PERIOD: m_epoch_period = merge(m_epoch_period, data, strobes);
      TM_PPS_LO:       m_pps_low = merge(m_pps_low, data, strobes);
      TM_PPS_HI:       m_pps_high = merge(m_pps_high, data, strobes);
      TM_PPS_FRAC:     m_pps_fraction = merge(m_pps_fraction, data, strobes);
      TM_PPS_WIDTH:    m_pps_width = merge(m_pps_width, data, strobes);
      TM_EPOCH_CTRL: begin
        m_command_t = t_cycle;
        scheduled   = {m_epoch_high, m_epoch_low};
        if (data[0] && scheduled < t_cycle + EPOCH_MARGIN) begin
          m_epoch_late_due = 1'b1;
          epoch_late_count++;
          if (data[1]) m_epoch_active = 1'b0;
        end else if (data[0]) begin
          m_epoch_active = 1'b1;
          m_epoch_next   = scheduled;
        end else if (data[1]) begin
          m_epoch_active = 1'b0;
        end
      end
      default:         ;
    endcase
  endfunction

  // Epoch of the current schedule, and whether it fits the FIFO
  function automatic void check_epoch();
    bit expected_epoch;

    expected_epoch = m_epoch_active && time_bus.tick && t_cycle == m_epoch_next;
    if (latch_bus.epoch !== expected_epoch) begin
      fail($sformatf(
           "latch epoch %0b, expected %0b at t %0d", latch_bus.epoch, expected_epoch, t_cycle));
    end
    m_epoch_out_due = expected_epoch;
    if (expected_epoch) begin
      epochs_seen++;
      m_epoch_sequence++;
      if (m_epoch_period == 0) begin
        m_epoch_active = 1'b0;
      end else begin
        m_epoch_next += m_epoch_period;
      end
      if (!m_collection_open && FIFO_WORDS - m_visible.size() >= EPOCH_WORDS) begin
        queue_epoch(t_cycle, m_epoch_sequence[15:0]);
        m_collection_open  = 1'b1;
        m_collection_start = cycle;
      end else begin
        m_drops++;
        m_overflow_due = 1'b1;
        epochs_dropped++;
      end
    end
  endfunction

  function automatic void check_pps(bit arm, logic [31:0] width);
    bit expected_pps;
    longint unsigned sample;

    // Tick of S, then the tick of S + width. A pulse that is still high
    // only takes the end of the new edge, with no PPS_FIRED and no residual.
    if (m_pps_armed && time_bus.tick && t_cycle == m_pps_sample) begin
      if (!m_pulse) begin
        m_fired_cycle    = cycle + 1 + m_pps_cycles;
        m_rise_cycle     = m_fired_cycle;
        m_pulse_residual = m_pps_residual_command;
      end else begin
        pps_extended++;
      end
      m_pps_armed   = 1'b0;
      m_pulse       = 1'b1;
      m_fall_sample = m_pps_sample + ((width == 0) ? 1 : width);
      m_fall_known  = 1'b0;
      pps_cases_seen[m_pps_cycles]++;
      if (long_gap_sample == m_pps_sample) pps_gap_edges++;
    end else if (m_pulse && !m_fall_known && time_bus.tick && t_cycle == m_fall_sample) begin
      m_fall_known = 1'b1;
      m_fall_cycle = (cycle + 1 > m_fired_cycle + 1) ? cycle + 1 : m_fired_cycle + 1;
    end

    // A command accepted in the tick cycle of S was completed after that
    // tick, so it waits for its own sample
    if (arm) begin
      m_command_t = t_cycle;
      sample = {m_pps_high, m_pps_low};
      if (sample < t_cycle + PPS_MARGIN) begin
        m_pps_late_due = 1'b1;
        pps_late_count++;
      end else begin
        m_pps_armed            = 1'b1;
        m_pps_sample           = sample;
        m_pps_cycles           = pps_cycles(m_pps_fraction);
        m_pps_residual_command = pps_residual(m_pps_fraction);
      end
    end

    // Output of this cycle
    expected_pps = m_pulse && cycle >= m_rise_cycle && !(m_fall_known && cycle >= m_fall_cycle);
    if (pps_out !== expected_pps) begin
      fail($sformatf("pps_out %0b, expected %0b", pps_out, expected_pps));
    end
    if (pps_fired !== (m_pulse && cycle == m_fired_cycle)) begin
      fail("pps_fired not at the rising edge");
    end
    if (m_pulse && cycle == m_fired_cycle) begin
      pps_edges++;
    end
    if (m_pulse && cycle + 1 == m_fired_cycle) begin
      m_pps_residual = m_pulse_residual;
    end
    if (m_pulse && m_fall_known && cycle + 1 >= m_fall_cycle) begin
      m_pulse = 1'b0;
    end
  endfunction

  // The synchronizer input samples event_in at this edge. The synchronizer
  // output rises two cycles later and the tag is stored in that cycle.
  function automatic void check_events();
    if (m_event_waiting[1]) begin
      if (m_events.size() < EVENT_DEPTH) begin
        if (event_popped) tags_on_pop++;
        m_events.push_back(m_event_waiting_tag[1]);
        m_event_tagged_due = 1'b1;
        tags_stored++;
      end else begin
        m_event_overflow_due = 1'b1;
        tags_dropped++;
      end
    end
    m_event_waiting[1]     = m_event_waiting[0];
    m_event_waiting_tag[1] = m_event_waiting_tag[0];
    m_event_waiting[0]     = event_in && !m_event_last_in;
    m_event_waiting_tag[0] = '{t: t_cycle, phase: time_bus.phase};
    m_event_last_in        = event_in;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // Event edges fall between clock edges. Each level lasts at least two
  // edges, as the specification asks.
  task automatic pulse_event(input int unsigned high_cycles, input int unsigned low_cycles);
    #(1 + $urandom_range(7));
    event_in = 1'b1;
    repeat (high_cycles) @(posedge clk);
    #(1 + $urandom_range(7));
    event_in = 1'b0;
    repeat (low_cycles) @(posedge clk);
  endtask

  task automatic do_reset(input longint unsigned origin, input int unsigned cycles);
    @(posedge clk);
    time_origin = origin;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_tick();
    do begin
      @(posedge clk);
    end while (!time_bus.tick);
  endtask

  task automatic wait_sample(input longint unsigned sample);
    if (time_bus.t_now >= sample) begin
      $fatal(1, "sample %0d already passed at t %0d", sample, time_bus.t_now);
    end
    do begin
      wait_tick();
    end while (time_bus.t_now != sample);
  endtask

  // The tick after the sample is held back, so a command written right
  // after the tick of `sample` is applied with t equal to it.
  task automatic command_at(input longint unsigned sample, input logic [11:0] offset,
                            input logic [31:0] command);
    hold_sample = sample;
    wait_sample(sample);
    write_reg(offset, command);
    hold_sample = '1;
    if (m_command_t != sample) begin
      fail($sformatf("command applied at t %0d, wanted %0d", m_command_t, sample));
    end
  endtask

  // S is set `margin` samples after the t at which the command is applied
  task automatic pps_case(input int unsigned margin, input logic [31:0] fraction,
                          input logic [31:0] width, input bit gap_after,
                          input longint unsigned at = 0);
    longint unsigned sample;
    int unsigned edges_before;
    int unsigned late_before;

    wait_tick();
    sample = (at != 0) ? at : time_bus.t_now + 12 + margin;
    write_reg(TM_PPS_LO, sample[31:0]);
    write_reg(TM_PPS_HI, sample[63:32]);
    write_reg(TM_PPS_FRAC, fraction);
    write_reg(TM_PPS_WIDTH, width);
    long_gap_sample = gap_after ? sample : '1;
    long_gap = 8;
    edges_before = pps_edges;
    late_before = pps_late_count;

    command_at(sample - margin, TM_PPS_CTRL, 32'h1);
    if (margin < PPS_MARGIN) begin
      idle(2);
      if (pps_late_count != late_before + 1) fail("late PPS command accepted");
    end else begin
      do begin
        @(posedge clk);
      end while (!pps_fired);
      @(posedge clk);
      if (pps_edges != edges_before + 1) fail("PPS edge missing");
      while (pps_out) @(posedge clk);
      idle(4);
    end
    long_gap_sample = '1;
  endtask

  // A second edge whose tick comes before the first pulse has fallen
  task automatic pps_overlap(input int unsigned distance);
    longint unsigned sample;
    int unsigned extended_before;

    wait_tick();
    sample = time_bus.t_now + 12;
    write_reg(TM_PPS_LO, sample[31:0]);
    write_reg(TM_PPS_HI, sample[63:32]);
    write_reg(TM_PPS_FRAC, 32'h8000_0000);
    write_reg(TM_PPS_WIDTH, 32'd3);
    write_reg(TM_PPS_CTRL, 32'h1);
    sample += distance;
    write_reg(TM_PPS_LO, sample[31:0]);
    write_reg(TM_PPS_HI, sample[63:32]);
    write_reg(TM_PPS_FRAC, 32'h1000_0000);
    extended_before = pps_extended;
    command_at(sample - distance, TM_PPS_CTRL, 32'h1);
    while (m_pulse) @(posedge clk);
    if (distance <= 3 && pps_extended != extended_before + 1) fail("PPS pulse not extended");
    idle(4);
  endtask

  // A new command accepted in the cycle before the tick of the waiting one
  // replaces it. One accepted in the tick cycle was completed after the tick,
  // so the waiting edge goes ahead and the new one follows.
  task automatic pps_replace_at_tick(input int unsigned early);
    longint unsigned sample;
    int unsigned edges_before;

    wait_tick();
    sample = time_bus.t_now + 12;
    write_reg(TM_PPS_LO, sample[31:0]);
    write_reg(TM_PPS_HI, sample[63:32]);
    write_reg(TM_PPS_FRAC, 32'h0);
    write_reg(TM_PPS_WIDTH, 32'd1);
    write_reg(TM_PPS_CTRL, 32'h1);
    write_reg(TM_PPS_LO, sample[31:0] + 32'd3);
    edges_before = pps_edges;
    if (ack_latency + early > 2) $fatal(1, "answer latency %0d too long for this case", ack_latency);
    wait_sample(sample - 1);
    idle(2 - ack_latency - early);
    write_reg(TM_PPS_CTRL, 32'h1);
    idle(8);
    if (pps_edges != edges_before + 1 - early) begin
      fail($sformatf("PPS command accepted %0d cycles before the tick: %0d edges", early,
                     pps_edges - edges_before));
    end
    while (m_pulse || m_pps_armed) @(posedge clk);
    if (pps_edges != edges_before + 2 - early) fail("replacing PPS command did not fire");
    idle(4);
  endtask

  task automatic single_epoch();
    longint unsigned scheduled;
    int unsigned seen_before;
    wait_tick();
    scheduled   = time_bus.t_now + 140;
    seen_before = epochs_seen;
    write_reg(TM_EPOCH_LO, scheduled[31:0]);
    write_reg(TM_EPOCH_HI, scheduled[63:32]);
    write_reg(TM_EPOCH_CTRL, 32'h1);
    while (epochs_seen == seen_before) @(posedge clk);
    @(posedge clk);
    while (m_collection_open) @(posedge clk);
    read_reg(TM_EPOCH_CTRL, reply);
    idle(2);
  endtask

  task automatic drain();
    logic [31:0] data;
    while (m_collection_open) @(posedge clk);
    while (m_visible.size() != 0) read_reg(TM_MEAS_DATA, data);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    model_reset();
    do_reset(ROLLOVER - 64'd400, 4);
    $display("tb_tm: directed register checks");

    // Period refusals and strobes
    write_reg(TM_EPOCH_PERIOD, 32'd1);
    write_reg(TM_EPOCH_PERIOD, 32'd127);
    write_reg(TM_EPOCH_PERIOD, 32'd128);
    bus_access(1'b1, TM_EPOCH_PERIOD, 32'h0000_0050, 4'h1, reply, reply_err);
    bus_access(1'b1, TM_EPOCH_PERIOD, 32'h0000_0100, 4'h2, reply, reply_err);
    bus_access(1'b1, TM_EPOCH_PERIOD, 32'h0000_0000, 4'h3, reply, reply_err);
    read_reg(TM_EPOCH_PERIOD, reply);
    bus_access(1'b1, TM_EPOCH_CTRL, 32'h2, 4'h1, reply, reply_err);
    bus_access(1'b1, TM_PPS_CTRL, 32'h1, 4'h7, reply, reply_err);
    bus_access(1'b1, TM_PPS_WIDTH, 32'h1234_5678, 4'h5, reply, reply_err);
    read_reg(TM_PPS_WIDTH, reply);
    write_reg(TM_PPS_WIDTH, 32'd0);
    read_reg(TM_PPS_WIDTH, reply);
    read_reg(12'h014, reply);
    write_reg(12'h070, 32'h1);
    read_reg(12'hFFC, reply);
    write_reg(TM_MEAS_LEVEL, 32'h5);
    read_reg(TM_MEAS_DATA, reply);
    read_reg(TM_EVENT_LO, reply);
    read_reg(TM_EVENT_LEVEL, reply);

    // Epoch late margin, across the rollover of the low word
    $display("tb_tm: epoch margin");
    write_reg(TM_EPOCH_PERIOD, 32'd0);
    for (int margin = 126; margin <= 129; margin++) begin
      longint unsigned scheduled;
      int unsigned late_before;
      wait_tick();
      scheduled = time_bus.t_now + 10 + 64'(margin);
      write_reg(TM_EPOCH_LO, scheduled[31:0]);
      write_reg(TM_EPOCH_HI, scheduled[63:32]);
      late_before = epoch_late_count;
      command_at(scheduled - 64'(margin), TM_EPOCH_CTRL, 32'h1);
      idle(2);
      if ((margin < EPOCH_MARGIN) != (epoch_late_count == late_before + 1)) begin
        fail($sformatf("epoch %0d samples ahead: wrong late decision", margin));
      end
      while (m_epoch_active) @(posedge clk);
      read_reg(TM_EPOCH_CTRL, reply);
      drain();
    end

    // PPS on the commanded cycle
    $display("tb_tm: PPS cases");
    begin
      foreach (FRACTIONS[i]) begin
        pps_case(2, FRACTIONS[i], 1, 1'b0);
        pps_case(3, FRACTIONS[i], 2, 1'b1);
        pps_case(1, FRACTIONS[i], 1, 1'b0);
        pps_case(5, FRACTIONS[i], 0, 1'b1);
      end
      pps_case(0, 32'h1234_5678, 1, 1'b0);
      pps_overlap(2);
      pps_overlap(3);
      pps_overlap(4);
      pps_replace_at_tick(0);
      pps_replace_at_tick(1);
    end
    read_reg(TM_PPS_RESIDUAL, reply);
    read_reg(TM_PPS_CTRL, reply);

    // Rollover of the low word under PPS and epoch
    foreach (FRACTIONS[i]) begin
      for (int k = 0; k < 3; k++) begin
        do_reset(ROLLOVER - 64'd24, 2);
        first_cycle_accesses++;
        pps_case(2, FRACTIONS[i], 1 + k, k == 1, ROLLOVER - 1 + 64'(k));
      end
    end
    do_reset(ROLLOVER - 64'd200, 3);
    write_reg(TM_EPOCH_LO, 32'h0000_0000);
    write_reg(TM_EPOCH_HI, 32'h0000_0001);
    write_reg(TM_EPOCH_PERIOD, 32'd128);
    write_reg(TM_EPOCH_CTRL, 32'h1);
    write_reg(TM_PPS_LO, 32'h0000_0001);
    write_reg(TM_PPS_HI, 32'h0000_0001);
    write_reg(TM_PPS_FRAC, 32'h5555_5556);
    write_reg(TM_PPS_WIDTH, 32'd4);
    write_reg(TM_PPS_CTRL, 32'h1);
    while (time_bus.t_now < ROLLOVER + 64'd600) @(posedge clk);
    write_reg(TM_EPOCH_CTRL, 32'h2);
    read_reg(TM_MEAS_DROPS, reply);
    drain();

    // FIFO overflow with drop counting, then draining at full rate
    $display("tb_tm: measurement FIFO overflow");
    wait_tick();
    begin
      longint unsigned scheduled;
      scheduled = time_bus.t_now + 200;
      write_reg(TM_EPOCH_LO, scheduled[31:0]);
      write_reg(TM_EPOCH_HI, scheduled[63:32]);
      write_reg(TM_EPOCH_PERIOD, 32'd128);
      write_reg(TM_EPOCH_CTRL, 32'h1);
    end
    begin
      int unsigned dropped_before;
      dropped_before = epochs_dropped;
      while (epochs_dropped < dropped_before + 3) @(posedge clk);
    end
    read_reg(TM_MEAS_LEVEL, reply);
    read_reg(TM_MEAS_DROPS, reply);
    irregular = 1'b1;
    repeat (900) begin
      read_reg(TM_MEAS_DATA, reply);
    end
    read_reg(TM_EPOCH_SEQ, reply);
    write_reg(TM_EPOCH_CTRL, 32'h2);
    irregular = 1'b0;
    drain();

    // An epoch fits with exactly its own size free, and not with one word less
    $display("tb_tm: exact fit");
    write_reg(TM_EPOCH_PERIOD, 32'd0);
    repeat (4) single_epoch();
    repeat (5 * EPOCH_WORDS - 1 - FIFO_WORDS) read_reg(TM_MEAS_DATA, reply);
    begin
      int unsigned dropped_before;
      dropped_before = epochs_dropped;
      single_epoch();
      if (epochs_dropped != dropped_before + 1) fail("epoch with one word missing not dropped");
      read_reg(TM_MEAS_DATA, reply);
      single_epoch();
      if (epochs_dropped != dropped_before + 1) fail("epoch that fits exactly dropped");
    end
    drain();

    // Events: back-to-back edges, overflow, then pops
    $display("tb_tm: event tags");
    for (int i = 0; i < 11; i++) begin
      pulse_event(2, 2);
    end
    idle(4);
    read_reg(TM_EVENT_LEVEL, reply);

    // A tag whose store meets the pop of a full FIFO. The tag is stored two
    // cycles after the cycle in which event_in rises.
    if (ack_latency >= 2) begin
      fork
        read_reg(TM_EVENT_LO, reply);
        begin
          repeat (ack_latency - 2) @(posedge clk);
          #3 event_in = 1'b1;
        end
      join
    end else begin
      #3 event_in = 1'b1;
      @(posedge clk);
      read_reg(TM_EVENT_LO, reply);
    end
    #3 event_in = 1'b0;
    idle(4);
    read_reg(TM_EVENT_LEVEL, reply);
    for (int i = 0; i < 9; i++) begin
      read_reg(TM_EVENT_LO, reply);
      read_reg(TM_EVENT_HI, reply);
      read_reg(TM_EVENT_PHASE, reply);
    end

    // Random traffic with a reset in mid-collection
    $display("tb_tm: random traffic");
    for (int round = 0; round < 3; round++) begin
      fork
        random_commands(3000);
        random_events(3000);
      join
      while (m_visible.size() > FIFO_WORDS - 2 * EPOCH_WORDS) read_reg(TM_MEAS_DATA, reply);
      wait (m_collection_open);
      repeat ($urandom_range(100)) @(posedge clk);
      do_reset(ROLLOVER * (1 + $urandom_range(2)) - 64'($urandom_range(300)), 1 + $urandom_range(3
               ));
      first_cycle_accesses++;
      read_reg(TM_MEAS_LEVEL, reply);
    end
    idle(20);

    summary();
  end

  task automatic random_commands(input int unsigned cycles);
    int unsigned stop_cycle;
    longint unsigned scheduled;
    stop_cycle = cycle + cycles;
    write_reg(TM_EPOCH_PERIOD, 32'd128 + $urandom_range(200));
    scheduled = time_bus.t_now + 150 + $urandom_range(30);
    write_reg(TM_EPOCH_LO, scheduled[31:0]);
    write_reg(TM_EPOCH_HI, scheduled[63:32]);
    write_reg(TM_EPOCH_CTRL, 32'h1);
    while (cycle < stop_cycle) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: read_reg(TM_MEAS_DATA, reply);
        4: read_reg(TM_MEAS_LEVEL, reply);
        5: read_reg(TM_EVENT_LO, reply);
        6: begin
          if (!m_pulse && !m_pps_armed) begin
            scheduled = time_bus.t_now + $urandom_range(6);
            write_reg(TM_PPS_LO, scheduled[31:0]);
            write_reg(TM_PPS_HI, scheduled[63:32]);
            write_reg(TM_PPS_FRAC, $urandom);
            write_reg(TM_PPS_WIDTH, $urandom_range(3));
            write_reg(TM_PPS_CTRL, 32'h1);
          end
        end
        7: bus_access(1'b1, random_offset(), $urandom, 4'($urandom), reply, reply_err);
        8: bus_access(1'b0, 12'($urandom_range(27) * 4), '0, 4'h0, reply, reply_err);
        default: idle($urandom_range(5));
      endcase
      irregular = 1'($urandom_range(1));
    end
  endtask

  // Any offset but the commands and the settings of the running schedules
  function automatic logic [11:0] random_offset();
    logic [11:0] offset;
    do begin
      offset = ($urandom_range(3) == 0) ? 12'($urandom) & 12'hFFC : 12'($urandom_range(27) * 4);
    end while (offset inside {TM_EPOCH_PERIOD, TM_EPOCH_CTRL, TM_PPS_WIDTH, TM_PPS_CTRL});
    return offset;
  endfunction

  task automatic random_events(input int unsigned cycles);
    int unsigned stop_cycle;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      pulse_event(2 + $urandom_range(3), 2 + $urandom_range(40));
    end
  endtask

  // ===========================================================================
  // Summary
  // ===========================================================================
  function automatic void require(string name, int unsigned count, int unsigned least);
    $display("  %0s: %0d", name, count);
    if (count < least) begin
      fail($sformatf("%s: %0d, expected at least %0d", name, count, least));
    end
  endfunction

  task automatic summary();
    $display("tb_tm summary after %0d cycles", cycle);
    require("accesses", accesses, 2000);
    require("epochs", epochs_seen, 20);
    require("epochs collected", epochs_collected, 10);
    require("epochs dropped", epochs_dropped, 3);
    require("epoch late commands", epoch_late_count, 2);
    require("period refusals", period_refusals, 3);
    require("PPS edges", pps_edges, 12);
    require("PPS edges with c = 0", pps_cases_seen[0], 2);
    require("PPS edges with c = 1", pps_cases_seen[1], 2);
    require("PPS edges with c = 2", pps_cases_seen[2], 1);
    require("PPS edges with c = 3", pps_cases_seen[3], 2);
    require("PPS edges with a long gap", pps_gap_edges, 4);
    require("PPS late commands", pps_late_count, 4);
    require("PPS pulses extended", pps_extended, 2);
    require("tags stored", tags_stored, 20);
    require("tags dropped", tags_dropped, 3);
    require("tags stored into a full FIFO by a pop", tags_on_pop, 1);
    require("words popped", words_popped, 1000);
    require("pops during collection", pops_in_collection, 50);
    require("pops of an empty FIFO", empty_pops, 2);
    require("resets in mid-traffic", busy_resets, 3);
    require("accesses in the first cycle after reset", first_cycle_accesses, 4);
    $display("  longest collection: %0d cycles", collect_cycles_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

endmodule
