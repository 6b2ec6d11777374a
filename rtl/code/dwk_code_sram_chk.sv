// =============================================================================
// dwk_code_sram_chk.sv : bound assertions for dwk_code_sram
// =============================================================================

module dwk_code_sram_chk
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int GENERATORS = 2 * CHANNELS
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [ GENERATORS-1:0]                  gen_req,
    input logic [ GENERATORS-1:0]                  gen_grant,
    input logic [ GENERATORS-1:0]                  gen_valid,
    input logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr,
    input logic                                    host_req,
    input logic                                    host_write,
    input logic                                    host_grant,
    input logic                                    host_valid,
    input logic                                    fill_req,
    input logic [CODE_ADDR_W-1:0]                  fill_addr,
    input logic                                    fill_grant,
    input logic                                    fill_valid,
    input logic                                    scrub_req,
    input logic                                    scrub_grant,
    input logic [CODE_ADDR_W-1:0]                  scrub_addr,
    input logic                                    locked,
    input logic                                    writeback,
    input logic                                    ready,
    input logic                                    ram_en,
    input logic                                    ram_we,
    input logic [CODE_ADDR_W-1:0]                  ram_addr,
    input logic [CODE_ADDR_W-1:0]                  check_addr,
    input logic [   GENERATORS:0]                  rotate_mask
);

  `include "dwk_check_start.svh"

  localparam int CLEAR_CYCLES = CODE_WORDS;
  localparam int SINCE_W = $clog2(CLEAR_CYCLES + 1);
  localparam int GRANTS = GENERATORS + 3;
  localparam int WAIT_LIMIT = GENERATORS + 3;

  logic [ GRANTS-1:0] grants;
  logic               any_grant;
  logic [SINCE_W-1:0] since_reset;
  logic               settled;

  // Deliveries are compared with grants after reset only
  assign settled   = since_reset > SINCE_W'(FILL_LATENCY);

  assign grants    = {gen_grant, host_grant, fill_grant, scrub_grant};
  assign any_grant = grants != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != SINCE_W'(CLEAR_CYCLES)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(grants))
  else $error("code SRAM granted %b in one cycle", grants);

  a_gen_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) (gen_grant & ~gen_req) == '0)
  else $error("code SRAM granted a generator that did not ask");

  a_host_grant_requested :
  assert property (@(posedge clk) disable iff (!checking) host_grant |-> host_req)
  else $error("code SRAM host granted without a request");

  // A request of the round robin waits at most for the locked cycles of one
  // scrub read and one grant of every other position
  a_host_wait :
  assert property (@(posedge clk) disable iff (!checking)
      ready && host_req |-> ##[0:WAIT_LIMIT] host_grant || !host_req)
  else $error("code SRAM window read waited more than %0d cycles", WAIT_LIMIT);

  for (genvar generator = 0; generator < GENERATORS; generator++) begin : g_wait
    a_gen_wait :
    assert property (@(posedge clk) disable iff (!checking)
        ready && gen_req[generator] |-> ##[0:WAIT_LIMIT]
        gen_grant[generator] || !gen_req[generator])
    else $error("generator %0d waited more than %0d cycles", generator, WAIT_LIMIT);
  end

  a_fill_grant_requested :
  assert property (@(posedge clk) disable iff (!checking)
      fill_grant |-> fill_req && !host_req && gen_req == '0)
  else $error("code SRAM fill grant out of order");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!checking)
      ready && !locked && (gen_req != '0 || host_req || fill_req || scrub_req) |-> any_grant)
  else $error("code SRAM idle with a request pending");

  a_scrub_grant_last :
  assert property (@(posedge clk) disable iff (!checking)
      scrub_grant |-> scrub_req && !fill_req && !host_req && gen_req == '0)
  else $error("code SRAM scrub grant out of order");

  // ===========================================================================
  // Locked pair
  // ===========================================================================
  // The scrub read is in the array in the cycle after its grant, and the
  // write-back decided in the third cycle is in the array in the fourth
  a_scrub_locked :
  assert property (@(posedge clk) disable iff (!checking)
      scrub_grant |=> !any_grant ##1 !any_grant && !ram_en ##1 !any_grant && !ram_en)
  else $error("access inside a locked scrub read");

  a_writeback_after_scrub :
  assert property (@(posedge clk) disable iff (!checking) writeback |-> $past(
      scrub_grant, 3
  ) && !any_grant ##1 ram_en && ram_we)
  else $error("scrub write-back outside its locked pair");

  a_writeback_address :
  assert property (@(posedge clk) disable iff (!checking)
      writeback |=> ram_en && ram_we && ram_addr == $past(
      check_addr
  ))
  else $error("scrub write-back to %h, read from %h", ram_addr, $past(check_addr));

  a_array_writes :
  assert property (@(posedge clk) disable iff (!checking) settled && $past(
      ready
  ) && ram_en && ram_we |-> $past(
      host_grant && host_write || writeback
  ))
  else $error("code SRAM written by neither a window write nor a write-back");

  // ===========================================================================
  // Window read wait
  // ===========================================================================
  // Open and locked cycles of a window read are counted apart. The mask
  // covers the positions above the last one served, a wait sees at most one
  // locked pair, and every open cycle served a position below the read's.
  localparam int REQUESTERS = GENERATORS + 1;
  localparam int LOCK_CYCLES = 3;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 2);

  logic              host_waiting;
  logic [WAIT_W-1:0] wait_open;
  logic [WAIT_W-1:0] wait_locked;
  logic [WAIT_W-1:0] position;

  assign host_waiting = host_req && !host_grant;
  assign position = rotate_mask == '0 ? '0 : WAIT_W'(REQUESTERS - $countones(rotate_mask));

  always_ff @(posedge clk) begin
    if (!rst_n || !host_waiting) begin
      wait_open   <= '0;
      wait_locked <= '0;
    end else if (locked) begin
      wait_locked <= wait_locked + 1'b1;
    end else begin
      wait_open <= wait_open + 1'b1;
    end
  end

  a_host_wait_count :
  assert property (@(posedge clk) disable iff (!checking)
      host_waiting |-> 32'(wait_open) + 32'(wait_locked) < WAIT_LIMIT)
  else $error("window read waited %0d open and %0d locked cycles", wait_open, wait_locked);

  a_rotate_mask :
  assert property (@(posedge clk) disable iff (!checking) ((rotate_mask << 1) & ~rotate_mask) == '0)
  else $error("round robin mask %b has a gap", rotate_mask);

  a_wait_locked :
  assert property (@(posedge clk) disable iff (!checking) wait_locked <= WAIT_W'(LOCK_CYCLES))
  else $error("window read saw %0d locked cycles", wait_locked);

  a_wait_position :
  assert property (@(posedge clk) disable iff (!checking) host_req |-> wait_open <= position)
  else $error("window read waited %0d open cycles at position %0d", wait_open, position);

  // ===========================================================================
  // Clear
  // ===========================================================================
  a_clear_time :
  assert property (@(posedge clk) disable iff (!checking)
      ready == (since_reset == SINCE_W'(CLEAR_CYCLES)))
  else $error("code SRAM ready %b after %0d cycles", ready, since_reset);

  a_clear_no_grant :
  assert property (@(posedge clk) disable iff (!checking) !ready |-> !any_grant)
  else $error("code SRAM granted during the clear");

  // ===========================================================================
  // Deliveries
  // ===========================================================================
  a_fill_valid :
  assert property (@(posedge clk) disable iff (!checking) settled |-> fill_valid == $past(
      fill_grant, FILL_LATENCY
  ))
  else $error("fill read delivered out of step with its grant");

  a_host_valid :
  assert property (@(posedge clk) disable iff (!checking) settled |-> host_valid == $past(
      host_grant && !host_write, FILL_LATENCY
  ))
  else $error("window read delivered out of step with its grant");

  for (genvar generator = 0; generator < GENERATORS; generator++) begin : g_generator
    a_gen_valid :
    assert property (@(posedge clk) disable iff (!checking) settled |-> gen_valid[generator] == $past(
        gen_grant[generator], FILL_LATENCY
    ))
    else $error("generator %0d word delivered out of step with its grant", generator);
  end

  // Fill master holds its request and address until the grant
  a_fill_held :
  assert property (@(posedge clk) disable iff (!checking)
      fill_req && !fill_grant |=> fill_req && $stable(
      fill_addr
  ))
  else $error("fill request dropped or moved before its grant");

  // ===========================================================================
  // Cover
  // ===========================================================================
  logic scrub_meets_generator;

  always_comb begin
    scrub_meets_generator = 1'b0;
    for (int generator = 0; generator < GENERATORS; generator++) begin
      scrub_meets_generator |= gen_grant[generator] && gen_addr[generator] == scrub_addr;
    end
    scrub_meets_generator &= scrub_req;
  end

  c_scrub_meets_generator :
  cover property (@(posedge clk) disable iff (!checking) scrub_meets_generator);

  c_writeback :
  cover property (@(posedge clk) disable iff (!checking) writeback);

  c_host_waits_for_generator :
  cover property (@(posedge clk) disable iff (!checking) host_req && gen_grant != '0);

endmodule
