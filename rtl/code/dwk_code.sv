// =============================================================================
// dwk_code.sv : code generators and tap replicas of one band
// =============================================================================

module dwk_code
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int BAND         = 0,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic             clk,
    input  logic             rst_n,
           dwk_time_if.sink  time_in,
           dwk_chan_if.code  chan,
           dwk_bus_if.slave  code_regs,
           dwk_fill_if.slave fill,
    output logic             ecc_single,
    output logic             ecc_double,
    output logic             code_underrun,
    output logic             code_ready
);

  localparam int GENERATORS = 2 * NUM_CHANNELS;

  if (NUM_BANDS < 1 || NUM_BANDS > MAX_BANDS) begin : g_bands_check
    $error("dwk_code supports 1 to %0d bands", MAX_BANDS);
  end

  // Generator 2c is the pilot and 2c + 1 the data code of channel c
  logic [ GENERATORS-1:0]                  gen_req_next;
  logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr;
  logic [ GENERATORS-1:0]                  gen_granted;
  logic [ GENERATORS-1:0]                  gen_valid;
  logic [ GENERATORS-1:0]                  underrun;
  logic [CODE_WORD_W-1:0]                  read_data;

  // ===========================================================================
  // Channels
  // ===========================================================================

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    dwk_code_chan u_chan (
        .clk               (clk),
        .rst_n             (rst_n),
        .tick              (time_in.tick),
        .arm               (chan.arm[channel]),
        .start             (chan.start[channel]),
        .channel_running   (chan.running[channel]),
        .chip_advance      (chan.chip_advance[channel]),
        .code_frac         (chan.code_frac[channel]),
        .pilot_memory      (chan.cfg[channel].pilot.memory),
        .pilot_base        (chan.cfg[channel].pilot.base),
        .pilot_stages      (chan.cfg[channel].pilot.stages),
        .pilot_length      (chan.cfg[channel].pilot.length),
        .pilot_taps1       (chan.cfg[channel].pilot.taps1),
        .pilot_init1       (chan.cfg[channel].pilot.init1),
        .pilot_taps2       (chan.cfg[channel].pilot.taps2),
        .pilot_init2       (chan.cfg[channel].pilot.init2),
        .pilot_sec_length  (chan.cfg[channel].pilot.sec_length),
        .pilot_sec_start   (chan.cfg[channel].pilot.sec_start),
        .pilot_sec_bits    (chan.cfg[channel].pilot.sec_bits),
        .data_memory       (chan.cfg[channel].data.memory),
        .data_base         (chan.cfg[channel].data.base),
        .data_stages       (chan.cfg[channel].data.stages),
        .data_length       (chan.cfg[channel].data.length),
        .data_taps1        (chan.cfg[channel].data.taps1),
        .data_init1        (chan.cfg[channel].data.init1),
        .data_taps2        (chan.cfg[channel].data.taps2),
        .data_init2        (chan.cfg[channel].data.init2),
        .data_sec_length   (chan.cfg[channel].data.sec_length),
        .data_sec_start    (chan.cfg[channel].data.sec_start),
        .data_sec_bits     (chan.cfg[channel].data.sec_bits),
        .pilot_weights     (chan.cfg[channel].pilot_weights),
        .data_weights      (chan.cfg[channel].data_weights),
        .early_spacing     (chan.cfg[channel].early_spacing),
        .very_early_spacing(chan.cfg[channel].very_early_spacing),
        .replica           (chan.replica[channel]),
        .pilot_epoch       (chan.pilot_epoch[channel]),
        .data_epoch        (chan.data_epoch[channel]),
        .pilot_chip        (chan.pilot_chip[channel]),
        .data_chip         (chan.data_chip[channel]),
        .fetch_req_next    (gen_req_next[2*channel+:2]),
        .fetch_addr        (gen_addr[2*channel+:2]),
        .fetch_grant       (gen_granted[2*channel+:2]),
        .fetch_valid       (gen_valid[2*channel+:2]),
        .fetch_data        (read_data),
        .underrun          (underrun[2*channel+:2])
    );
  end

  // ===========================================================================
  // Code SRAM
  // ===========================================================================
  logic                   host_req;
  logic                   host_write;
  logic [CODE_ADDR_W-1:0] host_addr;
  logic [CODE_WORD_W-1:0] host_wdata;
  logic                   host_grant;
  logic                   host_valid;
  logic [ INTERVAL_W-1:0] scrub_interval;
  logic                   scrub_restart;
  logic [CODE_ADDR_W-1:0] scrub_addr;
  logic                   ready;
  logic                   error_single;
  logic                   error_double;
  logic [CODE_ADDR_W-1:0] error_addr;

  dwk_code_sram #(
      .GENERATORS(GENERATORS)
  ) u_sram (
      .clk           (clk),
      .rst_n         (rst_n),
      .gen_req_next  (gen_req_next),
      .gen_addr      (gen_addr),
      .gen_granted   (gen_granted),
      .gen_valid     (gen_valid),
      .host_req      (host_req),
      .host_write    (host_write),
      .host_addr     (host_addr),
      .host_wdata    (host_wdata),
      .host_grant    (host_grant),
      .host_valid    (host_valid),
      .fill_req      (fill.req[BAND]),
      .fill_addr     (fill.addr),
      .fill_grant    (fill.grant[BAND]),
      .fill_valid    (fill.valid[BAND]),
      .read_data     (read_data),
      .scrub_interval(scrub_interval),
      .scrub_restart (scrub_restart),
      .scrub_addr    (scrub_addr),
      .ready         (ready),
      .error_single  (error_single),
      .error_double  (error_double),
      .error_addr    (error_addr)
  );

  assign fill.data[BAND] = read_data;
  assign code_ready = ready;

  dwk_code_ctrl #(
      .BAND      (BAND),
      .GENERATORS(GENERATORS)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_regs     (code_regs),
      .host_req      (host_req),
      .host_write    (host_write),
      .host_addr     (host_addr),
      .host_wdata    (host_wdata),
      .host_grant    (host_grant),
      .host_valid    (host_valid),
      .read_data     (read_data),
      .ready         (ready),
      .scrub_interval(scrub_interval),
      .scrub_restart (scrub_restart),
      .scrub_addr    (scrub_addr),
      .error_single  (error_single),
      .error_double  (error_double),
      .error_addr    (error_addr),
      .underrun      (underrun),
      .ecc_single    (ecc_single),
      .ecc_double    (ecc_double),
      .code_underrun (code_underrun)
  );

endmodule
