// =============================================================================
// pz_encoder_cover.sv : gaps and start markers inside encoder blocks
// =============================================================================

module pz_encoder_cover
  import pz_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    s_axis_info_tvalid,
    input logic    s_axis_info_tready,
    input pz_cfg_t cfg_blk,
    input logic    enc_blk_start,
    input logic    enc_error
);

  function automatic int info_beats(pz_cfg_t cfg);
    int rows;
    int columns;
    rows    = code_k(cfg.enc_col.code, cfg.enc_col.t_m1) - int'(cfg.enc_col.short_len);
    columns = code_k(cfg.enc_row.code, cfg.enc_row.t_m1) - int'(cfg.enc_row.short_len);
    return (rows * columns + LANES - 1) / LANES;
  endfunction

  // ===========================================================================
  // Open block
  // ===========================================================================

  int beats;
  int taken;

  initial begin
    beats = 0;
    taken = 0;
  end

  always @(posedge clk) begin
    if (!rst_n || enc_error) begin
      beats = 0;
      taken = 0;
    end else begin
      if (enc_blk_start) begin
        beats = info_beats(cfg_blk);
        taken = 0;
      end
      if (s_axis_info_tvalid && s_axis_info_tready && taken < beats) taken++;
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_info_gap :
  cover property (@(posedge clk) disable iff (!rst_n) taken < beats && !s_axis_info_tvalid);

  c_info_sob_in_block :
  cover property (@(posedge clk) disable iff (!rst_n) enc_error);

endmodule
