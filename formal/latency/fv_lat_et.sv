// =============================================================================
// fv_lat_et.sv : terminal schedule unchanged by early termination
// =============================================================================

module fv_lat_et
  import pz_pkg::*;
#(
    parameter int N_MAX    = 32,
    parameter int ITER_MAX = 8,
    parameter int STATE_W  = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        blk_start,
    input logic                        blk_abort,
    input logic      [      TAG_W-1:0] blk_tag,
    input logic      [CFG_INDEX_W-1:0] blk_cfg_index,
    input logic      [     TIME_W-1:0] blk_due,
    input blk_comb_t                   blk_done_comb,
    input logic                        commit_wait,
    input logic                        out_idle,
    input pz_cfg_t                     new_cfg,
    input logic                        new_et_enable,
    input logic      [     ITER_W-1:0] new_et_min,
    input logic                        et_valid,
    input logic                        et_pass,
    input et_info_t                    et_result
);

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int DUE_LAT = 7;
  localparam int AGE_W = $clog2(T_BLOCK + 1);

  // ===========================================================================
  // Time base and input blocks
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // The formatter closes a block with blk_done on its T-th beat, or aborts it
  // on a gap before.
  logic             open;
  logic [AGE_W-1:0] open_age;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic             blk_done;

  assign blk_done = open && open_age == AGE_W'(T_BLOCK - 1) && !blk_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_age <= '0;
      open_seq <= '0;
      next_seq <= '0;
    end else begin
      if (blk_start) begin
        open     <= 1'b1;
        open_age <= AGE_W'(1);
        open_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
      end else if (blk_done || blk_abort) begin
        open <= 1'b0;
      end else if (open) begin
        open_age <= open_age + 1'b1;
      end
    end
  end

  // the combining store hands the abort on L_COMB cycles later
  logic [L_COMB-1:0]            abort_pipe;
  logic [L_COMB-1:0][SEQ_W-1:0] abort_seq_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pipe     <= '0;
      abort_seq_pipe <= '0;
    end else begin
      abort_pipe     <= {abort_pipe[L_COMB-2:0], blk_abort};
      abort_seq_pipe <= {abort_seq_pipe[L_COMB-2:0], open_seq};
    end
  end

  // the latency controller's due cycle, seven cycles after the start
  logic [DUE_LAT-1:0] due_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_pipe <= '0;
    end else begin
      due_pipe <= {due_pipe[DUE_LAT-2:0], blk_start};
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // A new configuration applies only at a start-of-block in a drained cycle,
  // as the register block does. Copy B takes its own enable and ET_MIN.
  pz_cfg_t run_cfg_a;
  pz_cfg_t run_cfg_b;
  pz_cfg_t new_cfg_b;
  pz_cfg_t start_cfg_a;
  pz_cfg_t start_cfg_b;
  logic    new_ok;
  logic    drained_a;
  logic    drained_b;

  always_comb begin
    new_cfg_b           = new_cfg;
    new_cfg_b.et_enable = new_et_enable;
    new_cfg_b.et_min    = new_et_min;
  end

  logic [SHORT_W-1:0] row_k;
  logic [SHORT_W-1:0] col_k;

  assign row_k = SHORT_W'(code_k(CODE_32, new_cfg.row.t_m1));
  assign col_k = SHORT_W'(code_k(CODE_32, new_cfg.col.t_m1));
  assign new_ok = new_cfg.row.code == CODE_32 && new_cfg.col.code == CODE_32
      && new_cfg.row.short_len < row_k && new_cfg.col.short_len < col_k
      && new_cfg.iterations >= ITER_W'(1) && new_cfg.iterations <= ITER_W'(ITER_MAX);

  assign start_cfg_a = drained_a && new_ok ? new_cfg : run_cfg_a;
  assign start_cfg_b = drained_a && new_ok ? new_cfg_b : run_cfg_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg_a            <= '0;
      run_cfg_a.row.code   <= CODE_32;
      run_cfg_a.col.code   <= CODE_32;
      run_cfg_a.iterations <= ITER_W'(1);
      run_cfg_b            <= '0;
      run_cfg_b.row.code   <= CODE_32;
      run_cfg_b.col.code   <= CODE_32;
      run_cfg_b.iterations <= ITER_W'(1);
    end else if (blk_start) begin
      run_cfg_a <= start_cfg_a;
      run_cfg_b <= start_cfg_b;
    end
  end

  // ===========================================================================
  // Two copies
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

  sched_t                sched_a;
  sched_t                sched_b;
  logic                  terminated_b;
  logic    [STATE_W-1:0] state_a;
  logic    [STATE_W-1:0] state_b;
  pz_cfg_t               run_cfg_q_a;
  pz_cfg_t               run_cfg_q_b;
  pz_cfg_t               start_cfg_q_a;
  pz_cfg_t               start_cfg_q_b;

  // elaborated at N_MAX and ITER_MAX by the proof script
  pz_term_seq u_tied (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_seq      (next_seq),
      .blk_tag      (blk_tag),
      .blk_cfg      (start_cfg_a),
      .blk_cfg_index(blk_cfg_index),
      .blk_due_valid(due_pipe[DUE_LAT-1]),
      .blk_due      (blk_due),
      .blk_done     (blk_done),
      .blk_done_comb(blk_done_comb),
      .blk_abort    (blk_abort),
      .abort_seq    (open_seq),
      .eng_abort    (abort_pipe[L_COMB-1]),
      .eng_abort_seq(abort_seq_pipe[L_COMB-1]),
      .commit_wait  (commit_wait),
      .out_idle     (out_idle),
      .slot_open    (sched_a.slot_open),
      .drained      (drained_a),
      .eng_valid    (sched_a.eng_valid),
      .eng_sol      (sched_a.eng_sol),
      .eng_eol      (sched_a.eng_eol),
      .eng_beat     (sched_a.eng_beat),
      .eng_ctx      (sched_a.eng_ctx),
      .eng_from_fmt (sched_a.eng_from_fmt),
      .out_to_stage (sched_a.out_to_stage),
      .tp_wr_sob    (sched_a.tp_wr_sob),
      .tp_wr_bw_m1  (sched_a.tp_wr_bw_m1),
      .tp_wr_rb_m1  (sched_a.tp_wr_rb_m1),
      .tp_wr_seq    (sched_a.tp_wr_seq),
      .tp_rd_start  (sched_a.tp_rd_start),
      .tp_rd_w0     (sched_a.tp_rd_w0),
      .tp_rd_bw_m1  (sched_a.tp_rd_bw_m1),
      .tp_rd_rb_m1  (sched_a.tp_rd_rb_m1),
      .desc_valid   (sched_a.desc_valid),
      .desc         (sched_a.desc),
      .desc_due     (sched_a.desc_due),
      .desc_iters   (),
      .out_released (sched_a.out_released),
      .et_first     (),
      .et_route     (),
      .et_info      (),
      .et_valid     (1'b0),
      .et_pass      (1'b0),
      .et_result    ('0),
      .ev_et_term   (),
      .ev_et_bypass (),
      .sched_state  (state_a),
      .run_cfg_q    (run_cfg_q_a),
      .start_cfg_q  (start_cfg_q_a)
  );

  pz_term_seq u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_seq      (next_seq),
      .blk_tag      (blk_tag),
      .blk_cfg      (start_cfg_b),
      .blk_cfg_index(blk_cfg_index),
      .blk_due_valid(due_pipe[DUE_LAT-1]),
      .blk_due      (blk_due),
      .blk_done     (blk_done),
      .blk_done_comb(blk_done_comb),
      .blk_abort    (blk_abort),
      .abort_seq    (open_seq),
      .eng_abort    (abort_pipe[L_COMB-1]),
      .eng_abort_seq(abort_seq_pipe[L_COMB-1]),
      .commit_wait  (commit_wait),
      .out_idle     (out_idle),
      .slot_open    (sched_b.slot_open),
      .drained      (drained_b),
      .eng_valid    (sched_b.eng_valid),
      .eng_sol      (sched_b.eng_sol),
      .eng_eol      (sched_b.eng_eol),
      .eng_beat     (sched_b.eng_beat),
      .eng_ctx      (sched_b.eng_ctx),
      .eng_from_fmt (sched_b.eng_from_fmt),
      .out_to_stage (sched_b.out_to_stage),
      .tp_wr_sob    (sched_b.tp_wr_sob),
      .tp_wr_bw_m1  (sched_b.tp_wr_bw_m1),
      .tp_wr_rb_m1  (sched_b.tp_wr_rb_m1),
      .tp_wr_seq    (sched_b.tp_wr_seq),
      .tp_rd_start  (sched_b.tp_rd_start),
      .tp_rd_w0     (sched_b.tp_rd_w0),
      .tp_rd_bw_m1  (sched_b.tp_rd_bw_m1),
      .tp_rd_rb_m1  (sched_b.tp_rd_rb_m1),
      .desc_valid   (sched_b.desc_valid),
      .desc         (sched_b.desc),
      .desc_due     (sched_b.desc_due),
      .desc_iters   (),
      .out_released (sched_b.out_released),
      .et_first     (),
      .et_route     (),
      .et_info      (),
      .et_valid     (et_valid),
      .et_pass      (et_pass),
      .et_result    (et_result),
      .ev_et_term   (terminated_b),
      .ev_et_bypass (),
      .sched_state  (state_b),
      .run_cfg_q    (run_cfg_q_b),
      .start_cfg_q  (start_cfg_q_b)
  );

  assign sched_a.drained = drained_a;
  assign sched_b.drained = drained_b;

  // ===========================================================================
  // Schedule of each copy
  // ===========================================================================

  // The bypass bit is the one output that may differ, and the two
  // termination fields of the configuration the one state.
  function automatic sched_t schedule(sched_t outputs);
    sched_t result;
    result                = outputs;
    result.eng_ctx.bypass = 1'b0;
    return result;
  endfunction

  function automatic pz_cfg_t schedule_cfg(pz_cfg_t cfg);
    pz_cfg_t result;
    result           = cfg;
    result.et_enable = 1'b0;
    result.et_min    = '0;
    return result;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  logic same_run;
  logic same_start;
  logic same_given;
  logic same_state;

  assign same_run   = schedule_cfg(run_cfg_q_a) == schedule_cfg(run_cfg_q_b);
  assign same_start = schedule_cfg(start_cfg_q_a) == schedule_cfg(start_cfg_q_b);
  assign same_given = schedule_cfg(run_cfg_a) == schedule_cfg(run_cfg_b);
  assign same_state = state_a == state_b && same_run && same_start && same_given;

  // Registers without reset power up alike in both copies, so that only the
  // termination inputs tell them apart.
  always_comb begin
    assume (!init || same_state);
    assume (rst_n == !init);
    assume (rst_n || !blk_start);
    assume (!blk_start || (sched_a.slot_open && !open));
    assume (!blk_abort || open);
  end

  f_schedule :
  assert property (@(posedge clk) !rst_n || schedule(sched_a) == schedule(sched_b));

  // induction invariant: every register of the schedule agrees, and so do
  // the configurations the harness gives the copies
  i_state :
  assert property (@(posedge clk) !rst_n || same_state);

  // copy B terminates a block
  c_terminated :
  cover property (@(posedge clk) rst_n && terminated_b);

endmodule
