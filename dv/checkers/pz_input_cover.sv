// =============================================================================
// pz_input_cover.sv : block framing cover points at the input formatter
// =============================================================================

module pz_input_cover (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic blk_start,
    input logic blk_done,
    input logic blk_abort
);

  // ===========================================================================
  // Block state
  // ===========================================================================

  // An abort is followed directly by a good block when the next block starts
  // in the abort cycle or in the first later cycle with s_axis_tready high,
  // and that block completes.
  logic open;
  logic after_abort;
  logic follower;
  logic abort_then_good;

  initial begin
    open            = 1'b0;
    after_abort     = 1'b0;
    follower        = 1'b0;
    abort_then_good = 1'b0;
  end

  always @(posedge clk) begin
    abort_then_good = 1'b0;
    if (!rst_n) begin
      open        = 1'b0;
      after_abort = 1'b0;
      follower    = 1'b0;
    end else begin
      if (follower && blk_done) abort_then_good = 1'b1;
      if (blk_done || blk_abort) begin
        open     = 1'b0;
        follower = 1'b0;
      end

      if (blk_abort) begin
        follower    = blk_start;
        after_abort = !blk_start;
      end else if (after_abort && s_axis_tready) begin
        follower    = blk_start;
        after_abort = 1'b0;
      end
      if (blk_start) open = 1'b1;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_abort_then_good :
  cover property (@(posedge clk) disable iff (!rst_n) abort_then_good);

  c_reset_in_block :
  cover property (@(posedge clk) !rst_n && open);

endmodule
