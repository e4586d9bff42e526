// =============================================================================
// fv_lat_comb.sv : combining store read lead of every beat
// =============================================================================

module fv_lat_comb
  import pz_pkg::*;
#(
    parameter int N_MAX = 32,
    parameter int NB    = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                blk_start,
    input logic                                blk_done,
    input logic                                blk_abort,
    input comb_req_t                           blk_req,
    input blk_cfg_t                            blk_cfg,
    input logic       [LANES-1:0][   R_W-1:0]  in_r,
    input logic                                wr_valid,
    input blk_desc_t                           wr_desc,
    input logic       [LANES-1:0][   R_W-1:0]  wr_r,
    input logic                                chk_valid,
    input logic                                chk_pass,
    input logic                                chk_keep,
    input logic                                chk_taken,
    input logic       [COMB_IDX_W-1:0]         chk_index,
    input logic                                rep_valid,
    input logic                                rep_dropped,
    input logic       [COMB_IDX_W-1:0]         rep_index,
    input logic                                rel_valid,
    input logic       [NB-1:0]                 rel_mask
);

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int AGE_W = $clog2(T_BLOCK + 1);

  // ===========================================================================
  // Formatter events and beats
  // ===========================================================================

  // The formatter closes a block with blk_done on its T-th beat, or with an
  // abort in any earlier cycle. A start-of-block inside a block aborts it in
  // the same cycle. A beat accepted at t reaches pz_comb at t + L_FMT unless
  // its block aborts at t + 1.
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

  logic             accepted;
  logic [SEQ_W-1:0] accepted_seq;
  logic             capture_valid;
  logic [SEQ_W-1:0] capture_seq;
  logic             in_valid;
  logic [SEQ_W-1:0] in_seq;

  assign accepted     = blk_start || (open && !blk_abort);
  assign accepted_seq = blk_start ? next_seq : open_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_seq   <= '0;
      in_valid      <= 1'b0;
      in_seq        <= '0;
    end else begin
      capture_valid <= accepted;
      capture_seq   <= accepted_seq;
      in_valid      <= capture_valid && !blk_abort;
      in_seq        <= capture_seq;
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================

  // Blocks of T one-beat lines, each line in its own cycle, with gaps free
  // between blocks.
  logic [AGE_W-1:0] wr_age;
  logic             wr_first;

  assign wr_first = wr_valid && wr_age == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_age <= '0;
    end else if (wr_valid) begin
      wr_age <= wr_age == AGE_W'(T_BLOCK - 1) ? '0 : wr_age + 1'b1;
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  blk_comb_t                          cur_comb;
  logic                               out_valid;
  logic                               out_sol;
  logic                               out_eol;
  logic      [BEAT_W-1:0]             out_beat;
  logic      [ LANES-1:0][R_W-1:0]    out_r;
  logic      [ SEQ_W-1:0]             out_seq;
  logic                               out_abort_valid;
  logic      [ SEQ_W-1:0]             out_abort_seq;
  logic                               wr_taken;
  logic      [COMB_IDX_W-1:0]         wr_index;
  logic      [NB-1:0]                 held;
  logic                               ev_missed;
  logic                               ev_not_kept;

  // elaborated at N_MAX and NB by the proof script
  pz_comb u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_start      (blk_start),
      .blk_seq        (next_seq),
      .blk_req        (blk_req),
      .blk_cfg        (blk_cfg),
      .blk_done       (blk_done),
      .done_seq       (open_seq),
      .blk_abort      (blk_abort),
      .abort_seq      (open_seq),
      .cur_comb       (cur_comb),
      .in_valid       (in_valid),
      .in_sol         (1'b1),
      .in_eol         (1'b1),
      .in_beat        ('0),
      .in_r           (in_r),
      .in_seq         (in_seq),
      .out_valid      (out_valid),
      .out_sol        (out_sol),
      .out_eol        (out_eol),
      .out_beat       (out_beat),
      .out_r          (out_r),
      .out_seq        (out_seq),
      .out_abort_valid(out_abort_valid),
      .out_abort_seq  (out_abort_seq),
      .wr_valid       (wr_valid),
      .wr_first       (wr_first),
      .wr_desc        (wr_desc),
      .wr_sol         (1'b1),
      .wr_eol         (1'b1),
      .wr_beat        ('0),
      .wr_r           (wr_r),
      .wr_taken       (wr_taken),
      .wr_index       (wr_index),
      .chk_valid      (chk_valid),
      .chk_pass       (chk_pass),
      .chk_keep       (chk_keep),
      .chk_taken      (chk_taken),
      .chk_index      (chk_index),
      .rep_valid      (rep_valid),
      .rep_dropped    (rep_dropped),
      .rep_index      (rep_index),
      .rel_valid      (rel_valid),
      .rel_mask       (rel_mask),
      .held           (held),
      .ev_missed      (ev_missed),
      .ev_not_kept    (ev_not_kept)
  );

  // ===========================================================================
  // Expected outputs
  // ===========================================================================

  // Every beat and every abort leaves exactly L_COMB cycles after it came in.
  logic [L_COMB-1:0]            delay_valid;
  logic [L_COMB-1:0][SEQ_W-1:0] delay_seq;
  logic [L_COMB-1:0]            delay_abort;
  logic [L_COMB-1:0][SEQ_W-1:0] delay_abort_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid     <= '0;
      delay_seq       <= '0;
      delay_abort     <= '0;
      delay_abort_seq <= '0;
    end else begin
      delay_valid     <= {delay_valid[L_COMB-2:0], in_valid};
      delay_seq       <= {delay_seq[L_COMB-2:0], in_seq};
      delay_abort     <= {delay_abort[L_COMB-2:0], blk_abort};
      delay_abort_seq <= {delay_abort_seq[L_COMB-2:0], open_seq};
    end
  end

  logic beat_ok;
  logic abort_ok;

  assign beat_ok = out_valid == delay_valid[L_COMB-1]
      && (!out_valid || (out_sol && out_eol && out_beat == '0
                         && out_seq == delay_seq[L_COMB-1]));
  assign abort_ok = out_abort_valid == delay_abort[L_COMB-1]
      && (!out_abort_valid || out_abort_seq == delay_abort_seq[L_COMB-1]);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  logic cfg_ok;
  logic desc_ok;

  assign cfg_ok = blk_cfg.row.code == CODE_32 && blk_cfg.col.code == CODE_32
      && blk_cfg.row.short_len <= SHORT_W'(code_k(CODE_32, blk_cfg.row.t_m1) - 1)
      && blk_cfg.col.short_len <= SHORT_W'(code_k(CODE_32, blk_cfg.col.t_m1) - 1);
  assign desc_ok = wr_desc.cfg.row.code == CODE_32 && wr_desc.cfg.col.code == CODE_32
      && wr_desc.cfg.row.short_len <= SHORT_W'(code_k(CODE_32, wr_desc.cfg.row.t_m1) - 1)
      && wr_desc.cfg.col.short_len <= SHORT_W'(code_k(CODE_32, wr_desc.cfg.col.t_m1) - 1);

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(blk_start || blk_done || blk_abort || wr_valid));
    assume (input_ok);
    assume (!blk_start || cfg_ok);
    assume (!wr_first || desc_ok);
  end

  f_beat_lead :
  assert property (@(posedge clk) !rst_n || beat_ok);

  f_abort_lead :
  assert property (@(posedge clk) !rst_n || abort_ok);

  c_beat :
  cover property (@(posedge clk) rst_n && out_valid);

endmodule
