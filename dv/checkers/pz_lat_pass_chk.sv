// =============================================================================
// pz_lat_pass_chk.sv : terminal pass schedule and last pass end
// =============================================================================

module pz_lat_pass_chk
  import pz_pkg::*;
#(
    parameter int N_MAX  = TERM_N_MAX,
    parameter int PASS_W = 4
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    input logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0] now,

    // block starts as the sequencer takes them, aborts as the engine does
    input logic                blk_start,
    input logic    [SEQ_W-1:0] blk_seq,
    input pz_cfg_t             blk_cfg,
    input logic                blk_abort,
    input logic    [SEQ_W-1:0] abort_seq,

    // pass of the next engine slot, first beat in the next cycle
    input logic              pass_valid,
    input logic [PASS_W-1:0] pass_index,
    input logic [ SEQ_W-1:0] pass_seq,
    input logic              pass_last,

    input logic             desc_valid,
    input logic [SEQ_W-1:0] desc_seq
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_IN = FMT_LAT + comb_lat(N_MAX);

  function automatic int line_beats(code_cfg_t code);
    return (code_n(code.code) - int'(code.short_len) + LANES - 1) / LANES;
  endfunction

  typedef struct {
    logic [TIME_W-1:0] start;
    int                step;    // K*T
    int                passes;  // 2I
    int                taken;
  } blk_t;

  // ===========================================================================
  // Blocks in flight
  // ===========================================================================

  // Pass p of a block enters the engine at t0 + L_FMT + L_COMB + p*K*T, and the
  // descriptor of its last pass leaves L_ENG after that pass's first beat.
  blk_t blocks[logic [SEQ_W-1:0]];

  // The table is edited in place, so this block is a plain always.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks.delete();
    end else begin
      if (pass_valid && blocks.exists(pass_seq)) begin
        blocks[pass_seq].taken++;
      end
      if (desc_valid && blocks.exists(desc_seq)) begin
        blocks.delete(desc_seq);
      end
      if (blk_abort && blocks.exists(abort_seq)) begin
        blocks.delete(abort_seq);
      end
      if (blk_start) begin
        int block_time;
        block_time = LANES * line_beats(blk_cfg.row) * line_beats(blk_cfg.col);
        blocks[blk_seq] = '{
            start: now,
            step: (block_time == LANES ? 3 : 2) * block_time,
            passes: 2 * int'(blk_cfg.iterations),
            taken: 0
        };
      end
    end
  end

  function automatic bit pass_on_time();
    if (!blocks.exists(pass_seq)) begin
      return 1'b0;
    end
    return int'(pass_index) == blocks[pass_seq].taken
        && blocks[pass_seq].taken < blocks[pass_seq].passes
        && now + 1'b1 == blocks[pass_seq].start
                         + TIME_W'(L_IN + blocks[pass_seq].taken * blocks[pass_seq].step)
        && pass_last == (blocks[pass_seq].taken == blocks[pass_seq].passes - 1);
  endfunction

  function automatic bit desc_on_time();
    if (!blocks.exists(desc_seq)) begin
      return 1'b0;
    end
    return blocks[desc_seq].taken == blocks[desc_seq].passes
        && now == blocks[desc_seq].start
                  + TIME_W'(L_IN + L_ENG + (blocks[desc_seq].passes - 1) * blocks[desc_seq].step);
  endfunction

  // a block that is due for a pass or its hand-over and does not get it
  function automatic bit missed(bit hand_over);
    foreach (blocks[seq]) begin
      if (!(blk_abort && abort_seq == seq)) begin
        if (!hand_over && blocks[seq].taken < blocks[seq].passes
            && now + 1'b1 == blocks[seq].start
                             + TIME_W'(L_IN + blocks[seq].taken * blocks[seq].step)
            && !(pass_valid && pass_seq == seq)) begin
          return 1'b1;
        end
        if (hand_over && blocks[seq].taken == blocks[seq].passes
            && now == blocks[seq].start
                      + TIME_W'(L_IN + L_ENG + (blocks[seq].passes - 1) * blocks[seq].step)
            && !(desc_valid && desc_seq == seq)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // The table changes at the clock edge, so the checks are combinational and
  // the assertions take their values from before the edge.
  logic pass_ok;
  logic pass_missed;
  logic desc_ok;
  logic desc_missed;

  always_comb begin
    pass_ok     = !pass_valid || pass_on_time();
    pass_missed = missed(1'b0);
    desc_ok     = !desc_valid || desc_on_time();
    desc_missed = missed(1'b1);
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

  // every pass K*T after the one before it, the first at t0 + L_FMT + L_COMB
  a_pass_time :
  assert property (@(posedge clk) disable iff (!rst_n) pass_ok);

  a_pass_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_missed);

  // the last pass ends where the terminal latency formula puts it
  a_pass_last_end :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ok);

  a_pass_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_missed);

endmodule
