// =============================================================================
// tb_tmem_term_n64.sv : terminal transpose testbench at N_MAX = 64
// =============================================================================

module tb_tmem_term_n64;

  tb_tmem_term #(
      .N_MAX(64),
      .NAME ("tmem_term_n64")
  ) u_bench ();

endmodule
