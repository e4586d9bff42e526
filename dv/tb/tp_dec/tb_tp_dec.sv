// =============================================================================
// tb_tp_dec.sv : test-pattern decoder testbench
// =============================================================================
// verilator coverage_off

module tb_tp_dec;

  import pz_pkg::*;

  localparam int TIMEOUT_CYCLES = 200_000;

  logic clk;
  logic small_done;
  logic link_done;
  logic term_done;
  int   small_checks;
  int   link_checks;
  int   term_checks;
  int   small_errors;
  int   link_errors;
  int   term_errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Benches for both builds and the smallest size
  // ===========================================================================

  // The sizes take the magnitudes of a line with the line, at the fold stage
  // and between the two.
  tp_dec_bench #(
      .N_MAX  (32),
      .MAG_LAG(3)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .checks(small_checks),
      .errors(small_errors)
  );

  tp_dec_bench #(
      .N_MAX  (LINK_N_MAX),
      .MAG_LAG(0)
  ) u_link (
      .clk   (clk),
      .done  (link_done),
      .checks(link_checks),
      .errors(link_errors)
  );

  tp_dec_bench #(
      .N_MAX  (TERM_N_MAX),
      .MAG_LAG(8)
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
    fork
      wait (small_done === 1'b1 && link_done === 1'b1 && term_done === 1'b1);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    disable fork;

    $display("N_MAX = 32: %0d checks, %0d errors", small_checks, small_errors);
    $display("link build: %0d checks, %0d errors", link_checks, link_errors);
    $display("terminal build: %0d checks, %0d errors", term_checks, term_errors);
    if (small_errors == 0 && link_errors == 0 && term_errors == 0 && small_checks > 0 &&
        link_checks > 0 && term_checks > 0) begin
      $display("PASS tp_dec checks=%0d", small_checks + link_checks + term_checks);
    end else begin
      $error("FAIL tp_dec");
    end
    $finish;
  end

endmodule
