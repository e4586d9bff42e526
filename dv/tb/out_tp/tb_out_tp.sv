// =============================================================================
// tb_out_tp.sv : output transpose and reader testbench
// =============================================================================
// verilator coverage_off

module tb_out_tp;

  localparam int HALF = 5;
  localparam int BENCHES = 7;
  localparam int TIMEOUT_CYCLES = 2_000_000;

  logic               clk = 1'b0;
  logic [BENCHES-1:0] done;
  int                 checks     [BENCHES];
  int                 errors     [BENCHES];

  always #HALF clk = ~clk;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  out_tp_bench #(
      .N_MAX     (32),
      .SOFT      (1'b1),
      .MACRO_BITS(1024),
      .BLOCKS    (200),
      .SEED      (31),
      .NAME      ("soft at N_MAX = 32")
  ) u_bench_0 (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  out_tp_bench #(
      .N_MAX     (32),
      .SOFT      (1'b0),
      .MACRO_BITS(1024),
      .BLOCKS    (200),
      .SEED      (32),
      .NAME      ("hard at N_MAX = 32")
  ) u_bench_1 (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  out_tp_bench #(
      .N_MAX     (64),
      .SOFT      (1'b1),
      .MACRO_BITS(1024),
      .BLOCKS    (80),
      .SEED      (33),
      .NAME      ("soft at N_MAX = 64")
  ) u_bench_2 (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  out_tp_bench #(
      .N_MAX     (128),
      .SOFT      (1'b1),
      .MACRO_BITS(1024),
      .BLOCKS    (40),
      .SEED      (34),
      .NAME      ("link, soft")
  ) u_bench_3 (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  out_tp_bench #(
      .N_MAX     (128),
      .SOFT      (1'b0),
      .MACRO_BITS(1024),
      .BLOCKS    (40),
      .SEED      (35),
      .NAME      ("link, hard")
  ) u_bench_4 (
      .clk   (clk),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  out_tp_bench #(
      .N_MAX     (256),
      .SOFT      (1'b0),
      .MACRO_BITS(1024),
      .BLOCKS    (16),
      .SEED      (36),
      .NAME      ("terminal, hard")
  ) u_bench_5 (
      .clk   (clk),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  out_tp_bench #(
      .N_MAX     (256),
      .SOFT      (1'b1),
      .MACRO_BITS(1024),
      .BLOCKS    (12),
      .SEED      (37),
      .NAME      ("soft at N_MAX = 256")
  ) u_bench_6 (
      .clk   (clk),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================

  initial begin
    int total_checks;
    int total_errors;

    fork
      wait (&done === 1'b1);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "timeout after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    disable fork;

    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS out_tp checks=%0d", total_checks);
    end else begin
      $error("FAIL out_tp, %0d errors", total_errors);
    end
    $finish;
  end

endmodule
