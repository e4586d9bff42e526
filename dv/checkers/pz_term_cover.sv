// =============================================================================
// pz_term_cover.sv : terminal aborts and register reads at the ports
// =============================================================================

module pz_term_cover #(
    parameter int APB_ADDR_W   = 12,
    parameter int ACTIVE_TOTAL = 'h0B4,
    parameter int SETTLE       = 5
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // s_axis handshake
    input logic s_valid,
    input logic s_ready,
    input logic s_start,

    // APB request
    input logic                  psel,
    input logic                  penable,
    input logic [APB_ADDR_W-1:0] paddr,

    // m_axis transfer of the cycle with the model facts of its block
    input logic        transfer,
    input logic        first,
    input logic [31:0] info,

    // model facts of the cycle, from the stimulus
    input logic first_out_abort,
    input logic delay_left
);

  localparam int AFTER_FIRST_OUT = 19;

  // ===========================================================================
  // Cycles since a start that left constant delay
  // ===========================================================================

  int age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= SETTLE + 1;
    else if (delay_left) age <= 1;
    else if (age <= SETTLE) age <= age + 1;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  logic abort_by_gap;
  logic abort_by_start;
  logic total_setup;

  always_comb begin
    abort_by_gap   = first_out_abort && !s_valid;
    abort_by_start = first_out_abort && s_valid && s_start && !s_ready;
    total_setup    = psel && !penable && paddr == APB_ADDR_W'(ACTIVE_TOTAL);
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_abort_first_out_gap :
  cover property (@(posedge clk) disable iff (!rst_n) abort_by_gap);

  c_abort_first_out_start :
  cover property (@(posedge clk) disable iff (!rst_n) abort_by_start);

  c_frame_after_first_out :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && first && info[AFTER_FIRST_OUT]);

  c_total_read_next :
  cover property (@(posedge clk) disable iff (!rst_n) total_setup && age == 1);

  c_total_read_settle :
  cover property (@(posedge clk) disable iff (!rst_n) total_setup && age == SETTLE);

endmodule
