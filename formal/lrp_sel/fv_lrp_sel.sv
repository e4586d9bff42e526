// =============================================================================
// fv_lrp_sel.sv : selector against a reference four-minimum search
// =============================================================================

module fv_lrp_sel
  import pz_pkg::*;
#(
    parameter int N_MAX      = 32,
    parameter int MAG_FREE_W = MAG_W,
    parameter logic [LANES-1:0] FREE_LANES = '1
) (
    input logic                         clk,
    // The assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic                         rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                         in_valid,
    input logic                         in_sol,
    input logic                         in_eol,
    input logic [BEAT_W-1:0]            in_beat,
    input logic [ LANES-1:0][MAG_W-1:0] in_mag,
    input logic [ LANES-1:0]            in_excl,
    input logic [ POS_W-1:0]            probe
);

  localparam int B_MAX = b_max(N_MAX);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic     out_valid;
  lrp_set_t out_lrp;

  pz_lrp_sel #(
      .N_MAX(N_MAX)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sol   (in_sol),
      .in_eol   (in_eol),
      .in_beat  (in_beat),
      .in_mag   (in_mag),
      .in_excl  (in_excl),
      .out_valid(out_valid),
      .out_lrp  (out_lrp)
  );

  // ===========================================================================
  // Reference rank
  // ===========================================================================

  // The line is checked one probed position at a time. Its rank is the number
  // of unexcluded positions with a smaller (mag, position), so a probe of rank
  // r < 4 must come out as LRP r, and LRP r is valid exactly when more than r
  // positions are unexcluded. A free probe covers every position.
  localparam int COUNT_W = $clog2(N_MAX + 1);
  localparam int INDEX_W = $clog2(N_MAX);

  typedef struct packed {
    logic               excl;
    logic [MAG_W-1:0]   mag;
    logic [POS_W-1:0]   pos;
    logic [COUNT_W-1:0] rank;
    logic [COUNT_W-1:0] open;
  } probe_t;

  function automatic probe_t probe_line(input logic [N_MAX-1:0][MAG_W-1:0] mag,
                                        input logic [N_MAX-1:0] excl,
                                        input logic [POS_W-1:0] pos);
    probe_t result;
    result.excl = excl[INDEX_W'(pos)];
    result.mag  = mag[INDEX_W'(pos)];
    result.pos  = pos;
    result.rank = '0;
    result.open = '0;
    for (int j = 0; j < N_MAX; j++) begin
      if (!excl[j]) begin
        result.open += 1'b1;
        if (mag[j] < mag[pos] || (mag[j] == mag[pos] && POS_W'(j) < pos)) begin
          result.rank += 1'b1;
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Line framing
  // ===========================================================================

  // A line is sol, beats 0 to B-1 in order and eol on beat B-1, with idle
  // cycles allowed between beats. A new sol drops an unfinished line. Beats
  // outside a line carry anything and must give no result.
  logic              line_open;
  logic [BEAT_W-1:0] next_beat;
  logic              in_line;
  logic              line_done;

  assign in_line   = in_valid && (in_sol || line_open);
  assign line_done = in_line && in_eol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      next_beat <= '0;
    end else if (in_line) begin
      line_open <= !in_eol;
      next_beat <= in_beat + 1'b1;
    end
  end

  // ===========================================================================
  // Line store and expected result
  // ===========================================================================

  // Beats the line has not sent count as excluded.
  logic [B_MAX-1:0][LANES-1:0][MAG_W-1:0] store_mag;
  logic [B_MAX-1:0][LANES-1:0]            store_excl;
  logic [B_MAX-1:0][LANES-1:0][MAG_W-1:0] line_mag;
  logic [B_MAX-1:0][LANES-1:0]            line_excl;

  always_ff @(posedge clk) begin
    if (in_line) begin
      for (int b = 0; b < B_MAX; b++) begin
        store_mag[b]  <= line_mag[b];
        store_excl[b] <= line_excl[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < B_MAX; b++) begin
      line_mag[b]  = store_mag[b];
      line_excl[b] = in_sol ? '1 : store_excl[b];
      if (in_beat == BEAT_W'(b)) begin
        line_mag[b]  = in_mag;
        line_excl[b] = in_excl;
      end
    end
  end

  probe_t line_probe;

  assign line_probe = probe_line(line_mag, line_excl, probe);

  // ---------------------------------------------------------------------------
  // Result delay
  // ---------------------------------------------------------------------------

  logic   [LRP_LAT-1:0] due;
  probe_t [LRP_LAT-1:0] probed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      due <= {due[LRP_LAT-2:0], line_done};
    end
  end

  always_ff @(posedge clk) begin
    probed <= {probed[LRP_LAT-2:0], line_probe};
  end

  probe_t want;

  assign want = probed[LRP_LAT-1];

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [LRPS-1:0] valid_match;
  logic [LRPS-1:0] probe_match;

  always_comb begin
    for (int i = 0; i < LRPS; i++) begin
      valid_match[i] = out_lrp.valid[i] == (int'(want.open) > i);
      probe_match[i] = want.excl || int'(want.rank) != i ||
                       (out_lrp.valid[i] && out_lrp.pos[i] == want.pos && out_lrp.mag[i] == want.mag);
    end
  end

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Proof form
  // ---------------------------------------------------------------------------

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  p_beat_range :
  assume property (@(posedge clk) !in_valid || int'(in_beat) < B_MAX);

  // Proofs may hold the upper magnitude bits at zero to stay tractable.
  logic mag_narrow;

  always_comb begin
    mag_narrow = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      mag_narrow &= (in_mag[lane] >> MAG_FREE_W) == '0;
    end
  end

  p_mag_narrow :
  assume property (@(posedge clk) mag_narrow);

  // Lanes outside FREE_LANES are held excluded, for the same reason.
  p_lanes_narrow :
  assume property (@(posedge clk) (in_excl | FREE_LANES) == '1);

  p_probe_range :
  assume property (@(posedge clk) int'(probe) < N_MAX);

  p_beat_order :
  assume property (@(posedge clk) !in_line || in_beat == (in_sol ? '0 : next_beat));

  f_result_due :
  assert property (@(posedge clk) !rst_n || out_valid == due[LRP_LAT-1]);

  f_valid :
  assert property (@(posedge clk) !rst_n || !out_valid || valid_match == '1);

  f_probe :
  assert property (@(posedge clk) !rst_n || !out_valid || probe_match == '1);

  c_four_valid :
  cover property (@(posedge clk) rst_n && out_valid && out_lrp.valid == '1);

  c_two_valid :
  cover property (@(posedge clk) rst_n && out_valid && out_lrp.valid == 4'b0011);

`else

  // ---------------------------------------------------------------------------
  // Simulation form
  // ---------------------------------------------------------------------------

  // The lrp_sel_sva testbench drives these with random lines at full width.

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_beat) < B_MAX);

  a_probe_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(probe) < N_MAX);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_line |-> in_beat == (in_sol ? '0 : next_beat));

  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == due[LRP_LAT-1]);

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> valid_match == '1);

  a_probe :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> probe_match == '1);

`endif

endmodule
