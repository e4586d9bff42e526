// =============================================================================
// pz_input_cover.sv : block framing cover points at the input formatter
// =============================================================================

module pz_input_cover
  import pz_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    s_axis_tready,
    input pz_cfg_t cfg_blk,
    input logic    blk_start,
    input logic    blk_done,
    input logic    blk_abort
);

  // ===========================================================================
  // Block state
  // ===========================================================================

  // An abort is followed directly by a good block when the next block starts
  // in the abort cycle or in the first later cycle with s_axis_tready high,
  // and that block completes.
  logic open;
  logic open_t2;
  logic after_abort;
  logic aborted_t2;
  logic follower;
  logic abort_then_good;
  logic abort_then_good_t2;

  initial begin
    open               = 1'b0;
    open_t2            = 1'b0;
    after_abort        = 1'b0;
    aborted_t2         = 1'b0;
    follower           = 1'b0;
    abort_then_good    = 1'b0;
    abort_then_good_t2 = 1'b0;
  end

  // The t = 2 variant asks that the aborted block has a t = 2 code on
  // either axis.
  always @(posedge clk) begin
    abort_then_good    = 1'b0;
    abort_then_good_t2 = 1'b0;
    if (!rst_n) begin
      open        = 1'b0;
      after_abort = 1'b0;
      follower    = 1'b0;
    end else begin
      if (follower && blk_done) begin
        abort_then_good    = 1'b1;
        abort_then_good_t2 = aborted_t2;
      end
      if (blk_done || blk_abort) begin
        open     = 1'b0;
        follower = 1'b0;
      end

      if (blk_abort) begin
        aborted_t2  = open_t2;
        follower    = blk_start;
        after_abort = !blk_start;
      end else if (after_abort && s_axis_tready) begin
        follower    = blk_start;
        after_abort = 1'b0;
      end
      if (blk_start) begin
        open    = 1'b1;
        open_t2 = cfg_blk.row.t_m1 || cfg_blk.col.t_m1;
      end
    end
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

  c_abort_then_good :
  cover property (@(posedge clk) disable iff (!rst_n) abort_then_good);

  c_t2_abort_then_good :
  cover property (@(posedge clk) disable iff (!rst_n) abort_then_good_t2);

  c_reset_in_block :
  cover property (@(posedge clk) !rst_n && open);

endmodule
