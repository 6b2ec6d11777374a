// =============================================================================
// tb_hist.sv : front-end histograms replayed from a model script
// =============================================================================

module tb_hist;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ADDR_W = 20;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned TRANSFER_LIMIT = 64;
  localparam int unsigned FORWARD_LIMIT = 32;
  localparam bit SCRAMBLE_IDLE = 1'b1;
  localparam int unsigned ERROR_LIMIT = 40;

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
  int line_number = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 64'd2_000_000) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("script line %0d: %s", line_number, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  `include "tb_apb.svh"

  // ===========================================================================
  // Front end
  // ===========================================================================

  int sample_file;
  longint unsigned samples_driven = 0;

  // One tick and the two quiet cycles of its slot
  task automatic drive_samples(int count);
    logic [15:0] codes;
    repeat (count) begin
      if ($fscanf(sample_file, "%h\n", codes) != 1) begin
        $fatal(1, "samples.hex ends after %0d samples", samples_driven);
      end
      for (int band = 0; band < NUM_BANDS; band++) begin
        fe_i[band] = codes[8*band+4+:4];
        fe_q[band] = codes[8*band+:4];
      end
      fe_strobe = '1;
      step();
      fe_strobe = '0;
      fe_i = '0;
      fe_q = '0;
      step(2);
      samples_driven++;
    end
  endtask

  // ===========================================================================
  // APB
  // ===========================================================================

  // rst_n is sampled low at the next cycles edges, and the task returns 1 ns
  // after edge r + 1, so a transfer that follows is set up at edge r + 2. With
  // strobes set, a strobe every third edge with full-scale codes runs on to
  // edge r + 1, and the front end must ignore or lose each one.
  task automatic hold_reset(input int cycles, input bit strobes);
    rst_n = 1'b0;
    for (int index = 0; index <= cycles + 1; index++) begin
      if (index == cycles) begin
        rst_n = 1'b1;
      end
      fe_strobe = (strobes && (cycles + 1 - index) % 3 == 0) ? '1 : '0;
      fe_i = {NUM_BANDS{4'h7}};
      fe_q = {NUM_BANDS{4'h8}};
      step();
    end
    fe_strobe = '0;
    fe_i = '0;
    fe_q = '0;
  endtask

  // Reset in mid-traffic, then a read set up at edge r + 2, the first edge out
  // of reset
  task automatic reset_block(input int cycles, input logic [ADDR_W-1:0] address,
                             input logic [31:0] expected);
    logic [31:0] value;
    logic error;
    hold_reset(cycles, 1'b1);
    apb(1'b0, address, '0, value, error);
    if (error !== 1'b0 || value !== expected) begin
      fail($sformatf(
           "first access after reset to %05x: %08x PSLVERR %b, expected %08x",
           address,
           value,
           error,
           expected
           ));
    end
  endtask

  // A write that completes at the edge of tick n shifted by offset cycles, while
  // the strobes run on. The wait states are taken from a read of the same block.
  task automatic timed_write(input int count, input int offset, input logic [ADDR_W-1:0] address,
                             input logic [31:0] data);
    logic [31:0] value;
    logic error;
    longint unsigned tick_edge;
    longint unsigned setup_edge;
    longint unsigned done_edge;
    apb(1'b0, address, '0, value, error);
    tick_edge  = cycle + 1 + 3 * (count - 1);
    setup_edge = tick_edge + longint'(offset) - 2 - last_waits;
    if (setup_edge <= cycle) begin
      $fatal(1, "script line %0d: a timed write needs more samples before it", line_number);
    end
    fork
      drive_samples(count);
      begin
        while (cycle < setup_edge) begin
          step();
        end
        apb(1'b1, address, data, value, error);
        done_edge = cycle;
        if (error) begin
          fail($sformatf("timed write to %05x got PSLVERR", address));
        end
      end
    join
    if (done_edge != tick_edge + longint'(offset)) begin
      fail($sformatf(
           "timed write completed at edge %0d, aimed at %0d (tick %0d, offset %0d)",
           done_edge,
           tick_edge + longint'(offset),
           tick_edge,
           offset
           ));
    end
  endtask

  // ===========================================================================
  // Script
  // ===========================================================================

  initial begin
    int script_file;
    string line;
    string operation;
    logic [31:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    int count;
    int strobes;
    int expect_error;
    logic error;
    int operations;

    operations = 0;
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      $fatal(1, "no +test_dir given");
    end
    sample_file = $fopen({test_dir, "/samples.hex"}, "r");
    script_file = $fopen({test_dir, "/script.txt"}, "r");
    if (sample_file == 0 || script_file == 0) begin
      $fatal(1, "cannot open samples.hex or script.txt in %s", test_dir);
    end

    hold_reset(RESET_CYCLES, 1'b0);

    while ($fgets(
        line, script_file
    )) begin
      line_number++;
      if (line.len() < 2) begin
        continue;
      end
      operations++;
      void'($sscanf(line, "%s", operation));
      case (operation)
        "S": begin
          void'($sscanf(line, "%s %d", operation, count));
          drive_samples(count);
        end
        "W": begin
          void'($sscanf(line, "%s %h %h %h %d", operation, address, data, strobes, expect_error));
          apb(1'b1, address[ADDR_W-1:0], data, value, error, strobes[3:0]);
          if (error !== 1'(expect_error)) begin
            fail($sformatf(
                 "write %08x (strobes %x) to %05x: PSLVERR %b, expected %0d",
                 data,
                 strobes,
                 address,
                 error,
                 expect_error
                 ));
          end
        end
        "R": begin
          void'($sscanf(line, "%s %h %h %h %d", operation, address, data, mask, expect_error));
          apb(1'b0, address[ADDR_W-1:0], '0, value, error);
          if (error !== 1'(expect_error) || ((value ^ data) & mask) != 0) begin
            fail($sformatf(
                 "read of %05x after sample %0d: %08x PSLVERR %b, expected %08x under %08x PSLVERR %0d",
                 address,
                 samples_driven,
                 value,
                 error,
                 data,
                 mask,
                 expect_error
                 ));
          end
        end
        "T": begin
          void'($sscanf(line, "%s %d %d %h %h", operation, count, expect_error, address, data));
          timed_write(count, expect_error, address[ADDR_W-1:0], data);
        end
        "X": begin
          void'($sscanf(line, "%s %d", operation, count));
          step(count);
        end
        "Z": begin
          void'($sscanf(line, "%s %d %h %h", operation, count, address, data));
          reset_block(count, address[ADDR_W-1:0], data);
        end
        "Q": begin
          void'($sscanf(line, "%s %d", operation, count));
          step(2);
          if (irq !== 1'(count)) begin
            fail($sformatf("irq %b after sample %0d, expected %0d", irq, samples_driven, count));
          end
        end
        default: $fatal(1, "script line %0d: unknown operation %s", line_number, operation);
      endcase
    end

    $display("%0d operations, %0d samples, %0d cycles", operations, samples_driven, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
