// =============================================================================
// tb_regs.sv : unit testbench of the register unit
// =============================================================================

module tb_regs #(
    parameter int NUM_BANDS = 2
);
  import dwk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int NUM_CHANNELS = CHANNELS;
  localparam int CYCLE_LIMIT = 300_000;
  localparam int CHECK_CYCLES = 2;
  localparam int CAUSES = 16;
  localparam int CAUSE_BIT[CAUSES] = '{
      IRQ_STROBE_FAULT,
      IRQ_STROBE_SKEW,
      IRQ_LOOP_OVERRUN,
      IRQ_EPOCH_LATE,
      IRQ_MEAS_READY,
      IRQ_MEAS_OVERFLOW,
      IRQ_PPS_LATE,
      IRQ_PPS_FIRED,
      IRQ_EVENT,
      IRQ_EVENT_OVERFLOW,
      IRQ_HIST_READY,
      IRQ_ACQ_DONE,
      IRQ_ACQ_QUEUE_FULL,
      IRQ_ECC_SINGLE,
      IRQ_ECC_DOUBLE,
      IRQ_CODE_UNDERRUN
  };

  typedef enum int {
    UNMAPPED,
    GLOBAL,
    STAGE,
    COMMIT,
    COMMIT_STATUS,
    BAND,
    LOOP,
    TM,
    ACQ,
    HIST,
    CODE
  } target_e;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CYCLE_LIMIT) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================
  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();

  int unsigned wait_cycles = 3;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_bus.tick  <= 1'b0;
      time_bus.t_now <= 64'h0000_0001_FFFF_FF00;
      time_bus.phase <= '0;
      wait_cycles = 3;
    end else if (wait_cycles == 1) begin
      time_bus.tick  <= 1'b1;
      time_bus.t_now <= time_bus.t_now + 1;
      time_bus.phase <= '0;
      wait_cycles = ($urandom_range(7) == 0) ? 3 + $urandom_range(20) : 3;
    end else begin
      time_bus.tick  <= 1'b0;
      time_bus.phase <= (time_bus.phase == 4'd15) ? 4'd15 : time_bus.phase + 4'd1;
      wait_cycles--;
    end
  end

  assign time_bus.sample_i = '0;
  assign time_bus.sample_q = '0;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  dwk_commit_if #(.NUM_BANDS(NUM_BANDS)) commit_bus ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) band_regs ();
  dwk_bus_if #(.PORTS(1)) loop_regs ();
  dwk_bus_if #(.PORTS(1)) tm_regs ();
  dwk_bus_if #(.PORTS(1)) acq_regs ();
  dwk_bus_if #(.PORTS(1)) hist_regs ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) code_regs ();

  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  bit random_causes = 1'b0;
  logic [CAUSES-1:0] cause_random = '0;
  logic [CAUSES-1:0] cause_directed = '0;
  logic [CAUSES-1:0] cause_in;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_random = '0;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_directed = '0;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_done;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss = '0;

  assign cause_in  = cause_random | cause_directed;
  assign dump_done = dump_random | dump_directed;

  // Band causes arrive on band 0 and band 1 in turn
  logic [NUM_BANDS-1:0] ecc_single;
  logic [NUM_BANDS-1:0] ecc_double;
  logic [NUM_BANDS-1:0] code_underrun;
  logic                 cause_band = 1'b0;

  always @(posedge clk) cause_band <= NUM_BANDS > 1 ? !cause_band : 1'b0;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band_cause
    assign ecc_single[b]    = cause_in[13] && cause_band == b;
    assign ecc_double[b]    = cause_in[14] && cause_band == b;
    assign code_underrun[b] = cause_in[15] && cause_band == b;
  end

  // Code SRAM clear of each band, ended a random time after reset, or held
  // by the directed cases
  logic [NUM_BANDS-1:0] code_ready = '0;
  int unsigned clear_left[NUM_BANDS];
  bit hold_clear = 1'b0;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (!rst_n) begin
        code_ready[b] <= 1'b0;
        clear_left[b] = $urandom_range(3000);
      end else begin
        code_ready[b] <= clear_left[b] == 0 && !hold_clear;
        if (clear_left[b] != 0) clear_left[b]--;
      end
    end
  end

  dwk_regs #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .time_in       (time_bus),
      .commit        (commit_bus),
      .band_regs     (band_regs),
      .loop_regs     (loop_regs),
      .tm_regs       (tm_regs),
      .acq_regs      (acq_regs),
      .hist_regs     (hist_regs),
      .code_regs     (code_regs),
      .strobe_fault  (cause_in[0]),
      .strobe_skew   (cause_in[1]),
      .dump_done     (dump_done),
      .lock_loss     (lock_loss),
      .loop_overrun  (cause_in[2]),
      .epoch_late    (cause_in[3]),
      .meas_ready    (cause_in[4]),
      .meas_overflow (cause_in[5]),
      .pps_late      (cause_in[6]),
      .pps_fired     (cause_in[7]),
      .event_tagged  (cause_in[8]),
      .event_overflow(cause_in[9]),
      .hist_ready    (cause_in[10]),
      .acq_done      (cause_in[11]),
      .acq_queue_full(cause_in[12]),
      .ecc_single    (ecc_single),
      .ecc_double    (ecc_double),
      .code_underrun (code_underrun),
      .code_ready    (code_ready)
  );

  // ===========================================================================
  // Forwarding responders
  // ===========================================================================
  // Each port answers after zero to five cycles, at random with an error.
  // The request and its fields must hold until the answer.
  localparam int PORTS = 2 * NUM_BANDS + 4;
  localparam int PORT_LOOP = NUM_BANDS;
  localparam int PORT_TM = NUM_BANDS + 1;
  localparam int PORT_ACQ = NUM_BANDS + 2;
  localparam int PORT_HIST = NUM_BANDS + 3;
  localparam int PORT_CODE = NUM_BANDS + 4;  // + band

  logic [PORTS-1:0] port_req;
  logic [PORTS-1:0] port_ack = '0;
  logic [PORTS-1:0] port_err = '0;
  logic [31:0] port_rdata[PORTS];
  int unsigned port_wait[PORTS];
  bit port_busy[PORTS];
  int unsigned max_ack_wait = 5;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band_port
    assign port_req[b]        = band_regs.req[b];
    assign band_regs.ack[b]   = port_ack[b];
    assign band_regs.err[b]   = port_err[b];
    assign band_regs.rdata[b] = port_rdata[b];
  end
  assign port_req[PORT_LOOP] = loop_regs.req[0];
  assign loop_regs.ack[0]    = port_ack[PORT_LOOP];
  assign loop_regs.err[0]    = port_err[PORT_LOOP];
  assign loop_regs.rdata[0]  = port_rdata[PORT_LOOP];
  assign port_req[PORT_TM]   = tm_regs.req[0];
  assign tm_regs.ack[0]      = port_ack[PORT_TM];
  assign tm_regs.err[0]      = port_err[PORT_TM];
  assign tm_regs.rdata[0]    = port_rdata[PORT_TM];
  assign port_req[PORT_ACQ]  = acq_regs.req[0];
  assign acq_regs.ack[0]     = port_ack[PORT_ACQ];
  assign acq_regs.err[0]     = port_err[PORT_ACQ];
  assign acq_regs.rdata[0]   = port_rdata[PORT_ACQ];
  assign port_req[PORT_HIST] = hist_regs.req[0];
  assign hist_regs.ack[0]    = port_ack[PORT_HIST];
  assign hist_regs.err[0]    = port_err[PORT_HIST];
  assign hist_regs.rdata[0]  = port_rdata[PORT_HIST];
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_code_port
    assign port_req[PORT_CODE+b] = code_regs.req[b];
    assign code_regs.ack[b]      = port_ack[PORT_CODE+b];
    assign code_regs.err[b]      = port_err[PORT_CODE+b];
    assign code_regs.rdata[b]    = port_rdata[PORT_CODE+b];
  end

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      port_ack[p]   <= 1'b0;
      port_err[p]   <= 1'b0;
      port_rdata[p] <= $urandom;
      if (!rst_n) begin
        port_busy[p] = 1'b0;
      end else if (port_req[p] && !port_ack[p]) begin
        if (!port_busy[p]) begin
          port_busy[p] = 1'b1;
          port_wait[p] = $urandom_range(max_ack_wait);
        end
        if (port_wait[p] == 0) begin
          port_ack[p] <= 1'b1;
          port_err[p] <= $urandom_range(5) == 0;
          port_busy[p] = 1'b0;
        end else begin
          port_wait[p]--;
        end
      end
    end
  end

  // ===========================================================================
  // Commit responder
  // ===========================================================================
  // Acts as the band (applied with a result) and the loops (taken), each
  // after a random delay, taken possibly in the cycle of applied.
  logic [NUM_BANDS-1:0] applied = '0;
  logic [NUM_BANDS-1:0] taken = '0;
  dwk_commit_result_e [NUM_BANDS-1:0] result = '0;
  int unsigned applied_wait[NUM_BANDS];
  int unsigned taken_wait[NUM_BANDS];
  bit waiting_applied[NUM_BANDS];
  bit waiting_taken[NUM_BANDS];

  assign commit_bus.applied = applied;
  assign commit_bus.taken   = taken;
  assign commit_bus.result  = result;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      applied[b] <= 1'b0;
      taken[b]   <= 1'b0;
      result[b]  <= dwk_commit_result_e'($urandom_range(2));
      if (!rst_n) begin
        waiting_applied[b] = 1'b0;
        waiting_taken[b]   = 1'b0;
      end else begin
        if (commit_bus.req[b]) begin
          waiting_applied[b] = 1'b1;
          applied_wait[b]    = $urandom_range(6);
        end
        if (waiting_applied[b]) begin
          if (applied_wait[b] == 0) begin
            applied[b] <= 1'b1;
            result[b]  <= ($urandom_range(3) == 0) ? RESULT_START_LATE : RESULT_APPLIED;
            waiting_applied[b] = 1'b0;
            waiting_taken[b]   = 1'b1;
            taken_wait[b]      = $urandom_range(2) == 0 ? 0 : $urandom_range(8);
          end else begin
            applied_wait[b]--;
          end
        end
        if (waiting_taken[b]) begin
          if (taken_wait[b] == 0) begin
            taken[b] <= 1'b1;
            waiting_taken[b] = 1'b0;
          end else begin
            taken_wait[b]--;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  logic [31:0] m_stage[NUM_BANDS][STG_WORDS];
  bit m_pending[NUM_BANDS];
  bit m_checked[NUM_BANDS];
  int unsigned m_commit_cycle[NUM_BANDS];
  logic [6:0] m_fails[NUM_BANDS];
  bit m_memory_start[NUM_BANDS];
  bit m_not_ready[NUM_BANDS];
  logic [3:0] m_channel[NUM_BANDS];
  logic [1:0] m_mode[NUM_BANDS];
  bit m_requested[NUM_BANDS];
  bit m_applied[NUM_BANDS];
  dwk_commit_result_e m_result[NUM_BANDS];
  logic [31:0] m_status[NUM_BANDS];
  logic [IRQ_W-1:0] m_sticky;
  logic [IRQ_W-1:0] m_enable;
  logic [NUM_CHANNELS-1:0] m_dump[NUM_BANDS];
  logic [NUM_CHANNELS-1:0] m_lock[NUM_BANDS];
  logic [31:0] m_time_high;
  logic [3:0] m_time_phase;
  bit m_irq;

  // Transfer in flight
  bit m_decoded;
  bit m_orphan;
  int unsigned m_decode_cycle;
  target_e m_target;
  int unsigned m_band;
  logic [31:0] m_expected;
  bit m_expected_err;
  logic [APB_ADDR_W-1:0] m_addr;
  bit m_write;
  logic [31:0] m_wdata;
  logic [3:0] m_strb;

  // Counters for the summary
  int unsigned transfers = 0;
  int unsigned transfer_kind[11];
  int unsigned error_kind[11];
  int unsigned commits_started = 0;
  int unsigned commits_invalid = 0;
  int unsigned commits_not_ready = 0;
  int unsigned commits_ended = 0;
  int unsigned check_seen[7];
  int unsigned locked_refusals = 0;
  int unsigned strobe_refusals = 0;
  int unsigned clear_meets_event = 0;
  int unsigned forwarded_waits = 0;
  int unsigned irq_rises = 0;
  int unsigned busy_resets = 0;
  int unsigned orphan_accesses = 0;
  int unsigned first_cycle_transfers = 0;
  int unsigned integration_passes = 0;
  int unsigned integration_fails = 0;

  function automatic void model_reset();
    foreach (m_stage[b, w]) m_stage[b][w] = '0;
    foreach (m_pending[b]) begin
      m_pending[b]   = 1'b0;
      m_checked[b]   = 1'b0;
      m_requested[b] = 1'b0;
      m_applied[b]   = 1'b0;
      m_status[b]    = '0;
      m_dump[b]      = '0;
      m_lock[b]      = '0;
    end
    m_sticky     = '0;
    m_enable     = '0;
    m_time_high  = '0;
    m_time_phase = '0;
    m_irq        = 1'b0;
    m_decoded    = 1'b0;
  endfunction

  // Address map
  function automatic target_e classify(logic [APB_ADDR_W-1:0] address, output int unsigned band);
    int unsigned a;
    int unsigned offset;
    int unsigned window;
    a = int'({address[APB_ADDR_W-1:2], 2'b00});
    band = 0;
    if (a < 'h1000) begin
      if (a inside {'h000, 'h004, 'h008, 'h00C, 'h010, 'h020, 'h024, 'h030, 'h040}) return GLOBAL;
      if (NUM_BANDS > 1 && a inside {'h034, 'h044}) return GLOBAL;
      return UNMAPPED;
    end
    if (a < 'h2000) return TM;
    if (a < 'h3000) return ACQ;
    if (a < 'h4000) return HIST;
    if (a < 'h5000) begin
      band = (a - 'h4000) / 'h100;
      return band < NUM_BANDS ? CODE : UNMAPPED;
    end
    if (a >= 'h40000 && a < 'h50000) begin
      band = (a - 'h40000) / 'h8000;
      return band < NUM_BANDS ? CODE : UNMAPPED;
    end
    if (a < 'h10000 || a >= 'h10000 + NUM_BANDS * 'h4000) return UNMAPPED;
    band   = (a - 'h10000) / 'h4000;
    offset = (a - 'h10000) % 'h4000;
    if (offset <= 'h09C) return STAGE;
    if (offset == 'h100) return COMMIT;
    if (offset == 'h104) return COMMIT_STATUS;
    if (offset >= 'h800 && offset < 'h800 + NUM_CHANNELS * 'h40) begin
      window = (offset - 'h800) % 'h40;
      if (window <= 'h1C) return BAND;
      if (window <= 'h2C) return LOOP;
      return UNMAPPED;
    end
    if (offset >= 'h1000 && offset < 'h1000 + NUM_CHANNELS * 'h80) begin
      window = (offset - 'h1000) % 'h80;
      return (window <= 'h40) ? BAND : UNMAPPED;
    end
    return UNMAPPED;
  endfunction

  // Stored bits of each staging word
  function automatic logic [31:0] field_mask(int unsigned word);
    case (word * 4)
      'h00, 'h24: return 32'h010F_3FFF;
      'h04, 'h08, 'h28, 'h2C: return 32'h3FFF_3FFF;
      'h0C, 'h30: return 32'h0000_0FFF;
      'h10, 'h34: return 32'h0000_7F7F;
      'h20, 'h44: return 32'h0000_000F;
      'h48: return 32'h0FFF_0FFF;
      'h4C: return 32'h0000_3F1F;
      'h50: return 32'h0000_011F;
      'h58: return 32'h00FF_FFFF;
      'h70: return 32'hFFFF_FF07;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobes);
    return {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
  endfunction

  function automatic logic [IRQ_W-1:0] irq_status();
    logic [IRQ_W-1:0] status;
    status = m_sticky;
    for (int b = 0; b < NUM_BANDS; b++) begin
      status[IRQ_DUMP_READY] |= m_dump[b] != '0;
      status[IRQ_LOCK_LOSS] |= m_lock[b] != '0;
    end
    return status;
  endfunction

  // Commit checks as the check table gives them
  function automatic bit generator_fails(logic [31:0] code, logic [31:0] taps, logic [31:0] init,
                                         logic [31:0] sec, logic [31:0] base);
    int unsigned stages;
    int unsigned length;
    int unsigned sec_length;
    int unsigned sec_start;
    int unsigned words;
    logic [13:0] taps1, taps2, init1, init2;
    stages     = code[19:16];
    length     = code[13:0];
    taps1      = taps[13:0];
    taps2      = taps[29:16];
    init1      = init[13:0];
    init2      = init[29:16];
    sec_length = sec[6:0];
    sec_start  = sec[14:8];
    words      = (length + 63) / 64;
    if (sec_length > 100) return 1'b1;
    if (sec_length != 0 && sec_start >= sec_length) return 1'b1;
    if (code[24]) return length < 1 || length > 10230 || base[11:0] + words > 4096;
    if (stages < 10 || stages > 14) return 1'b1;
    if (length < 1 || length > 16383) return 1'b1;
    if (!taps1[stages-1] || !taps2[stages-1]) return 1'b1;
    if ((taps1 >> stages) != 0 || (taps2 >> stages) != 0) return 1'b1;
    if ((init1 >> stages) != 0 || (init2 >> stages) != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [6:0] expected_fails(int unsigned b, logic [3:0] channel,
                                                logic [1:0] mode);
    logic [6:0] fails;
    int unsigned de, dv, k, reference_length;
    longint unsigned rate, scaled;
    de = m_stage[b]['h4C/4][4:0];
    dv = m_stage[b]['h4C/4][13:8];
    k = m_stage[b]['h50/4][4:0];
    rate = m_stage[b]['h54/4];
    reference_length = m_stage[b]['h50/4][8] ? m_stage[b]['h24/4][13:0] : m_stage[b][0][13:0];
    scaled = longint'(k) * longint'(reference_length) << 32;
    fails[0] = generator_fails(m_stage[b]['h00/4], m_stage[b]['h04/4], m_stage[b]['h08/4],
                               m_stage[b]['h10/4], m_stage[b]['h0C/4]);
    fails[1] = generator_fails(m_stage[b]['h24/4], m_stage[b]['h28/4], m_stage[b]['h2C/4],
                               m_stage[b]['h34/4], m_stage[b]['h30/4]);
    fails[2] = de < 1 || de > 16 || dv < de || dv > 32;
    fails[3] = k < 1 || k > 20;
    fails[4] = rate == 0 || rate >= 64'hE000_0000;
    fails[5] = !(64'd30658 * rate <= scaled && scaled <= 64'd613832 * rate);
    fails[6] = channel >= 12 || mode == 2'd3;
    return fails;
  endfunction

  // Configuration as the staging table lays it out
  function automatic dwk_gen_cfg_t expected_generator(int unsigned b, int unsigned base);
    dwk_gen_cfg_t generator;
    generator.memory = m_stage[b][base][24];
    generator.stages = m_stage[b][base][19:16];
    generator.length = m_stage[b][base][13:0];
    generator.taps1 = m_stage[b][base+1][13:0];
    generator.taps2 = m_stage[b][base+1][29:16];
    generator.init1 = m_stage[b][base+2][13:0];
    generator.init2 = m_stage[b][base+2][29:16];
    generator.base = m_stage[b][base+3][11:0];
    generator.sec_length = m_stage[b][base+4][6:0];
    generator.sec_start = m_stage[b][base+4][14:8];
    generator.sec_bits = {
      m_stage[b][base+8][3:0], m_stage[b][base+7], m_stage[b][base+6], m_stage[b][base+5]
    };
    return generator;
  endfunction

  function automatic dwk_chan_cfg_t expected_cfg(int unsigned b);
    dwk_chan_cfg_t cfg;
    logic [31:0] words[STG_WORDS];
    words                     = m_stage[b];
    cfg.pilot                 = expected_generator(b, 'h00 / 4);
    cfg.data                  = expected_generator(b, 'h24 / 4);
    cfg.pilot_weights         = '{words['h48/4][3:0], words['h48/4][7:4], words['h48/4][11:8]};
    cfg.data_weights          = '{words['h48/4][19:16], words['h48/4][23:20], words['h48/4][27:24]};
    cfg.early_spacing         = words['h4C/4][4:0];
    cfg.very_early_spacing    = words['h4C/4][13:8];
    cfg.epochs                = words['h50/4][4:0];
    cfg.ref_data              = words['h50/4][8];
    cfg.base_rate             = words['h54/4];
    cfg.aid_scale             = words['h58/4][23:0];
    cfg.init_carrier          = words['h5C/4];
    cfg.init_phase            = words['h60/4];
    cfg.init_code_frac        = words['h64/4];
    cfg.start_time            = {words['h6C/4], words['h68/4]};
    cfg.loop.carrier_open     = words['h70/4][0];
    cfg.loop.code_open        = words['h70/4][1];
    cfg.loop.costas           = words['h70/4][2];
    cfg.loop.lock_shift       = words['h70/4][11:8];
    cfg.loop.dll_scale        = words['h70/4][15:12];
    cfg.loop.jump_count       = words['h70/4][23:16];
    cfg.loop.pll_scale        = words['h70/4][27:24];
    cfg.loop.fll_scale        = words['h70/4][31:28];
    cfg.loop.pll1             = words['h74/4];
    cfg.loop.pll2             = words['h78/4];
    cfg.loop.pll3             = words['h7C/4];
    cfg.loop.fll1             = words['h80/4];
    cfg.loop.fll2             = words['h84/4];
    cfg.loop.dll1             = words['h88/4];
    cfg.loop.dll2             = words['h8C/4];
    cfg.loop.carrier_lock_on  = words['h90/4];
    cfg.loop.carrier_lock_off = words['h94/4];
    cfg.loop.code_lock_on     = words['h98/4];
    cfg.loop.code_lock_off    = words['h9C/4];
    return cfg;
  endfunction

  // Expected answer of a local register, from the state of the decode cycle
  function automatic void expected_local(
      target_e target, int unsigned b, logic [APB_ADDR_W-1:0] address, bit write,
      logic [3:0] strobes, output logic [31:0] value, output bit err);
    int unsigned offset;
    offset = int'(address[11:0]) & 'hFFC;
    value = '0;
    err = 1'b0;
    case (target)
      UNMAPPED: err = 1'b1;
      STAGE: err = write && m_pending[b];
      COMMIT: err = write && (m_pending[b] || strobes != 4'hF);
      COMMIT_STATUS: err = write;
      GLOBAL: err = write && offset inside {'h000, 'h004, 'h008, 'h00C, 'h010};
      default: err = 1'b0;
    endcase
    if (write || err) return;
    case (target)
      GLOBAL: begin
        case (offset)
          'h000:   value = 32'h4457_4B47;
          'h004:   value = (NUM_CHANNELS << 4) | NUM_BANDS;
          'h008:   value = time_bus.t_now[31:0];
          'h00C:   value = m_time_high;
          'h010:   value = m_time_phase;
          'h020:   value = irq_status();
          'h024:   value = m_enable;
          'h030:   value = m_dump[0];
          'h034:   value = m_dump[NUM_BANDS-1];
          'h040:   value = m_lock[0];
          'h044:   value = m_lock[NUM_BANDS-1];
          default: fail("global offset missing from the model");
        endcase
      end
      STAGE: value = m_stage[b][offset/4];
      COMMIT_STATUS: value = m_status[b] | 32'(m_pending[b]);
      default: value = '0;
    endcase
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Values are those of the cycle ending at this edge. The transfer is
  // decoded in its setup cycle, and its effects land at the edge that ends
  // its last access cycle, ahead of the events of that cycle.
  bit in_reset = 1'b0;
  bit first_after_reset = 1'b0;

  always @(posedge clk) begin
    logic [IRQ_W-1:0] clear;
    logic [NUM_CHANNELS-1:0] dump_clear[NUM_BANDS];
    logic [NUM_CHANNELS-1:0] lock_clear[NUM_BANDS];
    int unsigned port;
    bit forwarded;

    clear = '0;
    foreach (dump_clear[b]) begin
      dump_clear[b] = '0;
      lock_clear[b] = '0;
    end

    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
        fail("APB response in reset");
      end
      if (in_reset && irq !== 1'b0) fail("irq in reset");
      if (!in_reset && (psel || m_decoded || m_pending.or())) busy_resets++;
      model_reset();
      in_reset = 1'b1;
      first_after_reset = 1'b1;
    end else begin
      in_reset = 1'b0;

      // irq of this cycle, registered from the state of the previous one
      if (irq !== m_irq) fail($sformatf("irq %0b, expected %0b", irq, m_irq));
      if (!m_irq && (irq_status() & m_enable) != '0) irq_rises++;
      m_irq = (irq_status() & m_enable) != '0;

      // Protocol
      if (pready && !(psel && penable)) fail("pready outside an access phase");
      if (pslverr && !pready) fail("pslverr without pready");
      if (!pready && prdata !== '0) fail("prdata outside an answer");

      // Decode
      if (psel && !m_decoded) begin
        m_decoded      = 1'b1;
        m_orphan       = penable;
        m_decode_cycle = cycle;
        m_addr         = paddr;
        m_write        = pwrite;
        m_wdata        = pwdata;
        m_strb         = pstrb;
        m_target       = classify(paddr, m_band);
        transfer_kind[m_target]++;
        if (first_after_reset) first_cycle_transfers++;
        if (m_orphan) orphan_accesses++;
        expected_local(m_target, m_band, paddr, pwrite, pstrb, m_expected, m_expected_err);
        if (m_target == GLOBAL && !pwrite && paddr[11:2] == 10'h002) begin
          m_time_high  = time_bus.t_now[63:32];
          m_time_phase = time_bus.phase;
        end
      end
      first_after_reset = 1'b0;

      // Forwarded requests
      forwarded = m_decoded && m_target inside {BAND, LOOP, TM, ACQ, HIST, CODE};
      case (m_target)
        LOOP:    port = PORT_LOOP;
        TM:      port = PORT_TM;
        ACQ:     port = PORT_ACQ;
        HIST:    port = PORT_HIST;
        CODE:    port = PORT_CODE + m_band;
        default: port = m_band;
      endcase
      for (int p = 0; p < PORTS; p++) begin
        if (port_req[p] && !(forwarded && p == port)) begin
          fail($sformatf("request on port %0d for target %0d", p, m_target));
        end
      end
      if (forwarded && cycle > m_decode_cycle && port_req[port]) begin
        logic [APB_ADDR_W-1:0] bus_addr;
        logic [31:0] bus_wdata;
        logic [3:0] bus_strb;
        logic bus_write;
        case (m_target)
          LOOP:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            loop_regs.addr, loop_regs.wdata, loop_regs.strb, loop_regs.write
          };
          TM:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            tm_regs.addr, tm_regs.wdata, tm_regs.strb, tm_regs.write
          };
          ACQ:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            acq_regs.addr, acq_regs.wdata, acq_regs.strb, acq_regs.write
          };
          HIST:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            hist_regs.addr, hist_regs.wdata, hist_regs.strb, hist_regs.write
          };
          CODE:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            code_regs.addr, code_regs.wdata, code_regs.strb, code_regs.write
          };
          default:
          {bus_addr, bus_wdata, bus_strb, bus_write} = {
            band_regs.addr, band_regs.wdata, band_regs.strb, band_regs.write
          };
        endcase
        if (bus_addr !== {m_addr[APB_ADDR_W-1:2], 2'b00} || bus_write !== m_write
            || (m_write && (bus_wdata !== m_wdata || bus_strb !== m_strb))) begin
          fail("forwarded request differs from the APB transfer");
        end
      end
      if (forwarded && cycle > m_decode_cycle + 1 && !port_req[port]) begin
        fail("forwarded request dropped before its answer");
      end

      // Answer
      if (m_decoded && psel && penable) begin
        if (!forwarded) begin
          if (pready !== (cycle == m_decode_cycle + 1)) begin
            fail($sformatf("local pready %0b in access cycle %0d", pready, cycle - m_decode_cycle));
          end
        end else begin
          if (pready !== (port_req[port] && port_ack[port])) begin
            fail("forwarded pready not in the answer cycle");
          end
          if (!pready) forwarded_waits++;
        end
      end
      if (m_decoded && pready) begin
        if (forwarded) begin
          m_expected_err = port_err[port];
          m_expected     = (m_write || port_err[port]) ? '0 : port_rdata[port];
        end
        if (pslverr !== m_expected_err) begin
          fail($sformatf(
               "%05h %s: pslverr %0b, expected %0b",
               m_addr,
               m_write ? "write" : "read",
               pslverr,
               m_expected_err
               ));
        end
        if (prdata !== m_expected) begin
          fail($sformatf("%05h read: %08h, expected %08h", m_addr, prdata, m_expected));
        end
        if (m_expected_err) error_kind[m_target]++;
        if (m_expected_err && m_write && m_target inside {STAGE, COMMIT}) begin
          if (m_pending[m_band]) locked_refusals++;
          else strobe_refusals++;
        end
        if (m_write && !m_expected_err) begin
          apply_write(clear, dump_clear, lock_clear);
        end
        transfers++;
        m_decoded = 1'b0;
      end

      // Interrupt causes: clears at this edge, then commit ends and events
      m_sticky &= ~clear;
      check_commits();
      for (int c = 0; c < CAUSES; c++) begin
        if (cause_in[c] && clear[CAUSE_BIT[c]]) clear_meets_event++;
        if (cause_in[c]) m_sticky[CAUSE_BIT[c]] = 1'b1;
      end
      for (int b = 0; b < NUM_BANDS; b++) begin
        if ((dump_done[b] & dump_clear[b]) != '0) clear_meets_event++;
        m_dump[b] = (m_dump[b] & ~dump_clear[b]) | dump_done[b];
        m_lock[b] = (m_lock[b] & ~lock_clear[b]) | lock_loss[b];
      end
    end
  end

  function automatic void apply_write(ref logic [IRQ_W-1:0] clear,
                                      ref logic [NUM_CHANNELS-1:0] dump_clear[NUM_BANDS],
                                      ref logic [NUM_CHANNELS-1:0] lock_clear[NUM_BANDS]);
    logic [31:0] written;
    int unsigned offset;
    int unsigned word;
    written = m_wdata & strobe_mask(m_strb);
    offset  = int'(m_addr[11:0]) & 'hFFC;
    case (m_target)
      GLOBAL: begin
        case (offset)
          'h020: clear = written[IRQ_W-1:0];
          'h024: m_enable = (m_enable & ~IRQ_W'(strobe_mask(m_strb))) | written[IRQ_W-1:0];
          'h030, 'h034: dump_clear[(offset-'h30)/4] = written[NUM_CHANNELS-1:0];
          'h040, 'h044: lock_clear[(offset-'h40)/4] = written[NUM_CHANNELS-1:0];
          default: ;
        endcase
      end
      STAGE: begin
        word = offset / 4;
        m_stage[m_band][word] = (m_stage[m_band][word] & ~(strobe_mask(m_strb) & field_mask(word)))
            | (written & field_mask(word));
      end
      COMMIT: begin
        m_pending[m_band]      = 1'b1;
        m_checked[m_band]      = 1'b0;
        m_requested[m_band]    = 1'b0;
        m_applied[m_band]      = 1'b0;
        m_commit_cycle[m_band] = cycle;
        m_channel[m_band]      = m_wdata[3:0];
        m_mode[m_band]         = m_wdata[9:8];
        m_fails[m_band]        = expected_fails(m_band, m_wdata[3:0], m_wdata[9:8]);
        m_memory_start[m_band] = m_wdata[9:8] == 2'd1
                              && (m_stage[m_band]['h00/4][24] || m_stage[m_band]['h24/4][24]);
        m_not_ready[m_band]    = 1'b0;
        commits_started++;
        for (int c = 0; c < 7; c++) begin
          if (m_fails[m_band][c]) check_seen[c]++;
        end
      end
      default: ;
    endcase
  endfunction

  // An invalid commit, or a memory-code start that finds READY low at the
  // edge after its write, ends CHECK_CYCLES cycles after the write. A valid
  // one requests in the next cycle and ends at the edge of taken.
  function automatic void end_commit(int unsigned b, dwk_commit_result_e outcome);
    m_pending[b] = 1'b0;
    m_status[b]  = (32'(outcome) << 4) | (32'(m_channel[b]) << 8);
    if (outcome == RESULT_INVALID) m_status[b] |= 32'(m_fails[b]) << 16;
    m_sticky[IRQ_COMMIT_DONE] = 1'b1;
    if (outcome inside {RESULT_INVALID, RESULT_NOT_READY}) m_sticky[IRQ_COMMIT_ERR] = 1'b1;
    if (outcome == RESULT_START_LATE) m_sticky[IRQ_START_LATE] = 1'b1;
    commits_ended++;
  endfunction

  function automatic void check_commits();
    for (int b = 0; b < NUM_BANDS; b++) begin
      bit request_due;
      request_due = m_pending[b] && m_fails[b] == '0 && !m_not_ready[b] && !m_requested[b]
                 && cycle == m_commit_cycle[b] + CHECK_CYCLES + 1;
      if (commit_bus.req[b] !== request_due) begin
        fail($sformatf(
             "band %0d commit request %0b, expected %0b", b, commit_bus.req[b], request_due));
      end
      if (m_pending[b] && cycle > m_commit_cycle[b] + CHECK_CYCLES) begin
        if (commit_bus.channel[b] !== m_channel[b] || commit_bus.mode[b] !== m_mode[b]) begin
          fail($sformatf("band %0d commit channel or mode changed", b));
        end
        if (commit_bus.cfg[b] !== expected_cfg(b)) begin
          fail($sformatf("band %0d commit configuration differs from the staging", b));
        end
      end
      if (request_due) m_requested[b] = 1'b1;
      if (!m_pending[b]) continue;

      if (cycle == m_commit_cycle[b] + 1) begin
        m_not_ready[b] = m_memory_start[b] && !code_ready[b];
      end
      if (m_fails[b] != '0) begin
        if (cycle == m_commit_cycle[b] + CHECK_CYCLES) begin
          end_commit(b, RESULT_INVALID);
          commits_invalid++;
        end
      end else if (m_not_ready[b]) begin
        if (cycle == m_commit_cycle[b] + CHECK_CYCLES) begin
          end_commit(b, RESULT_NOT_READY);
          commits_not_ready++;
        end
      end else if (m_requested[b]) begin
        if (applied[b]) begin
          m_applied[b] = 1'b1;
          m_result[b]  = result[b];
        end
        if (taken[b] && m_applied[b]) end_commit(b, m_result[b]);
      end
    end
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================
  // Signals are driven 1 ns after an edge and sampled at the edge. A
  // transfer is entered at an edge, and one cut by a reset returns with
  // aborted set.
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                     input logic [3:0] strobes, output logic [31:0] rdata, output bit err,
                     output bit aborted, input int cause = -1, input int dump_band = -1);
    aborted = 1'b0;
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address | APB_ADDR_W'($urandom_range(3));
    pwdata  = data;
    pstrb   = write ? strobes : 4'h0;
    pprot   = 3'($urandom);
    @(posedge clk);
    if (!rst_n) begin
      aborted = 1'b1;
      #1 psel = 1'b0;
      return;
    end
    #1;
    penable = 1'b1;
    if (cause >= 0) cause_directed[cause] = 1'b1;
    if (dump_band >= 0) dump_directed[dump_band] = NUM_CHANNELS'(1);
    do begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    #1;
    cause_directed = '0;
    dump_directed  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
  endtask

  logic [31:0] reply;
  bit reply_err;
  bit reply_aborted;
  bit random_idle = 1'b1;

  task automatic pause();
    if (random_idle) repeat ($urandom_range(3) == 0 ? $urandom_range(4) : 0) @(posedge clk);
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                           input logic [3:0] strobes = 4'hF);
    pause();
    apb(1'b1, address, data, strobes, reply, reply_err, reply_aborted);
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] address);
    pause();
    apb(1'b0, address, '0, 4'h0, reply, reply_err, reply_aborted);
  endtask

  function automatic logic [APB_ADDR_W-1:0] band_address(int unsigned b, int unsigned offset);
    return APB_ADDR_W'('h10000 + b * 'h4000 + offset);
  endfunction

  // ===========================================================================
  // Staging helpers
  // ===========================================================================
  // A configuration that passes every check: 1,023-chip Gold codes, K = 1,
  // 1 ms at 1/30 chip per sample.
  task automatic stage_valid(input int unsigned b);
    logic [31:0] words[STG_WORDS];
    foreach (words[w]) words[w] = $urandom & field_mask(w);
    words['h00/4] = 32'h000A_03FF;
    words['h04/4] = 32'h0204_0209;
    words['h08/4] = 32'h03FF_03FF;
    words['h10/4] = 32'h0000_0000;
    words['h24/4] = 32'h000A_03FF;
    words['h28/4] = 32'h0204_0209;
    words['h2C/4] = 32'h0155_02AA;
    words['h34/4] = 32'h0000_0319;
    words['h4C/4] = 32'h0000_0804;
    words['h50/4] = 32'h0000_0001;
    words['h54/4] = 32'h0888_8889;
    foreach (words[w]) write_reg(band_address(b, w * 4), words[w]);
  endtask

  task automatic commit_wait(input int unsigned b, input logic [31:0] command);
    write_reg(band_address(b, 'h100), command);
    @(posedge clk);
    while (m_pending[b]) @(posedge clk);
    read_reg(band_address(b, 'h104));
  endtask

  // One check fails at a time, then the staging is made valid again
  task automatic check_table(input int unsigned b);
    int unsigned refused_before;
    stage_valid(b);
    commit_wait(b, 32'h0000_0103);

    // Pilot and data code fields
    for (int g = 0; g < 2; g++) begin
      int unsigned base;
      base = g * 'h24;
      write_reg(band_address(b, base), 32'h0009_03FF);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h000F_03FF);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h000A_0000);
      commit_wait(b, 32'h0000_0003);
      // Memory codes: one word past the code SRAM, ending on its last word,
      // longer than 10,230 chips, and a length of zero
      write_reg(band_address(b, base + 'hC), 32'h0000_0FF1);
      write_reg(band_address(b, base), 32'h010A_03FF);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 'hC), 32'h0000_0FF0);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 'hC), 32'h0000_0000);
      write_reg(band_address(b, base), 32'h0100_27F7);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h0100_27F6);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h0100_0000);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h000E_3FFF);
      write_reg(band_address(b, base + 4), 32'h2001_2001);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 8), 32'h0000_2000);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base), 32'h000A_03FF);
      write_reg(band_address(b, base + 4), 32'h0204_0009);
      write_reg(band_address(b, base + 8), 32'h03FF_03FF);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 4), 32'h0404_0209);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 4), 32'h0204_0209);
      write_reg(band_address(b, base + 8), 32'h0400_0000);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 8), 32'h0000_03FF);
      write_reg(band_address(b, base + 'h10), 32'h0000_0065);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 'h10), 32'h0000_6464);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 'h10), 32'h0000_6364);
      commit_wait(b, 32'h0000_0003);
      write_reg(band_address(b, base + 'h10), 32'h0000_0500);
      commit_wait(b, 32'h0000_0003);
    end

    // Spacing
    write_reg(band_address(b, 'h4C), 32'h0000_0800);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h4C), 32'h0000_1011);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h4C), 32'h0000_0405);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h4C), 32'h0000_2110);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h4C), 32'h0000_2010);
    commit_wait(b, 32'h0000_0003);

    // K and the rate
    write_reg(band_address(b, 'h50), 32'h0000_0000);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h50), 32'h0000_0015);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h50), 32'h0000_0014);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h50), 32'h0000_0001);
    write_reg(band_address(b, 'h54), 32'h0000_0000);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h54), 32'hE000_0000);
    commit_wait(b, 32'h0000_0003);
    write_reg(band_address(b, 'h54), 32'hDFFF_FFFF);
    commit_wait(b, 32'h0000_0003);

    // Command fields
    write_reg(band_address(b, 'h54), 32'h0888_8889);
    commit_wait(b, 32'h0000_000C);
    commit_wait(b, 32'h0000_000B);
    commit_wait(b, 32'h0000_0300);
    commit_wait(b, 32'h0000_0200);
    commit_wait(b, 32'h0000_000F);

    // Memory-code starts during the clear, then after it
    stage_valid(b);
    write_reg(band_address(b, 'h0C), 32'h0000_0010);
    write_reg(band_address(b, 'h00), 32'h010A_03FF);
    hold_clear = 1'b1;
    repeat (2) @(posedge clk);
    commit_wait(b, 32'h0000_0104);
    commit_wait(b, 32'h0000_0004);
    commit_wait(b, 32'h0000_0204);
    write_reg(band_address(b, 'h54), 32'h0000_0000);
    commit_wait(b, 32'h0000_0104);
    write_reg(band_address(b, 'h54), 32'h0888_8889);
    write_reg(band_address(b, 'h00), 32'h000A_03FF);
    write_reg(band_address(b, 'h30), 32'h0000_0100);
    write_reg(band_address(b, 'h24), 32'h010A_03FF);
    commit_wait(b, 32'h0000_0105);
    hold_clear = 1'b0;
    while (!code_ready[b]) @(posedge clk);
    commit_wait(b, 32'h0000_0105);

    // READY rising at each cycle around the COMMIT write
    refused_before = commits_not_ready;
    for (int delay = 0; delay < 6; delay++) begin
      hold_clear = 1'b1;
      repeat (2) @(posedge clk);
      fork
        commit_wait(b, 32'h0000_0105);
        begin
          repeat (delay) @(posedge clk);
          hold_clear = 1'b0;
        end
      join
    end
    if (commits_not_ready == refused_before || commits_not_ready >= refused_before + 6) begin
      fail($sformatf("band %0d: %0d of 6 starts refused around the rise of READY", b,
                     commits_not_ready - refused_before));
    end
    stage_valid(b);
  endtask

  // Integration length at its two limits: for K * L samples-equivalent of
  // 30,658 and 613,832 the rate is the smallest or largest that passes, and
  // one step beyond fails. With k_last, the word of K and the reference code
  // is staged wrong first and written right just before each COMMIT.
  task automatic integration_limits(input int unsigned b, input int unsigned k,
                                    input int unsigned length, input bit use_data,
                                    input bit k_last = 1'b0);
    longint unsigned scaled;
    longint unsigned rates[4];
    bit passes[4];
    int unsigned fails_before;
    scaled   = longint'(k) * longint'(length) << 32;
    rates[0] = scaled / 30658;
    rates[1] = rates[0] + 1;
    rates[2] = (scaled + 613831) / 613832;
    rates[3] = rates[2] - 1;
    passes   = '{1'b1, 1'b0, 1'b1, 1'b0};
    stage_valid(b);
    write_reg(band_address(b, use_data ? 'h24 : 'h00), 32'h000E_0000 | length);
    write_reg(band_address(b, use_data ? 'h28 : 'h04), 32'h2001_2001);
    write_reg(band_address(b, use_data ? 'h00 : 'h24), 32'h000E_0001 | (length ^ 32'h5));
    write_reg(band_address(b, use_data ? 'h04 : 'h28), 32'h2001_2001);
    write_reg(band_address(b, 'h50), (32'(use_data) << 8) | k);
    foreach (rates[i]) begin
      if (rates[i] == 0 || rates[i] >= 64'hE000_0000) continue;
      if (k_last) begin
        write_reg(band_address(b, 'h50), (32'(!use_data) << 8) | (k == 1 ? 2 : 1));
      end
      write_reg(band_address(b, 'h54), rates[i][31:0]);
      if (k_last) begin
        write_reg(band_address(b, 'h50), (32'(use_data) << 8) | k);
      end
      fails_before = check_seen[5];
      commit_wait(b, 32'h0000_0002);
      if ((check_seen[5] == fails_before) != passes[i]) begin
        fail($sformatf(
             "K %0d L %0d rate %08h: integration check %s",
             k,
             length,
             rates[i],
             passes[i] ? "failed" : "passed"
             ));
      end
      if (passes[i]) integration_passes++;
      else integration_fails++;
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  function automatic logic [APB_ADDR_W-1:0] random_address();
    int unsigned b;
    int unsigned c;
    b = $urandom_range(NUM_BANDS);
    c = $urandom_range(NUM_CHANNELS);
    case ($urandom_range(
        11
    ))
      0: return APB_ADDR_W'($urandom_range(20) * 4);
      1: return APB_ADDR_W'('h1000 + $urandom_range(40) * 4);
      2, 3: return band_address(b, $urandom_range(43) * 4);
      4: return band_address(b, 'h100 + $urandom_range(2) * 4);
      5: return band_address(b, 'h800 + c * 'h40 + $urandom_range(15) * 4);
      6: return band_address(b, 'h1000 + c * 'h80 + $urandom_range(31) * 4);
      7: return APB_ADDR_W'('h2000 + $urandom_range(2) * 'h1000 + $urandom_range(127) * 4);
      8: return APB_ADDR_W'('h40000 + $urandom_range(1) * 'h8000 + $urandom_range(255) * 4);
      9: return APB_ADDR_W'($urandom);
      default: return APB_ADDR_W'('h020 + $urandom_range(9) * 4);
    endcase
  endfunction

  bit traffic_stop = 1'b0;

  task automatic random_traffic(input int unsigned transfers_wanted);
    for (int i = 0; i < transfers_wanted && !traffic_stop; i++) begin
      logic [APB_ADDR_W-1:0] address;
      address = random_address();
      pause();
      if ($urandom_range(60) == 0) begin
        stage_valid($urandom_range(NUM_BANDS - 1));
      end else if ($urandom_range(1) != 0) begin
        apb(1'b1, address, $urandom, 4'($urandom), reply, reply_err, reply_aborted);
      end else begin
        apb(1'b0, address, '0, 4'h0, reply, reply_err, reply_aborted);
      end
      if (reply_aborted) return;
    end
  endtask

  always @(posedge clk) begin
    if (random_causes && $urandom_range(5) == 0) begin
      cause_random <= CAUSES'(1 << $urandom_range(CAUSES - 1));
    end else begin
      cause_random <= '0;
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      dump_random[b] <= (random_causes && $urandom_range(
          7
      ) == 0) ? NUM_CHANNELS'(1 << $urandom_range(
          NUM_CHANNELS - 1
      )) : '0;
      lock_loss[b] <= (random_causes && $urandom_range(
          30
      ) == 0) ? NUM_CHANNELS'(1 << $urandom_range(
          NUM_CHANNELS - 1
      )) : '0;
    end
  end

  task automatic do_reset(input int unsigned cycles);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    model_reset();
    @(posedge clk);
    do_reset(3);
    first_cycle_transfers = 0;
    $display("tb_regs: %0d band(s), directed registers", NUM_BANDS);

    // Identity, time and unmapped blocks
    apb(1'b0, APB_ADDR_W'('h000), '0, 4'h0, reply, reply_err, reply_aborted);
    read_reg(APB_ADDR_W'('h004));
    read_reg(APB_ADDR_W'('h00C));
    read_reg(APB_ADDR_W'('h008));
    read_reg(APB_ADDR_W'('h00C));
    read_reg(APB_ADDR_W'('h010));
    write_reg(APB_ADDR_W'('h000), 32'h1);
    read_reg(APB_ADDR_W'('h014));
    read_reg(APB_ADDR_W'('h034));
    read_reg(APB_ADDR_W'('h2000));
    read_reg(APB_ADDR_W'('h3000));
    read_reg(APB_ADDR_W'('h4000));
    read_reg(APB_ADDR_W'('h40000));
    read_reg(APB_ADDR_W'('h48000));
    write_reg(APB_ADDR_W'('h40004), 32'h1234);
    read_reg(band_address(1, 'h000));
    read_reg(band_address(0, 'h0A0));
    read_reg(band_address(0, 'h108));
    read_reg(band_address(0, 'h830));
    read_reg(band_address(0, 'h1044));
    read_reg(band_address(0, 'h800 + 12 * 'h40));
    read_reg(band_address(0, 'h1000 + 12 * 'h80));
    read_reg(band_address(0, 'h2000));

    // Byte strobes on staging and IRQ_ENABLE
    write_reg(band_address(0, 'h54), 32'h1122_3344);
    write_reg(band_address(0, 'h54), 32'hAABB_CCDD, 4'h5);
    read_reg(band_address(0, 'h54));
    write_reg(band_address(0, 'h00), 32'hFFFF_FFFF, 4'hA);
    read_reg(band_address(0, 'h00));
    write_reg(APB_ADDR_W'('h024), 32'hFFFF_FFFF, 4'h3);
    read_reg(APB_ADDR_W'('h024));
    write_reg(APB_ADDR_W'('h024), 32'h0000_0000);

    // Forwarded windows with slow answers
    max_ack_wait = 12;
    for (int b = 0; b < NUM_BANDS; b++) begin
      read_reg(band_address(b, 'h800));
      write_reg(band_address(b, 'h804), 32'h5555_AAAA, 4'h6);
      read_reg(band_address(b, 'h800 + 11 * 'h40 + 'h1C));
      read_reg(band_address(b, 'h820));
      read_reg(band_address(b, 'h800 + 3 * 'h40 + 'h2C));
      read_reg(band_address(b, 'h1000));
      read_reg(band_address(b, 'h1000 + 11 * 'h80 + 'h40));
    end
    read_reg(APB_ADDR_W'('h1000));
    write_reg(APB_ADDR_W'('h100C), 32'h1);
    max_ack_wait = 5;

    // Interrupts: every cause, W1C, a clear that meets its event, summaries
    $display("tb_regs: interrupts");
    write_reg(APB_ADDR_W'('h024), 32'h001F_FFFF);
    for (int c = 0; c < CAUSES; c++) begin
      #1 cause_directed[c] = 1'b1;
      @(posedge clk);
      #1 cause_directed[c] = 1'b0;
      @(posedge clk);
    end
    read_reg(APB_ADDR_W'('h020));
    write_reg(APB_ADDR_W'('h020), 32'h0000_0003);
    read_reg(APB_ADDR_W'('h020));
    apb(1'b1, APB_ADDR_W'('h020), 32'h0000_7FFC, 4'hF, reply, reply_err, reply_aborted, 3);
    apb(1'b1, APB_ADDR_W'('h020), 32'h0000_7FFC, 4'hF, reply, reply_err, reply_aborted, 9);
    read_reg(APB_ADDR_W'('h020));
    write_reg(APB_ADDR_W'('h020), 32'hFFFF_FFFF, 4'h1);
    write_reg(APB_ADDR_W'('h020), 32'hFFFF_FFFF, 4'h2);
    read_reg(APB_ADDR_W'('h020));
    for (int b = 0; b < NUM_BANDS; b++) begin
      #1 dump_directed[b] = 12'hA5A;
      @(posedge clk);
      #1 dump_directed[b] = '0;
      @(posedge clk);
      read_reg(APB_ADDR_W'('h020));
      read_reg(APB_ADDR_W'('h030 + 4 * b));
      write_reg(APB_ADDR_W'('h030 + 4 * b), 32'h0000_0F0F, 4'h1);
      read_reg(APB_ADDR_W'('h030 + 4 * b));
      apb(1'b1, APB_ADDR_W'('h030 + 4 * b), 32'hFFFF_FFFF, 4'hF, reply, reply_err, reply_aborted,
          -1, b);
      read_reg(APB_ADDR_W'('h030 + 4 * b));
      write_reg(APB_ADDR_W'('h030 + 4 * b), 32'hFFFF_FFFF);
    end
    write_reg(APB_ADDR_W'('h020), 32'h0000_0001);
    read_reg(APB_ADDR_W'('h020));

    // Commit checks and sequencing
    $display("tb_regs: commit checks");
    for (int b = 0; b < NUM_BANDS; b++) begin
      check_table(b);
    end
    integration_limits(0, 1, 15329, 1'b0);
    integration_limits(0, 1, 1023, 1'b0);
    integration_limits(0, 20, 1023, 1'b1);
    integration_limits(NUM_BANDS - 1, 4, 4092, 1'b0);
    integration_limits(0, 20, 16383, 1'b1);
    integration_limits(0, 7, 10230, 1'b0);
    integration_limits(0, 20, 1023, 1'b1, 1'b1);
    integration_limits(NUM_BANDS - 1, 4, 4092, 1'b0, 1'b1);

    // Locked staging and a second COMMIT while pending
    $display("tb_regs: commit sequencing");
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int i = 0; i < 8; i++) begin
        stage_valid(b);
        random_idle = 1'b0;
        write_reg(band_address(b, 'h100), 32'h0000_0100 | $urandom_range(11));
        write_reg(band_address(b, 'h100), 32'h0000_0000);
        write_reg(band_address(b, $urandom_range(39) * 4), $urandom);
        read_reg(band_address(b, 'h104));
        read_reg(band_address(b, 'h054));
        random_idle = 1'b1;
        @(posedge clk);
        while (m_pending[b]) @(posedge clk);
        read_reg(band_address(b, 'h104));
        read_reg(APB_ADDR_W'('h020));
        write_reg(APB_ADDR_W'('h020), 32'h0000_001C);
      end
    end
    write_reg(band_address(0, 'h100), 32'h0000_0001, 4'h7);

    // Reset while a commit waits for the band
    stage_valid(0);
    write_reg(band_address(0, 'h100), 32'h0000_0105);
    repeat (4) @(posedge clk);
    do_reset(1);
    apb(1'b0, band_address(0, 'h104), '0, 4'h0, reply, reply_err, reply_aborted);
    read_reg(band_address(0, 'h054));

    // Access in the first cycle after reset, and one set up during reset
    @(posedge clk);
    do_reset(2);
    apb(1'b0, APB_ADDR_W'('h000), '0, 4'h0, reply, reply_err, reply_aborted);
    #1;
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = APB_ADDR_W'('h004);
    @(posedge clk);
    #1;
    penable = 1'b1;
    rst_n   = 1'b1;
    do @(posedge clk); while (!pready);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);

    // Random traffic with resets in mid-transfer and mid-commit
    $display("tb_regs: random traffic");
    random_causes = 1'b1;
    for (int round = 0; round < 8; round++) begin
      write_reg(APB_ADDR_W'('h024), 32'h001F_0F0C);
      repeat (40) @(posedge clk);
      write_reg(APB_ADDR_W'('h020), 32'hFFFF_FFFF);
      traffic_stop = 1'b0;
      fork
        random_traffic(100_000);
        begin
          repeat (2000 + $urandom_range(4000)) @(posedge clk);
          do_reset(1 + $urandom_range(3));
          traffic_stop = 1'b1;
        end
      join
      traffic_stop = 1'b0;
      apb(1'b0, random_address(), '0, 4'h0, reply, reply_err, reply_aborted);
      random_traffic(20);
    end
    random_causes = 1'b0;
    repeat (20) @(posedge clk);
    summary();
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  function automatic void require(string name, int unsigned count, int unsigned least);
    $display("  %0s: %0d", name, count);
    if (count < least) begin
      fail($sformatf("%s: %0d, expected at least %0d", name, count, least));
    end
  endfunction

  task automatic summary();
    static
    string
    names[11] = '{
        "unmapped",
        "global",
        "staging",
        "COMMIT",
        "COMMIT_STATUS",
        "band",
        "loops",
        "tm",
        "acquisition",
        "histograms",
        "code SRAM"
    };
    $display("tb_regs summary after %0d cycles", cycle);
    require("transfers", transfers, 5000);
    foreach (names[t]) begin
      require($sformatf("transfers to %0s", names[t]), transfer_kind[t], 20);
    end
    require("unmapped errors", error_kind[UNMAPPED], 20);
    require("forwarded errors", error_kind[BAND] + error_kind[LOOP] + error_kind[TM]
            + error_kind[ACQ] + error_kind[HIST] + error_kind[CODE], 20);
    require("forwarded wait cycles", forwarded_waits, 200);
    require("commits", commits_started, 60);
    require("commits ended", commits_ended, 60);
    require("invalid commits", commits_invalid, 30);
    require("memory starts refused before READY", commits_not_ready, 2 * NUM_BANDS);
    for (int c = 0; c < 7; c++) require($sformatf("failures of check %0d", c), check_seen[c], 2);
    require("integration limit passes", integration_passes, 6);
    require("integration limit failures", integration_fails, 6);
    require("writes refused while pending", locked_refusals, 8 * NUM_BANDS);
    require("COMMIT refused for its strobes", strobe_refusals, 1);
    require("clears meeting their event", clear_meets_event, 3);
    require("irq rises", irq_rises, 10);
    require("resets in mid-traffic", busy_resets, 3);
    require("setups in the first cycle after reset", first_cycle_transfers, 3);
    require("access phases without a setup", orphan_accesses, 1);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

endmodule
