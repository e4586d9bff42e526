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

  localparam int SOB_W = $clog2(FIRST_OUT + 1);

  // Blocks start at least 32 cycles apart, so two first-output holders
  // cover every engine latency below 64 cycles.
  if (FIRST_OUT >= 2 * LANES) begin : g_first_check
    $error("pz_seq_stage: two first-output holders need FIRST_OUT below 64");
  end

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

  logic              kill;
  logic              line_end;
  logic              block_end;
  ctx_t              go_ctx;

  assign kill      = running && abort_valid && abort_seq == ctx.seq;
  assign line_end  = beat == ctx.beats_m1;
  assign block_end = line_end && line == last_line;

  always_comb begin
    go_ctx           = '0;
    go_ctx.t_m1      = go_code.t_m1;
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

  // The engine latency can reach the block time, so the next block may start
  // before this one's first output beat. Each block therefore waits in its
  // own holder, taken in turn, with the shape of its transpose write.
  //
  // A kill before the first output beat clears the holder, as the engine
  // drops every beat of the block. A kill in the cycle of that beat does not
  // stop the write start, because the engine still delivers the beat from its
  // output register.
  typedef struct packed {
    logic              valid;
    logic [SOB_W-1:0]  count;
    logic [SEQ_W-1:0]  seq;
    logic [BEAT_W-1:0] bw_m1;
    logic [BEAT_W-1:0] rb_m1;
  } first_t;

  first_t [1:0] first_q;
  logic         first_turn_q;
  logic   [1:0] first_kill;
  logic   [1:0] first_fire;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      first_kill[index] = kill && first_q[index].seq == ctx.seq;
      first_fire[index] = first_q[index].valid && first_q[index].count == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q      <= '0;
      first_turn_q <= 1'b0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (go && first_turn_q == 1'(index)) begin
          first_q[index] <= '{
              valid: 1'b1,
              count: SOB_W'(FIRST_OUT),
              seq: go_seq,
              bw_m1: go_beats_m1,
              rb_m1: go_cross_m1
          };
        end else if (first_fire[index] || first_kill[index]) begin
          first_q[index].valid <= 1'b0;
        end else if (first_q[index].valid) begin
          first_q[index].count <= first_q[index].count - 1'b1;
        end
      end
      if (go) begin
        first_turn_q <= !first_turn_q;
      end
    end
  end

  always_comb begin
    wr_sob   = 1'b0;
    wr_bw_m1 = '0;
    wr_rb_m1 = '0;
    wr_seq   = '0;
    for (int index = 0; index < 2; index++) begin
      if (first_fire[index]) begin
        wr_sob   = 1'b1;
        wr_bw_m1 = first_q[index].bw_m1;
        wr_rb_m1 = first_q[index].rb_m1;
        wr_seq   = first_q[index].seq;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [LINE_W+BEAT_W-1:0] beat_count;
  logic [    FIRST_OUT-1:0] lost_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (go) begin
      beat_count <= '0;
    end else if (running) begin
      beat_count <= beat_count + 1'b1;
    end
  end

  // blocks killed before their first output beat, by cycles to that beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_due <= '0;
    end else begin
      lost_due <= lost_due >> 1;
      if (kill && int'(beat_count) < FIRST_OUT) begin
        lost_due[FIRST_OUT-1-int'(beat_count)] <= 1'b1;
      end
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

  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      go |-> !first_q[first_turn_q].valid || first_fire[first_turn_q]);

  a_first_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_fire[0] && first_fire[1]));

  // The write start comes FIRST_OUT beats after the first beat in, for the
  // block that started then, unless the block was killed in between. A kill
  // in the write start cycle itself does not cancel it.
  a_sob_due :
  assert property (@(posedge clk) disable iff (!rst_n) go ##1 !kill [* FIRST_OUT] |-> ##1 wr_sob);

  // verilator lint_off TICKCOUNT
  a_sob_time :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> $past(
      go, FIRST_OUT + 1
  ) && wr_seq == $past(
      go_seq, FIRST_OUT + 1
  ) && !lost_due[0]);
  // verilator lint_on TICKCOUNT

endmodule
