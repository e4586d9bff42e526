// =============================================================================
// pz_lat_top_chk.sv : every block released at its computed latency
// =============================================================================

module pz_lat_top_chk
  import pz_pkg::*;
#(
    parameter int BUILD     = 1,
    parameter int N_MAX     = LINK_N_MAX,
    parameter int OUT_LAT_T = out_lat(N_MAX)
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    input logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0] now,

    // input formatter and latency controller
    input logic              blk_start,
    input pz_cfg_t           cfg,
    input logic              blk_done,
    input logic              blk_abort,
    input logic              due_valid,
    input logic [TIME_W-1:0] due,

    // release buffer of the output stage
    input logic rel_start,
    input logic rel_push,
    input logic rel_first,
    input logic rel_cut
);

  localparam int BUILD_LINK = 1;
  localparam int DUE_LAT = BUILD == BUILD_LINK ? 0 : 7;

  // ===========================================================================
  // Latency formulas
  // ===========================================================================

  function automatic int line_beats(code_cfg_t code);
    return (code_n(code.code) - int'(code.short_len) + LANES - 1) / LANES;
  endfunction

  function automatic int natural_latency(pz_cfg_t block_cfg);
    int block_time;
    int interleave;
    if (BUILD == BUILD_LINK) begin
      return FMT_LAT + comb_lat(N_MAX) + 8 * eng_lat(N_MAX) + 8 * tp_lat(N_MAX) + out_lat(N_MAX);
    end
    block_time = LANES * line_beats(block_cfg.row) * line_beats(block_cfg.col);
    interleave = block_time == LANES ? 3 : 2;
    return FMT_LAT + comb_lat(N_MAX) + (2 * int'(block_cfg.iterations) - 1) * interleave * block_time
        + eng_lat(N_MAX) + tp_lat(N_MAX) + OUT_LAT_T;
  endfunction

  function automatic logic [TIME_W-1:0] block_due(logic [TIME_W-1:0] start, pz_cfg_t block_cfg);
    return start + TIME_W'(block_cfg.const_delay ? int'(block_cfg.total)
                                                 : natural_latency(block_cfg));
  endfunction

  // ===========================================================================
  // Due cycle from the latency controller
  // ===========================================================================

  typedef struct {
    logic [TIME_W-1:0] ready;
    logic [TIME_W-1:0] due;
  } due_t;

  logic due_expected;
  logic due_right;

  if (DUE_LAT == 0) begin : g_due_now
    assign due_expected = blk_start;
    assign due_right    = due == block_due(now, cfg);
  end else begin : g_due_later
    // A block aborted early can be followed by a start two cycles later, so
    // the due cycles of several starts can be on their way at once.
    due_t due_pipe[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due_pipe.delete();
      end else begin
        if (due_pipe.size() != 0 && due_pipe[0].ready == now) begin
          void'(due_pipe.pop_front());
        end
        if (blk_start) begin
          due_pipe.push_back('{ready: now + TIME_W'(DUE_LAT), due: block_due(now, cfg)});
        end
      end
    end

    always_comb begin
      due_expected = due_pipe.size() != 0 && due_pipe[0].ready == now;
      due_right    = due_pipe.size() != 0 && due == due_pipe[0].due;
    end
  end

  // ===========================================================================
  // Due cycles of completed blocks
  // ===========================================================================

  logic              open_valid;
  logic [TIME_W-1:0] open_due;
  logic [TIME_W-1:0] due_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_due   <= '0;
      due_queue.delete();
    end else begin
      if (rel_start && due_queue.size() != 0) begin
        void'(due_queue.pop_front());
      end
      if (blk_done && open_valid) begin
        due_queue.push_back(open_due);
      end
      if (blk_start) begin
        open_valid <= 1'b1;
        open_due   <= block_due(now, cfg);
      end else if (blk_done || blk_abort) begin
        open_valid <= 1'b0;
      end
    end
  end

  // A frame's first beat is released one cycle before its due cycle, so it
  // is valid on m_axis at the due cycle when the FIFO is empty.
  logic due_next;

  always_comb begin
    due_next = due_queue.size() != 0 && due_queue[0] == now + 1'b1;
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_top_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_valid == due_expected && (!due_valid || due_right));

  a_top_release_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rel_start == due_next);

  a_top_first_unless_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_start |-> (rel_push && rel_first) != rel_cut);

endmodule
