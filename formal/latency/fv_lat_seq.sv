// =============================================================================
// fv_lat_seq.sv : link stage triggers and due cycle of a block
// =============================================================================

module fv_lat_seq
  import pz_pkg::*;
#(
    parameter int N_MAX = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input logic               blk_done,
    input logic               blk_abort,
    input code_cfg_t          start_row,
    input code_cfg_t          start_col,
    input logic               start_const,
    input logic [TOTAL_W-1:0] start_total
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_TP = tp_lat(N_MAX);
  localparam int STAGES = HI_LINK;
  localparam int STAGE_STEP = L_ENG + L_TP;
  localparam int OUT_OFFSET = in_lat(N_MAX) + (STAGES - 1) * STAGE_STEP + L_ENG;
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int L_NATURAL = link_latency(N_MAX);
  localparam int AGE_W = $clog2(T_BLOCK + 1);

  function automatic logic [TIME_W-1:0] stage_offset(int stage);
    return TIME_W'(in_lat(N_MAX) + (stage - 1) * STAGE_STEP);
  endfunction

  // ===========================================================================
  // Time base and block events
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // The formatter numbers blocks in order and closes the open block with
  // blk_done on its T-th beat or with blk_abort in any earlier cycle. A new
  // block starts after the done cycle, or with the abort of a start-of-block
  // inside a block.
  logic             open;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic [AGE_W-1:0] open_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_seq <= '0;
      next_seq <= '0;
      open_age <= '0;
    end else begin
      if (blk_start) begin
        open     <= 1'b1;
        open_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
        open_age <= '0;
      end else begin
        if (blk_done || blk_abort) begin
          open <= 1'b0;
        end
        if (open) begin
          open_age <= open_age + 1'b1;
        end
      end
    end
  end

  logic input_ok;

  assign input_ok = (!blk_start || !open || blk_abort)
      && (!blk_done || (open && !blk_abort && open_age == AGE_W'(T_BLOCK - 1)))
      && (!open || blk_done || blk_abort || open_age != AGE_W'(T_BLOCK - 1))
      && (!blk_abort || open)
      && (!blk_start || !blk_done);

  // ===========================================================================
  // Configuration and due cycle
  // ===========================================================================

  // Only the codes and the delay fields can reach the schedule, so the other
  // fields of the configuration and the tag are held at zero.
  pz_cfg_t  cfg;
  blk_cfg_t snapshot;

  always_comb begin
    cfg             = '0;
    cfg.row         = start_row;
    cfg.col         = start_col;
    cfg.const_delay = start_const;
    cfg.total       = start_total;
    snapshot        = '0;
    snapshot.row    = start_row;
    snapshot.col    = start_col;
  end

  logic cfg_ok;

  assign cfg_ok = start_row.code == CODE_32 && start_col.code == CODE_32
      && start_row.short_len <= SHORT_W'(code_k(CODE_32, start_row.t_m1) - 1)
      && start_col.short_len <= SHORT_W'(code_k(CODE_32, start_col.t_m1) - 1)
      && (!start_const || (start_total >= TOTAL_W'(L_NATURAL)
                           && start_total <= TOTAL_W'(L_NATURAL + LINK_P_MAX)));

  logic [TOTAL_W-1:0] natural_latency;
  logic               chk_ok;
  logic               chk_ready;
  logic               due_valid;
  logic [ TIME_W-1:0] due;

  pz_lat_ctrl u_lat_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .act_cfg        (cfg),
      .natural_latency(natural_latency),
      .chk_cfg        (cfg),
      .chk_ok         (chk_ok),
      .chk_ready      (chk_ready),
      .blk_cfg        (cfg),
      .blk_start      (blk_start),
      .blk_due_valid  (due_valid),
      .blk_due        (due)
  );

  // ===========================================================================
  // Combining store
  // ===========================================================================

  // The combining store hands E1 the formatter's abort L_COMB cycles late,
  // which its own proof (lat_comb) shows.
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

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic     [STAGES-1:0]             eng_valid;
  logic     [STAGES-1:0]             eng_sol;
  logic     [STAGES-1:0]             eng_eol;
  logic     [STAGES-1:0][BEAT_W-1:0] eng_beat;
  eng_ctx_t [STAGES-1:0]             eng_ctx;
  logic     [STAGES-2:0]             tp_wr_sob;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_wr_bw_m1;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_wr_rb_m1;
  logic     [STAGES-2:0][ SEQ_W-1:0] tp_wr_seq;
  logic     [STAGES-2:0]             tp_rd_start;
  logic     [STAGES-2:0][TIME_W-1:0] tp_rd_w0;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_rd_bw_m1;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_rd_rb_m1;
  logic                              desc_valid;
  blk_desc_t                         desc;
  logic     [TIME_W-1:0]             desc_due;

  // the sequencer's own holder types, whose holders the proof script exposes
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] start;
    code_cfg_t         code;
    logic [BEAT_W-1:0] beats_m1;
    logic [BEAT_W-1:0] cross_m1;
    logic [LANE_W-1:0] void_lines;
    pat_t              patterns;
    rule_t             rule;
    hi_param_t         hi;
  } stage_blk_t;

  typedef struct packed {
    blk_desc_t         desc;
    logic [TIME_W-1:0] due;
  } entry_t;

  logic       [STAGES-1:0]             go;
  logic       [STAGES-1:0]             next_valid;
  logic       [STAGES-1:0][TIME_W-1:0] next_time;
  stage_blk_t [STAGES-1:0]             next_blk;
  logic                                out_next_valid;
  logic       [TIME_W-1:0]             out_next_time;
  entry_t                              out_next;

  // elaborated at N_MAX by the proof script
  pz_iter_seq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_start_seq(next_seq),
      .blk_start_tag('0),
      .blk_start_cfg(snapshot),
      .blk_start_due(due),
      .blk_done     (blk_done),
      .blk_done_seq (open_seq),
      .blk_done_comb('0),
      .blk_abort    (blk_abort),
      .blk_abort_seq(open_seq),
      .e1_abort     (comb_abort[L_COMB-1]),
      .e1_abort_seq (comb_abort_seq[L_COMB-1]),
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
      .desc_due      (desc_due),
      .go            (go),
      .next_valid    (next_valid),
      .next_time     (next_time),
      .next_blk      (next_blk),
      .out_next_valid(out_next_valid),
      .out_next_time (out_next_time),
      .out_next      (out_next)
  );

  // ===========================================================================
  // Stage holders
  // ===========================================================================

  // Each stage holds the next block it runs, and fires in the cycle before
  // that block's first beat is due at stage_offset(k) after t0. The read of
  // the transpose in front of stage k starts RD_LAT cycles before that beat,
  // for the block that the previous stage began writing L_ENG cycles after
  // its own first beat. The output stage gets the descriptor at OUT_OFFSET.
  localparam int RD_LAT = tp_rd_lat(N_MAX);

  logic [STAGES-1:0] held_ok;
  logic [STAGES-1:0] fire_ok;
  logic [STAGES-1:0] read_ok;

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    assign held_ok[k] = !next_valid[k]
        || next_time[k] == next_blk[k].start + stage_offset(k + 1) - 1'b1;
    assign fire_ok[k] = !go[k] || now + 1'b1 == next_blk[k].start + stage_offset(k + 1);
    if (k == 0) begin : g_first
      assign read_ok[k] = 1'b1;
    end else begin : g_later
      assign read_ok[k] = !tp_rd_start[k-1]
          || (next_valid[k] && next_time[k] == now + TIME_W'(RD_LAT - 1)
              && tp_rd_w0[k-1] == next_blk[k].start + stage_offset(k) + TIME_W'(L_ENG));
    end
  end

  logic out_held_ok;
  logic desc_ok;
  logic start_due_ok;

  assign out_held_ok = !out_next_valid
      || out_next_time == out_next.desc.start + TIME_W'(OUT_OFFSET - 1);
  assign desc_ok = !desc_valid || now == desc.start + TIME_W'(OUT_OFFSET);
  assign start_due_ok = !blk_start
      || due == now + (start_const ? TIME_W'(start_total) : TIME_W'(L_NATURAL));

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(blk_start || blk_done || blk_abort));
    assume (input_ok);
    assume (!blk_start || cfg_ok);
  end

  f_stage_held :
  assert property (@(posedge clk) !rst_n || held_ok == '1);

  f_stage_fire :
  assert property (@(posedge clk) !rst_n || fire_ok == '1);

  f_read_lead :
  assert property (@(posedge clk) !rst_n || read_ok == '1);

  f_out_held :
  assert property (@(posedge clk) !rst_n || out_held_ok);

  f_desc_offset :
  assert property (@(posedge clk) !rst_n || desc_ok);

  f_start_due :
  assert property (@(posedge clk) !rst_n || start_due_ok);

endmodule
