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
