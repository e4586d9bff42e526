// =============================================================================
// pz_et_cover.sv : early termination seen at the terminal ports
// =============================================================================

module pz_et_cover
  import pz_pkg::*;
#(
    parameter int USER_W = 101
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // m_axis transfer of the cycle, tuser zero-extended to the full width
    input logic              transfer,
    input logic              first,
    input logic              last,
    input logic [USER_W-1:0] user,

    // model facts of the beat's block, from the expected frame
    input logic [31:0] info,

    // model facts of the cycle, from the stimulus
    input logic       in_bypass,
    input logic [1:0] refused_commit,  // [0] ET_MIN 0, [1] ET_MIN above 8
    input logic       irq
);

  localparam int TRUNCATED = 96;
  localparam int ITER_LSB = 97;
  localparam int REFUSAL_WINDOW = 24;

  // ===========================================================================
  // Block facts
  // ===========================================================================

  logic [ITER_W-1:0] iterations;
  logic [ITER_W-1:0] seen_iterations;
  logic [ITER_W-1:0] converged;
  logic              et_enable;
  logic [ITER_W-1:0] et_min;
  logic              t2_code;
  logic              max_short;
  logic              back_to_back;
  logic [       7:0] t_by_32;
  logic              terminated;
  logic [       7:0] cfg_index;
  logic [       1:0] comb_outcome;

  always_comb begin
    iterations      = info[3:0];
    converged       = info[7:4];
    et_enable       = info[8];
    et_min          = info[15:12];
    t2_code         = info[16];
    max_short       = info[17];
    back_to_back    = info[18];
    t_by_32     = info[31:24];
    seen_iterations = user[ITER_LSB+:ITER_W];
    terminated      = seen_iterations < iterations;
    cfg_index       = user[31:24];
    comb_outcome    = user[19:18];
  end

  // ===========================================================================
  // Frame history
  // ===========================================================================

  logic       frame_terminated;
  logic       previous_terminated;
  logic [7:0] previous_index;
  logic       previous_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_terminated    <= 1'b0;
      previous_terminated <= 1'b0;
      previous_index      <= '0;
      previous_valid      <= 1'b0;
    end else if (transfer && first) begin
      frame_terminated    <= terminated;
      previous_terminated <= terminated;
      previous_index      <= cfg_index;
      previous_valid      <= 1'b1;
    end
  end

  // A refused COMMIT raises CFG_ERROR, so irq rises within the window when
  // the case has cleared IRQ_STATUS before the write.
  logic [1:0] refusal_open;
  int         refusal_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_open <= '0;
      refusal_age  <= 0;
    end else if (refused_commit != '0) begin
      refusal_open <= refused_commit;
      refusal_age  <= 0;
    end else if (refusal_age < REFUSAL_WINDOW) begin
      refusal_age <= refusal_age + 1;
    end else begin
      refusal_open <= '0;
    end
  end

  // The reset point counts only after the first release of reset, so that the
  // values before the first edge never reach it.
  logic armed = 1'b0;

  always @(posedge clk) if (rst_n === 1'b1) armed <= 1'b1;

  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= irq;
  end

  // ===========================================================================
  // Beat classes
  // ===========================================================================

  logic start_beat;
  logic after_first;
  logic after_last_chance;
  logic never_converged;
  logic held_to_min;
  logic off_converged;
  logic paired;
  logic change_after_et;
  logic cut_terminated;

  always_comb begin
    start_beat = transfer && first;
    after_first = start_beat && iterations >= 2 && seen_iterations == 1;
    after_last_chance = start_beat && iterations >= 3 && seen_iterations == iterations - 1;
    never_converged = start_beat && et_enable && iterations >= 2 && converged == '0
        && seen_iterations == iterations;
    held_to_min = start_beat && et_enable && converged != '0 && converged < et_min
        && et_min < iterations && seen_iterations == et_min;
    off_converged = start_beat && !et_enable && converged != '0 && seen_iterations == iterations;
    paired = start_beat && back_to_back && terminated;
    change_after_et = start_beat && previous_valid && previous_terminated
        && cfg_index != previous_index;
    cut_terminated = transfer && last && user[TRUNCATED]
        && (first ? terminated : frame_terminated);
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_et_after_first :
  cover property (@(posedge clk) disable iff (!rst_n) after_first);

  c_et_after_last_chance :
  cover property (@(posedge clk) disable iff (!rst_n) after_last_chance);

  c_et_never :
  cover property (@(posedge clk) disable iff (!rst_n) never_converged);

  c_et_min_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_to_min);

  c_et_off :
  cover property (@(posedge clk) disable iff (!rst_n) off_converged);

  c_et_b2b_i2 :
  cover property (@(posedge clk) disable iff (!rst_n) paired && iterations == 2);

  c_et_b2b_i3 :
  cover property (@(posedge clk) disable iff (!rst_n) paired && iterations == 3);

  c_et_b2b_i8 :
  cover property (@(posedge clk) disable iff (!rst_n) paired && iterations == 8);

  c_et_b2b_t32 :
  cover property (@(posedge clk) disable iff (!rst_n) paired && t_by_32 == 8'd1);

  c_et_b2b_t2048 :
  cover property (@(posedge clk) disable iff (!rst_n) paired && t_by_32 == 8'd64);

  c_et_t2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_beat && t2_code && terminated);

  c_et_change :
  cover property (@(posedge clk) disable iff (!rst_n) change_after_et);

  c_et_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) cut_terminated);

  c_et_reset_in_bypass :
  cover property (@(posedge clk) armed && !rst_n && in_bypass);

  c_et_combined :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_beat && terminated && comb_outcome == COMB_DONE);

  c_et_max_shortening :
  cover property (@(posedge clk) disable iff (!rst_n) start_beat && max_short && terminated);

  c_et_refused_min_zero :
  cover property (@(posedge clk) disable iff (!rst_n) refusal_open[0] && irq && !irq_q);

  c_et_refused_min_high :
  cover property (@(posedge clk) disable iff (!rst_n) refusal_open[1] && irq && !irq_q);

endmodule
