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
    input  logic     [      HYP_W-1:0] count,
    input  logic     [    POWER_W-1:0] power,
    input  logic                       power_quarter,
    input  acq_tag_t                   power_tag,
    output logic                       done,
    output logic                       detected,
    output logic     [    POWER_W-1:0] main_power,
    output logic     [      HYP_W-1:0] main_hyp,
    output logic                       main_quarter,
    output logic     [      BIN_W-1:0] main_bin,
    output logic     [    POWER_W-1:0] second_power,
    output logic     [      HYP_W-1:0] second_hyp
);

  localparam int FLOOR_PRODUCT_W = FLOOR_W + THRESHOLD_W;
  localparam int MAIN_PRODUCT_W = POWER_W + HYP_W;
  localparam int BIT_COUNT_W = $clog2(FLOOR_W);
  localparam int FLOOR_LOW_W = 24;
  localparam int COMPARE_W = 64;
  localparam int COMPARE_HALF_W = COMPARE_W / 2;
  localparam int THRESHOLD_FRACTION_W = 8;

  typedef enum logic [3:0] {
    PEAK_COLLECT,
    PEAK_DISTANCE,
    PEAK_FAR,
    PEAK_SELECT,
    PEAK_REST,
    PEAK_REST_HIGH,
    PEAK_MULTIPLY,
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
  logic [LIST_SIZE-1:0]              entry_quarter;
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
            entry_valid[entry]   <= 1'b1;
            entry_power[entry]   <= power;
            entry_hyp[entry]     <= power_tag.hyp;
            entry_quarter[entry] <= power_quarter;
          end else begin
            entry_valid[entry]   <= entry_valid[entry-1] && !power_tag.bin_first;
            entry_power[entry]   <= entry_power[entry-1];
            entry_hyp[entry]     <= entry_hyp[entry-1];
            entry_quarter[entry] <= entry_quarter[entry-1];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sum of the bin's powers
  // ===========================================================================

  // The sum is kept in three parts of 16, 16 and 15 bits, each one cycle
  // behind the one below with its carry. It has settled two cycles after the
  // bin's last power, before the bin end reads it.
  localparam int FLOOR_PART_W = 16;
  localparam int FLOOR_TOP_W = FLOOR_W - 2 * FLOOR_PART_W;

  logic [FLOOR_PART_W-1:0] floor_low;
  logic [FLOOR_PART_W-1:0] floor_middle;
  logic [ FLOOR_TOP_W-1:0] floor_top;
  logic [FLOOR_PART_W-1:0] middle_addend;
  logic                    low_carry;
  logic                    middle_carry;
  logic                    middle_restart;
  logic                    top_restart;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      floor_low      <= '0;
      floor_middle   <= '0;
      floor_top      <= '0;
      middle_addend  <= '0;
      low_carry      <= 1'b0;
      middle_carry   <= 1'b0;
      middle_restart <= 1'b0;
      top_restart    <= 1'b0;
    end else begin
      if (power_tag.valid) begin
        {low_carry, floor_low} <= {1'b0, power_tag.bin_first ? FLOOR_PART_W'(0) : floor_low} +
            {1'b0, power[FLOOR_PART_W-1:0]};
        middle_addend <= power[POWER_W-1:FLOOR_PART_W];
      end else begin
        low_carry     <= 1'b0;
        middle_addend <= '0;
      end
      middle_restart <= power_tag.valid && power_tag.bin_first;
      {middle_carry, floor_middle} <= {1'b0, middle_restart ? FLOOR_PART_W'(0) : floor_middle} +
          {1'b0, middle_addend} + (FLOOR_PART_W + 1)'(low_carry);
      top_restart <= middle_restart;
      floor_top <= (top_restart ? '0 : floor_top) + FLOOR_TOP_W'(middle_carry);
    end
  end

  // ===========================================================================
  // Bin end and job end
  // ===========================================================================
  peak_state_e                                  state;
  logic                                         job_last;
  logic                                         main_valid;
  logic                                         better;
  logic        [      LIST_SIZE-1:1][HYP_W-1:0] distance;
  logic        [      LIST_SIZE-1:1]            far;
  logic        [          BIN_W-1:0]            list_bin;
  logic        [        FLOOR_W-1:0]            main_floor;
  logic        [    BIT_COUNT_W-1:0]            step;
  logic        [        FLOOR_W-1:0]            rest_bits;
  logic                                         rest_borrow;
  logic        [        POWER_W-1:0]            main_bits;
  logic        [          HYP_W-1:0]            others;
  logic        [FLOOR_PRODUCT_W-1:0]            floor_product;
  logic        [ MAIN_PRODUCT_W-1:0]            main_product;
  logic        [      COMPARE_W-1:0]            scaled_main;
  logic        [      COMPARE_W-1:0]            scaled_floor;
  logic                                         high_greater;
  logic                                         high_equal;
  logic                                         low_not_less;
  logic                                         main_zero;

  // THRESHOLD times the rest of the bin, and COUNT - 1 times the main peak.
  // The short factor is the one added, once per bit of the long one, least
  // significant bit first, so every step is a 17-bit add.
  logic        [      THRESHOLD_W:0]            floor_step;
  logic        [            HYP_W:0]            main_step;

  assign floor_step = {1'b0, floor_product[FLOOR_PRODUCT_W-1-:THRESHOLD_W]} +
      {1'b0, rest_bits[0] ? threshold : THRESHOLD_W'(0)};
  assign main_step = {1'b0, main_product[MAIN_PRODUCT_W-1-:HYP_W]} +
      {1'b0, main_bits[0] ? others : HYP_W'(0)};
  assign scaled_main = COMPARE_W'({main_product, THRESHOLD_FRACTION_W'(0)});
  assign scaled_floor = COMPARE_W'(floor_product);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state         <= PEAK_COLLECT;
      job_last      <= 1'b0;
      main_valid    <= 1'b0;
      better        <= 1'b0;
      distance      <= '0;
      far           <= '0;
      list_bin      <= '0;
      main_floor    <= '0;
      step          <= '0;
      rest_bits     <= '0;
      rest_borrow   <= 1'b0;
      main_bits     <= '0;
      others        <= '0;
      floor_product <= '0;
      main_product  <= '0;
      high_greater  <= 1'b0;
      high_equal    <= 1'b0;
      low_not_less  <= 1'b0;
      main_zero     <= 1'b0;
      done          <= 1'b0;
      detected      <= 1'b0;
      main_power    <= '0;
      main_hyp      <= '0;
      main_quarter  <= 1'b0;
      main_bin      <= '0;
      second_power  <= '0;
      second_hyp    <= '0;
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
          state <= job_last ? PEAK_REST : PEAK_COLLECT;
          if (better) begin
            main_valid   <= 1'b1;
            main_power   <= entry_power[0];
            main_hyp     <= entry_hyp[0];
            main_quarter <= entry_quarter[0];
            main_bin     <= list_bin;
            main_floor   <= {floor_top, floor_middle, floor_low};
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

        // The main peak leaves the floor, low half first with its borrow
        PEAK_REST: begin
          state <= PEAK_REST_HIGH;
          {rest_borrow, rest_bits[FLOOR_LOW_W-1:0]} <= {1'b0, main_floor[FLOOR_LOW_W-1:0]} -
              {1'b0, main_power[FLOOR_LOW_W-1:0]};
        end

        PEAK_REST_HIGH: begin
          state <= PEAK_MULTIPLY;
          rest_bits[FLOOR_W-1:FLOOR_LOW_W] <= main_floor[FLOOR_W-1:FLOOR_LOW_W] -
              (FLOOR_W - FLOOR_LOW_W)'(main_power[POWER_W-1:FLOOR_LOW_W]) -
              (FLOOR_W - FLOOR_LOW_W)'(rest_borrow);
          main_bits <= main_power;
          others <= count - 1'b1;
          main_zero <= main_power == '0;
          step <= '0;
          floor_product <= '0;
          main_product <= '0;
        end

        // One bit of the rest per cycle, and of the main peak in the first 32
        PEAK_MULTIPLY: begin
          state <= (step == BIT_COUNT_W'(FLOOR_W - 1)) ? PEAK_COMPARE_HALVES : PEAK_MULTIPLY;
          step <= step + 1'b1;
          rest_bits <= rest_bits >> 1;
          floor_product <= {floor_step, floor_product[FLOOR_W-1:1]};
          if (step < BIT_COUNT_W'(POWER_W)) begin
            main_bits <= main_bits >> 1;
            main_product <= {main_step, main_product[POWER_W-1:1]};
          end
        end

        // 256 (COUNT - 1) times the main peak against THRESHOLD times the rest
        PEAK_COMPARE_HALVES: begin
          state <= PEAK_COMPARE;
          high_greater <= scaled_main[COMPARE_W-1-:COMPARE_HALF_W] >
              scaled_floor[COMPARE_W-1-:COMPARE_HALF_W];
          high_equal <= scaled_main[COMPARE_W-1-:COMPARE_HALF_W] ==
              scaled_floor[COMPARE_W-1-:COMPARE_HALF_W];
          low_not_less <= scaled_main[COMPARE_HALF_W-1:0] >= scaled_floor[COMPARE_HALF_W-1:0];
        end

        PEAK_COMPARE: begin
          state    <= PEAK_COLLECT;
          detected <= !main_zero && (high_greater || (high_equal && low_not_less));
          done     <= 1'b1;
        end

        default: state <= PEAK_COLLECT;
      endcase
    end
  end

endmodule
