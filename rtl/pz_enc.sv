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
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    code_t              row_code;
    code_t              col_code;
    logic [BIDX_W-1:0]  beats_m1;   // Br - 1
    logic [LANE_W-1:0]  lo_first;   // first information lane of a row's beat 0
    logic [LANE_W:0]    hi_last;    // lane after the information of a row's last beat
    logic [LANE_W-1:0]  info_row;   // first information grid row
    logic [ROW_W-1:0]   parity_row; // first column parity grid row
    logic [ROW_W-1:0]   last_row;   // 32*Bc - 1
  } shape_t;

  // Code lengths are multiples of 32, so the grid drops the whole beats of
  // shortening and the partial beat becomes the leading empty lanes.
  function automatic shape_t block_shape(code_cfg_t row_cfg, code_cfg_t col_cfg);
    shape_t result;
    logic [BIDX_W:0] row_beats;
    logic [ROW_W:0] rows;
    row_beats           = (BIDX_W + 1)'(1) << row_cfg.code;
    row_beats           = row_beats - (BIDX_W + 1)'(row_cfg.short_len[SHORT_W-1:LANE_W]) - 1'b1;
    rows                = (ROW_W + 1)'(1) << (LANE_W + int'(col_cfg.code));
    rows                = rows - ((ROW_W + 1)'(col_cfg.short_len[SHORT_W-1:LANE_W]) << LANE_W);
    result.row_code     = row_cfg.code;
    result.col_code     = col_cfg.code;
    result.beats_m1     = row_beats[BIDX_W-1:0];
    result.lo_first     = row_cfg.short_len[LANE_W-1:0];
    result.hi_last      = (LANE_W + 1)'(LANES - 1 - M_MIN) - (LANE_W + 1)'(row_cfg.code);
    result.info_row     = col_cfg.short_len[LANE_W-1:0];
    result.last_row     = ROW_W'(rows - 1'b1);
    result.parity_row   = result.last_row - ROW_W'(M_MIN) - ROW_W'(col_cfg.code);
    return result;
  endfunction

  // information positions of a line, k - s
  function automatic logic [FACTOR_W-1:0] info_len(code_cfg_t code_cfg);
    return FACTOR_W'(code_k(code_cfg.code)) - FACTOR_W'(code_cfg.short_len);
  endfunction

  // ===========================================================================
  // Information input
  // ===========================================================================

  logic                ready_q;
  logic [INFO_W-1:0]   left_q;   // information bits from the newest word of the open block on
  logic                fill_q;
  logic [COUNT_W-1:0]  count_q;
  logic                open;
  logic                space;
  logic                filling;
  logic                accept;
  logic                push;
  logic                push_sob;
  logic [ LANES-1:0]   push_data;
  logic [INFO_W-1:0]   left_next;
  shape_t              start_shape;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign open    = left_q > INFO_W'(LANES);
  assign space   = count_q < COUNT_W'(WORDS);
  assign filling = fill_q || (open && s_axis_info_tvalid && s_axis_info_tuser);

  always_comb begin
    if (!ready_q || fill_q) begin
      s_axis_info_tready = 1'b0;
    end else if (open) begin
      s_axis_info_tready = space && !s_axis_info_tuser;
    end else begin
      s_axis_info_tready = space || !s_axis_info_tuser;
    end
  end

  assign accept        = s_axis_info_tvalid && s_axis_info_tready;
  assign enc_blk_start = accept && s_axis_info_tuser;
  assign enc_discard   = accept && !s_axis_info_tuser && !open;
  assign enc_error     = filling && !fill_q;

  // A missing beat of a block cut short by a start-of-block becomes a zero word.
  assign push      = (accept && (s_axis_info_tuser || open)) || (filling && space);
  assign push_sob  = enc_blk_start;
  assign push_data = filling ? '0 : s_axis_info_tdata;

  assign start_shape = block_shape(cfg_blk.enc_row, cfg_blk.enc_col);

  always_comb begin
    left_next = left_q;
    if (enc_blk_start) begin
      left_next = info_len(cfg_blk.enc_row) * info_len(cfg_blk.enc_col);
    end else if (push) begin
      left_next = left_q - INFO_W'(LANES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
      fill_q <= 1'b0;
    end else begin
      left_q <= left_next;
      fill_q <= filling && left_next > INFO_W'(LANES);
    end
  end

  // ===========================================================================
  // Word buffer
  // ===========================================================================

  logic   [WORDS-1:0][LANES-1:0] word_q;
  logic   [WORDS-1:0]            word_sob_q;
  shape_t [WORDS-1:0]            word_shape_q;
  logic   [COUNT_W-1:0]          pop_count;
  logic   [COUNT_W-1:0]          count_after_pop;

  assign count_after_pop = count_q - pop_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + COUNT_W'(push);
    end
  end

  // entries after the pops, the index wrapped only where it is never used
  logic   [WORDS-1:0][LANES-1:0] kept_word;
  logic   [WORDS-1:0]            kept_sob;
  shape_t [WORDS-1:0]            kept_shape;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      kept_word[i]  = word_q[i];
      kept_sob[i]   = word_sob_q[i];
      kept_shape[i] = word_shape_q[i];
      for (int pops = 1; pops < 3; pops++) begin
        if (int'(pop_count) == pops && i + pops < WORDS) begin
          kept_word[i]  = word_q[(i+pops)%WORDS];
          kept_sob[i]   = word_sob_q[(i+pops)%WORDS];
          kept_shape[i] = word_shape_q[(i+pops)%WORDS];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WORDS; i++) begin
      if (push && COUNT_W'(i) == count_after_pop) begin
        word_q[i]       <= push_data;
        word_sob_q[i]   <= push_sob;
        word_shape_q[i] <= start_shape;
      end else begin
        word_q[i]       <= kept_word[i];
        word_sob_q[i]   <= kept_sob[i];
        word_shape_q[i] <= kept_shape[i];
      end
    end
  end

  // ===========================================================================
  // Grid sequencer
  // ===========================================================================

  logic                  active_q;
  shape_t                shape_q;
  logic [ ROW_W-1:0]     row_q;
  logic [BIDX_W-1:0]     beat_q;
  logic [LANE_W-1:0]     offset_q;
  logic [CREDIT_W-1:0]   credit_q;

  logic [       1:0]     kind;
  logic [LANE_W-1:0]     lo;
  logic [  LANE_W:0]     hi;
  logic [  LANE_W:0]     bit_end;
  logic                  row_last;
  logic                  block_last;
  logic                  info_last;
  logic                  bits_ready;
  logic                  issue;
  logic                  load;
  logic                  out_pop;

  always_comb begin
    if (row_q < ROW_W'(shape_q.info_row)) begin
      kind = KIND_ZERO;
    end else if (row_q < shape_q.parity_row) begin
      kind = KIND_INFO;
    end else if (row_q < shape_q.last_row) begin
      kind = KIND_CPAR;
    end else begin
      kind = KIND_COVR;
    end
  end

  assign row_last   = beat_q == shape_q.beats_m1;
  assign block_last = row_last && row_q == shape_q.last_row;
  assign info_last  = kind == KIND_INFO && row_last && row_q == shape_q.parity_row - 1'b1;
  assign lo         = beat_q == '0 ? shape_q.lo_first : '0;
  assign hi         = row_last ? shape_q.hi_last : (LANE_W + 1)'(LANES);
  assign bit_end    = (LANE_W + 1)'(offset_q) + hi - (LANE_W + 1)'(lo);

  // Two words always cover a beat. One word covers it when the beat ends
  // inside that word, which also holds for a block's last word.
  assign bits_ready = count_q >= COUNT_W'(2)
                      || (count_q == COUNT_W'(1) && bit_end <= (LANE_W + 1)'(LANES));

  assign issue = active_q && credit_q < CREDIT_W'(OUT_DEPTH)
                 && (kind != KIND_INFO || bits_ready);
  assign load  = count_q != '0 && word_sob_q[0] && (!active_q || (issue && block_last));

  always_comb begin
    pop_count = '0;
    if (issue && kind == KIND_INFO) begin
      if (info_last) begin
        pop_count = bit_end > (LANE_W + 1)'(LANES) ? COUNT_W'(2) : COUNT_W'(1);
      end else begin
        pop_count = bit_end >= (LANE_W + 1)'(LANES) ? COUNT_W'(1) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      shape_q  <= '0;
      row_q    <= '0;
      beat_q   <= '0;
      offset_q <= '0;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        shape_q  <= word_shape_q[0];
        row_q    <= '0;
        beat_q   <= '0;
      end else if (issue) begin
        active_q <= !block_last;
        beat_q   <= row_last ? '0 : beat_q + 1'b1;
        row_q    <= row_last ? row_q + 1'b1 : row_q;
      end
      if (issue && kind == KIND_INFO) begin
        offset_q <= info_last ? '0 : bit_end[LANE_W-1:0];
      end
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

  logic                  issue_valid_q;
  logic [       1:0]     issue_kind_q;
  logic [LANE_W-1:0]     issue_lo_q;
  logic [  LANE_W:0]     issue_hi_q;
  logic                  issue_row_first_q;
  logic                  issue_row_last_q;
  logic                  issue_col_first_q;
  logic [BIDX_W-1:0]     issue_beat_q;
  logic                  issue_sob_q;
  logic                  issue_eob_q;
  code_t                 issue_row_code_q;
  code_t                 issue_col_code_q;
  logic [       5:0]     issue_offset_q;
  logic [2*LANES-1:0]    issue_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_kind_q      <= kind;
      issue_lo_q        <= lo;
      issue_hi_q        <= hi;
      issue_row_first_q <= beat_q == '0;
      issue_row_last_q  <= row_last;
      issue_col_first_q <= row_q == ROW_W'(shape_q.info_row);
      issue_beat_q      <= beat_q;
      issue_sob_q       <= row_q == '0 && beat_q == '0;
      issue_eob_q       <= block_last;
      issue_row_code_q  <= shape_q.row_code;
      issue_col_code_q  <= shape_q.col_code;
      issue_offset_q    <= 6'(offset_q);
      issue_window_q    <= {word_q[1], word_q[0]};
    end
  end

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
      .in_kind     (issue_kind_q),
      .in_lo       (issue_lo_q),
      .in_hi       (issue_hi_q),
      .in_row_first(issue_row_first_q),
      .in_row_last (issue_row_last_q),
      .in_col_first(issue_col_first_q),
      .in_beat     (issue_beat_q),
      .in_sob      (issue_sob_q),
      .in_eob      (issue_eob_q),
      .in_row_code (issue_row_code_q),
      .in_col_code (issue_col_code_q),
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

  assign out_pop            = m_axis_code_tvalid && m_axis_code_tready;
  assign m_axis_code_tdata  = out_head[LANES-1:0];
  assign m_axis_code_tuser  = out_head[LANES];
  assign m_axis_code_tlast  = out_head[LANES+1];
  assign enc_blk_done       = out_pop && m_axis_code_tlast;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
`ifndef FORMAL
  a_info_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_info_tvalid && !s_axis_info_tready |=> s_axis_info_tvalid
      && $stable(s_axis_info_tdata) && $stable(s_axis_info_tuser));

  a_code_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid && !m_axis_code_tready |=> m_axis_code_tvalid
      && $stable(m_axis_code_tdata) && $stable(m_axis_code_tuser) && $stable(m_axis_code_tlast));

  a_quiet_in_reset :
  assert property (@(posedge clk) !ready_q |-> !s_axis_info_tready && !m_axis_code_tvalid);

  a_credit_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q <= CREDIT_W'(OUT_DEPTH) && !(path_valid && out_full));

  a_buffer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_count <= count_q);

  a_window_own_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && kind == KIND_INFO && bit_end > (LANE_W + 1)'(LANES) |-> !word_sob_q[1]);

  a_fill_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q |-> open);

  a_setting_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_blk_start |-> int'(cfg_blk.enc_row.code) < CODES && int'(cfg_blk.enc_col.code) < CODES
      && int'(cfg_blk.enc_row.short_len) < code_k(cfg_blk.enc_row.code)
      && int'(cfg_blk.enc_col.short_len) < code_k(cfg_blk.enc_col.code));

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
        ring_beats_q[ring_in_q] <= T_W'((int'(word_shape_q[0].beats_m1) + 1)
                                        * (int'(word_shape_q[0].last_row) + 1));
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
`endif
`endif

endmodule
