// =============================================================================
// fv_comb_store.sv : combining store bank map, slots and read data
// =============================================================================

module fv_comb_store
  import pz_pkg::*;
#(
    parameter  int N_MAX  = 32,
    parameter  int NB     = 2,
    parameter  bit WRITES = 1'b1,
    parameter  bit READS  = 1'b1,
    parameter  bit DATA   = 1'b1,
    localparam int B_MAX = N_MAX / LANES,
    localparam int BUF_W = NB > 1 ? $clog2(NB) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_valid,
    input logic              wr_first,
    input logic [BEAT_W-1:0] wr_bc_m1,
    input logic [BEAT_W-1:0] wr_br_m1,
    input logic              wr_take,
    input logic [ BUF_W-1:0] wr_buf,
    input logic              rd_start,
    input logic [ BUF_W-1:0] rd_buf,
    input logic [BEAT_W-1:0] rd_br_m1,
    input logic [BEAT_W-1:0] rd_bc_m1,
    input logic              rd_cancel,
    input logic              track,
    input logic [LANE_W-1:0] track_lane,
    input logic [ BUF_W-1:0] word_buf,
    input logic [LINE_W:0]   word_row,
    input logic [LINE_W:0]   word_pos,
    input logic [ R_W-1:0]   word_value
);

  localparam int WORD_W = 2 * R_W;
  localparam int PAIRS = LANES / 2;
  localparam int BUF_WORDS = PAIRS * B_MAX * B_MAX;
  localparam int DEPTH = NB * BUF_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int QUEUE_BOUND = B_MAX / 2 + 2;
  localparam int QUEUE = 1 << $clog2(QUEUE_BOUND);
  localparam int QPTR_W = $clog2(QUEUE);
  localparam int QCOUNT_W = $clog2(QUEUE + 1);
  localparam int HALF_LINE = (B_MAX + 1) / 2;
  localparam int SLOTS = 2 * B_MAX + 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LEAD = B_MAX + 6;
  localparam int T_W = $clog2(LANES * B_MAX * B_MAX + 1);
  localparam int AGE_W = T_W + 1;
  localparam int WRITE_BOUND = 2 * QUEUE_BOUND + 2;

  // ===========================================================================
  // Bank map
  // ===========================================================================

  // Symbol (row y, position x) of buffer b sits in bank (y + 2*(x/2)) mod 32,
  // at word b*BUF_WORDS + (x/2)*B_MAX + y/32, in the low half for even x.
  function automatic logic [LANE_W-1:0] map_bank(input logic [LINE_W:0] row,
                                                 input logic [LINE_W:0] pos);
    return LANE_W'(row) + LANE_W'({pos[LANE_W-1:1], 1'b0});
  endfunction

  function automatic logic [ADDR_W-1:0] map_addr(input logic [BUF_W-1:0] buffer,
                                                 input logic [LINE_W:0]  row,
                                                 input logic [LINE_W:0]  pos);
    return ADDR_W'(int'(buffer) * BUF_WORDS + int'(pos >> 1) * B_MAX + int'(row >> LANE_W));
  endfunction

  function automatic logic [AGE_W-1:0] times(input logic [AGE_W-1:0] value,
                                             input logic [BEAT_W-1:0] factor_m1);
    logic [AGE_W-1:0] product;
    product = '0;
    for (int factor = 1; factor <= B_MAX; factor++) begin
      if (int'(factor_m1) == factor - 1) product = value * AGE_W'(factor);
    end
    return product;
  endfunction

  // ===========================================================================
  // Write stream
  // ===========================================================================

  // Column lines of Bc beats, 32*Br lines a block, beats back to back inside
  // a block and gaps free between blocks. One symbol, chosen by track and
  // track_lane, is one and every other symbol is zero.
  logic              w_open;
  logic [BEAT_W-1:0] w_bc_m1;
  logic [BEAT_W-1:0] w_br_m1;
  logic              w_take;
  logic [ BUF_W-1:0] w_buf;
  logic [BEAT_W-1:0] w_beat;
  logic [LINE_W:0]   w_line;

  logic [BEAT_W-1:0] cur_bc_m1;
  logic [BEAT_W-1:0] cur_br_m1;
  logic              cur_take;
  logic [ BUF_W-1:0] cur_buf;
  logic [BEAT_W-1:0] cur_beat;
  logic [LINE_W:0]   cur_line;
  logic              wr_eol;
  logic              w_last;

  assign cur_bc_m1 = wr_first ? wr_bc_m1 : w_bc_m1;
  assign cur_br_m1 = wr_first ? wr_br_m1 : w_br_m1;
  assign cur_take  = wr_first ? wr_take : w_take;
  assign cur_buf   = wr_first ? wr_buf : w_buf;
  assign cur_beat  = wr_first ? '0 : w_beat;
  assign cur_line  = wr_first ? '0 : w_line;
  assign wr_eol    = cur_beat == cur_bc_m1;
  assign w_last    = wr_eol && cur_line == (LINE_W + 1)'({cur_br_m1, 5'h1f});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_open  <= 1'b0;
      w_bc_m1 <= '0;
      w_br_m1 <= '0;
      w_take  <= 1'b0;
      w_buf   <= '0;
      w_beat  <= '0;
      w_line  <= '0;
    end else if (wr_valid) begin
      w_open  <= !w_last;
      w_bc_m1 <= cur_bc_m1;
      w_br_m1 <= cur_br_m1;
      w_take  <= cur_take;
      w_buf   <= cur_buf;
      w_beat  <= wr_eol ? '0 : cur_beat + 1'b1;
      w_line  <= wr_eol ? cur_line + 1'b1 : cur_line;
    end
  end

  logic                          port_en;
  logic                          port_we;
  logic [ LANES-1:0][WORD_W-1:0] port_wdata;
  logic                          port_write;

  assign port_write = port_en && port_we;

  logic                      t_taken;
  logic                      t_pending;
  logic                      t_paired;
  logic [      LINE_W:0]     t_line;
  logic [BEAT_W-1:0]         t_beat;
  logic [LANE_W-1:0]         t_lane;
  logic [ BUF_W-1:0]         t_buf;
  logic [ AGE_W-1:0]         t_age;
  logic                      t_capture;
  logic [ LANES-1:0][R_W-1:0] wr_r;

  assign t_capture = wr_valid && track && !t_taken && cur_take;

  always_comb begin
    wr_r = '0;
    wr_r[track_lane] = R_W'(t_capture);
  end

  // An even line's symbol is paired when the odd line's same beat arrives,
  // which is exactly Bc cycles later, and must be written within that wait
  // and the queue's bound.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_taken   <= 1'b0;
      t_pending <= 1'b0;
      t_paired  <= 1'b0;
      t_line    <= '0;
      t_beat    <= '0;
      t_lane    <= '0;
      t_buf     <= '0;
      t_age     <= '0;
    end else begin
      t_age <= t_age + 1'b1;
      if (t_capture) begin
        t_taken   <= 1'b1;
        t_pending <= 1'b1;
        t_paired  <= cur_line[0];
        t_line    <= cur_line;
        t_beat    <= cur_beat;
        t_lane    <= track_lane;
        t_buf     <= cur_buf;
        t_age     <= '0;
      end else if (t_pending && !t_paired && wr_valid && cur_beat == t_beat
                   && cur_line == t_line + 1'b1) begin
        t_paired <= 1'b1;
      end else if (port_write && port_wdata != '0) begin
        t_pending <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read stream
  // ===========================================================================

  // A read runs for T = 32*Br*Bc cycles from its start, and the next start
  // comes no earlier, unless an abort cancels it. Beat q of the read is due
  // on rd_r LEAD + q cycles after the start. The read before the current
  // one still has beats due in the first LEAD cycles of the current one.
  logic              r_live;
  logic [ BUF_W-1:0] r_buf;
  logic [BEAT_W-1:0] r_br_m1;
  logic [BEAT_W-1:0] r_bc_m1;
  logic [ AGE_W-1:0] r_age;
  logic [ AGE_W-1:0] r_blocks;
  logic              r_busy;
  logic              p_live;
  logic [ BUF_W-1:0] p_buf;
  logic [BEAT_W-1:0] p_br_m1;
  logic [BEAT_W-1:0] p_bc_m1;
  logic [ AGE_W-1:0] p_age;
  logic [ AGE_W-1:0] p_blocks;

  assign r_blocks = times(times(AGE_W'(LANES), r_br_m1), r_bc_m1);
  assign p_blocks = times(times(AGE_W'(LANES), p_br_m1), p_bc_m1);
  assign r_busy   = r_live && r_age + 1'b1 < r_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_live  <= 1'b0;
      r_buf   <= '0;
      r_br_m1 <= '0;
      r_bc_m1 <= '0;
      r_age   <= '0;
      p_live  <= 1'b0;
      p_buf   <= '0;
      p_br_m1 <= '0;
      p_bc_m1 <= '0;
      p_age   <= '0;
    end else begin
      if (r_age != '1) r_age <= r_age + 1'b1;
      if (p_age != '1) p_age <= p_age + 1'b1;
      if (rd_start) begin
        r_live  <= 1'b1;
        r_buf   <= rd_buf;
        r_br_m1 <= rd_br_m1;
        r_bc_m1 <= rd_bc_m1;
        r_age   <= '0;
        p_live  <= r_live && !rd_cancel;
        p_buf   <= r_buf;
        p_br_m1 <= r_br_m1;
        p_bc_m1 <= r_bc_m1;
        p_age   <= r_age + 1'b1;
      end else if (rd_cancel) begin
        r_live <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         phase;
  logic [SLOT_W-1:0]            tick;
  logic                         push;
  logic                         pop;
  logic [QCOUNT_W-1:0]          count_q;
  logic                         issue;
  logic [ PAIRS-1:0][ADDR_W-1:0] issue_addr;
  logic                         rd_active_q;
  logic [ PAIRS-1:0][ADDR_W-1:0] port_addr;
  logic [ LANES-1:0][WORD_W-1:0] bank_rdata;
  logic                         bank_q;
  logic [ LANES-1:0][   R_W-1:0] rd_r;
  logic                         dut_take;
  logic [ BUF_W-1:0]            dut_buf;
  logic                         dut_odd;
  logic [$clog2(PAIRS * B_MAX)-1:0] dut_pair;
  logic [QPTR_W-1:0]            dut_head;
  logic [QPTR_W-1:0]            dut_tail;
  logic [ BUF_W-1:0]            dut_rd_buf;
  logic [BEAT_W-1:0]            dut_rd_br_m1;
  logic [$clog2(PAIRS * B_MAX)-1:0] dut_rd_last_row;
  logic [$clog2(PAIRS * B_MAX)-1:0] dut_rd_row;
  logic [BEAT_W-1:0]            dut_rd_beat;
  logic [SLOT_W-1:0]            dut_rd_due;

  typedef struct packed {
    logic [BUF_W-1:0]             buffer;
    logic [ADDR_W-1:0]            addr;
    logic [LANE_W-2:0]            rot;
    logic [LANES-1:0][WORD_W-1:0] words;
  } entry_t;

  // the unit's unpacked arrays come out with element 0 in the top bits
  entry_t [0:QUEUE-1]                  dut_queue;
  logic   [0:B_MAX-1][LANES-1:0][R_W-1:0] dut_even_line;

  // elaborated at N_MAX and NB by the proof script
  pz_comb_store u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_first   (wr_first),
      .wr_eol     (wr_eol),
      .wr_beat    (cur_beat),
      .wr_r       (wr_r),
      .wr_take    (wr_take),
      .wr_buf     (wr_buf),
      .rd_start   (rd_start),
      .rd_buf     (rd_buf),
      .rd_br_m1   (rd_br_m1),
      .rd_bc_m1   (rd_bc_m1),
      .rd_cancel  (rd_cancel),
      .rd_r       (rd_r),
      .held       ('0),
      // state exposed by the proof script
      .phase      (phase),
      .tick       (tick),
      .push       (push),
      .pop        (pop),
      .count_q    (count_q),
      .issue      (issue),
      .issue_addr (issue_addr),
      .rd_active_q(rd_active_q),
      .port_en    (port_en),
      .port_we    (port_we),
      .port_addr  (port_addr),
      .port_wdata (port_wdata),
      .bank_rdata (bank_rdata),
      .bank_q     (bank_q),
      .take_q     (dut_take),
      .buf_q      (dut_buf),
      .odd_q      (dut_odd),
      .pair_q     (dut_pair),
      .head_q     (dut_head),
      .tail_q     (dut_tail),
      .rd_buf_q   (dut_rd_buf),
      .rd_br_m1_q (dut_rd_br_m1),
      .rd_last_row_q(dut_rd_last_row),
      .rd_row_q   (dut_rd_row),
      .rd_beat_q  (dut_rd_beat),
      .rd_due_q   (dut_rd_due),
      .queue      (dut_queue),
      .even_line  (dut_even_line)
  );

  // ===========================================================================
  // Write checks
  // ===========================================================================

  // The tracked symbol's word, as the bank map places it.
  logic [LINE_W:0]              t_row;
  logic [ LANES-1:0][WORD_W-1:0] t_words;
  logic [ADDR_W-1:0]            t_addr;
  logic                         write_ok;
  logic                         pending_ok;

  assign t_row  = (LINE_W + 1)'({t_beat, t_lane});
  assign t_addr = map_addr(t_buf, t_row, t_line);

  always_comb begin
    t_words = '0;
    t_words[map_bank(t_row, t_line)][t_line[0]*R_W+:R_W] = R_W'(1);
  end

  // A write carries the tracked word to its bank, half and address, once,
  // after its pair is complete, and every other write carries zeros.
  assign write_ok = !port_write || port_wdata == '0
      || (t_pending && t_paired && port_wdata == t_words && port_addr == {PAIRS{t_addr}});
  assign pending_ok = !t_pending || t_age <= AGE_W'(B_MAX + WRITE_BOUND);

  // Every write and read address lies in its own buffer.
  logic range_ok;

  always_comb begin
    range_ok = 1'b1;
    for (int m = 0; m < PAIRS; m++) range_ok &= !port_en || int'(port_addr[m]) < DEPTH;
  end

  // ===========================================================================
  // Read checks
  // ===========================================================================

  // Reads start on the first even-phase cycle after rd_start, one every two
  // cycles, row pairs in order and the beats of a row pair inner. Bank pair
  // m reads column pair (m - r) mod 16 of beat b in row pair r.
  logic              r_odd;
  logic [AGE_W-1:0]  r_last;
  logic              r_active;
  logic              issue_due;
  logic [AGE_W-1:0]  r_row_pair;
  logic [BEAT_W-1:0] r_beat;
  logic              issue_ok;
  logic [PAIRS-1:0][ADDR_W-1:0] expect_addr;

  assign r_last    = AGE_W'(r_odd) + r_blocks - 2'd2;
  assign r_active  = r_live && r_age <= r_last;
  assign issue_due = r_active && r_age >= AGE_W'(r_odd) && r_age[0] == r_odd;

  // slot of the current row pair's even row, beat 0, on the slot counter
  logic [SLOT_W-1:0] r_due;

  function automatic logic [SLOT_W-1:0] slot_step(input logic [SLOT_W-1:0] slot,
                                                  input int              step);
    int value;
    value = int'(slot) + step;
    return SLOT_W'(value >= SLOTS ? value - SLOTS : value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_odd      <= 1'b0;
      r_row_pair <= '0;
      r_beat     <= '0;
      r_due      <= '0;
    end else if (rd_start) begin
      r_odd      <= !phase;
      r_row_pair <= '0;
      r_beat     <= '0;
      r_due      <= slot_step(tick, LEAD % SLOTS);
    end else if (issue_due) begin
      r_beat     <= r_beat == r_br_m1 ? '0 : r_beat + 1'b1;
      r_row_pair <= r_beat == r_br_m1 ? r_row_pair + 1'b1 : r_row_pair;
      if (r_beat == r_br_m1) begin
        r_due <= slot_step(r_due, (2 * (int'(r_br_m1) + 1)) % SLOTS);
      end
    end
  end

  always_comb begin
    for (int m = 0; m < PAIRS; m++) begin
      logic [LINE_W:0] column;
      column = (LINE_W + 1)'({r_beat, LANE_W'(2 * ((m - int'(r_row_pair)) & (PAIRS - 1)))});
      expect_addr[m] = map_addr(r_buf, (LINE_W + 1)'(2 * r_row_pair), column);
    end
  end

  assign issue_ok = issue == issue_due && rd_active_q == r_active
      && (!issue || issue_addr == expect_addr);

  // ===========================================================================
  // Read data
  // ===========================================================================

  // One word of the store, the one that holds symbol (word_row, word_pos)
  // of buffer word_buf, returns word_value in that symbol's half and zero in
  // the other, and every other word reads zero.
  logic                         last_read;
  logic [ PAIRS-1:0][ADDR_W-1:0] last_addr;
  logic [LANE_W-1:0]            word_bank;
  logic [ADDR_W-1:0]            word_addr;
  logic                         rdata_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read <= 1'b0;
      last_addr <= '0;
    end else begin
      last_read <= port_en && !port_we;
      last_addr <= port_addr;
    end
  end

  assign word_bank = map_bank(word_row, word_pos);
  assign word_addr = map_addr(word_buf, word_row, word_pos);

  always_comb begin
    rdata_ok = 1'b1;
    if (bank_q) begin
      for (int bank = 0; bank < LANES; bank++) begin
        if (last_read && bank == int'(word_bank) && last_addr[bank/2] == word_addr) begin
          rdata_ok &= bank_rdata[bank] == (word_pos[0] ? {word_value, R_W'(0)}
                                                        : {R_W'(0), word_value});
        end else begin
          rdata_ok &= bank_rdata[bank] == '0;
        end
      end
    end
  end

  // Beat q of a live read is on rd_r at start + LEAD + q, and holds the
  // tracked symbol in its lane if the beat is that symbol's, and zero
  // everywhere else.
  function automatic logic beat_ok(input logic live, input logic [BUF_W-1:0] buffer,
                                   input logic [BEAT_W-1:0] br_m1,
                                   input logic [BEAT_W-1:0] bc_m1, input logic [AGE_W-1:0] age,
                                   input logic [AGE_W-1:0] blocks,
                                   input logic [LANES-1:0][R_W-1:0] data);
    logic [AGE_W-1:0] beat;
    logic [AGE_W-1:0] word_beat;
    logic             holds;
    logic [LANES-1:0][R_W-1:0] wanted;
    if (!live || age < AGE_W'(LEAD - 1) || age - AGE_W'(LEAD - 1) >= blocks) return 1'b1;
    beat      = age - AGE_W'(LEAD - 1);
    word_beat = times(AGE_W'(word_row), br_m1) + AGE_W'(word_pos >> LANE_W);
    holds     = buffer == word_buf && word_row < (LINE_W + 1)'({bc_m1, 5'h1f}) + 1'b1
        && word_pos < (LINE_W + 1)'({br_m1, 5'h1f}) + 1'b1 && beat == word_beat;
    wanted = '0;
    if (holds) wanted[LANE_W'(word_pos)] = word_value;
    return data == wanted;
  endfunction

  logic read_ok;

  assign read_ok = beat_ok(r_live, r_buf, r_br_m1, r_bc_m1, r_age, r_blocks, rd_r)
      && beat_ok(p_live, p_buf, p_br_m1, p_bc_m1, p_age, p_blocks, rd_r);

  // ===========================================================================
  // Proof
  // ===========================================================================

  logic init = 1'b1;
  logic [ BUF_W-1:0] word_buf_last;
  logic [LINE_W:0]   word_row_last;
  logic [LINE_W:0]   word_pos_last;
  logic [ R_W-1:0]   word_value_last;

  always_ff @(posedge clk) begin
    init            <= 1'b0;
    word_buf_last   <= word_buf;
    word_row_last   <= word_row;
    word_pos_last   <= word_pos;
    word_value_last <= word_value;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(wr_valid || rd_start || rd_cancel));
    assume (init || (word_buf == word_buf_last && word_row == word_row_last
                     && word_pos == word_pos_last && word_value == word_value_last));
    assume (int'(word_buf) < NB && int'(word_row) < LANES * B_MAX
            && int'(word_pos) < LANES * B_MAX);

    // The two sides never share a cycle on the banks (f_one_access), and
    // neither side's timing reads the other's state, so each task drives one.
    assume (WRITES || !wr_valid);
    assume (READS || !(rd_start || rd_cancel));

    // write stream
    assume (!wr_first || (wr_valid && !w_open));
    assume (!w_open || (wr_valid && !wr_first));
    assume (!wr_valid || w_open || wr_first);
    assume (!wr_first || (int'(wr_bc_m1) < B_MAX && int'(wr_br_m1) < B_MAX
                          && int'(wr_buf) < NB));

    // read stream
    assume (!rd_start || ((!r_busy || rd_cancel) && int'(rd_br_m1) < B_MAX
                          && int'(rd_bc_m1) < B_MAX && int'(rd_buf) < NB));

    // bank contents
    assume (rdata_ok);
  end

  f_one_access :
  assert property (@(posedge clk) !rst_n || !(pop && issue));

  f_write_phase :
  assert property (@(posedge clk) !rst_n || !port_write || !phase);

  f_read_phase :
  assert property (@(posedge clk) !rst_n || !(port_en && !port_we) || phase);

  f_queue_bound :
  assert property (@(posedge clk) !rst_n || !(push && !pop && count_q == QCOUNT_W'(QUEUE)));

  f_write_map :
  assert property (@(posedge clk) !rst_n || write_ok);

  f_write_bound :
  assert property (@(posedge clk) !rst_n || pending_ok);

  f_addr_range :
  assert property (@(posedge clk) !rst_n || range_ok);

  f_read_map :
  assert property (@(posedge clk) !rst_n || issue_ok);

  f_read_data :
  assert property (@(posedge clk) !rst_n || !DATA || read_ok);

  f_phase :
  assert property (@(posedge clk) !rst_n || (phase == tick[0] && int'(tick) < SLOTS));

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  logic write_state_ok;
  logic read_state_ok;

  // Queue occupancy bound. An odd line pushes every cycle and the queue pops
  // every other cycle, so the count is bounded by the pushes still due in
  // the current odd line, or by the pops left in the even line before it.
  int queue_limit;

  always_comb begin
    if (!w_open) begin
      queue_limit = HALF_LINE + int'(phase);
    end else if (!w_line[0]) begin
      queue_limit = HALF_LINE + int'(phase) - ((int'(w_beat) + int'(phase)) >>> 1);
    end else begin
      queue_limit = HALF_LINE - ((int'(w_bc_m1) - int'(w_beat) + 1 - int'(phase)) >>> 1);
    end
  end

  assign write_state_ok = (WRITES || (!w_open && !t_pending && count_q == '0))
      && (!t_pending || t_taken)
      && int'(count_q) <= queue_limit && int'(dut_head) < QUEUE
      && dut_tail == QPTR_W'(dut_head + count_q)
      && (!w_open || (dut_take == w_take && dut_buf == w_buf && dut_odd == w_line[0]
                      && int'(dut_pair) == int'(w_line >> 1) && int'(w_bc_m1) < B_MAX
                      && int'(w_br_m1) < B_MAX && w_beat <= w_bc_m1
                      && w_line <= (LINE_W + 1)'({w_br_m1, 5'h1f})))
      && (!t_pending || t_paired || (w_open && w_take && t_buf == w_buf && !t_line[0]
          && t_beat <= w_bc_m1
          && ((w_line == t_line && w_beat > t_beat)
              || (w_line == t_line + 1'b1 && w_beat <= t_beat))
          && int'(t_age) + int'(t_beat) + 1
             == (w_line == t_line ? 0 : int'(w_bc_m1) + 1) + int'(w_beat)));

  assign read_state_ok = (READS || (!r_live && !p_live && !rd_active_q)) && (!r_active
      || (dut_rd_buf == r_buf && dut_rd_br_m1 == r_br_m1 && int'(r_br_m1) < B_MAX
          && int'(r_bc_m1) < B_MAX && int'(dut_rd_last_row) == PAIRS * (int'(r_bc_m1) + 1) - 1
          && int'(dut_rd_row) == int'(r_row_pair) && dut_rd_beat == r_beat
          && dut_rd_due == r_due && int'(r_due) < SLOTS
          && phase == (r_odd ^ r_age[0]) && r_beat <= r_br_m1
          && times(AGE_W'(r_row_pair), r_br_m1) + AGE_W'(r_beat)
             == (r_age < AGE_W'(r_odd) ? '0 : (r_age - AGE_W'(r_odd) + 1'b1) >> 1)
          && int'(r_due) == (int'(tick) + SLOTS * (LANES * B_MAX * B_MAX + 2) - int'(r_age) - 1
                             + LEAD + 2 * int'(r_row_pair) * (int'(r_br_m1) + 1)) % SLOTS));

  // Live queue entries and the even line beats that an odd line will still
  // pair with are zero, except where the tracked symbol sits.
  logic write_data_ok;

  // a queue entry holds its words by lane, before the rotation onto banks
  logic [LANES-1:0][WORD_W-1:0] q_words;

  always_comb begin
    q_words = '0;
    q_words[t_lane][t_line[0]*R_W+:R_W] = R_W'(1);
  end

  always_comb begin
    logic              found;
    logic [QPTR_W-1:0] index;
    write_data_ok = 1'b1;
    found         = 1'b0;
    for (int i = 0; i < QUEUE; i++) begin
      index = dut_head + QPTR_W'(i);
      if (i < int'(count_q)) begin
        if (t_pending && t_paired && !found && dut_queue[index].words == q_words
            && dut_queue[index].addr == t_addr
            && dut_queue[index].rot == (LANE_W - 1)'(t_line >> 1)) begin
          // one pop every two cycles keeps it within the write bound
          found = 1'b1;
          write_data_ok &= int'(t_age) + 2 * i <= B_MAX + 2 * QUEUE_BOUND;
        end else begin
          write_data_ok &= dut_queue[index].words == '0;
        end
      end
    end
    write_data_ok &= !(t_pending && t_paired) || found
        || (port_write && port_wdata == t_words && port_addr == {PAIRS{t_addr}});
    for (int b = 0; b < B_MAX; b++) begin
      if (w_open && b <= int'(w_bc_m1) && (w_line[0] ? b >= int'(w_beat) : b < int'(w_beat))) begin
        for (int lane = 0; lane < LANES; lane++) begin
          write_data_ok &= dut_even_line[b][lane]
              == R_W'(t_pending && !t_paired && int'(t_beat) == b && int'(t_lane) == lane);
        end
      end
    end
  end

  f_write_state :
  assert property (@(posedge clk) !rst_n || write_state_ok);

  f_write_data :
  assert property (@(posedge clk) !rst_n || write_data_ok);

  f_read_state :
  assert property (@(posedge clk) !rst_n || read_state_ok);

endmodule
