// =============================================================================
// tb_acq_top.sv : acquisition command scripts through APB at the top level
// =============================================================================

module tb_acq_top;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ADDR_W = 20;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned TRANSFER_LIMIT = 64;
  localparam int unsigned FORWARD_LIMIT = TRANSFER_LIMIT;
  localparam bit SCRAMBLE_IDLE = 1'b0;
  localparam int SEGMENT_MAX = 1 << 18;
  localparam int CANDIDATES_MAX = 64;
  localparam int PAIR_SAMPLES = 15;
  localparam longint SEEN_T0 = -1;
  localparam longint ZERO_T0 = -2;
  localparam int POLL_CYCLES = 16;
  localparam int SETTLE_CYCLES = 300;

  localparam logic [ADDR_W-1:0] IRQ_STATUS = 20'h0_0020;
  localparam logic [ADDR_W-1:0] IRQ_ENABLE = 20'h0_0024;
  localparam logic [ADDR_W-1:0] ACQ_BASE = 20'h0_2000;
  localparam logic [11:0] STATUS = 12'h000;
  localparam logic [11:0] CMD = 12'h004;
  localparam logic [11:0] SNAP_T0_LO = 12'h008;
  localparam logic [11:0] SNAP_T0_HI = 12'h00C;
  localparam logic [11:0] JOB_TAG = 12'h048;
  localparam logic [11:0] RES_STATUS = 12'h060;
  localparam logic [11:0] RES_MAIN = 12'h064;
  localparam logic [11:0] RES_SECOND = 12'h068;
  localparam logic [11:0] RES_HYP = 12'h06C;
  localparam logic [11:0] RES_SECOND_HYP = 12'h070;
  localparam logic [11:0] RES_T0_LO = 12'h074;
  localparam logic [11:0] RES_T0_HI = 12'h078;

  localparam logic [31:0] CMD_PUSH = 32'h1;
  localparam logic [31:0] CMD_ABORT = 32'h2;
  localparam logic [31:0] CMD_POP = 32'h4;
  localparam int IRQ_ACQ_DONE = 16;

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle = 0;
  longint unsigned cycle_limit = 10_000_000;
  int unsigned errors = 0;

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

  `include "tb_apb.svh"

  // The sample source counts ticks with the reset as the logic sees it
`define ACQ_SOURCE_RST_N rst_n_edges[1]

  // ===========================================================================
  // Sample source
  // ===========================================================================
  // A tick every third cycle. A loaded segment starts at a tick whose sample
  // count is a multiple of 15, a decimator pair boundary, and the codes are
  // zero outside it.

  `include "tb_acq_source.svh"

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic acq_write(input logic [11:0] offset, input logic [31:0] data,
                           input logic expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb(1'b1, ACQ_BASE | ADDR_W'(offset), data, unused, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "write of %08h to %03h: error %0b, expected %0b", data, offset, error, expect_error));
    end
  endtask

  task automatic acq_read(input logic [11:0] offset, output logic [31:0] value);
    logic error;
    apb(1'b0, ACQ_BASE | ADDR_W'(offset), '0, value, error);
    if (error) begin
      fail($sformatf("read of %03h got PSLVERR", offset));
    end
  endtask

  task automatic global_write(input logic [ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    if (error) begin
      fail($sformatf("write of %08h to %05h got PSLVERR", data, address));
    end
  endtask

  // ACQ_DONE reaches the irq pin, the only enabled cause
  task automatic enable_done();
    global_write(IRQ_STATUS, '1);
    global_write(IRQ_ENABLE, 32'(1) << IRQ_ACQ_DONE);
  endtask

  task automatic clear_done();
    global_write(IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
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
  } candidate_t;

  candidate_t candidates[CANDIDATES_MAX];
  longint unsigned done_cycle = 0;
  longint laps[string];
  longint marks[string];

  `include "tb_acq_result.svh"

  // ===========================================================================
  // ABORT sweep
  // ===========================================================================
  // The job in the job registers is pushed, optionally followed by a copy
  // with another tag that waits in the queue, and ABORT is written from lap +
  // first to lap + last cycles after the first push, stride cycles apart.
  // Candidate 0 is the job's own result and candidate 1 its ABORTED result.
  // Every run must end with both queues settled to one of these outcomes:
  // the ABORTED result alone, the own result alone, or the own result
  // followed by the ABORTED result of the queued copy. Once a run gives the
  // own result, no later ABORT may give the ABORTED one.

  task automatic race(string name, longint first, longint last, longint stride, int queued_tag,
                      int count);
    logic [31:0] value;
    logic [31:0] status;
    result_t own_result;
    result_t second;
    logic [31:0] own_tag = {16'h0, candidates[0].status[31:16]};
    longint unsigned pushed;
    longint unsigned target;
    int chosen;
    int own = 0;
    int ended = 0;
    int both = 0;
    bit own_seen = 1'b0;

    for (longint offset = first; offset <= last; offset += stride) begin
      string label = $sformatf("%s_%0d", name, offset);
      pushed = cycle;
      acq_write(CMD, CMD_PUSH);
      if (queued_tag >= 0) begin
        acq_write(JOB_TAG, 32'(queued_tag));
        acq_write(CMD, CMD_PUSH);
        acq_write(JOB_TAG, own_tag);
      end
      target = longint'(pushed) + laps[name] + offset;
      if (cycle > target) begin
        $fatal(1, "%s: ABORT wanted at cycle %0d, already at %0d", label, target, cycle);
      end
      while (cycle < target) begin
        step();
      end
      acq_write(CMD, CMD_ABORT);
      step(SETTLE_CYCLES);

      acq_read(STATUS, status);
      if (status[2:0] != 0 || status[8] !== 1'b0 || status[6:4] == 0 ||
          status[6:4] > (queued_tag >= 0 ? 2 : 1)) begin
        fail($sformatf("%s: ACQ_STATUS %08h after ABORT", label, status));
      end
      check_result(label, count, chosen, own_result);
      acq_write(CMD, CMD_POP);
      if (chosen == 1) begin
        ended++;
        if (own_seen) begin
          fail($sformatf("%s: ABORTED result after an own result at an earlier ABORT", label));
        end
        if (status[6:4] != 1) begin
          fail($sformatf("%s: a second result after the ABORTED one", label));
        end
      end else if (chosen == 0) begin
        own_seen = 1'b1;
        if (status[6:4] == 2) begin
          both++;
          read_result(second);
          value = {16'(queued_tag), candidates[1].status[15:0]};
          if (second.status !== value || {second.main_power, second.second_power, second.hyp,
                                          second.second_hyp, second.t0} !== '0) begin
            fail($sformatf(
                 "%s: second result %08h %0d %0d %08h %08h %016h, expected %08h and zeros",
                 label,
                 second.status,
                 second.main_power,
                 second.second_power,
                 second.hyp,
                 second.second_hyp,
                 second.t0,
                 value
                 ));
          end
          acq_write(CMD, CMD_POP);
        end else begin
          own++;
        end
      end
      acq_read(STATUS, status);
      if (status[8:0] != 0) begin
        fail($sformatf("%s: ACQ_STATUS %08h after the pops", label, status));
      end
      clear_done();
    end
    $display("ABORT sweep %s: %0d ABORTED, %0d own, %0d own with the queued copy ABORTED", name,
             ended, own, both);
  endtask

  // ===========================================================================
  // Command script
  // ===========================================================================

  string test_dir = ".";

  task automatic run_script(string path);
    int handle;
    string line;
    string command;
    string name;
    string file;
    int number = 0;
    logic [31:0] value, mask, rdata, data;
    logic [3:0] strobes;
    logic error, expect_error;
    longint count, limit, band, length, start, stride;
    int candidate_count;
    int queued_tag;
    int chosen;
    result_t result;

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

      case (command)
        "limit": begin
          void'($sscanf(line, "%s %d", command, cycle_limit));
        end

        "reset": begin
          void'($sscanf(line, "%s %d", command, count));
          rst_n = 1'b0;
          step(count);
          for (int index = 0; index < NUM_BANDS; index++) begin
            segment_active[index] = 1'b0;
          end
          rst_n = 1'b1;
          enable_done();
        end

        "idle": begin
          void'($sscanf(line, "%s %d", command, count));
          step(count);
        end

        "load": begin
          void'($sscanf(line, "%s %d %d %s", command, band, length, file));
          load_segment(band, length, {test_dir, "/", file});
          while (segment_pending[band]) begin
            step();
          end
        end

        "write": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, data, strobes, expect_error));
          apb(1'b1, ACQ_BASE | ADDR_W'(start), data, rdata, error, strobes);
          check_write(number, start, data, error, expect_error);
        end

        "read": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, value, mask, expect_error));
          apb(1'b0, ACQ_BASE | ADDR_W'(start), '0, rdata, error);
          check_read(number, start, rdata, error, value, mask, expect_error);
        end

        "poll": begin
          void'($sscanf(line, "%s %h %h %h %d", command, start, value, mask, limit));
          count = 0;
          forever begin
            acq_read(12'(start), rdata);
            if ((rdata & mask) == (value & mask)) begin
              break;
            end
            if (count > limit) begin
              fail($sformatf(
                   "line %0d: %03h reads %08h, still not %08h under %08h",
                   number,
                   start,
                   rdata,
                   value,
                   mask
                   ));
              break;
            end
            step(POLL_CYCLES);
            count += POLL_CYCLES;
          end
        end

        // Waits for ACQ_DONE on the irq pin and clears it
        "wait_done": begin
          void'($sscanf(line, "%s %d", command, limit));
          count = 0;
          while (irq !== 1'b1 && count <= limit) begin
            step();
            count++;
          end
          if (irq !== 1'b1) begin
            fail($sformatf("line %0d: no ACQ_DONE within %0d cycles", number, limit));
          end else begin
            done_cycle = cycle;
            clear_done();
          end
        end

        "snap_t0": begin
          void'($sscanf(line, "%s %d %d", command, band, start));
          check_snap_t0(number, band, start);
        end

        "mark": begin
          void'($sscanf(line, "%s %s", command, name));
          marks[name] = longint'(cycle);
        end

        "lap": begin
          void'($sscanf(line, "%s %s", command, name));
          laps[name] = longint'(done_cycle) - marks[name];
          $display("%s: %0d cycles from the push to ACQ_DONE", name, laps[name]);
        end

        "race": begin
          void'($sscanf(
              line,
              "%s %s %d %d %d %d %d",
              command,
              name,
              start,
              limit,
              stride,
              queued_tag,
              candidate_count
          ));
          race(name, start, limit, stride, queued_tag, candidate_count);
        end

        "cand": begin
          candidate_t entry;
          void'($sscanf(
              line,
              "%s %d %d %d %h %h %d %d %h %h %d",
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
              entry.exact
          ));
          if (candidate_count >= CANDIDATES_MAX) begin
            $fatal(1, "line %0d: more than %0d candidates", number, CANDIDATES_MAX);
          end
          candidates[candidate_count] = entry;
        end

        "result": begin
          void'($sscanf(line, "%s %s %d", command, name, candidate_count));
          check_result(name, candidate_count, chosen, result);
        end

        default: begin
          $fatal(1, "%s line %0d: unknown command %s", path, number, command);
        end
      endcase
    end
    $fclose(handle);
  endtask

  // The source strobes at edges 4, 7 and on, so edge r + 2 = 7, the first edge
  // out of reset, has the tick of sample 0
  initial begin
    void'($value$plusargs("test_dir=%s", test_dir));
    step(RESET_CYCLES);
    rst_n = 1'b1;
    enable_done();
    run_script({test_dir, "/commands.txt"});
    step(10);
    $display("%0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
