// =============================================================================
// pz_seq_delay.sv : fixed delay of a sequencer event
// =============================================================================

module pz_seq_delay
  import pz_pkg::*;
#(
    parameter int  DEPTH  = 1,
    parameter type data_t = logic
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic  in_valid,
    input data_t in_data,

    output logic  out_valid,
    output data_t out_data
);

  // ===========================================================================
  // Shift register
  // ===========================================================================

  logic  [DEPTH-1:0] valid_q;
  data_t             data_q  [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int stage = 0; stage < DEPTH; stage++) begin
        data_q[stage] <= '0;
      end
    end else begin
      valid_q[0] <= in_valid;
      data_q[0]  <= in_valid ? in_data : data_q[0];
      for (int stage = 1; stage < DEPTH; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        data_q[stage]  <= valid_q[stage-1] ? data_q[stage-1] : data_q[stage];
      end
    end
  end

  assign out_valid = valid_q[DEPTH-1];
  assign out_data  = data_q[DEPTH-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (DEPTH < 1) begin : g_depth_check
    $error("pz_seq_delay: DEPTH must be at least 1");
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##DEPTH out_valid);

endmodule
