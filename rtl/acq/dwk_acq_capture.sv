// =============================================================================
// dwk_acq_capture.sv : snapshot capture from the decimator
// =============================================================================

module dwk_acq_capture
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   abort,
    input  logic [     TIME_W-1:0] t_start,
    input  logic                   dec_valid,
    input  logic                   dec_first,
    input  logic [ DEC_CODE_W-1:0] dec_i,
    input  logic [ DEC_CODE_W-1:0] dec_q,
    input  logic [     TIME_W-1:0] dec_t_first,
    output logic                   ram_en,
    output logic [SNAP_ADDR_W-1:0] ram_addr,
    output logic [SNAP_WORD_W-1:0] ram_wdata,
    output logic                   active,
    output logic                   done,
    output logic [     TIME_W-1:0] t0
);

  localparam logic [SNAP_COUNT_W-1:0] LAST_SAMPLE = SNAP_COUNT_W'(ACQ_SNAPSHOT - 1);

  typedef enum logic [1:0] {
    CAPTURE_IDLE,
    CAPTURE_WAIT,
    CAPTURE_RUN
  } capture_state_e;

  capture_state_e                                        state;
  logic                                                  input_valid;
  logic                                                  input_first;
  logic           [SAMPLE_CODE_W-1:0]                    input_sample;
  logic           [       TIME_W-1:0]                    input_t_first;
  logic                                                  sample_valid;
  logic                                                  sample_late;
  logic                                                  late_high;
  logic                                                  equal_high;
  logic                                                  late_low;
  logic                                                  sample_first;
  logic           [SAMPLE_CODE_W-1:0]                    sample;
  logic           [       TIME_W-1:0]                    sample_t_first;
  logic           [ SNAP_COUNT_W-1:0]                    count;
  logic           [        LANES-2:0][SAMPLE_CODE_W-1:0] gathered;
  logic                                                  take;
  logic                                                  begin_capture;

  // ===========================================================================
  // Input stages
  // ===========================================================================

  // Decimator outputs come at least 20 cycles apart, so the compare with the
  // start count gets a cycle of its own, registered as two 32-bit halves and
  // joined in the capture cycle. An output compared in the start cycle met
  // the last job's count, so it is dropped. It belongs to a pair that began
  // before the start anyway.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid  <= 1'b0;
      sample_valid <= 1'b0;
    end else begin
      input_valid  <= dec_valid;
      sample_valid <= input_valid && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid) begin
      input_first   <= dec_first;
      input_sample  <= {dec_q, dec_i};
      input_t_first <= dec_t_first;
    end
    if (input_valid) begin
      sample_first   <= input_first;
      sample         <= input_sample;
      sample_t_first <= input_t_first;
      late_high      <= input_t_first[TIME_W-1:TIME_W/2] > t_start[TIME_W-1:TIME_W/2];
      equal_high     <= input_t_first[TIME_W-1:TIME_W/2] == t_start[TIME_W-1:TIME_W/2];
      late_low       <= input_t_first[TIME_W/2-1:0] > t_start[TIME_W/2-1:0];
    end
  end

  assign sample_late = late_high || equal_high && late_low;

  // ===========================================================================
  // Capture
  // ===========================================================================
  assign begin_capture = state == CAPTURE_WAIT && sample_valid && sample_first && sample_late;
  assign take = begin_capture || (state == CAPTURE_RUN && sample_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CAPTURE_IDLE;
      count <= '0;
      done  <= 1'b0;
      t0    <= '0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state <= CAPTURE_IDLE;
      end else begin
        case (state)
          CAPTURE_IDLE: begin
            if (start) begin
              state <= CAPTURE_WAIT;
              count <= '0;
            end
          end
          CAPTURE_WAIT: begin
            if (begin_capture) begin
              state <= CAPTURE_RUN;
              count <= SNAP_COUNT_W'(1);
              t0    <= sample_t_first;
            end
          end
          CAPTURE_RUN: begin
            if (sample_valid) begin
              count <= count + 1'b1;
              if (count == LAST_SAMPLE) begin
                state <= CAPTURE_IDLE;
                done  <= 1'b1;
              end
            end
          end
          default: state <= CAPTURE_IDLE;
        endcase
      end
    end
  end

  // Lanes 0 to 6 wait in a register and lane 7 completes the word
  always_ff @(posedge clk) begin
    if (take && count[2:0] != 3'd7) begin
      gathered[count[2:0]] <= sample;
    end
  end

  assign active    = state != CAPTURE_IDLE;
  assign ram_en    = take && count[2:0] == 3'd7;
  assign ram_addr  = count[SNAP_COUNT_W-1:3];
  assign ram_wdata = {sample, gathered};

endmodule
