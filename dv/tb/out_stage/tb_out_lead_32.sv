// =============================================================================
// tb_out_lead_32.sv : packing lead testbench at N_MAX = 32
// =============================================================================
// verilator coverage_off

module tb_out_lead_32;

  tb_out_lead #(
      .N_MAX(32),
      .NAME ("out_lead_32")
  ) u_bench ();

endmodule
