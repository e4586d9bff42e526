// =============================================================================
// tb_out_stage_term.sv : output stage testbench at terminal size
// =============================================================================
// verilator coverage_off

module tb_out_stage_term;
  import pz_pkg::*;

  // latency and pad written out, not taken from the RTL package, and no soft
  // output
  tb_out_stage #(
      .SOFT       (1'b0),
      .N_MAX      (TERM_N_MAX),
      .L_OUT      (400),
      .P_MAX      (65536),
      .BEAT_DEPTH (TERM_OUT_BEATS),
      .BLOCK_DEPTH(TERM_OUT_BLOCKS),
      .MAX_CYCLES (400000),
      .NAME       ("out_stage_term")
  ) u_bench ();

endmodule
