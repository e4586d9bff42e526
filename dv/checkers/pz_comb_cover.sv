// =============================================================================
// pz_comb_cover.sv : soft-combining outcomes and buffer events
// =============================================================================

module pz_comb_cover
  import pz_pkg::*;
#(
    parameter int NB = LINK_NB
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  blk_start,
    input logic [     SEQ_W-1:0] blk_seq,
    input comb_req_t             blk_req,
    input blk_cfg_t              blk_cfg,
    input logic                  blk_done,
    input logic [     SEQ_W-1:0] done_seq,
    input logic                  blk_abort,
    input logic [     SEQ_W-1:0] abort_seq,
    input blk_comb_t             cur_comb,
    input logic                  wr_first,
    input blk_desc_t             wr_desc,
    input logic                  wr_taken,
    input logic [COMB_IDX_W-1:0] wr_index,
    input logic                  chk_valid,
    input logic                  chk_pass,
    input logic                  chk_taken,
    input logic [COMB_IDX_W-1:0] chk_index,
    input logic                  rep_valid,
    input logic                  rep_dropped,
    input logic [COMB_IDX_W-1:0] rep_index,
    input logic                  rel_valid,
    input logic [        NB-1:0] rel_mask,
    input logic [        NB-1:0] held,
    input logic                  ev_missed,
    input logic                  ev_not_kept
);

  // ===========================================================================
  // Buffers taken and not yet reported
  // ===========================================================================

  // FILLING is not visible at the ports, so it is rebuilt from the take, the
  // final check and the frame report of each buffer.
  logic [NB-1:0] filling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        if (rep_valid && int'(rep_index) == b) filling[b] <= 1'b0;
        if (chk_valid && chk_taken && chk_pass && int'(chk_index) == b) filling[b] <= 1'b0;
        if (wr_first && wr_taken && int'(wr_index) == b) filling[b] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Request at each start, outcome a cycle later
  // ===========================================================================

  localparam int INDICES = 2 ** COMB_IDX_W;

  logic [INDICES-1:0]    held_by_index;
  logic [INDICES-1:0]    filling_by_index;
  logic                  asks;
  logic                  in_range;
  logic                  start_q;
  logic                  free_q;
  logic                  filling_q;
  logic                  held_q;
  logic [COMB_IDX_W-1:0] index_q;
  logic [     SEQ_W-1:0] seq_q;
  comb_rule_t            rule_q;
  logic                  combined;
  logic                  missed;

  assign held_by_index    = INDICES'(held);
  assign filling_by_index = INDICES'(filling);
  assign asks             = blk_req.combine;
  assign in_range         = int'(blk_req.index) < NB;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= 1'b0;
      free_q    <= 1'b0;
      filling_q <= 1'b0;
      held_q    <= 1'b0;
      index_q   <= '0;
      seq_q     <= '0;
      rule_q    <= COMB_SUM;
    end else begin
      start_q <= blk_start;
      if (blk_start) begin
        free_q    <= asks && in_range && !held_by_index[blk_req.index]
            && !filling_by_index[blk_req.index];
        filling_q <= asks && in_range && filling_by_index[blk_req.index];
        held_q    <= asks && in_range && held_by_index[blk_req.index];
        index_q   <= blk_req.index;
        seq_q     <= blk_seq;
        rule_q    <= blk_cfg.comb_rule;
      end
    end
  end

  assign combined = start_q && cur_comb.outcome == COMB_DONE;
  assign missed   = start_q && cur_comb.outcome == COMB_MISSED;

  // ===========================================================================
  // Combining read in progress
  // ===========================================================================

  logic                  reading;
  logic [COMB_IDX_W-1:0] read_index;
  logic [     SEQ_W-1:0] read_seq;
  logic                  read_done;
  logic                  read_aborted;
  logic [INDICES-1:0]    release_by_index;

  assign release_by_index = INDICES'(rel_mask);

  assign read_done    = reading && blk_done && done_seq == read_seq;
  assign read_aborted = reading && blk_abort && abort_seq == read_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      read_index <= '0;
      read_seq   <= '0;
    end else if (combined) begin
      reading    <= 1'b1;
      read_index <= index_q;
      read_seq   <= seq_q;
    end else if (read_done || read_aborted) begin
      reading <= 1'b0;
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

  c_comb_sum :
  cover property (@(posedge clk) disable iff (!rst_n) combined && rule_q == COMB_SUM);

  c_comb_mean :
  cover property (@(posedge clk) disable iff (!rst_n) combined && rule_q == COMB_MEAN);

  c_missed_free :
  cover property (@(posedge clk) disable iff (!rst_n) missed && free_q);

  c_missed_filling :
  cover property (@(posedge clk) disable iff (!rst_n) missed && filling_q);

  c_missed_header :
  cover property (@(posedge clk) disable iff (!rst_n) missed && held_q);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_q && cur_comb.outcome == COMB_REFUSED);

  c_miss_counted :
  cover property (@(posedge clk) disable iff (!rst_n) ev_missed);

  c_kept :
  cover property (@(posedge clk) disable iff (!rst_n) chk_valid && chk_taken && !chk_pass);

  c_taken_passed :
  cover property (@(posedge clk) disable iff (!rst_n) chk_valid && chk_taken && chk_pass);

  c_not_kept :
  cover property (@(posedge clk) disable iff (!rst_n) ev_not_kept);

  c_none_free :
  cover property (@(posedge clk) disable iff (!rst_n) wr_first && wr_desc.comb.keep && !wr_taken);

  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) held == '1);

  c_combined_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_first && wr_taken && wr_desc.comb.outcome == COMB_DONE);

  c_reported_held :
  cover property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_dropped);

  c_dropped_frees :
  cover property (@(posedge clk) disable iff (!rst_n) rep_valid && rep_dropped);

  c_read_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) read_aborted);

  c_release_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      rel_valid && (rel_mask & held) != '0 && !(reading && release_by_index[read_index]));

  c_release_deferred :
  cover property (@(posedge clk) disable iff (!rst_n)
      rel_valid && reading && release_by_index[read_index] && !read_done && !read_aborted);

  c_reset_held :
  cover property (@(posedge clk) $past(rst_n && held != '0) && !rst_n);

endmodule
