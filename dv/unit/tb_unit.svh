// =============================================================================
// tb_unit.svh : clock, reset, watchdog and verdict of unit testbenches
// =============================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned cycle_limit = CYCLE_LIMIT;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) begin
      $fatal(1, "stopped after %0d errors", errors);
    end
  endfunction

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("test failed with %0d errors", errors);
    end
    $finish;
  endtask
