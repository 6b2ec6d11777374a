// =============================================================================
// dwk_pkg.sv : shared widths, types and register map
// =============================================================================

package dwk_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int MAX_BANDS = 2;
  localparam int CHANNELS = 12;
  localparam int CHANNEL_W = 4;
  localparam int TIME_W = 64;
  localparam int PHASE_W = 4;
  localparam int SAMPLE_W = 5;  // odd level -15..+15
  localparam int APB_ADDR_W = 20;
  localparam int APB_DATA_W = 32;

  localparam int CHIP_W = 14;
  localparam int FRAC_W = 32;
  localparam int STAGES_MIN = 10;
  localparam int STAGES_MAX = 14;
  localparam int CODE_LEN_MAX = 16383;
  localparam int SEC_MAX = 100;
  localparam int SEC_W = 7;
  localparam int CODE_BASE_W = 12;
  localparam int CODE_ADDR_W = 12;
  localparam int CODE_WORDS = 4096;
  localparam int CODE_WORD_W = 64;
  localparam int CODE_CHECK_W = 8;
  localparam int CODE_MEMORY_MAX = 10230;
  localparam int DEC_CODE_W = 4;
  localparam int DEC_SHIFT_W = 4;
  localparam int ACQ_CORRELATORS = 256;
  localparam int ACQ_SNAPSHOT = 16368;
  localparam int ACQ_JOBS = 4;
  localparam int ACQ_RESULTS = 4;
  localparam int WEIGHT_W = 4;
  localparam int SPACING_E_W = 5;
  localparam int SPACING_V_W = 6;
  localparam int EPOCHS_W = 5;
  localparam int EPOCHS_MAX = 20;
  localparam int SLEW_W = 24;  // 1/256 chip
  localparam int AID_W = 24;
  localparam int AID_SHIFT = 28;
  localparam int ACC_W = 38;
  localparam int DUMP_LSB = 6;  // dump word is ACC >>> 6
  localparam int CARRIER_INDEX_W = 10;
  localparam int SEQ_W = 16;
  localparam int REPLICA_W = 6;  // |r| <= 24

  // Correlator taps: pilot VE, E, P, L, VL and data P
  localparam int TAPS = 6;
  localparam int TAP_VE = 0;
  localparam int TAP_E = 1;
  localparam int TAP_P = 2;
  localparam int TAP_L = 3;
  localparam int TAP_VL = 4;
  localparam int TAP_DP = 5;

  // Integration limits with the 32-sample tolerance of the commit check
  localparam longint unsigned INTEG_MIN_SAMPLES = 64'd30658;
  localparam longint unsigned INTEG_MAX_SAMPLES = 64'd613832;
  localparam logic [31:0] RATE_LIMIT = 32'he000_0000;  // 7/8 chip per sample

  // Late margins of time commands, in samples
  localparam int START_MARGIN = 16;
  localparam int EPOCH_MARGIN = 128;
  localparam int EPOCH_PERIOD_MIN = 128;
  localparam int PPS_MARGIN = 2;

  // Whether a sample count lies below the count plus a margin of less than
  // 256, as a 65-bit compare and without forming the sum. The carry into
  // each byte only selects between the compares with the byte and the byte
  // plus one, which keeps the late checks of time commands short.
  function automatic logic below_margin(input logic [TIME_W-1:0] value,
                                        input logic [TIME_W-1:0] count, input logic [7:0] margin);
    logic [8:0] low_limit;
    logic [7:0] step_mask;
    logic       carry;
    logic       byte_less;
    logic       byte_equal;
    low_limit    = {1'b0, count[7:0]} + {1'b0, margin};
    carry        = low_limit[8];
    below_margin = value[7:0] < low_limit[7:0];
    for (int index = 1; index < TIME_W / 8; index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        step_mask[bit_index] = &(count[index*8+:8] | ~(8'hFF >> (8 - bit_index)));
      end
      if (carry) begin
        byte_less  = value[index*8+:8] <= count[index*8+:8] && count[index*8+:8] != 8'hFF;
        byte_equal = (value[index*8+:8] ^ count[index*8+:8]) == step_mask;
      end else begin
        byte_less  = value[index*8+:8] < count[index*8+:8];
        byte_equal = value[index*8+:8] == count[index*8+:8];
      end
      below_margin = byte_less || byte_equal && below_margin;
      carry        = carry && count[index*8+:8] == 8'hFF;
    end
    below_margin = below_margin || carry;
  endfunction

  // ===========================================================================
  // Channel configuration
  // ===========================================================================
  typedef enum logic [1:0] {
    CH_IDLE  = 2'd0,
    CH_ARMED = 2'd1,
    CH_RUN   = 2'd2
  } dwk_chan_state_e;

  typedef enum logic [1:0] {
    COMMIT_UPDATE = 2'd0,
    COMMIT_START  = 2'd1,
    COMMIT_STOP   = 2'd2
  } dwk_commit_mode_e;

  typedef enum logic [1:0] {
    RESULT_APPLIED    = 2'd0,
    RESULT_INVALID    = 2'd1,
    RESULT_START_LATE = 2'd2,
    RESULT_NOT_READY  = 2'd3
  } dwk_commit_result_e;

  typedef struct packed {
    logic                   memory;
    logic [3:0]             stages;
    logic [CHIP_W-1:0]      length;
    logic [STAGES_MAX-1:0]  taps1;
    logic [STAGES_MAX-1:0]  taps2;
    logic [STAGES_MAX-1:0]  init1;
    logic [STAGES_MAX-1:0]  init2;
    logic [CODE_BASE_W-1:0] base;
    logic [SEC_W-1:0]       sec_length;
    logic [SEC_W-1:0]       sec_start;
    logic [SEC_MAX-1:0]     sec_bits;
  } dwk_gen_cfg_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] w0;
    logic signed [WEIGHT_W-1:0] w1;
    logic signed [WEIGHT_W-1:0] w6;
  } dwk_weights_t;

  typedef struct packed {
    logic               carrier_open;
    logic               code_open;
    logic               costas;
    logic [3:0]         lock_shift;
    logic [3:0]         pll_scale;
    logic [3:0]         fll_scale;
    logic [3:0]         dll_scale;
    logic [7:0]         jump_count;
    logic signed [31:0] pll1;
    logic signed [31:0] pll2;
    logic signed [31:0] pll3;
    logic signed [31:0] fll1;
    logic signed [31:0] fll2;
    logic signed [31:0] dll1;
    logic signed [31:0] dll2;
    logic signed [31:0] carrier_lock_on;
    logic signed [31:0] carrier_lock_off;
    logic [31:0]        code_lock_on;
    logic [31:0]        code_lock_off;
  } dwk_loop_cfg_t;

  typedef struct packed {
    dwk_gen_cfg_t            pilot;
    dwk_gen_cfg_t            data;
    dwk_weights_t            pilot_weights;
    dwk_weights_t            data_weights;
    logic [SPACING_E_W-1:0]  early_spacing;
    logic [SPACING_V_W-1:0]  very_early_spacing;
    logic [EPOCHS_W-1:0]     epochs;
    logic                    ref_data;
    logic [31:0]             base_rate;
    logic signed [AID_W-1:0] aid_scale;
    logic signed [31:0]      init_carrier;
    logic [31:0]             init_phase;
    logic [31:0]             init_code_frac;
    logic [TIME_W-1:0]       start_time;
    dwk_loop_cfg_t           loop;
  } dwk_chan_cfg_t;

  // ===========================================================================
  // Dump window words (channel dump base + 4 * index)
  // ===========================================================================
  localparam int DUMP_STATUS = 0;
  localparam int DUMP_VE_I = 1;
  localparam int DUMP_VE_Q = 2;
  localparam int DUMP_E_I = 3;
  localparam int DUMP_E_Q = 4;
  localparam int DUMP_P_I = 5;
  localparam int DUMP_P_Q = 6;
  localparam int DUMP_L_I = 7;
  localparam int DUMP_L_Q = 8;
  localparam int DUMP_VL_I = 9;
  localparam int DUMP_VL_Q = 10;
  localparam int DUMP_DP_I = 11;
  localparam int DUMP_DP_Q = 12;
  localparam int DUMP_T_LO = 13;
  localparam int DUMP_T_HI = 14;
  localparam int DUMP_CARRIER = 15;
  localparam int DUMP_CODE = 16;
  localparam int DUMP_WORDS = 17;
  localparam int DUMP_WORD_W = 5;

  // Dump status word fields
  localparam int DST_SEQ_LSB = 0;  // [15:0]
  localparam int DST_EPOCHS_LSB = 16;  // [20:16]
  localparam int DST_FIRST = 24;
  localparam int DST_LAST = 25;
  localparam int DST_SAT = 26;
  localparam int DST_SLEW = 27;
  localparam int DST_REF_DATA = 28;

  // ===========================================================================
  // Measurement latch and record words
  // ===========================================================================
  localparam int LATCH_STATUS = 0;
  localparam int LATCH_CODE = 1;
  localparam int LATCH_FRAC = 2;
  localparam int LATCH_CYCLES = 3;
  localparam int LATCH_PHASE = 4;
  localparam int LATCH_WORDS = 5;
  localparam int LATCH_WORD_W = 3;
  localparam int HEADER_WORDS = 3;
  localparam logic [7:0] HEADER_MARK = 8'hE5;

  // ===========================================================================
  // Register map (byte addresses)
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_GLOBAL = 20'h0_0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_TM = 20'h0_1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACQ = 20'h0_2000;
  localparam logic [APB_ADDR_W-1:0] ADDR_FE = 20'h0_3000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CODE_CTRL = 20'h0_4000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BAND = 20'h1_0000;  // + band * BAND_STRIDE
  localparam logic [APB_ADDR_W-1:0] BAND_STRIDE = 20'h0_4000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CODE_RAM = 20'h4_0000;  // + band * CODE_RAM_STRIDE
  localparam logic [APB_ADDR_W-1:0] CODE_RAM_STRIDE = 20'h0_8000;

  // Global registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_TIME_LO = 12'h008;
  localparam logic [11:0] REG_TIME_HI = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_DUMP_READY = 12'h030;  // + 4 * band
  localparam logic [11:0] REG_LOCK_LOSS = 12'h040;  // + 4 * band
  localparam logic [31:0] ID_VALUE = 32'h4457_4B47;

  // Band registers (offset within the band block)
  localparam logic [13:0] BAND_STAGE = 14'h0000;  // staging, 0x000-0x0FF
  localparam logic [13:0] BAND_COMMIT = 14'h0100;
  localparam logic [13:0] BAND_COMMIT_ST = 14'h0104;
  localparam logic [13:0] BAND_CHANNEL = 14'h0800;  // + 0x40 * channel
  localparam logic [13:0] BAND_DUMP = 14'h1000;  // + 0x80 * channel
  localparam int CHANNEL_STRIDE = 'h40;
  localparam int DUMP_STRIDE = 'h80;

  // Staging word offsets (bytes)
  localparam logic [7:0] STG_P_CODE = 8'h00;
  localparam logic [7:0] STG_P_TAPS = 8'h04;
  localparam logic [7:0] STG_P_INIT = 8'h08;
  localparam logic [7:0] STG_P_BASE = 8'h0C;
  localparam logic [7:0] STG_P_SEC = 8'h10;
  localparam logic [7:0] STG_P_SEC_BITS = 8'h14;  // four words
  localparam logic [7:0] STG_D_CODE = 8'h24;
  localparam logic [7:0] STG_D_TAPS = 8'h28;
  localparam logic [7:0] STG_D_INIT = 8'h2C;
  localparam logic [7:0] STG_D_BASE = 8'h30;
  localparam logic [7:0] STG_D_SEC = 8'h34;
  localparam logic [7:0] STG_D_SEC_BITS = 8'h38;  // four words
  localparam logic [7:0] STG_WEIGHTS = 8'h48;
  localparam logic [7:0] STG_SPACING = 8'h4C;
  localparam logic [7:0] STG_INTEG = 8'h50;
  localparam logic [7:0] STG_RATE = 8'h54;
  localparam logic [7:0] STG_AID = 8'h58;
  localparam logic [7:0] STG_CARRIER = 8'h5C;
  localparam logic [7:0] STG_PHASE = 8'h60;
  localparam logic [7:0] STG_CODE_FRAC = 8'h64;
  localparam logic [7:0] STG_START_LO = 8'h68;
  localparam logic [7:0] STG_START_HI = 8'h6C;
  localparam logic [7:0] STG_LOOP = 8'h70;
  localparam logic [7:0] STG_PLL1 = 8'h74;
  localparam logic [7:0] STG_PLL2 = 8'h78;
  localparam logic [7:0] STG_PLL3 = 8'h7C;
  localparam logic [7:0] STG_FLL1 = 8'h80;
  localparam logic [7:0] STG_FLL2 = 8'h84;
  localparam logic [7:0] STG_DLL1 = 8'h88;
  localparam logic [7:0] STG_DLL2 = 8'h8C;
  localparam logic [7:0] STG_CLOCK_ON = 8'h90;
  localparam logic [7:0] STG_CLOCK_OFF = 8'h94;
  localparam logic [7:0] STG_PLOCK_ON = 8'h98;
  localparam logic [7:0] STG_PLOCK_OFF = 8'h9C;
  localparam int STG_WORDS = 40;

  // Channel window word offsets (bytes)
  localparam logic [5:0] CHW_STATUS = 6'h00;
  localparam logic [5:0] CHW_OVR_CARRIER = 6'h04;
  localparam logic [5:0] CHW_OVR_CODE = 6'h08;
  localparam logic [5:0] CHW_SLEW = 6'h0C;
  localparam logic [5:0] CHW_CARRIER = 6'h10;
  localparam logic [5:0] CHW_CODE_RATE = 6'h14;
  localparam logic [5:0] CHW_LOOP_STATUS = 6'h20;  // served by the loop unit
  localparam logic [5:0] CHW_CARRIER_LOCK = 6'h24;
  localparam logic [5:0] CHW_CODE_LOCK = 6'h28;
  localparam logic [5:0] CHW_UPDATES = 6'h2C;

  // dwk_tm registers
  localparam logic [11:0] TM_EPOCH_LO = 12'h000;
  localparam logic [11:0] TM_EPOCH_HI = 12'h004;
  localparam logic [11:0] TM_EPOCH_PERIOD = 12'h008;
  localparam logic [11:0] TM_EPOCH_CTRL = 12'h00C;
  localparam logic [11:0] TM_EPOCH_SEQ = 12'h010;
  localparam logic [11:0] TM_MEAS_DATA = 12'h020;
  localparam logic [11:0] TM_MEAS_LEVEL = 12'h024;
  localparam logic [11:0] TM_MEAS_DROPS = 12'h028;
  localparam logic [11:0] TM_PPS_LO = 12'h040;
  localparam logic [11:0] TM_PPS_HI = 12'h044;
  localparam logic [11:0] TM_PPS_FRAC = 12'h048;
  localparam logic [11:0] TM_PPS_WIDTH = 12'h04C;
  localparam logic [11:0] TM_PPS_CTRL = 12'h050;
  localparam logic [11:0] TM_PPS_RESIDUAL = 12'h054;
  localparam logic [11:0] TM_EVENT_LO = 12'h060;
  localparam logic [11:0] TM_EVENT_HI = 12'h064;
  localparam logic [11:0] TM_EVENT_PHASE = 12'h068;
  localparam logic [11:0] TM_EVENT_LEVEL = 12'h06C;

  // Acquisition registers (offset within the acquisition block)
  localparam logic [11:0] ACQ_STATUS = 12'h000;
  localparam logic [11:0] ACQ_CMD = 12'h004;
  localparam logic [11:0] ACQ_SNAP_T0_LO = 12'h008;
  localparam logic [11:0] ACQ_SNAP_T0_HI = 12'h00C;
  localparam logic [11:0] ACQ_JOB_CODE = 12'h020;
  localparam logic [11:0] ACQ_JOB_TAPS = 12'h024;
  localparam logic [11:0] ACQ_JOB_INIT = 12'h028;
  localparam logic [11:0] ACQ_JOB_BASE = 12'h02C;
  localparam logic [11:0] ACQ_JOB_MODE = 12'h030;
  localparam logic [11:0] ACQ_JOB_DOPPLER = 12'h034;
  localparam logic [11:0] ACQ_JOB_STEP = 12'h038;
  localparam logic [11:0] ACQ_JOB_BINS = 12'h03C;
  localparam logic [11:0] ACQ_JOB_HYP = 12'h040;
  localparam logic [11:0] ACQ_JOB_THRESHOLD = 12'h044;
  localparam logic [11:0] ACQ_JOB_TAG = 12'h048;
  localparam logic [11:0] ACQ_RES_STATUS = 12'h060;
  localparam logic [11:0] ACQ_RES_MAIN = 12'h064;
  localparam logic [11:0] ACQ_RES_SECOND = 12'h068;
  localparam logic [11:0] ACQ_RES_HYP = 12'h06C;
  localparam logic [11:0] ACQ_RES_SECOND_HYP = 12'h070;
  localparam logic [11:0] ACQ_RES_T0_LO = 12'h074;
  localparam logic [11:0] ACQ_RES_T0_HI = 12'h078;

  // Histogram registers (offset within the front-end block)
  localparam logic [11:0] HIST_CTRL = 12'h000;
  localparam logic [11:0] HIST_WINDOW = 12'h004;
  localparam logic [11:0] HIST_STATUS = 12'h008;
  localparam logic [11:0] HIST_COUNT = 12'h040;  // + 0x20 * band + 4 * level
  localparam int HIST_BAND_STRIDE = 'h20;
  localparam int HIST_LEVELS = 8;

  // Code SRAM control registers (offset within the band's 0x100 control window)
  localparam int CODE_CTRL_STRIDE = 'h100;
  localparam logic [7:0] CODE_STATUS = 8'h00;
  localparam logic [7:0] CODE_SCRUB = 8'h04;
  localparam logic [7:0] CODE_SCRUB_ADDR = 8'h08;
  localparam logic [7:0] CODE_ECC_SINGLE = 8'h0C;
  localparam logic [7:0] CODE_ECC_SINGLE_ADDR = 8'h10;
  localparam logic [7:0] CODE_ECC_DOUBLE = 8'h14;
  localparam logic [7:0] CODE_ECC_DOUBLE_ADDR = 8'h18;
  localparam logic [7:0] CODE_UNDERRUN = 8'h1C;
  localparam logic [7:0] CODE_CLEAR = 8'h20;

  // ===========================================================================
  // Interrupt causes (IRQ_STATUS bits)
  // ===========================================================================
  localparam int IRQ_DUMP_READY = 0;
  localparam int IRQ_LOCK_LOSS = 1;
  localparam int IRQ_COMMIT_DONE = 2;
  localparam int IRQ_COMMIT_ERR = 3;
  localparam int IRQ_START_LATE = 4;
  localparam int IRQ_LOOP_OVERRUN = 5;
  localparam int IRQ_STROBE_FAULT = 6;
  localparam int IRQ_STROBE_SKEW = 7;
  localparam int IRQ_EPOCH_LATE = 8;
  localparam int IRQ_MEAS_READY = 9;
  localparam int IRQ_MEAS_OVERFLOW = 10;
  localparam int IRQ_PPS_LATE = 11;
  localparam int IRQ_PPS_FIRED = 12;
  localparam int IRQ_EVENT = 13;
  localparam int IRQ_EVENT_OVERFLOW = 14;
  localparam int IRQ_HIST_READY = 15;
  localparam int IRQ_ACQ_DONE = 16;
  localparam int IRQ_ACQ_QUEUE_FULL = 17;
  localparam int IRQ_ECC_SINGLE = 18;
  localparam int IRQ_ECC_DOUBLE = 19;
  localparam int IRQ_CODE_UNDERRUN = 20;
  localparam int IRQ_W = 21;

endpackage
