// =============================================================================
// pz_comb_chk.sv : combining store lead, buffer states and read-back
// =============================================================================

module pz_comb_chk
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    parameter int NB    = LINK_NB
) (
    input logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    input logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                 blk_start,
    input logic      [     SEQ_W-1:0]           blk_seq,
    input comb_req_t                            blk_req,
    input blk_cfg_t                             blk_cfg,
    input logic                                 blk_done,
    input logic                                 blk_abort,
    input logic      [     SEQ_W-1:0]           abort_seq,
    input blk_comb_t                            cur_comb,
    input logic                                 in_valid,
    input logic                                 in_sol,
    input logic                                 in_eol,
    input logic      [    BEAT_W-1:0]           in_beat,
    input logic      [     LANES-1:0][R_W-1:0]  in_r,
    input logic      [     SEQ_W-1:0]           in_seq,
    input logic                                 out_valid,
    input logic                                 out_sol,
    input logic                                 out_eol,
    input logic      [    BEAT_W-1:0]           out_beat,
    input logic      [     LANES-1:0][R_W-1:0]  out_r,
    input logic      [     SEQ_W-1:0]           out_seq,
    input logic                                 out_abort_valid,
    input logic      [     SEQ_W-1:0]           out_abort_seq,
    input logic                                 wr_valid,
    input logic                                 wr_first,
    input blk_desc_t                            wr_desc,
    input logic                                 wr_eol,
    input logic      [    BEAT_W-1:0]           wr_beat,
    input logic      [     LANES-1:0][R_W-1:0]  wr_r,
    input logic                                 wr_taken,
    input logic      [COMB_IDX_W-1:0]           wr_index,
    input logic                                 chk_valid,
    input logic                                 chk_pass,
    input logic                                 chk_keep,
    input logic                                 chk_taken,
    input logic      [COMB_IDX_W-1:0]           chk_index,
    input logic                                 rep_valid,
    input logic                                 rep_dropped,
    input logic      [COMB_IDX_W-1:0]           rep_index,
    input logic                                 rel_valid,
    input logic      [        NB-1:0]           rel_mask,
    input logic      [        NB-1:0]           held,
    input logic                                 ev_missed,
    input logic                                 ev_not_kept
);

  localparam int L_COMB = comb_lat(N_MAX);
  localparam int B_MAX = N_MAX / LANES;
  localparam int SIDE = LANES * B_MAX;
  localparam int BUF_SYMBOLS = SIDE * SIDE;
  localparam logic [R_W-1:0] R_HIGH = R_W'(R_MAX);
  localparam logic [R_W-1:0] R_LOW = -R_W'(R_MAX);

  typedef enum logic [1:0] {
    FREE    = 2'd0,
    FILLING = 2'd1,
    HELD    = 2'd2
  } buf_state_t;

  typedef struct packed {
    code_cfg_t row;
    code_cfg_t col;
  } header_t;

  function automatic logic [R_W-1:0] combine(input logic [R_W-1:0] kept,
                                             input logic [R_W-1:0] fresh,
                                             input comb_rule_t      rule);
    int sum;
    sum = int'($signed(kept)) + int'($signed(fresh));
    if (rule == COMB_SUM) begin
      if (sum > R_MAX) return R_HIGH;
      if (sum < -R_MAX) return R_LOW;
      return R_W'(sum);
    end
    return sum < 0 ? R_W'(-((1 - sum) / 2)) : R_W'((sum + 1) / 2);
  endfunction

  // ===========================================================================
  // Read lead
  // ===========================================================================

  logic [L_COMB-1:0]                       delay_valid;
  logic [L_COMB-1:0]                       delay_sol;
  logic [L_COMB-1:0]                       delay_eol;
  logic [L_COMB-1:0][BEAT_W-1:0]           delay_beat;
  logic [L_COMB-1:0][ SEQ_W-1:0]           delay_seq;
  logic [L_COMB-1:0]                       delay_abort;
  logic [L_COMB-1:0][ SEQ_W-1:0]           delay_abort_seq;
  logic [L_COMB-1:0][ LANES-1:0][R_W-1:0]  delay_expect;

  // ===========================================================================
  // Buffer states
  // ===========================================================================

  buf_state_t state  [NB];
  header_t    header [NB];
  logic       reading[NB];
  logic       release_due[NB];

  logic                  any_free;
  logic [COMB_IDX_W-1:0] lowest_free;
  logic                  take;
  comb_outcome_t         start_outcome;
  header_t               start_header;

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
  assign start_header = '{row: blk_cfg.row, col: blk_cfg.col};

  always_comb begin
    if (!blk_req.combine) begin
      start_outcome = COMB_NONE;
    end else if (int'(blk_req.index) >= NB) begin
      start_outcome = COMB_REFUSED;
    end else if (state[int'(blk_req.index)] == HELD && header[int'(blk_req.index)] == start_header) begin
      start_outcome = COMB_DONE;
    end else begin
      start_outcome = COMB_MISSED;
    end
  end

  logic                  open;
  comb_outcome_t         open_outcome;
  logic [COMB_IDX_W-1:0] open_index;
  logic                  open_keep;
  logic                  started;
  logic                  read_end;

  assign read_end = open && open_outcome == COMB_DONE && (blk_done || blk_abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open         <= 1'b0;
      open_outcome <= COMB_NONE;
      open_index   <= '0;
      open_keep    <= 1'b0;
      started      <= 1'b0;
      for (int b = 0; b < NB; b++) begin
        state[b]       <= FREE;
        header[b]      <= '0;
        reading[b]     <= 1'b0;
        release_due[b] <= 1'b0;
      end
    end else begin
      if (blk_start) begin
        open         <= 1'b1;
        open_outcome <= start_outcome;
        open_index   <= blk_req.index;
        open_keep    <= blk_req.keep;
        started      <= 1'b1;
      end else if (blk_done || blk_abort) begin
        open <= 1'b0;
      end

      for (int b = 0; b < NB; b++) begin
        logic read_again;
        logic read_busy;
        read_again = blk_start && start_outcome == COMB_DONE && int'(blk_req.index) == b;
        read_busy  = reading[b] || read_again;
        if (chk_valid && chk_taken && int'(chk_index) == b && chk_pass) begin
          state[b] <= FREE;
        end
        if (rep_valid && int'(rep_index) == b) begin
          state[b] <= rep_dropped ? FREE : HELD;
        end
        if (rel_valid && rel_mask[b] && state[b] == HELD) begin
          if (read_busy && !(read_end && int'(open_index) == b && !read_again)) begin
            release_due[b] <= 1'b1;
          end else begin
            state[b] <= FREE;
          end
        end
        if (read_end && int'(open_index) == b && !read_again) begin
          reading[b]     <= 1'b0;
          release_due[b] <= 1'b0;
          if (blk_done || release_due[b]) begin
            state[b] <= FREE;
          end
        end
        if (blk_start && start_outcome == COMB_DONE && int'(blk_req.index) == b) begin
          reading[b] <= 1'b1;
        end
        if (take && int'(lowest_free) == b) begin
          state[b]  <= FILLING;
          header[b] <= '{row: wr_desc.cfg.row, col: wr_desc.cfg.col};
        end
      end
    end
  end

  // ===========================================================================
  // Shadow of the store
  // ===========================================================================

  // Every taken block's R is kept here by grid row and position. A column
  // line's beat j holds rows 32j..32j+31 of its column.
  logic [R_W-1:0]        shadow[NB][BUF_SYMBOLS];
  logic                  wr_keep;
  logic [COMB_IDX_W-1:0] wr_buffer;
  int                    wr_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_keep   <= 1'b0;
      wr_buffer <= '0;
      wr_line   <= 0;
    end else if (wr_valid) begin
      if (wr_first) begin
        wr_keep   <= wr_taken;
        wr_buffer <= wr_index;
      end
      if (wr_eol) begin
        wr_line <= wr_first ? 1 : wr_line + 1;
      end else if (wr_first) begin
        wr_line <= 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic                  keep;
    logic [COMB_IDX_W-1:0] buffer;
    int                    line;
    keep   = wr_first ? wr_taken : wr_keep;
    buffer = wr_first ? wr_index : wr_buffer;
    line   = wr_first ? 0 : wr_line;
    if (wr_valid && keep && int'(buffer) < NB) begin
      for (int lane = 0; lane < LANES; lane++) begin
        shadow[int'(buffer)][(LANES * int'(wr_beat) + lane) * SIDE + line] <= wr_r[lane];
      end
    end
  end

  // ===========================================================================
  // Expected beats
  // ===========================================================================

  // The start decision is kept per sequence parity, since the last beats of
  // one block can follow the next block's start. A combining block's buffer
  // is copied at its start, because the block that takes the buffer next
  // can write its first lines before the last beats of the read arrive
  // here (the store itself fetches them earlier).
  logic [R_W-1:0]        slot_copy   [2][BUF_SYMBOLS];
  comb_outcome_t         slot_outcome[2];
  comb_rule_t            slot_rule   [2];
  int                    slot_row    [2];
  logic [ LANES-1:0][R_W-1:0] beat_expect;
  logic                  beat_combined;

  always_comb begin
    logic parity;
    int   row;
    parity        = in_seq[0];
    row           = slot_row[parity];
    beat_combined = slot_outcome[parity] == COMB_DONE;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_expect[lane] = beat_combined
          ? combine(slot_copy[parity][row * SIDE + LANES * int'(in_beat) + lane],
                    in_r[lane], slot_rule[parity])
          : in_r[lane];
    end
  end

  logic [L_COMB-1:0] delay_combined;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) begin
        slot_outcome[i] <= COMB_NONE;
        slot_rule[i]    <= COMB_SUM;
        slot_row[i]     <= 0;
      end
      delay_valid     <= '0;
      delay_sol       <= '0;
      delay_eol       <= '0;
      delay_beat      <= '0;
      delay_seq       <= '0;
      delay_abort     <= '0;
      delay_abort_seq <= '0;
      delay_expect    <= '0;
      delay_combined  <= '0;
    end else begin
      if (in_valid && in_eol) begin
        slot_row[in_seq[0]] <= slot_row[in_seq[0]] + 1;
      end
      if (blk_start && start_outcome == COMB_DONE) begin
        for (int i = 0; i < BUF_SYMBOLS; i++) begin
          slot_copy[blk_seq[0]][i] <= shadow[int'(blk_req.index)][i];
        end
      end
      if (blk_start) begin
        slot_outcome[blk_seq[0]] <= start_outcome;
        slot_rule[blk_seq[0]]    <= blk_cfg.comb_rule;
        slot_row[blk_seq[0]]     <= 0;
      end
      delay_valid     <= {delay_valid[L_COMB-2:0], in_valid};
      delay_sol       <= {delay_sol[L_COMB-2:0], in_sol};
      delay_eol       <= {delay_eol[L_COMB-2:0], in_eol};
      delay_beat      <= {delay_beat[L_COMB-2:0], in_beat};
      delay_seq       <= {delay_seq[L_COMB-2:0], in_seq};
      delay_abort     <= {delay_abort[L_COMB-2:0], blk_abort};
      delay_abort_seq <= {delay_abort_seq[L_COMB-2:0], abort_seq};
      delay_expect    <= {delay_expect[L_COMB-2:0], beat_expect};
      delay_combined  <= {delay_combined[L_COMB-2:0], in_valid && beat_combined};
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

  logic [NB-1:0] held_model;

  always_comb begin
    for (int b = 0; b < NB; b++) held_model[b] = state[b] == HELD;
  end

  a_beat_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == delay_valid[L_COMB-1]
      && (!out_valid || (out_sol == delay_sol[L_COMB-1] && out_eol == delay_eol[L_COMB-1]
                         && out_beat == delay_beat[L_COMB-1]
                         && out_seq == delay_seq[L_COMB-1])));

  a_abort_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_abort_valid == delay_abort[L_COMB-1]
      && (!out_abort_valid || out_abort_seq == delay_abort_seq[L_COMB-1]));

  // Every beat of an aborted block that is still in flight is dropped by E1
  // with the block, and an abort cancels the store read, so those beats are
  // not checked.
  logic aborted[2**SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 ** SEQ_W; i++) aborted[i] <= 1'b0;
    end else begin
      if (blk_abort) aborted[abort_seq] <= 1'b1;
      if (blk_start) aborted[blk_seq] <= 1'b0;
    end
  end

  a_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || aborted[out_seq] || out_r == delay_expect[L_COMB-1]);

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_first || (wr_taken == take && (!take || wr_index == lowest_free)));

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started || (cur_comb.outcome == open_outcome && cur_comb.keep == open_keep));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held == held_model);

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

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_missed == missed_event && ev_not_kept == not_kept_event);

  c_combined_beat :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && delay_combined[L_COMB-1]);

endmodule
