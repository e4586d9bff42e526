// =============================================================================
// pz_input_cover.sv : block framing cover points at the input formatter
// =============================================================================

module pz_input_cover
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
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

  // E1 gives a block's first beat FIRST_OUT cycles after its start, in the
  // cycle in which an abort signalled at that offset reaches it, so a block cut
  // after n beats has written n - FIRST_OUT + 1 beats into T1. The odd flag
  // holds when the last block to write into T1 was cut after an odd number of
  // whole lines.
  localparam int L_FMT = 2;
  localparam int L_ENG = N_MAX / LANES + 28;
  localparam int FIRST_OUT = L_FMT + L_ENG;

  function automatic int row_beats(code_cfg_t row);
    return (code_n(row.code) - int'(row.short_len) + LANES - 1) / LANES;
  endfunction

  int unsigned now;
  int unsigned open_start;
  int          open_row_beats;
  int          written;
  logic        odd_written;
  logic        abort_first_out;

  initial begin
    open               = 1'b0;
    open_t2            = 1'b0;
    after_abort        = 1'b0;
    aborted_t2         = 1'b0;
    follower           = 1'b0;
    abort_then_good    = 1'b0;
    abort_then_good_t2 = 1'b0;
    now                = 0;
    open_start         = 0;
    open_row_beats     = 1;
    odd_written        = 1'b0;
    abort_first_out    = 1'b0;
  end

  // The t = 2 variant asks that the aborted block has a t = 2 code on
  // either axis.
  always @(posedge clk) begin
    abort_then_good    = 1'b0;
    abort_then_good_t2 = 1'b0;
    abort_first_out    = 1'b0;
    if (!rst_n) begin
      open        = 1'b0;
      after_abort = 1'b0;
      follower    = 1'b0;
      odd_written = 1'b0;
    end else begin
      now = now + 1;

      // lines of the closing block in T1
      if (open && blk_abort) begin
        written = int'(now - open_start) - FIRST_OUT + 1;
        abort_first_out = written == 1 && odd_written;
        if (written > 0) begin
          odd_written = written % open_row_beats == 0 && (written / open_row_beats) % 2 == 1;
        end
      end
      if (open && blk_done) odd_written = 1'b0;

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
        open           = 1'b1;
        open_t2        = cfg_blk.row.t_m1 || cfg_blk.col.t_m1;
        open_start     = now;
        open_row_beats = row_beats(cfg_blk.row);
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

  c_abort_first_out :
  cover property (@(posedge clk) disable iff (!rst_n) abort_first_out);

endmodule
