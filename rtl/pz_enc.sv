// =============================================================================
// pz_enc.sv : systematic product encoder of the link build
// =============================================================================

module pz_enc
  import pz_pkg::*;
#(
    parameter  int N_MAX     = LINK_N_MAX,
    localparam int B_MAX     = b_max(N_MAX),
    localparam int CODES     = $clog2(B_MAX) + 1,
    localparam int BIDX_W    = B_MAX > 1 ? $clog2(B_MAX) : 1,
    localparam int ROW_W     = $clog2(LANES * B_MAX),
    localparam int INFO_W    = 2 * $clog2(N_MAX),
    localparam int WORDS     = 3,
    localparam int OUT_DEPTH = 8
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // information input
    input  logic             s_axis_info_tvalid,
    output logic             s_axis_info_tready,
    input  logic [LANES-1:0] s_axis_info_tdata,
    input  logic             s_axis_info_tuser,

    // code output
    output logic             m_axis_code_tvalid,
    input  logic             m_axis_code_tready,
    output logic [LANES-1:0] m_axis_code_tdata,
    output logic             m_axis_code_tuser,
    output logic             m_axis_code_tlast,

    // setting of a block starting this cycle
    // verilator lint_off UNUSEDSIGNAL
    input pz_cfg_t cfg_blk,
    // verilator lint_on UNUSEDSIGNAL

    // events
    output logic enc_blk_start,
    output logic enc_blk_done,
    output logic enc_error,
    output logic enc_discard
);

  // ===========================================================================
  // Block shape
  // ===========================================================================

  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_INFO = 2'd1;
  localparam logic [1:0] KIND_CPAR = 2'd2;
  localparam logic [1:0] KIND_COVR = 2'd3;

  localparam int FACTOR_W = INFO_W / 2;
  localparam int COUNT_W = $clog2(WORDS + 1);
  localparam int PTR_W = $clog2(WORDS);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic              row_t_m1;
    code_t             row_code;
    logic              col_t_m1;
    code_t             col_code;
    logic [BIDX_W-1:0] beats_m1;      // Br - 1
    logic [LANE_W-1:0] lo_first;      // first information lane of a row's beat 0
    logic [LANE_W:0]   hi_last;       // lane after the information of a row's last beat
    logic [LANE_W-1:0] info_row;      // first information grid row
    logic [ROW_W-1:0]  parity_row;    // first column parity grid row
    logic [ROW_W-1:0]  info_end_row;  // last information grid row
    logic [ROW_W-1:0]  last_row;      // 32*Bc - 1
  } shape_t;

  // BCH parity positions of a line, m for t = 1 and 2m for t = 2
  function automatic logic [LANE_W-1:0] parity_len(logic t_m1, code_t code);
    logic [LANE_W-1:0] m;
    m = LANE_W'(M_MIN) + LANE_W'(code);
    return t_m1 ? m << 1 : m;
  endfunction

  // Code lengths are multiples of 32, so the grid drops the whole beats of
  // shortening and the partial beat becomes the leading empty lanes.
  function automatic shape_t block_shape(code_cfg_t row_cfg, code_cfg_t col_cfg);
    shape_t result;
    logic [BIDX_W:0] row_beats;
    logic [ROW_W:0] rows;
    logic [LANE_W-1:0] row_parity;
    logic [LANE_W-1:0] col_parity;
    row_beats           = (BIDX_W + 1)'(1) << row_cfg.code;
    row_beats           = row_beats - (BIDX_W + 1)'(row_cfg.short_len[SHORT_W-1:LANE_W]) - 1'b1;
    rows                = (ROW_W + 1)'(1) << (LANE_W + int'(col_cfg.code));
    rows                = rows - ((ROW_W + 1)'(col_cfg.short_len[SHORT_W-1:LANE_W]) << LANE_W);
    row_parity          = parity_len(row_cfg.t_m1, row_cfg.code);
    col_parity          = parity_len(col_cfg.t_m1, col_cfg.code);
    result.row_t_m1     = row_cfg.t_m1;
    result.row_code     = row_cfg.code;
    result.col_t_m1     = col_cfg.t_m1;
    result.col_code     = col_cfg.code;
    result.beats_m1     = row_beats[BIDX_W-1:0];
    result.lo_first     = row_cfg.short_len[LANE_W-1:0];
    result.hi_last      = (LANE_W + 1)'(LANES - 1) - (LANE_W + 1)'(row_parity);
    result.info_row     = col_cfg.short_len[LANE_W-1:0];
    result.last_row     = ROW_W'(rows - 1'b1);
    result.parity_row   = ROW_W'(int'(result.last_row) - int'(col_parity));
    result.info_end_row = result.parity_row - 1'b1;
    return result;
  endfunction

  // information positions of a line, k - s
  function automatic logic [FACTOR_W-1:0] info_len(code_cfg_t code_cfg);
    return FACTOR_W'(code_k(code_cfg.code, code_cfg.t_m1) - int'(code_cfg.short_len));
  endfunction

  // a block of a by b information bits fits one word
  function automatic logic fits_one_word(logic [FACTOR_W-1:0] a, logic [FACTOR_W-1:0] b);
    logic fits;
    fits = 1'b0;
    for (int i = 1; i <= LANES; i++) begin
      if (int'(a) == i && int'(b) <= LANES / i) fits = 1'b1;
    end
    return fits;
  endfunction

  // ===========================================================================
  // Information input
  // ===========================================================================

  logic                  ready_q;
  logic   [  INFO_W-1:0] left_q;  // information bits from the newest word of the open block on
  logic                  open_q;
  logic                  fill_q;
  logic                  start_q;
  logic   [FACTOR_W-1:0] row_len_q;
  logic   [FACTOR_W-1:0] col_len_q;
  logic   [ COUNT_W-1:0] count_q;
  logic                  space;
  logic                  filling;
  logic                  accept;
  logic                  push;
  logic                  push_sob;
  logic   [   LANES-1:0] push_data;
  logic   [  INFO_W-1:0] left_now;
  logic   [  INFO_W-1:0] left_next;
  logic                  open_next;
  shape_t                start_shape;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign space   = count_q < COUNT_W'(WORDS);
  assign filling = fill_q || (open_q && s_axis_info_tvalid && s_axis_info_tuser);

  always_comb begin
    if (!ready_q || fill_q) begin
      s_axis_info_tready = 1'b0;
    end else if (open_q) begin
      s_axis_info_tready = space && !s_axis_info_tuser;
    end else begin
      s_axis_info_tready = space || !s_axis_info_tuser;
    end
  end

  assign accept        = s_axis_info_tvalid && s_axis_info_tready;
  assign enc_blk_start = accept && s_axis_info_tuser;
  assign enc_discard   = accept && !s_axis_info_tuser && !open_q;
  assign enc_error     = filling && !fill_q;

  // A missing beat of a block cut short by a start-of-block becomes a zero word.
  assign push          = (accept && (s_axis_info_tuser || open_q)) || (filling && space);
  assign push_sob      = enc_blk_start;
  assign push_data     = filling ? '0 : s_axis_info_tdata;

  assign start_shape   = block_shape(cfg_blk.enc_row, cfg_blk.enc_col);

  // The block's bit count is multiplied out in the cycle after its start, so
  // the product stays off the path from the setting. Only whether the block
  // outlasts its first word is needed at once.
  assign left_now      = start_q ? INFO_W'(row_len_q * col_len_q) : left_q;

  always_comb begin
    left_next = left_now;
    if (push) begin
      left_next = left_now - INFO_W'(LANES);
    end
  end

  // Both compares are made ahead of the push, which arrives late from tuser.
  logic first_open;
  logic open_kept;
  logic open_pushed;

  assign first_open  = !fits_one_word(info_len(cfg_blk.enc_row), info_len(cfg_blk.enc_col));
  assign open_kept   = left_now > INFO_W'(LANES);
  assign open_pushed = left_now > INFO_W'(2 * LANES);
  assign open_next   = enc_blk_start ? first_open : push ? open_pushed : open_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q    <= '0;
      open_q    <= 1'b0;
      fill_q    <= 1'b0;
      start_q   <= 1'b0;
      row_len_q <= '0;
      col_len_q <= '0;
    end else begin
      left_q  <= left_next;
      open_q  <= open_next;
      fill_q  <= filling && open_next;
      start_q <= enc_blk_start;
      if (enc_blk_start) begin
        row_len_q <= info_len(cfg_blk.enc_row);
        col_len_q <= info_len(cfg_blk.enc_col);
      end
    end
  end

  // ===========================================================================
  // Word buffer
  // ===========================================================================

  // A ring, so that a pop moves only the head index and the words stay put.
  logic   [  WORDS-1:0][LANES-1:0] word_q;
  logic   [  WORDS-1:0]            word_sob_q;
  shape_t [  WORDS-1:0]            word_shape_q;
  logic   [  PTR_W-1:0]            head_q;
  logic   [  PTR_W-1:0]            tail_q;
  logic   [  PTR_W-1:0]            head_next;
  logic   [COUNT_W-1:0]            pop_count;
  logic                            head_sob;
  logic                            second_sob;
  shape_t                          head_shape;
  logic   [2*LANES-1:0]            window;

  function automatic logic [PTR_W-1:0] ring_step(logic [PTR_W-1:0] index, int steps);
    int sum;
    sum = int'(index) + steps;
    return PTR_W'(sum >= WORDS ? sum - WORDS : sum);
  endfunction

  // The ring has three entries, so the head is selected by compare and
  // never reads past the end of the arrays.
  always_comb begin
    head_sob   = 1'b0;
    second_sob = 1'b0;
    head_shape = '0;
    window     = '0;
    for (int i = 0; i < WORDS; i++) begin
      if (head_q == PTR_W'(i)) begin
        head_sob   = word_sob_q[i];
        second_sob = word_sob_q[(i+1)%WORDS];
        head_shape = word_shape_q[i];
        window     = {word_q[(i+1)%WORDS], word_q[i]};
      end
    end
  end

  always_comb begin
    head_next = head_q;
    if (pop_count == COUNT_W'(1)) begin
      head_next = ring_step(head_q, 1);
    end else if (pop_count == COUNT_W'(2)) begin
      head_next = ring_step(head_q, 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      count_q <= count_q - pop_count + COUNT_W'(push);
      head_q  <= head_next;
      if (push) begin
        tail_q <= ring_step(tail_q, 1);
      end
    end
  end

  // The free entry at the tail is written in every cycle that the ring has
  // space, and a push only moves the tail past it. The write enable then
  // comes from registers alone, off the late path from the source's valid.
  always_ff @(posedge clk) begin
    for (int i = 0; i < WORDS; i++) begin
      if (space && tail_q == PTR_W'(i)) begin
        word_q[i]       <= push_data;
        word_sob_q[i]   <= push_sob;
        word_shape_q[i] <= start_shape;
      end
    end
  end

  // ===========================================================================
  // Grid sequencer
  // ===========================================================================

  // The beat to issue next is described by registers loaded one beat ahead,
  // so the issue decision sees only the bit span add and the buffer count.
  typedef struct packed {
    logic [1:0]        kind;
    logic              row_first;
    logic              row_last;
    logic              block_last;
    logic              info_last;
    logic              col_first;
    logic              sob;
    logic [LANE_W-1:0] lo;
    logic [LANE_W:0]   hi;
    logic [LANE_W:0]   span;
    logic              row_t_m1;
    code_t             row_code;
    logic              col_t_m1;
    code_t             col_code;
  } beat_t;

  function automatic beat_t beat_at(shape_t shape, logic [ROW_W-1:0] row, logic [BIDX_W-1:0] beat);
    beat_t result;
    if (int'(row) < int'(shape.info_row)) begin
      result.kind = KIND_ZERO;
    end else if (row < shape.parity_row) begin
      result.kind = KIND_INFO;
    end else if (row < shape.last_row) begin
      result.kind = KIND_CPAR;
    end else begin
      result.kind = KIND_COVR;
    end
    result.row_first  = beat == '0;
    result.row_last   = beat == shape.beats_m1;
    result.block_last = result.row_last && row == shape.last_row;
    result.info_last  = result.kind == KIND_INFO && result.row_last && row == shape.info_end_row;
    result.col_first  = int'(row) == int'(shape.info_row);
    result.sob        = row == '0 && beat == '0;
    result.lo         = result.row_first ? shape.lo_first : '0;
    result.hi         = result.row_last ? shape.hi_last : (LANE_W + 1)'(LANES);
    result.span       = result.hi - (LANE_W + 1)'(result.lo);
    result.row_t_m1   = shape.row_t_m1;
    result.row_code   = shape.row_code;
    result.col_t_m1   = shape.col_t_m1;
    result.col_code   = shape.col_code;
    return result;
  endfunction

  logic                  active_q;
  shape_t                shape_q;
  logic   [   ROW_W-1:0] row_q;
  logic   [  BIDX_W-1:0] beat_q;
  beat_t                 this_q;
  logic   [  LANE_W-1:0] offset_q;
  logic   [CREDIT_W-1:0] credit_q;

  logic   [   ROW_W-1:0] next_row;
  logic   [  BIDX_W-1:0] next_beat;
  beat_t                 next;
  beat_t                 first;
  logic   [    LANE_W:0] bit_end;
  logic                  bits_ready;
  logic                  issue;
  logic                  load;
  logic                  out_pop;

  assign next_row = this_q.row_last ? row_q + 1'b1 : row_q;
  assign next_beat = this_q.row_last ? '0 : beat_q + 1'b1;
  assign next = beat_at(shape_q, next_row, next_beat);
  assign first = beat_at(head_shape, '0, '0);
  assign bit_end = (LANE_W + 1)'(offset_q) + this_q.span;

  // Two words always cover a beat. One word covers it when the beat ends
  // inside that word, which also holds for a block's last word.
  assign bits_ready = count_q >= COUNT_W'(2)
                      || (count_q == COUNT_W'(1) && bit_end <= (LANE_W + 1)'(LANES));

  assign issue = active_q && credit_q < CREDIT_W'(OUT_DEPTH)
                 && (this_q.kind != KIND_INFO || bits_ready);
  assign load = count_q != '0 && head_sob && (!active_q || (issue && this_q.block_last));

  always_comb begin
    pop_count = '0;
    if (issue && this_q.kind == KIND_INFO) begin
      if (this_q.info_last) begin
        pop_count = bit_end > (LANE_W + 1)'(LANES) ? COUNT_W'(2) : COUNT_W'(1);
      end else begin
        pop_count = bit_end >= (LANE_W + 1)'(LANES) ? COUNT_W'(1) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      row_q    <= '0;
      beat_q   <= '0;
      this_q   <= '0;
      offset_q <= '0;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        row_q    <= '0;
        beat_q   <= '0;
        this_q   <= first;
      end else if (issue) begin
        active_q <= !this_q.block_last;
        row_q    <= next_row;
        beat_q   <= next_beat;
        this_q   <= next;
      end
      if (issue && this_q.kind == KIND_INFO) begin
        offset_q <= this_q.info_last ? '0 : bit_end[LANE_W-1:0];
      end
    end
  end

  // Past a block's last beat the shape only feeds beats that are never
  // issued, so it follows the buffer head without waiting for the issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_q <= '0;
    end else if (!active_q || this_q.block_last) begin
      shape_q <= head_shape;
    end
  end

  // beats issued and not yet taken by the sink
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CREDIT_W'(issue) - CREDIT_W'(out_pop);
    end
  end

  // ===========================================================================
  // Stage 1: issue register
  // ===========================================================================

  // The fields load every cycle and are read only with the valid bit.
  logic                issue_valid_q;
  beat_t               issue_beat_q;
  logic  [ BIDX_W-1:0] issue_index_q;
  logic  [        5:0] issue_offset_q;
  logic  [2*LANES-1:0] issue_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    issue_beat_q   <= this_q;
    issue_index_q  <= beat_q;
    issue_offset_q <= 6'(offset_q);
    issue_window_q <= window;
  end

  // the datapath needs neither the span nor the information end
  logic unused_ok;
  assign unused_ok = ^{issue_beat_q.span, issue_beat_q.info_last};

  // ===========================================================================
  // Parity datapath
  // ===========================================================================

  logic             path_valid;
  logic [LANES-1:0] path_data;
  logic             path_sob;
  logic             path_eob;

  pz_enc_path #(
      .N_MAX(N_MAX)
  ) u_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (issue_valid_q),
      .in_kind     (issue_beat_q.kind),
      .in_lo       (issue_beat_q.lo),
      .in_hi       (issue_beat_q.hi),
      .in_row_first(issue_beat_q.row_first),
      .in_row_last (issue_beat_q.row_last),
      .in_col_first(issue_beat_q.col_first),
      .in_beat     (issue_index_q),
      .in_sob      (issue_beat_q.sob),
      .in_eob      (issue_beat_q.block_last),
      .in_row_code (issue_beat_q.row_code),
      .in_row_t_m1 (issue_beat_q.row_t_m1),
      .in_col_code (issue_beat_q.col_code),
      .in_col_t_m1 (issue_beat_q.col_t_m1),
      .in_offset   (issue_offset_q),
      .in_window   (issue_window_q),
      .out_valid   (path_valid),
      .out_data    (path_data),
      .out_sob     (path_sob),
      .out_eob     (path_eob)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  localparam int OUT_W = LANES + 2;

  logic             out_full;
  logic [OUT_W-1:0] out_head;

  pz_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (path_valid),
      .push_data ({path_eob, path_sob, path_data}),
      .full      (out_full),
      .head_valid(m_axis_code_tvalid),
      .head_data (out_head),
      .pop       (out_pop)
  );

  assign out_pop           = m_axis_code_tvalid && m_axis_code_tready;
  assign m_axis_code_tdata = out_head[LANES-1:0];
  assign m_axis_code_tuser = out_head[LANES];
  assign m_axis_code_tlast = out_head[LANES+1];
  assign enc_blk_done      = out_pop && m_axis_code_tlast;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
`ifndef FORMAL
  a_info_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_info_tvalid && !s_axis_info_tready |=> s_axis_info_tvalid
      && $stable(
      s_axis_info_tdata
  ) && $stable(
      s_axis_info_tuser
  ));

  a_code_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid && !m_axis_code_tready |=> m_axis_code_tvalid
      && $stable(
      m_axis_code_tdata
  ) && $stable(
      m_axis_code_tuser
  ) && $stable(
      m_axis_code_tlast
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !ready_q |-> !s_axis_info_tready && !m_axis_code_tvalid);

  a_credit_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q <= CREDIT_W'(OUT_DEPTH) && !(path_valid && out_full));

  a_buffer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pop_count <= count_q);

  a_window_own_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && this_q.kind == KIND_INFO && bit_end > (LANE_W + 1)'(LANES)
      |-> !second_sob);

  a_fill_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q |-> open_q);

  a_open_from_count :
  assert property (@(posedge clk) disable iff (!rst_n) open_q == (left_now > INFO_W'(LANES)));

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(tail_q) == (int'(head_q) + int'(count_q)) % WORDS && head_q < PTR_W'(WORDS));

  a_beat_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !this_q.block_last |-> this_q == beat_at(
      shape_q, row_q, beat_q
  ));

  a_setting_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_blk_start |-> int'(cfg_blk.enc_row.code) < CODES && int'(cfg_blk.enc_col.code) < CODES
      && int'(cfg_blk.enc_row.short_len) < code_k(
      cfg_blk.enc_row.code, cfg_blk.enc_row.t_m1
  ) && int'(cfg_blk.enc_col.short_len) < code_k(
      cfg_blk.enc_col.code, cfg_blk.enc_col.t_m1
  ));

  // Output framing: every block is T beats, tuser on beat 0 and tlast on
  // beat T-1. Blocks leave in the order they were loaded, so a short ring
  // of their beat counts is enough.
  localparam int T_W = $clog2(LANES * B_MAX * B_MAX + 1);
  localparam int RING = 4;

  logic [RING-1:0][T_W-1:0] ring_beats_q;
  logic [     1:0]          ring_in_q;
  logic [     1:0]          ring_out_q;
  logic [ T_W-1:0]          out_beat_q;
  logic                     out_in_block_q;
  logic [ T_W-1:0]          out_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_beats_q   <= '0;
      ring_in_q      <= '0;
      ring_out_q     <= '0;
      out_beat_q     <= '0;
      out_in_block_q <= 1'b0;
    end else begin
      if (load) begin
        ring_beats_q[ring_in_q] <= T_W'((int'(head_shape.beats_m1) + 1)
                                        * (int'(head_shape.last_row) + 1));
        ring_in_q <= ring_in_q + 1'b1;
      end
      if (out_pop) begin
        out_beat_q     <= m_axis_code_tlast ? '0 : out_beat_q + 1'b1;
        out_in_block_q <= !m_axis_code_tlast;
        if (m_axis_code_tlast) begin
          ring_out_q <= ring_out_q + 1'b1;
        end
      end
    end
  end

  assign out_expected = ring_beats_q[ring_out_q];

  a_tuser_on_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop |-> m_axis_code_tuser == !out_in_block_q);

  a_tlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop |-> m_axis_code_tlast == (out_beat_q == out_expected - 1'b1));

  // Grid order at the datapath: every issued beat is the next beat of its
  // block, walked with the shape that the block's first beat was issued with.
  logic   [ ROW_W-1:0] grid_row_q;
  logic   [BIDX_W-1:0] grid_beat_q;
  shape_t              grid_shape_q;
  shape_t              issued_shape_q;
  shape_t              grid_shape;

  assign grid_shape = grid_row_q == '0 && grid_beat_q == '0 ? issued_shape_q : grid_shape_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_row_q  <= '0;
      grid_beat_q <= '0;
    end else if (issue_valid_q) begin
      grid_beat_q <= issue_beat_q.row_last ? '0 : grid_beat_q + 1'b1;
      grid_row_q  <= issue_beat_q.block_last ? '0
                   : issue_beat_q.row_last ? grid_row_q + 1'b1 : grid_row_q;
    end
  end

  always_ff @(posedge clk) begin
    issued_shape_q <= shape_q;
    if (issue_valid_q) begin
      grid_shape_q <= grid_shape;
    end
  end

  a_grid_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_q |-> issue_beat_q == beat_at(
      grid_shape, grid_row_q, grid_beat_q
  ) && issue_index_q == grid_beat_q);
`endif
`endif

endmodule
