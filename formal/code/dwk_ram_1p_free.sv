// =============================================================================
// dwk_ram_1p_free.sv : RAM wrapper with free read data, for proofs
// =============================================================================

module dwk_ram_1p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Arbitration does not depend on the stored words, so every read returns
  // whatever the solver picks
  (* anyseq *) logic [WIDTH-1:0] any_word;

  logic unused_inputs;

  assign rdata = any_word;
  assign unused_inputs = ^{clk, en, we, addr, wdata};

endmodule
