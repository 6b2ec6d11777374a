// =============================================================================
// dwk_code_chan.sv : code generators and replicas of one channel
// =============================================================================

module dwk_code_chan
  import dwk_pkg::*;
  import dwk_code_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            tick,
    input  logic                                            arm,
    input  logic                                            start,
    input  logic                                            channel_running,
    input  logic                                            chip_advance,
    input  logic         [     FRAC_W-1:0]                  code_frac,
    input  logic                                            pilot_memory,
    input  logic         [CODE_BASE_W-1:0]                  pilot_base,
    input  logic         [            3:0]                  pilot_stages,
    input  logic         [     CHIP_W-1:0]                  pilot_length,
    input  logic         [ STAGES_MAX-1:0]                  pilot_taps1,
    input  logic         [ STAGES_MAX-1:0]                  pilot_init1,
    input  logic         [ STAGES_MAX-1:0]                  pilot_taps2,
    input  logic         [ STAGES_MAX-1:0]                  pilot_init2,
    input  logic         [      SEC_W-1:0]                  pilot_sec_length,
    input  logic         [      SEC_W-1:0]                  pilot_sec_start,
    input  logic         [    SEC_MAX-1:0]                  pilot_sec_bits,
    input  logic                                            data_memory,
    input  logic         [CODE_BASE_W-1:0]                  data_base,
    input  logic         [            3:0]                  data_stages,
    input  logic         [     CHIP_W-1:0]                  data_length,
    input  logic         [ STAGES_MAX-1:0]                  data_taps1,
    input  logic         [ STAGES_MAX-1:0]                  data_init1,
    input  logic         [ STAGES_MAX-1:0]                  data_taps2,
    input  logic         [ STAGES_MAX-1:0]                  data_init2,
    input  logic         [      SEC_W-1:0]                  data_sec_length,
    input  logic         [      SEC_W-1:0]                  data_sec_start,
    input  logic         [    SEC_MAX-1:0]                  data_sec_bits,
    input  dwk_weights_t                                    pilot_weights,
    input  dwk_weights_t                                    data_weights,
    input  logic         [SPACING_E_W-1:0]                  early_spacing,
    input  logic         [SPACING_V_W-1:0]                  very_early_spacing,
    output logic         [       TAPS-1:0][  REPLICA_W-1:0] replica,
    output logic                                            pilot_epoch,
    output logic                                            data_epoch,
    output logic         [     CHIP_W-1:0]                  pilot_chip,
    output logic         [     CHIP_W-1:0]                  data_chip,
    output logic         [            1:0]                  fetch_req_next,
    output logic         [            1:0][CODE_ADDR_W-1:0] fetch_addr,
    input  logic         [            1:0]                  fetch_grant,
    input  logic         [            1:0]                  fetch_valid,
    input  logic         [CODE_WORD_W-1:0]                  fetch_data,
    output logic         [            1:0]                  underrun
);

  localparam int PILOT_WINDOW = 5;
  localparam int DATA_WINDOW = 1;
  localparam int RESIDUE_W = 4;
  localparam int RESIDUES = 2 ** RESIDUE_W;
  localparam int LOW_W = FRAC_W - RESIDUE_W;
  localparam int CANDIDATES = 8;

  typedef enum logic [1:0] {
    CODE_IDLE  = 2'd0,
    CODE_ARMED = 2'd1,
    CODE_RUN   = 2'd2
  } code_state_e;

  code_state_e                                   state;
  logic                                          running;
  logic                                          fetching;
  logic                                          replica_enable;
  logic                                          step;
  logic        [PILOT_WINDOW-1:0]                pilot_window_chip;
  logic        [PILOT_WINDOW-1:0]                pilot_window_valid;
  logic        [ DATA_WINDOW-1:0]                data_window_chip;
  logic        [ DATA_WINDOW-1:0]                data_window_valid;
  logic        [       LOW_W-1:0]                low_fraction;
  logic        [             1:0]                low_carry;
  logic        [    RESIDUES-1:0]                carry_table;
  logic        [    RESIDUES-1:0]                boc1_table;
  logic        [    RESIDUES-1:0]                boc6_table;
  logic        [  CANDIDATES-1:0][REPLICA_W-1:0] pilot_candidates;
  logic        [  CANDIDATES-1:0][REPLICA_W-1:0] data_candidates;

  // Every replica value of one weight set, indexed by {chip, BOC(1,1)
  // negative, BOC(6,1) negative}. Weights change at edge k+2 of a boundary
  // sample, so these sums stay combinational. They are built as two levels of
  // 6-bit sums to run beside the tap path.
  function automatic logic [CANDIDATES-1:0][REPLICA_W-1:0] weight_candidates(
      input dwk_weights_t weights);
    logic signed [REPLICA_W-1:0] w0;
    logic signed [REPLICA_W-1:0] w1;
    logic signed [REPLICA_W-1:0] w6;
    logic signed [REPLICA_W-1:0] head[4];
    w0 = REPLICA_W'(weights.w0);
    w1 = REPLICA_W'(weights.w1);
    w6 = REPLICA_W'(weights.w6);

    // Chip and BOC(1,1) signs
    head[0] = w0 + w1;
    head[1] = w0 - w1;
    head[2] = -w0 - w1;
    head[3] = w1 - w0;

    // BOC(6,1) sign, flipped again by the chip
    for (int index = 0; index < 4; index++) begin
      weight_candidates[2*index]   = (index >= 2) ? head[index] - w6 : head[index] + w6;
      weight_candidates[2*index+1] = (index >= 2) ? head[index] + w6 : head[index] - w6;
    end
  endfunction

  // Channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CODE_IDLE;
    end else if (arm) begin
      state <= CODE_ARMED;
    end else if (start && state == CODE_ARMED) begin
      state <= CODE_RUN;
    end
  end

  assign running = (state == CODE_RUN);
  assign step    = tick && chip_advance && running;

  // Memory codes read the code SRAM while armed and while the channel runs.
  // A stopped channel goes on stepping until its next arm but reads nothing.
  assign fetching = (state == CODE_ARMED) || running && channel_running;

  // Replicas follow the state one edge later, with the tables and the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replica_enable <= 1'b0;
    end else begin
      replica_enable <= running;
    end
  end

  // ===========================================================================
  // Generators
  // ===========================================================================
  dwk_code_window #(
      .WINDOW(PILOT_WINDOW)
  ) u_pilot (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm           (arm),
      .active        (fetching),
      .tick          (tick),
      .step          (step),
      .memory        (pilot_memory),
      .base          (pilot_base),
      .stages        (pilot_stages),
      .length        (pilot_length),
      .taps1         (pilot_taps1),
      .init1         (pilot_init1),
      .taps2         (pilot_taps2),
      .init2         (pilot_init2),
      .sec_length    (pilot_sec_length),
      .sec_start     (pilot_sec_start),
      .sec_bits      (pilot_sec_bits),
      .window_chip   (pilot_window_chip),
      .window_valid  (pilot_window_valid),
      .prompt_index  (pilot_chip),
      .epoch         (pilot_epoch),
      .fetch_req_next(fetch_req_next[0]),
      .fetch_addr    (fetch_addr[0]),
      .fetch_grant   (fetch_grant[0]),
      .fetch_valid   (fetch_valid[0]),
      .fetch_data    (fetch_data),
      .underrun      (underrun[0])
  );

  dwk_code_window #(
      .WINDOW(DATA_WINDOW)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm           (arm),
      .active        (fetching),
      .tick          (tick),
      .step          (step),
      .memory        (data_memory),
      .base          (data_base),
      .stages        (data_stages),
      .length        (data_length),
      .taps1         (data_taps1),
      .init1         (data_init1),
      .taps2         (data_taps2),
      .init2         (data_init2),
      .sec_length    (data_sec_length),
      .sec_start     (data_sec_start),
      .sec_bits      (data_sec_bits),
      .window_chip   (data_window_chip),
      .window_valid  (data_window_valid),
      .prompt_index  (data_chip),
      .epoch         (data_epoch),
      .fetch_req_next(fetch_req_next[1]),
      .fetch_addr    (fetch_addr[1]),
      .fetch_grant   (fetch_grant[1]),
      .fetch_valid   (fetch_valid[1]),
      .fetch_data    (fetch_data),
      .underrun      (underrun[1])
  );

  // ===========================================================================
  // Replicas
  // ===========================================================================

  // Residue tables
  // They load at every edge, so at edge k+2 they take the fraction presented
  // from edge k+1 and hold it while the taps are read in cycles k+2 to k'+1.
  // floor(12 u / 2^32) equals floor((3 phase + low_carry) / 4), where
  // low_carry = floor(3 f[27:0] / 2^28), so the BOC(6,1) sign is bit 2 of
  // that small sum.
  assign low_fraction = code_frac[LOW_W-1:0];
  assign low_carry    = 2'(({2'b00, low_fraction} + {1'b0, low_fraction, 1'b0}) >> LOW_W);

  for (genvar residue = 0; residue < RESIDUES; residue++) begin : g_residue
    logic [  RESIDUE_W:0] position;
    logic [RESIDUE_W-1:0] phase;
    logic                 boc6_negative;

    assign position      = {1'b0, code_frac[FRAC_W-1-:RESIDUE_W]} + (RESIDUE_W + 1)'(residue);
    assign phase         = position[RESIDUE_W-1:0];
    assign boc6_negative = 1'(({2'b00, phase} + {1'b0, phase, 1'b0} + {4'b0000, low_carry}) >> 2);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_table[residue] <= 1'b0;
        boc1_table[residue]  <= 1'b0;
        boc6_table[residue]  <= 1'b0;
      end else begin
        carry_table[residue] <= position[RESIDUE_W];
        boc1_table[residue]  <= phase[RESIDUE_W-1];
        boc6_table[residue]  <= boc6_negative;
      end
    end
  end

  // Weights
  assign pilot_candidates = weight_candidates(pilot_weights);
  assign data_candidates  = weight_candidates(data_weights);

  // Pilot taps
  for (genvar tap = TAP_VE; tap <= TAP_VL; tap++) begin : g_pilot_tap
    localparam bit BEHIND = (tap < TAP_P);
    logic [SPACING_V_W-1:0] distance;

    always_comb begin
      case (tap)
        TAP_VE, TAP_VL: distance = very_early_spacing;
        TAP_E, TAP_L:   distance = SPACING_V_W'(early_spacing);
        default:        distance = '0;
      endcase
    end

    dwk_code_tap #(
        .WINDOW(PILOT_WINDOW),
        .BEHIND(BEHIND)
    ) u_tap (
        .carry_table (carry_table),
        .boc1_table  (boc1_table),
        .boc6_table  (boc6_table),
        .distance    (distance),
        .window_chip (pilot_window_chip),
        .window_valid(pilot_window_valid & {PILOT_WINDOW{replica_enable}}),
        .candidates  (pilot_candidates),
        .replica     (replica[tap])
    );
  end

  // Data prompt
  dwk_code_tap #(
      .WINDOW(DATA_WINDOW),
      .BEHIND(1'b0)
  ) u_data_tap (
      .carry_table (carry_table),
      .boc1_table  (boc1_table),
      .boc6_table  (boc6_table),
      .distance    ('0),
      .window_chip (data_window_chip),
      .window_valid(data_window_valid & {DATA_WINDOW{replica_enable}}),
      .candidates  (data_candidates),
      .replica     (replica[TAP_DP])
  );

endmodule
