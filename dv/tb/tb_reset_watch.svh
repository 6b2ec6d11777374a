// =============================================================================
// tb_reset_watch.svh : output windows of a reset at the top-level ports
// =============================================================================

  // The logic takes rst_n two edges late. With rst_n sampled low at edge e,
  // the APB outputs must be low in cycle e + 1, and irq, pps_out and epoch_out
  // in cycle e + 2. rst_n_edges[1] is also the reset as the logic sees it.
  logic [2:0] rst_n_edges = 3'b111;

  always @(posedge clk) begin
    rst_n_edges <= {rst_n_edges[1:0], rst_n};
    #1;
    if (!rst_n_edges[1] && {pready, pslverr, prdata} !== '0) begin
      $error("in reset: PREADY %b PSLVERR %b PRDATA %08h", pready, pslverr, prdata);
    end
    if (!rst_n_edges[2] && {irq, pps_out, epoch_out} !== '0) begin
      $error("in reset: irq %b pps_out %b epoch_out %b", irq, pps_out, epoch_out);
    end
  end
