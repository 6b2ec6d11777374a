// =============================================================================
// dwk_acq.sv : assisted acquisition engine
// =============================================================================

module dwk_acq
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input  logic              clk,
    input  logic              rst_n,
           dwk_time_if.sink   time_in,
           dwk_dec_if.sink    dec,
           dwk_fill_if.master fill,
           dwk_bus_if.slave   regs,
    output logic              acq_done,
    output logic              acq_queue_full
);

  logic unused_inputs;

  assign unused_inputs = ^{
      clk, rst_n, time_in.tick, dec.valid, dec.first, dec.sample_i, dec.sample_q, dec.t_first,
      fill.grant, fill.valid, fill.data, regs.write, regs.addr, regs.wdata, regs.strb
  };
  assign dec.band = 1'b0;
  assign dec.shift = '0;
  assign fill.req = NUM_BANDS'(0);
  assign fill.addr = '0;
  assign regs.ack[0] = regs.req[0];
  assign regs.err[0] = 1'b1;
  assign regs.rdata[0] = '0;
  assign acq_done = 1'b0;
  assign acq_queue_full = 1'b0;

endmodule
