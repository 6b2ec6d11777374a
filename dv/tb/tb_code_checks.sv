// =============================================================================
// tb_code_checks.sv : code SRAM backdoor, shadow and upset injection
// =============================================================================

module tb_code_checks
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WORD_W = CODE_WORD_W + CODE_CHECK_W;
  localparam logic [APB_ADDR_W-1:0] CONTROL_STRIDE = 20'h100;
  localparam logic [APB_ADDR_W-1:0] SCRUB_OFFSET = 20'h4;
  localparam int CLEAR_CYCLES = CODE_WORDS;

  // Checks of the array start this long after reset, once the clear is over
  localparam int CLEAR_SETTLE = CLEAR_CYCLES + 64;

  // A completed word write must be in the array this many cycles later
  localparam int WRITE_SETTLE = 4;

  // Forwarded accesses complete within this many cycles of their setup cycle
  localparam int FORWARD_LIMIT = 32;

  // Backdoor script operations (scenario.py writes the same numbers)
  localparam int OP_FLIP = 1;
  localparam int OP_PEEK = 2;
  localparam int OP_CHECK = 3;
  localparam int OP_INJECT = 4;
  localparam int OP_INJECT_STOP = 5;
  localparam int OP_WATCH = 6;

  // A watched word must be repaired within this many cycles
  localparam int WATCH_LIMIT = 4 * CODE_WORDS * 64;

  // ===========================================================================
  // Check bits
  // ===========================================================================

  // Hsiao columns: the 56 values with three bits set in increasing order, then
  // 0x1F rotated left by zero to seven places
  logic [CODE_CHECK_W-1:0] columns[CODE_WORD_W];

  initial begin
    int count;
    count = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        columns[count] = 8'(value);
        count++;
      end
    end
    for (int shift = 0; shift < 8; shift++) begin
      columns[56+shift] = 8'((16'h1F << shift) | (16'h1F >> (8 - shift)));
    end
  end

  function automatic logic [CODE_CHECK_W-1:0] check_bits(logic [CODE_WORD_W-1:0] data);
    logic [CODE_CHECK_W-1:0] check = '0;
    for (int bit_index = 0; bit_index < CODE_WORD_W; bit_index++) begin
      if (data[bit_index]) begin
        check ^= columns[bit_index];
      end
    end
    return check;
  endfunction

  function automatic logic [CODE_CHECK_W-1:0] syndrome(logic [WORD_W-1:0] stored);
    return check_bits(stored[CODE_WORD_W-1:0]) ^ stored[WORD_W-1:CODE_WORD_W];
  endfunction

  // Data as a read delivers it, and whether the word holds a double error
  function automatic logic [CODE_WORD_W-1:0] corrected(logic [WORD_W-1:0] stored,
                                                       output bit double_error);
    logic [CODE_CHECK_W-1:0] value = syndrome(stored);
    double_error = 1'b0;
    if (value == '0 || $countones(value) == 1) begin
      return stored[CODE_WORD_W-1:0];
    end
    for (int bit_index = 0; bit_index < CODE_WORD_W; bit_index++) begin
      if (columns[bit_index] == value) begin
        return stored[CODE_WORD_W-1:0] ^ (64'd1 << bit_index);
      end
    end
    double_error = 1'b1;
    return stored[CODE_WORD_W-1:0];
  endfunction

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle = 0;
  longint unsigned released = 0;
  int open_ops = 0;

  // rst_n as sampled at the last two edges. The block is reset at an edge
  // when rst_n was low two edges before, and no APB setup is decoded at an
  // edge when it was low at either of them.
  logic [1:0] rst_n_seen = '1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n_seen[1]) begin
      released <= cycle + 1;
    end
    rst_n_seen <= {rst_n_seen[0], rst_n};
  end

  function automatic bit cleared();
    return rst_n && cycle >= released + CLEAR_SETTLE;
  endfunction

  function automatic bit due(int seg, longint unsigned time_stamp);
    return tb_top.segment > seg || (tb_top.segment == seg && tb_top.issued >= time_stamp);
  endfunction

  // ===========================================================================
  // APB latency of the code SRAM blocks
  // ===========================================================================

  bit transfer_open = 1'b0;
  longint unsigned setup_cycle = 0;
  int unsigned forward_worst = 0;
  int unsigned forward_count = 0;

  function automatic bit code_address(logic [APB_ADDR_W-1:0] address);
    return (address >= ADDR_CODE_CTRL
            && address < ADDR_CODE_CTRL + APB_ADDR_W'(NUM_BANDS) * CONTROL_STRIDE)
        || (address >= ADDR_CODE_RAM
            && address < ADDR_CODE_RAM + APB_ADDR_W'(NUM_BANDS) * CODE_RAM_STRIDE);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      transfer_open = 1'b0;
    end else if (psel && !penable) begin
      transfer_open = 1'b1;
      setup_cycle = cycle;
    end else if (psel && penable && pready && transfer_open) begin
      transfer_open = 1'b0;
      if (code_address(paddr)) begin
        forward_count++;
        if (cycle - setup_cycle > forward_worst) begin
          forward_worst = int'(cycle - setup_cycle);
        end
        if (cycle - setup_cycle > FORWARD_LIMIT) begin
          tb_top.fail($sformatf("code SRAM access to %05x took %0d cycles", paddr,
                                cycle - setup_cycle));
        end
      end
    end

    // A transfer held through a reset counts from its decode at edge r + 2
    if (transfer_open && rst_n_seen != 2'b11) begin
      setup_cycle = cycle + 1;
    end
  end

  // ===========================================================================
  // One checker per band
  // ===========================================================================

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_band

    localparam logic [APB_ADDR_W-1:0] WINDOW = ADDR_CODE_RAM + APB_ADDR_W'(band) * CODE_RAM_STRIDE;
    localparam logic [APB_ADDR_W-1:0] SCRUB = ADDR_CODE_CTRL + APB_ADDR_W'(band) * CONTROL_STRIDE
        + SCRUB_OFFSET;

    logic [CODE_WORD_W-1:0] shadow[CODE_WORDS];
    bit double_flipped[CODE_WORDS];
    logic [31:0] held_low;
    int written = -1;
    longint unsigned written_cycle = 0;
    logic [WORD_W-1:0] written_stored;
    bit written_fresh = 1'b1;
    int sweep = 0;

    // Injection
    bit inject = 1'b0;
    int inject_first = 0;
    int inject_last = 0;
    int inject_next = 0;
    longint unsigned injected = 0;

    // Scrub write-backs of the last written word, and APB writes of it that
    // completed within three cycles of one
    longint unsigned write_backs = 0;
    longint unsigned close_writes = 0;
    longint unsigned last_write_back = 0;

    // Cycle of the last write of CODE_SCRUB
    longint unsigned scrub_written = 0;

    function automatic logic [WORD_W-1:0] peek(int word);
      return tb_top.u_dut.g_band[band].u_band.u_code.u_sram.u_array.g_flops.memory[word];
    endfunction

    task automatic poke(int word, logic [WORD_W-1:0] value);
      tb_top.u_dut.g_band[band].u_band.u_code.u_sram.u_array.g_flops.memory[word] = value;
    endtask

    // A word write in progress can be in the array before it completes
    function automatic bit writing(int word);
      return psel && pwrite && paddr == WINDOW + APB_ADDR_W'(8 * word + 4);
    endfunction

    function automatic void fail(string message);
      tb_top.fail($sformatf("code SRAM band %0d: %s", band, message));
    endfunction

    // Shadow of every word, from APB word writes, zero after each clear
    task automatic reset_shadow();
      foreach (shadow[word]) begin
        shadow[word] = '0;
        double_flipped[word] = 1'b0;
      end
      held_low = '0;
      written = -1;
      inject = 1'b0;
    endtask

    initial reset_shadow();

    always @(posedge clk) begin
      if (rst_n && psel && penable && pready && !pslverr && pwrite && paddr == SCRUB) begin
        scrub_written = cycle;
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        reset_shadow();
      end else if (psel && penable && pready && !pslverr
                   && paddr >= WINDOW && paddr < WINDOW + CODE_RAM_STRIDE) begin
        int word;
        logic [31:0] expected;
        word = int'((paddr - WINDOW) >> 3);
        if (pwrite && !paddr[2]) begin
          held_low = pwdata;
        end else if (pwrite) begin
          if (written == word && cycle - last_write_back <= 3) begin
            close_writes++;
          end
          shadow[word] = {pwdata, held_low};
          double_flipped[word] = 1'b0;
          written_fresh = written != word;
          written = word;
          written_cycle = cycle;
        end else if (!double_flipped[word]) begin
          expected = paddr[2] ? shadow[word][63:32] : shadow[word][31:0];
          if (prdata !== expected) begin
            fail($sformatf("APB read of word %0d half %0d: shadow %08x, seen %08x", word,
                           paddr[2], expected, prdata));
          end
        end
      end
    end

    // The last written word every cycle and one further word in turn
    always @(negedge clk) begin
      if (cleared()) begin
        bit double_error;
        logic [WORD_W-1:0] stored;
        if (written >= 0 && !double_flipped[written]) begin
          stored = peek(written);

          // A scrub write-back clears the error and keeps the data
          if (!written_fresh && stored !== written_stored && syndrome(written_stored) != '0
              && syndrome(stored) == '0
              && stored[CODE_WORD_W-1:0] === corrected(written_stored, double_error)) begin
            write_backs++;
            last_write_back = cycle;
            if (cycle - written_cycle <= 3) begin
              close_writes++;
            end
          end
          written_stored = stored;
          written_fresh = 1'b0;
          if (!writing(written) && cycle >= written_cycle + WRITE_SETTLE
              && corrected(stored, double_error) !== shadow[written]) begin
            fail($sformatf("word %0d holds %018x, the last APB write was %016x", written,
                           stored, shadow[written]));
            written = -1;
          end
        end
        if (!double_flipped[sweep] && !writing(sweep)) begin
          stored = peek(sweep);
          if (corrected(stored, double_error) !== shadow[sweep] || double_error) begin
            fail($sformatf("word %0d holds %018x, expected data %016x", sweep, stored,
                           shadow[sweep]));
          end
        end
        sweep = (sweep + 1) % CODE_WORDS;

        // One flipped data bit in the next clean word of the range
        if (inject) begin
          stored = peek(inject_next);
          if (syndrome(stored) == '0 && !double_flipped[inject_next]) begin
            poke(inject_next, stored ^ (72'd1 << $urandom_range(CODE_WORD_W - 1)));
            injected++;
          end
          inject_next = inject_next == inject_last ? inject_first : inject_next + 1;
        end
      end
    end

    // Cycles at which the scrubber repairs each word of a range of flipped words.
    // With nothing else in the memory's way they come exactly spacing cycles
    // apart, which is checked unless spacing is zero. With meet set, the longer
    // gaps are listed instead and at least one must occur: each is a scrub read
    // that waited for a generator asking in the same cycle. With from_write set,
    // the scrubber started from word 0 at the last CODE_SCRUB write, which
    // completed in cycle C (scrub_written). The read of word first is then
    // granted in cycle n = C + (first + 1) * spacing, its write-back takes the
    // array in cycle n + 4, and the array changes at the edge that ends it.
    task automatic watch(int first, int last, int spacing, bit meet, bit from_write,
                         longint unsigned stamp);
      longint unsigned repaired[$];
      longint unsigned samples[$];
      longint unsigned start = cycle;
      int next = first;
      int longer = 0;
      while (next <= last && cycle < start + WATCH_LIMIT) begin
        @(negedge clk);
        while (next <= last && syndrome(peek(next)) == '0) begin
          repaired.push_back(cycle);
          samples.push_back(tb_top.issued);
          next++;
        end
      end
      if (next <= last) begin
        fail($sformatf("word %0d not repaired %0d cycles after sample %0d", next, WATCH_LIMIT,
                       stamp));
        return;
      end
      if (from_write) begin
        longint expected = longint'(scrub_written) + longint'(spacing) * (first + 1) + 5;
        if (longint'(repaired[0]) != expected) begin
          fail($sformatf("word %0d repaired %0d cycles after the CODE_SCRUB write, expected %0d",
                         first, repaired[0] - scrub_written, expected - longint'(scrub_written)));
        end
      end
      for (int index = 1; index < repaired.size(); index++) begin
        longint unsigned gap = repaired[index] - repaired[index-1];
        if (meet && gap > longint'(spacing)) begin
          $display("code SRAM band %0d: word %0d repaired %0d cycles after word %0d, at sample %0d",
                   band, first + index, gap, first + index - 1, samples[index]);
          longer++;
        end else if (!meet && spacing != 0 && gap != longint'(spacing)) begin
          fail($sformatf("words %0d and %0d repaired %0d cycles apart, expected %0d",
                         first + index - 1, first + index, gap, spacing));
        end
      end
      if (meet && longer == 0) begin
        fail($sformatf("no scrub read of words %0d to %0d waited", first, last));
      end
      $display("code SRAM band %0d: words %0d to %0d repaired from cycle %0d to %0d", band, first,
               last, repaired[0], repaired[repaired.size()-1]);
    endtask

    // Script of flips, compares and injection
    initial begin : script
      int handle;
      int seg;
      longint unsigned stamp;
      int op;
      int target;
      int word;
      logic [WORD_W-1:0] value;
      logic [WORD_W-1:0] mask;
      logic [WORD_W-1:0] stored;
      string name;

      wait (tb_top.test_dir.len() != 0);
      name = {tb_top.test_dir, "/backdoor.txt"};
      handle = $fopen(name, "r");
      if (handle == 0) begin
        $fatal(1, "cannot open %s", name);
      end
      forever begin
        if ($fscanf(handle, "%d %d %d %d %h %h %h\n", seg, stamp, op, target, word, value, mask)
            != 7 || seg < 0) begin
          break;
        end
        if (target != band) begin
          continue;
        end
        open_ops++;
        while (!due(seg, stamp)) begin
          @(negedge clk);
        end
        if (tb_top.segment != seg) begin
          fail($sformatf("backdoor operation %0d at sample %0d of segment %0d overtaken by a reset",
                         op, stamp, seg));
        end
        case (op)
          OP_FLIP: begin
            stored = peek(word);
            if ($countones(mask & value) > 1 || syndrome(stored) != '0) begin
              double_flipped[word] = 1'b1;
            end
            poke(word, stored ^ (value & mask));
          end
          OP_PEEK: begin
            stored = peek(word);
            if ((stored ^ value) & mask) begin
              fail($sformatf("word %0d at sample %0d: expected %018x, stored %018x", word, stamp,
                             value, stored));
            end
          end
          OP_CHECK: begin
            if (!cleared()) begin
              fail($sformatf("check of words %0d to %0d at sample %0d during the clear", word,
                             value, stamp));
            end
            for (int index = word; index <= int'(value); index++) begin
              stored = peek(index);
              if (syndrome(stored) != '0 || stored[CODE_WORD_W-1:0] !== shadow[index]) begin
                fail($sformatf("word %0d at sample %0d: stored %018x, expected clean %016x",
                               index, stamp, stored, shadow[index]));
              end
            end
          end
          OP_INJECT: begin
            inject_first = word;
            inject_last = int'(value);
            inject_next = word;
            inject = 1'b1;
          end
          OP_WATCH: begin
            watch(word, int'(value), int'(mask[29:0]), mask[31], mask[30], stamp);
          end
          OP_INJECT_STOP: begin
            inject = 1'b0;
            $display("code SRAM band %0d: %0d bits injected, %0d scrub write-backs", band,
                     injected, write_backs);
            $display("code SRAM band %0d: %0d APB writes within 3 cycles of a write-back", band,
                     close_writes);
          end
          default: fail($sformatf("unknown backdoor operation %0d", op));
        endcase
        open_ops--;
        @(negedge clk);
      end
      $fclose(handle);
    end
  end

  final begin
    $display("code SRAM: %0d accesses, slowest %0d cycles (limit %0d)", forward_count,
             forward_worst, FORWARD_LIMIT);
    if (open_ops != 0) begin
      $error("code SRAM: %0d backdoor operations never ran", open_ops);
    end
  end

endmodule
