// =============================================================================
// dwk_fe_hist.sv : magnitude histograms and their registers
// =============================================================================

module dwk_fe_hist
  import dwk_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          tick,
    input  logic            [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_i,
    input  logic            [NUM_BANDS-1:0][SAMPLE_W-1:0] sample_q,
           dwk_bus_if.slave                               regs,
    output logic                                          hist_ready
);

  localparam int LEVEL_W = 3;
  localparam int LENGTH_W = 24;
  localparam int COUNT_W = LENGTH_W + 1;
  localparam int WINDOWS_W = 8;

  typedef logic [HIST_LEVELS-1:0][COUNT_W-1:0] dwk_hist_counts_t;

  logic                                                   enable;
  logic             [ LENGTH_W-1:0]                       length;
  logic                                                   running;
  logic             [ LENGTH_W-1:0]                       remaining;
  logic             [WINDOWS_W-1:0]                       windows;
  dwk_hist_counts_t [NUM_BANDS-1:0]                       counts;
  dwk_hist_counts_t [NUM_BANDS-1:0]                       copies;
  dwk_hist_counts_t [NUM_BANDS-1:0]                       counts_next;
  logic                                                   window_end;
  logic                                                   pending;
  logic                                                   closing;
  logic             [NUM_BANDS-1:0][HIST_LEVELS-1:0][1:0] increment;

  logic                                                   access;
  logic                                                   ack;
  logic                                                   write;
  logic             [         11:0]                       offset;
  logic             [ LENGTH_W-1:0]                       wdata;
  logic             [          3:0]                       strb;
  logic             [         31:0]                       read_data;
  logic                                                   read_ok;
  logic                                                   write_ok;
  logic                                                   control_write;
  logic             [ LENGTH_W-1:0]                       strobe_mask;
  logic                                                   enable_next;
  logic             [ LENGTH_W-1:0]                       length_next;
  logic                                                   restart;
  logic                                                   stop;

  // ===========================================================================
  // Level counts
  // ===========================================================================
  // Code c stands for the level 2c + 1, so its magnitude level is c for
  // c >= 0 and -c - 1 below.
  function automatic logic [LEVEL_W-1:0] magnitude(input logic [DEC_CODE_W-1:0] code);
    magnitude = code[DEC_CODE_W-1] ? ~code[LEVEL_W-1:0] : code[LEVEL_W-1:0];
  endfunction

  // The level decode of a tick is registered and added in the next cycle,
  // which keeps the decode out of the 25-bit count adders. Ticks are three
  // cycles apart, so one stage holds every tick.
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int k = 0; k < HIST_LEVELS; k++) begin
        increment[b][k] <= 2'(magnitude(sample_i[b][SAMPLE_W-1:1]) == LEVEL_W'(k)) +
            2'(magnitude(sample_q[b][SAMPLE_W-1:1]) == LEVEL_W'(k));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int k = 0; k < HIST_LEVELS; k++) begin
        counts_next[b][k] = counts[b][k] + COUNT_W'(increment[b][k]);
      end
    end
  end

  assign window_end = tick && running && remaining == LENGTH_W'(1);

  // ===========================================================================
  // Windows
  // ===========================================================================
  // A register write takes effect at the end of its access. The tick of that
  // cycle still belongs to the old window, so a restart drops its pending
  // increment unless that tick ended the window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      remaining  <= '0;
      windows    <= '0;
      counts     <= '0;
      copies     <= '0;
      pending    <= 1'b0;
      closing    <= 1'b0;
      hist_ready <= 1'b0;
    end else begin
      hist_ready <= pending && closing;

      // Tick stage
      pending <= tick && running;
      closing <= window_end;
      if (tick && running) begin
        remaining <= window_end ? length : remaining - 1'b1;
      end

      // Count stage
      if (pending) begin
        if (closing) begin
          copies  <= counts_next;
          counts  <= '0;
          windows <= windows + 1'b1;
        end else begin
          counts <= counts_next;
        end
      end

      // A window that ends on the tick of the write is still copied, and its
      // count stage clears the counts.
      if (restart || stop) begin
        running <= restart;
        pending <= window_end;
        if (!window_end) begin
          counts <= '0;
        end
      end
      if (restart) begin
        remaining <= (offset == HIST_CTRL) ? length : length_next;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign access = regs.req[0] && !ack;
  assign write  = regs.write;
  assign offset = regs.addr[11:0];
  assign wdata  = regs.wdata[LENGTH_W-1:0];
  assign strb   = regs.strb;

  always_comb begin
    for (int byte_index = 0; byte_index < LENGTH_W / 8; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{strb[byte_index]}};
    end
  end

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    case (offset)
      HIST_CTRL: begin
        read_data = 32'(enable);
        write_ok  = 1'b1;
      end
      HIST_WINDOW: begin
        read_data = 32'(length);
        write_ok  = 1'b1;
      end
      HIST_STATUS: read_data = {16'b0, windows, 7'b0, running};
      default: begin
        read_ok = 1'b0;
        for (int b = 0; b < NUM_BANDS; b++) begin
          for (int k = 0; k < HIST_LEVELS; k++) begin
            if (offset == HIST_COUNT + 12'(HIST_BAND_STRIDE * b + 4 * k)) begin
              read_data = 32'(copies[b][k]);
              read_ok   = 1'b1;
            end
          end
        end
      end
    endcase
  end

  assign enable_next = (enable & ~strobe_mask[0]) | (wdata[0] & strobe_mask[0]);
  assign length_next = (length & ~strobe_mask) | (wdata & strobe_mask);
  assign control_write = ack && write && write_ok;
  assign restart = control_write
      && (offset == HIST_CTRL ? enable_next && length != '0
                              : enable && length_next != '0);
  assign stop = control_write && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack           <= 1'b0;
      regs.err[0]   <= 1'b0;
      regs.rdata[0] <= '0;
      enable        <= 1'b0;
      length        <= '0;
    end else begin
      ack <= access;
      if (access) begin
        regs.err[0]   <= write ? !write_ok : !read_ok;
        regs.rdata[0] <= write ? '0 : read_data;
      end
      if (control_write) begin
        if (offset == HIST_CTRL) begin
          enable <= enable_next;
        end else begin
          length <= length_next;
        end
      end
    end
  end

  assign regs.ack[0] = ack;

endmodule
