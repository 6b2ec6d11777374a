// =============================================================================
// tb_code_wait.sv : code SRAM window read waits, measured
// =============================================================================

module tb_code_wait #(
    parameter int GENERATORS = 24
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ready,
    input logic                  locked,
    input logic [GENERATORS-1:0] gen_req,
    input logic [GENERATORS-1:0] gen_grant,
    input logic                  host_req,
    input logic                  host_grant
);

  // A window read is granted within the three locked cycles of a scrub read
  // and one grant of each generator
  localparam int WAIT_LIMIT = GENERATORS + 3;

  int wait_cycles = 0;
  int ahead = 0;
  int locked_cycles = 0;
  int worst_wait = 0;
  int worst_ahead = 0;
  int worst_locked = 0;
  int most_asking = 0;
  int waits = 0;

  always @(posedge clk) begin
    if (rst_n && $countones(gen_req) > most_asking) begin
      most_asking = $countones(gen_req);
    end
    if (!rst_n || !ready || !host_req) begin
      wait_cycles = 0;
      ahead = 0;
      locked_cycles = 0;
    end else begin
      if (host_grant) begin
        waits++;
        if (wait_cycles > worst_wait) begin
          worst_wait = wait_cycles;
        end
        if (ahead > worst_ahead) begin
          worst_ahead = ahead;
        end
        if (locked_cycles > worst_locked) begin
          worst_locked = locked_cycles;
        end
        if (wait_cycles > WAIT_LIMIT) begin
          $error("window read granted after %0d cycles, %0d generators ahead", wait_cycles, ahead);
        end
      end else begin
        wait_cycles++;
        ahead += $countones(gen_grant);
        locked_cycles += int'(locked);
      end
    end
  end

  // A test that drives the worst case asks for it to be reached
  final begin
    if ($test$plusargs("worst_code_wait") && worst_wait != WAIT_LIMIT) begin
      $error("worst window read wait %0d cycles, the test drives %0d", worst_wait, WAIT_LIMIT);
    end
    $display("code SRAM window reads: %0d, worst wait %0d cycles (limit %0d)", waits, worst_wait,
             WAIT_LIMIT);
    $display("  most generators ahead %0d, most locked cycles %0d, most generators asking %0d",
             worst_ahead, worst_locked, most_asking);
  end

endmodule
