// =============================================================================
// pz_link_ran_chk.sv : run counts of the checkers in the link top
// =============================================================================

// The checker names below resolve upward from the link top, where this module
// is bound. A bind that matched no unit leaves its name unresolved, which stops
// the build, where Verilator would drop the bind without an error.
module pz_link_ran_chk
  import pz_pkg::*;
#(
    parameter int STAGES = HI_LINK
) ();

  // ===========================================================================
  // Checkers of each engine and transpose
  // ===========================================================================

  int unsigned engine_cover[STAGES];
  int unsigned lrp_cover   [STAGES];
  int unsigned lrp_sel_chk [STAGES];
  int unsigned decode_cover[STAGES];
  int unsigned tmem_chk    [STAGES-1];

  for (genvar k = 0; k < STAGES; k++) begin : g_stage_count
    assign engine_cover[k] = g_stage[k].u_engine.u_engine_cover.checked_cycles;
    assign lrp_cover[k]    = g_stage[k].u_engine.u_lrp_sel.u_lrp_cover.checked_cycles;
    assign lrp_sel_chk[k]  = g_stage[k].u_engine.u_lrp_sel.u_lrp_sel_chk.checked_cycles;
    assign decode_cover[k] = g_stage[k].u_engine.u_tp_dec.u_decode_cover.checked_cycles;
  end

  for (genvar k = 0; k < STAGES - 1; k++) begin : g_transpose_count
    assign tmem_chk[k] = g_transpose[k].u_tmem.u_tmem_chk.checked_cycles;
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic int idle(string name, int unsigned cycles);
    if (cycles == 0) $display("ERROR: %s checked no cycle out of reset", name);
    return int'(cycles == 0);
  endfunction

  // the number of checkers that ran no cycle, each named on an error line
  function automatic int missing();
    int    count;
    string stage;
    count = idle("pz_config_cover in u_regs", u_regs.u_config_cover.checked_cycles);
    count += idle("pz_input_cover in u_in_fmt", u_in_fmt.u_input_cover.checked_cycles);
    count += idle("pz_comb_cover in u_comb", u_comb.u_comb_cover.checked_cycles);
    count += idle("pz_comb_chk in u_comb", u_comb.u_comb_chk.checked_cycles);
    count += idle("pz_lat_seq_chk in u_iter_seq", u_iter_seq.u_lat_seq_chk.checked_cycles);
    count += idle("pz_output_cover in u_out_stage", u_out_stage.u_output_cover.checked_cycles);
    count += idle("pz_lat_release_chk in u_out_stage.u_release",
                  u_out_stage.u_release.u_lat_release_chk.checked_cycles);
    count += idle("pz_fifo_cover in u_out_stage.u_fifo",
                  u_out_stage.u_fifo.u_fifo_cover.checked_cycles);
    count += idle("pz_encoder_cover in u_enc", u_enc.u_encoder_cover.checked_cycles);
    count += idle("pz_lat_top_chk in the link top", u_lat_top_chk.checked_cycles);
    count += idle("pz_soft_cover in the link top", u_soft_cover.checked_cycles);
    for (int k = 0; k < STAGES; k++) begin
      stage = $sformatf("g_stage[%0d].u_engine", k);
      count += idle({"pz_engine_cover in ", stage}, engine_cover[k]);
      count += idle({"pz_lrp_cover in ", stage, ".u_lrp_sel"}, lrp_cover[k]);
      count += idle({"pz_lrp_sel_chk in ", stage, ".u_lrp_sel"}, lrp_sel_chk[k]);
      count += idle({"pz_decode_cover in ", stage, ".u_tp_dec"}, decode_cover[k]);
    end
    for (int k = 0; k < STAGES - 1; k++) begin
      count += idle($sformatf("pz_tmem_chk in g_transpose[%0d].u_tmem", k), tmem_chk[k]);
    end
    return count;
  endfunction

endmodule

bind pz_link_top pz_link_ran_chk #(
    .STAGES(STAGES)
) u_ran_chk ();
