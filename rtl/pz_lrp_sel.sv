// =============================================================================
// pz_lrp_sel.sv : four least reliable positions of a line
// =============================================================================

module pz_lrp_sel
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic                             in_sol,
    input  logic                             in_eol,
    input  logic     [BEAT_W-1:0]            in_beat,
    input  logic     [ LANES-1:0][MAG_W-1:0] in_mag,
    input  logic     [ LANES-1:0]            in_excl,
    output logic                             out_valid,
    output lrp_set_t                         out_lrp
);

  // ===========================================================================
  // Keys and sorted lists
  // ===========================================================================

  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = LANES / GROUPS;
  localparam int GROUP_RANK_W = $clog2(GROUP_SIZE);
  localparam int MERGE_RANK_W = $clog2(2 * LRPS);
  localparam int HALVES = GROUPS / 2;
  localparam logic [BEAT_W-1:0] BEAT_MASK = BEAT_W'(b_max(N_MAX) - 1);

  // An excluded key carries excl in its top bit, so it sorts after every
  // unexcluded key. Positions are distinct inside a line, so keys never tie.
  typedef struct packed {
    logic             excl;
    logic [MAG_W-1:0] mag;
    logic [POS_W-1:0] pos;
  } key_t;

  localparam int KEY_W = $bits(key_t);

  // four keys in ascending order
  typedef key_t [LRPS-1:0] best_t;

  // ---------------------------------------------------------------------------
  // Four smallest of a group, by all-pairs ranking
  // ---------------------------------------------------------------------------

  function automatic best_t group_best(input key_t [GROUP_SIZE-1:0] keys);
    logic [GROUP_SIZE-1:0][GROUP_SIZE-1:0] ahead;
    logic [GROUP_SIZE-1:0][GROUP_RANK_W-1:0] rank;
    best_t best;

    // one comparator per pair, ties to the lower lane
    ahead = '0;
    for (int a = 0; a < GROUP_SIZE; a++) begin
      for (int b = a + 1; b < GROUP_SIZE; b++) begin
        ahead[a][b] = keys[a] <= keys[b];
        ahead[b][a] = !ahead[a][b];
      end
    end

    for (int b = 0; b < GROUP_SIZE; b++) begin
      rank[b] = '0;
      for (int a = 0; a < GROUP_SIZE; a++) begin
        rank[b] = rank[b] + GROUP_RANK_W'(ahead[a][b]);
      end
    end

    best = '0;
    for (int r = 0; r < LRPS; r++) begin
      for (int a = 0; a < GROUP_SIZE; a++) begin
        best[r] = best[r] | (rank[a] == GROUP_RANK_W'(r) ? keys[a] : KEY_W'(0));
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Four smallest of two sorted lists, ties to the first
  // ---------------------------------------------------------------------------

  function automatic best_t merge_best(input best_t first, input best_t second);
    logic [LRPS-1:0][LRPS-1:0] first_ahead;
    logic [LRPS-1:0][MERGE_RANK_W-1:0] rank_first;
    logic [LRPS-1:0][MERGE_RANK_W-1:0] rank_second;
    best_t best;

    for (int i = 0; i < LRPS; i++) begin
      for (int k = 0; k < LRPS; k++) begin
        first_ahead[i][k] = first[i] <= second[k];
      end
    end

    // A sorted list gives each element its own index as a base rank.
    for (int i = 0; i < LRPS; i++) begin
      rank_first[i]  = MERGE_RANK_W'(i);
      rank_second[i] = MERGE_RANK_W'(i);
      for (int k = 0; k < LRPS; k++) begin
        rank_first[i]  = rank_first[i] + MERGE_RANK_W'(!first_ahead[i][k]);
        rank_second[i] = rank_second[i] + MERGE_RANK_W'(first_ahead[k][i]);
      end
    end

    best = '0;
    for (int r = 0; r < LRPS; r++) begin
      for (int i = 0; i < LRPS; i++) begin
        best[r] = best[r] | (rank_first[i] == MERGE_RANK_W'(r) ? first[i] : KEY_W'(0));
        best[r] = best[r] | (rank_second[i] == MERGE_RANK_W'(r) ? second[i] : KEY_W'(0));
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Line framing
  // ===========================================================================

  logic line_open;
  logic line_end;

  // An eol that follows no sol closes nothing and gives no result.
  assign line_end = in_valid && in_eol && (in_sol || line_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
    end else if (in_valid) begin
      line_open <= (in_sol || line_open) && !in_eol;
    end
  end

  // ===========================================================================
  // Stage 1: four smallest of each group of eight lanes
  // ===========================================================================

  key_t [ LANES-1:0] beat_keys;
  logic [BEAT_W-1:0] beat_index;

  assign beat_index = in_beat & BEAT_MASK;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_keys[lane].excl = in_excl[lane];
      beat_keys[lane].mag  = in_mag[lane];
      beat_keys[lane].pos  = {beat_index, LANE_W'(lane)};
    end
  end

  logic               s1_valid;
  logic               s1_sol;
  logic               s1_end;
  best_t [GROUPS-1:0] s1_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_sol   <= 1'b0;
      s1_end   <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s1_sol   <= in_valid && in_sol;
      s1_end   <= line_end;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      s1_best[g] <= group_best(beat_keys[g*GROUP_SIZE+:GROUP_SIZE]);
    end
  end

  // ===========================================================================
  // Stage 2: merge group pairs
  // ===========================================================================

  logic               s2_valid;
  logic               s2_sol;
  logic               s2_end;
  best_t [HALVES-1:0] s2_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_sol   <= 1'b0;
      s2_end   <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_sol   <= s1_sol;
      s2_end   <= s1_end;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      s2_best[h] <= merge_best(s1_best[2*h], s1_best[2*h+1]);
    end
  end

  // ===========================================================================
  // Stage 3: beat result
  // ===========================================================================

  logic  s3_valid;
  logic  s3_sol;
  logic  s3_end;
  best_t s3_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_sol   <= 1'b0;
      s3_end   <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_sol   <= s2_sol;
      s3_end   <= s2_end;
    end
  end

  always_ff @(posedge clk) begin
    s3_best <= merge_best(s2_best[0], s2_best[1]);
  end

  // ===========================================================================
  // Stage 4: line accumulator
  // ===========================================================================

  logic  line_valid;
  best_t line_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= s3_end;
    end
  end

  // A sol beat replaces the accumulator, which also drops an unfinished line.
  // The accumulator holds through idle cycles, so a line may also arrive with
  // gaps between its beats.
  always_ff @(posedge clk) begin
    if (s3_valid) begin
      line_best <= s3_sol ? s3_best : merge_best(line_best, s3_best);
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  assign out_valid = line_valid;

  always_comb begin
    for (int i = 0; i < LRPS; i++) begin
      out_lrp.valid[i] = !line_best[i].excl;
      out_lrp.pos[i]   = line_best[i].pos;
      out_lrp.mag[i]   = line_best[i].mag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  localparam int SETTLE_W = $clog2(LRP_LAT + 1);

  logic [SETTLE_W-1:0] settle;
  logic                settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (!settled) begin
      settle <= settle + 1'b1;
    end
  end

  assign settled = settle == SETTLE_W'(LRP_LAT);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_beat_range :
  assert property (in_valid |-> int'(in_beat) < b_max(N_MAX));

  a_fixed_depth :
  assert property (settled |-> out_valid == $past(line_end, LRP_LAT));

  for (genvar i = 1; i < LRPS; i++) begin : g_order
    a_valid_packed :
    assert property (out_valid && out_lrp.valid[i] |-> out_lrp.valid[i-1]);

    a_ascending :
    assert property (out_valid && out_lrp.valid[i] |->
      {out_lrp.mag[i-1], out_lrp.pos[i-1]} < {out_lrp.mag[i], out_lrp.pos[i]});
  end

  for (genvar i = 0; i < LRPS; i++) begin : g_range
    a_in_line :
    assert property (out_valid && out_lrp.valid[i] |-> int'(out_lrp.pos[i]) < N_MAX);
  end

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
