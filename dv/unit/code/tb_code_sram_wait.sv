// =============================================================================
// tb_code_sram_wait.sv : window read waits behind every generator
// =============================================================================

module tb_code_sram_wait;
  import dwk_pkg::*;
  import dwk_code_pkg::INTERVAL_W;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int GENERATORS = 2 * CHANNELS;
  localparam int LOCK_CYCLES = 3;
  localparam int WAIT_LIMIT = GENERATORS + LOCK_CYCLES;
  localparam int LATENCY = 4;
  localparam int OFFSETS = 7;
  localparam int PHASES = 4;
  localparam int unsigned CYCLE_LIMIT = 200_000;


  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [ GENERATORS-1:0]                  gen_req = '0;
  logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr = '0;
  logic [ GENERATORS-1:0]                  gen_granted;
  logic [ GENERATORS-1:0]                  gen_valid;
  logic                                    host_req = 1'b0;
  logic                                    host_write = 1'b0;
  logic [CODE_ADDR_W-1:0]                  host_addr = '0;
  logic [CODE_WORD_W-1:0]                  host_wdata = '0;
  logic                                    host_grant;
  logic                                    host_valid;
  logic                                    fill_grant;
  logic                                    fill_valid;
  logic [CODE_WORD_W-1:0]                  read_data;
  logic [CODE_ADDR_W-1:0]                  scrub_addr;
  logic                                    ready;
  logic                                    error_single;
  logic                                    error_double;
  logic [CODE_ADDR_W-1:0]                  error_addr;

  dwk_code_sram #(
      .GENERATORS(GENERATORS)
  ) u_sram (
      .clk           (clk),
      .rst_n         (rst_n),
      .gen_req_next  (gen_req & ~gen_granted),
      .gen_addr      (gen_addr),
      .gen_granted   (gen_granted),
      .gen_valid     (gen_valid),
      .host_req      (host_req),
      .host_write    (host_write),
      .host_addr     (host_addr),
      .host_wdata    (host_wdata),
      .host_grant    (host_grant),
      .host_valid    (host_valid),
      .fill_req      (1'b0),
      .fill_addr     ('0),
      .fill_grant    (fill_grant),
      .fill_valid    (fill_valid),
      .read_data     (read_data),
      .scrub_interval(INTERVAL_W'(1)),
      .scrub_restart (1'b0),
      .scrub_addr    (scrub_addr),
      .ready         (ready),
      .error_single  (error_single),
      .error_double  (error_double),
      .error_addr    (error_addr)
  );

  // ===========================================================================
  // Words written and delivered
  // ===========================================================================

  logic [CODE_WORD_W-1:0] shadow[CODE_WORDS];
  logic [CODE_ADDR_W-1:0] pending_addr[$];
  logic [CODE_ADDR_W-1:0] host_read_addr;
  longint unsigned deliveries = 0;

  initial begin
    foreach (shadow[word]) begin
      shadow[word] = '0;
    end
  end

  // Reads come back in grant order, four cycles after their grant. A
  // generator grant is seen one cycle late, so it is queued ahead of a window
  // grant of the same cycle.
  always @(posedge clk) begin
    logic [CODE_ADDR_W-1:0] address;
    if (rst_n && ready) begin
      if ((gen_valid != '0 || host_valid) && pending_addr.size() == 0) begin
        fail("a word delivered with no read granted");
      end else if (gen_valid != '0 || host_valid) begin
        address = pending_addr.pop_front();
        deliveries++;
        if (read_data !== shadow[address]) begin
          fail($sformatf("word %0d delivered as %h, written %h", address, read_data, shadow[address]
               ));
        end
      end
      for (int generator = 0; generator < GENERATORS; generator++) begin
        if (gen_granted[generator]) begin
          pending_addr.push_back(gen_addr[generator]);
        end
      end
      if (host_grant && !host_write) begin
        pending_addr.push_back(host_addr);
      end
      if (error_single || error_double) begin
        fail($sformatf("ECC error at word %0d", error_addr));
      end
    end
  end

  // ===========================================================================
  // Requesters
  // ===========================================================================

  // Generators hold a request until their grant reaches them, one cycle
  // after the arbiter took it, and offer the code SRAM the request of the
  // next cycle. The armed channel's two generators ask again one cycle after
  // their first word arrives.
  bit [GENERATORS-1:0] second_due = '0;

  always @(posedge clk) begin
    logic [GENERATORS-1:0] granted;
    logic [GENERATORS-1:0] delivered;
    granted   = gen_granted;
    delivered = gen_valid;
    #1;
    gen_req &= ~granted;
    for (int generator = 0; generator < GENERATORS; generator++) begin
      if (second_due[generator] && delivered[generator]) begin
        second_due[generator] = 1'b0;
        gen_req[generator] = 1'b1;
        gen_addr[generator] = gen_addr[generator] + 1'b1;
      end
    end
  end

  task automatic host_access(input bit write, input logic [CODE_ADDR_W-1:0] address,
                             input logic [CODE_WORD_W-1:0] data, output int waited);
    host_write = write;
    host_addr  = address;
    host_wdata = data;
    host_req   = 1'b1;
    waited     = 0;
    forever begin
      @(posedge clk);
      if (host_grant) begin
        break;
      end
      waited++;
    end
    #1;
    host_req = 1'b0;
    if (write) begin
      shadow[address] = data;
    end
  endtask

  // ===========================================================================
  // Trials
  // ===========================================================================

  // Every generator asks in one cycle, the two generators of the armed
  // channel ask again for their second word once the first has arrived, and
  // the window read arrives at each offset from that cycle, with the
  // scrubber's locked pairs at each phase before it
  int worst = 0;
  int trials = 0;

  task automatic trial(input int offset, input int phase, input int armed);
    int waited;
    logic [CODE_ADDR_W-1:0] word;
    word = CODE_ADDR_W'($urandom_range(CODE_WORDS - 1));

    host_access(1'b1, word, {$urandom, $urandom}, waited);
    repeat (8 + phase) @(posedge clk);
    #1;
    for (int generator = 0; generator < GENERATORS; generator++) begin
      gen_addr[generator] = CODE_ADDR_W'($urandom_range(CODE_WORDS - 2));
    end
    if (offset < 0) begin
      gen_req = '1;
      second_due[2*armed+:2] = 2'b11;
      repeat (-offset) @(posedge clk);
      #1;
      host_access(1'b0, word, '0, waited);
    end else begin
      fork
        host_access(1'b0, word, '0, waited);
        begin
          repeat (offset) @(posedge clk);
          #1;
          gen_req = '1;
          second_due[2*armed+:2] = 2'b11;
        end
      join
    end
    trials++;
    if (waited > WAIT_LIMIT) begin
      fail($sformatf(
           "offset %0d phase %0d channel %0d: window read waited %0d cycles",
           offset,
           phase,
           armed,
           waited
           ));
    end
    worst = (waited > worst) ? waited : worst;
    wait (gen_req == '0 && second_due == '0);
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    wait (ready);
    repeat (4) @(posedge clk);
    // Each trial arms the channel after the one armed last, whose second
    // words were the last served, so the round robin serves the armed
    // channel first and its second words come while the read still waits
    for (int offset = -3; offset < OFFSETS - 3; offset++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        for (int armed = 0; armed < CHANNELS; armed++) begin
          trial(offset, phase, armed);
        end
      end
    end
    if (pending_addr.size() != 0) begin
      fail($sformatf("%0d reads never delivered", pending_addr.size()));
    end
    if (worst != WAIT_LIMIT) begin
      fail($sformatf("worst wait %0d cycles, the trials drive %0d", worst, WAIT_LIMIT));
    end
    $display("%0d trials, %0d words delivered, worst window read wait %0d cycles (limit %0d)",
             trials, deliveries, worst, WAIT_LIMIT);
    finish_test();
  end

endmodule
