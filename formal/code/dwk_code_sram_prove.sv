// =============================================================================
// dwk_code_sram_prove.sv : code SRAM arbiter with free requesters
// =============================================================================

module dwk_code_sram_prove
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int GENERATORS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [ GENERATORS-1:0]                  gen_req_next,
    input logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr,
    input logic                                    host_req,
    input logic                                    host_write,
    input logic [CODE_ADDR_W-1:0]                  host_addr,
    input logic [CODE_WORD_W-1:0]                  host_wdata,
    input logic                                    fill_req,
    input logic [CODE_ADDR_W-1:0]                  fill_addr,
    input logic [ INTERVAL_W-1:0]                  scrub_interval,
    input logic                                    scrub_restart
);

  logic [ GENERATORS-1:0] gen_granted;
  logic [ GENERATORS-1:0] gen_valid;
  logic                   host_grant;
  logic                   host_valid;
  logic                   fill_grant;
  logic                   fill_valid;
  logic [CODE_WORD_W-1:0] read_data;
  logic [CODE_ADDR_W-1:0] scrub_addr;
  logic                   ready;
  logic                   error_single;
  logic                   error_double;
  logic [CODE_ADDR_W-1:0] error_addr;

  dwk_code_sram #(
      .GENERATORS(GENERATORS)
  ) u_sram (
      .clk           (clk),
      .rst_n         (rst_n),
      .gen_req_next  (gen_req_next),
      .gen_addr      (gen_addr),
      .gen_granted   (gen_granted),
      .gen_valid     (gen_valid),
      .host_req      (host_req),
      .host_write    (host_write),
      .host_addr     (host_addr),
      .host_wdata    (host_wdata),
      .host_grant    (host_grant),
      .host_valid    (host_valid),
      .fill_req      (fill_req),
      .fill_addr     (fill_addr),
      .fill_grant    (fill_grant),
      .fill_valid    (fill_valid),
      .read_data     (read_data),
      .scrub_interval(scrub_interval),
      .scrub_restart (scrub_restart),
      .scrub_addr    (scrub_addr),
      .ready         (ready),
      .error_single  (error_single),
      .error_double  (error_double),
      .error_addr    (error_addr)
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

  logic unused_outputs;

  assign unused_outputs = ^{gen_granted, gen_valid, host_valid, fill_valid, read_data, error_single,
                            error_double, error_addr};

endmodule

bind dwk_code_sram dwk_code_sram_props #(
    .GENERATORS(GENERATORS)
) u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .gen_req    (gen_req),
    .gen_grant  (gen_grant),
    .host_req   (host_req),
    .host_write (host_write),
    .host_grant (host_grant),
    .fill_req   (fill_req),
    .fill_grant (fill_grant),
    .scrub_req  (scrub_req),
    .scrub_grant(scrub_grant),
    .writeback  (writeback),
    .ready      (ready),
    .ram_en     (ram_en),
    .ram_we     (ram_we),
    .ram_addr   (ram_addr),
    .check_addr (check_addr),
    .locked     (locked),
    .rotate_mask(rotate_mask)
);
