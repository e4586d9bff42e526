// =============================================================================
// pz_fifo_cover.sv : output FIFO full
// =============================================================================

module pz_fifo_cover (
    input logic clk,
    input logic rst_n,
    input logic full,
    input logic pop
);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && !pop);

endmodule
