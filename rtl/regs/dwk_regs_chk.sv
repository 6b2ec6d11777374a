// =============================================================================
// dwk_regs_chk.sv : bound assertions for dwk_regs
// =============================================================================

module dwk_regs_chk
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                  psel,
    input logic                  penable,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  decode_fire,
    input logic                  decode_local,
    input logic                  busy,

    // Forwarding
    input logic [2*NUM_BANDS+3:0] forward_req,
    input logic [2*NUM_BANDS+3:0] forward_ack,
    input logic [ APB_ADDR_W-1:0] forward_addr,
    input logic [ APB_DATA_W-1:0] forward_wdata,
    input logic [            3:0] forward_strb,
    input logic                   forward_write,

    // Commit
    input logic          [NUM_BANDS-1:0]                pending,
    input logic          [NUM_BANDS-1:0]                commit_req,
    input dwk_chan_cfg_t [NUM_BANDS-1:0]                commit_cfg,
    input logic          [NUM_BANDS-1:0][CHANNEL_W-1:0] commit_channel,

    // Interrupts
    input logic [IRQ_W-1:0] cause_set,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq
);

  `include "dwk_check_start.svh"

  // disable iff sees rst_n after the edge, so every antecedent also tests
  // the sampled rst_n, which keeps attempts from starting in a reset cycle.

  // ===========================================================================
  // APB
  // ===========================================================================
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0)
  else $error("APB response while in reset");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  // A master that is reset two edges before this unit drops its access
  // phase while the transfer still completes, so PREADY can follow an access
  // phase by one cycle.
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!checking) pready && !(psel && penable) |-> $past(
      psel && penable
  ))
  else $error("pready outside an access phase");

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && decode_fire && decode_local && !penable ##1 psel && penable |-> pready)
  else $error("register access with a wait state");

  a_no_decode_while_busy :
  assert property (@(posedge clk) disable iff (!checking) decode_fire |-> !busy)
  else $error("transfer decoded while another is open");

  // ===========================================================================
  // Forwarding
  // ===========================================================================
  a_one_port :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(forward_req))
  else $error("forwarded to more than one port");

  a_request_held :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && forward_req != '0 && (forward_req & forward_ack) == '0
      |=> forward_req == $past(
      forward_req
  ))
  else $error("forwarded request dropped before its answer");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && forward_req != '0 && (forward_req & forward_ack) == '0
      |=> $stable(
      {forward_addr, forward_wdata, forward_strb, forward_write}
  ))
  else $error("forwarded request changed before its answer");

  a_request_released :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && (forward_req & forward_ack) != '0 |=> forward_req == '0)
  else $error("forwarded request held after its answer");

  // ===========================================================================
  // Commit
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    a_request_pulse :
    assert property (@(posedge clk) disable iff (!checking) rst_n && commit_req[b] |=> !commit_req[b])
    else $error("band %0d commit request longer than one cycle", b);

    a_request_pending :
    assert property (@(posedge clk) disable iff (!checking) commit_req[b] |-> pending[b])
    else $error("band %0d commit request without a pending commit", b);

    a_request_once :
    assert property (@(posedge clk) disable iff (!checking)
        rst_n && commit_req[b] |=> !commit_req[b] until !pending[b])
    else $error("band %0d second request in one commit", b);

    a_staging_held :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && pending[b] && $past(
        pending[b]
    ) |-> $stable(
        commit_cfg[b]
    ) && $stable(
        commit_channel[b]
    ))
    else $error("band %0d configuration changed while its commit is pending", b);
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> irq == $past(
      (irq_status & irq_enable) != '0
  ))
  else $error("irq is not the registered OR of the enabled causes");

  a_set_wins :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && cause_set != '0 |=> (irq_status & $past(
      cause_set
  )) == $past(
      cause_set
  ))
  else $error("interrupt event lost");

endmodule
