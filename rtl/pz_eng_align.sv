// =============================================================================
// pz_eng_align.sv : variable delay of line results
// =============================================================================

module pz_eng_align
  import pz_pkg::*;
#(
    parameter int  MAX_DELAY = 3,
    parameter type data_t    = logic,

    localparam int DELAY_W = $clog2(MAX_DELAY + 1)
) (
    input logic clk,
    input logic rst_n,

    // out_* follows in_* by in_delay + 1 cycles
    input logic                in_valid,
    input logic  [DELAY_W-1:0] in_delay,
    input logic  [  SEQ_W-1:0] in_seq,
    input data_t               in_data,

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    output logic  out_valid,
    output data_t out_data
);

  logic in_kill;

  assign in_kill = abort_valid && in_seq == abort_seq;

  // ===========================================================================
  // Holding stages
  // ===========================================================================

  // Entry k has waited k + 1 cycles and leaves when its count reaches zero.
  // Callers give each entry a distinct exit cycle, so at most one leaves.
  logic  [MAX_DELAY-1:0]              hold_valid;
  logic  [MAX_DELAY-1:0][DELAY_W-1:0] hold_left;
  logic  [MAX_DELAY-1:0][  SEQ_W-1:0] hold_seq;
  data_t                              hold_data  [MAX_DELAY];
  logic  [MAX_DELAY-1:0]              hold_due;
  logic  [MAX_DELAY-1:0]              hold_kill;

  always_comb begin
    for (int k = 0; k < MAX_DELAY; k++) begin
      hold_kill[k] = abort_valid && hold_seq[k] == abort_seq;
      hold_due[k]  = hold_valid[k] && hold_left[k] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= '0;
      hold_left  <= '0;
      hold_seq   <= '0;
    end else begin
      hold_valid[0] <= in_valid && in_delay != '0 && !in_kill;
      hold_left[0]  <= in_delay - 1'b1;
      hold_seq[0]   <= in_seq;
      for (int k = 1; k < MAX_DELAY; k++) begin
        hold_valid[k] <= hold_valid[k-1] && !hold_due[k-1] && !hold_kill[k-1];
        hold_left[k]  <= hold_left[k-1] - 1'b1;
        hold_seq[k]   <= hold_seq[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_data[0] <= in_data;
    for (int k = 1; k < MAX_DELAY; k++) begin
      hold_data[k] <= hold_data[k-1];
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic  leave_valid;
  data_t leave_data;

  always_comb begin
    leave_valid = in_valid && in_delay == '0 && !in_kill;
    leave_data  = in_data;
    for (int k = 0; k < MAX_DELAY; k++) begin
      if (hold_due[k]) begin
        leave_valid = !hold_kill[k];
        leave_data  = hold_data[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= leave_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= leave_data;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    if (MAX_DELAY < 1) $error("pz_eng_align: MAX_DELAY must be at least 1");
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_delay_range :
  assert property (in_valid |-> int'(in_delay) <= MAX_DELAY);

  a_one_leaves :
  assert property ($onehot0({hold_due, in_valid && in_delay == '0}));

  // every entry leaves before it would run off the last stage
  a_no_overrun :
  assert property (!hold_valid[MAX_DELAY-1] || hold_due[MAX_DELAY-1]);

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
