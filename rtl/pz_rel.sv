// =============================================================================
// pz_rel.sv : decision, reliability and extrinsic output
// =============================================================================

module pz_rel
  import pz_pkg::*;
  import pz_eng_pkg::*;
#(
    parameter type line_t = rel_line_t,
    parameter type beat_t = eng_beat_t,
    parameter type rsp_t  = eng_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // decoded line, REL_LAT cycles ahead of its sol beat
    input logic  line_valid,
    input line_t line_req,

    // line buffer beat, response REL_OUT_LAT cycles later
    input logic  beat_valid,
    input beat_t beat_req,

    // bypass beat, passed to the output REL_OUT_LAT cycles later, mags unread
    input logic  pass_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_t pass_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    output logic out_valid,
    output rsp_t out_rsp
);

  // ===========================================================================
  // Types and helpers
  // ===========================================================================

  localparam int GROUP = 4;
  localparam int GROUPS = PATTERNS / GROUP;
  localparam int CORRECTIONS = CORR_SLOTS * PATTERNS;
  localparam int ENTRIES = LRPS + CORRECTIONS;

  // A masked-out candidate ranks after every other. Trees that need no index
  // give every candidate index zero, so their comparators shrink to the metric.
  typedef struct packed {
    logic             none;
    logic [MET_W-1:0] metric;
    logic [PAT_W-1:0] index;
  } rank_t;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    rule_t              rule;
    logic [BETA_W-1:0]  beta;
    logic [GAMMA_W-1:0] gamma;
    logic               syn_zero;
  } line_ctx_t;

  // what the last three stages need of a line, correction entry 2p + i
  // being slot i of pattern p
  typedef struct packed {
    line_ctx_t                         ctx;
    logic [LRPS-1:0]                   lrp_valid;
    logic [LRPS-1:0][POS_W-1:0]        lrp_pos;
    logic [CORRECTIONS-1:0]            extra;      // valid and with an extra flip
    logic [CORRECTIONS-1:0][POS_W-1:0] extra_pos;
    rank_t                             best;       // Cd
    logic [LRPS-1:0]                   best_flip;
    logic [CORRECTIONS-1:0]            best_hit;   // Cd flips the entry's position
    logic [ENTRIES-1:0][PATTERNS-1:0]  differ;     // candidate differs from Cd at entry
  } carry_t;

  function automatic rank_t least_of_four(input rank_t [GROUP-1:0] ranks);
    rank_t low;
    rank_t high;
    low  = ranks[0] <= ranks[1] ? ranks[0] : ranks[1];
    high = ranks[2] <= ranks[3] ? ranks[2] : ranks[3];
    return low <= high ? low : high;
  endfunction

  function automatic logic [F_W-1:0] gap(input logic [MET_W-1:0] competitor,
                                         input logic [MET_W-1:0] best);
    logic [MET_W-1:0] diff;
    diff = competitor - best;
    return diff > MET_W'(F_MAX) ? F_W'(F_MAX) : diff[F_W-1:0];
  endfunction

  // ===========================================================================
  // D1: Cd group winners, candidates flipping each correction entry
  // ===========================================================================

  cand_t     [   PATTERNS-1:0]            in_cand;
  line_ctx_t                              in_ctx;
  logic      [CORRECTIONS-1:0]            in_extra;
  logic      [CORRECTIONS-1:0][POS_W-1:0] in_extra_pos;

  // Fields of a rejected pattern are forced to zero so that they never match.
  always_comb begin
    for (int t = 0; t < PATTERNS; t++) begin
      in_cand[t] = line_req.cand[t].valid ? line_req.cand[t] : '0;
      for (int i = 0; i < CORR_SLOTS; i++) begin
        in_extra[CORR_SLOTS*t+i]     = in_cand[t].extra[i];
        in_extra_pos[CORR_SLOTS*t+i] = in_cand[t].extra_pos[i];
      end
    end
    in_ctx.seq      = line_req.seq;
    in_ctx.rule     = line_req.rule;
    in_ctx.beta     = line_req.beta;
    in_ctx.gamma    = line_req.gamma;
    in_ctx.syn_zero = line_req.syn_zero;
  end

  logic                                      d1_valid;
  line_ctx_t                                 d1_ctx;
  logic      [       LRPS-1:0]               d1_lrp_valid;
  logic      [       LRPS-1:0][   POS_W-1:0] d1_lrp_pos;
  cand_t     [   PATTERNS-1:0]               d1_cand;
  rank_t     [     GROUPS-1:0]               d1_group;
  logic      [CORRECTIONS-1:0][PATTERNS-1:0] d1_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= line_valid && !(abort_valid && line_req.seq == abort_seq);
    end
  end

  rank_t [GROUPS-1:0][GROUP-1:0] best_ranks;

  always_comb begin
    for (int c = 0; c < PATTERNS; c++) begin
      best_ranks[c/GROUP][c%GROUP].none   = !in_cand[c].valid;
      best_ranks[c/GROUP][c%GROUP].metric = in_cand[c].metric;
      best_ranks[c/GROUP][c%GROUP].index  = PAT_W'(c);
    end
  end

  // The two slots of one candidate never name the same position, and no slot
  // names an LRP, so a candidate flips a correction entry's position exactly
  // when one of its own slots matches it.
  logic [CORRECTIONS-1:0][CORRECTIONS-1:0] slot_same;
  logic [CORRECTIONS-1:0][PATTERNS-1:0] hit;

  // One comparator serves both orders. The mirror is assigned in the same
  // pass, because the simulator otherwise keeps the index arithmetic of every
  // pair and evaluates all of it each cycle.
  always_comb begin
    for (int a = 0; a < CORRECTIONS; a++) begin
      slot_same[a][a] = in_extra[a];
      for (int b = a + 1; b < CORRECTIONS; b++) begin
        slot_same[a][b] = in_extra[a] && in_extra[b] && in_extra_pos[a] == in_extra_pos[b];
        slot_same[b][a] = slot_same[a][b];
      end
    end
    for (int e = 0; e < CORRECTIONS; e++) begin
      for (int c = 0; c < PATTERNS; c++) begin
        hit[e][c] = slot_same[e][CORR_SLOTS*c] | slot_same[e][CORR_SLOTS*c+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    d1_ctx       <= in_ctx;
    d1_lrp_valid <= line_req.lrp.valid;
    d1_lrp_pos   <= line_req.lrp.pos;
    d1_cand      <= in_cand;
    for (int g = 0; g < GROUPS; g++) begin
      d1_group[g] <= least_of_four(best_ranks[g]);
    end
    d1_hit <= hit;
  end

  // ===========================================================================
  // D2: Cd
  // ===========================================================================

  logic                                      d2_valid;
  line_ctx_t                                 d2_ctx;
  logic      [       LRPS-1:0]               d2_lrp_valid;
  logic      [       LRPS-1:0][   POS_W-1:0] d2_lrp_pos;
  cand_t     [   PATTERNS-1:0]               d2_cand;
  rank_t                                     d2_best;
  logic      [CORRECTIONS-1:0][PATTERNS-1:0] d2_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid && !(abort_valid && d1_ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    d2_ctx       <= d1_ctx;
    d2_lrp_valid <= d1_lrp_valid;
    d2_lrp_pos   <= d1_lrp_pos;
    d2_cand      <= d1_cand;
    d2_best      <= least_of_four(d1_group);
    d2_hit       <= d1_hit;
  end

  // ===========================================================================
  // D3: where each candidate differs from Cd
  // ===========================================================================

  logic   [       LRPS-1:0] best_flip;
  logic   [CORRECTIONS-1:0] best_hit;
  carry_t                   d3_next;

  always_comb begin
    best_flip = d2_cand[d2_best.index].lrp_flip;
    for (int e = 0; e < CORRECTIONS; e++) begin
      best_hit[e] = d2_hit[e][d2_best.index];
    end

    d3_next.ctx       = d2_ctx;
    d3_next.lrp_valid = d2_lrp_valid;
    d3_next.lrp_pos   = d2_lrp_pos;
    d3_next.best      = d2_best;
    d3_next.best_flip = best_flip;
    d3_next.best_hit  = best_hit;
    for (int t = 0; t < PATTERNS; t++) begin
      for (int i = 0; i < CORR_SLOTS; i++) begin
        d3_next.extra[CORR_SLOTS*t+i]     = d2_cand[t].valid && d2_cand[t].extra[i];
        d3_next.extra_pos[CORR_SLOTS*t+i] = d2_cand[t].extra_pos[i];
      end
    end

    // LRP i, then correction entry e
    for (int c = 0; c < PATTERNS; c++) begin
      for (int i = 0; i < LRPS; i++) begin
        d3_next.differ[i][c] = d2_cand[c].valid && (d2_cand[c].lrp_flip[i] ^ best_flip[i]);
      end
      for (int e = 0; e < CORRECTIONS; e++) begin
        d3_next.differ[LRPS+e][c] = d2_cand[c].valid && (d2_hit[e][c] ^ best_hit[e]);
      end
    end
  end

  // Cc candidates: flip set differs from that of Cd. Every flip of a candidate
  // lies on an entry, so a difference anywhere shows on one.
  logic [PATTERNS-1:0] other_set;

  always_comb begin
    for (int c = 0; c < PATTERNS; c++) begin
      other_set[c] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        other_set[c] = other_set[c] | d3_next.differ[j][c];
      end
    end
  end

  logic                             d3_valid;
  carry_t                           d3_carry;
  logic   [PATTERNS-1:0]            d3_other;
  logic   [PATTERNS-1:0][MET_W-1:0] d3_metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid <= 1'b0;
    end else begin
      d3_valid <= d2_valid && !(abort_valid && d2_ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    d3_carry <= d3_next;
    d3_other <= other_set;
    for (int c = 0; c < PATTERNS; c++) begin
      d3_metric[c] <= d2_cand[c].metric;
    end
  end

  // ===========================================================================
  // D4 and D5: smallest metric among the differing candidates
  // ===========================================================================

  logic                             d4_valid;
  carry_t                           d4_carry;
  rank_t  [ENTRIES-1:0][GROUPS-1:0] d4_group;
  rank_t  [ GROUPS-1:0]             d4_other_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d4_valid <= 1'b0;
    end else begin
      d4_valid <= d3_valid && !(abort_valid && d3_carry.ctx.seq == abort_seq);
    end
  end

  rank_t [ENTRIES-1:0][GROUPS-1:0][GROUP-1:0] entry_ranks;
  rank_t [ GROUPS-1:0][ GROUP-1:0]            other_ranks;

  // The simulator leaves this loop rolled unless told, and then divides on
  // every pass to find the group of each entry.
  always_comb begin
    /* verilator unroll_full */
    for (int c = 0; c < PATTERNS; c++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_ranks[e][c/GROUP][c%GROUP].none   = !d3_carry.differ[e][c];
        entry_ranks[e][c/GROUP][c%GROUP].metric = d3_metric[c];
        entry_ranks[e][c/GROUP][c%GROUP].index  = '0;
      end
      other_ranks[c/GROUP][c%GROUP].none   = !d3_other[c];
      other_ranks[c/GROUP][c%GROUP].metric = d3_metric[c];
      other_ranks[c/GROUP][c%GROUP].index  = PAT_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    d4_carry <= d3_carry;
    for (int g = 0; g < GROUPS; g++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        d4_group[e][g] <= least_of_four(entry_ranks[e][g]);
      end
      d4_other_group[g] <= least_of_four(other_ranks[g]);
    end
  end

  logic                 d5_valid;
  carry_t               d5_carry;
  rank_t  [ENTRIES-1:0] d5_least;
  rank_t                d5_other;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d5_valid <= 1'b0;
    end else begin
      d5_valid <= d4_valid && !(abort_valid && d4_carry.ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    d5_carry <= d4_carry;
    for (int e = 0; e < ENTRIES; e++) begin
      d5_least[e] <= least_of_four(d4_group[e]);
    end
    d5_other <= least_of_four(d4_other_group);
  end

  // ===========================================================================
  // D6: decision record
  // ===========================================================================

  rel_dec_t dec_next;

  always_comb begin
    logic                   codeword;
    logic                   simplified;
    logic       [  F_W-1:0] other_f;
    logic       [PAT_W-1:0] other_index;
    rel_entry_t             entry;

    codeword = !d5_carry.best.none;
    simplified = d5_carry.ctx.rule == RULE_SIMPLIFIED;
    other_f = gap(d5_other.metric, d5_carry.best.metric);
    other_index = d5_other.index;

    dec_next.seq = d5_carry.ctx.seq;
    dec_next.f_default = simplified && d5_carry.ctx.syn_zero ? d5_carry.ctx.gamma
                                                              : d5_carry.ctx.beta;

    for (int e = 0; e < ENTRIES; e++) begin
      logic present;
      entry.flip = 1'b0;
      if (e < LRPS) begin
        present    = d5_carry.lrp_valid[e];
        entry.pos  = d5_carry.lrp_pos[e];
        entry.flip = codeword && d5_carry.best_flip[e];
      end else begin
        present    = d5_carry.extra[e-LRPS];
        entry.pos  = d5_carry.extra_pos[e-LRPS];
        entry.flip = codeword && d5_carry.best_hit[e-LRPS];
      end

      // With the simplified rule only Cc counts, and it is one of the
      // candidates already marked as differing here.
      if (simplified) begin
        entry.on = present && !d5_other.none && d5_carry.differ[e][other_index];
        entry.f  = other_f;
      end else begin
        entry.on = present && !d5_least[e].none;
        entry.f  = gap(d5_least[e].metric, d5_carry.best.metric);
      end
      entry.on = entry.on && codeword && !(simplified && d5_carry.ctx.syn_zero);

      if (e < LRPS) begin
        dec_next.lrp[e] = entry;
      end else begin
        dec_next.extra[e-LRPS] = entry;
      end
    end
  end

  logic     d6_valid;
  rel_dec_t d6_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d6_valid <= 1'b0;
    end else begin
      d6_valid <= d5_valid && !(abort_valid && d5_carry.ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    d6_dec <= dec_next;
  end

  // ===========================================================================
  // O1: F and Cd of each lane
  // ===========================================================================

  // The decision arrives with the sol beat and is held for the rest of the
  // line. A line with no decision (unfinished or orphaned beats) is dropped.
  rel_dec_t dec_held;
  logic     alive_held;
  rel_dec_t dec_now;
  logic     alive_now;

  assign dec_now   = beat_req.sol ? d6_dec : dec_held;
  assign alive_now = beat_req.sol ? d6_valid : alive_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_held <= 1'b0;
    end else if (beat_valid) begin
      alive_held <= alive_now && !beat_req.eol;
    end else if (abort_valid && dec_held.seq == abort_seq) begin
      alive_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_req.sol) begin
      dec_held <= d6_dec;
    end
  end

  logic [LANES-1:0][F_W-1:0] lane_f;
  logic [LANES-1:0]          lane_gap;
  logic [LANES-1:0]          lane_flip;
  logic [LANES-1:0]          lane_fixed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [POS_W-1:0] pos;
      logic [  F_W-1:0] f_or;
      logic             f_hit;
      pos             = {beat_req.beat, LANE_W'(lane)};
      f_or            = '0;
      f_hit           = 1'b0;
      lane_flip[lane] = 1'b0;
      for (int i = 0; i < LRPS; i++) begin
        if (dec_now.lrp[i].pos == pos) begin
          f_hit           = f_hit | dec_now.lrp[i].on;
          f_or            = f_or | (dec_now.lrp[i].on ? dec_now.lrp[i].f : '0);
          lane_flip[lane] = lane_flip[lane] | dec_now.lrp[i].flip;
        end
      end
      // Entries on one position always carry the same f and flip, so OR
      // merges them.
      for (int t = 0; t < CORRECTIONS; t++) begin
        if (dec_now.extra[t].pos == pos) begin
          f_hit           = f_hit | dec_now.extra[t].on;
          f_or            = f_or | (dec_now.extra[t].on ? dec_now.extra[t].f : '0);
          lane_flip[lane] = lane_flip[lane] | dec_now.extra[t].flip;
        end
      end
      lane_f[lane]     = f_hit ? f_or : dec_now.f_default;
      lane_gap[lane]   = f_hit;
      lane_fixed[lane] = beat_req.ctx.void_line || SHORT_LANES_W'(lane) < beat_req.short_lanes;
    end
  end

  logic                         o2_valid;
  logic                         o2_sol;
  logic                         o2_eol;
  logic [BEAT_W-1:0]            o2_beat;
  logic [ SEQ_W-1:0]            o2_seq;
  logic [ LANES-1:0][  R_W-1:0] o2_r;
  logic [ LANES-1:0][  F_W-1:0] o2_f;
  logic [ LANES-1:0]            o2_gap;
  logic [ LANES-1:0]            o2_d;
  logic [ LANES-1:0]            o2_y;
  logic [ LANES-1:0][MAG_W-1:0] o2_mag;
  logic [ LANES-1:0]            o2_fixed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o2_valid <= 1'b0;
    end else begin
      o2_valid <= beat_valid && alive_now && !(abort_valid && beat_req.ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    o2_sol   <= beat_req.sol;
    o2_eol   <= beat_req.eol;
    o2_beat  <= beat_req.beat;
    o2_seq   <= beat_req.ctx.seq;
    o2_r     <= beat_req.r;
    o2_f     <= lane_f;
    o2_gap   <= lane_gap;
    o2_d     <= beat_req.y ^ lane_flip;
    o2_y     <= beat_req.y;
    o2_mag   <= beat_req.mag;
    o2_fixed <= lane_fixed;
  end

  // ===========================================================================
  // O2: W = sat31(F*(1 - 2*Cd) - R') and the soft value
  // ===========================================================================

  // The soft value is F*d where F is a measured gap, and sat63(R' + F*d)
  // where F is beta or gamma.
  logic [LANES-1:0][   W_W-1:0] lane_w;
  logic [LANES-1:0]             lane_d;
  logic [LANES-1:0][SOFT_W-1:0] lane_soft;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] signed_f;
      logic signed [SUM_W-1:0] signed_rp;
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] soft_sum;
      signed_f  = o2_d[lane] ? -SUM_W'(o2_f[lane]) : SUM_W'(o2_f[lane]);
      signed_rp = o2_y[lane] ? -SUM_W'(o2_mag[lane]) : SUM_W'(o2_mag[lane]);
      sum       = signed_f - signed_rp;
      soft_sum  = o2_gap[lane] ? signed_f : signed_rp + signed_f;
      if (o2_fixed[lane]) begin
        lane_w[lane]    = W_W'(W_MAX);
        lane_d[lane]    = 1'b0;
        lane_soft[lane] = SOFT_W'(SOFT_MAX);
      end else begin
        lane_w[lane] = sum > SUM_W'(W_MAX) ? W_W'(W_MAX) :
                       sum < -SUM_W'(W_MAX) ? W_W'(-W_MAX) : sum[W_W-1:0];
        lane_d[lane] = o2_d[lane];
        lane_soft[lane] = soft_sum > SUM_W'(SOFT_MAX) ? SOFT_W'(SOFT_MAX) :
                          soft_sum < -SUM_W'(SOFT_MAX) ? SOFT_W'(-SOFT_MAX) :
                          soft_sum[SOFT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Bypass beats
  // ===========================================================================

  // A bypass beat skips the lane lookup and W and joins the output register.
  // Its y holds the input D, and W and the soft value are zero except on
  // shortened lanes and void lines.
  logic                       p2_valid;
  logic                       p2_sol;
  logic                       p2_eol;
  logic [BEAT_W-1:0]          p2_beat;
  logic [ SEQ_W-1:0]          p2_seq;
  logic [ LANES-1:0][R_W-1:0] p2_r;
  logic [ LANES-1:0]          p2_d;
  logic [ LANES-1:0]          p2_fixed;
  logic [ LANES-1:0]          pass_fixed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pass_fixed[lane] = pass_req.ctx.void_line || SHORT_LANES_W'(lane) < pass_req.short_lanes;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= pass_valid && !(abort_valid && pass_req.ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    p2_sol   <= pass_req.sol;
    p2_eol   <= pass_req.eol;
    p2_beat  <= pass_req.beat;
    p2_seq   <= pass_req.ctx.seq;
    p2_r     <= pass_req.r;
    p2_d     <= pass_req.y & ~pass_fixed;
    p2_fixed <= pass_fixed;
  end

  logic [LANES-1:0][   W_W-1:0] pass_w;
  logic [LANES-1:0][SOFT_W-1:0] pass_soft;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pass_w[lane]    = p2_fixed[lane] ? W_W'(W_MAX) : '0;
      pass_soft[lane] = p2_fixed[lane] ? SOFT_W'(SOFT_MAX) : '0;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= o2_valid && !(abort_valid && o2_seq == abort_seq) ||
          p2_valid && !(abort_valid && p2_seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    out_rsp.sol        <= p2_valid ? p2_sol : o2_sol;
    out_rsp.eol        <= p2_valid ? p2_eol : o2_eol;
    out_rsp.beat       <= p2_valid ? p2_beat : o2_beat;
    out_rsp.seq        <= p2_valid ? p2_seq : o2_seq;
    out_rsp.r          <= p2_valid ? p2_r : o2_r;
    out_rsp.w          <= p2_valid ? pass_w : lane_w;
    out_rsp.d          <= p2_valid ? p2_d : lane_d;
    out_rsp.soft_value <= p2_valid ? pass_soft : lane_soft;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // The checking functions below set a flag and never return from inside a
  // loop. The simulator unrolls such a loop into nested code about twice the
  // size, and evaluates it for every engine on every cycle.

  // Copies of one position, from several patterns or from an LRP and a
  // correction, must give the lane lookup one F and one flip.
  function automatic logic entries_agree(input rel_entry_t [ENTRIES-1:0] all,
                                         input logic [ENTRIES-1:0] present);
    logic agree;
    agree = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (present[a] && present[b] && all[a].pos == all[b].pos &&
            (all[a].on != all[b].on || all[a].flip != all[b].flip ||
             all[a].on && all[a].f != all[b].f)) begin
          agree = 1'b0;
        end
      end
    end
    return agree;
  endfunction

  function automatic logic differs_anywhere(input logic [ENTRIES-1:0][PATTERNS-1:0] differ,
                                            input logic [PAT_W-1:0] index);
    logic differs;
    differs = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (differ[e][index]) begin
        differs = 1'b1;
      end
    end
    return differs;
  endfunction

  // an absent entry must stay out of the lane lookup
  function automatic logic absent_quiet(input rel_entry_t [ENTRIES-1:0] all,
                                        input logic [ENTRIES-1:0] present);
    logic quiet;
    quiet = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!present[e] && (all[e].on || all[e].flip)) begin
        quiet = 1'b0;
      end
    end
    return quiet;
  endfunction

  // Slots of a valid candidate name distinct positions off the valid LRPs,
  // because the pattern decoder folds a correction on an LRP into lrp_flip.
  function automatic logic slots_apart(input logic [LRPS-1:0] set_valid,
                                       input logic [LRPS-1:0][POS_W-1:0] set_pos,
                                       input cand_t [PATTERNS-1:0] cands);
    logic apart;
    apart = 1'b1;
    for (int t = 0; t < PATTERNS; t++) begin
      for (int i = 0; i < CORR_SLOTS; i++) begin
        if (cands[t].valid && cands[t].extra[i]) begin
          for (int j = 0; j < LRPS; j++) begin
            if (set_valid[j] && set_pos[j] == cands[t].extra_pos[i]) begin
              apart = 1'b0;
            end
          end
          if (i > 0 && cands[t].extra[0] && cands[t].extra_pos[0] == cands[t].extra_pos[i]) begin
            apart = 1'b0;
          end
        end
      end
    end
    return apart;
  endfunction

  function automatic logic any_entry_on(input rel_entry_t [ENTRIES-1:0] all);
    logic on;
    on = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (all[e].on) begin
        on = 1'b1;
      end
    end
    return on;
  endfunction

  // ---------------------------------------------------------------------------
  // Source of each soft value
  // ---------------------------------------------------------------------------

  // The line kind and the lane flags follow the decision to the output
  // register. The assertions below and the soft value's cover points read them.
  typedef struct packed {
    logic codeword;
    logic gamma;
  } line_kind_t;

  line_kind_t             d6_kind;
  line_kind_t             kind_held;
  line_kind_t             kind_now;
  line_kind_t             o2_kind;
  logic                   d6_gap;
  logic       [LANES-1:0] out_gap;
  logic       [LANES-1:0] out_fixed;

  // read by the soft value's cover checker only
  /* verilator lint_off UNUSEDSIGNAL */
  line_kind_t             out_kind;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   d3_best_differs;
  logic                   d6_agree;
  logic                   d6_quiet;
  logic                   d6_shared_same;
  logic                   d6_shared_cross;

  assign d3_best_differs = differs_anywhere(d3_carry.differ, d3_carry.best.index);
  assign kind_now = beat_req.sol ? d6_kind : kind_held;
  assign d6_gap = any_entry_on({d6_dec.extra, d6_dec.lrp});

  always_ff @(posedge clk) begin
    d6_kind.codeword <= !d5_carry.best.none;
    d6_kind.gamma    <= d5_carry.ctx.rule == RULE_SIMPLIFIED && d5_carry.ctx.syn_zero;
    if (beat_valid && beat_req.sol) begin
      kind_held <= d6_kind;
    end
    o2_kind   <= kind_now;
    out_kind  <= o2_kind;
    out_gap   <= p2_valid ? '0 : o2_gap;
    out_fixed <= p2_valid ? p2_fixed : o2_fixed;
  end

  // The checks of the decision record are formed as the record is loaded,
  // and only for a valid line. Their pair loops, evaluated on every cycle,
  // took up to half of a terminal top run in the simulator.
  always_ff @(posedge clk) begin
    if (d5_valid) begin
      d6_agree <= entries_agree(
          {dec_next.extra, dec_next.lrp}, {d5_carry.extra, d5_carry.lrp_valid}
      );
      d6_quiet <= absent_quiet(
          {dec_next.extra, dec_next.lrp}, {d5_carry.extra, d5_carry.lrp_valid}
      );
      d6_shared_same <= shared_position(dec_next.extra, d5_carry.extra, 1'b0);
      d6_shared_cross <= shared_position(dec_next.extra, d5_carry.extra, 1'b1);
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // every decision meets the sol beat of its own line
  a_dec_meets_sol :
  assert property (d6_valid |-> beat_valid && beat_req.sol && beat_req.ctx.seq == d6_dec.seq);

  a_slots_apart :
  assert property (line_valid |-> slots_apart(line_req.lrp.valid, line_req.lrp.pos, line_req.cand));

  a_entries_agree :
  assert property (d6_valid |-> d6_agree);

  a_absent_quiet :
  assert property (d6_valid |-> d6_quiet);

  // Cd never differs from itself
  a_best_not_other :
  assert property (d3_valid && !d3_carry.best.none |-> !d3_other[d3_carry.best.index] &&
                   !d3_best_differs);

  // the held decision belongs to the line of the beat
  a_dec_held_line :
  assert property (beat_valid && alive_now |-> beat_req.ctx.seq == dec_now.seq);

  // a shortened position never flips
  a_short_kept :
  assert property (beat_valid && alive_now |-> (lane_flip & lane_fixed) == '0 ||
                   beat_req.ctx.void_line);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_gap
    a_gap_positive :
    assert property (d5_valid && !d5_least[e].none |-> d5_least[e].metric >= d5_carry.best.metric);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_w
    a_w_range :
    assert property (out_valid |-> out_rsp.w[lane] != W_W'(-(W_MAX + 1)));
  end

  // Pattern 0 flips nothing, so a zero syndrome always gives a codeword and a
  // gamma line never falls back to beta.
  a_zero_syndrome_codeword :
  assert property (d5_valid && d5_carry.ctx.syn_zero |-> !d5_carry.best.none);

  // no gap on a line with no codeword or on a gamma line
  a_constant_line :
  assert property (d6_valid && (!d6_kind.codeword || d6_kind.gamma) |-> !d6_gap);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_soft
    a_soft_range :
    assert property (out_valid |-> out_rsp.soft_value[lane] != SOFT_W'(-(SOFT_MAX + 1)));

    a_soft_fixed :
    assert property (out_valid && out_fixed[lane] |-> out_rsp.soft_value[lane] == SOFT_W'(SOFT_MAX));

    // a gap F*d is zero or has the sign of d
    a_soft_gap_sign :
    assert property (out_valid && out_gap[lane] && !out_fixed[lane] && out_rsp.soft_value[lane] != '0
                     |-> out_rsp.soft_value[lane][SOFT_W-1] == out_rsp.d[lane]);
  end

  // a bypass beat and a decoded beat never meet at the output
  a_one_source :
  assert property (!(o2_valid && p2_valid));

  a_out_framing :
  assert property (out_valid && !out_rsp.sol |-> $past(
      out_valid && !out_rsp.eol
  ) && out_rsp.seq == $past(
      out_rsp.seq
  ));

  // ---------------------------------------------------------------------------
  // Correction entries of double-error-correcting lines
  // ---------------------------------------------------------------------------

  // Two present correction entries of different patterns on one position, in
  // the same slot or in different slots.
  function automatic logic shared_position(input rel_entry_t [CORRECTIONS-1:0] extra,
                                           input logic [CORRECTIONS-1:0] present,
                                           input logic other_slot);
    logic shared;
    shared = 1'b0;
    for (int a = 0; a < CORRECTIONS; a++) begin
      for (int b = a + 1; b < CORRECTIONS; b++) begin
        if (present[a] && present[b] && a / CORR_SLOTS != b / CORR_SLOTS &&
            extra[a].pos == extra[b].pos && (a % CORR_SLOTS != b % CORR_SLOTS) == other_slot) begin
          shared = 1'b1;
        end
      end
    end
    return shared;
  endfunction

  logic [      PAT_W-1:0] d6_best_index;
  logic                   d6_simplified;
  logic                   d6_cd_two;
  logic [CORRECTIONS-1:0] d6_slot_on;
  logic [CORRECTIONS-1:0] d6_foreign_flip;

  always_ff @(posedge clk) begin
    d6_best_index <= d5_carry.best.index;
    d6_simplified <= d5_carry.ctx.rule == RULE_SIMPLIFIED;
    d6_cd_two <= !d5_carry.best.none && d5_carry.extra[CORR_SLOTS*d5_carry.best.index] &&
        d5_carry.extra[CORR_SLOTS*d5_carry.best.index+1];
  end

  always_comb begin
    for (int e = 0; e < CORRECTIONS; e++) begin
      d6_slot_on[e]      = d6_dec.extra[e].on && e % CORR_SLOTS == 1;
      d6_foreign_flip[e] = d6_dec.extra[e].flip && PAT_W'(e / CORR_SLOTS) != d6_best_index;
    end
  end

  // Cd flips two positions outside the LRPs
  c_cd_two_corrections :
  cover property (d6_valid && d6_cd_two);

  c_slot1_gap_competitor :
  cover property (d6_valid && |d6_slot_on && !d6_simplified);

  c_slot1_gap_simplified :
  cover property (d6_valid && |d6_slot_on && d6_simplified);

  c_shared_same_slot :
  cover property (d6_valid && d6_shared_same);

  c_shared_cross_slot :
  cover property (d6_valid && d6_shared_cross);

  // another pattern's entry carries a flip of Cd
  c_flip_copy :
  cover property (d6_valid && |d6_foreign_flip);

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
