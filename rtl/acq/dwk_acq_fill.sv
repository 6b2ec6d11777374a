// =============================================================================
// dwk_acq_fill.sv : replica buffer fill from generator or code SRAM
// =============================================================================

module dwk_acq_fill
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      abort,
    input  logic                      memory,
    input  logic [        CHIP_W-1:0] length,
    input  logic [               3:0] stages,
    input  logic [    STAGES_MAX-1:0] taps1,
    input  logic [    STAGES_MAX-1:0] taps2,
    input  logic [    STAGES_MAX-1:0] init1,
    input  logic [    STAGES_MAX-1:0] init2,
    input  logic [   CODE_BASE_W-1:0] base,
    output logic                      ready,
    output logic                      done,
    output logic                      ram_en,
    output logic [REPLICA_ADDR_W-1:0] ram_addr,
    output logic [REPLICA_WORD_W-1:0] ram_wdata,
    output logic                      code_req,
    output logic [   CODE_ADDR_W-1:0] code_addr,
    input  logic                      code_grant,
    input  logic                      code_valid,
    input  logic [   CODE_WORD_W-1:0] code_data
);

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_GOLD,
    FILL_MEMORY,
    FILL_FLUSH
  } fill_state_e;

  fill_state_e                      state;
  logic                             load;
  logic                             chip;
  logic                             last;
  logic        [    CHIP_BIT_W-1:0] chip_bit;
  logic        [REPLICA_WORD_W-1:0] gathered;
  logic        [REPLICA_WORD_W-1:0] gold_word;
  logic        [REPLICA_ADDR_W-1:0] gold_addr;
  logic                             gold_write;
  logic        [  REPLICA_ADDR_W:0] words;
  logic        [  REPLICA_ADDR_W:0] issued;
  logic        [  REPLICA_ADDR_W:0] received;
  logic                             held;
  logic                             memory_write;
  logic        [          CHIP_W:0] word_count;
  logic                             unused_count;

  assign load = start && !memory;

  // ===========================================================================
  // Gold generator
  // ===========================================================================
  dwk_code_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load),
      .advance(state == FILL_GOLD),
      .stages (stages),
      .length (length),
      .taps1  (taps1),
      .init1  (init1),
      .taps2  (taps2),
      .init2  (init2),
      .chip   (chip),
      .last   (last)
  );

  always_comb begin
    gold_word           = gathered;
    gold_word[chip_bit] = chip;
  end

  assign gold_write = state == FILL_GOLD && (last || chip_bit == '1);

  always_ff @(posedge clk) begin
    if (state == FILL_GOLD) begin
      gathered[chip_bit] <= chip;
    end
  end

  // ===========================================================================
  // Memory code reads
  // ===========================================================================

  // A request stays up until granted, also after an abort, and every granted
  // read is received before the unit is ready again.
  assign code_req = (state == FILL_MEMORY && issued != words) || (state == FILL_FLUSH && held);
  assign code_addr = base + CODE_ADDR_W'(issued);
  assign memory_write = state == FILL_MEMORY && code_valid;
  assign word_count = {1'b0, length} + (CHIP_W + 1)'(REPLICA_WORD_W - 1);
  assign unused_count = ^word_count[CHIP_BIT_W-1:0];

  // ===========================================================================
  // Control
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= FILL_IDLE;
      chip_bit  <= '0;
      gold_addr <= '0;
      words     <= '0;
      issued    <= '0;
      received  <= '0;
      held      <= 1'b0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      held <= code_req && !code_grant;
      if (code_req && code_grant) begin
        issued <= issued + 1'b1;
      end
      if (code_valid && state inside {FILL_MEMORY, FILL_FLUSH}) begin
        received <= received + 1'b1;
      end

      case (state)
        FILL_IDLE: begin
          if (start) begin
            state     <= memory ? FILL_MEMORY : FILL_GOLD;
            chip_bit  <= '0;
            gold_addr <= '0;
            words     <= word_count[CHIP_W:CHIP_BIT_W];
            issued    <= '0;
            received  <= '0;
          end
        end
        FILL_GOLD: begin
          chip_bit <= chip_bit + 1'b1;
          if (gold_write) begin
            gold_addr <= gold_addr + 1'b1;
          end
          if (abort) begin
            state <= FILL_IDLE;
          end else if (last) begin
            state <= FILL_IDLE;
            done  <= 1'b1;
          end
        end
        FILL_MEMORY: begin
          if (abort) begin
            state <= FILL_FLUSH;
          end else if (code_valid && received + 1'b1 == words) begin
            state <= FILL_IDLE;
            done  <= 1'b1;
          end
        end
        FILL_FLUSH: begin
          if (!held && issued == received + (REPLICA_ADDR_W + 1)'(code_valid)) begin
            state <= FILL_IDLE;
          end
        end
        default: state <= FILL_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Replica buffer writes
  // ===========================================================================
  assign ready     = state == FILL_IDLE;
  assign ram_en    = gold_write || memory_write;
  assign ram_addr  = gold_write ? gold_addr : received[REPLICA_ADDR_W-1:0];
  assign ram_wdata = gold_write ? gold_word : code_data;

endmodule
