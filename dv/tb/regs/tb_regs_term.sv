// =============================================================================
// tb_regs_term.sv : register testbench in the terminal build
// =============================================================================

module tb_regs_term;

  tb_regs #(.BUILD(2)) build ();

endmodule
