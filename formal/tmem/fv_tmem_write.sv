// =============================================================================
// fv_tmem_write.sv : transpose write staging, bank map and slot times
// =============================================================================

module fv_tmem_write
  import pz_pkg::*;
#(
    parameter int B_MAX = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,
    input logic              wr_valid,
    input logic              wr_sob,
    input logic [BEAT_W-1:0] wr_bw_m1,
    input logic [BEAT_W-1:0] wr_rb_m1,
    input logic [ SEQ_W-1:0] wr_seq,
    input logic              abort_valid,
    input logic [ SEQ_W-1:0] abort_seq,
    input logic              track,
    input logic [LANE_W-1:0] track_lane
);

  localparam int ENTRIES = B_MAX / 2 + 1;
  localparam int PTR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int TARGET_W = $clog2(B_MAX) + 4;
  localparam int LEAD = B_MAX + 2;
  localparam int AGE_W = $clog2(LANES * B_MAX * B_MAX) + 2;

  typedef struct packed {
    logic [TARGET_W-1:0]   target;
    logic [LANES-1:0][1:0] words;
  } entry_t;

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
  // Block framing
  // ===========================================================================

  // A block's beats come back to back. A gap aborts the block, after which
  // only a start-of-block may follow, and a start-of-block may cut a block at
  // any beat. An abort that names the open block ends it after the beat of
  // its cycle. Once a block has ended by its last beat or by such an abort,
  // stray beats without a start-of-block may come, and must be dropped.
  logic              open;
  logic [ SEQ_W-1:0] open_seq;
  logic              closed;
  logic [BEAT_W-1:0] bw_m1;
  logic [BEAT_W-1:0] rb_m1;
  logic [BEAT_W-1:0] beat;
  logic [LINE_W-1:0] line;
  logic              w0_odd;

  logic [BEAT_W-1:0] cur_beat;
  logic [LINE_W-1:0] cur_line;
  logic [BEAT_W-1:0] cur_bw_m1;
  logic [BEAT_W-1:0] cur_rb_m1;
  logic              line_end;
  logic              block_end;
  logic              accept;
  logic              hit;
  logic              stray;

  assign accept    = wr_valid && (wr_sob || open);
  assign hit       = abort_valid && abort_seq == (wr_sob ? wr_seq : open_seq);
  assign stray     = wr_valid && !wr_sob && !open;
  assign cur_beat  = wr_sob ? '0 : beat;
  assign cur_line  = wr_sob ? '0 : line;
  assign cur_bw_m1 = wr_sob ? wr_bw_m1 : bw_m1;
  assign cur_rb_m1 = wr_sob ? wr_rb_m1 : rb_m1;
  assign line_end  = cur_beat == cur_bw_m1;
  assign block_end = line_end && cur_line == {cur_rb_m1, 5'h1f};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_seq <= '0;
      closed   <= 1'b1;
      bw_m1    <= '0;
      rb_m1    <= '0;
      beat     <= '0;
      line     <= '0;
      w0_odd   <= 1'b0;
    end else begin
      open <= accept && !block_end && !hit;
      if (accept) begin
        closed <= block_end || hit;
      end else if (open) begin
        closed <= hit;
      end
      if (accept && wr_sob) begin
        open_seq <= wr_seq;
      end
      if (accept) begin
        bw_m1 <= cur_bw_m1;
        rb_m1 <= cur_rb_m1;
        beat  <= line_end ? '0 : cur_beat + 1'b1;
        line  <= line_end ? cur_line + 1'b1 : cur_line;
      end
      if (wr_sob) begin
        w0_odd <= now[0];
      end
    end
  end

  // ===========================================================================
  // Tracked symbol
  // ===========================================================================

  // One symbol of the stream, chosen freely by track and track_lane, is one
  // and every other symbol is zero. Its pair-beat k = p*Bw + b must be
  // written in the first even cycle at or after w0 + 2k + B_MAX + 2, in bank
  // (x + 2p) mod 32 and the half of its line, and no slot may carry it at any
  // other time or place. A symbol of an even line whose block ends before the
  // odd line's beat b arrives is never paired, and must never be written.
  logic                          tracked;
  logic                          taken;
  logic                          paired;
  logic [LINE_W-1:0]             t_line;
  logic [BEAT_W-1:0]             t_beat;
  logic [LANE_W-1:0]             t_lane;
  logic [BEAT_W-1:0]             t_bw_m1;
  logic [ AGE_W-1:0]             t_age;
  logic [ AGE_W-1:0]             t_due;
  logic                          capture;
  logic [ LANES-1:0]             wr_data;
  logic [ AGE_W-1:0]             partner_age;

  assign capture     = accept && track && !tracked && !taken;
  assign partner_age = times(AGE_W'(t_line + 1'b1), t_bw_m1) + AGE_W'(t_beat);

  // stray beats carry ones, so any of them that is staged shows in a slot
  always_comb begin
    wr_data = '0;
    wr_data[track_lane] = capture;
    if (stray) wr_data = '1;
  end

  // cycles from w0 to the slot of pair-beat k, which is even in absolute time
  function automatic logic [AGE_W-1:0] slot_due(input logic [LINE_W-1:0] line_index,
                                                 input logic [BEAT_W-1:0] beat_index,
                                                 input logic [BEAT_W-1:0] bw_m1_now,
                                                 input logic          start_odd);
    logic [AGE_W-1:0] k;
    k = times(AGE_W'(line_index >> 1), bw_m1_now) + AGE_W'(beat_index);
    return (k << 1) + AGE_W'(LEAD) + AGE_W'(start_odd ^ LEAD[0]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      taken   <= 1'b0;
      paired  <= 1'b0;
      t_line  <= '0;
      t_beat  <= '0;
      t_lane  <= '0;
      t_bw_m1 <= '0;
      t_age   <= '0;
      t_due   <= '0;
    end else begin
      t_age <= t_age + 1'b1;
      if (capture) begin
        tracked <= 1'b1;
        taken   <= 1'b1;
        paired  <= cur_line[0];
        t_line  <= cur_line;
        t_beat  <= cur_beat;
        t_lane  <= track_lane;
        t_bw_m1 <= cur_bw_m1;
        t_age   <= times(AGE_W'(cur_line), cur_bw_m1) + AGE_W'(cur_beat) + 1'b1;
        t_due   <= slot_due(cur_line, cur_beat, cur_bw_m1, wr_sob ? now[0] : w0_odd);
      end else if (tracked && !paired) begin
        // the odd line's beat comes exactly Bw cycles later, or never
        if (accept && wr_sob) begin
          tracked <= 1'b0;
        end else if (t_age == partner_age) begin
          paired  <= accept;
          tracked <= accept;
        end
      end else if (tracked && t_age == t_due) begin
        tracked <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                        slot_write;
  logic [LANES-1:0][1:0]       slot_words;

  logic [ COUNT_W-1:0]         dut_count;
  logic [   PTR_W-1:0]         dut_head;
  logic [   PTR_W-1:0]         dut_tail;
  entry_t [ENTRIES-1:0]        dut_entry;
  logic                        dut_active;
  logic [   SEQ_W-1:0]         dut_seq;
  logic [  BEAT_W-1:0]         dut_bw_m1;
  logic [  BEAT_W-1:0]         dut_rb_m1;
  logic [  BEAT_W-1:0]         dut_beat;
  logic [  LINE_W-1:0]         dut_line;
  logic [TARGET_W-1:0]         dut_target;
  logic [B_MAX-1:0][LANES-1:0] dut_even_line;

  pz_tmem_wstage u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   (wr_bw_m1),
      .wr_rb_m1   (wr_rb_m1),
      .wr_seq     (wr_seq),
      .wr_data    (wr_data),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .slot_write (slot_write),
      .slot_words (slot_words),
      // staging state exposed by the proof script
      .count      (dut_count),
      .head       (dut_head),
      .tail       (dut_tail),
      .entry      (dut_entry),
      .active     (dut_active),
      .seq        (dut_seq),
      .bw_m1      (dut_bw_m1),
      .rb_m1      (dut_rb_m1),
      .beat       (dut_beat),
      .line       (dut_line),
      .target     (dut_target),
      .even_line  (dut_even_line)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The slot of the next cycle, and where the tracked symbol must sit in it.
  // Position x = 32b + j, so bank (x + 2p) mod 32 does not depend on b.
  logic                  at_due;
  logic [    LANE_W-1:0] t_bank;
  logic [LANES-1:0][1:0] t_words;
  logic                  slot_clear;
  logic                  slot_tracked;

  assign at_due = tracked && paired && t_age + 1'b1 == t_due;
  assign t_bank = t_lane + LANE_W'({t_line[LANE_W-1:1], 1'b0});

  always_comb begin
    t_words = '0;
    t_words[t_bank][t_line[0]] = 1'b1;
  end

  assign slot_clear   = slot_words == '0;
  assign slot_tracked = slot_words == t_words;

  // ---------------------------------------------------------------------------
  // Staging state
  // ---------------------------------------------------------------------------

  // Framing follows the block, and the queue holds entries due within the
  // lead, in slot order. The even line beats that the odd line will still
  // pair with, and the live queue entries, are zero except where the tracked
  // symbol sits.
  logic [TARGET_W-1:0] now_target;
  logic                state_framing;
  logic                state_queue;

  assign now_target = TARGET_W'(now);

  always_comb begin
    logic [PTR_W-1:0]    index;
    logic [TARGET_W-1:0] lead;
    logic [TARGET_W-1:0] last_lead;
    state_framing = open ? (dut_active && dut_seq == open_seq && dut_bw_m1 == bw_m1
                    && dut_rb_m1 == rb_m1 && dut_beat == beat && dut_line == line
                    && int'(bw_m1) < B_MAX
                    && w0_odd == (now[0] ^ (times(AGE_W'(line), bw_m1) + AGE_W'(beat)) & 1'b1)
                    && int'(rb_m1) < B_MAX && beat <= bw_m1 && line <= {rb_m1, 5'h1f}
                    && dut_target == TARGET_W'(slot_due(line, line[0] ? beat : '0,
                                                         bw_m1, w0_odd)
                                               + AGE_W'(now)
                                               - times(AGE_W'(line), bw_m1)
                                               - AGE_W'(beat)))
                  : !closed || !dut_active;
    state_queue = int'(dut_count) <= ENTRIES && int'(dut_head) < ENTRIES && int'(dut_tail) < ENTRIES
               && int'(dut_tail) == (int'(dut_head) + int'(dut_count)) % ENTRIES;
    last_lead = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      index = PTR_W'((int'(dut_head) + i) % ENTRIES);
      lead  = dut_entry[index].target - now_target;
      if (i < int'(dut_count)) begin
        state_queue &= !dut_entry[index].target[0] && lead != '0 && int'(lead) < LEAD
                    && (i == 0 || lead > last_lead);
        // the next push of an open block goes behind every queued entry
        state_queue &= !open || TARGET_W'(dut_target - now_target) > lead;
        last_lead = lead;
      end
    end
  end

  logic [TARGET_W-1:0] t_target;
  logic                state_tracked;
  logic                state_even;
  logic                state_entries;

  assign t_target = TARGET_W'(now - TARGET_W'(t_age) + TARGET_W'(t_due));

  always_comb begin
    logic [PTR_W-1:0] index;
    logic             live;
    logic             found;
    state_tracked = !tracked || paired
                 || (t_beat <= t_bw_m1 && int'(t_bw_m1) < B_MAX && !t_line[0] && t_age <= partner_age
                     && t_age > times(AGE_W'(t_line), t_bw_m1) + AGE_W'(t_beat)
                     && (!open || (t_age == times(AGE_W'(line), bw_m1) + AGE_W'(beat)
                                   && line[LINE_W-1:1] == t_line[LINE_W-1:1] && t_bw_m1 == bw_m1)));

    state_even = 1'b1;
    for (int b = 0; b < B_MAX; b++) begin
      if (open && b <= int'(bw_m1) && (line[0] ? b >= int'(beat) : b < int'(beat))) begin
        for (int lane = 0; lane < LANES; lane++) begin
          state_even &= dut_even_line[b][lane] == (tracked && !paired && int'(t_beat) == b
                                                  && int'(t_lane) == lane);
        end
      end
    end

    state_entries = 1'b1;
    found         = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      index = PTR_W'((int'(dut_head) + i) % ENTRIES);
      live  = i < int'(dut_count);
      if (live && tracked && paired && dut_entry[index].target == t_target) begin
        found = 1'b1;
        state_entries &= dut_entry[index].words == t_words;
      end else if (live) begin
        state_entries &= dut_entry[index].words == '0;
      end
    end
    state_entries &= !(tracked && paired && t_age < t_due) || found;
  end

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

  p_sob_valid :
  assume property (@(posedge clk) !wr_sob || wr_valid);

  p_no_stray_beat :
  assume property (@(posedge clk) !stray || closed);

  p_shape :
  assume property (@(posedge clk) !wr_sob || (int'(wr_bw_m1) < B_MAX && int'(wr_rb_m1) < B_MAX));

  f_slot_odd :
  assert property (@(posedge clk) !rst_n || !slot_write || now[0]);

  f_tracked_written :
  assert property (@(posedge clk) !rst_n || !at_due || (slot_write && slot_tracked));

  f_nothing_else :
  assert property (@(posedge clk) !rst_n || !slot_write || at_due || slot_clear);

  f_state_framing :
  assert property (@(posedge clk) !rst_n || state_framing);

  f_state_queue :
  assert property (@(posedge clk) !rst_n || state_queue);

  f_state_tracked :
  assert property (@(posedge clk) !rst_n || state_tracked);

  f_state_even :
  assert property (@(posedge clk) !rst_n || state_even);

  f_state_entries :
  assert property (@(posedge clk) !rst_n || state_entries);

  // a tracked symbol is due within the proof depth
  f_track_life :
  assert property (@(posedge clk) !rst_n || !tracked
                   || (t_due >= t_age && t_due - t_age <= AGE_W'(2 * B_MAX + 2)
                       && t_due == slot_due(t_line, t_beat, t_bw_m1, now[0] ^ t_age[0])
                       && int'(t_line) < LANES * B_MAX && t_beat <= t_bw_m1
                       && int'(t_bw_m1) < B_MAX && (paired || partner_age >= t_age)));

  logic abort_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_closed <= 1'b0;
    end else if (accept) begin
      abort_closed <= hit && !block_end;
    end else if (open) begin
      abort_closed <= hit;
    end
  end

  c_stray_after_abort :
  cover property (@(posedge clk) rst_n && stray && abort_closed);

  c_last_pair :
  cover property (@(posedge clk) rst_n && at_due && t_line == {rb_m1, 5'h1f} && t_beat == bw_m1);

endmodule
