// =============================================================================
// tb_hi_engine_256.sv : engine testbench at the terminal build size
// =============================================================================
// verilator coverage_off

module tb_hi_engine_256;
  import pz_pkg::*;

  tb_hi_engine #(
      .N_MAX(TERM_N_MAX),
      .TEST ("hi_engine_256")
  ) u_bench ();

endmodule
