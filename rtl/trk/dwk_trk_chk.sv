// =============================================================================
// dwk_trk_chk.sv : bound assertions for dwk_trk
// =============================================================================

module dwk_trk_chk
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit,
    input logic                                   pop,
    input logic                                   service_busy,
    input logic [   BAND_W-1:0]                   band,
    input logic [CHANNEL_W-1:0]                   channel,
    input logic [   BAND_W-1:0]                   head_band,
    input logic [CHANNEL_W-1:0]                   head_channel,
    input logic                                   head_dump,
    input logic                                   head_commit,
    input logic                                   queue_overrun,
    input logic [NUM_BANDS-1:0]                   taken,
    input logic [NUM_BANDS-1:0]                   rd_req,
    input logic [NUM_BANDS-1:0]                   rd_gnt,
    input logic [NUM_BANDS-1:0]                   rd_valid,
    input logic [NUM_BANDS-1:0]                   wr_req,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] state_valid,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] carrier_lock,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] code_lock,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss,
    input logic                                   bus_req,
    input logic                                   bus_ack,
    input logic                                   bus_err,
    input logic [         31:0]                   bus_rdata
);

  `include "dwk_check_start.svh"

  localparam int BUS_LIMIT = 32;
  localparam int SLOTS = NUM_BANDS * NUM_CHANNELS;
  localparam int UPDATE_LIMIT = 1000;
  localparam int SERVICE_LIMIT = SLOTS * UPDATE_LIMIT;

  // ===========================================================================
  // Request order model
  // ===========================================================================
  // Arrival times are counted in cycles, so a request is older than another
  // when it came earlier, or in the same cycle on a lower channel.
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] model_queued;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] model_dump;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] model_commit;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] popped;
  longint unsigned arrival[NUM_BANDS][NUM_CHANNELS];
  longint unsigned now;
  logic head_oldest;
  logic head_queued;
  logic [NUM_BANDS-1:0] commit_outstanding;
  logic [NUM_BANDS-1:0] commit_in_service;
  logic [NUM_BANDS-1:0] commit_popped;

  always_comb begin
    popped = '0;
    commit_popped = '0;
    if (pop) begin
      popped[head_band][head_channel] = 1'b1;
      commit_popped[head_band] = model_commit[head_band][head_channel];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_queued       <= '0;
      model_dump         <= '0;
      model_commit       <= '0;
      commit_outstanding <= '0;
      commit_in_service  <= '0;
      now                <= '0;
    end else begin
      now <= now + 1;
      for (int b = 0; b < NUM_BANDS; b++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if ((req_dump[b][c] || req_commit[b][c]) && (!model_queued[b][c] || popped[b][c])) begin
            arrival[b][c] <= now;
          end
        end
        if (|req_commit[b]) begin
          commit_outstanding[b] <= 1'b1;
        end else if (taken[b]) begin
          commit_outstanding[b] <= 1'b0;
        end
      end
      model_queued <= (model_queued & ~popped) | req_dump | req_commit;
      model_dump <= (model_dump & ~popped) | req_dump;
      model_commit <= (model_commit & ~popped) | req_commit;
      commit_in_service <= (commit_in_service & ~taken) | commit_popped;
    end
  end

  assign head_queued = model_queued[head_band][head_channel];

  always_comb begin
    head_oldest = 1'b1;
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model_queued[b][c] &&
            (arrival[b][c] < arrival[head_band][head_channel] ||
             (arrival[b][c] == arrival[head_band][head_channel] &&
              b * NUM_CHANNELS + c < int'(head_band) * NUM_CHANNELS + int'(head_channel)))) begin
          head_oldest = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================
  a_pop_queued :
  assert property (@(posedge clk) disable iff (!checking) pop |-> head_queued)
  else $error("loops served band %0d channel %0d, which has no request", head_band, head_channel);

  a_pop_oldest :
  assert property (@(posedge clk) disable iff (!checking) pop |-> head_oldest)
  else $error("loops served band %0d channel %0d out of arrival order", head_band, head_channel);

  a_pop_flags :
  assert property (@(posedge clk) disable iff (!checking)
      pop |-> head_dump == model_dump[head_band][head_channel] &&
              head_commit == model_commit[head_band][head_channel])
  else $error("request flags of band %0d channel %0d lost", head_band, head_channel);

  a_overrun :
  assert property (@(posedge clk) disable iff (!checking)
      queue_overrun == |(req_dump & model_dump & ~popped))
  else $error("loop overrun %0b on the wrong dump", queue_overrun);

  // Every other channel at most is served ahead of a waiting request
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_wait_band
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wait_channel
      int unsigned passed;

      always_ff @(posedge clk) begin
        if (!rst_n || !model_queued[b][c] || popped[b][c]) begin
          passed <= 0;
        end else if (pop) begin
          passed <= passed + 1;
        end
      end

      a_wait_bound :
      assert property (@(posedge clk) disable iff (!checking) passed < SLOTS)
      else $error("band %0d channel %0d waited behind %0d others", b, c, passed);

      // Served within one integration at the shortest
      int unsigned waited;

      always_ff @(posedge clk) begin
        if (!rst_n || !model_queued[b][c] || popped[b][c]) begin
          waited <= 0;
        end else begin
          waited <= waited + 1;
        end
      end

      a_service_time :
      assert property (@(posedge clk) disable iff (!checking) waited < SERVICE_LIMIT)
      else $error("band %0d channel %0d waited %0d cycles for service", b, c, waited);
    end
  end

  // Served within one integration at the shortest, from the arrival of a
  // request to the end of its service, as the service proof states it
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_serve_band
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_serve_channel
      logic arrival_here;
      logic served_here;
      int unsigned elapsed;

      assign arrival_here = (req_dump[b][c] || req_commit[b][c]) &&
          (!model_queued[b][c] || popped[b][c]);
      assign served_here = service_busy && band == BAND_W'(b) && channel == CHANNEL_W'(c);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          elapsed <= 0;
        end else if (arrival_here) begin
          elapsed <= 1;
        end else if (model_queued[b][c] || served_here) begin
          elapsed <= elapsed + 1;
        end else begin
          elapsed <= 0;
        end
      end

      a_served_time :
      assert property (@(posedge clk) disable iff (!checking) elapsed < SERVICE_LIMIT)
      else $error("band %0d channel %0d served %0d cycles after its request", b, c, elapsed);
    end
  end

  // ===========================================================================
  // Commits
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    logic commit_raised;
    logic commit_single;

    assign commit_raised = |req_commit[b];
    assign commit_single = $onehot(req_commit[b]) && !commit_outstanding[b];

    m_one_commit :
    assume property (@(posedge clk) disable iff (!checking) commit_raised |-> commit_single)
    else $error("band %0d raised a commit while one is pending", b);

    a_taken_pending :
    assert property (@(posedge clk) disable iff (!checking) taken[b] |-> commit_in_service[b])
    else $error("band %0d commit taken while none is in service", b);

    a_read_data :
    assert property (@(posedge clk) disable iff (!checking) rd_req[b] && rd_gnt[b] |=> rd_valid[b])
    else $error("band %0d dump read granted without data", b);
  end

  a_taken_one_band :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(taken))
  else $error("commits of two bands taken at once");

  // ===========================================================================
  // Band ports
  // ===========================================================================
  a_one_read :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(rd_req))
  else $error("dump reads of two bands at once");

  a_one_write :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(wr_req))
  else $error("pending-word writes to two bands at once");

  // ===========================================================================
  // Lock flags
  // ===========================================================================
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] carrier_lock_before;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] code_lock_before;
  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_fell;

  always_ff @(posedge clk) begin
    carrier_lock_before <= carrier_lock;
    code_lock_before    <= code_lock;
  end

  assign lock_fell = (carrier_lock_before & ~carrier_lock) | (code_lock_before & ~code_lock);

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_lock_band
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lock_channel
      a_loss_on_fall :
      assert property (@(posedge clk) disable iff (!checking) lock_loss[b][c] |-> lock_fell[b][c])
      else $error("lock loss of band %0d channel %0d without a falling flag", b, c);

      a_flags_need_state :
      assert property (@(posedge clk) disable iff (!checking)
          !state_valid[b][c] |-> !carrier_lock[b][c] && !code_lock[b][c])
      else $error("lock flag of band %0d channel %0d without loop state", b, c);
    end
  end

  // ===========================================================================
  // Register window
  // ===========================================================================
  int unsigned bus_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !bus_req || bus_ack) begin
      bus_wait <= 0;
    end else begin
      bus_wait <= bus_wait + 1;
    end
  end

  a_bus_closed_in_reset :
  assert property (@(posedge clk) !rst_n |=> !bus_ack)
  else $error("register window answered in reset");

  a_bus_ack_with_req :
  assert property (@(posedge clk) disable iff (!checking) bus_ack |-> bus_req)
  else $error("register window ack without a request");

  a_bus_ack_pulse :
  assert property (@(posedge clk) disable iff (!checking) bus_ack |=> !bus_ack)
  else $error("register window ack longer than a cycle");

  a_bus_bound :
  assert property (@(posedge clk) disable iff (!checking) bus_wait < BUS_LIMIT)
  else $error("register window took more than %0d cycles", BUS_LIMIT);

  a_bus_error_data :
  assert property (@(posedge clk) disable iff (!checking) bus_ack && bus_err |-> bus_rdata == '0)
  else $error("register window error with data %h", bus_rdata);

endmodule
