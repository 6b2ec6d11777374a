// =============================================================================
// tb_time_checks.sv : port-level model of epochs, PPS and event tags
// =============================================================================

module tb_time_checks
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS     = 1,
    parameter bit IDLE_CHANNELS = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_BANDS-1:0]  fe_strobe,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic                  pps_out,
    input logic                  epoch_out,
    input logic                  event_in
);

  // ===========================================================================
  // Limits of the specification
  // ===========================================================================

  localparam int RECORDS = NUM_BANDS * CHANNELS;
  localparam int EPOCH_WORDS = HEADER_WORDS + LATCH_WORDS * RECORDS;
  localparam int FIFO_WORDS = 512;
  localparam int COLLECTION_LIMIT = 200;
  localparam int FORWARD_LIMIT = 32;
  localparam int EVENT_DEPTH = 8;
  localparam int PHASE_MAX = 15;
  localparam int TICK_SPACING = 3;
  localparam logic [1:0] STATE_RUN = 2'd2;
  localparam logic [31:0] IRQ_CAUSES = 32'h001F_FFFF;

  // The specification gives no latency for a tag, so pops keep this distance
  localparam int EVENT_SETTLE = 16;

  // A tag is written two edges after the edge that first sees event_in high,
  // and a dwk_tm read takes its value two edges before it completes
  localparam int TAG_WRITE_DELAY = 2;
  localparam int READ_AHEAD = 2;

  localparam longint CODE_TOLERANCE = 64'sd1 <<< 22;
  localparam longint CARRIER_TOLERANCE = 64'sd1 <<< 24;

  typedef struct {
    longint unsigned sample;
    int unsigned     phase;
    longint unsigned edge_seen;
    longint unsigned edge_written;
  } tag_t;

  typedef struct {
    int unsigned     number;
    longint unsigned sample;
    longint unsigned cycle;
  } epoch_t;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned errors = 0;
  longint unsigned edge_count = 0;
  int segment = -1;
  bit rst_seen = 1'b0;

  // The block acts on rst_n two edges late, and its APB outputs go quiet one
  // cycle ahead of the other outputs
  logic [1:0] rst_history = 2'bxx;
  longint unsigned first_low_edge = 0;
  longint unsigned release_edge = 0;
  bit block_reset = 1'b1;

  function automatic void fail(string message);
    errors++;
    $error("time checks: %s", message);
  endfunction

  // ===========================================================================
  // Sample count and cycle phase
  // ===========================================================================

  bit ticked = 1'b0;
  bit tick_now = 1'b0;
  longint unsigned last_tick = 0;
  longint unsigned next_sample = 0;
  longint unsigned sample_now = 0;
  longint unsigned sample_before_edge = 0;
  int unsigned phase_now = 0;
  longint unsigned ticks_seen = 0;

  // Backdoor start of the sample count, called by the bench before the first tick
  function automatic void preset(longint unsigned value);
    if (ticked) begin
      fail("sample count preset after the first tick");
    end
    next_sample = value;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  // Epoch scheduler and measurement FIFO
  logic [31:0] epoch_lo = '0;
  logic [31:0] epoch_hi = '0;
  logic [31:0] epoch_period = '0;
  bit epoch_active = 1'b0;
  longint unsigned epoch_next = 0;
  int unsigned epoch_sequence = 0;
  longint unsigned epoch_cycle = 0;
  bit epoch_due = 1'b0;
  bit last_epoch_kept = 1'b0;
  int unsigned epoch_late_count = 0;
  int unsigned epoch_drops = 0;
  int unsigned drops_total = 0;
  epoch_t fifo_epochs[$];
  longint unsigned words_kept = 0;
  longint unsigned words_popped = 0;
  int word_index = 0;
  logic [31:0] record_words[LATCH_WORDS];
  int unsigned epochs_popped = 0;
  int unsigned first_pop_worst = 0;

  // PPS generator
  logic [31:0] pps_lo = '0;
  logic [31:0] pps_hi = '0;
  logic [31:0] pps_frac = '0;
  logic [31:0] pps_width = '0;
  bit pps_armed = 1'b0;
  longint unsigned pps_sample = 0;
  logic [31:0] pps_armed_frac = '0;
  longint unsigned pps_armed_width = 1;
  bit pps_fall_pending = 1'b0;
  longint unsigned pps_fall_sample = 0;
  longint unsigned pps_rise = 0;
  longint unsigned pps_fall = 0;
  bit pps_rise_set = 1'b0;
  bit pps_fall_set = 1'b0;
  logic [31:0] pps_residual = '0;
  longint unsigned pps_rise_edge = 0;
  int unsigned pps_edges = 0;
  int unsigned pps_late_count = 0;
  int unsigned pps_extensions = 0;
  longint pps_last_margin = 0;

  // Event tagger
  bit event_previous = 1'b0;
  longint unsigned tag_sample = 0;
  int unsigned tag_phase = 0;
  tag_t event_queue[$];
  tag_t event_arriving[$];
  tag_t event_popped;
  longint unsigned event_last_edge = 0;
  int unsigned event_tags = 0;
  int unsigned event_drops = 0;

  // Cleared by a bench that pops on purpose while a tag is in flight
  bit event_settle_guard = 1'b1;

  // Interrupt line and forwarded accesses
  logic [31:0] irq_enable = '0;
  longint unsigned irq_enable_edge = 0;
  bit irq_previous = 1'b0;
  int unsigned collection_count = 0;
  int unsigned collection_worst = 0;
  bit transfer_open = 1'b0;
  bit transfer_released = 1'b0;
  longint unsigned setup_edge = 0;
  int unsigned forward_worst = 0;
  int unsigned forward_count = 0;

  // Last APB write seen, for the bench
  longint unsigned write_sample = 0;
  int unsigned write_phase = 0;
  longint unsigned write_edge = 0;

  // Expected outputs of the current cycle
  bit expect_pps = 1'b0;
  bit expect_epoch = 1'b0;
  bit expect_quiet = 1'b1;

  // ===========================================================================
  // Floating-point expectations (optional file of the generator)
  // ===========================================================================

  typedef struct {
    int unsigned length;
    longint      code;
    longint      carrier;
    bit          seen;
  } float_t;

  float_t float_expect[string];
  int unsigned float_checked = 0;
  longint float_code_worst = 0;
  longint float_carrier_worst = 0;

  function automatic string float_key(int seg, int unsigned number, int band, int channel);
    return $sformatf("%0d.%0d.%0d.%0d", seg, number, band, channel);
  endfunction

  initial begin
    string name;
    string folder;
    int handle;
    if ($value$plusargs("float_expect=%s", name)) begin
      void'($value$plusargs("test_dir=%s", folder));
      handle = $fopen({folder, "/", name}, "r");
      if (handle == 0) begin
        $fatal(1, "time checks: cannot open %s/%s", folder, name);
      end
      forever begin
        int seg;
        int unsigned number;
        int band;
        int channel;
        float_t entry;
        if ($fscanf(handle, "%d %d %d %d %d %h %h\n", seg, number, band, channel,
                    entry.length, entry.code, entry.carrier) != 7) begin
          break;
        end
        entry.seen = 1'b0;
        float_expect[float_key(seg, number, band, channel)] = entry;
      end
      $fclose(handle);
      if (float_expect.size() == 0) begin
        $fatal(1, "time checks: %s holds no record", name);
      end
      $display("time checks: %0d floating-point records loaded", float_expect.size());
    end
  end

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic void check_float(int unsigned number, int band, int channel);
    string key = float_key(segment, number, band, channel);
    longint code;
    longint carrier;
    longint code_error;
    longint carrier_error;
    if (!float_expect.exists(key)) begin
      return;
    end
    code = ((longint'(record_words[LATCH_CODE][31:16]) * float_expect[key].length
             + longint'(record_words[LATCH_CODE][13:0])) <<< 32)
        + longint'(record_words[LATCH_FRAC]);
    carrier = (longint'(signed'(record_words[LATCH_CYCLES])) <<< 32)
        + longint'(record_words[LATCH_PHASE]);
    code_error = code - float_expect[key].code;
    carrier_error = carrier - float_expect[key].carrier;
    float_expect[key].seen = 1'b1;
    float_checked++;
    if (magnitude(code_error) > magnitude(float_code_worst)) begin
      float_code_worst = code_error;
    end
    if (magnitude(carrier_error) > magnitude(float_carrier_worst)) begin
      float_carrier_worst = carrier_error;
    end
    if (magnitude(code_error) > CODE_TOLERANCE) begin
      fail($sformatf("epoch %0d band %0d channel %0d: code phase %.6f chip from the float model",
                     number, band, channel, real'(code_error) / 2.0 ** 32));
    end
    if (magnitude(carrier_error) > CARRIER_TOLERANCE) begin
      fail($sformatf("epoch %0d band %0d channel %0d: carrier phase %.6f cycle from the float model",
                     number, band, channel, real'(carrier_error) / 2.0 ** 32));
    end
  endfunction

  // ===========================================================================
  // Events at a tick
  // ===========================================================================

  function automatic void on_tick(longint unsigned sample);
    // PPS
    if (pps_armed && sample == pps_sample && expect_pps) begin
      // A new sample while the output is high only moves the fall
      pps_armed = 1'b0;
      pps_fall_pending = 1'b1;
      pps_fall_set = 1'b0;
      pps_fall_sample = sample + pps_armed_width;
      pps_extensions++;
    end else if (pps_armed && sample == pps_sample) begin
      logic [33:0] triple = 34'(pps_armed_frac) * 34'd3;
      int unsigned whole = int'(triple[33:32]) + (triple[31:0] != 0);
      pps_armed = 1'b0;
      pps_rise = edge_count + 1 + whole;
      pps_rise_set = 1'b1;
      pps_fall_set = 1'b0;
      pps_fall_pending = 1'b1;
      pps_fall_sample = sample + pps_armed_width;
      pps_residual = 32'((34'(whole) << 32) - triple);
    end else if (pps_fall_pending && sample == pps_fall_sample) begin
      pps_fall_pending = 1'b0;
      pps_fall = edge_count + 1;
      pps_fall_set = 1'b1;
      if (pps_rise >= pps_fall) begin
        $display("time checks: PPS at sample %0d falls before it rises, no pulse expected",
                 pps_sample);
      end
    end

    // Measurement epoch
    if (epoch_active && sample == epoch_next) begin
      epoch_t entry;
      epoch_sequence++;
      epoch_cycle = edge_count + 1;
      epoch_due = 1'b1;
      entry.number = epoch_sequence;
      entry.sample = sample;
      entry.cycle = epoch_cycle;
      if (FIFO_WORDS - (words_kept - words_popped) >= EPOCH_WORDS) begin
        fifo_epochs.push_back(entry);
        words_kept += EPOCH_WORDS;
        last_epoch_kept = 1'b1;
      end else begin
        epoch_drops++;
        drops_total++;
        last_epoch_kept = 1'b0;
      end
      if (epoch_period == 0) begin
        epoch_active = 1'b0;
      end else begin
        epoch_next += epoch_period;
      end
    end
  endfunction

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobes);
    for (int lane = 0; lane < 4; lane++) begin
      if (strobes[lane]) begin
        old[8*lane+:8] = data[8*lane+:8];
      end
    end
    return old;
  endfunction

  function automatic bit epoch_quiet();
    return epoch_sequence == 0 || edge_count > epoch_cycle + COLLECTION_LIMIT + 2;
  endfunction

  function automatic void on_write(logic [11:0] offset, logic [31:0] data, logic [3:0] strobes,
                                   logic error);
    logic [31:0] value;
    write_sample = sample_before_edge;
    write_phase = phase_now;
    write_edge = edge_count;
    case (offset)
      TM_EPOCH_LO: if (!error) epoch_lo = merge(epoch_lo, data, strobes);
      TM_EPOCH_HI: if (!error) epoch_hi = merge(epoch_hi, data, strobes);
      TM_EPOCH_PERIOD: begin
        value = merge(epoch_period, data, strobes);
        if (error != (value != 0 && value < EPOCH_PERIOD_MIN)) begin
          fail($sformatf("EPOCH_PERIOD write of %0d: PSLVERR %0d", value, error));
        end
        if (!error) begin
          epoch_period = value;
        end
      end
      TM_EPOCH_CTRL: begin
        if (error) begin
          fail("EPOCH_CTRL write got PSLVERR");
        end else if (data[0]) begin
          longint unsigned epoch = {epoch_hi, epoch_lo};
          if (epoch < sample_before_edge + EPOCH_MARGIN) begin
            epoch_late_count++;
          end else begin
            epoch_active = 1'b1;
            epoch_next = epoch;
          end
        end else if (data[1]) begin
          epoch_active = 1'b0;
        end
      end
      TM_PPS_LO: if (!error) pps_lo = merge(pps_lo, data, strobes);
      TM_PPS_HI: if (!error) pps_hi = merge(pps_hi, data, strobes);
      TM_PPS_FRAC: if (!error) pps_frac = merge(pps_frac, data, strobes);
      TM_PPS_WIDTH: if (!error) pps_width = merge(pps_width, data, strobes);
      TM_PPS_CTRL: begin
        if (error) begin
          fail("PPS_CTRL write got PSLVERR");
        end else if (data[0]) begin
          longint unsigned target = {pps_hi, pps_lo};
          pps_last_margin = longint'(target - sample_before_edge);
          if (target < sample_before_edge + PPS_MARGIN) begin
            pps_late_count++;
          end else begin
            pps_armed = 1'b1;
            pps_sample = target;
            pps_armed_frac = pps_frac;
            pps_armed_width = pps_width == 0 ? 1 : longint'(pps_width);
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void on_meas_pop(logic [31:0] data, logic error);
    epoch_t front;
    int record;
    int position;
    if (error) begin
      if (data !== '0) begin
        fail($sformatf("MEAS_DATA with PSLVERR returned %08x", data));
      end
      if (word_index != 0) begin
        fail($sformatf("MEAS_DATA empty in the middle of an epoch (word %0d)", word_index));
      end else if (fifo_epochs.size() != 0
                   && edge_count > fifo_epochs[0].cycle + COLLECTION_LIMIT + 2) begin
        fail($sformatf("epoch %0d still not visible %0d cycles after epoch_out",
                       fifo_epochs[0].number, edge_count - fifo_epochs[0].cycle));
      end
      return;
    end
    if (fifo_epochs.size() == 0) begin
      fail($sformatf("MEAS_DATA returned %08x with no epoch expected", data));
      return;
    end
    front = fifo_epochs[0];
    words_popped++;
    if (word_index == 0) begin
      int unsigned delay = int'(edge_count - front.cycle);
      if (delay > first_pop_worst) begin
        first_pop_worst = delay;
      end
      if (data !== {front.number[15:0], 8'(RECORDS), HEADER_MARK}) begin
        fail($sformatf("header H0 %08x, expected number %0d with %0d records", data,
                       front.number, RECORDS));
      end
    end else if (word_index == 1 && data !== front.sample[31:0]) begin
      fail($sformatf("epoch %0d H1 %08x, expected sample %0d", front.number, data,
                     front.sample));
    end else if (word_index == 2 && data !== front.sample[63:32]) begin
      fail($sformatf("epoch %0d H2 %08x, expected sample %0d", front.number, data,
                     front.sample));
    end else if (word_index >= HEADER_WORDS) begin
      record = (word_index - HEADER_WORDS) / LATCH_WORDS;
      position = (word_index - HEADER_WORDS) % LATCH_WORDS;
      record_words[position] = data;
      if (position == LATCH_WORDS - 1) begin
        check_record(front.number, record / CHANNELS, record % CHANNELS);
      end
    end
    word_index++;
    if (word_index == EPOCH_WORDS) begin
      void'(fifo_epochs.pop_front());
      word_index = 0;
      epochs_popped++;
    end
  endfunction

  function automatic void check_record(int unsigned number, int band, int channel);
    logic [31:0] head = record_words[LATCH_STATUS];
    logic [31:0] expected = {number[15:0], 3'b0, 1'(band), 4'(channel), 8'b0};
    string where = $sformatf("epoch %0d band %0d channel %0d", number, band, channel);
    if ((head & 32'hFFFF_FFCC) !== expected) begin
      fail($sformatf("%s: R0 %08x, expected %08x in the fixed fields", where, head, expected));
    end
    if (IDLE_CHANNELS && head[5:0] != 0) begin
      fail($sformatf("%s: R0 %08x, the channel is idle", where, head));
    end
    if (head[5:4] != STATE_RUN) begin
      for (int word = LATCH_CODE; word < LATCH_WORDS; word++) begin
        if (record_words[word] !== '0) begin
          fail($sformatf("%s: state %0d with R%0d %08x", where, head[5:4], word,
                         record_words[word]));
        end
      end
    end else begin
      check_float(number, band, channel);
    end
  endfunction

  function automatic void on_read(logic [11:0] offset, logic [31:0] data, logic error);
    case (offset)
      TM_EPOCH_SEQ: begin
        if (edge_count > epoch_cycle + 4 && data !== epoch_sequence) begin
          fail($sformatf("EPOCH_SEQ %0d, expected %0d", data, epoch_sequence));
        end
      end
      TM_EPOCH_CTRL: begin
        if (edge_count > epoch_cycle + 4 && data[0] !== epoch_active) begin
          fail($sformatf("EPOCH_CTRL.ACTIVE %0d, expected %0d", data[0], epoch_active));
        end
      end
      TM_EPOCH_PERIOD: begin
        if (data !== epoch_period) begin
          fail($sformatf("EPOCH_PERIOD %0d, expected %0d", data, epoch_period));
        end
      end
      TM_MEAS_DATA: on_meas_pop(data, error);
      TM_MEAS_LEVEL: begin
        longint unsigned lowest = 0;
        longint unsigned highest = words_kept - words_popped;
        foreach (fifo_epochs[index]) begin
          if (edge_count > fifo_epochs[index].cycle + COLLECTION_LIMIT + 2) begin
            lowest = longint'(index + 1) * EPOCH_WORDS - word_index;
          end
        end
        if (data[9:0] < lowest || data[9:0] > highest
            || (data[9:0] + word_index) % EPOCH_WORDS != 0) begin
          fail($sformatf("MEAS_LEVEL %0d, expected whole epochs from %0d to %0d words",
                         data[9:0], lowest, highest));
        end
      end
      TM_MEAS_DROPS: begin
        if (epoch_quiet() && data !== epoch_drops) begin
          fail($sformatf("MEAS_DROPS %0d, expected %0d", data, epoch_drops));
        end
      end
      TM_PPS_CTRL: begin
        if (!(pps_armed && sample_now + 2 >= pps_sample) && data[0] !== pps_armed) begin
          fail($sformatf("PPS_CTRL.ARMED %0d, expected %0d", data[0], pps_armed));
        end
      end
      TM_PPS_RESIDUAL: begin
        if (pps_edges != 0 && edge_count > pps_rise + 2 && data !== pps_residual) begin
          fail($sformatf("PPS_RESIDUAL %08x, expected %08x", data, pps_residual));
        end
      end
      TM_EVENT_LO: begin
        if (event_settle_guard && edge_count < event_last_edge + EVENT_SETTLE) begin
          fail("bench: EVENT_LO popped while a tag may be in flight");
        end
        if (event_queue.size() == 0 || event_queue[0].edge_written + READ_AHEAD > edge_count) begin
          if (!error || data !== '0) begin
            fail($sformatf("EVENT_LO on an empty FIFO: PSLVERR %0d, data %08x", error, data));
          end
        end else begin
          event_popped = event_queue.pop_front();
          if (error || data !== event_popped.sample[31:0]) begin
            fail($sformatf("EVENT_LO %08x (PSLVERR %0d), expected tag of sample %0d",
                           data, error, event_popped.sample));
          end
        end
      end
      TM_EVENT_HI: begin
        if (data !== event_popped.sample[63:32]) begin
          fail($sformatf("EVENT_HI %08x, expected %08x", data, event_popped.sample[63:32]));
        end
      end
      TM_EVENT_PHASE: begin
        if (data !== 32'(event_popped.phase)) begin
          fail($sformatf("EVENT_PHASE %0d, expected %0d (tag of sample %0d)", data,
                         event_popped.phase, event_popped.sample));
        end
      end
      TM_EVENT_LEVEL: begin
        if (edge_count >= event_last_edge + EVENT_SETTLE && data !== event_queue.size()) begin
          fail($sformatf("EVENT_LEVEL %0d, expected %0d", data, event_queue.size()));
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Every edge
  // ===========================================================================

  function automatic void reset_model();
    ticked = 1'b0;
    next_sample = 0;
    sample_now = 0;
    phase_now = 0;
    epoch_lo = '0;
    epoch_hi = '0;
    epoch_period = '0;
    epoch_active = 1'b0;
    epoch_sequence = 0;
    epoch_due = 1'b0;
    epoch_drops = 0;
    fifo_epochs.delete();
    words_kept = 0;
    words_popped = 0;
    word_index = 0;
    pps_lo = '0;
    pps_hi = '0;
    pps_frac = '0;
    pps_width = '0;
    pps_armed = 1'b0;
    pps_fall_pending = 1'b0;
    pps_rise_set = 1'b0;
    pps_fall_set = 1'b0;
    pps_residual = '0;
    event_queue.delete();
    event_arriving.delete();
    irq_enable = '0;
    transfer_open = 1'b0;
    transfer_released = 1'b0;
  endfunction

  // A transfer decoded at the first edge out of reset. Register-unit and dwk_tm
  // accesses have a fixed length, the others only a bound.
  function automatic void check_released(int unsigned latency);
    int unsigned expected = paddr < ADDR_TM ? 1 : paddr < ADDR_ACQ ? 2 : 0;
    if (expected != 0 && latency != expected) begin
      fail($sformatf("access to %05x decoded at edge %0d completed at edge %0d, expected %0d",
                     paddr, release_edge, edge_count, release_edge + expected));
    end else if (latency > FORWARD_LIMIT) begin
      fail($sformatf("access to %05x decoded at edge %0d took %0d cycles", paddr, release_edge,
                     latency));
    end
  endfunction

  always @(posedge clk) begin
    edge_count++;

    // Timing outputs of the cycle that ended here, known two cycles after the
    // first low rst_n. The APB outputs in reset are checked by the reset watch
    // of tb_dut.svh.
    if (first_low_edge != 0 && edge_count >= first_low_edge + 3) begin
      if (pps_out !== expect_pps) begin
        fail($sformatf("pps_out %b in cycle %0d, expected %b (sample %0d phase %0d)", pps_out,
                       edge_count - 1, expect_pps, sample_now, phase_now));
      end
      if (epoch_out !== expect_epoch) begin
        fail($sformatf("epoch_out %b in cycle %0d, expected %b (sample %0d phase %0d)",
                       epoch_out, edge_count - 1, expect_epoch, sample_now, phase_now));
      end
      if (expect_quiet && irq !== 1'b0) begin
        fail($sformatf("irq %b in cycle %0d, in reset", irq, edge_count - 1));
      end

      // irq follows IRQ_ENABLE one cycle later, so it stays low after reset
      // until a cause is enabled
      if (!expect_quiet && irq_enable == 0 && edge_count >= irq_enable_edge + 2
          && irq !== 1'b0) begin
        fail($sformatf("irq %b in cycle %0d with no cause enabled", irq, edge_count - 1));
      end
    end

    // Reset as the block sees it, rst_n of two edges before
    block_reset = rst_history[1] !== 1'b1;
    rst_history = {rst_history[0], rst_n};
    if (rst_n === 1'b0 && first_low_edge == 0) begin
      first_low_edge = edge_count;
    end

    if (block_reset) begin
      reset_model();
      expect_pps = 1'b0;
      expect_epoch = 1'b0;
      expect_quiet = 1'b1;

      // The event synchronizer is held high, so a level high at release is no event
      event_previous = 1'b1;
      irq_previous = 1'b0;
      rst_seen = 1'b0;
    end else begin
      if (!rst_seen) begin
        segment++;
        rst_seen = 1'b1;
        release_edge = edge_count;
      end
      expect_quiet = 1'b0;

      // Tick, which a request completing at the same edge does not yet see, so
      // its events are taken after the APB transfers of this edge
      sample_before_edge = sample_now;
      tick_now = 1'b0;
      if (fe_strobe[0] && (!ticked || edge_count - last_tick >= TICK_SPACING)) begin
        sample_now = next_sample;
        next_sample++;
        ticks_seen++;
        ticked = 1'b1;
        last_tick = edge_count;
        tick_now = 1'b1;
      end
      phase_now = ticked ? ((edge_count - last_tick > PHASE_MAX) ? PHASE_MAX
                                                                  : int'(edge_count - last_tick))
                         : 0;

      // Event tag of the cycle before the first edge that sees event_in high
      if (event_in && !event_previous) begin
        automatic tag_t tag;
        tag.sample = tag_sample;
        tag.phase = tag_phase;
        tag.edge_seen = edge_count;
        tag.edge_written = edge_count + TAG_WRITE_DELAY;
        event_last_edge = edge_count;
        event_arriving.push_back(tag);
      end
      event_previous = event_in;

      // Interrupt line against the last epoch
      if (irq && !irq_previous && irq_enable == (32'(1) << IRQ_MEAS_READY)
          && edge_count > irq_enable_edge + 3 && epoch_sequence != 0 && last_epoch_kept
          && edge_count - 1 > epoch_cycle) begin
        automatic int unsigned delay = int'(edge_count - 1 - epoch_cycle);
        collection_count++;
        if (delay > collection_worst) begin
          collection_worst = delay;
        end
        if (delay > COLLECTION_LIMIT) begin
          fail($sformatf("epoch %0d: MEAS_READY on irq %0d cycles after epoch_out",
                         epoch_sequence, delay));
        end
      end
      irq_previous = irq;

      // APB transfers. One set up in the reset, or held through it, is decoded
      // at the first edge out of reset as if set up there.
      if (psel && edge_count == release_edge) begin
        if (penable && pready) begin
          fail($sformatf("access to %05x completed at the first edge out of reset", paddr));
        end
        transfer_open = 1'b1;
        transfer_released = 1'b1;
        setup_edge = edge_count;
      end else if (psel && !penable) begin
        transfer_open = 1'b1;
        transfer_released = 1'b0;
        setup_edge = edge_count;
      end else if (psel && penable && pready && transfer_open) begin
        automatic int unsigned latency = int'(edge_count - setup_edge);
        transfer_open = 1'b0;
        if (transfer_released) begin
          check_released(latency);
        end
        if (paddr >= ADDR_TM && paddr < ADDR_ACQ) begin
          forward_count++;
          if (latency > forward_worst) begin
            forward_worst = latency;
          end
          if (latency > FORWARD_LIMIT) begin
            fail($sformatf("access to %05x took %0d cycles", paddr, latency));
          end
          if (pwrite) begin
            on_write(12'(paddr - ADDR_TM), pwdata, pstrb, pslverr);
          end else begin
            on_read(12'(paddr - ADDR_TM), prdata, pslverr);
          end
        end else if (pwrite && paddr == APB_ADDR_W'(REG_IRQ_ENABLE)) begin
          irq_enable = merge(irq_enable, pwdata, pstrb) & IRQ_CAUSES;
          irq_enable_edge = edge_count;
        end
      end

      // Tag writes and tick events, after the pops and commands of this edge
      while (event_arriving.size() != 0 && event_arriving[0].edge_written == edge_count) begin
        automatic tag_t tag = event_arriving.pop_front();
        if (event_queue.size() < EVENT_DEPTH) begin
          event_queue.push_back(tag);
          event_tags++;
        end else begin
          event_drops++;
        end
      end
      if (tick_now) begin
        on_tick(sample_now);
      end

      // Expected outputs of the cycle that follows this edge
      expect_epoch = epoch_due && edge_count == epoch_cycle;
      if (expect_epoch) begin
        epoch_due = 1'b0;
      end
      if (pps_rise_set && edge_count == pps_rise && !(pps_fall_set && pps_fall <= pps_rise)) begin
        pps_edges++;
        pps_rise_edge = edge_count;
      end
      expect_pps = pps_rise_set && edge_count >= pps_rise
          && !(pps_fall_set && edge_count >= pps_fall);
      if (pps_fall_set && edge_count >= pps_fall) begin
        pps_rise_set = 1'b0;
        pps_fall_set = 1'b0;
      end
    end

      // Tag values of this cycle, taken by an event seen at the next edge
    tag_sample = sample_now;
    tag_phase = phase_now;
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report();
    $display("time checks: %0d epochs popped, %0d dropped, %0d PPS edges, %0d late PPS, %0d late epochs",
             epochs_popped, drops_total, pps_edges, pps_late_count, epoch_late_count);
    $display("time checks: %0d event tags, %0d dropped", event_tags, event_drops);
    $display("time checks: %0d forwarded accesses, slowest %0d cycles (limit %0d)", forward_count,
             forward_worst, FORWARD_LIMIT);
    if (collection_count != 0) begin
      $display("time checks: %0d collections timed on irq, slowest %0d cycles (limit %0d)",
               collection_count, collection_worst, COLLECTION_LIMIT);
    end
    if (epochs_popped != 0) begin
      $display("time checks: first word of an epoch popped at most %0d cycles after epoch_out",
               first_pop_worst);
    end
    if (float_expect.size() != 0) begin
      $display("time checks: %0d records against the float model, worst code error %.3e chip, worst carrier error %.3e cycle",
               float_checked, real'(float_code_worst) / 2.0 ** 32,
               real'(float_carrier_worst) / 2.0 ** 32);
      foreach (float_expect[key]) begin
        if (!float_expect[key].seen) begin
          fail($sformatf("record %s of the float model never popped", key));
        end
      end
    end
  endfunction

  final begin
    if (first_low_edge == 0) begin
      fail("rst_n never sampled low, no output was checked");
    end
    report();
    if (errors != 0) begin
      $display("time checks: %0d errors", errors);
    end
  end

endmodule
