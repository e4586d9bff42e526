// =============================================================================
// pz_decode_cover.sv : pattern decoder cases and candidates
// =============================================================================

module pz_decode_cover
  import pz_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_t_m1,
    input code_t                   in_code,
    input logic     [ SHORT_W-1:0] in_short,
    input logic     [  BEAT_W-1:0] in_beats_m1,
    input pat_t                    in_patterns,
    input logic     [   M_MAX-1:0] in_syn,
    input logic     [   M_MAX-1:0] in_syn3,
    input logic                    in_par,
    input lrp_set_t                in_lrp,
    input logic                    out_valid,
    input cand_t    [PATTERNS-1:0] out_cand
);

  localparam int HISTORY = 16;
  localparam int FIELDS = 4;
  localparam int ORDER = 1 << M_MAX;

  // Field polynomials with the x^m term, for m = 5 to 8
  localparam int POLY[FIELDS] = '{32'h25, 32'h5B, 32'h83, 32'h11D};

  typedef struct packed {
    logic                                           valid;
    logic                                           t2;
    logic [PAT_W:0]                                 count;
    logic [PATTERNS-1:0]                            ok;
    logic [PATTERNS-1:0][LRPS-1:0]                  lrp_flip;
    logic [PATTERNS-1:0][CORR_SLOTS-1:0]            extra;
    logic [PATTERNS-1:0][CORR_SLOTS-1:0][POS_W-1:0] extra_pos;
    logic [PATTERNS-1:0]                            on_flipped;
    logic [PATTERNS-1:0]                            shortened;
    logic [PATTERNS-1:0]                            s1_zero_s3;
    logic [PATTERNS-1:0]                            trace_one;
    logic [PATTERNS-1:0]                            pair_odd;
    logic [PATTERNS-1:0]                            single_even;
    logic [PATTERNS-1:0]                            pair;
  } line_note_t;

  // ===========================================================================
  // Field arithmetic
  // ===========================================================================

  // The checker builds its own fields from the polynomials, so that no table
  // of the design enters the expected candidates.
  int exp_table [FIELDS][ORDER];
  int log_table [FIELDS][ORDER];
  int root_table[FIELDS][ORDER];
  int root_found[FIELDS][ORDER];

  function automatic int gf_mul(int f, int a, int b);
    int q;
    q = (1 << (f + M_MIN)) - 1;
    if (a == 0 || b == 0) return 0;
    return exp_table[f][(log_table[f][a]+log_table[f][b])%q];
  endfunction

  function automatic int gf_inv(int f, int a);
    int q;
    q = (1 << (f + M_MIN)) - 1;
    return exp_table[f][(q-log_table[f][a])%q];
  endfunction

  // h1 and h3 of code position j of a line of length n
  function automatic int h1(int f, int n, int j);
    int q;
    q = (1 << (f + M_MIN)) - 1;
    return j == n - 1 ? 0 : exp_table[f][(n-2-j)%q];
  endfunction

  function automatic int h3(int f, int n, int j);
    int q;
    q = (1 << (f + M_MIN)) - 1;
    return j == n - 1 ? 0 : exp_table[f][(3*(n-2-j))%q];
  endfunction

  function automatic int position(int f, int n, int x);
    return n - 2 - log_table[f][x];
  endfunction

  initial begin
    int m;
    int x;
    int z;
    for (int f = 0; f < FIELDS; f++) begin
      m = f + M_MIN;
      for (int i = 0; i < ORDER; i++) begin
        exp_table[f][i]  = 0;
        log_table[f][i]  = 0;
        root_table[f][i] = 0;
        root_found[f][i] = 0;
      end
      x = 1;
      for (int i = 0; i < (1 << m) - 1; i++) begin
        exp_table[f][i] = x;
        log_table[f][x] = i;
        x = x << 1;
        if (x >= (1 << m)) x = x ^ POLY[f];
      end
      for (z = 0; z < (1 << m); z += 2) begin
        x = gf_mul(f, z, z) ^ z;
        root_table[f][x] = z;
        root_found[f][x] = 1;
      end
    end
  end

  // ===========================================================================
  // Expected candidates of a line
  // ===========================================================================

  function automatic line_note_t expect_line();
    line_note_t note;
    int f;
    int n;
    int offset;
    int mask;
    int s1;
    int s3;
    int q;
    int c;
    int z;
    int x1;
    int corrections;
    int located[CORR_SLOTS];
    int lrp_code[LRPS];
    logic lrp_missing;
    logic [LRPS-1:0] flips;

    note       = '0;
    note.valid = 1'b1;
    note.t2    = in_t_m1;
    note.count = in_patterns == PAT_4 ? 4 : in_patterns == PAT_8 ? 8 : 16;
    f          = int'(in_code);
    n          = code_n(in_code);
    offset     = n - LANES * (int'(in_beats_m1) + 1);
    mask       = n - 1;
    for (int i = 0; i < LRPS; i++) lrp_code[i] = offset + int'(in_lrp.pos[i]);

    for (int p = 0; p < int'(note.count); p++) begin
      flips       = LRPS'(p);
      lrp_missing = |(flips & ~in_lrp.valid);
      s1          = int'(in_syn) & mask;
      s3          = int'(in_syn3) & mask;
      q           = int'(in_par);
      for (int i = 0; i < LRPS; i++) begin
        if (flips[i]) begin
          s1 = s1 ^ h1(f, n, lrp_code[i]);
          s3 = s3 ^ h3(f, n, lrp_code[i]);
          q  = q ^ 1;
        end
      end

      // case table of the line's t
      corrections = -1;
      if (!in_t_m1) begin
        if (s1 == 0) corrections = q;
        else if (q == 1) corrections = 1;
        if (s1 == 0 && q == 1) located[0] = n - 1;
        else if (s1 != 0) located[0] = position(f, n, s1);
      end else if (s1 == 0) begin
        if (s3 == 0) begin
          corrections = q;
          located[0]  = n - 1;
        end else begin
          note.s1_zero_s3[p] = 1'b1;
        end
      end else begin
        c = gf_mul(f, s3, gf_inv(f, gf_mul(f, s1, gf_mul(f, s1, s1)))) ^ 1;
        if (c == 0) begin
          corrections = 2 - q;
          located[0]  = position(f, n, s1);
          located[1]  = n - 1;
        end else if (root_found[f][c] == 0) begin
          note.trace_one[p] = 1'b1;
        end else if (q == 1) begin
          note.pair_odd[p] = 1'b1;
        end else begin
          z           = root_table[f][c];
          x1          = gf_mul(f, s1, z);
          corrections = 2;
          located[0]  = position(f, n, x1);
          located[1]  = position(f, n, x1 ^ s1);
        end
      end

      for (int i = 0; i < corrections; i++) begin
        if (located[i] < int'(in_short)) note.shortened[p] = 1'b1;
      end
      if (corrections < 0 || lrp_missing || note.shortened[p]) continue;

      // fold the corrections into the pattern's flips
      note.ok[p]       = 1'b1;
      note.lrp_flip[p] = flips;
      for (int i = 0; i < corrections; i++) begin
        logic on_lrp;
        on_lrp = 1'b0;
        for (int l = 0; l < LRPS; l++) begin
          if (in_lrp.valid[l] && located[i] == lrp_code[l]) begin
            on_lrp = 1'b1;
            if (flips[l]) note.on_flipped[p] = 1'b1;
            note.lrp_flip[p][l] = !note.lrp_flip[p][l];
          end
        end
        if (!on_lrp) begin
          note.extra[p][i]     = 1'b1;
          note.extra_pos[p][i] = POS_W'(located[i] - offset);
        end
      end
      note.single_even[p] = in_t_m1 && s1 != 0 && corrections == 2 && c == 0;
      note.pair[p]        = in_t_m1 && s1 != 0 && corrections == 2 && c != 0;
    end
    return note;
  endfunction

  // A candidate's corrections outside the LRPs, in either slot order
  function automatic logic same_extras(cand_t a, logic [CORR_SLOTS-1:0] extra,
                                       logic [CORR_SLOTS-1:0][POS_W-1:0] pos);
    logic straight;
    logic crossed;
    straight = a.extra == extra
               && (!extra[0] || a.extra_pos[0] == pos[0])
               && (!extra[1] || a.extra_pos[1] == pos[1]);
    crossed  = a.extra == {extra[0], extra[1]}
               && (!extra[0] || a.extra_pos[1] == pos[0])
               && (!extra[1] || a.extra_pos[0] == pos[1]);
    return straight || crossed;
  endfunction

  // ===========================================================================
  // Candidates against the expected ones
  // ===========================================================================

  line_note_t                history       [HISTORY];
  line_note_t                line;
  int                        now;
  logic       [PATTERNS-1:0] ok_match;
  logic       [PATTERNS-1:0] set_match;
  logic                      matched;
  logic                      on_flipped;
  logic                      shortened;
  logic                      s1_zero_s3;
  logic                      trace_one;
  logic                      pair_odd;
  logic                      single_even;
  logic                      pair;
  logic                      same_codeword;
  logic                      no_codeword;
  logic                      any_codeword;

  initial begin
    now = 0;
    for (int i = 0; i < HISTORY; i++) history[i] = '0;
  end

  always_comb begin
    line = history[(now+HISTORY-TPD_LAT)%HISTORY];
    matched = out_valid && line.valid;
    ok_match = '1;
    set_match = '1;
    same_codeword = 1'b0;
    no_codeword = 1'b1;
    any_codeword = 1'b0;
    for (int p = 0; p < PATTERNS; p++) begin
      if (out_cand[p].valid) any_codeword = 1'b1;
    end

    // Lines are compared only when they leave, to keep the checker cheap
    // on the cycles between.
    if (matched) begin
      for (int p = 0; p < PATTERNS; p++) begin
        if (p < int'(line.count)) begin
          ok_match[p] = out_cand[p].valid == line.ok[p];
          set_match[p] = !line.ok[p] || (out_cand[p].lrp_flip == line.lrp_flip[p] && same_extras(
                                         out_cand[p], line.extra[p], line.extra_pos[p]));
          if (out_cand[p].valid) no_codeword = 1'b0;
          for (int r = 0; r < p; r++) begin
            if (line.t2 && out_cand[p].valid && out_cand[r].valid
                && out_cand[p].lrp_flip == out_cand[r].lrp_flip
                && same_extras(
                    out_cand[p], out_cand[r].extra, out_cand[r].extra_pos
                )) begin
              same_codeword = 1'b1;
            end
          end
        end
      end
    end

    // each case counts only where the decoder gave the expected outcome
    on_flipped  = matched && line.t2 && |(line.on_flipped & line.ok & ok_match);
    single_even = matched && line.t2 && |(line.single_even & line.ok & ok_match);
    pair        = matched && line.t2 && |(line.pair & line.ok & ok_match);
    shortened   = matched && line.t2 && |(line.shortened & ok_match);
    s1_zero_s3  = matched && line.t2 && |(line.s1_zero_s3 & ok_match);
    trace_one   = matched && line.t2 && |(line.trace_one & ok_match);
    pair_odd    = matched && line.t2 && |(line.pair_odd & ok_match);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < HISTORY; i++) history[i] = '0;
    end else begin
      history[now%HISTORY] = in_valid ? expect_line() : '0;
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

  c_no_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !any_codeword);

  c_t2_no_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) matched && line.t2 && no_codeword);

  c_t2_on_flipped_lrp :
  cover property (@(posedge clk) disable iff (!rst_n) on_flipped);

  c_t2_shortened :
  cover property (@(posedge clk) disable iff (!rst_n) shortened);

  c_t2_s1_zero_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) s1_zero_s3);

  c_t2_trace_one :
  cover property (@(posedge clk) disable iff (!rst_n) trace_one);

  c_t2_pair_odd :
  cover property (@(posedge clk) disable iff (!rst_n) pair_odd);

  c_t2_single_even :
  cover property (@(posedge clk) disable iff (!rst_n) single_even);

  c_t2_pair :
  cover property (@(posedge clk) disable iff (!rst_n) pair);

  c_t2_same_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) matched && line.t2 && same_codeword);

  a_line_result :
  assert property (@(posedge clk) disable iff (!rst_n) line.valid |-> out_valid);

  a_candidate_valid :
  assert property (@(posedge clk) disable iff (!rst_n) matched |-> &ok_match);

  a_candidate_flips :
  assert property (@(posedge clk) disable iff (!rst_n) matched |-> &set_match);

endmodule
