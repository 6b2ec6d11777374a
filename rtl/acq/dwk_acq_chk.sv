// =============================================================================
// dwk_acq_chk.sv : bound assertions for dwk_acq
// =============================================================================

module dwk_acq_chk #(
    parameter  int NUM_BANDS       = 2,
    parameter  int NUM_CORRELATORS = 256,
    parameter  int PASS_LIMIT      = 16_412 + NUM_CORRELATORS,
    localparam int LEVEL_W         = 3,
    localparam int BIN_W           = 8,
    localparam int HYP_W           = 15
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input logic req,
    input logic ack,

    // Queues and results
    input logic               job_push,
    input logic               job_flush,
    input logic               job_pop,
    input logic [LEVEL_W-1:0] job_level,
    input logic               result_push,
    input logic               result_pop,
    input logic [LEVEL_W-1:0] result_level,
    input logic               acq_done,
    input logic               engine_start,
    input logic               engine_abort,
    input logic               busy,

    // Capture, fill and search
    input logic                 capture_active,
    input logic                 capture_begin,
    input logic [         63:0] capture_t_first,
    input logic [         63:0] capture_t_start,
    input logic                 capture_en,
    input logic                 snap_read_en,
    input logic                 fill_en,
    input logic                 feed_en,
    input logic                 search_start,
    input logic                 search_busy,
    input logic                 search_done,
    input logic [    BIN_W-1:0] bin_count,
    input logic [    HYP_W-1:0] hyp_count,
    input logic                 pass_start,
    input logic                 dec_band,
    input logic [          3:0] dec_shift,
    input logic [NUM_BANDS-1:0] fill_req,
    input logic [         11:0] fill_addr,
    input logic [NUM_BANDS-1:0] fill_grant
);

  `include "dwk_check_start.svh"

  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(4);
  localparam int PASS_HYPS = NUM_CORRELATORS;

  // Final drain of one pass, then the sequence, array and power stages and
  // the peak search with its 47 steps of the floor product
  localparam int END_LIMIT = PASS_HYPS + 112;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  // A job is open from its start until its result is written or dropped
  logic        job_open;
  logic        result_gone;
  int unsigned pass_cycles;
  int unsigned answer_wait;
  logic        search_open;
  int unsigned search_wait;
  int unsigned search_limit;

  // Every pass within its budget, and the end of the job after the last one
  assign search_limit = int'(bin_count) * ((int'(hyp_count) + PASS_HYPS - 1) / PASS_HYPS) *
      PASS_LIMIT + END_LIMIT;

  assign result_gone = result_push || engine_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open    <= 1'b0;
      pass_cycles <= 0;
      answer_wait <= 0;
      search_open <= 1'b0;
      search_wait <= 0;
    end else begin
      if (engine_start) begin
        job_open <= 1'b1;
      end else if (result_gone) begin
        job_open <= 1'b0;
      end
      pass_cycles <= (pass_start || !search_busy) ? 0 : pass_cycles + 1;
      answer_wait <= (req && !ack) ? answer_wait + 1 : 0;
      if (search_start) begin
        search_open <= 1'b1;
      end else if (search_done || engine_abort) begin
        search_open <= 1'b0;
      end
      search_wait <= (search_start || !search_open) ? 0 : search_wait + 1;
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!checking) ack |-> req)
  else $error("acq answers without a request");

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) rst_n && ack |=> !ack)
  else $error("acq answer longer than one cycle");

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!checking) answer_wait < 32)
  else $error("acq register access unanswered for 32 cycles");

  // ===========================================================================
  // Queues
  // ===========================================================================
  a_job_level :
  assert property (@(posedge clk) disable iff (!checking) job_level <= FULL)
  else $error("job queue level %0d", job_level);

  a_job_push_room :
  assert property (@(posedge clk) disable iff (!checking) job_push && !job_flush |-> job_level != FULL)
  else $error("push into a full job queue");

  a_job_pop_held :
  assert property (@(posedge clk) disable iff (!checking) job_pop |-> job_level != '0 && !job_flush)
  else $error("job taken from an empty or flushed queue");

  a_result_level :
  assert property (@(posedge clk) disable iff (!checking) result_level <= FULL)
  else $error("result queue level %0d", result_level);

  a_result_room :
  assert property (@(posedge clk) disable iff (!checking) result_push |-> result_level != FULL)
  else $error("result pushed into a full queue");

  a_done_per_result :
  assert property (@(posedge clk) disable iff (!checking) rst_n && result_push |=> acq_done)
  else $error("result written without ACQ_DONE");

  a_done_only_result :
  assert property (@(posedge clk) disable iff (!checking) rst_n && !result_push |=> !acq_done)
  else $error("ACQ_DONE without a result");

  a_result_pop_held :
  assert property (@(posedge clk) disable iff (!checking)
      result_pop |-> result_level != '0 || result_push)
  else $error("result popped from an empty queue");

  // ===========================================================================
  // One result per job
  // ===========================================================================
  a_start_after_result :
  assert property (@(posedge clk) disable iff (!checking) engine_start |-> !job_open)
  else $error("job started before the last one ended");

  a_result_of_job :
  assert property (@(posedge clk) disable iff (!checking) result_push |-> job_open)
  else $error("result written with no job open");

  a_busy_job :
  assert property (@(posedge clk) disable iff (!checking) busy == job_open)
  else $error("BUSY differs from the open job");

  // ===========================================================================
  // Capture, fill and search
  // ===========================================================================
  a_snapshot_port :
  assert property (@(posedge clk) disable iff (!checking) !(capture_en && snap_read_en))
  else $error("snapshot RAM written and read in one cycle");

  a_replica_port :
  assert property (@(posedge clk) disable iff (!checking) !(fill_en && feed_en))
  else $error("replica buffer written and read in one cycle");

  a_capture_after_start :
  assert property (@(posedge clk) disable iff (!checking)
      capture_begin |-> capture_t_first > capture_t_start)
  else $error("capture from a pair that began before the job");

  a_search_after_capture :
  assert property (@(posedge clk) disable iff (!checking) search_start |-> !capture_active)
  else $error("search started during a capture");

  a_decimator_steady :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && capture_active && !engine_abort |=> $stable(
      {dec_band, dec_shift}
  ))
  else $error("decimator band or SHIFT changed during a capture");

  a_decimator_idle :
  assert property (@(posedge clk) disable iff (!checking) !busy |-> !dec_band && dec_shift == '0)
  else $error("decimator not on band 0 and SHIFT 0 while idle");

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && |(fill_req & ~fill_grant) |=> $stable(
      {fill_req, fill_addr}
  ))
  else $error("fill request dropped or changed before its grant");

  a_pass_length :
  assert property (@(posedge clk) disable iff (!checking) pass_cycles < PASS_LIMIT)
  else $error("pass longer than %0d cycles", PASS_LIMIT);

  a_search_idle :
  assert property (@(posedge clk) disable iff (!checking) search_start |-> !search_busy)
  else $error("search started while the last job's sequence still runs");

  // Reported once, when the open search reaches its limit
  a_search_bound :
  assert property (@(posedge clk) disable iff (!checking) search_open |-> search_wait != search_limit)
  else $error("search not ended within %0d cycles", search_limit);

endmodule
