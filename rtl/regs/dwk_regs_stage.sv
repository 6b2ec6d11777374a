// =============================================================================
// dwk_regs_stage.sv : channel staging registers and commit of one band
// =============================================================================

module dwk_regs_stage
  import dwk_pkg::*;
  import dwk_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [STAGE_INDEX_W-1:0] read_index,
    output logic [             31:0] read_data,
    input  logic                     stage_write,
    input  logic                     commit_write,
    input  logic [STAGE_INDEX_W-1:0] write_index,
    input  logic [             31:0] wdata,
    input  logic [              3:0] strb,
    input  logic                     code_ready,
    output logic [             31:0] commit_status,
    output logic                     pending,

    // Commit to the band and the loops
    output logic                               commit_req,
    output logic               [CHANNEL_W-1:0] commit_channel,
    output dwk_commit_mode_e                   commit_mode,
    output dwk_chan_cfg_t                      commit_cfg,
    input  logic                               commit_applied,
    input  dwk_commit_result_e                 commit_result,
    input  logic                               commit_taken,

    // Commit end
    output logic commit_done,
    output logic commit_error,
    output logic commit_late
);

  // ===========================================================================
  // Staging words
  // ===========================================================================
  logic [31:0] stage[STG_WORDS];
  logic [31:0] write_mask;

  assign write_mask = byte_mask(strb) & stage_mask(write_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < STG_WORDS; index++) begin
        stage[index] <= '0;
      end
    end else begin
      for (int index = 0; index < STG_WORDS; index++) begin
        if (stage_write && 32'(write_index) == index) begin
          stage[index] <= (stage[index] & ~write_mask) | (wdata & write_mask);
        end
      end
    end
  end

  assign read_data = (32'(read_index) < STG_WORDS) ? stage[read_index] : '0;

  // ===========================================================================
  // Configuration fields
  // ===========================================================================
  function automatic dwk_gen_cfg_t generator_fields(input int base);
    generator_fields.memory     = stage[base][24];
    generator_fields.stages     = stage[base][19:16];
    generator_fields.length     = stage[base][CHIP_W-1:0];
    generator_fields.taps1      = stage[base+1][STAGES_MAX-1:0];
    generator_fields.taps2      = stage[base+1][16+:STAGES_MAX];
    generator_fields.init1      = stage[base+2][STAGES_MAX-1:0];
    generator_fields.init2      = stage[base+2][16+:STAGES_MAX];
    generator_fields.base       = stage[base+3][CODE_BASE_W-1:0];
    generator_fields.sec_length = stage[base+4][SEC_W-1:0];
    generator_fields.sec_start  = stage[base+4][8+:SEC_W];
    generator_fields.sec_bits   = {stage[base+8][3:0], stage[base+7], stage[base+6], stage[base+5]};
  endfunction

  always_comb begin
    commit_cfg.pilot                 = generator_fields(int'(STG_P_CODE[7:2]));
    commit_cfg.data                  = generator_fields(int'(STG_D_CODE[7:2]));
    commit_cfg.pilot_weights.w0      = stage[STG_WEIGHTS[7:2]][3:0];
    commit_cfg.pilot_weights.w1      = stage[STG_WEIGHTS[7:2]][7:4];
    commit_cfg.pilot_weights.w6      = stage[STG_WEIGHTS[7:2]][11:8];
    commit_cfg.data_weights.w0       = stage[STG_WEIGHTS[7:2]][19:16];
    commit_cfg.data_weights.w1       = stage[STG_WEIGHTS[7:2]][23:20];
    commit_cfg.data_weights.w6       = stage[STG_WEIGHTS[7:2]][27:24];
    commit_cfg.early_spacing         = stage[STG_SPACING[7:2]][SPACING_E_W-1:0];
    commit_cfg.very_early_spacing    = stage[STG_SPACING[7:2]][8+:SPACING_V_W];
    commit_cfg.epochs                = stage[STG_INTEG[7:2]][EPOCHS_W-1:0];
    commit_cfg.ref_data              = stage[STG_INTEG[7:2]][8];
    commit_cfg.base_rate             = stage[STG_RATE[7:2]];
    commit_cfg.aid_scale             = stage[STG_AID[7:2]][AID_W-1:0];
    commit_cfg.init_carrier          = stage[STG_CARRIER[7:2]];
    commit_cfg.init_phase            = stage[STG_PHASE[7:2]];
    commit_cfg.init_code_frac        = stage[STG_CODE_FRAC[7:2]];
    commit_cfg.start_time            = {stage[STG_START_HI[7:2]], stage[STG_START_LO[7:2]]};
    commit_cfg.loop.carrier_open     = stage[STG_LOOP[7:2]][0];
    commit_cfg.loop.code_open        = stage[STG_LOOP[7:2]][1];
    commit_cfg.loop.costas           = stage[STG_LOOP[7:2]][2];
    commit_cfg.loop.lock_shift       = stage[STG_LOOP[7:2]][11:8];
    commit_cfg.loop.dll_scale        = stage[STG_LOOP[7:2]][15:12];
    commit_cfg.loop.jump_count       = stage[STG_LOOP[7:2]][23:16];
    commit_cfg.loop.pll_scale        = stage[STG_LOOP[7:2]][27:24];
    commit_cfg.loop.fll_scale        = stage[STG_LOOP[7:2]][31:28];
    commit_cfg.loop.pll1             = stage[STG_PLL1[7:2]];
    commit_cfg.loop.pll2             = stage[STG_PLL2[7:2]];
    commit_cfg.loop.pll3             = stage[STG_PLL3[7:2]];
    commit_cfg.loop.fll1             = stage[STG_FLL1[7:2]];
    commit_cfg.loop.fll2             = stage[STG_FLL2[7:2]];
    commit_cfg.loop.dll1             = stage[STG_DLL1[7:2]];
    commit_cfg.loop.dll2             = stage[STG_DLL2[7:2]];
    commit_cfg.loop.carrier_lock_on  = stage[STG_CLOCK_ON[7:2]];
    commit_cfg.loop.carrier_lock_off = stage[STG_CLOCK_OFF[7:2]];
    commit_cfg.loop.code_lock_on     = stage[STG_PLOCK_ON[7:2]];
    commit_cfg.loop.code_lock_off    = stage[STG_PLOCK_OFF[7:2]];
  end

  // ===========================================================================
  // Commit sequence
  // ===========================================================================
  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_CHECK,
    COMMIT_DECIDE,
    COMMIT_REQUEST,
    COMMIT_WAIT_APPLIED,
    COMMIT_WAIT_TAKEN
  } commit_state_e;

  commit_state_e                      state;
  logic               [          1:0] mode_field;
  logic                               check_start;
  logic                               check_done;
  logic               [   CHECKS-1:0] check_failed;
  logic                               check_not_ready;
  logic                               refused;
  dwk_commit_result_e                 applied_result;
  logic                               ending;
  dwk_commit_result_e                 end_result;
  dwk_commit_result_e                 status_result;
  logic               [CHANNEL_W-1:0] status_channel;
  logic               [   CHECKS-1:0] status_checks;

  assign check_start = state == COMMIT_CHECK;

  dwk_regs_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (check_start),
      .pilot             (commit_cfg.pilot),
      .data              (commit_cfg.data),
      .early_spacing     (commit_cfg.early_spacing),
      .very_early_spacing(commit_cfg.very_early_spacing),
      .epochs            (commit_cfg.epochs),
      .ref_data          (commit_cfg.ref_data),
      .base_rate         (commit_cfg.base_rate),
      .channel           (commit_channel),
      .mode              (mode_field),
      .code_ready        (code_ready),
      .done              (check_done),
      .failed            (check_failed),
      .not_ready         (check_not_ready)
  );

  assign refused = check_failed != '0 || check_not_ready;

  // End conditions
  always_comb begin
    ending     = 1'b0;
    end_result = applied_result;
    case (state)
      COMMIT_DECIDE: begin
        ending     = check_done && refused;
        end_result = (check_failed != '0) ? RESULT_INVALID : RESULT_NOT_READY;
      end
      COMMIT_REQUEST, COMMIT_WAIT_APPLIED: begin
        ending     = commit_applied && commit_taken;
        end_result = commit_result;
      end
      COMMIT_WAIT_TAKEN: ending = commit_taken;
      default: ending = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= COMMIT_IDLE;
      commit_channel <= '0;
      mode_field     <= '0;
      applied_result <= RESULT_APPLIED;
      status_result  <= RESULT_APPLIED;
      status_channel <= '0;
      status_checks  <= '0;
    end else begin
      case (state)
        COMMIT_IDLE: begin
          if (commit_write) begin
            commit_channel <= wdata[COMMIT_CHANNEL_LSB+:CHANNEL_W];
            mode_field     <= wdata[COMMIT_MODE_LSB+:2];
            state          <= COMMIT_CHECK;
          end
        end
        COMMIT_CHECK: state <= COMMIT_DECIDE;
        COMMIT_DECIDE: begin
          if (check_done) begin
            state <= refused ? COMMIT_IDLE : COMMIT_REQUEST;
          end
        end
        COMMIT_REQUEST, COMMIT_WAIT_APPLIED: begin
          if (commit_applied) begin
            applied_result <= commit_result;
            state <= commit_taken ? COMMIT_IDLE : COMMIT_WAIT_TAKEN;
          end else begin
            state <= COMMIT_WAIT_APPLIED;
          end
        end
        COMMIT_WAIT_TAKEN: begin
          if (commit_taken) begin
            state <= COMMIT_IDLE;
          end
        end
        default: state <= COMMIT_IDLE;
      endcase

      // Status of the last commit
      if (ending) begin
        status_result  <= end_result;
        status_channel <= commit_channel;
        status_checks  <= (state == COMMIT_DECIDE) ? check_failed : '0;
      end
    end
  end

  assign pending      = state != COMMIT_IDLE;
  assign commit_req   = state == COMMIT_REQUEST;
  assign commit_mode  = dwk_commit_mode_e'(mode_field);

  assign commit_done  = ending;
  assign commit_error = ending && end_result inside {RESULT_INVALID, RESULT_NOT_READY};
  assign commit_late  = ending && end_result == RESULT_START_LATE;

  always_comb begin
    commit_status                                = '0;
    commit_status[STATUS_PENDING]                = pending;
    commit_status[STATUS_RESULT_LSB+:2]          = status_result;
    commit_status[STATUS_CHANNEL_LSB+:CHANNEL_W] = status_channel;
    commit_status[STATUS_CHECKS_LSB+:CHECKS]     = status_checks;
  end

endmodule
