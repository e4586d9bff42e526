// =============================================================================
// pz_seq_stage.sv : line framing and context of one engine
// =============================================================================

module pz_seq_stage
  import pz_pkg::*;
#(
    parameter int  FIRST_OUT = eng_lat(LINK_N_MAX),
    parameter type ctx_t     = eng_ctx_t
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // block start, first beat in the next cycle
    input logic                   go,
    input logic      [ SEQ_W-1:0] go_seq,
    input code_cfg_t              go_code,
    input logic      [BEAT_W-1:0] go_beats_m1,
    input logic      [BEAT_W-1:0] go_cross_m1,
    input logic      [LANE_W-1:0] go_void_lines,
    input pat_t                   go_patterns,
    input rule_t                  go_rule,
    input hi_param_t              go_hi,

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    output logic              eng_valid,
    output logic              eng_sol,
    output logic              eng_eol,
    output logic [BEAT_W-1:0] eng_beat,
    output ctx_t              eng_ctx,

    output logic              wr_sob,
    output logic [BEAT_W-1:0] wr_bw_m1,
    output logic [BEAT_W-1:0] wr_rb_m1,
    output logic [ SEQ_W-1:0] wr_seq
);

  localparam int SOB_W = $clog2(FIRST_OUT + 2);

  // ===========================================================================
  // Running block
  // ===========================================================================

  logic              running;
  logic [BEAT_W-1:0] beat;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] last_line;
  logic [LANE_W-1:0] void_lines;
  logic [BEAT_W-1:0] cross_m1;
  ctx_t              ctx;
  logic [ SOB_W-1:0] sob_wait;

  logic              kill;
  logic              line_end;
  logic              block_end;
  ctx_t              go_ctx;

  assign kill      = running && abort_valid && abort_seq == ctx.seq;
  assign line_end  = beat == ctx.beats_m1;
  assign block_end = line_end && line == last_line;

  always_comb begin
    go_ctx           = '0;
    go_ctx.code      = go_code.code;
    go_ctx.short_len = go_code.short_len;
    go_ctx.beats_m1  = go_beats_m1;
    go_ctx.patterns  = go_patterns;
    go_ctx.rule      = go_rule;
    go_ctx.hi        = go_hi;
    go_ctx.seq       = go_seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      beat       <= '0;
      line       <= '0;
      last_line  <= '0;
      void_lines <= '0;
      cross_m1   <= '0;
      ctx        <= '0;
    end else begin
      if (go) begin
        running    <= 1'b1;
        beat       <= '0;
        line       <= '0;
        last_line  <= {go_cross_m1, LANE_W'(LANES - 1)};
        void_lines <= go_void_lines;
        cross_m1   <= go_cross_m1;
        ctx        <= go_ctx;
      end else if (running) begin
        if (kill || block_end) begin
          running <= 1'b0;
        end
        if (line_end) begin
          beat <= '0;
          line <= line + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Engine beat
  // ===========================================================================

  always_comb begin
    eng_ctx           = ctx;
    eng_ctx.void_line = line < LINE_W'(void_lines);
  end

  assign eng_valid = running && !kill;
  assign eng_sol   = beat == '0;
  assign eng_eol   = line_end;
  assign eng_beat  = beat;

  // ===========================================================================
  // First output beat of the engine
  // ===========================================================================

  // The count is loaded one above the engine latency, so that 1 marks the
  // first output beat and 0 stays free for idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sob_wait <= '0;
    end else if (go) begin
      sob_wait <= SOB_W'(FIRST_OUT + 1);
    end else if (kill) begin
      sob_wait <= '0;
    end else if (sob_wait != '0) begin
      sob_wait <= sob_wait - 1'b1;
    end
  end

  assign wr_sob   = sob_wait == SOB_W'(1) && !kill;
  assign wr_bw_m1 = ctx.beats_m1;
  assign wr_rb_m1 = cross_m1;
  assign wr_seq   = ctx.seq;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [LINE_W+BEAT_W-1:0] beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (go) begin
      beat_count <= '0;
    end else if (running) begin
      beat_count <= beat_count + 1'b1;
    end
  end

  // a stage never holds two blocks
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !running || block_end || kill);

  // a block runs exactly 32*Br*Bc beats
  a_block_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && block_end |->
      int'(beat_count) + 1 == (int'(ctx.beats_m1) + 1) * (int'(cross_m1) + 1) * LANES);

  a_line_beats :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> beat <= ctx.beats_m1);

  // first output beat still belongs to the running block
  a_sob_running :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> running);

  // first output beat exactly FIRST_OUT beats after the first beat in
  a_sob_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !kill |-> wr_sob == (beat_count == (LINE_W + BEAT_W)'(FIRST_OUT)));

endmodule
