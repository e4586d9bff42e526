// =============================================================================
// pz_soft_cover.sv : soft value cover points at the last engine
// =============================================================================

module pz_soft_cover
  import pz_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         out_valid,
    input logic [LANES-1:0]             d,
    input logic [LANES-1:0][SOFT_W-1:0] soft_value,
    input logic                         codeword,
    input logic                         gamma_line,
    input logic [LANES-1:0]             gap,
    input logic [LANES-1:0]             fixed
);

  // ===========================================================================
  // Lanes of the output beat
  // ===========================================================================

  logic [LANES-1:0] live;
  logic [LANES-1:0] sign_flip;

  // Zero has no sign, so it never counts as a flip.
  always_comb begin
    live = out_valid ? ~fixed : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sign_flip[lane] = live[lane] && soft_value[lane] != '0 &&
          soft_value[lane][SOFT_W-1] != d[lane];
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points and assertions
  // ===========================================================================

  c_soft_gap :
  cover property (@(posedge clk) disable iff (!rst_n) |(live & gap));

  c_soft_beta :
  cover property (@(posedge clk) disable iff (!rst_n) codeword && !gamma_line && |(live & ~gap));

  c_soft_gamma :
  cover property (@(posedge clk) disable iff (!rst_n) gamma_line && |live);

  c_soft_no_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) !codeword && |live);

  c_soft_sign_flip :
  cover property (@(posedge clk) disable iff (!rst_n) |sign_flip);

  // a flipped sign comes only from a constant F
  a_flip_constant :
  assert property (@(posedge clk) disable iff (!rst_n) (sign_flip & gap) == '0);

  // no gap on a line without a codeword or on a gamma line
  a_gap_line :
  assert property (@(posedge clk) disable iff (!rst_n) |(live & gap) |-> codeword && !gamma_line);

endmodule
