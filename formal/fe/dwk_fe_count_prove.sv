// =============================================================================
// dwk_fe_count_prove.sv : proof of the split sample counter
// =============================================================================

module dwk_fe_count_prove
  import dwk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [ 1:0]      fe_strobe,
    input logic [ 1:0][3:0] fe_i,
    input logic [ 1:0][3:0] fe_q,
    input logic             dec_band,
    input logic [ 3:0]      dec_shift,
    input logic             hist_req,
    input logic             hist_write,
    input logic [19:0]      hist_addr,
    input logic [31:0]      hist_wdata,
    input logic [ 3:0]      hist_strb
);

  logic strobe_fault;
  logic strobe_skew;
  logic hist_ready;

  dwk_time_if #(.NUM_BANDS(2)) time_bus ();
  dwk_dec_if dec_bus ();
  dwk_bus_if #(.PORTS(1)) hist_regs ();

  // Decimator and histogram inputs are left free
  assign dec_bus.band    = dec_band;
  assign dec_bus.shift   = dec_shift;
  assign hist_regs.req   = hist_req;
  assign hist_regs.write = hist_write;
  assign hist_regs.addr  = hist_addr;
  assign hist_regs.wdata = hist_wdata;
  assign hist_regs.strb  = hist_strb;

  dwk_fe #(
      .NUM_BANDS(2)
  ) u_fe (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_strobe   (fe_strobe),
      .fe_i        (fe_i),
      .fe_q        (fe_q),
      .time_out    (time_bus),
      .dec         (dec_bus),
      .regs        (hist_regs),
      .strobe_fault(strobe_fault),
      .strobe_skew (strobe_skew),
      .hist_ready  (hist_ready)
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

bind dwk_fe dwk_fe_count_props u_count_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .tick     (tick),
    .phase    (phase),
    .counting (counting),
    .low_full (low_full),
    .count_low(count_low),
    .t_now    ({count_high, count_low})
);
