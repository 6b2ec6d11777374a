// =============================================================================
// dwk_tm_chk.sv : bound assertions for dwk_tm
// =============================================================================

module dwk_tm_chk
  import dwk_pkg::*;
#(
    parameter  int COLLECT_LIMIT = 200,
    localparam int FIFO_WORDS    = 512,
    localparam int POINTER_W     = $clog2(FIFO_WORDS) + 1
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input logic        req,
    input logic        ack,
    input logic        err,
    input logic [31:0] rdata,

    // Epoch and collection
    input logic                 epoch,
    input logic                 epoch_out,
    input logic                 fits,
    input logic                 collecting,
    input logic                 issuing,
    input logic                 rd_req,
    input logic                 write_en,
    input logic                 write_last,
    input logic                 word_valid,
    input logic                 word_header,
    input logic [          1:0] word_slot,
    input logic                 pop,
    input logic                 ready,
    input logic [POINTER_W-1:0] write_pointer,
    input logic [POINTER_W-1:0] visible_pointer,
    input logic [POINTER_W-1:0] read_pointer,

    // PPS and events
    input logic       pps_out,
    input logic       pps_fired,
    input logic       event_tagged,
    input logic       event_overflow,
    input logic [3:0] event_level,
    input logic [2:0] event_write_pointer,
    input logic [2:0] event_read_pointer,

    // Late checks
    input logic              epoch_arm,
    input logic              epoch_arm_late,
    input logic [TIME_W-1:0] epoch_time,
    input logic              pps_arm,
    input logic              pps_arm_late,
    input logic [TIME_W-1:0] pps_time,
    input logic [TIME_W-1:0] t_now
);

  `include "dwk_check_start.svh"

  logic [POINTER_W-1:0] held;
  logic [POINTER_W-1:0] visible;
  logic [          1:0] headers;
  logic                 header_word;

  assign held    = write_pointer - read_pointer;
  assign visible = visible_pointer - read_pointer;

  // Header count of the epoch in collection
  assign header_word = word_valid && word_header && word_slot == 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headers <= '0;
    end else if (epoch && fits) begin
      headers <= '0;
    end else if (header_word && headers != 2'd3) begin
      headers <= headers + 2'd1;
    end
  end

  // disable iff sees rst_n after the edge, so the antecedents of the
  // multi-cycle properties also test the sampled rst_n.

  // ===========================================================================
  // Register bus
  // ===========================================================================
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!checking) ack |-> req)
  else $error("tm answers without a request");

  a_request_gap :
  assert property (@(posedge clk) disable iff (!checking) rst_n && ack |=> !req)
  else $error("request raised again in the cycle after its answer");

  a_ack_single :
  assert property (@(posedge clk) disable iff (!checking) rst_n && ack |=> !ack)
  else $error("tm answers twice");

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!checking) err |-> ack)
  else $error("tm error without an answer");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!checking) !ack |-> rdata == '0)
  else $error("tm read data outside an answer");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ack && !pps_out && !epoch_out)
  else $error("tm outputs not cleared by reset");

  // ===========================================================================
  // Measurement FIFO
  // ===========================================================================
  a_held_range :
  assert property (@(posedge clk) disable iff (!checking) held <= POINTER_W'(FIFO_WORDS))
  else $error("measurement FIFO holds %0d words", held);

  a_visible_inside :
  assert property (@(posedge clk) disable iff (!checking) visible <= held)
  else $error("visible pointer ahead of the write pointer");

  a_visible_whole :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && visible_pointer != $past(
      visible_pointer
  ) |-> $past(
      write_en && write_last
  ))
  else $error("visible pointer moved inside an epoch");

  a_settled_between :
  assert property (@(posedge clk) disable iff (!checking) !collecting |-> visible == held)
  else $error("words written outside a collection");

  a_pop_visible :
  assert property (@(posedge clk) disable iff (!checking) pop |-> visible != '0)
  else $error("pop of a word that is not visible");

  // ===========================================================================
  // Collection
  // ===========================================================================
  a_epoch_strobe :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> epoch_out == $past(
      epoch
  ))
  else $error("epoch_out is not the epoch strobe one cycle later");

  a_epoch_spacing :
  assert property (@(posedge clk) disable iff (!checking) epoch |-> !collecting)
  else $error("epoch during a collection");

  a_collect_bound :
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && epoch && fits |-> ##[1:COLLECT_LIMIT] ready)
  else $error("collection not done within %0d cycles", COLLECT_LIMIT);

  a_one_header :
  assert property (@(posedge clk) disable iff (!checking) ready |-> headers == 2'd1)
  else $error("epoch written with %0d headers", headers);

  a_reads_in_collection :
  assert property (@(posedge clk) disable iff (!checking) rd_req |-> issuing && collecting)
  else $error("latch read outside a collection");

  a_writes_in_collection :
  assert property (@(posedge clk) disable iff (!checking) write_en |-> collecting)
  else $error("FIFO write outside a collection");

  // ===========================================================================
  // PPS and events
  // ===========================================================================
  a_pps_rise :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $rose(
      pps_out
  ) |-> pps_fired)
  else $error("pps_out rose without PPS_FIRED");

  // The late checks are registered a cycle ahead, so they are compared here
  // with the direct compare on the count of the ARM cycle
  logic epoch_late;
  logic pps_late;

  assign epoch_late = below_margin(epoch_time, t_now, 8'(EPOCH_MARGIN));
  assign pps_late   = below_margin(pps_time, t_now, 8'(PPS_MARGIN));

  a_epoch_late_check :
  assert property (@(posedge clk) disable iff (!checking) epoch_arm |-> epoch_arm_late == epoch_late)
  else $error("epoch late check disagrees with the count");

  a_pps_late_check :
  assert property (@(posedge clk) disable iff (!checking) pps_arm |-> pps_arm_late == pps_late)
  else $error("PPS late check disagrees with the count");

  a_event_level :
  assert property (@(posedge clk) disable iff (!checking) event_level <= 4'd8)
  else $error("event FIFO holds %0d tags", event_level);

  a_event_pointers :
  assert property (@(posedge clk) disable iff (!checking)
      event_level[2:0] == event_write_pointer - event_read_pointer)
  else $error("event FIFO level and pointers disagree");

  a_event_drop_full :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && event_overflow |-> $past(
      event_level
  ) == 4'd8)
  else $error("event tag dropped with room in the FIFO");

  a_event_outcome :
  assert property (@(posedge clk) disable iff (!checking) !(event_tagged && event_overflow))
  else $error("event tag both stored and dropped");

endmodule
