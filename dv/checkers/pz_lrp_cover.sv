// =============================================================================
// pz_lrp_cover.sv : tied reliabilities at the selector
// =============================================================================

module pz_lrp_cover
  import pz_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_sol,
    input logic                        in_eol,
    input logic [LANES-1:0][MAG_W-1:0] in_mag,
    input logic [LANES-1:0]            in_excl,
    input logic                        out_valid,
    input lrp_set_t                    out_lrp
);

  localparam int MAGS    = 1 << MAG_W;
  localparam int HISTORY = 8;

  typedef int histogram_t[MAGS];

  // ===========================================================================
  // Reliability histogram of each line
  // ===========================================================================

  // A line's histogram is filed under the cycle of its eol beat and read back
  // LRP_LAT cycles later with the line's result.
  histogram_t line;
  histogram_t finished[HISTORY];
  int         now;
  logic       tie_inside;
  logic       tie_boundary;
  logic       smallest;

  initial begin
    now          = 0;
    tie_inside   = 1'b0;
    tie_boundary = 1'b0;
    smallest     = 1'b1;
    foreach (line[m]) line[m] = 0;
    foreach (finished[i, m]) finished[i][m] = 0;
  end

  always @(posedge clk) begin
    histogram_t result_line;
    int         selected;
    int         below;
    int         selected_below;

    tie_inside   = 1'b0;
    tie_boundary = 1'b0;
    smallest     = 1'b1;
    if (rst_n && out_valid && &out_lrp.valid) begin
      result_line = finished[(now + HISTORY - LRP_LAT) % HISTORY];
      selected    = 0;
      for (int i = 0; i < LRPS; i++) begin
        if (out_lrp.mag[i] == out_lrp.mag[LRPS-1]) selected++;
        if (i > 0 && out_lrp.mag[i] == out_lrp.mag[i-1]) tie_inside = 1'b1;
      end
      tie_boundary = result_line[out_lrp.mag[LRPS-1]] > selected;

      // every position below the fourth LRP's value is an LRP
      below          = 0;
      selected_below = 0;
      for (int m = 0; m < int'(out_lrp.mag[LRPS-1]); m++) below += result_line[m];
      for (int i = 0; i < LRPS; i++) selected_below += int'(out_lrp.mag[i] < out_lrp.mag[LRPS-1]);
      smallest = below == selected_below && result_line[out_lrp.mag[LRPS-1]] >= selected;
    end

    if (in_valid && rst_n) begin
      if (in_sol) foreach (line[m]) line[m] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!in_excl[lane]) line[in_mag[lane]]++;
      end
      if (in_eol) finished[now%HISTORY] = line;
    end
    now++;
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points and assertions
  // ===========================================================================

  c_tie_inside :
  cover property (@(posedge clk) disable iff (!rst_n) tie_inside);

  c_tie_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) tie_boundary);

  a_four_smallest :
  assert property (@(posedge clk) disable iff (!rst_n) smallest);

endmodule
