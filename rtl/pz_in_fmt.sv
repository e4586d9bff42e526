// =============================================================================
// pz_in_fmt.sv : soft input framing and empty-lane fill
// =============================================================================

module pz_in_fmt
  import pz_pkg::*;
#(
    parameter  int N_MAX    = LINK_N_MAX,
    parameter  bit TERMINAL = 1'b0,
    localparam int DATA_W = LANES * R_W,
    localparam int USER_W = S_USER_W
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // soft input
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [DATA_W-1:0] s_axis_tdata,
    input  logic [USER_W-1:0] s_axis_tuser,

    // terminal build: first cycle of a free pass-0 slot
    // verilator lint_off UNUSEDSIGNAL
    input logic slot_open,
    // verilator lint_on UNUSEDSIGNAL

    // configuration of a block starting this cycle
    // verilator lint_off UNUSEDSIGNAL
    input pz_cfg_t                   cfg_blk,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [CFG_INDEX_W-1:0] cfg_index,

    // block events
    output logic                  blk_start,
    output logic      [SEQ_W-1:0] blk_seq,
    output logic      [TAG_W-1:0] blk_tag,
    output comb_req_t             blk_req,
    output blk_cfg_t              blk_cfg,
    output logic                  blk_done,
    output logic      [SEQ_W-1:0] done_seq,
    output logic                  blk_abort,
    output logic      [SEQ_W-1:0] abort_seq,
    output logic      [TAG_W-1:0] abort_tag,
    output logic                  discard,
    output logic                  in_block_beat,

    // beats to E1
    output logic                       e1_valid,
    output logic                       e1_sol,
    output logic                       e1_eol,
    output logic [BEAT_W-1:0]          e1_beat,
    output logic [ LANES-1:0][R_W-1:0] e1_r,
    output logic [ SEQ_W-1:0]          e1_seq
);

  // ===========================================================================
  // Grid shape
  // ===========================================================================

  localparam int SKIP_W = LANE_W;
  localparam int BLOCK_W = LINE_W - LANE_W;  // 32-line groups in a block
  localparam logic [R_W-1:0] R_MIN_IN = {1'b1, {(R_W - 1) {1'b0}}};
  localparam logic [R_W-1:0] R_MIN = -R_W'(R_MAX);

  typedef struct packed {
    logic [BEAT_W-1:0] beats_m1;  // Br - 1
    logic [LINE_W-1:0] rows_m1;   // 32*Bc - 1
    logic [SKIP_W-1:0] pos_skip;  // empty lanes on beat 0 of a row
    logic [SKIP_W-1:0] row_skip;  // empty grid rows at the top
  } shape_t;

  // Code lengths are multiples of 32, so the grid's beat count is the code's
  // beat count less the whole beats of shortening, and the partial beat of
  // shortening becomes the empty lanes.
  function automatic shape_t grid_shape(code_t row_code, logic [SHORT_W-1:0] row_short,
                                        code_t col_code, logic [SHORT_W-1:0] col_short);
    shape_t result;
    logic [BEAT_W:0] row_beats;
    logic [BLOCK_W:0] col_beats;
    row_beats       = (BEAT_W + 1)'(1) << row_code;
    col_beats       = (BLOCK_W + 1)'(1) << col_code;
    row_beats       = row_beats - (BEAT_W + 1)'(row_short[SHORT_W-1:SKIP_W]) - 1'b1;
    col_beats       = col_beats - (BLOCK_W + 1)'(col_short[SHORT_W-1:SKIP_W]) - 1'b1;
    result.beats_m1 = row_beats[BEAT_W-1:0];
    result.rows_m1  = {col_beats[BLOCK_W-1:0], {SKIP_W{1'b1}}};
    result.pos_skip = row_short[SKIP_W-1:0];
    result.row_skip = col_short[SKIP_W-1:0];
    return result;
  endfunction

  // ===========================================================================
  // Input handshake
  // ===========================================================================

  logic ready_q;
  logic accept;
  logic start_marker;
  logic in_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign start_marker = s_axis_tuser[0];
  assign accept = s_axis_tvalid && s_axis_tready;

  // The terminal build refuses a start marker inside a block, so the block
  // aborts and the marked beat waits for a free slot. Ready therefore
  // follows tvalid and the marker in the same cycle.
  if (TERMINAL) begin : g_term_ready
    assign s_axis_tready = in_block_q ? !(s_axis_tvalid && start_marker) : slot_open && ready_q;
  end else begin : g_link_ready
    assign s_axis_tready = ready_q;
  end

  // ===========================================================================
  // Block framing
  // ===========================================================================

  shape_t shape_q;
  logic [SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [TAG_W-1:0] tag_q;
  logic [BEAT_W-1:0] beat_q;
  logic [LINE_W-1:0] row_q;

  shape_t start_shape;
  shape_t shape;
  logic [BEAT_W-1:0] beat;
  logic [LINE_W-1:0] row;
  logic [SEQ_W-1:0] seq;
  logic row_end;
  logic block_end;

  assign blk_start = accept && start_marker;
  assign in_block_beat = accept && (in_block_q || start_marker);
  assign discard = accept && !in_block_q && !start_marker;
  assign blk_abort = in_block_q && (!accept || start_marker);

  assign start_shape = grid_shape(
      cfg_blk.row.code, cfg_blk.row.short_len, cfg_blk.col.code, cfg_blk.col.short_len
  );

  always_comb begin
    if (blk_start) begin
      shape = start_shape;
      beat  = '0;
      row   = '0;
      seq   = next_seq_q;
    end else begin
      shape = shape_q;
      beat  = beat_q;
      row   = row_q;
      seq   = seq_q;
    end
  end

  // A block holds at least 32 rows, so a start beat never ends one. The end
  // compare reads only the held frame, which keeps the input ports off the
  // event counters.
  assign row_end   = beat == shape.beats_m1;
  assign block_end = !start_marker && beat_q == shape_q.beats_m1 && row_q == shape_q.rows_m1;
  assign blk_done  = in_block_beat && block_end;
  assign done_seq  = seq;

  assign blk_seq   = next_seq_q;
  assign blk_tag   = s_axis_tuser[TAG_W:1];
  assign blk_req   = s_axis_tuser[USER_W-1:TAG_W+1];
  assign abort_seq = seq_q;
  assign abort_tag = tag_q;

  always_comb begin
    blk_cfg.row       = cfg_blk.row;
    blk_cfg.col       = cfg_blk.col;
    blk_cfg.patterns  = cfg_blk.patterns;
    blk_cfg.rule      = cfg_blk.rule;
    blk_cfg.comb_rule = cfg_blk.comb_rule;
    blk_cfg.hi        = cfg_blk.hi[HI_LINK-1:0];
    blk_cfg.cfg_index = cfg_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      shape_q    <= '0;
      seq_q      <= '0;
      next_seq_q <= '0;
      tag_q      <= '0;
      beat_q     <= '0;
      row_q      <= '0;
    end else begin
      in_block_q <= in_block_beat && !block_end;
      if (blk_start) begin
        shape_q    <= shape;
        seq_q      <= next_seq_q;
        next_seq_q <= next_seq_q + 1'b1;
        tag_q      <= blk_tag;
      end
      if (in_block_beat) begin
        beat_q <= row_end ? '0 : beat + 1'b1;
        row_q  <= row_end ? row + 1'b1 : row;
      end
    end
  end

  // ===========================================================================
  // Stage 1: capture
  // ===========================================================================

  logic                       capture_valid_q;
  logic                       capture_sol_q;
  logic                       capture_eol_q;
  logic [BEAT_W-1:0]          capture_beat_q;
  logic [ SEQ_W-1:0]          capture_seq_q;
  logic                       capture_row_empty_q;
  logic [SKIP_W-1:0]          capture_pos_skip_q;
  logic [ LANES-1:0][R_W-1:0] capture_data_q;
  logic                       row_empty;

  assign row_empty = row[LINE_W-1:SKIP_W] == '0 && row[SKIP_W-1:0] < shape.row_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= in_block_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (in_block_beat) begin
      capture_sol_q       <= beat == '0;
      capture_eol_q       <= row_end;
      capture_beat_q      <= beat;
      capture_seq_q       <= seq;
      capture_row_empty_q <= row_empty;
      capture_pos_skip_q  <= beat == '0 ? shape.pos_skip : '0;
      capture_data_q      <= s_axis_tdata;
    end
  end

  // ===========================================================================
  // Stage 2: empty-lane fill
  // ===========================================================================

  logic [LANES-1:0][R_W-1:0] filled;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (capture_row_empty_q || SKIP_W'(lane) < capture_pos_skip_q) begin
        filled[lane] = R_SHORT;
      end else if (capture_data_q[lane] == R_MIN_IN) begin
        filled[lane] = R_MIN;
      end else begin
        filled[lane] = capture_data_q[lane];
      end
    end
  end

  // A beat still in stage 1 when its block aborts is dropped here. E1 drops
  // the beat it is given in the abort cycle and those it already holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= capture_valid_q && !blk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_q) begin
      e1_sol  <= capture_sol_q;
      e1_eol  <= capture_eol_q;
      e1_beat <= capture_beat_q;
      e1_seq  <= capture_seq_q;
      e1_r    <= filled;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (TERMINAL) begin : g_term_checks
    a_marker_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_block_q && s_axis_tvalid && start_marker |-> !s_axis_tready && blk_abort);

    a_start_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) blk_start |-> slot_open);
  end else begin : g_link_checks
    a_ready_holds :
    assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |=> s_axis_tready);
  end

  a_abort_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) blk_abort |-> in_block_q);

  a_abort_kills_own_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_abort && capture_valid_q |-> capture_seq_q == abort_seq);

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(discard && in_block_beat) && !(blk_done && blk_abort));

  a_start_cfg_valid :
  assert property (@(posedge clk) disable iff (!rst_n) blk_start |-> code_n(
      cfg_blk.row.code
  ) <= N_MAX && code_n(
      cfg_blk.col.code
  ) <= N_MAX && int'(cfg_blk.row.short_len) < code_k(
      cfg_blk.row.code, cfg_blk.row.t_m1
  ) && int'(cfg_blk.col.short_len) < code_k(
      cfg_blk.col.code, cfg_blk.col.t_m1
  ));

  a_block_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_block_beat |-> block_end == (row_end && row == shape.rows_m1));

  a_frame_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_block_q |-> beat_q <= shape_q.beats_m1 && row_q <= shape_q.rows_m1);

  a_sol_at_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n) e1_valid && e1_sol |-> e1_beat == '0);

endmodule
