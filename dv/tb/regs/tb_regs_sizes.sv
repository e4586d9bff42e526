// =============================================================================
// tb_regs_sizes.sv : register testbench of every build and size
// =============================================================================

module tb_regs_sizes;

  tb_regs #(.BUILD(1)) link ();

  tb_regs #(
      .BUILD(1),
      .N_MAX(32)
  ) link_32 ();

  tb_regs #(
      .BUILD(1),
      .N_MAX(64)
  ) link_64 ();

  tb_regs #(.BUILD(2)) terminal ();

  tb_regs #(
      .BUILD(2),
      .N_MAX(64)
  ) terminal_64 ();

endmodule
