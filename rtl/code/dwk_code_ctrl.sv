// =============================================================================
// dwk_code_ctrl.sv : code SRAM registers and APB window
// =============================================================================

module dwk_code_ctrl
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int BAND       = 0,
    parameter int GENERATORS = 2 * CHANNELS
) (
    input  logic                              clk,
    input  logic                              rst_n,
           dwk_bus_if.slave                   code_regs,
    output logic                              host_req,
    output logic                              host_write,
    output logic            [CODE_ADDR_W-1:0] host_addr,
    output logic            [CODE_WORD_W-1:0] host_wdata,
    input  logic                              host_grant,
    input  logic                              host_valid,
    input  logic            [CODE_WORD_W-1:0] read_data,
    input  logic                              ready,
    output logic            [ INTERVAL_W-1:0] scrub_interval,
    output logic                              scrub_restart,
    input  logic            [CODE_ADDR_W-1:0] scrub_addr,
    input  logic                              error_single,
    input  logic                              error_double,
    input  logic            [CODE_ADDR_W-1:0] error_addr,
    input  logic            [ GENERATORS-1:0] underrun,
    output logic                              ecc_single,
    output logic                              ecc_double,
    output logic                              code_underrun
);

  localparam int WINDOW_BIT = 18;
  localparam int HIGH_BIT = 2;
  localparam int WORD_LSB = 3;
  localparam int FLAGS_W = 2 * CHANNELS;
  localparam int CLEAR_SINGLE = 0;
  localparam int CLEAR_DOUBLE = 1;
  localparam int CLEAR_UNDERRUN = 2;

  if (GENERATORS > FLAGS_W) begin : g_generators_check
    $error("dwk_code_ctrl has %0d underrun flags", FLAGS_W);
  end

  // ===========================================================================
  // Request decode
  // ===========================================================================
  logic                  req;
  logic                  window;
  logic                  high;
  logic                  full_strobe;
  logic [           7:0] offset;
  logic                  sram_access;
  logic                  immediate;
  logic                  served;
  logic                  ack;
  logic                  err;
  logic [APB_DATA_W-1:0] rdata;
  logic                  local_err;
  logic [APB_DATA_W-1:0] local_rdata;
  logic [APB_DATA_W-1:0] held_low;
  logic                  low_write;
  logic                  scrub_write;
  logic                  clear_write;

  // Accesses arrive the cycle after their APB setup cycle, so they take READY
  // one cycle late. A CODE_STATUS read then shows the value of its setup
  // cycle and agrees with the commit check, which takes READY undelayed in
  // the cycle after a COMMIT write completes.
  logic setup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_ready <= 1'b0;
    end else begin
      setup_ready <= ready;
    end
  end

  assign req = code_regs.req[BAND];
  assign window = code_regs.addr[WINDOW_BIT];
  assign high = code_regs.addr[HIGH_BIT];
  assign offset = code_regs.addr[7:0];
  assign full_strobe = code_regs.strb == 4'hF;

  // A window read, or a write of the high half, goes to the array. Writes of
  // the low half, registers and refused accesses answer in the next cycle.
  assign sram_access = req && window && setup_ready && (!code_regs.write || high && full_strobe);
  assign immediate = req && !ack && !served && !sram_access;

  assign host_req = sram_access && !ack && !served;
  assign host_write = code_regs.write;
  assign host_addr = code_regs.addr[WORD_LSB+:CODE_ADDR_W];
  assign host_wdata = {code_regs.wdata, held_low};

  // Window writes of the low half
  assign low_write = immediate && window && setup_ready && code_regs.write && !high && full_strobe;
  assign scrub_write = immediate && !window && code_regs.write && offset == CODE_SCRUB;
  assign clear_write = immediate && !window && code_regs.write && offset == CODE_CLEAR
                    && code_regs.strb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_low <= '0;
    end else if (low_write) begin
      held_low <= code_regs.wdata;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [    COUNT_W-1:0] single_count;
  logic [    COUNT_W-1:0] double_count;
  logic [CODE_ADDR_W-1:0] single_addr;
  logic [CODE_ADDR_W-1:0] double_addr;
  logic [    FLAGS_W-1:0] underrun_flags;
  logic [    FLAGS_W-1:0] underrun_raised;
  logic [    COUNT_W-1:0] single_counted;
  logic [    COUNT_W-1:0] double_counted;
  logic                   clear_single;
  logic                   clear_double;
  logic                   clear_underrun;

  assign clear_single   = clear_write && code_regs.wdata[CLEAR_SINGLE];
  assign clear_double   = clear_write && code_regs.wdata[CLEAR_DOUBLE];
  assign clear_underrun = clear_write && code_regs.wdata[CLEAR_UNDERRUN];

  // Scrub interval, byte strobes honoured
  // The restart follows the write by a cycle, so the scrubber reloads its
  // wait from the new interval.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_restart <= 1'b0;
    end else begin
      scrub_restart <= scrub_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_interval <= '0;
    end else if (scrub_write) begin
      for (int byte_index = 0; byte_index < INTERVAL_W / 8; byte_index++) begin
        if (code_regs.strb[byte_index]) begin
          scrub_interval[byte_index*8+:8] <= code_regs.wdata[byte_index*8+:8];
        end
      end
    end
  end

  // Error counts
  // A clear in the cycle of an error clears first and then counts the error.
  // The clear decode is late, so it only picks between the cleared and the
  // counted value, and the saturating increment never waits for it.
  assign single_counted = (error_single && single_count != '1) ? single_count + 1'b1 : single_count;
  assign double_counted = (error_double && double_count != '1) ? double_count + 1'b1 : double_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      single_count <= '0;
      double_count <= '0;
      single_addr  <= '0;
      double_addr  <= '0;
    end else begin
      single_count <= clear_single ? COUNT_W'(error_single) : single_counted;
      double_count <= clear_double ? COUNT_W'(error_double) : double_counted;
      if (error_single) begin
        single_addr <= error_addr;
      end
      if (error_double) begin
        double_addr <= error_addr;
      end
    end
  end

  // Underrun flags, a flag raised in the cycle of a clear stays set
  always_comb begin
    underrun_raised                 = '0;
    underrun_raised[GENERATORS-1:0] = underrun;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underrun_flags <= '0;
    end else begin
      underrun_flags <= (clear_underrun ? '0 : underrun_flags) | underrun_raised;
    end
  end

  // Register reads and refusals
  always_comb begin
    local_rdata = '0;
    local_err   = 1'b0;
    if (window) begin
      local_err = 1'b1;
    end else begin
      case (offset)
        CODE_STATUS:          local_rdata = APB_DATA_W'(setup_ready);
        CODE_SCRUB:           local_rdata = APB_DATA_W'(scrub_interval);
        CODE_SCRUB_ADDR:      local_rdata = APB_DATA_W'(scrub_addr);
        CODE_ECC_SINGLE:      local_rdata = APB_DATA_W'(single_count);
        CODE_ECC_SINGLE_ADDR: local_rdata = APB_DATA_W'(single_addr);
        CODE_ECC_DOUBLE:      local_rdata = APB_DATA_W'(double_count);
        CODE_ECC_DOUBLE_ADDR: local_rdata = APB_DATA_W'(double_addr);
        CODE_UNDERRUN:        local_rdata = APB_DATA_W'(underrun_flags);
        CODE_CLEAR:           local_rdata = '0;
        default:              local_err = 1'b1;
      endcase
      if (code_regs.write && offset != CODE_SCRUB && offset != CODE_CLEAR) begin
        local_err = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================
  // The bus holds the request until the acknowledge, and drops it at the edge
  // that ends the acknowledge cycle, so neither path may start again while
  // ack is high. A window read answers in the cycle its word is delivered,
  // which keeps the worst wait behind 24 generators within 32 cycles.
  logic                  answered;
  logic [APB_DATA_W-1:0] answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served   <= 1'b0;
      answered <= 1'b0;
      err      <= 1'b0;
      answer   <= '0;
    end else begin
      served   <= host_grant || served && !ack;
      answered <= immediate || host_grant && host_write;
      err      <= immediate && !low_write && local_err;
      answer   <= (immediate && !code_regs.write && !local_err) ? local_rdata : '0;
    end
  end

  always_comb begin
    ack   = answered || host_valid;
    rdata = answer;
    if (host_valid) begin
      rdata = high ? read_data[CODE_WORD_W-1:APB_DATA_W] : read_data[APB_DATA_W-1:0];
    end
  end

  assign code_regs.ack[BAND]   = ack;
  assign code_regs.err[BAND]   = err;
  assign code_regs.rdata[BAND] = rdata;

  // ===========================================================================
  // Events
  // ===========================================================================
  assign ecc_single    = error_single;
  assign ecc_double    = error_double;
  assign code_underrun = |underrun;

endmodule
