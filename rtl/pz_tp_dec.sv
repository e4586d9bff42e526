// =============================================================================
// pz_tp_dec.sv : Chase test patterns of a line, decoded
// =============================================================================

module pz_tp_dec
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  code_t                              in_code,
    input  logic     [ SHORT_W-1:0]            in_short,
    input  logic     [  BEAT_W-1:0]            in_beats_m1,
    input  pat_t                               in_patterns,
    input  logic     [   M_MAX-1:0]            in_syn,
    input  logic                               in_par,
    input  lrp_set_t                           in_lrp,
    input  logic     [   N_MAX-1:0][MAG_W-1:0] in_mag_line,
    output logic                               out_valid,
    output cand_t    [PATTERNS-1:0]            out_cand
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int B_MAX = b_max(N_MAX);
  localparam int BEAT_SEL_W = $clog2(B_MAX);
  localparam int FIELD_W = $clog2(N_MAX);  // largest m of the build
  localparam int HIGH_W = POS_W - LANE_W;  // beat part of a position
  localparam int LRP_SUM_W = MAG_W + 2;

  typedef logic [N_MAX-1:0][MAG_W-1:0] mag_line_t;
  typedef logic [LRPS-1:0][POS_W-1:0] lrp_pos_t;
  typedef logic [LRPS-1:0][MAG_W-1:0] lrp_mag_t;

  // ===========================================================================
  // Stage 1: code positions and H columns of the LRPs
  // ===========================================================================

  // Grid position g sits at code position n - 32*B + g. The offset is a
  // multiple of 32, so only the beat part of the position is added.
  logic     [  HIGH_W-1:0]            grid_offset;
  lrp_pos_t                           lrp_code_pos;
  logic     [    LRPS-1:0][M_MAX-1:0] lrp_column;
  logic     [   M_MAX-1:0]            field_mask;
  logic     [PATTERNS-1:0]            pattern_limit;

  assign grid_offset = HIGH_W'((1 << in_code) - int'(in_beats_m1) - 1);
  assign field_mask  = M_MAX'((32 << in_code) - 1);

  for (genvar i = 0; i < LRPS; i++) begin : g_lrp_column
    assign lrp_code_pos[i] = {
      in_lrp.pos[i][POS_W-1:LANE_W] + grid_offset, in_lrp.pos[i][LANE_W-1:0]
    };

    pz_tpd_hcol_rom #(
        .N_MAX(N_MAX)
    ) u_hcol_rom (
        .code    (in_code),
        .position(lrp_code_pos[i][FIELD_W-1:0]),
        .column  (lrp_column[i])
    );
  end

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      pattern_limit[t] = t < 4 << in_patterns;
    end
  end

  logic                                s1_valid;
  code_t                               s1_code;
  logic      [ SHORT_W-1:0]            s1_short;
  logic      [  HIGH_W-1:0]            s1_offset;
  logic      [   M_MAX-1:0]            s1_syn;
  logic                                s1_par;
  logic      [    LRPS-1:0][M_MAX-1:0] s1_column;
  logic      [PATTERNS-1:0]            s1_limit;
  logic      [    LRPS-1:0]            s1_lrp_valid;
  lrp_pos_t                            s1_lrp_pos;
  lrp_mag_t                            s1_lrp_mag;
  mag_line_t                           s1_mag_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_code      <= in_code;
    s1_short     <= in_short;
    s1_offset    <= grid_offset;
    s1_syn       <= in_syn & field_mask;
    s1_par       <= in_par;
    s1_column    <= lrp_column;
    s1_limit     <= pattern_limit;
    s1_lrp_valid <= in_lrp.valid;
    s1_lrp_pos   <= lrp_code_pos;
    s1_lrp_mag   <= in_lrp.mag;
    s1_mag_line  <= in_mag_line;
  end

  // ===========================================================================
  // Stage 2: pattern syndromes
  // ===========================================================================

  logic [PATTERNS-1:0][M_MAX-1:0] pattern_syn;
  logic [PATTERNS-1:0]            pattern_par;
  logic [PATTERNS-1:0]            pattern_allowed;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      pattern_syn[t] = s1_syn;
      for (int i = 0; i < LRPS; i++) begin
        if (t[i]) begin
          pattern_syn[t] = pattern_syn[t] ^ s1_column[i];
        end
      end
      pattern_par[t] = s1_par ^ (^t[LRPS-1:0]);
      pattern_allowed[t] = s1_limit[t] && ((t[LRPS-1:0] & ~s1_lrp_valid) == '0);
    end
  end

  logic                                s2_valid;
  code_t                               s2_code;
  logic      [PATTERNS-1:0][M_MAX-1:0] s2_syn;
  logic      [PATTERNS-1:0]            s2_plain;
  logic      [PATTERNS-1:0]            s2_fix;
  logic      [ SHORT_W-1:0]            s2_short;
  logic      [  HIGH_W-1:0]            s2_offset;
  logic      [    LRPS-1:0]            s2_lrp_valid;
  lrp_pos_t                            s2_lrp_pos;
  lrp_mag_t                            s2_lrp_mag;
  mag_line_t                           s2_mag_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < PATTERNS; t++) begin
      s2_plain[t] <= pattern_allowed[t] && pattern_syn[t] == '0 && !pattern_par[t];
      s2_fix[t]   <= pattern_allowed[t] && pattern_par[t];
    end
    s2_code      <= s1_code;
    s2_syn       <= pattern_syn;
    s2_short     <= s1_short;
    s2_offset    <= s1_offset;
    s2_lrp_valid <= s1_lrp_valid;
    s2_lrp_pos   <= s1_lrp_pos;
    s2_lrp_mag   <= s1_lrp_mag;
    s2_mag_line  <= s1_mag_line;
  end

  // ===========================================================================
  // Stage 3: located positions
  // ===========================================================================

  // The m = 8 table is a 256-entry decode that takes most of the cycle, so
  // nothing else shares this stage.
  logic [PATTERNS-1:0][POS_W-1:0] located;

  // A zero syndrome locates position n-1, which an odd parity then corrects.
  for (genvar t = 0; t < PATTERNS; t++) begin : g_locate
    pz_tpd_locate_rom #(
        .N_MAX(N_MAX)
    ) u_locate_rom (
        .code    (s2_code),
        .syndrome(s2_syn[t][FIELD_W-1:0]),
        .position(located[t])
    );
  end

  logic                                s3_valid;
  logic      [PATTERNS-1:0]            s3_plain;
  logic      [PATTERNS-1:0]            s3_fix;
  logic      [PATTERNS-1:0][POS_W-1:0] s3_located;
  logic      [ SHORT_W-1:0]            s3_short;
  logic      [  HIGH_W-1:0]            s3_offset;
  logic      [    LRPS-1:0]            s3_lrp_valid;
  lrp_pos_t                            s3_lrp_pos;
  lrp_mag_t                            s3_lrp_mag;
  mag_line_t                           s3_mag_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_plain     <= s2_plain;
    s3_fix       <= s2_fix;
    s3_located   <= located;
    s3_short     <= s2_short;
    s3_offset    <= s2_offset;
    s3_lrp_valid <= s2_lrp_valid;
    s3_lrp_pos   <= s2_lrp_pos;
    s3_lrp_mag   <= s2_lrp_mag;
    s3_mag_line  <= s2_mag_line;
  end

  // ===========================================================================
  // Stage 4: correction checks, flip folding and lane select
  // ===========================================================================

  logic [PATTERNS-1:0]                       fix_kept;
  logic [PATTERNS-1:0][ LRPS-1:0]            fix_hit;
  logic [PATTERNS-1:0][POS_W-1:0]            fix_grid_pos;
  logic [PATTERNS-1:0][B_MAX-1:0][MAG_W-1:0] lane_mag;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      fix_kept[t] = s3_located[t] >= s3_short;
      for (int i = 0; i < LRPS; i++) begin
        fix_hit[t][i] = s3_lrp_valid[i] && s3_located[t] == s3_lrp_pos[i];
      end
      fix_grid_pos[t] = {s3_located[t][POS_W-1:LANE_W] - s3_offset, s3_located[t][LANE_W-1:0]};
      for (int b = 0; b < B_MAX; b++) begin
        lane_mag[t][b] = s3_mag_line[b*LANES+int'(s3_located[t][LANE_W-1:0])];
      end
    end
  end

  logic                                          s4_valid;
  logic     [PATTERNS-1:0]                       s4_keep;
  logic     [PATTERNS-1:0][ LRPS-1:0]            s4_flip;
  logic     [PATTERNS-1:0]                       s4_extra;
  logic     [PATTERNS-1:0][POS_W-1:0]            s4_extra_pos;
  logic     [PATTERNS-1:0][B_MAX-1:0][MAG_W-1:0] s4_lane_mag;
  lrp_mag_t                                      s4_lrp_mag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  // A correction on an LRP toggles that LRP's flip, which removes it from a
  // pattern that flips it and adds it to one that does not.
  always_ff @(posedge clk) begin
    for (int t = 0; t < PATTERNS; t++) begin
      s4_keep[t]  <= s3_plain[t] || (s3_fix[t] && fix_kept[t]);
      s4_flip[t]  <= LRPS'(t) ^ (s3_fix[t] ? fix_hit[t] : '0);
      s4_extra[t] <= s3_fix[t] && fix_hit[t] == '0;
    end
    s4_extra_pos <= fix_grid_pos;
    s4_lane_mag  <= lane_mag;
    s4_lrp_mag   <= s3_lrp_mag;
  end

  // ===========================================================================
  // Stage 5: beat select and LRP sum
  // ===========================================================================

  logic [PATTERNS-1:0][LRP_SUM_W-1:0] lrp_sum;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      lrp_sum[t] = '0;
      for (int i = 0; i < LRPS; i++) begin
        lrp_sum[t] = lrp_sum[t] + (s4_flip[t][i] ? LRP_SUM_W'(s4_lrp_mag[i]) : '0);
      end
    end
  end

  logic                               s5_valid;
  logic [PATTERNS-1:0]                s5_keep;
  logic [PATTERNS-1:0][     LRPS-1:0] s5_flip;
  logic [PATTERNS-1:0]                s5_extra;
  logic [PATTERNS-1:0][    POS_W-1:0] s5_extra_pos;
  logic [PATTERNS-1:0][    MAG_W-1:0] s5_extra_mag;
  logic [PATTERNS-1:0][LRP_SUM_W-1:0] s5_lrp_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  // A build of one beat per line has no beat to select.
  logic [PATTERNS-1:0][MAG_W-1:0] extra_mag;

  for (genvar t = 0; t < PATTERNS; t++) begin : g_beat_select
    if (B_MAX > 1) begin : g_select
      assign extra_mag[t] = s4_lane_mag[t][s4_extra_pos[t][LANE_W+:BEAT_SEL_W]];
    end else begin : g_single
      assign extra_mag[t] = s4_lane_mag[t][0];
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < PATTERNS; t++) begin
      s5_extra_mag[t] <= s4_extra[t] ? extra_mag[t] : '0;
    end
    s5_lrp_sum   <= lrp_sum;
    s5_keep      <= s4_keep;
    s5_flip      <= s4_flip;
    s5_extra     <= s4_extra;
    s5_extra_pos <= s4_extra_pos;
  end

  // ===========================================================================
  // Stage 6: metric and candidates
  // ===========================================================================

  logic out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s5_valid;
    end
  end

  // Fields of a rejected pattern are cleared, so that no stale position or
  // metric leaves the unit.
  always_ff @(posedge clk) begin
    for (int t = 0; t < PATTERNS; t++) begin
      out_cand[t].valid     <= s5_keep[t];
      out_cand[t].lrp_flip  <= s5_keep[t] ? s5_flip[t] : '0;
      out_cand[t].extra     <= s5_keep[t] && s5_extra[t];
      out_cand[t].extra_pos <= s5_keep[t] && s5_extra[t] ? s5_extra_pos[t] : '0;
      out_cand[t].metric    <= s5_keep[t] ? MET_W'(s5_lrp_sum[t]) + MET_W'(s5_extra_mag[t]) : '0;
    end
  end

  assign out_valid = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  localparam int SETTLE_W = $clog2(TPD_LAT + 1);

  logic [SETTLE_W-1:0] settle;
  logic                settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (!settled) begin
      settle <= settle + 1'b1;
    end
  end

  assign settled = settle == SETTLE_W'(TPD_LAT);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // line configuration within the build
  a_code_in_build :
  assert property (in_valid |-> code_n(in_code) <= N_MAX);

  a_pattern_count :
  assert property (in_valid |-> in_patterns inside {PAT_4, PAT_8, PAT_16});

  a_beats_in_code :
  assert property (in_valid |-> int'(in_beats_m1) < code_n(in_code) / LANES);

  // Positions below the grid must be shortened, so the shortening check
  // also rejects corrections outside the grid.
  a_grid_shortened :
  assert property (in_valid |-> int'(grid_offset) * LANES <= int'(in_short));


  a_fixed_depth :
  assert property (settled |-> out_valid == $past(in_valid, TPD_LAT));

  for (genvar i = 0; i < LRPS; i++) begin : g_lrp
    for (genvar k = i + 1; k < LRPS; k++) begin : g_pair
      a_lrp_distinct :
      assert property (in_valid && in_lrp.valid[i] && in_lrp.valid[k] |->
        in_lrp.pos[i] != in_lrp.pos[k]);
    end
  end

  for (genvar t = 0; t < PATTERNS; t++) begin : g_cand
    a_one_hit :
    assert property (s3_valid |-> $onehot0(fix_hit[t]));

    a_pattern_limit :
    assert property (out_valid && out_cand[t].valid |-> t < 4 << $past(in_patterns, TPD_LAT));

    a_flips_valid_lrps :
    assert property (out_valid && out_cand[t].valid |-> (out_cand[t].lrp_flip & ~$past(
        in_lrp.valid, TPD_LAT
    )) == '0);

    for (genvar i = 0; i < LRPS; i++) begin : g_extra
      a_extra_off_lrp :
      assert property (out_valid && out_cand[t].extra && $past(
          in_lrp.valid[i], TPD_LAT
      ) |-> out_cand[t].extra_pos != $past(
          in_lrp.pos[i], TPD_LAT
      ));
    end
  end

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
