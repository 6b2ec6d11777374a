// =============================================================================
// tb_common.sv : testbench of the common wrappers
// =============================================================================

module tb_common;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned TRAFFIC_CYCLES = 40_000;
  localparam int unsigned CYCLE_LIMIT = 50_000;
  localparam int unsigned RESET_ODDS = 1_500;
  localparam int unsigned PHASE_CYCLES = 700;

  localparam int unsigned FIFO_COUNT = 3;
  localparam int unsigned FIFO_DEPTH[FIFO_COUNT] = '{2, 4, 5};
  localparam int unsigned FIFO_WIDTH = 16;

  localparam int unsigned RAM_1P_WORDS = 48;
  localparam int unsigned RAM_1P_WIDTH = 12;
  localparam int unsigned RAM_2P_WORDS = 32;
  localparam int unsigned RAM_2P_WIDTH = 9;

  localparam int unsigned SYNC_COUNT = 2;
  localparam int unsigned SYNC_STAGES[SYNC_COUNT] = '{2, 3};
  localparam logic SYNC_RESET_VALUE[SYNC_COUNT] = '{1'b0, 1'b1};

  localparam int unsigned TREE_COPIES = 3;
  localparam int unsigned TREE_VOTES = 3;
  localparam int unsigned UPSET_ODDS = 40;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  logic traffic_done = 1'b0;
  int unsigned resets = 0;

  // Mid-traffic resets
  // Each reset lasts one to four cycles and starts at a random cycle, so it
  // meets the FIFOs at every level.
  int unsigned reset_hold = 4;

  always @(posedge clk) begin
    if (reset_hold != 0) begin
      reset_hold <= reset_hold - 1;
      rst_n <= 1'b0;
    end else if (!traffic_done && $urandom_range(RESET_ODDS - 1) == 0) begin
      reset_hold <= $urandom_range(3);
      rst_n <= 1'b0;
      resets++;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // FIFOs
  // ===========================================================================

  for (genvar f = 0; f < FIFO_COUNT; f++) begin : g_fifo
    localparam int unsigned DEPTH = FIFO_DEPTH[f];
    localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);

    logic push_valid = 1'b0;
    logic push_ready;
    logic [FIFO_WIDTH-1:0] push_data = '0;
    logic pop_valid;
    logic pop_ready = 1'b0;
    logic [FIFO_WIDTH-1:0] pop_data;
    logic [LEVEL_WIDTH-1:0] level;

    dwk_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(FIFO_WIDTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .level     (level)
    );

    logic [FIFO_WIDTH-1:0] model[$];
    logic in_reset = 1'b1;
    int unsigned push_percent = 50;
    int unsigned pop_percent = 50;
    int unsigned pushes = 0;
    int unsigned full_stalls = 0;
    int unsigned empty_waits = 0;
    int unsigned first_pushes = 0;
    int unsigned busy_resets = 0;

    // Sampled values are those before the edge, and every drive is
    // nonblocking, so the checks never race the design.
    always @(posedge clk) begin
      logic push_fire;
      logic pop_fire;

      push_fire = push_valid && push_ready;
      pop_fire  = pop_valid && pop_ready;

      // Reset
      if (!rst_n) begin
        if (push_ready !== 1'b0 || pop_valid !== 1'b0) begin
          fail($sformatf("fifo %0d: handshake open in reset", f));
        end
        if (model.size() != 0 && !in_reset) begin
          busy_resets++;
        end
        model.delete();
        in_reset   <= 1'b1;

        // A push is offered throughout reset and must be taken in the
        // first cycle after it.
        push_valid <= 1'b1;
        push_data  <= FIFO_WIDTH'($urandom);
        pop_ready  <= 1'($urandom_range(1));
      end else begin
        in_reset <= 1'b0;

        // Flags and level
        if (level !== LEVEL_WIDTH'(model.size())) begin
          fail($sformatf("fifo %0d: level %0d, expected %0d", f, level, model.size()));
        end
        if (pop_valid !== (model.size() != 0)) begin
          fail($sformatf("fifo %0d: pop_valid %0b with %0d held", f, pop_valid, model.size()));
        end
        if (push_ready !== (model.size() < DEPTH)) begin
          fail($sformatf("fifo %0d: push_ready %0b with %0d held", f, push_ready, model.size()));
        end
        if (in_reset) begin
          if (!push_fire) begin
            fail($sformatf("fifo %0d: push refused in the first cycle after reset", f));
          end
          first_pushes++;
        end
        if (push_valid && !push_ready) begin
          full_stalls++;
        end
        if (pop_ready && !pop_valid) begin
          empty_waits++;
        end

        // Scoreboard
        if (pop_fire) begin
          if (pop_data !== model[0]) begin
            fail($sformatf("fifo %0d: popped %0h, expected %0h", f, pop_data, model[0]));
          end
          void'(model.pop_front());
        end
        if (push_fire) begin
          model.push_back(push_data);
          pushes++;
        end

        // Traffic
        // The offered word stays until it is taken.
        if (cycle % PHASE_CYCLES == 0) begin
          push_percent = 10 + 30 * $urandom_range(3);
          pop_percent  = 10 + 30 * $urandom_range(3);
        end
        if (!push_valid || push_fire) begin
          push_valid <= !traffic_done && $urandom_range(99) < push_percent;
          push_data  <= FIFO_WIDTH'($urandom);
        end
        pop_ready <= $urandom_range(99) < pop_percent;
      end
    end
  end

  // ===========================================================================
  // Single-port RAM
  // ===========================================================================

  localparam int unsigned RAM_1P_ADDR_WIDTH = $clog2(RAM_1P_WORDS);

  logic ram_1p_en = 1'b0;
  logic ram_1p_we = 1'b0;
  logic [RAM_1P_ADDR_WIDTH-1:0] ram_1p_addr = '0;
  logic [RAM_1P_WIDTH-1:0] ram_1p_wdata = '0;
  logic [RAM_1P_WIDTH-1:0] ram_1p_rdata;

  dwk_ram_1p #(
      .WORDS(RAM_1P_WORDS),
      .WIDTH(RAM_1P_WIDTH)
  ) u_ram_1p (
      .clk  (clk),
      .en   (ram_1p_en),
      .we   (ram_1p_we),
      .addr (ram_1p_addr),
      .wdata(ram_1p_wdata),
      .rdata(ram_1p_rdata)
  );

  logic [RAM_1P_WIDTH-1:0] ram_1p_model[RAM_1P_WORDS];
  bit ram_1p_written[RAM_1P_WORDS];
  logic [RAM_1P_WIDTH-1:0] ram_1p_expected;
  bit ram_1p_expected_known = 1'b0;
  int unsigned ram_1p_reads = 0;
  int unsigned ram_1p_held = 0;

  // rdata is checked against the last read, also across writes, idle
  // cycles and resets, which leave it unchanged.
  always @(posedge clk) begin
    if (ram_1p_expected_known && ram_1p_rdata !== ram_1p_expected) begin
      fail($sformatf("ram_1p: read %0h, expected %0h", ram_1p_rdata, ram_1p_expected));
    end
    if (ram_1p_expected_known && !(ram_1p_en && !ram_1p_we)) begin
      ram_1p_held++;
    end

    if (ram_1p_en && ram_1p_we) begin
      ram_1p_model[ram_1p_addr]   = ram_1p_wdata;
      ram_1p_written[ram_1p_addr] = 1'b1;
    end else if (ram_1p_en) begin
      ram_1p_expected = ram_1p_model[ram_1p_addr];
      ram_1p_expected_known = ram_1p_written[ram_1p_addr];
      ram_1p_reads += int'(ram_1p_written[ram_1p_addr]);
    end

    ram_1p_en <= $urandom_range(99) < 70;
    ram_1p_we <= $urandom_range(1);
    ram_1p_addr <= RAM_1P_ADDR_WIDTH'($urandom_range(RAM_1P_WORDS - 1));
    ram_1p_wdata <= RAM_1P_WIDTH'($urandom);
  end

  // ===========================================================================
  // Two-port RAM
  // ===========================================================================

  localparam int unsigned RAM_2P_ADDR_WIDTH = $clog2(RAM_2P_WORDS);

  logic ram_2p_write_en = 1'b0;
  logic [RAM_2P_ADDR_WIDTH-1:0] ram_2p_write_addr = '0;
  logic [RAM_2P_WIDTH-1:0] ram_2p_write_data = '0;
  logic ram_2p_read_en = 1'b0;
  logic [RAM_2P_ADDR_WIDTH-1:0] ram_2p_read_addr = '0;
  logic [RAM_2P_WIDTH-1:0] ram_2p_read_data;

  dwk_ram_2p #(
      .WORDS(RAM_2P_WORDS),
      .WIDTH(RAM_2P_WIDTH)
  ) u_ram_2p (
      .clk       (clk),
      .write_en  (ram_2p_write_en),
      .write_addr(ram_2p_write_addr),
      .write_data(ram_2p_write_data),
      .read_en   (ram_2p_read_en),
      .read_addr (ram_2p_read_addr),
      .read_data (ram_2p_read_data)
  );

  logic [RAM_2P_WIDTH-1:0] ram_2p_model[RAM_2P_WORDS];
  bit ram_2p_written[RAM_2P_WORDS];
  logic [RAM_2P_WIDTH-1:0] ram_2p_expected;
  bit ram_2p_expected_known = 1'b0;
  int unsigned ram_2p_reads = 0;
  int unsigned ram_2p_collisions = 0;

  // A read that meets a write of its address returns the old word, so the
  // expected word is taken before the model is written.
  always @(posedge clk) begin
    logic [RAM_2P_ADDR_WIDTH-1:0] next_write_addr;

    if (ram_2p_expected_known && ram_2p_read_data !== ram_2p_expected) begin
      fail($sformatf("ram_2p: read %0h, expected %0h", ram_2p_read_data, ram_2p_expected));
    end

    if (ram_2p_read_en) begin
      ram_2p_expected = ram_2p_model[ram_2p_read_addr];
      ram_2p_expected_known = ram_2p_written[ram_2p_read_addr];
      ram_2p_reads += int'(ram_2p_written[ram_2p_read_addr]);
      if (ram_2p_write_en && ram_2p_write_addr == ram_2p_read_addr && ram_2p_expected_known) begin
        ram_2p_collisions++;
      end
    end
    if (ram_2p_write_en) begin
      ram_2p_model[ram_2p_write_addr]   = ram_2p_write_data;
      ram_2p_written[ram_2p_write_addr] = 1'b1;
    end

    next_write_addr = RAM_2P_ADDR_WIDTH'($urandom_range(RAM_2P_WORDS - 1));
    ram_2p_write_en <= $urandom_range(99) < 60;
    ram_2p_write_addr <= next_write_addr;
    ram_2p_write_data <= RAM_2P_WIDTH'($urandom);
    ram_2p_read_en <= $urandom_range(99) < 60;
    if ($urandom_range(99) < 20) begin
      ram_2p_read_addr <= next_write_addr;
    end else begin
      ram_2p_read_addr <= RAM_2P_ADDR_WIDTH'($urandom_range(RAM_2P_WORDS - 1));
    end
  end

  // ===========================================================================
  // Synchronizers
  // ===========================================================================

  for (genvar s = 0; s < SYNC_COUNT; s++) begin : g_sync
    localparam int unsigned STAGES = SYNC_STAGES[s];
    localparam logic RESET_VALUE = SYNC_RESET_VALUE[s];

    logic async_in = 1'b0;
    logic sync_out;

    dwk_sync #(
        .STAGES     (STAGES),
        .RESET_VALUE(RESET_VALUE)
    ) u_sync (
        .clk     (clk),
        .rst_n   (rst_n),
        .async_in(async_in),
        .sync_out(sync_out)
    );

    // Input edges fall between clock edges and last one to six cycles.
    initial begin
      forever begin
        @(posedge clk);
        #(0.5 + $urandom_range(8));
        async_in = $urandom_range(1);
        repeat ($urandom_range(5)) @(posedge clk);
      end
    end

    logic [STAGES-1:0] history = '0;
    bit history_valid = 1'b0;
    int unsigned toggles = 0;
    logic last_out = RESET_VALUE;

    always @(posedge clk) begin
      if (history_valid && sync_out !== history[STAGES-1]) begin
        fail($sformatf("sync %0d: output %0b, expected %0b", s, sync_out, history[STAGES-1]));
      end
      if (history_valid && sync_out != last_out) begin
        toggles++;
      end
      last_out <= sync_out;

      if (!rst_n) begin
        history <= {STAGES{RESET_VALUE}};
        history_valid <= 1'b1;
      end else begin
        history <= {history[STAGES-2:0], async_in};
      end
    end
  end

  // ===========================================================================
  // Reset tree
  // ===========================================================================
  // Every output must be rst_n of two edges before. An upset inverts one
  // register of a stage for the rest of a cycle, which the vote must hide.
  // The force is released before the next edge, so the register still loads
  // at that edge.
  logic [TREE_COPIES-1:0] tree_rst_n;
  logic [            1:0] rst_history;
  int unsigned            tree_checks = 0;
  int unsigned            tree_upsets = 0;

  dwk_reset_tree #(
      .COPIES(TREE_COPIES)
  ) u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(tree_rst_n)
  );

  always @(posedge clk) begin
    if (cycle >= 2) begin
      tree_checks++;
      if (tree_rst_n !== {TREE_COPIES{rst_history[1]}}) begin
        fail($sformatf("reset tree: copies %b, expected rst_n %0b of two edges before",
                       tree_rst_n, rst_history[1]));
      end
    end
    rst_history <= {rst_history[0], rst_n};
  end

  task automatic upset_root(int unsigned vote);
    logic [TREE_VOTES-1:0] flipped;
    flipped = u_tree.root_votes;
    flipped[vote] = !flipped[vote];
    force u_tree.root_votes = flipped;
    @(negedge clk);
    release u_tree.root_votes;
  endtask

  task automatic upset_copy(int unsigned copy, int unsigned vote);
    logic [TREE_VOTES-1:0] flipped;
    case (copy)
      0: flipped = u_tree.g_copy[0].copy_votes;
      1: flipped = u_tree.g_copy[1].copy_votes;
      default: flipped = u_tree.g_copy[2].copy_votes;
    endcase
    flipped[vote] = !flipped[vote];
    case (copy)
      0: force u_tree.g_copy[0].copy_votes = flipped;
      1: force u_tree.g_copy[1].copy_votes = flipped;
      default: force u_tree.g_copy[2].copy_votes = flipped;
    endcase
    @(negedge clk);
    case (copy)
      0: release u_tree.g_copy[0].copy_votes;
      1: release u_tree.g_copy[1].copy_votes;
      default: release u_tree.g_copy[2].copy_votes;
    endcase
  endtask

  // Upsets land just after an edge, on one register at a time
  initial begin
    repeat (4) @(posedge clk);
    while (!traffic_done) begin
      @(posedge clk);
      #1;
      if ($urandom_range(UPSET_ODDS - 1) == 0) begin
        tree_upsets++;
        if ($urandom_range(1) == 0) begin
          upset_root($urandom_range(TREE_VOTES - 1));
        end else begin
          upset_copy($urandom_range(TREE_COPIES - 1), $urandom_range(TREE_VOTES - 1));
        end
      end
    end
  end

  // ===========================================================================
  // Run and summary
  // ===========================================================================

  function automatic void require(string name, int unsigned count, int unsigned least);
    $display("  %0s: %0d", name, count);
    if (count < least) begin
      fail($sformatf("%s: %0d, expected at least %0d", name, count, least));
    end
  endfunction

  initial begin
    wait (cycle == TRAFFIC_CYCLES);
    traffic_done = 1'b1;
    repeat (16) @(posedge clk);

    $display("tb_common summary after %0d cycles", cycle);
    require("resets", resets, 10);
    require("fifo 0 pushes", g_fifo[0].pushes, 5_000);
    require("fifo 0 full stalls", g_fifo[0].full_stalls, 500);
    require("fifo 0 empty waits", g_fifo[0].empty_waits, 500);
    require("fifo 0 first pushes", g_fifo[0].first_pushes, 10);
    require("fifo 0 busy resets", g_fifo[0].busy_resets, 3);
    require("fifo 1 pushes", g_fifo[1].pushes, 5_000);
    require("fifo 1 full stalls", g_fifo[1].full_stalls, 500);
    require("fifo 1 empty waits", g_fifo[1].empty_waits, 500);
    require("fifo 1 first pushes", g_fifo[1].first_pushes, 10);
    require("fifo 1 busy resets", g_fifo[1].busy_resets, 3);
    require("fifo 2 pushes", g_fifo[2].pushes, 5_000);
    require("fifo 2 full stalls", g_fifo[2].full_stalls, 500);
    require("fifo 2 empty waits", g_fifo[2].empty_waits, 500);
    require("fifo 2 first pushes", g_fifo[2].first_pushes, 10);
    require("fifo 2 busy resets", g_fifo[2].busy_resets, 3);
    require("ram_1p checked reads", ram_1p_reads, 5_000);
    require("ram_1p held cycles", ram_1p_held, 5_000);
    require("ram_2p checked reads", ram_2p_reads, 5_000);
    require("ram_2p collisions", ram_2p_collisions, 500);
    require("sync 0 toggles", g_sync[0].toggles, 1_000);
    require("sync 1 toggles", g_sync[1].toggles, 1_000);
    require("reset tree checks", tree_checks, 30_000);
    require("reset tree upsets", tree_upsets, 300);

    finish_test();
  end

endmodule
