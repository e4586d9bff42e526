// =============================================================================
// pz_lat_seq_chk.sv : link stage windows and descriptor hand-over
// =============================================================================

module pz_lat_seq_chk
  import pz_pkg::*;
#(
    parameter int N_MAX  = LINK_N_MAX,
    parameter int STAGES = HI_LINK
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    input logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0] now,

    // block events, as the sequencer takes them
    input logic              blk_start,
    input logic [ SEQ_W-1:0] blk_start_seq,
    input logic [ TAG_W-1:0] blk_start_tag,
    input blk_cfg_t          blk_start_cfg,
    input logic [TIME_W-1:0] blk_start_due,
    input logic              blk_done,
    input logic              blk_abort,

    // beats offered to each engine, and the output stage's descriptor
    input logic      [STAGES-1:0]             eng_valid,
    input eng_ctx_t  [STAGES-1:0]             eng_ctx,
    input logic                               desc_valid,
    input blk_desc_t                          desc,
    input logic      [TIME_W-1:0]             desc_due
);

  localparam int L_IN = FMT_LAT + comb_lat(N_MAX);
  localparam int STAGE_STEP = eng_lat(N_MAX) + tp_lat(N_MAX);
  localparam int OUT_OFFSET = L_IN + (STAGES - 1) * STAGE_STEP + eng_lat(N_MAX);

  function automatic int stage_offset(int stage);
    return L_IN + (stage - 1) * STAGE_STEP;
  endfunction

  function automatic int line_beats(code_cfg_t code);
    return (code_n(code.code) - int'(code.short_len) + LANES - 1) / LANES;
  endfunction

  // cycles since a block's first beat, modulo the time base
  function automatic int age_of(logic [TIME_W-1:0] time_now, logic [TIME_W-1:0] start);
    logic [TIME_W-1:0] age;
    age = time_now - start;
    return int'(age);
  endfunction

  typedef struct {
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] start;
    logic [TIME_W-1:0] due;
    int                beats;
    blk_cfg_t          cfg;
    logic [TAG_W-1:0]  tag;
  } blk_t;

  // ===========================================================================
  // Blocks in flight
  // ===========================================================================

  // Stage k takes a block's T beats from t0 + stage_offset(k). A block that
  // aborts a cycles after t0 has its first a - L_FMT beats at E1, which drops
  // the rest L_COMB cycles after the abort. The output stage gets the
  // descriptor at t0 + OUT_OFFSET.
  logic open_valid;
  blk_t open_blk;
  blk_t stage_queue[STAGES][$];
  blk_t desc_queue[$];

  // The queues are edited in place, so this block is a plain always.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        stage_queue[k].delete();
      end
      desc_queue.delete();
    end else begin
      for (int k = 0; k < STAGES; k++) begin
        if (stage_queue[k].size() != 0 && age_of(now, stage_queue[k][0].start)
            >= stage_offset(k + 1) + stage_queue[k][0].beats - 1) begin
          void'(stage_queue[k].pop_front());
        end
      end
      if (desc_valid && desc_queue.size() != 0) begin
        void'(desc_queue.pop_front());
      end
      if (blk_abort && open_valid && stage_queue[0].size() != 0) begin
        int age;
        age = age_of(now, stage_queue[0][$].start);
        if (age <= FMT_LAT) begin
          void'(stage_queue[0].pop_back());
        end else begin
          stage_queue[0][$].beats = age - FMT_LAT;
        end
      end
      if (blk_done && open_valid) begin
        for (int k = 1; k < STAGES; k++) begin
          stage_queue[k].push_back(open_blk);
        end
        desc_queue.push_back(open_blk);
      end
      if (blk_start) begin
        open_valid     <= 1'b1;
        open_blk.seq   <= blk_start_seq;
        open_blk.start <= now;
        open_blk.due   <= blk_start_due;
        open_blk.beats <= LANES * line_beats(blk_start_cfg.row) * line_beats(blk_start_cfg.col);
        open_blk.cfg   <= blk_start_cfg;
        open_blk.tag   <= blk_start_tag;
        stage_queue[0].push_back('{
            seq: blk_start_seq,
            start: now,
            due: blk_start_due,
            beats: LANES * line_beats(blk_start_cfg.row) * line_beats(blk_start_cfg.col),
            cfg: blk_start_cfg,
            tag: blk_start_tag
        });
      end else if (blk_done || blk_abort) begin
        open_valid <= 1'b0;
      end
    end
  end

  logic      [STAGES-1:0]            stage_expected;
  logic      [STAGES-1:0][SEQ_W-1:0] stage_seq;
  code_cfg_t [STAGES-1:0]            stage_code;
  hi_param_t [STAGES-1:0]            stage_hi;
  logic                         desc_expected;
  blk_t                         desc_front;

  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      stage_expected[k] = 1'b0;
      stage_seq[k]      = '0;
      stage_code[k]     = '0;
      stage_hi[k]       = '0;
      if (stage_queue[k].size() != 0) begin
        // odd stages decode rows, even stages columns
        stage_code[k] = k % 2 == 0 ? stage_queue[k][0].cfg.row : stage_queue[k][0].cfg.col;
        stage_hi[k]   = stage_queue[k][0].cfg.hi[k];
        stage_expected[k] = age_of(now, stage_queue[k][0].start) >= stage_offset(k + 1)
            && age_of(now, stage_queue[k][0].start) < stage_offset(k + 1) + stage_queue[k][0].beats;
        stage_seq[k] = stage_queue[k][0].seq;
      end
    end
    desc_expected = 1'b0;
    desc_front    = '{seq: '0, start: '0, due: '0, beats: 0, cfg: '0, tag: '0};
    if (desc_queue.size() != 0) begin
      desc_front    = desc_queue[0];
      desc_expected = now == desc_front.start + TIME_W'(OUT_OFFSET);
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    a_seq_stage_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_valid[k] == stage_expected[k] && (!eng_valid[k] || eng_ctx[k].seq == stage_seq[k]));

    // each stage runs the block with the snapshot stored at its start
    a_seq_stage_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_valid[k] |-> eng_ctx[k].code == stage_code[k].code
        && eng_ctx[k].short_len == stage_code[k].short_len && eng_ctx[k].hi == stage_hi[k]);
  end

  a_seq_desc_offset :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid == desc_expected);

  a_seq_desc_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.seq == desc_front.seq && desc.start == desc_front.start
      && desc_due == desc_front.due);

  // the descriptor leaves the store as it was written
  a_seq_desc_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.cfg == desc_front.cfg && desc.tag == desc_front.tag);

endmodule
