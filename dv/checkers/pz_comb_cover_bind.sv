// =============================================================================
// pz_comb_cover_bind.sv : combining cover checker bound to pz_comb
// =============================================================================

bind pz_comb pz_comb_cover #(
    .NB(NB)
) u_comb_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .blk_start  (blk_start),
    .blk_seq    (blk_seq),
    .blk_req    (blk_req),
    .blk_cfg    (blk_cfg),
    .blk_done   (blk_done),
    .done_seq   (done_seq),
    .blk_abort  (blk_abort),
    .abort_seq  (abort_seq),
    .cur_comb   (cur_comb),
    .wr_first   (wr_first),
    .wr_desc    (wr_desc),
    .wr_taken   (wr_taken),
    .wr_index   (wr_index),
    .chk_valid  (chk_valid),
    .chk_pass   (chk_pass),
    .chk_taken  (chk_taken),
    .chk_index  (chk_index),
    .rep_valid  (rep_valid),
    .rep_dropped(rep_dropped),
    .rep_index  (rep_index),
    .rel_valid  (rel_valid),
    .rel_mask   (rel_mask),
    .held       (held),
    .ev_missed  (ev_missed),
    .ev_not_kept(ev_not_kept)
);
