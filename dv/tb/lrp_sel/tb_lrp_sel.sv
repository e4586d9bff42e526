// =============================================================================
// tb_lrp_sel.sv : least-reliable-position selector testbench
// =============================================================================
// verilator coverage_off

module tb_lrp_sel;

  import pz_pkg::*;

  localparam int TIMEOUT_CYCLES = 200_000;

  logic clk;
  logic link_done;
  logic term_done;
  int   link_checks;
  int   term_checks;
  int   link_errors;
  int   term_errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Benches for both builds
  // ===========================================================================

  lrp_sel_bench #(
      .N_MAX(LINK_N_MAX)
  ) u_link (
      .clk   (clk),
      .done  (link_done),
      .checks(link_checks),
      .errors(link_errors)
  );

  lrp_sel_bench #(
      .N_MAX(TERM_N_MAX)
  ) u_term (
      .clk   (clk),
      .done  (term_done),
      .checks(term_checks),
      .errors(term_errors)
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================

  initial begin
    bit checker_idle;
    fork
      wait (link_done === 1'b1 && term_done === 1'b1);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    disable fork;

    $display("link build: %0d checks, %0d errors", link_checks, link_errors);
    $display("terminal build: %0d checks, %0d errors", term_checks, term_errors);
    checker_idle = u_link.u_dut.u_lrp_sel_chk.checked_cycles == 0
        || u_term.u_dut.u_lrp_sel_chk.checked_cycles == 0;
    if (checker_idle) $display("ERROR: pz_lrp_sel_chk checked no cycle out of reset");
    if (!checker_idle && link_errors == 0 && term_errors == 0 && link_checks > 0
        && term_checks > 0) begin
      $display("PASS lrp_sel checks=%0d", link_checks + term_checks);
    end else begin
      $error("FAIL lrp_sel");
    end
    $finish;
  end

endmodule
