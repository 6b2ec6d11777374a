// =============================================================================
// dwk_corr_chk.sv : bound assertions for dwk_corr
// =============================================================================

module dwk_corr_chk
  import dwk_pkg::*;
#(
    parameter int NUM_CHANNELS = CHANNELS,
    localparam int STEPS = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     tick,
    input logic                                     tick_d1,
    input logic            [       STEPS-1:0]       step,
    input dwk_chan_state_e [NUM_CHANNELS-1:0]       state,
    input logic            [NUM_CHANNELS-1:0]       start,
    input logic            [NUM_CHANNELS-1:0]       boundary,
    input logic            [NUM_CHANNELS-1:0]       running,
    input logic            [NUM_CHANNELS-1:0]       accumulate,
    input logic            [NUM_CHANNELS-1:0]       arm,
    input logic            [NUM_CHANNELS-1:0]       dump_done,
    input logic            [NUM_CHANNELS-1:0]       commit_decide,
    input logic            [NUM_CHANNELS-1:0]       commit_done,
    input logic                                     commit_req,
    input logic                                     commit_pending,
    input logic                                     commit_applied,
    input logic                                     rd_req,
    input logic                                     rd_gnt,
    input logic                                     rd_valid,
    input logic                                     apb_dump,
    input logic                                     regs_req,
    input logic                                     regs_ack,
    input logic                                     latch_epoch,
    input logic                                     latch_capture,
    input logic            [LATCH_WORD_W-1:0]       latch_word,
    input logic            [NUM_CHANNELS-1:0][31:0] latch_read
);

  `include "dwk_check_start.svh"

  localparam int DUMP_LIMIT = 15;
  localparam int ACK_LIMIT = 32;

  // disable iff reads rst_n after the edge, so the edge that ends reset
  // would check values sampled in reset. The registered flag covers it.
  logic reset_previous;

  always_ff @(posedge clk) begin
    reset_previous <= !rst_n;
  end

  // ===========================================================================
  // Commit bookkeeping
  // ===========================================================================

  logic commit_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_open <= 1'b0;
    end else if (commit_req) begin
      commit_open <= 1'b1;
    end else if (commit_applied) begin
      commit_open <= 1'b0;
    end
  end

  a_one_commit :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) commit_req |-> !commit_open)
  else $error("second commit while one is open");

  a_applied_after_req :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) commit_applied |-> commit_open)
  else $error("commit applied without a request");

  a_pending_follows_req :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) commit_pending |-> commit_open)
  else $error("commit pending without a request");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) $onehot0(commit_decide))
  else $error("commit decided on two channels");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) $onehot0(commit_done))
  else $error("commit completed on two channels");

  // ===========================================================================
  // Dump read port
  // ===========================================================================

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) rd_gnt |-> rd_req)
  else $error("dump port granted without a request");

  a_apb_first :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) rd_gnt |-> !apb_dump)
  else $error("dump port granted to the loops during an APB read");

  a_valid_after_grant :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) rd_gnt |=> rd_valid)
  else $error("dump read without rd_valid one cycle after the grant");

  a_valid_cause :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) rd_valid |-> $past(
      rd_gnt
  ))
  else $error("rd_valid without a grant");

  // ===========================================================================
  // Register window
  // ===========================================================================

  logic ack_previous;
  logic new_request;
  logic quiet;

  always_ff @(posedge clk) begin
    ack_previous <= regs_ack;
  end

  assign new_request = regs_req && !regs_ack && !ack_previous;
  assign quiet = !regs_ack && !rd_valid && !commit_applied && dump_done == '0 && arm == '0;

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) regs_ack |-> regs_req)
  else $error("window ack without a request");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) regs_ack |=> !regs_ack)
  else $error("window ack longer than one cycle");

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) new_request |-> ##[0:ACK_LIMIT] regs_ack)
  else $error("window request not answered within %0d cycles", ACK_LIMIT);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rd_gnt && !apb_dump)
  else $error("dump port open during reset");

  a_quiet_after_reset :
  assert property (@(posedge clk) reset_settled && $rose(rst_n) |-> quiet && state == '0)
  else $error("response in the first cycle after reset");

  // ===========================================================================
  // Latch
  // ===========================================================================

  a_latch_on_tick :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) latch_epoch |-> tick)
  else $error("latch epoch outside a tick cycle");

  // One capture strobe serves every channel, in the cycle after the epoch.
  // An epoch in the cycle before a reset edge loses its capture to the reset.
  a_latch_capture :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) $past(
      rst_n
  ) |-> latch_capture == $past(
      latch_epoch
  ))
  else $error("latch capture not in the cycle after the epoch");

  a_latch_first_cycle :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) latch_capture |-> tick_d1)
  else $error("latch capture outside the first cycle of a sample");

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_latch
    a_latch_hold :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) !$past(
        latch_capture
    ) && $stable(
        latch_word
    ) |-> $stable(
        latch_read[ch]
    ))
    else $error("channel %0d latch changed between epochs", ch);
  end

  // ===========================================================================
  // Channels
  // ===========================================================================

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    logic [STEPS-1:0] running_before;
    logic [STEPS-1:0] idle_before;
    logic long_idle;

    // RUN one to three cycles back, which is the sample's first cycle for
    // steps 0 to 2
    always_ff @(posedge clk) begin
      running_before <= {running_before[STEPS-2:0], running[ch]};
      idle_before    <= {idle_before[STEPS-2:0], rst_n && state[ch] == CH_IDLE};
    end

    assign long_idle = state[ch] == CH_IDLE && &idle_before;

    a_state_legal :
    assert property (@(posedge clk) disable iff (!checking || reset_previous)
        state[ch] inside {CH_IDLE, CH_ARMED, CH_RUN})
    else $error("channel %0d in illegal state %0d", ch, state[ch]);

    a_start_armed :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) start[ch] |-> tick && state[ch] == CH_ARMED)
    else $error("channel %0d started outside ARMED or a tick", ch);

    a_start_runs :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) start[ch] |=> running[ch])
    else $error("channel %0d not running after its start", ch);

    a_running_state :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) running[ch] == (state[ch] == CH_RUN))
    else $error("channel %0d running flag disagrees with its state", ch);

    a_boundary_run :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) boundary[ch] |-> tick_d1 && running[ch])
    else $error("channel %0d boundary outside RUN or the cycle after a tick", ch);

    a_dump_bound :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) boundary[ch] |-> ##[1:DUMP_LIMIT] dump_done[ch])
    else $error("channel %0d dump not complete within 16 cycles of the tick", ch);

    a_dump_cause :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) dump_done[ch] |-> $past(
        boundary[ch], 4
    ))
    else $error("channel %0d dump without a boundary", ch);

    a_arm_cause :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) arm[ch] |-> $past(
        commit_decide[ch]
    ))
    else $error("channel %0d armed without a commit", ch);

    a_arm_state :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) arm[ch] |-> state[ch] == CH_ARMED)
    else $error("channel %0d armed but not ARMED", ch);

    // No accumulation for a sample whose channel was not in RUN, or that ended it
    a_step_running :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) |step && accumulate[ch] |-> running[ch])
    else $error("channel %0d accumulates after leaving RUN", ch);

    a_step_sample_run :
    assert property (@(posedge clk) disable iff (!checking || reset_previous)
        |step && accumulate[ch] |-> |(step & running_before))
    else $error("channel %0d accumulates a sample taken outside RUN", ch);

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!checking || reset_previous) long_idle |-> !accumulate[ch] && !boundary[ch])
    else $error("channel %0d active while IDLE", ch);
  end

  // ===========================================================================
  // Known control
  // ===========================================================================

  logic [6*NUM_CHANNELS-1:0] channel_control;

  assign channel_control = {start, boundary, running, arm, dump_done, commit_done};

  a_known :
  assert property (@(posedge clk) disable iff (!checking || reset_previous) !$isunknown(
      {channel_control, state, commit_applied, rd_gnt, rd_valid, regs_ack}
  ))
  else $error("correlator control unknown");

endmodule
