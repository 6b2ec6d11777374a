// =============================================================================
// tb_apb.svh : edge steps and APB4 transfers for top-level testbenches
// =============================================================================

  // Outputs seen at the last edge, inputs driven 1 ns after it
  logic seen_ready;
  logic seen_error;
  logic [31:0] seen_data;
  int unsigned last_waits = 0;

  task automatic step(longint cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      seen_ready = pready;
      seen_error = pslverr;
      seen_data  = prdata;
      #1;
    end
  endtask

  // The setup cycle is the cycle after the current edge. With SCRAMBLE_IDLE a
  // read drives random PWDATA and every transfer a random PPROT, which the
  // slave must ignore. A testbench without a wait-state bound sets
  // FORWARD_LIMIT to TRANSFER_LIMIT.
  task automatic apb(input bit write, input logic [dwk_pkg::APB_ADDR_W-1:0] address,
                     input logic [31:0] data, output logic [31:0] value, output logic error,
                     input logic [3:0] strobes = 4'hF);
    int unsigned waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : (SCRAMBLE_IDLE ? $urandom : '0);
    pstrb = write ? strobes : 4'h0;
    pprot = SCRAMBLE_IDLE ? 3'($urandom_range(7)) : '0;
    step();
    penable = 1'b1;
    forever begin
      step();
      if (seen_ready) begin
        break;
      end
      waits++;
      if (waits > TRANSFER_LIMIT) begin
        $fatal(1, "APB transfer to %05x took more than %0d cycles", address, TRANSFER_LIMIT);
      end
    end
    if (waits > FORWARD_LIMIT) begin
      fail($sformatf("transfer to %05x took %0d wait states", address, waits));
    end
    last_waits = waits;
    value = seen_data;
    error = seen_error;
    psel = 1'b0;
    penable = 1'b0;
  endtask
