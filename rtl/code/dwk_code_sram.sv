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
    input  logic [ GENERATORS-1:0]                  gen_req_next,
    input  logic [ GENERATORS-1:0][CODE_ADDR_W-1:0] gen_addr,
    output logic [ GENERATORS-1:0]                  gen_granted,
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
  // Pipeline registers
  // ===========================================================================
  // An access granted in cycle n is driven into the array from registers in
  // cycle n + 1, its word leaves the array in n + 2, is checked in n + 3 and
  // delivered corrected in n + 4.
  logic                                access_en;
  logic                                access_we;
  logic             [ CODE_ADDR_W-1:0] access_addr;
  logic             [    STORED_W-1:0] access_wdata;
  logic                                access_read;
  dwk_code_source_e                    access_source;
  logic             [ GENERATOR_W-1:0] access_generator;
  logic                                array_valid;
  dwk_code_source_e                    array_source;
  logic             [ GENERATOR_W-1:0] array_generator;
  logic             [ CODE_ADDR_W-1:0] array_addr;
  logic                                check_valid;
  dwk_code_source_e                    check_source;
  logic             [ GENERATOR_W-1:0] check_generator;
  logic             [ CODE_ADDR_W-1:0] check_addr;
  logic             [    STORED_W-1:0] check_word;
  logic                                out_valid;
  dwk_code_source_e                    out_source;
  logic             [ GENERATOR_W-1:0] out_generator;
  logic             [ CODE_ADDR_W-1:0] out_addr;
  logic             [ CODE_WORD_W-1:0] out_data;
  logic                                out_single;
  logic                                out_double;

  // ===========================================================================
  // Check
  // ===========================================================================
  logic             [CODE_CHECK_W-1:0] syndrome;
  logic             [ CODE_WORD_W-1:0] flips;
  logic                                check_error;
  logic                                data_error;
  logic                                single;
  logic                                double;
  logic             [ CODE_WORD_W-1:0] corrected_data;
  logic             [CODE_CHECK_W-1:0] corrected_check;

  assign syndrome = check_word[STORED_W-1:CODE_WORD_W] ^ check_bits(check_word[CODE_WORD_W-1:0]);
  assign check_error = syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0;
  assign data_error = flips != '0;
  assign single = data_error || check_error;
  assign double = syndrome != '0 && !single;
  assign corrected_data = check_word[CODE_WORD_W-1:0] ^ flips;
  assign corrected_check = check_word[STORED_W-1:CODE_WORD_W] ^ (check_error ? syndrome : '0);

  for (genvar index = 0; index < CODE_WORD_W; index++) begin : g_flip
    assign flips[index] = syndrome == CHECK_COLUMNS[index];
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  // The generators and the window share one round robin, with the window in
  // the last position, so a waiting request sees every other position served
  // at most once before its own grant.
  localparam int REQUESTERS = GENERATORS + 1;
  localparam int HOST = GENERATORS;
  localparam int GROUP = 6;
  localparam int GROUPS = (REQUESTERS + GROUP - 1) / GROUP;

  // Whether any request lies below each position, as an OR over whole groups
  // below and one inside the group, so the depth stays that of two short ORs
  function automatic logic [REQUESTERS-1:0] any_below(input logic [REQUESTERS-1:0] requests);
    logic [GROUPS*GROUP-1:0] padded;
    logic [      GROUPS-1:0] group_any;
    logic                    groups_below;
    logic                    in_group;
    padded                 = '0;
    padded[REQUESTERS-1:0] = requests;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |padded[group*GROUP+:GROUP];
    end
    for (int position = 0; position < REQUESTERS; position++) begin
      groups_below = 1'b0;
      in_group     = 1'b0;
      for (int group = 0; group < position / GROUP; group++) begin
        groups_below |= group_any[group];
      end
      for (int index = (position / GROUP) * GROUP; index < position; index++) begin
        in_group |= padded[index];
      end
      any_below[position] = groups_below || in_group;
    end
  endfunction

  // A scrub read locks the array until its word is checked, and a corrected
  // word goes straight from the check into the access registers, so nothing
  // can come between the scrub read and its write-back.
  logic                   scrub_req;
  logic                   scrub_grant;
  logic [ GENERATORS-1:0] gen_req;
  logic [ GENERATORS-1:0] gen_grant;
  logic                   locked;
  logic                   writeback;
  logic                   open;
  logic                   gen_any;
  logic                   round_any;
  logic [ REQUESTERS-1:0] round_req;
  logic [ REQUESTERS-1:0] rotate_mask;
  logic [ REQUESTERS-1:0] masked_req;
  logic [ REQUESTERS-1:0] masked_lower;
  logic [ REQUESTERS-1:0] plain_lower;
  logic                   use_masked;
  logic [ REQUESTERS-1:0] lower;
  logic [ REQUESTERS-1:0] masked_pick;
  logic [ REQUESTERS-1:0] plain_pick;
  logic                   host_pick;
  logic                   gen_pick_any;
  logic [ GENERATORS-1:0] gen_pick;
  logic [GENERATOR_W-1:0] masked_index;
  logic [GENERATOR_W-1:0] plain_index;
  logic [CODE_ADDR_W-1:0] masked_addr;
  logic [CODE_ADDR_W-1:0] plain_addr;
  logic [CODE_ADDR_W-1:0] other_addr;
  logic [GENERATOR_W-1:0] gen_index;
  logic [CODE_ADDR_W-1:0] gen_pick_addr;
  logic                   any_grant;

  assign locked = access_read && access_source == SOURCE_SCRUB
               || array_valid && array_source == SOURCE_SCRUB
               || check_valid && check_source == SOURCE_SCRUB;
  assign writeback = check_valid && check_source == SOURCE_SCRUB && single;
  assign open = ready && !locked;

  // Round robin from the position after the last one served
  // The requests above the last one served and all requests are searched side
  // by side. The lowest pick has no request below it, so the bits of lower
  // set are exactly the positions above it, the next mask.
  assign gen_any = |gen_req;
  assign round_req = {host_req, gen_req};
  assign round_any = gen_any || host_req;
  assign masked_req = round_req & rotate_mask;
  assign masked_lower = any_below(masked_req);
  assign plain_lower = any_below(round_req);

  assign use_masked = masked_req != '0;
  assign lower = use_masked ? masked_lower : plain_lower;
  assign masked_pick = masked_req & ~masked_lower;
  assign plain_pick = round_req & ~plain_lower;

  // The window holds the last position, so it is picked when no generator
  // is asking in the part of the round that comes before it
  assign host_pick = use_masked ? masked_pick[HOST] : plain_pick[HOST];
  assign gen_pick = use_masked ? masked_pick[GENERATORS-1:0] : plain_pick[GENERATORS-1:0];
  assign gen_pick_any = gen_any && !host_pick;

  assign gen_grant = open ? gen_pick : '0;
  assign host_grant = open && host_pick;
  assign fill_grant = open && !round_any && fill_req;
  assign scrub_grant = open && !round_any && !fill_req && scrub_req;
  assign any_grant = open && (round_any || fill_req || scrub_req);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_mask <= '0;
    end else if (open && round_any) begin
      rotate_mask <= lower;
    end
  end

  // Generator requests and grants
  // Each generator's request is registered here from the value it will hold
  // in the next cycle, and cleared by its own grant, so the round robin reads
  // local registers. The generator learns of the grant one cycle later and
  // drops its request then, which the cleared copy already hides.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_req     <= '0;
      gen_granted <= '0;
    end else begin
      gen_req     <= gen_req_next & ~gen_grant;
      gen_granted <= gen_grant;
    end
  end

  // Granted generator
  // Both searches select their address and index on their own, and the mask
  // picks between them last, to keep the grant off the long path to the
  // access registers.
  always_comb begin
    masked_index = '0;
    plain_index  = '0;
    masked_addr  = '0;
    plain_addr   = '0;
    for (int generator = 0; generator < GENERATORS; generator++) begin
      masked_index |= masked_pick[generator] ? GENERATOR_W'(generator) : '0;
      plain_index |= plain_pick[generator] ? GENERATOR_W'(generator) : '0;
      masked_addr |= masked_pick[generator] ? gen_addr[generator] : '0;
      plain_addr |= plain_pick[generator] ? gen_addr[generator] : '0;
    end
  end

  assign gen_index     = use_masked ? masked_index : plain_index;
  assign gen_pick_addr = use_masked ? masked_addr : plain_addr;

  // ===========================================================================
  // Access
  // ===========================================================================
  always_comb begin
    if (clearing) begin
      other_addr = clear_addr;
    end else if (writeback) begin
      other_addr = check_addr;
    end else if (host_req) begin
      other_addr = host_addr;
    end else if (fill_req) begin
      other_addr = fill_addr;
    end else begin
      other_addr = scrub_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_en        <= 1'b0;
      access_we        <= 1'b0;
      access_addr      <= '0;
      access_wdata     <= '0;
      access_read      <= 1'b0;
      access_source    <= SOURCE_GENERATOR;
      access_generator <= '0;
    end else begin
      access_en        <= clearing || writeback || any_grant;
      access_we        <= clearing || writeback || host_grant && host_write;
      access_read      <= any_grant && !(host_grant && host_write);
      access_generator <= gen_index;
      access_addr      <= (gen_pick_any && !clearing && !writeback) ? gen_pick_addr : other_addr;
      if (clearing) begin
        access_wdata <= '0;
      end else if (writeback) begin
        access_wdata <= {corrected_check, corrected_data};
      end else if (host_req) begin
        access_wdata <= encode(host_wdata);
      end
      if (gen_pick_any) begin
        access_source <= SOURCE_GENERATOR;
      end else if (host_req) begin
        access_source <= SOURCE_HOST;
      end else if (fill_req) begin
        access_source <= SOURCE_FILL;
      end else begin
        access_source <= SOURCE_SCRUB;
      end
    end
  end

  assign ram_en    = access_en;
  assign ram_we    = access_we;
  assign ram_addr  = access_addr;
  assign ram_wdata = access_wdata;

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
      array_valid     <= 1'b0;
      array_source    <= SOURCE_GENERATOR;
      array_generator <= '0;
      array_addr      <= '0;
      check_valid     <= 1'b0;
      check_source    <= SOURCE_GENERATOR;
      check_generator <= '0;
      check_addr      <= '0;
      check_word      <= '0;
    end else begin
      array_valid     <= access_read;
      array_source    <= access_source;
      array_generator <= access_generator;
      array_addr      <= access_addr;
      check_valid     <= array_valid;
      check_source    <= array_source;
      check_generator <= array_generator;
      check_addr      <= array_addr;
      if (array_valid) begin
        check_word <= ram_rdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_source    <= SOURCE_GENERATOR;
      out_generator <= '0;
      out_addr      <= '0;
      out_data      <= '0;
      out_single    <= 1'b0;
      out_double    <= 1'b0;
    end else begin
      out_valid     <= check_valid;
      out_source    <= check_source;
      out_generator <= check_generator;
      out_addr      <= check_addr;
      out_single    <= check_valid && single;
      out_double    <= check_valid && double;
      if (check_valid) begin
        out_data <= corrected_data;
      end
    end
  end

  // ===========================================================================
  // Delivery
  // ===========================================================================
  for (genvar generator = 0; generator < GENERATORS; generator++) begin : g_deliver
    assign gen_valid[generator] = out_valid && out_source == SOURCE_GENERATOR
                               && out_generator == GENERATOR_W'(generator);
  end

  assign host_valid   = out_valid && out_source == SOURCE_HOST;
  assign fill_valid   = out_valid && out_source == SOURCE_FILL;
  assign read_data    = out_data;
  assign error_single = out_valid && out_single;
  assign error_double = out_valid && out_double;
  assign error_addr   = out_addr;

endmodule
