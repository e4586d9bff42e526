// =============================================================================
// pz_out_pkg.sv : output stage block shape and field arithmetic
// =============================================================================

package pz_out_pkg;
  import pz_pkg::*;

  // ===========================================================================
  // Block shape
  // ===========================================================================

  localparam int SKIP_W = LANE_W;

  typedef struct packed {
    logic              col_t_m1;      // column code's t - 1
    code_t             col_code;      // column code, grid rows
    logic [BEAT_W-1:0] col_beats_m1;  // Bc - 1
    logic [SKIP_W-1:0] top_skip;      // shortened grid rows at the top
    logic [LINE_W-1:0] info_row_hi;   // last grid row holding information
    logic              row_t_m1;      // row code's t - 1
    code_t             row_code;      // row code, grid positions
    logic [BEAT_W-1:0] row_beats_m1;  // Br - 1
    logic [SKIP_W-1:0] left_skip;     // shortened grid positions on the left
    logic [POS_W-1:0]  info_col_hi;   // last grid position holding information
  } out_shape_t;

  // Code lengths are multiples of 32, so whole beats of shortening leave the
  // grid and only the partial beat remains as skipped rows or positions.
  // verilator lint_off UNUSEDSIGNAL
  function automatic out_shape_t out_shape(blk_cfg_t cfg);
    out_shape_t shape;
    logic [SHORT_W-1:0] col_whole;
    logic [SHORT_W-1:0] row_whole;
    col_whole          = {cfg.col.short_len[SHORT_W-1:SKIP_W], {SKIP_W{1'b0}}};
    row_whole          = {cfg.row.short_len[SHORT_W-1:SKIP_W], {SKIP_W{1'b0}}};
    shape.col_t_m1     = cfg.col.t_m1;
    shape.col_code     = cfg.col.code;
    shape.col_beats_m1 = BEAT_W'((1 << cfg.col.code) - 1 - int'(col_whole) / LANES);
    shape.top_skip     = cfg.col.short_len[SKIP_W-1:0];
    shape.info_row_hi  = LINE_W'(code_k(cfg.col.code, cfg.col.t_m1) - 1 - int'(col_whole));
    shape.row_t_m1     = cfg.row.t_m1;
    shape.row_code     = cfg.row.code;
    shape.row_beats_m1 = BEAT_W'((1 << cfg.row.code) - 1 - int'(row_whole) / LANES);
    shape.left_skip    = cfg.row.short_len[SKIP_W-1:0];
    shape.info_col_hi  = POS_W'(code_k(cfg.row.code, cfg.row.t_m1) - 1 - int'(row_whole));
    return shape;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Words per bank of the output transpose. A bank address is used up every
  // 16 write cycles, and a word is read at most L_TP + T_MAX - 4*B_MAX + 3
  // cycles after the block's first write.
  function automatic int tp_depth(int n_max);
    return 1 << $clog2((tp_lat(n_max) + t_max(n_max) - 4 * b_max(n_max) + 3) / 16 + 1);
  endfunction

  // Per-beat arrays get a power-of-two count of entries, so that no index
  // can pass their end.
  function automatic int beat_index_w(int beats);
    return beats > 1 ? $clog2(beats) : 1;
  endfunction

  // ===========================================================================
  // Field arithmetic
  // ===========================================================================

  function automatic logic [M_MAX-1:0] gf_poly(int code);
    case (code)
      0:       return POLY_M5;
      1:       return POLY_M6;
      2:       return POLY_M7;
      default: return POLY_M8;
    endcase
  endfunction

  // multiply by the primitive element a in GF(2^m), m = 5 + code
  function automatic logic [M_MAX-1:0] gf_mul_a(int code, logic [M_MAX-1:0] value);
    logic [M_MAX:0] wide;
    logic [M_MAX:0] mask;
    int m;
    m    = M_MIN + code;
    mask = (M_MAX + 1)'((1 << m) - 1);
    wide = {value, 1'b0};
    if (wide[m]) begin
      wide = wide ^ {1'b0, gf_poly(code)};
    end
    wide = wide & mask;
    return wide[M_MAX-1:0];
  endfunction

  function automatic logic [M_MAX-1:0] gf_pow(int code, int exponent);
    logic [M_MAX-1:0] value;
    value = M_MAX'(1);
    for (int i = 0; i < exponent; i++) begin
      value = gf_mul_a(code, value);
    end
    return value;
  endfunction

endpackage
