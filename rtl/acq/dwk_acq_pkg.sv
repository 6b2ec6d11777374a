// =============================================================================
// dwk_acq_pkg.sv : acquisition engine widths and records
// =============================================================================

package dwk_acq_pkg;
  import dwk_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int HYP_W = 15;
  localparam int BIN_W = 8;
  localparam int THRESHOLD_W = 16;
  localparam int TAG_W = 16;
  localparam int FREQ_W = 32;
  localparam int WIPE_W = 9;
  localparam int VALUE_W = 10;  // pair sum or difference, |v| <= 270
  localparam int SUM_W = 23;  // |sum| < 2^22 over 16,368 samples
  localparam int LOW_W = 12;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int STEP_W = 2;
  localparam int MAG_W = SUM_W - 1;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int POWER_W = 32;
  localparam int POWER_SHIFT = 12;
  localparam int FLOOR_W = POWER_W + HYP_W;  // sum of a bin's powers

  localparam int SAMPLE_CODE_W = 2 * DEC_CODE_W;
  localparam int LANES = 8;
  localparam int SNAP_WORDS = 2048;
  localparam int SNAP_ADDR_W = 11;
  localparam int SNAP_WORD_W = LANES * SAMPLE_CODE_W;
  localparam int SNAP_COUNT_W = 14;
  localparam int REPLICA_WORDS = 256;
  localparam int REPLICA_ADDR_W = 8;
  localparam int REPLICA_WORD_W = 64;
  localparam int CHIP_BIT_W = 6;

  localparam int GROUP_SIZE = 8;
  localparam int LIST_SIZE = 6;

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct packed {
    logic [CHIP_W-1:0]      length;
    logic [3:0]             stages;
    logic                   memory;
    logic [STAGES_MAX-1:0]  taps1;
    logic [STAGES_MAX-1:0]  taps2;
    logic [STAGES_MAX-1:0]  init1;
    logic [STAGES_MAX-1:0]  init2;
    logic [CODE_BASE_W-1:0] base;
    logic                   band;
    logic                   boc;
    logic                   reuse;
    logic [DEC_SHIFT_W-1:0] shift;
    logic [FREQ_W-1:0]      doppler;
    logic [FREQ_W-1:0]      step;
    logic [BIN_W-1:0]       bin_count;
    logic [HYP_W-1:0]       first;
    logic [HYP_W-1:0]       count;
    logic [THRESHOLD_W-1:0] threshold;
    logic [TAG_W-1:0]       tag;
  } acq_job_t;

  typedef struct packed {
    logic               detected;
    logic               aborted;
    logic               band;
    logic               boc;
    logic [TAG_W-1:0]   tag;
    logic [POWER_W-1:0] main;
    logic [POWER_W-1:0] second;
    logic [HYP_W-1:0]   hyp;
    logic               quarter;
    logic [BIN_W-1:0]   bin;
    logic [HYP_W-1:0]   second_hyp;
    logic [TIME_W-1:0]  t0;
  } acq_result_t;

  // Correlator sum kept in two halves, with the carry into the high half
  // (-1, 0 or +1) applied at the next update. The sum is
  // (high + step) * 2^12 + low.
  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic [HIGH_W-1:0] high;
    logic [LOW_W-1:0]  low;
  } acq_sum_t;

  // Sums of one correlator as they leave the array
  typedef struct packed {
    logic     split;
    acq_sum_t first_cos_q;
    acq_sum_t first_cos_i;
    acq_sum_t first_sin_q;
    acq_sum_t first_sin_i;
    acq_sum_t cos_q;
    acq_sum_t sin_q;
    acq_sum_t cos_i;
    acq_sum_t sin_i;
  } acq_sums_t;

  // Hypothesis tag of a drained correlator
  typedef struct packed {
    logic             valid;
    logic             bin_first;
    logic             bin_last;
    logic             job_last;
    logic [HYP_W-1:0] hyp;
    logic [BIN_W-1:0] bin;
  } acq_tag_t;

  // Array operation of one cycle
  typedef struct packed {
    logic drain;  // drain one correlator and load one replica half chip
    logic accumulate;  // one sample of the stream
    logic odd;  // odd sample, cosine phase
    logic mark_enable;  // the code wrap may split the sums
    logic parity;  // half of the chip held by even correlators
    logic line_chip;
    logic line_mark;
  } acq_op_t;

endpackage
