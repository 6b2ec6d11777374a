// =============================================================================
// dwk_trk_seq_chk.sv : bound assertions for dwk_trk_seq
// =============================================================================

module dwk_trk_seq_chk
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          busy,
    input logic        [            4:0] state,
    input logic        [LOOP_WORD_W-1:0] word,
    input logic        [            2:0] run,
    input logic                          pop,
    input logic        [   CYCLES_W-1:0] service_cycles,
    input logic                          taken,
    input logic                          rd_req,
    input logic        [DUMP_WORD_W-1:0] rd_word,
    input logic                          rd_gnt,
    input logic                          rd_valid,
    input logic                          port_pending,
    input logic                          wr_req,
    input logic                          wr_carrier_en,
    input logic                          wr_code_en,
    input logic                          wr_slew_en,
    input logic signed [           31:0] wr_carrier,
    input logic signed [           31:0] wr_code,
    input logic signed [     SLEW_W-1:0] wr_slew,
    input logic                          wr_gnt,
    input logic                          ram_req,
    input logic                          ram_gnt,
    input logic                          ram_write,
    input logic        [LOOP_WORD_W-1:0] ram_word,
    input logic                          cordic_start,
    input logic                          cordic_busy,
    input logic        [LOOP_WORD_W-1:0] copy_last,
    input logic                          cordic_done,
    input logic                          div_start,
    input logic        [            2:0] finished_run,
    input logic                          runs_finished
);

  `include "dwk_check_start.svh"

  localparam int UPDATE_LIMIT = 1000;
  localparam int WRITE_FIELDS_W = 3 + 32 + 32 + SLEW_W;

  // ===========================================================================
  // Service time
  // ===========================================================================
  int unsigned elapsed;

  always_ff @(posedge clk) begin
    if (!rst_n || pop) begin
      elapsed <= 0;
    end else if (busy) begin
      elapsed <= elapsed + 1;
    end
  end

  a_service_bound :
  assert property (@(posedge clk) disable iff (!checking) busy |-> elapsed < UPDATE_LIMIT)
  else $error("loop request served for more than %0d cycles", UPDATE_LIMIT);

  a_service_count :
  assert property (@(posedge clk) disable iff (!checking) busy |-> 32'(service_cycles) == elapsed)
  else $error("update cycle count %0d, counted %0d", service_cycles, elapsed);

  // Steps and their limits, as the service proof takes them. A step is a
  // state with its RAM word and correlator run. States in declaration order:
  // IDLE, DECIDE, COPY, START_WORDS, TAKE, STATUS, MODE, LAST_SEQ, CHECK,
  // PAIR_I, PAIR_Q, RUN, CARRIER, CODE, STATUS_LAST, TORN, LOAD, FILTER_WAIT,
  // FILTER_SUM, FILTER_WORDS, JUMP, PENDING, STORE
  localparam int AT_START_WORDS = 1 + 2 * (int'(W_LAST_STATE) + 1);
  localparam int AT_CHECK = AT_START_WORDS + 1 + 1 + 2 + 2 + 2;
  localparam int RUN_STEPS = 2 + 2 + 87;
  localparam int AT_CARRIER = AT_CHECK + 5 + 6 * RUN_STEPS;
  localparam int AT_LOAD = AT_CARRIER + 2 + 2 + 2 + 89;
  localparam int AT_FILTER = AT_LOAD + 2 * (int'(W_LAST_STATE) - int'(W_PLL1) + 1);
  localparam int AT_PENDING = AT_FILTER + 36 + 1 + 33 + 97;
  localparam int AT_STORE = AT_PENDING + 1;

  function automatic int step_limit(input logic [4:0] step_state);
    case (step_state)
      5'd0:                           return 0;
      5'd1, 5'd3, 5'd4, 5'd18, 5'd21: return 1;
      5'd8:                           return 5;
      5'd11:                          return 87;
      5'd15:                          return 89;
      5'd17:                          return 36;
      5'd19:                          return 33;
      5'd20:                          return 97;
      default:                        return 2;
    endcase
  endfunction

  function automatic int ahead_of(input logic [4:0] step_state, input int step_word,
                                  input int step_run);
    case (step_state)
      5'd2:    return 1 + 2 * step_word;
      5'd3:    return AT_START_WORDS;
      5'd4:    return AT_START_WORDS + 1;
      5'd5:    return AT_START_WORDS + 2;
      5'd6:    return AT_START_WORDS + 4;
      5'd7:    return AT_START_WORDS + 6;
      5'd8:    return AT_CHECK;
      5'd9:    return AT_CHECK + 5 + step_run * RUN_STEPS;
      5'd10:   return AT_CHECK + 5 + step_run * RUN_STEPS + 2;
      5'd11:   return AT_CHECK + 5 + step_run * RUN_STEPS + 4;
      5'd12:   return AT_CARRIER;
      5'd13:   return AT_CARRIER + 2;
      5'd14:   return AT_CARRIER + 4;
      5'd15:   return AT_CARRIER + 6;
      5'd16:   return AT_LOAD + 2 * (int'(W_LAST_STATE) - step_word);
      5'd17:   return AT_FILTER;
      5'd18:   return AT_FILTER + 36;
      5'd19:   return AT_FILTER + 37;
      5'd20:   return AT_FILTER + 70;
      5'd21:   return AT_PENDING;
      5'd22:   return AT_STORE + 2 * (step_word - int'(W_CF_LO));
      default: return 0;
    endcase
  endfunction

  // The proof lets the band hold a dump read or a loop RAM word back for one
  // cycle at a time and grants the pending words at once, as the design
  // does. The unit testbench holds grants back longer, so every cycle that a
  // request waits for its grant is counted apart and added to the limits.
  logic [4:0] last_state;
  logic [LOOP_WORD_W-1:0] last_word;
  logic [2:0] last_run;
  logic step_changed;
  logic grant_held;
  int unsigned stay;
  int unsigned stay_count;
  int unsigned step_held;
  int unsigned step_held_count;
  int unsigned held;
  int unsigned budget_limit;

  assign step_changed = state != last_state || word != last_word || run != last_run;
  assign grant_held = rd_req && !rd_gnt || ram_req && !ram_gnt || wr_req && !wr_gnt;
  assign stay = step_changed ? 0 : stay_count;
  assign step_held = step_changed ? 0 : step_held_count;
  assign budget_limit = ahead_of(state, int'(word), int'(run)) + stay + held;

  always_ff @(posedge clk) begin
    last_state <= state;
    last_word  <= word;
    last_run   <= run;
    if (!rst_n) begin
      stay_count      <= 0;
      step_held_count <= 0;
      held            <= 0;
    end else begin
      stay_count      <= stay + 1;
      step_held_count <= step_held + 32'(grant_held);
      held            <= pop ? 0 : held + 32'(grant_held);
    end
  end

  a_step_stay :
  assert property (@(posedge clk) disable iff (!checking) busy |-> stay < step_limit(
      state
  ) + step_held)
  else $error("state %0d word %0d run %0d held for %0d cycles", state, word, run, stay + 1);

  // Words and runs stay in the ranges of their steps
  logic step_legal;

  always_comb begin
    case (state)
      5'd2:               step_legal = word <= copy_last && copy_last <= W_LAST_STATE;
      5'd9, 5'd10, 5'd11: step_legal = run <= RUN_VERY_LATE;
      5'd16:              step_legal = word >= W_PLL1 && word <= W_LAST_STATE;
      5'd22:              step_legal = word >= W_CF_LO && word <= W_LAST_STATE;
      default:            step_legal = state <= 5'd22;
    endcase
  end

  a_step_legal :
  assert property (@(posedge clk) disable iff (!checking) busy |-> step_legal)
  else $error("state %0d with word %0d and run %0d out of range", state, word, run);

  a_step_budget :
  assert property (@(posedge clk) disable iff (!checking) busy |-> 32'(service_cycles) <= budget_limit)
  else $error("update at %0d cycles in state %0d word %0d", service_cycles, state, word);

  a_pop_idle :
  assert property (@(posedge clk) disable iff (!checking) pop |-> !busy)
  else $error("request taken from the queue while one is served");

  a_taken_pulse :
  assert property (@(posedge clk) disable iff (!checking) taken |=> !taken)
  else $error("commit taken twice");

  // ===========================================================================
  // Dump read port
  // ===========================================================================
  logic read_waiting;

  assign read_waiting = rd_req && !rd_gnt;

  a_read_held :
  assert property (@(posedge clk) disable iff (!checking) read_waiting |=> rd_req && $stable(
      rd_word
  ))
  else $error("dump read dropped or changed before its grant");

  a_read_word :
  assert property (@(posedge clk) disable iff (!checking) rd_req |-> 32'(rd_word) < DUMP_WORDS)
  else $error("dump read of word %0d", rd_word);

  a_read_expected :
  assert property (@(posedge clk) disable iff (!checking) rd_valid |-> port_pending)
  else $error("dump data that was not read");

  // ===========================================================================
  // Pending-word write port
  // ===========================================================================
  logic write_waiting;
  logic write_unknown;
  logic [WRITE_FIELDS_W-1:0] write_fields;
  logic [WRITE_FIELDS_W-1:0] write_fields_before;

  assign write_waiting = wr_req && !wr_gnt;
  assign write_fields  = {wr_carrier_en, wr_code_en, wr_slew_en, wr_carrier, wr_code, wr_slew};

  always_comb begin
    write_unknown = $isunknown({wr_carrier_en, wr_code_en, wr_slew_en});
    if (wr_carrier_en && $isunknown(wr_carrier)) begin
      write_unknown = 1'b1;
    end
    if (wr_code_en && $isunknown(wr_code)) begin
      write_unknown = 1'b1;
    end
    if (wr_slew_en && $isunknown(wr_slew)) begin
      write_unknown = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    write_fields_before <= write_fields;
  end

  a_write_held :
  assert property (@(posedge clk) disable iff (!checking)
      write_waiting |=> wr_req && write_fields === write_fields_before)
  else $error("pending-word write dropped or changed before its grant");

  a_write_known :
  assert property (@(posedge clk) disable iff (!checking) wr_req |-> !write_unknown)
  else $error("pending-word write with unknown data");

  a_write_something :
  assert property (@(posedge clk) disable iff (!checking)
      wr_req |-> wr_carrier_en || wr_code_en || wr_slew_en)
  else $error("pending-word write with no word");

  // ===========================================================================
  // Loop RAM and CORDIC
  // ===========================================================================
  a_ram_word :
  assert property (@(posedge clk) disable iff (!checking) ram_req |-> ram_word <= W_LAST_STATE)
  else $error("loop RAM access to word %0d", ram_word);

  a_ram_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown({ram_req, ram_write}))
  else $error("loop RAM request unknown");

  a_cordic_idle :
  assert property (@(posedge clk) disable iff (!checking) cordic_start |-> !cordic_busy)
  else $error("CORDIC started while busy");

  // ===========================================================================
  // Waits on the engines
  // ===========================================================================
  // The cycles left of each engine follow the timing that the path checker
  // ties to its busy flag. A CORDIC run starts only in RUN, so the reads of
  // the next pair find it at most 83 cycles from its end, the divider is idle
  // or counting down when the torn check begins, and after the last start
  // the runs end with a done that sets runs_finished before the jump. Held
  // grants add to every bound, as for the step limits.
  localparam int CORDIC_CYCLES = 83;
  localparam int DIV_CYCLES = 85;

  int unsigned cordic_left;
  int unsigned div_left;
  int unsigned wait_stay;
  logic engine_waits;
  logic last_run_ending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_left <= 0;
      div_left    <= 0;
    end else begin
      if (cordic_start) begin
        cordic_left <= CORDIC_CYCLES;
      end else if (cordic_left != 0) begin
        cordic_left <= cordic_left - 1;
      end
      if (div_start) begin
        div_left <= DIV_CYCLES;
      end else if (div_left != 0) begin
        div_left <= div_left - 1;
      end
    end
  end

  assign wait_stay = stay > step_held ? stay - step_held : 0;

  always_comb begin
    case (state)
      5'd9:    engine_waits = wait_stay + cordic_left <= 83;
      5'd10:   engine_waits = wait_stay + cordic_left <= 82;
      5'd11:   engine_waits = wait_stay + cordic_left <= 81 || cordic_left == 0 && wait_stay <= 82;
      5'd15:   engine_waits = wait_stay + div_left <= 86 || div_left == 0 && wait_stay <= 87;
      5'd20:   engine_waits = wait_stay + cordic_left <= 85 || cordic_left == 0 && wait_stay <= 96;
      default: engine_waits = 1'b1;
    endcase
  end

  assign last_run_ending = finished_run == RUN_VERY_LATE &&
      (cordic_left != 0 || cordic_done || runs_finished);

  a_engine_wait :
  assert property (@(posedge clk) disable iff (!checking) busy |-> engine_waits)
  else
    $error(
        "state %0d waited %0d cycles with CORDIC %0d and divider %0d left",
        state,
        stay,
        cordic_left,
        div_left
    );

  a_last_run_ending :
  assert property (@(posedge clk) disable iff (!checking)
      busy && state >= 5'd12 && state <= 5'd20 |-> last_run_ending)
  else $error("state %0d after the last run without the runs ending", state);

  a_pending_valid :
  assert property (@(posedge clk) disable iff (!checking) port_pending == rd_valid)
  else $error("dump read pending %b with read data %b", port_pending, rd_valid);

endmodule
