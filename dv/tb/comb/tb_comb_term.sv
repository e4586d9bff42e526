// =============================================================================
// tb_comb_term.sv : soft-combining testbench at the terminal build's size
// =============================================================================
// verilator coverage_off

module tb_comb_term;
  import pz_pkg::*;

  tb_comb #(
      .N_MAX(TERM_N_MAX),
      .NB   (TERM_NB),
      .NAME ("comb_term")
  ) u_tb ();

endmodule
