// =============================================================================
// pz_decode_cover.sv : lines without a codeword at the pattern decoder
// =============================================================================

module pz_decode_cover
  import pz_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 out_valid,
    input cand_t [PATTERNS-1:0] out_cand
);

  logic [PATTERNS-1:0] codewords;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) codewords[t] = out_cand[t].valid;
  end

  c_no_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && codewords == '0);

endmodule
