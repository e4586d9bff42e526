// =============================================================================
// pz_cover_bind.sv : cover checkers bound into the decoder units
// =============================================================================

bind pz_hi_engine pz_engine_cover #(
    .N_MAX(N_MAX)
) u_engine_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_req   (in_req),
    .out_valid(out_valid),
    .out_rsp  (out_rsp)
);

bind pz_lrp_sel pz_lrp_cover u_lrp_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_sol   (in_sol),
    .in_eol   (in_eol),
    .in_mag   (in_mag),
    .in_excl  (in_excl),
    .out_valid(out_valid),
    .out_lrp  (out_lrp)
);

bind pz_tp_dec pz_decode_cover u_decode_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_t_m1    (in_t_m1),
    .in_code    (in_code),
    .in_short   (in_short),
    .in_beats_m1(in_beats_m1),
    .in_patterns(in_patterns),
    .in_syn     (in_syn),
    .in_syn3    (in_syn3),
    .in_par     (in_par),
    .in_lrp     (in_lrp),
    .out_valid  (out_valid),
    .out_cand   (out_cand)
);

bind pz_in_fmt pz_input_cover #(
    .N_MAX(N_MAX)
) u_input_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tready(s_axis_tready),
    .cfg_blk      (cfg_blk),
    .blk_start    (blk_start),
    .blk_done     (blk_done),
    .blk_abort    (blk_abort)
);

bind pz_regs pz_config_cover #(
    .N_MAX(N_MAX)
) u_config_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .lat_act_cfg (lat_act_cfg),
    .lat_chk_cfg (lat_chk_cfg),
    .cfg_blk     (cfg_blk),
    .blk_start   (blk_start),
    .ev_blk_done (ev_blk_done),
    .ev_blk_abort(ev_blk_abort)
);

bind pz_out_stage pz_output_cover u_output_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .desc_valid   (desc_valid),
    .desc         (desc),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .overrun      (overrun)
);

bind pz_out_fifo pz_fifo_cover u_fifo_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .full (full),
    .pop  (pop)
);
