// =============================================================================
// fv_comb_unit.sv : combining buffer states, outcomes and combiner
// =============================================================================

module fv_comb_unit
  import pz_pkg::*;
#(
    parameter int N_MAX = 32,
    parameter int NB    = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                blk_start,
    input logic                                blk_done,
    input logic                                blk_abort,
    input comb_req_t                           blk_req,
    input blk_cfg_t                            blk_cfg,
    input logic       [LANES-1:0][   R_W-1:0]  in_r,
    input logic                                wr_valid,
    input blk_desc_t                           wr_desc,
    input logic       [LANES-1:0][   R_W-1:0]  wr_r,
    input logic                                chk_valid,
    input logic                                chk_pass,
    input logic                                chk_keep,
    input logic                                chk_taken,
    input logic       [COMB_IDX_W-1:0]         chk_index,
    input logic                                rep_valid,
    input logic                                rep_dropped,
    input logic       [COMB_IDX_W-1:0]         rep_index,
    input logic                                rel_valid,
    input logic       [NB-1:0]                 rel_mask,
    input logic       [LANE_W-1:0]             track_lane
);

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int AGE_W = $clog2(T_BLOCK + 1);
  localparam int QUEUE = 2;
  localparam int BUF_W = NB > 1 ? $clog2(NB) : 1;
  localparam logic signed [R_W-1:0] R_LOW = -R_W'(R_MAX);
  localparam logic signed [R_W-1:0] R_HIGH = R_W'(R_MAX);

  typedef enum logic [1:0] {
    FREE    = 2'd0,
    FILLING = 2'd1,
    HELD    = 2'd2
  } buf_state_t;

  typedef struct packed {
    code_cfg_t row;
    code_cfg_t col;
  } header_t;

  typedef struct packed {
    logic                  keep;
    logic                  taken;
    logic [COMB_IDX_W-1:0] index;
  } written_t;

  // ===========================================================================
  // Combining rules
  // ===========================================================================

  function automatic logic [R_W-1:0] combine(input logic [R_W-1:0] kept,
                                             input logic [R_W-1:0] fresh,
                                             input comb_rule_t      rule);
    logic signed [R_W:0] sum;
    logic signed [R_W:0] half;
    sum = $signed({kept[R_W-1], kept}) + $signed({fresh[R_W-1], fresh});
    if (rule == COMB_SUM) begin
      if (sum > $signed({1'b0, R_HIGH})) return R_HIGH;
      if (sum < $signed({1'b1, R_LOW})) return R_LOW;
      return sum[R_W-1:0];
    end
    half = sum[R_W] ? -((-sum + 1'b1) >>> 1) : (sum + 1'b1) >>> 1;
    return half[R_W-1:0];
  endfunction

  // ===========================================================================
  // Formatter events and beats
  // ===========================================================================

  logic             open;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic [AGE_W-1:0] open_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_seq <= '0;
      next_seq <= '0;
      open_age <= '0;
    end else begin
      if (blk_start) begin
        open     <= 1'b1;
        open_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
        open_age <= '0;
      end else begin
        if (blk_done || blk_abort) begin
          open <= 1'b0;
        end
        if (open) begin
          open_age <= open_age + 1'b1;
        end
      end
    end
  end

  logic input_ok;

  assign input_ok = (!blk_start || !open || blk_abort)
      && (!blk_done || (open && !blk_abort && open_age == AGE_W'(T_BLOCK - 1)))
      && (!open || blk_done || blk_abort || open_age != AGE_W'(T_BLOCK - 1))
      && (!blk_abort || open)
      && (!blk_start || !blk_done);

  logic             accepted;
  logic [SEQ_W-1:0] accepted_seq;
  logic             capture_valid;
  logic [SEQ_W-1:0] capture_seq;
  logic             in_valid;
  logic [SEQ_W-1:0] in_seq;

  assign accepted     = blk_start || (open && !blk_abort);
  assign accepted_seq = blk_start ? next_seq : open_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_seq   <= '0;
      in_valid      <= 1'b0;
      in_seq        <= '0;
    end else begin
      capture_valid <= accepted;
      capture_seq   <= accepted_seq;
      in_valid      <= capture_valid && !blk_abort;
      in_seq        <= capture_seq;
    end
  end

  // ===========================================================================
  // Write side, final check and report
  // ===========================================================================

  // Blocks of T one-beat column lines, one line a cycle, gaps free between
  // blocks. Written blocks reach the final check in order, and failed
  // blocks that took a buffer reach the release buffer in order after their
  // check. The store is cut out, so the check may come at any time after
  // the block's first line.
  logic [AGE_W-1:0] wr_age;
  logic             wr_first;

  assign wr_first = wr_valid && wr_age == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_age <= '0;
    end else if (wr_valid) begin
      wr_age <= wr_age == AGE_W'(T_BLOCK - 1) ? '0 : wr_age + 1'b1;
    end
  end

  written_t [QUEUE-1:0]        chk_queue;
  logic     [$clog2(QUEUE):0]  chk_count;
  logic     [COMB_IDX_W-1:0]   rep_queue [QUEUE];
  logic     [$clog2(QUEUE):0]  rep_count;
  logic                        chk_ready;
  logic                        rep_push;

  assign chk_ready = chk_count != '0;
  assign rep_push  = chk_valid && chk_queue[0].taken && !chk_pass;

  // ===========================================================================
  // Reference buffer states
  // ===========================================================================

  buf_state_t [NB-1:0] state;
  header_t    [NB-1:0] header;
  logic       [NB-1:0] reading;
  logic       [NB-1:0] release_due;
  logic                any_free;
  logic [COMB_IDX_W-1:0] lowest_free;
  logic                  take;

  always_comb begin
    any_free    = 1'b0;
    lowest_free = '0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (state[b] == FREE) begin
        any_free    = 1'b1;
        lowest_free = COMB_IDX_W'(b);
      end
    end
  end

  assign take = wr_first && wr_desc.comb.keep && any_free;

  // outcome of a start, from the states at the end of the cycle before
  comb_outcome_t start_outcome;
  header_t       start_header;

  assign start_header = '{row: blk_cfg.row, col: blk_cfg.col};

  always_comb begin
    if (!blk_req.combine) begin
      start_outcome = COMB_NONE;
    end else if (int'(blk_req.index) >= NB) begin
      start_outcome = COMB_REFUSED;
    end else if (state[blk_req.index] == HELD && header[blk_req.index] == start_header) begin
      start_outcome = COMB_DONE;
    end else begin
      start_outcome = COMB_MISSED;
    end
  end

  // the block whose input is open, and what its start decided
  comb_outcome_t         open_outcome;
  logic [COMB_IDX_W-1:0] open_index;
  logic                  open_keep;
  logic                  started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_outcome <= COMB_NONE;
      open_index   <= '0;
      open_keep    <= 1'b0;
      started      <= 1'b0;
    end else if (blk_start) begin
      open_outcome <= start_outcome;
      open_index   <= blk_req.index;
      open_keep    <= blk_req.keep;
      started      <= 1'b1;
    end
  end

  logic          read_end;
  logic          read_done;
  logic [NB-1:0] read_busy;
  logic [NB-1:0] read_again;

  // A read that starts in the cycle of a release holds the release back,
  // and one that starts in the cycle of an abort continues the read.
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      read_again[b] = blk_start && start_outcome == COMB_DONE && int'(blk_req.index) == b;
      read_busy[b]  = reading[b] || read_again[b];
    end
  end

  assign read_end  = open && open_outcome == COMB_DONE && (blk_done || blk_abort);
  assign read_done = read_end && blk_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= {NB{FREE}};
      header      <= '0;
      reading     <= '0;
      release_due <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin

        // final check and report of the block that filled b
        if (chk_valid && chk_queue[0].taken && int'(chk_queue[0].index) == b && chk_pass) begin
          state[b] <= FREE;
        end
        if (rep_valid && int'(rep_index) == b) begin
          state[b] <= rep_dropped ? FREE : HELD;
        end

        // release, at once or when the combining read ends
        if (rel_valid && rel_mask[b] && state[b] == HELD) begin
          if (read_busy[b] && !(read_end && int'(open_index) == b && !read_again[b])) begin
            release_due[b] <= 1'b1;
          end else begin
            state[b] <= FREE;
          end
        end

        // Combining read. An abort whose start-of-block combines the same
        // buffer in the same cycle does not end the read.
        if (read_end && int'(open_index) == b && !read_again[b]) begin
          reading[b]     <= 1'b0;
          release_due[b] <= 1'b0;
          if (read_done || release_due[b]) begin
            state[b] <= FREE;
          end
        end
        if (blk_start && start_outcome == COMB_DONE && int'(blk_req.index) == b) begin
          reading[b] <= 1'b1;
        end

        // taken for a block to be kept
        if (take && int'(lowest_free) == b) begin
          state[b]  <= FILLING;
          header[b] <= '{row: wr_desc.cfg.row, col: wr_desc.cfg.col};
        end
      end
    end
  end

  // check and report queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_queue <= '0;
      chk_count <= '0;
      for (int i = 0; i < QUEUE; i++) rep_queue[i] <= '0;
      rep_count <= '0;
    end else begin
      if (chk_valid) begin
        for (int i = 0; i < QUEUE - 1; i++) chk_queue[i] <= chk_queue[i+1];
      end
      if (wr_first) begin
        chk_queue[int'(chk_count) - (chk_valid ? 1 : 0)] <= '{
            keep: wr_desc.comb.keep,
            taken: take,
            index: lowest_free
        };
      end
      chk_count <= chk_count + (wr_first ? 1'b1 : 1'b0) - (chk_valid ? 1'b1 : 1'b0);

      if (rep_valid) begin
        for (int i = 0; i < QUEUE - 1; i++) rep_queue[i] <= rep_queue[i+1];
      end
      if (rep_push) begin
        rep_queue[int'(rep_count) - (rep_valid ? 1 : 0)] <= chk_queue[0].index;
      end
      rep_count <= rep_count + (rep_push ? 1'b1 : 1'b0) - (rep_valid ? 1'b1 : 1'b0);
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // The store is cut out of the unit, so its read data (stored_r) is free.
  // Its contract, beat q of a read on stored_r LEAD cycles after the read
  // start plus q, is proved in comb_store.
  typedef enum logic [1:0] {
    DUT_FREE    = 2'd0,
    DUT_FILLING = 2'd1,
    DUT_HELD    = 2'd2
  } dut_state_t;

  blk_comb_t                          cur_comb;
  logic                               out_valid;
  logic                               out_sol;
  logic                               out_eol;
  logic      [BEAT_W-1:0]             out_beat;
  logic      [ LANES-1:0][R_W-1:0]    out_r;
  logic      [ SEQ_W-1:0]             out_seq;
  logic                               out_abort_valid;
  logic      [ SEQ_W-1:0]             out_abort_seq;
  logic                               wr_taken;
  logic      [COMB_IDX_W-1:0]         wr_index;
  logic      [NB-1:0]                 held;
  logic                               ev_missed;
  logic                               ev_not_kept;

  dut_state_t [NB-1:0]                dut_state;
  code_cfg_t  [NB-1:0]                dut_header_row;
  code_cfg_t  [NB-1:0]                dut_header_col;
  logic       [NB-1:0]                dut_checked;
  logic       [NB-1:0]                dut_release;
  logic                               dut_reading;
  logic       [BUF_W-1:0]             dut_read_buf;
  logic                               read_go;
  logic       [BUF_W-1:0]             read_go_buf;
  logic       [BEAT_W-1:0]            read_br_m1;
  logic       [BEAT_W-1:0]            read_bc_m1;
  logic                               read_cancel;
  logic       [LANES-1:0][R_W-1:0]    stored_r;

  // elaborated at N_MAX and NB by the proof script
  pz_comb u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_start      (blk_start),
      .blk_seq        (next_seq),
      .blk_req        (blk_req),
      .blk_cfg        (blk_cfg),
      .blk_done       (blk_done),
      .done_seq       (open_seq),
      .blk_abort      (blk_abort),
      .abort_seq      (open_seq),
      .cur_comb       (cur_comb),
      .in_valid       (in_valid),
      .in_sol         (1'b1),
      .in_eol         (1'b1),
      .in_beat        ('0),
      .in_r           (in_r),
      .in_seq         (in_seq),
      .out_valid      (out_valid),
      .out_sol        (out_sol),
      .out_eol        (out_eol),
      .out_beat       (out_beat),
      .out_r          (out_r),
      .out_seq        (out_seq),
      .out_abort_valid(out_abort_valid),
      .out_abort_seq  (out_abort_seq),
      .wr_valid       (wr_valid),
      .wr_first       (wr_first),
      .wr_desc        (wr_desc),
      .wr_sol         (1'b1),
      .wr_eol         (1'b1),
      .wr_beat        ('0),
      .wr_r           (wr_r),
      .wr_taken       (wr_taken),
      .wr_index       (wr_index),
      .chk_valid      (chk_valid),
      .chk_pass       (chk_pass),
      .chk_keep       (chk_keep),
      .chk_taken      (chk_taken),
      .chk_index      (chk_index),
      .rep_valid      (rep_valid),
      .rep_dropped    (rep_dropped),
      .rep_index      (rep_index),
      .rel_valid      (rel_valid),
      .rel_mask       (rel_mask),
      .held           (held),
      .ev_missed      (ev_missed),
      .ev_not_kept    (ev_not_kept),
      // state exposed by the proof script
      .state_q        (dut_state),
      .header_row_q   (dut_header_row),
      .header_col_q   (dut_header_col),
      .checked_q      (dut_checked),
      .release_q      (dut_release),
      .reading_q      (dut_reading),
      .read_buf_q     (dut_read_buf),
      .read_go_q      (read_go),
      .read_go_buf_q  (read_go_buf),
      .read_br_m1_q   (read_br_m1),
      .read_bc_m1_q   (read_bc_m1),
      .read_cancel_q  (read_cancel),
      .stored_r       (stored_r)
  );

  // ===========================================================================
  // Expected beats
  // ===========================================================================

  // Beats of two blocks can be in flight at once, so the start decision is
  // kept per sequence parity. A combined beat's expected value is formed
  // from the store's data in the cycle before the beat leaves.
  comb_outcome_t slot_outcome[2];
  comb_rule_t    slot_rule   [2];

  logic       beat_parity;
  logic       beat_combined;

  assign beat_parity   = in_seq[0];
  assign beat_combined = slot_outcome[beat_parity] == COMB_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) begin
        slot_outcome[i] <= COMB_NONE;
        slot_rule[i]    <= COMB_SUM;
      end
    end else if (blk_start) begin
      slot_outcome[next_seq[0]] <= start_outcome;
      slot_rule[next_seq[0]]    <= blk_cfg.comb_rule;
    end
  end

  logic [L_COMB-1:0]                     delay_valid;
  logic [L_COMB-1:0]                     delay_combined;
  comb_rule_t [L_COMB-1:0]               delay_rule;
  logic [L_COMB-1:0][LANES-1:0][R_W-1:0] delay_r;
  logic [LANES-1:0][R_W-1:0]             stored_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid    <= '0;
      delay_combined <= '0;
      delay_rule     <= '0;
      delay_r        <= '0;
      stored_last    <= '0;
    end else begin
      delay_valid    <= {delay_valid[L_COMB-2:0], in_valid};
      delay_combined <= {delay_combined[L_COMB-2:0], in_valid && beat_combined};
      delay_rule     <= {delay_rule[L_COMB-2:0], slot_rule[beat_parity]};
      delay_r        <= {delay_r[L_COMB-2:0], in_r};
      stored_last    <= stored_r;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [LANES-1:0][R_W-1:0] out_expect;
  logic [NB-1:0]             held_model;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_expect[lane] = delay_combined[L_COMB-1]
          ? combine(stored_last[lane], delay_r[L_COMB-1][lane], delay_rule[L_COMB-1])
          : delay_r[L_COMB-1][lane];
    end
    for (int b = 0; b < NB; b++) held_model[b] = state[b] == HELD;
  end

  // A beat that meets its block's abort is dropped by E1.
  logic data_ok;
  logic take_ok;
  logic outcome_ok;
  logic held_ok;
  logic event_ok;

  assign data_ok = !out_valid || !delay_valid[L_COMB-1]
      || (out_abort_valid && out_abort_seq == out_seq) || out_r == out_expect;

  // Every lane is combined alike, so one lane, chosen freely and held, is
  // given data and the others are zero.
  logic              init_lane = 1'b1;
  logic [LANE_W-1:0] track_lane_last;
  logic              lanes_ok;

  always_ff @(posedge clk) begin
    init_lane       <= 1'b0;
    track_lane_last <= track_lane;
  end

  always_comb begin
    lanes_ok = init_lane || track_lane == track_lane_last;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane != int'(track_lane)) lanes_ok &= in_r[lane] == '0 && stored_r[lane] == '0;
    end
  end
  assign take_ok = !wr_first || (wr_taken == take && (!take || wr_index == lowest_free));
  assign outcome_ok = !started || (cur_comb.outcome == open_outcome && cur_comb.keep == open_keep);
  assign held_ok = held == held_model;

  // counter and interrupt pulses follow their events by one cycle
  logic missed_event;
  logic not_kept_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_event   <= 1'b0;
      not_kept_event <= 1'b0;
    end else begin
      missed_event   <= blk_done && (open_outcome == COMB_MISSED || open_outcome == COMB_REFUSED);
      not_kept_event <= chk_valid && chk_keep && !chk_pass && !chk_taken;
    end
  end

  assign event_ok = ev_missed == missed_event && ev_not_kept == not_kept_event;

  // The store read starts in the cycle after a combining start, for the
  // block's buffer and grid, and every abort cancels it a cycle later.
  logic                  start_read_last;
  logic [COMB_IDX_W-1:0] start_index_last;
  header_t               start_header_last;
  logic                  abort_last;
  logic                  request_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_read_last   <= 1'b0;
      start_index_last  <= '0;
      start_header_last <= '0;
      abort_last        <= 1'b0;
    end else begin
      start_read_last   <= blk_start && start_outcome == COMB_DONE;
      start_index_last  <= blk_req.index;
      start_header_last <= start_header;
      abort_last        <= blk_abort;
    end
  end

  function automatic logic [BEAT_W-1:0] grid_m1(input code_cfg_t code);
    return BEAT_W'((int'(code_n(code.code)) - int'(code.short_len) + LANES - 1) / LANES - 1);
  endfunction

  assign request_ok = read_go == start_read_last && read_cancel == abort_last
      && (!read_go || (read_go_buf == BUF_W'(start_index_last)
                       && read_br_m1 == grid_m1(start_header_last.row)
                       && read_bc_m1 == grid_m1(start_header_last.col)));

  // The unit's buffer states and headers follow the reference.
  logic state_ok;

  always_comb begin
    state_ok = dut_reading == (open && open_outcome == COMB_DONE)
        && (!dut_reading || BUF_W'(open_index) == dut_read_buf);
    for (int b = 0; b < NB; b++) begin
      state_ok &= dut_state[b] == dut_state_t'(state[b]);
      state_ok &= dut_state[b] == DUT_FREE
          || (dut_header_row[b] == header[b].row && dut_header_col[b] == header[b].col);
      state_ok &= dut_release[b] == (release_due[b] && reading[b]);
      state_ok &= reading[b] == (dut_reading && int'(dut_read_buf) == b);
    end
  end

  // ===========================================================================
  // Proof
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  logic cfg_ok;
  logic desc_ok;

  // either t, with the shortening range of its own k
  assign cfg_ok = blk_cfg.row.code == CODE_32 && blk_cfg.col.code == CODE_32
      && blk_cfg.row.short_len <= SHORT_W'(code_k(CODE_32, blk_cfg.row.t_m1) - 1)
      && blk_cfg.col.short_len <= SHORT_W'(code_k(CODE_32, blk_cfg.col.t_m1) - 1);
  assign desc_ok = wr_desc.cfg.row.code == CODE_32 && wr_desc.cfg.col.code == CODE_32
      && wr_desc.cfg.row.short_len <= SHORT_W'(code_k(CODE_32, wr_desc.cfg.row.t_m1) - 1)
      && wr_desc.cfg.col.short_len <= SHORT_W'(code_k(CODE_32, wr_desc.cfg.col.t_m1) - 1);

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(blk_start || blk_done || blk_abort || wr_valid || chk_valid
                       || rep_valid || rel_valid));
    assume (input_ok);
    assume (lanes_ok);
    assume (!blk_start || cfg_ok);
    assume (!wr_first || (desc_ok && int'(chk_count) < QUEUE));
    assume (!chk_valid || (chk_ready && chk_keep == chk_queue[0].keep
                           && chk_taken == chk_queue[0].taken
                           && chk_index == chk_queue[0].index));
    assume (!rep_push || int'(rep_count) < QUEUE || rep_valid);
    assume (!rep_valid || (rep_count != '0 && rep_index == rep_queue[0]));
  end

  f_data :
  assert property (@(posedge clk) !rst_n || data_ok);

  f_take :
  assert property (@(posedge clk) !rst_n || take_ok);

  f_outcome :
  assert property (@(posedge clk) !rst_n || outcome_ok);

  f_held :
  assert property (@(posedge clk) !rst_n || held_ok);

  f_events :
  assert property (@(posedge clk) !rst_n || event_ok);

  f_store_request :
  assert property (@(posedge clk) !rst_n || request_ok);

  f_state :
  assert property (@(posedge clk) !rst_n || state_ok);

endmodule
