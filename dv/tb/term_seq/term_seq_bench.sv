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
  localparam int CHK_LAT = 3;  // pass check, last beat to result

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
  logic      [ITER_W-1:0] desc_iters;
  logic                   et_first;
  logic                   et_route;
  et_info_t               et_info;
  logic                   et_valid = 1'b0;
  logic                   et_pass = 1'b0;
  et_info_t               et_result = '0;
  logic                   ev_et_term;
  logic                   ev_et_bypass;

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
      .desc_iters   (desc_iters),
      .out_released (out_released),
      .et_first     (et_first),
      .et_route     (et_route),
      .et_info      (et_info),
      .et_valid     (et_valid),
      .et_pass      (et_pass),
      .et_result    (et_result),
      .ev_et_term   (ev_et_term),
      .ev_et_bypass (ev_et_bypass)
  );

  // ===========================================================================
  // Reference copy without check results
  // ===========================================================================

  typedef struct packed {
    logic              slot_open;
    logic              drained;
    logic              eng_valid;
    logic              eng_sol;
    logic              eng_eol;
    logic [BEAT_W-1:0] eng_beat;
    eng_ctx_t          eng_ctx;
    logic              eng_from_fmt;
    logic              out_to_stage;
    logic              tp_wr_sob;
    logic [BEAT_W-1:0] tp_wr_bw_m1;
    logic [BEAT_W-1:0] tp_wr_rb_m1;
    logic [SEQ_W-1:0]  tp_wr_seq;
    logic              tp_rd_start;
    logic [TIME_W-1:0] tp_rd_w0;
    logic [BEAT_W-1:0] tp_rd_bw_m1;
    logic [BEAT_W-1:0] tp_rd_rb_m1;
    logic              desc_valid;
    blk_desc_t         desc;
    logic [TIME_W-1:0] desc_due;
    logic              out_released;
  } sched_t;

  sched_t sched;
  sched_t ref_sched;

  assign sched = '{
          slot_open: slot_open,
          drained: drained,
          eng_valid: eng_valid,
          eng_sol: eng_sol,
          eng_eol: eng_eol,
          eng_beat: eng_beat,
          eng_ctx: eng_ctx,
          eng_from_fmt: eng_from_fmt,
          out_to_stage: out_to_stage,
          tp_wr_sob: tp_wr_sob,
          tp_wr_bw_m1: tp_wr_bw_m1,
          tp_wr_rb_m1: tp_wr_rb_m1,
          tp_wr_seq: tp_wr_seq,
          tp_rd_start: tp_rd_start,
          tp_rd_w0: tp_rd_w0,
          tp_rd_bw_m1: tp_rd_bw_m1,
          tp_rd_rb_m1: tp_rd_rb_m1,
          desc_valid: desc_valid,
          desc: desc,
          desc_due: desc_due,
          out_released: out_released
      };

  pz_term_seq #(
      .N_MAX (N_MAX),
      .RD_LAT(RD_LAT)
  ) ref_dut (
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
      .slot_open    (ref_sched.slot_open),
      .drained      (ref_sched.drained),
      .eng_valid    (ref_sched.eng_valid),
      .eng_sol      (ref_sched.eng_sol),
      .eng_eol      (ref_sched.eng_eol),
      .eng_beat     (ref_sched.eng_beat),
      .eng_ctx      (ref_sched.eng_ctx),
      .eng_from_fmt (ref_sched.eng_from_fmt),
      .out_to_stage (ref_sched.out_to_stage),
      .tp_wr_sob    (ref_sched.tp_wr_sob),
      .tp_wr_bw_m1  (ref_sched.tp_wr_bw_m1),
      .tp_wr_rb_m1  (ref_sched.tp_wr_rb_m1),
      .tp_wr_seq    (ref_sched.tp_wr_seq),
      .tp_rd_start  (ref_sched.tp_rd_start),
      .tp_rd_w0     (ref_sched.tp_rd_w0),
      .tp_rd_bw_m1  (ref_sched.tp_rd_bw_m1),
      .tp_rd_rb_m1  (ref_sched.tp_rd_rb_m1),
      .desc_valid   (ref_sched.desc_valid),
      .desc         (ref_sched.desc),
      .desc_due     (ref_sched.desc_due),
      .desc_iters   (),
      .out_released (ref_sched.out_released),
      .et_first     (),
      .et_route     (),
      .et_info      (),
      .et_valid     (1'b0),
      .et_pass      (1'b0),
      .et_result    ('0),
      .ev_et_term   (),
      .ev_et_bypass ()
  );

  // the schedule with the bypass bit left out
  function automatic sched_t schedule(sched_t outputs);
    sched_t result;
    result                = outputs;
    result.eng_ctx.bypass = 1'b0;
    return result;
  endfunction

  a_same_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) schedule(sched) == schedule(ref_sched));

  // ===========================================================================
  // Expected events
  // ===========================================================================

  typedef logic [SEQ_W-1:0] seq_t;

  int block_time;
  int interleave;
  int passes;
  int starts[$];
  int want_rd[$];
  int want_wr[$];
  int want_desc[$];
  seq_t want_wr_seq[int];

  // engine line context of every input beat, by cycle
  typedef struct {
    logic [SEQ_W-1:0]  seq;
    code_cfg_t         code;
    logic [BEAT_W-1:0] beats_m1;
    logic              void_line;
    logic              bypass;
  } beat_ctx_t;

  beat_ctx_t want_ctx[int];

  // Early termination. Each block's decisions pass the check from its own
  // iteration on, drawn at its start, and never when that is I.
  typedef struct {
    logic [SEQ_W-1:0]  seq;
    logic [ITER_W-1:0] iteration;
  } check_pass_t;

  typedef struct {
    et_info_t info;
    logic     pass;
  } result_t;

  int          converge   [seq_t];
  int          want_iters [seq_t];
  et_info_t    entry_of   [seq_t];
  check_pass_t want_first [int];
  bit          want_route [int];
  bit          out_beat   [int];  // engine output beat, and its last pass flag
  bit          want_bypass[int];
  bit          want_term  [int];
  result_t     results    [int];
  int          terminated;
  int          bypassed;

  // A missed start fails every cycle after it, so only the first errors
  // are printed.
  localparam int PRINTED_ERRORS = 20;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= PRINTED_ERRORS) $display("ERROR N_MAX=%0d %0t %s", N_MAX, $time, what);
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

  // schedule of a block accepted at t0 (section 13.2), rows on even passes,
  // and the passes that early termination checks or bypasses (section 18)
  task automatic expect_block(int t0, logic [SEQ_W-1:0] seq);
    int iterations = passes / 2;
    int stop = 0;
    converge[seq] = $urandom_range(iterations, 1);
    for (int i = 1; i < iterations; i++) begin
      if (stop == 0 && blk_cfg.et_enable && i >= int'(blk_cfg.et_min) && i >= converge[seq]) begin
        stop = i;
      end
    end
    want_iters[seq] = stop == 0 ? iterations : stop;
    entry_of.delete(seq);
    for (int pass = 0; pass < passes; pass++) begin
      int s_p = t0 + FMT_LAT + L_COMB + pass * interleave * block_time;
      int beats = 1 << (pass % 2 == 0 ? blk_cfg.row.code : blk_cfg.col.code);
      int voids = (pass % 2 == 0 ? int'(blk_cfg.col.short_len) : int'(blk_cfg.row.short_len)) % 32;
      bit bypass = stop != 0 && pass >= 2 * stop;
      bit checked = pass % 2 == 1 && pass < passes - 1 && !bypass;
      if (pass > 0) want_rd.push_back(s_p - RD_LAT);
      if (pass < passes - 1) begin
        want_wr.push_back(s_p + L_ENG);
        want_wr_seq[s_p+L_ENG] = seq;
      end else begin
        want_desc.push_back(s_p + L_ENG);
      end
      if (checked) want_first[s_p+L_ENG] = '{seq: seq, iteration: ITER_W'((pass + 1) / 2)};
      if (bypass) want_bypass[s_p] = 1'b1;
      if (stop != 0 && pass == 2 * stop - 1) want_term[s_p+L_ENG+block_time+CHK_LAT] = 1'b1;
      for (int q = 0; q < block_time; q++) begin
        want_ctx[s_p+q] = '{
            seq: seq,
            code: pass % 2 == 0 ? blk_cfg.row : blk_cfg.col,
            beats_m1: BEAT_W'(beats - 1),
            void_line: q / beats < voids,
            bypass: bypass
        };
        out_beat[s_p+L_ENG+q] = pass == passes - 1;
        if (checked) want_route[s_p+L_ENG+q] = 1'b1;
      end
    end
  endtask

  // The second final check sees a pass's T output beats from its first, and
  // gives its result CHK_LAT cycles after the last.
  always @(negedge clk) begin
    et_valid  <= 1'b0;
    et_pass   <= 1'b0;
    et_result <= '0;
    if (rst_n && results.exists(int'(now))) begin
      et_valid  <= 1'b1;
      et_pass   <= results[int'(now)].pass;
      et_result <= results[int'(now)].info;
      results.delete(int'(now));
    end
  end

  always @(negedge clk) begin
    automatic int cycle = int'(now);
    automatic bit first = want_first.exists(cycle);
    automatic bit route = want_route.exists(cycle);
    automatic bit bypass = want_bypass.exists(cycle);
    automatic bit term = want_term.exists(cycle);
    if (rst_n) begin
      if (et_first || first) begin
        check(et_first && first, $sformatf(
              "pass check start at %0d: %0b, expected %0b", cycle, et_first, first));
      end
      if (et_first && first) begin
        automatic check_pass_t want = want_first[cycle];
        check(et_info.iteration == want.iteration, $sformatf(
              "pass check of seq %0d: iteration %0d", want.seq, et_info.iteration));
        if (entry_of.exists(want.seq)) begin
          check(et_info.entry == entry_of[want.seq].entry, $sformatf(
                "seq %0d moved to entry %0d", want.seq, et_info.entry));
        end
        entry_of[want.seq] = et_info;
        results[cycle+block_time-1+CHK_LAT] = '{
            info: et_info,
            pass: int'(want.iteration) >= converge[want.seq]
        };
        want_first.delete(cycle);
      end
      if (out_beat.exists(cycle)) begin
        check(et_route == route && out_to_stage == out_beat[cycle], $sformatf(
              "output beat at %0d: route %0b, to stage %0b", cycle, et_route, out_to_stage));
        out_beat.delete(cycle);
        want_route.delete(cycle);
      end
      if (ev_et_bypass || bypass) begin
        check(ev_et_bypass && bypass, $sformatf(
              "bypass event at %0d: %0b, expected %0b", cycle, ev_et_bypass, bypass));
        bypassed += int'(ev_et_bypass);
        want_bypass.delete(cycle);
      end
      if (ev_et_term || term) begin
        check(ev_et_term && term, $sformatf(
              "termination event at %0d: %0b, expected %0b", cycle, ev_et_term, term));
        terminated += int'(ev_et_term);
        want_term.delete(cycle);
      end
      if (desc_valid) begin
        check(desc_iters == ITER_W'(want_iters[desc.seq]), $sformatf(
              "descriptor of seq %0d: %0d iterations", desc.seq, desc_iters));
      end
      check(schedule(sched) == schedule(ref_sched), $sformatf(
            "schedule at %0d differs from the copy without check results", now));
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (tp_rd_start)
        check(queue_pop(want_rd, int'(now)), $sformatf("unexpected read start at %0d", now));
      if (tp_wr_sob) begin
        check(queue_pop(want_wr, int'(now)), $sformatf("unexpected write start at %0d", now));
        check(want_wr_seq.exists(int'(now)) && tp_wr_seq == want_wr_seq[int'(now)], $sformatf(
              "write start at %0d names seq %0d", now, tp_wr_seq));
        want_wr_seq.delete(int'(now));
      end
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
              && eng_ctx.beats_m1 == want.beats_m1 && eng_ctx.void_line == want.void_line
              && eng_ctx.bypass == want.bypass,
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
                     logic col_t_m1 = 1'b0, logic et_enable = 1'b0, int et_min = 1,
                     bit at_once = 1'b0);
    int sent = 0;
    int was_terminated = terminated;
    int was_bypassed = bypassed;
    blk_cfg = CFG_RESET;
    blk_cfg.row = pick(code, row_t_m1);
    blk_cfg.col = pick(code, col_t_m1);
    blk_cfg.iterations = ITER_W'(iterations);
    blk_cfg.et_enable = et_enable;
    blk_cfg.et_min = ITER_W'(et_min);
    block_time = 32 * (1 << code) * (1 << code);
    interleave = block_time == 32 ? 3 : 2;
    passes = 2 * iterations;
    starts.delete();
    if (!at_once) @(negedge clk);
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
        want_rd.size() == 0 && want_wr.size() == 0 && want_wr_seq.size() == 0
          && want_desc.size() == 0 && want_ctx.size() == 0,
        "events left over");
    check(
        want_first.size() == 0 && want_route.size() == 0 && out_beat.size() == 0
          && want_bypass.size() == 0 && want_term.size() == 0 && results.size() == 0,
        "termination events left over");
    check(drained, "not drained at the end");
    check(starts.size() == blocks, "blocks not all started");
    $display("N_MAX=%0d run code %0d I=%0d: %0d blocks started at %p, now %0d", N_MAX, code,
             iterations, starts.size(), starts, now);
    $display("N_MAX=%0d run code %0d I=%0d ET %0b min %0d: %0d terminated, %0d bypass passes",
             N_MAX, code, iterations, et_enable, et_min, terminated - was_terminated,
             bypassed - was_bypassed);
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
          void_line: q < int'(blk_cfg.col.short_len) % 32,
          bypass: 1'b0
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

  // A block aborted after the given number of accepted beats, in a free slot.
  // The engine sees the abort L_COMB cycles after the input and still
  // delivers the beat in its output register in that cycle (section 5.4), so
  // the first output beat goes to the transpose, with a write start, when the
  // abort comes no earlier than that beat.
  task automatic abort_after(int beats, logic [SEQ_W-1:0] seq);
    int t0;
    int first_out;
    int engine_abort;
    int row_beats = 1 << blk_cfg.row.code;
    int voids = int'(blk_cfg.col.short_len) % 32;
    while (!slot_open) @(negedge clk);
    t0 = int'(now);
    first_out = t0 + FMT_LAT + L_COMB + L_ENG;
    engine_abort = t0 + beats + L_COMB;
    blk_start = 1'b1;
    blk_seq = seq;
    for (int q = 0; q < beats; q++) begin
      want_ctx[t0+FMT_LAT+L_COMB+q] = '{
          seq: seq,
          code: blk_cfg.row,
          beats_m1: BEAT_W'(row_beats - 1),
          void_line: q / row_beats < voids,
          bypass: 1'b0
      };
    end
    if (engine_abort >= first_out) begin
      want_wr.push_back(first_out);
      want_wr_seq[first_out] = seq;
      for (int cycle = first_out; cycle <= engine_abort; cycle++) out_beat[cycle] = 1'b0;
    end
    @(negedge clk);
    blk_start = 1'b0;
    blk_due_valid = 1'b1;
    @(negedge clk);
    blk_due_valid = 1'b0;
    repeat (beats - 2) @(negedge clk);
    blk_abort = 1'b1;
    @(negedge clk);
    blk_abort = 1'b0;
  endtask

  // Aborts on either side of FMT_LAT + L_ENG beats, then two aborted blocks
  // and two whole ones, the last three back to back. The second aborted block
  // leaves only its first output beat to the transpose.
  task automatic run_abort_edge(code_t code);
    int block_beats = 32 << (2 * int'(code));
    int edge_beats = FMT_LAT + L_ENG;
    blk_cfg = CFG_RESET;
    blk_cfg.row = pick(code, 1'b0);
    blk_cfg.col = pick(code, 1'b1);
    blk_cfg.iterations = ITER_W'(1);
    @(negedge clk);
    for (int beats = edge_beats - 1; beats <= edge_beats + 1 && beats < block_beats; beats++) begin
      abort_after(beats, SEQ_W'(200 + beats - edge_beats));
      check(slot_open, $sformatf("no free slot after an abort at beat %0d", beats));
      repeat (L_COMB + L_ENG + 8) @(negedge clk);
    end
    abort_after(edge_beats + 6 < block_beats ? edge_beats + 6 : block_beats - 1, SEQ_W'(210));
    repeat (7) @(negedge clk);
    abort_after(edge_beats, SEQ_W'(211));
    run(code, 1, 2, 1'b0, 1'b1, 1'b0, 1, 1'b1);
  endtask

  initial begin
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    terminated = 0;
    bypassed   = 0;
    blk_cfg    = CFG_RESET;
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
    run_abort_edge(N_MAX >= 64 ? CODE_64 : CODE_32);

    // early termination on and off, ET_MIN below and above the convergence
    run(CODE_32, 2, 7, 1'b1, 1'b1, 1'b1, 1);
    run(CODE_32, 3, 6, 1'b0, 1'b0, 1'b1, 2);
    run(CODE_32, 8, 4, 1'b0, 1'b1, 1'b1, 1);
    run(CODE_32, 8, 4, 1'b1, 1'b0, 1'b1, 5);
    run(CODE_32, 3, 5, 1'b0, 1'b0, 1'b0, 1);
    if (N_MAX >= 64) begin
      run(CODE_64, 3, 5, 1'b0, 1'b0, 1'b1, 1);
      run(CODE_64, 8, 3, 1'b1, 1'b1, 1'b1, 3);
    end
    if (N_MAX >= 256) begin
      run(CODE_256, 2, 3, 1'b1, 1'b1, 1'b1, 1);
    end
    check(terminated > 0 && bypassed > 0, "no block terminated");
    done = 1'b1;
  end

endmodule
