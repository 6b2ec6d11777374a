// =============================================================================
// dwk_code_sram_props.sv : code SRAM arbiter properties for the proof
// =============================================================================

module dwk_code_sram_props
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int GENERATORS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [ GENERATORS-1:0] gen_req,
    input logic [ GENERATORS-1:0] gen_grant,
    input logic                   host_req,
    input logic                   host_write,
    input logic                   host_grant,
    input logic                   fill_req,
    input logic                   fill_grant,
    input logic                   scrub_req,
    input logic                   scrub_grant,
    input logic                   writeback,
    input logic                   ready,
    input logic                   ram_en,
    input logic                   ram_we,
    input logic [CODE_ADDR_W-1:0] ram_addr,
    input logic [CODE_ADDR_W-1:0] check_addr,
    input logic                   locked,
    input logic [   GENERATORS:0] rotate_mask
);

  localparam int HISTORY = 4;
  localparam int REQUESTERS = GENERATORS + 1;
  localparam int LOCK_CYCLES = 3;
  localparam int WAIT_LIMIT = GENERATORS + LOCK_CYCLES;
  localparam int COUNT_W = $clog2(WAIT_LIMIT + 2);

  logic [ GENERATORS+2:0] grants;
  logic                   any_grant;
  logic [    HISTORY-1:0] past_rst_n;
  logic [    HISTORY-1:0] past_scrub;
  logic [    HISTORY-1:0] past_ready;
  logic                   past_host_write;
  logic                   past_writeback;
  logic [CODE_ADDR_W-1:0] past_check_addr;
  logic                   settled;

  assign grants    = {gen_grant, host_grant, fill_grant, scrub_grant};
  assign any_grant = grants != '0;

  // History of the last four cycles, bit 0 the cycle before
  always_ff @(posedge clk) begin
    past_rst_n      <= {past_rst_n[HISTORY-2:0], rst_n};
    past_scrub      <= {past_scrub[HISTORY-2:0], scrub_grant};
    past_ready      <= {past_ready[HISTORY-2:0], ready};
    past_host_write <= host_grant && host_write;
    past_writeback  <= writeback;
    past_check_addr <= check_addr;
  end

  assign settled = rst_n && &past_rst_n;

  // Grants: one at a time, to a requester, in priority order
  always_comb begin
    if (rst_n) begin
      assert ((grants & (grants - 1'b1)) == '0);
      assert ((gen_grant & ~gen_req) == '0);
      assert (!host_grant || host_req);
      assert (!fill_grant || fill_req && !host_req && gen_req == '0);
      assert (!scrub_grant || scrub_req && !fill_req && !host_req && gen_req == '0);
      assert (ready || !any_grant);
      assert (!ready || any_grant || !(gen_req != '0 || host_req || fill_req || scrub_req)
              || past_scrub[2:0] != '0 || !settled);
    end
  end

  // Locked pair: no grant in the three cycles after a scrub read, the array
  // idle in the second and third, and the write-back in the fourth
  always_comb begin
    if (settled) begin
      if (past_scrub[2:0] != '0) begin
        assert (!any_grant);
      end
      if (past_scrub[2:1] != '0) begin
        assert (!ram_en);
      end
      if (writeback) begin
        assert (past_scrub[2]);
      end
      if (past_writeback) begin
        assert (ram_en && ram_we && ram_addr == past_check_addr);
      end
    end
  end

  // ===========================================================================
  // Window read wait
  // ===========================================================================
  // The window read holds its request until the grant, and stands only once
  // the clear is over, as the code SRAM control unit raises it.
  logic               host_waiting;
  logic               past_waiting;
  logic [COUNT_W-1:0] wait_open;
  logic [COUNT_W-1:0] wait_locked;
  logic [COUNT_W-1:0] position;

  assign host_waiting = rst_n && host_req && !host_grant;

  always_ff @(posedge clk) begin
    past_waiting <= host_waiting;
    if (!rst_n || !host_waiting) begin
      wait_open   <= '0;
      wait_locked <= '0;
    end else if (locked) begin
      wait_locked <= wait_locked + 1'b1;
    end else begin
      wait_open <= wait_open + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!past_waiting || host_req);
      assume (!host_req || ready);
    end
  end

  // Round robin position: the lowest position of the mask, 0 for no mask
  always_comb begin
    position = '0;
    if (rotate_mask != '0) begin
      position = COUNT_W'(REQUESTERS - $countones(rotate_mask));
    end
  end

  // The bound, and the invariants that carry it through induction: the mask
  // covers the positions above the last one served, a wait sees at most one
  // locked pair, and every open cycle of a wait served a position below the
  // current one.
  always_comb begin
    if (rst_n) begin
      assert (!host_waiting || wait_open + wait_locked < COUNT_W'(WAIT_LIMIT));
      assert ((REQUESTERS'(rotate_mask << 1) & ~rotate_mask) == '0);
      assert (wait_locked <= COUNT_W'(LOCK_CYCLES));
      assert (!host_req || wait_open <= position);
    end
  end

  // The array is written only by the clear, a window write or a write-back
  always_comb begin
    if (settled && past_ready[0] && ram_en && ram_we) begin
      assert (past_host_write || past_writeback);
    end
  end

endmodule
