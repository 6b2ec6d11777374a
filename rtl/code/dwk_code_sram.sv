// =============================================================================
// dwk_code_sram.sv : code SRAM with SECDED, arbiter, clear and scrubber
// =============================================================================

module dwk_code_sram
  import dwk_pkg::*;
  import dwk_code_pkg::*;
#(
    parameter int GENERATORS = 2 * CHANNELS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [ GENERATORS-1:0]                  gen_req,
    input  logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr,
    output logic [ GENERATORS-1:0]                  gen_grant,
    output logic [ GENERATORS-1:0]                  gen_valid,
    input  logic                                    host_req,
    input  logic                                    host_write,
    input  logic [CODE_ADDR_W-1:0]                  host_addr,
    input  logic [CODE_WORD_W-1:0]                  host_wdata,
    output logic                                    host_grant,
    output logic                                    host_valid,
    input  logic                                    fill_req,
    input  logic [CODE_ADDR_W-1:0]                  fill_addr,
    output logic                                    fill_grant,
    output logic                                    fill_valid,
    output logic [CODE_WORD_W-1:0]                  read_data,
    input  logic [ INTERVAL_W-1:0]                  scrub_interval,
    input  logic                                    scrub_restart,
    output logic [CODE_ADDR_W-1:0]                  scrub_addr,
    output logic                                    ready,
    output logic                                    error_single,
    output logic                                    error_double,
    output logic [CODE_ADDR_W-1:0]                  error_addr
);

  if (GENERATORS > 2 ** GENERATOR_W) begin : g_generators_check
    $error("dwk_code_sram supports up to %0d generators", 2 ** GENERATOR_W);
  end

  localparam logic [CODE_ADDR_W-1:0] LAST_ADDR = CODE_ADDR_W'(CODE_WORDS - 1);

  // ===========================================================================
  // Array
  // ===========================================================================
  logic                   ram_en;
  logic                   ram_we;
  logic [CODE_ADDR_W-1:0] ram_addr;
  logic [   STORED_W-1:0] ram_wdata;
  logic [   STORED_W-1:0] ram_rdata;

  dwk_ram_1p #(
      .WORDS(CODE_WORDS),
      .WIDTH(STORED_W)
  ) u_array (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Clear after reset
  // ===========================================================================
  logic                   clearing;
  logic [CODE_ADDR_W-1:0] clear_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clearing) begin
      clearing   <= clear_addr != LAST_ADDR;
      clear_addr <= clear_addr + 1'b1;
    end
  end

  assign ready = !clearing;

  // ===========================================================================
  // Read pipeline registers
  // ===========================================================================
  // Edge 1 takes the word into the array output, edge 2 into read2_word and
  // edge 3 the corrected word into read3, so a reader granted in cycle n sees
  // its word in cycle n + 3.
  logic                                read1_valid;
  dwk_code_source_e                    read1_source;
  logic             [ GENERATOR_W-1:0] read1_generator;
  logic             [ CODE_ADDR_W-1:0] read1_addr;
  logic                                read2_valid;
  dwk_code_source_e                    read2_source;
  logic             [ GENERATOR_W-1:0] read2_generator;
  logic             [ CODE_ADDR_W-1:0] read2_addr;
  logic             [    STORED_W-1:0] read2_word;
  logic                                read3_valid;
  dwk_code_source_e                    read3_source;
  logic             [ GENERATOR_W-1:0] read3_generator;
  logic             [ CODE_ADDR_W-1:0] read3_addr;
  logic             [ CODE_WORD_W-1:0] read3_data;
  logic             [CODE_CHECK_W-1:0] read3_check;
  logic                                read3_single;
  logic                                read3_double;

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  // A scrub read locks the array until its word is decoded. The write-back of
  // a corrected word then takes the next cycle, so nothing can come between
  // the scrub read and its write-back.
  logic                                scrub_req;
  logic                                scrub_grant;
  logic                                locked;
  logic                                writeback;
  logic                                open;
  logic                                gen_any;
  logic             [  GENERATORS-1:0] rotate_mask;
  logic             [  GENERATORS-1:0] masked_req;
  logic             [  GENERATORS-1:0] candidates;
  logic             [  GENERATORS-1:0] gen_pick;
  logic             [ GENERATOR_W-1:0] gen_index;
  logic             [ CODE_ADDR_W-1:0] gen_granted_addr;
  logic                                read_grant;

  assign locked    = read1_valid && read1_source == SOURCE_SCRUB
                  || read2_valid && read2_source == SOURCE_SCRUB;
  assign writeback = read3_valid && read3_source == SOURCE_SCRUB && read3_single;
  assign open = ready && !locked && !writeback;

  // Round robin from the generator after the last one served
  assign gen_any = |gen_req;
  assign masked_req = gen_req & rotate_mask;
  assign candidates = (masked_req != '0) ? masked_req : gen_req;
  assign gen_pick = candidates & (~candidates + 1'b1);

  assign gen_grant = open ? gen_pick : '0;
  assign host_grant = open && !gen_any && host_req;
  assign fill_grant = open && !gen_any && !host_req && fill_req;
  assign scrub_grant = open && !gen_any && !host_req && !fill_req && scrub_req;
  assign read_grant = (gen_grant != '0) || host_grant && !host_write || fill_grant || scrub_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_mask <= '0;
    end else if (gen_grant != '0) begin
      rotate_mask <= ~((gen_grant << 1) - 1'b1);
    end
  end

  // Granted generator
  always_comb begin
    gen_index        = '0;
    gen_granted_addr = '0;
    for (int generator = 0; generator < GENERATORS; generator++) begin
      gen_index |= gen_pick[generator] ? GENERATOR_W'(generator) : '0;
      gen_granted_addr |= gen_pick[generator] ? gen_addr[generator] : '0;
    end
  end

  // Array port
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (clearing) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clear_addr;
    end else if (writeback) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = read3_addr;
      ram_wdata = {read3_check, read3_data};
    end else if (gen_grant != '0) begin
      ram_en   = 1'b1;
      ram_addr = gen_granted_addr;
    end else if (host_grant) begin
      ram_en    = 1'b1;
      ram_we    = host_write;
      ram_addr  = host_addr;
      ram_wdata = encode(host_wdata);
    end else if (fill_grant) begin
      ram_en   = 1'b1;
      ram_addr = fill_addr;
    end else if (scrub_grant) begin
      ram_en   = 1'b1;
      ram_addr = scrub_addr;
    end
  end

  // ===========================================================================
  // Scrubber
  // ===========================================================================
  logic [INTERVAL_W-1:0] scrub_wait;
  logic [INTERVAL_W-1:0] scrub_reload;

  assign scrub_reload = (scrub_interval == '0) ? '0 : scrub_interval - 1'b1;
  assign scrub_req    = scrub_interval != '0 && scrub_wait == '0 && !scrub_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_wait <= '0;
    end else if (scrub_restart || scrub_grant) begin
      scrub_wait <= scrub_reload;
    end else if (scrub_wait != '0) begin
      scrub_wait <= scrub_wait - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_addr <= '0;
    end else if (scrub_grant) begin
      scrub_addr <= scrub_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid     <= 1'b0;
      read1_source    <= SOURCE_GENERATOR;
      read1_generator <= '0;
      read1_addr      <= '0;
    end else begin
      read1_valid     <= read_grant;
      read1_generator <= gen_index;
      read1_addr      <= ram_addr;
      if (gen_grant != '0) begin
        read1_source <= SOURCE_GENERATOR;
      end else if (host_grant) begin
        read1_source <= SOURCE_HOST;
      end else if (fill_grant) begin
        read1_source <= SOURCE_FILL;
      end else begin
        read1_source <= SOURCE_SCRUB;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read2_valid     <= 1'b0;
      read2_source    <= SOURCE_GENERATOR;
      read2_generator <= '0;
      read2_addr      <= '0;
      read2_word      <= '0;
    end else begin
      read2_valid     <= read1_valid;
      read2_source    <= read1_source;
      read2_generator <= read1_generator;
      read2_addr      <= read1_addr;
      if (read1_valid) begin
        read2_word <= ram_rdata;
      end
    end
  end

  // Check
  logic [CODE_CHECK_W-1:0] syndrome;
  logic [ CODE_WORD_W-1:0] flips;
  logic                    check_error;
  logic                    data_error;

  assign syndrome = read2_word[STORED_W-1:CODE_WORD_W] ^ check_bits(read2_word[CODE_WORD_W-1:0]);
  assign check_error = $onehot(syndrome);
  assign data_error = flips != '0;

  for (genvar index = 0; index < CODE_WORD_W; index++) begin : g_flip
    assign flips[index] = syndrome == CHECK_COLUMNS[index];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read3_valid     <= 1'b0;
      read3_source    <= SOURCE_GENERATOR;
      read3_generator <= '0;
      read3_addr      <= '0;
      read3_data      <= '0;
      read3_check     <= '0;
      read3_single    <= 1'b0;
      read3_double    <= 1'b0;
    end else begin
      read3_valid     <= read2_valid;
      read3_source    <= read2_source;
      read3_generator <= read2_generator;
      read3_addr      <= read2_addr;
      read3_single    <= read2_valid && (data_error || check_error);
      read3_double    <= read2_valid && syndrome != '0 && !data_error && !check_error;
      if (read2_valid) begin
        read3_data  <= read2_word[CODE_WORD_W-1:0] ^ flips;
        read3_check <= read2_word[STORED_W-1:CODE_WORD_W] ^ (check_error ? syndrome : '0);
      end
    end
  end

  // ===========================================================================
  // Delivery
  // ===========================================================================
  for (genvar generator = 0; generator < GENERATORS; generator++) begin : g_deliver
    assign gen_valid[generator] = read3_valid && read3_source == SOURCE_GENERATOR
                               && read3_generator == GENERATOR_W'(generator);
  end

  assign host_valid   = read3_valid && read3_source == SOURCE_HOST;
  assign fill_valid   = read3_valid && read3_source == SOURCE_FILL;
  assign read_data    = read3_data;
  assign error_single = read3_valid && read3_single;
  assign error_double = read3_valid && read3_double;
  assign error_addr   = read3_addr;

endmodule
