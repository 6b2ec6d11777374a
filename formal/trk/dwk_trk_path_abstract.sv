// =============================================================================
// dwk_trk_path_abstract.sv : loop datapath reduced to its busy timing
// =============================================================================

// Stands in for dwk_trk_path in the service proof. Every data output is left
// undriven, and the proof script turns undriven nets into free inputs. The
// busy outputs keep the iteration counts of the real units as upper limits.
module dwk_trk_path
  import dwk_pkg::*;
  import dwk_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequence
    input  logic         update_begin,
    input  logic         cordic_start,
    input  dwk_trk_run_e run,
    input  logic         filter_sum,
    input  logic         filter_words,
    input  logic         jump_step,
    output logic         runs_finished,
    output logic         cordic_busy,
    output logic         div_busy,
    output logic         filter_busy,

    // Dump words
    input logic                 port_capture,
    input dwk_trk_port_e        port_tag,
    input logic          [31:0] rd_data,

    // Loop RAM
    input  logic                   ram_capture,
    input  logic [LOOP_WORD_W-1:0] ram_read_word,
    input  logic [           31:0] ram_rdata,
    input  logic [LOOP_WORD_W-1:0] store_word,
    input  logic [   CYCLES_W-1:0] service_cycles,
    output logic [           31:0] store_data,

    // Modes and checks
    output logic carrier_open,
    output logic code_open,
    output logic costas,
    output logic seq_changed,
    output logic seq_served,

    // Results
    output logic signed [31:0] carrier_word,
    output logic signed [31:0] code_word,
    output logic               jump,
    output logic               jump_late,
    input  logic               carrier_lock,
    input  logic               code_lock,
    output logic               carrier_lock_next,
    output logic               code_lock_next
);

  localparam int CORDIC_CYCLES = 83;
  localparam int DIV_CYCLES = 86;
  localparam int FILTER_CYCLES = 32;
  localparam int FINISH_CYCLES = 95;
  localparam int COUNT_W = 7;

  // ===========================================================================
  // Free choices
  // ===========================================================================
  logic free_div;
  logic free_filter;
  logic free_finished;
  logic free_costas;

  // ===========================================================================
  // Busy timing
  // ===========================================================================
  // The CORDIC runs exactly CORDIC_CYCLES, three for the fold and four an
  // iteration. The divider and the filter sums may be busy in any pattern,
  // never longer at a stretch than the limits that dwk_trk_path_chk asserts
  // in simulation, and the filter sums only after a word, a product step or
  // a filter step has armed them. The runs may finish late, never more than
  // FINISH_CYCLES after a start, and stay finished until the next start.
  logic [COUNT_W-1:0] cordic_left;
  logic [COUNT_W-1:0] div_stretch;
  logic [COUNT_W-1:0] filter_stretch;
  logic [COUNT_W-1:0] finish_stretch;
  logic filter_armed;
  logic finished;
  logic costas_mode;

  assign cordic_busy   = cordic_left != '0;
  assign div_busy      = free_div && div_stretch < COUNT_W'(DIV_CYCLES);
  assign filter_busy   = filter_armed && free_filter && filter_stretch < COUNT_W'(FILTER_CYCLES);
  assign runs_finished = finished;
  assign costas        = costas_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_left    <= '0;
      div_stretch    <= '0;
      filter_stretch <= '0;
      finish_stretch <= '0;
      filter_armed   <= 1'b0;
      finished       <= 1'b0;
      costas_mode    <= 1'b0;
    end else begin
      if (cordic_start) begin
        cordic_left <= COUNT_W'(CORDIC_CYCLES);
      end else if (cordic_busy) begin
        cordic_left <= cordic_left - 1'b1;
      end
      div_stretch    <= div_busy ? div_stretch + 1'b1 : '0;
      filter_stretch <= filter_busy ? filter_stretch + 1'b1 : '0;
      filter_armed   <= filter_busy || filter_sum || filter_words || ram_capture || port_capture;
      if (update_begin || cordic_start) begin
        finished       <= 1'b0;
        finish_stretch <= '0;
      end else if (!finished) begin
        finished       <= free_finished || finish_stretch >= COUNT_W'(FINISH_CYCLES);
        finish_stretch <= finish_stretch + 1'b1;
      end
      // The mode holds for a whole update
      if (update_begin) begin
        costas_mode <= free_costas;
      end
    end
  end

endmodule
