// =============================================================================
// tb_term_seq.sv : terminal sequencer schedule at every N_MAX
// =============================================================================
// verilator coverage_off

module tb_term_seq;

  localparam int SIZES = 4;
  localparam int N_MAX[SIZES] = '{32, 64, 128, 256};

  logic [SIZES-1:0] done;
  int               checks[SIZES];
  int               errors[SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    term_seq_bench #(
        .N_MAX(N_MAX[size])
    ) u_bench (
        .done  (done[size]),
        .checks(checks[size]),
        .errors(errors[size])
    );
  end

  initial begin
    int total_checks;
    int total_errors;
    bit every_size;
    wait (done == '1);
    total_checks = 0;
    total_errors = 0;
    every_size   = 1'b1;
    foreach (checks[size]) begin
      $display("N_MAX=%0d: %0d checks, %0d errors", N_MAX[size], checks[size], errors[size]);
      total_checks += checks[size];
      total_errors += errors[size];
      every_size &= checks[size] > 0;
    end
    if (total_errors == 0 && every_size) $display("PASS term_seq checks=%0d", total_checks);
    else $fatal(1, "FAIL term_seq errors=%0d checks=%0d", total_errors, total_checks);
    $finish;
  end

endmodule
