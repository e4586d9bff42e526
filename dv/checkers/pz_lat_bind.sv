// =============================================================================
// pz_lat_bind.sv : latency checkers on both tops
// =============================================================================

bind pz_out_release pz_lat_release_chk u_lat_release_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .now         (now),
    .blk_valid   (blk_valid),
    .blk_due     (blk_due),
    .beat_valid  (beat_valid),
    .beat_last   (beat_last),
    .buffer_valid(buffer_valid),
    .start       (start),
    .streaming   (state != REL_IDLE),
    .buffer_pop  (buffer_pop),
    .out_push    (out_push),
    .out_first   (out_first),
    .cut         (cut)
);
