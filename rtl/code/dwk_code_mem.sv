// =============================================================================
// dwk_code_mem.sv : memory code generator with word prefetch
// =============================================================================

module dwk_code_mem
  import dwk_pkg::*;
  import dwk_code_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   load,
    input  logic                   active,
    input  logic                   advance,
    input  logic [CODE_BASE_W-1:0] base,
    input  logic [     CHIP_W-1:0] length,
    output logic                   chip,
    output logic                   last,
    output logic                   ready,
    output logic                   fetch_req_next,
    output logic [CODE_ADDR_W-1:0] fetch_addr,
    input  logic                   fetch_grant,
    input  logic                   fetch_valid,
    input  logic [CODE_WORD_W-1:0] fetch_data,
    output logic                   underrun
);

  localparam int BIT_W = CHIP_W - WORD_INDEX_W;
  localparam logic [BIT_W-1:0] LAST_BIT = '1;

  // The current word shifts right as chips are used, so the chip at the index
  // is always bit 0. The first word is kept for the wrap, where the word after
  // the last one would otherwise be fetched with only L mod 64 chips of slack.
  logic [      CHIP_W-1:0] index;
  logic [      CHIP_W-1:0] index_plus;
  logic [ CODE_WORD_W-1:0] current_word;
  logic [ CODE_WORD_W-1:0] next_word;
  logic [ CODE_WORD_W-1:0] first_word;
  logic                    loaded;
  logic                    next_valid;

  logic [WORD_INDEX_W-1:0] word;
  logic [WORD_INDEX_W-1:0] last_word;
  logic                    crossing;
  logic                    wrap;
  logic                    need_first;
  logic                    need_next;

  // One fetch at a time, so the request fields also describe the fetch in
  // flight until the next request is raised
  logic                    fetch_req;
  logic                    raise;
  logic                    request_first;
  logic [WORD_INDEX_W-1:0] request_word;
  logic                    in_flight;
  logic                    flight_stale;
  logic                    load_previous;
  logic                    response_first;
  logic                    response_next;
  logic                    arriving;

  // Position
  assign word = index[CHIP_W-1:BIT_W];
  assign last_word = WORD_INDEX_W'((length - 1'b1) >> BIT_W);
  // The next index is kept in its own register, so the last chip is found
  // without a decrement of the length on the path to the word registers
  assign last = (index_plus == length);
  assign wrap = advance && last;
  assign crossing = advance && !last && index[BIT_W-1:0] == LAST_BIT;
  assign chip = current_word[0];
  assign ready = loaded;

  // Fetch needs
  // No request is raised in an advance cycle, so the word it names is the
  // one the generator is in when the request stands. The grant comes from a
  // register, in the cycle after the arbiter took the request, and only
  // clears the request and starts the flight, which keeps it off the wide
  // fields. The arbiter registers the next value of the request itself.
  assign need_first = !loaded;
  assign need_next = loaded && !next_valid && word != last_word;
  assign raise      = !fetch_req && !in_flight && !fetch_grant && active && !advance && !load
                   && (need_first || need_next);
  assign fetch_req_next = !load && !fetch_grant && active && (fetch_req || raise);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_req <= 1'b0;
    end else begin
      fetch_req <= fetch_req_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_addr    <= '0;
      request_first <= 1'b0;
      request_word  <= '0;
    end else if (raise) begin
      fetch_addr    <= need_first ? base : base + CODE_ADDR_W'(word) + 1'b1;
      request_first <= need_first;
      request_word  <= word;
    end
  end

  // A fetch granted before a load, or in its cycle, returns stale data. The
  // grant is seen one cycle late, so a load in the cycle before it counts too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_previous <= 1'b0;
    end else begin
      load_previous <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight    <= 1'b0;
      flight_stale <= 1'b0;
    end else if (fetch_grant) begin
      in_flight    <= 1'b1;
      flight_stale <= load || load_previous;
    end else if (fetch_valid) begin
      in_flight    <= 1'b0;
      flight_stale <= 1'b0;
    end else if (load) begin
      flight_stale <= in_flight;
    end
  end

  // A next word is taken while the generator is still in the word that asked
  // for it. One that arrives in the cycle of the crossing goes straight into
  // the current word. Dropping it instead can lock a fetch loop of nine cycles
  // (a request behind a scrub read, four cycles of read) to the steps of a
  // 10.23 Mcps code, so that every word is fetched again and none is kept.
  assign response_first = fetch_valid && !flight_stale && !load && request_first;
  assign response_next  = fetch_valid && !flight_stale && !load && !request_first && loaded
                       && request_word == word;
  assign arriving = response_next && crossing;

  // ===========================================================================
  // Words
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index        <= '0;
      index_plus   <= CHIP_W'(1);
      current_word <= '0;
      next_word    <= '0;
      first_word   <= '0;
      loaded       <= 1'b0;
      next_valid   <= 1'b0;
    end else if (load) begin
      index      <= '0;
      index_plus <= CHIP_W'(1);
      loaded     <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      if (response_first) begin
        current_word <= fetch_data;
        first_word   <= fetch_data;
        loaded       <= 1'b1;
      end else if (wrap) begin
        current_word <= first_word;
        next_valid   <= 1'b0;
      end else if (crossing) begin
        current_word <= arriving ? fetch_data : next_word;
        next_valid   <= 1'b0;
      end else if (advance) begin
        current_word <= current_word >> 1;
      end

      if (response_next && !crossing && !wrap) begin
        next_word  <= fetch_data;
        next_valid <= 1'b1;
      end

      if (advance) begin
        index      <= last ? '0 : index_plus;
        index_plus <= last ? CHIP_W'(1) : index_plus + 1'b1;
      end
    end
  end

  // Underrun
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underrun <= 1'b0;
    end else begin
      underrun <= active && advance && !load && (!loaded || crossing && !next_valid && !arriving);
    end
  end

endmodule
