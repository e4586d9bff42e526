// =============================================================================
// pz_out_stage.sv : final check, output transpose, packing and release
// =============================================================================

module pz_out_stage
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter bit  SOFT        = 1'b1,
    parameter int  N_MAX       = LINK_N_MAX,
    parameter type rsp_t       = eng_rsp_t,
    parameter int  L_OUT       = out_lat(N_MAX),
    parameter int  P_MAX       = LINK_P_MAX,
    parameter int  BEAT_DEPTH  = L_OUT + P_MAX + 2 * LANES,
    parameter int  BLOCK_DEPTH = (tp_lat(N_MAX) + L_OUT + P_MAX) / LANES + 2,
    parameter int  FIFO_DEPTH  = 64,
    parameter int  MACRO_BITS  = 4096
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // E8 output beats
    input logic in_valid,
    input rsp_t in_rsp,

    // block descriptor, in the cycle of the block's first E8 beat
    input logic                   desc_valid,
    // verilator lint_off UNUSEDSIGNAL
    input blk_desc_t              desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [TIME_W-1:0] due,
    input logic      [ITER_W-1:0] desc_iters,

    // combining buffer taken for the block, with desc_valid
    input logic                  comb_taken,
    input logic [COMB_IDX_W-1:0] comb_index,

    // hard output
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [   LANES-1:0] m_axis_tdata,
    output logic                m_axis_tlast,
    output logic [M_USER_W-1:0] m_axis_tuser,
    output logic [M_SOFT_W-1:0] m_axis_tsoft,

    // final check result, one per block in order
    output logic                  chk_valid,
    output logic                  chk_pass,
    output logic                  chk_keep,
    output logic                  chk_taken,
    output logic [COMB_IDX_W-1:0] chk_index,

    // start of a kept block's frame in the release buffer
    output logic                  rep_valid,
    output logic                  rep_dropped,
    output logic [COMB_IDX_W-1:0] rep_index,

    // no block held, for drain detection
    output logic idle,

    // events
    output logic overrun,
    output logic fail
);

  // ===========================================================================
  // Types
  // ===========================================================================

  // The header queue holds the iterations above the status and tag, and
  // m_axis_tuser places them above the truncated bit.
  localparam int STATUS_TAG_W = $bits(status_t) + TAG_W;
  localparam int HEADER_W = STATUS_TAG_W + ITER_W;
  localparam int TRUNCATED_BIT = STATUS_TAG_W;
  localparam int TP_ADDR_W = $clog2(tp_depth(N_MAX));
  localparam int BEAT_HALVES = 2;

  typedef struct packed {
    logic [TIME_W-1:0]      due;
    logic [TAG_W-1:0]       tag;
    logic [ITER_W-1:0]      iters;
    logic [CFG_INDEX_W-1:0] cfg_index;
    blk_comb_t              comb;
    logic                   taken;
    logic [COMB_IDX_W-1:0]  index;
  } blk_info_t;

  out_shape_t shape;
  blk_info_t  info;

  assign shape = out_shape(desc.cfg);
  assign info = '{
          due: due,
          tag: desc.tag,
          iters: desc_iters,
          cfg_index: desc.cfg.cfg_index,
          comb: desc.comb,
          taken: comb_taken,
          index: comb_index
      };

  // ===========================================================================
  // Final check
  // ===========================================================================

  logic                   result_valid;
  logic                   result_pass;
  logic      [CORR_W-1:0] result_corrected;
  blk_info_t              result_info;
  status_t                result_status;

  pz_out_check #(
      .N_MAX (N_MAX),
      .rsp_t (rsp_t),
      .info_t(blk_info_t)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_first        (desc_valid),
      .in_rsp          (in_rsp),
      .in_shape        (shape),
      .in_info         (info),
      .result_valid    (result_valid),
      .result_pass     (result_pass),
      .result_corrected(result_corrected),
      .result_info     (result_info)
  );

  logic result_kept;

  assign result_kept = result_info.taken && !result_pass;

  assign result_status = '{
          cfg_index: result_info.cfg_index,
          kept_index: result_kept ? result_info.index : '0,
          kept: result_kept,
          comb: result_info.comb.outcome,
          corrected: result_corrected,
          pass: result_pass
      };

  assign chk_valid = result_valid;
  assign chk_pass = result_pass;
  assign chk_keep = result_info.comb.keep;
  assign chk_taken = result_info.taken;
  assign chk_index = result_info.index;

  // ===========================================================================
  // Output transpose
  // ===========================================================================

  logic [  TP_ADDR_W-1:0]                wr_base;
  logic                                  read_slot;
  logic                                  rd_issue;
  logic [     LANE_W-1:0]                rd_row;
  logic [BEAT_HALVES-1:0][TP_ADDR_W-1:0] rd_addr;
  logic                                  rd_valid;
  logic [      LANES-1:0]                rd_even;
  logic [      LANES-1:0]                rd_odd;
  logic [      LANES-1:0][   SOFT_W-1:0] rd_even_soft;
  logic [      LANES-1:0][   SOFT_W-1:0] rd_odd_soft;

  // The transpose is handed a quarter of the threshold, so that a bank of
  // 2,048 bits, as the link build has without soft output, sits on two 64x21
  // macros, which are smaller than its flops.
  pz_out_tp #(
      .N_MAX     (N_MAX),
      .SOFT      (SOFT),
      .MACRO_BITS(MACRO_BITS / 4)
  ) u_tp (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (in_valid),
      .wr_first    (desc_valid),
      .wr_eol      (in_rsp.eol),
      .wr_beat     (in_rsp.beat),
      .wr_data     (in_rsp.d),
      .wr_soft     (in_rsp.soft_value),
      .wr_base     (wr_base),
      .read_slot   (read_slot),
      .rd_issue    (rd_issue),
      .rd_row      (rd_row),
      .rd_addr     (rd_addr),
      .rd_valid    (rd_valid),
      .rd_even     (rd_even),
      .rd_odd      (rd_odd),
      .rd_even_soft(rd_even_soft),
      .rd_odd_soft (rd_odd_soft)
  );

  // ===========================================================================
  // Reader and packer
  // ===========================================================================

  logic                          word_valid;
  logic [ LANES-1:0]             word;
  logic [ LANES-1:0][SOFT_W-1:0] word_soft;
  logic [LANE_W-1:0]             word_lo;
  logic [LANE_W-1:0]             word_hi;
  logic                          word_first;
  logic                          word_last;
  logic                          beat_valid;
  logic [ LANES-1:0]             beat_data;
  logic [ LANES-1:0][SOFT_W-1:0] beat_soft;
  logic                          beat_first;
  logic                          beat_last;

  pz_out_reader #(
      .N_MAX(N_MAX),
      .SOFT (SOFT)
  ) u_reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .blk_valid   (desc_valid),
      .blk_base    (wr_base),
      .blk_shape   (shape),
      .read_slot   (read_slot),
      .rd_issue    (rd_issue),
      .rd_row      (rd_row),
      .rd_addr     (rd_addr),
      .rd_valid    (rd_valid),
      .rd_even     (rd_even),
      .rd_odd      (rd_odd),
      .rd_even_soft(rd_even_soft),
      .rd_odd_soft (rd_odd_soft),
      .word_valid  (word_valid),
      .word        (word),
      .word_soft   (word_soft),
      .word_lo     (word_lo),
      .word_hi     (word_hi),
      .word_first  (word_first),
      .word_last   (word_last)
  );

  pz_out_pack #(
      .SOFT(SOFT)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word      (word),
      .word_soft (word_soft),
      .word_lo   (word_lo),
      .word_hi   (word_hi),
      .word_first(word_first),
      .word_last (word_last),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .beat_soft (beat_soft),
      .beat_first(beat_first),
      .beat_last (beat_last)
  );

  // ===========================================================================
  // Release
  // ===========================================================================

  logic                            out_push;
  logic [   LANES-1:0]             out_data;
  logic [   LANES-1:0][SOFT_W-1:0] out_soft;
  logic                            out_first;
  logic                            out_last;
  logic                            out_mark_tail;
  logic                            out_full;
  logic                            out_pop;
  logic                            header_push;
  logic [HEADER_W-1:0]             header;
  logic                            released;

  pz_out_release #(
      .SOFT      (SOFT),
      .BEATS     (BEAT_DEPTH),
      .BLOCKS    (BLOCK_DEPTH),
      .MACRO_BITS(MACRO_BITS)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_valid    (result_valid),
      .blk_due      (result_info.due),
      .blk_status   (result_status),
      .blk_tag      (result_info.tag),
      .blk_iters    (result_info.iters),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_soft    (beat_soft),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .out_push     (out_push),
      .out_data     (out_data),
      .out_soft     (out_soft),
      .out_first    (out_first),
      .out_last     (out_last),
      .out_mark_tail(out_mark_tail),
      .header_push  (header_push),
      .header       (header),
      .out_full     (out_full),
      .out_pop      (out_pop),
      .released     (released),
      .rep_valid    (rep_valid),
      .rep_dropped  (rep_dropped),
      .rep_index    (rep_index),
      .overrun      (overrun),
      .fail         (fail)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  logic [   LANES-1:0][SOFT_W-1:0] head_soft;
  logic                            head_first;
  logic                            head_truncated;
  logic                            header_valid;
  logic [HEADER_W-1:0]             header_head;
  logic                            headers_full;

  pz_out_fifo #(
      .SOFT      (SOFT),
      .DEPTH     (FIFO_DEPTH),
      .MACRO_BITS(MACRO_BITS)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (out_push),
      .push_data     (out_data),
      .push_soft     (out_soft),
      .push_first    (out_first),
      .push_last     (out_last),
      .mark_tail     (out_mark_tail),
      .full          (out_full),
      .head_valid    (m_axis_tvalid),
      .head_data     (m_axis_tdata),
      .head_soft     (head_soft),
      .head_first    (head_first),
      .head_last     (m_axis_tlast),
      .head_truncated(head_truncated),
      .pop           (out_pop)
  );

  // Every frame in the FIFO has its status and tag here, so a frame of one
  // beat can follow another on every cycle.
  pz_fifo #(
      .WIDTH     (HEADER_W),
      .DEPTH     (FIFO_DEPTH),
      .MACRO_BITS(MACRO_BITS)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (header_push),
      .push_data (header),
      .full      (headers_full),
      .head_valid(header_valid),
      .head_data (header_head),
      .pop       (out_pop && head_first)
  );

  assign out_pop      = m_axis_tvalid && m_axis_tready;
  assign m_axis_tsoft = head_soft;
  assign m_axis_tuser = {
    head_first ? header_head[HEADER_W-1:STATUS_TAG_W] : '0,
    head_truncated,
    head_first ? header_head[STATUS_TAG_W-1:0] : '0
  };

  // ===========================================================================
  // Held blocks
  // ===========================================================================

  // A block is held from its first E8 beat through its release end, and its
  // frame is then held by the output FIFO alone.
  localparam int HELD_MAX = BLOCK_DEPTH + tp_lat(N_MAX) / LANES + 4;
  localparam int HELD_W = $clog2(HELD_MAX + 1);

  logic [HELD_W-1:0] held;
  logic              released_q;

  // The hold runs through the release end, the cycle after the last beat
  // leaves the release buffer, so a cut frame drains in the same cycle as a
  // frame sent to a ready sink.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= '0;
      released_q <= 1'b0;
    end else begin
      held       <= held + HELD_W'(desc_valid) - HELD_W'(released_q);
      released_q <= released;
    end
  end

  assign idle = held == '0 && !m_axis_tvalid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_desc_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> in_valid);

  // a block runs 1 to 8 iterations
  a_iters_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc_iters != '0 && desc_iters <= ITER_W'(8));

  // a buffer is taken only for a block that asked to be kept
  a_taken_with_keep :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && comb_taken |-> desc.comb.keep);

  a_chk_taken_with_keep :
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid && chk_taken |-> chk_keep);

  a_kept_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_status.kept == (chk_taken && !chk_pass)
          && (result_status.kept || result_status.kept_index == '0));

  // one header per frame held in the output FIFO
  a_headers_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) header_push |-> !headers_full);

  a_header_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && head_first |-> header_valid);

  // AXI4-Stream: a beat offered is held until taken
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
          && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tsoft
  ));

  if (!SOFT) begin : g_soft_off
    a_soft_off :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tsoft == '0);
  end

  a_truncated_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[TRUNCATED_BIT] |-> m_axis_tlast);

  a_user_zero_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !head_first |-> m_axis_tuser[STATUS_TAG_W-1:0] == '0
          && m_axis_tuser[M_USER_W-1:TRUNCATED_BIT+1] == '0);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> held != '0);

  a_release_end_held :
  assert property (@(posedge clk) disable iff (!rst_n) released_q |-> held != '0);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= HELD_MAX);

  // an uncongested block's first beat is valid exactly at its due cycle
  a_first_at_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push && out_first && !m_axis_tvalid |=> m_axis_tvalid && head_first);

endmodule
