// =============================================================================
// dwk_acq_queue.sv : four-entry queue with flush
// =============================================================================

module dwk_acq_queue #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [LEVEL_W-1:0] level
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam logic [POINTER_W-1:0] LAST_SLOT = POINTER_W'(DEPTH - 1);

  logic [WIDTH-1:0] slots[DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic store;
  logic remove;

  // A pop of an empty queue takes the entry pushed in the same cycle, which
  // then never enters. The caller never pushes a full queue without a pop.
  assign store  = push && !(pop && level == '0);
  assign remove = pop && level != '0;
  assign head   = slots[read_pointer];

  always_ff @(posedge clk) begin
    if (store) begin
      slots[flush?'0 : write_pointer] <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      level         <= '0;
    end else if (flush) begin
      write_pointer <= store ? POINTER_W'(1) : '0;
      read_pointer  <= '0;
      level         <= LEVEL_W'(store);
    end else begin
      if (store) begin
        write_pointer <= (write_pointer == LAST_SLOT) ? '0 : write_pointer + 1'b1;
      end
      if (remove) begin
        read_pointer <= (read_pointer == LAST_SLOT) ? '0 : read_pointer + 1'b1;
      end
      if (store && !remove) begin
        level <= level + 1'b1;
      end else if (remove && !store) begin
        level <= level - 1'b1;
      end
    end
  end

endmodule
