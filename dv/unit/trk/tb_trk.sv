// =============================================================================
// tb_trk.sv : unit testbench of the tracking loops
// =============================================================================

module tb_trk #(
    parameter int NUM_BANDS = 2
);
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_CHANNELS = 12;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int PHASE_LIMIT = 40_000;
  localparam int UPDATE_LIMIT = 1_000;
  localparam int BUS_LIMIT = 32;
  localparam int QUIET_CYCLES = 300;
  localparam int RESET_CYCLES = 3;
  localparam int GRANT_PERCENT = 70;
  localparam int WRITE_GRANT_PERCENT = 60;
  localparam int COEFFICIENTS = 11;

  // Record types of the stimulus file
  localparam int REC_PHASE = 1;
  localparam int REC_DUMP = 2;
  localparam int REC_COMMIT = 3;
  localparam int REC_TORN = 4;
  localparam int REC_RACE = 5;
  localparam int REC_WRITE = 6;
  localparam int REC_STATUS = 7;
  localparam int REC_END = 8;
  localparam int REC_FINISH = 9;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  dwk_commit_if #(.NUM_BANDS(NUM_BANDS)) commit ();
  dwk_loop_if #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) loops ();
  dwk_bus_if #(.PORTS(1)) regs ();

  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss;
  logic overrun;

  dwk_trk #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .commit   (commit),
      .loops    (loops),
      .regs     (regs),
      .lock_loss(lock_loss),
      .overrun  (overrun)
  );

  // ===========================================================================
  // Phase data
  // ===========================================================================

  typedef logic [31:0] dump_t[DUMP_WORDS];

  typedef struct {
    int unsigned offset;
    int unsigned kind;
    int unsigned band;
    int unsigned channel;
    dump_t words;
    int unsigned mode;
    int unsigned result;
    logic [31:0] init_carrier;
    logic [31:0] loop_word;
    logic [31:0] coefficients[COEFFICIENTS];
  } event_t;

  typedef struct {
    int unsigned band;
    int unsigned channel;
    logic carrier_en;
    logic [31:0] carrier;
    logic code_en;
    logic [31:0] code;
    logic slew_en;
    logic [31:0] slew;
  } write_t;

  event_t events[$];
  write_t expected_writes[$];
  int unsigned phase_number = 0;
  int unsigned phase_stall = 0;
  int unsigned phase_reset_at = 0;
  int unsigned phase_cycle = 0;
  bit phase_active = 1'b0;

  bit torn_armed = 1'b0;
  int unsigned torn_band;
  int unsigned torn_channel;
  dump_t torn_words;
  bit race_armed = 1'b0;
  int unsigned race_band;
  int unsigned race_channel;
  dump_t race_words;

  bit expected_valid[NUM_BANDS][NUM_CHANNELS];
  logic [31:0] expected_window[NUM_BANDS][NUM_CHANNELS][4];
  bit expected_carrier_lock[NUM_BANDS][NUM_CHANNELS];
  bit expected_code_lock[NUM_BANDS][NUM_CHANNELS];
  int unsigned expected_overruns;
  int unsigned expected_taken[NUM_BANDS];
  logic [NUM_CHANNELS-1:0] expected_lock_loss[NUM_BANDS];

  // Observed in the phase
  int unsigned seen_overruns;
  int unsigned seen_taken[NUM_BANDS];
  int unsigned seen_lock_loss[NUM_BANDS][NUM_CHANNELS];
  int unsigned quiet_cycles;

  // Totals
  int unsigned total_writes = 0;
  int unsigned total_reads = 0;
  int unsigned total_window_reads = 0;
  int unsigned total_window_errors = 0;
  int unsigned total_updates = 0;
  int unsigned total_jumps = 0;
  int unsigned total_lock_losses = 0;
  int unsigned total_overruns = 0;
  int unsigned read_stalls = 0;
  int unsigned worst_update = 0;
  int unsigned worst_ack = 0;

  // ===========================================================================
  // Bands: requests, dump registers and dump read port
  // ===========================================================================

  dump_t dump_regs[NUM_BANDS][NUM_CHANNELS];
  bit commit_pending[NUM_BANDS];
  logic [NUM_BANDS-1:0] read_open = '0;
  logic [NUM_BANDS-1:0] write_open = '0;

  // The race read is held back for one cycle while its dump is replaced
  logic stalled;
  logic race_read;

  assign stalled = phase_active && phase_cycle < phase_stall;

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      race_read = race_armed && race_band == b && int'(loops.rd_channel) == race_channel &&
          int'(loops.rd_word) == DUMP_STATUS;
      loops.rd_gnt[b] = loops.rd_req[b] && read_open[b] && !stalled && !race_read;
      loops.wr_gnt[b] = loops.wr_req[b] && write_open[b];
    end
  end

  always @(posedge clk) begin
    loops.req_dump   <= '0;
    loops.req_commit <= '0;
    loops.rd_valid   <= '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      read_open[b]  <= $urandom_range(99) < GRANT_PERCENT;
      write_open[b] <= $urandom_range(99) < WRITE_GRANT_PERCENT;
    end

    if (phase_active) begin
      phase_cycle <= phase_cycle + 1;
    end

    if (rst_n) begin
      // Requests of the phase
      if (phase_active) begin
        foreach (events[e]) begin
          if (events[e].offset == phase_cycle) begin
            automatic int unsigned b = events[e].band;
            automatic int unsigned c = events[e].channel;
            if (events[e].kind == REC_DUMP) begin
              dump_regs[b][c] = events[e].words;
              loops.req_dump[b][c] <= 1'b1;
            end else begin
              if (commit_pending[b]) begin
                fail($sformatf("phase %0d: two commits of band %0d", phase_number, b));
              end
              commit_pending[b] = 1'b1;
              commit.mode[b] <= dwk_commit_mode_e'(events[e].mode);
              commit.result[b] <= dwk_commit_result_e'(events[e].result);
              commit.cfg[b].init_carrier <= events[e].init_carrier;
              commit.cfg[b].loop <= loop_cfg(events[e].loop_word, events[e].coefficients);
              loops.req_commit[b][c] <= 1'b1;
            end
          end
        end
      end

      // Dump reads, with a torn read and a race replacing the dump
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (loops.rd_req[b]) begin
          if (int'(loops.rd_word) >= DUMP_WORDS || int'(loops.rd_channel) >= NUM_CHANNELS) begin
            fail($sformatf(
                 "dump read of band %0d channel %0d word %0d",
                 b,
                 int'(loops.rd_channel),
                 int'(loops.rd_word)
                 ));
          end
          if (!loops.rd_gnt[b]) begin
            read_stalls++;
          end
        end
        if (loops.rd_req[b] && loops.rd_gnt[b]) begin
          loops.rd_valid[b] <= 1'b1;
          loops.rd_data[b]  <= dump_regs[b][int'(loops.rd_channel)][int'(loops.rd_word)];
          total_reads++;
          if (torn_armed && torn_band == b && int'(loops.rd_channel) == torn_channel &&
              int'(loops.rd_word) != DUMP_STATUS) begin
            dump_regs[b][torn_channel] = torn_words;
            loops.req_dump[b][torn_channel] <= 1'b1;
            torn_armed <= 1'b0;
          end
        end else if (race_armed && race_band == b && loops.rd_req[b] &&
                     int'(loops.rd_channel) == race_channel && int'(loops.rd_word) == DUMP_STATUS) begin
          dump_regs[b][race_channel] = race_words;
          loops.req_dump[b][race_channel] <= 1'b1;
          race_armed <= 1'b0;
        end
      end
    end else begin
      foreach (commit_pending[b]) begin
        commit_pending[b] = 1'b0;
      end
    end
  end

  function automatic dwk_loop_cfg_t loop_cfg(logic [31:0] loop_word,
                                             logic [31:0] coefficients[COEFFICIENTS]);
    dwk_loop_cfg_t cfg;
    cfg.carrier_open     = loop_word[0];
    cfg.code_open        = loop_word[1];
    cfg.costas           = loop_word[2];
    cfg.lock_shift       = loop_word[11:8];
    cfg.dll_scale        = loop_word[15:12];
    cfg.jump_count       = loop_word[23:16];
    cfg.pll_scale        = loop_word[27:24];
    cfg.fll_scale        = loop_word[31:28];
    cfg.pll1             = coefficients[0];
    cfg.pll2             = coefficients[1];
    cfg.pll3             = coefficients[2];
    cfg.fll1             = coefficients[3];
    cfg.fll2             = coefficients[4];
    cfg.dll1             = coefficients[5];
    cfg.dll2             = coefficients[6];
    cfg.carrier_lock_on  = coefficients[7];
    cfg.carrier_lock_off = coefficients[8];
    cfg.code_lock_on     = coefficients[9];
    cfg.code_lock_off    = coefficients[10];
    return cfg;
  endfunction

  // Unused commit fields stay at zero
  initial begin
    commit.req     = '0;
    commit.channel = '0;
    commit.applied = '0;
    commit.cfg     = '0;
    commit.mode    = {NUM_BANDS{COMMIT_UPDATE}};
    commit.result  = {NUM_BANDS{RESULT_APPLIED}};
    loops.rd_data  = '0;
  end

  // ===========================================================================
  // Pending words, commits taken, lock loss and overruns
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (loops.wr_req[b] && loops.wr_gnt[b]) begin
          check_write(b);
        end
        if (commit.taken[b]) begin
          if (!commit_pending[b]) begin
            fail($sformatf("phase %0d: band %0d taken without a commit", phase_number, b));
          end
          commit_pending[b] = 1'b0;
          seen_taken[b]++;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          seen_lock_loss[b][c] += lock_loss[b][c];
        end
      end
      seen_overruns += overrun;
      if ((|loops.rd_req) || (|loops.wr_req) || (|commit.taken)) begin
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
    end
  end

  task automatic check_write(int unsigned b);
    write_t expected;
    total_writes++;
    if (phase_reset_at != 0) begin
      return;
    end
    if (expected_writes.size() == 0) begin
      fail($sformatf(
           "phase %0d: unexpected write to band %0d channel %0d", phase_number, b, loops.wr_channel
           ));
      return;
    end
    expected = expected_writes.pop_front();
    if (expected.band != b || expected.channel != int'(loops.wr_channel) ||
        expected.carrier_en != loops.wr_carrier_en || expected.code_en != loops.wr_code_en ||
        expected.slew_en != loops.wr_slew_en ||
        (expected.carrier_en && expected.carrier != loops.wr_carrier) ||
        (expected.code_en && expected.code != loops.wr_code) ||
        (expected.slew_en && expected.slew[SLEW_W-1:0] != loops.wr_slew)) begin
      fail($sformatf(
           {
             "phase %0d: write band %0d channel %0d carrier %0b %h code %0b %h ",
             "slew %0b %h, expected band %0d channel %0d carrier %0b %h code %0b %h ",
             "slew %0b %h"
           },
           phase_number,
           b,
           loops.wr_channel,
           loops.wr_carrier_en,
           loops.wr_carrier,
           loops.wr_code_en,
           loops.wr_code,
           loops.wr_slew_en,
           loops.wr_slew,
           expected.band,
           expected.channel,
           expected.carrier_en,
           expected.carrier,
           expected.code_en,
           expected.code,
           expected.slew_en,
           expected.slew[SLEW_W-1:0]
           ));
    end
    total_jumps += loops.wr_slew_en;
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================

  bit background = 1'b0;
  bit bus_idle = 1'b1;

  initial begin
    regs.req   = '0;
    regs.write = 1'b0;
    regs.addr  = '0;
    regs.wdata = '0;
    regs.strb  = '0;
  end

  function automatic logic [APB_ADDR_W-1:0] window_address(int unsigned b, int unsigned c,
                                                           int unsigned word);
    int unsigned address;
    address = int'(ADDR_BAND) + b * int'(BAND_STRIDE) + int'(BAND_CHANNEL) + c * CHANNEL_STRIDE +
        int'(CHW_LOOP_STATUS) + 4 * word;
    return APB_ADDR_W'(address);
  endfunction

  // The request is held until ack, and reset drops nothing
  task automatic bus_access(logic [APB_ADDR_W-1:0] address, logic write, output logic [31:0] data,
                            output logic err);
    int unsigned waited = 0;
    regs.req[0] <= 1'b1;
    regs.write  <= write;
    regs.addr   <= address;
    regs.wdata  <= $urandom;
    regs.strb   <= 4'hF;
    do begin
      @(posedge clk);
      if (!rst_n && regs.ack[0]) begin
        fail("register bus ack during reset");
      end
      waited = rst_n ? waited + 1 : 0;
      if (waited > BUS_LIMIT + 1) begin
        fail($sformatf("register bus: no ack within %0d cycles at %h", BUS_LIMIT, address));
        break;
      end
    end while (!(rst_n && regs.ack[0]));
    worst_ack = (waited > worst_ack) ? waited : worst_ack;
    data = regs.rdata[0];
    err = regs.err[0];
    regs.req[0] <= 1'b0;
    @(posedge clk);
    if (regs.ack[0]) begin
      fail("register bus ack held for two cycles");
    end
  endtask

  // Random accesses, half of them outside the window
  initial begin
    logic [31:0] data;
    logic err;
    logic [APB_ADDR_W-1:0] address;
    logic write;
    bit mapped;
    int unsigned choice;

    forever begin
      @(posedge clk);
      if (background && rst_n) begin
        bus_idle = 1'b0;
        address = window_address($urandom_range(NUM_BANDS - 1), $urandom_range(NUM_CHANNELS - 1),
                                 $urandom_range(3));
        write = 1'b0;
        mapped = 1'b1;
        choice = $urandom_range(7);
        case (choice)
          0: begin
            address[15:14] = 2'($urandom_range(NUM_BANDS, 3));
            mapped = 1'b0;
          end
          1: begin
            address[9:6] = 4'($urandom_range(NUM_CHANNELS, 15));
            mapped = 1'b0;
          end
          2: begin
            address[5:2] = 4'($urandom_range(15));
            mapped = address[5:4] == 2'b10;
          end
          3: begin
            write  = 1'b1;
            mapped = 1'b0;
          end
          default: ;
        endcase
        bus_access(address, write, data, err);
        total_window_reads++;
        if (err != !mapped) begin
          fail($sformatf("register bus: err %0b at %h, write %0b", err, address, write));
        end
        if (err && data != '0) begin
          fail($sformatf("register bus: data %h with err at %h", data, address));
        end
        total_window_errors += err;
        bus_idle = 1'b1;
        repeat ($urandom_range(6)) @(posedge clk);
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  int fd;

  function automatic logic [31:0] next_value();
    logic [31:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "stimulus file ends early");
    end
    return value;
  endfunction

  function automatic dump_t next_dump();
    dump_t words;
    foreach (words[w]) begin
      words[w] = next_value();
    end
    return words;
  endfunction

  task automatic run_phase();
    int unsigned last_offset = 0;
    int unsigned waited = 0;
    foreach (events[e]) begin
      last_offset = (events[e].offset > last_offset) ? events[e].offset : last_offset;
    end

    seen_overruns = 0;
    seen_taken = '{default: 0};
    seen_lock_loss = '{default: '{default: 0}};
    quiet_cycles = 0;
    phase_cycle = 0;
    phase_active <= 1'b1;
    background = phase_reset_at == 0;

    // Requests, and a reset in the middle of the traffic
    wait (phase_cycle > last_offset && phase_cycle >= phase_stall);
    if (phase_reset_at != 0) begin
      wait (phase_cycle >= phase_reset_at);
      reset_in_traffic();
    end

    // Every expected write, commit and quiet loops
    while (expected_writes.size() != 0 || seen_taken != expected_taken ||
           quiet_cycles < QUIET_CYCLES) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_LIMIT) begin
        fail($sformatf(
             "phase %0d: %0d writes missing after %0d cycles",
             phase_number,
             expected_writes.size(),
             waited
             ));
        expected_writes.delete();
        break;
      end
    end
    background = 1'b0;
    wait (bus_idle);
    phase_active <= 1'b0;
    if (torn_armed || race_armed) begin
      fail($sformatf("phase %0d: injection not made", phase_number));
      torn_armed <= 1'b0;
      race_armed <= 1'b0;
    end
    check_phase();
  endtask

  // The window request is raised during reset and must wait for its end
  task automatic reset_in_traffic();
    logic [31:0] data;
    logic err;
    int unsigned b = $urandom_range(NUM_BANDS - 1);
    int unsigned c = $urandom_range(NUM_CHANNELS - 1);

    background = 1'b0;
    wait (bus_idle);
    rst_n <= 1'b0;
    fork
      begin
        repeat (RESET_CYCLES) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge clk);
        bus_access(window_address(b, c, 3), 1'b0, data, err);
        if (err || data != '0) begin
          fail($sformatf("first access after reset: data %h err %0b", data, err));
        end
      end
    join
    expected_writes.delete();
  endtask

  task automatic check_phase();
    logic [31:0] data;
    logic err;

    if (phase_reset_at == 0) begin
      if (seen_overruns != expected_overruns) begin
        fail($sformatf(
             "phase %0d: %0d overruns, expected %0d", phase_number, seen_overruns, expected_overruns
             ));
      end
      for (int b = 0; b < NUM_BANDS; b++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (seen_lock_loss[b][c] != int'(expected_lock_loss[b][c])) begin
            fail($sformatf(
                 "phase %0d: band %0d channel %0d lock losses %0d, expected %0d",
                 phase_number,
                 b,
                 c,
                 seen_lock_loss[b][c],
                 expected_lock_loss[b][c]
                 ));
          end
          total_lock_losses += seen_lock_loss[b][c];
        end
      end
      total_overruns += seen_overruns;
    end

    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loops.carrier_lock[b][c] != expected_carrier_lock[b][c] ||
            loops.code_lock[b][c] != expected_code_lock[b][c]) begin
          fail($sformatf(
               "phase %0d: band %0d channel %0d locks %0b %0b, expected %0b %0b",
               phase_number,
               b,
               c,
               loops.carrier_lock[b][c],
               loops.code_lock[b][c],
               expected_carrier_lock[b][c],
               expected_code_lock[b][c]
               ));
        end
        for (int word = 0; word < 4; word++) begin
          bus_access(window_address(b, c, word), 1'b0, data, err);
          if (word == 3 && expected_valid[b][c]) begin
            if (data[15:0] != expected_window[b][c][3][15:0]) begin
              fail($sformatf(
                   "phase %0d: band %0d channel %0d updates %0d, expected %0d",
                   phase_number,
                   b,
                   c,
                   data[15:0],
                   expected_window[b][c][3][15:0]
                   ));
            end
            if (data[15:0] != 0 && (data[31:16] == 0 || int'(data[31:16]) > UPDATE_LIMIT)) begin
              fail($sformatf(
                   "phase %0d: band %0d channel %0d update took %0d cycles",
                   phase_number,
                   b,
                   c,
                   data[31:16]
                   ));
            end
            worst_update = (int'(data[31:16]) > worst_update) ? int'(data[31:16]) : worst_update;
          end else if (err || data != expected_window[b][c][word]) begin
            fail($sformatf(
                 "phase %0d: band %0d channel %0d window word %0d %h err %0b, expected %h",
                 phase_number,
                 b,
                 c,
                 word,
                 data,
                 err,
                 expected_window[b][c][word]
                 ));
          end
        end
      end
    end
  endtask

  initial begin
    string path;
    logic [31:0] kind;
    logic [31:0] taken_value[MAX_BANDS];
    logic [31:0] loss_value[MAX_BANDS];
    int unsigned phases;

    phases = 0;
    if (!$value$plusargs("test_dir=%s", path)) begin
      $fatal(1, "+test_dir not given");
    end
    fd = $fopen({path, "/trk_stimulus.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/trk_stimulus.txt", path);
    end

    dump_regs = '{default: '0};
    commit_pending = '{default: 1'b0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    forever begin
      kind = next_value();
      case (kind)
        REC_PHASE: begin
          phase_stall = next_value();
          phase_reset_at = next_value();
          phase_number = next_value();
          events.delete();
          expected_writes.delete();
        end
        REC_DUMP, REC_COMMIT: begin
          event_t item;
          item.kind = kind;
          item.offset = next_value();
          item.band = next_value();
          item.channel = next_value();
          if (kind == REC_DUMP) begin
            item.words = next_dump();
          end else begin
            item.mode = next_value();
            item.result = next_value();
            item.init_carrier = next_value();
            item.loop_word = next_value();
            foreach (item.coefficients[i]) begin
              item.coefficients[i] = next_value();
            end
          end
          events.push_back(item);
        end
        REC_TORN: begin
          torn_band = next_value();
          torn_channel = next_value();
          torn_words = next_dump();
          torn_armed <= 1'b1;
        end
        REC_RACE: begin
          race_band = next_value();
          race_channel = next_value();
          race_words = next_dump();
          race_armed <= 1'b1;
        end
        REC_WRITE: begin
          write_t item;
          item.band = next_value();
          item.channel = next_value();
          item.carrier_en = next_value() != 0;
          item.carrier = next_value();
          item.code_en = next_value() != 0;
          item.code = next_value();
          item.slew_en = next_value() != 0;
          item.slew = next_value();
          expected_writes.push_back(item);
        end
        REC_STATUS: begin
          automatic int unsigned b = next_value();
          automatic int unsigned c = next_value();
          expected_valid[b][c] = next_value() != 0;
          for (int word = 0; word < 4; word++) begin
            expected_window[b][c][word] = next_value();
          end
          expected_carrier_lock[b][c] = next_value() != 0;
          expected_code_lock[b][c] = next_value() != 0;
          if (expected_valid[b][c]) begin
            total_updates += int'(expected_window[b][c][3][15:0]);
          end
        end
        REC_END: begin
          expected_overruns = next_value();
          for (int b = 0; b < MAX_BANDS; b++) begin
            taken_value[b] = next_value();
          end
          for (int b = 0; b < MAX_BANDS; b++) begin
            loss_value[b] = next_value();
          end
          for (int b = 0; b < NUM_BANDS; b++) begin
            expected_taken[b] = taken_value[b];
            expected_lock_loss[b] = NUM_CHANNELS'(loss_value[b]);
          end
          run_phase();
          phases++;
        end
        REC_FINISH: break;
        default: $fatal(1, "unknown record %0d", kind);
      endcase
    end

    $display("tb_trk summary after %0d cycles", cycle);
    $display("  phases: %0d", phases);
    $display("  pending-word writes: %0d", total_writes);
    $display("  dump word reads: %0d, stalled cycles %0d", total_reads, read_stalls);
    $display("  bump-jumps: %0d", total_jumps);
    $display("  lock losses: %0d", total_lock_losses);
    $display("  overruns: %0d", total_overruns);
    $display("  window accesses: %0d, refused %0d, slowest ack %0d cycles", total_window_reads,
             total_window_errors, worst_ack);
    $display("  worst update: %0d cycles", worst_update);
    if (phases < 40 || total_jumps == 0 || total_lock_losses == 0 || total_overruns < 2 ||
        total_window_errors == 0) begin
      fail("the stimulus missed a directed case");
    end
    finish_test();
  end

endmodule
