// =============================================================================
// tb_comb_64.sv : soft-combining testbench at N_MAX = 64
// =============================================================================
// verilator coverage_off

module tb_comb_64;
  import pz_pkg::*;

  tb_comb #(
      .N_MAX(64),
      .NB   (LINK_NB),
      .NAME ("comb_64")
  ) u_tb ();

endmodule
