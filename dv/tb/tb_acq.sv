// =============================================================================
// tb_acq.sv : acquisition job and channel hand-over at the top level
// =============================================================================

module tb_acq;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ADDR_W = 20;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned TRANSFER_LIMIT = 64;
  localparam int unsigned FORWARD_LIMIT = 32;
  localparam bit SCRAMBLE_IDLE = 1'b1;
  localparam real SAMPLE_RATE = 30.69e6;
  localparam real SNAPSHOT_RATE = 4.092e6;
  localparam real TWO_32 = 4294967296.0;

  // Cycles of a job: capture of 16,368 outputs of 7.5 samples, then 16,668 a pass
  localparam longint CAPTURE_CYCLES = 368_280;
  localparam longint PASS_CYCLES = 16_668;
  localparam longint JOB_MARGIN = 20_000;

  // Samples between the result and the channel start, before alignment to the code
  localparam longint START_MARGIN = 2_000;

  // Dumps of the last 100 ms go into the prompt and error checks. The DLL is
  // slow, so the code error is held to the half-chip bound of the hand-over.
  localparam int CHECK_MS = 100;
  localparam real CODE_LIMIT = 0.25;
  localparam real CARRIER_LIMIT = 5.0;
  localparam longint MILLISECOND = 30_690;

  // Register map
  localparam logic [ADDR_W-1:0] TIME_LO = 20'h0_0008;
  localparam logic [ADDR_W-1:0] TIME_HI = 20'h0_000C;
  localparam logic [ADDR_W-1:0] IRQ_STATUS = 20'h0_0020;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE = 20'h0_0024;
  localparam logic [ADDR_W-1:0] DUMP_READY_0 = 20'h0_0030;
  localparam logic [ADDR_W-1:0] LOCK_LOSS_0 = 20'h0_0040;
  localparam logic [ADDR_W-1:0] ACQ_STATUS = 20'h0_2000;
  localparam logic [ADDR_W-1:0] ACQ_CMD = 20'h0_2004;
  localparam logic [ADDR_W-1:0] ACQ_SNAP_T0_LO = 20'h0_2008;
  localparam logic [ADDR_W-1:0] ACQ_SNAP_T0_HI = 20'h0_200C;
  localparam logic [ADDR_W-1:0] ACQ_RES_STATUS = 20'h0_2060;
  localparam logic [ADDR_W-1:0] ACQ_RES_MAIN = 20'h0_2064;
  localparam logic [ADDR_W-1:0] ACQ_RES_SECOND = 20'h0_2068;
  localparam logic [ADDR_W-1:0] ACQ_RES_HYP = 20'h0_206C;
  localparam logic [ADDR_W-1:0] ACQ_RES_SECOND_HYP = 20'h0_2070;
  localparam logic [ADDR_W-1:0] ACQ_RES_T0_LO = 20'h0_2074;
  localparam logic [ADDR_W-1:0] ACQ_RES_T0_HI = 20'h0_2078;
  localparam logic [ADDR_W-1:0] JOB_DOPPLER = 20'h0_2034;
  localparam logic [ADDR_W-1:0] JOB_STEP = 20'h0_2038;
  localparam logic [ADDR_W-1:0] JOB_BINS = 20'h0_203C;
  localparam logic [ADDR_W-1:0] JOB_HYP = 20'h0_2040;
  localparam logic [ADDR_W-1:0] JOB_THRESHOLD = 20'h0_2044;
  localparam logic [ADDR_W-1:0] BAND_0 = 20'h1_0000;
  localparam logic [ADDR_W-1:0] COMMIT = 20'h1_0100;
  localparam logic [ADDR_W-1:0] COMMIT_STATUS = 20'h1_0104;
  localparam logic [ADDR_W-1:0] CH_STATUS_0 = 20'h1_0800;
  localparam logic [ADDR_W-1:0] CH_CARRIER_0 = 20'h1_0810;
  localparam logic [ADDR_W-1:0] DUMP_0 = 20'h1_1000;

  localparam logic [11:0] STAGE_CARRIER = 12'h05C;
  localparam logic [11:0] STAGE_PHASE = 12'h060;
  localparam logic [11:0] STAGE_CODE_FRAC = 12'h064;
  localparam logic [11:0] STAGE_START_LO = 12'h068;
  localparam logic [11:0] STAGE_START_HI = 12'h06C;

  localparam int IRQ_ACQ_DONE = 16;
  localparam logic [31:0] CMD_PUSH = 32'h1;
  localparam logic [31:0] CMD_POP = 32'h4;
  localparam logic [31:0] COMMIT_START_0 = 32'h0000_0100;
  localparam int DUMP_WORDS = 17;

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  string test_dir;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 64'd60_000_000) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  `include "tb_apb.svh"

  // ===========================================================================
  // Ticks as the logic sees them
  // ===========================================================================
  // A strobe at edge e is a tick when rst_n was high at edge e - 2.
  longint unsigned ticks = 0;

  always @(posedge clk) begin
    if (!rst_n_edges[1]) begin
      ticks <= 0;
    end else if (fe_strobe[0]) begin
      ticks <= ticks + 1;
    end
  end

  // ===========================================================================
  // Setup from the model
  // ===========================================================================

  logic [ADDR_W-1:0] job_address[$];
  logic [31:0] job_value[$];
  logic [11:0] stage_offset[$];
  logic [31:0] stage_value[$];
  int code_length;
  bit boc;
  int tag;
  real truth_code_phase;
  real truth_chips_per_sample;
  real truth_doppler;
  int truth_hypothesis;
  longint lock_samples;
  longint run_samples;
  longint sample_count;

  task automatic read_setup();
    int handle = $fopen({test_dir, "/setup.txt"}, "r");
    string key;
    logic [31:0] address;
    logic [31:0] value;
    if (handle == 0) begin
      $fatal(1, "cannot open %s/setup.txt", test_dir);
    end
    while ($fscanf(
        handle, "%s", key
    ) == 1) begin
      case (key)
        "job": begin
          void'($fscanf(handle, "%h %h", address, value));
          job_address.push_back(address[ADDR_W-1:0]);
          job_value.push_back(value);
        end
        "stage": begin
          void'($fscanf(handle, "%h %h", address, value));
          stage_offset.push_back(address[11:0]);
          stage_value.push_back(value);
        end
        "code_length": void'($fscanf(handle, "%d", code_length));
        "boc": void'($fscanf(handle, "%d", boc));
        "tag": void'($fscanf(handle, "%d", tag));
        "truth_code_phase": void'($fscanf(handle, "%f", truth_code_phase));
        "truth_chips_per_sample": void'($fscanf(handle, "%f", truth_chips_per_sample));
        "truth_doppler": void'($fscanf(handle, "%f", truth_doppler));
        "truth_hypothesis": void'($fscanf(handle, "%d", truth_hypothesis));
        "lock_samples": void'($fscanf(handle, "%d", lock_samples));
        "run_samples": void'($fscanf(handle, "%d", run_samples));
        "samples": void'($fscanf(handle, "%d", sample_count));
        default: $fatal(1, "unknown key %s in setup.txt", key);
      endcase
    end
    $fclose(handle);
  endtask

  function automatic logic [31:0] job_word(logic [ADDR_W-1:0] address);
    foreach (job_address[index]) begin
      if (job_address[index] == address) begin
        return job_value[index];
      end
    end
    $fatal(1, "no job word for %05x", address);
    return '0;
  endfunction

  // Code phase of the signal in chips at sample t, modulo the code length
  function automatic real truth_phase(longint t);
    real phase = truth_code_phase + truth_chips_per_sample * real'(t);
    return phase - real'(code_length) * $floor(phase / real'(code_length));
  endfunction

  // Absolute value, as $abs is not standard
  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Signed distance a - b in chips, wrapped to half the code length
  function automatic real wrapped(real a, real b);
    real difference = a - b;
    real length = real'(code_length);
    difference = difference - length * $floor(difference / length + 0.5);
    return difference;
  endfunction

  // ===========================================================================
  // Front end: one tick every three cycles from samples.hex
  // ===========================================================================

  // The strobes run from power-up and are sampled at edges 3, 6 and on, with
  // zero codes until strobes_on. That is set after edge r, so the first sample
  // of the file is sampled at edge r + 2, the first edge out of reset, and is
  // the tick of sample 0.
  int sample_file;
  bit strobes_on = 1'b0;
  longint sample_now = 0;
  int slot = 1;

  always @(posedge clk) begin
    logic [7:0] codes;
    if (slot == 0) begin
      if (strobes_on) begin
        if ($fscanf(sample_file, "%h\n", codes) != 1) begin
          $fatal(1, "samples.hex ends after %0d samples", sample_now);
        end
        fe_i <= {NUM_BANDS{codes[7:4]}};
        fe_q <= {NUM_BANDS{codes[3:0]}};
        sample_now <= sample_now + 1;
      end else begin
        fe_i <= '0;
        fe_q <= '0;
      end
      fe_strobe <= '1;
      slot <= 2;
    end else begin
      fe_strobe <= '0;
      slot <= slot - 1;
    end
  end

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    if (error) begin
      fail($sformatf("write %08x to %05x got PSLVERR", data, address));
    end
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] value);
    logic error;
    apb(1'b0, address, '0, value, error);
    if (error) begin
      fail($sformatf("read of %05x got PSLVERR", address));
    end
  endtask

  // TIME must hold the count of the latest tick at or before the setup cycle
  task automatic read_time(output longint t);
    logic [31:0] low;
    logic [31:0] high;
    longint expected = ticks == 0 ? 0 : longint'(ticks) - 1;
    read(TIME_LO, low);
    read(TIME_HI, high);
    t = longint'({high, low});
    if (t != expected) begin
      fail($sformatf("TIME %0d, expected %0d from the ticks since reset", t, expected));
    end
  endtask

  // ===========================================================================
  // Acquisition
  // ===========================================================================

  longint t0;
  int hypothesis;
  logic quarter;
  int bin;
  bit detected = 1'b0;

  task automatic run_job();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] main_power;
    logic [31:0] second_power;
    logic [31:0] peaks;
    logic [31:0] second_peak;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] snap_low;
    logic [31:0] snap_high;
    logic error;
    longint pushed;
    longint push_sample = 0;
    int push_cycle = 0;
    longint count_offset;
    longint limit;
    longint started;
    int first;
    int count;
    int bin_count;
    int distance;
    real phase;
    real bin_hertz;
    real step_hertz;

    read_time(pushed);
    count_offset = sample_now - pushed;
    write(IRQ_STATUS, '1);
    write(IRQ_ENABLE, 32'(1) << IRQ_ACQ_DONE);
    foreach (job_address[index]) begin
      write(job_address[index], job_value[index]);
    end
    first = int'(job_word(JOB_HYP) & 32'h7FFF);
    count = int'((job_word(JOB_HYP) >> 16) & 32'h7FFF);
    bin_count = int'(job_word(JOB_BINS) & 32'hFF);
    limit = CAPTURE_CYCLES + longint'(bin_count) * longint'((count + 255) / 256) * PASS_CYCLES
        + JOB_MARGIN;

    // TIME_LO gives the latest tick before the push, so T0 must lie after it
    void'($value$plusargs("push_sample=%d", push_sample));
    if (push_sample == 0) begin
      read_time(pushed);
    end else begin
      // A push at a chosen sample and cycle, against the offset of the
      // testbench's count to TIME measured before the job registers
      void'($value$plusargs("push_cycle=%d", push_cycle));
      while (sample_now < push_sample) begin
        step();
      end
      step(push_cycle);
      pushed = sample_now - count_offset - 1;
    end
    write(ACQ_CMD, CMD_PUSH);
    started = longint'(cycle);
    do begin
      step(500);
      read(ACQ_STATUS, status);
    end while (status[6:4] == 0 && longint'(cycle) - started < limit);
    $display("job ended after %0d cycles (limit %0d), ACQ_STATUS %08x", longint'(cycle) - started,
             limit, status);
    if (status[6:4] != 1) begin
      fail($sformatf("ACQ_STATUS %08x, one result expected within %0d cycles", status, limit));
      return;
    end
    if (status[9] !== 1'b1 || status[10] !== 1'b0) begin
      fail($sformatf("ACQ_STATUS %08x: SNAP_VALID of band 0 expected", status));
    end

    // Interrupt
    read(IRQ_STATUS, value);
    if (!value[IRQ_ACQ_DONE]) begin
      fail($sformatf("IRQ_STATUS %08x without ACQ_DONE", value));
    end
    step(2);
    if (irq !== 1'b1) begin
      fail("irq low with ACQ_DONE enabled and set");
    end

    // Result
    read(ACQ_RES_STATUS, status);
    read(ACQ_RES_MAIN, main_power);
    read(ACQ_RES_SECOND, second_power);
    read(ACQ_RES_HYP, peaks);
    read(ACQ_RES_SECOND_HYP, second_peak);
    read(ACQ_RES_T0_LO, low);
    read(ACQ_RES_T0_HI, high);
    read(ACQ_SNAP_T0_LO, snap_low);
    read(ACQ_SNAP_T0_HI, snap_high);
    t0 = longint'({high, low});
    detected = status[0] && status[1];
    hypothesis = int'(peaks[14:0]);
    quarter = peaks[15];
    bin = int'(peaks[23:16]);
    $display(
        "result: status %08x main %0d second %0d hypothesis %0d bin %0d second hypothesis %0d T0 %0d",
        status, main_power, second_power, hypothesis, bin, second_peak[14:0], t0);

    if (status[0] !== 1'b1 || status[1] !== 1'b1 || status[2] !== 1'b0 || status[3] !== 1'b0
        || status[4] !== boc || status[31:16] !== 16'(tag)) begin
      fail($sformatf(
           "ACQ_RES_STATUS %08x: VALID, DETECTED, band 0, BOC %0d and tag %04x expected",
           status,
           boc,
           tag
           ));
    end
    if (main_power < second_power) begin
      fail($sformatf("main peak %0d below the second peak %0d", main_power, second_power));
    end
    if ({snap_high, snap_low} !== {high, low}) begin
      fail($sformatf(
           "ACQ_SNAP_T0 %08x%08x differs from the result's T0 %08x%08x",
           snap_high,
           snap_low,
           high,
           low
           ));
    end
    if (t0 % 15 != 0 || t0 <= pushed || t0 > pushed + 30) begin
      fail($sformatf(
           "T0 %0d: a multiple of 15 after sample %0d, the last before the push", t0, pushed));
    end

    // Inside the windows of the job
    if ((hypothesis - first + 2 * code_length) % (2 * code_length) >= count || bin >= bin_count) begin
      fail($sformatf("hypothesis %0d or bin %0d outside the job's windows", hypothesis, bin));
    end
    distance = (int'(second_peak[14:0]) - hypothesis + 2 * code_length) % (2 * code_length);
    distance = distance > code_length ? 2 * code_length - distance : distance;
    if (distance <= 2) begin
      fail($sformatf(
           "second peak %0d only %0d half chips from the main peak", second_peak[14:0], distance));
    end

    // Against the truth of the float signal model
    phase = truth_phase(t0);
    bin_hertz = (real'($signed(job_word(JOB_DOPPLER))) +
                 real'(bin) * real'($signed(job_word(JOB_STEP)))) / TWO_32 * SNAPSHOT_RATE;
    step_hertz = real'($signed(job_word(JOB_STEP))) / TWO_32 * SNAPSHOT_RATE;
    $display(
        "truth at T0: code phase %.3f chips (hypothesis %.2f), Doppler %.1f Hz; result %.1f chips, %.1f Hz",
        phase, 2.0 * phase, truth_doppler, real'(hypothesis) / 2.0, bin_hertz);
    if (magnitude(wrapped(real'(hypothesis) / 2.0, phase)) > 0.5) begin
      fail($sformatf(
           "hypothesis %0d is %.3f chips from the truth %.3f",
           hypothesis,
           wrapped(
               real'(hypothesis) / 2.0, phase
           ),
           phase
           ));
    end
    if (magnitude(bin_hertz - truth_doppler) > magnitude(step_hertz)) begin
      fail($sformatf(
           "bin %0d at %.1f Hz is more than one bin from the truth %.1f Hz",
           bin,
           bin_hertz,
           truth_doppler
           ));
    end

    // Pop and clear
    write(ACQ_CMD, CMD_POP);
    read(ACQ_STATUS, status);
    if (status[6:4] != 0 || status[8] !== 1'b0) begin
      fail($sformatf("ACQ_STATUS %08x after POP, no result and no job expected", status));
    end
    read(ACQ_RES_STATUS, status);
    if (status != 0) begin
      fail($sformatf("ACQ_RES_STATUS %08x with no result held", status));
    end
    write(IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    step(2);
    if (irq !== 1'b0) begin
      fail("irq high after ACQ_DONE was cleared");
    end
    write(IRQ_ENABLE, 0);
  endtask

  // T0 of one-bin, one-hypothesis jobs pushed at every phase of a decimator pair
  task automatic t0_sweep();
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    longint pushed;
    longint started;
    longint limit = CAPTURE_CYCLES + PASS_CYCLES + JOB_MARGIN;
    int first_phase = 0;
    foreach (job_address[index]) begin
      write(job_address[index], job_value[index]);
    end
    write(JOB_BINS, 1);
    write(JOB_HYP, (job_word(JOB_HYP) & 32'h7FFF) | (32'd1 << 16));
    void'($value$plusargs("first_phase=%d", first_phase));
    for (int index = 0; index < 15; index++) begin
      int phase = (first_phase + index) % 15;
      do begin
        step();
      end while (sample_now % 15 != phase);
      read_time(pushed);
      write(ACQ_CMD, CMD_PUSH);
      started = longint'(cycle);
      do begin
        step(500);
        read(ACQ_STATUS, status);
      end while (status[6:4] == 0 && longint'(cycle) - started < limit);
      if (status[6:4] == 0) begin
        fail($sformatf("no result within %0d cycles", limit));
        return;
      end
      read(ACQ_RES_T0_LO, low);
      read(ACQ_RES_T0_HI, high);
      t0 = longint'({high, low});
      $display("push after sample %0d (%0d mod 15): T0 %0d", pushed, pushed % 15, t0);
      if (t0 % 15 != 0 || t0 <= pushed || t0 > pushed + 30) begin
        fail($sformatf(
             "T0 %0d: a multiple of 15 after sample %0d, the last before the push", t0, pushed));
      end
      write(ACQ_CMD, CMD_POP);
    end
  endtask

  // The model's truth in place of a result, for the hand-over alone
  task automatic oracle_result();
    real phase;
    t0 = (sample_now / 15 + 2) * 15;
    phase = truth_phase(t0);
    hypothesis = int'($floor(2.0 * phase + 0.5)) % (2 * code_length);
    quarter = 1'b0;
    bin = 2;
    $display("oracle: T0 %0d hypothesis %0d (truth %.3f chips) bin %0d", t0, hypothesis, phase,
             bin);
  endtask

  // ===========================================================================
  // Hand-over
  // ===========================================================================

  longint start;

  // Hypothesis h is a code phase of h/2 chips at T0, and 30 samples make a chip,
  // so chip 0 of the signal reaches the prompt 15 * (2 * m * L - h) samples after T0.
  task automatic start_channel();
    longint now;
    longint code_samples = 30 * longint'(code_length);
    longint bin_word;
    logic [31:0] carrier;
    logic [31:0] status;

    read_time(now);
    start = t0 + 15 * (2 * longint'(code_length) - longint'(hypothesis));

    // A quarter cell is 7.5 samples later, taken as 8
    if (quarter) begin
      start -= 8;
    end
    while (start < now + START_MARGIN) begin
      start += code_samples;
    end

    // Cycles per snapshot sample to cycles per input sample: 4.092 / 30.69 = 2 / 15
    bin_word = longint'($signed(job_word(JOB_DOPPLER))) +
        longint'(bin) * longint'($signed(job_word(JOB_STEP)));
    carrier = 32'((bin_word * 2 + (bin_word >= 0 ? 7 : -7)) / 15);
    $display("channel 0 starts at sample %0d with carrier word %08x (%.1f Hz)", start, carrier,
             real'($signed(carrier)) / TWO_32 * SAMPLE_RATE);

    foreach (stage_offset[index]) begin
      write(BAND_0 + ADDR_W'(stage_offset[index]), stage_value[index]);
    end
    write(BAND_0 + ADDR_W'(STAGE_CARRIER), carrier);
    write(BAND_0 + ADDR_W'(STAGE_PHASE), 0);
    write(BAND_0 + ADDR_W'(STAGE_CODE_FRAC), 0);
    write(BAND_0 + ADDR_W'(STAGE_START_LO), start[31:0]);
    write(BAND_0 + ADDR_W'(STAGE_START_HI), start[63:32]);
    write(COMMIT, COMMIT_START_0);
    do begin
      read(COMMIT_STATUS, status);
    end while (status[0]);
    if (status[23:4] != 0) begin
      fail($sformatf("start commit ended with COMMIT_STATUS %08x", status));
    end
    read_time(now);
    if (now >= start) begin
      fail($sformatf("start commit completed at sample %0d, after the start %0d", now, start));
    end
  endtask

  // Lock within the stated time, then dumps of the last CHECK_MS
  task automatic track();
    logic [31:0] status;
    logic [31:0] ready;
    logic [31:0] words[DUMP_WORDS];
    logic [31:0] loss;
    longint locked_at = -1;
    bit lost = 1'b0;
    bit verbose = $test$plusargs("verbose");
    longint next_report = start;
    longint first_check = start + run_samples - CHECK_MS * MILLISECOND;
    real power[5];
    real in_phase = 0.0;
    real quadrature = 0.0;
    real code_error = 0.0;
    real code_error_peak = 0.0;
    real carrier_hertz = 0.0;
    int dumps = 0;
    string names[5] = '{"VE", "E", "P", "L", "VL"};

    foreach (power[tap]) begin
      power[tap] = 0.0;
    end

    while (sample_now < start + run_samples) begin
      step(3000);
      read(CH_STATUS_0, status);
      if (locked_at < 0 && status[5:4] == 2'b11) begin
        locked_at = sample_now - start;
        read(LOCK_LOSS_0, loss);
        write(LOCK_LOSS_0, loss);
        $display("carrier and code lock %.1f ms after the start (LOCK_LOSS_0 was %03x)",
                 real'(locked_at) / real'(MILLISECOND), loss[11:0]);
      end
      if (locked_at >= 0 && !lost && status[5:4] != 2'b11) begin
        fail($sformatf(
             "lock lost at %.1f ms after the start (CH_STATUS %08x)",
             real'(sample_now - start) / real'(MILLISECOND),
             status
             ));
        lost = 1'b1;
      end
      if (verbose && sample_now >= next_report) begin
        logic [31:0] carrier;
        logic [31:0] carrier_metric;
        logic [31:0] code_metric;
        read(CH_CARRIER_0, carrier);
        read(CH_STATUS_0 + 20'h24, carrier_metric);
        read(CH_STATUS_0 + 20'h28, code_metric);
        $display("%6.1f ms: CH_STATUS %08x carrier %.2f Hz lock metrics %0d %0d",
                 real'(sample_now - start) / real'(MILLISECOND), status, real'($signed(carrier)
                 ) / TWO_32 * SAMPLE_RATE, $signed(carrier_metric), code_metric);
        next_report += 5 * MILLISECOND;
      end
      if (locked_at < 0 && sample_now - start > lock_samples) begin
        fail($sformatf(
             "no carrier and code lock within %.0f ms (CH_STATUS %08x)",
             real'(lock_samples) / real'(MILLISECOND),
             status
             ));
        locked_at = 0;
      end

      // Dumps of the last part
      if (sample_now < first_check) begin
        continue;
      end
      read(DUMP_READY_0, ready);
      if (!ready[0]) begin
        continue;
      end
      write(DUMP_READY_0, 1);
      for (int word = 0; word < DUMP_WORDS; word++) begin
        read(DUMP_0 + ADDR_W'(4 * word), words[word]);
      end
      read(DUMP_0, status);
      if (status[15:0] != words[0][15:0]) begin
        continue;
      end
      for (int tap = 0; tap < 5; tap++) begin
        real i_value = real'($signed(words[1+2*tap]));
        real q_value = real'($signed(words[2+2*tap]));
        power[tap] += i_value * i_value + q_value * q_value;
      end
      in_phase += real'($signed(words[5])) * real'($signed(words[5]));
      quadrature += real'($signed(words[6])) * real'($signed(words[6]));

      // The boundary is a reference epoch, where the replica lies less than one
      // sample's advance (1/30 chip) past chip 0
      begin
        real error = wrapped(0.0, truth_phase(longint'({words[14], words[13]})));
        code_error += error;
        code_error_peak = magnitude(error) > code_error_peak ? magnitude(error) : code_error_peak;
      end
      carrier_hertz += real'($signed(words[15])) / TWO_32 * SAMPLE_RATE;
      dumps++;
    end

    read(LOCK_LOSS_0, loss);
    if (loss[0]) begin
      fail("LOCK_LOSS_0 set for channel 0 after lock");
    end
    if (dumps < CHECK_MS * MILLISECOND / (60 * longint'(code_length))) begin
      fail($sformatf("only %0d dumps read in the last %0d ms", dumps, CHECK_MS));
      return;
    end
    code_error /= real'(dumps);
    carrier_hertz /= real'(dumps);
    $display("%0d dumps: powers VE %.3g E %.3g P %.3g L %.3g VL %.3g, prompt I %.3g Q %.3g", dumps,
             power[0], power[1], power[2], power[3], power[4], in_phase, quadrature);
    $display("replica minus signal code phase %.4f chip (peak %.4f), carrier %.2f Hz (truth %.2f)",
             code_error, code_error_peak, carrier_hertz, truth_doppler);
    for (int tap = 0; tap < 5; tap++) begin
      real ratio = (tap == 1 || tap == 3) ? 1.0 : 2.0;
      if (tap != 2 && power[2] < ratio * power[tap]) begin
        fail($sformatf(
             "prompt power %.3g not %.0f times the %s power %.3g",
             power[2],
             ratio,
             names[tap],
             power[tap]
             ));
      end
    end
    if (in_phase < 10.0 * quadrature) begin
      fail($sformatf("prompt I power %.3g not ten times its Q power %.3g", in_phase, quadrature));
    end
    if (magnitude(code_error) > CODE_LIMIT) begin
      fail($sformatf(
           "code error %.4f chip at the boundaries, more than %.2f", code_error, CODE_LIMIT));
    end
    if (magnitude(carrier_hertz - truth_doppler) > CARRIER_LIMIT) begin
      fail($sformatf("carrier %.2f Hz, truth %.2f Hz", carrier_hertz, truth_doppler));
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int settle;
    settle = 300;
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      $fatal(1, "no +test_dir given");
    end
    read_setup();
    sample_file = $fopen({test_dir, "/samples.hex"}, "r");
    if (sample_file == 0) begin
      $fatal(1, "cannot open %s/samples.hex", test_dir);
    end

    step(RESET_CYCLES);
    rst_n = 1'b1;
    step();
    strobes_on = 1'b1;
    void'($value$plusargs("settle=%d", settle));
    step(settle);

    if ($test$plusargs("t0_sweep")) begin
      t0_sweep();
    end else if ($test$plusargs("oracle")) begin
      oracle_result();
    end else begin
      run_job();
    end
    if ((detected || $test$plusargs("oracle")) && !$test$plusargs("job_only")) begin
      start_channel();
      track();
    end

    $display("%0d samples, %0d cycles", sample_now, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
