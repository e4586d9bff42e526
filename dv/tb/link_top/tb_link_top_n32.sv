// =============================================================================
// tb_link_top_n32.sv : link top testbench at N_MAX = 32
// =============================================================================

module tb_link_top_n32;

  tb_link_top #(
      .N_MAX(32),
      .NAME ("link_top_n32")
  ) u_bench ();

endmodule
