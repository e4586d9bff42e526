// =============================================================================
// tb_out_lead_64.sv : packing lead testbench at N_MAX = 64
// =============================================================================
// verilator coverage_off

module tb_out_lead_64;

  tb_out_lead #(
      .N_MAX(64),
      .NAME ("out_lead_64")
  ) u_bench ();

endmodule
