// =============================================================================
// fv_lat_store.sv : descriptor store passage of every block
// =============================================================================

module fv_lat_store
  import pz_pkg::*;
#(
    parameter int N_MAX  = 32,
    parameter int STAGES = HI_LINK,
    parameter int TRACK  = 16,
    parameter bit ABORTS = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input logic               blk_done,
    input logic               blk_abort,
    input logic [SHORT_W-1:0] start_row_short,
    input logic [SHORT_W-1:0] start_col_short,
    input logic [        3:0] start_tag,
    input logic [        3:0] start_due
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_TP = tp_lat(N_MAX);
  localparam int STAGE_STEP = L_ENG + L_TP;
  localparam int OUT_OFFSET = in_lat(N_MAX) + (STAGES - 1) * STAGE_STEP + L_ENG;
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int INFO_MAX = code_k(CODE_32);
  localparam int AGE_W = $clog2(T_BLOCK + 1);
  localparam int TRACK_W = $clog2(TRACK);
  localparam int LIFE_W = $clog2(OUT_OFFSET + 2);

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
      && (!blk_done || (open && !blk_abort && open_age == AGE_W'(T_BLOCK - 2)))
      && (!open || blk_done || blk_abort || open_age != AGE_W'(T_BLOCK - 2))
      && (!blk_abort || open)
      && (!blk_start || !blk_done)
      && start_row_short < SHORT_W'(INFO_MAX) && start_col_short < SHORT_W'(INFO_MAX);

  // ===========================================================================
  // Descriptor contents
  // ===========================================================================

  // Codes, shortenings, a tag and a due cycle are carried. The other fields
  // ride in the same entry and are held at zero to keep the model small.
  blk_cfg_t              snapshot;
  logic     [ TAG_W-1:0] tag;
  logic     [TIME_W-1:0] due;

  always_comb begin
    snapshot               = '0;
    snapshot.row.code      = CODE_32;
    snapshot.row.short_len = start_row_short;
    snapshot.col.code      = CODE_32;
    snapshot.col.short_len = start_col_short;
  end

  assign tag = TAG_W'(start_tag);
  assign due = now + TIME_W'(start_due);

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

  logic       [STAGES-1:0] go;
  stage_blk_t [STAGES-1:0] next_blk;
  logic                    out_go;
  entry_t                  out_next;
  logic       [STAGES-1:0] rd_load;
  entry_t                  rd_entry;

  // elaborated at N_MAX by the proof script
  pz_iter_seq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_start_seq(next_seq),
      .blk_start_tag(tag),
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
      .desc_due     (desc_due),
      .go           (go),
      .next_blk     (next_blk),
      .out_go       (out_go),
      .out_next     (out_next),
      .rd_load      (rd_load),
      .rd_entry     (rd_entry)
  );

  // ===========================================================================
  // Blocks written
  // ===========================================================================

  // Every block is recorded at its start by sequence number, with its age in
  // cycles. Only a block whose input completed may reach a later holder, and
  // it must be there, with its own fields, in the cycle before each offset.
  logic     [  TRACK-1:0] rec_done;
  logic     [  TRACK-1:0] rec_abort;
  logic     [ LIFE_W-1:0] rec_age     [TRACK];
  logic     [ TIME_W-1:0] rec_start   [TRACK];
  logic     [ TIME_W-1:0] rec_due     [TRACK];
  logic     [        3:0] rec_tag     [TRACK];
  blk_cfg_t               rec_cfg     [TRACK];

  logic     [TRACK_W-1:0] start_index;
  logic     [TRACK_W-1:0] open_index;

  assign start_index = TRACK_W'(next_seq);
  assign open_index  = TRACK_W'(open_seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_done  <= '0;
      rec_abort <= '0;
    end else begin
      if (blk_start) begin
        rec_done[start_index]  <= 1'b0;
        rec_abort[start_index] <= 1'b0;
      end
      if (blk_done) begin
        rec_done[open_index] <= 1'b1;
      end
      if (blk_abort) begin
        rec_abort[open_index] <= 1'b1;
      end
    end
  end

  for (genvar i = 0; i < TRACK; i++) begin : g_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_age[i] <= '1;
      end else if (blk_start && start_index == TRACK_W'(i)) begin
        rec_age[i] <= '0;
      end else if (rec_age[i] != '1) begin
        rec_age[i] <= rec_age[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_start) begin
      rec_start[start_index] <= now;
      rec_due[start_index]   <= due;
      rec_tag[start_index]   <= start_tag;
      rec_cfg[start_index]   <= snapshot;
    end
  end

  function automatic int stage_offset(int stage);
    return in_lat(N_MAX) + (stage - 1) * STAGE_STEP;
  endfunction

  // ===========================================================================
  // Holders against the record
  // ===========================================================================

  logic [STAGES-1:0] held_ok;
  logic [STAGES-1:0] taken_ok;
  logic              out_ok;
  logic              out_taken_ok;

  for (genvar k = 1; k < STAGES; k++) begin : g_stage
    logic      [TRACK_W-1:0] index;
    code_cfg_t               own;
    logic      [  TRACK-1:0] due_here;

    assign index = TRACK_W'(next_blk[k].seq);
    assign own = k % 2 == 0 ? rec_cfg[index].row : rec_cfg[index].col;

    assign held_ok[k] = !go[k]
        || (rec_done[index] && next_blk[k].seq[SEQ_W-1:TRACK_W] == next_blk[k].seq[SEQ_W-1:TRACK_W]
            && next_blk[k].start == rec_start[index] && next_blk[k].code == own
            && rec_age[index] == LIFE_W'(stage_offset(
        k + 1
    ) - 1));

    for (genvar i = 0; i < TRACK; i++) begin : g_track
      assign due_here[i] = rec_done[i] && rec_age[i] == LIFE_W'(stage_offset(k + 1) - 1);
    end

    assign taken_ok[k] = due_here == '0 || (go[k] && due_here[index]);
  end

  assign held_ok[0]  = 1'b1;
  assign taken_ok[0] = 1'b1;

  logic [TRACK_W-1:0] out_index;
  logic [  TRACK-1:0] out_due_here;

  assign out_index = TRACK_W'(out_next.desc.seq);

  assign out_ok = !out_go
      || (rec_done[out_index] && out_next.desc.start == rec_start[out_index]
          && out_next.desc.tag == TAG_W'(rec_tag[out_index])
          && out_next.desc.cfg.row == rec_cfg[out_index].row
          && out_next.desc.cfg.col == rec_cfg[out_index].col && out_next.due == rec_due[out_index]
          && rec_age[out_index] == LIFE_W'(OUT_OFFSET - 1));

  for (genvar i = 0; i < TRACK; i++) begin : g_out_track
    assign out_due_here[i] = rec_done[i] && rec_age[i] == LIFE_W'(OUT_OFFSET - 1);
  end

  assign out_taken_ok = out_due_here == '0 || (out_go && out_due_here[out_index]);

  // ===========================================================================
  // Loads from the store
  // ===========================================================================

  // Reader r fills the holder of stage r + 2, and the last one the output
  // holder. Each reader takes every complete block once, in order, with the
  // fields written for it, before the cycle in which its holder fires.
  logic [ STAGES-1:0]            load_ok;
  logic [ STAGES-1:0][SEQ_W-1:0] last_seq;
  logic [ STAGES-1:0]            any_load;
  logic [TRACK_W-1:0]            load_index;

  assign load_index = TRACK_W'(rd_entry.desc.seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq <= '0;
      any_load <= '0;
    end else begin
      for (int r = 0; r < STAGES; r++) begin
        if (rd_load[r]) begin
          last_seq[r] <= rd_entry.desc.seq;
          any_load[r] <= 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < STAGES; r++) begin : g_load
    localparam int FIRE = r == STAGES - 1 ? OUT_OFFSET - 1 : stage_offset(r + 2) - 1;
    logic [TRACK-1:0] skipped_ok;

    // every block numbered between the last load and this one was aborted
    for (genvar i = 0; i < TRACK; i++) begin : g_skip
      logic [SEQ_W-1:0] gap;
      logic [SEQ_W-1:0] span;
      assign gap = SEQ_W'(i) - (any_load[r] ? last_seq[r] + 1'b1 : '0);
      assign span = rd_entry.desc.seq - (any_load[r] ? last_seq[r] + 1'b1 : '0);
      assign skipped_ok[i] = TRACK_W'(gap) >= TRACK_W'(span) || rec_abort[i];
    end

    assign load_ok[r] = !rd_load[r]
        || (rec_done[load_index] && rd_entry.desc.start == rec_start[load_index]
            && rd_entry.desc.tag == TAG_W'(rec_tag[load_index])
            && rd_entry.desc.cfg.row == rec_cfg[load_index].row
            && rd_entry.desc.cfg.col == rec_cfg[load_index].col
            && rd_entry.due == rec_due[load_index]
            && rec_age[load_index] < LIFE_W'(FIRE) && skipped_ok == '1);
  end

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
    assume (ABORTS || !blk_abort);
  end

  f_stage_block :
  assert property (@(posedge clk) !rst_n || held_ok == '1);

  f_stage_taken :
  assert property (@(posedge clk) !rst_n || taken_ok == '1);

  f_out_block :
  assert property (@(posedge clk) !rst_n || out_ok);

  f_out_taken :
  assert property (@(posedge clk) !rst_n || out_taken_ok);

  f_load :
  assert property (@(posedge clk) !rst_n || load_ok == '1);

  c_loads :
  cover property (@(posedge clk) rst_n && rd_load[STAGES-1] && any_load[STAGES-1]);

  c_second_out :
  cover property (@(posedge clk) rst_n && out_go && out_next.desc.seq == 8'd1);

endmodule
