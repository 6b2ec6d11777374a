// =============================================================================
// tb_reset.sv : reset at the top-level ports, edge by edge
// =============================================================================

module tb_reset;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings and register map
  // ===========================================================================

  localparam int unsigned TRANSFER_LIMIT = 200;
  localparam int unsigned FORWARD_LIMIT  = 32;
  localparam int unsigned READY_CYCLE    = 4_097;
  localparam int unsigned SETTLE         = 30;
  localparam int unsigned POWER_UP_HIGH  = 12;
  localparam int unsigned TAG_SLOTS      = 8;
  localparam int unsigned LENGTHS[3]     = '{1, 2, 6};

  localparam logic [19:0] ID           = 20'h00000;
  localparam logic [19:0] CONFIG       = 20'h00004;
  localparam logic [19:0] TIME_LO      = 20'h00008;
  localparam logic [19:0] TIME_HI      = 20'h0000C;
  localparam logic [19:0] STATUS       = 20'h00010;
  localparam logic [19:0] IRQ_STATUS   = 20'h00020;
  localparam logic [19:0] IRQ_ENABLE   = 20'h00024;
  localparam logic [19:0] DUMP_READY_0 = 20'h00030;

  localparam logic [19:0] EPOCH_LO     = 20'h01000;
  localparam logic [19:0] EPOCH_HI     = 20'h01004;
  localparam logic [19:0] EPOCH_PERIOD = 20'h01008;
  localparam logic [19:0] EPOCH_CTRL   = 20'h0100C;
  localparam logic [19:0] EPOCH_SEQ    = 20'h01010;
  localparam logic [19:0] MEAS_LEVEL   = 20'h01024;
  localparam logic [19:0] PPS_LO       = 20'h01040;
  localparam logic [19:0] PPS_HI       = 20'h01044;
  localparam logic [19:0] PPS_FRAC     = 20'h01048;
  localparam logic [19:0] PPS_WIDTH    = 20'h0104C;
  localparam logic [19:0] PPS_CTRL     = 20'h01050;
  localparam logic [19:0] EVENT_LO     = 20'h01060;
  localparam logic [19:0] EVENT_HI     = 20'h01064;
  localparam logic [19:0] EVENT_PHASE  = 20'h01068;
  localparam logic [19:0] EVENT_LEVEL  = 20'h0106C;

  localparam logic [19:0] CODE_CTRL    = 20'h04000;
  localparam logic [19:0] CODE_WINDOW  = 20'h40000;
  localparam logic [7:0]  CODE_STATUS  = 8'h00;
  localparam logic [7:0]  CODE_SCRUB   = 8'h04;

  localparam int IRQ_STROBE_FAULT   = 6;
  localparam int IRQ_STROBE_SKEW    = 7;
  localparam int IRQ_PPS_FIRED      = 12;
  localparam int IRQ_EVENT          = 13;
  localparam int IRQ_EVENT_OVERFLOW = 14;

  localparam logic [31:0] ID_VALUE       = 32'h4457_4B47;
  localparam logic [31:0] CONFIG_VALUE   = 32'(NUM_BANDS) | (32'd12 << 4);
  localparam logic [31:0] ENABLE_BITS    = 32'h001F_FFFF;
  localparam logic [31:0] ENABLE_PATTERN = 32'h5A5A_5A5A;
  localparam logic [31:0] ENABLE_PRESET  = 32'h0000_0300;
  localparam logic [31:0] EPOCH_PRESET   = 32'h1234_5678;
  localparam logic [31:0] SCRUB_PRESET   = 32'h00AB_CDEF;

  // Timing outputs, in the order of the monitor's arrays
  localparam int OUT_IRQ   = 0;
  localparam int OUT_PPS   = 1;
  localparam int OUT_EPOCH = 2;

  function automatic logic [19:0] code_ctrl(int band, logic [7:0] offset);
    return CODE_CTRL + 20'(band * 'h100) + 20'(offset);
  endfunction

  function automatic logic [19:0] code_window(int band);
    return CODE_WINDOW + 20'(band * 'h8000);
  endfunction

  // Edges from the setup to the completion with no reset: 1 for the register
  // unit, 2 for the time unit, 0 for up to FORWARD_LIMIT
  function automatic int unsigned latency_of(logic [19:0] address);
    if (address < 20'h01000) begin
      return 1;
    end
    if (address < 20'h02000) begin
      return 2;
    end
    return 0;
  endfunction

  function automatic string output_name(int index);
    case (index)
      OUT_IRQ: return "irq";
      OUT_PPS: return "pps_out";
      default: return "epoch_out";
    endcase
  endfunction

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  // Edge n is the n-th rising edge and cycle n the period after it
  longint unsigned edge_count = 0;
  event stepped;

  int unsigned errors = 0;
  int unsigned counts[string];
  longint unsigned max_cycles = 64'd400_000;

  string required[$] = '{
      "power-up cases",
      "power-up APB output cycles",
      "power-up timing output cycles",
      "reset APB output cycles",
      "reset timing output cycles",
      "quiet output cycles after a reset",
      "level cycles around a reset",
      "irq high before a reset",
      "pps_out high before a reset",
      "epoch_out high before a reset",
      "transfers meeting a reset",
      "traffic cases",
      "register reads by setup edge",
      "held writes by setup edge",
      "dropped writes",
      "forwarded reads after a reset",
      "time reads",
      "strobe cases",
      "strobe controls",
      "events held across a reset end",
      "event tags after a reset",
      "READY probes"
  };

  function automatic void fail(string message);
    errors++;
    $error("edge %0d: %s", edge_count, message);
  endfunction

  function automatic void count(string name);
    if (counts.exists(name)) begin
      counts[name]++;
    end else begin
      counts[name] = 1;
    end
  endfunction

  // ===========================================================================
  // Stimulus plans
  // ===========================================================================

  // rst_n is sampled low at edges reset_low to reset_high - 1. At power-up it
  // is low from time 0, so the first edge is reset_low.
  longint unsigned reset_low = 1;
  longint unsigned reset_high = POWER_UP_HIGH;

  logic [NUM_BANDS-1:0] strobe_plan[longint unsigned];
  longint unsigned event_from[$];
  longint unsigned event_to[$];

  function automatic void plan_reset(longint unsigned first, int unsigned length);
    if (first < edge_count + 2) begin
      fail($sformatf("reset planned at edge %0d, already driven", first));
    end
    if (edge_count < reset_high + 2) begin
      fail("reset planned before the previous one has acted");
    end
    reset_low  = first;
    reset_high = first + length;
  endfunction

  function automatic void strobe_set(longint unsigned edge_number, logic [NUM_BANDS-1:0] bands);
    if (edge_number < edge_count + 2) begin
      fail($sformatf("strobe planned at edge %0d, already driven", edge_number));
    end
    strobe_plan[edge_number] = bands;
  endfunction

  function automatic void strobe_run(longint unsigned first, int unsigned samples);
    for (int unsigned index = 0; index < samples; index++) begin
      strobe_set(first + 3 * index, '1);
    end
  endfunction

  // event_in sampled high at edges first to last
  function automatic void event_high(longint unsigned first, longint unsigned last);
    event_from.push_back(first);
    event_to.push_back(last);
  endfunction

  function automatic bit event_level(longint unsigned edge_number);
    foreach (event_from[index]) begin
      if (edge_number >= event_from[index] && edge_number <= event_to[index]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Reference model of ticks, strobe causes and event tags
  // ===========================================================================

  typedef struct {
    longint unsigned sample;
    int unsigned     phase;
  } stamp_t;

  bit rst_seen[longint unsigned];
  longint unsigned tick_edges[$];
  logic [31:0] model_irq = '0;
  logic [31:0] sets_at[longint unsigned];
  stamp_t tags_at[longint unsigned];
  stamp_t model_tags[$];
  bit sync_level = 1'b1;

  // The block acts at edge e on rst_n as sampled at edge e - 2
  function automatic bit in_reset(longint unsigned edge_number);
    return edge_number <= 2 || !rst_seen[edge_number-2];
  endfunction

  function automatic void schedule(longint unsigned edge_number, int cause);
    if (sets_at.exists(edge_number)) begin
      sets_at[edge_number] |= 32'(1) << cause;
    end else begin
      sets_at[edge_number] = 32'(1) << cause;
    end
  endfunction

  // Sample count and cycle phase of a cycle after the latest reset
  function automatic stamp_t time_of_cycle(longint unsigned cycle);
    stamp_t stamp;
    stamp.sample = 0;
    stamp.phase  = 15;
    for (int index = tick_edges.size() - 1; index >= 0; index--) begin
      if (tick_edges[index] <= cycle) begin
        stamp.sample = longint'(index);
        stamp.phase  = cycle - tick_edges[index] > 15 ? 15 : int'(cycle - tick_edges[index]);
        break;
      end
    end
    return stamp;
  endfunction

  function automatic longint latest_sample();
    return longint'(tick_edges.size()) - 1;
  endfunction

  // Inputs as sampled at edge e
  function automatic void model_edge(longint unsigned edge_number);
    logic [NUM_BANDS-1:0] strobes = fe_strobe;
    bit have_tick = tick_edges.size() != 0;
    bit tick;
    rst_seen[edge_number] = rst_n;

    if (in_reset(edge_number)) begin
      tick_edges.delete();
      model_irq = '0;
      sets_at.delete();
      tags_at.delete();
      model_tags.delete();
      sync_level = 1'b1;
      return;
    end

    // Causes and tags due at this edge
    if (sets_at.exists(edge_number)) begin
      model_irq |= sets_at[edge_number];
      sets_at.delete(edge_number);
    end
    if (tags_at.exists(edge_number)) begin
      if (model_tags.size() < TAG_SLOTS) begin
        model_tags.push_back(tags_at[edge_number]);
        schedule(edge_number + 1, IRQ_EVENT);
      end else begin
        schedule(edge_number + 1, IRQ_EVENT_OVERFLOW);
      end
      tags_at.delete(edge_number);
    end

    // Tick, refused strobe and skew
    tick = strobes[0] && (!have_tick || edge_number - tick_edges[$] >= 3);
    if (strobes[0] && !tick) begin
      schedule(edge_number + 1, IRQ_STROBE_FAULT);
    end
    for (int band = 1; band < NUM_BANDS; band++) begin
      if (strobes[band] != tick) begin
        schedule(edge_number + 1, IRQ_STROBE_SKEW);
      end
    end
    if (tick) begin
      tick_edges.push_back(edge_number);
    end

    // Event edge after the synchronizer
    if (event_in && !sync_level) begin
      tags_at[edge_number+2] = time_of_cycle(edge_number - 1);
    end
    sync_level = event_in;
  endfunction

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  // Outputs are taken at the falling edge of the cycle they belong to
  logic seen_ready;
  logic seen_error;
  logic [31:0] seen_data;
  longint unsigned seen_cycle = 0;

  // A timing output stays low after a reset until software arms its source
  bit quiet[3] = '{1'b0, 1'b0, 1'b0};

  // Exact levels over a range of cycles, high from high_from to high_to
  longint unsigned level_from[3] = '{0, 0, 0};
  longint unsigned level_to[3] = '{0, 0, 0};
  longint unsigned high_from[3] = '{0, 0, 0};
  longint unsigned high_to[3] = '{0, 0, 0};

  always @(negedge clk) begin
    automatic longint unsigned cycle = edge_count;
    automatic logic levels[3];
    automatic bit power_up = reset_low == 1;
    levels[OUT_IRQ]   = irq;
    levels[OUT_PPS]   = pps_out;
    levels[OUT_EPOCH] = epoch_out;
    seen_ready = pready;
    seen_error = pslverr;
    seen_data  = prdata;
    seen_cycle = cycle;

    // APB outputs in reset
    if (cycle >= reset_low + 1 && cycle <= reset_high) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'h0) begin
        fail($sformatf("cycle %0d of a reset at f %0d r %0d: pready %b pslverr %b prdata %08x",
                       cycle, reset_low, reset_high, pready, pslverr, prdata));
      end
      count(power_up ? "power-up APB output cycles" : "reset APB output cycles");
    end

    // Timing outputs in reset and until their next event
    if (cycle == reset_low + 2) begin
      quiet = '{1'b1, 1'b1, 1'b1};
    end
    for (int index = 0; index < 3; index++) begin
      if (cycle >= reset_low + 2 && cycle <= reset_high + 1) begin
        if (levels[index] !== 1'b0) begin
          fail($sformatf("cycle %0d of a reset at f %0d r %0d: %s %b", cycle, reset_low,
                         reset_high, output_name(index), levels[index]));
        end
        count(power_up ? "power-up timing output cycles" : "reset timing output cycles");
      end else if (cycle > reset_high + 1 && quiet[index]) begin
        if (levels[index] !== 1'b0) begin
          fail($sformatf("cycle %0d after a reset at f %0d r %0d: %s %b before its next event",
                         cycle, reset_low, reset_high, output_name(index), levels[index]));
        end
        count("quiet output cycles after a reset");
      end
      if (cycle >= level_from[index] && cycle <= level_to[index]) begin
        automatic bit expected = cycle >= high_from[index] && cycle <= high_to[index];
        if (levels[index] !== expected) begin
          fail($sformatf("cycle %0d, reset at f %0d r %0d: %s %b, expected %b", cycle,
                         reset_low, reset_high, output_name(index), levels[index], expected));
        end else if (expected) begin
          count($sformatf("%s high before a reset", output_name(index)));
        end
        count("level cycles around a reset");
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  typedef struct {
    string           label;
    bit              write;
    logic [19:0]     address;
    logic [31:0]     data;
    int unsigned     latency;
    longint unsigned setup;         // edge that samples the setup, 0 for the first free one
    longint unsigned drop;          // edge from which PSEL is low, 0 to hold
    logic [31:0]     value_before;  // read value from before the reset, and from after it
    logic [31:0]     value_after;
    logic [31:0]     mask;
    bit              expect_error;
    longint unsigned started;
    longint unsigned first;
    longint unsigned last;
    longint unsigned done;
    bit              finished;
    bit              dropped;
    logic [31:0]     value;
    logic            error;
  } transfer_t;

  localparam int BUS_IDLE   = 0;
  localparam int BUS_SETUP  = 1;
  localparam int BUS_ACCESS = 2;

  transfer_t transfers[$];
  int unsigned bus_index = 0;
  int bus_state = BUS_IDLE;

  function automatic string describe(int unsigned index);
    return $sformatf("%s (%s %05x set up at edge %0d, reset at f %0d r %0d)",
                     transfers[index].label, transfers[index].write ? "write" : "read",
                     transfers[index].address, transfers[index].started, reset_low, reset_high);
  endfunction

  // Completion edges of a setup at the given edge, as Section 2.4 places them
  function automatic void completion_window(longint unsigned setup, int unsigned latency,
                                            output longint unsigned first,
                                            output longint unsigned last);
    longint unsigned low = reset_low;
    longint unsigned high = reset_high;
    if (latency != 0) begin
      if (setup + latency <= low + 1 || setup >= high + 2) begin
        first = setup + latency;
      end else begin
        first = high + 2 + latency;
      end
      last = first;
    end else if (setup + FORWARD_LIMIT <= low + 1 || setup >= high + 2) begin
      first = setup + 1;
      last  = setup + FORWARD_LIMIT;
    end else if (setup >= low + 1) begin
      first = high + 3;
      last  = high + 2 + FORWARD_LIMIT;
    end else begin
      first = setup + 1;
      last  = high + 2 + FORWARD_LIMIT;
    end
  endfunction

  function automatic void start_transfer(longint unsigned edge_number);
    longint unsigned first;
    longint unsigned last;
    completion_window(edge_number, transfers[bus_index].latency, first, last);
    transfers[bus_index].started = edge_number;
    transfers[bus_index].first = first;
    transfers[bus_index].last = last;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = transfers[bus_index].write;
    paddr   = transfers[bus_index].address;
    pwdata  = transfers[bus_index].write ? transfers[bus_index].data : 32'h0;
    pstrb   = transfers[bus_index].write ? 4'hF : 4'h0;
    bus_state = BUS_SETUP;
  endfunction

  function automatic void finish_transfer(longint unsigned edge_number);
    logic [31:0] expected;
    transfers[bus_index].done = edge_number;
    transfers[bus_index].value = seen_data;
    transfers[bus_index].error = seen_error;
    transfers[bus_index].finished = 1'b1;
    if (transfers[bus_index].drop != 0) begin
      fail($sformatf("%s: completed at edge %0d although dropped in reset",
                     describe(bus_index), edge_number));
    end else if (edge_number < transfers[bus_index].first
                 || edge_number > transfers[bus_index].last) begin
      fail($sformatf("%s: completed at edge %0d, expected %0d to %0d", describe(bus_index),
                     edge_number, transfers[bus_index].first, transfers[bus_index].last));
    end
    if (seen_error !== transfers[bus_index].expect_error) begin
      fail($sformatf("%s: PSLVERR %b, expected %b", describe(bus_index), seen_error,
                     transfers[bus_index].expect_error));
    end

    // A read value is that of the cycle two before the completion edge
    expected = edge_number - 2 >= reset_low + 2 ? transfers[bus_index].value_after
                                                 : transfers[bus_index].value_before;
    if (!transfers[bus_index].write
        && ((seen_data ^ expected) & transfers[bus_index].mask) !== 32'h0) begin
      fail($sformatf("%s: read %08x, expected %08x mask %08x", describe(bus_index), seen_data,
                     expected, transfers[bus_index].mask));
    end

    // Writes that let a timing output rise again
    if (transfers[bus_index].write) begin
      if (transfers[bus_index].address == IRQ_ENABLE
          && (transfers[bus_index].data & ENABLE_BITS) != 0) begin
        quiet[OUT_IRQ] = 1'b0;
      end
      if (transfers[bus_index].address == PPS_CTRL) begin
        quiet[OUT_PPS] = 1'b0;
      end
      if (transfers[bus_index].address == EPOCH_CTRL) begin
        quiet[OUT_EPOCH] = 1'b0;
      end
    end
    bus_index++;
    bus_state = BUS_IDLE;
  endfunction

  function automatic void drop_transfer();
    transfers[bus_index].dropped = 1'b1;
    bus_index++;
    bus_state = BUS_IDLE;
  endfunction

  // Runs in cycle edge_number - 1 and drives the bus for edge_number
  function automatic void master(longint unsigned edge_number);
    longint unsigned cycle = edge_number - 1;
    bit released = 1'b0;

    // Completion at the edge that ended the last cycle
    if (bus_state == BUS_ACCESS) begin
      if (seen_cycle != cycle - 1) begin
        fail("monitor out of step with the master");
      end
      if (seen_ready === 1'b1) begin
        finish_transfer(cycle);
      end else if (seen_ready !== 1'b0) begin
        fail($sformatf("%s: pready %b in cycle %0d", describe(bus_index), seen_ready, cycle - 1));
      end else if (transfers[bus_index].drop != 0 && edge_number >= transfers[bus_index].drop) begin
        drop_transfer();
        released = 1'b1;
      end else if (cycle > transfers[bus_index].started + TRANSFER_LIMIT) begin
        fail($sformatf("%s: not completed after %0d cycles", describe(bus_index), TRANSFER_LIMIT));
        drop_transfer();
        released = 1'b1;
      end
    end

    // Access phase
    if (bus_state == BUS_SETUP) begin
      if (transfers[bus_index].drop != 0 && edge_number >= transfers[bus_index].drop) begin
        drop_transfer();
        released = 1'b1;
      end else begin
        penable = 1'b1;
        bus_state = BUS_ACCESS;
      end
    end

    // Next setup
    if (bus_state == BUS_IDLE && !released && bus_index < transfers.size()) begin
      if (transfers[bus_index].setup == 0 || transfers[bus_index].setup <= edge_number) begin
        if (transfers[bus_index].setup != 0 && transfers[bus_index].setup < edge_number) begin
          fail($sformatf("%s: setup edge %0d missed, bus busy", transfers[bus_index].label,
                         transfers[bus_index].setup));
        end
        start_transfer(edge_number);
      end
    end
    if (bus_state == BUS_IDLE) begin
      psel    = 1'b0;
      penable = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Edge engine
  // ===========================================================================

  // Inputs change 1 ns after an edge and are sampled at the next one
  function automatic void drive(longint unsigned edge_number);
    rst_n     = !(edge_number >= reset_low && edge_number < reset_high);
    fe_strobe = strobe_plan.exists(edge_number) ? strobe_plan[edge_number] : '0;
    event_in  = event_level(edge_number);
    master(edge_number);
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      edge_count++;
      if (edge_count >= max_cycles) begin
        if (bus_index < transfers.size()) begin
          $display("on the bus: %s, state %0d, setup %0d, index %0d of %0d", describe(bus_index),
                   bus_state, transfers[bus_index].setup, bus_index, transfers.size());
        end
        $fatal(1, "watchdog: %0d cycles", edge_count);
      end
      model_edge(edge_count);
      #1;
      drive(edge_count + 1);
      ->stepped;
    end
  end

  task automatic wait_edge(longint unsigned edge_number);
    if (edge_count > edge_number) begin
      fail($sformatf("edge %0d already passed", edge_number));
    end
    while (edge_count < edge_number) begin
      @(stepped);
    end
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  function automatic int unsigned queue_transfer(string label, bit write, logic [19:0] address,
                                                 logic [31:0] data, longint unsigned setup = 0,
                                                 longint unsigned drop = 0);
    transfer_t transfer;
    if (setup != 0 && setup < edge_count + 2) begin
      fail($sformatf("%s: setup at edge %0d, already driven", label, setup));
    end
    transfer.label        = label;
    transfer.write        = write;
    transfer.address      = address;
    transfer.data         = data;
    transfer.latency      = latency_of(address);
    transfer.setup        = setup;
    transfer.drop         = drop;
    transfer.value_before = '0;
    transfer.value_after  = '0;
    transfer.mask         = '0;
    transfer.expect_error = 1'b0;
    transfer.started      = 0;
    transfer.first        = 0;
    transfer.last         = 0;
    transfer.done         = 0;
    transfer.finished     = 1'b0;
    transfer.dropped      = 1'b0;
    transfer.value        = '0;
    transfer.error        = 1'b0;
    transfers.push_back(transfer);
    return transfers.size() - 1;
  endfunction

  function automatic void expect_value(int unsigned index, logic [31:0] value_before,
                                       logic [31:0] value_after, logic [31:0] mask,
                                       bit error = 1'b0);
    transfers[index].value_before = value_before;
    transfers[index].value_after  = value_after;
    transfers[index].mask         = mask;
    transfers[index].expect_error = error;
  endfunction

  task automatic wait_transfer(int unsigned index);
    while (!transfers[index].finished && !transfers[index].dropped) begin
      @(stepped);
    end
  endtask

  task automatic write_reg(logic [19:0] address, logic [31:0] data, string label);
    int unsigned index = queue_transfer(label, 1'b1, address, data);
    wait_transfer(index);
  endtask

  task automatic check_reg(logic [19:0] address, logic [31:0] expected, logic [31:0] mask,
                           string label, bit error = 1'b0);
    int unsigned index = queue_transfer(label, 1'b0, address, '0);
    expect_value(index, expected, expected, mask, error);
    wait_transfer(index);
  endtask

  // TIME_LO against the model at the cycle its value is taken from, then
  // TIME_HI and STATUS, which it latches
  task automatic check_time(string label, longint unsigned setup = 0);
    int unsigned index;
    stamp_t stamp;
    index = queue_transfer({label, ", TIME_LO"}, 1'b0, TIME_LO, '0, setup);
    wait_transfer(index);
    if (!transfers[index].finished) begin
      return;
    end
    stamp = time_of_cycle(transfers[index].done - 2);
    if (transfers[index].value !== stamp.sample[31:0]) begin
      fail($sformatf("%s: TIME_LO %0d completed at edge %0d, expected sample %0d", label,
                     transfers[index].value, transfers[index].done, stamp.sample));
    end
    check_reg(TIME_HI, stamp.sample[63:32], '1, {label, ", TIME_HI"});
    check_reg(STATUS, 32'(stamp.phase), 32'hF, {label, ", STATUS"});
    count("time reads");
  endtask

  task automatic check_irq_status(string label);
    check_reg(IRQ_STATUS, model_irq, '1, {label, ", IRQ_STATUS"});
  endtask

  // Reset of the given length planned a few edges ahead, then settled
  task automatic reset_block(int unsigned length);
    plan_reset(edge_count + 4, length);
    wait_edge(reset_high + SETTLE);
  endtask

  function automatic void levels_off();
    level_from = '{0, 0, 0};
    level_to   = '{0, 0, 0};
    high_from  = '{0, 0, 0};
    high_to    = '{0, 0, 0};
  endfunction

  // ===========================================================================
  // Power-up from unknown values
  // ===========================================================================

  // rst_n and event_in are low and high from time 0, strobes come before and
  // in the reset, and a read of ID is held from its setup at edge 3
  task automatic test_power_up();
    longint unsigned high = reset_high;
    int unsigned index;
    string label = "power-up";
    event_in = 1'b1;
    event_high(0, high + 6);
    strobe_set(2, '1);
    strobe_set(4, '1);
    strobe_set(7, '1);
    strobe_set(high, '1);
    strobe_set(high + 1, '1);
    strobe_run(high + 2, 8);
    index = queue_transfer({label, ", ID held from edge 3"}, 1'b0, ID, '0, 3);
    expect_value(index, ID_VALUE, ID_VALUE, '1);
    wait_transfer(index);
    wait_edge(high + 2 + 3 * 8 + SETTLE);

    check_reg(CONFIG, CONFIG_VALUE, 32'hFFF, {label, ", CONFIG"});
    check_reg(STATUS, 0, 32'hF, {label, ", STATUS before a TIME_LO read"});
    check_time(label);
    check_reg(EVENT_LEVEL, 0, 32'hF, {label, ", EVENT_LEVEL with event_in high from time 0"});
    check_reg(EVENT_LO, 0, '1, {label, ", EVENT_LO of an empty FIFO"}, 1'b1);
    check_irq_status(label);
    count("power-up cases");
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  // PPS high with PPS_FIRED raising irq, an epoch on the tick at f or f + 1,
  // event marks before and in the reset, and back-to-back APB transfers
  // across it
  task automatic test_traffic(int unsigned length, bit epoch_at_first);
    longint unsigned base;
    longint unsigned pps_sample;
    longint unsigned epoch_sample;
    longint unsigned pps_tick;
    longint unsigned epoch_tick;
    longint unsigned low;
    longint unsigned high;
    int unsigned index;
    int unsigned first_index;
    string label = $sformatf("traffic, reset of %0d edges, epoch tick at f%s", length,
                             epoch_at_first ? "" : " + 1");

    $display("edge %0d: %s", edge_count, label);
    strobe_plan.delete();
    event_from.delete();
    event_to.delete();
    reset_block(3);
    base = edge_count + 5;
    strobe_run(base, 1500);
    wait_edge(base + 12);

    // PPS, its interrupt and the epoch
    write_reg(IRQ_ENABLE, 32'(1) << IRQ_PPS_FIRED, {label, ", IRQ_ENABLE"});
    pps_sample = latest_sample() + 40;
    write_reg(PPS_LO, pps_sample[31:0], {label, ", PPS_LO"});
    write_reg(PPS_HI, 0, {label, ", PPS_HI"});
    write_reg(PPS_FRAC, 0, {label, ", PPS_FRAC"});
    write_reg(PPS_WIDTH, 3000, {label, ", PPS_WIDTH"});
    write_reg(PPS_CTRL, 1, {label, ", PPS_CTRL"});
    epoch_sample = latest_sample() + 200;
    write_reg(EPOCH_LO, epoch_sample[31:0], {label, ", EPOCH_LO"});
    write_reg(EPOCH_HI, 0, {label, ", EPOCH_HI"});
    write_reg(EPOCH_PERIOD, 0, {label, ", EPOCH_PERIOD"});
    write_reg(EPOCH_CTRL, 1, {label, ", EPOCH_CTRL"});
    pps_tick = base + 3 * pps_sample;
    epoch_tick = base + 3 * epoch_sample;

    low = epoch_at_first ? epoch_tick : epoch_tick - 1;
    if (low < pps_tick + 20) begin
      fail($sformatf("%s: reset at %0d too close to the PPS tick at %0d", label, low, pps_tick));
    end
    plan_reset(low, length);
    high = reset_high;
    $display("edge %0d: reset at f %0d r %0d, PPS tick %0d, epoch tick %0d", edge_count, low, high,
             pps_tick, epoch_tick);

    // Exact levels: PPS from its tick, irq two cycles later, both until f + 1
    level_from = '{edge_count + 2, edge_count + 2, edge_count + 2};
    level_to   = '{high + 60, high + 60, high + 60};
    high_from  = '{pps_tick + 3, pps_tick + 1, epoch_at_first ? epoch_tick + 1 : 0};
    high_to    = '{low + 1, low + 1, epoch_at_first ? epoch_tick + 1 : 0};

    event_high(low - 40, low - 38);
    event_high(low + 1, high + 6);

    // Register-unit and time-unit transfers back to back across the reset
    wait_edge(low - 30);
    first_index = transfers.size();
    for (int step = 0; step < 48; step++) begin
      case (step % 6)
        0: begin
          index = queue_transfer({label, ", ID"}, 1'b0, ID, '0);
          expect_value(index, ID_VALUE, ID_VALUE, '1);
        end
        1: begin
          index = queue_transfer({label, ", IRQ_ENABLE"}, 1'b0, IRQ_ENABLE, '0);
          expect_value(index, 32'(1) << IRQ_PPS_FIRED, 0, '1);
        end
        2: begin
          index = queue_transfer({label, ", DUMP_READY_0 zero write"}, 1'b1, DUMP_READY_0, '0);
        end
        3: begin
          index = queue_transfer({label, ", EPOCH_LO"}, 1'b0, EPOCH_LO, '0);
          expect_value(index, epoch_sample[31:0], 0, '1);
        end
        4: begin
          index = queue_transfer({label, ", CONFIG"}, 1'b0, CONFIG, '0);
          expect_value(index, CONFIG_VALUE, CONFIG_VALUE, 32'hFFF);
        end
        default: begin
          index = queue_transfer({label, ", PPS_LO"}, 1'b0, PPS_LO, '0);
          expect_value(index, pps_sample[31:0], 0, '1);
        end
      endcase
    end
    wait_transfer(index);
    wait_edge(edge_count > high + 70 ? edge_count : high + 70);
    levels_off();
    for (int unsigned item = first_index; item < transfers.size(); item++) begin
      if (transfers[item].started + 3 >= low && transfers[item].started <= high + 2) begin
        count("transfers meeting a reset");
      end
    end

    // State after the reset
    check_reg(STATUS, 0, 32'hF, {label, ", STATUS before a TIME_LO read"});
    check_time(label);
    check_irq_status(label);
    check_reg(IRQ_ENABLE, 0, '1, {label, ", IRQ_ENABLE after reset"});
    check_reg(PPS_CTRL, 0, 32'h1, {label, ", PPS_CTRL.ARMED after reset"});
    check_reg(EPOCH_CTRL, 0, 32'h1, {label, ", EPOCH_CTRL.ACTIVE after reset"});
    check_reg(EPOCH_SEQ, 0, '1, {label, ", EPOCH_SEQ after reset"});
    check_reg(MEAS_LEVEL, 0, 32'h3FF, {label, ", MEAS_LEVEL after reset"});
    check_reg(EVENT_LEVEL, 32'(model_tags.size()), 32'hF, {label, ", EVENT_LEVEL after reset"});
    check_reg(PPS_LO, 0, '1, {label, ", PPS_LO after reset"});
    check_reg(EPOCH_LO, 0, '1, {label, ", EPOCH_LO after reset"});
    count("traffic cases");
  endtask

  // ===========================================================================
  // APB setups on every edge around a reset
  // ===========================================================================

  // An edge given relative to f, which can be before it
  function automatic longint unsigned shifted(longint unsigned edge_number, int offset);
    return longint'(edge_number) + longint'(offset);
  endfunction

  function automatic string edge_name(int offset);
    if (offset == 0) begin
      return "f";
    end
    return offset < 0 ? $sformatf("f - %0d", -offset) : $sformatf("f + %0d", offset);
  endfunction

  task automatic sweep_read(int unsigned length, int offset);
    longint unsigned low = edge_count + 8;
    int unsigned index;
    string label = $sformatf("ID, setup at %s, reset of %0d edges", edge_name(offset), length);
    plan_reset(low, length);
    index = queue_transfer(label, 1'b0, ID, '0, shifted(low, offset));
    expect_value(index, ID_VALUE, ID_VALUE, '1);
    wait_transfer(index);
    wait_edge(reset_high + SETTLE);
    count("register reads by setup edge");
  endtask

  // A held write set up at f + 1 or later takes effect at its decode after
  // the reset, one completed at f + 1 or earlier is lost to it. A dropped
  // write leaves nothing.
  task automatic sweep_write(int unsigned length, int offset, bit dropped);
    longint unsigned low;
    longint unsigned setup;
    longint unsigned drop;
    logic [31:0] expected;
    int unsigned index;
    string label = $sformatf("IRQ_ENABLE write %s, setup at %s, reset of %0d edges",
                             dropped ? "dropped" : "held", edge_name(offset), length);
    write_reg(IRQ_ENABLE, ENABLE_PRESET, {label, ", preset"});
    low = edge_count + 8;
    plan_reset(low, length);
    setup = shifted(low, offset);
    drop = dropped ? (setup + 1 > low + 2 ? setup + 1 : low + 2) : 0;
    index = queue_transfer(label, 1'b1, IRQ_ENABLE, ENABLE_PATTERN, setup, drop);
    wait_transfer(index);
    wait_edge(reset_high + SETTLE);
    if (dropped && !transfers[index].dropped) begin
      fail({label, ": not dropped"});
    end
    expected = !dropped && offset >= 1 ? ENABLE_PATTERN & ENABLE_BITS : 32'h0;
    check_reg(IRQ_ENABLE, expected, '1, {label, ", read back"});
    check_irq_status(label);
    count(dropped ? "dropped writes" : "held writes by setup edge");
  endtask

  // Forwarded reads at r, r + 1 and r + 2, each of a register written before
  // the reset or with a reset value of its own
  task automatic sweep_forwarded(int unsigned length, int offset, int target, int band);
    longint unsigned low;
    logic [19:0] address;
    logic [31:0] expected = '0;
    logic [31:0] mask = '1;
    bit error = 1'b0;
    int unsigned index;
    string name;
    case (target)
      0: begin
        address = TIME_LO;
        name = "TIME_LO";
      end
      1: begin
        address = EPOCH_LO;
        name = "EPOCH_LO";
        write_reg(EPOCH_LO, EPOCH_PRESET, "EPOCH_LO preset");
      end
      2: begin
        address = code_ctrl(band, CODE_STATUS);
        name = $sformatf("CODE_STATUS of band %0d", band);
        mask = 32'h1;
      end
      3: begin
        address = code_ctrl(band, CODE_SCRUB);
        name = $sformatf("CODE_SCRUB of band %0d", band);
        mask = 32'h00FF_FFFF;
        write_reg(address, SCRUB_PRESET, {name, " preset"});
      end
      default: begin
        address = code_window(band);
        name = $sformatf("code SRAM window of band %0d", band);
        mask = '0;
        error = 1'b1;
      end
    endcase
    name = $sformatf("%s, setup at %s, reset of %0d edges", name, edge_name(offset), length);

    strobe_plan.delete();
    low = edge_count + 8;
    plan_reset(low, length);
    index = queue_transfer(name, 1'b0, address, '0, shifted(low, offset));
    expect_value(index, expected, expected, mask, error);
    wait_transfer(index);
    if (target == 0) begin
      check_reg(STATUS, 15, 32'hF, {name, ", STATUS latched before the first tick"});
    end
    wait_edge(reset_high + SETTLE);
    count("forwarded reads after a reset");
  endtask

  task automatic test_setup_sweep(int unsigned length);
    $display("edge %0d: setups around a reset of %0d edges", edge_count, length);
    strobe_plan.delete();
    event_from.delete();
    event_to.delete();
    for (int offset = -1; offset <= int'(length) + 3; offset++) begin
      sweep_read(length, offset);
      sweep_write(length, offset, 1'b0);
    end
    for (int offset = 1; offset <= int'(length); offset++) begin
      sweep_write(length, offset, 1'b1);
    end
    for (int offset = int'(length); offset <= int'(length) + 2; offset++) begin
      sweep_forwarded(length, offset, 0, 0);
      sweep_forwarded(length, offset, 1, 0);
      for (int band = 0; band < NUM_BANDS; band++) begin
        for (int target = 2; target <= 4; target++) begin
          sweep_forwarded(length, offset, target, band);
        end
      end
    end
  endtask

  // ===========================================================================
  // Sample strobes around a reset
  // ===========================================================================

  // Strobes at f, f + 1, every edge from f + 2 to r + 1, then the first
  // nominal one at r + 2 or at r + 4. With two bands the strobes in reset
  // are skewed.
  task automatic test_strobes(int unsigned length, bit tick_at_r2);
    logic [NUM_BANDS-1:0] band_zero = 1;
    logic [NUM_BANDS-1:0] band_rest = NUM_BANDS > 1 ? ~band_zero : '1;
    longint unsigned base;
    longint unsigned low;
    longint unsigned high;
    longint unsigned first_tick;
    longint unsigned control;
    string label = $sformatf("strobes, reset of %0d edges, first tick at r + %0d", length,
                             tick_at_r2 ? 2 : 4);

    $display("edge %0d: %s", edge_count, label);
    strobe_plan.delete();
    event_from.delete();
    event_to.delete();
    reset_block(3);
    base = edge_count + 5;
    strobe_run(base, 12);
    low = base + 3 * 11;
    plan_reset(low, length);
    high = reset_high;
    strobe_set(low + 1, '1);
    for (longint unsigned edge_number = low + 2; edge_number <= high; edge_number++) begin
      strobe_set(edge_number, edge_number == low + 2 ? (NUM_BANDS > 1 ? band_zero : '1) : band_rest);
    end
    strobe_set(high + 1, '1);
    first_tick = tick_at_r2 ? high + 2 : high + 4;
    strobe_run(first_tick, 10);

    // Time reads just after the reset and once the strobes have stopped
    wait_edge(high);
    check_time({label, ", TIME_LO set up at r + 3"}, high + 3);
    check_time({label, ", TIME_LO set up at r + 12"}, high + 12);
    wait_edge(first_tick + 3 * 9 + SETTLE);
    check_time(label);
    if (latest_sample() != 9) begin
      fail($sformatf("%s: model holds %0d samples", label, latest_sample() + 1));
    end
    check_irq_status(label);
    count("strobe cases");

    // A refused strobe and, with two bands, a skewed one set their causes
    control = edge_count + 6;
    strobe_set(control, '1);
    strobe_set(control + 1, '1);
    if (NUM_BANDS > 1) begin
      strobe_set(control + 8, band_rest);
    end
    wait_edge(control + 20);
    if (!model_irq[IRQ_STROBE_FAULT] || (NUM_BANDS > 1 && !model_irq[IRQ_STROBE_SKEW])) begin
      fail({label, ": control strobes set no cause in the model"});
    end
    check_irq_status({label, ", control strobes"});
    count("strobe controls");
  endtask

  // ===========================================================================
  // Event marks around a reset
  // ===========================================================================

  // event_in high over an interval that meets the end of the reset. Only a
  // rise sampled at r + 3 or later is an event.
  task automatic test_event(int unsigned length, int variant);
    longint unsigned base;
    longint unsigned low;
    longint unsigned high;
    longint unsigned first;
    longint unsigned last;
    int unsigned index;
    int unsigned tags;
    string label;

    strobe_plan.delete();
    event_from.delete();
    event_to.delete();
    reset_block(3);
    base = edge_count + 5;
    strobe_run(base, 16);
    low = base + 3 * 15;
    plan_reset(low, length);
    high = reset_high;
    strobe_run(high + 2, 30);
    case (variant)
      0: begin
        first = low - 8;
        last  = high + 12;
        label = "from f - 8 to r + 12";
      end
      1: begin
        first = low + 1;
        last  = high + 12;
        label = "from f + 1 to r + 12";
      end
      2: begin
        first = high + 1;
        last  = high + 8;
        label = "from r + 1 to r + 8";
      end
      3: begin
        first = high + 2;
        last  = high + 8;
        label = "from r + 2 to r + 8";
      end
      4: begin
        first = high + 3;
        last  = high + 4;
        label = "at r + 3 and r + 4";
      end
      default: begin
        first = high + 4;
        last  = high + 5;
        label = "at r + 4 and r + 5";
      end
    endcase
    event_high(first, last);
    label = $sformatf("event_in high %s, reset of %0d edges", label, length);
    $display("edge %0d: %s", edge_count, label);
    wait_edge(high + 2 + 3 * 30 + SETTLE);

    tags = model_tags.size();
    if (tags != (variant >= 4 ? 1 : 0)) begin
      fail($sformatf("%s: model holds %0d tags", label, tags));
    end
    check_reg(EVENT_LEVEL, 32'(tags), 32'hF, {label, ", EVENT_LEVEL"});
    while (model_tags.size() != 0) begin
      stamp_t tag = model_tags.pop_front();
      check_reg(EVENT_LO, tag.sample[31:0], '1, {label, ", EVENT_LO"});
      check_reg(EVENT_HI, tag.sample[63:32], '1, {label, ", EVENT_HI"});
      check_reg(EVENT_PHASE, 32'(tag.phase), 32'hF, {label, ", EVENT_PHASE"});
    end
    check_reg(EVENT_LO, 0, '1, {label, ", EVENT_LO of an empty FIFO"}, 1'b1);
    check_irq_status(label);
    count(tags != 0 ? "event tags after a reset" : "events held across a reset end");
  endtask

  // ===========================================================================
  // Code SRAM READY after a reset
  // ===========================================================================

  task automatic test_ready(int band, int unsigned cycle);
    longint unsigned low = edge_count + 6;
    int unsigned index;
    logic [31:0] expected = cycle >= READY_CYCLE ? 32'h1 : 32'h0;
    string label = $sformatf("CODE_STATUS of band %0d set up in cycle r + %0d", band, cycle);
    $display("edge %0d: %s", edge_count, label);
    strobe_plan.delete();
    plan_reset(low, 2);
    index = queue_transfer(label, 1'b0, code_ctrl(band, CODE_STATUS), '0, reset_high + cycle + 1);
    expect_value(index, expected, expected, 32'h1);
    wait_transfer(index);
    count("READY probes");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    test_power_up();
    foreach (LENGTHS[index]) begin
      test_traffic(LENGTHS[index], 1'b1);
      test_traffic(LENGTHS[index], 1'b0);
    end
    foreach (LENGTHS[index]) begin
      test_setup_sweep(LENGTHS[index]);
    end
    foreach (LENGTHS[index]) begin
      test_strobes(LENGTHS[index], 1'b1);
      test_strobes(LENGTHS[index], 1'b0);
    end
    foreach (LENGTHS[index]) begin
      for (int variant = 0; variant < 6; variant++) begin
        test_event(LENGTHS[index], variant);
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      test_ready(band, READY_CYCLE - 1);
      test_ready(band, READY_CYCLE);
    end
    wait_edge(edge_count + 10);

    // Summary
    foreach (required[index]) begin
      if (!counts.exists(required[index])) begin
        fail($sformatf("case never exercised: %s", required[index]));
      end
    end
    $display("Reset checks, %0d bands:", NUM_BANDS);
    foreach (counts[name]) begin
      automatic string padded = name;
      while (padded.len() < 36) begin
        padded = {padded, " "};
      end
      $display("  %s %0d", padded, counts[name]);
    end
    $display("%0d transfers, %0d cycles", transfers.size(), edge_count);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
