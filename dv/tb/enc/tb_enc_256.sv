// =============================================================================
// tb_enc_256.sv : encoder testbench at N_MAX = 256
// =============================================================================

module tb_enc_256;
  import pz_pkg::*;

  tb_enc #(
      .N_MAX(TERM_N_MAX),
      .TEST ("enc_256")
  ) u_bench ();

endmodule
