// =============================================================================
// pz_pkg.sv : shared widths, codes, configuration and unit structs
// =============================================================================

package pz_pkg;

  // ===========================================================================
  // Grid and symbol formats
  // ===========================================================================

  localparam int LANES      = 32;  // soft values per beat
  localparam int LANE_W     = 5;   // log2(LANES)

  localparam int R_W        = 5;   // channel value R
  localparam int W_W        = 6;   // extrinsic value W
  localparam int RP_W       = 7;   // R' = sat(R + alpha*W)
  localparam int MAG_W      = 6;   // |R'|
  localparam int MET_W      = 9;   // candidate metric
  localparam int F_W        = 6;   // reliability F after saturation
  localparam int ALPHA_W    = 5;   // alpha, unsigned, ALPHA_FRAC fraction bits
  localparam int ALPHA_FRAC = 4;
  localparam int BETA_W     = 6;   // beta, unsigned, metric units
  localparam int GAMMA_W    = 6;   // gamma, unsigned, metric units

  localparam int R_MAX      = 15;
  localparam int W_MAX      = 31;
  localparam int RP_MAX     = 63;
  localparam int MET_MAX    = 511;
  localparam int F_MAX      = 63;

  // soft output of the last half-iteration, -SOFT_MAX..SOFT_MAX
  localparam int SOFT_W     = 7;
  localparam int SOFT_MAX   = 63;

  // full-confidence zero inserted at shortened positions
  localparam logic [R_W-1:0] R_SHORT = R_W'(R_MAX);
  localparam logic [W_W-1:0] W_SHORT = W_W'(W_MAX);

  // ===========================================================================
  // Component codes
  // ===========================================================================

  // Code size: n = 32 << code, m = 5 + code. A component code is named by its
  // size and its correcting power t = t_m1 + 1 (code_cfg_t); its index
  // {t_m1, code} = 4*(t - 1) + m - 5 is the register value. eBCH(n, n-t*m-1).
  typedef enum logic [1:0] {
    CODE_32  = 2'd0,
    CODE_64  = 2'd1,
    CODE_128 = 2'd2,
    CODE_256 = 2'd3
  } code_t;

  localparam int M_MIN     = 5;
  localparam int M_MAX     = 8;
  localparam int N_ABS_MAX = 256;
  localparam int POS_W     = 8;   // position inside a line, 0..n-1
  localparam int SHORT_W   = 8;   // shortening s, 0..k-1
  localparam int BEAT_W    = 3;   // beat index inside a line, 0..B_MAX-1
  localparam int LINE_W    = 8;   // line index inside a block

  // primitive polynomials without the x^m term, bit i = coefficient of x^i
  localparam logic [M_MAX-1:0] POLY_M5 = 8'h05;  // x^5 + x^2 + 1
  localparam logic [M_MAX-1:0] POLY_M6 = 8'h1B;  // x^6 + x^4 + x^3 + x + 1
  localparam logic [M_MAX-1:0] POLY_M7 = 8'h03;  // x^7 + x + 1
  localparam logic [M_MAX-1:0] POLY_M8 = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1

  function automatic int code_n(code_t code);
    return 32 << code;
  endfunction

  function automatic int code_m(code_t code);
    return M_MIN + int'(code);
  endfunction

  // every caller names t, so that no t = 2 code is sized as a t = 1 code
  function automatic int code_k(code_t code, logic t_m1);
    return code_n(code) - (t_m1 ? 2 : 1) * code_m(code) - 1;
  endfunction

  localparam int CODE_IDX_W = 3;  // {t_m1, code}, register code fields

  // ===========================================================================
  // Decoder options
  // ===========================================================================

  typedef enum logic [1:0] {
    PAT_4  = 2'd0,
    PAT_8  = 2'd1,
    PAT_16 = 2'd2
  } pat_t;

  typedef enum logic [0:0] {
    RULE_COMPETITOR = 1'b0,
    RULE_SIMPLIFIED = 1'b1
  } rule_t;

  // combining of a retransmission with a kept block
  typedef enum logic [0:0] {
    COMB_SUM  = 1'b0,   // sat(R_b + R_in), -15..15
    COMB_MEAN = 1'b1    // (R_b + R_in)/2, halves rounded away from zero
  } comb_rule_t;

  localparam int PATTERNS = 16;
  localparam int LRPS     = 4;
  localparam int PAT_W    = 4;    // pattern index

  // ===========================================================================
  // Builds
  // ===========================================================================

  localparam int HI_MAX      = 16;  // half-iteration parameter sets held
  localparam int HI_LINK     = 8;
  localparam int LINK_ITER   = 4;   // iterations run, as the link build reports them
  localparam int ITER_W      = 4;   // iterations, terminal build 1..8
  localparam int TOTAL_W     = 20;  // programmed total latency, cycles
  localparam int CFG_INDEX_W = 8;
  localparam int TAG_W       = 64;
  localparam int SEQ_W       = 8;   // block sequence number
  localparam int TIME_W      = 24;  // free-running cycle counter

  localparam int LINK_N_MAX  = 128;
  localparam int TERM_N_MAX  = 256;

  // soft-combining buffers of each build, and the index field of s_axis_tuser
  localparam int LINK_NB    = 8;
  localparam int TERM_NB    = 4;
  localparam int COMB_IDX_W = 3;
  localparam int S_USER_W   = TAG_W + 1 + 2 + COMB_IDX_W;  // 70

  function automatic int b_max(int n_max);
    return n_max / LANES;
  endfunction

  function automatic int t_max(int n_max);
    return LANES * b_max(n_max) * b_max(n_max);
  endfunction

  // ===========================================================================
  // Build timing (Penzance-TPC specification, sections 6, 7.2, 8.5 and 13.7)
  // ===========================================================================

  localparam int FMT_LAT        = 2;    // s_axis beat to engine E1 input
  localparam int ENG_PIPE       = 28;   // engine stages after the line's last beat
  localparam int TP_EXTRA       = 8;    // transpose delay beyond T_MAX
  localparam int LINK_P_MAX     = 1024;
  localparam int TERM_P_MAX     = 65536;
  localparam int LRP_LAT        = 4;    // selector, eol beat to result
  localparam int TPD_LAT        = 10;   // pattern decoder, line in to candidates, t = 1 and 2

  // store read lead of pz_comb, formatter beat to first engine input beat
  function automatic int comb_lat(int n_max);
    return b_max(n_max) + 6;
  endfunction

  // first accepted s_axis beat to the first engine input beat
  function automatic int in_lat(int n_max);
    return FMT_LAT + comb_lat(n_max);
  endfunction

  function automatic int eng_lat(int n_max);
    return b_max(n_max) + ENG_PIPE;
  endfunction

  function automatic int tp_lat(int n_max);
    return t_max(n_max) + TP_EXTRA;
  endfunction

  // transpose read lead, rd_start to the first read beat
  function automatic int tp_rd_lat(int n_max);
    return b_max(n_max) + 4;
  endfunction

  // link transpose words per bank, the multiple of 64 above (L_TP + T_MAX)/2
  function automatic int link_tp_depth(int n_max);
    return ((tp_lat(n_max) + t_max(n_max)) / 128 + 1) * 64;
  endfunction

  // Terminal transpose words per bank, the multiple of 256 above half the
  // longest write-to-read span K*T - L_ENG + T. K = 3 only at T = 32.
  function automatic int term_tp_depth(int n_max);
    int span;
    span = (t_max(n_max) == LANES ? 4 * LANES : 3 * t_max(n_max)) - eng_lat(n_max);
    return (span / 512 + 1) * 256;
  endfunction

  // Output latency of each size, first m_axis beat after the output transpose
  // read start. Each is the largest packing lead over every code pair and
  // shortening of the size, as tb_out_lead measures it, plus ten.
  localparam int OUT_LAT_32     = 41;
  localparam int OUT_LAT_64     = 96;
  localparam int LINK_OUT_LAT   = 194;
  localparam int TERM_OUT_LAT   = 400;

  function automatic int out_lat(int n_max);
    case (n_max)
      32:      return OUT_LAT_32;
      64:      return OUT_LAT_64;
      128:     return LINK_OUT_LAT;
      default: return TERM_OUT_LAT;
    endcase
  endfunction

  // natural latency of the link build, first s_axis beat to first m_axis beat
  function automatic int link_latency(int n_max = LINK_N_MAX);
    return in_lat(n_max) + 8 * eng_lat(n_max) + 8 * tp_lat(n_max) + out_lat(n_max);
  endfunction

  localparam int OUT_LAT        = LINK_OUT_LAT;
  localparam int LINK_TP_RD_LAT = tp_rd_lat(LINK_N_MAX);
  localparam int TERM_TP_RD_LAT = tp_rd_lat(TERM_N_MAX);
  localparam int TERM_TP_DEPTH  = term_tp_depth(TERM_N_MAX);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    logic [ALPHA_W-1:0] alpha;
    logic [BETA_W-1:0]  beta;
    logic [GAMMA_W-1:0] gamma;
  } hi_param_t;

  typedef struct packed {
    logic                t_m1;        // correcting power t - 1
    code_t               code;        // size, m - 5
    logic [SHORT_W-1:0]  short_len;
  } code_cfg_t;

  // one configuration struct, held as shadow, pending and active copies
  typedef struct packed {
    code_cfg_t                row;         // row code n2, s2
    code_cfg_t                col;         // column code n1, s1
    pat_t                     patterns;
    rule_t                    rule;
    comb_rule_t               comb_rule;
    logic [ITER_W-1:0]        iterations;  // terminal build only
    logic                     et_enable;   // early termination, terminal build only
    logic [ITER_W-1:0]        et_min;      // first iteration that may terminate, 1..8
    logic                     const_delay;
    logic [TOTAL_W-1:0]       total;
    hi_param_t [HI_MAX-1:0]   hi;
    code_cfg_t                enc_row;     // encoder row code
    code_cfg_t                enc_col;     // encoder column code
  } pz_cfg_t;

  // register reset values of the half-iteration parameters
  localparam hi_param_t [HI_MAX-1:0] HI_RESET = '{
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},  // 15
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd8, beta: 6'd18, gamma: 6'd30},
    '{alpha: 5'd4, beta: 6'd15, gamma: 6'd30},  // 1
    '{alpha: 5'd0, beta: 6'd10, gamma: 6'd30}  // 0
  };

  // per-block snapshot carried by link-build descriptors
  typedef struct packed {
    code_cfg_t                row;
    code_cfg_t                col;
    pat_t                     patterns;
    rule_t                    rule;
    comb_rule_t               comb_rule;
    hi_param_t [HI_LINK-1:0]  hi;
    logic [CFG_INDEX_W-1:0]   cfg_index;
  } blk_cfg_t;

  // ===========================================================================
  // Half-iteration engine
  // ===========================================================================

  // line context, valid on every beat of a line
  typedef struct packed {
    logic                t_m1;        // line code's correcting power t - 1
    code_t               code;        // line code's size
    logic [SHORT_W-1:0]  short_len;   // line shortening
    logic [BEAT_W-1:0]   beats_m1;    // B - 1
    logic                void_line;   // line lies in the other code's shortening
    logic                bypass;      // line of a terminated block, not decoded
    pat_t                patterns;
    rule_t               rule;
    hi_param_t           hi;
    logic [SEQ_W-1:0]    seq;         // owning block
  } eng_ctx_t;

  // engine input beat
  typedef struct packed {
    logic                         sol;    // first beat of a line
    logic                         eol;    // last beat of a line
    logic [BEAT_W-1:0]            beat;
    eng_ctx_t                     ctx;
    logic [LANES-1:0][R_W-1:0]    r;
    logic [LANES-1:0][W_W-1:0]    w;
    logic [LANES-1:0]             d;      // previous pass's decisions, bypass lines only
  } eng_req_t;

  // engine output beat
  typedef struct packed {
    logic                         sol;
    logic                         eol;
    logic [BEAT_W-1:0]            beat;
    logic [SEQ_W-1:0]             seq;
    logic [LANES-1:0][R_W-1:0]    r;      // R passed through
    logic [LANES-1:0][W_W-1:0]    w;      // extrinsic W
    logic [LANES-1:0]             d;      // decision bits, 1 = negative
    logic [LANES-1:0][SOFT_W-1:0] soft_value;  // soft value of D, two's complement
  } eng_rsp_t;

  // least reliable positions of one line
  typedef struct packed {
    logic [LRPS-1:0]                 valid;
    logic [LRPS-1:0][POS_W-1:0]      pos;   // grid position 32*beat + lane
    logic [LRPS-1:0][MAG_W-1:0]      mag;
  } lrp_set_t;

  localparam int CORR_SLOTS = 2;  // corrections of a pattern, t = 2

  // One decoded test pattern, as a set of flips against the hard decision y.
  // Slot 0 holds X (or X1, or n-1 alone), slot 1 holds X2 or the n-1 that
  // follows X. A correction on an LRP is folded into lrp_flip and leaves its
  // slot's extra bit clear. A t = 1 line never sets extra[1].
  typedef struct packed {
    logic                                 valid;      // a codeword
    logic [LRPS-1:0]                      lrp_flip;   // flips on the LRPs after folding
    logic [CORR_SLOTS-1:0]                extra;      // slot i flips a position outside the LRPs
    logic [CORR_SLOTS-1:0][POS_W-1:0]     extra_pos;  // grid position of slot i's flip
    logic [MET_W-1:0]                     metric;
  } cand_t;

  // ===========================================================================
  // Soft combining
  // ===========================================================================

  // s_axis_tuser[69:65] of a start-of-block beat
  typedef struct packed {
    logic [COMB_IDX_W-1:0] index;    // [69:67] buffer to combine with
    logic                  combine;  // [66]
    logic                  keep;     // [65] keep the block if it fails
  } comb_req_t;

  typedef enum logic [1:0] {
    COMB_NONE    = 2'd0,
    COMB_DONE    = 2'd1,
    COMB_MISSED  = 2'd2,
    COMB_REFUSED = 2'd3
  } comb_outcome_t;

  // per-block combining fields, carried in the descriptor
  typedef struct packed {
    logic          keep;
    comb_outcome_t outcome;
  } blk_comb_t;

  // ===========================================================================
  // Block descriptors
  // ===========================================================================

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [TIME_W-1:0]   start;       // cycle of the first s_axis beat
    blk_cfg_t            cfg;
    blk_comb_t           comb;
    logic [TAG_W-1:0]    tag;
  } blk_desc_t;

  // ===========================================================================
  // Early termination, terminal build
  // ===========================================================================

  localparam int ET_ENTRY_W = 2;  // sequencer block entries, four

  // a column pass's check, carried through the second final check
  typedef struct packed {
    logic [ET_ENTRY_W-1:0] entry;
    logic [ITER_W-1:0]     iteration;  // the pass ends iteration i, 1..I-1
  } et_info_t;

  // ===========================================================================
  // Output status word
  // ===========================================================================

  localparam int CORR_W = 17;

  typedef struct packed {
    logic [CFG_INDEX_W-1:0] cfg_index;   // [31:24]
    logic [COMB_IDX_W-1:0]  kept_index;  // [23:21]
    logic                   kept;        // [20]
    comb_outcome_t          comb;        // [19:18]
    logic [CORR_W-1:0]      corrected;   // [17:1]
    logic                   pass;        // [0]
  } status_t;

  localparam int M_USER_W = 101;         // status, tag, truncated, iterations
  localparam int M_SOFT_W = LANES * SOFT_W;  // soft field i of data bit i

  // ===========================================================================
  // Register reset configuration
  // ===========================================================================

  localparam code_cfg_t CODE_RESET = '{t_m1: 1'b0, code: CODE_32, short_len: '0};

  function automatic pz_cfg_t cfg_reset(logic [TOTAL_W-1:0] total);
    return '{
        row: CODE_RESET,
        col: CODE_RESET,
        patterns: PAT_16,
        rule: RULE_COMPETITOR,
        comb_rule: COMB_SUM,
        iterations: ITER_W'(4),
        et_enable: 1'b0,
        et_min: ITER_W'(1),
        const_delay: 1'b0,
        total: total,
        hi: HI_RESET,
        enc_row: CODE_RESET,
        enc_col: CODE_RESET
    };
  endfunction

  localparam pz_cfg_t CFG_RESET = cfg_reset(TOTAL_W'(link_latency()));

  // ===========================================================================
  // Output stage sizes of each build (Penzance-TPC specification, section 8.7)
  // ===========================================================================

  // release buffer beats and queued blocks
  function automatic int link_out_beats(int n_max);
    return out_lat(n_max) + LINK_P_MAX + 2 * LANES;
  endfunction

  function automatic int term_out_beats(int n_max);
    return (out_lat(n_max) + TERM_P_MAX + 5 * t_max(n_max)) / 2 + 2 * LANES;
  endfunction

  function automatic int link_out_blocks(int n_max);
    return (tp_lat(n_max) + out_lat(n_max) + LINK_P_MAX) / LANES + 2;
  endfunction

  function automatic int term_out_blocks(int n_max);
    return (tp_lat(n_max) + out_lat(n_max) + TERM_P_MAX + t_max(n_max)) / (2 * LANES) + 4;
  endfunction

  localparam int LINK_OUT_BEATS  = link_out_beats(LINK_N_MAX);
  localparam int TERM_OUT_BEATS  = term_out_beats(TERM_N_MAX);
  localparam int LINK_OUT_BLOCKS = link_out_blocks(LINK_N_MAX);
  localparam int TERM_OUT_BLOCKS = term_out_blocks(TERM_N_MAX);

endpackage
