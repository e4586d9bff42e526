// =============================================================================
// tb_comb.sv : soft-combining unit testbench
// =============================================================================
// verilator coverage_off

// a block's R on its grid, row-major, as the store must return it
class grid_c;
  int rows;
  int cols;
  int value[];
  bit pattern;

  function new(int rows_in, int cols_in);
    rows  = rows_in;
    cols  = cols_in;
    value = new[rows_in * cols_in];
  endfunction

  function int at(int row, int col);
    return value[row*cols+col];
  endfunction
endclass

// one block of the last half-iteration
class wblock_c;
  pz_pkg::code_cfg_t row;
  pz_pkg::code_cfg_t col;
  bit        keep;
  bit        pass;
  bit        dropped;
  bit        snipe;
  int        gap;
  grid_c     grid;
  bit        taken;
  int        index;
endclass

module tb_comb #(
    parameter int    N_MAX = pz_pkg::LINK_N_MAX,
    parameter int    NB    = pz_pkg::LINK_NB,
    parameter string NAME  = "comb"
);
  import pz_pkg::*;

  localparam int B_MAX = N_MAX / LANES;
  localparam int LAT = comb_lat(N_MAX);
  localparam int CODES = $clog2(N_MAX / 32) + 1;
  localparam int SHAPES = CODES * CODES;
  localparam int VALUES = 2 * R_MAX + 1;
  localparam int RANDOM_BLOCKS = 300;

  // A frame starts in the release buffer an output transpose after its
  // block's last final beat. The bench keeps only the margin that the store
  // needs to finish the block's writes.
  localparam int REPORT_GAP = B_MAX + 8;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                blk_start;
  logic      [     SEQ_W-1:0]          blk_seq;
  comb_req_t                           blk_req;
  blk_cfg_t                            blk_cfg;
  logic                                blk_done;
  logic      [     SEQ_W-1:0]          done_seq;
  logic                                blk_abort;
  logic      [     SEQ_W-1:0]          abort_seq;
  blk_comb_t                           cur_comb;
  logic                                in_valid;
  logic                                in_sol;
  logic                                in_eol;
  logic      [    BEAT_W-1:0]          in_beat;
  logic      [     LANES-1:0][R_W-1:0] in_r;
  logic      [     SEQ_W-1:0]          in_seq;
  logic                                out_valid;
  logic                                out_sol;
  logic                                out_eol;
  logic      [    BEAT_W-1:0]          out_beat;
  logic      [     LANES-1:0][R_W-1:0] out_r;
  logic      [     SEQ_W-1:0]          out_seq;
  logic                                out_abort_valid;
  logic      [     SEQ_W-1:0]          out_abort_seq;
  logic                                wr_valid;
  logic                                wr_first;
  blk_desc_t                           wr_desc;
  logic                                wr_sol;
  logic                                wr_eol;
  logic      [    BEAT_W-1:0]          wr_beat;
  logic      [     LANES-1:0][R_W-1:0] wr_r;
  logic                                wr_taken;
  logic      [COMB_IDX_W-1:0]          wr_index;
  logic                                chk_valid;
  logic                                chk_pass;
  logic                                chk_keep;
  logic                                chk_taken;
  logic      [COMB_IDX_W-1:0]          chk_index;
  logic                                rep_valid;
  logic                                rep_dropped;
  logic      [COMB_IDX_W-1:0]          rep_index;
  logic                                rel_valid;
  logic      [        NB-1:0]          rel_mask;
  logic      [        NB-1:0]          held;
  logic                                ev_missed;
  logic                                ev_not_kept;

  pz_comb #(
      .N_MAX     (N_MAX),
      .NB        (NB),
      .MACRO_BITS(4096)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_start      (blk_start),
      .blk_seq        (blk_seq),
      .blk_req        (blk_req),
      .blk_cfg        (blk_cfg),
      .blk_done       (blk_done),
      .done_seq       (done_seq),
      .blk_abort      (blk_abort),
      .abort_seq      (abort_seq),
      .cur_comb       (cur_comb),
      .in_valid       (in_valid),
      .in_sol         (in_sol),
      .in_eol         (in_eol),
      .in_beat        (in_beat),
      .in_r           (in_r),
      .in_seq         (in_seq),
      .out_valid      (out_valid),
      .out_sol        (out_sol),
      .out_eol        (out_eol),
      .out_beat       (out_beat),
      .out_r          (out_r),
      .out_seq        (out_seq),
      .out_abort_valid(out_abort_valid),
      .out_abort_seq  (out_abort_seq),
      .wr_valid       (wr_valid),
      .wr_first       (wr_first),
      .wr_desc        (wr_desc),
      .wr_sol         (wr_sol),
      .wr_eol         (wr_eol),
      .wr_beat        (wr_beat),
      .wr_r           (wr_r),
      .wr_taken       (wr_taken),
      .wr_index       (wr_index),
      .chk_valid      (chk_valid),
      .chk_pass       (chk_pass),
      .chk_keep       (chk_keep),
      .chk_taken      (chk_taken),
      .chk_index      (chk_index),
      .rep_valid      (rep_valid),
      .rep_dropped    (rep_dropped),
      .rep_index      (rep_index),
      .rel_valid      (rel_valid),
      .rel_mask       (rel_mask),
      .held           (held),
      .ev_missed      (ev_missed),
      .ev_not_kept    (ev_not_kept)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Grids and blocks
  // ===========================================================================


  typedef struct {
    longint due;
    bit     pass;
    bit     keep;
    bit     taken;
    int     index;
  } check_t;

  typedef struct {
    longint due;
    bit     dropped;
    int     index;
  } report_t;

  typedef struct {
    longint                    due;
    bit                        sol;
    bit                        eol;
    int                        beat;
    int                        seq;
    bit                        combined;
    logic [LANES-1:0][R_W-1:0] r;
  } expect_t;

  typedef struct {
    longint due;
    int     seq;
  } abort_t;

  localparam int FREE = 0;
  localparam int FILLING = 1;
  localparam int HELD = 2;

  function automatic int beats_of(code_cfg_t code);
    return (1 << int'(code.code)) - int'(code.short_len) / 32;
  endfunction

  // k = n - t*m - 1
  function automatic int code_k_of(int code, logic t_m1 = 1'b0);
    return (32 << code) - (t_m1 ? 2 : 1) * (5 + code) - 1;
  endfunction

  function automatic code_cfg_t random_code();
    code_cfg_t result;
    result.code = code_t'($urandom_range(CODES - 1));
    result.t_m1 = 1'($urandom_range(1));
    case ($urandom_range(
        3
    ))
      0: result.short_len = 8'(code_k_of(int'(result.code), result.t_m1) - 1);
      1: result.short_len = 8'($urandom_range(code_k_of(int'(result.code), result.t_m1) - 1));
      default: result.short_len = '0;
    endcase
    return result;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int extreme_value();
    case ($urandom_range(
        5
    ))
      0: return R_MAX;
      1: return -R_MAX;
      2: return pick(-1, 1);
      default: return pick(-R_MAX, R_MAX);
    endcase
  endfunction

  // section 16.3 of the specification, written out by cases
  function automatic int combine(bit mean, int stored, int incoming);
    int sum;
    sum = stored + incoming;
    if (!mean) begin
      if (sum > R_MAX) return R_MAX;
      if (sum < -R_MAX) return -R_MAX;
      return sum;
    end
    if (sum >= 0) return (sum + 1) / 2;
    return -((-sum + 1) / 2);
  endfunction

  // ===========================================================================
  // Reference model of the buffers
  // ===========================================================================

  int        model_state       [    NB];
  int        snap_state        [    NB];
  code_cfg_t model_row         [    NB];
  code_cfg_t model_col         [    NB];
  grid_c     model_grid        [    NB];
  bit        model_pending     [    NB];
  bit        model_reading;
  int        model_read_buf;
  blk_comb_t model_cur;

  // counts
  longint    cycle;
  int        checks;
  int        errors;
  int        combined_blocks   [     2];
  int        missed_blocks;
  int        t_missed_blocks;
  int        t2_combined_blocks;
  int        refused_blocks;
  int        aborted_combined;
  int        kept_blocks;
  int        not_kept_blocks;
  int        dropped_reports;
  int        releases_in_read;
  int        releases_on_abort;
  int        snipes;
  int        resets;
  bit        pair_seen         [     2] [VALUES] [VALUES];
  bit        shape_combined    [SHAPES];
  bit        shape_follows     [SHAPES] [SHAPES];

  task automatic report(string text);
    errors++;
    $error("tb_comb: cycle %0d: %s", cycle, text);
  endtask

  function automatic int lowest_free();
    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (snap_state[b] == FREE) return b;
    end
    return -1;
  endfunction

  task automatic model_reset();
    /*verilator unroll_disable*/
    foreach (model_state[b]) begin
      model_state[b]   = FREE;
      model_pending[b] = 1'b0;
      model_grid[b]    = null;
    end
    model_reading  = 1'b0;
    model_read_buf = 0;
    model_cur      = '0;
  endtask

  // ===========================================================================
  // Formatter side
  // ===========================================================================

  typedef enum int {
    REQ_NONE,
    REQ_HIT,
    REQ_WRONG_CODE,
    REQ_ANY,
    REQ_RESEND
  } req_mode_t;

  // current input block
  bit                             fmt_active;
  int                             fmt_beats;
  int                             fmt_br;
  int                             fmt_q;
  int                             fmt_seq;
  int                             fmt_abort_at;
  bit                             fmt_abort_by_start;
  int                             fmt_gap;
  int                             fmt_shape;
  int                             fmt_last_shape;
  bit                             fmt_combined;
  bit                             fmt_mean;
  grid_c                          fmt_grid;
  int                             fmt_next_seq;
  int                             fmt_blocks;
  int                             fmt_limit;
  int                             shape_plan         [  $];
  bit                             shape_plan_active;
  longint                         last_done;
  int                             pattern_plan       [  $];
  int                             resend_buf;
  code_cfg_t                      resend_row;
  code_cfg_t                      resend_col;
  bit                             resend_ready;

  // beats accepted this cycle, in the capture stage and at the output, as
  // the formatter's two stages hold them
  bit                             acc_valid          [  3];
  bit                             acc_sol            [  3];
  bit                             acc_eol            [  3];
  int                             acc_beat           [  3];
  int                             acc_seq            [  3];
  bit                             acc_combined       [  3];
  logic      [LANES-1:0][R_W-1:0] acc_r              [  3];
  logic      [LANES-1:0][R_W-1:0] acc_expect         [  3];

  expect_t                        expect_queue       [  $];
  abort_t                         abort_queue        [  $];
  bit                             aborted_seq        [256];
  bit                             expect_missed;
  bit                             expect_not_kept;

  // releases planned against a combining read
  longint                         release_due;
  int                             release_buf;

  // every third stretch of 20 random blocks fills the buffers, so blocks go
  // unkept and a freed buffer is the only free one
  function automatic bit fill_window();
    return !shape_plan_active && fmt_blocks % 60 < 20;
  endfunction

  // Near the end of the random blocks every buffer is filled, one is then
  // combined, and a write block waits to take it in the cycle after the
  // combining block's last beat, while the store still reads it.
  function automatic bit snipe_phase();
    return (snipes == 0 || not_kept_blocks == 0) && fmt_blocks >= RANDOM_BLOCKS - 40 &&
        fmt_blocks < RANDOM_BLOCKS;
  endfunction

  function automatic bit all_held();
    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (snap_state[b] != HELD) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int held_match(code_cfg_t row, code_cfg_t col, bit pattern_only);
    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (snap_state[b] == HELD && (!pattern_only || model_grid[b].pattern) &&
          (pattern_only || (model_row[b] == row && model_col[b] == col))) begin
        return b;
      end
    end
    return -1;
  endfunction

  function automatic int any_held();
    int found[$];
    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (snap_state[b] == HELD && !(pattern_plan.size() != 0 && model_grid[b].pattern)) begin
        found.push_back(b);
      end
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  // chooses and drives the start of a new block; returns its outcome
  task automatic start_block();
    code_cfg_t     row;
    code_cfg_t     col;
    comb_req_t     req;
    int            target;
    int            pattern;
    comb_outcome_t outcome;

    row               = random_code();
    col               = random_code();
    req               = '0;
    pattern           = -1;
    shape_plan_active = fmt_blocks >= RANDOM_BLOCKS && shape_plan.size() != 0;
    if (shape_plan_active) begin
      row.code = code_t'(shape_plan[0] / CODES);
      col.code = code_t'(shape_plan[0] % CODES);
      row.short_len = '0;
      col.short_len = '0;
      void'(shape_plan.pop_front());
    end
    req.keep = $urandom_range(1) != 0;

    // combining request
    if (!shape_plan_active && pattern_plan.size() != 0 && held_match(row, col, 1'b1) >= 0) begin
      target      = held_match(row, col, 1'b1);
      pattern     = pattern_plan.pop_front();
      row         = model_row[target];
      col         = model_col[target];
      req.combine = 1'b1;
      req.index   = COMB_IDX_W'(target);
    end else if (shape_plan_active) begin
      target = held_match(row, col, 1'b0);
      case ($urandom_range(
          3
      ))
        0, 1: begin
          if (target >= 0) begin
            req.combine = 1'b1;
            req.index   = COMB_IDX_W'(target);
          end
        end
        2: begin
          req.combine = 1'b1;
          req.index   = COMB_IDX_W'($urandom_range((1 << COMB_IDX_W) - 1));
        end
        default: ;
      endcase
    end else if (snipe_phase()) begin
      target = any_held();
      if (all_held() && target >= 0) begin
        row         = model_row[target];
        col         = model_col[target];
        req.combine = 1'b1;
        req.index   = COMB_IDX_W'(target);
      end
    end else if (fill_window()) begin
      req.combine = 1'b0;
    end else if (resend_ready && $urandom_range(3) != 0) begin
      row          = resend_row;
      col          = resend_col;
      req.combine  = 1'b1;
      req.index    = COMB_IDX_W'(resend_buf);
      resend_ready = 1'b0;
    end else begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          target = any_held();
          if (target >= 0) begin
            row = model_row[target];
            col = model_col[target];
            req.combine = 1'b1;
            req.index = COMB_IDX_W'(target);
          end
        end
        4: begin
          target = any_held();
          if (target >= 0) begin
            req.combine = 1'b1;
            req.index   = COMB_IDX_W'(target);
            row         = model_row[target];
            col         = model_col[target];
            case ($urandom_range(
                2
            ))
              0: row.short_len = row.short_len + 8'd1;
              1: col.code = code_t'((int'(col.code) + 1) % CODES);
              default: begin
                // the same lengths and shortenings with the other t
                row.t_m1 = !row.t_m1;
                if (int'(row.short_len) >= code_k_of(int'(row.code), row.t_m1)) begin
                  row.t_m1 = !row.t_m1;
                  col.t_m1 = !col.t_m1;
                end
              end
            endcase
          end
        end
        5, 6: begin
          req.combine = 1'b1;
          req.index   = COMB_IDX_W'($urandom_range((1 << COMB_IDX_W) - 1));
        end
        default: ;
      endcase
    end

    // a shortening bumped past its code's limit is pulled back
    if (int'(row.short_len) >= code_k_of(int'(row.code), row.t_m1)) row.short_len = '0;
    if (int'(col.short_len) >= code_k_of(int'(col.code), col.t_m1)) col.short_len = '0;

    // decision of section 16.3 on the state at the end of the last cycle
    if (!req.combine) begin
      outcome = COMB_NONE;
    end else if (int'(req.index) >= NB) begin
      outcome = COMB_REFUSED;
    end else if (snap_state[int'(req.index)] == HELD && model_row[int'(req.index)] == row &&
                 model_col[int'(req.index)] == col) begin
      outcome = COMB_DONE;
    end else begin
      outcome = COMB_MISSED;
    end

    blk_start         = 1'b1;
    blk_seq           = SEQ_W'(fmt_next_seq);
    blk_req           = req;
    blk_cfg           = '0;
    blk_cfg.row       = row;
    blk_cfg.col       = col;
    blk_cfg.comb_rule = comb_rule_t'($urandom_range(1));
    blk_cfg.patterns  = pat_t'($urandom_range(2));
    blk_cfg.cfg_index = CFG_INDEX_W'($urandom);
    if (pattern >= 0) begin
      blk_cfg.comb_rule = comb_rule_t'(pattern);
    end

    fmt_active         = 1'b1;
    fmt_br             = beats_of(row);
    fmt_beats          = LANES * fmt_br * beats_of(col);
    fmt_q              = 0;
    fmt_seq            = fmt_next_seq;
    fmt_next_seq       = (fmt_next_seq + 1) % 256;
    fmt_last_shape     = fmt_shape;
    fmt_shape          = int'(row.code) * CODES + int'(col.code);
    fmt_combined       = outcome == COMB_DONE;
    fmt_mean           = blk_cfg.comb_rule == COMB_MEAN;
    fmt_grid           = fmt_combined ? model_grid[int'(req.index)] : null;
    fmt_abort_at       = -1;
    fmt_abort_by_start = 1'b0;
    fmt_gap            = !shape_plan_active && $urandom_range(5) == 0 ? pick(1, 20) : 0;
    fmt_blocks++;
    aborted_seq[fmt_seq] = 1'b0;
    if (pattern < 0 && !shape_plan_active && !snipe_phase() && $urandom_range(
            fmt_combined ? 2 : 7
        ) == 0) begin
      fmt_abort_at       = pick(1, fmt_beats - 1);
      fmt_abort_by_start = $urandom_range(1) != 0;
    end

    if (fmt_last_shape >= 0 && last_done == cycle - 1) begin
      shape_follows[fmt_last_shape][fmt_shape] = 1'b1;
    end
    case (outcome)
      COMB_DONE: begin
        combined_blocks[blk_cfg.comb_rule]++;
        shape_combined[fmt_shape] = 1'b1;
        resend_ready = 1'b0;
        resend_buf = int'(req.index);
        resend_row = row;
        resend_col = col;
        // a release during the read, sometimes in the start cycle itself,
        // and before or with the abort of a read that will abort
        if (fmt_abort_at > 0 && $urandom_range(1) == 0) begin
          release_due = cycle + longint'(pick(0, fmt_abort_at));
          release_buf = int'(req.index);
        end else if ($urandom_range(4) == 0) begin
          release_due = cycle + longint'(pick(0, fmt_beats + 2));
          release_buf = int'(req.index);
        end
      end
      COMB_MISSED: begin
        missed_blocks++;
        if (int'(req.index) < NB && model_row[int'(req.index)].code == row.code
            && model_col[int'(req.index)].code == col.code
            && model_row[int'(req.index)].short_len == row.short_len
            && model_col[int'(req.index)].short_len == col.short_len
            && snap_state[int'(req.index)] == HELD) begin
          t_missed_blocks++;
        end
      end
      COMB_REFUSED: refused_blocks++;
      default: ;
    endcase
    if (outcome == COMB_DONE && (row.t_m1 || col.t_m1)) t2_combined_blocks++;

    // model: read in progress and the current block's outcome
    if (model_reading && !(outcome == COMB_DONE && int'(req.index) == model_read_buf)) begin
      end_read(1'b0);
    end
    model_reading   = outcome == COMB_DONE;
    model_read_buf  = int'(req.index);
    model_cur.keep    = req.keep;
    model_cur.outcome = outcome;
  endtask

  // end of the combining read of the block in progress
  task automatic end_read(bit completed);
    int b;
    b = model_read_buf;
    if (!completed && model_pending[b]) releases_on_abort++;
    if (completed || model_pending[b]) begin
      model_state[b]   = FREE;
      model_pending[b] = 1'b0;
      if (completed) snipe_trigger(b);
    end
    model_reading = 1'b0;
  endtask

  task automatic accept_beat();
    int row;
    int beat;
    acc_valid[0]    = 1'b1;
    acc_sol[0]      = fmt_q % fmt_br == 0;
    acc_eol[0]      = fmt_q % fmt_br == fmt_br - 1;
    acc_beat[0]     = fmt_q % fmt_br;
    acc_seq[0]      = fmt_seq;
    acc_combined[0] = fmt_combined;
    row             = fmt_q / fmt_br;
    beat            = fmt_q % fmt_br;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      int incoming;
      int stored;
      if (fmt_grid != null && fmt_grid.pattern) begin
        incoming = ((row * fmt_grid.cols + LANES * beat + lane) / VALUES) % VALUES - R_MAX;
      end else begin
        incoming = extreme_value();
      end
      acc_r[0][lane] = R_W'(incoming);
      acc_expect[0][lane] = R_W'(incoming);
      if (fmt_combined) begin
        stored = fmt_grid.at(row, LANES * beat + lane);
        acc_expect[0][lane] = R_W'(combine(fmt_mean, stored, incoming));
        if (fmt_abort_at < 0) pair_seen[fmt_mean][stored+R_MAX][incoming+R_MAX] = 1'b1;
      end
    end
    fmt_q++;
  endtask

  task automatic drive_formatter();
    blk_start = 1'b0;
    blk_done = 1'b0;
    blk_abort = 1'b0;
    acc_valid[0] = 1'b0;
    if (fmt_active) begin
      if (fmt_q == fmt_abort_at) begin
        blk_abort = 1'b1;
        abort_seq = SEQ_W'(fmt_seq);
        aborted_seq[fmt_seq] = 1'b1;
        abort_queue.push_back('{due: cycle + longint'(LAT), seq: fmt_seq});
        if (fmt_combined) begin
          aborted_combined++;
          resend_ready = 1'b1;
        end
        fmt_active = 1'b0;
        // a start inside the block ends the read in start_block, which
        // lets a restart on the same buffer keep a pending release
        if (fmt_abort_by_start && fmt_blocks < fmt_limit) begin
          start_block();
          accept_beat();
        end else begin
          if (model_reading) end_read(1'b0);
          fmt_gap = pick(1, 8);
        end
      end else begin
        accept_beat();
        if (fmt_q == fmt_beats) begin
          blk_done = 1'b1;
          done_seq = SEQ_W'(fmt_seq);
          expect_missed = model_cur.outcome == COMB_MISSED || model_cur.outcome == COMB_REFUSED;
          if (model_reading) end_read(1'b1);
          fmt_active = 1'b0;
          last_done  = cycle;
        end
      end
    end else if (fmt_gap > 0) begin
      fmt_gap--;
    end else if (fmt_blocks < fmt_limit) begin
      start_block();
      accept_beat();
    end
  endtask

  // the formatter's capture stage drops its beat in an abort cycle
  task automatic drive_in_beats();
    if (blk_abort) acc_valid[1] = 1'b0;
    in_valid = acc_valid[2];
    in_sol   = acc_sol[2];
    in_eol   = acc_eol[2];
    in_beat  = BEAT_W'(acc_beat[2]);
    in_seq   = SEQ_W'(acc_seq[2]);
    in_r     = acc_r[2];
    if (in_valid) begin
      expect_queue.push_back('{due: cycle + longint'(LAT), sol: acc_sol[2], eol: acc_eol[2],
                             beat: acc_beat[2], seq: acc_seq[2], combined: acc_combined[2],
                             r: acc_expect[2]});
    end
  endtask

  task automatic shift_accepted();
    /*verilator unroll_disable*/
    for (int stage = 2; stage > 0; stage--) begin
      acc_valid[stage]    = acc_valid[stage-1];
      acc_sol[stage]      = acc_sol[stage-1];
      acc_eol[stage]      = acc_eol[stage-1];
      acc_beat[stage]     = acc_beat[stage-1];
      acc_seq[stage]      = acc_seq[stage-1];
      acc_combined[stage] = acc_combined[stage-1];
      acc_r[stage]        = acc_r[stage-1];
      acc_expect[stage]   = acc_expect[stage-1];
    end
  endtask

  // ===========================================================================
  // Write side
  // ===========================================================================

  wblock_c write_plan         [$];
  wblock_c wr_block;
  int      wr_line;
  int      wr_beat_index;
  int      wr_bc;
  int      wr_lines;
  check_t  check_queue        [$];
  report_t report_queue       [$];
  longint  last_check;
  longint  last_report;
  bit      snipe_armed;
  bit      wr_block_taken_now;
  int      wr_block_index_now;
  int      snipe_buf;
  longint  snipe_at;

  function automatic wblock_c new_write_block(bit pattern);
    wblock_c block;
    int rows;
    int cols;
    block = new;
    block.row = random_code();
    block.col = random_code();
    if (pattern) begin
      block.row = '{t_m1: 1'b0, code: CODE_32, short_len: '0};
      block.col = '{t_m1: 1'b0, code: CODE_32, short_len: '0};
    end
    if ($urandom_range(5) == 0) begin
      block.row = '{t_m1: 1'b1, code: CODE_32, short_len: 8'($urandom_range(code_k_of(0, 1'b1) - 1))};
      block.col = '{t_m1: 1'b0, code: CODE_32, short_len: 8'($urandom_range(code_k_of(0) - 1))};
    end
    block.keep    = pattern || $urandom_range(9) < 7;
    block.pass    = !pattern && $urandom_range(9) < 3;
    block.dropped = !pattern && $urandom_range(9) == 0;
    block.snipe   = !pattern && $urandom_range(5) == 0;
    block.gap     = $urandom_range(3) == 0 ? pick(1, 30) : 0;
    if (block.snipe) begin
      block.col  = '{t_m1: 1'b0, code: CODE_32, short_len: 8'($urandom_range(code_k_of(0) - 1))};
      block.keep = 1'b1;
      block.gap  = 400;
    end
    rows = LANES * beats_of(block.col);
    cols = LANES * beats_of(block.row);
    block.grid = new(rows, cols);
    block.grid.pattern = pattern;
    foreach (block.grid.value[i]) begin
      block.grid.value[i] = pattern ? i % VALUES - R_MAX : extreme_value();
    end
    return block;
  endfunction

  // a write block waiting to snipe starts in the cycle after a combined
  // block frees the lowest free buffer, while that buffer's reads finish
  task automatic snipe_trigger(int b);
    if (wr_block == null && write_plan.size() != 0 && !snipe_armed) begin
      snipe_armed = 1'b1;
      snipe_buf   = b;
      snipe_at    = cycle + 1;
    end
  endtask

  task automatic drive_write();
    wr_valid = 1'b0;
    wr_first = 1'b0;
    wr_sol   = 1'b0;
    wr_eol   = 1'b0;
    if (wr_block == null) begin
      if (write_plan.size() == 0) return;
      // blocks keep coming while no block has gone unkept
      if (snipe_phase() && !snipe_armed && lowest_free() < 0 && not_kept_blocks > 0) return;
      if (snipe_armed && cycle < snipe_at) return;
      if (write_plan[0].gap > 0 && !snipe_armed) begin
        write_plan[0].gap--;
        return;
      end
      wr_block = write_plan.pop_front();
      if (snipe_phase()) begin
        wr_block.keep    = 1'b1;
        wr_block.pass    = 1'b0;
        wr_block.dropped = 1'b0;
      end
      if (snipe_armed && lowest_free() == snipe_buf) snipes++;
      snipe_armed = 1'b0;
      wr_line = 0;
      wr_beat_index = 0;
      wr_bc = beats_of(wr_block.col);
      wr_lines = LANES * beats_of(wr_block.row);
    end else if ($urandom_range(49) == 0) begin
      return;
    end

    wr_valid = 1'b1;
    wr_first = wr_line == 0 && wr_beat_index == 0;
    wr_sol = wr_beat_index == 0;
    wr_eol = wr_beat_index == wr_bc - 1;
    wr_beat = BEAT_W'(wr_beat_index);
    wr_desc = '0;
    wr_desc.comb.keep = wr_block.keep;
    wr_desc.cfg.row = wr_block.row;
    wr_desc.cfg.col = wr_block.col;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      wr_r[lane] = R_W'(wr_block.grid.at(LANES * wr_beat_index + lane, wr_line));
    end

    // buffer taken on the state at the end of the last cycle
    if (wr_first) begin
      wr_block.taken = wr_block.keep && lowest_free() >= 0;
      wr_block.index = lowest_free();
      if (wr_block.taken) begin
        model_state[wr_block.index] = FILLING;
        model_row[wr_block.index]   = wr_block.row;
        model_col[wr_block.index]   = wr_block.col;
        model_grid[wr_block.index]  = wr_block.grid;
      end
    end

    if (wr_eol) begin
      wr_beat_index = 0;
      wr_line++;
    end else begin
      wr_beat_index++;
    end
    if (wr_line == wr_lines) begin
      last_check = last_check > cycle ? last_check + 1 : cycle + longint'(pick(1, 40));
      check_queue.push_back('{due: last_check, pass: wr_block.pass, keep: wr_block.keep,
                            taken: wr_block.taken, index: wr_block.index < 0 ? 0 : wr_block.index
                            });
      if (wr_block.taken && !wr_block.pass) begin
        last_report = last_report + 1 > last_check + longint'(REPORT_GAP) ? last_report + 1 :
            last_check + longint'(pick(REPORT_GAP, REPORT_GAP + 60));
        report_queue.push_back('{due: last_report, dropped: wr_block.dropped,
                               index: wr_block.index});
      end
      wr_block = null;
    end
  endtask

  task automatic drive_check();
    chk_valid = 1'b0;
    rep_valid = 1'b0;
    if (check_queue.size() != 0 && check_queue[0].due == cycle) begin
      check_t entry;
      entry           = check_queue.pop_front();
      chk_valid       = 1'b1;
      chk_pass        = entry.pass;
      chk_keep        = entry.keep;
      chk_taken       = entry.taken;
      chk_index       = COMB_IDX_W'(entry.index);
      expect_not_kept = entry.keep && !entry.pass && !entry.taken;
      if (entry.keep && !entry.pass && entry.taken) kept_blocks++;
      if (expect_not_kept) not_kept_blocks++;
      if (entry.taken && entry.pass) model_state[entry.index] = FREE;
    end
    if (report_queue.size() != 0 && report_queue[0].due == cycle) begin
      report_t entry;
      entry       = report_queue.pop_front();
      rep_valid   = 1'b1;
      rep_dropped = entry.dropped;
      rep_index   = COMB_IDX_W'(entry.index);
      if (entry.dropped) dropped_reports++;
      model_state[entry.index] = entry.dropped ? FREE : HELD;
    end
  endtask

  // ===========================================================================
  // Releases
  // ===========================================================================

  task automatic drive_release(bit reading_before, int read_buf_before);
    rel_valid = 1'b0;
    rel_mask  = '0;
    if (release_due == cycle) begin
      rel_valid = 1'b1;
      rel_mask[release_buf] = 1'b1;
    end else if (!fill_window() && !snipe_phase() && $urandom_range(199) == 0) begin
      rel_valid = 1'b1;
      rel_mask  = NB'($urandom);
      /*verilator unroll_disable*/
      for (int b = 0; b < NB; b++) begin
        if (pattern_plan.size() != 0 && model_grid[b] != null && model_grid[b].pattern) begin
          rel_mask[b] = 1'b0;
        end
      end
    end
    if (!rel_valid) return;
    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (!rel_mask[b] || snap_state[b] != HELD) continue;
      if ((reading_before && read_buf_before == b) || (model_reading && model_read_buf == b)) begin
        releases_in_read++;
      end
      // A read that goes on past this cycle, or starts in it, takes the
      // release at its end. A read that ended in this cycle frees it now.
      if (model_reading && model_read_buf == b) begin
        model_pending[b] = 1'b1;
      end else begin
        if (reading_before && read_buf_before == b && blk_abort) releases_on_abort++;
        model_state[b]   = FREE;
        model_pending[b] = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  task automatic check_outputs();
    bit expect_valid;
    expect_valid = expect_queue.size() != 0 && expect_queue[0].due == cycle;
    if (out_valid !== expect_valid) begin
      report($sformatf("out_valid %b, expected %b", out_valid, expect_valid));
    end else if (expect_valid) begin
      expect_t entry;
      entry = expect_queue.pop_front();
      checks++;
      if (out_sol !== entry.sol || out_eol !== entry.eol || int'(out_beat) != entry.beat ||
          int'(out_seq) != entry.seq) begin
        report($sformatf(
               "beat framing seq %0d beat %0d, expected seq %0d beat %0d",
               out_seq,
               out_beat,
               entry.seq,
               entry.beat
               ));
      end
      // an aborted block's combined beats are dropped at E1, so only the
      // beats of blocks that are not aborted carry a required value
      if (!(entry.combined && aborted_seq[entry.seq]) && out_r !== entry.r) begin
        /*verilator unroll_disable*/
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_r[lane] !== entry.r[lane]) begin
            $display("  lane %0d: %0d, expected %0d", lane, $signed(out_r[lane]),
                     $signed(entry.r[lane]));
          end
        end
        report($sformatf(
               "R of seq %0d beat %0d (combined %0d): %h, expected %h",
               entry.seq,
               entry.beat,
               entry.combined,
               out_r,
               entry.r
               ));
      end
    end

    expect_valid = abort_queue.size() != 0 && abort_queue[0].due == cycle;
    if (out_abort_valid !== expect_valid) begin
      report($sformatf("out_abort_valid %b, expected %b", out_abort_valid, expect_valid));
    end else if (expect_valid) begin
      abort_t entry;
      entry = abort_queue.pop_front();
      checks++;
      if (int'(out_abort_seq) != entry.seq) report("out_abort_seq");
    end

    /*verilator unroll_disable*/
    for (int b = 0; b < NB; b++) begin
      if (held[b] !== (model_state[b] == HELD)) begin
        report($sformatf("held[%0d] %b, model state %0d", b, held[b], model_state[b]));
      end
    end
    checks++;

    if (cur_comb !== model_cur) begin
      report($sformatf("cur_comb %h, expected %h", cur_comb, model_cur));
    end
    if (ev_missed !== expect_missed) report("ev_missed");
    if (ev_not_kept !== expect_not_kept) report("ev_not_kept");
    expect_missed   = 1'b0;
    expect_not_kept = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n) check_taken();
  end

  task automatic check_taken();
    if (!wr_first) begin
      if (wr_taken !== 1'b0) report("wr_taken outside a first beat");
      return;
    end
    checks++;
    if (wr_taken !== wr_block_taken_now) begin
      report($sformatf("wr_taken %b, expected %b", wr_taken, wr_block_taken_now));
    end else if (wr_taken && int'(wr_index) != wr_block_index_now) begin
      report($sformatf("wr_index %0d, expected %0d", wr_index, wr_block_index_now));
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic idle_inputs();
    blk_start   = 1'b0;
    blk_done    = 1'b0;
    blk_abort   = 1'b0;
    blk_seq     = '0;
    blk_req     = '0;
    blk_cfg     = '0;
    done_seq    = '0;
    abort_seq   = '0;
    in_valid    = 1'b0;
    in_sol      = 1'b0;
    in_eol      = 1'b0;
    in_beat     = '0;
    in_r        = '0;
    in_seq      = '0;
    wr_valid    = 1'b0;
    wr_first    = 1'b0;
    wr_desc     = '0;
    wr_sol      = 1'b0;
    wr_eol      = 1'b0;
    wr_beat     = '0;
    wr_r        = '0;
    chk_valid   = 1'b0;
    chk_pass    = 1'b0;
    chk_keep    = 1'b0;
    chk_taken   = 1'b0;
    chk_index   = '0;
    rep_valid   = 1'b0;
    rep_dropped = 1'b0;
    rep_index   = '0;
    rel_valid   = 1'b0;
    rel_mask    = '0;
  endtask

  task automatic flush();
    model_reset();
    fmt_active = 1'b0;
    fmt_gap    = 0;
    /*verilator unroll_disable*/
    foreach (acc_valid[stage]) acc_valid[stage] = 1'b0;
    expect_queue.delete();
    abort_queue.delete();
    check_queue.delete();
    report_queue.delete();
    wr_block        = null;
    snipe_armed     = 1'b0;
    resend_ready    = 1'b0;
    release_due     = -1;
    expect_missed   = 1'b0;
    expect_not_kept = 1'b0;
    last_check      = 0;
    last_report     = 0;
  endtask

  int reset_at[$];

  initial begin
    bit reading_before;
    int read_buf_before;

    cycle          = 0;
    checks         = 0;
    errors         = 0;
    fmt_blocks     = 0;
    fmt_next_seq   = int'($urandom_range(255));
    fmt_shape      = -1;
    fmt_last_shape = -1;
    flush();
    idle_inputs();
    rst_n = 1'b0;

    // every ordered pair of shapes back to back, then random blocks
    /*verilator unroll_disable*/
    for (int i = 0; i < SHAPES; i++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < SHAPES; j++) begin
        shape_plan.push_back(i);
        shape_plan.push_back(j);
      end
    end
    fmt_limit = RANDOM_BLOCKS + 2 * SHAPES * SHAPES;
    pattern_plan.push_back(0);
    pattern_plan.push_back(1);
    write_plan.push_back(new_write_block(1'b1));
    write_plan.push_back(new_write_block(1'b1));

    // resets with buffers held, in mid-traffic
    reset_at.push_back(RANDOM_BLOCKS / 3);
    reset_at.push_back(2 * RANDOM_BLOCKS / 3);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (fmt_blocks < fmt_limit || fmt_active || expect_queue.size() != 0) begin
      @(negedge clk);
      cycle++;

      if (reset_at.size() != 0 && fmt_blocks >= reset_at[0] && held != '0) begin
        void'(reset_at.pop_front());
        resets++;
        rst_n = 1'b0;
        idle_inputs();
        repeat (3) begin
          @(negedge clk);
          cycle++;
          if (out_valid !== 1'b0 || held !== '0 || wr_taken !== 1'b0) report("outputs in reset");
        end
        flush();
        rst_n = 1'b1;
        // access in the first cycle after reset: both sides start a block
        write_plan.push_front(new_write_block(1'b0));
        write_plan[0].gap = 0;
      end

      check_outputs();

      // the model keeps the state at the end of the last cycle for decisions
      /*verilator unroll_disable*/
      foreach (snap_state[b]) snap_state[b] = model_state[b];
      reading_before  = model_reading;
      read_buf_before = model_read_buf;

      shift_accepted();
      drive_check();
      drive_formatter();
      drive_in_beats();
      wr_block_taken_now = 1'b0;
      wr_block_index_now = -1;
      drive_write();
      if (wr_first) begin
        wr_block_taken_now = lowest_free() >= 0 && wr_desc.comb.keep;
        wr_block_index_now = lowest_free();
      end
      drive_release(reading_before, read_buf_before);

      while (write_plan.size() < 2) write_plan.push_back(new_write_block(1'b0));

      if (cycle > 3_000_000) $fatal(1, "tb_comb: run did not finish");
    end

    repeat (LAT + 4) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      idle_inputs();
    end

    $display("tb_comb: N_MAX %0d NB %0d, %0d cycles, %0d blocks in, combined %0d sum %0d mean,",
             N_MAX, NB, cycle, fmt_blocks, combined_blocks[0], combined_blocks[1]);
    $display("tb_comb: %0d missed, %0d refused, %0d combined aborted, %0d kept, %0d not kept,",
             missed_blocks, refused_blocks, aborted_combined, kept_blocks, not_kept_blocks);
    $display("tb_comb: %0d dropped, %0d releases in a read, %0d ended by an abort, %0d snipes,",
             dropped_reports, releases_in_read, releases_on_abort, snipes);
    $display("tb_comb: %0d missed on t alone, %0d combined with a t = 2 code", t_missed_blocks,
             t2_combined_blocks);
    if (u_dut.u_comb_chk.checked_cycles == 0) report("pz_comb_chk checked no cycle out of reset");
    $display("tb_comb: %0d resets, %0d errors", resets, errors);
    coverage_checks();
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", NAME, checks);
    end else begin
      $error("FAIL %s checks=%0d errors=%0d", NAME, checks, errors);
    end
    $finish;
  end

  // the run must have reached what it was written to reach
  task automatic coverage_checks();
    int pairs[2];
    int follows;
    int combined_shapes;
    pairs = '{0, 0};
    follows = 0;
    combined_shapes = 0;
    /*verilator unroll_disable*/
    for (int rule = 0; rule < 2; rule++) begin
      /*verilator unroll_disable*/
      for (int a = 0; a < VALUES; a++) begin
        /*verilator unroll_disable*/
        for (int b = 0; b < VALUES; b++) pairs[rule] += int'(pair_seen[rule][a][b]);
      end
    end
    /*verilator unroll_disable*/
    for (int a = 0; a < SHAPES; a++) begin
      combined_shapes += int'(shape_combined[a]);
      /*verilator unroll_disable*/
      for (int b = 0; b < SHAPES; b++) follows += int'(shape_follows[a][b]);
    end
    $display(
        "tb_comb: value pairs %0d sum %0d mean of %0d, shape pairs %0d of %0d, shapes combined %0d of %0d",
        pairs[0], pairs[1], VALUES * VALUES, follows, SHAPES * SHAPES, combined_shapes, SHAPES);
    if (pairs[0] != VALUES * VALUES || pairs[1] != VALUES * VALUES)
      report("value pairs not all combined");
    if (follows != SHAPES * SHAPES) report("shape pairs not all back to back");
    if (missed_blocks == 0 || aborted_combined == 0 || kept_blocks == 0 || not_kept_blocks == 0 ||
        dropped_reports == 0 || releases_in_read == 0 || releases_on_abort == 0 || snipes == 0 || resets == 0 ||
        t_missed_blocks == 0 || t2_combined_blocks == 0 ||
        (NB < 8 && refused_blocks == 0)) begin
      report("a required case did not occur");
    end
  endtask

endmodule
