// =============================================================================
// tb_top.sv : top-level testbench replaying model scenarios
// =============================================================================

module tb_top;

  import dwk_pkg::*;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Samples between a command's stamp and its completion (scenario.py slack)
  localparam int unsigned SLACK = 400;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TRANSFER_LIMIT = 2_000;
  localparam int unsigned DRAIN_CYCLES = 300_000;
  localparam int unsigned ERROR_LIMIT = 30;
  localparam int unsigned IDLE_MAX = 3;
  localparam int unsigned FORWARD_LIMIT = 32;

  // Blocks served by the register unit: the global block, and the staging
  // and commit registers below the channel windows of each band
  localparam logic [19:0] GLOBAL_END = 20'h01000;
  localparam logic [19:0] WINDOWS_OFFSET = 20'h00800;

  // Command script operations
  localparam int OP_WRITE = 0;
  localparam int OP_WRITE_ERROR = 1;
  localparam int OP_READ = 2;
  localparam int OP_READ_ERROR = 3;
  localparam int OP_POLL = 4;
  localparam int OP_READ_AFTER_RESET = 5;
  localparam int OP_READ_UNTIL_RESET = 6;
  localparam int OP_IRQ = 7;
  localparam int OP_WRITE_PARTIAL = 8;
  localparam int OP_WRITE_HELD = 9;

  // Strobe script events
  localparam int STROBE_GAP = 1;
  localparam int STROBE_FAULT = 2;
  localparam int STROBE_SKEW = 3;
  localparam int STROBE_RESET = 4;
  localparam int STROBE_END = 5;

  localparam string WORD_NAMES[DUMP_WORDS] = '{
      "DUMP_STATUS",
      "VE_I",
      "VE_Q",
      "E_I",
      "E_Q",
      "P_I",
      "P_Q",
      "L_I",
      "L_Q",
      "VL_I",
      "VL_Q",
      "DP_I",
      "DP_Q",
      "DUMP_T_LO",
      "DUMP_T_HI",
      "DUMP_CARRIER",
      "DUMP_CODE"
  };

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
  longint unsigned max_cycles = 64'd50_000_000;

  // Segment is the number of resets that have ended, issued the samples
  // strobed since. A reset has begun when rst_n is driven low and ends after
  // its last edge in the block (r + 1), where the segment advances.
  int segment = 0;
  int resets_begun = 0;
  longint unsigned issued = 0;
  longint unsigned release_cycle = 0;
  longint unsigned reset_end_cycle = 0;
  bit released = 1'b0;
  bit stimulus_done = 1'b0;
  event reset_release;

  // Debug runs may leave words out of the comparison (+ignore_words=HEX)
  logic [DUMP_WORDS-1:0] ignored_words = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  function automatic int open_file(string name);
    int handle = $fopen({test_dir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s", test_dir, name);
    end
    return handle;
  endfunction

  // ===========================================================================
  // Front end and resets
  // ===========================================================================

  int stimulus_file;
  int strobe_file;
  int strobe_segment;
  longint unsigned strobe_time;
  int strobe_kind;
  int strobe_value;
  bit strobe_pending;

  task automatic next_strobe_event();
    strobe_pending = $fscanf(strobe_file, "%d %d %d %d\n", strobe_segment, strobe_time,
                             strobe_kind, strobe_value) == 4;
  endtask

  // The tasks below and the APB driver can write one input twice in a time
  // step, where the last write must take effect. Verilator keeps the first of
  // such writes from a task, so the tasks write copies, and a process of its
  // own passes them on.
  logic [NUM_BANDS-1:0]      fe_strobe_drive = '0;
  logic [NUM_BANDS-1:0][3:0] fe_i_drive = '0;
  logic [NUM_BANDS-1:0][3:0] fe_q_drive = '0;
  logic                      psel_drive = 1'b0;

  always @(fe_strobe_drive, fe_i_drive, fe_q_drive, psel_drive) begin
    fe_strobe <= fe_strobe_drive;
    fe_i      <= fe_i_drive;
    fe_q      <= fe_q_drive;
    psel      <= psel_drive;
  end

  // Drives one tick and the two quiet cycles of its slot
  task automatic tick(input logic [15:0] codes, input int fault, input int skew);
    for (int band = 0; band < NUM_BANDS; band++) begin
      fe_i_drive[band] = codes[8*band+4+:4];
      fe_q_drive[band] = codes[8*band+:4];
    end
    fe_strobe_drive = '1;
    if (skew != 0 && NUM_BANDS > 1) begin
      fe_strobe_drive[NUM_BANDS-1] = 1'b0;
    end
    for (int offset = 1; offset <= 2; offset++) begin
      @(posedge clk);
      fe_strobe_drive = '0;
      if (fault == offset || (skew == offset && NUM_BANDS > 1)) begin
        fe_strobe_drive = (fault == offset) ? '1 : NUM_BANDS'(1) << (NUM_BANDS - 1);

        // Other codes beside a stray strobe show whether it was taken
        fe_i_drive = ~fe_i_drive;
        fe_q_drive = ~fe_q_drive;
      end
    end
    @(posedge clk);
    fe_strobe_drive = '0;
  endtask

  // Index i drives edge f + i, and rst_n is sampled high again at edge
  // r = f + cycles. The block acts on it two edges late, so the strobe at edge
  // r + 1 must still be ignored and the first tick is driven at edge r + 2.
  task automatic hold_reset(input int cycles);
    rst_n <= 1'b0;
    resets_begun++;
    released = 1'b0;
    for (int index = 0; index < cycles + 2; index++) begin
      if (index == cycles) begin
        rst_n <= 1'b1;
        released = 1'b1;
        release_cycle = cycle;
      end

      // Strobes keep coming while the block is in reset and must be ignored
      fe_strobe_drive = (index % 3 == 0 || index == cycles + 1) ? '1 : '0;
      fe_i_drive = '0;
      fe_q_drive = '0;
      @(posedge clk);
    end
    fe_strobe_drive = '0;
    segment++;
    issued = 0;
    reset_end_cycle = cycle;
  endtask

  function automatic bit in_reset();
    return resets_begun != segment;
  endfunction

  initial begin : front_end
    logic [15:0] codes;
    int fault;
    int skew;

    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      $fatal(1, "no +test_dir given");
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("ignore_words=%h", ignored_words)) begin
      $display("dump words left out of the comparison: %05x", ignored_words);
    end
    stimulus_file = open_file("stimulus.hex");
    strobe_file = open_file("strobes.txt");
    next_strobe_event();

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    ->reset_release;
    repeat (4) @(posedge clk);

    forever begin
      fault = 0;
      skew = 0;
      while (strobe_pending && strobe_segment == segment && strobe_time == issued) begin
        case (strobe_kind)
          STROBE_GAP: repeat (strobe_value) @(posedge clk);
          STROBE_FAULT: fault = strobe_value;
          STROBE_SKEW: skew = strobe_value;
          STROBE_RESET: hold_reset(strobe_value);
          STROBE_END: begin
            stimulus_done = 1'b1;
            disable front_end;
          end
          default: fail($sformatf("unknown strobe event %0d", strobe_kind));
        endcase
        next_strobe_event();
      end
      if ($fscanf(stimulus_file, "%h\n", codes) != 1) begin
        fail($sformatf("stimulus ends at sample %0d of segment %0d", issued, segment));
        stimulus_done = 1'b1;
        disable front_end;
      end
      issued++;
      tick(codes, fault, skew);
    end
  end

  // Outputs known once the power-up reset has reached them. At edge n the
  // outputs of cycle n - 1 are seen, and rst_n_seen holds rst_n as sampled at
  // edges n - 1 to n - 3. The windows in reset are checked by the shared
  // reset watch of tb_dut.svh.
  logic [2:0] rst_n_seen = '1;
  bit apb_known = 1'b0;
  bit outputs_known = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_seen[1]) begin
      apb_known = 1'b1;
    end
    if (!rst_n_seen[2]) begin
      outputs_known = 1'b1;
    end

    // Unknown only before the power-up reset has reached them
    if (apb_known && ($isunknown(pready) || (pready === 1'b1 && $isunknown(pslverr)))) begin
      fail($sformatf("pready %b pslverr %b in cycle %0d", pready, pslverr, cycle - 1));
    end
    if (outputs_known && $isunknown({irq, pps_out, epoch_out})) begin
      fail($sformatf("irq %b pps_out %b epoch_out %b in cycle %0d", irq, pps_out, epoch_out,
                     cycle - 1));
    end
    rst_n_seen <= {rst_n_seen[1:0], rst_n};
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================

  // Byte strobes of writes, other than 0xF only for OP_WRITE_PARTIAL
  logic [3:0] write_strobe = 4'hF;

  // Wait states of the last transfer
  int unsigned last_waits = 0;

  // The master is reset with the block. It starts nothing while a reset is
  // on, and drops a transfer that PREADY has not completed at the first edge
  // that samples rst_n low, unless held is set, when it keeps PSEL and PENABLE
  // up through the reset.
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] address,
                     input logic [31:0] data, output logic [31:0] read_data,
                     output logic error, input bit idle = 1'b1, output bit aborted,
                     input bit held = 1'b0);
    int unsigned waited = 0;
    aborted = in_reset() && !held;
    if (idle && !aborted) begin
      repeat ($urandom_range(IDLE_MAX)) @(posedge clk);
      aborted = in_reset() && !held;
    end
    if (aborted) begin
      return;
    end
    psel_drive = 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? write_strobe : 4'h0;
    pprot <= 3'($urandom_range(7));
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
      if (!rst_n && !held) begin
        aborted = 1'b1;
        break;
      end
      waited++;
      if (waited > TRANSFER_LIMIT) begin
        $fatal(1, "APB transfer to %05x took more than %0d cycles", address, TRANSFER_LIMIT);
      end
    end
    last_waits = waited;
    read_data = prdata;
    error = pslverr;
    psel_drive = 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] value,
                          output logic error, output bit aborted);
    apb(1'b0, address, '0, value, error, 1'b1, aborted);
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] value,
                           output logic error, output bit aborted);
    logic [31:0] unused;
    apb(1'b1, address, value, unused, error, 1'b1, aborted);
  endtask

  // ===========================================================================
  // Expected dumps
  // ===========================================================================

  logic [31:0] expected_words[$][DUMP_WORDS];
  logic [DUMP_WORDS-1:0] expected_mask[$];
  int expected_segment[$];
  int queues[int][$];
  int dumps_seen = 0;

  function automatic int queue_key(int seg, int band, int channel);
    return seg * 256 + band * 16 + channel;
  endfunction

  task automatic load_dumps();
    int handle = open_file("dumps.txt");
    int seg = 0;
    string line;
    while ($fgets(line, handle)) begin
      int band;
      int channel;
      logic [DUMP_WORDS-1:0] mask;
      logic [31:0] words[DUMP_WORDS];
      if (line.len() == 0 || line[0] == "E") begin
        break;
      end
      if (line[0] == "R") begin
        seg++;
        continue;
      end
      if (line == "\n") begin
        continue;
      end
      if ($sscanf(line, "%d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  band, channel, mask, words[0], words[1], words[2], words[3], words[4],
                  words[5], words[6], words[7], words[8], words[9], words[10], words[11],
                  words[12], words[13], words[14], words[15], words[16]) != 20) begin
        $fatal(1, "bad line in dumps.txt: %s", line);
      end
      expected_words.push_back(words);
      expected_mask.push_back(mask);
      expected_segment.push_back(seg);
      queues[queue_key(seg, band, channel)].push_back(expected_words.size() - 1);
    end
    $fclose(handle);
  endtask

  task automatic check_segment_done(int seg);
    foreach (queues[key]) begin
      if (key / 256 == seg && queues[key].size() != 0) begin
        fail($sformatf("band %0d channel %0d: %0d expected dumps never seen (segment %0d)",
                       (key % 256) / 16, key % 16, queues[key].size(), seg));
        queues[key].delete();
      end
    end
  endtask

  task automatic compare_dump(int band, int channel, logic [31:0] words[DUMP_WORDS]);
    int key = queue_key(segment, band, channel);
    int index;
    dumps_seen++;
    if (!queues.exists(key) || queues[key].size() == 0) begin
      fail($sformatf("band %0d channel %0d: unexpected dump SEQ %0d at sample %0d", band,
                     channel, words[DUMP_STATUS][15:0], {words[DUMP_T_HI], words[DUMP_T_LO]}));
      return;
    end
    index = queues[key].pop_front();
    for (int word = 0; word < DUMP_WORDS; word++) begin
      if (expected_mask[index][word] && !ignored_words[word]
          && words[word] !== expected_words[index][word]) begin
        fail($sformatf("band %0d channel %0d SEQ %0d %s: expected %08x, seen %08x", band,
                       channel, expected_words[index][DUMP_STATUS][15:0], WORD_NAMES[word],
                       expected_words[index][word], words[word]));
      end
    end
  endtask

  // ===========================================================================
  // Dump service
  // ===========================================================================

  logic [NUM_BANDS-1:0][CHANNELS-1:0] ready_pending = '0;

  function automatic logic [APB_ADDR_W-1:0] band_base(int band);
    return ADDR_BAND + APB_ADDR_W'(band) * BAND_STRIDE;
  endfunction

  // Reads one dump, or polls DUMP_READY when none is known to wait
  task automatic service_dumps(output bit aborted);
    logic [31:0] value;
    logic error;
    aborted = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (ready_pending[band][channel]) begin
          read_dump(band, channel, aborted);
          ready_pending[band][channel] = 1'b0;
          return;
        end
      end
    end
    for (int band = 0; band < NUM_BANDS; band++) begin
      apb_read(20'(REG_DUMP_READY) + 20'(4 * band), value, error, aborted);
      if (aborted) begin
        return;
      end
      if (error) begin
        fail($sformatf("DUMP_READY_%0d read got PSLVERR", band));
      end
      ready_pending[band] = value[CHANNELS-1:0];
    end
  endtask

  task automatic read_dump(int band, int channel, output bit aborted);
    logic [APB_ADDR_W-1:0] base;
    logic [31:0] words[DUMP_WORDS];
    logic [31:0] status_after;
    logic error;
    logic [31:0] unused;
    base = band_base(band) + APB_ADDR_W'(BAND_DUMP) + APB_ADDR_W'(channel * DUMP_STRIDE);

    // Clear first, so a dump that lands during the read sets the bit again
    apb_write(20'(REG_DUMP_READY) + 20'(4 * band), 32'(1) << channel, error, aborted);
    if (aborted) begin
      return;
    end
    for (int attempt = 0; attempt < 3; attempt++) begin
      for (int word = 0; word < DUMP_WORDS; word++) begin
        apb_read(base + APB_ADDR_W'(4 * word), words[word], error, aborted);
        if (aborted) begin
          return;
        end
        if (error) begin
          fail($sformatf("band %0d channel %0d: PSLVERR on dump word %0d", band, channel, word));
        end
      end
      apb_read(base, status_after, error, aborted);
      if (aborted) begin
        return;
      end
      if (status_after[15:0] == words[DUMP_STATUS][15:0]) begin
        compare_dump(band, channel, words);
        return;
      end
      $display("band %0d channel %0d: torn dump read (SEQ %0d then %0d), reading again", band,
               channel, words[DUMP_STATUS][15:0], status_after[15:0]);
    end
    fail($sformatf("band %0d channel %0d: dump torn three times", band, channel));
  endtask

  // ===========================================================================
  // Command script
  // ===========================================================================

  int command_file;
  int command_segment;
  longint unsigned command_time;
  int command_op;
  logic [31:0] command_address;
  logic [31:0] command_data;
  logic [31:0] command_mask;

  function automatic bit command_due();
    return segment > command_segment || (segment == command_segment
                                         && issued >= command_time);
  endfunction

  task automatic check_deadline();
    if (segment != command_segment || issued > command_time + SLACK) begin
      fail($sformatf("command %0d to %05x stamped at sample %0d of segment %0d ended at %0d of %0d",
                     command_op, command_address, command_time, command_segment, issued,
                     segment));
    end
  endtask

  task automatic run_command();
    logic [31:0] value;
    logic error;
    bit aborted;
    string where = $sformatf("%05x at sample %0d", command_address, command_time);
    case (command_op)
      OP_WRITE, OP_WRITE_ERROR: begin
        apb_write(command_address[APB_ADDR_W-1:0], command_data, error, aborted);
        if (!aborted && error != (command_op == OP_WRITE_ERROR)) begin
          fail($sformatf("write %08x to %s: PSLVERR %0d, expected %0d", command_data, where,
                         error, command_op == OP_WRITE_ERROR));
        end
      end
      OP_READ, OP_READ_ERROR: begin
        apb_read(command_address[APB_ADDR_W-1:0], value, error, aborted);
        if (!aborted && error != (command_op == OP_READ_ERROR)) begin
          fail($sformatf("read of %s: PSLVERR %0d, expected %0d", where, error,
                         command_op == OP_READ_ERROR));
        end
        if (!aborted && ((value ^ command_data) & command_mask) != 0) begin
          fail($sformatf("read of %s: expected %08x (mask %08x), seen %08x", where, command_data,
                         command_mask, value));
        end
      end
      OP_POLL: begin
        forever begin
          apb_read(command_address[APB_ADDR_W-1:0], value, error, aborted);
          if (aborted || ((value ^ command_data) & command_mask) == 0) begin
            break;
          end
          if (issued > command_time + SLACK) begin
            fail($sformatf("poll of %s: still %08x, waiting for %08x (mask %08x)", where, value,
                           command_data, command_mask));
            break;
          end
          service_dumps(aborted);
        end
      end
      OP_WRITE_PARTIAL: begin
        // Mask bits 3:0 are the strobes, and bit 4 set expects the write to be taken
        write_strobe = command_mask[3:0];
        apb_write(command_address[APB_ADDR_W-1:0], command_data, error, aborted);
        write_strobe = 4'hF;
        if (!aborted && error == command_mask[4]) begin
          fail($sformatf("write %08x to %s with strobes %x: PSLVERR %0d", command_data, where,
                         command_mask[3:0], error));
        end
      end
      OP_IRQ: begin
        // irq follows IRQ_STATUS one cycle later
        repeat (2) @(posedge clk);
        if (irq !== command_data[0]) begin
          fail($sformatf("irq at sample %0d: expected %0d, seen %0d", command_time,
                         command_data[0], irq));
        end
      end
      OP_READ_UNTIL_RESET: begin
        // Forwarded reads until a reset ends one of them
        do begin
          apb_read(command_address[APB_ADDR_W-1:0], value, error, aborted);
        end while (!aborted);
        return;
      end
      default: fail($sformatf("unknown command %0d", command_op));
    endcase
    if (!aborted) begin
      check_deadline();
    end
  endtask

  // Registers of the register unit complete with no wait state
  function automatic bit register_unit(logic [APB_ADDR_W-1:0] address);
    return address < GLOBAL_END
        || (address >= ADDR_BAND && address < ADDR_BAND + APB_ADDR_W'(NUM_BANDS) * BAND_STRIDE
            && (address - ADDR_BAND) % BAND_STRIDE < WINDOWS_OFFSET);
  endfunction

  // The first access after a reset. A read has its setup sampled at edge
  // r + 2, the first edge out of reset. A held write is set up at edge r,
  // while the block is still in reset, and must be decoded at edge r + 2.
  task automatic access_after_reset();
    logic [31:0] value;
    logic error;
    bit aborted;
    bit held;
    int done;
    string what;
    held = command_op == OP_WRITE_HELD;
    what = held ? "held write" : "first access";
    if (held) begin
      wait (released);
      if (cycle != release_cycle) begin
        fail($sformatf("held write after reset to %05x starts %0d cycles late", command_address,
                       cycle - release_cycle));
      end
      apb(1'b1, command_address[APB_ADDR_W-1:0], command_data, value, error, 1'b0, aborted,
          1'b1);
      done = 1 + int'(last_waits);
    end else begin
      wait (segment == command_segment);
      if (cycle != reset_end_cycle) begin
        fail($sformatf("first access after reset to %05x starts %0d cycles late",
                       command_address, cycle - reset_end_cycle));
      end
      apb(1'b0, command_address[APB_ADDR_W-1:0], '0, value, error, 1'b0, aborted);
      done = 3 + int'(last_waits);
    end
    if (aborted || error) begin
      fail($sformatf("%s after reset to %05x: aborted %0d, PSLVERR %0d", what, command_address,
                     aborted, error));
    end else if (!held && ((value ^ command_data) & command_mask) != 0) begin
      fail($sformatf("first access after reset to %05x: expected %08x (mask %08x), seen %08x",
                     command_address, command_data, command_mask, value));
    end

    // Both are decoded at edge r + 2 and completed as if set up there
    if (register_unit(command_address[APB_ADDR_W-1:0]) ? done != 3 : done > 2 + FORWARD_LIMIT)
    begin
      fail($sformatf("%s after reset to %05x completed at edge r + %0d", what, command_address,
                     done));
    end
  endtask

  function automatic bit next_command();
    return $fscanf(command_file, "%d %d %d %h %h %h\n", command_segment, command_time,
                   command_op, command_address, command_data, command_mask) == 6
        && command_segment >= 0;
  endfunction

  initial begin : commands
    bit more;
    bit aborted;
    int last_segment;
    longint unsigned drain_start;

    last_segment = 0;
    wait (test_dir.len() != 0);
    load_dumps();
    command_file = open_file("commands.txt");
    more = next_command();
    @(reset_release);
    repeat (2) @(posedge clk);

    while (!stimulus_done || more) begin
      if (segment != last_segment) begin
        check_segment_done(last_segment);
        ready_pending = '0;
        last_segment = segment;
      end
      if (more && (command_op == OP_READ_AFTER_RESET || command_op == OP_WRITE_HELD)
          && command_segment == segment + 1 && in_reset()) begin
        access_after_reset();
        more = next_command();
        continue;
      end
      if (more && command_due()) begin
        if (segment > command_segment) begin
          fail($sformatf("command %0d at sample %0d of segment %0d was overtaken by a reset",
                         command_op, command_time, command_segment));
        end else begin
          run_command();
        end
        more = next_command();
        continue;
      end
      if (stimulus_done && more) begin
        fail($sformatf("command at sample %0d of segment %0d lies past the stimulus",
                       command_time, command_segment));
        more = 1'b0;
        continue;
      end
      if (!in_reset()) begin
        service_dumps(aborted);
      end else begin
        @(posedge clk);
      end
    end

    // Drain the last dumps
    drain_start = cycle;
    while (cycle < drain_start + DRAIN_CYCLES) begin
      bit waiting;
      waiting = 1'b0;
      foreach (queues[key]) begin
        if (key / 256 == segment && queues[key].size() != 0) begin
          waiting = 1'b1;
        end
      end
      if (!waiting) begin
        break;
      end
      service_dumps(aborted);
    end
    check_segment_done(segment);

    $display("%0d dumps compared, %0d samples in the last segment, %0d cycles", dumps_seen,
             issued, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
