// =============================================================================
// pz_term_top.sv : terminal build, one time-shared engine
// =============================================================================

module pz_term_top
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter  int N_MAX      = TERM_N_MAX,
    parameter  int TP_DEPTH   = term_tp_depth(N_MAX),
    parameter  int MACRO_BITS = 4096,
    parameter  int NB         = TERM_NB,
    localparam int SYM_W      = R_W + W_W + 1,
    localparam int L_TP       = tp_lat(N_MAX),
    localparam int L_OUT      = out_lat(N_MAX),
    localparam int RD_LAT     = tp_rd_lat(N_MAX),
    localparam int P_MAX      = TERM_P_MAX
) (
    input logic clk,
    input logic rst_n,

    // soft input
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [LANES*R_W-1:0] s_axis_tdata,
    input  logic [ S_USER_W-1:0] s_axis_tuser,

    // hard output
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [   LANES-1:0] m_axis_tdata,
    output logic                m_axis_tlast,
    output logic [M_USER_W-1:0] m_axis_tuser,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output logic irq
);

  localparam int BUILD_TERM = 2;

  // ===========================================================================
  // Time base
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + TIME_W'(1);
    end
  end

  // ===========================================================================
  // Registers and latency
  // ===========================================================================

  pz_cfg_t                     cfg_blk;
  logic      [CFG_INDEX_W-1:0] cfg_blk_index;
  pz_cfg_t                     lat_act_cfg;
  pz_cfg_t                     lat_chk_cfg;
  logic                        lat_chk_ok;
  logic                        lat_chk_ready;
  logic      [    TOTAL_W-1:0] lat_natural;
  logic                        blk_due_valid;
  logic      [     TIME_W-1:0] blk_due;
  logic                        cfg_wait;
  logic                        drained;

  logic                        blk_start;
  logic      [      SEQ_W-1:0] blk_seq;
  logic      [      TAG_W-1:0] blk_tag;
  comb_req_t                   blk_req;
  logic                        blk_done;
  logic      [      SEQ_W-1:0] done_seq;
  logic                        blk_abort;
  logic      [      SEQ_W-1:0] abort_seq;
  logic      [      TAG_W-1:0] abort_tag;
  logic                        discard;
  logic                        in_block_beat;
  logic                        out_overrun;
  logic                        out_fail;
  logic      [         NB-1:0] comb_held;
  logic                        comb_missed;
  logic                        comb_not_kept;
  logic                        comb_rel_valid;
  logic      [         NB-1:0] comb_rel_mask;
  logic                        et_term;
  logic                        et_bypass;

  // no encoder in this build
  // verilator lint_off UNUSEDSIGNAL
  pz_cfg_t                     unused_enc_cfg;
  // verilator lint_on UNUSEDSIGNAL

  pz_regs #(
      .N_MAX(N_MAX),
      .BUILD(BUILD_TERM),
      .NB   (NB)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .lat_natural   (lat_natural),
      .lat_act_cfg   (lat_act_cfg),
      .lat_chk_cfg   (lat_chk_cfg),
      .lat_chk_ok    (lat_chk_ok),
      .lat_chk_ready (lat_chk_ready),
      .cfg_blk       (cfg_blk),
      .cfg_blk_index (cfg_blk_index),
      .blk_start     (blk_start),
      .in_block_beat (in_block_beat),
      .cfg_wait      (cfg_wait),
      .drained       (drained),
      .enc_cfg_blk   (unused_enc_cfg),
      .enc_blk_start (1'b0),
      .ev_blk_done   (blk_done),
      .ev_blk_abort  (blk_abort),
      .ev_abort_tag  (abort_tag),
      .ev_discard    (discard),
      .ev_overrun    (out_overrun),
      .ev_fail       (out_fail),
      .enc_blk_done  (1'b0),
      .enc_error     (1'b0),
      .enc_discard   (1'b0),
      .comb_held     (comb_held),
      .ev_comb_missed(comb_missed),
      .ev_not_kept   (comb_not_kept),
      .comb_rel_valid(comb_rel_valid),
      .comb_rel_mask (comb_rel_mask),
      .ev_et_term    (et_term),
      .ev_et_bypass  (et_bypass),
      .irq           (irq)
  );

  pz_lat_ctrl #(
      .BUILD    (BUILD_TERM),
      .N_MAX    (N_MAX),
      .P_MAX    (P_MAX),
      .OUT_LAT_T(L_OUT)
  ) u_lat_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .act_cfg        (lat_act_cfg),
      .natural_latency(lat_natural),
      .chk_cfg        (lat_chk_cfg),
      .chk_ok         (lat_chk_ok),
      .chk_ready      (lat_chk_ready),
      .blk_cfg        (cfg_blk),
      .blk_start      (blk_start),
      .blk_due_valid  (blk_due_valid),
      .blk_due        (blk_due)
  );

  // ===========================================================================
  // Input formatter
  // ===========================================================================

  logic                           slot_open;
  logic                           fmt_valid;
  logic                           fmt_sol;
  logic                           fmt_eol;
  logic     [BEAT_W-1:0]          fmt_beat;
  logic     [ LANES-1:0][R_W-1:0] fmt_r;
  logic     [ SEQ_W-1:0]          fmt_seq;

  blk_cfg_t                       fmt_blk_cfg;

  pz_in_fmt #(
      .N_MAX   (N_MAX),
      .TERMINAL(1'b1)
  ) u_in_fmt (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .slot_open    (slot_open),
      .cfg_blk      (cfg_blk),
      .cfg_index    (cfg_blk_index),
      .blk_start    (blk_start),
      .blk_seq      (blk_seq),
      .blk_tag      (blk_tag),
      .blk_req      (blk_req),
      .blk_cfg      (fmt_blk_cfg),
      .blk_done     (blk_done),
      .done_seq     (done_seq),
      .blk_abort    (blk_abort),
      .abort_seq    (abort_seq),
      .abort_tag    (abort_tag),
      .discard      (discard),
      .in_block_beat(in_block_beat),
      .e1_valid     (fmt_valid),
      .e1_sol       (fmt_sol),
      .e1_eol       (fmt_eol),
      .e1_beat      (fmt_beat),
      .e1_r         (fmt_r),
      .e1_seq       (fmt_seq)
  );

  // ===========================================================================
  // Soft combining
  // ===========================================================================

  logic                                comb_valid;
  logic                                comb_sol;
  logic                                comb_eol;
  logic      [    BEAT_W-1:0]          comb_beat;
  logic      [     LANES-1:0][R_W-1:0] comb_r;
  logic      [     SEQ_W-1:0]          comb_seq;
  logic                                comb_abort;
  logic      [     SEQ_W-1:0]          comb_abort_seq;
  blk_comb_t                           comb_cur;

  logic                                comb_taken;
  logic      [COMB_IDX_W-1:0]          comb_index;
  logic                                chk_valid;
  logic                                chk_pass;
  logic                                chk_keep;
  logic                                chk_taken;
  logic      [COMB_IDX_W-1:0]          chk_index;
  logic                                rep_valid;
  logic                                rep_dropped;
  logic      [COMB_IDX_W-1:0]          rep_index;

  logic                                out_desc_valid;
  blk_desc_t                           out_desc;
  logic                                out_to_stage;
  logic                                eng_out_valid;
  eng_rsp_t                            eng_rsp;

  pz_comb #(
      .N_MAX     (N_MAX),
      .NB        (NB),
      .MACRO_BITS(MACRO_BITS)
  ) u_comb (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_start      (blk_start),
      .blk_seq        (blk_seq),
      .blk_req        (blk_req),
      .blk_cfg        (fmt_blk_cfg),
      .blk_done       (blk_done),
      .done_seq       (done_seq),
      .blk_abort      (blk_abort),
      .abort_seq      (abort_seq),
      .cur_comb       (comb_cur),
      .in_valid       (fmt_valid),
      .in_sol         (fmt_sol),
      .in_eol         (fmt_eol),
      .in_beat        (fmt_beat),
      .in_r           (fmt_r),
      .in_seq         (fmt_seq),
      .out_valid      (comb_valid),
      .out_sol        (comb_sol),
      .out_eol        (comb_eol),
      .out_beat       (comb_beat),
      .out_r          (comb_r),
      .out_seq        (comb_seq),
      .out_abort_valid(comb_abort),
      .out_abort_seq  (comb_abort_seq),
      .wr_valid       (eng_out_valid && out_to_stage),
      .wr_first       (out_desc_valid),
      .wr_desc        (out_desc),
      .wr_sol         (eng_rsp.sol),
      .wr_eol         (eng_rsp.eol),
      .wr_beat        (eng_rsp.beat),
      .wr_r           (eng_rsp.r),
      .wr_taken       (comb_taken),
      .wr_index       (comb_index),
      .chk_valid      (chk_valid),
      .chk_pass       (chk_pass),
      .chk_keep       (chk_keep),
      .chk_taken      (chk_taken),
      .chk_index      (chk_index),
      .rep_valid      (rep_valid),
      .rep_dropped    (rep_dropped),
      .rep_index      (rep_index),
      .rel_valid      (comb_rel_valid),
      .rel_mask       (comb_rel_mask),
      .held           (comb_held),
      .ev_missed      (comb_missed),
      .ev_not_kept    (comb_not_kept)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic                  seq_valid;
  logic                  seq_sol;
  logic                  seq_eol;
  logic     [BEAT_W-1:0] seq_beat;
  eng_ctx_t              seq_ctx;
  logic                  seq_from_fmt;

  logic                  tp_wr_sob;
  logic     [BEAT_W-1:0] tp_wr_bw_m1;
  logic     [BEAT_W-1:0] tp_wr_rb_m1;
  logic     [ SEQ_W-1:0] tp_wr_seq;
  logic                  tp_rd_start;
  logic     [TIME_W-1:0] tp_rd_w0;
  logic     [BEAT_W-1:0] tp_rd_bw_m1;
  logic     [BEAT_W-1:0] tp_rd_rb_m1;

  logic     [TIME_W-1:0] out_due;
  logic     [ITER_W-1:0] out_iters;
  logic                  out_released;
  logic                  out_idle;

  logic                  et_first;
  logic                  et_route;
  et_info_t              et_info;
  logic                  et_valid;
  logic                  et_pass;
  et_info_t              et_result;

  pz_term_seq #(
      .N_MAX (N_MAX),
      .RD_LAT(RD_LAT)
  ) u_term_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_seq      (blk_seq),
      .blk_tag      (blk_tag),
      .blk_cfg      (cfg_blk),
      .blk_cfg_index(cfg_blk_index),
      .blk_due_valid(blk_due_valid),
      .blk_due      (blk_due),
      .blk_done     (blk_done),
      .blk_done_comb(comb_cur),
      .blk_abort    (blk_abort),
      .abort_seq    (abort_seq),
      .eng_abort    (comb_abort),
      .eng_abort_seq(comb_abort_seq),
      .commit_wait  (cfg_wait),
      .out_idle     (out_idle),
      .slot_open    (slot_open),
      .drained      (drained),
      .eng_valid    (seq_valid),
      .eng_sol      (seq_sol),
      .eng_eol      (seq_eol),
      .eng_beat     (seq_beat),
      .eng_ctx      (seq_ctx),
      .eng_from_fmt (seq_from_fmt),
      .out_to_stage (out_to_stage),
      .tp_wr_sob    (tp_wr_sob),
      .tp_wr_bw_m1  (tp_wr_bw_m1),
      .tp_wr_rb_m1  (tp_wr_rb_m1),
      .tp_wr_seq    (tp_wr_seq),
      .tp_rd_start  (tp_rd_start),
      .tp_rd_w0     (tp_rd_w0),
      .tp_rd_bw_m1  (tp_rd_bw_m1),
      .tp_rd_rb_m1  (tp_rd_rb_m1),
      .desc_valid   (out_desc_valid),
      .desc         (out_desc),
      .desc_due     (out_due),
      .desc_iters   (out_iters),
      .out_released (out_released),
      .et_first     (et_first),
      .et_route     (et_route),
      .et_info      (et_info),
      .et_valid     (et_valid),
      .et_pass      (et_pass),
      .et_result    (et_result),
      .ev_et_term   (et_term),
      .ev_et_bypass (et_bypass)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic                             eng_in_valid;
  eng_req_t                         eng_req;

  logic                             tp_rd_valid;
  logic                             tp_rd_sol;
  logic                             tp_rd_eol;
  logic     [BEAT_W-1:0]            tp_rd_beat;
  logic     [ LANES-1:0][SYM_W-1:0] tp_rd_data;
  logic     [ LANES-1:0][SYM_W-1:0] tp_wr_data;

  // pass 0 from the combining store, later passes from the transpose
  always_comb begin
    eng_req.ctx = seq_ctx;
    if (seq_from_fmt) begin
      eng_in_valid = comb_valid;
      eng_req.sol  = comb_sol;
      eng_req.eol  = comb_eol;
      eng_req.beat = comb_beat;
      eng_req.r    = comb_r;
      eng_req.w    = '0;
      eng_req.d    = '0;
    end else begin
      eng_in_valid = tp_rd_valid;
      eng_req.sol  = seq_sol;
      eng_req.eol  = seq_eol;
      eng_req.beat = seq_beat;
      for (int lane = 0; lane < LANES; lane++) begin
        eng_req.r[lane] = tp_rd_data[lane][SYM_W-1:W_W+1];
        eng_req.w[lane] = tp_rd_data[lane][W_W:1];
        eng_req.d[lane] = tp_rd_data[lane][0];
      end
    end
  end

  pz_hi_engine #(
      .N_MAX(N_MAX),
      .req_t(eng_req_t),
      .rsp_t(eng_rsp_t)
  ) u_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (eng_in_valid),
      .in_req     (eng_req),
      .abort_valid(comb_abort),
      .abort_seq  (comb_abort_seq),
      .out_valid  (eng_out_valid),
      .out_rsp    (eng_rsp)
  );

  // ===========================================================================
  // Transpose memory
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pack
    assign tp_wr_data[lane] = {eng_rsp.r[lane], eng_rsp.w[lane], eng_rsp.d[lane]};
  end

  pz_tmem #(
      .N_MAX     (N_MAX),
      .SYM_W     (SYM_W),
      .DEPTH     (TP_DEPTH),
      .RD_LAT    (RD_LAT),
      .MACRO_BITS(MACRO_BITS)
  ) u_tmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (eng_out_valid && !out_to_stage),
      .wr_sob     (tp_wr_sob),
      .wr_bw_m1   (tp_wr_bw_m1),
      .wr_rb_m1   (tp_wr_rb_m1),
      .wr_seq     (tp_wr_seq),
      .wr_data    (tp_wr_data),
      .abort_valid(comb_abort),
      .abort_seq  (comb_abort_seq),
      .rd_start   (tp_rd_start),
      .rd_w0      (tp_rd_w0),
      .rd_bw_m1   (tp_rd_bw_m1),
      .rd_rb_m1   (tp_rd_rb_m1),
      .rd_valid   (tp_rd_valid),
      .rd_sol     (tp_rd_sol),
      .rd_eol     (tp_rd_eol),
      .rd_beat    (tp_rd_beat),
      .rd_data    (tp_rd_data)
  );

  // ===========================================================================
  // Early termination check
  // ===========================================================================

  // Column passes before the last one, results back to the sequencer. The
  // corrected-bit count is not used here.
  // verilator lint_off UNUSEDSIGNAL
  logic [CORR_W-1:0] et_corrected;
  // verilator lint_on UNUSEDSIGNAL

  pz_out_check #(
      .N_MAX (N_MAX),
      .rsp_t (eng_rsp_t),
      .info_t(et_info_t)
  ) u_et_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (eng_out_valid && et_route),
      .in_first        (et_first),
      .in_rsp          (eng_rsp),
      .in_shape        (out_shape(out_desc.cfg)),
      .in_info         (et_info),
      .result_valid    (et_valid),
      .result_pass     (et_pass),
      .result_corrected(et_corrected),
      .result_info     (et_result)
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================

  // Without soft output the stage ties its soft port to zero.
  // verilator lint_off UNUSEDSIGNAL
  logic [M_SOFT_W-1:0] unused_soft;
  // verilator lint_on UNUSEDSIGNAL

  pz_out_stage #(
      .SOFT       (1'b0),
      .N_MAX      (N_MAX),
      .rsp_t      (eng_rsp_t),
      .L_OUT      (L_OUT),
      .P_MAX      (P_MAX),
      .BEAT_DEPTH (term_out_beats(N_MAX)),
      .BLOCK_DEPTH(term_out_blocks(N_MAX)),
      .MACRO_BITS (MACRO_BITS)
  ) u_out_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (eng_out_valid && out_to_stage),
      .in_rsp       (eng_rsp),
      .desc_valid   (out_desc_valid),
      .desc         (out_desc),
      .due          (out_due),
      .desc_iters   (out_iters),
      .comb_taken   (comb_taken),
      .comb_index   (comb_index),
      .chk_valid    (chk_valid),
      .chk_pass     (chk_pass),
      .chk_keep     (chk_keep),
      .chk_taken    (chk_taken),
      .chk_index    (chk_index),
      .rep_valid    (rep_valid),
      .rep_dropped  (rep_dropped),
      .rep_index    (rep_index),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tsoft (unused_soft),
      .idle         (out_idle),
      .overrun      (out_overrun),
      .fail         (out_fail)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the combining store and the sequencer agree on pass 0 framing
  a_fmt_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_valid |-> seq_valid && seq_from_fmt && comb_sol == seq_sol && comb_eol == seq_eol
      && comb_beat == seq_beat && comb_seq == seq_ctx.seq);

  // transpose reads land exactly on the later passes' framing
  a_read_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_rd_valid |-> seq_valid && !seq_from_fmt && tp_rd_sol == seq_sol && tp_rd_eol == seq_eol
      && tp_rd_beat == seq_beat);

  // one engine input beat per cycle
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(comb_valid && tp_rd_valid));

  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid && !seq_from_fmt |-> tp_rd_valid);

  // the descriptor meets the last pass's first output beat
  a_desc_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> eng_out_valid && out_to_stage && eng_rsp.sol && eng_rsp.beat == '0
      && eng_rsp.seq == out_desc.seq);

  // the second check sees only column passes that go to the transpose
  a_et_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid && et_route |-> !out_to_stage);

  a_et_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      et_first |-> eng_out_valid && et_route && eng_rsp.sol && eng_rsp.beat == '0);

  a_write_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wr_sob |-> eng_out_valid && !out_to_stage && eng_rsp.sol && eng_rsp.beat == '0
      && eng_rsp.seq == tp_wr_seq);

  // every transpose write beat belongs to the block of the last write start
  logic             wr_open_q;
  logic [SEQ_W-1:0] wr_open_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q     <= 1'b0;
      wr_open_seq_q <= '0;
    end else if (tp_wr_sob) begin
      wr_open_q     <= 1'b1;
      wr_open_seq_q <= tp_wr_seq;
    end
  end

  a_write_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid && !out_to_stage |-> tp_wr_sob || wr_open_q && eng_rsp.seq == wr_open_seq_q);

  // the output stage drains when the last frame handed over is past its
  // release end and m_axis is empty
  a_out_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_idle == (out_released && !m_axis_tvalid));

  // The first edge in reset is where the flops take their reset values, so
  // ready is checked from the second.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_tready);

  // A block's frame waits in the release buffer from the output transpose
  // read to its due cycle, which the buffer is sized for.
  a_due_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> out_due - now >= TIME_W'(L_TP + L_OUT)
                         && out_due - now <= TIME_W'(L_TP + L_OUT + P_MAX));
`endif

endmodule
