// =============================================================================
// tb_hi_engine_32.sv : engine testbench at one beat per line
// =============================================================================
// verilator coverage_off

module tb_hi_engine_32;
  import pz_pkg::*;

  tb_hi_engine #(
      .N_MAX(code_n(CODE_32)),
      .TEST ("hi_engine_32")
  ) u_bench ();

endmodule
