// =============================================================================
// dwk_nco_chan.sv : carrier and code NCO of one channel
// =============================================================================

module dwk_nco_chan
  import dwk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample pipeline
    input logic tick,
    input logic tick_settled,
    input logic arm,
    input logic start,
    input logic boundary,

    // Configuration
    input logic        [31:0] init_phase,
    input logic        [31:0] init_code_frac,
    input logic signed [31:0] init_carrier,
    input logic               carrier_open,
    input logic               code_open,

    // Loop writes, already granted and decoded
    input logic                     loop_write,
    input logic                     loop_carrier_en,
    input logic                     loop_code_en,
    input logic                     loop_slew_en,
    input logic signed [      31:0] loop_carrier,
    input logic signed [      31:0] loop_code,
    input logic signed [SLEW_W-1:0] loop_slew,

    // Channel window writes
    input logic        ovr_carrier_write,
    input logic        ovr_code_write,
    input logic        slew_write,
    input logic [31:0] reg_wdata,

    // Aiding results
    input  logic               taken_write,
    input  logic signed [31:0] taken_carrier,
    input  logic signed [31:0] taken_code,
    input  logic        [31:0] taken_rate,
    input  logic               start_rate_write,
    input  logic        [31:0] start_rate,
    output logic               live,
    output logic signed [31:0] pending_carrier,
    output logic signed [31:0] pending_code,

    // NCO state
    output logic                     chip_advance,
    output logic        [FRAC_W-1:0] code_frac,
    output logic        [      31:0] carrier_phase,
    output logic        [      31:0] carrier_cycles,
    output logic signed [      31:0] active_carrier,
    output logic signed [      31:0] active_code,
    output logic        [      31:0] active_rate,
    output logic signed [      31:0] ovr_carrier,
    output logic signed [      31:0] ovr_code,
    output logic signed [SLEW_W-1:0] slew_command,
    output logic                     slew_pending,
    output logic                     slew_active
);

  // Remainder in 2^-32 chip, sign and magnitude
  localparam int LEFT_W = SLEW_W + 24;
  localparam int STEP_W = 30;
  localparam logic [STEP_W-1:0] STEP_MAX = STEP_W'(1) << 29;
  localparam int HALF_W = 16;
  localparam int MID_W = STEP_W - HALF_W;

  function automatic logic [SLEW_W-1:0] magnitude(input logic [SLEW_W-1:0] command);
    magnitude = command[SLEW_W-1] ? -command : command;
  endfunction

  // Step towards the remainder, at most 1/8 chip and never past the rate.
  // The remainder and the 1/8 chip cap are compared with the room side by
  // side, and the compare is made in two halves to keep it shallow.
  function automatic logic [STEP_W-1:0] step_limit(input logic [LEFT_W-1:0] left, input logic down,
                                                   input logic [31:0] rate);
    logic              capped;
    logic [STEP_W-1:0] rest;
    logic [      31:0] room;
    logic              room_wide;
    logic              high_less;
    logic              high_equal;
    logic              low_fits;
    logic              fits;
    capped = |left[LEFT_W-1:STEP_W-1];
    rest = STEP_W'(left[STEP_W-2:0]);
    room = down ? rate : ~rate;
    room_wide = room[31:STEP_W] != '0;
    high_less = rest[STEP_W-1:HALF_W] < room[STEP_W-1:HALF_W];
    high_equal = rest[STEP_W-1:HALF_W] == room[STEP_W-1:HALF_W];
    low_fits = rest[HALF_W-1:0] <= room[HALF_W-1:0];
    if (capped) begin
      fits = room_wide || room[STEP_W-1];
    end else begin
      fits = room_wide || high_less || high_equal && low_fits;
    end
    if (!fits) begin
      step_limit = room[STEP_W-1:0];
    end else if (capped) begin
      step_limit = STEP_MAX;
    end else begin
      step_limit = rest;
    end
  endfunction

  logic                          slew_down;
  (* keep *)logic        [            1:0] down_copy;
  logic        [     LEFT_W-1:0] slew_left;
  logic        [     SLEW_W-1:0] slot_magnitude;
  logic                          slot_take;
  logic                          slot_free;
  logic                          slot_ready;
  logic        [            1:0] slot_age;
  logic        [     LEFT_W-1:0] slew_left_next;
  logic                          left_zero;
  logic        [     STEP_W-1:0] step_slot;
  logic        [     STEP_W-1:0] step_carried;
  logic                          boundary_down;
  logic        [     STEP_W-1:0] step_hold;
  logic        [     STEP_W-1:0] step_boundary;
  logic        [     STEP_W-1:0] held_step;
  logic        [     STEP_W-1:0] boundary_step;
  (* keep *)logic        [            3:0] boundary_taken;
  logic        [     STEP_W-1:0] step;
  logic        [       HALF_W:0] left_low;
  logic        [        MID_W:0] left_mid;
  logic        [LEFT_W-1:STEP_W] left_high_less;
  logic                          left_low_borrow;
  logic                          left_mid_borrow;
  logic        [           32:0] increment;
  logic        [       HALF_W:0] code_low;
  logic        [       HALF_W:0] code_high;
  logic                          advance_live;
  logic                          advance_down;
  logic                          code_carry;
  logic        [       HALF_W:0] phase_low;
  logic        [       HALF_W:0] phase_high;
  logic                          phase_carry;
  logic                          cycle_wrap;
  logic        [     HALF_W-1:0] cycles_low_up;
  logic        [     HALF_W-1:0] cycles_low_down;
  logic        [     HALF_W-1:0] cycles_high_up;
  logic        [     HALF_W-1:0] cycles_high_down;
  logic                          cycles_low_full;
  logic                          cycles_low_empty;
  logic        [           31:0] cycles_up;
  logic        [           31:0] cycles_down;
  logic signed [           31:0] loop_carrier_word;
  logic signed [           31:0] loop_code_word;
  logic signed [           31:0] taken_carrier_word;
  logic signed [           31:0] taken_code_word;
  logic        [           31:0] taken_rate_word;
  logic        [           31:0] start_rate_word;

  // ===========================================================================
  // Pending sources
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_carrier_word <= '0;
      loop_code_word    <= '0;
      ovr_carrier       <= '0;
      ovr_code          <= '0;
    end else begin
      // A loop write in the start cycle is the later of the two
      if (start) begin
        loop_carrier_word <= init_carrier;
        loop_code_word    <= '0;
      end
      if (loop_write && loop_carrier_en) begin
        loop_carrier_word <= loop_carrier;
      end
      if (loop_write && loop_code_en) begin
        loop_code_word <= loop_code;
      end

      if (ovr_carrier_write) begin
        ovr_carrier <= reg_wdata;
      end
      if (ovr_code_write) begin
        ovr_code <= reg_wdata;
      end
    end
  end

  assign pending_carrier = carrier_open ? ovr_carrier : loop_carrier_word;
  assign pending_code    = code_open ? ovr_code : loop_code_word;

  // ===========================================================================
  // Taken pending set and start rate
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_carrier_word <= '0;
      taken_code_word    <= '0;
      taken_rate_word    <= '0;
      start_rate_word    <= '0;
    end else begin
      if (taken_write) begin
        taken_carrier_word <= taken_carrier;
        taken_code_word    <= taken_code;
        taken_rate_word    <= taken_rate;
      end
      if (start_rate_write) begin
        start_rate_word <= start_rate;
      end
    end
  end

  // ===========================================================================
  // Active set
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_carrier <= '0;
      active_code    <= '0;
      active_rate    <= '0;
    end else if (start) begin
      active_carrier <= init_carrier;
      active_code    <= '0;
      active_rate    <= start_rate_word;
    end else if (boundary) begin
      active_carrier <= taken_carrier_word;
      active_code    <= taken_code_word;
      active_rate    <= taken_rate_word;
    end
  end

  // ===========================================================================
  // Slew slot
  // ===========================================================================

  // A start clears the slot before a write of the same cycle is taken. The
  // band refuses a software slew in the cycle of a loop slew to the same
  // channel, so at the top level the two never meet here.
  assign slot_take = boundary && slot_ready;
  assign slot_free = !slew_pending || start;

  // A command is taken at a boundary only once it was in the slot in the
  // cycle before the tick. A software write completes a cycle after it
  // lands here, so one completed in the tick cycle or later waits for the
  // next boundary.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_age <= '0;
    end else if (start || slot_take) begin
      slot_age <= '0;
    end else begin
      slot_age <= {slot_age[0], slew_pending};
    end
  end

  // The magnitude is stored with the command, so the take is shallow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_command   <= '0;
      slot_magnitude <= '0;
      slew_pending   <= 1'b0;
    end else begin
      if (start || slot_take) begin
        slew_pending <= 1'b0;
      end
      if (slew_write && slot_free) begin
        slew_command   <= reg_wdata[SLEW_W-1:0];
        slot_magnitude <= magnitude(reg_wdata[SLEW_W-1:0]);
        slew_pending   <= 1'b1;
      end else if (loop_write && loop_slew_en && slot_free) begin
        slew_command   <= loop_slew;
        slot_magnitude <= magnitude(loop_slew);
        slew_pending   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slew remainder
  // ===========================================================================


  // Step of the next sample
  // The step follows the remainder and rate that the next edge leaves, less
  // the tick's own decrement. It is therefore exact in every cycle but the
  // one after a tick, and neither a tick nor the chip advance uses it there.
  // The limits with and without a boundary are registered side by side, and
  // the boundary is registered beside them and picks one after the edge, so
  // the late boundary from the correlator ends at a single register.
  assign slot_ready = left_zero && slew_pending && slot_age[1];
  assign boundary_down = slot_ready ? slew_command[SLEW_W-1] : slew_down;
  assign step_hold = step_limit(slew_left, down_copy[0], active_rate);
  assign step_slot = step_limit({slot_magnitude, 24'd0}, slew_command[SLEW_W-1], taken_rate_word);
  assign step_carried = step_limit(slew_left, down_copy[1], taken_rate_word);
  assign step_boundary = slot_ready ? step_slot : step_carried;

  // A start leaves no remainder, so its step is zero. Each step is registered
  // with the direction that holds after the edge.
  logic [1:0][STEP_W-1:0] step_choice;
  logic [1:0] down_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_choice    <= '0;
      down_choice    <= '0;
      boundary_taken <= '0;
    end else begin
      step_choice[0] <= start ? '0 : step_hold;
      down_choice[0] <= !start && slew_down;
      step_choice[1] <= step_boundary;
      down_choice[1] <= boundary_down;
      boundary_taken <= {4{boundary && !start}};
    end
  end

  assign held_step = step_choice[0];
  assign boundary_step = step_choice[1];
  // One copy of the boundary for each group of selects
  assign step = boundary_taken[0] ? boundary_step : held_step;

  // Sums with either step
  // Every sum that takes the step is formed for both registered steps, and
  // the registered boundary picks one at the end, so no select sits in front
  // of a carry chain.
  logic [1:0][HALF_W:0] choice_left_low;
  logic [1:0][ MID_W:0] choice_left_mid;
  logic [1:0][HALF_W:0] choice_code_low;
  logic [1:0][HALF_W:0] choice_code_high;

  // The keep attribute holds each sum whole, so synthesis cannot move the
  // select back in front of the carry chains to share one adder.
  for (genvar choice = 0; choice < 2; choice++) begin : g_choice
    logic [    31:0] step_operand;
    logic [    31:0] code_partial;
    logic [    32:0] code_carries;
    logic            retard;
    (* keep *)logic [HALF_W:0] left_low_sum;
    (* keep *)logic [ MID_W:0] left_mid_sum;
    (* keep *)logic [HALF_W:0] code_low_sum;
    (* keep *)logic [HALF_W:0] code_high_sum;

    assign left_low_sum = {1'b0, slew_left[HALF_W-1:0]} - {1'b0, step_choice[choice][HALF_W-1:0]};
    assign left_mid_sum = {1'b0, slew_left[STEP_W-1:HALF_W]}
                        - {1'b0, step_choice[choice][STEP_W-1:HALF_W]};
    assign choice_left_low[choice] = left_low_sum;
    assign choice_left_mid[choice] = left_mid_sum;

    // A retarding step adds its complement plus one, which flips bit 32
    assign retard = down_choice[choice];
    assign step_operand = retard ? ~32'(step_choice[choice]) : 32'(step_choice[choice]);
    assign code_partial = code_frac ^ active_rate ^ step_operand;
    assign code_carries = {
      (code_frac & active_rate) | (code_frac & step_operand) | (active_rate & step_operand), 1'b0
    };
    assign code_low_sum = {1'b0, code_partial[HALF_W-1:0]} + {1'b0, code_carries[HALF_W-1:0]}
                        + (HALF_W + 1)'(retard);
    assign code_high_sum = {1'b0, code_partial[31:HALF_W]} + code_carries[32:HALF_W];
    assign choice_code_low[choice] = code_low_sum;
    assign choice_code_high[choice] = code_high_sum;
  end

  // The remainder is flagged empty as it is written, so the boundary finds
  // the slot ready from a register
  always_comb begin
    slew_left_next = slew_left;
    if (start) begin
      slew_left_next = '0;
    end else if (slot_take) begin
      slew_left_next = {slot_magnitude, 24'd0};
    end else if (tick && live) begin
      slew_left_next[HALF_W-1:0] = left_low[HALF_W-1:0];
      slew_left_next[STEP_W-1:HALF_W] = left_mid[MID_W-1:0] - MID_W'(left_low_borrow);
      if (left_mid_borrow) begin
        slew_left_next[LEFT_W-1:STEP_W] = left_high_less;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_down <= 1'b0;
      down_copy <= '0;
      slew_left <= '0;
      left_zero <= 1'b1;
    end else begin
      if (start) begin
        slew_down <= 1'b0;
        down_copy <= '0;
      end else if (slot_take) begin
        slew_down <= slew_command[SLEW_W-1];
        down_copy <= {2{slew_command[SLEW_W-1]}};
      end
      slew_left <= slew_left_next;
      left_zero <= slew_left_next == '0;
    end
  end

  // Remainder less the step, in three parts
  // The parts are registered every cycle and the borrows join them at the
  // tick. The remainder and the step are settled from the second edge after
  // a tick, and ticks are at least three edges apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_low       <= '0;
      left_mid       <= '0;
      left_high_less <= '0;
    end else begin
      left_low       <= choice_left_low[boundary_taken[1]];
      left_mid       <= choice_left_mid[boundary_taken[1]];
      left_high_less <= slew_left[LEFT_W-1:STEP_W] - 1'b1;
    end
  end

  assign left_low_borrow = left_low[HALF_W];
  assign left_mid_borrow = left_mid[MID_W] || left_low_borrow && left_mid[MID_W-1:0] == '0;

  assign slew_active = !left_zero;

  // ===========================================================================
  // Oscillators
  // ===========================================================================

  // Whole increment, for the checker
  assign increment = slew_down ? {1'b0, active_rate} - 33'(step) : {1'b0, active_rate} + 33'(step);

  // Code sum in halves
  // The fraction, rate and step are settled from the second edge after a
  // tick, so their sum is taken there in carry-save form and two 16-bit
  // halves. The carry out of the next sample comes from these registers, and
  // the tick only joins the halves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_low     <= '0;
      code_high    <= '0;
      advance_down <= 1'b0;
    end else if (tick_settled) begin
      code_low     <= choice_code_low[boundary_taken[2]];
      code_high    <= choice_code_high[boundary_taken[3]];
      advance_down <= slew_down;
    end
  end

  assign code_carry = code_high[HALF_W] ^ (code_low[HALF_W] && &code_high[HALF_W-1:0]) ^ advance_down;

  // Carrier sum in halves, registered every cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_low  <= '0;
      phase_high <= '0;
    end else begin
      phase_low  <= {1'b0, carrier_phase[HALF_W-1:0]} + {1'b0, active_carrier[HALF_W-1:0]};
      phase_high <= {1'b0, carrier_phase[31:HALF_W]} + {1'b0, active_carrier[31:HALF_W]};
    end
  end

  assign phase_carry = phase_high[HALF_W] || phase_low[HALF_W] && &phase_high[HALF_W-1:0];
  assign cycle_wrap  = phase_carry != active_carrier[31];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else if (arm) begin
      live <= 1'b0;
    end else if (start) begin
      live <= 1'b1;
    end
  end

  // The cycle count one step either way is formed ahead in halves over two
  // edges, because the count only changes at a tick and ticks are at least
  // three edges apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_low_up    <= '0;
      cycles_low_down  <= '0;
      cycles_high_up   <= '0;
      cycles_high_down <= '0;
      cycles_low_full  <= 1'b0;
      cycles_low_empty <= 1'b0;
      cycles_up        <= '0;
      cycles_down      <= '0;
    end else begin
      cycles_low_up <= carrier_cycles[HALF_W-1:0] + 1'b1;
      cycles_low_down <= carrier_cycles[HALF_W-1:0] - 1'b1;
      cycles_high_up <= carrier_cycles[31:HALF_W] + 1'b1;
      cycles_high_down <= carrier_cycles[31:HALF_W] - 1'b1;
      cycles_low_full <= &carrier_cycles[HALF_W-1:0];
      cycles_low_empty <= carrier_cycles[HALF_W-1:0] == '0;
      cycles_up <= {cycles_low_full ? cycles_high_up : carrier_cycles[31:HALF_W], cycles_low_up};
      cycles_down <= {
        cycles_low_empty ? cycles_high_down : carrier_cycles[31:HALF_W], cycles_low_down
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_frac      <= '0;
      carrier_phase  <= '0;
      carrier_cycles <= '0;
    end else if (start) begin
      code_frac      <= init_code_frac;
      carrier_phase  <= init_phase;
      carrier_cycles <= '0;
    end else if (tick && live) begin
      code_frac <= {code_high[HALF_W-1:0] + HALF_W'(code_low[HALF_W]), code_low[HALF_W-1:0]};
      carrier_phase <= {phase_high[HALF_W-1:0] + HALF_W'(phase_low[HALF_W]), phase_low[HALF_W-1:0]};
      if (cycle_wrap) begin
        carrier_cycles <= active_carrier[31] ? cycles_down : cycles_up;
      end
    end
  end

  // The carry only changes at the second edge after the tick, and the code
  // unit reads it in the next tick cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_live <= 1'b0;
    end else if (arm) begin
      advance_live <= 1'b0;
    end else if (tick_settled) begin
      advance_live <= live;
    end
  end

  assign chip_advance = advance_live && code_carry;

endmodule
