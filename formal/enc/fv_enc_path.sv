// =============================================================================
// fv_enc_path.sv : parity datapath blocks checked for zero syndromes
// =============================================================================

module fv_enc_path
  import pz_pkg::*;
  import pz_bch2_pkg::*;
#(
    parameter int N_MAX = 32,
    // 0: both codes t = 1, 1: both t = 2, 2: each code's t free per block
    parameter int T_MODE = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic [SHORT_W-1:0]   row_short,
    input logic [SHORT_W-1:0]   col_short,
    input logic                 row_t_m1,
    input logic                 col_t_m1,
    input logic [        4:0]   pick_row,
    input logic [LANE_W-1:0]    pick_lane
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

  logic [4:0]         row_q;
  code_cfg_t          row_cfg_q;
  code_cfg_t          col_cfg_q;
  code_cfg_t          row_cfg;
  code_cfg_t          col_cfg;
  logic [1:0]         kind;
  logic [LANES-1:0]   info;

  function automatic int k_of(logic t_m1);
    return code_k(CODE_32, t_m1);
  endfunction

  function automatic int degree_of(logic t_m1);
    return t_m1 ? 2 * M : M;
  endfunction

  // a block's codes and shortenings are taken with its first row
  assign row_cfg = row_q == '0 ? '{t_m1: row_t_m1, code: CODE_32, short_len: row_short}
                 : row_cfg_q;
  assign col_cfg = row_q == '0 ? '{t_m1: col_t_m1, code: CODE_32, short_len: col_short}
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

  logic                        out_valid;
  logic [LANES-1:0]            out_data;
  logic                        out_sob;
  logic                        out_eob;
  logic [LANES-1:0][P-1:0]     col_state;
  logic [LANES-1:0]            col_parity;

  pz_enc_path u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (beat_valid),
      .in_kind     (kind),
      .in_lo       (row_cfg.short_len[LANE_W-1:0]),
      .in_hi       ((LANE_W + 1)'(k_of(row_cfg.t_m1))),
      .in_row_first(1'b1),
      .in_row_last (1'b1),
      .in_col_first(int'(row_q) == int'(col_cfg.short_len)),
      .in_beat     (1'b0),
      .in_sob      (row_q == '0),
      .in_eob      (int'(row_q) == LAST_ROW),
      .in_row_code (CODE_32),
      .in_row_t_m1 (row_cfg.t_m1),
      .in_col_code (CODE_32),
      .in_col_t_m1 (col_cfg.t_m1),
      .in_offset   (6'(row_cfg.short_len[LANE_W-1:0])),
      .in_window   ({{LANES{1'b0}}, info}),
`ifdef FORMAL
      // exposed by the proof script
      .col_state_q (col_state),
      .col_parity_q(col_parity),
`endif
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_sob     (out_sob),
      .out_eob     (out_eob)
  );

  // ===========================================================================
  // Checker
  // ===========================================================================

  // Beats in the datapath, which delays every beat by exactly four cycles,
  // with their rows and settings
  localparam int PATH_LAT = 4;

  logic      [PATH_LAT-1:0] flight_q;
  logic      [         2:0] in_flight;
  logic      [PATH_LAT-1:0][4:0] row_delay_q;
  code_cfg_t [PATH_LAT-1:0] row_cfg_delay_q;
  code_cfg_t [PATH_LAT-1:0] col_cfg_delay_q;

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

  logic [LANES-1:0][M-1:0] check_syndrome_q;
  logic [LANES-1:0][M-1:0] check_syndrome3_q;
  logic [LANES-1:0]        check_parity_q;
  logic [      4:0]        check_row;
  logic                    check_in_block;
  logic                    check_beat;
  code_cfg_t               check_row_cfg;
  code_cfg_t               check_col_cfg;

  pz_enc_syndrome_chk u_check (
      .clk        (clk),
      .rst_n      (rst_n),
`ifdef FORMAL
      // exposed by the proof script
      .col_syn_q  (check_syndrome_q),
      .col_syn3_q (check_syndrome3_q),
      .col_par_q  (check_parity_q),
      .row_q      (check_row),
      .in_block_q (check_in_block),
      .beat_q     (check_beat),
      .row_cfg_q  (check_row_cfg),
      .col_cfg_q  (check_col_cfg),
`endif
      .tvalid     (out_valid),
      .tready     (1'b1),
      .tdata      (out_data),
      .tuser      (out_sob),
      .tlast      (out_eob),
      .row_cfg    (row_cfg_delay_q[PATH_LAT-1]),
      .col_cfg    (col_cfg_delay_q[PATH_LAT-1])
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic              init = 1'b1;
  logic [4:0]        pick_row_q;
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

  // The column state after row r is the remainder of the column so far times
  // x^d (d = m or 2m), held left-aligned, and the checker's Horner sums are
  // that column evaluated at a and a^3. So S1 is the state at a times a^-d,
  // and for t = 2 S3 is the state at a^3 times a^-3d, for every row r. The
  // two together fix all 2m state bits. The parity rows shift the state out
  // from the top, so after row r the bits below the rows still to come are
  // clear.
  logic              check_open;
  logic [4:0]        check_last;
  logic [P-1:0]      pick_state;
  logic [M-1:0]      state_at_alpha;
  logic [M-1:0]      state_at_cube;
  logic              syndrome_tracks;
  logic              parity_tracks;
  logic              shifted_clear;
  logic              shortened_zero;
  logic              state_rows_coded;

  // checker sums with the beat of this cycle
  logic [LANES-1:0][M-1:0] check_syndrome;
  logic [LANES-1:0][M-1:0] check_syndrome3;
  logic [LANES-1:0]        check_parity;

  // settings of the block at the checker
  logic [SHORT_W-1:0] block_row_short;
  logic [SHORT_W-1:0] block_col_short;
  logic               block_row_t_m1;
  logic               block_col_t_m1;

  assign block_row_short = out_valid && out_sob ? row_cfg_delay_q[PATH_LAT-1].short_len
                         : check_row_cfg.short_len;
  assign block_col_short = out_valid && out_sob ? col_cfg_delay_q[PATH_LAT-1].short_len
                         : check_col_cfg.short_len;
  assign block_row_t_m1  = out_valid && out_sob ? row_cfg_delay_q[PATH_LAT-1].t_m1
                         : check_row_cfg.t_m1;
  assign block_col_t_m1  = out_valid && out_sob ? col_cfg_delay_q[PATH_LAT-1].t_m1
                         : check_col_cfg.t_m1;

  assign check_open = out_valid || check_in_block;
  assign check_last = !out_valid ? check_row - 1'b1 : out_sob ? '0 : check_row;

  function automatic logic [M-1:0] times_alpha(logic [M-1:0] value);
    return {value[M-2:0], 1'b0} ^ (value[M-1] ? M'(POLY_M5) : '0);
  endfunction

  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      check_syndrome[c]  = out_valid && out_sob ? '0 : check_syndrome_q[c];
      check_syndrome3[c] = out_valid && out_sob ? '0 : check_syndrome3_q[c];
      check_parity[c]    = out_valid && out_sob ? 1'b0 : check_parity_q[c];
      if (out_valid && int'(check_last) < LAST_ROW) begin
        check_syndrome[c]  = times_alpha(check_syndrome[c]) ^ M'(out_data[c]);
        check_syndrome3[c] = times_alpha(times_alpha(times_alpha(check_syndrome3[c])))
                             ^ M'(out_data[c]);
      end
      if (out_valid && out_data[c]) begin
        check_parity[c] = !check_parity[c];
      end
    end
  end

  // state bit b of the left-aligned state stands for x^(b - P + d)
  always_comb begin
    int degree;
    degree         = degree_of(block_col_t_m1);
    pick_state     = col_state[pick_lane];
    state_at_alpha = '0;
    state_at_cube  = '0;
    for (int b = 0; b < P; b++) begin
      if (pick_state[b] && b >= P - degree) begin
        state_at_alpha ^= alpha_power(b - P);
        state_at_cube ^= alpha_power(3 * (b - P));
      end
    end
  end

  always_comb begin
    int clear_bits;
    syndrome_tracks = int'(check_last) == LAST_ROW
                      || (check_syndrome[pick_lane] == state_at_alpha
                          && (!block_col_t_m1 || check_syndrome3[pick_lane] == state_at_cube));
    parity_tracks   = int'(check_last) == LAST_ROW || check_parity[pick_lane] == col_parity[pick_lane];
    if (int'(check_last) < k_of(block_col_t_m1)) begin
      clear_bits = P - degree_of(block_col_t_m1);
    end else begin
      clear_bits = P - (LAST_ROW - 1 - int'(check_last));
    end
    shifted_clear = 1'b1;
    for (int b = 0; b < P; b++) begin
      if (b < clear_bits && pick_state[b]) shifted_clear = 1'b0;
    end
    shortened_zero = check_syndrome == '0 && check_syndrome3 == '0 && check_parity == '0;
  end

  // Every information row but the picked one is zero, so every column that
  // the picked row's codeword sets holds the same state, and every other
  // column is clear.
  typedef logic [LANES-1:0][LANES-1:0] lane_words_t;

  // x^e mod g(x) of the row code, degree d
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

  function automatic lane_words_t unit_codewords(logic t_m1);
    lane_words_t  result;
    logic [P-1:0] parity;
    result = '0;
    for (int lane = 0; lane < k_of(t_m1); lane++) begin
      result[lane] = LANES'(1) << lane;
      parity       = x_power(t_m1, LANES - 2 - lane);
      for (int e = 0; e < degree_of(t_m1); e++) begin
        result[lane][LANES-2-e] = parity[e];
      end
      result[lane][LANES-1] = ^result[lane][LANES-2:0];
    end
    return result;
  endfunction

  localparam lane_words_t UNIT_CODEWORDS_T1 = unit_codewords(1'b0);
  localparam lane_words_t UNIT_CODEWORDS_T2 = unit_codewords(1'b1);

  logic [LANES-1:0] picked_word;

  assign picked_word = int'(pick_lane) < int'(block_row_short) ? '0
                     : block_row_t_m1 ? UNIT_CODEWORDS_T2[pick_lane] : UNIT_CODEWORDS_T1[pick_lane];

  always_comb begin
    state_rows_coded = 1'b1;
    for (int c = 0; c < LANES; c++) begin
      if (col_state[c] != (picked_word[c] ? col_state[pick_lane] : '0)
          || col_parity[c] != (picked_word[c] && col_parity[pick_lane])
          || check_syndrome[c] != (picked_word[c] ? check_syndrome[pick_lane] : '0)
          || check_syndrome3[c] != (picked_word[c] ? check_syndrome3[pick_lane] : '0)
          || check_parity[c] != (picked_word[c] && check_parity[pick_lane])) begin
        state_rows_coded = 1'b0;
      end
    end
  end

  f_check_one_beat_rows :
  assert property (@(posedge clk) !rst_n || !check_beat);

  f_check_framing :
  assert property (@(posedge clk) !rst_n || check_in_block == (check_row != '0));

  // Every beat in the datapath is the row after the one ahead of it, and
  // carries the settings of that row's block unless it starts a block.
  logic      beats_chained;
  logic [4:0] chain_row;
  code_cfg_t chain_row_cfg;
  code_cfg_t chain_col_cfg;

  always_comb begin
    beats_chained = 1'b1;
    chain_row     = check_row;
    chain_row_cfg = check_row_cfg;
    chain_col_cfg = check_col_cfg;
    for (int j = PATH_LAT - 1; j >= 0; j--) begin
      if (flight_q[j]) begin
        if (row_delay_q[j] != chain_row
            || (row_delay_q[j] != '0
                && (row_cfg_delay_q[j] != chain_row_cfg || col_cfg_delay_q[j] != chain_col_cfg))
            || row_cfg_delay_q[j].code != CODE_32
            || int'(row_cfg_delay_q[j].short_len) >= k_of(row_cfg_delay_q[j].t_m1)
            || col_cfg_delay_q[j].code != CODE_32
            || int'(col_cfg_delay_q[j].short_len) >= k_of(col_cfg_delay_q[j].t_m1)) begin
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

  f_check_setting :
  assert property (@(posedge clk)
      !rst_n || !check_in_block || (check_row_cfg.code == CODE_32 && check_col_cfg.code == CODE_32
      && int'(check_row_cfg.short_len) < k_of(check_row_cfg.t_m1)
      && int'(check_col_cfg.short_len) < k_of(check_col_cfg.t_m1)));

  f_beats_chained :
  assert property (@(posedge clk) !rst_n || beats_chained);

  f_check_row :
  assert property (@(posedge clk) !rst_n || check_row == row_q - 5'(in_flight));

  f_column_state :
  assert property (@(posedge clk)
      !rst_n || !check_open || int'(check_last) < int'(block_col_short)
      || (syndrome_tracks && parity_tracks && shifted_clear && state_rows_coded));

  f_shortened_rows :
  assert property (@(posedge clk)
      !rst_n || !check_open || int'(check_last) >= int'(block_col_short) || shortened_zero);

endmodule
