// =============================================================================
// pz_tmem_chk.sv : transpose bank map, slot and data checker
// =============================================================================

module pz_tmem_chk
  import pz_pkg::*;
#(
    parameter  int N_MAX  = LINK_N_MAX,
    parameter  int SYM_W  = R_W + W_W,
    parameter  int DEPTH  = 576,
    parameter  int RD_LAT = LINK_TP_RD_LAT,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int PAIRS  = LANES / 2,
    localparam int B_MAX  = N_MAX / LANES,
    localparam int DUE_W  = $clog2(RD_LAT + B_MAX)
) (
    input logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    input logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0]                    now,
    input logic                                 wr_valid,
    input logic                                 wr_sob,
    input logic [BEAT_W-1:0]                    wr_bw_m1,
    input logic [BEAT_W-1:0]                    wr_rb_m1,
    input logic [ LANES-1:0][   SYM_W-1:0]      wr_data,
    input logic                                 rd_start,
    input logic [TIME_W-1:0]                    rd_w0,
    input logic [BEAT_W-1:0]                    rd_bw_m1,
    input logic [BEAT_W-1:0]                    rd_rb_m1,
    input logic                                 rd_valid,
    input logic                                 rd_sol,
    input logic                                 rd_eol,
    input logic [BEAT_W-1:0]                    rd_beat,
    input logic [ LANES-1:0][   SYM_W-1:0]      rd_data,
    input logic [ADDR_W-1:0]                    slot_addr,
    input logic                                 slot_write,
    input logic [ LANES-1:0][ 2*SYM_W-1:0]      slot_words,
    input logic                                 issue,
    input logic [ PAIRS-1:0][  ADDR_W-1:0]      issue_addr,
    input logic [LANE_W-1:0]                    issue_rot,
    input logic [BEAT_W-1:0]                    issue_beat,
    input logic                                 issue_eol,
    input logic [ DUE_W-1:0]                    issue_due_even,
    input logic [ DUE_W-1:0]                    issue_due_odd
);

  localparam longint WIDE_LANES = longint'(LANES);
  localparam longint WIDE_DEPTH = longint'(DEPTH);
  localparam longint WIDE_RD_LAT = longint'(RD_LAT);
  localparam longint T_MAX = WIDE_LANES * longint'(B_MAX) * longint'(B_MAX);
  localparam longint LEAD = longint'(B_MAX) + 2;
  localparam longint RING = 2 * WIDE_DEPTH + 2 * T_MAX;
  localparam int QUEUE = 8;

  typedef logic [LANES-1:0][2*SYM_W-1:0] words_t;

  // checker cycle count, which never wraps in a run
  longint cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // cycle of a time stamp at or before now
  function automatic longint cycle_of(input logic [TIME_W-1:0] stamp);
    return cycle - longint'(TIME_W'(now - stamp));
  endfunction

  // ===========================================================================
  // Write stream
  // ===========================================================================

  // Every beat is kept by its arrival cycle, and each pair-beat's words are
  // queued with the cycle of its write slot.
  logic [LANES-1:0][SYM_W-1:0] ring[RING];

  logic                        active;
  longint                      bw;
  longint                      rb;
  longint                      beat;
  longint                      line;
  longint                      w0;
  logic                        w0_odd;
  logic [LANES-1:0][SYM_W-1:0] even_line[B_MAX];

  longint                      due_cycle[QUEUE];
  words_t                      due_words[QUEUE];
  int                          queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      queued <= 0;
    end else begin
      longint cur_beat;
      longint cur_line;
      longint cur_bw;
      longint cur_rb;
      int pop;
      longint cur_w0;
      logic   cur_w0_odd;
      words_t words;
      pop = slot_write && queued != 0 && due_cycle[0] == cycle + 1 ? 1 : 0;
      for (int i = 0; i + pop < QUEUE; i++) begin
        due_cycle[i] <= due_cycle[i+pop];
        due_words[i] <= due_words[i+pop];
      end
      queued <= queued - pop;
      if (wr_valid) begin
        ring[int'(cycle%RING)] <= wr_data;
      end
      if (wr_valid && (wr_sob || active)) begin
        cur_beat = wr_sob ? 0 : beat;
        cur_line = wr_sob ? 0 : line;
        cur_bw   = wr_sob ? longint'(wr_bw_m1) + 1 : bw;
        cur_rb   = wr_sob ? longint'(wr_rb_m1) + 1 : rb;
        cur_w0   = wr_sob ? cycle : w0;
        cur_w0_odd = wr_sob ? now[0] : w0_odd;
        if (cur_line % 2 == 0) begin
          even_line[int'(cur_beat)] <= wr_data;
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            words[(longint'(lane)+cur_line-1)%WIDE_LANES] = {wr_data[lane], even_line[int'(cur_beat)][lane]};
          end
          due_cycle[queued-pop] <= cur_w0 + 2 * ((cur_line / 2) * cur_bw + cur_beat) + LEAD
                                   + (cur_w0_odd != LEAD[0] ? 1 : 0);
          due_words[queued-pop] <= words;
          queued <= queued - pop + 1;
        end
        bw     <= cur_bw;
        rb     <= cur_rb;
        w0     <= cur_w0;
        w0_odd <= cur_w0_odd;
        beat   <= cur_beat + 1 == cur_bw ? 0 : cur_beat + 1;
        line   <= cur_beat + 1 == cur_bw ? cur_line + 1 : cur_line;
        active <= !(cur_beat + 1 == cur_bw && cur_line + 1 == WIDE_LANES * cur_rb);
      end
    end
  end

  // ===========================================================================
  // Read accesses
  // ===========================================================================

  // Access (x, b') reads bank pair h at the address of word (p, x), with
  // p = 16b' + ((h - x/2) mod 16), pair-beat k = p*Bw + x/32, written in the
  // slot of cycle c_k. In an even cycle slot_addr is that cycle's slot, so
  // the word sits (t - c_k)/2 slots back.
  logic   reading;
  longint read_x;
  longint read_beat;
  longint read_bw;
  longint read_rb;
  longint read_w0;
  logic   read_w0_odd;
  longint read_start;

  logic   access_match;
  logic   access_in_capacity;

  always_comb begin
    access_match       = issue_rot == LANE_W'(read_x) && longint'(issue_beat) == read_beat
                      && issue_eol == (read_beat == read_rb - 1)
                      && longint'(issue_due_even) == WIDE_RD_LAT + read_x * read_rb + read_beat
                                                    - (cycle - read_start) - 2
                      && longint'(issue_due_odd) == WIDE_RD_LAT + (read_x + 1) * read_rb + read_beat
                                                   - (cycle - read_start) - 2;
    access_in_capacity = 1'b1;
    for (int h = 0; h < PAIRS; h++) begin
      longint pair;
      longint slot_cycle;
      longint behind;
      pair         = 16 * read_beat + ((longint'(h) - read_x / 2) % 16 + 16) % 16;
      slot_cycle   = read_w0 + 2 * (pair * read_bw + read_x / WIDE_LANES) + LEAD
                   + (read_w0_odd != LEAD[0] ? 1 : 0);
      behind       = (cycle - slot_cycle) / 2;
      access_in_capacity &= slot_cycle <= cycle && cycle + 1 < slot_cycle + 2 * WIDE_DEPTH;
      access_match &= longint'(issue_addr[h])
                   == (longint'(slot_addr) - behind % WIDE_DEPTH + WIDE_DEPTH) % WIDE_DEPTH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
    end else if (rd_start) begin
      reading    <= 1'b1;
      read_x     <= 0;
      read_beat  <= 0;
      read_bw    <= longint'(rd_bw_m1) + 1;
      read_rb    <= longint'(rd_rb_m1) + 1;
      read_w0    <= cycle_of(rd_w0);
      read_w0_odd <= rd_w0[0];
      read_start <= cycle;
    end else if (issue && reading) begin
      if (read_beat + 1 == read_rb) begin
        read_beat <= 0;
        read_x    <= read_x + 2;
        reading   <= read_x + 2 < WIDE_LANES * read_bw;
      end else begin
        read_beat <= read_beat + 1;
      end
    end
  end

  // ===========================================================================
  // Read beats
  // ===========================================================================

  // Read beat q' leaves RD_LAT + q' cycles after its start. Lane i carries
  // the symbol of write line 32b' + i at position x, with x = q' / Br' and
  // b' = q' mod Br'. Starts are at least a block apart, so two blocks at most
  // have beats to give.
  longint win_start[2];
  longint win_w0[2];
  longint win_bw[2];
  longint win_rb[2];
  logic   win_valid[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid[0] <= 1'b0;
      win_valid[1] <= 1'b0;
    end else if (rd_start) begin
      win_valid[1] <= win_valid[0];
      win_start[1] <= win_start[0];
      win_w0[1]    <= win_w0[0];
      win_bw[1]    <= win_bw[0];
      win_rb[1]    <= win_rb[0];
      win_valid[0] <= 1'b1;
      win_start[0] <= cycle;
      win_w0[0]    <= cycle_of(rd_w0);
      win_bw[0]    <= longint'(rd_bw_m1) + 1;
      win_rb[0]    <= longint'(rd_rb_m1) + 1;
    end
  end

  logic beat_due;
  logic beat_match;
  logic start_spaced;

  always_comb begin
    beat_due   = 1'b0;
    beat_match = 1'b1;
    for (int w = 0; w < 2; w++) begin
      longint q;
      longint x;
      longint b;
      longint arrival;
      q       = cycle - win_start[w] - WIDE_RD_LAT;
      x       = 0;
      b       = 0;
      arrival = 0;
      if (win_valid[w] && q >= 0 && q < WIDE_LANES * win_bw[w] * win_rb[w]) begin
        beat_due = 1'b1;
        x = q / win_rb[w];
        b = q % win_rb[w];
        beat_match &= longint'(rd_beat) == b && rd_sol == (b == 0) && rd_eol == (b == win_rb[w] - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          arrival = win_w0[w] + (WIDE_LANES * b + longint'(lane)) * win_bw[w] + x / WIDE_LANES;
          beat_match &= rd_data[lane] == ring[int'(arrival%RING)][int'(x%WIDE_LANES)];
        end
      end
    end
  end

  assign start_spaced = !win_valid[0] || cycle - win_start[0] >= WIDE_LANES * win_bw[0] * win_rb[0];

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_start_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> start_spaced);

  a_slot_odd :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> now[0]);

  a_slot_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write |-> queued != 0 && due_cycle[0] == cycle + 1);

  a_slot_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued != 0 && due_cycle[0] == cycle + 1 |-> slot_write && slot_words == due_words[0]);

  a_slot_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queued < QUEUE);

  a_issue_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) issue == (reading && !now[0]));

  a_bank_map :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> access_match);

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> access_in_capacity);

  a_read_beats :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == beat_due);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> beat_match);

endmodule

bind pz_tmem pz_tmem_chk #(
    .N_MAX (N_MAX),
    .SYM_W (SYM_W),
    .DEPTH (DEPTH),
    .RD_LAT(RD_LAT)
) u_tmem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .now           (now),
    .wr_valid      (wr_valid),
    .wr_sob        (wr_sob),
    .wr_bw_m1      (wr_bw_m1),
    .wr_rb_m1      (wr_rb_m1),
    .wr_data       (wr_data),
    .rd_start      (rd_start),
    .rd_w0         (rd_w0),
    .rd_bw_m1      (rd_bw_m1),
    .rd_rb_m1      (rd_rb_m1),
    .rd_valid      (rd_valid),
    .rd_sol        (rd_sol),
    .rd_eol        (rd_eol),
    .rd_beat       (rd_beat),
    .rd_data       (rd_data),
    .slot_addr     (slot_addr),
    .slot_write    (slot_write),
    .slot_words    (slot_words),
    .issue         (issue),
    .issue_addr    (issue_addr),
    .issue_rot     (issue_rot),
    .issue_beat    (issue_beat),
    .issue_eol     (issue_eol),
    .issue_due_even(issue_due_even),
    .issue_due_odd (issue_due_odd)
);
