// =============================================================================
// dwk_regs_irq.sv : interrupt causes, per-channel flags and irq
// =============================================================================

module dwk_regs_irq
  import dwk_pkg::*;
  import dwk_regs_pkg::*;
#(
    parameter int NUM_BANDS    = 2,
    parameter int NUM_CHANNELS = CHANNELS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [    IRQ_W-1:0]                   cause_set,
    input  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_done,
    input  logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_loss,
    input  logic                                   status_clear,
    input  logic                                   enable_write,
    input  logic [NUM_BANDS-1:0]                   dump_clear,
    input  logic [NUM_BANDS-1:0]                   lock_clear,
    input  logic [    IRQ_W-1:0]                   wdata,
    input  logic [          3:0]                   strb,
    output logic [    IRQ_W-1:0]                   irq_status,
    output logic [    IRQ_W-1:0]                   irq_enable,
    output logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] dump_ready,
    output logic [NUM_BANDS-1:0][NUM_CHANNELS-1:0] lock_lost,
    output logic                                   irq
);

  localparam logic [IRQ_W-1:0] STICKY_CAUSES = ~IRQ_W'((1 << IRQ_COMMIT_DONE) - 1);

  logic [IRQ_W-1:0] mask;
  logic [IRQ_W-1:0] written;
  logic [IRQ_W-1:0] sticky;

  assign mask    = IRQ_W'(byte_mask(strb));
  assign written = wdata & mask;

  // ===========================================================================
  // Sticky causes
  // ===========================================================================
  // The set term is applied after the clear, so an event meeting its
  // clearing write leaves the bit set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky     <= '0;
      irq_enable <= '0;
      dump_ready <= '0;
      lock_lost  <= '0;
    end else begin
      sticky <= ((sticky & ~(status_clear ? written : '0)) | cause_set) & STICKY_CAUSES;

      if (enable_write) begin
        irq_enable <= (irq_enable & ~mask) | written;
      end

      for (int b = 0; b < NUM_BANDS; b++) begin
        dump_ready[b] <= (dump_ready[b] & ~(dump_clear[b] ? written[NUM_CHANNELS-1:0] : '0))
                       | dump_done[b];
        lock_lost[b]  <= (lock_lost[b] & ~(lock_clear[b] ? written[NUM_CHANNELS-1:0] : '0))
                       | lock_loss[b];
      end
    end
  end

  // ===========================================================================
  // Summaries and irq
  // ===========================================================================
  always_comb begin
    irq_status                 = sticky;
    irq_status[IRQ_DUMP_READY] = |dump_ready;
    irq_status[IRQ_LOCK_LOSS]  = |lock_lost;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

endmodule
