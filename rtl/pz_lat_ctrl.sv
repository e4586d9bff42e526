// =============================================================================
// pz_lat_ctrl.sv : natural latency, total check and due cycle
// =============================================================================

module pz_lat_ctrl
  import pz_pkg::*;
#(
    parameter int BUILD = 1
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    output logic [TOTAL_W-1:0] natural_latency,

    // The link build's latency does not depend on the codes, so only the
    // delay fields are read.
    // verilator lint_off UNUSEDSIGNAL
    input  pz_cfg_t chk_cfg,
    output logic    chk_ok,

    input  pz_cfg_t              blk_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic    [TIME_W-1:0] blk_due
);

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int BUILD_LINK = 1;
  localparam int LINK_NATURAL = link_latency();
  localparam logic [TOTAL_W-1:0] TOTAL_MIN = TOTAL_W'(LINK_NATURAL);
  localparam logic [TOTAL_W-1:0] TOTAL_MAX = TOTAL_W'(LINK_NATURAL + LINK_P_MAX);

  if (BUILD != BUILD_LINK) begin : g_build_check
    $error("pz_lat_ctrl: only the link build latency is implemented");
  end

  assign natural_latency = TOTAL_MIN;

  // ===========================================================================
  // Total range check
  // ===========================================================================

  assign chk_ok = !chk_cfg.const_delay
      || (chk_cfg.total >= TOTAL_MIN && chk_cfg.total <= TOTAL_MAX);

  // ===========================================================================
  // Due cycle
  // ===========================================================================

  logic [TIME_W-1:0] blk_delay;

  assign blk_delay = blk_cfg.const_delay ? TIME_W'(blk_cfg.total) : TIME_W'(TOTAL_MIN);
  assign blk_due   = now + blk_delay;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // pz_regs only ever offers a checked configuration
  a_blk_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_delay >= TIME_W'(TOTAL_MIN) && blk_delay <= TIME_W'(TOTAL_MAX));

  a_chk_off_passes :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_cfg.const_delay |-> chk_ok);

endmodule
