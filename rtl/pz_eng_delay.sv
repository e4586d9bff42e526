// =============================================================================
// pz_eng_delay.sv : fixed delay line with abort by sequence
// =============================================================================

module pz_eng_delay
  import pz_pkg::*;
#(
    parameter int  DEPTH  = 4,
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic  [SEQ_W-1:0] in_seq,
    input data_t             in_data,

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    // stage k is in_* delayed by k + 1 cycles
    output logic  [DEPTH-1:0] stage_valid,
    output data_t             stage_data [DEPTH]
);

  // ===========================================================================
  // Stages
  // ===========================================================================

  logic [DEPTH-1:0][SEQ_W-1:0] stage_seq;
  logic [DEPTH-1:0]            stage_kill;
  logic                        in_kill;

  assign in_kill = abort_valid && in_seq == abort_seq;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      stage_kill[k] = abort_valid && stage_seq[k] == abort_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_seq   <= '0;
    end else begin
      stage_valid[0] <= in_valid && !in_kill;
      stage_seq[0]   <= in_seq;
      for (int k = 1; k < DEPTH; k++) begin
        stage_valid[k] <= stage_valid[k-1] && !stage_kill[k-1];
        stage_seq[k]   <= stage_seq[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_data[0] <= in_data;
    for (int k = 1; k < DEPTH; k++) begin
      stage_data[k] <= stage_data[k-1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    if (DEPTH < 1) $error("pz_eng_delay: DEPTH must be at least 1");
  end

  // An aborted entry never reaches the next stage.
  for (genvar k = 1; k < DEPTH; k++) begin : g_abort
    a_kill :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[k-1] && stage_kill[k-1] |=> !stage_valid[k]);
  end

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
