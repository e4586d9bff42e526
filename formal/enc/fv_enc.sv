// =============================================================================
// fv_enc.sv : encoder issues each block's grid rows in order
// =============================================================================

module fv_enc
  import pz_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             s_axis_info_tvalid,
    input logic [LANES-1:0] s_axis_info_tdata,
    input logic             s_axis_info_tuser,
    input logic             m_axis_code_tready,
    input code_cfg_t        enc_row,
    input code_cfg_t        enc_col
);

  // ===========================================================================
  // Grid of a 32 by 32 block
  // ===========================================================================

  localparam int ROWS = 32;
  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_INFO = 2'd1;
  localparam logic [1:0] KIND_CPAR = 2'd2;
  localparam logic [1:0] KIND_COVR = 2'd3;

  // The encoder's block shape and beat description at N_MAX = 32, in the
  // field order of the encoder, so that the exposed registers read as these.
  typedef struct packed {
    logic       row_t_m1;
    logic [1:0] row_code;
    logic       col_t_m1;
    logic [1:0] col_code;
    logic       beats_m1;
    logic [4:0] lo_first;
    logic [5:0] hi_last;
    logic [4:0] info_row;
    logic [4:0] parity_row;
    logic [4:0] info_end_row;
    logic [4:0] last_row;
  } shape_t;

  typedef struct packed {
    logic [1:0] kind;
    logic       row_first;
    logic       row_last;
    logic       block_last;
    logic       info_last;
    logic       col_first;
    logic       sob;
    logic [4:0] lo;
    logic [5:0] hi;
    logic [5:0] span;
    logic       row_t_m1;
    logic [1:0] row_code;
    logic       col_t_m1;
    logic [1:0] col_code;
  } beat_t;

  // k of (32,26) or (32,21)
  function automatic int k_of(logic t_m1);
    return code_k(CODE_32, t_m1);
  endfunction

  // a shape that some setting of size 0 gives (Penzance-TPC specification,
  // sections 3, 14.1 and 17.1)
  function automatic logic shape_valid(shape_t shape);
    int row_k;
    int col_k;
    row_k = k_of(shape.row_t_m1);
    col_k = k_of(shape.col_t_m1);
    return shape.row_code == 2'd0 && shape.col_code == 2'd0 && shape.beats_m1 == 1'b0
           && int'(shape.lo_first) < row_k && int'(shape.hi_last) == row_k
           && int'(shape.info_row) < col_k && int'(shape.parity_row) == col_k
           && int'(shape.info_end_row) == col_k - 1 && int'(shape.last_row) == ROWS - 1;
  endfunction

  // row r of a block of that shape, one beat per row
  function automatic beat_t grid_row(shape_t shape, logic [4:0] row);
    beat_t result;
    int    row_k;
    int    col_k;
    row_k = k_of(shape.row_t_m1);
    col_k = k_of(shape.col_t_m1);
    if (row < shape.info_row) begin
      result.kind = KIND_ZERO;
    end else if (int'(row) < col_k) begin
      result.kind = KIND_INFO;
    end else if (int'(row) < ROWS - 1) begin
      result.kind = KIND_CPAR;
    end else begin
      result.kind = KIND_COVR;
    end
    result.row_first  = 1'b1;
    result.row_last   = 1'b1;
    result.block_last = int'(row) == ROWS - 1;
    result.info_last  = int'(row) == col_k - 1 && row >= shape.info_row;
    result.col_first  = row == shape.info_row;
    result.sob        = row == '0;
    result.lo         = shape.lo_first;
    result.hi         = 6'(row_k);
    result.span       = 6'(row_k) - 6'(shape.lo_first);
    result.row_t_m1   = shape.row_t_m1;
    result.row_code   = 2'd0;
    result.col_t_m1   = shape.col_t_m1;
    result.col_code   = 2'd0;
    return result;
  endfunction

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  pz_cfg_t          cfg_blk;
  logic             s_axis_info_tready;
  logic             m_axis_code_tvalid;
  logic [LANES-1:0] m_axis_code_tdata;
  logic             m_axis_code_tuser;
  logic             m_axis_code_tlast;
  logic             enc_blk_start;
  logic             enc_blk_done;
  logic             enc_error;
  logic             enc_discard;

  always_comb begin
    cfg_blk         = '0;
    cfg_blk.enc_row = enc_row;
    cfg_blk.enc_col = enc_col;
  end

  // exposed by the proof script
  logic                 path_valid;
  logic [          1:0] path_kind;
  logic [          4:0] path_lo;
  logic [          5:0] path_hi;
  logic                 path_row_first;
  logic                 path_row_last;
  logic                 path_col_first;
  logic                 path_beat;
  logic                 path_sob;
  logic                 path_eob;
  logic [          1:0] path_row_code;
  logic                 path_row_t_m1;
  logic [          1:0] path_col_code;
  logic                 path_col_t_m1;
  logic [          5:0] path_offset;
  logic                 active;
  logic [          4:0] row;
  logic                 beat;
  beat_t                this_beat;
  shape_t               shape;
  shape_t [        2:0] word_shape;
  logic   [        2:0] word_sob;
  logic   [        1:0] head;
  logic   [        2:0] count;
  logic   [        1:0] tail;
  logic                 load;

  pz_enc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
`ifdef FORMAL
      .u_path_in_valid    (path_valid),
      .u_path_in_kind     (path_kind),
      .u_path_in_lo       (path_lo),
      .u_path_in_hi       (path_hi),
      .u_path_in_row_first(path_row_first),
      .u_path_in_row_last (path_row_last),
      .u_path_in_col_first(path_col_first),
      .u_path_in_beat     (path_beat),
      .u_path_in_sob      (path_sob),
      .u_path_in_eob      (path_eob),
      .u_path_in_row_code (path_row_code),
      .u_path_in_row_t_m1 (path_row_t_m1),
      .u_path_in_col_code (path_col_code),
      .u_path_in_col_t_m1 (path_col_t_m1),
      .u_path_in_offset   (path_offset),
      .active_q           (active),
      .row_q              (row),
      .beat_q             (beat),
      .this_q             (this_beat),
      .shape_q            (shape),
      .word_shape_q       (word_shape),
      .word_sob_q         (word_sob),
      .head_q             (head),
      .count_q            (count),
      .tail_q             (tail),
      .load               (load),
`endif
      .s_axis_info_tvalid(s_axis_info_tvalid),
      .s_axis_info_tready(s_axis_info_tready),
      .s_axis_info_tdata (s_axis_info_tdata),
      .s_axis_info_tuser (s_axis_info_tuser),
      .m_axis_code_tvalid(m_axis_code_tvalid),
      .m_axis_code_tready(m_axis_code_tready),
      .m_axis_code_tdata (m_axis_code_tdata),
      .m_axis_code_tuser (m_axis_code_tuser),
      .m_axis_code_tlast (m_axis_code_tlast),
      .cfg_blk           (cfg_blk),
      .enc_blk_start     (enc_blk_start),
      .enc_blk_done      (enc_blk_done),
      .enc_error         (enc_error),
      .enc_discard       (enc_discard)
  );

  // ===========================================================================
  // Rows reaching the parity datapath
  // ===========================================================================

  // A block's shape is taken from the sequencer when its first row is issued,
  // and every later row of the block must follow it.
  logic   [4:0] path_row_q;
  shape_t       issued_shape_q;
  shape_t       block_shape_q;
  shape_t       block_shape;
  beat_t        expected;
  logic         grid_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_row_q <= '0;
    end else if (path_valid) begin
      path_row_q <= path_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    issued_shape_q <= shape;
    block_shape_q  <= block_shape;
  end

  assign block_shape = path_valid && path_sob ? issued_shape_q : block_shape_q;

  // The lane range counts only in information rows.
  assign expected  = grid_row(block_shape, path_row_q);
  assign grid_beat = path_kind == expected.kind && path_sob == expected.sob
                     && path_eob == expected.block_last && path_col_first == expected.col_first
                     && path_row_first && path_row_last && !path_beat
                     && path_row_code == 2'd0 && path_col_code == 2'd0
                     && path_row_t_m1 == expected.row_t_m1 && path_col_t_m1 == expected.col_t_m1
                     && (path_kind != KIND_INFO
                         || (path_lo == expected.lo && path_hi == expected.hi
                             && int'(path_offset) < LANES));

  // ===========================================================================
  // Settings of the blocks
  // ===========================================================================

  // The setting offered at each start is kept beside the buffer entry that
  // holds the block's marked word, and beside the block being walked, so
  // that its shape can be checked against it.
  code_cfg_t [2:0] entry_row_q;
  code_cfg_t [2:0] entry_col_q;
  code_cfg_t       walk_row_q;
  code_cfg_t       walk_col_q;
  code_cfg_t       head_row;
  code_cfg_t       head_col;

  always_comb begin
    head_row = entry_row_q[0];
    head_col = entry_col_q[0];
    for (int i = 1; i < 3; i++) begin
      if (int'(head) == i) begin
        head_row = entry_row_q[i];
        head_col = entry_col_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      if (enc_blk_start && int'(tail) == i) begin
        entry_row_q[i] <= enc_row;
        entry_col_q[i] <= enc_col;
      end
    end
    if (load) begin
      walk_row_q <= head_row;
      walk_col_q <= head_col;
    end
  end

  // shape fields that the shortenings set at N_MAX = 32
  function automatic logic shape_of(shape_t shape, code_cfg_t row_cfg, code_cfg_t col_cfg);
    return shape.lo_first == row_cfg.short_len[LANE_W-1:0]
           && shape.info_row == col_cfg.short_len[LANE_W-1:0]
           && shape.row_t_m1 == row_cfg.t_m1 && shape.col_t_m1 == col_cfg.t_m1;
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic             init = 1'b1;
  logic             held_q;
  logic [LANES-1:0] held_data_q;
  logic             held_user_q;

  always_ff @(posedge clk) begin
    init        <= 1'b0;
    held_q      <= rst_n && s_axis_info_tvalid && !s_axis_info_tready;
    held_data_q <= s_axis_info_tdata;
    held_user_q <= s_axis_info_tuser;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (enc_row.code == CODE_32 && enc_col.code == CODE_32);
    assume (int'(enc_row.short_len) < k_of(enc_row.t_m1));
    assume (int'(enc_col.short_len) < k_of(enc_col.t_m1));
    if (held_q && rst_n) begin
      assume (s_axis_info_tvalid);
      assume (s_axis_info_tdata == held_data_q);
      assume (s_axis_info_tuser == held_user_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  f_grid_beat :
  assert property (@(posedge clk) !rst_n || !path_valid || grid_beat);

  // invariants of the sequencer that make the proof inductive
  // The shapes of marked words held in the buffer, and of the block being
  // walked, come from a setting. Other entries are left unreset.
  logic shapes_valid;

  always_comb begin
    shapes_valid = !active || this_beat.block_last
                   || (shape_valid(shape) && shape_of(shape, walk_row_q, walk_col_q));
    for (int i = 0; i < 3; i++) begin
      if ((i - int'(head) + 3) % 3 < int'(count) && word_sob[i]
          && !(shape_valid(word_shape[i]) && shape_of(word_shape[i], entry_row_q[i], entry_col_q[i])))
      begin
        shapes_valid = 1'b0;
      end
    end
  end

  f_shapes_valid :
  assert property (@(posedge clk) !rst_n || shapes_valid);

  f_ring :
  assert property (@(posedge clk)
      !rst_n || (int'(head) < 3 && int'(count) <= 3 && int'(tail) == (int'(head) + int'(count)) % 3));

  f_next_row :
  assert property (@(posedge clk) !rst_n || !active || row == path_row_q + 5'(path_valid));

  f_idle_between_blocks :
  assert property (@(posedge clk) !rst_n || active || path_row_q + 5'(path_valid) == '0);

  f_beat_ahead :
  assert property (@(posedge clk)
      !rst_n || !active || (!beat && this_beat == grid_row(row == '0 ? shape : block_shape, row)));

  f_shape_held :
  assert property (@(posedge clk)
      !rst_n || !active || row == '0 || this_beat.block_last || shape == block_shape);

endmodule
