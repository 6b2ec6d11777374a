// =============================================================================
// dwk_regs_pkg.sv : register unit decode types and field masks
// =============================================================================

package dwk_regs_pkg;
  import dwk_pkg::*;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  typedef enum logic [3:0] {
    TARGET_NONE          = 4'd0,
    TARGET_GLOBAL        = 4'd1,
    TARGET_STAGE         = 4'd2,
    TARGET_COMMIT        = 4'd3,
    TARGET_COMMIT_STATUS = 4'd4,
    TARGET_BAND          = 4'd5,
    TARGET_LOOP          = 4'd6,
    TARGET_TM            = 4'd7,
    TARGET_ACQ           = 4'd8,
    TARGET_HIST          = 4'd9,
    TARGET_CODE          = 4'd10
  } dwk_regs_target_e;

  typedef struct packed {
    dwk_regs_target_e target;
    logic             band;
  } dwk_regs_decode_t;

  localparam int BAND_SEL_W = 2;
  localparam int STAGE_INDEX_W = 6;
  localparam int BLOCK_W = APB_ADDR_W - 12;

  // ===========================================================================
  // Commit checks (COMMIT_STATUS[23:16])
  // ===========================================================================
  localparam int CHECK_PILOT = 0;
  localparam int CHECK_DATA = 1;
  localparam int CHECK_SPACING = 2;
  localparam int CHECK_EPOCHS = 3;
  localparam int CHECK_RATE = 4;
  localparam int CHECK_INTEGRATION = 5;
  localparam int CHECK_COMMAND = 6;
  localparam int CHECKS = 7;

  // COMMIT and COMMIT_STATUS fields
  localparam int COMMIT_CHANNEL_LSB = 0;
  localparam int COMMIT_MODE_LSB = 8;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_RESULT_LSB = 4;
  localparam int STATUS_CHANNEL_LSB = 8;
  localparam int STATUS_CHECKS_LSB = 16;

  // ===========================================================================
  // Staging field masks
  // ===========================================================================
  // Bits outside the fields are never stored and read as zero.
  localparam logic [31:0] MASK_CODE = 32'h010F_3FFF;
  localparam logic [31:0] MASK_PAIR = 32'h3FFF_3FFF;
  localparam logic [31:0] MASK_BASE = 32'h0000_0FFF;
  localparam logic [31:0] MASK_SEC = 32'h0000_7F7F;
  localparam logic [31:0] MASK_SEC_TOP = 32'h0000_000F;
  localparam logic [31:0] MASK_WEIGHTS = 32'h0FFF_0FFF;
  localparam logic [31:0] MASK_SPACING = 32'h0000_3F1F;
  localparam logic [31:0] MASK_INTEG = 32'h0000_011F;
  localparam logic [31:0] MASK_AID = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_LOOP = 32'hFFFF_FF07;
  localparam logic [31:0] MASK_WORD = 32'hFFFF_FFFF;

  function automatic logic [31:0] stage_mask(input logic [STAGE_INDEX_W-1:0] index);
    logic [7:0] offset;
    offset = {index, 2'b00};
    case (offset)
      STG_P_CODE, STG_D_CODE:                         stage_mask = MASK_CODE;
      STG_P_TAPS, STG_D_TAPS, STG_P_INIT, STG_D_INIT: stage_mask = MASK_PAIR;
      STG_P_BASE, STG_D_BASE:                         stage_mask = MASK_BASE;
      STG_P_SEC, STG_D_SEC:                           stage_mask = MASK_SEC;
      STG_P_SEC_BITS + 8'h0C, STG_D_SEC_BITS + 8'h0C: stage_mask = MASK_SEC_TOP;
      STG_WEIGHTS:                                    stage_mask = MASK_WEIGHTS;
      STG_SPACING:                                    stage_mask = MASK_SPACING;
      STG_INTEG:                                      stage_mask = MASK_INTEG;
      STG_AID:                                        stage_mask = MASK_AID;
      STG_LOOP:                                       stage_mask = MASK_LOOP;
      default:                                        stage_mask = MASK_WORD;
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strobes);
    byte_mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
  endfunction

endpackage
