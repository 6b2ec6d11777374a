// =============================================================================
// tb_acq_source.svh : segment sample source of acquisition testbenches
// =============================================================================

  logic [7:0] segment[NUM_BANDS][SEGMENT_MAX];

  // Memory files are read into a whole array and copied, because Verilator
  // refuses $readmemh into one band of a two-dimensional array.
  logic [7:0] segment_load[SEGMENT_MAX];
  int unsigned segment_length[NUM_BANDS];
  logic segment_pending[NUM_BANDS];
  logic segment_active[NUM_BANDS];
  longint unsigned segment_base[NUM_BANDS];

  longint unsigned next_t = 0;
  int unsigned until_strobe = 3;
  int unsigned strobe_count = 0;
  int unsigned gap_every = 0;
  int unsigned gap_cycles = 0;

  initial begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      segment_length[band]  = 0;
      segment_pending[band] = 1'b0;
      segment_active[band]  = 1'b0;
      segment_base[band]    = 0;
    end
  end

  // Ticks are counted as the front end counts them. A testbench whose logic
  // takes rst_n late defines ACQ_SOURCE_RST_N as the reset that logic sees.
`ifndef ACQ_SOURCE_RST_N
`define ACQ_SOURCE_RST_N rst_n
`endif

  always @(posedge clk) begin
    if (!`ACQ_SOURCE_RST_N) begin
      next_t <= 0;
    end else if (fe_strobe[0]) begin
      next_t <= next_t + 1;
    end
  end

  // Every gap_every-th strobe is followed by gap_cycles more cycles, a gap
  // the front end must take as legal
  always @(negedge clk) begin
    until_strobe--;
    if (until_strobe == 0) begin
      strobe_count++;
      until_strobe = 3;
      if (gap_every != 0 && strobe_count % gap_every == 0) begin
        until_strobe += gap_cycles;
      end
      fe_strobe = '1;
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (segment_pending[band] && `ACQ_SOURCE_RST_N && next_t % PAIR_SAMPLES == 0) begin
          segment_pending[band] = 1'b0;
          segment_active[band]  = 1'b1;
          segment_base[band]    = next_t;
        end
        if (segment_active[band] && `ACQ_SOURCE_RST_N && next_t >= segment_base[band] &&
            next_t - segment_base[band] < segment_length[band]) begin
          {fe_i[band], fe_q[band]} = segment[band][next_t-segment_base[band]];
        end else begin
          fe_i[band] = '0;
          fe_q[band] = '0;
        end
      end
    end else begin
      fe_strobe = '0;
    end
  end

  // The segment starts playing at the next pair boundary, once
  // segment_pending falls
  task automatic load_segment(longint band, longint length, string path);
    if (length > SEGMENT_MAX) begin
      $fatal(1, "segment of %0d samples is longer than %0d", length, SEGMENT_MAX);
    end
    segment_active[band] = 1'b0;
    segment_pending[band] = 1'b0;
    segment_load = segment[band];
    $readmemh(path, segment_load, 0, int'(length) - 1);
    segment[band] = segment_load;
    segment_length[band] = int'(length);
    segment_pending[band] = 1'b1;
  endtask
