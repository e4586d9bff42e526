// =============================================================================
// pz_tp_dec.sv : Chase test patterns of a line, decoded
// =============================================================================

module pz_tp_dec
  import pz_pkg::*;
  import pz_eng_pkg::*;
#(
    parameter int N_MAX   = LINK_N_MAX,
    // cycles from in_valid to the in_mag_line of the same line
    parameter int MAG_LAG = 0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic                               in_t_m1,
    input  code_t                              in_code,
    input  logic     [ SHORT_W-1:0]            in_short,
    input  logic     [  BEAT_W-1:0]            in_beats_m1,
    input  pat_t                               in_patterns,
    input  logic     [   M_MAX-1:0]            in_syn,
    input  logic     [   M_MAX-1:0]            in_syn3,
    input  logic                               in_par,
    input  lrp_set_t                           in_lrp,
    input  logic     [   N_MAX-1:0][MAG_W-1:0] in_mag_line,
    output logic                               out_valid,
    output cand_t    [PATTERNS-1:0]            out_cand
);

  // ===========================================================================
  // Widths and timing
  // ===========================================================================

  localparam int B_MAX = b_max(N_MAX);
  localparam int BEAT_SEL_W = $clog2(B_MAX);
  localparam int FIELD_W = $clog2(N_MAX);  // largest m of the build
  localparam int HIGH_W = POS_W - LANE_W;  // beat part of a position
  localparam int LRP_SUM_W = MAG_W + 2;
  localparam int FOLD_CYCLE = 2 + LOC_LAT;  // locator results after in_valid
  localparam int MAG_DELAY = FOLD_CYCLE - MAG_LAG;

  typedef logic [N_MAX-1:0][MAG_W-1:0] mag_line_t;
  typedef logic [LRPS-1:0][POS_W-1:0] lrp_pos_t;
  typedef logic [LRPS-1:0][MAG_W-1:0] lrp_mag_t;
  typedef logic [LRPS-1:0][M_MAX-1:0] lrp_column_t;
  typedef logic [CORR_SLOTS-1:0][POS_W-1:0] slot_pos_t;

  // line fields that travel beside the locators
  typedef struct packed {
    logic                t_m1;
    logic [HIGH_W-1:0]   offset;
    logic [PATTERNS-1:0] allowed;
    logic [LRPS-1:0]     lrp_valid;
    lrp_pos_t            lrp_pos;
    lrp_mag_t            lrp_mag;
  } side_t;

  // ===========================================================================
  // Stage 1: code positions and H columns of the LRPs
  // ===========================================================================

  // Grid position g sits at code position n - 32*B + g. The offset is a
  // multiple of 32, so only the beat part of the position is added.
  logic        [  HIGH_W-1:0] grid_offset;
  lrp_pos_t                   lrp_code_pos;
  lrp_column_t                lrp_column;
  lrp_column_t                lrp_column3;
  logic        [   M_MAX-1:0] field_mask;
  logic        [PATTERNS-1:0] pattern_allowed;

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

    pz_tpd_h3col_rom #(
        .N_MAX(N_MAX)
    ) u_h3col_rom (
        .code    (in_code),
        .position(lrp_code_pos[i][FIELD_W-1:0]),
        .column  (lrp_column3[i])
    );
  end

  // A pattern beyond the pattern count, or one that flips an invalid LRP,
  // is rejected.
  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      pattern_allowed[t] = t < (4 << in_patterns) && (t[LRPS-1:0] & ~in_lrp.valid) == '0;
    end
  end

  logic                      st1_valid;
  code_t                     st1_code;
  logic        [SHORT_W-1:0] st1_short;
  logic        [  M_MAX-1:0] st1_syn;
  logic        [  M_MAX-1:0] st1_syn3;
  logic                      st1_par;
  lrp_column_t               st1_column;
  lrp_column_t               st1_column3;
  side_t                     st1_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st1_valid <= 1'b0;
    end else begin
      st1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    st1_code <= in_code;
    st1_short <= in_short;
    st1_syn <= in_syn & field_mask;
    st1_syn3 <= in_syn3 & field_mask;
    st1_par <= in_par;
    st1_column <= lrp_column;
    st1_column3 <= lrp_column3;
    st1_side <= '{
        t_m1: in_t_m1,
        offset: grid_offset,
        allowed: pattern_allowed,
        lrp_valid: in_lrp.valid,
        lrp_pos: lrp_code_pos,
        lrp_mag: in_lrp.mag
    };
  end

  // ===========================================================================
  // Stage 2: pattern syndromes and parities
  // ===========================================================================

  // The syndromes are registered before the locators, whose first stage
  // holds a table lookup that leaves no room for the XOR.
  logic [PATTERNS-1:0][M_MAX-1:0] pattern_syn;
  logic [PATTERNS-1:0][M_MAX-1:0] pattern_syn3;
  logic [PATTERNS-1:0]            pattern_par;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      pattern_syn[t]  = st1_syn;
      pattern_syn3[t] = st1_syn3;
      for (int i = 0; i < LRPS; i++) begin
        if (t[i]) begin
          pattern_syn[t]  = pattern_syn[t] ^ st1_column[i];
          pattern_syn3[t] = pattern_syn3[t] ^ st1_column3[i];
        end
      end
      pattern_par[t] = st1_par ^ (^t[LRPS-1:0]);
    end
  end

  logic                            st2_valid;
  code_t                           st2_code;
  logic  [ SHORT_W-1:0]            st2_short;
  logic  [PATTERNS-1:0][M_MAX-1:0] st2_syn;
  logic  [PATTERNS-1:0][M_MAX-1:0] st2_syn3;
  logic  [PATTERNS-1:0]            st2_par;
  side_t                           st2_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st2_valid <= 1'b0;
    end else begin
      st2_valid <= st1_valid;
    end
  end

  always_ff @(posedge clk) begin
    st2_code  <= st1_code;
    st2_short <= st1_short;
    st2_syn   <= pattern_syn;
    st2_syn3  <= pattern_syn3;
    st2_par   <= pattern_par;
    st2_side  <= st1_side;
  end

  // ===========================================================================
  // Stages 3 to 8: one locator per pattern
  // ===========================================================================

  logic      [PATTERNS-1:0]                 located_ok;
  logic      [PATTERNS-1:0][CORR_SLOTS-1:0] located_on;
  slot_pos_t [PATTERNS-1:0]                 located_pos;

  for (genvar t = 0; t < PATTERNS; t++) begin : g_locator
    pz_tpd_locator #(
        .N_MAX(N_MAX)
    ) u_locator (
        .clk      (clk),
        .code     (st2_code),
        .t_m1     (st2_side.t_m1),
        .short_len(st2_short),
        .syn1     (st2_syn[t]),
        .syn3     (st2_syn3[t]),
        .par      (st2_par[t]),
        .ok       (located_ok[t]),
        .corr_on  (located_on[t]),
        .corr_pos (located_pos[t])
    );
  end

  logic  [LOC_LAT-1:0] side_valid;
  side_t               side       [LOC_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid <= '0;
    end else begin
      side_valid <= {side_valid[LOC_LAT-2:0], st2_valid};
    end
  end

  always_ff @(posedge clk) begin
    side[0] <= st2_side;
    for (int k = 1; k < LOC_LAT; k++) begin
      side[k] <= side[k-1];
    end
  end

  logic  fold_valid;
  side_t fold;

  assign fold_valid = side_valid[LOC_LAT-1];
  assign fold       = side[LOC_LAT-1];

  // ===========================================================================
  // Magnitudes of the line, delayed to the fold stage
  // ===========================================================================

  // Each cycle of delay holds a whole line of magnitudes, so a caller that
  // can present the line later raises MAG_LAG and saves those registers.
  mag_line_t fold_mag_line;

  if (MAG_DELAY == 0) begin : g_mag_direct
    assign fold_mag_line = in_mag_line;
  end else begin : g_mag_delay
    mag_line_t mag_pipe[MAG_DELAY];

    always_ff @(posedge clk) begin
      mag_pipe[0] <= in_mag_line;
      for (int d = 1; d < MAG_DELAY; d++) begin
        mag_pipe[d] <= mag_pipe[d-1];
      end
    end

    assign fold_mag_line = mag_pipe[MAG_DELAY-1];
  end

  // ===========================================================================
  // Stage 9: flip folding, grid position and lane of each correction
  // ===========================================================================

  logic      [PATTERNS-1:0][CORR_SLOTS-1:0][ LRPS-1:0]            slot_hit;
  logic      [PATTERNS-1:0][      LRPS-1:0]                       folded_flip;
  logic      [PATTERNS-1:0][CORR_SLOTS-1:0]                       slot_extra;
  slot_pos_t [PATTERNS-1:0]                                       slot_grid_pos;
  logic      [PATTERNS-1:0][CORR_SLOTS-1:0][B_MAX-1:0][MAG_W-1:0] lane_mag;

  // A correction on an LRP toggles that LRP's flip, which removes it from a
  // pattern that flips it and adds it to one that does not.
  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      folded_flip[t] = LRPS'(t);
      for (int i = 0; i < CORR_SLOTS; i++) begin
        for (int k = 0; k < LRPS; k++) begin
          slot_hit[t][i][k] = located_on[t][i] && fold.lrp_valid[k] &&
              located_pos[t][i] == fold.lrp_pos[k];
        end
        folded_flip[t] = folded_flip[t] ^ slot_hit[t][i];
        slot_extra[t][i] = located_on[t][i] && slot_hit[t][i] == '0;
        slot_grid_pos[t][i] = {
          located_pos[t][i][POS_W-1:LANE_W] - fold.offset, located_pos[t][i][LANE_W-1:0]
        };
        for (int b = 0; b < B_MAX; b++) begin
          lane_mag[t][i][b] = fold_mag_line[b*LANES+int'(located_pos[t][i][LANE_W-1:0])];
        end
      end
    end
  end

  logic                                                           st9_valid;
  logic      [PATTERNS-1:0]                                       st9_keep;
  logic      [PATTERNS-1:0][      LRPS-1:0]                       st9_flip;
  logic      [PATTERNS-1:0][CORR_SLOTS-1:0]                       st9_extra;
  slot_pos_t [PATTERNS-1:0]                                       st9_extra_pos;
  logic      [PATTERNS-1:0][CORR_SLOTS-1:0][B_MAX-1:0][MAG_W-1:0] st9_lane_mag;
  lrp_mag_t                                                       st9_lrp_mag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st9_valid <= 1'b0;
    end else begin
      st9_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    st9_keep      <= fold.allowed & located_ok;
    st9_flip      <= folded_flip;
    st9_extra     <= slot_extra;
    st9_extra_pos <= slot_grid_pos;
    st9_lane_mag  <= lane_mag;
    st9_lrp_mag   <= fold.lrp_mag;
  end

  // ===========================================================================
  // Stage 10: beat of each correction, metric and candidates
  // ===========================================================================

  logic [PATTERNS-1:0][ LRP_SUM_W-1:0]            lrp_sum;
  logic [PATTERNS-1:0][CORR_SLOTS-1:0][MAG_W-1:0] extra_mag;

  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      lrp_sum[t] = '0;
      for (int i = 0; i < LRPS; i++) begin
        lrp_sum[t] = lrp_sum[t] + (st9_flip[t][i] ? LRP_SUM_W'(st9_lrp_mag[i]) : '0);
      end
    end
  end

  // A build of one beat per line has no beat to select.
  for (genvar t = 0; t < PATTERNS; t++) begin : g_beat_select
    for (genvar i = 0; i < CORR_SLOTS; i++) begin : g_slot
      if (B_MAX > 1) begin : g_select
        assign extra_mag[t][i] = st9_extra[t][i] ?
            st9_lane_mag[t][i][st9_extra_pos[t][i][LANE_W+:BEAT_SEL_W]] : '0;
      end else begin : g_single
        assign extra_mag[t][i] = st9_extra[t][i] ? st9_lane_mag[t][i][0] : '0;
      end
    end
  end

  logic out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= st9_valid;
    end
  end

  // Fields of a rejected pattern are cleared, so that no stale position or
  // metric leaves the unit.
  always_ff @(posedge clk) begin
    for (int t = 0; t < PATTERNS; t++) begin
      out_cand[t].valid <= st9_keep[t];
      out_cand[t].lrp_flip <= st9_keep[t] ? st9_flip[t] : '0;
      out_cand[t].metric   <= st9_keep[t] ? MET_W'(lrp_sum[t]) + MET_W'(extra_mag[t][0]) +
          MET_W'(extra_mag[t][1]) : '0;
      for (int i = 0; i < CORR_SLOTS; i++) begin
        out_cand[t].extra[i]     <= st9_keep[t] && st9_extra[t][i];
        out_cand[t].extra_pos[i] <= st9_keep[t] && st9_extra[t][i] ? st9_extra_pos[t][i] : '0;
      end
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
  localparam int MET_BOUND = (LRPS + CORR_SLOTS) * RP_MAX;

  initial begin
    if (FOLD_CYCLE + 2 != TPD_LAT) $error("pz_tp_dec: stages do not add up to TPD_LAT");
    if (MAG_LAG < 0 || MAG_LAG > FOLD_CYCLE)
      $error("pz_tp_dec: MAG_LAG outside 0 to %0d", FOLD_CYCLE);
  end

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

  // line inputs TPD_LAT cycles back
  typedef struct packed {
    logic               valid;
    logic               t_m1;
    pat_t               patterns;
    lrp_set_t           lrp;
    logic [HIGH_W-1:0]  grid_offset;
    logic [SHORT_W-1:0] short_len;
  } line_inputs_t;

  line_inputs_t               line_now;
  line_inputs_t [TPD_LAT-1:0] line_history;
  line_inputs_t               line_past;

  // The output checks share this history instead of taking a $past each,
  // which the simulator kept as a delay line per pattern, slot and LRP.
  assign line_now = '{
          valid: in_valid,
          t_m1: in_t_m1,
          patterns: in_patterns,
          lrp: in_lrp,
          grid_offset: grid_offset,
          short_len: in_short
      };
  assign line_past = line_history[TPD_LAT-1];

  always_ff @(posedge clk) begin
    line_history <= {line_history[TPD_LAT-2:0], line_now};
  end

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
  assert property (settled |-> out_valid == line_past.valid);

  // Each entry's result is formed below and asserted once for all entries,
  // because the simulator's cost follows the number of assertions rather
  // than their width. A failing entry is the clear bit of its vector.
  logic [    LRPS-1:0][      LRPS-1:0]           lrp_apart;
  logic [PATTERNS-1:0]                           second_located;
  logic [PATTERNS-1:0]                           second_extra;
  logic [PATTERNS-1:0]                           hits_apart;
  logic [PATTERNS-1:0]                           in_limit;
  logic [PATTERNS-1:0]                           flips_on_valid;
  logic [PATTERNS-1:0]                           metric_bounded;
  logic [PATTERNS-1:0]                           extras_apart;
  logic [PATTERNS-1:0][CORR_SLOTS-1:0]           extra_unshortened;
  logic [PATTERNS-1:0][CORR_SLOTS-1:0][LRPS-1:0] extra_off_lrp;

  for (genvar i = 0; i < LRPS; i++) begin : g_lrp
    for (genvar k = 0; k < LRPS; k++) begin : g_pair
      if (k > i) begin : g_checked
        assign lrp_apart[i][k] = !(in_lrp.valid[i] && in_lrp.valid[k]) ||
            in_lrp.pos[i] != in_lrp.pos[k];
      end else begin : g_unused
        assign lrp_apart[i][k] = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < PATTERNS; t++) begin : g_cand
    // Each correction folds into at most one LRP, and two corrections never
    // fold into the same one.
    assign hits_apart[t] = $onehot0(
        slot_hit[t][0]
    ) && $onehot0(
        slot_hit[t][1]
    ) && (slot_hit[t][0] & slot_hit[t][1]) == '0;

    assign second_located[t] = located_on[t][1];
    assign second_extra[t] = out_cand[t].extra[1];
    assign in_limit[t] = !out_cand[t].valid || t < 4 << line_past.patterns;
    assign flips_on_valid[t] = !out_cand[t].valid ||
        (out_cand[t].lrp_flip & ~line_past.lrp.valid) == '0;
    assign metric_bounded[t] = int'(out_cand[t].metric) <= MET_BOUND;
    assign extras_apart[t] = out_cand[t].extra != '1 ||
        out_cand[t].extra_pos[0] != out_cand[t].extra_pos[1];

    for (genvar i = 0; i < CORR_SLOTS; i++) begin : g_slot
      assign extra_unshortened[t][i] = !out_cand[t].extra[i] ||
          int'(out_cand[t].extra_pos[i]) + LANES * int'(line_past.grid_offset) >=
          int'(line_past.short_len);

      for (genvar k = 0; k < LRPS; k++) begin : g_extra
        assign extra_off_lrp[t][i][k] = !(out_cand[t].extra[i] && line_past.lrp.valid[k]) ||
            out_cand[t].extra_pos[i] != line_past.lrp.pos[k];
      end
    end
  end

  a_lrp_distinct :
  assert property (in_valid |-> &lrp_apart);

  a_slots_hit_apart :
  assert property (fold_valid |-> &hits_apart);

  a_t1_one_slot_located :
  assert property (fold_valid && !fold.t_m1 |-> second_located == '0);

  a_t1_one_slot :
  assert property (out_valid && !line_past.t_m1 |-> second_extra == '0);

  a_pattern_limit :
  assert property (out_valid |-> &in_limit);

  a_flips_valid_lrps :
  assert property (out_valid |-> &flips_on_valid);

  a_metric_bound :
  assert property (out_valid |-> &metric_bounded);

  a_extras_apart :
  assert property (out_valid |-> &extras_apart);

  a_extra_unshortened :
  assert property (out_valid |-> &extra_unshortened);

  a_extra_off_lrp :
  assert property (out_valid |-> &extra_off_lrp);

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
