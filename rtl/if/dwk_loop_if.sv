// =============================================================================
// dwk_loop_if.sv : service requests, dump reads and NCO writes
// =============================================================================

interface dwk_loop_if #(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = 12
);
  import dwk_pkg::*;

  // Service requests
  logic        [  NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_dump;
  logic        [  NUM_BANDS-1:0][NUM_CHANNELS-1:0] req_commit;

  // Dump read port
  logic        [  NUM_BANDS-1:0]                   rd_req;
  logic        [  CHANNEL_W-1:0]                   rd_channel;
  logic        [DUMP_WORD_W-1:0]                   rd_word;
  logic        [  NUM_BANDS-1:0]                   rd_gnt;
  logic        [  NUM_BANDS-1:0]                   rd_valid;
  logic        [  NUM_BANDS-1:0][            31:0] rd_data;

  // Pending word writes
  logic        [  NUM_BANDS-1:0]                   wr_req;
  logic        [  CHANNEL_W-1:0]                   wr_channel;
  logic                                            wr_carrier_en;
  logic                                            wr_code_en;
  logic                                            wr_slew_en;
  logic signed [           31:0]                   wr_carrier;
  logic signed [           31:0]                   wr_code;
  logic signed [     SLEW_W-1:0]                   wr_slew;
  logic        [  NUM_BANDS-1:0]                   wr_gnt;

  // Lock flags
  logic        [  NUM_BANDS-1:0][NUM_CHANNELS-1:0] carrier_lock;
  logic        [  NUM_BANDS-1:0][NUM_CHANNELS-1:0] code_lock;

  modport corr(
      output req_dump, req_commit, rd_gnt, rd_valid, rd_data,
      input rd_req, rd_channel, rd_word, wr_req, wr_channel, wr_slew_en, carrier_lock, code_lock
  );
  modport nco(
      output wr_gnt,
      input wr_req, wr_channel, wr_carrier_en, wr_code_en, wr_slew_en, wr_carrier, wr_code, wr_slew
  );
  modport loops(
      input req_dump, req_commit, rd_gnt, rd_valid, rd_data, wr_gnt,
      output rd_req, rd_channel, rd_word, wr_req, wr_channel, wr_carrier_en, wr_code_en,
      output wr_slew_en, wr_carrier, wr_code, wr_slew, carrier_lock, code_lock
  );
endinterface
