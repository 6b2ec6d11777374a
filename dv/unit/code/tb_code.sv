// =============================================================================
// tb_code.sv : code unit against the sample cases of code_cases.py
// =============================================================================

module tb_code;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_CHANNELS = 12;
  localparam int FIELDS = 27;
  localparam int GAP_MIN = 3;
  localparam int GAP_MAX = 5;
  localparam int unsigned CYCLES_PER_SAMPLE = 6;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  // Code SRAM registers of band 0
  localparam logic [APB_ADDR_W-1:0] CTRL = ADDR_CODE_CTRL;
  localparam logic [APB_ADDR_W-1:0] WINDOW = ADDR_CODE_RAM;

  // Check modes and actions of a sample line
  localparam int NO_CHECK = 0;
  localparam int CHECK_RUN = 1;
  localparam int CHECK_QUIET = 2;
  localparam int ARM = 1;
  localparam int START = 2;

  // Fields of a sample line
  localparam int F_SAMPLE = 0;
  localparam int F_RESET = 1;
  localparam int F_CHANNEL = 2;
  localparam int F_MODE = 3;
  localparam int F_ACTION = 4;
  localparam int F_ASSIGNMENT = 5;
  localparam int F_ADVANCE = 6;
  localparam int F_FRACTION = 7;
  localparam int F_PILOT_WEIGHTS = 8;
  localparam int F_DATA_WEIGHTS = 11;
  localparam int F_EARLY = 14;
  localparam int F_VERY_EARLY = 15;
  localparam int F_BOUNDARY = 16;
  localparam int F_PILOT_CHIP = 17;
  localparam int F_DATA_CHIP = 18;
  localparam int F_PILOT_EPOCH = 19;
  localparam int F_DATA_EPOCH = 20;
  localparam int F_REPLICA = 21;

  `include "tb_code_harness.svh"

  // ===========================================================================
  // Case files
  // ===========================================================================

  dwk_gen_cfg_t pilot_codes[$];
  dwk_gen_cfg_t data_codes[$];
  longint field[NUM_CHANNELS][FIELDS];
  int sample_file;
  int sample_count;
  int channels;
  logic [CODE_ADDR_W-1:0] image_addr[$];
  logic [CODE_WORD_W-1:0] image_word[$];

  // Fields are read into plain variables first, because Verilator cannot
  // scan into a member of a packed struct wider than 64 bits.
  function automatic dwk_gen_cfg_t read_generator(input int file);
    dwk_gen_cfg_t code;
    int count;
    logic [3:0] stages;
    logic [CHIP_W-1:0] length;
    logic [STAGES_MAX-1:0] taps1;
    logic [STAGES_MAX-1:0] init1;
    logic [STAGES_MAX-1:0] taps2;
    logic [STAGES_MAX-1:0] init2;
    logic [SEC_W-1:0] sec_length;
    logic [SEC_W-1:0] sec_start;
    logic [SEC_MAX-1:0] sec_bits;
    logic memory;
    logic [CODE_BASE_W-1:0] base;
    count = $fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h %h",
        stages,
        length,
        taps1,
        init1,
        taps2,
        init2,
        sec_length,
        sec_start,
        sec_bits,
        memory,
        base
    );
    if (count != 11) begin
      $fatal(1, "code case file: generator with %0d fields", count);
    end

    code = '0;
    code.stages = stages;
    code.length = length;
    code.taps1 = taps1;
    code.init1 = init1;
    code.taps2 = taps2;
    code.init2 = init2;
    code.sec_length = sec_length;
    code.sec_start = sec_start;
    code.sec_bits = sec_bits;
    code.memory = memory;
    code.base = base;
    return code;
  endfunction

  task automatic read_codes(input string folder);
    int file;
    int count;
    file = $fopen({folder, "/code_cfg.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/code_cfg.txt", folder);
    end
    if ($fscanf(file, "%d", count) != 1) begin
      $fatal(1, "code_cfg.txt has no count");
    end
    for (int assignment = 0; assignment < count; assignment++) begin
      pilot_codes.push_back(read_generator(file));
      data_codes.push_back(read_generator(file));
    end
    $fclose(file);
  endtask

  task automatic read_image(input string folder);
    int file;
    int count;
    logic [CODE_ADDR_W-1:0] address;
    logic [CODE_WORD_W-1:0] value;
    file = $fopen({folder, "/code_memory.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/code_memory.txt", folder);
    end
    if ($fscanf(file, "%d", count) != 1) begin
      $fatal(1, "code_memory.txt has no count");
    end
    for (int index = 0; index < count; index++) begin
      if ($fscanf(file, "%h %h", address, value) != 2) begin
        $fatal(1, "code_memory.txt ends at word %0d", index);
      end
      image_addr.push_back(address);
      image_word.push_back(value);
    end
    $fclose(file);
  endtask

  task automatic open_samples(input string folder);
    int fields;
    sample_file = $fopen({folder, "/code_samples.txt"}, "r");
    if (sample_file == 0) begin
      $fatal(1, "cannot open %s/code_samples.txt", folder);
    end
    fields = $fscanf(sample_file, "%d %d", channels, sample_count);
    if (fields != 2 || channels < 1 || channels > NUM_CHANNELS) begin
      $fatal(1, "code_samples.txt is not for 1 to %0d channels", NUM_CHANNELS);
    end
    cycle_limit = CYCLE_LIMIT + CYCLES_PER_SAMPLE * sample_count;
  endtask

  task automatic read_sample(input int sample);
    for (int channel = 0; channel < channels; channel++) begin
      for (int index = 0; index < FIELDS; index++) begin
        if ($fscanf(sample_file, "%d", field[channel][index]) != 1) begin
          $fatal(1, "code_samples.txt ends in sample %0d", sample);
        end
      end
      if (field[channel][F_SAMPLE] != sample || field[channel][F_CHANNEL] != channel) begin
        $fatal(1, "code_samples.txt out of order at sample %0d", sample);
      end
    end
  endtask

  // ===========================================================================
  // Code SRAM
  // ===========================================================================

  int unsigned scrub_interval = 0;
  int unsigned fixed_gap = 0;
  int unsigned flip_gap = 0;
  int unsigned flips = 0;
  int unsigned scrub_meetings = 0;
  bit image_loaded = 1'b0;

  task automatic bus_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata);
    logic [APB_DATA_W-1:0] rdata;
    logic err;
    bus(1'b1, addr, wdata, 4'hF, rdata, err);
    if (err) begin
      fail($sformatf("write of 0x%05x refused", addr));
    end
  endtask

  task automatic bus_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata);
    logic err;
    bus(1'b0, addr, '0, 4'h0, rdata, err);
    if (err) begin
      fail($sformatf("read of 0x%05x refused", addr));
    end
  endtask

  // Waits for the clear, writes the words of the memory codes and sets the
  // scrubber
  task automatic load_image();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    image_loaded = 1'b0;
    do begin
      bus_read(CTRL + APB_ADDR_W'(CODE_STATUS), status);
    end while (status[0] !== 1'b1);
    for (int index = 0; index < image_addr.size(); index++) begin
      bus_write(WINDOW + APB_ADDR_W'(8 * image_addr[index]), image_word[index][31:0]);
      bus_write(WINDOW + APB_ADDR_W'(8 * image_addr[index] + 4), image_word[index][63:32]);
    end
    for (int index = 0; index < image_addr.size(); index += 97) begin
      bus_read(WINDOW + APB_ADDR_W'(8 * image_addr[index]), low);
      bus_read(WINDOW + APB_ADDR_W'(8 * image_addr[index] + 4), high);
      if ({high, low} !== image_word[index]) begin
        fail($sformatf(
             "word %0d read back %016x, written %016x",
             image_addr[index],
             {
               high, low
             },
             image_word[index]
             ));
      end
      if (u_code.u_sram.u_array.g_flops.memory[image_addr[index]] !== stored(
              image_word[index]
          )) begin
        fail($sformatf("word %0d stored with wrong check bits", image_addr[index]));
      end
    end
    if (scrub_interval != 0) begin
      bus_write(CTRL + APB_ADDR_W'(CODE_SCRUB), scrub_interval);
    end
    flips = 0;
    image_loaded = 1'b1;
  endtask

  // Single-bit flips into clean words of the memory codes, between edges
  always @(negedge clk) begin
    int index;
    logic [STORED_W-1:0] word;
    if (rst_n && image_loaded && flip_gap != 0 && image_addr.size() != 0 && $urandom_range(
            flip_gap - 1
        ) == 0) begin
      index = $urandom_range(image_addr.size() - 1);
      word  = u_code.u_sram.u_array.g_flops.memory[image_addr[index]];
      if (word === stored(image_word[index])) begin
        word[$urandom_range(STORED_W-1)] ^= 1'b1;
        u_code.u_sram.u_array.g_flops.memory[image_addr[index]] = word;
        flips++;
      end
    end
  end

  // Scrub reads that wait behind a generator read of the same word
  always @(posedge clk) begin
    if (rst_n && u_code.u_sram.scrub_req) begin
      for (int generator = 0; generator < 2 * NUM_CHANNELS; generator++) begin
        if (u_code.u_sram.gen_grant[generator]
            && u_code.u_sram.gen_addr[generator] == u_code.u_sram.scrub_addr) begin
          scrub_meetings++;
        end
      end
    end
  end

  // Words still in flight when their generator was armed again
  int unsigned stale_words = 0;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_stale
    always @(posedge clk) begin
      if (rst_n) begin
        stale_words += int'(u_code.g_channel[channel].u_chan.u_pilot.u_mem.flight_stale
                            && u_code.g_channel[channel].u_chan.u_pilot.u_mem.fetch_valid);
        stale_words += int'(u_code.g_channel[channel].u_chan.u_data.u_mem.flight_stale
                            && u_code.g_channel[channel].u_chan.u_data.u_mem.fetch_valid);
      end
    end
  end

  // End of run: a full scrub pass, then every word clean and the counts
  task automatic final_checks();
    logic [APB_DATA_W-1:0] value;
    int unsigned repaired_wait;
    if (scrub_interval != 0) begin
      flip_gap = 0;
      repaired_wait = (scrub_interval + 4) * CODE_WORDS + 100;
      cycle_limit += repaired_wait;
      repeat (repaired_wait) @(posedge clk);
      for (int index = 0; index < image_addr.size(); index++) begin
        if (u_code.u_sram.u_array.g_flops.memory[image_addr[index]] !== stored(
                image_word[index]
            )) begin
          fail($sformatf("word %0d not repaired by the scrubber", image_addr[index]));
        end
      end
    end
    bus_read(CTRL + APB_ADDR_W'(CODE_UNDERRUN), value);
    if (value != 0) begin
      fail($sformatf("CODE_UNDERRUN reads 0x%06x", value));
    end
    bus_read(CTRL + APB_ADDR_W'(CODE_ECC_DOUBLE), value);
    if (value != 0) begin
      fail($sformatf("CODE_ECC_DOUBLE counted %0d", value));
    end
    bus_read(CTRL + APB_ADDR_W'(CODE_ECC_SINGLE), value);
    if (value < flips) begin
      fail($sformatf("CODE_ECC_SINGLE counted %0d for %0d flips", value, flips));
    end
    $display("%0d single-bit flips, %0d corrected reads, %0d scrub reads behind a generator",
             flips, value, scrub_meetings);
    $display("%0d words discarded after a new arm", stale_words);
    if (flip_gap != 0 && flips == 0) begin
      fail("no bit was flipped");
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Chip indices and epochs of a sample are expected from cycle k+1 and its
  // replicas from cycle k+2, each until the next sample's values take over.
  // Both are compared in every cycle in between.
  int          index_mode           [NUM_CHANNELS];
  int          replica_mode         [NUM_CHANNELS];
  longint      expected_index       [NUM_CHANNELS] [   4];
  longint      expected_replica     [NUM_CHANNELS] [TAPS];
  int          sample_of_index      [NUM_CHANNELS];
  int          sample_of_replica    [NUM_CHANNELS];

  int unsigned run_checks = 0;
  int unsigned quiet_checks = 0;
  int unsigned pilot_epochs = 0;
  int unsigned data_epochs = 0;
  int unsigned arms = 0;
  int unsigned starts = 0;
  int unsigned nonzero_replicas = 0;

  initial begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      index_mode[channel]   = NO_CHECK;
      replica_mode[channel] = NO_CHECK;
    end
  end

  function automatic void check_indices(input int channel);
    string where;
    where = $sformatf("sample %0d channel %0d", sample_of_index[channel], channel);
    if (chan.pilot_chip[channel] !== CHIP_W'(expected_index[channel][0])) begin
      fail($sformatf(
           "%s: pilot chip %0d, expected %0d",
           where,
           chan.pilot_chip[channel],
           expected_index[channel][0]
           ));
    end
    if (chan.data_chip[channel] !== CHIP_W'(expected_index[channel][1])) begin
      fail($sformatf(
           "%s: data chip %0d, expected %0d",
           where,
           chan.data_chip[channel],
           expected_index[channel][1]
           ));
    end
    if (chan.pilot_epoch[channel] !== 1'(expected_index[channel][2])) begin
      fail($sformatf("%s: pilot epoch %b", where, chan.pilot_epoch[channel]));
    end
    if (chan.data_epoch[channel] !== 1'(expected_index[channel][3])) begin
      fail($sformatf("%s: data epoch %b", where, chan.data_epoch[channel]));
    end
  endfunction

  function automatic void check_replicas(input int channel);
    logic signed [REPLICA_W-1:0] value;
    string where;
    where = $sformatf("sample %0d channel %0d", sample_of_replica[channel], channel);
    for (int tap = 0; tap < TAPS; tap++) begin
      value = $signed(chan.replica[channel][tap]);
      if ($isunknown(value) || longint'(value) != expected_replica[channel][tap]) begin
        fail($sformatf(
             "%s: tap %0d replica %0d, expected %0d",
             where,
             tap,
             value,
             expected_replica[channel][tap]
             ));
      end
    end
  endfunction

  // Outside RUN every output rests at zero
  function automatic void check_quiet(input int channel);
    if (chan.replica[channel] !== '0 || chan.pilot_epoch[channel] !== 1'b0
        || chan.data_epoch[channel] !== 1'b0 || chan.pilot_chip[channel] !== '0
        || chan.data_chip[channel] !== '0) begin
      fail($sformatf(
           "sample %0d channel %0d: outputs not at rest outside RUN",
           sample_of_replica[channel],
           channel
           ));
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (index_mode[channel] == CHECK_RUN) begin
          check_indices(channel);
        end
        if (replica_mode[channel] == CHECK_RUN) begin
          check_replicas(channel);
          run_checks++;
        end else if (replica_mode[channel] == CHECK_QUIET) begin
          check_quiet(channel);
          quiet_checks++;
        end
      end
    end
  end

  // ===========================================================================
  // Sample sequence
  // ===========================================================================

  // A sample writes the channel inputs one channel at a time, in a loop, and
  // only some of such writes from a task take effect in Verilator. The task
  // writes copies instead, and a process of its own passes them on.
  logic          [NUM_CHANNELS-1:0]             arm_drive = '0;
  logic          [NUM_CHANNELS-1:0]             start_drive = '0;
  logic          [NUM_CHANNELS-1:0]             boundary_drive = '0;
  logic          [NUM_CHANNELS-1:0]             running_drive = '0;
  logic          [NUM_CHANNELS-1:0]             chip_advance_drive = '0;
  logic          [NUM_CHANNELS-1:0][FRAC_W-1:0] code_frac_drive = '0;
  dwk_chan_cfg_t [NUM_CHANNELS-1:0]             cfg_drive = '0;

  always @(arm_drive, start_drive, boundary_drive, running_drive, chip_advance_drive,
           code_frac_drive, cfg_drive) begin
    chan.arm          <= arm_drive;
    chan.start        <= start_drive;
    chan.boundary     <= boundary_drive;
    chan.running      <= running_drive;
    chan.chip_advance <= chip_advance_drive;
    chan.code_frac    <= code_frac_drive;
    chan.cfg          <= cfg_drive;
  end

  // One sample: tick in cycle k, NCO fraction and arms from edge k+1, running
  // fields from edge k+2.
  task automatic run_sample(input int sample);
    int gap;

    if (field[0][F_RESET] != 0) begin
      for (int channel = 0; channel < channels; channel++) begin
        index_mode[channel]   = NO_CHECK;
        replica_mode[channel] = NO_CHECK;
      end
      rst_n <= 1'b0;
      running_drive = '0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      load_image();
    end

    // Cycle k
    time_bus.tick  <= 1'b1;
    time_bus.t_now <= TIME_W'(sample);
    for (int channel = 0; channel < channels; channel++) begin
      chip_advance_drive[channel] = 1'(field[channel][F_ADVANCE]);
      start_drive[channel]        = (field[channel][F_ACTION] == START);
      starts += int'(field[channel][F_ACTION] == START);
    end
    @(posedge clk);

    // Cycle k+1
    time_bus.tick <= 1'b0;
    start_drive        = '0;
    chip_advance_drive = NUM_CHANNELS'($urandom);
    for (int channel = 0; channel < channels; channel++) begin
      int assignment;
      assignment = int'(field[channel][F_ASSIGNMENT]);
      code_frac_drive[channel]  = FRAC_W'(field[channel][F_FRACTION]);
      boundary_drive[channel]   = 1'(field[channel][F_BOUNDARY]);
      running_drive[channel]    = (field[channel][F_MODE] == CHECK_RUN);
      if (field[channel][F_ACTION] == ARM) begin
        arm_drive[channel] = 1'b1;
        cfg_drive[channel].pilot = pilot_codes[assignment];
        cfg_drive[channel].data = data_codes[assignment];
        arms++;
      end

      index_mode[channel] = (field[channel][F_MODE] == CHECK_RUN) ? CHECK_RUN : NO_CHECK;
      sample_of_index[channel] = sample;
      for (int index = 0; index < 4; index++) begin
        expected_index[channel][index] = field[channel][F_PILOT_CHIP+index];
      end
      if (field[channel][F_MODE] == CHECK_RUN) begin
        pilot_epochs += int'(field[channel][F_PILOT_EPOCH] != 0);
        data_epochs += int'(field[channel][F_DATA_EPOCH] != 0);
      end
    end
    @(posedge clk);

    // Cycle k+2
    arm_drive      = '0;
    boundary_drive = '0;
    for (int channel = 0; channel < channels; channel++) begin
      cfg_drive[channel].pilot_weights.w0 = WEIGHT_W'(field[channel][F_PILOT_WEIGHTS]);
      cfg_drive[channel].pilot_weights.w1 = WEIGHT_W'(field[channel][F_PILOT_WEIGHTS+1]);
      cfg_drive[channel].pilot_weights.w6 = WEIGHT_W'(field[channel][F_PILOT_WEIGHTS+2]);
      cfg_drive[channel].data_weights.w0 = WEIGHT_W'(field[channel][F_DATA_WEIGHTS]);
      cfg_drive[channel].data_weights.w1 = WEIGHT_W'(field[channel][F_DATA_WEIGHTS+1]);
      cfg_drive[channel].data_weights.w6 = WEIGHT_W'(field[channel][F_DATA_WEIGHTS+2]);
      cfg_drive[channel].early_spacing = SPACING_E_W'(field[channel][F_EARLY]);
      cfg_drive[channel].very_early_spacing = SPACING_V_W'(field[channel][F_VERY_EARLY]);

      replica_mode[channel] = int'(field[channel][F_MODE]);
      sample_of_replica[channel] = sample;
      for (int tap = 0; tap < TAPS; tap++) begin
        expected_replica[channel][tap] = field[channel][F_REPLICA+tap];
        if (replica_mode[channel] == CHECK_RUN) begin
          nonzero_replicas += int'(expected_replica[channel][tap] != 0);
        end
      end
    end

    gap = (fixed_gap != 0) ? fixed_gap : $urandom_range(GAP_MAX, GAP_MIN);
    repeat (gap - 2) @(posedge clk);
  endtask

  initial begin
    string folder;
    if (!$value$plusargs("cases=%s", folder) && !$value$plusargs("test_dir=%s", folder)) begin
      $fatal(1, "no case folder, pass +cases=FOLDER");
    end
    void'($value$plusargs("scrub=%d", scrub_interval));
    void'($value$plusargs("flips=%d", flip_gap));
    void'($value$plusargs("gap=%d", fixed_gap));
    read_codes(folder);
    read_image(folder);
    open_samples(folder);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_image();

    for (int sample = 0; sample < sample_count; sample ++) begin
      read_sample(sample);
      run_sample(sample);
    end
    $fclose(sample_file);
    final_checks();

    $display("%0d samples: %0d running and %0d resting channel cycles checked", sample_count,
             run_checks, quiet_checks);
    $display("%0d arms, %0d starts, %0d pilot and %0d data epochs, %0d nonzero replicas", arms,
             starts, pilot_epochs, data_epochs, nonzero_replicas);
    if (run_checks == 0 || quiet_checks == 0 || pilot_epochs == 0 || data_epochs == 0) begin
      fail("the cases exercised too little");
    end

    finish_test();
  end

endmodule
