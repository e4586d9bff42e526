// =============================================================================
// fv_lat_store_pkg.sv : sequencer holder types for the store proof
// =============================================================================

package fv_lat_store_pkg;
  import pz_pkg::*;

  // the same layouts as the sequencer's own holders
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] start;
    code_cfg_t         code;
    logic [BEAT_W-1:0] beats_m1;
    logic [BEAT_W-1:0] cross_m1;
    logic [LANE_W-1:0] void_lines;
    pat_t              patterns;
    rule_t             rule;
    hi_param_t         hi;
  } stage_blk_t;

  typedef struct packed {
    blk_desc_t         desc;
    logic [TIME_W-1:0] due;
  } entry_t;

endpackage
