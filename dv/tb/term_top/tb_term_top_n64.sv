// =============================================================================
// tb_term_top_n64.sv : terminal top testbench at N_MAX = 64
// =============================================================================

module tb_term_top_n64;

  tb_term_top #(
      .N_MAX(64),
      .NAME ("term_top_n64")
  ) u_bench ();

endmodule
