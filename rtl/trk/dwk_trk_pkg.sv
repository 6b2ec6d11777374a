// =============================================================================
// dwk_trk_pkg.sv : loop RAM layout and tracking loop formats
// =============================================================================

package dwk_trk_pkg;

  // ===========================================================================
  // Formats
  // ===========================================================================
  localparam int BAND_W = 1;
  localparam int LOOP_WORD_W = 5;  // 32 words per channel
  localparam int RAM_WORDS = 1024;
  localparam int RAM_ADDR_W = 10;
  localparam int STATE_W = 48;  // CF, CR and DF in 2^-16 of an NCO word
  localparam int FILTER_W = 50;  // filter sums before saturation
  localparam int TERM_SHIFT = 24;
  localparam int WORD_SHIFT = 16;
  localparam int ANGLE_W = 24;  // 2^-24 cycle
  localparam int MAG_W = 36;
  localparam int QUOTIENT_W = 17;  // signed, 2^-16
  localparam int SQUARE_W = 63;
  localparam int SHIFT_W = 4;  // LOCK_SHIFT and the loop scales
  localparam int METRIC_W = 34;  // lock filter step before the 32-bit metric
  localparam int POWER_SHIFT = 4;  // code lock input is MAG >> 4
  localparam int DIVISOR_W = 64;
  localparam int CHUNK_W = 16;  // longest carry chain in a cycle
  localparam int PRODUCT_W = 64;
  localparam int JUMP_W = 8;
  localparam int COUNT_W = 16;  // updates served and jumps made
  localparam int CYCLES_W = 16;
  localparam int SLEW_HALF_CHIP = 128;

  // ===========================================================================
  // Loop RAM words of a channel
  // ===========================================================================
  // Words 0 to 11 are copied from the staging registers by a commit. Words
  // 12 to 23 are loop state. The channel window reads words 20 to 23.
  localparam logic [LOOP_WORD_W-1:0] W_LOOP = 5'd0;
  localparam logic [LOOP_WORD_W-1:0] W_PLL1 = 5'd1;
  localparam logic [LOOP_WORD_W-1:0] W_PLL2 = 5'd2;
  localparam logic [LOOP_WORD_W-1:0] W_PLL3 = 5'd3;
  localparam logic [LOOP_WORD_W-1:0] W_FLL1 = 5'd4;
  localparam logic [LOOP_WORD_W-1:0] W_FLL2 = 5'd5;
  localparam logic [LOOP_WORD_W-1:0] W_DLL1 = 5'd6;
  localparam logic [LOOP_WORD_W-1:0] W_DLL2 = 5'd7;
  localparam logic [LOOP_WORD_W-1:0] W_CLOCK_ON = 5'd8;
  localparam logic [LOOP_WORD_W-1:0] W_CLOCK_OFF = 5'd9;
  localparam logic [LOOP_WORD_W-1:0] W_PLOCK_ON = 5'd10;
  localparam logic [LOOP_WORD_W-1:0] W_PLOCK_OFF = 5'd11;
  localparam logic [LOOP_WORD_W-1:0] W_CF_LO = 5'd12;
  localparam logic [LOOP_WORD_W-1:0] W_CF_HI = 5'd13;
  localparam logic [LOOP_WORD_W-1:0] W_CR_LO = 5'd14;
  localparam logic [LOOP_WORD_W-1:0] W_CR_HI = 5'd15;
  localparam logic [LOOP_WORD_W-1:0] W_DF_LO = 5'd16;
  localparam logic [LOOP_WORD_W-1:0] W_DF_HI = 5'd17;
  localparam logic [LOOP_WORD_W-1:0] W_PREV = 5'd18;  // [23:0] angle, [31] valid
  localparam logic [LOOP_WORD_W-1:0] W_LAST_SEQ = 5'd19;  // [15:0] SEQ, [16] valid
  localparam logic [LOOP_WORD_W-1:0] W_LOOP_STATUS = 5'd20;
  localparam logic [LOOP_WORD_W-1:0] W_CARRIER_LOCK = 5'd21;
  localparam logic [LOOP_WORD_W-1:0] W_CODE_LOCK = 5'd22;
  localparam logic [LOOP_WORD_W-1:0] W_UPDATES = 5'd23;
  localparam logic [LOOP_WORD_W-1:0] W_LAST_COEFFICIENT = W_PLOCK_OFF;
  localparam logic [LOOP_WORD_W-1:0] W_LAST_STATE = W_UPDATES;
  localparam logic [LOOP_WORD_W-1:0] W_WINDOW = W_LOOP_STATUS;

  // LOOP word, laid out as the staging register
  localparam int LOOP_CARRIER_OPEN = 0;
  localparam int LOOP_CODE_OPEN = 1;
  localparam int LOOP_COSTAS = 2;
  localparam int LOOP_SHIFT_LSB = 8;  // [11:8]
  localparam int LOOP_DLL_SCALE_LSB = 12;  // [15:12]
  localparam int LOOP_JUMP_LSB = 16;  // [23:16]
  localparam int LOOP_PLL_SCALE_LSB = 24;  // [27:24]
  localparam int LOOP_FLL_SCALE_LSB = 28;  // [31:28]
  localparam int PREV_VALID = 31;
  localparam int LAST_SEQ_VALID = 16;

  // ===========================================================================
  // Multiplier tags
  // ===========================================================================
  // A coefficient product carries the RAM word of its coefficient.
  localparam int MUL_TAG_W = 4;
  localparam logic [MUL_TAG_W-1:0] MUL_SQUARE_I = 4'd14;
  localparam logic [MUL_TAG_W-1:0] MUL_SQUARE_Q = 4'd15;

  // ===========================================================================
  // CORDIC runs of an update, in the order they are made
  // ===========================================================================
  typedef enum logic [2:0] {
    RUN_TRACKED    = 3'd0,
    RUN_PROMPT     = 3'd1,
    RUN_EARLY      = 3'd2,
    RUN_LATE       = 3'd3,
    RUN_VERY_EARLY = 3'd4,
    RUN_VERY_LATE  = 3'd5
  } dwk_trk_run_e;

  // ===========================================================================
  // Dump reads of an update
  // ===========================================================================
  typedef enum logic [2:0] {
    PORT_STATUS_FIRST = 3'd0,
    PORT_STATUS_LAST  = 3'd1,
    PORT_PAIR_I       = 3'd2,
    PORT_PAIR_Q       = 3'd3,
    PORT_TRACKED_I    = 3'd4,
    PORT_TRACKED_Q    = 3'd5,
    PORT_CARRIER      = 3'd6,
    PORT_CODE         = 3'd7
  } dwk_trk_port_e;

endpackage
