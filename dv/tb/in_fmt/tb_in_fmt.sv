// =============================================================================
// tb_in_fmt.sv : input formatter unit testbench
// =============================================================================
// verilator coverage_off

module tb_in_fmt;
  import pz_pkg::*;

  localparam int N_MAX = LINK_N_MAX;
  localparam int HALF = 5;
  localparam int L_FMT = 2;
  localparam int DATA_W = LANES * R_W;
  localparam int RANDOM_WORDS = ($bits(pz_cfg_t) + 31) / 32;

  // k of each code index {t - 1, m - 5}
  localparam int CODE_K[8] = '{26, 57, 120, 247, 21, 51, 113, 239};

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                clk = 1'b0;
  logic                                rst_n;
  logic                                s_axis_tvalid;
  logic                                s_axis_tready;
  logic     [     DATA_W-1:0]          s_axis_tdata;
  logic     [   S_USER_W-1:0]          s_axis_tuser;
  pz_cfg_t                             cfg_blk;
  logic     [CFG_INDEX_W-1:0]          cfg_index;
  logic                                blk_start;
  logic     [      SEQ_W-1:0]          blk_seq;
  logic     [      TAG_W-1:0]          blk_tag;
  comb_req_t                           blk_req;
  blk_cfg_t                            blk_cfg;
  logic                                blk_done;
  logic     [      SEQ_W-1:0]          done_seq;
  logic                                blk_abort;
  logic     [      SEQ_W-1:0]          abort_seq;
  logic     [      TAG_W-1:0]          abort_tag;
  logic                                discard;
  logic                                in_block_beat;
  logic                                e1_valid;
  logic                                e1_sol;
  logic                                e1_eol;
  logic     [     BEAT_W-1:0]          e1_beat;
  logic     [      LANES-1:0][R_W-1:0] e1_r;
  logic     [      SEQ_W-1:0]          e1_seq;

  always #HALF clk = ~clk;

  pz_in_fmt #(
      .N_MAX(N_MAX)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .slot_open    (1'b0),
      .cfg_blk      (cfg_blk),
      .cfg_index    (cfg_index),
      .blk_start    (blk_start),
      .blk_seq      (blk_seq),
      .blk_tag      (blk_tag),
      .blk_req      (blk_req),
      .blk_cfg      (blk_cfg),
      .blk_done     (blk_done),
      .done_seq     (done_seq),
      .blk_abort    (blk_abort),
      .abort_seq    (abort_seq),
      .abort_tag    (abort_tag),
      .discard      (discard),
      .in_block_beat(in_block_beat),
      .e1_valid     (e1_valid),
      .e1_sol       (e1_sol),
      .e1_eol       (e1_eol),
      .e1_beat      (e1_beat),
      .e1_r         (e1_r),
      .e1_seq       (e1_seq)
  );

  // ===========================================================================
  // Checking
  // ===========================================================================

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // One expected E1 beat, keyed by the cycle in which it must appear
  typedef struct {
    bit sol;
    bit eol;
    int beat;
    int seq;
    logic [LANES-1:0][R_W-1:0] r;
  } e1_beat_t;

  e1_beat_t expected_e1[longint];

  // current block, from the specification's grid (section 3)
  bit in_block = 0;
  bit seq_known = 0;
  int block_seq;
  logic [TAG_W-1:0] block_tag;
  int n1, n2, s1, s2, beats_per_row, beats_per_col, block_beats, beat_count;

  // statistics, to show that each class of case really ran
  int starts = 0, dones = 0, aborts = 0, discards = 0, empty_lanes = 0, min_inputs = 0;

  function automatic int ceil32(int value);
    return (value + 31) / 32;
  endfunction

  function automatic logic [R_W-1:0] expected_lane(int code_row, int code_pos,
                                                   logic [R_W-1:0] value);
    if (code_row < s1 || code_pos < s2) return 5'd15;
    if (value == 5'b10000) return 5'b10001;
    return value;
  endfunction

  task automatic model_start(input pz_cfg_t cfg, input logic [TAG_W-1:0] tag);
    n1            = 32 << cfg.col.code;
    n2            = 32 << cfg.row.code;
    s1            = int'(cfg.col.short_len);
    s2            = int'(cfg.row.short_len);
    beats_per_row = ceil32(n2 - s2);
    beats_per_col = ceil32(n1 - s1);
    block_beats   = 32 * beats_per_row * beats_per_col;
    beat_count    = 0;
    block_tag     = tag;
    in_block      = 1;
  endtask

  task automatic model_abort();
    // beats of the aborted block still due from the formatter are not given
    foreach (expected_e1[due]) begin
      if (due > cycle + 0 && expected_e1[due].seq == block_seq) expected_e1.delete(due);
    end
    in_block = 0;
    aborts++;
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      data[R_W*lane+:R_W] = ($urandom_range(0, 7) == 0) ? 5'b10000 : R_W'($urandom());
    end
    return data;
  endfunction

  function automatic logic [TAG_W-1:0] random_tag();
    return {$urandom(), $urandom()};
  endfunction

  function automatic code_cfg_t random_code(int max_code);
    return random_shortening(code_t'($urandom_range(0, max_code)), 1'($urandom()));
  endfunction

  function automatic code_cfg_t random_shortening(code_t code, logic t_m1);
    code_cfg_t result;
    int k, choice;
    result.code = code;
    result.t_m1 = t_m1;
    k = CODE_K[{t_m1, code}];
    choice = $urandom_range(0, 7);
    case (choice)
      0: result.short_len = 0;
      1: result.short_len = SHORT_W'(k - 1);
      2: result.short_len = SHORT_W'(32 * $urandom_range(0, (k - 1) / 32));
      3: result.short_len = SHORT_W'((32 * $urandom_range(1, (k + 30) / 32) - 1) % k);
      default: result.short_len = SHORT_W'($urandom_range(0, k - 1));
    endcase
    return result;
  endfunction

  function automatic pz_cfg_t random_cfg();
    pz_cfg_t cfg;
    logic [32*RANDOM_WORDS-1:0] bits;
    /*verilator unroll_disable*/
    for (int word = 0; word < RANDOM_WORDS; word++) bits[32*word+:32] = $urandom();
    cfg          = bits[$bits(pz_cfg_t)-1:0];
    cfg.row      = random_code(2);
    cfg.col      = random_code(2);
    cfg.patterns = pat_t'($urandom_range(0, 2));
    return cfg;
  endfunction

  // Drives one cycle, checks every output against the model and advances it.
  task automatic step(input bit valid, input bit marker, input logic [DATA_W-1:0] data,
                      input logic [TAG_W-1:0] tag, input pz_cfg_t cfg,
                      input logic [CFG_INDEX_W-1:0] index);
    bit exp_start, exp_done, exp_abort, exp_discard, exp_beat;
    int exp_done_seq, exp_abort_seq;
    logic [TAG_W-1:0] exp_abort_tag;
    blk_cfg_t exp_cfg;
    comb_req_t req;

    // every beat carries a random combining request, read on the start beat
    req = comb_req_t'($urandom());

    @(negedge clk);
    s_axis_tvalid = valid;
    s_axis_tdata  = data;
    s_axis_tuser  = {req, tag, marker};
    cfg_blk       = cfg;
    cfg_index     = index;
    #1;

    exp_start     = valid && marker;
    exp_abort     = in_block && (!valid || marker);
    exp_discard   = valid && !in_block && !marker;
    exp_beat      = valid && (in_block || marker);
    exp_abort_seq = block_seq;
    exp_abort_tag = block_tag;
    exp_done      = 0;

    check(s_axis_tready === 1'b1, "tready low outside reset");
    check(blk_start === exp_start, $sformatf("blk_start %b, expected %b", blk_start, exp_start));
    check(blk_abort === exp_abort, $sformatf("blk_abort %b, expected %b", blk_abort, exp_abort));
    check(discard === exp_discard, $sformatf("discard %b, expected %b", discard, exp_discard));
    check(in_block_beat === exp_beat, $sformatf(
          "in_block_beat %b, expected %b", in_block_beat, exp_beat));
    if (exp_abort) begin
      check(abort_seq == SEQ_W'(exp_abort_seq), $sformatf(
            "abort_seq %0d, expected %0d", abort_seq, exp_abort_seq));
      check(abort_tag == exp_abort_tag, "abort_tag is not the aborted block's tag");
      model_abort();
    end
    if (exp_discard) discards++;

    if (exp_start) begin
      if (seq_known) begin
        check(blk_seq == SEQ_W'(block_seq + 1), $sformatf(
              "blk_seq %0d, expected %0d", blk_seq, SEQ_W'(block_seq + 1)));
      end
      block_seq = int'(blk_seq);
      seq_known = 1;
      check(blk_tag == tag, "blk_tag is not the start beat's tag");
      check(blk_req == req, $sformatf(
            "blk_req %b, expected the start beat's %b", blk_req, req));
      exp_cfg.row       = cfg.row;
      exp_cfg.col       = cfg.col;
      exp_cfg.patterns  = cfg.patterns;
      exp_cfg.rule      = cfg.rule;
      exp_cfg.comb_rule = cfg.comb_rule;
      exp_cfg.hi        = cfg.hi[HI_LINK-1:0];
      exp_cfg.cfg_index = index;
      check(blk_cfg == exp_cfg, "blk_cfg is not the configuration of the start cycle");
      model_start(cfg, tag);
      starts++;
    end

    if (exp_beat) begin
      e1_beat_t beat;
      int grid_row, code_row, code_pos;
      grid_row  = beat_count / beats_per_row;
      beat.beat = beat_count % beats_per_row;
      beat.sol  = beat.beat == 0;
      beat.eol  = beat.beat == beats_per_row - 1;
      beat.seq  = block_seq;
      code_row  = n1 - 32 * beats_per_col + grid_row;
      /*verilator unroll_disable*/
      for (int lane = 0; lane < LANES; lane++) begin
        code_pos = n2 - 32 * beats_per_row + 32 * beat.beat + lane;
        beat.r[lane] = expected_lane(code_row, code_pos, data[R_W*lane+:R_W]);
        if (code_row < s1 || code_pos < s2) empty_lanes++;
        else if (data[R_W*lane+:R_W] == 5'b10000) min_inputs++;
      end
      expected_e1[cycle+longint'(L_FMT)] = beat;
      beat_count++;
      if (beat_count == block_beats) begin
        exp_done     = 1;
        exp_done_seq = block_seq;
        in_block     = 0;
        dones++;
      end
    end

    check(blk_done === exp_done, $sformatf("blk_done %b, expected %b", blk_done, exp_done));
    if (exp_done) begin
      check(done_seq == SEQ_W'(exp_done_seq), $sformatf(
            "done_seq %0d, expected %0d", done_seq, exp_done_seq));
    end

    // E1 beat due in this cycle
    if (expected_e1.exists(cycle)) begin
      e1_beat_t beat;
      beat = expected_e1[cycle];
      expected_e1.delete(cycle);
      check(e1_valid === 1'b1, "E1 beat missing");
      check(e1_sol === beat.sol && e1_eol === beat.eol && e1_beat == BEAT_W'(beat.beat), $sformatf(
            "E1 framing sol %b eol %b beat %0d, expected %b %b %0d",
            e1_sol,
            e1_eol,
            e1_beat,
            beat.sol,
            beat.eol,
            beat.beat
            ));
      check(e1_seq == SEQ_W'(beat.seq), "E1 seq");
      check(e1_r === beat.r, $sformatf("E1 data %h, expected %h", e1_r, beat.r));
    end else begin
      check(e1_valid === 1'b0, "unexpected E1 beat");
    end

    cycle++;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles)
      step(0, 1'($urandom_range(0, 1)), random_data(), random_tag(), random_cfg(), 8'($urandom()));
  endtask

  task automatic stray_beats(input int beats);
    repeat (beats) step(1, 0, random_data(), random_tag(), random_cfg(), 8'($urandom()));
  endtask

  // ===========================================================================
  // Blocks
  // ===========================================================================

  typedef enum {
    END_COMPLETE,
    END_GAP,
    END_MARKER,
    END_RESET
  } block_end_t;

  function automatic int grid_beats(pz_cfg_t cfg);
    return 32 * ceil32((32 << cfg.row.code) - int'(cfg.row.short_len)) *
        ceil32((32 << cfg.col.code) - int'(cfg.col.short_len));
  endfunction

  // Sends beats 0 to stop-1 of a block and then ends it as asked. A marker end
  // sends nothing more, so the caller's next block starts in the abort cycle.
  task automatic send_block(input pz_cfg_t cfg, input block_end_t how = END_COMPLETE,
                            input int stop = -1);
    logic [TAG_W-1:0] tag;
    int beats;
    tag   = random_tag();
    beats = (how == END_COMPLETE) ? grid_beats(cfg) : stop;
    for (int q = 0; q < beats; q++) begin
      // later beats carry junk configuration and tags, which must be ignored
      if (q == 0) step(1, 1, random_data(), tag, cfg, 8'($urandom()));
      else step(1, 0, random_data(), random_tag(), random_cfg(), 8'($urandom()));
    end
    if (how == END_GAP) idle(1);
    if (how == END_RESET) reset_cycle($urandom_range(1, 3), 1'($urandom_range(0, 1)));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Asserts reset in mid-cycle, holds it, releases it before an edge and then
  // presents a beat in the first cycle after that edge.
  task automatic reset_cycle(input int cycles, input bit first_is_start);
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1;
    check(s_axis_tready === 1'b0 && e1_valid === 1'b0, "ready or E1 valid high in reset");
    repeat (cycles) begin
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tuser  = {comb_req_t'($urandom()), random_tag(), 1'b1};
      #1;
      check(
          s_axis_tready === 1'b0 && blk_start === 1'b0 && in_block_beat === 1'b0 &&
                discard === 1'b0 && blk_abort === 1'b0 && e1_valid === 1'b0,
          "port active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(s_axis_tready === 1'b0 && blk_start === 1'b0 && in_block_beat === 1'b0,
          "beat accepted before the first edge out of reset");
    cycle++;
    in_block  = 0;
    seq_known = 0;
    expected_e1.delete();
    if (first_is_start) send_block(random_cfg(), END_COMPLETE);
    else stray_beats(1);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  int shortenings[$];

  initial begin
    pz_cfg_t cfg;
    int k;

    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    cfg_blk       = random_cfg();
    cfg_index     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cycle = 1;

    // every code pair and shortening class, back to back, with every pair of
    // t; the t = 2 pairs take the classes at the ends of the range
    /*verilator unroll_disable*/
    for (int t_pair = 0; t_pair < 4; t_pair++) begin
      /*verilator unroll_disable*/
      for (int row_code = 0; row_code <= 2; row_code++) begin
        /*verilator unroll_disable*/
        for (int col_code = 0; col_code <= 2; col_code++) begin
          /*verilator unroll_disable*/
          for (int axis = 0; axis < 2; axis++) begin
            logic row_t_m1;
            logic col_t_m1;
            row_t_m1 = t_pair[0];
            col_t_m1 = t_pair[1];
            k = axis != 0 ? CODE_K[{col_t_m1, 2'(col_code)}] : CODE_K[{row_t_m1, 2'(row_code)}];
            if (t_pair == 0) shortenings = {0, 1, 31, 32, 33, 63, 64, 65, 95, 96, 97, k - 2, k - 1};
            else shortenings = {0, 32, k - 2, k - 1};
            foreach (shortenings[i]) begin
              if (shortenings[i] > k - 1) continue;
              cfg     = random_cfg();
              cfg.row = random_shortening(code_t'(row_code), row_t_m1);
              cfg.col = random_shortening(code_t'(col_code), col_t_m1);
              if (axis != 0) begin
                cfg.col.short_len = SHORT_W'(shortenings[i]);
              end else begin
                cfg.row.short_len = SHORT_W'(shortenings[i]);
              end
              send_block(cfg);
            end
          end
        end
      end
    end

    // maximum shortening on both axes, for either t
    /*verilator unroll_disable*/
    for (int code_index = 0; code_index < 8; code_index++) begin
      if (code_index % 4 == 3) continue;
      cfg = random_cfg();
      cfg.row = '{
          t_m1: 1'(code_index / 4),
          code: code_t'(code_index % 4),
          short_len: SHORT_W'(CODE_K[code_index] - 1)
      };
      cfg.col = cfg.row;
      send_block(cfg);
    end

    // gaps at the first, middle and last beat, each followed by a block
    /*verilator unroll_disable*/
    for (int where = 0; where < 3; where++) begin
      repeat (4) begin
        int beats;
        cfg   = random_cfg();
        beats = grid_beats(cfg);
        send_block(cfg, END_GAP, where == 0 ? 1 : where == 1 ? beats / 2 : beats - 1);
        send_block(random_cfg());
      end
    end

    // start-of-block inside a block, including on the last beat
    repeat (6) begin
      cfg = random_cfg();
      send_block(cfg, END_MARKER, $urandom_range(1, grid_beats(cfg) - 1));
    end
    cfg = random_cfg();
    send_block(cfg, END_MARKER, grid_beats(cfg) - 1);
    send_block(random_cfg());

    // a start-of-block on every beat for 300 cycles, then good blocks
    /*verilator unroll_disable*/
    for (int i = 0; i < 300; i++) begin
      step(1, 1, random_data(), random_tag(), random_cfg(), 8'($urandom()));
    end
    send_block(random_cfg());
    send_block(random_cfg());

    // beats and idle cycles outside blocks
    stray_beats(5);
    idle(3);
    send_block(random_cfg());
    stray_beats(1);
    send_block(random_cfg());

    // reset in mid-block, then a beat in the first cycle after it
    cfg = random_cfg();
    send_block(cfg, END_RESET, grid_beats(cfg) / 3);
    cfg = random_cfg();
    send_block(cfg, END_RESET, 2);
    send_block(random_cfg());

    // random mix
    repeat (150) begin
      int choice;
      choice = $urandom_range(0, 9);
      cfg    = random_cfg();
      case (choice)
        0: send_block(cfg, END_GAP, $urandom_range(1, grid_beats(cfg) - 1));
        1: send_block(cfg, END_MARKER, $urandom_range(1, grid_beats(cfg) - 1));
        2: stray_beats($urandom_range(1, 3));
        3: idle($urandom_range(1, 3));
        default: send_block(cfg);
      endcase
    end
    idle(L_FMT + 1);

    check(expected_e1.size() == 0, "E1 beats still expected at the end");
    $display("starts %0d, blocks %0d, aborts %0d, discards %0d, empty lanes %0d, -16 inputs %0d",
             starts, dones, aborts, discards, empty_lanes, min_inputs);
    check(
        starts > 0 && dones > 0 && aborts > 300 && discards > 0 && empty_lanes > 0 &&
              min_inputs > 0,
        "a class of case did not run");
    if (errors == 0 && checks > 0) $display("PASS in_fmt checks=%0d", checks);
    else $display("FAIL in_fmt errors=%0d checks=%0d", errors, checks);
    $finish;
  end

  initial begin
    #(2 * HALF * 400000);
    $error("timeout");
    $finish;
  end

endmodule
