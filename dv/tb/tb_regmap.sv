// =============================================================================
// tb_regmap.sv : register map through the C header
// =============================================================================

module tb_regmap;

  parameter int NUM_BANDS = 1;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ADDR_W = 20;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned TRANSFER_LIMIT = 2_000;

  // Register blocks, one bit each for the C side
  localparam int BLOCK_CORE = 1;
  localparam int BLOCK_HIST = 2;
  localparam int BLOCK_ACQ = 4;
  localparam int BLOCK_CODE = 8;

  // ===========================================================================
  // Design
  // ===========================================================================

  `include "tb_dut.svh"

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned reset_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 64'd5_000_000) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  // rst_n is sampled low from the next edge f to edge r - 1 = f + cycles - 1.
  // The C side counts cycles from edge r, and its next transfer is set up at
  // edge r + 2, the first edge out of reset.
  task automatic hold_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_cycle = cycle;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Services for the C side
  // ===========================================================================

  // Commands of the mailbox, numbered as in tb_regmap.c
  localparam int COMMAND_APB = 1;
  localparam int COMMAND_WAIT = 2;
  localparam int COMMAND_CYCLES = 3;
  localparam int COMMAND_ERROR = 4;
  localparam int COMMAND_NOTE = 5;
  localparam int COMMAND_STROBES = 6;
  localparam int COMMAND_DONE = 7;
  localparam int COMMAND_RESET = 8;

  import "DPI-C" function int regmap_start(
    input int bands,
    input int blocks,
    input int seed
  );
  import "DPI-C" function int regmap_next(
    output int first,
    output int second,
    output int third,
    output int fourth
  );
  import "DPI-C" function string regmap_text();
  import "DPI-C" function void regmap_reply(
    input int first,
    input int second,
    input int third
  );

  // One APB4 transfer, the wait states returned in waits
  task automatic apb(input int write, input int address, input int data, input int strobes,
                     output int value, output int error, output int waits);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write[0];
    paddr <= address[ADDR_W-1:0];
    pwdata <= write[0] ? data : $urandom;
    pstrb <= write[0] ? strobes[3:0] : 4'h0;
    pprot <= 3'($urandom_range(7));
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
      waits++;
      if (waits > TRANSFER_LIMIT) begin
        $fatal(1, "APB transfer to %05x took more than %0d cycles", address, TRANSFER_LIMIT);
      end
    end
    value = prdata;
    error = int'(pslverr);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Regular ticks with random codes, for the checks that need a running channel
  bit strobes_on = 1'b0;
  int slot = 0;

  always @(posedge clk) begin
    if (strobes_on && slot == 0) begin
      fe_strobe <= '1;
      fe_i <= (4 * NUM_BANDS)'($urandom);
      fe_q <= (4 * NUM_BANDS)'($urandom);
      slot <= 2;
    end else begin
      fe_strobe <= '0;
      slot <= slot == 0 ? 0 : slot - 1;
    end
  end

  // Serves the commands of the C side until it is done
  task automatic serve(output int transfers);
    int kind;
    int arguments[4];
    int value;
    int error;
    int waits;
    forever begin
      kind = regmap_next(arguments[0], arguments[1], arguments[2], arguments[3]);
      case (kind)
        COMMAND_APB: begin
          apb(arguments[0], arguments[1], arguments[2], arguments[3], value, error, waits);
          regmap_reply(value, error, waits);
        end
        COMMAND_WAIT: begin
          repeat (arguments[0]) @(posedge clk);
          regmap_reply(0, 0, 0);
        end
        COMMAND_CYCLES: regmap_reply(int'(cycle - reset_cycle), 0, 0);
        COMMAND_ERROR: begin
          errors++;
          $error("%s", regmap_text());
          regmap_reply(0, 0, 0);
        end
        COMMAND_NOTE: begin
          $display("%s", regmap_text());
          regmap_reply(0, 0, 0);
        end
        COMMAND_STROBES: begin
          strobes_on = arguments[0] != 0;
          regmap_reply(0, 0, 0);
        end
        COMMAND_RESET: begin
          hold_reset(arguments[0]);
          regmap_reply(0, 0, 0);
        end
        COMMAND_DONE: begin
          transfers = arguments[0];
          regmap_reply(0, 0, 0);
          return;
        end
        default: $fatal(1, "unknown command %0d from the register checks", kind);
      endcase
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int blocks;
    int transfers;

    blocks = 0;
    if ($test$plusargs("check_core")) begin
      blocks |= BLOCK_CORE;
    end
    if ($test$plusargs("check_hist")) begin
      blocks |= BLOCK_HIST;
    end
    if ($test$plusargs("check_acq")) begin
      blocks |= BLOCK_ACQ;
    end
    if ($test$plusargs("check_code")) begin
      blocks |= BLOCK_CODE;
    end
    if (blocks == 0) begin
      $fatal(1, "no block chosen: +check_core, +check_hist, +check_acq or +check_code");
    end

    // No strobes at all, so the sample count stays at zero
    hold_reset(RESET_CYCLES);

    if (regmap_start(NUM_BANDS, blocks, $urandom) != 0) begin
      $fatal(1, "the register checks did not start");
    end
    serve(transfers);
    $display("%0d transfers, %0d errors, %0d cycles", transfers, errors, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
