// =============================================================================
// dwk_regs_apb.sv : APB4 slave, address decode and forwarding
// =============================================================================

module dwk_regs_apb
  import dwk_pkg::*;
  import dwk_regs_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Local registers
    input  logic             [ NUM_BANDS-1:0] commit_pending,
    output dwk_regs_decode_t                  decode,
    output logic                              decode_fire,
    input  logic             [APB_DATA_W-1:0] local_rdata,
    output dwk_regs_decode_t                  access,
    output logic                              local_write,
    output logic             [          11:0] access_offset,
    output logic             [APB_DATA_W-1:0] access_wdata,
    output logic             [           3:0] access_strb,

    // Forwarding
    dwk_bus_if.master band_regs,
    dwk_bus_if.master loop_regs,
    dwk_bus_if.master tm_regs,
    dwk_bus_if.master acq_regs,
    dwk_bus_if.master hist_regs,
    dwk_bus_if.master code_regs
);

  // ===========================================================================
  // Address decode
  // ===========================================================================
  function automatic dwk_regs_decode_t decode_address(input logic [APB_ADDR_W-1:2] address);
    logic [   BLOCK_W-1:0] block;
    logic [          11:0] global_offset;
    logic [BAND_SEL_W-1:0] band;
    logic [          13:0] offset;
    logic [           4:0] window;
    logic                  band_valid;
    logic                  global_valid;
    logic [BAND_SEL_W-1:0] code_band;

    block                 = address[APB_ADDR_W-1:12];
    global_offset         = {address[11:2], 2'b00};
    band                  = address[15:14];
    offset                = {address[13:2], 2'b00};
    band_valid            = 32'(band) < NUM_BANDS;

    decode_address.target = TARGET_NONE;
    decode_address.band   = band[0];
    code_band             = '0;

    // Global block
    global_valid          = 1'b0;
    case (global_offset)
      REG_ID, REG_CONFIG, REG_TIME_LO, REG_TIME_HI, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE:
      global_valid = 1'b1;
      REG_DUMP_READY, REG_LOCK_LOSS: global_valid = 1'b1;
      REG_DUMP_READY + 12'h4, REG_LOCK_LOSS + 12'h4: global_valid = NUM_BANDS > 1;
      default: global_valid = 1'b0;
    endcase

    if (block == ADDR_GLOBAL[APB_ADDR_W-1:12]) begin
      if (global_valid) begin
        decode_address.target = TARGET_GLOBAL;
      end
    end else if (block == ADDR_TM[APB_ADDR_W-1:12]) begin
      decode_address.target = TARGET_TM;
    end else if (block == ADDR_ACQ[APB_ADDR_W-1:12]) begin
      decode_address.target = TARGET_ACQ;
    end else if (block == ADDR_FE[APB_ADDR_W-1:12]) begin
      decode_address.target = TARGET_HIST;
    end else if (block == ADDR_CODE_CTRL[APB_ADDR_W-1:12]) begin
      // Code SRAM control, one 0x100 window per band
      code_band = {1'b0, address[8]};
      decode_address.band = code_band[0];
      if (address[11:9] == 3'd0 && 32'(code_band) < NUM_BANDS) begin
        decode_address.target = TARGET_CODE;
      end
    end else if (address[APB_ADDR_W-1:16] == ADDR_CODE_RAM[APB_ADDR_W-1:16]) begin
      // Code SRAM window, 0x8000 per band
      code_band = {1'b0, address[15]};
      decode_address.band = code_band[0];
      if (32'(code_band) < NUM_BANDS) begin
        decode_address.target = TARGET_CODE;
      end
    end else if (address[APB_ADDR_W-1:16] == ADDR_BAND[APB_ADDR_W-1:16] && band_valid) begin
      // Band block
      if (offset[13:8] == BAND_STAGE[13:8]) begin
        if (32'(offset[7:2]) < STG_WORDS) begin
          decode_address.target = TARGET_STAGE;
        end
      end else if (offset == BAND_COMMIT) begin
        decode_address.target = TARGET_COMMIT;
      end else if (offset == BAND_COMMIT_ST) begin
        decode_address.target = TARGET_COMMIT_STATUS;
      end else if (offset[13:11] == BAND_CHANNEL[13:11]) begin
        window = offset[10:6];
        if (32'(window) < NUM_CHANNELS) begin
          if (offset[5:0] < CHW_LOOP_STATUS) begin
            decode_address.target = TARGET_BAND;
          end else if (offset[5:0] <= CHW_UPDATES) begin
            decode_address.target = TARGET_LOOP;
          end
        end
      end else if (offset[13:12] == BAND_DUMP[13:12]) begin
        window = offset[11:7];
        if (32'(window) < NUM_CHANNELS && 32'(offset[6:2]) < DUMP_WORDS) begin
          decode_address.target = TARGET_BAND;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Transfer state
  // ===========================================================================
  // A transfer is decoded in its setup cycle, so local registers answer in
  // the first access cycle. An access phase that was never seen in setup
  // (setup during reset) is decoded on its own and answered one cycle later.
  logic                  busy;
  logic                  band_pending;
  logic                  local_err;
  logic                  access_err;
  logic [APB_DATA_W-1:0] access_rdata;
  logic                  access_write;
  logic                  is_local;
  logic                  forward_ack;
  logic                  forward_err;
  logic [APB_DATA_W-1:0] forward_rdata;
  logic                  response;
  logic [ NUM_BANDS-1:0] band_req;
  logic                  loop_req;
  logic                  tm_req;
  logic                  acq_req;
  logic                  hist_req;
  logic [ NUM_BANDS-1:0] code_req;
  logic [APB_ADDR_W-1:0] access_addr;
  logic                  global_read_only;

  // Byte address bits are ignored
  logic                  unused_byte_address;

  assign unused_byte_address = ^paddr[1:0];
  assign decode = decode_address(paddr[APB_ADDR_W-1:2]);
  assign access_offset = access_addr[11:0];
  assign decode_fire = psel && !busy;

  // Read-only global registers
  assign global_read_only = paddr[11:2] == REG_ID[11:2] || paddr[11:2] == REG_CONFIG[11:2]
      || paddr[11:2] == REG_TIME_LO[11:2] || paddr[11:2] == REG_TIME_HI[11:2]
      || paddr[11:2] == REG_STATUS[11:2];

  // Locked staging and command registers
  always_comb begin
    band_pending = 1'b0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (32'(decode.band) == b) begin
        band_pending = commit_pending[b];
      end
    end

    case (decode.target)
      TARGET_NONE:          local_err = 1'b1;
      TARGET_STAGE:         local_err = pwrite && band_pending;
      TARGET_COMMIT:        local_err = pwrite && (band_pending || pstrb != 4'hF);
      TARGET_COMMIT_STATUS: local_err = pwrite;
      TARGET_GLOBAL:        local_err = pwrite && global_read_only;
      default:              local_err = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      access       <= '{target: TARGET_NONE, band: 1'b0};
      access_err   <= 1'b0;
      access_rdata <= '0;
      access_write <= 1'b0;
      access_addr  <= '0;
      access_wdata <= '0;
      access_strb  <= '0;
    end else if (decode_fire) begin
      busy         <= 1'b1;
      access       <= decode;
      access_err   <= local_err;
      access_rdata <= pwrite ? '0 : local_rdata;
      access_write <= pwrite;
      access_addr  <= {paddr[APB_ADDR_W-1:2], 2'b00};
      access_wdata <= pwdata;
      access_strb  <= pwrite ? pstrb : 4'h0;
    end else if (response) begin
      busy <= 1'b0;
    end
  end

  // ===========================================================================
  // Forwarding
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_req <= '0;
      loop_req <= 1'b0;
      tm_req   <= 1'b0;
      acq_req  <= 1'b0;
      hist_req <= 1'b0;
      code_req <= '0;
    end else if (decode_fire) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        band_req[b] <= decode.target == TARGET_BAND && 32'(decode.band) == b;
        code_req[b] <= decode.target == TARGET_CODE && 32'(decode.band) == b;
      end
      loop_req <= decode.target == TARGET_LOOP;
      tm_req   <= decode.target == TARGET_TM;
      acq_req  <= decode.target == TARGET_ACQ;
      hist_req <= decode.target == TARGET_HIST;
    end else begin
      band_req <= band_req & ~band_regs.ack;
      loop_req <= loop_req && !loop_regs.ack[0];
      tm_req   <= tm_req && !tm_regs.ack[0];
      acq_req  <= acq_req && !acq_regs.ack[0];
      hist_req <= hist_req && !hist_regs.ack[0];
      code_req <= code_req & ~code_regs.ack;
    end
  end

  assign band_regs.req   = band_req;
  assign band_regs.write = access_write;
  assign band_regs.addr  = access_addr;
  assign band_regs.wdata = access_wdata;
  assign band_regs.strb  = access_strb;
  assign loop_regs.req   = loop_req;
  assign loop_regs.write = access_write;
  assign loop_regs.addr  = access_addr;
  assign loop_regs.wdata = access_wdata;
  assign loop_regs.strb  = access_strb;
  assign tm_regs.req     = tm_req;
  assign tm_regs.write   = access_write;
  assign tm_regs.addr    = access_addr;
  assign tm_regs.wdata   = access_wdata;
  assign tm_regs.strb    = access_strb;
  assign acq_regs.req    = acq_req;
  assign acq_regs.write  = access_write;
  assign acq_regs.addr   = access_addr;
  assign acq_regs.wdata  = access_wdata;
  assign acq_regs.strb   = access_strb;
  assign hist_regs.req   = hist_req;
  assign hist_regs.write = access_write;
  assign hist_regs.addr  = access_addr;
  assign hist_regs.wdata = access_wdata;
  assign hist_regs.strb  = access_strb;
  assign code_regs.req   = code_req;
  assign code_regs.write = access_write;
  assign code_regs.addr  = access_addr;
  assign code_regs.wdata = access_wdata;
  assign code_regs.strb  = access_strb;

  always_comb begin
    forward_ack   = 1'b0;
    forward_err   = 1'b0;
    forward_rdata = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (band_req[b] && band_regs.ack[b]) begin
        forward_ack   = 1'b1;
        forward_err   = band_regs.err[b];
        forward_rdata = band_regs.rdata[b];
      end
    end
    if (loop_req && loop_regs.ack[0]) begin
      forward_ack   = 1'b1;
      forward_err   = loop_regs.err[0];
      forward_rdata = loop_regs.rdata[0];
    end
    if (tm_req && tm_regs.ack[0]) begin
      forward_ack   = 1'b1;
      forward_err   = tm_regs.err[0];
      forward_rdata = tm_regs.rdata[0];
    end
    if (acq_req && acq_regs.ack[0]) begin
      forward_ack   = 1'b1;
      forward_err   = acq_regs.err[0];
      forward_rdata = acq_regs.rdata[0];
    end
    if (hist_req && hist_regs.ack[0]) begin
      forward_ack   = 1'b1;
      forward_err   = hist_regs.err[0];
      forward_rdata = hist_regs.rdata[0];
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (code_req[b] && code_regs.ack[b]) begin
        forward_ack   = 1'b1;
        forward_err   = code_regs.err[b];
        forward_rdata = code_regs.rdata[b];
      end
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================
  // The master holds the access phase while busy, so pready does not wait
  // for psel and penable, which keeps the APB inputs out of its path. A
  // refused local read is zeroed here rather than in the setup cycle, to
  // keep the error decode off the read data registers.
  assign is_local = !(access.target inside {TARGET_BAND, TARGET_LOOP, TARGET_TM, TARGET_ACQ,
                                            TARGET_HIST, TARGET_CODE});
  assign response = rst_n && busy && (is_local || forward_ack);
  assign local_write = response && is_local && access_write && !access_err;

  assign pready = response;
  assign pslverr = response && (is_local ? access_err : forward_err);

  always_comb begin
    prdata = '0;
    if (response && !access_write) begin
      if (is_local) begin
        prdata = access_err ? '0 : access_rdata;
      end else if (!forward_err) begin
        prdata = forward_rdata;
      end
    end
  end

endmodule
