// =============================================================================
// tb_code_sram.sv : directed tests of the code SRAM and its registers
// =============================================================================

module tb_code_sram;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_CHANNELS = 2;
  localparam int GENERATORS = 2 * NUM_CHANNELS;
  localparam int LATENCY = 4;
  localparam int CLEAR_CYCLES = CODE_WORDS;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;

  // Register addresses of band 0
  localparam logic [APB_ADDR_W-1:0] CTRL = ADDR_CODE_CTRL;
  localparam logic [APB_ADDR_W-1:0] WINDOW = ADDR_CODE_RAM;
  localparam logic [APB_ADDR_W-1:0] STATUS = CTRL + APB_ADDR_W'(CODE_STATUS);
  localparam logic [APB_ADDR_W-1:0] SCRUB = CTRL + APB_ADDR_W'(CODE_SCRUB);
  localparam logic [APB_ADDR_W-1:0] SCRUB_ADDR = CTRL + APB_ADDR_W'(CODE_SCRUB_ADDR);
  localparam logic [APB_ADDR_W-1:0] SINGLE = CTRL + APB_ADDR_W'(CODE_ECC_SINGLE);
  localparam logic [APB_ADDR_W-1:0] SINGLE_ADDR = CTRL + APB_ADDR_W'(CODE_ECC_SINGLE_ADDR);
  localparam logic [APB_ADDR_W-1:0] DOUBLE = CTRL + APB_ADDR_W'(CODE_ECC_DOUBLE);
  localparam logic [APB_ADDR_W-1:0] DOUBLE_ADDR = CTRL + APB_ADDR_W'(CODE_ECC_DOUBLE_ADDR);
  localparam logic [APB_ADDR_W-1:0] UNDERRUN = CTRL + APB_ADDR_W'(CODE_UNDERRUN);
  localparam logic [APB_ADDR_W-1:0] CLEAR = CTRL + APB_ADDR_W'(CODE_CLEAR);

  `include "tb_code_harness.svh"

  // ===========================================================================
  // Backdoor
  // ===========================================================================

  function automatic logic [STORED_W-1:0] peek(input int word);
    return u_code.u_sram.u_array.g_flops.memory[word];
  endfunction

  function automatic void poke(input int word, input logic [STORED_W-1:0] value);
    u_code.u_sram.u_array.g_flops.memory[word] = value;
  endfunction

  function automatic void flip(input int word, input int position);
    logic [STORED_W-1:0] value;
    value = peek(word);
    value[position] ^= 1'b1;
    poke(word, value);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  int unsigned single_pulses = 0;
  int unsigned double_pulses = 0;
  int unsigned underrun_pulses = 0;
  int unsigned host_waits_in_lock = 0;
  int unsigned host_before_scrub = 0;
  int unsigned scrub_behind_generator = 0;
  int unsigned host_behind_generator = 0;
  int unsigned writebacks = 0;
  int unsigned scrub_written_at = 0;
  int unsigned first_scrub_at = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      single_pulses += int'(ecc_single);
      double_pulses += int'(ecc_double);
      underrun_pulses += int'(code_underrun);
      writebacks += int'(u_code.u_sram.writeback);
      if (code_regs.ack[0] && code_regs.write && code_regs.addr == SCRUB) begin
        scrub_written_at = cycle;
        first_scrub_at   = 0;
      end
      if (u_code.u_sram.scrub_grant && first_scrub_at == 0) begin
        first_scrub_at = cycle;
      end
      if (u_code.u_sram.host_req && (u_code.u_sram.locked || u_code.u_sram.writeback)) begin
        host_waits_in_lock++;
      end
      if (u_code.u_sram.host_grant && u_code.u_sram.scrub_req
          && u_code.u_sram.host_addr == u_code.u_sram.scrub_addr) begin
        host_before_scrub++;
      end
      if (u_code.u_sram.host_req && u_code.u_sram.gen_grant != '0) begin
        host_behind_generator++;
      end
      for (int generator = 0; generator < GENERATORS; generator++) begin
        if (u_code.u_sram.scrub_req && u_code.u_sram.gen_grant[generator]
            && u_code.u_sram.gen_addr[generator] == u_code.u_sram.scrub_addr) begin
          scrub_behind_generator++;
        end
      end
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  task automatic expect_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                              input logic [3:0] strb, input logic expected_err);
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    bus(1'b1, addr, wdata, strb, rdata, err);
    if (err !== expected_err) begin
      fail($sformatf("write of 0x%05x: error %b, expected %b", addr, err, expected_err));
    end
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected, input logic expected_err);
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    bus(1'b0, addr, '0, 4'h0, rdata, err);
    if (err !== expected_err || rdata !== expected) begin
      fail($sformatf(
           "read of 0x%05x: %08x error %b, expected %08x error %b",
           addr,
           rdata,
           err,
           expected,
           expected_err
           ));
    end
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata);
    logic err;
    bus(1'b0, addr, '0, 4'h0, rdata, err);
    if (err) begin
      fail($sformatf("read of 0x%05x refused", addr));
    end
  endtask

  task automatic write_word(input int word, input logic [CODE_WORD_W-1:0] data);
    expect_write(WINDOW + APB_ADDR_W'(8 * word), data[31:0], 4'hF, 1'b0);
    expect_write(WINDOW + APB_ADDR_W'(8 * word + 4), data[63:32], 4'hF, 1'b0);
  endtask

  task automatic read_word(input int word, output logic [CODE_WORD_W-1:0] data);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    read_reg(WINDOW + APB_ADDR_W'(8 * word), low);
    read_reg(WINDOW + APB_ADDR_W'(8 * word + 4), high);
    data = {high, low};
  endtask

  task automatic expect_counts(input int unsigned single_count, input int unsigned single_addr,
                               input int unsigned double_count, input int unsigned double_addr);
    expect_read(SINGLE, single_count, 1'b0);
    expect_read(SINGLE_ADDR, single_addr, 1'b0);
    expect_read(DOUBLE, double_count, 1'b0);
    expect_read(DOUBLE_ADDR, double_addr, 1'b0);
  endtask

  task automatic clear_counts();
    expect_write(CLEAR, 32'h7, 4'hF, 1'b0);
  endtask

  // ===========================================================================
  // Acquisition port
  // ===========================================================================

  // Reads words in order and checks each against the word it asked for. The
  // grant must come while the request is held, and the word exactly LATENCY
  // cycles after it.
  int unsigned fill_reads = 0;

  task automatic fill_read(input int word, input logic [CODE_WORD_W-1:0] expected, input bit check);
    int granted_at;
    fill.req[0] <= 1'b1;
    fill.addr   <= CODE_ADDR_W'(word);
    do begin
      @(posedge clk);
    end while (!fill.grant[0]);
    granted_at = cycle;
    fill.req[0] <= 1'b0;
    repeat (LATENCY) @(posedge clk);
    if (!fill.valid[0]) begin
      fail($sformatf("fill read of word %0d not delivered %0d cycles after its grant", word, LATENCY
           ));
    end else if (check && fill.data[0] !== expected) begin
      fail($sformatf("fill read of word %0d: %016x, expected %016x", word, fill.data[0], expected));
    end
    fill_reads++;
  endtask

  // Valid never comes without a grant three cycles before
  logic [LATENCY-1:0] grant_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_history <= '0;
    end else begin
      grant_history <= {grant_history[LATENCY-2:0], fill.grant[0]};
      if (fill.valid[0] !== grant_history[LATENCY-1]) begin
        fail("fill valid out of step with its grant");
      end
    end
  end

  // ===========================================================================
  // Reset and clear
  // ===========================================================================

  task automatic reset_and_clear(input bit check_first_access);
    int ready_after;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // The first access after reset finds the clear running
    if (check_first_access) begin
      expect_read(WINDOW + 20'h10, 32'h0, 1'b1);
      expect_write(WINDOW + 20'h14, 32'h1234_5678, 4'hF, 1'b1);
      expect_read(STATUS, 32'h0, 1'b0);
      expect_read(SCRUB, 32'h0, 1'b0);
    end

    // READY is sampled between edges, in every cycle from the first one
    // after reset
    ready_after = 0;
    @(negedge clk);
    while (code_ready !== 1'b1) begin
      ready_after++;
      @(negedge clk);
    end
    @(posedge clk);
    expect_read(STATUS, 32'h1, 1'b0);
    if (!check_first_access && ready_after != CLEAR_CYCLES) begin
      fail($sformatf("READY after %0d cycles, expected %0d", ready_after, CLEAR_CYCLES));
    end
    for (int word = 0; word < CODE_WORDS; word++) begin
      if (peek(word) !== '0) begin
        fail($sformatf("word %0d not cleared: %018x", word, peek(word)));
        break;
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  logic [CODE_WORD_W-1:0] image[CODE_WORDS];

  task automatic test_window();
    logic [CODE_WORD_W-1:0] data;
    int words[$] = '{0, 1, 2, 4095, 4094, 1000, 2047, 2048};
    $display("window writes and reads");
    foreach (words[index]) begin
      image[words[index]] = {$urandom, $urandom};
      write_word(words[index], image[words[index]]);
    end
    foreach (words[index]) begin
      read_word(words[index], data);
      if (data !== image[words[index]]) begin
        fail($sformatf("word %0d read %016x, written %016x", words[index], data, image[words[index]]
             ));
      end
      if (peek(words[index]) !== stored(image[words[index]])) begin
        fail($sformatf(
             "word %0d stored %018x, expected %018x",
             words[index],
             peek(
                 words[index]
             ),
             stored(
                 image[words[index]]
             )
             ));
      end
    end

    // The held low half serves every later high write until replaced
    expect_write(WINDOW + APB_ADDR_W'(8 * 77), 32'hCAFE_F00D, 4'hF, 1'b0);
    expect_write(WINDOW + APB_ADDR_W'(8 * 300 + 4), 32'h0000_0300, 4'hF, 1'b0);
    expect_write(WINDOW + APB_ADDR_W'(8 * 301 + 4), 32'h0000_0301, 4'hF, 1'b0);
    image[300] = 64'h0000_0300_CAFE_F00D;
    image[301] = 64'h0000_0301_CAFE_F00D;
    expect_read(WINDOW + APB_ADDR_W'(8 * 300), 32'hCAFE_F00D, 1'b0);
    expect_read(WINDOW + APB_ADDR_W'(8 * 301 + 4), 32'h0000_0301, 1'b0);
    expect_read(WINDOW + APB_ADDR_W'(8 * 77), 32'h0, 1'b0);

    // Partial writes are refused and change nothing
    expect_write(WINDOW + APB_ADDR_W'(8 * 300), 32'h1111_1111, 4'h7, 1'b1);
    expect_write(WINDOW + APB_ADDR_W'(8 * 300 + 4), 32'h2222_2222, 4'h1, 1'b1);
    expect_write(WINDOW + APB_ADDR_W'(8 * 302 + 4), 32'h0000_0302, 4'hF, 1'b0);
    image[302] = 64'h0000_0302_CAFE_F00D;
    expect_read(WINDOW + APB_ADDR_W'(8 * 302), 32'hCAFE_F00D, 1'b0);
    expect_read(WINDOW + APB_ADDR_W'(8 * 300 + 4), 32'h0000_0300, 1'b0);
    expect_counts(0, 0, 0, 0);
  endtask

  task automatic test_registers();
    $display("control registers");
    expect_write(SCRUB, 32'hAABB_CCDD, 4'hF, 1'b0);
    expect_read(SCRUB, 32'h00BB_CCDD, 1'b0);
    expect_write(SCRUB, 32'h0000_1200, 4'h2, 1'b0);
    expect_read(SCRUB, 32'h00BB_12DD, 1'b0);
    expect_write(SCRUB, 32'h0, 4'hF, 1'b0);
    expect_read(SCRUB, 32'h0, 1'b0);

    // Read-only and unmapped offsets
    expect_write(STATUS, 32'h1, 4'hF, 1'b1);
    expect_write(SCRUB_ADDR, 32'h1, 4'hF, 1'b1);
    expect_write(SINGLE, 32'h1, 4'hF, 1'b1);
    expect_write(SINGLE_ADDR, 32'h1, 4'hF, 1'b1);
    expect_write(DOUBLE, 32'h1, 4'hF, 1'b1);
    expect_write(DOUBLE_ADDR, 32'h1, 4'hF, 1'b1);
    expect_write(UNDERRUN, 32'h1, 4'hF, 1'b1);
    expect_read(CTRL + 20'h24, 32'h0, 1'b1);
    expect_write(CTRL + 20'h24, 32'h1, 4'hF, 1'b1);
    expect_read(CTRL + 20'hFC, 32'h0, 1'b1);
    expect_read(CLEAR, 32'h0, 1'b0);
    expect_read(UNDERRUN, 32'h0, 1'b0);
    expect_read(SCRUB_ADDR, 32'h0, 1'b0);
  endtask

  // Every one of the 72 bits flipped alone is corrected on every read, counted
  // and left in place
  task automatic test_single_flips();
    logic [CODE_WORD_W-1:0] data;
    int unsigned count;
    int unsigned pulses;
    int word;
    $display("single-bit flips");
    count  = 0;
    pulses = single_pulses;
    for (int position = 0; position < STORED_W; position++) begin
      word = 500 + position;
      image[word] = {$urandom, $urandom};
      write_word(word, image[word]);
      flip(word, position);
      read_word(word, data);
      count += 2;
      if (data !== image[word]) begin
        fail($sformatf("bit %0d flipped: read %016x, expected %016x", position, data, image[word]));
      end
      if (peek(word) === stored(image[word])) begin
        fail($sformatf("bit %0d flip repaired by a read", position));
      end
      expect_read(SINGLE_ADDR, word, 1'b0);
      flip(word, position);
    end
    expect_counts(count, 500 + STORED_W - 1, 0, 0);
    if (single_pulses - pulses != count) begin
      fail($sformatf("%0d ECC_SINGLE pulses for %0d errors", single_pulses - pulses, count));
    end
    clear_counts();
    expect_counts(0, 500 + STORED_W - 1, 0, 0);
  endtask

  // Pairs of flips are flagged and delivered as read
  task automatic test_double_flips();
    logic [CODE_WORD_W-1:0] data;
    logic [STORED_W-1:0] raw;
    int unsigned pulses;
    int first;
    int second;
    int word;
    $display("double-bit flips");
    pulses = double_pulses;
    for (int pair = 0; pair < 40; pair++) begin
      word  = 700 + pair;
      first = $urandom_range(STORED_W - 1);
      do begin
        second = $urandom_range(STORED_W - 1);
      end while (second == first);
      if (pair == 0) begin
        first  = 64;
        second = 71;
      end else if (pair == 1) begin
        first  = 0;
        second = 63;
      end
      image[word] = {$urandom, $urandom};
      write_word(word, image[word]);
      flip(word, first);
      flip(word, second);
      raw = peek(word);
      read_word(word, data);
      if (data !== raw[CODE_WORD_W-1:0]) begin
        fail($sformatf(
             "bits %0d and %0d flipped: read %016x, stored %016x",
             first,
             second,
             data,
             raw[CODE_WORD_W-1:0]
             ));
      end
      expect_read(DOUBLE_ADDR, word, 1'b0);
      poke(word, stored(image[word]));
    end
    expect_counts(0, 500 + STORED_W - 1, 80, 739);
    if (double_pulses - pulses != 80) begin
      fail($sformatf("%0d ECC_DOUBLE pulses for 80 errors", double_pulses - pulses));
    end

    // Each count clears alone, and only with the low byte strobe
    expect_write(CLEAR, 32'h2, 4'hE, 1'b0);
    expect_read(DOUBLE, 80, 1'b0);
    expect_write(CLEAR, 32'h1, 4'hF, 1'b0);
    expect_read(DOUBLE, 80, 1'b0);
    expect_write(CLEAR, 32'h2, 4'h1, 1'b0);
    expect_read(DOUBLE, 0, 1'b0);
  endtask

  // A fill read's error lands in the cycle of a CODE_CLEAR: cleared, then counted
  task automatic test_clear_meets_error();
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    $display("count clear in the cycle of an error");
    image[900] = {$urandom, $urandom};
    write_word(900, image[900]);
    flip(900, 5);
    fill_read(900, image[900], 1'b1);
    expect_read(SINGLE, 1, 1'b0);

    // Request held in cycle n is granted at once, its error is counted in
    // cycle n + 4, the cycle in which the register unit sees the clear
    fill.req[0] <= 1'b1;
    fill.addr   <= 12'd900;
    @(posedge clk);
    fill.req[0] <= 1'b0;
    repeat (3) @(posedge clk);
    bus(1'b1, CLEAR, 32'h1, 4'hF, rdata, err);
    expect_read(SINGLE, 1, 1'b0);
    clear_counts();
    poke(900, stored(image[900]));
  endtask

  // Reads through the acquisition port, alone and against window reads
  task automatic test_fill();
    int word;
    logic [APB_DATA_W-1:0] rdata;
    $display("acquisition port");
    for (int index = 0; index < 200; index++) begin
      word = $urandom_range(CODE_WORDS - 1);
      image[word] = {$urandom, $urandom};
      poke(word, stored(image[word]));
    end
    fork
      begin
        for (int index = 0; index < 300; index++) begin
          word = (index * 37) % CODE_WORDS;
          fill_read(word, image[word], 1'b1);
        end
      end
      begin
        for (int index = 0; index < 60; index++) begin
          read_reg(WINDOW + APB_ADDR_W'(8 * ((index * 37) % CODE_WORDS)), rdata);
          if (rdata !== image[(index*37)%CODE_WORDS][31:0]) begin
            fail($sformatf("window read of word %0d during fill reads", (index * 37) % CODE_WORDS));
          end
        end
      end
    join
  endtask

  // One full scrub pass repairs single flips and flags double ones
  task automatic test_scrub();
    logic [APB_DATA_W-1:0] value;
    int singles[$];
    int doubles[$];
    int word;
    int pass_cycles;
    $display("scrub pass");
    for (int index = 0; index < 30; index++) begin
      do begin
        word = $urandom_range(CODE_WORDS - 1);
      end while (word inside {singles, doubles});
      if (index < 24) begin
        singles.push_back(word);
        flip(word, $urandom_range(STORED_W - 1));
      end else begin
        doubles.push_back(word);
        flip(word, index);
        flip(word, index + 40);
      end
    end
    // The first scrub read comes INTERVAL cycles after the write completes
    expect_write(SCRUB, 32'd7, 4'hF, 1'b0);
    repeat (10) @(posedge clk);
    if (first_scrub_at - scrub_written_at != 7) begin
      fail($sformatf(
           "first scrub read %0d cycles after the write of an interval of 7",
           first_scrub_at - scrub_written_at
           ));
    end
    read_reg(SCRUB_ADDR, value);
    expect_write(SCRUB, 32'h1, 4'hF, 1'b0);
    pass_cycles = 0;
    do begin
      @(posedge clk);
      pass_cycles++;
    end while (u_code.u_sram.scrub_addr != CODE_ADDR_W'(value) || pass_cycles < 10);
    expect_write(SCRUB, 32'h0, 4'hF, 1'b0);
    $display("  pass of %0d words in %0d cycles", CODE_WORDS, pass_cycles);
    foreach (singles[index]) begin
      if (peek(singles[index]) !== stored(image[singles[index]])) begin
        fail($sformatf("word %0d not repaired", singles[index]));
      end
    end
    foreach (doubles[index]) begin
      if (peek(doubles[index]) === stored(image[doubles[index]])) begin
        fail($sformatf("word %0d with two flips rewritten", doubles[index]));
      end
      poke(doubles[index], stored(image[doubles[index]]));
    end
    expect_read(SINGLE, singles.size(), 1'b0);
    expect_read(DOUBLE, doubles.size(), 1'b0);
    clear_counts();
  endtask

  // A window write of the word under scrub, at every offset around the scrub
  // read: the write lands before the read or after the write-back, so the
  // written data stays
  task automatic test_write_against_writeback();
    logic [APB_DATA_W-1:0] value;
    logic [CODE_WORD_W-1:0] data;
    int word;
    $display("window write against a scrub write-back");
    expect_write(SCRUB, 32'd40, 4'hF, 1'b0);
    for (int offset = 0; offset < 12; offset++) begin
      @(posedge clk);
      wait (u_code.u_sram.scrub_wait == 24'd8);
      word = int'(u_code.u_sram.scrub_addr);
      image[word] = {$urandom, $urandom};
      poke(word, stored(image[word]));
      flip(word, $urandom_range(STORED_W - 1));
      data = {$urandom, $urandom};
      @(posedge clk);
      expect_write(WINDOW + APB_ADDR_W'(8 * word), data[31:0], 4'hF, 1'b0);
      repeat (offset) @(posedge clk);
      expect_write(WINDOW + APB_ADDR_W'(8 * word + 4), data[63:32], 4'hF, 1'b0);
      repeat (8) @(posedge clk);
      image[word] = data;
      if (peek(word) !== stored(data)) begin
        fail($sformatf(
             "offset %0d: word %0d holds %018x after the write of %016x",
             offset,
             word,
             peek(
                 word
             ),
             data
             ));
      end
    end
    expect_write(SCRUB, 32'h0, 4'hF, 1'b0);
    read_reg(SINGLE, value);
    $display("  %0d write-backs, %0d cycles of the write waiting in a locked pair, %0d before",
             writebacks, host_waits_in_lock, host_before_scrub);
    if (host_waits_in_lock == 0 || host_before_scrub == 0) begin
      fail("the window write never met the locked pair or the scrub request");
    end
    clear_counts();
  endtask

  // A generator and the scrubber ask for the same flipped word in one cycle:
  // the generator is served first and both get the corrected word
  task automatic test_scrub_meets_generator();
    int word;
    int meetings;
    logic [APB_DATA_W-1:0] value;
    $display("scrub read against a generator read of the same word");
    expect_write(SCRUB, 32'd60, 4'hF, 1'b0);
    meetings = scrub_behind_generator;
    for (int lead = 0; lead < 6; lead++) begin
      @(posedge clk);
      wait (u_code.u_sram.scrub_wait == 24'(lead + 1));
      word = int'(u_code.u_sram.scrub_addr);
      image[word] = {$urandom, $urandom};
      poke(word, stored(image[word]));
      flip(word, $urandom_range(STORED_W - 1));
      chan.cfg[0].pilot.memory <= 1'b1;
      chan.cfg[0].pilot.base   <= CODE_BASE_W'(word);
      chan.cfg[0].pilot.length <= 14'd40;
      chan.cfg[0].data.memory  <= 1'b1;
      chan.cfg[0].data.base    <= CODE_BASE_W'(word);
      chan.cfg[0].data.length  <= 14'd40;
      @(posedge clk);
      chan.arm[0] <= 1'b1;
      @(posedge clk);
      chan.arm[0] <= 1'b0;
      repeat (20) @(posedge clk);
      if (u_code.g_channel[0].u_chan.u_pilot.u_mem.first_word !== image[word]
          || u_code.g_channel[0].u_chan.u_data.u_mem.first_word !== image[word]) begin
        fail($sformatf("lead %0d: generators took a wrong first word", lead));
      end
      if (peek(word) !== stored(image[word])) begin
        fail($sformatf("lead %0d: word %0d not repaired", lead, word));
      end
    end
    expect_write(SCRUB, 32'h0, 4'hF, 1'b0);
    read_reg(SINGLE, value);
    $display("  %0d scrub requests met a generator read of their word, %0d corrected reads",
             scrub_behind_generator - meetings, value);
    if (scrub_behind_generator == meetings) begin
      fail("no scrub request met a generator read of its word");
    end
    clear_counts();
  endtask

  // Window reads issued at every offset around an arm of both channels, whose
  // four generators then fetch two words each ahead of the reads
  task automatic test_read_behind_generators();
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    dwk_chan_cfg_t [NUM_CHANNELS-1:0] settings;
    int word;
    int waits;
    $display("window reads behind generator fetches");
    waits = host_behind_generator;
    for (int index = 0; index < 2 * GENERATORS; index++) begin
      word = 2000 + index;
      image[word] = {$urandom, $urandom};
      poke(word, stored(image[word]));
    end
    settings = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      settings[channel].pilot.memory = 1'b1;
      settings[channel].pilot.base   = CODE_BASE_W'(2000 + 4 * channel);
      settings[channel].pilot.length = 14'd640;
      settings[channel].data.memory  = 1'b1;
      settings[channel].data.base    = CODE_BASE_W'(2002 + 4 * channel);
      settings[channel].data.length  = 14'd640;
    end
    chan.cfg <= settings;
    for (int offset = 0; offset < 10; offset++) begin
      word = 1500 + offset;
      image[word] = {$urandom, $urandom};
      poke(word, stored(image[word]));
      @(posedge clk);
      fork
        begin
          chan.arm <= '1;
          @(posedge clk);
          chan.arm <= '0;
        end
        begin
          repeat (offset) @(posedge clk);
          read_reg(WINDOW + APB_ADDR_W'(8 * word), low);
          read_reg(WINDOW + APB_ADDR_W'(8 * word + 4), high);
        end
      join
      if ({high, low} !== image[word]) begin
        fail($sformatf("offset %0d: word %0d read %016x, expected %016x", offset, word,
                       {high, low}, image[word]));
      end
      repeat (20) @(posedge clk);
    end
    if (u_code.g_channel[0].u_chan.u_pilot.u_mem.first_word !== image[2000]
        || u_code.g_channel[0].u_chan.u_data.u_mem.first_word !== image[2002]
        || u_code.g_channel[1].u_chan.u_pilot.u_mem.first_word !== image[2004]
        || u_code.g_channel[1].u_chan.u_data.u_mem.first_word !== image[2006]) begin
      fail("generators took a wrong first word behind the window reads");
    end
    $display("  %0d cycles of a window read waiting behind a generator grant",
             host_behind_generator - waits);
    if (host_behind_generator == waits) begin
      fail("no window read waited behind a generator fetch");
    end
    chan.cfg <= '0;
    @(posedge clk);
  endtask

  // Counts stop at 0xFFFF
  task automatic test_saturation();
    $display("count saturation");
    image[1234] = {$urandom, $urandom};
    poke(1234, stored(image[1234]));
    flip(1234, 3);
    flip(1234, 70);
    for (int index = 0; index < 65540; index++) begin
      fill_read(1234, image[1234], 1'b0);
    end
    expect_read(DOUBLE, 32'h0000_FFFF, 1'b0);
    poke(1234, stored(image[1234]));
    clear_counts();
    expect_read(DOUBLE, 32'h0, 1'b0);
  endtask

  // Reset while the scrubber, a fill read and a window read are all in flight
  task automatic test_reset_in_traffic();
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    $display("reset in traffic");
    flip(10, 1);
    expect_write(SCRUB, 32'h1, 4'hF, 1'b0);
    fill.req[0] <= 1'b1;
    fill.addr <= 12'd10;
    code_regs.req[0] <= 1'b1;
    code_regs.write <= 1'b0;
    code_regs.addr <= WINDOW + 20'h50;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    fill.req[0] <= 1'b0;
    code_regs.req[0] <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // The first access after reset is served, and refused by the clear
    bus(1'b0, WINDOW + 20'h50, '0, 4'h0, rdata, err);
    if (!err) begin
      fail("window read in the first cycle after reset not refused");
    end
    expect_read(SCRUB, 32'h0, 1'b0);
    while (code_ready !== 1'b1) @(posedge clk);
    expect_counts(0, 0, 0, 0);
    expect_read(SCRUB_ADDR, 32'h0, 1'b0);
    for (int word = 0; word < CODE_WORDS; word++) begin
      image[word] = '0;
    end
  endtask

  // A channel started before its first words arrive underruns. The design
  // never does this, so the run leaves out the code unit's checkers.
  task automatic test_underrun();
    $display("underrun flags");
    chan.cfg[1].pilot.memory <= 1'b1;
    chan.cfg[1].pilot.base   <= 12'd100;
    chan.cfg[1].pilot.length <= 14'd300;
    chan.cfg[1].data.memory  <= 1'b1;
    chan.cfg[1].data.base    <= 12'd200;
    chan.cfg[1].data.length  <= 14'd300;
    @(posedge clk);
    chan.arm[1] <= 1'b1;
    @(posedge clk);
    chan.arm[1]          <= 1'b0;
    chan.start[1]        <= 1'b1;
    time_bus.tick        <= 1'b1;
    chan.chip_advance[1] <= 1'b1;
    @(posedge clk);
    chan.start[1]   <= 1'b0;
    chan.running[1] <= 1'b1;
    repeat (2) @(posedge clk);
    time_bus.tick        <= 1'b0;
    chan.chip_advance[1] <= 1'b0;
    chan.running[1]      <= 1'b0;
    repeat (10) @(posedge clk);
    expect_read(UNDERRUN, 32'h0000_000C, 1'b0);
    if (underrun_pulses == 0) begin
      fail("no code_underrun pulse");
    end
    expect_write(CLEAR, 32'h4, 4'h2, 1'b0);
    expect_read(UNDERRUN, 32'h0000_000C, 1'b0);
    expect_write(CLEAR, 32'h4, 4'hF, 1'b0);
    expect_read(UNDERRUN, 32'h0, 1'b0);
    underrun_pulses = 0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    for (int word = 0; word < CODE_WORDS; word++) begin
      image[word] = '0;
    end
    repeat (2) @(posedge clk);
    reset_and_clear(1'b0);
    reset_and_clear(1'b1);

    test_window();
    test_registers();
    test_single_flips();
    test_double_flips();
    test_clear_meets_error();
    test_fill();
    test_scrub();
    test_write_against_writeback();
    test_scrub_meets_generator();
    test_read_behind_generators();
    test_saturation();
    test_reset_in_traffic();
    if ($test$plusargs("underrun")) begin
      test_underrun();
    end

    expect_read(UNDERRUN, 32'h0, 1'b0);
    if (underrun_pulses != 0) begin
      fail("an underrun was flagged");
    end
    $display("%0d fill reads, %0d single and %0d double error pulses", fill_reads, single_pulses,
             double_pulses);
    finish_test();
  end

endmodule
