// =============================================================================
// tb_collide.sv : top-level requests placed on the cycle they meet
// =============================================================================

module tb_collide;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings and register map
  // ===========================================================================

  localparam int unsigned TRANSFER_LIMIT = 2_000;
  localparam int unsigned FORWARD_LIMIT  = TRANSFER_LIMIT;
  localparam int unsigned RESET_CYCLES   = 6;
  localparam int unsigned ATTEMPTS       = 4;
  localparam bit          SCRAMBLE_IDLE  = 1'b1;

  localparam logic [19:0] IRQ_STATUS   = 20'h00020;
  localparam logic [19:0] DUMP_READY_0 = 20'h00030;
  localparam logic [19:0] LOCK_LOSS_0  = 20'h00040;
  localparam logic [19:0] ACQ_BASE     = 20'h02000;
  localparam logic [19:0] CODE_CTRL    = 20'h04000;
  localparam logic [19:0] CODE_RAM     = 20'h40000;
  localparam logic [19:0] BAND_BASE    = 20'h10000;

  // Staging, commit and channel windows of band 0
  localparam logic [11:0] P_CODE        = 12'h000;
  localparam logic [11:0] P_TAPS        = 12'h004;
  localparam logic [11:0] P_INIT        = 12'h008;
  localparam logic [11:0] P_BASE        = 12'h00C;
  localparam logic [11:0] D_CODE        = 12'h024;
  localparam logic [11:0] D_TAPS        = 12'h028;
  localparam logic [11:0] D_INIT        = 12'h02C;
  localparam logic [11:0] D_BASE        = 12'h030;
  localparam logic [11:0] WEIGHTS       = 12'h048;
  localparam logic [11:0] SPACING       = 12'h04C;
  localparam logic [11:0] INTEG         = 12'h050;
  localparam logic [11:0] RATE          = 12'h054;
  localparam logic [11:0] AID           = 12'h058;
  localparam logic [11:0] CARRIER_INIT  = 12'h05C;
  localparam logic [11:0] CODE_FRAC     = 12'h064;
  localparam logic [11:0] START_LO      = 12'h068;
  localparam logic [11:0] START_HI      = 12'h06C;
  localparam logic [11:0] LOOP          = 12'h070;
  localparam logic [11:0] LOCK_ON       = 12'h090;
  localparam logic [11:0] COMMIT        = 12'h100;
  localparam logic [11:0] COMMIT_STATUS = 12'h104;

  localparam logic [7:0] CH_STATUS   = 8'h00;
  localparam logic [7:0] OVR_CARRIER = 8'h04;
  localparam logic [7:0] OVR_CODE    = 8'h08;
  localparam logic [7:0] SLEW        = 8'h0C;
  localparam logic [7:0] CARRIER     = 8'h10;
  localparam logic [7:0] CODE_RATE   = 8'h14;
  localparam logic [7:0] LOOP_STATUS = 8'h20;

  localparam int DUMP_STATUS  = 0;
  localparam int DUMP_T_LO    = 13;
  localparam int DUMP_CARRIER = 15;
  localparam int DUMP_CODE    = 16;

  localparam int MODE_UPDATE = 0;
  localparam int MODE_START  = 1;
  localparam int MODE_STOP   = 2;

  localparam int RESULT_APPLIED   = 0;
  localparam int RESULT_NOT_READY = 3;

  localparam int STATE_IDLE  = 0;
  localparam int STATE_ARMED = 1;
  localparam int STATE_RUN   = 2;

  // Channel set-up: a 1,023-chip Gold code at 1/30 chip per sample
  localparam int unsigned   LENGTH     = 1023;
  localparam logic [31:0]   BASE_RATE  = 32'h0888_8889;
  localparam logic [31:0]   INIT_WORD  = 32'd139_950;
  localparam logic [23:0]   AID_SCALE  = 24'd174_300;
  localparam int unsigned   START_LEAD = 40;

  function automatic logic [19:0] band(logic [11:0] offset);
    return BAND_BASE + 20'(offset);
  endfunction

  function automatic logic [19:0] window(int channel, logic [7:0] offset);
    return BAND_BASE + 20'h00800 + 20'(channel * 'h40) + 20'(offset);
  endfunction

  function automatic logic [19:0] dump(int channel, int word);
    return BAND_BASE + 20'h01000 + 20'(channel * 'h80) + 20'(4 * word);
  endfunction

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned points = 0;
  longint unsigned max_cycles = 64'd40_000_000;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Edges, strobes and sample codes
  // ===========================================================================

  // Edge n is the n-th rising edge, cycle n follows it. Sample t ticks at edge
  // first_tick + 3 * t for as long as the strobes run.
  longint unsigned edges = 0;
  longint unsigned first_tick = 0;
  bit strobes_on = 1'b0;
  bit noise_on = 1'b0;

  // Codes are a hash of the sample count, so every attempt after a reset sees
  // the same input
  function automatic logic [7:0] noise(longint unsigned sample);
    logic [31:0] mixed = 32'(sample) * 32'h9E37_79B1;
    return mixed[23:16] ^ mixed[31:24];
  endfunction

  // Cycle in which irq last rose
  logic irq_before = 1'b0;
  longint unsigned irq_rise = 0;

  always @(posedge clk) begin
    edges = edges + 1;
    if (edges >= max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", edges);
    end
    if (irq === 1'b1 && irq_before !== 1'b1) begin
      irq_rise = edges - 1;
    end
    irq_before = irq;
    if (strobes_on && edges + 1 >= first_tick && (edges + 1 - first_tick) % 3 == 0) begin
      automatic longint unsigned sample = (edges + 1 - first_tick) / 3;
      automatic logic [7:0] codes = noise_on ? noise(sample) : 8'h00;
      fe_strobe <= '1;
      for (int index = 0; index < NUM_BANDS; index++) begin
        fe_i[index] <= codes[7:4];
        fe_q[index] <= codes[3:0];
      end
    end else begin
      fe_strobe <= '0;
    end
  end

  function automatic longint unsigned tick_edge(longint unsigned sample);
    return first_tick + 3 * sample;
  endfunction

  // Latest sample ticked at or before the current edge
  function automatic longint unsigned sample_now();
    return edges < first_tick ? 0 : (edges - first_tick) / 3;
  endfunction

  `include "tb_apb.svh"

  task automatic wait_edge(longint unsigned edge_number);
    if (edges > edge_number) begin
      fail($sformatf("edge %0d already passed (now %0d)", edge_number, edges));
    end
    while (edges < edge_number) begin
      step();
    end
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================

  // done is the cycle in which PREADY is high
  task automatic apb_timed(input bit write, input logic [19:0] address, input logic [31:0] data,
                           output logic [31:0] value, output logic error,
                           output longint unsigned done);
    apb(write, address, data, value, error);
    done = edges - 1;
  endtask

  task automatic write(input logic [19:0] address, input logic [31:0] data,
                       input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    longint unsigned done;
    apb_timed(1'b1, address, data, unused, error, done);
    if (error !== expect_error) begin
      fail($sformatf("write %08x to %05x: PSLVERR %b, expected %b", data, address, error,
                     expect_error));
    end
  endtask

  task automatic read(input logic [19:0] address, output logic [31:0] value);
    logic error;
    longint unsigned done;
    apb_timed(1'b0, address, '0, value, error, done);
    if (error) begin
      fail($sformatf("read of %05x: PSLVERR", address));
    end
  endtask

  task automatic check(input logic [19:0] address, input logic [31:0] expected,
                       input logic [31:0] mask, input string what);
    logic [31:0] value;
    read(address, value);
    if (((value ^ expected) & mask) != 0) begin
      fail($sformatf("%s: %05x reads %08x, expected %08x mask %08x", what, address, value,
                     expected, mask));
    end
  endtask

  // A write whose PREADY cycle is meant to be target, given the access cycles
  // of the register. done returns the cycle it completed in.
  task automatic write_at(input logic [19:0] address, input logic [31:0] data,
                          input longint unsigned target, input int unsigned latency,
                          output logic error, output longint unsigned done);
    logic [31:0] unused;
    wait_edge(target - latency);
    apb_timed(1'b1, address, data, unused, error, done);
  endtask

  // Access cycles of a write, setup excluded, measured on a harmless write
  task automatic measure_latency(input logic [19:0] address, input logic [31:0] data,
                                 output int unsigned latency);
    logic [31:0] unused;
    logic error;
    longint unsigned start;
    longint unsigned done;
    start = edges;
    apb_timed(1'b1, address, data, unused, error, done);
    latency = int'(done - start);
  endtask

  // ===========================================================================
  // Reset and channels
  // ===========================================================================

  longint unsigned reset_rise = 0;

  // rst_n is first sampled high at reset_rise, the first tick three edges later
  task automatic reset_block(input bit strobes = 1'b1);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    strobes_on = 1'b0;
    step(RESET_CYCLES);
    rst_n = 1'b1;
    reset_rise = edges + 1;
    first_tick = reset_rise + 3;
    strobes_on = strobes;
    step(2);
  endtask

  task automatic wait_ready();
    logic [31:0] value;
    do begin
      read(CODE_CTRL, value);
    end while (!value[0]);
  endtask

  // Channel configuration and its boundary arithmetic
  typedef struct {
    int unsigned k;
    logic [31:0] carrier;
    logic [31:0] loop_bits;
    logic [31:0] jump_count;
    logic [31:0] memory_base;
    bit memory;
    logic [31:0] thresholds[4];
  } config_t;

  function automatic config_t default_config();
    config_t setting;
    setting.k = 1;
    setting.carrier = INIT_WORD;
    setting.loop_bits = 32'h3;
    setting.jump_count = 0;
    setting.memory_base = 0;
    setting.memory = 1'b0;
    setting.thresholds = '{0, 0, 0, 0};
    return setting;
  endfunction

  // Aiding term and clamped code rate of a carrier and code word
  function automatic longint aiding(logic [31:0] carrier);
    longint product = longint'($signed(carrier)) * longint'($signed(AID_SCALE)) + (64'sd1 << 27);
    return product >>> 28;
  endfunction

  function automatic logic [31:0] code_rate(logic [31:0] carrier, logic [31:0] code);
    longint rate = longint'(BASE_RATE) + longint'($signed(code)) + aiding(carrier);
    longint low = longint'(BASE_RATE) - longint'(BASE_RATE >> 7);
    longint high = longint'(BASE_RATE) + longint'(BASE_RATE >> 7);
    return 32'(rate < low ? low : rate > high ? high : rate);
  endfunction

  // First sample after from at which the code has moved chips more chips,
  // fraction holds the chip fraction at from and returns it at the result
  function automatic longint unsigned advance(longint unsigned from, longint unsigned chips,
                                              logic [31:0] rate, longint slew,
                                              inout longint unsigned fraction);
    longint unsigned need = (chips << 32) - fraction - longint'(slew);
    longint unsigned steps = (need + rate - 1) / rate;
    fraction = fraction + steps * rate + longint'(slew) - (chips << 32);
    return from + steps;
  endfunction

  task automatic stage(input config_t setting, input longint unsigned start);
    logic [31:0] code = setting.memory ? (32'(LENGTH) | (32'h1 << 24)) : (32'(LENGTH) | (32'd10 << 16));
    write(band(P_CODE), code);
    write(band(P_TAPS), 32'h03A6_0204);
    write(band(P_INIT), 32'h03FF_03FF);
    write(band(P_BASE), setting.memory_base);
    write(band(D_CODE), 32'(LENGTH) | (32'd10 << 16));
    write(band(D_TAPS), 32'h03A6_0204);
    write(band(D_INIT), 32'h0155_02AA);
    write(band(D_BASE), 0);
    write(band(WEIGHTS), 32'h0001_0001);
    write(band(SPACING), 32'h0000_1008);
    write(band(INTEG), setting.k);
    write(band(RATE), BASE_RATE);
    write(band(AID), 32'(AID_SCALE));
    write(band(CARRIER_INIT), setting.carrier);
    write(band(CODE_FRAC), 0);
    write(band(START_LO), start[31:0]);
    write(band(START_HI), start[63:32]);
    write(band(LOOP), setting.loop_bits | (setting.jump_count << 16));
    foreach (setting.thresholds[index]) begin
      write(band(LOCK_ON + 12'(4 * index)), setting.thresholds[index]);
    end
  endtask

  // Polls COMMIT_STATUS until the commit ends and checks its result
  task automatic wait_commit(input int channel, input int result, input string what);
    logic [31:0] value;
    longint unsigned begin_edge = edges;
    do begin
      read(band(COMMIT_STATUS), value);
      if (edges > begin_edge + 300_000) begin
        fail($sformatf("%s: commit still pending", what));
        return;
      end
    end while (value[0]);
    if (value[5:4] != 2'(result) || value[11:8] != 4'(channel)) begin
      fail($sformatf("%s: COMMIT_STATUS %08x, expected result %0d channel %0d", what, value,
                     result, channel));
    end
  endtask

  // Starts a channel START_LEAD samples ahead, returns its start sample
  task automatic start_channel(input int channel, input config_t setting,
                               output longint unsigned start);
    start = sample_now() + START_LEAD;
    stage(setting, start);
    write(band(COMMIT), 32'(channel) | (MODE_START << 8));
    wait_commit(channel, RESULT_APPLIED, "start");
  endtask

  task automatic stop_channel(input int channel);
    logic [31:0] value;
    write(band(COMMIT), 32'(channel) | (MODE_STOP << 8));
    wait_commit(channel, RESULT_APPLIED, "stop");
    read(window(channel, CH_STATUS), value);
    if (value[1:0] != STATE_IDLE) begin
      fail($sformatf("channel %0d not IDLE after its stop: %08x", channel, value));
    end
  endtask

  // Dump words that the tests look at, read after the dump of a boundary
  task automatic read_dump(input int channel, output logic [31:0] status,
                           output longint unsigned boundary, output logic [31:0] carrier,
                           output logic [31:0] code);
    logic [31:0] low;
    read(dump(channel, DUMP_STATUS), status);
    read(dump(channel, DUMP_T_LO), low);
    read(dump(channel, DUMP_CARRIER), carrier);
    read(dump(channel, DUMP_CODE), code);
    boundary = low;
  endtask

  // Dumps are complete 16 cycles after the tick of their boundary
  task automatic wait_dump(input longint unsigned boundary);
    wait_edge(tick_edge(boundary) + 20);
  endtask

  function automatic string side(longint offset, int window_length);
    return offset <= -window_length ? "this boundary" : offset >= 0 ? "next boundary" : "either";
  endfunction

  // ===========================================================================
  // COMMIT against a boundary
  // ===========================================================================

  // A stop or an update (K from 1 to 2) completing offset cycles from the tick
  // of the first boundary. At -8 or earlier it is applied there, in the tick
  // cycle or after it at the next boundary.
  task automatic commit_point(input int mode, input longint offset);
    config_t setting = default_config();
    longint unsigned start;
    longint unsigned fraction = 0;
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    longint unsigned done;
    longint unsigned boundary;
    logic [31:0] status;
    logic [31:0] carrier;
    logic [31:0] code;
    logic [31:0] value;
    logic error;
    bit applied_first;
    string what = $sformatf("%s commit at %0d", mode == MODE_STOP ? "stop" : "update", offset);

    reset_block();
    start_channel(0, setting, start);
    first = advance(start, LENGTH, code_rate(INIT_WORD, 0), 0, fraction);
    second = advance(first, LENGTH, code_rate(INIT_WORD, 0), 0, fraction);
    third = advance(second, LENGTH, code_rate(INIT_WORD, 0), 0, fraction);
    if (mode == MODE_UPDATE) begin
      setting.k = 2;
      stage(setting, start);
    end
    write_at(band(COMMIT), 32'(0) | (mode << 8), tick_edge(first) + offset, 1, error, done);
    if (error || done != tick_edge(first) + offset) begin
      fail($sformatf("%s: PSLVERR %b, completed at %0d", what, error,
                     longint'(done) - longint'(tick_edge(first))));
    end

    // The dump of the first boundary tells where the commit went
    wait_dump(first);
    read_dump(0, status, boundary, carrier, code);
    read(window(0, CH_STATUS), value);
    if (boundary != first || status[15:0] != 1) begin
      fail($sformatf("%s: first dump SEQ %0d at %0d, expected 1 at %0d", what, status[15:0],
                     boundary, first));
    end
    if (mode == MODE_STOP) begin
      applied_first = status[25];
      if (applied_first != (value[1:0] == STATE_IDLE)) begin
        fail($sformatf("%s: LAST %b with state %0d", what, status[25], value[1:0]));
      end
    end else begin
      // The next dump comes at the third epoch with K 2, or at the second with K 1
      wait_dump(second);
      read_dump(0, status, boundary, carrier, code);
      applied_first = status[15:0] == 1;
      if (applied_first) begin
        wait_dump(third);
        read_dump(0, status, boundary, carrier, code);
        if (boundary != third || status[20:16] != 2) begin
          fail($sformatf("%s: second dump at %0d with K %0d, expected %0d with K 2", what,
                         boundary, status[20:16], third));
        end
      end else if (boundary != second || status[20:16] != 1) begin
        fail($sformatf("%s: second dump at %0d with K %0d, expected %0d with K 1", what,
                       boundary, status[20:16], second));
      end
    end
    if ((offset <= -8 && !applied_first) || (offset >= 0 && applied_first)) begin
      fail($sformatf("%s: applied at the %s boundary, expected the %s", what,
                     applied_first ? "first" : "second", side(offset, 8)));
    end

    // A stop that missed the first boundary ends at the second with LAST
    if (mode == MODE_STOP && !applied_first) begin
      wait_dump(second);
      read_dump(0, status, boundary, carrier, code);
      read(window(0, CH_STATUS), value);
      if (boundary != second || !status[25] || value[1:0] != STATE_IDLE) begin
        fail($sformatf("%s: second dump at %0d LAST %b state %0d, expected %0d LAST 1 IDLE",
                       what, boundary, status[25], value[1:0], second));
      end
    end
    wait_commit(0, RESULT_APPLIED, what);
    if (mode == MODE_UPDATE) begin
      stop_channel(0);
    end
    points++;
    $display("%s cycles from the tick of boundary %0d: applied at the %s boundary", what,
             first, applied_first ? "first" : "second");
  endtask

  task automatic test_commit_window();
    localparam int OFFSETS[4] = '{-8, -7, 0, 1};
    foreach (OFFSETS[index]) begin
      commit_point(MODE_STOP, OFFSETS[index]);
    end
    foreach (OFFSETS[index]) begin
      commit_point(MODE_UPDATE, OFFSETS[index]);
    end
  endtask

  // ===========================================================================
  // Override and slew writes against a boundary
  // ===========================================================================

  localparam logic [31:0] NEW_CARRIER = INIT_WORD + 32'd12_345;
  localparam logic [31:0] NEW_CODE = 32'd5_000;
  localparam logic [31:0] SLEW_CHIPS = 20;

  int unsigned window_latency[logic [7:0]];

  // The write completes offset cycles from the tick of the first boundary. At
  // -32 or earlier it is taken there, in the tick cycle or after it at the
  // next boundary.
  task automatic override_point(input logic [7:0] register, input longint offset);
    config_t setting = default_config();
    longint unsigned start;
    longint unsigned fraction = 0;
    longint unsigned first;
    longint unsigned second;
    longint unsigned done;
    longint unsigned boundary;
    logic [31:0] status;
    logic [31:0] carrier;
    logic [31:0] code;
    logic [31:0] active;
    logic [31:0] rate;
    logic [31:0] data;
    logic [31:0] value;
    logic error;
    bit taken_first;
    bit hit = 1'b0;
    string name = register == OVR_CARRIER ? "OVR_CARRIER" : register == OVR_CODE ? "OVR_CODE" : "SLEW";
    string what = $sformatf("%s write at %0d", name, offset);

    data = register == OVR_CARRIER ? NEW_CARRIER : register == OVR_CODE ? NEW_CODE
         : SLEW_CHIPS * 256;
    for (int attempt = 0; attempt < ATTEMPTS && !hit; attempt++) begin
      reset_block();
      write(window(0, OVR_CARRIER), INIT_WORD);
      write(window(0, OVR_CODE), 0);
      start_channel(0, setting, start);
      fraction = 0;
      first = advance(start, LENGTH, code_rate(INIT_WORD, 0), 0, fraction);
      if (!window_latency.exists(register)) begin
        measure_latency(window(0, register == SLEW ? OVR_CODE : register),
                        register == OVR_CARRIER ? INIT_WORD : 0, window_latency[register]);
      end
      write_at(window(0, register), data, tick_edge(first) + offset, window_latency[register],
               error, done);
      if (error) begin
        fail($sformatf("%s: PSLVERR", what));
      end
      hit = done == tick_edge(first) + offset;
      if (!hit) begin
        window_latency[register] += int'(done - tick_edge(first) - offset);
        $display("%s completed at %0d, again with %0d access cycles", what,
                 longint'(done) - longint'(tick_edge(first)), window_latency[register]);
      end
    end
    if (!hit) begin
      fail($sformatf("%s: never completed on its cycle", what));
      return;
    end

    // Dump and active words of the first boundary
    wait_dump(first);
    read_dump(0, status, boundary, carrier, code);
    read(window(0, register == SLEW ? SLEW : CARRIER), active);
    read(window(0, CODE_RATE), rate);
    if (boundary != first || status[15:0] != 1) begin
      fail($sformatf("%s: first dump SEQ %0d at %0d, expected 1 at %0d", what, status[15:0],
                     boundary, first));
    end
    case (register)
      OVR_CARRIER: taken_first = carrier == NEW_CARRIER;
      OVR_CODE: taken_first = code == NEW_CODE;
      default: taken_first = active[25];
    endcase

    // The set is whole: active words and rate agree with the dump
    if (register == SLEW) begin
      if (!status[27] || active[25] == active[24] || (active[24] && active[23:0] != data[23:0]))
      begin
        fail($sformatf("%s: dump SLEW %b, SLEW reads %08x", what, status[27], active));
      end
    end else begin
      if (active != carrier || rate != code_rate(carrier, code)) begin
        fail($sformatf("%s: CARRIER %08x CODE_RATE %08x after a dump of %08x %08x, rate %08x",
                       what, active, rate, carrier, code, code_rate(carrier, code)));
      end
      if (!(carrier == INIT_WORD && code == 0) && !taken_first) begin
        fail($sformatf("%s: dump words %08x %08x, neither set", what, carrier, code));
      end
    end
    if ((offset <= -32 && !taken_first) || (offset >= 0 && taken_first)) begin
      fail($sformatf("%s: taken at the %s boundary, expected the %s", what,
                     taken_first ? "first" : "second", side(offset, 32)));
    end

    // The second boundary comes earlier by the slew, and the words taken there
    if (register == SLEW) begin
      second = advance(first, LENGTH, code_rate(INIT_WORD, 0),
                       taken_first ? longint'(SLEW_CHIPS) << 32 : 0, fraction);
    end else begin
      second = advance(first, LENGTH, taken_first ? code_rate(carrier, code)
                       : code_rate(INIT_WORD, 0), 0, fraction);
    end
    wait_dump(second);
    read_dump(0, status, boundary, carrier, code);
    read(window(0, SLEW), value);
    if (boundary != second || status[15:0] != 2) begin
      fail($sformatf("%s: second dump SEQ %0d at %0d, expected 2 at %0d", what, status[15:0],
                     boundary, second));
    end
    if ((register == OVR_CARRIER && carrier != NEW_CARRIER)
        || (register == OVR_CODE && code != NEW_CODE)
        || (register == SLEW && (value[24] || (!taken_first && !value[25])))) begin
      fail($sformatf("%s: second dump words %08x %08x, SLEW reads %08x", what, carrier, code,
                     value));
    end
    stop_channel(0);
    points++;
    $display("%s cycles from the tick of boundary %0d: taken at the %s boundary", what, first,
             taken_first ? "first" : "second");
  endtask

  task automatic test_override_window(input logic [7:0] register);
    localparam int OFFSETS[4] = '{-32, -31, 0, 1};
    foreach (OFFSETS[index]) begin
      override_point(register, OFFSETS[index]);
    end
  endtask

  // ===========================================================================
  // Memory-code start against the rise of READY
  // ===========================================================================

  // CODE_STATUS reads whose setup cycle steps through the rise of READY, one
  // reset each. READY is set from cycle 4,097 after the first edge with rst_n
  // high, so every read set up before it must read clear.
  localparam longint unsigned READY_CYCLE = 4_097;
  localparam longint unsigned READY_FIRST_READ = 4_090;
  localparam longint unsigned READY_LAST_READ = 4_102;

  task automatic measure_ready();
    longint unsigned first_set = 0;
    for (longint unsigned offset = READY_FIRST_READ; offset <= READY_LAST_READ; offset++) begin
      logic [31:0] value;
      logic error;
      longint unsigned done;
      reset_block();
      wait_edge(reset_rise + offset);
      apb_timed(1'b0, CODE_CTRL, '0, value, error, done);
      if (error) begin
        fail($sformatf("CODE_STATUS read set up in cycle %0d after rst_n rose: PSLVERR", offset));
      end
      if (value[0] && first_set == 0) begin
        first_set = offset;
        $display("CODE_STATUS.READY first reads set in cycle %0d after rst_n rose", offset);
      end
      if (value[0] != (offset >= READY_CYCLE)) begin
        fail($sformatf("READY reads %0d in cycle %0d after rst_n rose, set from cycle %0d", value[0],
                       offset, READY_CYCLE));
      end
    end
    if (first_set == 0) begin
      fail($sformatf("READY never rose within %0d cycles of reset", READY_LAST_READ));
    end
  endtask

  // A write completed in the cycle before READY rises, or later, passes the
  // check. An earlier one ends with NOT_READY and leaves the channel IDLE.
  task automatic test_ready_start();
    config_t setting = default_config();
    setting.memory = 1'b1;
    setting.memory_base = 100;
    measure_ready();
    for (longint offset = -3; offset <= 1; offset++) begin
      logic error;
      longint unsigned done;
      logic [31:0] value;
      bit passes = offset >= -1;
      string what = $sformatf("memory-code start completed %0d cycles from the rise of READY",
                              offset);
      reset_block();
      stage(setting, 4_000);
      write_at(band(COMMIT), 32'(3) | (MODE_START << 8), reset_rise + READY_CYCLE + offset, 1,
               error, done);
      if (error || done != reset_rise + READY_CYCLE + offset) begin
        fail($sformatf("%s: PSLVERR %b, completed at %0d", what, error,
                       longint'(done) - longint'(reset_rise + READY_CYCLE)));
      end
      wait_commit(3, passes ? RESULT_APPLIED : RESULT_NOT_READY, what);
      read(window(3, CH_STATUS), value);
      if (value[1:0] != (passes ? STATE_ARMED : STATE_IDLE)) begin
        fail($sformatf("%s: channel state %0d", what, value[1:0]));
      end
      check(IRQ_STATUS, passes ? 32'h4 : 32'hC, 32'hC, what);
      points++;
      $display("%s: %s", what, passes ? "APPLIED" : "NOT_READY");
    end
  endtask


  // ===========================================================================
  // DUMP_READY and LOCK_LOSS cleared against their event
  // ===========================================================================

  // First cycle after the tick of a boundary in which the bit reads set, from
  // reads set up every second cycle, starting at an even or odd offset
  task automatic first_set(input logic [19:0] address, input longint unsigned boundary,
                           input int unsigned parity, input int unsigned limit,
                           output longint unsigned first);
    logic [31:0] value;
    logic error;
    longint unsigned done;
    first = 0;
    wait_edge(tick_edge(boundary) + parity);
    for (int unsigned offset = parity; offset < limit; offset += 2) begin
      apb_timed(1'b0, address, '0, value, error, done);
      if (value[0]) begin
        first = offset;
        if (offset == parity) begin
          fail($sformatf("%05x set at the first read, %0d cycles after the tick", address,
                         offset));
        end
        return;
      end
    end
    fail($sformatf("%05x never set within %0d cycles of the tick of %0d", address, limit,
                   boundary));
  endtask

  // Bit 0 is cleared by a write completing offset cycles from the cycle in which
  // it first reads set. A clear in the cycle before, which meets the setting
  // edge, or earlier leaves the bit set.
  task automatic clear_point(input logic [19:0] address, input int cause,
                             input longint unsigned boundary, input longint unsigned first,
                             input longint offset);
    logic error;
    longint unsigned done;
    logic [31:0] value;
    logic [31:0] status;
    bit expect_set = offset <= -1;
    string what = $sformatf("%05x cleared %0d cycles from its setting cycle", address, offset);
    write(address, 1);
    write(IRQ_STATUS, 32'h1F_FFFC);
    write_at(address, 1, tick_edge(boundary) + first + offset, 1, error, done);
    if (error || done != tick_edge(boundary) + first + offset) begin
      fail($sformatf("%s: PSLVERR %b, completed %0d cycles from the tick", what, error,
                     longint'(done) - longint'(tick_edge(boundary))));
    end
    wait_edge(tick_edge(boundary) + first + 20);
    read(address, value);
    read(IRQ_STATUS, status);
    if (value[0] != expect_set || status[cause] != expect_set) begin
      fail($sformatf("%s: bit %b, IRQ_STATUS bit %0d %b, expected %b", what, value[0], cause,
                     status[cause], expect_set));
    end
    points++;
    $display("%s: %s", what, value[0] ? "set" : "clear");
  endtask

  // The carrier lock sets at every odd update and is lost at every even one
  task automatic test_dump_clear();
    config_t setting = default_config();
    longint unsigned start;
    longint unsigned fraction = 0;
    longint unsigned boundaries[20];
    longint unsigned even_first;
    longint unsigned odd_first;
    longint unsigned dump_first;
    longint unsigned loss_first;
    setting.thresholds = '{32'h8000_0000, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 0};
    reset_block();
    noise_on = 1'b1;
    write(window(0, OVR_CARRIER), INIT_WORD);
    start_channel(0, setting, start);
    boundaries[0] = start;
    for (int index = 1; index < 20; index++) begin
      boundaries[index] = advance(boundaries[index-1], LENGTH, code_rate(INIT_WORD, 0), 0,
                                  fraction);
    end

    // DUMP_READY: measured at boundaries 1 and 2, cleared around it at 3 to 6
    write(DUMP_READY_0, 1);
    first_set(DUMP_READY_0, boundaries[1], 0, 40, even_first);
    write(DUMP_READY_0, 1);
    first_set(DUMP_READY_0, boundaries[2], 1, 40, odd_first);
    dump_first = even_first < odd_first ? even_first : odd_first;
    if (even_first > dump_first + 1 || odd_first > dump_first + 1) begin
      fail($sformatf("DUMP_READY set %0d and %0d cycles after the tick", even_first, odd_first));
    end
    $display("DUMP_READY first reads set %0d cycles after the tick of its boundary",
             dump_first);
    for (int offset = -2; offset <= 1; offset++) begin
      wait_edge(tick_edge(boundaries[offset+5]) - 3000);
      clear_point(DUMP_READY_0, 0, boundaries[offset+5], dump_first, offset);
    end

    // LOCK_LOSS: losses at the updates of boundaries 8 and 10, cleared at 12 to 18
    for (int index = 8; index <= 10; index += 2) begin
      wait_edge(tick_edge(boundaries[index]) - 3000);
      write(LOCK_LOSS_0, 1);
      if (index == 8) begin
        first_set(LOCK_LOSS_0, boundaries[index], 0, 1_200, even_first);
      end else begin
        first_set(LOCK_LOSS_0, boundaries[index], 1, 1_200, odd_first);
      end
    end
    loss_first = even_first < odd_first ? even_first : odd_first;
    if (even_first > loss_first + 1 || odd_first > loss_first + 1) begin
      fail($sformatf("LOCK_LOSS set %0d and %0d cycles after the tick", even_first, odd_first));
    end
    $display("LOCK_LOSS first reads set %0d cycles after the tick of its boundary", loss_first);
    for (int offset = -2; offset <= 1; offset++) begin
      longint unsigned boundary = boundaries[16+2*offset];
      wait_edge(tick_edge(boundary) - 3000);
      clear_point(LOCK_LOSS_0, 1, boundary, loss_first, offset);
    end
  endtask


  // ===========================================================================
  // Software slew against a bump-jump
  // ===========================================================================

  localparam logic [31:0] JUMP_SLEW = 32'd64;
  localparam int unsigned JUMP_SEARCH = 8;

  // Starts channel 0 with the jump count at one, the same way after every reset
  task automatic start_jumping(output longint unsigned boundaries[JUMP_SEARCH+1],
                               output int unsigned latency);
    config_t setting = default_config();
    longint unsigned fraction = 0;
    setting.jump_count = 1;
    reset_block();
    noise_on = 1'b1;
    write(window(0, OVR_CARRIER), INIT_WORD);
    start_channel(0, setting, boundaries[0]);
    measure_latency(window(0, OVR_CODE), 0, latency);
    for (int index = 1; index <= JUMP_SEARCH; index++) begin
      boundaries[index] = advance(boundaries[index-1], LENGTH, code_rate(INIT_WORD, 0), 0,
                                  fraction);
    end
  endtask

  // The loops' jump is found from SLEW reads after each boundary, and the
  // setup cycle of the first read that shows it pending is then pinned with
  // one read and one reset per cycle. A software slew completes offset cycles
  // from the first polled read that showed it. A write completed in cycle c is
  // refused exactly when a read set up in cycle c - 1 shows the jump, so the
  // loops win a tie. A refused jump still counts, so the jump count is one
  // either way.
  task automatic test_slew_jump();
    localparam int OFFSETS[9] = '{-40, -3, -2, -1, 0, 1, 2, 3, 40};
    longint unsigned boundaries[JUMP_SEARCH+1];
    int unsigned latency;
    int found = 0;
    longint unsigned jump_first = 0;
    longint unsigned last_clear = 0;
    longint unsigned jump_exact = 0;
    logic [31:0] value;
    logic error;
    longint unsigned done;

    start_jumping(boundaries, latency);
    for (int index = 1; index <= JUMP_SEARCH && found == 0; index++) begin
      wait_edge(tick_edge(boundaries[index]));
      while (edges < tick_edge(boundaries[index]) + 1_500) begin
        longint unsigned setup = edges;
        apb_timed(1'b0, window(0, SLEW), '0, value, error, done);
        if (value[24]) begin
          found = index;
          jump_first = setup - tick_edge(boundaries[index]);
          break;
        end
        last_clear = setup - tick_edge(boundaries[index]);
      end
    end
    if (found == 0) begin
      fail($sformatf("no jump within %0d boundaries", JUMP_SEARCH));
      return;
    end
    if (value[23:0] != 24'd128 && value[23:0] != 24'hFF_FF80) begin
      fail($sformatf("jump slew %06x", value[23:0]));
    end
    $display("jump after boundary %0d, SLEW reads empty %0d and pending %0d cycles after its tick",
             found, last_clear, jump_first);
    jump_exact = jump_first;
    for (longint unsigned probe = last_clear + 1; probe < jump_first; probe++) begin
      start_jumping(boundaries, latency);
      wait_edge(tick_edge(boundaries[found]) + probe);
      apb_timed(1'b0, window(0, SLEW), '0, value, error, done);
      if (value[24]) begin
        jump_exact = probe;
        break;
      end
    end
    $display("SLEW first reads the jump pending in a read set up %0d cycles after the tick",
             jump_exact);

    foreach (OFFSETS[index]) begin
      longint unsigned target;
      longint actual;
      logic [31:0] jumps;
      bit software_won;
      string what;
      start_jumping(boundaries, latency);
      target = tick_edge(boundaries[found]) + jump_first + longint'(OFFSETS[index]);
      write_at(window(0, SLEW), JUMP_SLEW, target, latency, error, done);
      actual = longint'(done) - longint'(tick_edge(boundaries[found]) + jump_first);
      what = $sformatf("SLEW write completed %0d cycles from the jump", actual);
      read(window(0, SLEW), value);
      wait_edge(tick_edge(boundaries[found]) + 1_500);
      read(window(0, LOOP_STATUS), jumps);
      software_won = !error;
      if ((software_won ? value[23:0] != JUMP_SLEW[23:0]
                        : (value[23:0] != 24'd128 && value[23:0] != 24'hFF_FF80))
          || jumps[31:16] != 1) begin
        fail($sformatf("%s: PSLVERR %b, pending %06x, jump count %0d", what, error,
                       value[23:0], jumps[31:16]));
      end
      if (!value[24]) begin
        fail($sformatf("%s: no slew pending", what));
      end
      if (software_won != (actual <= longint'(jump_exact) - longint'(jump_first))) begin
        fail($sformatf("%s: the %s won", what, software_won ? "write" : "jump"));
      end
      points++;
      $display("%s: the %s won, pending %06x, jump count %0d", what,
               software_won ? "write" : "jump", value[23:0], jumps[31:16]);
    end
  endtask

  // ===========================================================================
  // ABORT against the end of the running acquisition job
  // ===========================================================================

  localparam logic [11:0] ACQ_STATUS     = 12'h000;
  localparam logic [11:0] ACQ_CMD        = 12'h004;
  localparam logic [11:0] ACQ_JOB_CODE   = 12'h020;
  localparam logic [11:0] ACQ_JOB_TAPS   = 12'h024;
  localparam logic [11:0] ACQ_JOB_INIT   = 12'h028;
  localparam logic [11:0] ACQ_JOB_MODE   = 12'h030;
  localparam logic [11:0] ACQ_JOB_BINS   = 12'h03C;
  localparam logic [11:0] ACQ_JOB_HYP    = 12'h040;
  localparam logic [11:0] ACQ_JOB_THRESH = 12'h044;
  localparam logic [11:0] ACQ_JOB_TAG    = 12'h048;
  localparam logic [11:0] ACQ_RES_STATUS = 12'h060;

  function automatic logic [19:0] acq(logic [11:0] offset);
    return ACQ_BASE + 20'(offset);
  endfunction

  // Polls ACQ_STATUS until a result is held, returns the setup cycle of the read
  task automatic wait_result(output longint unsigned seen);
    logic [31:0] value;
    logic error;
    longint unsigned done;
    longint unsigned begin_edge = edges;
    do begin
      seen = edges;
      apb_timed(1'b0, acq(ACQ_STATUS), '0, value, error, done);
      if (edges > begin_edge + 2_000_000) begin
        fail("acquisition job never ended");
        return;
      end
    end while (value[6:4] == 0);
  endtask

  task automatic push_job(input logic [15:0] tag, input bit reuse, output longint unsigned done);
    logic [31:0] unused;
    logic error;
    write(acq(ACQ_JOB_MODE), reuse ? 32'h100 : 32'h0);
    write(acq(ACQ_JOB_TAG), 32'(tag));
    apb_timed(1'b1, acq(ACQ_CMD), 32'h1, unused, error, done);
    if (error) begin
      fail($sformatf("push of job %0d refused", tag));
    end
  endtask

  // A job searching the held snapshot, aborted offset cycles from the setup
  // of the first ACQ_STATUS read that shows its result. Exactly one result.
  // With ACQ_DONE enabled, an ABORT completed three cycles before the rise of
  // irq for the job's own result, or earlier, gives an ABORTED result.
  task automatic test_acq_abort();
    localparam int OFFSETS[11] = '{-400, -6, -5, -4, -3, -2, -1, 0, 1, 2, 40};
    localparam logic [19:0] IRQ_ENABLE = 20'h00024;
    localparam logic [31:0] ACQ_DONE = 32'h1_0000;
    longint unsigned pushed;
    longint unsigned seen;
    longint unsigned span;
    longint unsigned irq_span;
    int unsigned latency;
    logic [31:0] value;
    logic error;
    longint unsigned done;

    reset_block();
    noise_on = 1'b1;
    write(acq(ACQ_JOB_CODE), 32'(LENGTH) | (32'd10 << 16));
    write(acq(ACQ_JOB_TAPS), 32'h03A6_0204);
    write(acq(ACQ_JOB_INIT), 32'h03FF_03FF);
    write(acq(ACQ_JOB_BINS), 1);
    write(acq(ACQ_JOB_HYP), 32'h0008_0000);
    write(acq(ACQ_JOB_THRESH), 32'h100);
    push_job(1, 1'b0, pushed);
    wait_result(seen);
    write(acq(ACQ_CMD), 32'h4);

    // Length of a job on the held snapshot, from its push
    write(IRQ_STATUS, 32'h1F_FFFC);
    write(IRQ_ENABLE, ACQ_DONE);
    push_job(2, 1'b1, pushed);
    wait_result(seen);
    span = seen - pushed;
    step(10);
    if (irq_rise < pushed) begin
      fail("irq did not rise for the result of an unaborted job");
    end
    irq_span = irq_rise - pushed;
    write(acq(ACQ_CMD), 32'h4);
    measure_latency(acq(ACQ_JOB_TAG), 32'd2, latency);
    $display("a job on the held snapshot shows its result %0d cycles after its push", span);
    $display("irq rises for its result %0d cycles after its push", irq_span);

    foreach (OFFSETS[index]) begin
      logic [15:0] tag = 16'(16 + index);
      longint unsigned target;
      logic [31:0] status;
      string what = $sformatf("ABORT %0d cycles from the end of job %0d", OFFSETS[index], tag);
      write(IRQ_STATUS, 32'h1F_FFFC);
      push_job(tag, 1'b1, pushed);
      target = pushed + span + longint'(OFFSETS[index]);
      write_at(acq(ACQ_CMD), 32'h2, target, latency, error, done);
      if (error) begin
        fail($sformatf("%s: PSLVERR", what));
      end
      step(2_000);
      read(acq(ACQ_STATUS), value);
      read(acq(ACQ_RES_STATUS), status);
      if (value[2:0] != 0 || value[6:4] != 1 || value[8] || !value[9]) begin
        fail($sformatf("%s: ACQ_STATUS %08x, expected one result, idle, snapshot held", what,
                       value));
      end
      if (!status[0] || status[31:16] != tag) begin
        fail($sformatf("%s: ACQ_RES_STATUS %08x", what, status));
      end
      if ((OFFSETS[index] < -100 && !status[2]) || (OFFSETS[index] > 10 && status[2])
          || status[2] != (done + 3 <= pushed + irq_span)) begin
        fail($sformatf("%s: ABORTED %b, completed %0d cycles from the rise of irq", what,
                       status[2], longint'(done) - longint'(pushed + irq_span)));
      end
      check(IRQ_STATUS, 32'h1_0000, 32'h1_0000, what);
      write(acq(ACQ_CMD), 32'h4);
      check(acq(ACQ_STATUS), 0, 32'h70, what);
      points++;
      $display("%s (completed %0d cycles from it, %0d from irq): %s", what,
               longint'(done) - longint'(pushed + span),
               longint'(done) - longint'(pushed + irq_span), status[2] ? "ABORTED" : "own result");
    end
  endtask


  // ===========================================================================
  // CODE_CLEAR against an ECC error
  // ===========================================================================

  localparam logic [7:0] CODE_SCRUB      = 8'h04;
  localparam logic [7:0] CODE_ECC_SINGLE = 8'h0C;
  localparam logic [7:0] CODE_CLEAR      = 8'h20;
  localparam int unsigned SCRUB_INTERVAL = 300;

  // Word 0 with one flipped bit, then the scrubber started. Returns the cycle
  // in which the CODE_SCRUB write completed.
  task automatic scrub_error(output longint unsigned started, output int unsigned latency);
    logic [31:0] unused;
    logic error;
    reset_block();
    wait_ready();
    measure_latency(CODE_CTRL + 20'(CODE_CLEAR), 32'h0, latency);
    u_dut.g_band[0].u_band.u_code.u_sram.u_array.g_flops.memory[0] ^= 72'h8;
    apb_timed(1'b1, CODE_CTRL + 20'(CODE_SCRUB), SCRUB_INTERVAL, unused, error, started);
  endtask

  // The scrub read of word 0 counts one single-bit error. A clear completed
  // before the count first reads set meets it or comes before it and leaves a
  // count of one. One completed after the write latency past that cycle comes
  // after the error and leaves zero. The specification pins neither the cycle
  // of the error nor the cycle at which a forwarded write acts, so the cycles
  // in between may give either.
  task automatic test_clear_ecc();
    longint unsigned started;
    int unsigned latency;
    longint seen_set = -1;
    longint seen_clear = -1;
    logic [31:0] value;
    logic error;
    longint unsigned done;

    scrub_error(started, latency);
    while (edges < started + 2 * SCRUB_INTERVAL) begin
      longint unsigned setup = edges;
      apb_timed(1'b0, CODE_CTRL + 20'(CODE_ECC_SINGLE), '0, value, error, done);
      if (value[15:0] != 0) begin
        seen_set = longint'(setup - started);
        break;
      end
      seen_clear = longint'(setup - started);
    end
    if (seen_set < 0 || seen_clear < 0) begin
      fail($sformatf("single-bit error count never rose, or rose at once (%0d)", seen_set));
      return;
    end
    $display("CODE_ECC_SINGLE reads zero %0d and one %0d cycles after the CODE_SCRUB write",
             seen_clear, seen_set);

    for (longint offset = seen_clear - 3; offset <= seen_set + latency + 2; offset++) begin
      longint actual;
      string what;
      scrub_error(started, latency);
      write_at(CODE_CTRL + 20'(CODE_CLEAR), 32'h1, started + offset, latency, error, done);
      actual = longint'(done) - longint'(started);
      what = $sformatf("CODE_CLEAR completed %0d cycles after the CODE_SCRUB write", actual);
      if (error) begin
        fail($sformatf("%s: PSLVERR", what));
      end
      wait_edge(started + 2 * SCRUB_INTERVAL - 20);
      read(CODE_CTRL + 20'(CODE_ECC_SINGLE), value);
      if (value[15:0] > 1 || (actual <= seen_clear && value[15:0] != 1)
          || (actual >= seen_set + latency && value[15:0] != 0)) begin
        fail($sformatf("%s: count %0d", what, value[15:0]));
      end
      points++;
      $display("%s: count %0d", what, value[15:0]);
    end
  endtask

  // ===========================================================================
  // Epoch latch against override words taken at the same boundary
  // ===========================================================================

  localparam logic [19:0] EPOCH_LO     = 20'h01000;
  localparam logic [19:0] EPOCH_HI     = 20'h01004;
  localparam logic [19:0] EPOCH_PERIOD = 20'h01008;
  localparam logic [19:0] EPOCH_CTRL   = 20'h0100C;
  localparam logic [19:0] MEAS_DATA    = 20'h01020;
  localparam logic [19:0] MEAS_LEVEL   = 20'h01024;
  localparam int unsigned EPOCH_WORDS  = 3 + 5 * 12;

  typedef struct packed {
    logic [31:0] chip;
    logic [31:0] fraction;
    logic [31:0] cycles;
    logic [31:0] phase;
  } record_t;

  // Channel 0 started with both loops open, and with an epoch at the first
  // boundary plus after. With override set, new override words are written
  // 2,000 cycles before the tick of that boundary, where they are taken.
  task automatic epoch_point(input bit override, input longint unsigned after,
                             output record_t record);
    config_t setting = default_config();
    longint unsigned start;
    longint unsigned fraction = 0;
    longint unsigned first;
    longint unsigned boundary;
    logic [31:0] status;
    logic [31:0] carrier;
    logic [31:0] code;
    logic [31:0] value;
    logic [31:0] words[EPOCH_WORDS];
    string what = $sformatf("epoch %0d after the boundary, %s", after,
                            override ? "override taken there" : "no override");

    reset_block();
    write(window(0, OVR_CARRIER), INIT_WORD);
    write(window(0, OVR_CODE), 0);
    start_channel(0, setting, start);
    first = advance(start, LENGTH, code_rate(INIT_WORD, 0), 0, fraction);
    write(EPOCH_LO, 32'(first + after));
    write(EPOCH_HI, 32'((first + after) >> 32));
    write(EPOCH_PERIOD, 0);
    write(EPOCH_CTRL, 1);
    if (override) begin
      wait_edge(tick_edge(first) - 2_000);
      write(window(0, OVR_CARRIER), NEW_CARRIER);
      write(window(0, OVR_CODE), NEW_CODE);
    end

    // The dump shows which words became active at the boundary
    wait_edge(tick_edge(first + after) + 400);
    read_dump(0, status, boundary, carrier, code);
    if (boundary != first || carrier != (override ? NEW_CARRIER : INIT_WORD)
        || code != (override ? NEW_CODE : 0)) begin
      fail($sformatf("%s: dump at %0d with words %08x %08x", what, boundary, carrier, code));
    end
    read(MEAS_LEVEL, value);
    if (value[9:0] != EPOCH_WORDS) begin
      fail($sformatf("%s: MEAS_LEVEL %0d, expected %0d", what, value[9:0], EPOCH_WORDS));
      return;
    end
    foreach (words[index]) begin
      read(MEAS_DATA, words[index]);
    end
    if (words[0][7:0] != 8'hE5 || words[1] != 32'(first + after)
        || words[3][12:8] != 0 || words[3][5:4] != STATE_RUN) begin
      fail($sformatf("%s: header %08x %08x, first record %08x", what, words[0], words[1],
                     words[3]));
    end
    record.chip = words[4];
    record.fraction = words[5];
    record.cycles = words[6];
    record.phase = words[7];
    stop_channel(0);
    points++;
    $display("%s: chip %08x fraction %08x cycles %08x phase %08x", what, record.chip,
             record.fraction, record.cycles, record.phase);
  endtask

  // The latch of the boundary sample is the same with or without the words
  // taken there, and the next sample moves by the new words
  task automatic test_epoch_override();
    record_t plain;
    record_t taken;
    record_t next;
    longint unsigned sum;
    logic [31:0] rate = code_rate(NEW_CARRIER, NEW_CODE);
    epoch_point(1'b0, 0, plain);
    epoch_point(1'b1, 0, taken);
    epoch_point(1'b1, 1, next);
    if (taken != plain) begin
      fail("the latch of the boundary sample changed with the words taken there");
    end
    if (next.phase != taken.phase + NEW_CARRIER) begin
      fail($sformatf("phase %08x after the boundary, expected %08x", next.phase,
                     taken.phase + NEW_CARRIER));
    end
    sum = longint'(taken.fraction) + longint'(rate);
    if (next.fraction != 32'(sum) || next.chip[13:0] != 14'((taken.chip[13:0] + 14'(sum >> 32))
                                                            % LENGTH)) begin
      fail($sformatf("code %08x %08x after the boundary, expected fraction %08x from rate %08x",
                     next.chip, next.fraction, 32'(sum), rate));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "no +test given");
    end
    case (test)
      "commit_window": test_commit_window();
      "override_window": test_override_window(OVR_CARRIER);
      "code_window": test_override_window(OVR_CODE);
      "slew_window": test_override_window(SLEW);
      "ready_start": test_ready_start();
      "dump_clear": test_dump_clear();
      "slew_jump": test_slew_jump();
      "acq_abort": test_acq_abort();
      "clear_ecc": test_clear_ecc();
      "epoch_override": test_epoch_override();
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("%0d collision points, %0d cycles", points, edges);
    if (errors == 0 && points != 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
