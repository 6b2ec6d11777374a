// =============================================================================
// tb_code_harness.svh : code unit instance, clock, register bus and check bits
// =============================================================================

  localparam int STORED_W = CODE_WORD_W + CODE_CHECK_W;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  `include "tb_unit.svh"

  // ===========================================================================
  // Design
  // ===========================================================================

  dwk_time_if #(.NUM_BANDS(1)) time_bus ();
  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();
  dwk_bus_if #(.PORTS(1)) code_regs ();
  dwk_fill_if #(.NUM_BANDS(1)) fill ();
  logic ecc_single;
  logic ecc_double;
  logic code_underrun;
  logic code_ready;

  dwk_code #(
      .NUM_BANDS   (1),
      .BAND        (0),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_in      (time_bus),
      .chan         (chan),
      .code_regs    (code_regs),
      .fill         (fill),
      .ecc_single   (ecc_single),
      .ecc_double   (ecc_double),
      .code_underrun(code_underrun),
      .code_ready   (code_ready)
  );

  initial begin
    time_bus.tick = 1'b0;
    time_bus.t_now = '0;
    time_bus.phase = '0;
    time_bus.sample_i = '0;
    time_bus.sample_q = '0;
    chan.arm = '0;
    chan.start = '0;
    chan.boundary = '0;
    chan.running = '0;
    chan.cfg = '0;
    chan.chip_advance = '0;
    chan.code_frac = '0;
    code_regs.req = '0;
    code_regs.write = 1'b0;
    code_regs.addr = '0;
    code_regs.wdata = '0;
    code_regs.strb = '0;
    fill.req = '0;
    fill.addr = '0;
  end

  // ===========================================================================
  // Check bits
  // ===========================================================================

  // Columns built from the rule, not from the design's table
  logic [CODE_CHECK_W-1:0] columns[CODE_WORD_W];

  initial begin
    int index;
    index = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        columns[index] = CODE_CHECK_W'(value);
        index++;
      end
    end
    for (int shift = 0; shift < 8; shift++) begin
      columns[index+shift] = CODE_CHECK_W'((16'h1F1F << shift) >> 8);
    end
  end

  function automatic logic [STORED_W-1:0] stored(input logic [CODE_WORD_W-1:0] data);
    logic [CODE_CHECK_W-1:0] check;
    check = '0;
    for (int index = 0; index < CODE_WORD_W; index++) begin
      if (data[index]) begin
        check ^= columns[index];
      end
    end
    return {check, data};
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================

  // One access, held until the acknowledge
  task automatic bus(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                     output logic [APB_DATA_W-1:0] rdata, output logic err);
    int wait_cycles;
    code_regs.req[0] <= 1'b1;
    code_regs.write  <= write;
    code_regs.addr   <= addr;
    code_regs.wdata  <= wdata;
    code_regs.strb   <= strb;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!code_regs.ack[0]);
    rdata = code_regs.rdata[0];
    err   = code_regs.err[0];
    code_regs.req[0] <= 1'b0;
    if (wait_cycles > 32) begin
      fail($sformatf("access to 0x%05x answered after %0d cycles", addr, wait_cycles));
    end
    @(posedge clk);
  endtask
