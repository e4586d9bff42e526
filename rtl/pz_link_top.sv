// =============================================================================
// pz_link_top.sv : link build, encoder and eight chained engines
// =============================================================================

module pz_link_top
  import pz_pkg::*;
#(
    parameter  int N_MAX      = LINK_N_MAX,
    parameter  int TP_DEPTH   = link_tp_depth(N_MAX),
    parameter  int MACRO_BITS = 4096,
    parameter  int NB         = LINK_NB,
    localparam int STAGES     = HI_LINK,
    localparam int SYM_W      = R_W + W_W,
    localparam int L_LINK     = link_latency(N_MAX),
    localparam int L_TP       = tp_lat(N_MAX),
    localparam int L_OUT      = out_lat(N_MAX),
    localparam int RD_LAT     = tp_rd_lat(N_MAX),
    localparam int P_MAX      = LINK_P_MAX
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
    output logic [M_SOFT_W-1:0] m_axis_tsoft,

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

    output logic irq,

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
    output logic             m_axis_code_tlast
);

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

  logic                        enc_blk_start;
  logic                        enc_blk_done;
  logic                        enc_error;
  logic                        enc_discard;

  pz_cfg_t                     cfg_blk;
  logic      [CFG_INDEX_W-1:0] cfg_blk_index;
  pz_cfg_t                     lat_act_cfg;
  pz_cfg_t                     lat_chk_cfg;
  logic                        lat_chk_ok;
  logic                        lat_chk_ready;

  // The link build never waits for drain, and its due cycle is valid in the
  // block start cycle.
  // verilator lint_off UNUSEDSIGNAL
  logic                        cfg_wait;
  logic                        blk_due_valid;
  logic                        out_idle;
  // verilator lint_on UNUSEDSIGNAL
  pz_cfg_t                     enc_cfg_blk;
  logic      [    TOTAL_W-1:0] lat_natural;
  logic      [     TIME_W-1:0] blk_due;

  logic                        blk_start;
  logic      [      SEQ_W-1:0] blk_seq;
  logic      [      TAG_W-1:0] blk_tag;
  comb_req_t                   blk_req;
  blk_cfg_t                    blk_cfg;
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

  pz_regs #(
      .N_MAX(N_MAX),
      .BUILD(1),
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
      .drained       (1'b0),
      .enc_cfg_blk   (enc_cfg_blk),
      .enc_blk_start (enc_blk_start),
      .ev_blk_done   (blk_done),
      .ev_blk_abort  (blk_abort),
      .ev_abort_tag  (abort_tag),
      .ev_discard    (discard),
      .ev_overrun    (out_overrun),
      .ev_fail       (out_fail),
      .enc_blk_done  (enc_blk_done),
      .enc_error     (enc_error),
      .enc_discard   (enc_discard),
      .comb_held     (comb_held),
      .ev_comb_missed(comb_missed),
      .ev_not_kept   (comb_not_kept),
      .ev_et_term    (1'b0),
      .ev_et_bypass  (1'b0),
      .comb_rel_valid(comb_rel_valid),
      .comb_rel_mask (comb_rel_mask),
      .irq           (irq)
  );

  pz_lat_ctrl #(
      .BUILD(1),
      .N_MAX(N_MAX),
      .P_MAX(P_MAX)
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

  logic                       fmt_valid;
  logic                       fmt_sol;
  logic                       fmt_eol;
  logic [BEAT_W-1:0]          fmt_beat;
  logic [ LANES-1:0][R_W-1:0] fmt_r;
  logic [ SEQ_W-1:0]          fmt_seq;

  pz_in_fmt #(
      .N_MAX(N_MAX)
  ) u_in_fmt (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .slot_open    (1'b0),
      .cfg_blk      (cfg_blk),
      .cfg_index    (cfg_blk_index),
      .blk_start    (blk_start),
      .blk_seq      (blk_seq),
      .blk_tag      (blk_tag),
      .blk_req      (blk_req),
      .blk_cfg      (blk_cfg),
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
  logic      [    STAGES-1:0]          eng_out_valid;
  eng_rsp_t  [    STAGES-1:0]          eng_rsp;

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
      .blk_cfg        (blk_cfg),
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
      .wr_valid       (eng_out_valid[STAGES-1]),
      .wr_first       (out_desc_valid),
      .wr_desc        (out_desc),
      .wr_sol         (eng_rsp[STAGES-1].sol),
      .wr_eol         (eng_rsp[STAGES-1].eol),
      .wr_beat        (eng_rsp[STAGES-1].beat),
      .wr_r           (eng_rsp[STAGES-1].r),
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

  logic     [STAGES-1:0]             seq_valid;
  logic     [STAGES-1:0]             seq_sol;
  logic     [STAGES-1:0]             seq_eol;
  logic     [STAGES-1:0][BEAT_W-1:0] seq_beat;
  eng_ctx_t [STAGES-1:0]             seq_ctx;

  logic     [STAGES-2:0]             tp_wr_sob;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_wr_bw_m1;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_wr_rb_m1;
  logic     [STAGES-2:0][ SEQ_W-1:0] tp_wr_seq;
  logic     [STAGES-2:0]             tp_rd_start;
  logic     [STAGES-2:0][TIME_W-1:0] tp_rd_w0;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_rd_bw_m1;
  logic     [STAGES-2:0][BEAT_W-1:0] tp_rd_rb_m1;

  logic     [TIME_W-1:0]             out_due;

  pz_iter_seq #(
      .N_MAX     (N_MAX),
      .RD_LAT    (RD_LAT),
      .P_MAX     (P_MAX),
      .MACRO_BITS(MACRO_BITS)
  ) u_iter_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_start_seq(blk_seq),
      .blk_start_tag(blk_tag),
      .blk_start_cfg(blk_cfg),
      .blk_start_due(blk_due),
      .blk_done     (blk_done),
      .blk_done_seq (done_seq),
      .blk_done_comb(comb_cur),
      .blk_abort    (blk_abort),
      .blk_abort_seq(abort_seq),
      .e1_abort     (comb_abort),
      .e1_abort_seq (comb_abort_seq),
      .eng_valid    (seq_valid),
      .eng_sol      (seq_sol),
      .eng_eol      (seq_eol),
      .eng_beat     (seq_beat),
      .eng_ctx      (seq_ctx),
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
      .desc_due     (out_due)
  );

  // ===========================================================================
  // Engine chain
  // ===========================================================================

  logic     [STAGES-1:0]                        eng_in_valid;
  eng_req_t [STAGES-1:0]                        eng_req;

  logic     [STAGES-2:0]                        tp_rd_valid;
  logic     [STAGES-2:0]                        tp_rd_sol;
  logic     [STAGES-2:0]                        tp_rd_eol;
  logic     [STAGES-2:0][BEAT_W-1:0]            tp_rd_beat;
  logic     [STAGES-2:0][ LANES-1:0][SYM_W-1:0] tp_rd_data;
  logic     [STAGES-2:0][ LANES-1:0][SYM_W-1:0] tp_wr_data;

  // first stage, fed by the combining store
  always_comb begin
    eng_in_valid[0] = comb_valid;
    eng_req[0].sol  = comb_sol;
    eng_req[0].eol  = comb_eol;
    eng_req[0].beat = comb_beat;
    eng_req[0].ctx  = seq_ctx[0];
    eng_req[0].r    = comb_r;
    eng_req[0].w    = '0;
    eng_req[0].d    = '0;

    // no early termination in the link build
    eng_req[0].ctx.bypass = 1'b0;
  end

  // later stages, fed by the transposes
  for (genvar k = 1; k < STAGES; k++) begin : g_feed
    always_comb begin
      eng_in_valid[k] = tp_rd_valid[k-1];
      eng_req[k].sol  = seq_sol[k];
      eng_req[k].eol  = seq_eol[k];
      eng_req[k].beat = seq_beat[k];
      eng_req[k].ctx  = seq_ctx[k];
      eng_req[k].d    = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        eng_req[k].r[lane] = tp_rd_data[k-1][lane][SYM_W-1:W_W];
        eng_req[k].w[lane] = tp_rd_data[k-1][lane][W_W-1:0];
      end
      eng_req[k].ctx.bypass = 1'b0;
    end
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    logic             stage_abort;
    logic [SEQ_W-1:0] stage_abort_seq;

    // only E1 can hold a block that aborts
    assign stage_abort     = (k == 0) ? comb_abort : 1'b0;
    assign stage_abort_seq = comb_abort_seq;

    pz_hi_engine #(
        .N_MAX(N_MAX),
        .req_t(eng_req_t),
        .rsp_t(eng_rsp_t)
    ) u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (eng_in_valid[k]),
        .in_req     (eng_req[k]),
        .abort_valid(stage_abort),
        .abort_seq  (stage_abort_seq),
        .out_valid  (eng_out_valid[k]),
        .out_rsp    (eng_rsp[k])
    );
  end

  for (genvar k = 0; k < STAGES - 1; k++) begin : g_transpose
    logic stage_abort;

    assign stage_abort = (k == 0) ? comb_abort : 1'b0;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_pack
      assign tp_wr_data[k][lane] = {eng_rsp[k].r[lane], eng_rsp[k].w[lane]};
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
        .wr_valid   (eng_out_valid[k]),
        .wr_sob     (tp_wr_sob[k]),
        .wr_bw_m1   (tp_wr_bw_m1[k]),
        .wr_rb_m1   (tp_wr_rb_m1[k]),
        .wr_seq     (tp_wr_seq[k]),
        .wr_data    (tp_wr_data[k]),
        .abort_valid(stage_abort),
        .abort_seq  (comb_abort_seq),
        .rd_start   (tp_rd_start[k]),
        .rd_w0      (tp_rd_w0[k]),
        .rd_bw_m1   (tp_rd_bw_m1[k]),
        .rd_rb_m1   (tp_rd_rb_m1[k]),
        .rd_valid   (tp_rd_valid[k]),
        .rd_sol     (tp_rd_sol[k]),
        .rd_eol     (tp_rd_eol[k]),
        .rd_beat    (tp_rd_beat[k]),
        .rd_data    (tp_rd_data[k])
    );
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  pz_out_stage #(
      .N_MAX     (N_MAX),
      .rsp_t     (eng_rsp_t),
      .L_OUT     (L_OUT),
      .P_MAX     (P_MAX),
      .MACRO_BITS(MACRO_BITS)
  ) u_out_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (eng_out_valid[STAGES-1]),
      .in_rsp       (eng_rsp[STAGES-1]),
      .desc_valid   (out_desc_valid),
      .desc         (out_desc),
      .due          (out_due),
      .desc_iters   (ITER_W'(LINK_ITER)),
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
      .m_axis_tsoft (m_axis_tsoft),
      .idle         (out_idle),
      .overrun      (out_overrun),
      .fail         (out_fail)
  );

  // ===========================================================================
  // Encoder
  // ===========================================================================

  pz_enc #(
      .N_MAX(N_MAX)
  ) u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_info_tvalid(s_axis_info_tvalid),
      .s_axis_info_tready(s_axis_info_tready),
      .s_axis_info_tdata (s_axis_info_tdata),
      .s_axis_info_tuser (s_axis_info_tuser),
      .m_axis_code_tvalid(m_axis_code_tvalid),
      .m_axis_code_tready(m_axis_code_tready),
      .m_axis_code_tdata (m_axis_code_tdata),
      .m_axis_code_tuser (m_axis_code_tuser),
      .m_axis_code_tlast (m_axis_code_tlast),
      .cfg_blk           (enc_cfg_blk),
      .enc_blk_start     (enc_blk_start),
      .enc_blk_done      (enc_blk_done),
      .enc_error         (enc_error),
      .enc_discard       (enc_discard)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the combining store and the sequencer agree on E1's framing, except for
  // the beat that E1 drops in an abort cycle
  a_e1_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(comb_abort && comb_seq == comb_abort_seq) |->
      comb_valid == seq_valid[0]
      && (!comb_valid || (comb_sol == seq_sol[0] && comb_eol == seq_eol[0]
                          && comb_beat == seq_beat[0] && comb_seq == seq_ctx[0].seq)));

  // every transpose read lines up with the sequencer's framing
  for (genvar k = 1; k < STAGES; k++) begin : g_check_feed
    a_feed_framing :
    assert property (@(posedge clk) disable iff (!rst_n)
        tp_rd_valid[k-1] == seq_valid[k]
        && (!tp_rd_valid[k-1] || (tp_rd_sol[k-1] == seq_sol[k] && tp_rd_eol[k-1] == seq_eol[k]
                                 && tp_rd_beat[k-1] == seq_beat[k])));
  end

  a_tready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_axis_tready);

  // A block's frame waits in the release buffer from the output transpose
  // read to its due cycle, which the buffer is sized for.
  a_due_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_desc_valid |-> out_due - now >= TIME_W'(L_TP + L_OUT)
                         && out_due - now <= TIME_W'(L_TP + L_OUT + P_MAX));
`endif

  // ===========================================================================
  // Size checks
  // ===========================================================================

  if (L_LINK + P_MAX >= (1 << TOTAL_W)) begin : g_total_check
    $error("pz_link_top: L_LINK + P_MAX must fit the TOTAL field");
  end

  // a transpose word is read before the slot counter returns to it
  if (2 * TP_DEPTH <= L_TP - RD_LAT + t_max(N_MAX) - 5 * b_max(N_MAX) + 3) begin : g_depth_check
    $error("pz_link_top: TP_DEPTH too small for the transpose delay");
  end

endmodule
