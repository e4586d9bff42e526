// =============================================================================
// fv_enc_path.sv : parity datapath blocks checked for zero syndromes
// =============================================================================

module fv_enc_path
  import pz_pkg::*;
  import pz_bch2_pkg::*;
#(
    parameter int N_MAX  = 32,
    // 0: both codes t = 1, 1: both t = 2, 2: each code's t free per block
    parameter int T_MODE = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               beat_valid,
    input logic [SHORT_W-1:0] row_short,
    input logic [SHORT_W-1:0] col_short,
    input logic               row_t_m1,
    input logic               col_t_m1,
    input logic [        4:0] pick_row,
    input logic [ LANE_W-1:0] pick_lane
);

  // ===========================================================================
  // Grid beats of 32 by 32 blocks
  // ===========================================================================

  // One beat is one row at N_MAX = 32. The harness issues the rows of every
  // block in the order and kinds of the grid sequencer, with the information
  // of a row already at its lanes, so the window needs no rotation. Each
  // block's row and column codes are (32,26) or (32,21), free at its start.
  localparam int M = 5;
  localparam int P = 2 * M;  // column state bits
  localparam int ROWS = 32;
  localparam int LAST_ROW = ROWS - 1;
  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_INFO = 2'd1;
  localparam logic [1:0] KIND_CPAR = 2'd2;
  localparam logic [1:0] KIND_COVR = 2'd3;

  logic      [      4:0] row_q;
  code_cfg_t             row_cfg_q;
  code_cfg_t             col_cfg_q;
  code_cfg_t             row_cfg;
  code_cfg_t             col_cfg;
  logic      [      1:0] kind;
  logic      [LANES-1:0] info;

  function automatic int k_of(logic t_m1);
    return code_k(CODE_32, t_m1);
  endfunction

  function automatic logic setting_valid(code_cfg_t cfg);
    return cfg.code == CODE_32 && int'(cfg.short_len) < k_of(cfg.t_m1);
  endfunction

  // The block is nonzero only when the picked row is an information row and
  // the picked lane an information lane.
  function automatic logic on_of(code_cfg_t row_setting, code_cfg_t col_setting);
    return int'(pick_row) >= int'(col_setting.short_len) &&
        int'(pick_row) < k_of(col_setting.t_m1) && int'(pick_lane) >= int'(row_setting.short_len) &&
        int'(pick_lane) < k_of(row_setting.t_m1);
  endfunction

  function automatic int degree_of(logic t_m1);
    return t_m1 ? 2 * M : M;
  endfunction

  // a block's codes and shortenings are taken with its first row
  assign row_cfg = row_q == '0 ?
      '{t_m1: row_t_m1, code: CODE_32, short_len: row_short}
      : row_cfg_q;
  assign col_cfg = row_q == '0 ?
      '{t_m1: col_t_m1, code: CODE_32, short_len: col_short}
      : col_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q     <= '0;
      row_cfg_q <= '0;
      col_cfg_q <= '0;
    end else if (beat_valid) begin
      row_q     <= row_q + 1'b1;
      row_cfg_q <= row_cfg;
      col_cfg_q <= col_cfg;
    end
  end

  always_comb begin
    if (int'(row_q) < int'(col_cfg.short_len)) begin
      kind = KIND_ZERO;
    end else if (int'(row_q) < k_of(col_cfg.t_m1)) begin
      kind = KIND_INFO;
    end else if (int'(row_q) < LAST_ROW) begin
      kind = KIND_CPAR;
    end else begin
      kind = KIND_COVR;
    end
  end

  // one information bit in a block, at a row and lane held for the run
  assign info = row_q == pick_row ? LANES'(1) << pick_lane : '0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                    out_valid;
  logic [LANES-1:0]        out_data;
  logic                    out_sob;
  logic                    out_eob;
  logic [LANES-1:0][P-1:0] col_state;
  logic [LANES-1:0]        col_parity;

  // datapath stage registers, exposed by the proof script
  typedef struct packed {
    logic             valid;
    logic [1:0]       kind;
    logic             row_first;
    logic             row_last;
    logic             col_first;
    logic             beat;
    logic             sob;
    logic             eob;
    logic [2:0]       row_index;
    logic [2:0]       col_index;
    logic [LANES-1:0] data;
  } stage_t;

  stage_t         place;
  stage_t         term;
  stage_t         coded;
  logic   [P-1:0] term_value;
  logic           term_parity;

  pz_enc_path u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (beat_valid),
      .in_kind          (kind),
      .in_lo            (row_cfg.short_len[LANE_W-1:0]),
      .in_hi            ((LANE_W + 1)'(k_of(row_cfg.t_m1))),
      .in_row_first     (1'b1),
      .in_row_last      (1'b1),
      .in_col_first     (int'(row_q) == int'(col_cfg.short_len)),
      .in_beat          (1'b0),
      .in_sob           (row_q == '0),
      .in_eob           (int'(row_q) == LAST_ROW),
      .in_row_code      (CODE_32),
      .in_row_t_m1      (row_cfg.t_m1),
      .in_col_code      (CODE_32),
      .in_col_t_m1      (col_cfg.t_m1),
      .in_offset        (6'(row_cfg.short_len[LANE_W-1:0])),
      .in_window        ({{LANES{1'b0}}, info}),
`ifdef FORMAL
      // exposed by the proof script
      .col_state_q      (col_state),
      .col_parity_q     (col_parity),
      .place_valid_q    (place.valid),
      .place_kind_q     (place.kind),
      .place_row_first_q(place.row_first),
      .place_row_last_q (place.row_last),
      .place_col_first_q(place.col_first),
      .place_beat_q     (place.beat),
      .place_sob_q      (place.sob),
      .place_eob_q      (place.eob),
      .place_row_index_q(place.row_index),
      .place_col_index_q(place.col_index),
      .place_data_q     (place.data),
      .term_valid_q     (term.valid),
      .term_kind_q      (term.kind),
      .term_row_first_q (term.row_first),
      .term_row_last_q  (term.row_last),
      .term_col_first_q (term.col_first),
      .term_beat_q      (term.beat),
      .term_sob_q       (term.sob),
      .term_eob_q       (term.eob),
      .term_row_index_q (term.row_index),
      .term_col_index_q (term.col_index),
      .term_data_q      (term.data),
      .term_q           (term_value),
      .term_parity_q    (term_parity),
      .row_valid_q      (coded.valid),
      .row_kind_q       (coded.kind),
      .row_col_first_q  (coded.col_first),
      .row_beat_q       (coded.beat),
      .row_sob_q        (coded.sob),
      .row_eob_q        (coded.eob),
      .row_col_index_q  (coded.col_index),
      .row_data_q       (coded.data),
`endif
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_sob          (out_sob),
      .out_eob          (out_eob)
  );

  // ===========================================================================
  // Checker
  // ===========================================================================

  // Beats in the datapath, which delays every beat by exactly four cycles,
  // with their rows and settings
  localparam int PATH_LAT = 4;

  logic      [PATH_LAT-1:0]      flight_q;
  logic      [         2:0]      in_flight;
  logic      [PATH_LAT-1:0][4:0] row_delay_q;
  code_cfg_t [PATH_LAT-1:0]      row_cfg_delay_q;
  code_cfg_t [PATH_LAT-1:0]      col_cfg_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[PATH_LAT-2:0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    row_delay_q     <= {row_delay_q[PATH_LAT-2:0], row_q};
    row_cfg_delay_q <= {row_cfg_delay_q[PATH_LAT-2:0], row_cfg};
    col_cfg_delay_q <= {col_cfg_delay_q[PATH_LAT-2:0], col_cfg};
  end

  logic      [LANES-1:0][M-1:0] check_syndrome_q;
  logic      [LANES-1:0][M-1:0] check_syndrome3_q;
  logic      [LANES-1:0]        check_parity_q;
  logic      [      4:0]        check_row;
  logic                         check_in_block;
  logic                         check_beat;
  code_cfg_t                    check_row_cfg;
  code_cfg_t                    check_col_cfg;

  pz_enc_syndrome_chk u_check (
      .clk       (clk),
      .rst_n     (rst_n),
`ifdef FORMAL
      // exposed by the proof script
      .col_syn_q (check_syndrome_q),
      .col_syn3_q(check_syndrome3_q),
      .col_par_q (check_parity_q),
      .row_q     (check_row),
      .in_block_q(check_in_block),
      .beat_q    (check_beat),
      .row_cfg_q (check_row_cfg),
      .col_cfg_q (check_col_cfg),
`endif
      .tvalid    (out_valid),
      .tready    (1'b1),
      .tdata     (out_data),
      .tuser     (out_sob),
      .tlast     (out_eob),
      .row_cfg   (row_cfg_delay_q[PATH_LAT-1]),
      .col_cfg   (col_cfg_delay_q[PATH_LAT-1])
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic              init = 1'b1;
  logic [       4:0] pick_row_q;
  logic [LANE_W-1:0] pick_lane_q;

  always_ff @(posedge clk) begin
    init        <= 1'b0;
    pick_row_q  <= pick_row;
    pick_lane_q <= pick_lane;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (pick_row == pick_row_q && pick_lane == pick_lane_q);
    end
    if (T_MODE < 2) assume (row_t_m1 == T_MODE[0] && col_t_m1 == T_MODE[0]);
    assume (int'(row_short) < k_of(row_t_m1));
    assume (int'(col_short) < k_of(col_t_m1));
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  assign in_flight = 3'(flight_q[0]) + 3'(flight_q[1]) + 3'(flight_q[2]) + 3'(flight_q[3]);

  localparam int ORDER = (1 << M) - 1;

  typedef logic [ORDER-1:0][M-1:0] powers_t;

  function automatic powers_t alpha_powers();
    powers_t result;
    logic [M-1:0] value;
    logic top;
    value = M'(1);
    for (int e = 0; e < ORDER; e++) begin
      result[e] = value;
      top       = value[M-1];
      value     = value << 1;
      if (top) value = value ^ M'(POLY_M5);
    end
    return result;
  endfunction

  localparam powers_t POWERS = alpha_powers();

  function automatic logic [M-1:0] alpha_power(int e);
    return POWERS[((e%ORDER)+ORDER)%ORDER];
  endfunction

  // x^e mod g(x) of a t = 1 or t = 2 code of size 0, degree m or 2m
  function automatic logic [P-1:0] x_power(logic t_m1, int e);
    logic [P-1:0] r;
    logic [P-1:0] poly;
    logic top;
    int degree;
    degree = degree_of(t_m1);
    poly   = t_m1 ? P'(GEN2_M5) : P'(POLY_M5);
    r      = P'(1);
    for (int i = 0; i < e; i++) begin
      top = r[degree-1];
      r   = (r << 1) & P'((1 << degree) - 1);
      if (top) r = r ^ poly;
    end
    return r;
  endfunction

  // Codeword of a single information bit at position j: position i < 31
  // stands for x^(30-i), so the parity of x^(30-j) is its remainder, placed at
  // positions 30-e, and position 31 is the overall parity. The same words
  // serve a row (lane j) and a column (row j).
  typedef logic [LANES-1:0][LANES-1:0] unit_words_t;

  function automatic unit_words_t unit_codewords(logic t_m1);
    unit_words_t result;
    logic [P-1:0] parity;
    result = '0;
    for (int j = 0; j < k_of(t_m1); j++) begin
      result[j] = LANES'(1) << j;
      parity    = x_power(t_m1, LANES - 2 - j);
      for (int e = 0; e < degree_of(t_m1); e++) begin
        result[j][LANES-2-e] = parity[e];
      end
      result[j][LANES-1] = ^result[j][LANES-2:0];
    end
    return result;
  endfunction

  localparam unit_words_t UNIT_T1 = unit_codewords(1'b0);
  localparam unit_words_t UNIT_T2 = unit_codewords(1'b1);

  // Expected column registers after row r of a block whose only information
  // bit sits in row p, for a column that the picked row's codeword sets:
  //   datapath state   x^(r-p+d) mod g(x), held left-aligned, for p <= r < k,
  //                    then shifted up once per column parity row;
  //   datapath parity  parity of the column's rows 0 to min(r, 30);
  //   checker sums     Horner sums at a and a^3 of rows 0 to min(r, 30), and
  //                    the parity of rows 0 to r.
  typedef struct packed {
    logic [P-1:0] state;
    logic         parity;
    logic [M-1:0] syndrome;
    logic [M-1:0] syndrome3;
    logic         check_parity;
  } column_t;

  typedef column_t [1:0][ROWS-1:0][ROWS-1:0] column_table_t;

  function automatic column_table_t column_table();
    column_table_t result;
    unit_words_t   words;
    int            degree;
    int            k;
    int            weighed;
    for (int t = 0; t < 2; t++) begin
      words  = t == 1 ? UNIT_T2 : UNIT_T1;
      degree = degree_of(t[0]);
      k      = k_of(t[0]);
      for (int p = 0; p < ROWS; p++) begin
        for (int r = 0; r < ROWS; r++) begin
          result[t][p][r] = '0;
          if (p < k && r >= p) begin
            if (r < k) begin
              result[t][p][r].state = x_power(t[0], r - p + degree) << (P - degree);
            end else begin
              result[t][p][r].state = (x_power(t[0], k - 1 - p + degree) << (P - degree)) <<
                  (r - k + 1);
            end
          end
          weighed = r < LAST_ROW ? r : LAST_ROW - 1;
          for (int i = 0; i <= weighed; i++) begin
            if (words[p][i]) begin
              result[t][p][r].parity ^= 1'b1;
              result[t][p][r].syndrome ^= alpha_power(weighed - i);
              result[t][p][r].syndrome3 ^= alpha_power(3 * (weighed - i));
            end
          end
          result[t][p][r].check_parity = ^(words[p] & LANES'((64'(1) << (r + 1)) - 1));
        end
      end
    end
    return result;
  endfunction

  localparam column_table_t COLUMNS = column_table();

  // LFSR input term of a single bit in lane j, x^(30-j) mod g(x)
  typedef logic [1:0][LANES-1:0][P-1:0] lane_terms_t;

  function automatic lane_terms_t lane_terms();
    lane_terms_t result;
    for (int t = 0; t < 2; t++) begin
      for (int j = 0; j < LANES - 1; j++) begin
        result[t][j] = x_power(t[0], LANES - 2 - j);
      end
      result[t][LANES-1] = '0;
    end
    return result;
  endfunction

  localparam lane_terms_t LANE_TERMS = lane_terms();

  // Table entries of the picked row and lane, for either t. Each is chosen
  // by comparing the pick with every constant index, because a variable index
  // into a large constant becomes a wide shifter in the solver.
  logic    [1:0][LANES-1:0] row_word;
  logic    [1:0][LANES-1:0] column_word;
  logic    [1:0][  P-1:0]   lane_term;
  column_t [1:0][ROWS-1:0]  column_rows;

  always_comb begin
    row_word    = '0;
    column_word = '0;
    lane_term   = '0;
    column_rows = '0;
    for (int i = 0; i < LANES; i++) begin
      if (int'(pick_lane) == i) begin
        row_word[0]  = UNIT_T1[i];
        row_word[1]  = UNIT_T2[i];
        lane_term[0] = LANE_TERMS[0][i];
        lane_term[1] = LANE_TERMS[1][i];
      end
      if (int'(pick_row) == i) begin
        column_word[0] = UNIT_T1[i];
        column_word[1] = UNIT_T2[i];
        column_rows[0] = COLUMNS[0][i];
        column_rows[1] = COLUMNS[1][i];
      end
    end
  end

  // rows and settings of the block at the checker, with the beat of this cycle
  logic            check_open;
  logic      [4:0] check_last;
  code_cfg_t       block_row_cfg;
  code_cfg_t       block_col_cfg;

  assign block_row_cfg = out_valid && out_sob ? row_cfg_delay_q[PATH_LAT-1] : check_row_cfg;
  assign block_col_cfg = out_valid && out_sob ? col_cfg_delay_q[PATH_LAT-1] : check_col_cfg;
  assign check_open = out_valid || check_in_block;
  assign check_last = !out_valid ? check_row - 1'b1 : out_sob ? '0 : check_row;

  // checker sums with the beat of this cycle
  logic [LANES-1:0][M-1:0] check_syndrome;
  logic [LANES-1:0][M-1:0] check_syndrome3;
  logic [LANES-1:0]        check_parity;

  function automatic logic [M-1:0] times_alpha(logic [M-1:0] value);
    return {value[M-2:0], 1'b0} ^ (value[M-1] ? M'(POLY_M5) : '0);
  endfunction

  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      check_syndrome[c]  = out_valid && out_sob ? '0 : check_syndrome_q[c];
      check_syndrome3[c] = out_valid && out_sob ? '0 : check_syndrome3_q[c];
      check_parity[c]    = out_valid && out_sob ? 1'b0 : check_parity_q[c];
      if (out_valid && int'(check_last) < LAST_ROW) begin
        check_syndrome[c] = times_alpha(check_syndrome[c]) ^ M'(out_data[c]);
        check_syndrome3[c] = times_alpha(times_alpha(times_alpha(check_syndrome3[c]))) ^
            M'(out_data[c]);
      end
      if (out_valid && out_data[c]) begin
        check_parity[c] = !check_parity[c];
      end
    end
  end

  // The columns of a nonzero block are the picked column codeword where the
  // picked row codeword is set, and clear elsewhere.
  logic                picked_on;
  logic    [LANES-1:0] picked_word;
  column_t             picked_column;
  logic                columns_known;

  assign picked_on = on_of(block_row_cfg, block_col_cfg);
  assign picked_word = picked_on ? row_word[block_row_cfg.t_m1] : '0;
  assign picked_column = column_rows[block_col_cfg.t_m1][check_last];

  // The datapath's column parity keeps the last block's overall parity row
  // until the next block's first information row clears it.
  logic parity_kept;

  assign parity_kept = check_open && int'(check_last) >= int'(block_col_cfg.short_len);

  always_comb begin
    column_t expected;
    columns_known = 1'b1;
    for (int c = 0; c < LANES; c++) begin
      expected = picked_word[c] ? picked_column : '0;
      if (col_state[c] != expected.state || (parity_kept && col_parity[c] != expected.parity)
          || check_syndrome[c] != expected.syndrome || check_parity[c] != expected.check_parity
          || (block_col_cfg.t_m1 && check_syndrome3[c] != expected.syndrome3)) begin
        columns_known = 1'b0;
      end
    end
  end

  // Every beat in a datapath stage holds the grid row of its row and block:
  // the picked bit in the picked row before the row parity, the picked row
  // codeword after it, and at the output the row codeword wherever the picked
  // column codeword is set.
  function automatic logic [LANES-1:0] info_of(logic [4:0] row, code_cfg_t row_setting,
                                               code_cfg_t col_setting);
    return on_of(row_setting, col_setting) && row == pick_row ? LANES'(1) << pick_lane : '0;
  endfunction

  function automatic logic [LANES-1:0] word_of(code_cfg_t row_setting);
    return row_word[row_setting.t_m1];
  endfunction

  function automatic logic [1:0] kind_of(logic [4:0] row, code_cfg_t col_setting);
    if (int'(row) < int'(col_setting.short_len)) return KIND_ZERO;
    if (int'(row) < k_of(col_setting.t_m1)) return KIND_INFO;
    if (int'(row) < LAST_ROW) return KIND_CPAR;
    return KIND_COVR;
  endfunction

  function automatic logic stage_known(stage_t stage, logic [4:0] row, code_cfg_t row_setting,
                                       code_cfg_t col_setting, logic [LANES-1:0] data);
    return stage.kind == kind_of(row, col_setting) && stage.row_first && stage.row_last &&
        stage.col_first == (int'(row) == int'(col_setting.short_len)) && !stage.beat &&
        stage.sob == (row == '0) && stage.eob == (int'(row) == LAST_ROW) &&
        stage.row_index == {row_setting.t_m1, CODE_32} &&
        stage.col_index == {col_setting.t_m1, CODE_32} && stage.data == data;
  endfunction

  // fields that the last stage no longer carries
  assign coded.row_first = 1'b1;
  assign coded.row_last  = 1'b1;
  assign coded.row_index = {row_cfg_delay_q[2].t_m1, CODE_32};

  logic                  pipeline_known;
  logic      [LANES-1:0] place_info;
  logic      [LANES-1:0] term_info;
  logic      [LANES-1:0] coded_word;
  logic      [LANES-1:0] out_word;
  logic      [      4:0] out_row;
  code_cfg_t             out_row_cfg;
  code_cfg_t             out_col_cfg;
  logic                  place_known;
  logic                  term_known;
  logic                  coded_known;
  logic                  out_known;

  assign out_row     = row_delay_q[3];
  assign out_row_cfg = row_cfg_delay_q[3];
  assign out_col_cfg = col_cfg_delay_q[3];

  always_comb begin
    place_info = info_of(row_delay_q[0], row_cfg_delay_q[0], col_cfg_delay_q[0]);
    term_info  = info_of(row_delay_q[1], row_cfg_delay_q[1], col_cfg_delay_q[1]);
    coded_word = '0;
    if (info_of(row_delay_q[2], row_cfg_delay_q[2], col_cfg_delay_q[2]) != '0) begin
      coded_word = word_of(row_cfg_delay_q[2]);
    end
    out_word = '0;
    if (on_of(out_row_cfg, out_col_cfg) && column_word[out_col_cfg.t_m1][out_row]) begin
      out_word = word_of(out_row_cfg);
    end

    place_known =
        stage_known(place, row_delay_q[0], row_cfg_delay_q[0], col_cfg_delay_q[0], place_info);
    term_known =
        stage_known(term, row_delay_q[1], row_cfg_delay_q[1], col_cfg_delay_q[1], term_info);
    if (term_parity != (term_info != '0)) term_known = 1'b0;
    if (term_info != '0 && term_value != lane_term[row_cfg_delay_q[1].t_m1]) term_known = 1'b0;
    if (term_info == '0 && term_value != '0) term_known = 1'b0;
    coded_known =
        stage_known(coded, row_delay_q[2], row_cfg_delay_q[2], col_cfg_delay_q[2], coded_word);
    out_known = out_sob == (out_row == '0) && out_eob == (int'(out_row) == LAST_ROW)
                && out_data == out_word;
  end

  assign pipeline_known = place.valid == flight_q[0] && term.valid == flight_q[1]
                          && coded.valid == flight_q[2] && out_valid == flight_q[3]
                          && (!flight_q[0] || place_known) && (!flight_q[1] || term_known)
                          && (!flight_q[2] || coded_known) && (!flight_q[3] || out_known);

  f_pipeline_known :
  assert property (@(posedge clk) !rst_n || pipeline_known);

  f_check_one_beat_rows :
  assert property (@(posedge clk) !rst_n || !check_beat);

  f_check_framing :
  assert property (@(posedge clk) !rst_n || check_in_block == (check_row != '0));

  // Every beat in the datapath is the row after the one ahead of it, and
  // carries the settings of that row's block unless it starts a block.
  logic            beats_chained;
  logic      [4:0] chain_row;
  code_cfg_t       chain_row_cfg;
  code_cfg_t       chain_col_cfg;

  always_comb begin
    beats_chained = 1'b1;
    chain_row     = check_row;
    chain_row_cfg = check_row_cfg;
    chain_col_cfg = check_col_cfg;
    for (int j = PATH_LAT - 1; j >= 0; j--) begin
      if (flight_q[j]) begin
        if (row_delay_q[j] != chain_row
            || (row_delay_q[j] != '0
                && (row_cfg_delay_q[j] != chain_row_cfg || col_cfg_delay_q[j] != chain_col_cfg))) begin
          beats_chained = 1'b0;
        end
        if (!setting_valid(row_cfg_delay_q[j]) || !setting_valid(col_cfg_delay_q[j])) begin
          beats_chained = 1'b0;
        end
        chain_row     = row_delay_q[j] + 1'b1;
        chain_row_cfg = row_cfg_delay_q[j];
        chain_col_cfg = col_cfg_delay_q[j];
      end
    end
    if (row_q != chain_row
        || (row_q != '0 && (row_cfg_q != chain_row_cfg || col_cfg_q != chain_col_cfg))) begin
      beats_chained = 1'b0;
    end
  end

  logic check_setting_valid;

  assign check_setting_valid = setting_valid(check_row_cfg) && setting_valid(check_col_cfg);

  f_check_setting :
  assert property (@(posedge clk) !rst_n || !check_in_block || check_setting_valid);

  f_beats_chained :
  assert property (@(posedge clk) !rst_n || beats_chained);

  f_check_row :
  assert property (@(posedge clk) !rst_n || check_row == row_q - 5'(in_flight));

  f_columns_known :
  assert property (@(posedge clk) !rst_n || columns_known);

endmodule
