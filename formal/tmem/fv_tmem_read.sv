// =============================================================================
// fv_tmem_read.sv : transpose read addresses, bank map, timing and data
// =============================================================================

module fv_tmem_read
  import pz_pkg::*;
#(
    parameter int B_MAX  = 4,
    parameter int DEPTH  = 576,
    parameter int RD_LAT = LINK_TP_RD_LAT
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,
    input logic              rd_start,
    input logic [TIME_W-1:0] rd_w0,
    input logic [BEAT_W-1:0] rd_bw_m1,
    input logic [BEAT_W-1:0] rd_rb_m1,
    input logic [ LANES-1:0][1:0] bank_rdata,
    input logic              track,
    input logic              track_odd,
    input logic [LANE_W-1:0] track_lane,
    input logic [LANE_W-2:0] probe_pair
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PAIRS = LANES / 2;
  localparam int DUE_W = $clog2(RD_LAT + B_MAX);
  localparam int SUM_W = ADDR_W + 1;
  localparam int MULT_W = $clog2((PAIRS - 1) * B_MAX + 1);
  localparam int LEAD = B_MAX + 2;
  localparam int AGE_W = $clog2(2 * DEPTH + 4 * LANES * B_MAX * B_MAX) + 1;

  // ===========================================================================
  // Write slot address
  // ===========================================================================

  // Same stepping as the transpose memory, which drives the generator with it.
  // In an even cycle it holds the address that cycle's write slot uses.
  logic [ADDR_W-1:0] slot_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_addr <= '0;
    end else if (!now[0]) begin
      slot_addr <= slot_addr == ADDR_W'(DEPTH - 1) ? '0 : slot_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         issue;
  logic [PAIRS-1:0][ADDR_W-1:0] issue_addr;
  logic [LANE_W-1:0]            issue_rot;
  logic [BEAT_W-1:0]            issue_beat;
  logic                         issue_eol;
  logic [ DUE_W-1:0]            issue_due_even;
  logic [ DUE_W-1:0]            issue_due_odd;

  logic                         dut_active;
  logic [LINE_W-1:0]            dut_x;
  logic [BEAT_W-1:0]            dut_beat;
  logic [BEAT_W-1:0]            dut_bw_m1;
  logic [BEAT_W-1:0]            dut_rb_m1;
  logic [ADDR_W-1:0]            dut_base;
  logic [ SUM_W-1:0]            dut_row_addr;
  logic [PAIRS-1:0][MULT_W-1:0] dut_pair_off;
  logic [ DUE_W-1:0]            dut_lead;

  pz_tmem_rdgen u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .slot_addr     (slot_addr),
      .rd_start      (rd_start),
      .rd_w0         (rd_w0),
      .rd_bw_m1      (rd_bw_m1),
      .rd_rb_m1      (rd_rb_m1),
      .issue         (issue),
      .issue_addr    (issue_addr),
      .issue_rot     (issue_rot),
      .issue_beat    (issue_beat),
      .issue_eol     (issue_eol),
      .issue_due_even(issue_due_even),
      .issue_due_odd (issue_due_odd),
      // generator state exposed by the proof script
      .active        (dut_active),
      .x             (dut_x),
      .beat          (dut_beat),
      .bw_m1         (dut_bw_m1),
      .rb_m1         (dut_rb_m1),
      .base          (dut_base),
      .row_addr      (dut_row_addr),
      .pair_off      (dut_pair_off),
      .lead          (dut_lead)
  );

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // product with a factor of 1 to B_MAX, as a sum of constant products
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
  // Read window
  // ===========================================================================

  // The delay d from the block's first write beat to its read start must put
  // every access after the write of its words and before their overwrite.
  // The bounds are formed at AGE_W bits, where the block time and margin fit.
  function automatic logic [AGE_W-1:0] window_low(input logic [BEAT_W-1:0] bw,
                                                  input logic [BEAT_W-1:0] rb);
    return times(times(AGE_W'(LANES), bw), rb) - (AGE_W'(bw) << 1) - (AGE_W'(rb) << 1)
         + AGE_W'(B_MAX);
  endfunction

  function automatic logic [AGE_W-1:0] window_high(input logic [BEAT_W-1:0] bw,
                                                   input logic [BEAT_W-1:0] rb);
    return AGE_W'(2 * DEPTH + B_MAX + 1) + (AGE_W'(bw) << 1) + (AGE_W'(rb) << 1)
         - times(times(AGE_W'(LANES), bw), rb);
  endfunction

  logic [TIME_W-1:0] start_age;
  logic              start_in_window;

  assign start_age       = now - rd_w0;
  assign start_in_window = start_age < TIME_W'(2 * DEPTH)
                        && AGE_W'(start_age) >= window_low(rd_bw_m1, rd_rb_m1)
                        && AGE_W'(start_age) < window_high(rd_bw_m1, rd_rb_m1);

  // ===========================================================================
  // Reference read sequence
  // ===========================================================================

  // Accesses come on even cycles. Access (x, b') reads lines x and x+1 at
  // beat b', and the lines x step by two after Br' beats.
  logic              active;
  logic [LINE_W-1:0] x;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] bw_m1;
  logic [BEAT_W-1:0] rb_m1;
  logic [ AGE_W-1:0] age;
  logic [ AGE_W-1:0] since;
  logic              w0_odd;
  logic [       1:0] first_gap;

  logic              beat_end;
  logic              block_end;
  logic              access;

  assign access    = active && !now[0];
  assign beat_end  = beat == rb_m1;
  assign block_end = beat_end && x == {bw_m1, 5'h1e};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      x         <= '0;
      beat      <= '0;
      bw_m1     <= '0;
      rb_m1     <= '0;
      age       <= '0;
      since     <= '0;
      w0_odd    <= 1'b0;
      first_gap <= '0;
    end else begin
      age   <= age + 1'b1;
      since <= since == '1 ? since : since + 1'b1;
      if (rd_start) begin
        active    <= 1'b1;
        x         <= '0;
        beat      <= '0;
        bw_m1     <= rd_bw_m1;
        rb_m1     <= rd_rb_m1;
        age       <= AGE_W'(start_age) + 1'b1;
        since     <= AGE_W'(1);
        w0_odd    <= rd_w0[0];
        first_gap <= now[0] ? 2'd1 : 2'd2;
      end else if (access) begin
        if (beat_end) begin
          active <= !block_end;
          x      <= x + LINE_W'(2);
          beat   <= '0;
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected address of every bank pair
  // ---------------------------------------------------------------------------

  // Bank pair h holds word (p, x) with p = 16b' + ((h - x/2) mod 16), which
  // is pair-beat k = p*Bw + x/32 of the block. That pair-beat is written at
  // the first even cycle c_k at or after w0 + 2k + B_MAX + 2, at the address
  // the slot counter held then, which is (t - c_k)/2 steps behind now.
  function automatic logic [ADDR_W-1:0] back_from(input logic [ADDR_W-1:0] slot,
                                                  input logic [AGE_W-1:0] steps);
    logic [AGE_W-1:0] addr;
    addr = AGE_W'(slot) + AGE_W'(2 * DEPTH) - steps;
    addr = addr >= AGE_W'(DEPTH) ? addr - AGE_W'(DEPTH) : addr;
    addr = addr >= AGE_W'(DEPTH) ? addr - AGE_W'(DEPTH) : addr;
    return ADDR_W'(addr);
  endfunction

  // cycles from the slot of pair-beat k to the slot in this even cycle
  function automatic logic [AGE_W-1:0] slot_age(input logic [AGE_W-1:0] cycle_age,
                                                input logic [AGE_W-1:0] k);
    return cycle_age - AGE_W'(LEAD) - AGE_W'(w0_odd ^ LEAD[0]) - (k << 1);
  endfunction

  logic [AGE_W-1:0] even_age;
  logic             addr_match;
  logic             in_capacity;

  assign even_age = age + AGE_W'(now[0]);

  // One bank pair, free in every cycle, is checked, so every pair is.
  always_comb begin
    logic [LANE_W-2:0] low;
    logic [AGE_W-1:0]  pair;
    logic [AGE_W-1:0]  k;
    logic [AGE_W-1:0]  behind;
    low         = probe_pair - x[LANE_W-1:1];
    pair        = AGE_W'({beat, low});
    k           = times(pair, bw_m1) + AGE_W'(x >> LANE_W);
    behind      = slot_age(even_age, k);
    // written before this read, and read before its slot comes round again
    in_capacity = !behind[AGE_W-1] && behind < AGE_W'(2 * DEPTH - 1);
    addr_match  = issue_addr[probe_pair] == back_from(slot_addr, behind >> 1);
  end

  // ---------------------------------------------------------------------------
  // Expected framing and due cycles
  // ---------------------------------------------------------------------------

  // Read beat q' leaves RD_LAT + q' cycles after the start, and the data of an
  // access is two cycles old when the reorder buffer stores it.
  logic [AGE_W-1:0] even_beat;
  logic [AGE_W-1:0] odd_beat;
  logic             framed;

  assign even_beat = times(AGE_W'(x), rb_m1) + AGE_W'(beat);
  assign odd_beat  = even_beat + AGE_W'(rb_m1) + 1'b1;
  assign framed    = issue_rot == x[LANE_W-1:0] && issue_beat == beat && issue_eol == beat_end
                  && AGE_W'(issue_due_even) == AGE_W'(RD_LAT) + even_beat - since - AGE_W'(2)
                  && AGE_W'(issue_due_odd) == AGE_W'(RD_LAT) + odd_beat - since - AGE_W'(2);

  // ---------------------------------------------------------------------------
  // Generator state
  // ---------------------------------------------------------------------------

  // These tie the generator's incremental sums to the reference, so that
  // induction needs no more than a few steps.
  logic [AGE_W-1:0] accesses;
  logic             state_match;

  assign accesses = times(AGE_W'(x >> 1), rb_m1) + AGE_W'(beat);

  logic state_framing;
  logic state_sums;
  logic state_timing;
  logic state_window;

  always_comb begin
    logic [LANE_W-2:0] low;
    state_framing = dut_x == x && dut_beat == beat && dut_bw_m1 == bw_m1 && dut_rb_m1 == rb_m1
                 && int'(bw_m1) < B_MAX && int'(rb_m1) < B_MAX && !x[0] && beat <= rb_m1
                 && x <= {bw_m1, 5'h1e};

    state_sums = dut_base == back_from(slot_addr, slot_age(even_age, '0) >> 1);
    state_sums &= AGE_W'(dut_row_addr) == AGE_W'(dut_base) + AGE_W'(x >> LANE_W)
                + ((times(AGE_W'(beat), bw_m1)) << 4);
    for (int h = 0; h < PAIRS; h++) begin
      low = (LANE_W - 1)'(h) - x[LANE_W-1:1];
      state_sums &= AGE_W'(dut_pair_off[h]) == times(AGE_W'(low), bw_m1);
    end

    state_timing = (first_gap == 2'd1 || first_gap == 2'd2)
                && since + AGE_W'(now[0]) == AGE_W'(first_gap) + (accesses << 1)
                && AGE_W'(dut_lead) == AGE_W'(RD_LAT - 2) - AGE_W'(first_gap);

    state_window = age - since >= window_low(bw_m1, rb_m1) && age - since < window_high(bw_m1, rb_m1);

    state_match = dut_active == active
               && (!active || (state_framing && state_sums && state_timing && state_window));
  end

`ifdef READ_DATA

  // ===========================================================================
  // Read data path
  // ===========================================================================

  logic                  rd_valid;
  logic                  rd_sol;
  logic                  rd_eol;
  logic [BEAT_W-1:0]     rd_beat;
  logic [LANES-1:0][0:0] rd_data;

  pz_tmem_reorder u_reorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .issue_rot     (issue_rot),
      .issue_beat    (issue_beat),
      .issue_eol     (issue_eol),
      .issue_due_even(issue_due_even),
      .issue_due_odd (issue_due_odd),
      .bank_rdata    (bank_rdata),
      .rd_valid      (rd_valid),
      .rd_sol        (rd_sol),
      .rd_eol        (rd_eol),
      .rd_beat       (rd_beat),
      .rd_data       (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Output windows
  // ---------------------------------------------------------------------------

  // A block gives one read beat in every cycle from RD_LAT to RD_LAT + T - 1
  // after its start. Starts are at least T apart, so the window of the block
  // before can still be open at a start, and no earlier one.
  logic             block_valid;
  logic [AGE_W-1:0] block_beats;
  logic             prev_valid;
  logic [AGE_W-1:0] prev_since;
  logic [AGE_W-1:0] prev_beats;
  logic             beat_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid <= 1'b0;
      block_beats <= '0;
      prev_valid  <= 1'b0;
      prev_since  <= '0;
      prev_beats  <= '0;
    end else if (rd_start) begin
      block_valid <= 1'b1;
      block_beats <= times(times(AGE_W'(LANES), rd_bw_m1), rd_rb_m1);
      prev_valid  <= block_valid;
      prev_since  <= since == '1 ? since : since + 1'b1;
      prev_beats  <= block_beats;
    end else begin
      prev_since <= prev_since == '1 ? prev_since : prev_since + 1'b1;
    end
  end

  assign beat_due = (block_valid && since >= AGE_W'(RD_LAT) && since - AGE_W'(RD_LAT) < block_beats)
                 || (prev_valid && prev_since - AGE_W'(RD_LAT) < prev_beats);

  // ---------------------------------------------------------------------------
  // Tracked symbol
  // ---------------------------------------------------------------------------

  // At a free access one lane of the even or odd line is tracked. Its symbol
  // is half (i mod 2) of bank (x + odd + 2*floor(i/2)) mod 32 two cycles
  // later, and it must leave as lane i of read beat (x + odd)*Br' + b'.
  logic              tracked;
  logic              fetched;
  logic [AGE_W-1:0]  t_wait;
  logic [LANE_W-1:0] t_lane;
  logic [LANE_W-1:0] t_bank;
  logic [BEAT_W-1:0] t_beat;
  logic              t_eol;
  logic              t_value;
  logic [       1:0] t_fetch;
  logic [AGE_W-1:0]  t_beat_index;

  assign t_beat_index = times(AGE_W'(x) + AGE_W'(track_odd), rb_m1) + AGE_W'(beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      fetched <= 1'b0;
      t_wait  <= '0;
      t_lane  <= '0;
      t_bank  <= '0;
      t_beat  <= '0;
      t_eol   <= 1'b0;
      t_value <= 1'b0;
      t_fetch <= '0;
    end else begin
      if (access && track && !tracked) begin
        tracked <= 1'b1;
        fetched <= 1'b0;
        t_wait  <= AGE_W'(RD_LAT) + t_beat_index - since - 1'b1;
        t_lane  <= track_lane;
        t_bank  <= x[LANE_W-1:0] + LANE_W'(track_odd) + {track_lane[LANE_W-1:1], 1'b0};
        t_beat  <= beat;
        t_eol   <= beat_end;
        t_fetch <= 2'd1;
      end else if (tracked) begin
        t_wait <= t_wait - 1'b1;
        if (t_wait == '0) begin
          tracked <= 1'b0;
        end
        if (t_fetch != '0) begin
          t_fetch <= t_fetch - 1'b1;
        end
        if (t_fetch == 2'd0 && !fetched) begin
          fetched <= 1'b1;
          t_value <= bank_rdata[t_bank][t_lane[0]];
        end
      end
    end
  end

  logic at_output;
  logic output_match;

  assign at_output    = tracked && t_wait == '0;
  assign output_match = rd_valid && rd_beat == t_beat && rd_sol == (t_beat == '0) && rd_eol == t_eol
                     && rd_data[t_lane] == t_value;

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------

  logic window_match;

  assign window_match = (block_valid || !active)
                     && (!block_valid || active || since >= block_beats)
                     && (!prev_valid || (prev_since >= prev_beats
                                         && prev_beats <= AGE_W'(LANES * B_MAX * B_MAX)))
                     && (!block_valid || (block_beats == times(times(AGE_W'(LANES), bw_m1), rb_m1)
                                          && int'(bw_m1) < B_MAX && int'(rb_m1) < B_MAX))
                     && (!tracked || t_wait <= AGE_W'(RD_LAT + B_MAX));

`endif

  // ===========================================================================
  // Proof
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  logic [TIME_W-1:0] now_last;

  always_ff @(posedge clk) begin
    now_last <= now;
  end

  p_now_steps :
  assume property (@(posedge clk) init || now == now_last + 1'b1);

  p_start_after_last :
  assume property (@(posedge clk) !rd_start || !active || (access && block_end));

  p_start_window :
  assume property (@(posedge clk) !rd_start || start_in_window);

  p_start_shape :
  assume property (@(posedge clk) !rd_start || (int'(rd_bw_m1) < B_MAX && int'(rd_rb_m1) < B_MAX));

  f_issue_on_time :
  assert property (@(posedge clk) !rst_n || issue == access);

  f_framed :
  assert property (@(posedge clk) !rst_n || !issue || framed);

  f_bank_map :
  assert property (@(posedge clk) !rst_n || !issue || addr_match);

  f_capacity :
  assert property (@(posedge clk) !rst_n || !issue || in_capacity);

  f_state :
  assert property (@(posedge clk) !rst_n || state_match);

  f_slot_range :
  assert property (@(posedge clk) int'(slot_addr) < DEPTH);

`ifdef READ_DATA

  p_start_spacing :
  assume property (@(posedge clk) !rd_start || !block_valid || since >= block_beats);

  f_read_beats :
  assert property (@(posedge clk) !rst_n || rd_valid == beat_due);

  f_read_data :
  assert property (@(posedge clk) !rst_n || !at_output || output_match);

  f_window :
  assert property (@(posedge clk) !rst_n || window_match);

`endif

  c_last_access :
  cover property (@(posedge clk) rst_n && issue && block_end && bw_m1 == BEAT_W'(B_MAX - 1)
                  && rb_m1 == BEAT_W'(B_MAX - 1));

endmodule
