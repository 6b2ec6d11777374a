// =============================================================================
// dwk_acq_feed.sv : replica half chips for the delay line
// =============================================================================

module dwk_acq_feed
  import dwk_pkg::*;
  import dwk_acq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      seek,
    input  logic [         HYP_W-1:0] seek_half,
    input  logic [        CHIP_W-1:0] length,
    input  logic                      step,
    output logic                      ready,
    output logic                      chip,
    output logic                      mark,
    output logic                      ram_en,
    output logic [REPLICA_ADDR_W-1:0] ram_addr,
    input  logic [REPLICA_WORD_W-1:0] ram_rdata
);

  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_CURRENT,
    FEED_NEXT,
    FEED_READY
  } feed_state_e;

  feed_state_e                      state;
  logic        [        CHIP_W-1:0] last_chip;
  logic        [REPLICA_ADDR_W-1:0] last_word;
  logic        [        CHIP_W-1:0] chip_index;
  logic                             half;
  logic        [REPLICA_ADDR_W-1:0] word_addr;
  logic        [REPLICA_WORD_W-1:0] current;
  logic        [REPLICA_WORD_W-1:0] next;
  logic                             fetching;
  logic                             end_of_chip;
  logic                             wrap;
  logic                             move;
  logic        [REPLICA_ADDR_W-1:0] move_addr;
  logic        [REPLICA_ADDR_W-1:0] after_addr;

  assign last_word   = last_chip[CHIP_W-1:CHIP_BIT_W];
  assign end_of_chip = state == FEED_READY && step && half;
  assign wrap        = chip_index == last_chip;
  assign move        = end_of_chip && (wrap || chip_index[CHIP_BIT_W-1:0] == '1);
  assign move_addr   = wrap ? '0 : word_addr + 1'b1;

  // Word after the one entered, which is word 0 after the last word
  always_comb begin
    if (move) begin
      after_addr = (move_addr == last_word) ? '0 : move_addr + 1'b1;
    end else begin
      after_addr = (word_addr == last_word) ? '0 : word_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  // A word holds at least one chip, two steps, so the word read on entering
  // the current one is always in place before it is needed.
  assign ram_en   = state == FEED_CURRENT || state == FEED_NEXT || move;
  assign ram_addr = (state == FEED_CURRENT) ? word_addr : after_addr;

  always_ff @(posedge clk) begin
    if (state == FEED_NEXT) begin
      current <= ram_rdata;
    end else if (move) begin
      current <= next;
    end
    if (fetching) begin
      next <= ram_rdata;
    end
  end

  // ===========================================================================
  // Position
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FEED_IDLE;
      last_chip  <= '0;
      chip_index <= '0;
      half       <= 1'b0;
      word_addr  <= '0;
      fetching   <= 1'b0;
    end else begin
      fetching <= state == FEED_NEXT || move;
      if (seek) begin
        state      <= FEED_CURRENT;
        last_chip  <= length - 1'b1;
        chip_index <= seek_half[HYP_W-1:1];
        half       <= seek_half[0];
        word_addr  <= seek_half[HYP_W-1:CHIP_BIT_W+1];
      end else begin
        case (state)
          FEED_CURRENT: state <= FEED_NEXT;
          FEED_NEXT:    state <= FEED_READY;
          FEED_READY: begin
            if (step) begin
              half <= !half;
              if (half) begin
                chip_index <= wrap ? '0 : chip_index + 1'b1;
                if (move) begin
                  word_addr <= move_addr;
                end
              end
            end
          end
          default:      state <= FEED_IDLE;
        endcase
      end
    end
  end

  assign ready = state == FEED_READY && !fetching;
  assign chip  = current[chip_index[CHIP_BIT_W-1:0]];
  assign mark  = chip_index == '0 && !half;

endmodule
