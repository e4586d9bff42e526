// =============================================================================
// fv_lat_pass.sv : terminal pass schedule and last pass end
// =============================================================================

module fv_lat_pass
  import pz_pkg::*;
#(
    parameter int N_MAX    = 32,
    parameter int ITER_MAX = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input logic               commit_wait,
    input logic               out_idle,
    input logic               new_row_t_m1,
    input logic               new_col_t_m1,
    input logic [SHORT_W-1:0] new_row_short,
    input logic [SHORT_W-1:0] new_col_short,
    input logic [ ITER_W-1:0] new_iterations
);

  localparam int L_IN = in_lat(N_MAX);
  localparam int L_COMB = comb_lat(N_MAX);
  localparam int L_ENG = eng_lat(N_MAX);
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int INTERLEAVE = 3;  // K at T = 32
  localparam int SLOT_STEP = INTERLEAVE * T_BLOCK;
  localparam int DUE_LAT = 7;
  localparam int TRACK = 4;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int AGE_W = $clog2(T_BLOCK + 1);
  localparam int PASSES = 2 * ITER_MAX;
  localparam int PASS_W = $clog2(PASSES);
  localparam int SLOTS = PASSES * INTERLEAVE;
  localparam int BLOCKS = 4;
  localparam int ENTRY_W = $clog2(BLOCKS);
  localparam int HOLD_W = $clog2(L_ENG);
  localparam int PHASE_W = $clog2(T_BLOCK);
  localparam int LIFE = L_IN + L_ENG + SLOT_STEP * (PASSES - 1);
  localparam int COUNT_W = $clog2(LIFE + SLOT_STEP * PASSES + 1);

  if (SLOT_STEP != 96) begin : g_step_check
    $error("fv_lat_pass: steps() assumes K*T = 96");
  end

  // whole slot steps of K*T, as shifts
  function automatic logic [COUNT_W-1:0] steps(logic [PASS_W:0] count);
    return (COUNT_W'(count) << 6) + (COUNT_W'(count) << 5);
  endfunction

  // cycles from a block's start to its descriptor
  function automatic logic [COUNT_W-1:0] span(logic [PASS_W:0] total);
    return COUNT_W'(L_IN + L_ENG) + steps(total - 1'b1);
  endfunction

  // A finished block keeps the decoder busy until its last engine output
  // beat in s_axis time, T - 1 cycles past its descriptor and L_COMB ahead.
  localparam int FINISH_TAIL = T_BLOCK - 1 - L_COMB;

  // ===========================================================================
  // Time base and input blocks
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // The formatter closes a block with blk_done on its T-th beat.
  logic             open;
  logic [AGE_W-1:0] open_age;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic             blk_done;

  assign blk_done = open && open_age == AGE_W'(T_BLOCK - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_age <= '0;
      open_seq <= '0;
      next_seq <= '0;
    end else begin
      if (blk_start) begin
        open     <= 1'b1;
        open_age <= AGE_W'(1);
        open_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
      end else if (blk_done) begin
        open <= 1'b0;
      end else if (open) begin
        open_age <= open_age + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Every block in flight runs one configuration. A new one applies only at
  // a start-of-block in a drained cycle, as the register block does.
  pz_cfg_t run_cfg;
  pz_cfg_t new_cfg;
  pz_cfg_t start_cfg;
  logic    drained;
  logic    new_ok;

  always_comb begin
    new_cfg               = '0;
    new_cfg.row.t_m1      = new_row_t_m1;
    new_cfg.row.code      = CODE_32;
    new_cfg.row.short_len = new_row_short;
    new_cfg.col.t_m1      = new_col_t_m1;
    new_cfg.col.code      = CODE_32;
    new_cfg.col.short_len = new_col_short;
    new_cfg.iterations    = new_iterations;
  end

  assign new_ok = new_row_short < SHORT_W'(code_k(CODE_32, new_row_t_m1))
      && new_col_short < SHORT_W'(code_k(CODE_32, new_col_t_m1))
      && new_iterations >= ITER_W'(1) && new_iterations <= ITER_W'(ITER_MAX);

  assign start_cfg = drained && new_ok ? new_cfg : run_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cfg            <= '0;
      run_cfg.row.code   <= CODE_32;
      run_cfg.col.code   <= CODE_32;
      run_cfg.iterations <= ITER_W'(1);
    end else if (blk_start) begin
      run_cfg <= start_cfg;
    end
  end

  // the latency controller's due cycle, seven cycles after the start
  logic [DUE_LAT-1:0] due_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_pipe <= '0;
    end else begin
      due_pipe <= {due_pipe[DUE_LAT-2:0], blk_start};
    end
  end

  // first cycle after reset, and first block seen
  logic settled;
  logic begun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
      begun   <= 1'b0;
    end else begin
      settled <= 1'b1;
      if (blk_start) begin
        begun <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                   slot_open;
  logic                   eng_valid;
  logic                   eng_sol;
  logic                   eng_eol;
  logic      [BEAT_W-1:0] eng_beat;
  eng_ctx_t               eng_ctx;
  logic                   eng_from_fmt;
  logic                   out_to_stage;
  logic                   tp_wr_sob;
  logic      [BEAT_W-1:0] tp_wr_bw_m1;
  logic      [BEAT_W-1:0] tp_wr_rb_m1;
  logic      [ SEQ_W-1:0] tp_wr_seq;
  logic                   tp_rd_start;
  logic      [TIME_W-1:0] tp_rd_w0;
  logic      [BEAT_W-1:0] tp_rd_bw_m1;
  logic      [BEAT_W-1:0] tp_rd_rb_m1;
  logic                   desc_valid;
  blk_desc_t              desc;
  logic      [TIME_W-1:0] desc_due;
  logic                   out_released;

  // The unit's own state, exposed by the proof script, in its own layout
  typedef struct packed {
    logic               valid;
    logic [PASS_W-1:0]  pass;
    logic [SEQ_W-1:0]   seq;
    logic [ENTRY_W-1:0] entry;
    logic               last;
  } pass_t;

  // The low fields of the shape register, which sit at the same place
  // whatever the width of the grid field above them.
  typedef struct packed {
    logic [PHASE_W-1:0] t_m1;
    logic               k3;
    logic [PASS_W-1:0]  last_pass;
    logic [SLOTS-1:0]   mask;
    logic [LANE_W-1:0]  row_void;
    logic [LANE_W-1:0]  col_void;
  } shape_low_t;

  typedef struct packed {
    logic              valid;
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] start;
    logic [TAG_W-1:0]  tag;
    logic [TIME_W-1:0] due;
    blk_comb_t         comb;
    logic [PASS_W-1:0] pass;
  } entry_t;

  typedef struct packed {
    logic              valid;
    logic [HOLD_W-1:0] count;
    pass_t             pass;
  } hold_t;

  typedef struct packed {
    logic              running;
    pass_t             pass;
    logic [BEAT_W-1:0] beats_m1;
    logic [LINE_W-1:0] last_line;
    logic [LANE_W-1:0] void_lines;
    code_cfg_t         code;
  } frame_t;

  logic                                  eng_go;
  pass_t                                 eng_pass;
  logic                                  started_q;
  logic       [PHASE_W-1:0]              phase_q;
  logic       [  SLOTS-1:0]              occ_q;
  logic       [  SLOTS-1:0][ENTRY_W-1:0] owner_q;
  entry_t     [ BLOCKS-1:0]              entry_q;
  logic       [ENTRY_W-1:0]              free_q;
  logic                                  free_any_q;
  shape_low_t                            run_low;
  pz_cfg_t                               run_cfg_q;
  logic                                  input_busy_q;
  logic                                  finish_live_q;
  logic       [ TIME_W-1:0]              finish_end_q;
  logic       [ TIME_W-1:0]              start_time_q;
  hold_t      [        1:0]              hold_q;
  logic                                  hold_turn_q;
  logic       [ L_COMB-1:0]              go_delay_valid;
  // The exposed delay holds stage 0 in its top bits, hence the ascending range.
  frame_t     [ 0:L_COMB-1]              go_delay_data;
  logic       [  SEQ_W-1:0]              start_seq_q;
  pz_cfg_t                               start_cfg_q;
  logic       [ TIME_W-1:0]              end_off_q;
  logic       [ TIME_W-1:0]              slot_kt_q;
  logic       [ TIME_W-1:0]              input_end_q;
  logic                                  open_q;

  // elaborated at N_MAX and ITER_MAX by the proof script
  pz_term_seq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .blk_start     (blk_start),
      .blk_seq       (next_seq),
      .blk_tag       ('0),
      .blk_cfg       (start_cfg),
      .blk_cfg_index ('0),
      .blk_due_valid (due_pipe[DUE_LAT-1]),
      .blk_due       ('0),
      .blk_done      (blk_done),
      .blk_done_comb ('0),
      .blk_abort     (1'b0),
      .abort_seq     (open_seq),
      .eng_abort     (1'b0),
      .eng_abort_seq ('0),
      .commit_wait   (commit_wait),
      .out_idle      (out_idle),
      .slot_open     (slot_open),
      .drained       (drained),
      .eng_valid     (eng_valid),
      .eng_sol       (eng_sol),
      .eng_eol       (eng_eol),
      .eng_beat      (eng_beat),
      .eng_ctx       (eng_ctx),
      .eng_from_fmt  (eng_from_fmt),
      .out_to_stage  (out_to_stage),
      .tp_wr_sob     (tp_wr_sob),
      .tp_wr_bw_m1   (tp_wr_bw_m1),
      .tp_wr_rb_m1   (tp_wr_rb_m1),
      .tp_wr_seq     (tp_wr_seq),
      .tp_rd_start   (tp_rd_start),
      .tp_rd_w0      (tp_rd_w0),
      .tp_rd_bw_m1   (tp_rd_bw_m1),
      .tp_rd_rb_m1   (tp_rd_rb_m1),
      .desc_valid    (desc_valid),
      .desc          (desc),
      .desc_due      (desc_due),
      .desc_iters    (),
      .out_released  (out_released),
      .et_first      (),
      .et_route      (),
      .et_info       (),
      .et_valid      (1'b0),
      .et_pass       (1'b0),
      .et_result     ('0),
      .ev_et_term    (),
      .ev_et_bypass  (),
      .eng_go        (eng_go),
      .eng_pass      (eng_pass),
      .started_q     (started_q),
      .phase_q       (phase_q),
      .occ_q         (occ_q),
      .owner_q       (owner_q),
      .entry_q       (entry_q),
      .free_q        (free_q),
      .free_any_q    (free_any_q),
      .run_low       (run_low),
      .run_cfg_q     (run_cfg_q),
      .input_busy_q  (input_busy_q),
      .finish_live_q (finish_live_q),
      .finish_end_q  (finish_end_q),
      .start_time_q  (start_time_q),
      .hold_q        (hold_q),
      .hold_turn_q   (hold_turn_q),
      .go_delay_valid(go_delay_valid),
      .go_delay_data (go_delay_data),
      .start_seq_q   (start_seq_q),
      .start_cfg_q   (start_cfg_q),
      .end_off_q     (end_off_q),
      .slot_kt_q     (slot_kt_q),
      .input_end_q   (input_end_q),
      .open_q        (open_q)
  );

  // ===========================================================================
  // Expected schedule
  // ===========================================================================

  // Each block started is followed by the low bits of its sequence number.
  // Pass p must enter the engine at S_p = t0 + L_FMT + L_COMB + p*K*T, and
  // the descriptor of the last pass leaves at S_(2I-1) + L_ENG, the point of
  // the terminal formula after which only the output transpose and the
  // output lead follow. Both are kept as cycles to go: the wait ends at the
  // next pass (and runs one slot step past the last one), the left count at
  // the descriptor.
  logic [COUNT_W-1:0] track_wait[TRACK];
  logic [COUNT_W-1:0] track_left[TRACK];
  logic [PASS_W:0] track_passes[TRACK];
  logic [PASS_W:0] track_total[TRACK];
  logic [TRACK-1:0] track_live;
  logic [TRACK-1:0] track_done;

  logic [TRACK_W-1:0] go_index;
  logic [TRACK_W-1:0] desc_index;
  logic [TRACK_W-1:0] start_index;
  logic [PASS_W:0] start_total;

  assign go_index    = TRACK_W'(eng_pass.seq);
  assign desc_index  = TRACK_W'(desc.seq);
  assign start_index = TRACK_W'(next_seq);
  assign start_total = (PASS_W + 1)'({start_cfg.iterations, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_live <= '0;
      track_done <= '0;
    end else begin
      if (blk_start) begin
        track_live[start_index] <= 1'b1;
        track_done[start_index] <= 1'b0;
      end
      if (desc_valid) begin
        track_done[desc_index] <= 1'b1;
      end
    end
  end

  // S_0 = t0 + L_FMT + L_COMB, each later pass K*T on, last output L_ENG after S_(2I-1)
  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACK; i++) begin
      track_wait[i] <= track_wait[i] - 1'b1;
      track_left[i] <= track_left[i] - 1'b1;
    end
    if (eng_go && !(blk_start && start_index == go_index)) begin
      track_passes[go_index] <= track_passes[go_index] + 1'b1;
      track_wait[go_index]   <= track_wait[go_index] + COUNT_W'(SLOT_STEP - 1);
    end
    if (blk_start) begin
      track_wait[start_index] <= COUNT_W'(L_IN - 1);
      track_left[start_index]   <= COUNT_W'(L_IN + L_ENG - 1)
          + COUNT_W'(start_total - 1'b1) * COUNT_W'(SLOT_STEP);
      track_total[start_index] <= start_total;
      track_passes[start_index] <= '0;
    end
  end

  // a pass enters the engine in the cycle after eng_go
  logic             go_ok;
  logic [TRACK-1:0] due_ok;
  logic             desc_ok;
  logic [TRACK-1:0] hand_ok;

  assign go_ok = !eng_go
      || (track_live[go_index] && !track_done[go_index]
          && {1'b0, eng_pass.pass} == track_passes[go_index]
          && track_passes[go_index] < track_total[go_index]
          && track_wait[go_index] == COUNT_W'(1)
          && eng_pass.last == (track_passes[go_index] + 1'b1 == track_total[go_index]));

  // no pass of a live block is missed, and its descriptor leaves on time
  for (genvar i = 0; i < TRACK; i++) begin : g_track
    logic live;
    assign live = track_live[i] && !track_done[i];
    assign due_ok[i] = !live || track_passes[i] >= track_total[i]
        || track_wait[i] != COUNT_W'(1) || (eng_go && go_index == TRACK_W'(i));
    assign hand_ok[i] = !live || track_left[i] != '0 || (desc_valid && desc_index == TRACK_W'(i));
  end

  assign desc_ok = !desc_valid
      || (track_live[desc_index] && !track_done[desc_index]
          && track_passes[desc_index] == track_total[desc_index] && track_left[desc_index] == '0);

  // ===========================================================================
  // Invariants of the unit against the schedule
  // ===========================================================================

  // A block is alive from its start until its descriptor has left. Its wait
  // is the time to its next engine pass (or to one slot step past its last),
  // and its offset is that pass's slot start from the current slot start.
  logic [  TRACK-1:0]            alive;
  logic [  TRACK-1:0]            fresh;
  logic [COUNT_W-1:0]            wait_of     [TRACK];
  logic [COUNT_W-1:0]            left_of     [TRACK];
  logic [TRACK_W-1:0]            dist_of     [TRACK];
  logic [TRACK_W-1:0]            open_index;
  logic [ TIME_W-1:0]            finish_left;
  logic [   PASS_W:0]            run_total;
  logic [  SLOTS-1:0]            run_mask;
  logic [  TRACK-1:0]            track_ok;
  logic [  TRACK-1:0]            order_ok;
  logic [  TRACK-1:0]            finish_ok;
  logic [  TRACK-1:0]            place_ok;
  logic [  TRACK-1:0][SLOTS-1:0] slot_bits;
  logic [  SLOTS-1:0]            expect_occ;
  logic [ BLOCKS-1:0]            entry_ok;
  logic [        1:0]            hold_ok;
  logic [  TRACK-1:0]            held_ok;
  logic [ L_COMB-1:0]            delay_ok;
  logic [  TRACK-1:0]            delayed_ok;
  logic                          began_ok;
  logic                          end_ok;
  logic                          open_ok;
  logic [ TIME_W-1:0]            span_time;
  logic                          input_ok;
  logic [COUNT_W-1:0]            open_length;
  logic                          config_ok;
  logic                          distinct_ok;
  logic                          free_ok;

  assign open_index  = TRACK_W'(open_seq);
  assign finish_left = finish_end_q - now;
  assign run_total   = (PASS_W + 1)'({run_cfg.iterations, 1'b0});

  always_comb begin
    run_mask = '0;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pass < int'(run_total)) begin
        run_mask[pass*INTERLEAVE] = 1'b1;
      end
    end
  end

  // the block started in the previous cycle has no slots or entry yet
  for (genvar i = 0; i < TRACK; i++) begin : g_alive
    assign alive[i]   = track_live[i] && !track_done[i];
    assign fresh[i]   = started_q && TRACK_W'(i) == TRACK_W'(next_seq - 1'b1);
    assign wait_of[i] = track_wait[i];
    assign left_of[i] = track_left[i];
    assign dist_of[i] = TRACK_W'(next_seq) - TRACK_W'(i);
  end

  // schedule of each block, its age order and the idle tracking
  for (genvar i = 0; i < TRACK; i++) begin : g_block
    localparam int NEWER = (i + 1) % TRACK;
    logic [COUNT_W-1:0] length;
    logic [COUNT_W-1:0] passes_time;
    logic [COUNT_W-1:0] newer_gap;

    assign length = span(track_total[i]);
    assign passes_time = steps(track_passes[i]);
    assign newer_gap = left_of[NEWER] - left_of[i];

    assign track_ok[i] = !alive[i]
        || (left_of[i] + passes_time == wait_of[i] + length - COUNT_W'(L_IN)
            && track_passes[i] <= track_total[i] && track_total[i] == run_total
            && wait_of[i] >= COUNT_W'(1) && wait_of[i] <= COUNT_W'(SLOT_STEP)
            && left_of[i] < length && dist_of[i] != '0
            && PHASE_W'(wait_of[i] - COUNT_W'(L_IN) + COUNT_W'(phase_q)) == '0);

    assign order_ok[i] = !alive[i] || (open && open_index == TRACK_W'(i))
        || (dist_of[i] == TRACK_W'(1) ? left_of[i] + COUNT_W'(T_BLOCK) <= length
            : alive[NEWER] && newer_gap >= COUNT_W'(T_BLOCK) && newer_gap <= COUNT_W'(LIFE));

    assign finish_ok[i] = !alive[i] || (open && open_index == TRACK_W'(i))
        || (finish_live_q && finish_left >= TIME_W'(left_of[i]) + TIME_W'(FINISH_TAIL)
            && finish_left <= TIME_W'(LIFE + FINISH_TAIL));
  end

  // no two blocks wait for the same cycle
  always_comb begin
    distinct_ok = 1'b1;
    for (int i = 0; i < TRACK; i++) begin
      for (int j = i + 1; j < TRACK; j++) begin
        if (alive[i] && alive[j] && wait_of[i] == wait_of[j]) begin
          distinct_ok = 1'b0;
        end
      end
    end
  end

  // the block at the input, and the configuration every block in flight runs
  assign open_length = span(track_total[open_index]);

  assign input_ok = input_busy_q == open
      && (!open || (alive[open_index] && open_seq == next_seq - 1'b1
          && open_age >= AGE_W'(1) && open_age <= AGE_W'(T_BLOCK - 1)
          && left_of[open_index] + COUNT_W'(open_age) == open_length
          && start_time_q == now - TIME_W'(open_age)));

  assign config_ok = run_cfg.row.code == CODE_32 && run_cfg.col.code == CODE_32
      && run_cfg.row.short_len < SHORT_W'(code_k(CODE_32, run_cfg.row.t_m1))
      && run_cfg.col.short_len < SHORT_W'(code_k(CODE_32, run_cfg.col.t_m1))
      && run_cfg.iterations >= ITER_W'(1) && run_cfg.iterations <= ITER_W'(ITER_MAX)
      && (begun || track_live == '0) && (!settled || slot_kt_q == TIME_W'(SLOT_STEP))
      && run_low.t_m1 == PHASE_W'(T_BLOCK - 1) && run_low.k3
      && (!begun || started_q || (run_cfg_q.iterations == run_cfg.iterations
          && {1'b0, run_low.last_pass} == run_total - 1'b1 && run_low.mask == run_mask));

  // Every pass of a block from the one just run to its last sits in the slot
  // of its offset, owned by the block's entry, and no other slot is taken.
  // The passes still to run start at slot base and follow K slots apart.
  function automatic logic [SLOTS+INTERLEAVE-1:0] pattern(logic [PASS_W:0] count);
    logic [SLOTS+INTERLEAVE-1:0] bits;
    bits = '0;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pass < int'(count)) begin
        bits[pass*INTERLEAVE] = 1'b1;
      end
    end
    return bits;
  endfunction

  logic [SLOTS-1:0] slot_valid;
  logic [TRACK_W-1:0] slot_seq[SLOTS];

  for (genvar s = 0; s < SLOTS; s++) begin : g_owner
    assign slot_valid[s] = entry_q[owner_q[s]].valid;
    assign slot_seq[s]   = TRACK_W'(entry_q[owner_q[s]].seq);
  end

  for (genvar i = 0; i < TRACK; i++) begin : g_slot
    logic [         COUNT_W-1:0] offset;
    logic [                 1:0] base;
    logic [SLOTS+INTERLEAVE-1:0] ahead;
    logic [           SLOTS-1:0] bits;
    logic                        counted;

    assign counted = alive[i] && !fresh[i];
    assign offset = wait_of[i] - COUNT_W'(L_IN) + COUNT_W'(phase_q);
    assign base = offset[LANE_W+:2];
    assign ahead = pattern(track_total[i] - track_passes[i]) << base;
    assign bits    = ahead[SLOTS-1:0]
        | (base == 2'(INTERLEAVE) && track_passes[i] != '0 ? SLOTS'(1) : '0);

    assign slot_bits[i] = counted ? bits : '0;

    always_comb begin
      place_ok[i] = !counted || (offset < COUNT_W'(INTERLEAVE * T_BLOCK + 1)
          && ahead[SLOTS+INTERLEAVE-1:SLOTS] == '0);
      for (int s = 0; s < SLOTS; s++) begin
        if (counted && bits[s] && !(occ_q[s] && slot_valid[s] && slot_seq[s] == TRACK_W'(i))) begin
          place_ok[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    expect_occ = '0;
    for (int i = 0; i < TRACK; i++) begin
      expect_occ = expect_occ | slot_bits[i];
    end
  end

  // An entry belongs to a live block and holds its next pass to choose,
  // which runs one ahead of the engine while a pass is in the delay.
  for (genvar e = 0; e < BLOCKS; e++) begin : g_entry
    logic [TRACK_W-1:0] index;
    logic               ahead;
    logic               unique_seq;

    assign index = TRACK_W'(entry_q[e].seq);
    assign ahead = wait_of[index] <= COUNT_W'(L_COMB);

    always_comb begin
      unique_seq = 1'b1;
      for (int other = 0; other < BLOCKS; other++) begin
        if (other != e && entry_q[other].valid && TRACK_W'(entry_q[other].seq) == index) begin
          unique_seq = 1'b0;
        end
      end
    end

    assign entry_ok[e] = !entry_q[e].valid
        || (alive[index] && !fresh[index] && unique_seq && left_of[index] != '0
            && entry_q[e].pass == PASS_W'(track_passes[index] + ahead));
  end

  assign free_ok = !started_q || (free_any_q && !entry_q[free_q].valid);

  // A holder keeps the pass that last entered the engine until its first
  // output beat, and only one holder is busy at a time.
  for (genvar h = 0; h < 2; h++) begin : g_hold
    logic [TRACK_W-1:0] index;
    logic               idle_other;

    assign index = TRACK_W'(hold_q[h].pass.seq);
    assign idle_other = !hold_q[1-h].valid;

    assign hold_ok[h] = !hold_q[h].valid
        || (alive[index] && idle_other && hold_turn_q != 1'(h) && hold_q[h].pass.valid
            && hold_q[h].count <= HOLD_W'(L_ENG - 1)
            && track_passes[index] == {1'b0, hold_q[h].pass.pass} + 1'b1
            && wait_of[index] == COUNT_W'(SLOT_STEP - L_ENG + 1) + COUNT_W'(hold_q[h].count)
            && hold_q[h].pass.last == (track_passes[index] == track_total[index])
            && entry_q[hold_q[h].pass.entry].valid
            && TRACK_W'(entry_q[hold_q[h].pass.entry].seq) == index);
  end

  // A pass chosen in the last L_COMB cycles is in the delay to the engine, at
  // the stage of its age.
  for (genvar j = 0; j < L_COMB; j++) begin : g_delay
    pass_t               pass;
    logic  [TRACK_W-1:0] index;

    assign pass = go_delay_data[j].pass;
    assign index = TRACK_W'(pass.seq);

    assign delay_ok[j] = !go_delay_valid[j]
        || (pass.valid && alive[index] && wait_of[index] == COUNT_W'(L_COMB - j)
            && {1'b0, pass.pass} == track_passes[index]
            && pass.last == (track_passes[index] + 1'b1 == track_total[index])
            && entry_q[pass.entry].valid && TRACK_W'(entry_q[pass.entry].seq) == index);
  end

  for (genvar i = 0; i < TRACK; i++) begin : g_delayed
    logic [L_COMB-1:0] found;

    for (genvar j = 0; j < L_COMB; j++) begin : g_stage
      assign found[j] = wait_of[i] == COUNT_W'(L_COMB - j) && go_delay_valid[j]
          && TRACK_W'(go_delay_data[j].pass.seq) == TRACK_W'(i);
    end

    assign delayed_ok[i] = !alive[i] || track_passes[i] >= track_total[i]
        || wait_of[i] > COUNT_W'(L_COMB) || wait_of[i] == '0 || found != '0;
  end

  // the start taken in the previous cycle and the end of the block at the input
  assign began_ok = !started_q
      || (open && open_age == AGE_W'(1) && start_seq_q == next_seq - 1'b1
          && start_cfg_q.row == run_cfg.row && start_cfg_q.col == run_cfg.col
          && start_cfg_q.iterations == run_cfg.iterations);

  assign span_time = TIME_W'(steps(run_total - 1'b1));

  assign end_ok = !open
      || ((open_age < AGE_W'(4) || end_off_q == TIME_W'(FMT_LAT + L_ENG + T_BLOCK - 1) + span_time)
          && (open_age < AGE_W'(5) || input_end_q == now - TIME_W'(open_age)
              + TIME_W'(FMT_LAT + L_ENG + T_BLOCK - 1) + span_time));

  // a slot opens only at a slot start with the block's slots free, or idle
  assign open_ok = !open_q || open || !finish_live_q || (phase_q == '0 && (occ_q & run_mask) == '0);

  // a block whose pass entered the engine in the last L_ENG cycles is held
  for (genvar i = 0; i < TRACK; i++) begin : g_held
    logic recent;
    logic held;

    assign recent = alive[i] && track_passes[i] != '0
        && wait_of[i] >= COUNT_W'(SLOT_STEP - L_ENG + 1);
    assign held = (hold_q[0].valid && TRACK_W'(hold_q[0].pass.seq) == TRACK_W'(i))
        || (hold_q[1].valid && TRACK_W'(hold_q[1].pass.seq) == TRACK_W'(i));
    assign held_ok[i] = !recent || held;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !blk_start);
    assume (!blk_start || (slot_open && !open));
  end

  f_pass_time :
  assert property (@(posedge clk) !rst_n || go_ok);

  f_pass_taken :
  assert property (@(posedge clk) !rst_n || due_ok == '1);

  f_last_pass_end :
  assert property (@(posedge clk) !rst_n || desc_ok);

  f_hand_over :
  assert property (@(posedge clk) !rst_n || hand_ok == '1);

  // induction invariants
  i_track :
  assert property (@(posedge clk) !rst_n || track_ok == '1);

  i_order :
  assert property (@(posedge clk) !rst_n || order_ok == '1);

  i_distinct :
  assert property (@(posedge clk) !rst_n || distinct_ok);

  i_finish :
  assert property (@(posedge clk) !rst_n || finish_ok == '1);

  i_input :
  assert property (@(posedge clk) !rst_n || input_ok);

  i_config :
  assert property (@(posedge clk) !rst_n || config_ok);

  i_slots :
  assert property (@(posedge clk) !rst_n || (place_ok == '1 && (occ_q & ~expect_occ) == '0));

  i_entries :
  assert property (@(posedge clk) !rst_n || (entry_ok == '1 && free_ok));

  i_holders :
  assert property (@(posedge clk) !rst_n || (hold_ok == '1 && held_ok == '1));

  i_delay :
  assert property (@(posedge clk) !rst_n || (delay_ok == '1 && delayed_ok == '1));

  i_begin :
  assert property (@(posedge clk) !rst_n || (began_ok && end_ok && open_ok));

  i_reuse :
  assert property (@(posedge clk) !rst_n || !blk_start || !alive[start_index]);

endmodule
