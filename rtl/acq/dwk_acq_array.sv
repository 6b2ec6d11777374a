// =============================================================================
// dwk_acq_array.sv : search correlators with registered broadcast
// =============================================================================

module dwk_acq_array
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
#(
    parameter int NUM_CORRELATORS = ACQ_CORRELATORS
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      boc,
    input  acq_op_t                   op,
    input  logic signed [VALUE_W-1:0] value_i,
    input  logic signed [VALUE_W-1:0] value_q,
    input  acq_tag_t                  tag,
    output acq_sums_t                 drained,
    output acq_tag_t                  drained_tag
);

  localparam int GROUPS = NUM_CORRELATORS / GROUP_SIZE;

  // ===========================================================================
  // Broadcast
  // ===========================================================================

  // Every group of eight correlators has its own copy of the operation, and
  // the keep attribute stops synthesis from merging the copies back into
  // one register that drives every correlator.
  (* keep *)acq_op_t                   group_op  [GROUPS];
  (* keep *)logic                      group_boc [GROUPS];
  (* keep *)logic signed [VALUE_W-1:0] group_i   [GROUPS];
  (* keep *)logic signed [VALUE_W-1:0] group_q   [GROUPS];
  acq_tag_t                  group_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_op[group] <= '0;
      end
      group_tag   <= '0;
      drained_tag <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_op[group] <= op;
      end
      group_tag   <= tag;
      drained_tag <= group_tag;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_boc[group] <= boc;
      group_i[group]   <= value_i;
      group_q[group]   <= value_q;
    end
  end

  // ===========================================================================
  // Correlators
  // ===========================================================================

  // Entry k of the delay line feeds entry k + 1, and the drain moves the sums
  // the same way, so the last correlator leaves first.
  acq_sums_t sums     [NUM_CORRELATORS];
  logic      line_chip[NUM_CORRELATORS];
  logic      line_mark[NUM_CORRELATORS];

  for (genvar k = 0; k < NUM_CORRELATORS; k++) begin : g_corr
    localparam int GROUP = k / GROUP_SIZE;

    acq_sums_t sums_in;
    logic      chip_in;
    logic      mark_in;

    if (k == 0) begin : g_head
      assign sums_in = '0;
      assign chip_in = group_op[0].line_chip;
      assign mark_in = group_op[0].line_mark;
    end else begin : g_link
      assign sums_in = sums[k-1];
      assign chip_in = line_chip[k-1];
      assign mark_in = line_mark[k-1];
    end

    dwk_acq_corr #(
        .ODD(k % 2 == 1)
    ) u_corr (
        .clk         (clk),
        .drain       (group_op[GROUP].drain),
        .accumulate  (group_op[GROUP].accumulate),
        .odd         (group_op[GROUP].odd),
        .mark_enable (group_op[GROUP].mark_enable),
        .parity      (group_op[GROUP].parity),
        .boc         (group_boc[GROUP]),
        .value_i     (group_i[GROUP]),
        .value_q     (group_q[GROUP]),
        .line_chip_in(chip_in),
        .line_mark_in(mark_in),
        .sums_in     (sums_in),
        .line_chip   (line_chip[k]),
        .line_mark   (line_mark[k]),
        .sums        (sums[k])
    );
  end

  // ===========================================================================
  // Drain output
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (group_op[GROUPS-1].drain) begin
      drained <= sums[NUM_CORRELATORS-1];
    end
  end

endmodule
