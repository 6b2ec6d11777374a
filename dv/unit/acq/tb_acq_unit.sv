// =============================================================================
// tb_acq_unit.sv : front end and acquisition engine testbench
// =============================================================================

module tb_acq_unit #(
    parameter int NUM_BANDS       = 2,
    parameter int NUM_CORRELATORS = dwk_pkg::ACQ_CORRELATORS
);
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int SEGMENT_MAX = 1 << 18;
  localparam int BUS_LIMIT = 32;
  localparam int CANDIDATES_MAX = 64;
  localparam int PAIR_SAMPLES = 15;
  localparam longint SEEN_T0 = -1;
  localparam longint ZERO_T0 = -2;
  localparam int POLL_CYCLES = 16;

  // Register offsets from the acquisition block
  localparam logic [APB_ADDR_W-1:0] BASE = 20'h0_2000;
  localparam logic [11:0] STATUS = 12'h000;
  localparam logic [11:0] CMD = 12'h004;
  localparam logic [11:0] SNAP_T0_LO = 12'h008;
  localparam logic [11:0] SNAP_T0_HI = 12'h00C;
  localparam logic [11:0] RES_STATUS = 12'h060;
  localparam logic [11:0] RES_MAIN = 12'h064;
  localparam logic [11:0] RES_SECOND = 12'h068;
  localparam logic [11:0] RES_HYP = 12'h06C;
  localparam logic [11:0] RES_SECOND_HYP = 12'h070;
  localparam logic [11:0] RES_T0_LO = 12'h074;
  localparam logic [11:0] RES_T0_HI = 12'h078;

  typedef enum int {
    TRUTH_NONE,
    TRUTH_SIGNAL,
    TRUTH_NOISE
  } truth_e;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned cycle_limit = 10_000_000;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 30) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [NUM_BANDS-1:0]      fe_strobe = '0;
  logic [NUM_BANDS-1:0][3:0] fe_i = '0;
  logic [NUM_BANDS-1:0][3:0] fe_q = '0;
  logic                      strobe_fault;
  logic                      strobe_skew;
  logic                      hist_ready;
  logic                      acq_done;
  logic                      acq_queue_full;

  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_dec_if dec_bus ();
  dwk_fill_if #(.NUM_BANDS(NUM_BANDS)) fill_bus ();
  dwk_bus_if #(.PORTS(1)) fe_regs ();
  dwk_bus_if #(.PORTS(1)) acq_regs ();

  dwk_fe #(
      .NUM_BANDS(NUM_BANDS)
  ) u_fe (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_strobe   (fe_strobe),
      .fe_i        (fe_i),
      .fe_q        (fe_q),
      .time_out    (time_bus),
      .dec         (dec_bus),
      .regs        (fe_regs),
      .strobe_fault(strobe_fault),
      .strobe_skew (strobe_skew),
      .hist_ready  (hist_ready)
  );

  dwk_acq #(
      .NUM_BANDS      (NUM_BANDS),
      .NUM_CORRELATORS(NUM_CORRELATORS)
  ) u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_in       (time_bus),
      .dec           (dec_bus),
      .fill          (fill_bus),
      .regs          (acq_regs),
      .acq_done      (acq_done),
      .acq_queue_full(acq_queue_full)
  );

  // Histogram registers stay idle
  assign fe_regs.req   = '0;
  assign fe_regs.write = 1'b0;
  assign fe_regs.addr  = '0;
  assign fe_regs.wdata = '0;
  assign fe_regs.strb  = '0;

  // ===========================================================================
  // Code memory
  // ===========================================================================
  // Each band's code SRAM is a plain array here. A request is granted in the
  // cycle it is raised unless the band is held off, and its word arrives
  // FILL_LATENCY cycles later.

  localparam int FILL_LATENCY = 2;

  logic [CODE_WORD_W-1:0] code_memory[NUM_BANDS][1 << CODE_ADDR_W];
  logic [NUM_BANDS-1:0] fill_hold = '0;
  logic [NUM_BANDS-1:0] fill_pipe_valid[FILL_LATENCY];
  logic [NUM_BANDS-1:0][CODE_WORD_W-1:0] fill_pipe_data[FILL_LATENCY];

  assign fill_bus.grant = fill_bus.req & ~fill_hold;
  assign fill_bus.valid = fill_pipe_valid[FILL_LATENCY-1];
  assign fill_bus.data  = fill_pipe_data[FILL_LATENCY-1];

  always @(posedge clk) begin
    for (int stage = FILL_LATENCY - 1; stage > 0; stage--) begin
      fill_pipe_valid[stage] <= fill_pipe_valid[stage-1];
      fill_pipe_data[stage]  <= fill_pipe_data[stage-1];
    end
    // The code SRAM shares the reset, so nothing arrives after one
    if (!rst_n) begin
      for (int stage = 1; stage < FILL_LATENCY; stage++) begin
        fill_pipe_valid[stage] <= '0;
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      fill_pipe_valid[0][band] <= rst_n && fill_bus.grant[band];
      fill_pipe_data[0][band]  <= code_memory[band][fill_bus.addr];
    end
  end

  initial begin
    for (int stage = 0; stage < FILL_LATENCY; stage++) begin
      fill_pipe_valid[stage] = '0;
      fill_pipe_data[stage]  = '0;
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int word = 0; word < (1 << CODE_ADDR_W); word++) begin
        code_memory[band][word] = '0;
      end
    end
  end

  // ===========================================================================
  // Sample source
  // ===========================================================================
  // A strobe every third cycle. Each band plays its loaded segment from a tick
  // whose sample count is a multiple of 15 (a decimator pair boundary), so the
  // model can place the capture relative to the segment's first sample.

  `include "tb_acq_source.svh"

  // Code memory files are copied in whole for the same reason as the segments
  logic [CODE_WORD_W-1:0] code_load[1 << CODE_ADDR_W];

  // ===========================================================================
  // Event counters
  // ===========================================================================

  int unsigned done_count = 0;
  int unsigned done_seen = 0;
  int unsigned full_count = 0;
  longint unsigned done_cycle = 0;

  // Sample count of the latest tick at or before each ACQ_DONE cycle
  longint unsigned done_ticks[$];

  always @(posedge clk) begin
    if (rst_n && acq_done) begin
      done_count <= done_count + 1;
      done_cycle <= cycle;
      done_ticks.push_back(next_t - 1);
    end
    if (rst_n && acq_queue_full) begin
      full_count <= full_count + 1;
    end
  end

  // ===========================================================================
  // Register bus driver
  // ===========================================================================

  initial begin
    acq_regs.req   = '0;
    acq_regs.write = 1'b0;
    acq_regs.addr  = '0;
    acq_regs.wdata = '0;
    acq_regs.strb  = '0;
  end

  // Back-to-back requests clear and set these in one time step. Verilator
  // keeps the first of two such writes from a task, so the bus follows copies
  // from a process of its own, which leaves the last write in force.
  logic req_drive = 1'b0;
  logic write_drive = 1'b0;
  logic [31:0] wdata_drive = '0;
  logic [3:0] strb_drive = '0;

  always @(req_drive, write_drive, wdata_drive, strb_drive) begin
    acq_regs.req   <= req_drive;
    acq_regs.write <= write_drive;
    acq_regs.wdata <= wdata_drive;
    acq_regs.strb  <= strb_drive;
  end

  // Called right after an edge. The request is held until the edge at which
  // ack is seen, and the response is sampled at that edge.
  task automatic bus(input logic write, input logic [11:0] offset, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    acq_regs.addr <= BASE | APB_ADDR_W'(offset);
    req_drive   = 1'b1;
    write_drive = write;
    wdata_drive = wdata;
    strb_drive  = strb;
    do begin
      @(posedge clk);
      waited++;
      if (waited > BUS_LIMIT) begin
        $fatal(1, "no ack for %s of offset %03h after %0d cycles", write ? "write" : "read",
               offset, BUS_LIMIT);
      end
    end while (!acq_regs.ack[0]);
    rdata = acq_regs.rdata[0];
    err = acq_regs.err[0];

    req_drive = 1'b0;
    write_drive = 1'b0;
    wdata_drive = '0;
    strb_drive = '0;
  endtask

  task automatic acq_read(input logic [11:0] offset, output logic [31:0] value);
    logic err;
    bus(1'b0, offset, '0, 4'h0, value, err);
    if (err) begin
      fail($sformatf("read of %03h got an error", offset));
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  typedef struct {
    int          band;
    longint      t0_offset;
    logic [31:0] status;
    logic [31:0] status_mask;
    logic [31:0] main_power;
    logic [31:0] second_power;
    logic [31:0] hyp;
    logic [31:0] second_hyp;
    int          exact;
    truth_e      truth;
    longint      seed;
    longint      two_length;
    longint      true_hyp_milli;
    longint      true_bin_milli;
  } candidate_t;

  candidate_t candidates[CANDIDATES_MAX];

  int unsigned trials = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned false_detections = 0;
  int unsigned noise_trials = 0;
  int unsigned noise_detections = 0;

  // Random traffic: the expected result of every tag, the tags seen in order
  typedef struct {
    logic [31:0] status;
    logic [31:0] main_power;
    logic [31:0] second_power;
    logic [31:0] hyp;
    logic [31:0] second_hyp;
  } tag_result_t;

  tag_result_t by_tag[int];
  int last_tag = -1;
  int unsigned popped = 0;
  int unsigned own_results = 0;
  int unsigned aborted_results = 0;
  int unsigned refused_pushes = 0;
  int unsigned done_base = 0;
  int unsigned full_base = 0;

  longint laps[string];
  longint marks[string];

  function automatic longint circular(longint difference, longint period);
    longint value = difference % period;
    if (value < 0) begin
      value += period;
    end
    return (value < period - value) ? value : period - value;
  endfunction

  function automatic string ratio_text(logic [31:0] main_power, logic [31:0] second_power);
    if (second_power == 0) begin
      return "inf";
    end
    return $sformatf("%0.3f", real'(main_power) / real'(second_power));
  endfunction

  task automatic judge(string label, candidate_t expected, logic [31:0] status,
                       logic [31:0] main_power, logic [31:0] second_power, logic [31:0] hyp);
    logic   detected = status[1];
    longint hyp_error;
    longint bin_error;
    logic   hit;
    string  line;

    hyp_error =
        circular(longint'(hyp[14:0]) * 1000 - expected.true_hyp_milli, expected.two_length * 1000);
    bin_error = longint'(hyp[23:16]) * 1000 - expected.true_bin_milli;
    if (bin_error < 0) begin
      bin_error = -bin_error;
    end
    hit = detected && hyp_error <= 1000 && bin_error <= 1000;
    line = $sformatf(
        "%s seed %0d: true hyp %0.3f bin %0.3f, reported hyp %0d quarter %0b bin %0d detected %0b, ratio %s",
        label,
        expected.seed,
        real'(expected.true_hyp_milli) / 1000.0,
        real'(expected.true_bin_milli) / 1000.0,
        hyp[14:0],
        hyp[15],
        hyp[23:16],
        detected,
        ratio_text(
            main_power, second_power
        )
    );

    if (expected.truth == TRUTH_SIGNAL) begin
      trials++;
      if (hit) begin
        hits++;
        $display("trial %s", line);
      end else begin
        misses++;
        if (detected) begin
          false_detections++;
        end
        $display("MISS %s", line);
      end
    end else if (expected.truth == TRUTH_NOISE) begin
      noise_trials++;
      if (detected) begin
        noise_detections++;
        $display("NOISE DETECTION %s", line);
      end else begin
        $display("noise %s", line);
      end
    end
  endtask

  `include "tb_acq_result.svh"

  // A result with a known truth also counts toward the detection figures
  task automatic check_judged(string label, int count);
    result_t result;
    int chosen;
    check_result(label, count, chosen, result);
    if (chosen >= 0 && candidates[chosen].truth != TRUTH_NONE) begin
      judge(label, candidates[chosen], result.status, result.main_power, result.second_power,
            result.hyp);
    end
  endtask

  // Pops the oldest result if there is one. It must be its tag's own result or
  // its ABORTED form, and tags come in push order, each at most once.
  task automatic pop_checked(int number);
    logic [31:0] value;
    result_t result;
    logic [31:0] aborted_status;
    logic err;
    int tag;

    acq_read(STATUS, value);
    if (value[6:4] == 0) begin
      return;
    end
    read_result(result);
    bus(1'b1, CMD, 32'h4, 4'hF, value, err);
    if (err) begin
      fail($sformatf("line %0d: POP refused with a result held", number));
    end
    popped++;

    tag = int'(result.status[31:16]);
    if (!by_tag.exists(tag)) begin
      fail($sformatf("line %0d: result of tag %0d, never pushed", number, tag));
      return;
    end
    if (tag <= last_tag) begin
      fail($sformatf("line %0d: result of tag %0d after tag %0d", number, tag, last_tag));
    end
    last_tag = tag;
    aborted_status = {by_tag[tag].status[31:3], 3'b101};
    if (result.status[2]) begin
      aborted_results++;
      if ({result.status, result.main_power, result.second_power, result.hyp, result.second_hyp,
           result.t0} !== {aborted_status, 192'h0}) begin
        fail($sformatf(
             "line %0d: ABORTED result of tag %0d is %08h %0d %0d %08h %08h %016h",
             number,
             tag,
             result.status,
             result.main_power,
             result.second_power,
             result.hyp,
             result.second_hyp,
             result.t0
             ));
      end
    end else begin
      own_results++;
      if ({
          result.status, result.main_power, result.second_power, result.hyp, result.second_hyp
      } !== {
          by_tag[tag].status,
          by_tag[tag].main_power,
          by_tag[tag].second_power,
          by_tag[tag].hyp,
          by_tag[tag].second_hyp
      }) begin
        fail($sformatf(
             "line %0d: result of tag %0d is %08h %0d %0d %08h %08h, expected %08h %0d %0d %08h %08h",
             number,
             tag,
             result.status,
             result.main_power,
             result.second_power,
             result.hyp,
             result.second_hyp,
             by_tag[tag].status,
             by_tag[tag].main_power,
             by_tag[tag].second_power,
             by_tag[tag].hyp,
             by_tag[tag].second_hyp
             ));
      end
    end
  endtask

  // ===========================================================================
  // Command script
  // ===========================================================================

  string test_dir = ".";
  logic  trace = 1'b0;

  task automatic run_script(string path);
    int handle;
    string line;
    string command;
    string name;
    string file;
    int number = 0;
    logic [31:0] value, mask, rdata, data;
    logic [3:0] strb;
    logic err, expect_err;
    longint count, limit, band, length, start;
    int candidate_count;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    while ($fgets(
        line, handle
    )) begin
      number++;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      void'($sscanf(line, "%s", command));
      if (trace) begin
        $display("cycle %0d t %0d: %s", cycle, next_t, line.substr(0, line.len() - 2));
      end

      case (command)
        "limit": begin
          void'($sscanf(line, "%s %d", command, cycle_limit));
        end

        "reset": begin
          void'($sscanf(line, "%s %d", command, count));
          rst_n <= 1'b0;
          repeat (count) @(posedge clk);
          for (int index = 0; index < NUM_BANDS; index++) begin
            segment_active[index] = 1'b0;
          end
          done_base = done_count - popped;
          done_seen = done_count;
          rst_n <= 1'b1;
        end

        "gaps": begin
          void'($sscanf(line, "%s %d %d", command, count, limit));
          gap_every  = int'(count);
          gap_cycles = int'(limit);
        end

        "idle": begin
          void'($sscanf(line, "%s %d", command, count));
          repeat (count) @(posedge clk);
        end

        "load": begin
          void'($sscanf(line, "%s %d %d %s", command, band, length, file));
          load_segment(band, length, {test_dir, "/", file});
          while (segment_pending[band]) @(posedge clk);
        end

        "code": begin
          void'($sscanf(line, "%s %d %s", command, band, file));
          code_load = code_memory[band];
          $readmemh({test_dir, "/", file}, code_load);
          code_memory[band] = code_load;
        end

        "fill_hold": begin
          void'($sscanf(line, "%s %d %d", command, band, count));
          fill_hold[band] <= count != 0;
        end

        "write": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, data, strb, expect_err));
          bus(1'b1, 12'(start), data, strb, rdata, err);
          check_write(number, start, data, err, expect_err);
        end

        "read": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, value, mask, expect_err));
          bus(1'b0, 12'(start), '0, 4'h0, rdata, err);
          check_read(number, start, rdata, err, value, mask, expect_err);
        end

        "poll": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, value, mask, limit));
          count = 0;
          forever begin
            bus(1'b0, 12'(start), '0, 4'h0, rdata, err);
            if ((rdata & mask) == (value & mask)) begin
              break;
            end
            if (count > limit) begin
              fail($sformatf(
                   "line %0d: %03h reads %08h, still not %08h under %08h after %0d cycles",
                   number,
                   start,
                   rdata,
                   value,
                   mask,
                   count
                   ));
              break;
            end
            repeat (POLL_CYCLES) @(posedge clk);
            count += POLL_CYCLES;
          end
        end

        "wait_done": begin
          void'($sscanf(line, "%s %d", command, limit));
          count = 0;
          while (done_count <= done_seen && count <= limit) begin
            @(posedge clk);
            count++;
          end
          if (done_count <= done_seen) begin
            fail($sformatf("line %0d: no ACQ_DONE within %0d cycles", number, limit));
          end else begin
            done_seen++;
          end
        end

        "events": begin
          void'($sscanf(line, "%s %d %d", command, count, limit));
          if (done_count != count) begin
            fail($sformatf("line %0d: %0d ACQ_DONE events, expected %0d", number, done_count, count
                 ));
          end
          if (full_count != limit) begin
            fail($sformatf(
                 "line %0d: %0d ACQ_QUEUE_FULL events, expected %0d", number, full_count, limit));
          end
          done_seen = done_count;
        end

        "snap_t0": begin
          void'($sscanf(line, "%s %d %d", command, band, start));
          check_snap_t0(number, band, start);
        end

        // Ends whatever runs and empties both queues, so that a failed step
        // does not spoil the checks of the next ones
        "recover": begin
          bus(1'b1, CMD, 32'h2, 4'hF, rdata, err);
          repeat (100) @(posedge clk);
          forever begin
            acq_read(STATUS, value);
            if (value[6:4] == 0) begin
              break;
            end
            bus(1'b1, CMD, 32'h4, 4'hF, rdata, err);
          end
          done_seen = done_count;
        end

        // ABORT at every cycle from lap + first to lap + last after the push of
        // the job in the job registers, with exactly one result each time
        "race": begin
          int own = 0;
          int ended = 0;
          void'($sscanf(line, "%s %s %d %d %d", command, name, start, limit, candidate_count));
          for (longint offset = start; offset <= limit; offset++) begin
            bus(1'b1, CMD, 32'h1, 4'hF, rdata, err);
            repeat (laps[name] + offset) @(posedge clk);
            bus(1'b1, CMD, 32'h2, 4'hF, rdata, err);
            repeat (200) @(posedge clk);
            acq_read(STATUS, value);
            if (value[8:4] != 5'h01) begin
              fail($sformatf(
                   "ABORT %0d cycles after the end: status %08h, one result expected", offset, value
                   ));
            end
            acq_read(RES_STATUS, data);
            if (data[2]) begin
              ended++;
            end else begin
              own++;
            end
            check_judged($sformatf("%s_abort_%0d", name, offset), candidate_count);
            bus(1'b1, CMD, 32'h4, 4'hF, rdata, err);
          end
          done_seen = done_count;
          $display("ABORT around the end of %s: %0d own results, %0d aborted", name, own, ended);
        end

        // A job that started after the result of ACQ_DONE event number (from 0)
        // captures from the first pair boundary after the tick of its start
        "start_t0": begin
          void'($sscanf(line, "%s %d", command, count));
          if (t0_seen % PAIR_SAMPLES != 0 || t0_seen <= done_ticks[count] ||
              t0_seen > done_ticks[count] + PAIR_SAMPLES + 1) begin
            fail($sformatf(
                 "line %0d: T0 %0d of a job started after the tick of sample %0d",
                 number,
                 t0_seen,
                 done_ticks[count]
                 ));
          end
        end

        "tag_result": begin
          tag_result_t entry;
          int tag;
          void'($sscanf(
              line,
              "%s %d %h %d %d %h %h",
              command,
              tag,
              entry.status,
              entry.main_power,
              entry.second_power,
              entry.hyp,
              entry.second_hyp
          ));
          by_tag[tag] = entry;
        end

        "push_any": begin
          bus(1'b1, CMD, 32'h1, 4'hF, rdata, err);
          refused_pushes += err;
        end

        "pop_any": begin
          pop_checked(number);
        end

        // Waits until the engine is idle with no job waiting, then pops all
        "drain": begin
          void'($sscanf(line, "%s %d", command, limit));
          count = 0;
          forever begin
            acq_read(STATUS, value);
            if (value[8] == 1'b0 && value[2:0] == 0) begin
              break;
            end
            if (count > limit) begin
              fail($sformatf(
                   "line %0d: still busy after %0d cycles, status %08h", number, count, value));
              break;
            end
            repeat (POLL_CYCLES) @(posedge clk);
            count += POLL_CYCLES;
          end
          repeat (value[6:4]) pop_checked(number);
        end

        "tally_start": begin
          done_base = done_count - popped;
          full_base = full_count - refused_pushes;
        end

        // Every result written was popped, and every refused push was counted
        "tally": begin
          $display("random traffic: %0d own results, %0d aborted, %0d pushes refused", own_results,
                   aborted_results, refused_pushes);
          if (done_count - done_base != popped) begin
            fail($sformatf(
                 "line %0d: %0d ACQ_DONE events, %0d results popped",
                 number,
                 done_count - done_base,
                 popped
                 ));
          end
          if (full_count - full_base != refused_pushes) begin
            fail($sformatf(
                 "line %0d: %0d ACQ_QUEUE_FULL events, %0d pushes refused",
                 number,
                 full_count - full_base,
                 refused_pushes
                 ));
          end
        end

        "mark": begin
          void'($sscanf(line, "%s %s", command, name));
          marks[name] = longint'(cycle);
        end

        "lap": begin
          void'($sscanf(line, "%s %s", command, name));
          laps[name] = longint'(done_cycle) - marks[name];
          $display("%s: %0d cycles", name, laps[name]);
        end

        "per_bin": begin
          void'($sscanf(line, "%s %s %s %d", command, name, file, limit));
          $display("cycles per Doppler bin: %0d (%s minus %s), limit %0d", laps[file] - laps[name],
                   file, name, limit);
          if (laps[file] - laps[name] > limit) begin
            fail($sformatf("%0d cycles per bin, above %0d", laps[file] - laps[name], limit));
          end
        end

        "cand": begin
          candidate_t entry;
          int truth_value;
          void'($sscanf(
              line,
              "%s %d %d %d %h %h %d %d %h %h %d %d %d %d %d %d",
              command,
              candidate_count,
              entry.band,
              entry.t0_offset,
              entry.status,
              entry.status_mask,
              entry.main_power,
              entry.second_power,
              entry.hyp,
              entry.second_hyp,
              entry.exact,
              truth_value,
              entry.seed,
              entry.two_length,
              entry.true_hyp_milli,
              entry.true_bin_milli
          ));
          entry.truth = truth_e'(truth_value);
          if (candidate_count >= CANDIDATES_MAX) begin
            $fatal(1, "line %0d: more than %0d candidates", number, CANDIDATES_MAX);
          end
          candidates[candidate_count] = entry;
        end

        "result": begin
          void'($sscanf(line, "%s %s %d", command, name, candidate_count));
          check_judged(name, candidate_count);
        end

        "summary": begin
          void'($sscanf(line, "%s %d %d", command, count, limit));
          if (count == TRUTH_SIGNAL) begin
            $display("detections %0d of %0d, misses %0d (%0d detected elsewhere), allowed %0d",
                     hits, trials, misses, false_detections, limit);
            if (misses > limit) begin
              fail($sformatf("%0d misses, at most %0d allowed", misses, limit));
            end
          end else begin
            $display("noise-only detections %0d of %0d, allowed %0d", noise_detections,
                     noise_trials, limit);
            if (noise_detections > limit) begin
              fail($sformatf(
                   "%0d noise-only detections, at most %0d allowed", noise_detections, limit));
            end
          end
        end

        default: begin
          $fatal(1, "%s line %0d: unknown command %s", path, number, command);
        end
      endcase
    end
    $fclose(handle);
  endtask

  initial begin
    void'($value$plusargs("test_dir=%s", test_dir));
    trace = $test$plusargs("trace");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_script({test_dir, "/commands.txt"});
    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
