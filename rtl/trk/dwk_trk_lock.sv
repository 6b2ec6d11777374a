// =============================================================================
// dwk_trk_lock.sv : lock detectors and bump-jump counters
// =============================================================================

module dwk_trk_lock
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Loop RAM words
    input logic                   ram_capture,
    input logic [LOOP_WORD_W-1:0] ram_read_word,
    input logic [           31:0] ram_data,

    // Discriminator results
    input logic        [          31:0] code_power,
    input logic signed [QUOTIENT_W-1:0] carrier_ratio,
    input logic                         very_early_ahead,
    input logic                         very_late_ahead,
    input logic                         slew_flag,

    // Lock flags
    input  logic carrier_lock,
    input  logic code_lock,
    output logic carrier_lock_next,
    output logic code_lock_next,

    // Bump-jump
    input  logic jump_step,
    output logic jump,
    output logic jump_late,

    // State written back
    output logic signed [31:0] carrier_metric,
    output logic        [31:0] code_metric,
    output logic        [31:0] loop_status_next
);

  localparam int METRICS = 2;
  localparam int METRIC_STEPS = 6;
  localparam int CODE = 0;
  localparam int CARRIER = 1;

  // Mode fields
  logic [SHIFT_W-1:0] lock_shift;
  logic [JUMP_W-1:0] jump_count;

  // Lock filters
  logic [METRICS-1:0] metric_capture;
  logic [METRIC_STEPS-1:0] metric_steps[METRICS];
  logic [METRIC_W-1:0] metric_input[METRICS];
  logic [METRIC_W-1:0] metric_previous[METRICS];
  logic [METRIC_W-1:0] metric_difference[METRICS];
  logic [31:0] metric_step[METRICS];
  logic [31:0] metric_sum[METRICS];
  logic metric_carry[METRICS];
  logic carrier_on_hit;
  logic carrier_off_hit;
  logic code_on_hit;
  logic code_off_hit;

  // Bump-jump counters
  logic [31:0] loop_status;
  logic [JUMP_W-1:0] early_up;
  logic [JUMP_W-1:0] early_down;
  logic [JUMP_W-1:0] late_up;
  logic [JUMP_W-1:0] late_down;
  logic early_up_hit;
  logic early_down_hit;
  logic late_up_hit;
  logic late_down_hit;
  logic [3:0] early_below;
  logic [COUNT_W-1:0] jumps_up;

  // ===========================================================================
  // Loop RAM words
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (ram_capture) begin
      case (ram_read_word)
        W_LOOP: begin
          lock_shift <= ram_data[LOOP_SHIFT_LSB+:SHIFT_W];
          jump_count <= ram_data[LOOP_JUMP_LSB+:JUMP_W];
        end
        W_CODE_LOCK: begin
          metric_input[CODE]    <= METRIC_W'(code_power);
          metric_previous[CODE] <= METRIC_W'(ram_data);
        end
        W_CARRIER_LOCK: begin
          metric_input[CARRIER]    <= METRIC_W'(carrier_ratio);
          metric_previous[CARRIER] <= METRIC_W'(signed'(ram_data));
        end
        W_LOOP_STATUS: loop_status <= ram_data;
        W_CLOCK_ON:    carrier_on_hit <= carrier_metric >= signed'(ram_data);
        W_CLOCK_OFF:   carrier_off_hit <= carrier_metric < signed'(ram_data);
        W_PLOCK_ON:    code_on_hit <= code_metric >= ram_data;
        W_PLOCK_OFF:   code_off_hit <= code_metric < ram_data;
        default:       ;
      endcase
    end
  end

  // ===========================================================================
  // Lock detectors
  // ===========================================================================
  // Lock filter steps: the difference, the shift and the sum, each add in
  // 16-bit chunks with the carry registered, to shorten the carry chains of
  // the lock metrics. The thresholds are read at least ten words later.
  assign metric_capture[CODE]    = ram_capture && ram_read_word == W_CODE_LOCK;
  assign metric_capture[CARRIER] = ram_capture && ram_read_word == W_CARRIER_LOCK;
  assign code_metric             = metric_sum[CODE];
  assign carrier_metric          = signed'(metric_sum[CARRIER]);

  always_ff @(posedge clk) begin
    for (int metric = 0; metric < METRICS; metric++) begin
      if (!rst_n) begin
        metric_steps[metric] <= '0;
      end else begin
        metric_steps[metric] <= {metric_steps[metric][METRIC_STEPS-2:0], metric_capture[metric]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int metric = 0; metric < METRICS; metric++) begin
      logic [METRIC_W-1:0] input_word;
      logic [METRIC_W-1:0] previous;

      input_word = metric_input[metric];
      previous   = metric_previous[metric];
      if (metric_steps[metric][0]) begin
        {metric_carry[metric], metric_difference[metric][CHUNK_W-1:0]} <=
            {1'b0, input_word[CHUNK_W-1:0]} - {1'b0, previous[CHUNK_W-1:0]};
      end
      if (metric_steps[metric][1]) begin
        {metric_carry[metric], metric_difference[metric][2*CHUNK_W-1:CHUNK_W]} <=
            {1'b0, input_word[2*CHUNK_W-1:CHUNK_W]} - {1'b0, previous[2*CHUNK_W-1:CHUNK_W]} -
            (CHUNK_W + 1)'(metric_carry[metric]);
      end
      if (metric_steps[metric][2]) begin
        metric_difference[metric][METRIC_W-1:2*CHUNK_W] <=
            input_word[METRIC_W-1:2*CHUNK_W] - previous[METRIC_W-1:2*CHUNK_W] -
            (METRIC_W - 2 * CHUNK_W)'(metric_carry[metric]);
      end
      if (metric_steps[metric][3]) begin
        metric_step[metric] <= 32'(signed'(metric_difference[metric]) >>> lock_shift);
      end
      if (metric_steps[metric][4]) begin
        {metric_carry[metric], metric_sum[metric][CHUNK_W-1:0]} <=
            {1'b0, previous[CHUNK_W-1:0]} + {1'b0, metric_step[metric][CHUNK_W-1:0]};
      end
      if (metric_steps[metric][5]) begin
        metric_sum[metric][31:CHUNK_W] <= previous[31:CHUNK_W] + metric_step[metric][31:CHUNK_W] +
            (32 - CHUNK_W)'(metric_carry[metric]);
      end
    end
  end

  assign carrier_lock_next = carrier_lock ? !carrier_off_hit : carrier_on_hit;
  assign code_lock_next    = code_lock ? !code_off_hit : code_on_hit;

  // ===========================================================================
  // Bump-jump
  // ===========================================================================
  // Both outcomes of each counter and their tests are prepared from the
  // status word, read long before the step, so the step itself only selects.
  always_ff @(posedge clk) begin
    logic [JUMP_W-1:0] very_early_count;
    logic [JUMP_W-1:0] very_late_count;

    very_early_count = loop_status[JUMP_W-1:0];
    very_late_count  = loop_status[2*JUMP_W-1:JUMP_W];

    early_up   <= very_early_count + 1'b1;
    late_up    <= very_late_count + 1'b1;
    early_down <= (very_early_count != '0) ? very_early_count - 1'b1 : '0;
    late_down  <= (very_late_count != '0) ? very_late_count - 1'b1 : '0;
    jumps_up   <= loop_status[2*JUMP_W+:COUNT_W] + 1'b1;
  end

  always_ff @(posedge clk) begin
    early_up_hit   <= early_up >= jump_count;
    early_down_hit <= early_down >= jump_count;
    late_up_hit    <= late_up >= jump_count;
    late_down_hit  <= late_down >= jump_count;
    early_below[0] <= early_down < late_down;
    early_below[1] <= early_down < late_up;
    early_below[2] <= early_up < late_down;
    early_below[3] <= early_up < late_up;
  end

  always_ff @(posedge clk) begin
    logic [JUMP_W-1:0] very_early_count;
    logic [JUMP_W-1:0] very_late_count;
    logic hit;

    very_early_count = very_early_ahead ? early_up : early_down;
    very_late_count = very_late_ahead ? late_up : late_down;
    hit = (very_early_ahead ? early_up_hit : early_down_hit) ||
        (very_late_ahead ? late_up_hit : late_down_hit);

    if (jump_step) begin
      jump             <= 1'b0;
      jump_late        <= 1'b0;
      loop_status_next <= loop_status;
      // At or above the count, in case a commit lowered it below a counter
      if (jump_count != '0 && !slew_flag) begin
        if (hit) begin
          jump             <= 1'b1;
          jump_late        <= early_below[{very_early_ahead, very_late_ahead}];
          loop_status_next <= {jumps_up, (2 * JUMP_W)'(0)};
        end else begin
          loop_status_next <= {loop_status[2*JUMP_W+:COUNT_W], very_late_count, very_early_count};
        end
      end
    end
  end

endmodule
