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
  localparam int HALF_W = POWER_W / 2;
  localparam int COMPARE_W = PRODUCT_W / 2;
  localparam int LOWER_W = THRESHOLD_W;
  localparam int THRESHOLD_FRACTION_W = 8;

  typedef enum logic [2:0] {
    PEAK_COLLECT,
    PEAK_DISTANCE,
    PEAK_FAR,
    PEAK_SELECT,
    PEAK_ADD_LOW,
    PEAK_ADD_HIGH,
    PEAK_COMPARE_HALVES,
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
  logic        [PRODUCT_W-1:0]            product_shifted;
  logic        [   HALF_W-1:0]            low_sum;
  logic                                   low_carry;
  logic        [PRODUCT_W-1:0]            scaled_main;
  logic                                   high_greater;
  logic                                   high_equal;
  logic                                   low_not_less;

  // Upper half of the product plus the second peak, then shifted right
  assign product_shifted = {
    {1'b0, product[PRODUCT_W-1-:HALF_W]} +
        {1'b0, threshold[bit_index] ? second_power[POWER_W-1:HALF_W] : HALF_W'(0)} +
        (HALF_W + 1)'(low_carry),
    low_sum,
    product[LOWER_W-1:1]
  };
  assign scaled_main = PRODUCT_W'({main_power, THRESHOLD_FRACTION_W'(0)});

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
      low_sum      <= '0;
      low_carry    <= 1'b0;
      high_greater <= 1'b0;
      high_equal   <= 1'b0;
      low_not_less <= 1'b0;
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
          state <= job_last ? PEAK_ADD_LOW : PEAK_COLLECT;
          bit_index <= '0;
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

        // THRESHOLD times the second peak, least significant bit first. The
        // upper part takes the second peak in two 16-bit halves and then
        // shifts right with the lower part.
        PEAK_ADD_LOW: begin
          state <= PEAK_ADD_HIGH;
          {low_carry, low_sum} <= {1'b0, product[LOWER_W+:HALF_W]} +
              {1'b0, threshold[bit_index] ? second_power[HALF_W-1:0] : HALF_W'(0)};
        end

        PEAK_ADD_HIGH: begin
          state     <= (bit_index == BIT_W'(THRESHOLD_W - 1)) ? PEAK_COMPARE_HALVES : PEAK_ADD_LOW;
          bit_index <= bit_index + 1'b1;
          product   <= product_shifted;
        end

        // 256 times the main peak against the product, in two halves
        PEAK_COMPARE_HALVES: begin
          state        <= PEAK_COMPARE;
          high_greater <= scaled_main[PRODUCT_W-1-:COMPARE_W] > product[PRODUCT_W-1-:COMPARE_W];
          high_equal   <= scaled_main[PRODUCT_W-1-:COMPARE_W] == product[PRODUCT_W-1-:COMPARE_W];
          low_not_less <= scaled_main[COMPARE_W-1:0] >= product[COMPARE_W-1:0];
        end

        PEAK_COMPARE: begin
          state    <= PEAK_COLLECT;
          detected <= high_greater || (high_equal && low_not_less);
          done     <= 1'b1;
        end

        default: state <= PEAK_COLLECT;
      endcase
    end
  end

endmodule
