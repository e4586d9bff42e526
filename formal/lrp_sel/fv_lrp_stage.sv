// =============================================================================
// fv_lrp_stage.sv : selector stages against their own references
// =============================================================================

module fv_lrp_stage
  import pz_pkg::*;
#(
    parameter int N_MAX      = 32,
    parameter int MAG_FREE_W = MAG_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         in_sol,
    input logic                         in_eol,
    input logic [BEAT_W-1:0]            in_beat,
    input logic [ LANES-1:0][MAG_W-1:0] in_mag,
    input logic [ LANES-1:0]            in_excl,
    input logic [LANE_W-1:0]            probe_lane,
    input logic [       2:0]            probe_entry,
    input logic                         probe_half,
    // stage inputs taken free by the script, each with its contract assumed
    input logic [ 3:0][3:0][14:0]       s1_free,
    input logic [      3:0][14:0]       s3_free,
    input logic                         s3_valid_free,
    input logic                         s3_sol_free,
    input logic                         s3_eol_free,
    input logic [BEAT_W-1:0]            s3_beat_free
);

  localparam int B_MAX = b_max(N_MAX);
  localparam int KEY_W = 1 + MAG_W + POS_W;
  localparam int RANK_W = 4;

  typedef logic [KEY_W-1:0] key_t;
  typedef key_t [LRPS-1:0] list_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                   out_valid;
  lrp_set_t               out_lrp;
  list_t    [3:0]         s1_best;
  list_t    [1:0]         s2_best;
  list_t                  s3_best;
  list_t                  line_best;
  logic                   dut_line_open;
  logic                   dut_s3_valid;
  logic                   dut_s3_sol;

  pz_lrp_sel u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sol   (in_sol),
      .in_eol   (in_eol),
      .in_beat  (in_beat),
      .in_mag   (in_mag),
      .in_excl  (in_excl),
      .out_valid(out_valid),
      .out_lrp  (out_lrp),
      // stage lists exposed by the proof script, one of them cut to an input
`ifdef MERGE
      .s1_best  (s1_free),
`else
      .s1_best  (s1_best),
`endif
`ifdef ACCUMULATE
      .s3_best  (s3_free),
      .s3_valid (s3_valid_free),
      .s3_sol   (s3_sol_free),
`elsif FRAMING
      .s3_best  (s3_best),
      .s3_valid (dut_s3_valid),
      .s3_sol   (dut_s3_sol),
`else
      .s3_best  (s3_best),
`endif
      .s2_best  (s2_best),
      .line_best(line_best),
      .line_open(dut_line_open)
  );

`ifdef MERGE
  assign s1_best = s1_free;
`endif

`ifdef ACCUMULATE
  assign s3_best = s3_free;
