// =============================================================================
// pz_iter_seq.sv : link-build stage schedule and descriptor store
// =============================================================================

module pz_iter_seq
  import pz_pkg::*;
#(
    parameter type cfg_t      = blk_cfg_t,
    parameter type desc_t     = blk_desc_t,
    parameter type ctx_t      = eng_ctx_t,
    parameter int  STAGES     = HI_LINK,
    parameter int  N_MAX      = LINK_N_MAX,
    parameter int  RD_LAT     = tp_rd_lat(N_MAX),
    parameter int  P_MAX      = LINK_P_MAX,
    parameter int  DESC_DEPTH = (link_latency(N_MAX) + P_MAX + LANES - 1) / LANES + 1,
    parameter int  MACRO_BITS = 4096
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // input formatter and latency controller
    input logic              blk_start,
    input logic [ SEQ_W-1:0] blk_start_seq,
    input logic [ TAG_W-1:0] blk_start_tag,
    input cfg_t              blk_start_cfg,
    input logic [TIME_W-1:0] blk_start_due,

    input logic                  blk_done,
    input logic      [SEQ_W-1:0] blk_done_seq,
    input blk_comb_t             blk_done_comb,

    input logic             blk_abort,
    input logic [SEQ_W-1:0] blk_abort_seq,

    // abort as E1 sees it, behind the combining store
    input logic             e1_abort,
    input logic [SEQ_W-1:0] e1_abort_seq,

    // engines, bit k-1 is Ek
    output logic [STAGES-1:0]             eng_valid,
    output logic [STAGES-1:0]             eng_sol,
    output logic [STAGES-1:0]             eng_eol,
    output logic [STAGES-1:0][BEAT_W-1:0] eng_beat,
    output ctx_t [STAGES-1:0]             eng_ctx,

    // transpose memories, bit k-1 is Tk
    output logic [STAGES-2:0]             tp_wr_sob,
    output logic [STAGES-2:0][BEAT_W-1:0] tp_wr_bw_m1,
    output logic [STAGES-2:0][BEAT_W-1:0] tp_wr_rb_m1,
    output logic [STAGES-2:0][ SEQ_W-1:0] tp_wr_seq,
    output logic [STAGES-2:0]             tp_rd_start,
    output logic [STAGES-2:0][TIME_W-1:0] tp_rd_w0,
    output logic [STAGES-2:0][BEAT_W-1:0] tp_rd_bw_m1,
    output logic [STAGES-2:0][BEAT_W-1:0] tp_rd_rb_m1,

    // output stage
    output logic               desc_valid,
    output desc_t              desc,
    output logic  [TIME_W-1:0] desc_due
);

  // ===========================================================================
  // Schedule
  // ===========================================================================

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int L_IN = in_lat(N_MAX);
  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_TP = tp_lat(N_MAX);
  localparam int STAGE_STEP = L_ENG + L_TP;
  localparam int OUT_OFFSET = L_IN + (STAGES - 1) * STAGE_STEP + L_ENG;
  localparam int READERS = STAGES;
  localparam int OUT_READER = READERS - 1;

  // stage k's first beat enters Ek at t0 + stage_offset(k)
  function automatic logic [TIME_W-1:0] stage_offset(int stage);
    return TIME_W'(L_IN + (stage - 1) * STAGE_STEP);
  endfunction

  // ===========================================================================
  // Block shape
  // ===========================================================================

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
    desc_t             desc;
    logic [TIME_W-1:0] due;
  } entry_t;

  // A code's t does not change its grid.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BEAT_W-1:0] line_beats_m1(code_cfg_t code);
    logic [POS_W:0] span;
    span = (POS_W + 1)'(code_n(code.code)) - (POS_W + 1)'(code.short_len);
    return BEAT_W'((span - 1'b1) >> LANE_W);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // lines at the head of the grid that lie in the code's shortening
  function automatic logic [LANE_W-1:0] short_lines(code_cfg_t code);
    logic [POS_W:0] grid_first;
    grid_first = (POS_W + 1)'(code_n(code.code)) -
        (((POS_W + 1)'(line_beats_m1(code)) + 1'b1) << LANE_W);
    return LANE_W'((POS_W + 1)'(code.short_len) - grid_first);
  endfunction

  // odd stages decode rows, even stages columns
  function automatic stage_blk_t stage_blk(logic [SEQ_W-1:0] seq, logic [TIME_W-1:0] start,
                                           code_cfg_t row, code_cfg_t col, pat_t patterns,
                                           rule_t rule, hi_param_t hi, int stage);
    stage_blk_t result;
    code_cfg_t  own;
    code_cfg_t  other;
    own               = stage % 2 == 1 ? row : col;
    other             = stage % 2 == 1 ? col : row;
    result.seq        = seq;
    result.start      = start;
    result.code       = own;
    result.beats_m1   = line_beats_m1(own);
    result.cross_m1   = line_beats_m1(other);
    result.void_lines = short_lines(other);
    result.patterns   = patterns;
    result.rule       = rule;
    result.hi         = hi;
    return result;
  endfunction

  // ===========================================================================
  // Open block
  // ===========================================================================

  logic   open_valid;
  entry_t open_entry;
  entry_t start_entry;
  logic   open_done;
  logic   store_write;

  always_comb begin
    start_entry            = '0;
    start_entry.desc.seq   = blk_start_seq;
    start_entry.desc.start = now;
    start_entry.desc.cfg   = blk_start_cfg;
    start_entry.desc.tag   = blk_start_tag;
    start_entry.due        = blk_start_due;
  end

  // only a block whose input completed reaches the store
  assign open_done = blk_done && open_valid && blk_done_seq == open_entry.desc.seq;

  // The store is written in the cycle after the last beat, because the block
  // events come straight from the input port. The open entry still holds the
  // block then, as a new start can only replace it at the end of that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid  <= 1'b0;
      open_entry  <= '0;
      store_write <= 1'b0;
    end else begin
      store_write <= open_done;
      if (blk_start) begin
        open_valid <= 1'b1;
        open_entry <= start_entry;
      end else if (open_done) begin
        open_valid           <= 1'b0;
        open_entry.desc.comb <= blk_done_comb;
      end
    end
  end

  // ===========================================================================
  // Descriptor store
  // ===========================================================================

  logic   [READERS-1:0] rd_want;
  logic   [READERS-1:0] rd_load;
  entry_t               rd_entry;

  pz_seq_store #(
      .entry_t   (entry_t),
      .DEPTH     (DESC_DEPTH),
      .READERS   (READERS),
      .MACRO_BITS(MACRO_BITS)
  ) u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(store_write),
      .wr_entry(open_entry),
      .rd_want (rd_want),
      .rd_load (rd_load),
      .rd_entry(rd_entry)
  );

  // ===========================================================================
  // Stages
  // ===========================================================================

  // The holder fires one cycle before the stage's first beat, so the framing
  // starts from registers.
  logic       [STAGES-1:0]             load_valid;
  logic       [STAGES-1:0][TIME_W-1:0] load_time;
  stage_blk_t [STAGES-1:0]             load_blk;
  logic       [STAGES-1:0]             kill;
  logic       [STAGES-1:0]             next_valid;
  logic       [STAGES-1:0][TIME_W-1:0] next_time;
  stage_blk_t [STAGES-1:0]             next_blk;
  logic       [STAGES-1:0]             go;

  logic       [STAGES-1:0]             wr_sob;
  logic       [STAGES-1:0][BEAT_W-1:0] wr_bw_m1;
  logic       [STAGES-1:0][BEAT_W-1:0] wr_rb_m1;
  logic       [STAGES-1:0][ SEQ_W-1:0] wr_seq;

  // Stage 1 runs from the start-of-block, delayed by L_COMB as the beats are
  // in the combining store, so that its framing meets those beats and E1's
  // abort. Every later stage runs from the store.
  stage_blk_t                          start_blk;
  stage_blk_t                          first_blk;
  stage_blk_t                          first_load;
  logic                                first_valid;
  logic       [TIME_W-1:0]             first_start;

  // The start cycle is left out of the delay and restored from the time base.
  always_comb begin
    start_blk = stage_blk(
      blk_start_seq,
      '0,
      blk_start_cfg.row,
      blk_start_cfg.col,
      blk_start_cfg.patterns,
      blk_start_cfg.rule,
      blk_start_cfg.hi[0],
      1
    );
  end

  pz_seq_delay #(
      .DEPTH (L_COMB),
      .data_t(stage_blk_t)
  ) u_first_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk_start),
      .in_data  (start_blk),
      .out_valid(first_valid),
      .out_data (first_blk)
  );

  always_comb begin
    first_load       = first_blk;
    first_load.start = first_start;
  end

  assign first_start   = now - TIME_W'(L_COMB);
  assign load_valid[0] = first_valid;
  assign load_time[0]  = first_start + stage_offset(1) - 1'b1;
  assign load_blk[0]   = first_load;
  assign kill[0]       = e1_abort && e1_abort_seq == next_blk[0].seq;

  for (genvar k = 1; k < STAGES; k++) begin : g_load
    assign rd_want[k-1] = !next_valid[k];
    assign load_valid[k] = rd_load[k-1];
    assign load_time[k] = rd_entry.desc.start + stage_offset(k + 1) - 1'b1;
    assign load_blk[k] = stage_blk(
        rd_entry.desc.seq,
        rd_entry.desc.start,
        rd_entry.desc.cfg.row,
        rd_entry.desc.cfg.col,
        rd_entry.desc.cfg.patterns,
        rd_entry.desc.cfg.rule,
        rd_entry.desc.cfg.hi[k],
        k + 1
    );
    assign kill[k] = 1'b0;
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    pz_seq_next #(
        .blk_t(stage_blk_t)
    ) u_next (
        .clk       (clk),
        .rst_n     (rst_n),
        .now       (now),
        .load_valid(load_valid[k]),
        .load_time (load_time[k]),
        .load_blk  (load_blk[k]),
        .kill      (kill[k]),
        .next_valid(next_valid[k]),
        .next_time (next_time[k]),
        .next_blk  (next_blk[k]),
        .go        (go[k])
    );

    pz_seq_stage #(
        .FIRST_OUT(L_ENG),
        .ctx_t    (ctx_t)
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .go           (go[k]),
        .go_seq       (next_blk[k].seq),
        .go_code      (next_blk[k].code),
        .go_beats_m1  (next_blk[k].beats_m1),
        .go_cross_m1  (next_blk[k].cross_m1),
        .go_void_lines(next_blk[k].void_lines),
        .go_patterns  (next_blk[k].patterns),
        .go_rule      (next_blk[k].rule),
        .go_hi        (next_blk[k].hi),
        .abort_valid  (k == 0 ? e1_abort : 1'b0),
        .abort_seq    (e1_abort_seq),
        .eng_valid    (eng_valid[k]),
        .eng_sol      (eng_sol[k]),
        .eng_eol      (eng_eol[k]),
        .eng_beat     (eng_beat[k]),
        .eng_ctx      (eng_ctx[k]),
        .wr_sob       (wr_sob[k]),
        .wr_bw_m1     (wr_bw_m1[k]),
        .wr_rb_m1     (wr_rb_m1[k]),
        .wr_seq       (wr_seq[k])
    );
  end

  // ===========================================================================
  // Transpose writes and reads
  // ===========================================================================

  logic [TIME_W-1:0] now_lead;

  assign now_lead    = now + TIME_W'(RD_LAT);
  assign tp_wr_sob   = wr_sob[STAGES-2:0];
  assign tp_wr_bw_m1 = wr_bw_m1[STAGES-2:0];
  assign tp_wr_rb_m1 = wr_rb_m1[STAGES-2:0];
  assign tp_wr_seq   = wr_seq[STAGES-2:0];

  // Tk is read for the block that Ek+1 holds next, RD_LAT cycles ahead
  for (genvar k = 1; k < STAGES; k++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tp_rd_start[k-1] <= 1'b0;
        tp_rd_w0[k-1]    <= '0;
        tp_rd_bw_m1[k-1] <= '0;
        tp_rd_rb_m1[k-1] <= '0;
      end else begin
        tp_rd_start[k-1] <= next_valid[k] && now_lead == next_time[k];
        tp_rd_w0[k-1]    <= next_time[k] + 1'b1 - TIME_W'(L_TP);
        tp_rd_bw_m1[k-1] <= next_blk[k].cross_m1;
        tp_rd_rb_m1[k-1] <= next_blk[k].beats_m1;
      end
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  logic                out_next_valid;
  logic   [TIME_W-1:0] out_next_time;
  entry_t              out_next;
  logic                out_go;

  assign rd_want[OUT_READER] = !out_next_valid;

  pz_seq_next #(
      .blk_t(entry_t)
  ) u_out_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .load_valid(rd_load[OUT_READER]),
      .load_time (rd_entry.desc.start + TIME_W'(OUT_OFFSET) - 1'b1),
      .load_blk  (rd_entry),
      .kill      (1'b0),
      .next_valid(out_next_valid),
      .next_time (out_next_time),
      .next_blk  (out_next),
      .go        (out_go)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc       <= '0;
      desc_due   <= '0;
    end else begin
      desc_valid <= out_go;
      if (out_go) begin
        desc     <= out_next.desc;
        desc_due <= out_next.due;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) blk_done |-> open_done);

  a_start_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(blk_start && blk_done));

  // every stage starts its block exactly at s_k
  for (genvar k = 0; k < STAGES; k++) begin : g_check_stage
    a_stage_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        go[k] |-> now + 1'b1 == next_blk[k].start + stage_offset(
        k + 1
    ));
  end

  for (genvar k = 1; k < STAGES; k++) begin : g_check_read
    // the block is in its holder well before its transpose read
    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        tp_rd_start[k-1] |-> ##RD_LAT eng_valid[k] && eng_sol[k] && eng_beat[k] == '0
        );
  end

  // an abort names the block whose input is open
  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_abort |-> open_valid && blk_abort_seq == open_entry.desc.seq);

  // E1 takes the formatter's abort exactly L_COMB cycles late
  a_e1_abort_delay :
  assert property (@(posedge clk) disable iff (!rst_n) blk_abort |-> ##L_COMB e1_abort);

  // stage 1 fires or drops its block in the cycle after its delayed start
  a_first_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid[0] |-> now == next_time[0]);

  // The output holder's deadline is its own firing, L_ENG cycles after E8
  // fires the block. E8 can fire the next block before that when L_ENG
  // reaches the block time, so the holder is not checked at E8's firing.
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) go[STAGES-1] |-> ##L_ENG out_go);

  a_out_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_next_valid |-> out_next_time == out_next.desc.start + TIME_W'(OUT_OFFSET) - 1'b1);

  // the descriptor leaves with E8's first output beat of the same block
  a_desc_with_e8 :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid == wr_sob[STAGES-1]);

  a_desc_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.seq == wr_seq[STAGES-1]
      && wr_bw_m1[STAGES-1] == line_beats_m1(
      desc.cfg.col
  ) && wr_rb_m1[STAGES-1] == line_beats_m1(
      desc.cfg.row
  ) && now == desc.start + TIME_W'(OUT_OFFSET));

endmodule
