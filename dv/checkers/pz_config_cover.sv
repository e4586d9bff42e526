// =============================================================================
// pz_config_cover.sv : configurations of decoded blocks and commits
// =============================================================================

module pz_config_cover
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
    input logic           clk,
    input logic           rst_n,
    input logic           psel,
    input logic           penable,
    input logic           pwrite,
    input logic [   11:0] paddr,
    input logic [   31:0] pwdata,
    input logic [    3:0] pstrb,
    input logic           pready,
    input pz_cfg_t        lat_act_cfg,
    input pz_cfg_t        lat_chk_cfg,
    input pz_cfg_t        cfg_blk,
    input logic           blk_start,
    input logic           ev_blk_done,
    input logic           ev_blk_abort
);

  localparam int          CODE_TOP  = $clog2(N_MAX / LANES);
  localparam logic [11:0] CTRL_ADDR = 12'h004;

  // ===========================================================================
  // Completed blocks
  // ===========================================================================

  pz_cfg_t               block;
  pz_cfg_t               previous;
  logic                  open;
  logic                  previous_valid;
  logic                  delay_code_change;
  logic                  t_change;
  logic                  t_back_to_back;
  logic [CODE_IDX_W-1:0] row_index;
  logic [CODE_IDX_W-1:0] col_index;
  longint                cycle;
  longint                block_start;
  longint                previous_start;

  // grid beats of a block (T)
  function automatic longint block_beats(pz_cfg_t cfg);
    int row_beats;
    int col_beats;
    row_beats = (code_n(cfg.row.code) - int'(cfg.row.short_len) + LANES - 1) / LANES;
    col_beats = (code_n(cfg.col.code) - int'(cfg.col.short_len) + LANES - 1) / LANES;
    return longint'(LANES * row_beats * col_beats);
  endfunction

  covergroup cg_block;
    cp_row : coverpoint block.row.code {bins code[] = {[0 : CODE_TOP]};}
    cp_col : coverpoint block.col.code {bins code[] = {[0 : CODE_TOP]};}
    x_codes : cross cp_row, cp_col;
    cp_row_t2 : coverpoint row_index {bins code[] = {[4 : 4 + CODE_TOP]};}
    cp_col_t2 : coverpoint col_index {bins code[] = {[4 : 4 + CODE_TOP]};}
    cp_row_t : coverpoint block.row.t_m1 {bins t[] = {0, 1};}
    cp_col_t : coverpoint block.col.t_m1 {bins t[] = {0, 1};}
    x_t : cross cp_row_t, cp_col_t;
    cp_patterns : coverpoint block.patterns {bins patterns[] = {PAT_4, PAT_8, PAT_16};}
    cp_rule : coverpoint block.rule {bins rule[] = {RULE_COMPETITOR, RULE_SIMPLIFIED};}
    cp_iterations : coverpoint block.iterations {bins iterations[] = {[1 : 8]};}
  endgroup

  cg_block blocks = new();

  initial begin
    block             = CFG_RESET;
    previous          = CFG_RESET;
    open              = 1'b0;
    previous_valid    = 1'b0;
    delay_code_change = 1'b0;
    t_change          = 1'b0;
    t_back_to_back    = 1'b0;
    row_index         = '0;
    col_index         = '0;
    cycle             = 0;
    block_start       = 0;
    previous_start    = 0;
  end

  // Two completed blocks in a row change t when either axis changes it. They
  // are back to back when the second starts T cycles after the first, so the
  // input was ready on every beat between the two starts.
  always @(posedge clk) begin
    delay_code_change = 1'b0;
    t_change          = 1'b0;
    t_back_to_back    = 1'b0;
    if (!rst_n) begin
      open           = 1'b0;
      previous_valid = 1'b0;
    end else begin
      if (ev_blk_done && open) begin
        row_index = {block.row.t_m1, block.row.code};
        col_index = {block.col.t_m1, block.col.code};
        blocks.sample();
        delay_code_change = previous_valid && previous.const_delay && block.const_delay
                            && (previous.row != block.row || previous.col != block.col);
        t_change = previous_valid && (previous.row.t_m1 != block.row.t_m1
                                      || previous.col.t_m1 != block.col.t_m1);
        t_back_to_back = t_change && block_start - previous_start == block_beats(previous);
        previous       = block;
        previous_start = block_start;
        previous_valid = 1'b1;
        open           = 1'b0;
      end
      if (ev_blk_abort) open = 1'b0;
      if (blk_start) begin
        block       = cfg_blk;
        block_start = cycle;
        open        = 1'b1;
      end
    end
    cycle++;
  end

  // ===========================================================================
  // Commits
  // ===========================================================================

  // A commit that lowers the total is followed to the block start that takes
  // it, counting the starts it waited over.
  logic    commit_write;
  logic    lowering;
  int      starts_waited;
  pz_cfg_t lowered;
  logic    lowered_after_wait;

  assign commit_write = psel && penable && pwrite && pready && paddr == CTRL_ADDR && pstrb[0]
                        && pwdata[0];

  initial begin
    lowering           = 1'b0;
    starts_waited      = 0;
    lowered            = CFG_RESET;
    lowered_after_wait = 1'b0;
  end

  always @(posedge clk) begin
    lowered_after_wait = 1'b0;
    if (!rst_n) begin
      lowering = 1'b0;
    end else begin
      if (blk_start && lowering) begin
        if (cfg_blk.const_delay == lowered.const_delay && cfg_blk.total == lowered.total) begin
          lowered_after_wait = starts_waited > 0;
          lowering = 1'b0;
        end else begin
          starts_waited++;
        end
      end
      if (commit_write) begin
        lowering = lat_act_cfg.const_delay
                   && (!lat_chk_cfg.const_delay || lat_chk_cfg.total < lat_act_cfg.total);
        lowered = lat_chk_cfg;
        starts_waited = 0;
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

  c_commit_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && blk_start);

  c_delay_code_change :
  cover property (@(posedge clk) disable iff (!rst_n) delay_code_change);

  c_t_change :
  cover property (@(posedge clk) disable iff (!rst_n) t_change);

  c_t_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) t_back_to_back);

  c_lowered_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) lowered_after_wait);

endmodule
