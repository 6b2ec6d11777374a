// =============================================================================
// tb_acq_smoke.sv : bring-up test of the acquisition engine
// =============================================================================

module tb_acq_smoke;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_BANDS = 2;
  localparam int unsigned CYCLE_LIMIT = 8_000_000;
  localparam int MAX_OUTPUTS = 1_200_000;
  localparam int MAX_LENGTH = 16_384;
  localparam int MEMORY_BASE = 100;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design under test
  // ===========================================================================

  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_dec_if dec_bus ();
  dwk_fill_if #(.NUM_BANDS(NUM_BANDS)) fill_bus ();
  dwk_bus_if #(.PORTS(1)) acq_regs ();

  logic acq_done;
  logic acq_queue_full;

  dwk_acq #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_in       (time_bus),
      .dec           (dec_bus),
      .fill          (fill_bus),
      .regs          (acq_regs),
      .acq_done      (acq_done),
      .acq_queue_full(acq_queue_full)
  );

  // ===========================================================================
  // Sample count and decimator
  // ===========================================================================

  // One input sample per cycle keeps the capture short. Output A of pair m
  // comes after sample 15m + 7 and output B after sample 15m + 14.
  longint unsigned t_now = 0;
  logic signed [3:0] out_i[MAX_OUTPUTS];
  logic signed [3:0] out_q[MAX_OUTPUTS];
  int outputs = 0;

  assign time_bus.tick     = 1'b1;
  assign time_bus.t_now    = t_now;
  assign time_bus.phase    = '0;
  assign time_bus.sample_i = '0;
  assign time_bus.sample_q = '0;

  // Signal of the current scenario
  int signal_length = 1023;
  int signal_quarter = 0;
  real signal_frequency = 0.0;
  real signal_amplitude = 0.0;
  real noise_sigma = 2.0;
  bit signal_boc = 1'b0;
  bit signal_flip = 1'b0;
  bit code_bits[MAX_LENGTH];

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic logic signed [3:0] quantize(real level);
    int code;
    code = int'($floor(level / 2.0));
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return 4'(code);
  endfunction

  task automatic make_output(int index);
    int  quarter;
    real chip;
    real angle;
    real value_i;
    real value_q;
    quarter = (signal_quarter + index) % (4 * signal_length);
    chip = code_bits[quarter/4] ? -1.0 : 1.0;
    if (signal_boc && (quarter % 4) >= 2) chip = -chip;
    if (signal_flip && ((signal_quarter + index) / (4 * signal_length)) % 2 == 1) chip = -chip;
    angle = 2.0 * 3.14159265358979 * signal_frequency * real'(index);
    value_i = signal_amplitude * chip * $cos(angle) + noise_sigma * gaussian();
    value_q = signal_amplitude * chip * $sin(angle) + noise_sigma * gaussian();
    out_i[index] = quantize(value_i);
    out_q[index] = quantize(value_q);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      t_now <= 0;
      outputs <= 0;
      dec_bus.valid <= 1'b0;
    end else begin
      t_now <= t_now + 1;
      dec_bus.valid <= 1'b0;
      if (t_now % 15 == 7 || t_now % 15 == 14) begin
        if (outputs < MAX_OUTPUTS) begin
          make_output(outputs);
          dec_bus.valid    <= 1'b1;
          dec_bus.first    <= t_now % 15 == 7;
          dec_bus.t_first  <= t_now - t_now % 15;
          dec_bus.sample_i <= out_i[outputs];
          dec_bus.sample_q <= out_q[outputs];
          outputs <= outputs + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Code SRAM reads
  // ===========================================================================
  logic [63:0] code_memory[CODE_WORDS];
  int grant_wait = 0;
  logic [CODE_ADDR_W-1:0] pending_addr[$];
  int pending_age[$];
  int fill_reads = 0;

  always @(posedge clk) begin
    fill_bus.grant <= '0;
    fill_bus.valid <= '0;
    if (rst_n) begin
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (fill_bus.req[band] && fill_bus.grant[band] == 1'b0) begin
          if (grant_wait == 0) begin
            fill_bus.grant[band] <= 1'b1;
            pending_addr.push_back(fill_bus.addr);
            pending_age.push_back(0);
            grant_wait = $urandom_range(0, 4);
            fill_reads++;
          end else begin
            grant_wait--;
          end
        end
      end
      foreach (pending_age[index]) pending_age[index]++;
      if (pending_age.size() > 0 && pending_age[0] >= 3) begin
        fill_bus.valid[u_dut.run_job.band] <= 1'b1;
        fill_bus.data[u_dut.run_job.band]  <= code_memory[pending_addr[0]];
        void'(pending_addr.pop_front());
        void'(pending_age.pop_front());
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  initial begin
    acq_regs.req   = '0;
    acq_regs.write = 1'b0;
    acq_regs.addr  = '0;
    acq_regs.wdata = '0;
    acq_regs.strb  = '0;
  end

  task automatic access (input logic write, input logic [11:0] offset, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waited = 0;
    @(posedge clk);
    acq_regs.req[0] <= 1'b1;
    acq_regs.write  <= write;
    acq_regs.addr   <= ADDR_ACQ | 20'(offset);
    acq_regs.wdata  <= data;
    acq_regs.strb   <= strb;
    do begin
      @(posedge clk);
      waited++;
    end while (!acq_regs.ack[0]);
    rdata = acq_regs.rdata[0];
    err   = acq_regs.err[0];
    acq_regs.req[0] <= 1'b0;
    if (waited > 32) fail($sformatf("access to %h took %0d cycles", offset, waited));
  endtask

  task automatic write_reg(input logic [11:0] offset, input logic [31:0] data,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    access (1'b1, offset, data, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h: err %b, expected %b", offset, err, expect_err));
  endtask

  task automatic read_reg(input logic [11:0] offset, output logic [31:0] value,
                          input logic expect_err = 1'b0);
    logic err;
    access (1'b0, offset, '0, 4'hF, value, err);
    if (err !== expect_err)
      fail($sformatf("read %h: err %b, expected %b", offset, err, expect_err));
  endtask

  task automatic check_reg(input logic [11:0] offset, input logic [31:0] expected);
    logic [31:0] value;
    read_reg(offset, value);
    if (value !== expected)
      fail($sformatf("register %h reads %h, expected %h", offset, value, expected));
  endtask

  // ===========================================================================
  // Reference search, written from the acquisition specification
  // ===========================================================================
  typedef struct {
    longint unsigned main;
    longint unsigned second;
    int hyp;
    bit quarter;
    int bin;
    int second_hyp;
    longint unsigned floor;
    bit detected;
  } expected_t;

  int table_cos[64];
  int table_sin[64];

  initial begin
    for (int k = 0; k < 64; k++) begin
      table_cos[k] =
          int'($floor(6.0 * $cos(2.0 * 3.14159265358979 * (real'(k) + 0.5) / 64.0) + 0.5));
      table_sin[k] =
          int'($floor(6.0 * $sin(2.0 * 3.14159265358979 * (real'(k) + 0.5) / 64.0) + 0.5));
    end
  end

  function automatic expected_t reference(int first_output, int length, bit boc, int first,
                                          int count, int bin_total, logic [31:0] doppler,
                                          logic [31:0] step, int threshold);
    expected_t result;
    int x_i[ACQ_SNAPSHOT];
    int x_q[ACQ_SNAPSHOT];
    longint unsigned power[];
    bit quarters[];
    int hyps[];
    longint cells[][2][2][2];  // hypothesis, replica, part, I/Q
    bit main_set = 1'b0;
    power    = new[count];
    quarters = new[count];
    hyps     = new[count];
    cells    = new[count];
    result = '{default: 0};
    for (int bin = 0; bin < bin_total; bin++) begin
      logic [31:0] frequency;
      logic [31:0] theta;
      frequency = doppler + 32'(bin) * step;
      theta = '0;
      for (int n = 0; n < ACQ_SNAPSHOT; n++) begin
        int s_i;
        int s_q;
        int k;
        s_i = 2 * int'(out_i[first_output+n]) + 1;
        s_q = 2 * int'(out_q[first_output+n]) + 1;
        k = int'(theta[31:26]);
        x_i[n] = s_i * table_cos[k] + s_q * table_sin[k];
        x_q[n] = s_q * table_cos[k] - s_i * table_sin[k];
        theta += frequency;
      end
      for (int i = 0; i < count; i++) begin
        int h;
        int wrap;
        longint sums[2][2][2];  // replica, part, I/Q
        h = (first + i) % (2 * length);
        wrap = (h > 0) ? 2 * (2 * length - h) : 4 * length;
        sums = '{default: 0};
        for (int n = 0; n < ACQ_SNAPSHOT; n++) begin
          int j;
          int value;
          int sine;
          int part;
          j = (h + n / 2) % (2 * length);
          value = code_bits[j/2] ? -1 : 1;
          sine = (boc && j % 2 == 1) ? -value : value;
          part = (n < wrap) ? 0 : 1;
          sums[0][part][0] += x_i[n] * sine;
          sums[0][part][1] += x_q[n] * sine;
          if (boc) begin
            sums[1][part][0] += x_i[n] * ((n % 2 == 1) ? -sine : sine);
            sums[1][part][1] += x_q[n] * ((n % 2 == 1) ? -sine : sine);
          end
        end
        cells[i] = sums;
        hyps[i]  = h;
      end

      // Own cell, and for BOC(1,1) the quarter cell from the next hypothesis
      for (int i = 0; i < count; i++) begin
        longint unsigned own;
        longint unsigned late;
        own = cell_power(cells[i]);
        late = 0;
        if (boc && i + 1 < count) begin
          longint shifted[2][2][2];
          for (int part = 0; part < 2; part++) begin
            for (int c = 0; c < 2; c++) begin
              shifted[0][part][c] = (cells[i][0][part][c] + cells[i+1][0][part][c] +
                                     cells[i][1][part][c] - cells[i+1][1][part][c]) / 2;
              shifted[1][part][c] = (cells[i+1][0][part][c] - cells[i][0][part][c] -
                                     cells[i][1][part][c] - cells[i+1][1][part][c]) / 2;
            end
          end
          if (hyps[i+1] == 0) begin
            for (int r = 0; r < 2; r++) begin
              for (int c = 0; c < 2; c++) begin
                shifted[r][0][c] += shifted[r][1][c];
                shifted[r][1][c] = 0;
              end
            end
          end
          late = cell_power(shifted);
        end
        power[i]    = ((late > own) ? late : own) >> 12;
        quarters[i] = late > own;
      end
      // Main peak of the job and second peak of its bin
      for (int i = 0; i < count; i++) begin
        if (!main_set || power[i] > result.main) begin
          main_set = 1'b1;
          result.main = power[i];
          result.hyp = hyps[i];
          result.quarter = quarters[i];
          result.bin = bin;
          result.floor = 0;
          for (int i2 = 0; i2 < count; i2++) begin
            result.floor += power[i2];
          end
          result.second = 0;
          result.second_hyp = 0;
          begin
            bit found = 1'b0;
            for (int i2 = 0; i2 < count; i2++) begin
              int diff;
              int distance;
              diff = hyps[i2] > hyps[i] ? hyps[i2] - hyps[i] : hyps[i] - hyps[i2];
              distance = (diff < 2 * length - diff) ? diff : 2 * length - diff;
              if (distance > 2 && (!found || power[i2] > result.second)) begin
                found = 1'b1;
                result.second = power[i2];
                result.second_hyp = hyps[i2];
              end
            end
          end
        end
      end
    end
    result.detected = result.main > 0 && 256 * longint'(count - 1) * result.main >=
        longint'(threshold) * (result.floor - result.main);
    return result;
  endfunction

  // Twice the sine power plus the cosine power, the larger of sum and difference
  function automatic longint unsigned cell_power(longint sums[2][2][2]);
    longint unsigned plus;
    longint unsigned minus;
    plus  = 0;
    minus = 0;
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 2; c++) begin
        longint weight;
        weight = (r == 0) ? 2 : 1;
        plus += weight * (sums[r][0][c] + sums[r][1][c]) * (sums[r][0][c] + sums[r][1][c]);
        minus += weight * (sums[r][0][c] - sums[r][1][c]) * (sums[r][0][c] - sums[r][1][c]);
      end
    end
    return (plus > minus) ? plus : minus;
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================
  typedef struct {
    bit memory;
    int length;
    int stages;
    int taps1;
    int taps2;
    int init1;
    int init2;
    int band;
    bit boc;
    bit reuse;
    int shift;
    logic [31:0] doppler;
    logic [31:0] step;
    int bin_total;
    int first;
    int count;
    int threshold;
    int tag;
  } job_t;

  // Behavioural generator of the datapath specification (Section 2.1)
  task automatic gold_code(job_t job);
    bit s1[15];
    bit s2[15];
    for (int k = 1; k <= job.stages; k++) begin
      s1[k] = job.init1[job.stages-k];
      s2[k] = job.init2[job.stages-k];
    end
    for (int i = 0; i < job.length; i++) begin
      bit f1;
      bit f2;
      code_bits[i] = s1[job.stages] ^ s2[job.stages];
      f1 = 0;
      f2 = 0;
      for (int k = 1; k <= job.stages; k++) begin
        f1 ^= s1[k] & job.taps1[k-1];
        f2 ^= s2[k] & job.taps2[k-1];
      end
      for (int k = job.stages; k >= 2; k--) begin
        s1[k] = s1[k-1];
        s2[k] = s2[k-1];
      end
      s1[1] = f1;
      s2[1] = f2;
    end
  endtask

  task automatic write_job(job_t job);
    write_reg(ACQ_JOB_CODE, 32'(job.length) | (32'(job.stages) << 16) | (32'(job.memory) << 24));
    write_reg(ACQ_JOB_TAPS, 32'(job.taps1) | (32'(job.taps2) << 16));
    write_reg(ACQ_JOB_INIT, 32'(job.init1) | (32'(job.init2) << 16));
    write_reg(ACQ_JOB_BASE, 32'(MEMORY_BASE));
    write_reg(ACQ_JOB_MODE,
              32'(job.band) | (32'(job.boc) << 4) | (32'(job.reuse) << 8) | (32'(job.shift) << 12));
    write_reg(ACQ_JOB_DOPPLER, job.doppler);
    write_reg(ACQ_JOB_STEP, job.step);
    write_reg(ACQ_JOB_BINS, 32'(job.bin_total));
    write_reg(ACQ_JOB_HYP, 32'(job.first) | (32'(job.count) << 16));
    write_reg(ACQ_JOB_THRESHOLD, 32'(job.threshold));
    write_reg(ACQ_JOB_TAG, 32'(job.tag));
  endtask

  task automatic wait_result(int limit);
    logic [31:0] status;
    int waited = 0;
    do begin
      repeat (200) @(posedge clk);
      waited += 200;
      read_reg(ACQ_STATUS, status);
    end while (status[6:4] == 0 && waited < limit);
    if (status[6:4] == 0) fail("no result");
  endtask

  longint unsigned last_main = 0;
  longint unsigned last_second = 0;
  longint unsigned last_rest = 0;
  bit last_detected = 1'b0;

  task automatic check_result(job_t job, int tolerance_hyp, int signal_hyp, int signal_bin,
                              bit bit_true);
    logic [31:0] status;
    logic [31:0] main;
    logic [31:0] second;
    logic [31:0] hyp;
    logic [31:0] second_hyp;
    logic [31:0] t0_low;
    logic [31:0] t0_high;
    expected_t expected;
    int first_output;
    read_reg(ACQ_RES_STATUS, status);
    read_reg(ACQ_RES_MAIN, main);
    read_reg(ACQ_RES_SECOND, second);
    read_reg(ACQ_RES_HYP, hyp);
    read_reg(ACQ_RES_SECOND_HYP, second_hyp);
    read_reg(ACQ_RES_T0_LO, t0_low);
    read_reg(ACQ_RES_T0_HI, t0_high);
    $display("result tag %0d: status %h main %0d second %0d hyp %0d bin %0d second hyp %0d T0 %0d",
             status[31:16], status, main, second, hyp[14:0], hyp[23:16], second_hyp, t0_low);
    if (status[0] !== 1'b1 || status[2] !== 1'b0 || status[31:16] !== 16'(job.tag)) begin
      fail("result status");
    end
    if (t0_low % 15 != 0) fail("T0 not a pair boundary");
    last_main = main;
    last_second = second;
    last_detected = status[1];
    first_output = 2 * int'(t0_low / 15);
    if (bit_true) begin
      expected = reference(
          first_output,
          job.length,
          job.boc,
          job.first,
          job.count,
          job.bin_total,
          job.doppler,
          job.step,
          job.threshold
      );
      $display("reference: main %0d second %0d hyp %0d bin %0d second hyp %0d detected %0b",
               expected.main, expected.second, expected.hyp, expected.bin, expected.second_hyp,
               expected.detected);
      last_rest = expected.floor - expected.main;
      if (main != 32'(expected.main) || second != 32'(expected.second) ||
          hyp[14:0] != 15'(expected.hyp) || hyp[15] != expected.quarter ||
          hyp[23:16] != 8'(expected.bin) ||
          second_hyp != 32'(expected.second_hyp) || status[1] != expected.detected) begin
        fail("result differs from the reference");
      end
    end
    if (signal_hyp >= 0) begin
      int found;
      int expect_hyp;
      expect_hyp = ((signal_quarter + first_output) / 2) % (2 * job.length);
      found = int'(hyp[14:0]);
      if (found - expect_hyp > tolerance_hyp || expect_hyp - found > tolerance_hyp ||
          int'(hyp[23:16]) != signal_bin || !status[1]) begin
        fail($sformatf(
             "peak at %0d bin %0d, signal at %0d bin %0d", found, hyp[23:16], expect_hyp, signal_bin
             ));
      end
    end
    write_reg(ACQ_CMD, 32'h4);
  endtask

  // Puts the code phase of the next capture at hypothesis FIRST + offset
  task automatic place_signal(job_t job, int offset);
    int first_output;
    first_output   = 2 * int'((t_now + 20) / 15 + 1);
    signal_quarter = (2 * (job.first + offset) - first_output) % (4 * job.length);
    if (signal_quarter < 0) signal_quarter += 4 * job.length;
  endtask

  int done_pulses = 0;
  int full_pulses = 0;

  int flush_cycles = 0;
  int start_races = 0;

  always @(posedge clk) begin
    if (u_dut.u_fill.state == u_dut.u_fill.FILL_FLUSH) flush_cycles++;
    if (u_dut.u_capture.start && u_dut.u_capture.input_valid) start_races++;
    if (acq_done) done_pulses++;
    if (acq_queue_full) full_pulses++;
  end

  // ===========================================================================
  // Cycle counts
  // ===========================================================================
  int search_cycles = 0;
  int last_search_cycles = 0;

  always @(posedge clk) begin
    if (u_dut.u_seq.busy) begin
      search_cycles <= search_cycles + 1;
    end else if (search_cycles != 0) begin
      last_search_cycles <= search_cycles;
      search_cycles <= 0;
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  job_t job;
  logic [31:0] value;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Registers and refused commands
    check_reg(ACQ_STATUS, 32'h0);
    write_reg(ACQ_CMD, 32'h4, 1'b1);
    write_reg(ACQ_CMD, 32'h1, 1'b1);
    write_reg(ACQ_STATUS, 32'h1, 1'b1);
    read_reg(12'h0F0, value, 1'b1);
    write_reg(ACQ_JOB_HYP, 32'hFFFF_FFFF);
    check_reg(ACQ_JOB_HYP, 32'h7FFF_7FFF);
    check_reg(ACQ_RES_MAIN, 32'h0);

    // Gold BPSK, one pass per bin, three bins. REUSE right after reset still
    // captures.
    job = '{
        memory: 0,
        length: 1023,
        stages: 10,
        taps1: 'h204,
        taps2: 'h3A6,
        init1: 'h3FF,
        init2: 'h155,
        band: 0,
        boc: 0,
        reuse: 1,
        shift: 0,
        doppler: 32'hFFF0_0000,
        step: 32'h0010_0000,
        bin_total: 3,
        first: 1900,
        count: 256,
        threshold: 512,
        tag: 11
    };
    gold_code(job);
    signal_length = job.length;
    signal_boc = 1'b0;
    signal_frequency = 0.0;
    signal_amplitude = 2.0;
    noise_sigma = 6.0;
    repeat (7_500) @(posedge clk);
    write_job(job);
    place_signal(job, 137);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(1_000_000);
    $display("search of %0d bins, one pass each, took %0d cycles", job.bin_total,
             last_search_cycles);
    check_result(job, 1, 0, 1, 1'b1);
    read_reg(ACQ_STATUS, value);
    if (value[10:8] != 3'b010) fail("snapshot of band 0 not held");

    // Gold BOC(1,1), window across 2L in three passes, signal in bin 1
    job.boc = 1'b1;
    job.reuse = 1'b0;
    job.bin_total = 2;
    job.first = 2 * 1023 - 300;
    job.count = 600;
    job.doppler = 32'h0123_4567;
    job.step = 32'hFFE0_0000;
    job.tag = 12;
    signal_boc = 1'b1;
    signal_frequency = real'(longint'($signed(job.doppler + job.step))) / 4294967296.0;
    write_job(job);
    place_signal(job, 450);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(1_000_000);
    check_result(job, 1, 0, 1, 1'b1);

    // 4,092-chip code whose sign changes at the code wrap
    job = '{
        memory: 0,
        length: 4092,
        stages: 12,
        taps1: 'hE08,
        taps2: 'hC2B,
        init1: 'h801,
        init2: 'h5A5,
        band: 0,
        boc: 0,
        reuse: 0,
        shift: 0,
        doppler: 32'h0,
        step: 32'h0010_0000,
        bin_total: 1,
        first: 3000,
        count: 256,
        threshold: 300,
        tag: 13
    };
    gold_code(job);
    signal_length = job.length;
    signal_boc = 1'b0;
    signal_flip = 1'b1;
    signal_frequency = 0.0;
    write_job(job);
    place_signal(job, 77);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(1_000_000);
    check_result(job, 1, 0, 0, 1'b1);
    signal_flip = 1'b0;

    // Memory code on band 1 in two passes
    job = '{
        memory: 1,
        length: 1000,
        stages: 0,
        taps1: 0,
        taps2: 0,
        init1: 0,
        init2: 0,
        band: 1,
        boc: 0,
        reuse: 0,
        shift: 0,
        doppler: 32'h0,
        step: 32'h0,
        bin_total: 1,
        first: 5,
        count: 300,
        threshold: 600,
        tag: 14
    };
    for (int word = 0; word < 16; word++) begin
      code_memory[MEMORY_BASE+word] = {$urandom, $urandom};
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        code_bits[64*word+bit_index] = code_memory[MEMORY_BASE+word][bit_index];
      end
    end
    signal_length = job.length;
    write_job(job);
    place_signal(job, 280);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(1_000_000);
    check_result(job, 1, 0, 0, 1'b1);
    if (fill_reads != 16) fail($sformatf("%0d code SRAM reads for 16 words", fill_reads));

    // ABORT in the middle of the memory fill, then the same job whole
    job.tag = 17;
    write_job(job);
    write_reg(ACQ_CMD, 32'h1);
    repeat (4) @(posedge clk);
    write_reg(ACQ_CMD, 32'h2);
    check_reg(ACQ_RES_STATUS, 32'h0011_000D);
    write_reg(ACQ_CMD, 32'h4);
    fill_reads = 0;
    place_signal(job, 280);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(1_000_000);
    check_result(job, 1, 0, 0, 1'b1);
    if (fill_reads != 16) fail($sformatf("%0d code SRAM reads for 16 words", fill_reads));

    // The same snapshot again, with no capture
    job.reuse = 1'b1;
    job.boc   = 1'b1;
    job.tag   = 15;
    write_job(job);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(100_000);
    check_result(job, 0, -1, 0, 1'b1);

    // Thresholds on both sides of the detection limit
    begin
      int limit;
      limit = int'((256 * longint'(job.count - 1) * last_main) / last_rest);
      for (int above = 0; above < 2; above++) begin
        job.threshold = limit + above;
        write_job(job);
        write_reg(ACQ_CMD, 32'h1);
        wait_result(100_000);
        check_result(job, 0, -1, 0, 1'b1);
        if (last_detected != (above == 0))
          fail($sformatf("detection at THRESHOLD %0d", limit + above));
      end
    end

    // Short fills right after a partial last pass. The next job starts while
    // the last pass of 44 or 4 hypotheses would still drain in full.
    begin
      job_t partial;
      job_t single;
      job_t memory;
      partial = job;
      partial.boc = 1'b0;
      partial.count = 300;
      partial.tag = 60;
      single = '{
          memory: 0,
          length: 1,
          stages: 14,
          taps1: 'h20A1,
          taps2: 'h28D8,
          init1: 'h3FFF,
          init2: 'h23AC,
          band: 1,
          boc: 0,
          reuse: 1,
          shift: 0,
          doppler: 32'h0,
          step: 32'h0,
          bin_total: 1,
          first: 0,
          count: 2,
          threshold: 256,
          tag: 61
      };
      write_job(partial);
      write_reg(ACQ_CMD, 32'h1);
      write_job(single);
      do @(posedge clk); while (!acq_done);
      check_result(partial, 0, -1, 0, 1'b1);
      write_reg(ACQ_CMD, 32'h1);
      wait_result(20_000);
      gold_code(single);
      check_result(single, 0, -1, 0, 1'b1);
      check_reg(ACQ_STATUS, 32'h600);

      // A fill of 16 words queued behind a last pass of 4
      for (int word = 0; word < 16; word++) begin
        for (int bit_index = 0; bit_index < 64; bit_index++) begin
          code_bits[64*word+bit_index] = code_memory[MEMORY_BASE+word][bit_index];
        end
      end
      partial.count = 260;
      partial.tag   = 62;
      memory        = job;
      memory.boc    = 1'b0;
      memory.first  = 700;
      memory.count  = 256;
      memory.tag    = 63;
      write_job(partial);
      write_reg(ACQ_CMD, 32'h1);
      write_job(memory);
      write_reg(ACQ_CMD, 32'h1);
      wait_result(60_000);
      check_result(partial, 0, -1, 0, 1'b1);
      wait_result(20_000);
      check_result(memory, 0, -1, 0, 1'b1);
      check_reg(ACQ_STATUS, 32'h600);
    end

    // ABORT during a capture drops the held snapshot, and a queue of four
    // refuses a fifth job
    job.reuse = 1'b0;
    job.tag   = 16;
    write_job(job);
    write_reg(ACQ_CMD, 32'h1);
    repeat (3_000) @(posedge clk);
    for (int index = 0; index < 4; index++) begin
      write_reg(ACQ_CMD, 32'h1);
    end
    check_reg(ACQ_STATUS, 32'h104);
    write_reg(ACQ_CMD, 32'h1, 1'b1);
    write_reg(ACQ_CMD, 32'h2);
    repeat (5) @(posedge clk);
    check_reg(ACQ_STATUS, 32'h010);
    check_reg(ACQ_RES_STATUS, 32'h0010_001D);
    check_reg(ACQ_RES_MAIN, 32'h0);
    write_reg(ACQ_CMD, 32'h4);
    check_reg(ACQ_SNAP_T0_LO, 32'h0);

    // ABORT with POP in one write takes the aborted result out again
    write_reg(ACQ_CMD, 32'h1);
    repeat (100) @(posedge clk);
    write_reg(ACQ_CMD, 32'h6);
    check_reg(ACQ_STATUS, 32'h000);

    // Pushes at every phase of the decimator pair, each aborted once the
    // capture runs. One of them starts while an output is in flight.
    for (int phase = 0; phase < 15; phase++) begin
      job.tag   = 40 + phase;
      job.reuse = 1'b0;
      write_job(job);
      while (t_now % 15 != phase) @(posedge clk);
      write_reg(ACQ_CMD, 32'h1);
      repeat (60) @(posedge clk);
      write_reg(ACQ_CMD, 32'h6);
    end
    if (start_races == 0) fail("no job started with a decimator output in flight");

    // Every hypothesis of a 4,092-chip BOC(1,1) code in one bin
    job = '{
        memory: 0,
        length: 4092,
        stages: 12,
        taps1: 'hE08,
        taps2: 'hC2B,
        init1: 'h801,
        init2: 'h5A5,
        band: 0,
        boc: 1,
        reuse: 0,
        shift: 0,
        doppler: 32'h0040_0000,
        step: 32'h0010_0000,
        bin_total: 1,
        first: 0,
        count: 8184,
        threshold: 512,
        tag: 20
    };
    gold_code(job);
    signal_length = job.length;
    signal_boc = 1'b1;
    signal_frequency = real'(job.doppler) / 4294967296.0;
    write_job(job);
    place_signal(job, 5000);
    write_reg(ACQ_CMD, 32'h1);
    wait_result(2_000_000);
    $display("search of one bin of 8,184 hypotheses took %0d cycles", last_search_cycles);
    if (last_search_cycles > 540_000) fail("bin over 540,000 cycles");
    check_result(job, 1, 0, 0, 1'b0);

    // A full result queue holds the fifth job until a POP makes room
    job.reuse = 1'b1;
    job.count = 1;
    for (int index = 0; index < 5; index++) begin
      job.tag = 30 + index;
      write_job(job);
      write_reg(ACQ_CMD, 32'h1);
    end
    repeat (120_000) @(posedge clk);
    check_reg(ACQ_STATUS, 32'h340);
    for (int index = 0; index < 5; index++) begin
      check_reg(ACQ_RES_STATUS, 32'h0001 | (32'(30 + index) << 16) | 32'h12);
      write_reg(ACQ_CMD, 32'h4);
      repeat (30) @(posedge clk);
    end
    check_reg(ACQ_STATUS, 32'h200);

    if (flush_cycles == 0) fail("no abort during a memory fill");
    if (done_pulses != 36 || full_pulses != 1) begin
      fail($sformatf("%0d ACQ_DONE and %0d ACQ_QUEUE_FULL pulses", done_pulses, full_pulses));
    end
    finish_test();
  end

endmodule
