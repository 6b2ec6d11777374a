// =============================================================================
// dwk_code_window.sv : generator, secondary code and chip window
// =============================================================================

module dwk_code_window
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int WINDOW = 5
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   arm,
    input  logic                   active,
    input  logic                   tick,
    input  logic                   step,
    input  logic                   memory,
    input  logic [CODE_BASE_W-1:0] base,
    input  logic [            3:0] stages,
    input  logic [     CHIP_W-1:0] length,
    input  logic [ STAGES_MAX-1:0] taps1,
    input  logic [ STAGES_MAX-1:0] init1,
    input  logic [ STAGES_MAX-1:0] taps2,
    input  logic [ STAGES_MAX-1:0] init2,
    input  logic [      SEC_W-1:0] sec_length,
    input  logic [      SEC_W-1:0] sec_start,
    input  logic [    SEC_MAX-1:0] sec_bits,
    output logic [     WINDOW-1:0] window_chip,
    output logic [     WINDOW-1:0] window_valid,
    output logic [     CHIP_W-1:0] prompt_index,
    output logic                   epoch,
    output logic                   fetch_req_next,
    output logic [CODE_ADDR_W-1:0] fetch_addr,
    input  logic                   fetch_grant,
    input  logic                   fetch_valid,
    input  logic [CODE_WORD_W-1:0] fetch_data,
    output logic                   underrun
);

  // The generator holds the chip that enters the window next, LEAD chips
  // ahead of the prompt in the middle entry. The prompt index and epoch move
  // at edge k+1, but the window and its generator move one edge later, so the
  // window holds sample t's chips while the taps are read in cycles k+2 to
  // k'+1.
  localparam int LEAD = WINDOW / 2 + 1;
  localparam int FILL_W = $clog2(LEAD + 1);
  localparam logic [FILL_W-1:0] FILL_CHIPS = FILL_W'(LEAD);
  localparam int SEC_SPAN = 2 ** SEC_W;

  if (WINDOW % 2 != 1) begin : g_window_check
    $error("dwk_code_window needs an odd window");
  end

  logic [  FILL_W-1:0] fill_count;
  logic                fill;
  logic                window_step;
  logic                shift;
  logic                gen_chip;
  logic                gen_last;
  logic                gold_chip;
  logic                gold_last;
  logic                memory_chip;
  logic                memory_last;
  logic                memory_ready;
  logic                source_ready;
  logic [   SEC_W-1:0] sec_index;
  logic [SEC_SPAN-1:0] sec_table;
  logic                sec_bit;
  logic                prompt_last;

  // Generator
  // A memory code fills the window only once its first word has arrived
  assign fill  = (fill_count != '0);
  assign shift = fill && source_ready || window_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_step <= 1'b0;
    end else begin
      window_step <= step && !arm;
    end
  end

  dwk_code_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (arm),
      .advance(shift && !memory),
      .stages (stages),
      .length (length),
      .taps1  (taps1),
      .init1  (init1),
      .taps2  (taps2),
      .init2  (init2),
      .chip   (gold_chip),
      .last   (gold_last)
  );

  dwk_code_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (arm),
      .active        (active && memory),
      .advance       (shift && memory),
      .base          (base),
      .length        (length),
      .chip          (memory_chip),
      .last          (memory_last),
      .ready         (memory_ready),
      .fetch_req_next(fetch_req_next),
      .fetch_addr    (fetch_addr),
      .fetch_grant   (fetch_grant),
      .fetch_valid   (fetch_valid),
      .fetch_data    (fetch_data),
      .underrun      (underrun)
  );

  assign gen_chip     = memory ? memory_chip : gold_chip;
  assign gen_last     = memory ? memory_last : gold_last;
  assign source_ready = !memory || memory_ready;

  // Secondary code
  // The table is widened to the full index range, so an index at or above
  // SEC_MAX reads zero instead of running off the staged bits.
  assign sec_table    = SEC_SPAN'(sec_bits);
  assign sec_bit      = (sec_length != '0) && sec_table[sec_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_index <= '0;
    end else if (arm) begin
      sec_index <= sec_start;
    end else if (shift && gen_last && sec_length != '0) begin
      sec_index <= (sec_index == sec_length - 1'b1) ? '0 : sec_index + 1'b1;
    end
  end

  // Window fill after arm
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (arm) begin
      fill_count <= FILL_CHIPS;
    end else if (fill && source_ready) begin
      fill_count <= fill_count - 1'b1;
    end
  end

  // Window, oldest chip in entry 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_chip  <= '0;
      window_valid <= '0;
    end else if (arm) begin
      window_chip  <= '0;
      window_valid <= '0;
    end else if (shift) begin
      window_chip  <= WINDOW'({gen_chip ^ sec_bit, window_chip} >> 1);
      window_valid <= WINDOW'({1'b1, window_valid} >> 1);
    end
  end

  // Prompt chip index and epoch flag
  assign prompt_last = (prompt_index == length - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prompt_index <= '0;
      epoch        <= 1'b0;
    end else if (arm) begin
      prompt_index <= '0;
      epoch        <= 1'b0;
    end else begin
      if (step) begin
        prompt_index <= prompt_last ? '0 : prompt_index + 1'b1;
      end

      if (tick) begin
        epoch <= step && prompt_last;
      end
    end
  end

endmodule
