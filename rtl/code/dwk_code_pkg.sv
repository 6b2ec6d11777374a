// =============================================================================
// dwk_code_pkg.sv : code SRAM check bits and access sources
// =============================================================================

package dwk_code_pkg;
  import dwk_pkg::*;

  localparam int STORED_W = CODE_WORD_W + CODE_CHECK_W;
  localparam int GENERATOR_W = 5;
  localparam int WORD_INDEX_W = CHIP_W - 6;
  localparam int INTERVAL_W = 24;
  localparam int COUNT_W = 16;

  // Cycles from a read grant to its corrected word
  localparam int FILL_LATENCY = 4;

  // ===========================================================================
  // Hsiao columns
  // ===========================================================================
  // Data bits 0 to 55 take the three-bit values in increasing order, 56 to 63
  // take 0x1F rotated, so every check bit covers 26 data bits.
  localparam logic [CODE_CHECK_W-1:0] CHECK_COLUMNS[CODE_WORD_W] = '{
      8'h07,
      8'h0B,
      8'h0D,
      8'h0E,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1A,
      8'h1C,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2A,
      8'h2C,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4A,
      8'h4C,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62,
      8'h64,
      8'h68,
      8'h70,
      8'h83,
      8'h85,
      8'h86,
      8'h89,
      8'h8A,
      8'h8C,
      8'h91,
      8'h92,
      8'h94,
      8'h98,
      8'hA1,
      8'hA2,
      8'hA4,
      8'hA8,
      8'hB0,
      8'hC1,
      8'hC2,
      8'hC4,
      8'hC8,
      8'hD0,
      8'hE0,
      8'h1F,
      8'h3E,
      8'h7C,
      8'hF8,
      8'hF1,
      8'hE3,
      8'hC7,
      8'h8F
  };

  function automatic logic [CODE_CHECK_W-1:0] check_bits(input logic [CODE_WORD_W-1:0] data);
    check_bits = '0;
    for (int index = 0; index < CODE_WORD_W; index++) begin
      check_bits ^= data[index] ? CHECK_COLUMNS[index] : '0;
    end
  endfunction

  function automatic logic [STORED_W-1:0] encode(input logic [CODE_WORD_W-1:0] data);
    encode = {check_bits(data), data};
  endfunction

  // ===========================================================================
  // Access sources
  // ===========================================================================
  typedef enum logic [1:0] {
    SOURCE_GENERATOR = 2'd0,
    SOURCE_HOST      = 2'd1,
    SOURCE_FILL      = 2'd2,
    SOURCE_SCRUB     = 2'd3
  } dwk_code_source_e;

endpackage
