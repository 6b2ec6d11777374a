// =============================================================================
// tb_code_mem_arm.sv : memory code generator armed around its grant
// =============================================================================

module tb_code_mem_arm;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int LATENCY = 4;
  localparam int OFFSETS = 7;
  localparam int KINDS = 2;
  localparam int BASES = 6;
  localparam int LENGTH = 200;
  localparam int STEPS = 2 * LENGTH + 17;
  localparam int STEP_CYCLES = 3;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                   load = 1'b0;
  logic                   active = 1'b0;
  logic                   advance = 1'b0;
  logic [CODE_BASE_W-1:0] base = '0;
  logic [     CHIP_W-1:0] length = CHIP_W'(LENGTH);
  logic                   chip;
  logic                   last;
  logic                   ready;
  logic                   fetch_req_next;
  logic [CODE_ADDR_W-1:0] fetch_addr;
  logic                   fetch_grant;
  logic                   fetch_valid;
  logic [CODE_WORD_W-1:0] fetch_data;
  logic                   underrun;

  dwk_code_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (load),
      .active        (active),
      .advance       (advance),
      .base          (base),
      .length        (length),
      .chip          (chip),
      .last          (last),
      .ready         (ready),
      .fetch_req_next(fetch_req_next),
      .fetch_addr    (fetch_addr),
      .fetch_grant   (fetch_grant),
      .fetch_valid   (fetch_valid),
      .fetch_data    (fetch_data),
      .underrun      (underrun)
  );

  // ===========================================================================
  // Code SRAM model
  // ===========================================================================

  // The request is registered from its next value and cleared by the grant,
  // the grant reaches the generator one cycle later, and the word arrives
  // LATENCY cycles after the grant
  logic                                allow = 1'b0;
  logic                                asking;
  logic                                decision;
  logic [LATENCY-1:0]                  flight;
  logic [LATENCY-1:0][CODE_ADDR_W-1:0] flight_addr;

  function automatic logic [CODE_WORD_W-1:0] word_of(input logic [CODE_ADDR_W-1:0] address);
    logic [31:0] low;
    logic [31:0] high;
    low  = 32'(address) * 32'h9E37_79B9 + 32'h7F4A_7C15;
    high = ~(32'(address) * 32'h85EB_CA6B) ^ 32'h27D4_EB2F;
    return {high, low};
  endfunction

  function automatic logic expected_chip(input logic [CODE_BASE_W-1:0] code_base, input int index);
    logic [CODE_WORD_W-1:0] word;
    word = word_of(CODE_ADDR_W'(code_base) + CODE_ADDR_W'(index / CODE_WORD_W));
    return word[index%CODE_WORD_W];
  endfunction

  assign decision = asking && allow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asking      <= 1'b0;
      fetch_grant <= 1'b0;
      flight      <= '0;
      flight_addr <= '0;
    end else begin
      asking      <= fetch_req_next && !decision;
      fetch_grant <= decision;
      flight      <= {flight[LATENCY-2:0], decision};
      flight_addr <= {flight_addr[LATENCY-2:0], fetch_addr};
    end
  end

  assign fetch_valid = flight[LATENCY-1];
  assign fetch_data  = word_of(flight_addr[LATENCY-1]);

  always @(posedge clk) begin
    if (rst_n && underrun) begin
      fail("generator underrun");
    end
  end

  // ===========================================================================
  // Trials
  // ===========================================================================

  int trials = 0;
  int steps_checked = 0;

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic arm(input logic [CODE_BASE_W-1:0] new_base);
    base = new_base;
    load = 1'b1;
    next_cycle();
    load = 1'b0;
  endtask

  // The arbiter takes the first fetch (kind 0) or the second (kind 1) of
  // base_a in one cycle, and the generator is armed again on base_b offset
  // cycles later, from the grant cycle itself to after the word has arrived
  task automatic trial(input int kind, input int offset, input logic [CODE_BASE_W-1:0] base_a,
                       input logic [CODE_BASE_W-1:0] base_b);
    int index;
    int wait_cycles;

    allow  = 1'b0;
    active = 1'b1;
    arm(base_a);

    if (kind == 1) begin
      allow = 1'b1;
      while (!ready) begin
        next_cycle();
      end
      allow = 1'b0;
    end

    while (!asking) begin
      next_cycle();
    end
    for (int count = 0; count <= offset; count++) begin
      allow = (count == 0);
      if (count == offset) begin
        base = base_b;
        load = 1'b1;
      end
      next_cycle();
    end
    load = 1'b0;

    // Step the new code through its wrap at one chip every STEP_CYCLES cycles
    index = 0;
    wait_cycles = 0;
    while (index < STEPS) begin
      allow   = 1'($urandom_range(1));
      advance = 1'b0;
      if (ready && wait_cycles == 0) begin
        if (chip !== expected_chip(base_b, index % LENGTH)) begin
          fail($sformatf(
               "kind %0d offset %0d: chip %0d of base %0d is %b, expected %b",
               kind,
               offset,
               index % LENGTH,
               base_b,
               chip,
               expected_chip(
                   base_b, index % LENGTH
               )
               ));
        end
        if (last !== (index % LENGTH == LENGTH - 1)) begin
          fail($sformatf(
               "kind %0d offset %0d: last is %b at chip %0d", kind, offset, last, index % LENGTH));
        end
        advance = 1'b1;
        index++;
        steps_checked++;
        wait_cycles = STEP_CYCLES - 1;
      end else if (wait_cycles != 0) begin
        wait_cycles--;
      end
      next_cycle();
    end
    advance = 1'b0;
    allow   = 1'b1;
    active  = 1'b0;
    repeat (LATENCY + 2) next_cycle();
    trials++;
  endtask

  initial begin
    logic [CODE_BASE_W-1:0] base_a;
    logic [CODE_BASE_W-1:0] base_b;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    next_cycle();

    for (int kind = 0; kind < KINDS; kind++) begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        for (int pick = 0; pick < BASES; pick++) begin
          base_a = CODE_BASE_W'($urandom_range(CODE_WORDS - 8));
          do begin
            base_b = CODE_BASE_W'($urandom_range(CODE_WORDS - 8));
          end while (base_b == base_a);
          trial(kind, offset, base_a, base_b);
        end
      end
    end

    $display("%0d trials, %0d chips checked", trials, steps_checked);
    finish_test();
  end

endmodule
