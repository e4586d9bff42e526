// =============================================================================
// tb_lrp_sel_sva.sv : selector proof properties run in simulation
// =============================================================================
// verilator coverage_off

module tb_lrp_sel_sva;

  import pz_pkg::*;

  localparam int SIZES = 3;
  localparam int N_MAX_OF[SIZES] = '{32, LINK_N_MAX, TERM_N_MAX};
  localparam int TIMEOUT_CYCLES = 200_000;

  logic             clk;
  logic [SIZES-1:0] done;
  int               checks[SIZES];
  int               ranked[SIZES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // One bench per build size
  // ===========================================================================

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    lrp_sel_sva_bench #(
        .N_MAX(N_MAX_OF[size]),
        .SEED (size + 1)
    ) u_bench (
        .clk   (clk),
        .done  (done[size]),
        .checks(checks[size]),
        .ranked(ranked[size])
    );
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // cycles that the selector checker of each bench ran out of reset
  int unsigned checker_cycles[SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_checker
    assign checker_cycles[size] = g_size[size].u_bench.u_harness.u_dut.u_lrp_sel_chk.checked_cycles;
  end

  // A failed harness assertion stops the run with an error of its own.
  initial begin
    int total;
    bit empty;
    fork
      wait (done === '1);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    disable fork;

    total = 0;
    empty = 1'b0;
    for (int size = 0; size < SIZES; size++) begin
      $display("N_MAX %0d: %0d results checked, %0d with a ranked probe", N_MAX_OF[size],
               checks[size], ranked[size]);
      empty |= checks[size] == 0 || ranked[size] == 0;
      if (checker_cycles[size] == 0) begin
        $fatal(1, "N_MAX %0d: pz_lrp_sel_chk checked no cycle out of reset", N_MAX_OF[size]);
      end
      total += checks[size];
    end
    if (empty) $fatal(1, "a build size had no result checked");
    $display("PASS lrp_sel_sva checks=%0d", total);
    $finish;
  end

endmodule
