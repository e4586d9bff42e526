// =============================================================================
// tb_fifo.sv : RAM FIFO testbench at the sizes of both builds
// =============================================================================
// verilator coverage_off

module tb_fifo;
  import pz_pkg::*;

  localparam int HALF = 5;
  localparam int BENCHES = 8;
  localparam int TIMEOUT_CYCLES = 2_000_000;

  // entry widths of the stores, from the output stage
  localparam int BEAT_W = LANES + 2;
  localparam int SOFT_BEAT_W = LANES + M_SOFT_W + 2;
  localparam int FIFO_W = LANES + M_SOFT_W;
  localparam int BLOCK_W = TIME_W + $bits(status_t) + TAG_W;
  localparam int HEADER_W = $bits(status_t) + TAG_W;
  localparam int READ_W = 72;

  logic               clk = 1'b0;
  logic [BENCHES-1:0] done;
  int                 checks     [BENCHES];
  int                 errors     [BENCHES];

  always #HALF clk = ~clk;

  // ===========================================================================
  // Stores in RAM
  // ===========================================================================

  fifo_bench #(
      .WIDTH (BEAT_W),
      .DEPTH (TERM_OUT_BEATS),
      .CYCLES(100_000),
      .SEED  (11),
      .NAME  ("terminal release buffer")
  ) u_term_beats (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  fifo_bench #(
      .WIDTH   (BLOCK_W),
      .DEPTH   (TERM_OUT_BLOCKS),
      .HEAD_REG(1'b1),
      .CYCLES  (40_000),
      .SEED    (12),
      .NAME    ("terminal block queue")
  ) u_term_blocks (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  fifo_bench #(
      .WIDTH   (READ_W),
      .DEPTH   (66),
      .HEAD_REG(1'b1),
      .CYCLES  (40_000),
      .SEED    (13),
      .NAME    ("terminal reader queue")
  ) u_term_reader (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  fifo_bench #(
      .WIDTH (HEADER_W),
      .DEPTH (64),
      .CYCLES(40_000),
      .SEED  (14),
      .NAME  ("header queue")
  ) u_headers (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  fifo_bench #(
      .WIDTH (SOFT_BEAT_W),
      .DEPTH (LINK_OUT_BEATS),
      .CYCLES(40_000),
      .SEED  (15),
      .NAME  ("link release buffer")
  ) u_link_beats (
      .clk   (clk),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  fifo_bench #(
      .WIDTH   (BLOCK_W),
      .DEPTH   (LINK_OUT_BLOCKS),
      .HEAD_REG(1'b1),
      .CYCLES  (40_000),
      .SEED    (16),
      .NAME    ("link block queue")
  ) u_link_blocks (
      .clk   (clk),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  // The output FIFO's beats feed m_axis, where a word held but not at the
  // head would drop tvalid inside a frame.
  fifo_bench #(
      .WIDTH     (FIFO_W),
      .DEPTH     (64),
      .CYCLES    (40_000),
      .SEED      (17),
      .MAX_HIDDEN(0),
      .NAME      ("link output FIFO")
  ) u_link_out (
      .clk   (clk),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  fifo_bench #(
      .WIDTH     (LANES),
      .DEPTH     (64),
      .MACRO_BITS(1024),
      .CYCLES    (40_000),
      .SEED      (18),
      .MAX_HIDDEN(0),
      .NAME      ("output FIFO in RAM without soft output")
  ) u_hard_out (
      .clk   (clk),
      .done  (done[7]),
      .checks(checks[7]),
      .errors(errors[7])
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
      $display("PASS fifo checks=%0d", total_checks);
    end else begin
      $error("FAIL fifo, %0d errors", total_errors);
    end
    $finish;
  end

endmodule
