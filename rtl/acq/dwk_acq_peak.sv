// =============================================================================
// dwk_acq_peak.sv : peak list per bin, main and second peak, detection
// =============================================================================

module dwk_acq_peak
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic     [      HYP_W-1:0] two_l,
    input  logic     [THRESHOLD_W-1:0] threshold,
    input  logic     [    POWER_W-1:0] power,
    input  acq_tag_t                   power_tag,
    output logic                       done,
    output logic                       detected,
    output logic     [    POWER_W-1:0] main_power,
    output logic     [      HYP_W-1:0] main_hyp,
    output logic     [      BIN_W-1:0] main_bin,
    output logic     [    POWER_W-1:0] second_power,
    output logic     [      HYP_W-1:0] second_hyp
);

  localparam int PRODUCT_W = POWER_W + THRESHOLD_W;
  localparam int BIT_W = $clog2(THRESHOLD_W);

  typedef enum logic [2:0] {
    PEAK_COLLECT,
    PEAK_DISTANCE,
    PEAK_FAR,
    PEAK_SELECT,
    PEAK_PRODUCT,
    PEAK_COMPARE
  } peak_state_e;

  // ===========================================================================
  // Sorted list of the bin
  // ===========================================================================

  // Largest first, and an equal value goes behind the entries already held,
  // which keeps the first in processing order ahead.
  logic [LIST_SIZE-1:0]              entry_valid;
  logic [LIST_SIZE-1:0][POWER_W-1:0] entry_power;
  logic [LIST_SIZE-1:0][  HYP_W-1:0] entry_hyp;
  logic [LIST_SIZE-1:0]              stays;

  always_comb begin
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      stays[entry] = entry_valid[entry] && entry_power[entry] >= power && !power_tag.bin_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid <= '0;
    end else if (power_tag.valid) begin
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        if (!stays[entry]) begin
          if (entry == 0 || stays[entry-1]) begin
            entry_valid[entry] <= 1'b1;
            entry_power[entry] <= power;
            entry_hyp[entry]   <= power_tag.hyp;
          end else begin
            entry_valid[entry] <= entry_valid[entry-1] && !power_tag.bin_first;
            entry_power[entry] <= entry_power[entry-1];
            entry_hyp[entry]   <= entry_hyp[entry-1];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Bin end and job end
  // ===========================================================================
  peak_state_e                            state;
  logic                                   job_last;
  logic                                   main_valid;
  logic                                   better;
  logic        [LIST_SIZE-1:1][HYP_W-1:0] distance;
  logic        [LIST_SIZE-1:1]            far;
  logic        [    BIN_W-1:0]            list_bin;
  logic        [    BIT_W-1:0]            bit_index;
  logic        [PRODUCT_W-1:0]            product;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state        <= PEAK_COLLECT;
      job_last     <= 1'b0;
      main_valid   <= 1'b0;
      better       <= 1'b0;
      distance     <= '0;
      far          <= '0;
      list_bin     <= '0;
      bit_index    <= '0;
      product      <= '0;
      done         <= 1'b0;
      detected     <= 1'b0;
      main_power   <= '0;
      main_hyp     <= '0;
      main_bin     <= '0;
      second_power <= '0;
      second_hyp   <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        PEAK_COLLECT: begin
          if (power_tag.valid && power_tag.bin_last) begin
            state    <= PEAK_DISTANCE;
            job_last <= power_tag.job_last;
            list_bin <= power_tag.bin;
          end
        end

        // Distances from the bin's largest entry
        PEAK_DISTANCE: begin
          state  <= PEAK_FAR;
          better <= !main_valid || entry_power[0] > main_power;
          for (int entry = 1; entry < LIST_SIZE; entry++) begin
            distance[entry] <= (entry_hyp[entry] >= entry_hyp[0]) ?
                entry_hyp[entry] - entry_hyp[0] : entry_hyp[0] - entry_hyp[entry];
          end
        end

        PEAK_FAR: begin
          state <= PEAK_SELECT;
          for (int entry = 1; entry < LIST_SIZE; entry++) begin
            far[entry] <= entry_valid[entry] && distance[entry] > HYP_W'(2) &&
                distance[entry] < two_l - HYP_W'(2);
          end
        end

        PEAK_SELECT: begin
          state <= job_last ? PEAK_PRODUCT : PEAK_COLLECT;
          bit_index <= BIT_W'(THRESHOLD_W - 1);
          product <= '0;
          if (better) begin
            main_valid   <= 1'b1;
            main_power   <= entry_power[0];
            main_hyp     <= entry_hyp[0];
            main_bin     <= list_bin;
            second_power <= '0;
            second_hyp   <= '0;
            for (int entry = LIST_SIZE - 1; entry >= 1; entry--) begin
              if (far[entry]) begin
                second_power <= entry_power[entry];
                second_hyp   <= entry_hyp[entry];
              end
            end
          end
        end

        // THRESHOLD times the second peak, one bit a cycle
        PEAK_PRODUCT: begin
          product   <= (product << 1) + (threshold[bit_index] ? PRODUCT_W'(second_power) : '0);
          bit_index <= bit_index - 1'b1;
          if (bit_index == '0) begin
            state <= PEAK_COMPARE;
          end
        end

        PEAK_COMPARE: begin
          state    <= PEAK_COLLECT;
          detected <= PRODUCT_W'({main_power, 8'h00}) >= product;
          done     <= 1'b1;
        end

        default: state <= PEAK_COLLECT;
      endcase
    end
  end

endmodule
