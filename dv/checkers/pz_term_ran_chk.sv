// =============================================================================
// pz_term_ran_chk.sv : run counts of the checkers in the terminal top
// =============================================================================

// The checker names below resolve upward from the terminal top, where this
// module is bound. A bind that matched no unit leaves its name unresolved, which
// stops the build, where Verilator would drop the bind without an error.
module pz_term_ran_chk ();

  function automatic int idle(string name, int unsigned cycles);
    if (cycles == 0) $display("ERROR: %s checked no cycle out of reset", name);
    return int'(cycles == 0);
  endfunction

  // the number of checkers that ran no cycle, each named on an error line
  function automatic int missing();
    int count;
    count = idle("pz_config_cover in u_regs", u_regs.u_config_cover.checked_cycles);
    count += idle("pz_input_cover in u_in_fmt", u_in_fmt.u_input_cover.checked_cycles);
    count += idle("pz_comb_cover in u_comb", u_comb.u_comb_cover.checked_cycles);
    count += idle("pz_comb_chk in u_comb", u_comb.u_comb_chk.checked_cycles);
    count += idle("pz_lat_pass_chk in u_term_seq", u_term_seq.u_lat_pass_chk.checked_cycles);
    count += idle("pz_engine_cover in u_engine", u_engine.u_engine_cover.checked_cycles);
    count += idle("pz_lrp_cover in u_engine.u_lrp_sel",
                  u_engine.u_lrp_sel.u_lrp_cover.checked_cycles);
    count += idle("pz_lrp_sel_chk in u_engine.u_lrp_sel",
                  u_engine.u_lrp_sel.u_lrp_sel_chk.checked_cycles);
    count += idle("pz_decode_cover in u_engine.u_tp_dec",
                  u_engine.u_tp_dec.u_decode_cover.checked_cycles);
    count += idle("pz_tmem_chk in u_tmem", u_tmem.u_tmem_chk.checked_cycles);
    count += idle("pz_output_cover in u_out_stage", u_out_stage.u_output_cover.checked_cycles);
    count += idle("pz_lat_release_chk in u_out_stage.u_release",
                  u_out_stage.u_release.u_lat_release_chk.checked_cycles);
    count += idle("pz_fifo_cover in u_out_stage.u_fifo",
                  u_out_stage.u_fifo.u_fifo_cover.checked_cycles);
    count += idle("pz_lat_top_chk in the terminal top", u_lat_top_chk.checked_cycles);
    return count;
  endfunction

endmodule

bind pz_term_top pz_term_ran_chk u_ran_chk ();
