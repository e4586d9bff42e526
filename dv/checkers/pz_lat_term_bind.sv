// =============================================================================
// pz_lat_term_bind.sv : latency checker of the terminal top
// =============================================================================

bind pz_term_top pz_lat_top_chk #(
    .BUILD    (2),
    .N_MAX    (N_MAX),
    .OUT_LAT_T(out_lat(N_MAX))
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

bind pz_term_seq pz_lat_pass_chk #(
    .N_MAX (N_MAX),
    .PASS_W(PASS_W)
) u_lat_pass_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .now       (now),
    .blk_start (blk_start),
    .blk_seq   (blk_seq),
    .blk_cfg   (blk_cfg),
    .blk_abort (eng_abort),
    .abort_seq (eng_abort_seq),
    .pass_valid(eng_go),
    .pass_index(eng_pass.pass),
    .pass_seq  (eng_pass.seq),
    .pass_last (eng_pass.last),
    .desc_valid(desc_valid),
    .desc_seq  (desc.seq)
);
