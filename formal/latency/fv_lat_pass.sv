// =============================================================================
// fv_lat_pass.sv : terminal pass schedule and last pass end
// =============================================================================

module fv_lat_pass
  import pz_pkg::*;
#(
    parameter int N_MAX    = 32,
    parameter int ITER_MAX = 8,
    parameter bit ABORTS   = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input logic               blk_abort,
    input logic               commit_wait,
    input logic               out_idle,
    input logic [SHORT_W-1:0] new_row_short,
    input logic [SHORT_W-1:0] new_col_short,
    input logic [ ITER_W-1:0] new_iterations
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int INFO_MAX = code_k(CODE_32);
  localparam int INTERLEAVE = 3;  // K at T = 32
  localparam int SLOT_STEP = INTERLEAVE * T_BLOCK;
  localparam int DUE_LAT = 7;
  localparam int TRACK = 8;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int AGE_W = $clog2(T_BLOCK + 1);
  localparam int PASS_W = $clog2(2 * ITER_MAX);
  localparam int ENTRY_W = 2;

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

  // The formatter closes a block with blk_done on its T-th beat, or with an
  // abort in any earlier cycle of the block.
  logic             open;
  logic [AGE_W-1:0] open_age;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic             blk_done;

  assign blk_done = open && !blk_abort && open_age == AGE_W'(T_BLOCK - 1);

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

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Every block in flight runs one configuration. A new one applies only at
  // a start-of-block in a drained cycle, as the register block does.
  pz_cfg_t run_cfg;
  pz_cfg_t new_cfg;
  pz_cfg_t start_cfg;
  logic    drained;

  always_comb begin
    new_cfg               = '0;
    new_cfg.row.code      = CODE_32;
    new_cfg.row.short_len = new_row_short;
    new_cfg.col.code      = CODE_32;
    new_cfg.col.short_len = new_col_short;
    new_cfg.iterations    = new_iterations;
  end

  logic new_ok;

  assign new_ok = new_row_short < SHORT_W'(INFO_MAX) && new_col_short < SHORT_W'(INFO_MAX)
      && new_iterations >= ITER_W'(1) && new_iterations <= ITER_W'(ITER_MAX);

  assign start_cfg = drained && new_ok ? new_cfg : run_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg            <= '0;
      run_cfg.row.code   <= CODE_32;
      run_cfg.col.code   <= CODE_32;
      run_cfg.iterations <= ITER_W'(1);
    end else if (blk_start) begin
      run_cfg <= start_cfg;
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
  // Unit under proof
  // ===========================================================================

  logic                   slot_open;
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

  // The pass of the next engine slot, as it reaches the engine L_COMB
  // cycles after the slot grid chose it, exposed by the proof script.
  typedef struct packed {
    logic               valid;
    logic [PASS_W-1:0]  pass;
    logic [SEQ_W-1:0]   seq;
    logic [ENTRY_W-1:0] entry;
    logic               last;
  } pass_t;

  logic  eng_go;
  pass_t eng_pass;
  pass_t go_pass;

  always_comb begin
    go_pass       = eng_pass;
    go_pass.valid = eng_go;
  end

  // The combining store hands the engine the formatter's abort L_COMB
  // cycles late, which its own proof (lat_comb) shows.
  localparam int L_COMB = comb_lat(N_MAX);

  logic [L_COMB-1:0]            comb_abort;
  logic [L_COMB-1:0][SEQ_W-1:0] comb_abort_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_abort     <= '0;
      comb_abort_seq <= '0;
    end else begin
      comb_abort     <= {comb_abort[L_COMB-2:0], blk_abort};
      comb_abort_seq <= {comb_abort_seq[L_COMB-2:0], open_seq};
    end
  end

  // elaborated at N_MAX by the proof script
  pz_term_seq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_seq      (next_seq),
      .blk_tag      ('0),
      .blk_cfg      (start_cfg),
      .blk_cfg_index('0),
      .blk_due_valid(due_pipe[DUE_LAT-1]),
      .blk_due      ('0),
      .blk_done     (blk_done),
      .blk_done_comb('0),
      .blk_abort    (blk_abort),
      .abort_seq    (open_seq),
      .eng_abort    (comb_abort[L_COMB-1]),
      .eng_abort_seq(comb_abort_seq[L_COMB-1]),
      .commit_wait  (commit_wait),
      .out_idle     (out_idle),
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
      .out_released (out_released),
      .eng_go       (eng_go),
      .eng_pass     (eng_pass)
  );

  // ===========================================================================
  // Expected schedule
  // ===========================================================================

  // Each block started is followed by its sequence number. Pass p must enter
  // the engine at S_p = t0 + L_FMT + L_COMB + p*K*T, and the descriptor of the last
  // pass leaves at S_(2I-1) + L_ENG, the point of the terminal formula after
  // which only the output transpose and the output lead follow.
  logic [TIME_W-1:0] track_next  [TRACK];
  logic [TIME_W-1:0] track_end   [TRACK];
  logic [PASS_W:0]   track_passes[TRACK];
  logic [PASS_W:0]   track_total [TRACK];
  logic [TRACK-1:0]  track_live;
  logic [TRACK-1:0]  track_abort;
  logic [TRACK-1:0]  track_done;

  logic [TRACK_W-1:0] go_index;
  logic [TRACK_W-1:0] desc_index;
  logic [TRACK_W-1:0] start_index;
  logic [TRACK_W-1:0] abort_index;
  logic [PASS_W:0]    start_total;

  assign go_index    = TRACK_W'(go_pass.seq);
  assign desc_index  = TRACK_W'(desc.seq);
  assign start_index = TRACK_W'(next_seq);
  assign abort_index = TRACK_W'(open_seq);
  assign start_total = {start_cfg.iterations[PASS_W-1:0], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_live  <= '0;
      track_abort <= '0;
      track_done  <= '0;
    end else begin
      if (blk_start) begin
        track_live[start_index]  <= 1'b1;
        track_abort[start_index] <= 1'b0;
        track_done[start_index]  <= 1'b0;
      end
      if (blk_abort) begin
        track_abort[abort_index] <= 1'b1;
      end
      if (desc_valid) begin
        track_done[desc_index] <= 1'b1;
      end
    end
  end

  // S_0 = t0 + L_FMT + L_COMB, each later pass K*T on, last output L_ENG after S_(2I-1)
  always_ff @(posedge clk) begin
    if (blk_start) begin
      track_next[start_index] <= now + TIME_W'(in_lat(N_MAX));
      track_end[start_index]    <= now + TIME_W'(in_lat(N_MAX) + L_ENG)
          + TIME_W'(start_total - 1'b1) * TIME_W'(SLOT_STEP);
      track_total[start_index] <= start_total;
      track_passes[start_index] <= '0;
    end
    if (go_pass.valid && !(blk_start && start_index == go_index)) begin
      track_passes[go_index] <= track_passes[go_index] + 1'b1;
      track_next[go_index]   <= track_next[go_index] + TIME_W'(SLOT_STEP);
    end
  end

  // a pass enters the engine in the cycle after go_pass
  logic             go_ok;
  logic [TRACK-1:0] due_ok;
  logic             desc_ok;
  logic [TRACK-1:0] hand_ok;

  assign go_ok = !go_pass.valid
      || (track_live[go_index] && !track_abort[go_index]
          && {1'b0, go_pass.pass} == track_passes[go_index]
          && track_passes[go_index] < track_total[go_index]
          && now + 1'b1 == track_next[go_index]
          && go_pass.last == (track_passes[go_index] + 1'b1 == track_total[go_index]));

  // no pass of a live block is missed, and its descriptor leaves on time
  for (genvar i = 0; i < TRACK; i++) begin : g_track
    logic live;
    assign live = track_live[i] && !track_abort[i] && !(blk_abort && abort_index == TRACK_W'(i));
    assign due_ok[i] = !live || track_passes[i] >= track_total[i]
        || now + 1'b1 != track_next[i] || (go_pass.valid && go_index == TRACK_W'(i));
    assign hand_ok[i] = !live || track_done[i] || now != track_end[i]
        || (desc_valid && desc_index == TRACK_W'(i));
  end

  assign desc_ok = !desc_valid
      || (track_live[desc_index] && !track_abort[desc_index] && !track_done[desc_index]
          && track_passes[desc_index] == track_total[desc_index] && now == track_end[desc_index]);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(blk_start || blk_abort));
    assume (!blk_start || (slot_open && !open));
    assume (!blk_abort || (open && !blk_start && !blk_done));

    // The bounded run leaves out aborts and commits, and starts the first
    // block at once, so that two blocks fit in its depth.
    if (!ABORTS) begin
      assume (!blk_abort && !commit_wait && out_idle);
      assume (new_row_short == '0 && new_col_short == '0);
      assume (!blk_start || next_seq != '0 || now <= TIME_W'(2));
    end
  end

  f_pass_time :
  assert property (@(posedge clk) !rst_n || go_ok);

  f_pass_taken :
  assert property (@(posedge clk) !rst_n || due_ok == '1);

  f_last_pass_end :
  assert property (@(posedge clk) !rst_n || desc_ok);

  f_hand_over :
  assert property (@(posedge clk) !rst_n || hand_ok == '1);

  c_second_pass :
  cover property (@(posedge clk) rst_n && go_pass.valid && go_pass.pass == PASS_W'(1));

  c_two_blocks :
  cover property (@(posedge clk) rst_n && desc_valid && desc.seq == 8'd1);

endmodule
