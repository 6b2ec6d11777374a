// =============================================================================
// tb_nco.sv : testbench of the band NCOs
// =============================================================================

module tb_nco;
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int NUM_BANDS = 2;
  localparam int BAND = 1;
  localparam int NUM_CHANNELS = 12;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam int unsigned RESET_ODDS = 9_000;

  // Writes at least this many cycles before a boundary tick are taken there
  localparam int WRITE_MARGIN = 32;
  // Cycles from a slot write to the first boundary that can take it
  localparam int SLOT_SETTLE = 3;
  localparam int HISTORY = 64;
  localparam int ARM_CYCLES = 48;

  localparam logic [31:0] RATE_GPS = 32'h0888_8889;
  localparam logic [31:0] RATE_E5 = 32'h5555_5555;
  localparam logic [31:0] RATE_HIGH = 32'hDFFF_FF00;
  localparam longint STEP_MAX = 64'd1 << 29;
  localparam longint WORD_RANGE = 64'd1 << 32;

  typedef enum int {
    CHANNEL_OFF,
    CHANNEL_ARMED,
    CHANNEL_RUNNING
  } channel_state_e;

  typedef struct packed {
    logic signed [31:0] carrier;
    logic signed [31:0] code;
    logic [31:0]        rate;
  } word_set_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design under test
  // ===========================================================================

  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();
  dwk_loop_if #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) loops ();

  dwk_nco #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (BAND),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .time_in(time_bus),
      .chan   (chan),
      .loops  (loops)
  );

  // The grant of the other band is not served here
  assign loops.wr_gnt[0] = 1'b0;

  initial begin
    time_bus.tick       = 1'b0;
    time_bus.t_now      = '0;
    time_bus.phase      = '1;
    time_bus.sample_i   = '0;
    time_bus.sample_q   = '0;
    chan.arm            = '0;
    chan.start          = '0;
    chan.boundary       = '0;
    chan.running        = '0;
    chan.cfg            = '0;
    chan.ovr_carrier_wr = '0;
    chan.ovr_code_wr    = '0;
    chan.slew_wr        = '0;
    chan.reg_wdata      = '0;
    loops.wr_req        = '0;
    loops.wr_channel    = '0;
    loops.wr_carrier_en = 1'b0;
    loops.wr_code_en    = 1'b0;
    loops.wr_slew_en    = 1'b0;
    loops.wr_carrier    = '0;
    loops.wr_code       = '0;
    loops.wr_slew       = '0;
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Written from the datapath specification (Section 3) and the sample
  // pipeline of the band: a start in the tick cycle, a boundary in the cycle
  // after it.
  logic signed [      31:0] model_loop_carrier     [NUM_CHANNELS];
  logic signed [      31:0] model_loop_code        [NUM_CHANNELS];
  logic signed [      31:0] model_ovr_carrier      [NUM_CHANNELS];
  logic signed [      31:0] model_ovr_code         [NUM_CHANNELS];
  logic        [SLEW_W-1:0] model_command          [NUM_CHANNELS];
  logic                     model_slot_full        [NUM_CHANNELS];
  int unsigned              model_slot_cycle       [NUM_CHANNELS];
  longint                   model_left             [NUM_CHANNELS];
  logic                     model_live             [NUM_CHANNELS];
  logic        [      31:0] model_theta            [NUM_CHANNELS];
  logic        [      31:0] model_cycles           [NUM_CHANNELS];
  logic        [      31:0] model_frac             [NUM_CHANNELS];
  word_set_t                model_active           [NUM_CHANNELS];
  word_set_t                model_history          [NUM_CHANNELS] [HISTORY];
  int                       boundary_tick          [NUM_CHANNELS];
  int                       last_tick = 0;
  logic                     checking = 1'b0;

  // Cases reached
  int unsigned              count_boundaries = 0;
  int unsigned              count_late_takes = 0;
  int unsigned              count_moves = 0;
  int unsigned              count_refused = 0;
  int unsigned              count_clamps = 0;
  int unsigned              count_borrows = 0;
  int unsigned              count_holds = 0;
  int unsigned              count_room_limits = 0;
  int unsigned              count_resets = 0;
  int unsigned              count_first_grants = 0;
  int unsigned              count_starts = 0;

  function automatic longint aid_term(logic signed [31:0] carrier, logic signed [AID_W-1:0] scale);
    return (longint'(carrier) * longint'(scale) + (64'sd1 <<< (AID_SHIFT - 1))) >>> AID_SHIFT;
  endfunction

  function automatic logic [31:0] clamp_rate(logic [31:0] base, longint total);
    longint low;
    longint high;
    low  = longint'(base) - (longint'(base) >>> 7);
    high = longint'(base) + (longint'(base) >>> 7);
    if (total < low) begin
      return low[31:0];
    end
    if (total > high) begin
      return high[31:0];
    end
    return total[31:0];
  endfunction

  function automatic word_set_t pending_set(int channel);
    dwk_chan_cfg_t cfg;
    word_set_t set;
    cfg = chan.cfg[channel];
    set.carrier = cfg.loop.carrier_open ? model_ovr_carrier[channel] : model_loop_carrier[channel];
    set.code = cfg.loop.code_open ? model_ovr_code[channel] : model_loop_code[channel];
    set.rate = clamp_rate(
        cfg.base_rate,
        longint'(cfg.base_rate) + longint'(set.code) + aid_term(
            set.carrier, cfg.aid_scale)
    );
    return set;
  endfunction

  function automatic longint slew_step(int channel);
    longint left;
    longint rate;
    longint step;
    left = model_left[channel];
    rate = longint'(model_active[channel].rate);
    if (left > 0) begin
      step = (left < STEP_MAX) ? left : STEP_MAX;
      return (step < WORD_RANGE - 1 - rate) ? step : WORD_RANGE - 1 - rate;
    end
    if (left < 0) begin
      step = (-left < STEP_MAX) ? -left : STEP_MAX;
      return (step < rate) ? -step : -rate;
    end
    return 0;
  endfunction

  function automatic logic code_carry(int channel);
    longint total;
    total = longint'(model_frac[channel]) + longint'(model_active[channel].rate) +
        slew_step(channel);
    return total >= WORD_RANGE;
  endfunction

  task automatic model_reset();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model_loop_carrier[channel] = '0;
      model_loop_code[channel]    = '0;
      model_ovr_carrier[channel]  = '0;
      model_ovr_code[channel]     = '0;
      model_command[channel]      = '0;
      model_slot_full[channel]    = 1'b0;
      model_slot_cycle[channel]   = 0;
      model_left[channel]         = 0;
      model_live[channel]         = 1'b0;
      model_theta[channel]        = '0;
      model_cycles[channel]       = '0;
      model_frac[channel]         = '0;
      model_active[channel]       = '0;
      boundary_tick[channel]      = -1;
      for (int slot = 0; slot < HISTORY; slot++) begin
        model_history[channel][slot] = pending_set(channel);
      end
    end
  endtask

  task automatic model_advance(int channel);
    longint step;
    longint code_total;
    longint carrier_total;
    longint wrap;

    step = slew_step(channel);
    if (step < 0 && model_active[channel].rate + step == 0) begin
      count_holds++;
    end
    if (step > 0 && step == WORD_RANGE - 1 - model_active[channel].rate && step < STEP_MAX) begin
      count_room_limits++;
    end
    code_total = longint'(model_frac[channel]) + longint'(model_active[channel].rate) + step;
    model_frac[channel] = code_total[31:0];
    model_left[channel] -= step;

    carrier_total = longint'(model_theta[channel]) + longint'(model_active[channel].carrier);
    model_theta[channel] = carrier_total[31:0];
    wrap = carrier_total >>> 32;
    if (wrap < 0) begin
      count_borrows++;
    end
    model_cycles[channel] = model_cycles[channel] + 32'(wrap);
  endtask

  // Inputs are those of the cycle that ended at this edge
  task automatic model_edge();
    if (!rst_n) begin
      model_reset();
      checking = 1'b1;
      return;
    end

    if (time_bus.tick) begin
      last_tick = cycle;
    end

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      dwk_chan_cfg_t cfg;
      logic slot_free;
      logic loop_write;

      cfg = chan.cfg[channel];
      slot_free = !model_slot_full[channel] || chan.start[channel];
      loop_write = loops.wr_gnt[BAND] && loops.wr_channel == CHANNEL_W'(channel);

      // Arm, start and advance
      if (chan.arm[channel]) begin
        model_live[channel] = 1'b0;
      end
      if (chan.start[channel]) begin
        model_live[channel] = 1'b1;
        model_theta[channel] = cfg.init_phase;
        model_cycles[channel] = '0;
        model_frac[channel] = cfg.init_code_frac;
        model_active[channel].carrier = cfg.init_carrier;
        model_active[channel].code = '0;
        model_active[channel].rate = clamp_rate(
            cfg.base_rate, longint'(cfg.base_rate) + aid_term(cfg.init_carrier, cfg.aid_scale));
        model_left[channel] = 0;
        model_slot_full[channel] = 1'b0;
        model_loop_carrier[channel] = cfg.init_carrier;
        model_loop_code[channel] = '0;
        count_starts++;
      end else if (time_bus.tick && model_live[channel]) begin
        model_advance(channel);
      end

      // Boundary: the active set is checked against the history next cycle.
      // A command written in the tick cycle or the one before it waits.
      if (chan.boundary[channel]) begin
        boundary_tick[channel] = last_tick;
        if (model_left[channel] == 0 && model_slot_full[channel]
            && cycle >= model_slot_cycle[channel] + SLOT_SETTLE) begin
          model_left[channel] = longint'(signed'(model_command[channel])) <<< 24;
          model_slot_full[channel] = 1'b0;
          count_moves++;
        end
      end

      // Writes
      if (chan.slew_wr[channel] && slot_free) begin
        model_command[channel]    = chan.reg_wdata[SLEW_W-1:0];
        model_slot_full[channel]  = 1'b1;
        model_slot_cycle[channel] = cycle;
      end else if (loop_write && loops.wr_slew_en) begin
        if (slot_free) begin
          model_command[channel]    = loops.wr_slew;
          model_slot_full[channel]  = 1'b1;
          model_slot_cycle[channel] = cycle;
        end else begin
          count_refused++;
        end
      end
      if (loop_write && loops.wr_carrier_en) begin
        model_loop_carrier[channel] = loops.wr_carrier;
      end
      if (loop_write && loops.wr_code_en) begin
        model_loop_code[channel] = loops.wr_code;
      end
      if (chan.ovr_carrier_wr[channel]) begin
        model_ovr_carrier[channel] = chan.reg_wdata;
      end
      if (chan.ovr_code_wr[channel]) begin
        model_ovr_code[channel] = chan.reg_wdata;
      end

      model_history[channel][cycle%HISTORY] = pending_set(channel);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_active(int channel);
    word_set_t seen;
    word_set_t earliest;
    logic found;
    logic late;

    seen.carrier = chan.active_carrier[channel];
    seen.code    = chan.active_code[channel];
    seen.rate    = chan.active_rate[channel];

    // After a boundary the taken set must be a pending set of one cycle
    // between the margin and the tick.
    if (boundary_tick[channel] >= 0) begin
      found = 1'b0;
      late = 1'b0;
      earliest = model_history[channel][(boundary_tick[channel]-WRITE_MARGIN)%HISTORY];
      for (
          int past = boundary_tick[channel] - WRITE_MARGIN; past <= boundary_tick[channel]; past++
      ) begin
        if (!found && model_history[channel][past%HISTORY] == seen) begin
          found = 1'b1;
          late  = earliest != seen;
        end
      end
      if (!found) begin
        fail($sformatf(
             "channel %0d: boundary took %0h %0h %0h, expected %0h %0h %0h",
             channel,
             seen.carrier,
             seen.code,
             seen.rate,
             earliest.carrier,
             earliest.code,
             earliest.rate
             ));
      end
      model_active[channel]  = seen;
      boundary_tick[channel] = -1;
      count_boundaries++;
      count_late_takes += late;
      if (seen.rate == clamp_rate(
              chan.cfg[channel].base_rate, 0
          ) || seen.rate == clamp_rate(
              chan.cfg[channel].base_rate, WORD_RANGE * 2
          )) begin
        count_clamps++;
      end
    end else if (seen !== model_active[channel]) begin
      fail($sformatf(
           "channel %0d: active words %0h %0h %0h, expected %0h %0h %0h",
           channel,
           seen.carrier,
           seen.code,
           seen.rate,
           model_active[channel].carrier,
           model_active[channel].code,
           model_active[channel].rate
           ));
    end
  endtask

  // Values read here are those of the cycle before the edge
  task automatic check_outputs();
    logic grant;

    grant = loops.wr_req[BAND] && rst_n;
    if (loops.wr_gnt[BAND] !== grant) begin
      fail($sformatf(
           "wr_gnt %0b with wr_req %0b and rst_n %0b", loops.wr_gnt[BAND], loops.wr_req[BAND], rst_n
           ));
    end
    if (!checking) begin
      return;
    end

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (chan.code_frac[channel] !== model_frac[channel] ||
          chan.carrier_phase[channel] !== model_theta[channel] ||
          chan.carrier_cycles[channel] !== model_cycles[channel]) begin
        fail($sformatf(
             "channel %0d: frac %0h phase %0h cycles %0h, expected %0h %0h %0h",
             channel,
             chan.code_frac[channel],
             chan.carrier_phase[channel],
             chan.carrier_cycles[channel],
             model_frac[channel],
             model_theta[channel],
             model_cycles[channel]
             ));
      end

      check_active(channel);

      if (chan.slew_pending[channel] !== model_slot_full[channel] ||
          chan.slew_command[channel] !== model_command[channel] ||
          chan.slew_active[channel] !== (model_left[channel] != 0)) begin
        fail($sformatf(
             "channel %0d: slew pending %0b command %0h active %0b, expected %0b %0h %0b",
             channel,
             chan.slew_pending[channel],
             chan.slew_command[channel],
             chan.slew_active[channel],
             model_slot_full[channel],
             model_command[channel],
             model_left[channel] != 0
             ));
      end

      if (chan.ovr_carrier[channel] !== model_ovr_carrier[channel] ||
          chan.ovr_code[channel] !== model_ovr_code[channel]) begin
        fail($sformatf(
             "channel %0d: override registers %0h %0h",
             channel,
             chan.ovr_carrier[channel],
             chan.ovr_code[channel]
             ));
      end

      // The chip advance is read by the code unit in the tick cycle
      if (time_bus.tick) begin
        logic expected;
        expected = !chan.start[channel] && model_live[channel] && code_carry(channel);
        if (chan.chip_advance[channel] !== expected) begin
          fail($sformatf(
               "channel %0d: chip_advance %0b, expected %0b",
               channel,
               chan.chip_advance[channel],
               expected
               ));
        end
      end
    end
  endtask

  // ===========================================================================
  // Directed scenario
  // ===========================================================================

  // Stimulus and expected values come from nco_scenario.py. A command of
  // sample s is driven in a cycle of that sample's slot, and the writes of
  // sample s in the tick cycle of sample s + 1.
  typedef struct {
    string      kind;
    int sample;
    int         channel;
    longint     value[10];
  } command_t;

  command_t commands[$];
  logic directed = 1'b0;
  int scenario_end = 0;
  longint unsigned chips_seen[NUM_CHANNELS];
  int unsigned expects_checked = 0;

  function automatic void read_scenario(string path);
    int handle;
    string line;
    command_t command;
    string kind;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    // The count that $sscanf returns for a short line differs between
    // simulators, so an empty kind marks a line without a command.
    while ($fgets(
        line, handle
    ) > 0) begin
      command.value = '{default: 0};
      kind = "";
      void'($sscanf(
          line,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d",
          kind,
          command.sample,
          command.channel,
          command.value[0],
          command.value[1],
          command.value[2],
          command.value[3],
          command.value[4],
          command.value[5],
          command.value[6],
          command.value[7],
          command.value[8],
          command.value[9]
      ));
      if (kind.len() == 0) begin
        continue;
      end
      command.kind = kind;
      if (kind == "end") begin
        scenario_end = command.sample;
      end else begin
        commands.push_back(command);
      end
    end
    $fclose(handle);
  endfunction

  task automatic check_expect(command_t command);
    int channel;
    channel = command.channel;
    expects_checked++;
    if (chan.carrier_phase[channel] !== 32'(command.value[0]) ||
        chan.carrier_cycles[channel] !== 32'(command.value[1]) ||
        chan.code_frac[channel] !== 32'(command.value[2]) ||
        32'(chips_seen[channel]) !== 32'(command.value[3]) ||
        chan.active_carrier[channel] !== 32'(command.value[4]) ||
        chan.active_code[channel] !== 32'(command.value[5]) ||
        chan.active_rate[channel] !== 32'(command.value[6]) ||
        chan.slew_pending[channel] !== 1'(command.value[7]) ||
        chan.slew_active[channel] !== 1'(command.value[8])) begin
      fail($sformatf(
           {
             "sample %0d channel %0d: phase %0h cycles %0h frac %0h chip %0d words %0h %0h %0h ",
             "slew %0b %0b, expected %0h %0h %0h %0d %0h %0h %0h %0b %0b"
           },
           command.sample,
           channel,
           chan.carrier_phase[channel],
           chan.carrier_cycles[channel],
           chan.code_frac[channel],
           chips_seen[channel],
           chan.active_carrier[channel],
           chan.active_code[channel],
           chan.active_rate[channel],
           chan.slew_pending[channel],
           chan.slew_active[channel],
           command.value[0],
           command.value[1],
           command.value[2],
           command.value[3],
           command.value[4],
           command.value[5],
           command.value[6],
           command.value[7],
           command.value[8]
           ));
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Random traffic plays the correlator unit, the register unit and the
  // loops. The slot check of a software slew uses the model, which equals
  // slew_pending in the cycle of the write.
  channel_state_e state                [NUM_CHANNELS];
  int             start_sample         [NUM_CHANNELS];
  int             next_boundary        [NUM_CHANNELS];
  int unsigned    arm_cycle            [NUM_CHANNELS];
  logic           boundary_due         [NUM_CHANNELS];
  int             sample = -1;
  int             tick_wait = 0;
  int             slot_phase = 0;
  int             driven_phase = -1;
  int             reset_hold = 0;
  logic           reset_release = 1'b0;
  logic           random_on = 1'b0;
  logic           held_request = 1'b0;

  function automatic logic [31:0] random_word();
    case ($urandom_range(
        3
    ))
      0: return $urandom;
      1: return 32'($signed($urandom_range(2_000_000)) - 1_000_000);
      2: return 32'($signed($urandom_range(200_000_000)) - 100_000_000);
      default: return 32'($signed($urandom_range(8)) - 4);
    endcase
  endfunction

  function automatic logic [SLEW_W-1:0] random_slew();
    case ($urandom_range(
        5
    ))
      0: return $urandom;
      1: return ($urandom_range(1)) ? 24'd128 : -24'sd128;
      default: return SLEW_W'($signed($urandom_range(4096)) - 2048);
    endcase
  endfunction

  function automatic dwk_chan_cfg_t random_cfg();
    dwk_chan_cfg_t cfg;
    cfg = '0;
    case ($urandom_range(
        4
    ))
      0: cfg.base_rate = RATE_GPS;
      1: cfg.base_rate = RATE_E5;
      2: cfg.base_rate = RATE_HIGH;
      3: cfg.base_rate = $urandom_range(32'hDFFF_FFFF, 1);
      default: cfg.base_rate = $urandom_range(32'h2000_0000, 1);
    endcase
    case ($urandom_range(
        3
    ))
      0: cfg.aid_scale = '0;
      1: cfg.aid_scale = AID_W'($signed($urandom_range(400_000)) - 200_000);
      default: cfg.aid_scale = AID_W'($urandom);
    endcase
    cfg.init_carrier      = random_word();
    cfg.init_phase        = $urandom;
    cfg.init_code_frac    = $urandom;
    cfg.start_time        = {$urandom, $urandom};
    cfg.loop.carrier_open = $urandom_range(3) == 0;
    cfg.loop.code_open    = $urandom_range(3) == 0;
    return cfg;
  endfunction

  task automatic drive_loop_write(int band);
    loops.wr_req <= NUM_BANDS'(1) << band;
    loops.wr_channel <= CHANNEL_W'($urandom_range(NUM_CHANNELS - 1));
    loops.wr_carrier_en <= $urandom_range(1);
    loops.wr_code_en <= $urandom_range(1);
    loops.wr_slew_en <= $urandom_range(2) == 0;
    loops.wr_carrier <= random_word();
    loops.wr_code <= ($urandom_range(
        3
    ) == 0) ? $urandom : 32'($signed(
        $urandom_range(20_000)
    ) - 10_000);
    loops.wr_slew <= random_slew();
  endtask

  // Drives the inputs of the next cycle
  task automatic drive_random();
    logic tick;
    logic [NUM_CHANNELS-1:0] start;
    logic [NUM_CHANNELS-1:0] boundary;
    logic [NUM_CHANNELS-1:0] arm;
    dwk_chan_cfg_t [NUM_CHANNELS-1:0] cfg;
    int channel;

    tick     = 1'b0;
    start    = '0;
    boundary = '0;
    arm      = '0;
    cfg      = chan.cfg;

    // Reset under traffic, with a loop write held through it and taken in
    // the first cycle after it
    if (reset_hold != 0) begin
      reset_hold--;
      rst_n <= reset_hold == 0;
      if (reset_hold == 0) begin
        reset_release = 1'b1;
      end
    end else if ($urandom_range(RESET_ODDS - 1) == 0) begin
      reset_hold = $urandom_range(4, 1);
      rst_n <= 1'b0;
      count_resets++;
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        state[index] = CHANNEL_OFF;
        boundary_due[index] = 1'b0;
      end
    end

    // Sample ticks
    if (tick_wait != 0) begin
      tick_wait--;
    end else begin
      tick = 1'b1;
      sample ++;
      tick_wait = ($urandom_range(9) < 7) ? 2 : $urandom_range(7, 3);
    end

    // Channel control
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      if (boundary_due[index]) begin
        boundary[index] = 1'b1;
        boundary_due[index] = 1'b0;
        if ($urandom_range(4) == 0) begin
          cfg[index].aid_scale = random_cfg().aid_scale;
          cfg[index].loop.carrier_open = $urandom_range(1);
          cfg[index].loop.code_open = $urandom_range(1);
        end
        if ($urandom_range(19) == 0) begin
          arm[index] = 1'b1;
          cfg[index] = random_cfg();
          state[index] = CHANNEL_ARMED;
          start_sample[index] = sample + 17 + $urandom_range(20);
          arm_cycle[index] = cycle;
        end else if ($urandom_range(29) == 0) begin
          state[index] = CHANNEL_OFF;
        end
      end
      case (state[index])
        CHANNEL_OFF: begin
          if (!tick && !reset_hold && $urandom_range(299) == 0) begin
            arm[index] = 1'b1;
            cfg[index] = random_cfg();
            state[index] = CHANNEL_ARMED;
            start_sample[index] = sample + 17 + $urandom_range(20);
            arm_cycle[index] = cycle;
          end
        end
        CHANNEL_ARMED: begin
          if (tick && sample >= start_sample[index] && cycle - arm_cycle[index] >= ARM_CYCLES) begin
            start[index] = 1'b1;
            state[index] = CHANNEL_RUNNING;
            next_boundary[index] = sample + $urandom_range(80, 12);
          end
        end
        default: begin
          if (tick && sample >= next_boundary[index]) begin
            boundary_due[index]  = 1'b1;
            next_boundary[index] = sample + $urandom_range(80, 12);
          end
        end
      endcase
    end
    if (reset_hold != 0) begin
      start = '0;
      boundary = '0;
      arm = '0;
    end

    time_bus.tick  <= tick;
    time_bus.t_now <= TIME_W'(sample);
    chan.start     <= start;
    chan.boundary  <= boundary;
    chan.arm       <= arm;
    chan.cfg       <= cfg;
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      chan.running[index] <= state[index] == CHANNEL_RUNNING;
    end

    // Register writes, one a cycle
    chan.ovr_carrier_wr <= '0;
    chan.ovr_code_wr    <= '0;
    chan.slew_wr        <= '0;
    channel = $urandom_range(NUM_CHANNELS - 1);
    if (reset_hold == 0 && $urandom_range(5) == 0) begin
      case ($urandom_range(
          2
      ))
        0: begin
          chan.ovr_carrier_wr[channel] <= 1'b1;
          chan.reg_wdata <= random_word();
        end
        1: begin
          chan.ovr_code_wr[channel] <= 1'b1;
          chan.reg_wdata <= ($urandom_range(3) == 0) ? $urandom : random_word();
        end
        default: begin
          if (!model_slot_full[channel] || start[channel]) begin
            chan.slew_wr[channel] <= 1'b1;
            chan.reg_wdata <= {8'($urandom), random_slew()};
          end
        end
      endcase
    end

    // Loop writes, and now and then a request of the other band. A request
    // is held through a reset with its payload and taken in the first cycle
    // after it.
    if (reset_hold != 0) begin
      if (!held_request && $urandom_range(1)) begin
        held_request = 1'b1;
        drive_loop_write(BAND);
      end else if (!held_request) begin
        loops.wr_req <= '0;
      end
    end else if (held_request) begin
      held_request = 1'b0;
    end else if ($urandom_range(5) == 0) begin
      drive_loop_write(($urandom_range(9) == 0) ? 0 : BAND);
    end else begin
      loops.wr_req <= '0;
    end
  endtask

  // Directed replay: each sample is a slot of three or four cycles
  task automatic drive_directed();
    logic tick;
    logic [NUM_CHANNELS-1:0] start;
    logic [NUM_CHANNELS-1:0] boundary;
    logic [NUM_CHANNELS-1:0] arm;
    logic reg_write;
    logic loop_write;
    dwk_chan_cfg_t [NUM_CHANNELS-1:0] cfg;

    tick       = 1'b0;
    start      = '0;
    boundary   = '0;
    arm        = '0;
    reg_write  = 1'b0;
    loop_write = 1'b0;
    cfg        = chan.cfg;
    chan.ovr_carrier_wr <= '0;
    chan.ovr_code_wr    <= '0;
    chan.slew_wr        <= '0;
    loops.wr_req        <= '0;

    if (slot_phase == 0) begin
      tick = 1'b1;
      sample ++;
    end

    foreach (commands[index]) begin
      command_t command;
      command = commands[index];
      if (command.sample > sample) begin
        break;
      end

      // Tick cycle: starts, and the writes of the previous sample
      if (slot_phase == 0 && command.sample == sample && command.kind == "start") begin
        start[command.channel] = 1'b1;
      end
      if (slot_phase == 0 && command.sample == sample - 1) begin
        case (command.kind)
          "ovr_carrier": begin
            chan.ovr_carrier_wr[command.channel] <= 1'b1;
            chan.reg_wdata <= 32'(command.value[0]);
            reg_write = 1'b1;
          end
          "ovr_code": begin
            chan.ovr_code_wr[command.channel] <= 1'b1;
            chan.reg_wdata <= 32'(command.value[0]);
            reg_write = 1'b1;
          end
          "slew": begin
            chan.slew_wr[command.channel] <= 1'b1;
            chan.reg_wdata <= 32'(command.value[0]);
            reg_write = 1'b1;
          end
          "loop": begin
            loops.wr_req        <= NUM_BANDS'(1) << BAND;
            loops.wr_channel    <= CHANNEL_W'(command.channel);
            loops.wr_carrier_en <= command.value[0][0];
            loops.wr_code_en    <= command.value[1][0];
            loops.wr_slew_en    <= command.value[2][0];
            loops.wr_carrier    <= 32'(command.value[3]);
            loops.wr_code       <= 32'(command.value[4]);
            loops.wr_slew       <= SLEW_W'(command.value[5]);
            loop_write = 1'b1;
          end
          default: ;
        endcase
      end

      // Cycle after the tick: boundaries and running updates
      if (slot_phase == 1 && command.sample == sample) begin
        if (command.kind == "boundary") begin
          boundary[command.channel] = 1'b1;
        end
        if (command.kind == "update") begin
          cfg[command.channel].loop.carrier_open = command.value[0][0];
          cfg[command.channel].loop.code_open = command.value[1][0];
          cfg[command.channel].aid_scale = AID_W'(command.value[2]);
        end
      end

      // Second cycle after the tick: arms with their configuration
      if (slot_phase == 2 && command.sample == sample && command.kind == "arm") begin
        arm[command.channel] = 1'b1;
        cfg[command.channel] = '0;
        cfg[command.channel].base_rate = 32'(command.value[0]);
        cfg[command.channel].aid_scale = AID_W'(command.value[1]);
        cfg[command.channel].init_carrier = 32'(command.value[2]);
        cfg[command.channel].init_phase = 32'(command.value[3]);
        cfg[command.channel].init_code_frac = 32'(command.value[4]);
        cfg[command.channel].loop.carrier_open = command.value[5][0];
        cfg[command.channel].loop.code_open = command.value[6][0];
      end
    end

    // Retire the commands of samples before the previous one
    while (commands.size() != 0 && commands[0].sample < sample - 1) begin
      void'(commands.pop_front());
    end

    time_bus.tick  <= tick;
    time_bus.t_now <= TIME_W'(sample);
    chan.start     <= start;
    chan.boundary  <= boundary;
    chan.arm       <= arm;
    chan.cfg       <= cfg;

    // Slots of three cycles, and of four every fifth sample
    driven_phase = slot_phase;
    if (slot_phase == 3 || (slot_phase == 2 && sample % 5 != 4)) begin
      slot_phase = 0;
    end else begin
      slot_phase++;
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  always @(posedge clk) begin
    check_outputs();

    // The code unit counts the chips of each running channel
    if (rst_n && time_bus.tick) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (chan.start[channel]) begin
          chips_seen[channel] = 0;
        end else begin
          chips_seen[channel] += chan.chip_advance[channel];
        end
      end
    end

    model_edge();

    if (reset_release && rst_n) begin
      reset_release = 1'b0;
      if (loops.wr_req[BAND]) begin
        count_first_grants++;
      end
    end

    if (directed) begin
      // Expected values of a sample are read when its second cycle after the
      // tick has ended
      if (driven_phase == 2) begin
        foreach (commands[index]) begin
          if (commands[index].kind == "expect" && commands[index].sample == sample) begin
            check_expect(commands[index]);
          end
        end
      end
      drive_directed();
    end else if (random_on) begin
      drive_random();
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic idle_inputs();
    @(posedge clk);
    time_bus.tick       <= 1'b0;
    chan.start          <= '0;
    chan.boundary       <= '0;
    chan.arm            <= '0;
    chan.ovr_carrier_wr <= '0;
    chan.ovr_code_wr    <= '0;
    chan.slew_wr        <= '0;
    loops.wr_req        <= '0;
    rst_n               <= 1'b1;
  endtask

  initial begin
    string test_dir;
    string scenario_path;

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      state[channel] = CHANNEL_OFF;
      boundary_due[channel] = 1'b0;
      chips_seen[channel] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($value$plusargs("scenario=%s", scenario_path)) begin
      if ($value$plusargs("test_dir=%s", test_dir)) begin
        scenario_path = {test_dir, "/", scenario_path};
      end
      read_scenario(scenario_path);
      directed = 1'b1;
      wait (sample > scenario_end);
      directed = 1'b0;
      idle_inputs();
      if (expects_checked == 0) begin
        fail("no expected values were checked");
      end
      $display("directed: %0d expected values checked", expects_checked);
    end else begin
      random_on = 1'b1;
      wait (cycle >= RANDOM_CYCLES);
      random_on = 1'b0;
      idle_inputs();
      if (count_boundaries < 500 || count_late_takes < 10 || count_moves < 50 ||
          count_refused < 20 ||
          count_clamps < 20 || count_borrows < 100 || count_holds < 10 || count_resets < 5 ||
          count_first_grants < 5 || count_starts < 50) begin
        fail("random traffic missed a case");
      end
    end

    $display(
        "boundaries %0d (late takes %0d), slews moved %0d, refused %0d, clamps %0d, borrows %0d",
        count_boundaries, count_late_takes, count_moves, count_refused, count_clamps,
        count_borrows);
    $display("holds %0d, room limits %0d, resets %0d, first grants %0d, starts %0d", count_holds,
             count_room_limits, count_resets, count_first_grants, count_starts);
    repeat (10) @(posedge clk);
    finish_test();
  end

endmodule
