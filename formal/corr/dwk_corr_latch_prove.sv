// =============================================================================
// dwk_corr_latch_prove.sv : atomic epoch latch across the channels
// =============================================================================

module dwk_corr_latch_prove
  import dwk_pkg::*;
#(
    parameter int NUM_CHANNELS = 3,
    localparam int NUM_BANDS = 1
) (
    input logic clk,
    input logic rst_n,

    // Sample timing
    input logic                               tick,
    input logic [   TIME_W-1:0]               t_now,
    input logic [  PHASE_W-1:0]               phase,
    input logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_i,
    input logic [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_q,

    // Oscillators and codes
    input logic [NUM_CHANNELS-1:0]                            chip_advance,
    input logic [NUM_CHANNELS-1:0][FRAC_W-1:0]                code_frac,
    input logic [NUM_CHANNELS-1:0][      31:0]                carrier_phase,
    input logic [NUM_CHANNELS-1:0][      31:0]                carrier_cycles,
    input logic [NUM_CHANNELS-1:0][      31:0]                active_carrier,
    input logic [NUM_CHANNELS-1:0][      31:0]                active_code,
    input logic [NUM_CHANNELS-1:0][      31:0]                active_rate,
    input logic [NUM_CHANNELS-1:0][      31:0]                ovr_carrier,
    input logic [NUM_CHANNELS-1:0][      31:0]                ovr_code,
    input logic [NUM_CHANNELS-1:0][SLEW_W-1:0]                slew_command,
    input logic [NUM_CHANNELS-1:0]                            slew_pending,
    input logic [NUM_CHANNELS-1:0]                            slew_active,
    input logic [NUM_CHANNELS-1:0][  TAPS-1:0][REPLICA_W-1:0] replica,
    input logic [NUM_CHANNELS-1:0]                            pilot_epoch,
    input logic [NUM_CHANNELS-1:0]                            data_epoch,
    input logic [NUM_CHANNELS-1:0][CHIP_W-1:0]                pilot_chip,
    input logic [NUM_CHANNELS-1:0][CHIP_W-1:0]                data_chip,

    // Commit
    input logic                             commit_req,
    input logic             [CHANNEL_W-1:0] commit_channel,
    input dwk_commit_mode_e                 commit_mode,
    input dwk_chan_cfg_t                    commit_cfg,

    // Loops
    input logic                    rd_req,
    input logic [   CHANNEL_W-1:0] rd_channel,
    input logic [ DUMP_WORD_W-1:0] rd_word,
    input logic                    wr_req,
    input logic [   CHANNEL_W-1:0] wr_channel,
    input logic                    wr_slew_en,
    input logic [NUM_CHANNELS-1:0] carrier_lock,
    input logic [NUM_CHANNELS-1:0] code_lock,

    // Epoch latch and collection reads
    input logic                    latch_epoch,
    input logic                    latch_rd_req,
    input logic [   CHANNEL_W-1:0] latch_rd_channel,
    input logic [LATCH_WORD_W-1:0] latch_rd_word,

    // Register window
    input logic                  regs_req,
    input logic                  regs_write,
    input logic [APB_ADDR_W-1:0] regs_addr,
    input logic [APB_DATA_W-1:0] regs_wdata,
    input logic [           3:0] regs_strb
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  dwk_time_if #(.NUM_BANDS(NUM_BANDS)) time_bus ();
  dwk_chan_if #(.NUM_CHANNELS(NUM_CHANNELS)) chan ();
  dwk_commit_if #(.NUM_BANDS(NUM_BANDS)) commit ();
  dwk_loop_if #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) loops ();
  dwk_latch_if #(.NUM_BANDS(NUM_BANDS)) latch ();
  dwk_bus_if #(.PORTS(NUM_BANDS)) regs ();

  assign time_bus.tick         = tick;
  assign time_bus.t_now        = t_now;
  assign time_bus.phase        = phase;
  assign time_bus.sample_i     = sample_i;
  assign time_bus.sample_q     = sample_q;

  assign chan.chip_advance     = chip_advance;
  assign chan.code_frac        = code_frac;
  assign chan.carrier_phase    = carrier_phase;
  assign chan.carrier_cycles   = carrier_cycles;
  assign chan.active_carrier   = active_carrier;
  assign chan.active_code      = active_code;
  assign chan.active_rate      = active_rate;
  assign chan.ovr_carrier      = ovr_carrier;
  assign chan.ovr_code         = ovr_code;
  assign chan.slew_command     = slew_command;
  assign chan.slew_pending     = slew_pending;
  assign chan.slew_active      = slew_active;
  assign chan.replica          = replica;
  assign chan.pilot_epoch      = pilot_epoch;
  assign chan.data_epoch       = data_epoch;
  assign chan.pilot_chip       = pilot_chip;
  assign chan.data_chip        = data_chip;

  assign commit.req[0]         = commit_req;
  assign commit.channel[0]     = commit_channel;
  assign commit.mode[0]        = commit_mode;
  assign commit.cfg[0]         = commit_cfg;

  assign loops.rd_req[0]       = rd_req;
  assign loops.rd_channel      = rd_channel;
  assign loops.rd_word         = rd_word;
  assign loops.wr_req[0]       = wr_req;
  assign loops.wr_channel      = wr_channel;
  assign loops.wr_slew_en      = wr_slew_en;
  assign loops.carrier_lock[0] = carrier_lock;
  assign loops.code_lock[0]    = code_lock;

  assign latch.epoch           = latch_epoch;
  assign latch.rd_req          = latch_rd_req;
  assign latch.rd_channel      = latch_rd_channel;
  assign latch.rd_word         = latch_rd_word;

  assign regs.req[0]           = regs_req;
  assign regs.write            = regs_write;
  assign regs.addr             = regs_addr;
  assign regs.wdata            = regs_wdata;
  assign regs.strb             = regs_strb;

  // ===========================================================================
  // Design
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] dump_done;

  dwk_corr #(
      .NUM_BANDS   (NUM_BANDS),
      .BAND        (0),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_in  (time_bus),
      .chan     (chan),
      .commit   (commit),
      .loops    (loops),
      .latch    (latch),
      .regs     (regs),
      .dump_done(dump_done)
  );

  // ===========================================================================
  // Interface protocol
  // ===========================================================================
  // Ticks are at least three cycles apart, and the epoch is raised only in a
  // tick cycle. Every other input is free in every cycle.
  logic started = 1'b0;
  logic [1:0] tick_before;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      tick_before <= '0;
    end else begin
      tick_before <= {tick_before[0], tick};
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (tick) begin
      assume (tick_before == '0);
    end
    if (latch_epoch) begin
      assume (tick);
    end
  end

endmodule

bind dwk_corr dwk_corr_latch_props #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_latch_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .tick         (tick),
    .tick_d1      (tick_d1),
    .latch_epoch  (latch.epoch),
    .latch_capture(latch_capture),
    .latch_word   (latch.rd_word),
    .latch_read   (chan_latch_data)
);

bind dwk_corr_chan dwk_corr_chan_latch_props u_chan_latch_props (
    .clk(clk),
    .rst_n(rst_n),
    .latch_capture(latch_capture),
    .capture({
      state_next,
      code_lock,
      carrier_lock,
      latch_run ? {latch_epochs, ref_chip, code_frac, carrier_cycles, carrier_phase} : '0
    }),
    .latched({
      latch_status[5:4],
      latch_status[1:0],
      latch_code[31:16],
      latch_code[CHIP_W-1:0],
      latch_frac,
      latch_cycles,
      latch_phase
    }),
    .latched_pad({latch_status[3:2], latch_code[15:CHIP_W]})
);
