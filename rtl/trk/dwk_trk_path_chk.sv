// =============================================================================
// dwk_trk_path_chk.sv : bound assertions for dwk_trk_path
// =============================================================================

module dwk_trk_path_chk
  import dwk_trk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   div_start,
    input logic                   div_busy,
    input logic                   filter_busy,
    input logic                   port_capture,
    input logic                   ram_capture,
    input logic [LOOP_WORD_W-1:0] ram_read_word,
    input logic                   preload,
    input logic                   mult_out_valid,
    input logic                   mult_in_valid,
    input logic [  MUL_TAG_W-1:0] mult_in_tag,
    input logic                   filter_sum,
    input logic                   filter_words,
    input logic                   update_begin,
    input logic                   runs_finished
);

  // Longest busy stretches, as the service proof takes them
  localparam int DIV_LIMIT = 86;
  localparam int FILTER_LIMIT = 32;

  logic coefficient_read;
  int unsigned div_stretch;
  int unsigned filter_stretch;

  always_ff @(posedge clk) begin
    if (!rst_n || !div_busy) begin
      div_stretch <= 0;
    end else begin
      div_stretch <= div_stretch + 1;
    end
    if (!rst_n || !filter_busy) begin
      filter_stretch <= 0;
    end else begin
      filter_stretch <= filter_stretch + 1;
    end
  end

  a_divider_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) div_stretch < DIV_LIMIT)
  else $error("divider busy for more than %0d cycles", DIV_LIMIT);

  a_filter_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) filter_stretch < FILTER_LIMIT)
  else $error("filter sums busy for more than %0d cycles", FILTER_LIMIT);

  assign coefficient_read = ram_capture && ram_read_word >= W_PLL1 && ram_read_word <= W_DLL2;

  a_divider_free :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy)
  else $error("divider started while busy");

  a_one_product_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_capture && coefficient_read))
  else $error("squares and filter terms sent to the multiplier together");

  a_preload_before_products :
  assert property (@(posedge clk) disable iff (!rst_n) preload |-> !mult_out_valid)
  else $error("filter state loaded while a product arrives");

  a_product_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mult_in_valid |-> (mult_in_tag >= MUL_TAG_W'(W_PLL1) && mult_in_tag <= MUL_TAG_W'(W_DLL2)) ||
          mult_in_tag == MUL_SQUARE_I || mult_in_tag == MUL_SQUARE_Q)
  else $error("product with tag %0d", mult_in_tag);

  a_filter_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_sum || filter_words |-> !mult_out_valid && !ram_capture)
  else $error("filter step while a product or a word arrives");

  a_runs_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) update_begin |=> !runs_finished)
  else $error("CORDIC runs of an earlier update counted");

endmodule
