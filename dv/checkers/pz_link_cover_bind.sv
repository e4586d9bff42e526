// =============================================================================
// pz_link_cover_bind.sv : cover checker bound into the encoder
// =============================================================================

bind pz_enc pz_encoder_cover u_encoder_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_info_tvalid(s_axis_info_tvalid),
    .s_axis_info_tready(s_axis_info_tready),
    .cfg_blk           (cfg_blk),
    .enc_blk_start     (enc_blk_start),
    .enc_error         (enc_error)
);