`endif

  // ===========================================================================
  // Key order
  // ===========================================================================

  function automatic key_t key_of(input logic excl, input logic [MAG_W-1:0] mag,
                                  input logic [POS_W-1:0] pos);
    return {excl, mag, pos};
  endfunction

  function automatic logic [POS_W-1:0] pos_of(input key_t key);
    return key[POS_W-1:0];
  endfunction

  function automatic logic ascending(input list_t list);
    return list[0] < list[1] && list[1] < list[2] && list[2] < list[3];
  endfunction

  // rank of one entry among the eight of two lists
  function automatic logic [RANK_W-1:0] rank_in(input list_t first, input list_t second,
                                                input key_t key);
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int i = 0; i < LRPS; i++) begin
      rank += RANK_W'(first[i] < key);
      rank += RANK_W'(second[i] < key);
    end
    return rank;
  endfunction

  function automatic key_t entry_of(input list_t first, input list_t second,
                                    input logic [2:0] entry);
    return entry[2] ? second[entry[1:0]] : first[entry[1:0]];
  endfunction

  // ===========================================================================
  // Input beat keys
  // ===========================================================================

  key_t [LANES-1:0] beat_keys;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_keys[lane] = key_of(in_excl[lane], in_mag[lane], POS_W'(int'(in_beat) * LANES + lane));
    end
  end

  // The beat index follows the lists, which are not reset either.
  logic [2:0][BEAT_W-1:0] pipe_beat;

  always_ff @(posedge clk) begin
    pipe_beat <= {pipe_beat[1:0], in_beat};
  end

  // ===========================================================================
  // Group stage reference
  // ===========================================================================

  // The probe lane's rank among the eight keys of its group. Positions are
  // distinct, so the ranks of a group are 0 to 7 and the probe of rank r < 4
  // must be entry r of the group's list one cycle later.
  logic [       1:0] group_probe;
  logic [RANK_W-1:0] group_rank;
  logic [       1:0] group_probe_q;
  logic [RANK_W-1:0] group_rank_q;
  key_t              group_key_q;

  assign group_probe = probe_lane[LANE_W-1:3];

  always_comb begin
    group_rank = '0;
    for (int a = 0; a < 8; a++) begin
      group_rank += RANK_W'(beat_keys[{group_probe, 3'(a)}] < beat_keys[probe_lane]);
    end
  end

  always_ff @(posedge clk) begin
    group_probe_q <= group_probe;
    group_rank_q  <= group_rank;
    group_key_q   <= beat_keys[probe_lane];
  end

  logic group_match;
  logic group_contract;

  assign group_match = group_rank_q >= RANK_W'(LRPS) ||
                       s1_best[group_probe_q][group_rank_q[1:0]] == group_key_q;

  // every group list is ascending and holds keys of its own group and beat
  always_comb begin
    group_contract = 1'b1;
    for (int g = 0; g < 4; g++) begin
      group_contract &= ascending(s1_best[g]);
      for (int i = 0; i < LRPS; i++) begin
        group_contract &= pos_of(s1_best[g][i]) >> 3 == POS_W'({pipe_beat[0], 2'(g)});
      end
    end
  end

  // ===========================================================================
  // Merge stage references
  // ===========================================================================

  // Stage 2 merges groups 2h and 2h+1, stage 3 the two halves. The probe is
  // one of the eight input entries, and its rank r < 4 in the union must put
  // it at entry r of the merged list one cycle later.
  logic [RANK_W-1:0] merge2_rank;
  logic [RANK_W-1:0] merge3_rank;
  key_t              merge2_key;
  key_t              merge3_key;
  logic              half_q;
  logic [RANK_W-1:0] merge2_rank_q;
  logic [RANK_W-1:0] merge3_rank_q;
  key_t              merge2_key_q;
  key_t              merge3_key_q;

  assign merge2_key  = entry_of(s1_best[{probe_half, 1'b0}], s1_best[{probe_half, 1'b1}],
                                probe_entry);
  assign merge2_rank = rank_in(s1_best[{probe_half, 1'b0}], s1_best[{probe_half, 1'b1}],
                               merge2_key);
  assign merge3_key  = entry_of(s2_best[0], s2_best[1], probe_entry);
  assign merge3_rank = rank_in(s2_best[0], s2_best[1], merge3_key);

  always_ff @(posedge clk) begin
    half_q        <= probe_half;
    merge2_rank_q <= merge2_rank;
    merge3_rank_q <= merge3_rank;
    merge2_key_q  <= merge2_key;
    merge3_key_q  <= merge3_key;
  end

  logic merge2_match;
  logic merge3_match;
  logic half_contract;

  assign merge2_match = merge2_rank_q >= RANK_W'(LRPS) ||
                        s2_best[half_q][merge2_rank_q[1:0]] == merge2_key_q;
  assign merge3_match = merge3_rank_q >= RANK_W'(LRPS) ||
                        s3_best[merge3_rank_q[1:0]] == merge3_key_q;

  // every half list is ascending and holds lanes of its own half
  always_comb begin
    half_contract = 1'b1;
    for (int h = 0; h < 2; h++) begin
      half_contract &= ascending(s2_best[h]);
      for (int i = 0; i < LRPS; i++) begin
        half_contract &= pos_of(s2_best[h][i]) >> (LANE_W - 1) == POS_W'({pipe_beat[1], 1'(h)});
      end
    end
  end

  // ===========================================================================
  // Line accumulator reference
  // ===========================================================================

  // Line framing at the input, carried to stage 3 with the beat index. A sol
  // opens a line, eol closes it and beats follow in order.
  logic              line_open;
  logic [BEAT_W-1:0] next_beat;
  logic              in_line;

  assign in_line = in_valid && (in_sol || line_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      next_beat <= '0;
    end else if (in_line) begin
      line_open <= !in_eol;
      next_beat <= in_beat + 1'b1;
    end
  end

  typedef struct packed {
    logic valid;
    logic sol;
    logic in_line;
    logic eol;
  } frame_t;

  frame_t [2:0] pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe <= '0;
    end else begin
      pipe <= {pipe[1:0], frame_t'{in_valid, in_valid && in_sol, in_line, in_eol}};
    end
  end

  frame_t            s3;
  logic [BEAT_W-1:0] s3_beat;
  logic              acc_open;
  logic [BEAT_W:0]   acc_beats;

  // The accumulate proof takes stage 3 free, with the framing that the
  // framing proof shows the pipeline keeps.
`ifdef ACCUMULATE
  assign s3.valid   = s3_valid_free;
  assign s3.sol     = s3_valid_free && s3_sol_free;
  assign s3.in_line = s3_valid_free && (s3_sol_free || acc_open);
  assign s3.eol     = s3_eol_free;
  assign s3_beat    = s3_beat_free;
