// =============================================================================
// dwk_nco_chk.sv : bound assertions for dwk_nco
// =============================================================================

module dwk_nco_chk
  import dwk_pkg::*;
#(
    parameter int NUM_CHANNELS = CHANNELS,
    parameter int AID_TERM_W   = 28
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         tick,
    input logic                         wr_req,
    input logic                         wr_gnt,
    input logic        [ CHANNEL_W-1:0] wr_channel,
    input logic                         wr_carrier_en,
    input logic                         wr_code_en,
    input logic                         wr_slew_en,
    input logic        [          31:0] wr_carrier,
    input logic        [          31:0] wr_code,
    input logic        [    SLEW_W-1:0] wr_slew,
    input logic signed [          31:0] issue_carrier,
    input logic signed [     AID_W-1:0] issue_scale,
    input logic                         aid_valid,
    input logic signed [          31:0] aid_carrier,
    input logic signed [AID_TERM_W-1:0] aid_term,
    input logic        [          31:0] aid_base,
    input logic signed [          31:0] aid_code,
    input logic                         rate_valid,
    input logic        [          31:0] rate
);

  `include "dwk_check_start.svh"

  localparam int PAYLOAD_W = CHANNEL_W + 3 + 64 + SLEW_W;
  localparam int AID_STAGES = 7;
  localparam int CLAMP_STAGES = 3;

  logic        [ PAYLOAD_W-1:0] payload;
  logic        [ PAYLOAD_W-1:0] last_payload;
  logic                         was_waiting;
  logic                         product_ready;
  logic        [AID_STAGES-1:0] issued;
  logic                         multiplied;
  logic signed [          31:0] carrier_issued     [  AID_STAGES];
  logic signed [          31:0] carrier_multiplied;
  logic signed [     AID_W-1:0] scale_issued       [  AID_STAGES];
  logic signed [     AID_W-1:0] scale_multiplied;
  longint                       expected_term;
  longint                       expected_rate;
  longint                       clamped_rate       [CLAMP_STAGES];

  assign payload = {
    wr_channel, wr_carrier_en, wr_code_en, wr_slew_en, wr_carrier, wr_code, wr_slew
  };
  assign product_ready = aid_valid && multiplied;

  // Request still waiting for its grant
  always_ff @(posedge clk) begin
    was_waiting  <= wr_req && !wr_gnt;
    last_payload <= payload;
  end

  // Operands as they pass the multiplier stages
  always_ff @(posedge clk) begin
    issued            <= {issued[AID_STAGES-2:0], 1'b1} & {AID_STAGES{rst_n}};
    carrier_issued[0] <= issue_carrier;
    scale_issued[0]   <= issue_scale;
    for (int stage = 1; stage < AID_STAGES; stage++) begin
      carrier_issued[stage] <= carrier_issued[stage-1];
      scale_issued[stage]   <= scale_issued[stage-1];
    end
    clamped_rate[0] <= expected_rate;
    for (int stage = 1; stage < CLAMP_STAGES; stage++) begin
      clamped_rate[stage] <= clamped_rate[stage-1];
    end
  end

  assign multiplied         = issued[AID_STAGES-1];
  assign carrier_multiplied = carrier_issued[AID_STAGES-1];
  assign scale_multiplied   = scale_issued[AID_STAGES-1];

  // Reference arithmetic
  always_comb begin
    longint total;
    longint low;
    longint high;
    expected_term = (longint'(carrier_multiplied) * longint'(scale_multiplied) +
        (64'sd1 <<< (AID_SHIFT - 1))) >>> AID_SHIFT;
    total = longint'(aid_base) + longint'(aid_code) + longint'(aid_term);
    low = longint'(aid_base) - (longint'(aid_base) >>> 7);
    high = longint'(aid_base) + (longint'(aid_base) >>> 7);
    expected_rate = (total < low) ? low : (total > high) ? high : total;
  end

  // Loop write handshake
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !wr_gnt)
  else $error("loop write granted during reset");

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!checking) wr_gnt |-> wr_req)
  else $error("loop write granted without a request");

  a_request_held :
  assert property (@(posedge clk) disable iff (!checking)
                   was_waiting |-> wr_req && payload == last_payload)
  else $error("loop write request dropped or changed before its grant");

  a_channel_range :
  assert property (@(posedge clk) disable iff (!checking) wr_req |-> 32'(wr_channel) < NUM_CHANNELS)
  else $error("loop write to channel %0d", wr_channel);

  // Sample tick
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!checking) tick && rst_n |=> !tick ##1 !tick)
  else $error("ticks closer than three cycles");

  // Aiding multiplier and rate clamp
  a_aid_carrier :
  assert property (@(posedge clk) disable iff (!checking)
                   product_ready |-> aid_carrier == carrier_multiplied)
  else $error("aiding result for carrier %0d, issued %0d", aid_carrier, carrier_multiplied);

  a_aid_term :
  assert property (@(posedge clk) disable iff (!checking)
                   product_ready |-> longint'(aid_term) == expected_term)
  else $error("aiding term %0d, expected %0d", $sampled(aid_term), $sampled(expected_term));

  a_rate_clamp :
  assert property (@(posedge clk) disable iff (!checking)
                   rate_valid |-> longint'(rate) == clamped_rate[CLAMP_STAGES-1])
  else
    $error("code rate %0h, expected %0h", $sampled(rate), $sampled(clamped_rate[CLAMP_STAGES-1]));

endmodule
