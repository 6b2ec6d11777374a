// =============================================================================
// dwk_trk_queue_prove.sv : proof of the loop request order and wait
// =============================================================================

module dwk_trk_queue_prove
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump,
    input logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit,
    input logic                                   serve
);

  logic pop;
  logic head_valid;
  logic [BAND_W-1:0] head_band;
  logic [CHANNEL_W-1:0] head_channel;
  logic head_dump;
  logic head_commit;
  logic overrun;

  // The loops take the head whenever they are free, which the proof leaves
  // open as any pattern of serve.
  assign pop = serve && head_valid;

  dwk_trk_queue #(
      .NUM_BANDS   (NUM_BANDS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_dump    (req_dump),
      .req_commit  (req_commit),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_band   (head_band),
      .head_channel(head_channel),
      .head_dump   (head_dump),
      .head_commit (head_commit),
      .overrun     (overrun)
  );

  // Traces start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule

bind dwk_trk_queue dwk_trk_queue_props #(
    .NUM_BANDS   (NUM_BANDS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_queue_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_dump     (req_dump),
    .req_commit   (req_commit),
    .pop          (pop),
    .head_valid   (head_valid),
    .head_select  (head_select),
    .head_dump    (head_dump),
    .queued       (queued),
    .dump_flag    (dump_flag),
    .ahead        (ahead)
);