`else
  assign s3      = pipe[2];
  assign s3_beat = pipe_beat[2];
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_open  <= 1'b0;
      acc_beats <= '0;
    end else if (s3.valid) begin
      acc_open  <= s3.in_line && !s3.eol;
      acc_beats <= (BEAT_W + 1)'(s3_beat) + 1'b1;
    end
  end

  // The accumulator takes the beat list on sol and merges later beats in.
  logic              acc_valid_q;
  logic              acc_sol_q;
  logic              acc_merge_q;
  list_t             acc_first_q;
  list_t             line_best_q;
  logic [RANK_W-1:0] acc_rank_q;
  key_t              acc_key_q;
  key_t              acc_key;

  assign acc_key = entry_of(line_best, s3_best, probe_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_sol_q   <= 1'b0;
      acc_merge_q <= 1'b0;
    end else begin
      acc_valid_q <= s3.valid;
      acc_sol_q   <= s3.sol;
      acc_merge_q <= s3.valid && !s3.sol && s3.in_line;
    end
  end

  always_ff @(posedge clk) begin
    acc_first_q <= s3_best;
    line_best_q <= line_best;
    acc_rank_q  <= rank_in(line_best, s3_best, acc_key);
    acc_key_q   <= acc_key;
  end

  logic acc_match;
  logic acc_contract;
  logic beat_contract;

  assign acc_match = acc_sol_q ? line_best == acc_first_q :
                     acc_merge_q ? acc_rank_q >= RANK_W'(LRPS) ||
                                   line_best[acc_rank_q[1:0]] == acc_key_q :
                     acc_valid_q || line_best == line_best_q;

  // an open line's list is ascending and holds only beats already taken
  always_comb begin
    acc_contract = ascending(line_best);
    for (int i = 0; i < LRPS; i++) begin
      acc_contract &= pos_of(line_best[i]) >> LANE_W < POS_W'(acc_beats);
    end
  end

  // a stage 3 beat list is ascending and holds its own beat only
  always_comb begin
    beat_contract = ascending(s3_best);
    for (int i = 0; i < LRPS; i++) begin
      beat_contract &= pos_of(s3_best[i]) >> LANE_W == POS_W'(s3_beat);
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  logic [LRP_LAT-1:0] due;
  logic               out_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      due <= {due[LRP_LAT-2:0], in_line && in_eol};
    end
  end

  always_comb begin
    out_match = 1'b1;
    for (int i = 0; i < LRPS; i++) begin
      out_match &= out_lrp.valid[i] == !line_best[i][KEY_W-1];
      out_match &= out_lrp.mag[i] == line_best[i][KEY_W-2:POS_W];
      out_match &= out_lrp.pos[i] == pos_of(line_best[i]);
    end
  end

  // ===========================================================================
  // Proof
  // ===========================================================================

  logic init = 1'b1;
  logic [1:0] steps = '0;

  always_ff @(posedge clk) begin
    init  <= 1'b0;
    steps <= steps == 2'd3 ? steps : steps + 1'b1;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  logic mag_narrow;

  always_comb begin
    mag_narrow = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      mag_narrow &= int'(in_mag[lane]) < (1 << MAG_FREE_W);
    end
  end

  p_mag_narrow :
  assume property (@(posedge clk) mag_narrow);

  p_beat_range :
  assume property (@(posedge clk) int'(in_beat) < B_MAX);

  p_beat_order :
  assume property (@(posedge clk) !in_line || in_beat == (in_sol ? '0 : next_beat));

  p_line_length :
  assume property (@(posedge clk) !in_line || int'(in_beat) < B_MAX - 1 || in_eol);

`ifdef GROUP

  f_group :
  assert property (@(posedge clk) steps == 2'd0 || group_match);

  f_group_contract :
  assert property (@(posedge clk) steps == 2'd0 || group_contract);

`endif

`ifdef MERGE

  // the group lists are free, with the group stage's contract
  p_group_contract :
  assume property (@(posedge clk) group_contract);

  f_merge2 :
  assert property (@(posedge clk) steps == 2'd0 || merge2_match);

  f_half_contract :
  assert property (@(posedge clk) steps == 2'd0 || half_contract);

  f_merge3 :
  assert property (@(posedge clk) steps < 2'd2 || merge3_match);

  f_beat_contract :
  assert property (@(posedge clk) steps < 2'd2 || beat_contract);

`endif

`ifdef FRAMING

  f_line_open :
  assert property (@(posedge clk) !rst_n || dut_line_open == line_open);

  f_result_due :
  assert property (@(posedge clk) !rst_n || out_valid == due[LRP_LAT-1]);

  f_stage_framing :
  assert property (@(posedge clk) !rst_n || (dut_s3_valid == s3.valid && dut_s3_sol == s3.sol));

`endif

`ifdef ACCUMULATE

  // the beat lists are free, with the merge stages' contract
  p_beat_contract :
  assume property (@(posedge clk) !s3.valid || beat_contract);

  // the stage 3 valid bit is reset with the pipeline
  p_stage_reset :
  assume property (@(posedge clk) rst_n || !s3_valid_free);

  p_stage_order :
  assume property (@(posedge clk) !s3.in_line || (BEAT_W + 1)'(s3_beat) == (s3.sol ? '0 : acc_beats));

  p_stage_length :
  assume property (@(posedge clk) !s3.in_line || int'(s3_beat) < B_MAX - 1 || s3.eol);

  f_accumulate :
  assert property (@(posedge clk) !rst_n || !acc_valid_q || acc_match);

  f_hold :
  assert property (@(posedge clk) !rst_n || acc_valid_q || acc_match);

  f_acc_contract :
  assert property (@(posedge clk) !rst_n || !acc_open || acc_contract);

  f_result :
  assert property (@(posedge clk) !rst_n || !out_valid || out_match);

  c_line_of_max :
  cover property (@(posedge clk) rst_n && out_valid && acc_beats == (BEAT_W + 1)'(B_MAX));

`endif

endmodule
