// =============================================================================
// dwk_fill_if.sv : acquisition reads of the band code SRAM
// =============================================================================

interface dwk_fill_if #(
    parameter int NUM_BANDS = 2
);
  import dwk_pkg::*;

  logic [  NUM_BANDS-1:0]                  req;
  logic [CODE_ADDR_W-1:0]                  addr;
  logic [  NUM_BANDS-1:0]                  grant;
  logic [  NUM_BANDS-1:0]                  valid;
  logic [  NUM_BANDS-1:0][CODE_WORD_W-1:0] data;

  modport master(output req, addr, input grant, valid, data);
  modport slave(input req, addr, output grant, valid, data);
endinterface
