// =============================================================================
// dwk_trk_div.sv : restoring divider for normalized discriminators
// =============================================================================

module dwk_trk_div
  import dwk_trk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic        [ DIVISOR_W-1:0] first,
    input  logic        [ DIVISOR_W-1:0] second,
    output logic                         busy,
    output logic                         done,
    output logic signed [QUOTIENT_W-1:0] quotient
);

  localparam int STEPS = 16;
  localparam int STEP_W = $clog2(STEPS);
  localparam int CHUNKS = DIVISOR_W / CHUNK_W;
  localparam int CHUNK_INDEX_W = $clog2(CHUNKS);
  localparam logic [CHUNK_INDEX_W-1:0] LAST_CHUNK = CHUNK_INDEX_W'(CHUNKS - 1);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_SELECT,
    PHASE_STEP,
    PHASE_KEEP
  } phase_e;

  phase_e phase;
  logic [STEP_W-1:0] step;
  logic [CHUNK_INDEX_W-1:0] chunk;
  logic first_chunk;
  logic last_chunk;
  logic [DIVISOR_W-1:0] first_held;
  logic [DIVISOR_W-1:0] second_held;
  logic [DIVISOR_W-1:0] forward;
  logic [DIVISOR_W-1:0] backward;
  logic [DIVISOR_W-1:0] remainder;
  logic [DIVISOR_W-1:0] divisor;
  logic [DIVISOR_W-CHUNK_W:0] rest;
  logic [DIVISOR_W-CHUNK_W-1:0] difference;
  logic [CHUNK_W-1:0] top_difference;
  logic [STEPS-1:0] bits;
  logic negative;
  logic forward_borrow;
  logic backward_borrow;
  logic total_carry;
  logic step_borrow;

  // One chunk of each add
  logic [CHUNK_W:0] shifted_chunk;
  logic [CHUNK_W:0] forward_sum;
  logic [CHUNK_W:0] backward_sum;
  logic [CHUNK_W:0] total_sum;
  logic [CHUNK_W+1:0] step_sum;
  logic [DIVISOR_W:0] shifted;
  logic last_step;

  // ===========================================================================
  // Control
  // ===========================================================================
  // Every add of the divider runs over 16-bit chunks, one a cycle with its
  // carry registered, to shorten the 64-bit carry chains of setup and steps.
  // Operands shift down a chunk a cycle and results fill in from the top,
  // and the divisor turns once around in every step. The last borrow of a
  // step is registered too and selects the remainder a cycle later, to keep
  // the wide select out of the carry chain.
  assign last_step = step == STEP_W'(STEPS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase       <= PHASE_IDLE;
      done        <= 1'b0;
      step        <= '0;
      chunk       <= '0;
      first_chunk <= 1'b1;
      last_chunk  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (phase)
        PHASE_SETUP: begin
          chunk       <= chunk + 1'b1;
          first_chunk <= last_chunk;
          last_chunk  <= chunk == LAST_CHUNK - 1'b1;
          if (last_chunk) begin
            phase <= PHASE_SELECT;
          end
        end
        PHASE_SELECT: phase <= PHASE_STEP;
        PHASE_STEP: begin
          chunk       <= chunk + 1'b1;
          first_chunk <= last_chunk;
          last_chunk  <= chunk == LAST_CHUNK - 1'b1;
          if (last_chunk) begin
            phase <= PHASE_KEEP;
          end
        end
        PHASE_KEEP: begin
          step <= step + 1'b1;
          if (last_step) begin
            phase <= PHASE_IDLE;
            done  <= 1'b1;
          end else begin
            phase <= PHASE_STEP;
          end
        end
        default:      ;
      endcase
      if (start) begin
        phase       <= PHASE_SETUP;
        step        <= '0;
        chunk       <= '0;
        first_chunk <= 1'b1;
        last_chunk  <= 1'b0;
      end
    end
  end

  assign busy = phase != PHASE_IDLE;

  // ===========================================================================
  // Chunks
  // ===========================================================================
  // The numerator is first - second and the divisor first + second, so the
  // remainder starts as the magnitude of the difference. The remainder never
  // exceeds the divisor, because |n| <= d in every use, so |n| = d gives all
  // ones, the clamped quotient 2^16 - 1.
  assign shifted = {remainder, 1'b0};
  assign shifted_chunk = first_chunk ? {1'b0, shifted[CHUNK_W-1:0]} :
      last_chunk ? rest[CHUNK_W:0] : {1'b0, rest[CHUNK_W-1:0]};

  assign forward_sum   = {1'b0, first_held[CHUNK_W-1:0]} - {1'b0, second_held[CHUNK_W-1:0]} -
      (CHUNK_W + 1)'(forward_borrow && !first_chunk);
  assign backward_sum  = {1'b0, second_held[CHUNK_W-1:0]} - {1'b0, first_held[CHUNK_W-1:0]} -
      (CHUNK_W + 1)'(backward_borrow && !first_chunk);
  assign total_sum     = {1'b0, first_held[CHUNK_W-1:0]} + {1'b0, second_held[CHUNK_W-1:0]} +
      (CHUNK_W + 1)'(total_carry && !first_chunk);
  assign step_sum      = {1'b0, shifted_chunk} - {2'b0, divisor[CHUNK_W-1:0]} -
      (CHUNK_W + 2)'(step_borrow && !first_chunk);

  always_ff @(posedge clk) begin
    if (start) begin
      first_held  <= first;
      second_held <= second;
      bits        <= '0;
    end
    case (phase)
      PHASE_SETUP: begin
        first_held      <= first_held >> CHUNK_W;
        second_held     <= second_held >> CHUNK_W;
        forward         <= {forward_sum[CHUNK_W-1:0], forward[DIVISOR_W-1:CHUNK_W]};
        backward        <= {backward_sum[CHUNK_W-1:0], backward[DIVISOR_W-1:CHUNK_W]};
        divisor         <= {total_sum[CHUNK_W-1:0], divisor[DIVISOR_W-1:CHUNK_W]};
        forward_borrow  <= forward_sum[CHUNK_W];
        backward_borrow <= backward_sum[CHUNK_W];
        total_carry     <= total_sum[CHUNK_W];
      end
      PHASE_SELECT: begin
        negative  <= forward_borrow;
        remainder <= forward_borrow ? backward : forward;
      end
      PHASE_STEP: begin
        divisor     <= {divisor[CHUNK_W-1:0], divisor[DIVISOR_W-1:CHUNK_W]};
        step_borrow <= step_sum[CHUNK_W+1];
        rest        <= first_chunk ? shifted[DIVISOR_W:CHUNK_W] : rest >> CHUNK_W;
        if (!last_chunk) begin
          difference <= {step_sum[CHUNK_W-1:0], difference[DIVISOR_W-CHUNK_W-1:CHUNK_W]};
        end else begin
          top_difference <= step_sum[CHUNK_W-1:0];
        end
      end
      PHASE_KEEP: begin
        if (!step_borrow) begin
          remainder <= {top_difference, difference};
          bits      <= {bits[STEPS-2:0], 1'b1};
        end else begin
          remainder <= shifted[DIVISOR_W-1:0];
          bits      <= {bits[STEPS-2:0], 1'b0};
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    if (divisor == '0) begin
      quotient = '0;
    end else if (negative) begin
      quotient = -$signed({1'b0, bits});
    end else begin
      quotient = $signed({1'b0, bits});
    end
  end

endmodule
