// =============================================================================
// dwk_dec_if.sv : decimated acquisition samples from the front end
// =============================================================================

interface dwk_dec_if;
  import dwk_pkg::*;

  // Selection by the acquisition engine
  logic                   band;
  logic [DEC_SHIFT_W-1:0] shift;

  // Decimated output, one strobe per 4.092 Msps sample
  logic                   valid;
  logic                   first;
  logic [ DEC_CODE_W-1:0] sample_i;
  logic [ DEC_CODE_W-1:0] sample_q;
  logic [     TIME_W-1:0] t_first;

  modport source(input band, shift, output valid, first, sample_i, sample_q, t_first);
  modport sink(output band, shift, input valid, first, sample_i, sample_q, t_first);
endinterface
