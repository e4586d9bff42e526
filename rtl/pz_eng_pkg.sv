// =============================================================================
// pz_eng_pkg.sv : half-iteration engine internal types
// =============================================================================

package pz_eng_pkg;

  import pz_pkg::*;

  // Lint runs with another unit as top read this package without using it.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Timing
  // ===========================================================================

  localparam int LOC_LAT = 6;  // pz_tpd_locator, syndromes in to corrections out
  localparam int REL_LAT = 6;  // pz_rel, line request to decision at the sol beat
  localparam int REL_OUT_LAT = 2;  // pz_rel, beat in to response out

  localparam int SHORT_LANES_W = 6;  // shortened lanes of a beat, 0..32
  localparam int SUM_W = 8;  // R + alpha*W and F - R' before saturation

  // ===========================================================================
  // Beat in the line buffer
  // ===========================================================================

  typedef struct packed {
    logic                        sol;
    logic                        eol;
    logic [BEAT_W-1:0]           beat;
    eng_ctx_t                    ctx;
    logic [SHORT_LANES_W-1:0]    short_lanes;  // lanes below this are shortened
    logic [LANES-1:0][R_W-1:0]   r;
    logic [LANES-1:0]            y;            // hard decision, 1 = negative
    logic [LANES-1:0][MAG_W-1:0] mag;          // |R'|
  } eng_beat_t;

  // ===========================================================================
  // Reliability unit
  // ===========================================================================

  // decoded line, one request per line
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    rule_t                rule;
    logic [BETA_W-1:0]    beta;
    logic [GAMMA_W-1:0]   gamma;
    logic                 syn_zero;  // line syndromes (S1, and S3 at t = 2) and parity zero
    lrp_set_t             lrp;
    cand_t [PATTERNS-1:0] cand;
  } rel_line_t;

  // one position of a line that carries its own F or a flip of Cd
  typedef struct packed {
    logic             on;    // f applies here
    logic             flip;  // Cd differs from y here
    logic [POS_W-1:0] pos;
    logic [F_W-1:0]   f;
  } rel_entry_t;

  // decision of a line, F_j is f_default wherever no entry is on
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic [F_W-1:0]            f_default;
    rel_entry_t [LRPS-1:0]     lrp;
    rel_entry_t [CORR_SLOTS*PATTERNS-1:0] extra;  // entry 2p + i: slot i of pattern p
  } rel_dec_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
