// =============================================================================
// pz_fifo_cover.sv : output FIFO full
// =============================================================================

module pz_fifo_cover (
    input logic clk,
    input logic rst_n,
    input logic full,
    input logic pop
);

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && !pop);

endmodule
