// =============================================================================
// tb_link_top_n64.sv : link top testbench at N_MAX = 64
// =============================================================================

module tb_link_top_n64;

  tb_link_top #(
      .N_MAX(64),
      .NAME ("link_top_n64")
  ) u_bench ();

endmodule
