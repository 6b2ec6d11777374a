// =============================================================================
// tb_code_gen.sv : Gold generator against the reference code vectors
// =============================================================================

module tb_code_gen;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CODE_COUNT = 9;
  localparam string CODE_NAMES[CODE_COUNT] = '{
      "l1b",
      "l1c",
      "e5ai",
      "e5aq",
      "e5bi",
      "e5bq",
      "gps_ca_1",
      "e5a_len1",
      "e5a_len16383"
  };
  localparam int MIN_CHIPS = 64;
  localparam int MAX_CHIPS = 2 * CODE_LEN_MAX;
  localparam int RELOAD_CHECK_CHIPS = 40;
  localparam int unsigned CYCLE_LIMIT = 1_000_000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                  load = 1'b0;
  logic                  advance = 1'b0;
  logic [           3:0] stages = '0;
  logic [    CHIP_W-1:0] length = '0;
  logic [STAGES_MAX-1:0] taps1 = '0;
  logic [STAGES_MAX-1:0] init1 = '0;
  logic [STAGES_MAX-1:0] taps2 = '0;
  logic [STAGES_MAX-1:0] init2 = '0;
  logic                  chip;
  logic                  last;
  logic [    CHIP_W-1:0] index;

  // The chip index is internal to the generator
  assign index = u_gen.index;

  dwk_code_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load),
      .advance(advance),
      .stages (stages),
      .length (length),
      .taps1  (taps1),
      .init1  (init1),
      .taps2  (taps2),
      .init2  (init2),
      .chip   (chip),
      .last   (last)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  logic expected[MAX_CHIPS];
  int chip_count;

  task automatic read_vectors(input string folder, input string name);
    int    file;
    int    fields;
    int    value;
    string path;

    path = {folder, "/", name, ".cfg"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    fields = $fscanf(file, "%h %h %h %h %h %h", taps1, init1, taps2, init2, stages, length);
    $fclose(file);
    if (fields != 6) begin
      $fatal(1, "%s holds %0d fields, expected 6", path, fields);
    end

    path = {folder, "/", name, ".chips"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    chip_count = 0;
    while (chip_count < MAX_CHIPS && $fscanf(
        file, "%b", value
    ) == 1) begin
      expected[chip_count] = value[0];
      chip_count++;
    end
    $fclose(file);

    if (chip_count < 2 * int'(length) || chip_count < MIN_CHIPS) begin
      $fatal(1, "%s holds %0d chips, fewer than two periods of %0d", path, chip_count, length);
    end
  endtask

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  // Checks the chip, index and last flag of chip number `position`.
  function automatic void check_chip(input string name, input int position);
    int expected_index;
    expected_index = position % int'(length);
    if (chip !== expected[position]) begin
      fail($sformatf("%s: chip %0d is %b, expected %b", name, position, chip, expected[position]));
    end
    if (index !== CHIP_W'(expected_index)) begin
      fail($sformatf(
           "%s: chip %0d has index %0d, expected %0d", name, position, index, expected_index));
    end
    if (last !== (expected_index == int'(length) - 1)) begin
      fail($sformatf("%s: chip %0d last flag %b", name, position, last));
    end
  endfunction

  task automatic pulse_load();
    load <= 1'b1;
    @(posedge clk);
    load <= 1'b0;
    @(posedge clk);
    #1;
  endtask

  // Steps through `count` chips from chip 0 with random gaps of zero to two
  // cycles, as the window fill and the tracking rate both use.
  task automatic step_chips(input string name, input int count);
    for (int position = 0; position < count; position++) begin
      check_chip(name, position);
      advance <= 1'b1;
      @(posedge clk);
      advance <= 1'b0;
      repeat ($urandom_range(2)) @(posedge clk);
      #1;
    end
  endtask

  task automatic run_code(input string folder, input string name, input bit with_reset);
    int restart;
    int wrapped;
    read_vectors(folder, name);
    pulse_load();

    // Two full periods, which includes the reload at L - 1
    step_chips(name, chip_count);
    wrapped = chip_count % int'(length);
    if (index !== CHIP_W'(wrapped) || chip !== expected[wrapped]) begin
      fail($sformatf("%s: chip %b index %0d after two periods", name, chip, index));
    end

    // Load in mid-code
    restart = $urandom_range(int'(length) - 1);
    pulse_load();
    step_chips(name, restart < RELOAD_CHECK_CHIPS ? restart : RELOAD_CHECK_CHIPS);
    pulse_load();
    step_chips(name, RELOAD_CHECK_CHIPS);

    // Reset in mid-code clears the registers and the index
    if (with_reset) begin
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      #1;
      if (chip !== 1'b0 || index !== '0) begin
        fail($sformatf("%s: chip %b index %0d after reset", name, chip, index));
      end
      pulse_load();
      step_chips(name, RELOAD_CHECK_CHIPS);
    end

    $display("%s: %0d chips checked, %0d stages, length %0d", name, chip_count, stages, length);
  endtask

  initial begin
    string folder;
    if (!$value$plusargs("vectors=%s", folder) && !$value$plusargs("test_dir=%s", folder)) begin
      $fatal(1, "no vector folder, pass +vectors=FOLDER");
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    foreach (CODE_NAMES[code]) begin
      run_code(folder, CODE_NAMES[code], code == 0);
    end

    finish_test();
  end

endmodule
