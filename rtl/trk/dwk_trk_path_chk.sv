// =============================================================================
// dwk_trk_path_chk.sv : bound assertions for dwk_trk_path
// =============================================================================

module dwk_trk_path_chk
  import dwk_trk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cordic_start,
    input logic                   cordic_busy,
    input logic                   cordic_done,
    input logic                   div_start,
    input logic                   div_busy,
    input logic                   div_done,
    input logic                   mult_busy,
    input logic [  MUL_TAG_W-1:0] mult_out_tag,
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

  `include "dwk_check_start.svh"

  // Longest busy stretches
  localparam int DIV_LIMIT = 86;
  localparam int FILTER_LIMIT = 32;

  // Engine latencies, as the latency proof shows them
  localparam int CORDIC_CYCLES = 83;
  localparam int DIV_CYCLES = 85;
  localparam int MULT_STAGES = 7;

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
  assert property (@(posedge clk) disable iff (!checking) div_stretch < DIV_LIMIT)
  else $error("divider busy for more than %0d cycles", DIV_LIMIT);

  a_filter_stretch :
  assert property (@(posedge clk) disable iff (!checking) filter_stretch < FILTER_LIMIT)
  else $error("filter sums busy for more than %0d cycles", FILTER_LIMIT);

  assign coefficient_read = ram_capture && ram_read_word >= W_PLL1 && ram_read_word <= W_DLL2;

  a_divider_free :
  assert property (@(posedge clk) disable iff (!checking) div_start |-> !div_busy)
  else $error("divider started while busy");

  a_one_product_source :
  assert property (@(posedge clk) disable iff (!checking) !(port_capture && coefficient_read))
  else $error("squares and filter terms sent to the multiplier together");

  a_preload_before_products :
  assert property (@(posedge clk) disable iff (!checking) preload |-> !mult_out_valid)
  else $error("filter state loaded while a product arrives");

  a_product_tag :
  assert property (@(posedge clk) disable iff (!checking)
      mult_in_valid |-> (mult_in_tag >= MUL_TAG_W'(W_PLL1) && mult_in_tag <= MUL_TAG_W'(W_DLL2)) ||
          mult_in_tag == MUL_SQUARE_I || mult_in_tag == MUL_SQUARE_Q)
  else $error("product with tag %0d", mult_in_tag);

  a_filter_quiet :
  assert property (@(posedge clk) disable iff (!checking)
      filter_sum || filter_words |-> !mult_out_valid && !ram_capture)
  else $error("filter step while a product or a word arrives");

  a_runs_cleared :
  assert property (@(posedge clk) disable iff (!checking) update_begin |=> !runs_finished)
  else $error("CORDIC runs of an earlier update counted");

  // ===========================================================================
  // Engine latencies
  // ===========================================================================
  // A start loads the cycles left, and done follows the last busy cycle. A
  // CORDIC start drops a done that would fall in the same cycle, a divider
  // start does not. A product leaves seven cycles after it enters.
  int unsigned cordic_left;
  int unsigned div_left;
  logic cordic_finish;
  logic div_finish;
  logic [MULT_STAGES-1:0] mult_valid;
  logic [MUL_TAG_W-1:0] mult_tag[MULT_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_left   <= 0;
      cordic_finish <= 1'b0;
      div_left      <= 0;
      div_finish    <= 1'b0;
      mult_valid    <= '0;
    end else begin
      cordic_finish <= cordic_left == 1 && !cordic_start;
      if (cordic_start) begin
        cordic_left <= CORDIC_CYCLES;
      end else if (cordic_left != 0) begin
        cordic_left <= cordic_left - 1;
      end

      div_finish <= div_left == 1;
      if (div_start) begin
        div_left <= DIV_CYCLES;
      end else if (div_left != 0) begin
        div_left <= div_left - 1;
      end

      mult_valid <= {mult_valid[MULT_STAGES-2:0], mult_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    mult_tag[0] <= mult_in_tag;
    for (int stage = 1; stage < MULT_STAGES; stage++) begin
      mult_tag[stage] <= mult_tag[stage-1];
    end
  end

  a_cordic_busy :
  assert property (@(posedge clk) disable iff (!checking) cordic_busy == (cordic_left != 0))
  else $error("CORDIC busy %0b with %0d cycles left", cordic_busy, cordic_left);

  a_cordic_done :
  assert property (@(posedge clk) disable iff (!checking) cordic_done == cordic_finish)
  else $error("CORDIC done %0b off its latency", cordic_done);

  a_divider_busy :
  assert property (@(posedge clk) disable iff (!checking) div_busy == (div_left != 0))
  else $error("divider busy %0b with %0d cycles left", div_busy, div_left);

  a_divider_done :
  assert property (@(posedge clk) disable iff (!checking) div_done == div_finish)
  else $error("divider done %0b off its latency", div_done);

  a_product_busy :
  assert property (@(posedge clk) disable iff (!checking) mult_busy == (mult_valid != '0))
  else $error("multiplier busy %0b with valid stages %b", mult_busy, mult_valid);

  a_product_latency :
  assert property (@(posedge clk) disable iff (!checking) mult_out_valid == mult_valid[MULT_STAGES-1])
  else $error("product out of its pipeline slot");

  a_product_out_tag :
  assert property (@(posedge clk) disable iff (!checking)
      mult_out_valid |-> mult_out_tag == mult_tag[MULT_STAGES-1])
  else $error("product with tag %0d, expected %0d", mult_out_tag, mult_tag[MULT_STAGES-1]);

endmodule
