// =============================================================================
// term_seq_bench.sv : terminal sequencer schedule at one N_MAX
// =============================================================================
// verilator coverage_off

module term_seq_bench
  import pz_pkg::*;
#(
    parameter int N_MAX = TERM_N_MAX
) (
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_COMB = comb_lat(N_MAX);
  localparam int RD_LAT = tp_rd_lat(N_MAX);
  localparam int HALF = 5;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic      [TIME_W-1:0] now = '0;

  logic                   blk_start = 1'b0;
  logic      [ SEQ_W-1:0] blk_seq = '0;
  pz_cfg_t                blk_cfg;
  logic                   blk_due_valid = 1'b0;
  logic                   blk_done = 1'b0;
  logic                   blk_abort = 1'b0;
  logic      [L_COMB-1:0] abort_delay = '0;
  logic      [ SEQ_W-1:0] abort_seq_delay      [L_COMB];
  logic                   slot_open;
  logic                   drained;
  logic                   eng_valid;
  logic                   eng_sol;
  logic                   eng_eol;
  logic      [BEAT_W-1:0] eng_beat;
  eng_ctx_t               eng_ctx;
  logic                   eng_from_fmt;
  logic                   out_to_stage;
  logic                   tp_wr_sob;
  logic      [BEAT_W-1:0] tp_wr_bw_m1;
  logic      [BEAT_W-1:0] tp_wr_rb_m1;
  logic      [ SEQ_W-1:0] tp_wr_seq;
  logic                   tp_rd_start;
  logic      [TIME_W-1:0] tp_rd_w0;
  logic      [BEAT_W-1:0] tp_rd_bw_m1;
  logic      [BEAT_W-1:0] tp_rd_rb_m1;
  logic                   desc_valid;
  blk_desc_t              desc;
  logic      [TIME_W-1:0] desc_due;
  logic                   out_released;

  always #HALF clk = ~clk;

  always_ff @(posedge clk) now <= now + 1'b1;

  // the combining store passes the abort on L_COMB cycles later
  always_ff @(posedge clk) begin
    abort_delay        <= {abort_delay[L_COMB-2:0], blk_abort};
    abort_seq_delay[0] <= blk_seq;
    for (int stage = 1; stage < L_COMB; stage++) begin
      abort_seq_delay[stage] <= abort_seq_delay[stage-1];
    end
  end

  // a combining field per block, as the store reports it at the block's end
  function automatic blk_comb_t comb_of(logic [SEQ_W-1:0] seq);
    return blk_comb_t'(seq * 5 + 3);
  endfunction

  pz_term_seq #(
      .N_MAX (N_MAX),
      .RD_LAT(RD_LAT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_seq      (blk_seq),
      .blk_tag      (TAG_W'(blk_seq)),
      .blk_cfg      (blk_cfg),
      .blk_cfg_index('0),
      .blk_due_valid(blk_due_valid),
      .blk_due      (now + TIME_W'(100000)),
      .blk_done     (blk_done),
      .blk_done_comb(comb_of(blk_seq)),
      .blk_abort    (blk_abort),
      .abort_seq    (blk_seq),
      .eng_abort    (abort_delay[L_COMB-1]),
      .eng_abort_seq(abort_seq_delay[L_COMB-1]),
      .commit_wait  (1'b0),
      .out_idle     (1'b1),
      .slot_open    (slot_open),
      .drained      (drained),
      .eng_valid    (eng_valid),
      .eng_sol      (eng_sol),
      .eng_eol      (eng_eol),
      .eng_beat     (eng_beat),
      .eng_ctx      (eng_ctx),
      .eng_from_fmt (eng_from_fmt),
      .out_to_stage (out_to_stage),
      .tp_wr_sob    (tp_wr_sob),
      .tp_wr_bw_m1  (tp_wr_bw_m1),
      .tp_wr_rb_m1  (tp_wr_rb_m1),
      .tp_wr_seq    (tp_wr_seq),
      .tp_rd_start  (tp_rd_start),
      .tp_rd_w0     (tp_rd_w0),
      .tp_rd_bw_m1  (tp_rd_bw_m1),
      .tp_rd_rb_m1  (tp_rd_rb_m1),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .desc_due     (desc_due),
      .out_released (out_released)
  );

  // ===========================================================================
  // Expected events
  // ===========================================================================

  int block_time;
  int interleave;
  int passes;
  int starts[$];
  int want_rd[$];
  int want_wr[$];
  int want_desc[$];

  // engine line context of every input beat, by cycle
  typedef struct {
    logic [SEQ_W-1:0]  seq;
    code_cfg_t         code;
    logic [BEAT_W-1:0] beats_m1;
    logic              void_line;
  } beat_ctx_t;

  beat_ctx_t want_ctx[int];

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR N_MAX=%0d %0t %s", N_MAX, $time, what);
    end
  endtask

  function automatic bit queue_pop(ref int q[$], input int cycle);
    foreach (q[i]) begin
      if (q[i] == cycle) begin
        q.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // schedule of a block accepted at t0 (section 13.2), rows on even passes
  task automatic expect_block(int t0, logic [SEQ_W-1:0] seq);
    for (int pass = 0; pass < passes; pass++) begin
      int s_p = t0 + FMT_LAT + L_COMB + pass * interleave * block_time;
      int beats = 1 << (pass % 2 == 0 ? blk_cfg.row.code : blk_cfg.col.code);
      int voids = (pass % 2 == 0 ? int'(blk_cfg.col.short_len) : int'(blk_cfg.row.short_len)) % 32;
      if (pass > 0) want_rd.push_back(s_p - RD_LAT);
      if (pass < passes - 1) want_wr.push_back(s_p + L_ENG);
      else want_desc.push_back(s_p + L_ENG);
      for (int q = 0; q < block_time; q++) begin
        want_ctx[s_p+q] = '{
            seq: seq,
            code: pass % 2 == 0 ? blk_cfg.row : blk_cfg.col,
            beats_m1: BEAT_W'(beats - 1),
            void_line: q / beats < voids
        };
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (tp_rd_start)
        check(queue_pop(want_rd, int'(now)), $sformatf("unexpected read start at %0d", now));
      if (tp_wr_sob)
        check(queue_pop(want_wr, int'(now)), $sformatf("unexpected write start at %0d", now));
      if (desc_valid)
        check(queue_pop(want_desc, int'(now)), $sformatf("unexpected descriptor at %0d", now));
      if (desc_valid)
        check(desc.comb == comb_of(desc.seq), $sformatf(
              "descriptor of seq %0d lost its combining field", desc.seq));
      foreach (want_rd[i])
      check(want_rd[i] >= int'(now), $sformatf("missed read start %0d", want_rd[i]));
      foreach (want_wr[i])
      check(want_wr[i] >= int'(now), $sformatf("missed write start %0d", want_wr[i]));
      foreach (want_desc[i])
      check(want_desc[i] >= int'(now), $sformatf("missed descriptor %0d", want_desc[i]));
      if (want_ctx.exists(int'(now))) begin
        automatic beat_ctx_t want = want_ctx[int'(now)];
        check(
            eng_valid && eng_ctx.seq == want.seq && eng_ctx.t_m1 == want.code.t_m1
              && eng_ctx.code == want.code.code && eng_ctx.short_len == want.code.short_len
              && eng_ctx.beats_m1 == want.beats_m1 && eng_ctx.void_line == want.void_line,
            $sformatf(
            "engine beat at %0d: context %p, expected seq %0d code %p",
            now,
            eng_ctx,
            want.seq,
            want.code
            ));
        want_ctx.delete(int'(now));
      end else begin
        check(!eng_valid, $sformatf("engine beat not expected at %0d", now));
      end
    end
  end

  // k = n - t*m - 1
  function automatic int info_k(code_t code, logic t_m1);
    return (32 << code) - (t_m1 ? 2 : 1) * (5 + int'(code)) - 1;
  endfunction

  // a shortening that keeps the line at full beats, so that T follows the size
  function automatic code_cfg_t pick(code_t code, logic t_m1);
    code_cfg_t result;
    result.t_m1 = t_m1;
    result.code = code;
    result.short_len =
        SHORT_W'($urandom_range(info_k(code, t_m1) < 32 ? info_k(code, t_m1) - 1 : 31));
    return result;
  endfunction

  // ===========================================================================
  // Always-valid source
  // ===========================================================================

  task automatic run(code_t code, int iterations, int blocks, logic row_t_m1 = 1'b0,
                     logic col_t_m1 = 1'b0);
    int sent = 0;
    blk_cfg = CFG_RESET;
    blk_cfg.row = pick(code, row_t_m1);
    blk_cfg.col = pick(code, col_t_m1);
    blk_cfg.iterations = ITER_W'(iterations);
    block_time = 32 * (1 << code) * (1 << code);
    interleave = block_time == 32 ? 3 : 2;
    passes = 2 * iterations;
    starts.delete();
    @(negedge clk);
    while (sent < blocks) begin
      if (!slot_open) begin
        @(negedge clk);
      end else begin
        blk_start = 1'b1;
        blk_seq   = SEQ_W'(sent);
        starts.push_back(int'(now));
        expect_block(int'(now), SEQ_W'(sent));
        @(negedge clk);
        blk_start = 1'b0;
        blk_due_valid = 1'b1;
        @(negedge clk);
        blk_due_valid = 1'b0;
        repeat (block_time - 3) @(negedge clk);
        blk_done = 1'b1;
        @(negedge clk);
        blk_done = 1'b0;
        sent++;
      end
    end
    repeat (passes * interleave * block_time + 200) @(negedge clk);
    check(
        want_rd.size() == 0 && want_wr.size() == 0 && want_desc.size() == 0 && want_ctx.size() == 0,
        "events left over");
    check(drained, "not drained at the end");
    check(starts.size() == blocks, "blocks not all started");
    $display("N_MAX=%0d run code %0d I=%0d: %0d blocks started at %p, now %0d", N_MAX, code,
             iterations, starts.size(), starts, now);
    for (int i = 1; i < starts.size(); i++) begin
      if (i % interleave != 0) begin
        check(starts[i] - starts[i-1] == block_time, $sformatf(
              "slot spacing %0d", starts[i] - starts[i-1]));
      end
    end
    // steady state: K blocks per 2IK slots after the first
    for (int i = interleave; i < starts.size(); i++) begin
      check(starts[i] - starts[i-interleave] == passes * interleave * block_time, $sformatf(
            "group spacing %0d", starts[i] - starts[i-interleave]));
    end
  endtask

  // A lone block aborted at its sixth beat leaves no event but its five pass-0
  // beats, and the decoder is idle again in the next cycle (section 13.5).
  task automatic run_abort();
    blk_cfg = CFG_RESET;
    blk_cfg.row = pick(CODE_32, 1'b1);
    blk_cfg.iterations = ITER_W'(1);
    @(negedge clk);
    while (!slot_open) @(negedge clk);
    blk_start = 1'b1;
    blk_seq   = blk_seq + 1'b1;
    /*verilator unroll_disable*/
    for (int q = 0; q < 5; q++) begin
      want_ctx[int'(now)+FMT_LAT+L_COMB+q] = '{
          seq: blk_seq,
          code: blk_cfg.row,
          beats_m1: '0,
          void_line: q < int'(blk_cfg.col.short_len) % 32
      };
    end
    @(negedge clk);
    blk_start = 1'b0;
    blk_due_valid = 1'b1;
    @(negedge clk);
    blk_due_valid = 1'b0;
    repeat (3) @(negedge clk);
    blk_abort = 1'b1;
    @(negedge clk);
    blk_abort = 1'b0;
    check(slot_open, "no free slot right after the abort of a lone block");
    repeat (400) @(negedge clk);
    check(drained, "not drained after the abort");
  endtask

  initial begin
    done    = 1'b0;
    checks  = 0;
    errors  = 0;
    blk_cfg = CFG_RESET;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run(CODE_32, 1, 7);
    run(CODE_32, 2, 7, 1'b1, 1'b1);
    if (N_MAX >= 64) begin
      run(CODE_64, 2, 5);
      run(CODE_64, 1, 4, 1'b1, 1'b0);
    end
    run(CODE_32, 4, 4, 1'b0, 1'b1);
    if (N_MAX >= 256) begin
      run(CODE_256, 1, 3, 1'b1, 1'b1);
    end
    run_abort();
    run(CODE_32, 1, 4);
    done = 1'b1;
  end

endmodule
