// =============================================================================
// tb_tmem_flow_sva.sv : transpose flow proof properties run in simulation
// =============================================================================
// verilator coverage_off

module tb_tmem_flow_sva;
  import pz_pkg::*;

  localparam int SIZES = 2;
  localparam int TRIALS = 300;
  localparam int RD_LAT = 5;
  localparam int DELAY_MIN = 33;
  localparam int DEPTH_OF[SIZES] = '{34, 49};
  localparam int DELAY_MAX_OF[SIZES] = '{37, 67};

  logic clk;
  int   checks  [SIZES];
  bit   done    [SIZES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // One harness per depth, each with its own random trials
  // ===========================================================================

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    logic              rst_n;
    logic [TIME_W-1:0] now;
    logic [       1:0] lead_beats;
    logic [LANE_W-1:0] probe_line;
    logic [LANE_W-1:0] probe_lane;
    logic [       6:0] delay;
    logic              check;

    tmem_flow_bench #(
        .DEPTH    (DEPTH_OF[size]),
        .RD_LAT   (RD_LAT),
        .DELAY_MIN(DELAY_MIN),
        .DELAY_MAX(DELAY_MAX_OF[size])
    ) u_harness (
        .clk       (clk),
        .rst_n     (rst_n),
        .now       (now),
        .lead_beats(lead_beats),
        .probe_line(probe_line),
        .probe_lane(probe_lane),
        .delay     (delay),
        .check     (check)
    );

    always @(posedge clk) begin
      if (check) begin
        checks[size]++;
      end
    end

    // Each trial starts from reset, which also lands in the blocks of zeros
    // that follow the probed block.
    initial begin
      int span;
      checks[size] = 0;
      done[size]   = 1'b0;
      rst_n        = 1'b0;
      now          = TIME_W'($urandom);
      lead_beats   = '0;
      probe_line   = '0;
      probe_lane   = '0;
      delay        = 7'(DELAY_MIN);
      /*verilator unroll_disable*/
      for (int trial = 0; trial < TRIALS; trial++) begin
        @(negedge clk);
        rst_n      = 1'b0;
        now        = now + 1'b1;
        lead_beats = 2'($urandom);
        probe_line = LANE_W'($urandom);
        probe_lane = LANE_W'($urandom);
        delay      = 7'(DELAY_MIN + int'($urandom_range(DELAY_MAX_OF[size] - DELAY_MIN)));
        @(negedge clk);
        now   = now + 1'b1;
        rst_n = 1'b1;
        span  = int'(lead_beats) + int'(delay) + RD_LAT + LANES + 4;
        repeat (span) begin
          @(negedge clk);
          now = now + 1'b1;
        end
      end
      // held in reset while the other harness finishes
      @(negedge clk);
      rst_n      = 1'b0;
      done[size] = 1'b1;
      forever begin
        now = now + 1'b1;
        @(negedge clk);
      end
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // cycles that the transpose checker of each harness ran out of reset
  int unsigned checker_cycles[SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_checker
    assign checker_cycles[size] = g_size[size].u_harness.u_dut.u_tmem_chk.checked_cycles;
  end

  // A failed harness assertion stops the run with an error of its own.
  initial begin
    int total;
    wait (done[0] && done[1]);
    total = 0;
    for (int size = 0; size < SIZES; size++) begin
      $display("DEPTH %0d: %0d read beats checked", DEPTH_OF[size], checks[size]);
      if (checker_cycles[size] == 0) begin
        $fatal(1, "DEPTH %0d: pz_tmem_chk checked no cycle out of reset", DEPTH_OF[size]);
      end
      if (checks[size] != TRIALS * LANES) begin
        $fatal(1, "DEPTH %0d: %0d read beats checked, %0d expected", DEPTH_OF[size],
               checks[size], TRIALS * LANES);
      end
      total += checks[size];
    end
    $display("PASS tmem_flow_sva checks=%0d", total);
    $finish;
  end

endmodule
