// =============================================================================
// pz_lat_link_bind.sv : latency checkers of the link top
// =============================================================================

bind pz_link_top pz_lat_top_chk #(
    .BUILD(1),
    .N_MAX(N_MAX)
) u_lat_top_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .now      (now),
    .blk_start(blk_start),
    .cfg      (cfg_blk),
    .blk_done (blk_done),
    .blk_abort(blk_abort),
    .due_valid(blk_due_valid),
    .due      (blk_due),
    .rel_start(u_out_stage.u_release.start),
    .rel_push (u_out_stage.u_release.out_push),
    .rel_first(u_out_stage.u_release.out_first),
    .rel_cut  (u_out_stage.u_release.cut)
);

bind pz_iter_seq pz_lat_seq_chk #(
    .N_MAX (N_MAX),
    .STAGES(STAGES)
) u_lat_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .now          (now),
    .blk_start    (blk_start),
    .blk_start_seq(blk_start_seq),
    .blk_start_tag(blk_start_tag),
    .blk_start_cfg(blk_start_cfg),
    .blk_start_due(blk_start_due),
    .blk_done     (blk_done),
    .blk_abort    (blk_abort),
    .eng_valid    (eng_valid),
    .eng_ctx      (eng_ctx),
    .desc_valid   (desc_valid),
    .desc         (desc),
    .desc_due     (desc_due)
);
