// =============================================================================
// pz_term_seq.sv : terminal-build pass schedule and slot grid
// =============================================================================

module pz_term_seq
  import pz_pkg::*;
#(
    parameter type ctx_t    = eng_ctx_t,
    parameter type desc_t   = blk_desc_t,
    parameter int  N_MAX    = TERM_N_MAX,
    parameter int  RD_LAT   = tp_rd_lat(N_MAX),
    parameter int  ITER_MAX = 8,
    parameter int  BLOCKS   = 4
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // input formatter, register block and latency controller
    input logic                        blk_start,
    input logic      [      SEQ_W-1:0] blk_seq,
    input logic      [      TAG_W-1:0] blk_tag,
    // verilator lint_off UNUSEDSIGNAL
    input pz_cfg_t                     blk_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [CFG_INDEX_W-1:0] blk_cfg_index,
    input logic                        blk_due_valid,
    input logic      [     TIME_W-1:0] blk_due,
    input logic                        blk_done,
    input blk_comb_t                   blk_done_comb,
    input logic                        blk_abort,
    input logic      [      SEQ_W-1:0] abort_seq,

    // abort as pass 0 sees it, behind the combining store
    input logic             eng_abort,
    input logic [SEQ_W-1:0] eng_abort_seq,

    input  logic commit_wait,
    input  logic out_idle,
    output logic slot_open,
    output logic drained,

    // engine input
    output logic              eng_valid,
    output logic              eng_sol,
    output logic              eng_eol,
    output logic [BEAT_W-1:0] eng_beat,
    output ctx_t              eng_ctx,
    output logic              eng_from_fmt,

    // engine output
    output logic out_to_stage,

    // transpose memory
    output logic              tp_wr_sob,
    output logic [BEAT_W-1:0] tp_wr_bw_m1,
    output logic [BEAT_W-1:0] tp_wr_rb_m1,
    output logic [ SEQ_W-1:0] tp_wr_seq,
    output logic              tp_rd_start,
    output logic [TIME_W-1:0] tp_rd_w0,
    output logic [BEAT_W-1:0] tp_rd_bw_m1,
    output logic [BEAT_W-1:0] tp_rd_rb_m1,

    // output stage
    output logic               desc_valid,
    output desc_t              desc,
    output logic  [TIME_W-1:0] desc_due,
    output logic  [ITER_W-1:0] desc_iters,
    output logic               out_released,

    // early termination
    output logic     et_first,
    output logic     et_route,
    output et_info_t et_info,
    input  logic     et_valid,
    input  logic     et_pass,
    input  et_info_t et_result,
    output logic     ev_et_term,
    output logic     ev_et_bypass
);

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int L_ENG = eng_lat(N_MAX);
  localparam int TURN = L_ENG + 8;  // write-to-read delay beyond T
  localparam int K_MAX = 3;
  localparam int SLOTS = 2 * ITER_MAX * K_MAX;
  localparam int PHASE_W = $clog2(t_max(N_MAX));
  localparam int PASS_W = $clog2(2 * ITER_MAX);
  localparam int ENTRY_W = $clog2(BLOCKS);
  localparam int B_MAX = b_max(N_MAX);
  localparam int GRID_W = $clog2(B_MAX * B_MAX + 1);  // Br*Bc
  localparam int SPAN_W = GRID_W + 2 + PASS_W + LANE_W;  // (2I-1)*K*T
  localparam int INFO_W = 2 * POS_W;  // information bits of a block
  localparam int HOLD_W = $clog2(L_ENG);

  // The slot grid counts s_axis phases. Its passes are scheduled at phase
  // PHASE_GO and reach the engine L_COMB cycles later, so the engine slot
  // starts L_FMT + L_COMB after the s_axis slot.
  localparam int PHASE_GO = 1;
  localparam int RD_AHEAD = RD_LAT - FMT_LAT;  // rd_start ahead of the slot's s_axis start

  if (TURN > 2 * LANES || TURN <= LANES) begin : g_turn_check
    $error("pz_term_seq: K must be 3 at T = 32 and 2 above");
  end

  if (RD_AHEAD + PHASE_GO + 2 > LANES) begin : g_lead_check
    $error("pz_term_seq: the transpose read lead must fit inside the smallest slot");
  end

  if (ENTRY_W != ET_ENTRY_W) begin : g_entry_check
    $error("pz_term_seq: et_info_t must name every entry");
  end

  // ===========================================================================
  // Configuration shape
  // ===========================================================================

  typedef struct packed {
    logic [BEAT_W-1:0]  br_m1;      // row line beats - 1
    logic [BEAT_W-1:0]  bc_m1;      // column line beats - 1
    logic [GRID_W-1:0]  grid;       // Br*Bc
    logic [PHASE_W-1:0] t_m1;       // T - 1
    logic               k3;         // K = 3, else 2
    logic [PASS_W-1:0]  last_pass;  // 2I - 1
    logic [SLOTS-1:0]   mask;       // slots p*K of one block
    logic [LANE_W-1:0]  row_void;   // void rows, from s1
    logic [LANE_W-1:0]  col_void;   // void columns, from s2
  } shape_t;

  // A code's t does not change its grid.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BEAT_W-1:0] line_beats_m1(code_cfg_t code);
    logic [BEAT_W:0] beats;
    beats = ((BEAT_W + 1)'(1) << code.code) - (BEAT_W + 1)'(code.short_len[SHORT_W-1:LANE_W]);
    return BEAT_W'(beats - 1'b1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SLOTS-1:0] pass_mask(logic k3, logic [ITER_W-1:0] iterations);
    logic [SLOTS-1:0] mask;
    mask = '0;
    for (int pass = 0; pass < 2 * ITER_MAX; pass++) begin
      if (pass < 2 * int'(iterations)) begin
        mask[pass*(k3?3 : 2)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic shape_t shape_of(pz_cfg_t cfg);
    shape_t              shape;
    logic   [BEAT_W-1:0] br_m1;
    logic   [BEAT_W-1:0] bc_m1;
    logic   [GRID_W-1:0] grid;
    br_m1           = line_beats_m1(cfg.row);
    bc_m1           = line_beats_m1(cfg.col);
    grid            = GRID_W'((int'(br_m1) + 1) * (int'(bc_m1) + 1));
    shape.br_m1     = br_m1;
    shape.bc_m1     = bc_m1;
    shape.grid      = grid;
    shape.t_m1      = PHASE_W'(int'(grid) * LANES - 1);
    shape.k3        = grid == GRID_W'(1);
    shape.last_pass = PASS_W'({cfg.iterations, 1'b0} - 1'b1);
    shape.mask      = pass_mask(shape.k3, cfg.iterations);
    shape.row_void  = cfg.col.short_len[LANE_W-1:0];
    shape.col_void  = cfg.row.short_len[LANE_W-1:0];
    return shape;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [POS_W-1:0] info_len(code_cfg_t code);
    return POS_W'(code_k(code.code, code.t_m1)) - code.short_len;
  endfunction

  // ===========================================================================
  // Start of a block
  // ===========================================================================

  logic                      started_q;
  logic    [      SEQ_W-1:0] start_seq_q;
  logic    [      TAG_W-1:0] start_tag_q;
  logic    [     TIME_W-1:0] start_time_q;
  logic                      due_valid_q;
  logic    [     TIME_W-1:0] due_q;
  pz_cfg_t                   start_cfg_q;
  logic    [CFG_INDEX_W-1:0] start_index_q;
  shape_t                    start_shape;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      due_valid_q <= 1'b0;
    end else begin
      started_q   <= blk_start;
      due_valid_q <= blk_due_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_start) begin
      start_seq_q   <= blk_seq;
      start_tag_q   <= blk_tag;
      start_time_q  <= now;
      start_cfg_q   <= blk_cfg;
      start_index_q <= blk_cfg_index;
    end
    if (blk_due_valid) begin
      due_q <= blk_due;
    end
  end

  assign start_shape = shape_of(start_cfg_q);

  // ===========================================================================
  // Configuration of the blocks in flight
  // ===========================================================================

  // Every block in flight runs one configuration, because a commit waits for
  // the drain. Each start reloads it, and the derived registers below settle
  // a few cycles later, long before a later pass or the block's end uses them.
  shape_t                    run_q;
  pz_cfg_t                   run_cfg_q;
  logic    [CFG_INDEX_W-1:0] run_index_q;
  logic    [     TIME_W-1:0] slot_kt_q;
  logic    [     TIME_W-1:0] end_off_q;
  logic    [    PHASE_W-1:0] rd_phase_q;
  logic    [      POS_W-1:0] row_info_q;
  logic    [      POS_W-1:0] col_info_q;
  logic    [     INFO_W-1:0] info_bits_q;
  logic    [     TIME_W-1:0] frame_m1_q;
  logic    [     SPAN_W-1:0] span_q;
  // verilator lint_off UNUSEDSIGNAL
  logic    [       INFO_W:0] info_round;
  // verilator lint_on UNUSEDSIGNAL

  assign info_round = {1'b0, info_bits_q} + (INFO_W + 1)'(LANES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= shape_of(CFG_RESET);
      run_cfg_q   <= CFG_RESET;
      run_index_q <= '0;
      slot_kt_q   <= '0;
      end_off_q   <= '0;
      rd_phase_q  <= '0;
      row_info_q  <= '0;
      col_info_q  <= '0;
      info_bits_q <= '0;
      frame_m1_q  <= '0;
      span_q      <= '0;
    end else begin
      if (started_q) begin
        run_q       <= start_shape;
        run_cfg_q   <= start_cfg_q;
        run_index_q <= start_index_q;
      end
      slot_kt_q <= TIME_W'(run_q.k3 ? 3 * int'(run_q.grid) : 2 * int'(run_q.grid)) << LANE_W;
      span_q <= SPAN_W'(int'(run_q.last_pass) * (run_q.k3 ? 3 : 2) * int'(run_q.grid)) << LANE_W;
      end_off_q <= TIME_W'(FMT_LAT + L_ENG) + TIME_W'(span_q) + TIME_W'(run_q.t_m1);
      rd_phase_q <= run_q.t_m1 - PHASE_W'(RD_AHEAD);
      // The lengths are registered ahead of the multiply, whose product is
      // read only at the block's release end, to keep it off the worst path.
      row_info_q <= info_len(run_cfg_q.row);
      col_info_q <= info_len(run_cfg_q.col);
      info_bits_q <= row_info_q * col_info_q;
      frame_m1_q <= TIME_W'(info_round[INFO_W:LANE_W]) - 1'b1;
    end
  end

  // ===========================================================================
  // Block descriptors
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] start;
    logic [TAG_W-1:0]  tag;
    logic [TIME_W-1:0] due;
    blk_comb_t         comb;
    logic [PASS_W-1:0] pass;   // next pass to run
  } entry_t;

  entry_t [ BLOCKS-1:0] entry_q;
  logic   [ENTRY_W-1:0] free_q;
  logic                 free_any_q;
  logic   [ENTRY_W-1:0] input_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= '0;
      free_any_q <= 1'b1;
    end else begin
      free_q     <= '0;
      free_any_q <= 1'b0;
      for (int index = BLOCKS - 1; index >= 0; index--) begin
        if (!entry_q[index].valid) begin
          free_q     <= ENTRY_W'(index);
          free_any_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Early termination of an entry
  // ===========================================================================

  // The flags and counts sit beside the entries rather than in them, so that
  // no register of the schedule reads them.
  logic [BLOCKS-1:0]             term_q;
  logic [BLOCKS-1:0][ITER_W-1:0] iters_q;
  logic                          term_hit;
  logic                          ev_term_q;

  assign term_hit = et_valid && et_pass && run_cfg_q.et_enable
      && et_result.iteration >= run_cfg_q.et_min
      && entry_q[et_result.entry].valid && !term_q[et_result.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q    <= '0;
      iters_q   <= '0;
      ev_term_q <= 1'b0;
    end else begin
      ev_term_q <= term_hit;
      if (term_hit) begin
        term_q[et_result.entry]  <= 1'b1;
        iters_q[et_result.entry] <= et_result.iteration;
      end
      if (started_q) begin
        term_q[free_q]  <= 1'b0;
        iters_q[free_q] <= start_cfg_q.iterations;
      end
    end
  end

  assign ev_et_term = ev_term_q;

  // ===========================================================================
  // Input block and idle
  // ===========================================================================

  // The decoder is idle once no block is at the input and the last engine
  // output beat of every finished block has left. An aborted block never
  // becomes finished, so it stops counting at once. The end is kept in s_axis
  // time, L_COMB ahead of the engine, because a block started then also
  // reaches the engine L_COMB later.
  logic              input_busy_q;
  logic              abort_q;
  logic [TIME_W-1:0] input_end_q;
  logic              finish_live_q;
  logic [TIME_W-1:0] finish_end_q;
  logic              finish_live_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_busy_q  <= 1'b0;
      abort_q       <= 1'b0;
      input_entry_q <= '0;
      input_end_q   <= '0;
      finish_live_q <= 1'b0;
      finish_end_q  <= '0;
    end else begin
      abort_q <= blk_abort;
      if (blk_start) begin
        input_busy_q <= 1'b1;
      end else if (blk_done || blk_abort) begin
        input_busy_q <= 1'b0;
      end
      if (started_q) begin
        input_entry_q <= free_q;
      end
      input_end_q <= start_time_q + end_off_q;
      if (blk_done) begin
        finish_live_q <= 1'b1;
        finish_end_q  <= input_end_q;
      end else begin
        finish_live_q <= finish_live_next;
      end
    end
  end

  assign finish_live_next = finish_live_q && now != finish_end_q;

  // ===========================================================================
  // Slot grid and occupancy
  // ===========================================================================

  // Phase 0 is the first s_axis cycle of a slot, and the engine slot starts
  // L_FMT cycles later. Bit 0 of the bitmap is the slot whose s_axis cycles
  // hold the current cycle.
  logic [PHASE_W-1:0]              phase_q;
  logic [  SLOTS-1:0]              occ_q;
  logic [  SLOTS-1:0][ENTRY_W-1:0] owner_q;
  logic                            slot_end;
  logic [  SLOTS-1:0]              release_mask;
  logic [  SLOTS-1:0]              set_mask;
  logic                            grid_free;
  logic                            open_q;

  assign slot_end = phase_q == run_q.t_m1;
  assign set_mask = started_q ? start_shape.mask : '0;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      release_mask[slot] = abort_q && owner_q[slot] == input_entry_q;
    end
  end

  assign grid_free = ((occ_q >> 1) & run_q.mask) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      occ_q   <= '0;
      owner_q <= '0;
      open_q  <= 1'b0;
    end else begin
      if (blk_start) begin
        phase_q <= PHASE_W'(1);
      end else if (slot_end) begin
        phase_q <= '0;
      end else begin
        phase_q <= phase_q + 1'b1;
      end

      for (int slot = 0; slot < SLOTS; slot++) begin
        if (set_mask[slot]) begin
          owner_q[slot] <= free_q;
        end else if (slot_end && !blk_start) begin
          owner_q[slot] <= slot == SLOTS - 1 ? '0 : owner_q[slot+1];
        end
      end
      if (slot_end && !blk_start) begin
        occ_q <= (occ_q & ~release_mask) >> 1;
      end else begin
        occ_q <= (occ_q & ~release_mask) | set_mask;
      end

      // open in the next cycle: a free grid slot starts, or the decoder is
      // idle once the input block has left
      if (input_busy_q && !blk_abort) begin
        open_q <= slot_end && grid_free;
      end else begin
        open_q <= !finish_live_next || (slot_end && grid_free);
      end
    end
  end

  assign drained   = !input_busy_q && !finish_live_q && out_idle;
  assign slot_open = open_q && (!commit_wait || drained);

  // ===========================================================================
  // Pass in the next engine slot
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic [PASS_W-1:0]  pass;
    logic [SEQ_W-1:0]   seq;
    logic [ENTRY_W-1:0] entry;
    logic               last;
  } pass_t;

  logic   go;
  pass_t  go_pass;
  // verilator lint_off UNUSEDSIGNAL
  shape_t go_shape;
  entry_t owner_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign go = phase_q == PHASE_W'(PHASE_GO);
  assign owner_entry = entry_q[owner_q[0]];
  assign go_shape = started_q ? start_shape : run_q;

  always_comb begin
    go_pass = '0;
    if (started_q) begin
      go_pass.valid = 1'b1;
      go_pass.seq   = start_seq_q;
      go_pass.entry = free_q;
    end else if (go && occ_q[0] && !release_mask[0]) begin
      go_pass.valid = 1'b1;
      go_pass.pass  = owner_entry.pass;
      go_pass.seq   = owner_entry.seq;
      go_pass.entry = owner_q[0];
      go_pass.last  = owner_entry.pass == run_q.last_pass;
    end
  end

  // descriptor updates
  logic               hand_over;
  logic [ENTRY_W-1:0] hand_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      if (started_q) begin
        entry_q[free_q] <= '{
            valid: 1'b1,
            seq: start_seq_q,
            start: start_time_q,
            tag: start_tag_q,
            due: '0,
            comb: '0,
            pass: PASS_W'(1)
        };
      end
      // The due cycle follows the start by the latency controller's own
      // pipeline, which is shorter than any block.
      if (due_valid_q) begin
        entry_q[started_q?free_q : input_entry_q].due <= due_q;
      end
      if (blk_done) begin
        entry_q[input_entry_q].comb <= blk_done_comb;
      end
      if (go_pass.valid && !started_q) begin
        entry_q[go_pass.entry].pass <= go_pass.pass + 1'b1;
      end
      if (abort_q) begin
        entry_q[input_entry_q].valid <= 1'b0;
      end
      if (hand_over) begin
        entry_q[hand_entry].valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Engine framing
  // ===========================================================================

  typedef struct packed {
    logic              running;
    pass_t             pass;
    logic [BEAT_W-1:0] beats_m1;
    logic [LINE_W-1:0] last_line;
    logic [LANE_W-1:0] void_lines;
    code_cfg_t         code;
  } frame_t;

  frame_t               go_frame;
  frame_t               eng_frame;
  logic                 eng_go;
  pass_t                eng_pass;
  frame_t               frame_q;
  logic    [BEAT_W-1:0] beat_q;
  logic    [LINE_W-1:0] line_q;
  logic                 line_end;
  logic                 frame_end;
  logic                 frame_kill;
  logic                 eng_abort_q;
  logic    [ SEQ_W-1:0] eng_abort_seq_q;
  logic                 eng_bypass;
  logic                 bypass_q;
  logic                 ev_bypass_q;
  // verilator lint_off UNUSEDSIGNAL
  pz_cfg_t              go_cfg;
  // verilator lint_on UNUSEDSIGNAL

  assign go_cfg = started_q ? start_cfg_q : run_cfg_q;

  always_comb begin
    go_frame            = '0;
    go_frame.running    = go_pass.valid;
    go_frame.pass       = go_pass;
    go_frame.beats_m1   = go_pass.pass[0] ? go_shape.bc_m1 : go_shape.br_m1;
    go_frame.last_line  = {go_pass.pass[0] ? go_shape.br_m1 : go_shape.bc_m1, LANE_W'(LANES - 1)};
    go_frame.void_lines = go_pass.pass[0] ? go_shape.col_void : go_shape.row_void;
    go_frame.code       = go_pass.pass[0] ? go_cfg.col : go_cfg.row;
  end

  // The frame is taken whole into the delay, because after an abort and a
  // drain the next block can reload the run configuration before an aborted
  // pass 0 reaches the engine.
  pz_seq_delay #(
      .DEPTH (L_COMB),
      .data_t(frame_t)
  ) u_go_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go_pass.valid),
      .in_data  (go_frame),
      .out_valid(eng_go),
      .out_data (eng_frame)
  );

  assign eng_pass   = eng_frame.pass;

  // A pass takes its bypass bit here rather than at go, which gains the
  // L_COMB cycles of the delay for the check result of the pass before.
  assign eng_bypass = term_q[eng_pass.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_abort_q     <= 1'b0;
      eng_abort_seq_q <= '0;
    end else begin
      eng_abort_q <= eng_abort;
      if (eng_abort) begin
        eng_abort_seq_q <= eng_abort_seq;
      end
    end
  end

  assign line_end = beat_q == frame_q.beats_m1;
  assign frame_end = line_end && line_q == frame_q.last_line;
  assign frame_kill = eng_abort_q && frame_q.pass.pass == '0 && frame_q.pass.seq == eng_abort_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q    <= 1'b0;
      ev_bypass_q <= 1'b0;
    end else begin
      ev_bypass_q <= eng_go && eng_bypass;
      if (eng_go) begin
        bypass_q <= eng_bypass;
      end
    end
  end

  assign ev_et_bypass = ev_bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      beat_q  <= '0;
      line_q  <= '0;
    end else begin
      if (eng_go) begin
        frame_q <= eng_frame;
        beat_q  <= '0;
        line_q  <= '0;
      end else if (frame_q.running) begin
        if (frame_end || frame_kill) begin
          frame_q.running <= 1'b0;
        end
        if (line_end) begin
          beat_q <= '0;
          line_q <= line_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    eng_ctx           = '0;
    eng_ctx.t_m1      = frame_q.code.t_m1;
    eng_ctx.code      = frame_q.code.code;
    eng_ctx.short_len = frame_q.code.short_len;
    eng_ctx.beats_m1  = frame_q.beats_m1;
    eng_ctx.void_line = line_q < LINE_W'(frame_q.void_lines);
    eng_ctx.bypass    = bypass_q;
    eng_ctx.patterns  = run_cfg_q.patterns;
    eng_ctx.rule      = run_cfg_q.rule;
    eng_ctx.hi        = run_cfg_q.hi[frame_q.pass.pass];
    eng_ctx.seq       = frame_q.pass.seq;
  end

  assign eng_valid    = frame_q.running;
  assign eng_sol      = beat_q == '0;
  assign eng_eol      = line_end;
  assign eng_beat     = beat_q;
  assign eng_from_fmt = frame_q.running && frame_q.pass.pass == '0;

  // ===========================================================================
  // First output beat of each pass
  // ===========================================================================

  // A pass's first output beat comes L_ENG cycles after its first input beat,
  // and passes can start L_ENG cycles apart, so two holders take turns. Each
  // fires a cycle early so that the outputs leave from registers.
  //
  // The engine still delivers the beat in its output register in the cycle
  // of an abort. A pass-0 holder is therefore dropped by an abort of its block
  // up to its firing cycle, one before the first output beat, and an abort
  // that comes later leaves the write start to that beat.
  typedef struct packed {
    logic              valid;
    logic [HOLD_W-1:0] count;
    pass_t             pass;
  } hold_t;

  hold_t [1:0] hold_q;
  logic  [1:0] hold_bypass_q;
  logic        hold_turn_q;
  logic  [1:0] hold_fire;
  logic  [1:0] hold_kill;
  logic        go_kill;
  pass_t       fire_pass;
  logic        fire_bypass;

  assign go_kill = eng_abort && eng_pass.pass == '0 && eng_pass.seq == eng_abort_seq;

  always_comb begin
    fire_pass   = '0;
    fire_bypass = 1'b0;
    for (int index = 0; index < 2; index++) begin
      hold_kill[index] = eng_abort && hold_q[index].pass.pass == '0
          && hold_q[index].pass.seq == eng_abort_seq;
      hold_fire[index] = hold_q[index].valid && hold_q[index].count == '0 && !hold_kill[index];
      if (hold_fire[index]) begin
        fire_pass   = hold_q[index].pass;
        fire_bypass = hold_bypass_q[index];
      end
    end
  end

  assign hand_over  = fire_pass.valid && fire_pass.last;
  assign hand_entry = fire_pass.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_turn_q <= 1'b0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (eng_go && hold_turn_q == 1'(index)) begin
          hold_q[index].valid <= !go_kill;
          hold_q[index].count <= HOLD_W'(L_ENG - 1);
          hold_q[index].pass  <= eng_pass;
        end else if (hold_fire[index] || hold_kill[index]) begin
          hold_q[index].valid <= 1'b0;
        end else if (hold_q[index].valid) begin
          hold_q[index].count <= hold_q[index].count - 1'b1;
        end
      end
      if (eng_go) begin
        hold_turn_q <= !hold_turn_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_bypass_q <= '0;
    end else if (eng_go) begin
      hold_bypass_q[hold_turn_q] <= eng_bypass;
    end
  end

  // transpose write start and output routing
  logic             wr_sob_q;
  logic [SEQ_W-1:0] wr_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sob_q     <= 1'b0;
      wr_seq_q     <= '0;
      tp_wr_bw_m1  <= '0;
      tp_wr_rb_m1  <= '0;
      out_to_stage <= 1'b0;
    end else begin
      wr_sob_q <= fire_pass.valid && !fire_pass.last;
      if (fire_pass.valid) begin
        wr_seq_q     <= fire_pass.seq;
        tp_wr_bw_m1  <= fire_pass.pass[0] ? run_q.bc_m1 : run_q.br_m1;
        tp_wr_rb_m1  <= fire_pass.pass[0] ? run_q.br_m1 : run_q.bc_m1;
        out_to_stage <= fire_pass.last;
      end
    end
  end

  assign tp_wr_sob = wr_sob_q;
  assign tp_wr_seq = wr_seq_q;

  // column passes before the last, decoded, to the pass check
  logic check_fire;

  assign check_fire = fire_pass.valid && fire_pass.pass[0] && !fire_pass.last && !fire_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      et_first <= 1'b0;
      et_route <= 1'b0;
      et_info  <= '0;
    end else begin
      et_first <= check_fire;
      if (fire_pass.valid) begin
        et_route <= check_fire;
      end
      if (check_fire) begin
        et_info.entry     <= fire_pass.entry;
        et_info.iteration <= ITER_W'(fire_pass.pass[PASS_W-1:1]) + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Transpose read start
  // ===========================================================================

  typedef struct packed {
    logic [BEAT_W-1:0] bw_m1;
    logic [BEAT_W-1:0] rb_m1;
  } read_t;

  // verilator lint_off UNUSEDSIGNAL
  entry_t next_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic   read_next;
  read_t  read_shape;
  logic   eng_read_next;
  read_t  eng_read;

  assign next_entry       = entry_q[owner_q[1]];
  assign read_next        = phase_q == rd_phase_q && occ_q[1];
  assign read_shape.bw_m1 = next_entry.pass[0] ? run_q.br_m1 : run_q.bc_m1;
  assign read_shape.rb_m1 = next_entry.pass[0] ? run_q.bc_m1 : run_q.br_m1;

  // The read is planned on the s_axis grid and issued L_COMB cycles later,
  // where the engine slot lies. w0 is taken then, so it is the previous
  // pass's write start in engine time. The blocks in flight keep slot_kt_q,
  // because a commit drains them first.
  pz_seq_delay #(
      .DEPTH (L_COMB),
      .data_t(read_t)
  ) u_read_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_next),
      .in_data  (read_shape),
      .out_valid(eng_read_next),
      .out_data (eng_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_rd_start <= 1'b0;
      tp_rd_w0    <= '0;
      tp_rd_bw_m1 <= '0;
      tp_rd_rb_m1 <= '0;
    end else begin
      tp_rd_start <= eng_read_next;
      if (eng_read_next) begin
        tp_rd_w0    <= now + TIME_W'(RD_AHEAD + FMT_LAT + 1 + L_ENG) - slot_kt_q;
        tp_rd_bw_m1 <= eng_read.bw_m1;
        tp_rd_rb_m1 <= eng_read.rb_m1;
      end
    end
  end

  // ===========================================================================
  // Descriptor to the output stage
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  entry_t              hand_q;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ITER_W-1:0] hand_iters_q;
  logic                release_wait_q;
  logic   [TIME_W-1:0] release_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid     <= 1'b0;
      hand_q         <= '0;
      hand_iters_q   <= '0;
      release_wait_q <= 1'b0;
      release_end_q  <= '0;
    end else begin
      desc_valid <= hand_over;
      if (hand_over) begin
        hand_q       <= entry_q[hand_entry];
        hand_iters_q <= iters_q[hand_entry];
      end
      if (desc_valid) begin
        release_wait_q <= 1'b1;
        release_end_q  <= hand_q.due + frame_m1_q;
      end else if (now == release_end_q) begin
        release_wait_q <= 1'b0;
      end
    end
  end

  always_comb begin
    desc               = '0;
    desc.seq           = hand_q.seq;
    desc.start         = hand_q.start;
    desc.tag           = hand_q.tag;
    desc.comb          = hand_q.comb;
    desc.cfg.row       = run_cfg_q.row;
    desc.cfg.col       = run_cfg_q.col;
    desc.cfg.patterns  = run_cfg_q.patterns;
    desc.cfg.rule      = run_cfg_q.rule;
    desc.cfg.comb_rule = run_cfg_q.comb_rule;
    desc.cfg.hi        = run_cfg_q.hi[HI_LINK-1:0];
    desc.cfg.cfg_index = run_index_q;
  end

  assign desc_due     = hand_q.due;
  assign desc_iters   = hand_iters_q;
  assign out_released = !release_wait_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // no two passes in one slot
  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) (occ_q & set_mask) == '0);

  // one engine input beat per cycle: a pass starts only as the last one ends
  a_frame_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_go |-> !frame_q.running || frame_end || frame_kill);

  a_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) blk_start |-> slot_open);

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> free_any_q);

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_go |-> !hold_q[hold_turn_q].valid || hold_fire[hold_turn_q]);

  // an abort names the block at the input
  a_abort_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_abort |-> input_busy_q && abort_seq == start_seq_q);

  // the engine side takes passes and aborts exactly L_COMB cycles late
  a_go_delay :
  assert property (@(posedge clk) disable iff (!rst_n) go_pass.valid |-> ##L_COMB eng_go);

  a_eng_abort_delay :
  assert property (@(posedge clk) disable iff (!rst_n) blk_abort |-> ##L_COMB eng_abort);

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_next |-> next_entry.valid && next_entry.pass != '0);

  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && occ_q[0] && !started_q |-> owner_entry.valid && owner_entry.pass <= run_q.last_pass);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q <= run_q.t_m1);

  // blocks in flight share one configuration
  a_one_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_start && !drained && (input_busy_q || finish_live_q) |-> blk_cfg_index == run_index_q);

  logic due_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_seen_q <= 1'b0;
    end else if (blk_start) begin
      due_seen_q <= 1'b0;
    end else if (due_valid_q) begin
      due_seen_q <= 1'b1;
    end
  end

  a_due_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) blk_done |-> due_seen_q || due_valid_q);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) blk_done || blk_abort |-> input_busy_q);

  a_hand_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hand_over |-> entry_q[hand_entry].valid);

  // the read lands on the engine slot of its pass
  a_read_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_rd_start |-> ##RD_LAT eng_valid && !eng_from_fmt && eng_sol && eng_beat == '0
      && line_q == '0);

  // A check result is awaited from the first output beat of its pass until
  // the block's next pass takes its bypass bit. A result outside that window
  // breaks the stopping rule's timing bound.
  logic [BLOCKS-1:0]             check_wait_q;
  logic [BLOCKS-1:0][ITER_W-1:0] check_iter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_wait_q <= '0;
      check_iter_q <= '0;
    end else begin
      if (eng_go) begin
        check_wait_q[eng_pass.entry] <= 1'b0;
      end
      if (et_valid) begin
        check_wait_q[et_result.entry] <= 1'b0;
      end
      if (et_first) begin
        check_wait_q[et_info.entry] <= 1'b1;
        check_iter_q[et_info.entry] <= et_info.iteration;
      end
    end
  end

  a_et_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      et_valid |-> check_wait_q[et_result.entry]
      && check_iter_q[et_result.entry] == et_result.iteration
      && !(eng_go && eng_pass.entry == et_result.entry));

  // a result names a live, decoding entry at a column pass before the last
  a_et_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      et_valid |-> entry_q[et_result.entry].valid && !term_q[et_result.entry]
      && et_result.iteration != '0 && et_result.iteration < run_cfg_q.iterations);

  a_bypass_pass :
  assert property (@(posedge clk) disable iff (!rst_n) eng_go && eng_bypass |-> eng_pass.pass > 1);

  // Each pass's first engine beat is aged L_ENG cycles. An abort of its
  // pass-0 block drops it when the abort reaches the engine from the cycle
  // before the beat enters up to the cycle before it leaves, but not in the
  // cycle it leaves from the output register.
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
    logic             input_pass;
    logic             to_transpose;
  } first_beat_t;

  first_beat_t             first_beat;
  first_beat_t [  L_ENG:1] first_beat_q;
  logic        [L_ENG-1:0] first_beat_kill;

  always_comb begin
    first_beat.valid = eng_valid && line_q == '0 && beat_q == '0
        && !(eng_abort_q && frame_q.pass.pass == '0 && frame_q.pass.seq == eng_abort_seq_q);
    first_beat.seq = frame_q.pass.seq;
    first_beat.input_pass = frame_q.pass.pass == '0;
    first_beat.to_transpose = !frame_q.pass.last;
    first_beat_kill[0] = eng_abort && first_beat.input_pass && first_beat.seq == eng_abort_seq;
    for (int age = 1; age < L_ENG; age++) begin
      first_beat_kill[age] = eng_abort && first_beat_q[age].input_pass
          && first_beat_q[age].seq == eng_abort_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= '0;
    end else begin
      first_beat_q[1] <= first_beat;
      first_beat_q[1].valid <= first_beat.valid && !first_beat_kill[0];
      for (int age = 2; age <= L_ENG; age++) begin
        first_beat_q[age] <= first_beat_q[age-1];
        first_beat_q[age].valid <= first_beat_q[age-1].valid && !first_beat_kill[age-1];
      end
    end
  end

  // a write start exactly at every delivered first beat of a pass before the last
  a_write_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wr_sob == (first_beat_q[L_ENG].valid && first_beat_q[L_ENG].to_transpose));

  a_write_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wr_sob |-> tp_wr_seq == first_beat_q[L_ENG].seq);

endmodule
