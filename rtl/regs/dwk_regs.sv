// =============================================================================
// dwk_regs.sv : APB registers, channel commit and interrupts
// =============================================================================

module dwk_regs
  import dwk_pkg::*;
  import dwk_regs_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Units
    dwk_time_if.sink   time_in,
    dwk_commit_if.regs commit,
    dwk_bus_if.master  band_regs,
    dwk_bus_if.master  loop_regs,
    dwk_bus_if.master  tm_regs,
    dwk_bus_if.master  acq_regs,
    dwk_bus_if.master  hist_regs,
    dwk_bus_if.master  code_regs,

    // Interrupt events
    input logic                                   strobe_fault,
    input logic                                   strobe_skew,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_done,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss,
    input logic                                   loop_overrun,
    input logic                                   epoch_late,
    input logic                                   meas_ready,
    input logic                                   meas_overflow,
    input logic                                   pps_late,
    input logic                                   pps_fired,
    input logic                                   event_tagged,
    input logic                                   event_overflow,
    input logic                                   hist_ready,
    input logic                                   acq_done,
    input logic                                   acq_queue_full,
    input logic [NUM_BANDS-1:0]                   ecc_single,
    input logic [NUM_BANDS-1:0]                   ecc_double,
    input logic [NUM_BANDS-1:0]                   code_underrun,

    // Code SRAM clear ended
    input logic [NUM_BANDS-1:0] code_ready
);

  dwk_regs_decode_t                                    decode;
  logic                                                decode_fire;
  logic             [APB_DATA_W-1:0]                   local_rdata;
  dwk_regs_decode_t                                    access;
  logic                                                local_write;
  logic             [          11:0]                   access_offset;
  logic             [APB_DATA_W-1:0]                   access_wdata;
  logic             [           3:0]                   access_strb;

  logic             [ NUM_BANDS-1:0]                   pending;
  logic             [ NUM_BANDS-1:0][            31:0] stage_rdata;
  logic             [ NUM_BANDS-1:0][            31:0] commit_status;
  logic             [          31:0]                   band_stage_rdata;
  logic             [          31:0]                   band_commit_status;
  logic             [ NUM_BANDS-1:0]                   commit_done;
  logic             [ NUM_BANDS-1:0]                   commit_error;
  logic             [ NUM_BANDS-1:0]                   commit_late;

  logic             [     IRQ_W-1:0]                   cause_set;
  logic             [     IRQ_W-1:0]                   irq_status;
  logic             [     IRQ_W-1:0]                   irq_enable;
  logic             [ NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_ready;
  logic             [ NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_lost;
  logic                                                status_clear;
  logic                                                enable_write;
  logic             [ NUM_BANDS-1:0]                   dump_clear;
  logic             [ NUM_BANDS-1:0]                   lock_clear;

  logic             [          31:0]                   time_high;
  logic             [   PHASE_W-1:0]                   time_phase;
  logic                                                unused_apb;

  assign unused_apb = ^{pprot, penable};

  // ===========================================================================
  // APB slave
  // ===========================================================================
  dwk_regs_apb #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .commit_pending(pending),
      .decode        (decode),
      .decode_fire   (decode_fire),
      .local_rdata   (local_rdata),
      .access        (access),
      .local_write   (local_write),
      .access_offset (access_offset),
      .access_wdata  (access_wdata),
      .access_strb   (access_strb),
      .band_regs     (band_regs),
      .loop_regs     (loop_regs),
      .tm_regs       (tm_regs),
      .acq_regs      (acq_regs),
      .hist_regs     (hist_regs),
      .code_regs     (code_regs)
  );

  // ===========================================================================
  // Global registers
  // ===========================================================================
  // A TIME_LO read holds the upper word and the phase of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_high  <= '0;
      time_phase <= '0;
    end else if (decode_fire && !pwrite && decode.target == TARGET_GLOBAL
                 && paddr[11:2] == REG_TIME_LO[11:2]) begin
      time_high  <= time_in.t_now[63:32];
      time_phase <= time_in.phase;
    end
  end

  function automatic logic [31:0] global_read(input logic [11:0] offset);
    global_read = '0;
    case (offset)
      REG_ID:         global_read = ID_VALUE;
      REG_CONFIG:     global_read = {20'b0, 8'(NUM_CHANNELS), 4'(NUM_BANDS)};
      REG_TIME_LO:    global_read = time_in.t_now[31:0];
      REG_TIME_HI:    global_read = time_high;
      REG_STATUS:     global_read = 32'(time_phase);
      REG_IRQ_STATUS: global_read = 32'(irq_status);
      REG_IRQ_ENABLE: global_read = 32'(irq_enable);
      default: begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          if (offset == REG_DUMP_READY + 12'(4 * b)) begin
            global_read = 32'(dump_ready[b]);
          end
          if (offset == REG_LOCK_LOSS + 12'(4 * b)) begin
            global_read = 32'(lock_lost[b]);
          end
        end
      end
    endcase
  endfunction

  always_comb begin
    band_stage_rdata   = '0;
    band_commit_status = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (32'(decode.band) == b) begin
        band_stage_rdata   = stage_rdata[b];
        band_commit_status = commit_status[b];
      end
    end

    case (decode.target)
      TARGET_GLOBAL:        local_rdata = global_read({paddr[11:2], 2'b00});
      TARGET_STAGE:         local_rdata = band_stage_rdata;
      TARGET_COMMIT_STATUS: local_rdata = band_commit_status;
      default:              local_rdata = '0;
    endcase
  end

  // ===========================================================================
  // Staging and commit per band
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    logic selected;

    assign selected = local_write && 32'(access.band) == b;

    dwk_regs_stage #(
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .read_index    (paddr[STAGE_INDEX_W+1:2]),
        .read_data     (stage_rdata[b]),
        .stage_write   (selected && access.target == TARGET_STAGE),
        .commit_write  (selected && access.target == TARGET_COMMIT),
        .write_index   (access_offset[STAGE_INDEX_W+1:2]),
        .wdata         (access_wdata),
        .strb          (access_strb),
        .code_ready    (code_ready[b]),
        .commit_status (commit_status[b]),
        .pending       (pending[b]),
        .commit_req    (commit.req[b]),
        .commit_channel(commit.channel[b]),
        .commit_mode   (commit.mode[b]),
        .commit_cfg    (commit.cfg[b]),
        .commit_applied(commit.applied[b]),
        .commit_result (commit.result[b]),
        .commit_taken  (commit.taken[b]),
        .commit_done   (commit_done[b]),
        .commit_error  (commit_error[b]),
        .commit_late   (commit_late[b])
    );

    assign dump_clear[b] = local_write && access.target == TARGET_GLOBAL
                        && access_offset == REG_DUMP_READY + 12'(4 * b);
    assign lock_clear[b] = local_write && access.target == TARGET_GLOBAL
                        && access_offset == REG_LOCK_LOSS + 12'(4 * b);
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  always_comb begin
    cause_set                     = '0;
    cause_set[IRQ_COMMIT_DONE]    = |commit_done;
    cause_set[IRQ_COMMIT_ERR]     = |commit_error;
    cause_set[IRQ_START_LATE]     = |commit_late;
    cause_set[IRQ_LOOP_OVERRUN]   = loop_overrun;
    cause_set[IRQ_STROBE_FAULT]   = strobe_fault;
    cause_set[IRQ_STROBE_SKEW]    = strobe_skew;
    cause_set[IRQ_EPOCH_LATE]     = epoch_late;
    cause_set[IRQ_MEAS_READY]     = meas_ready;
    cause_set[IRQ_MEAS_OVERFLOW]  = meas_overflow;
    cause_set[IRQ_PPS_LATE]       = pps_late;
    cause_set[IRQ_PPS_FIRED]      = pps_fired;
    cause_set[IRQ_EVENT]          = event_tagged;
    cause_set[IRQ_EVENT_OVERFLOW] = event_overflow;
    cause_set[IRQ_HIST_READY]     = hist_ready;
    cause_set[IRQ_ACQ_DONE]       = acq_done;
    cause_set[IRQ_ACQ_QUEUE_FULL] = acq_queue_full;
    cause_set[IRQ_ECC_SINGLE]     = |ecc_single;
    cause_set[IRQ_ECC_DOUBLE]     = |ecc_double;
    cause_set[IRQ_CODE_UNDERRUN]  = |code_underrun;
  end

  assign status_clear = local_write && access.target == TARGET_GLOBAL
                     && access_offset == REG_IRQ_STATUS;
  assign enable_write = local_write && access.target == TARGET_GLOBAL
                     && access_offset == REG_IRQ_ENABLE;

  dwk_regs_irq #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cause_set   (cause_set),
      .dump_done   (dump_done),
      .lock_loss   (lock_loss),
      .status_clear(status_clear),
      .enable_write(enable_write),
      .dump_clear  (dump_clear),
      .lock_clear  (lock_clear),
      .wdata       (access_wdata[IRQ_W-1:0]),
      .strb        (access_strb),
      .irq_status  (irq_status),
      .irq_enable  (irq_enable),
      .dump_ready  (dump_ready),
      .lock_lost   (lock_lost),
      .irq         (irq)
  );

endmodule
