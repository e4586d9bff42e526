// =============================================================================
// tb_iter_seq.sv : link sequencer schedule, aborts and descriptors
// =============================================================================
// verilator coverage_off

module tb_iter_seq;
  import pz_pkg::*;

  // ===========================================================================
  // Schedule of the specification
  // ===========================================================================

  localparam int STAGES = HI_LINK;
  localparam int L_FMT = 2;
  localparam int L_COMB = 10;
  localparam int L_IN = L_FMT + L_COMB;
  localparam int L_ENG = 32;
  localparam int L_TP = 520;
  localparam int RD_LEAD = 8;
  localparam int L_LINK = 4622;
  localparam int P_MAX = 1024;
  localparam int TIME_MOD = 1 << TIME_W;

  // start the counter close to its wrap so that every schedule crosses it
  localparam int NOW0 = TIME_MOD - 30000;

  function automatic int stage_first(int t0, int stage);
    return t0 + L_IN + (stage - 1) * (L_ENG + L_TP);
  endfunction

  // ===========================================================================
  // Blocks
  // ===========================================================================

  typedef struct {
    int        t0;
    int        size;      // T, cycles
    int        br;
    int        bc;
    blk_cfg_t  cfg;
    bit [7:0]  seq;
    bit [63:0] tag;
    blk_comb_t comb;
    int        delay;     // L_LINK or the constant-delay total
    bit        complete;
    int        abort_at;  // cycle of the abort
    int        lost_at;   // reset cycle, or never
  } block_t;

  block_t       blocks         [       $];
  int           cursor;
  bit           marker_pending;
  bit     [7:0] next_seq;

  int           start_at       [int];
  int           done_at        [int];
  int           abort_ev       [int];
  int           reset_from;
  int           reset_to;

  int           eng_at         [  STAGES] [int];
  int           sob_at         [STAGES-1] [int];
  int           read_at        [STAGES-1] [int];
  int           desc_at        [int];

  int           checks;
  int           errors;

  function automatic int code_n_of(int code);
    return 32 << code;
  endfunction

  // k = n - t*m - 1
  function automatic int code_k_of(int code, int t);
    return (32 << code) - t * (5 + code) - 1;
  endfunction

  // a code of either t and a shortening of the link build that gives b beats
  // per line
  function automatic code_cfg_t pick_code(int b, bit max_short);
    code_cfg_t result;
    int codes[$];
    int code;
    int t;
    int low;
    int high;
    /*verilator unroll_disable*/
    for (int c = 0; c <= 2; c++) begin
      if (code_n_of(c) >= 32 * b) codes.push_back(c);
    end
    code = codes[$urandom_range(codes.size()-1)];
    t    = $urandom_range(2, 1);
    low  = code_n_of(code) - 32 * b;
    high = code_n_of(code) - 32 * (b - 1) - 1;
    if (high > code_k_of(code, t) - 1) high = code_k_of(code, t) - 1;
    result.t_m1      = t == 2;
    result.code      = code_t'(code);
    result.short_len = SHORT_W'(max_short ? high : $urandom_range(high, low));
    return result;
  endfunction

  function automatic int beats_of(code_cfg_t code);
    return (code_n_of(int'(code.code)) - int'(code.short_len) + 31) / 32;
  endfunction

  function automatic blk_cfg_t random_cfg(int br, int bc, bit max_short);
    blk_cfg_t cfg;
    cfg.row       = pick_code(br, max_short);
    cfg.col       = pick_code(bc, max_short);
    cfg.patterns  = pat_t'($urandom_range(2));
    cfg.rule      = rule_t'($urandom_range(1));
    cfg.comb_rule = comb_rule_t'($urandom_range(1));
    /*verilator unroll_disable*/
    for (int h = 0; h < HI_LINK; h++) begin
      cfg.hi[h].alpha = ALPHA_W'($urandom);
      cfg.hi[h].beta  = BETA_W'($urandom);
      cfg.hi[h].gamma = GAMMA_W'($urandom);
    end
    cfg.cfg_index = CFG_INDEX_W'($urandom);
    return cfg;
  endfunction

  function automatic void put_event(ref int events[int], input int cycle, input int index,
                                    input string what);
    if (events.exists(cycle)) begin
      $fatal(1, "stimulus: two %s events in cycle %0d", what, cycle);
    end
    events[cycle] = index;
  endfunction

  // abort_beat 0 means complete; otherwise the block stops at that beat,
  // by a gap or by the next block's start-of-block (marker). E1 sees the
  // abort L_COMB cycles later, and its first abort_beat - L_FMT beats.
  function automatic void add_block(int br, int bc, int idle, int abort_beat, bit marker,
                                    bit max_short = 0);
    block_t block;
    int index;
    block.br       = br;
    block.bc       = bc;
    block.size     = 32 * br * bc;
    block.cfg      = random_cfg(br, bc, max_short);
    block.t0       = cursor + (marker_pending ? 0 : idle);
    block.seq      = next_seq;
    block.tag      = {$urandom, $urandom};
    block.comb     = blk_comb_t'($urandom);
    block.delay    = $urandom_range(1) == 0 ? L_LINK : L_LINK + $urandom_range(P_MAX);
    block.complete = abort_beat == 0;
    block.abort_at = abort_beat == 0 ? -1 : block.t0 + abort_beat;
    block.lost_at  = 1 << 30;
    if (beats_of(block.cfg.row) != br || beats_of(block.cfg.col) != bc) begin
      $fatal(1, "stimulus: code pick gives the wrong shape");
    end
    if (abort_beat >= block.size) begin
      $fatal(1, "stimulus: abort beyond the block");
    end
    index = blocks.size();
    blocks.push_back(block);
    next_seq++;
    put_event(start_at, block.t0, index, "start");
    if (block.complete) begin
      put_event(done_at, block.t0 + block.size - 1, index, "done");
      cursor         = block.t0 + block.size;
      marker_pending = 0;
    end else begin
      put_event(abort_ev, block.abort_at, index, "abort");
      cursor         = marker ? block.abort_at : block.abort_at + 1;
      marker_pending = marker;
    end
  endfunction

  function automatic void add_random(int idle, int abort_beat = 0, bit marker = 0);
    add_block($urandom_range(4, 1), $urandom_range(4, 1), idle, abort_beat, marker, $urandom_range(3
              ) == 0);
  endfunction

  // ===========================================================================
  // Stimulus plan
  // ===========================================================================

  function automatic void plan();
    int order[$];
    int abort_beats[] = '{1, 2, 3, 27, 28, 29, 30, 31, 32, 33, 34, 35, 63};
    int cut;
    cursor         = 100;
    marker_pending = 0;
    next_seq       = 8'd250;
    reset_from     = -1;
    reset_to       = -1;

    // every ordered pair of shapes back to back: i i j i for every j above i
    /*verilator unroll_disable*/
    for (int i = 0; i < 16; i++) begin
      order.push_back(i);
      order.push_back(i);
      for (int j = i + 1; j < 16; j++) begin
        order.push_back(j);
        order.push_back(i);
      end
    end
    foreach (order[n]) begin
      add_block(order[n] / 4 + 1, order[n] % 4 + 1, 0, 0, 0, n % 5 == 0);
    end

    // aborts around the first transpose write, by gap and by marker
    foreach (abort_beats[n]) begin
      /*verilator unroll_disable*/
      for (int marker = 0; marker < 2; marker++) begin
        add_block(2, $urandom_range(4, 1), $urandom_range(2), abort_beats[n], marker[0]);
        add_random($urandom_range(3));
      end
    end
    add_block(4, 4, 0, 511, 1);
    add_block(1, 1, 0, 0, 0);
    add_block(1, 1, 0, 31, 0);
    add_block(4, 4, 0, 0, 0);

    // a start-of-block on every beat for 300 cycles, then good blocks
    /*verilator unroll_disable*/
    for (int n = 0; n < 300; n++) begin
      add_block($urandom_range(4, 1), $urandom_range(4, 1), 0, 1, 1);
    end
    /*verilator unroll_disable*/
    for (int n = 0; n < 30; n++) begin
      add_random(n % 3 == 0 ? $urandom_range(40) : 0);
    end

    // random traffic with short gaps, so that store reads meet its writes
    /*verilator unroll_disable*/
    for (int n = 0; n < 300; n++) begin
      add_random($urandom_range(3) == 0 ? $urandom_range(7) : 0, $urandom_range(9
                 ) == 0 ? $urandom_range(31, 1) : 0, $urandom_range(1) == 1);
    end

    // smallest blocks back to back fill the store deepest
    /*verilator unroll_disable*/
    for (int n = 0; n < 200; n++) begin
      add_block(1, 1, 0, 0, 0);
    end

    // reset in mid-traffic and inside an open block, then a block in the
    // first cycle after it
    /*verilator unroll_disable*/
    for (int n = 0; n < 20; n++) begin
      add_random(0);
    end
    add_block(4, 4, 0, 0, 0);
    cut        = blocks.size() - 1;
    reset_from = blocks[cut].t0 + 200;
    reset_to   = reset_from + 5;
    done_at.delete(blocks[cut].t0 + blocks[cut].size - 1);
    /*verilator unroll_disable*/
    foreach (blocks[b]) begin
      blocks[b].lost_at = reset_from;
    end
    cursor = reset_to;
    /*verilator unroll_disable*/
    for (int n = 0; n < 40; n++) begin
      add_random(n % 4 == 3 ? $urandom_range(60) : 0, n % 7 == 6 ? $urandom_range(20, 1) : 0,
                 n % 2 == 0);
    end
    if (marker_pending) add_random(0);
  endfunction

  // ===========================================================================
  // Expected events
  // ===========================================================================

  function automatic void expect_all();
    /*verilator unroll_disable*/
    foreach (blocks[b]) begin
      automatic block_t block = blocks[b];
      /*verilator unroll_disable*/
      for (int k = 1; k <= STAGES; k++) begin
        int first;
        int beats;
        if (k > 1 && !block.complete) continue;
        first = stage_first(block.t0, k);
        beats = block.complete ? block.size : block.abort_at + L_COMB - first;
        for (int q = 0; q < beats; q++) begin
          if (first + q < block.lost_at) put_event(eng_at[k-1], first + q, b, "engine beat");
        end
        // E1 still delivers the beat in its output register in the abort
        // cycle, so an abort in the cycle of the first output beat keeps it
        if (k < STAGES && first + L_ENG < block.lost_at
            && (block.complete || block.abort_at + L_COMB >= first + L_ENG)) begin
          put_event(sob_at[k-1], first + L_ENG, b, "transpose write");
        end
        if (k > 1 && first - RD_LEAD < block.lost_at) begin
          put_event(read_at[k-2], first - RD_LEAD, b, "transpose read");
        end
        if (k == STAGES && first + L_ENG < block.lost_at) begin
          put_event(desc_at, first + L_ENG, b, "descriptor");
        end
      end
    end
  endfunction

  function automatic eng_ctx_t expected_ctx(block_t block, int stage, int q);
    eng_ctx_t ctx;
    bit rows;
    int beats;
    int line;
    rows          = stage % 2 == 1;
    beats         = rows ? block.br : block.bc;
    line          = q / beats;
    ctx           = '0;
    ctx.t_m1      = rows ? block.cfg.row.t_m1 : block.cfg.col.t_m1;
    ctx.code      = rows ? block.cfg.row.code : block.cfg.col.code;
    ctx.short_len = rows ? block.cfg.row.short_len : block.cfg.col.short_len;
    ctx.beats_m1  = BEAT_W'(beats - 1);
    if (rows) begin
      ctx.void_line = code_n_of(int'(block.cfg.col.code)) - 32 * block.bc + line <
          int'(block.cfg.col.short_len);
    end else begin
      ctx.void_line = code_n_of(int'(block.cfg.row.code)) - 32 * block.br + line <
          int'(block.cfg.row.short_len);
    end
    ctx.patterns = block.cfg.patterns;
    ctx.rule     = block.cfg.rule;
    ctx.hi       = block.cfg.hi[stage-1];
    ctx.seq      = block.seq;
    return ctx;
  endfunction

  function automatic bit [TIME_W-1:0] time_of(int cycle);
    return TIME_W'(NOW0 + cycle);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  logic      [TIME_W-1:0]             now;
  logic                               blk_start;
  logic      [ SEQ_W-1:0]             blk_start_seq;
  logic      [ TAG_W-1:0]             blk_start_tag;
  blk_cfg_t                           blk_start_cfg;
  logic      [TIME_W-1:0]             blk_start_due;
  logic                               blk_done;
  logic      [ SEQ_W-1:0]             blk_done_seq;
  blk_comb_t                          blk_done_comb;
  logic                               blk_abort;
  logic      [ SEQ_W-1:0]             blk_abort_seq;
  logic                               e1_abort;
  logic      [ SEQ_W-1:0]             e1_abort_seq;
  logic      [STAGES-1:0]             eng_valid;
  logic      [STAGES-1:0]             eng_sol;
  logic      [STAGES-1:0]             eng_eol;
  logic      [STAGES-1:0][BEAT_W-1:0] eng_beat;
  eng_ctx_t  [STAGES-1:0]             eng_ctx;
  logic      [STAGES-2:0]             tp_wr_sob;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_wr_bw_m1;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_wr_rb_m1;
  logic      [STAGES-2:0][ SEQ_W-1:0] tp_wr_seq;
  logic      [STAGES-2:0]             tp_rd_start;
  logic      [STAGES-2:0][TIME_W-1:0] tp_rd_w0;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_rd_bw_m1;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_rd_rb_m1;
  logic                               desc_valid;
  blk_desc_t                          desc;
  logic      [TIME_W-1:0]             desc_due;

  pz_iter_seq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_start_seq(blk_start_seq),
      .blk_start_tag(blk_start_tag),
      .blk_start_cfg(blk_start_cfg),
      .blk_start_due(blk_start_due),
      .blk_done     (blk_done),
      .blk_done_seq (blk_done_seq),
      .blk_done_comb(blk_done_comb),
      .blk_abort    (blk_abort),
      .blk_abort_seq(blk_abort_seq),
      .e1_abort     (e1_abort),
      .e1_abort_seq (e1_abort_seq),
      .eng_valid    (eng_valid),
      .eng_sol      (eng_sol),
      .eng_eol      (eng_eol),
      .eng_beat     (eng_beat),
      .eng_ctx      (eng_ctx),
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
      .desc_due     (desc_due)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(bit ok, int cycle, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_cycle(int cycle);
    /*verilator unroll_disable*/
    for (int k = 1; k <= STAGES; k++) begin
      if (eng_at[k-1].exists(cycle)) begin
        automatic block_t   block = blocks[eng_at[k-1][cycle]];
        automatic int       q = cycle - stage_first(block.t0, k);
        automatic int       beats = k % 2 == 1 ? block.br : block.bc;
        automatic eng_ctx_t ctx = expected_ctx(block, k, q);
        check(eng_valid[k-1] === 1'b1, cycle, $sformatf(
              "E%0d beat %0d of seq %0d missing", k, q, block.seq));
        check(
            eng_sol[k-1] === (q % beats == 0) && eng_eol[k-1] === (q % beats == beats - 1)
              && eng_beat[k-1] === BEAT_W'(q % beats),
            cycle, $sformatf("E%0d framing of beat %0d", k, q));
        check(eng_ctx[k-1] === ctx, cycle, $sformatf(
              "E%0d context of beat %0d: got %h, expected %h", k, q, eng_ctx[k-1], ctx));
      end else begin
        check(eng_valid[k-1] === 1'b0, cycle, $sformatf("E%0d beat not expected", k));
      end
    end

    /*verilator unroll_disable*/
    for (int k = 1; k < STAGES; k++) begin
      if (sob_at[k-1].exists(cycle)) begin
        automatic block_t block = blocks[sob_at[k-1][cycle]];
        automatic int     bw = k % 2 == 1 ? block.br : block.bc;
        automatic int     rb = k % 2 == 1 ? block.bc : block.br;
        check(
            tp_wr_sob[k-1] === 1'b1 && tp_wr_seq[k-1] === block.seq
              && tp_wr_bw_m1[k-1] === BEAT_W'(bw - 1) && tp_wr_rb_m1[k-1] === BEAT_W'(rb - 1),
            cycle, $sformatf(
            "T%0d write start of seq %0d: sob %b seq %0d bw %0d rb %0d",
            k,
            block.seq,
            tp_wr_sob[k-1],
            tp_wr_seq[k-1],
            tp_wr_bw_m1[k-1],
            tp_wr_rb_m1[k-1]
            ));
      end else begin
        check(tp_wr_sob[k-1] === 1'b0, cycle, $sformatf("T%0d write start not expected", k));
      end

      if (read_at[k-1].exists(cycle)) begin
        automatic block_t block = blocks[read_at[k-1][cycle]];
        automatic int     bw = k % 2 == 1 ? block.br : block.bc;
        automatic int     rb = k % 2 == 1 ? block.bc : block.br;
        check(tp_rd_start[k-1] === 1'b1 && tp_rd_w0[k-1] === time_of(
              stage_first(block.t0, k) + L_ENG
              ) && tp_rd_bw_m1[k-1] === BEAT_W'(bw - 1) && tp_rd_rb_m1[k-1] === BEAT_W'(rb - 1),
              cycle, $sformatf("T%0d read start of seq %0d", k, block.seq));
      end else begin
        check(tp_rd_start[k-1] === 1'b0, cycle, $sformatf("T%0d read start not expected", k));
      end
    end

    if (desc_at.exists(cycle)) begin
      automatic block_t block = blocks[desc_at[cycle]];
      check(desc_valid === 1'b1 && desc.seq === block.seq && desc.start === time_of(block.t0
            ) && desc.cfg === block.cfg && desc.tag === block.tag && desc.comb === block.comb &&
                desc_due === time_of(
            block.t0 + block.delay), cycle, $sformatf(
            "descriptor of seq %0d: got seq %0d start %0d comb %b tag %h, cfg %s",
            block.seq,
            desc.seq,
            desc.start,
            desc.comb,
            desc.tag,
            desc.cfg === block.cfg ? "equal" : "differs"
            ));
    end else begin
      check(desc_valid === 1'b0, cycle, "descriptor not expected");
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int seed;
    int last;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    plan();
    expect_all();

    last = 0;
    /*verilator unroll_disable*/
    foreach (blocks[b]) begin
      if (stage_first(blocks[b].t0, STAGES) + L_ENG + 64 > last) begin
        last = stage_first(blocks[b].t0, STAGES) + L_ENG + 64;
      end
    end

    rst_n     = 1'b0;
    blk_start = 1'b0;
    blk_done  = 1'b0;
    blk_abort = 1'b0;
    e1_abort  = 1'b0;
    now       = time_of(0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < last; cycle++) begin
      @(negedge clk);
      if (cycle == reset_from) rst_n = 1'b0;
      if (cycle == reset_to - 1) rst_n = 1'b1;
      now           = time_of(cycle);
      blk_start     = start_at.exists(cycle);
      blk_start_seq = 'x;
      blk_start_tag = 'x;
      blk_start_cfg = 'x;
      blk_start_due = 'x;
      if (blk_start) begin
        automatic block_t block = blocks[start_at[cycle]];
        blk_start_seq = block.seq;
        blk_start_tag = block.tag;
        blk_start_cfg = block.cfg;
        blk_start_due = time_of(block.t0 + block.delay);
      end
      blk_done = done_at.exists(cycle);
      blk_done_seq = blk_done ? blocks[done_at[cycle]].seq : 'x;
      blk_done_comb = blk_done ? blocks[done_at[cycle]].comb : 'x;
      blk_abort = abort_ev.exists(cycle);
      blk_abort_seq = blk_abort ? blocks[abort_ev[cycle]].seq : 'x;
      // the combining store's delayed abort, lost in a reset like its beats
      e1_abort = abort_ev.exists(cycle - L_COMB) &&
          !(cycle - L_COMB < reset_from && cycle >= reset_from);
      e1_abort_seq = e1_abort ? blocks[abort_ev[cycle-L_COMB]].seq : 'x;
      #1;
      check_cycle(cycle);
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS iter_seq checks=%0d", checks);
    end else begin
      $error("FAIL iter_seq errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
