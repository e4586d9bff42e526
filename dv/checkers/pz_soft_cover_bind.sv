// =============================================================================
// pz_soft_cover_bind.sv : soft value checker bound to engine E8
// =============================================================================

// Only the last engine's soft value leaves the decoder, so the checker is
// bound once into the link top and reads that engine's reliability unit.
bind pz_link_top pz_soft_cover u_soft_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (eng_out_valid[STAGES-1]),
    .d         (eng_rsp[STAGES-1].d),
    .soft_value(eng_rsp[STAGES-1].soft_value),
    .codeword  (g_stage[STAGES-1].u_engine.u_rel.out_kind.codeword),
    .gamma_line(g_stage[STAGES-1].u_engine.u_rel.out_kind.gamma),
    .gap       (g_stage[STAGES-1].u_engine.u_rel.out_gap),
    .fixed     (g_stage[STAGES-1].u_engine.u_rel.out_fixed)
);
