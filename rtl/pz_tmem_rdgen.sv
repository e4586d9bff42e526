// =============================================================================
// pz_tmem_rdgen.sv : transpose read address and schedule generator
// =============================================================================

module pz_tmem_rdgen
  import pz_pkg::*;
#(
    parameter  int B_MAX  = 4,
    parameter  int DEPTH  = 576,
    parameter  int RD_LAT = LINK_TP_RD_LAT,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int PAIRS  = LANES / 2,
    localparam int DUE_W  = $clog2(RD_LAT + B_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now,
    input logic [ADDR_W-1:0] slot_addr,

    // read command
    input logic              rd_start,
    input logic [TIME_W-1:0] rd_w0,
    input logic [BEAT_W-1:0] rd_bw_m1,
    input logic [BEAT_W-1:0] rd_rb_m1,

    // read issued in this even cycle, for the access in the next cycle
    output logic                          issue,
    output logic [ PAIRS-1:0][ADDR_W-1:0] issue_addr,
    output logic [LANE_W-1:0]             issue_rot,
    output logic [BEAT_W-1:0]             issue_beat,
    output logic                          issue_eol,
    output logic [ DUE_W-1:0]             issue_due_even,
    output logic [ DUE_W-1:0]             issue_due_odd
);

  localparam int MULT_W = $clog2((PAIRS - 1) * B_MAX + 1);
  localparam int SUM_W = ADDR_W + 1;
  localparam int DIFF_W = ADDR_W + 2;
  localparam int LEAD = B_MAX + 2;
  localparam int T_MAX = LANES * B_MAX * B_MAX;

  // ===========================================================================
  // Block base address
  // ===========================================================================

  // The first pair-beat of the block was written (now - slot)/2 slots ago. The
  // difference is taken on the low bits, so the cycle counter may wrap.
  logic [DIFF_W-1:0] age;
  logic [DIFF_W-1:0] back_twice;
  logic [ADDR_W-1:0] back;
  logic [ADDR_W-1:0] base_next;

  assign age        = DIFF_W'(now - rd_w0);
  assign back_twice = age - DIFF_W'(LEAD) + DIFF_W'(now[0]) - DIFF_W'(rd_w0[0] ^ LEAD[0]);
  assign back       = back_twice[ADDR_W:1];
  assign base_next  = slot_addr >= back ? slot_addr - back : slot_addr + ADDR_W'(DEPTH) - back;

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  // Access j reads pair (x, x+1) at beat b'. Pair p sits at pair-beat
  // p*Bw + x/32, so bank pair h holds p = 16b' + ((h - x/2) mod 16).
  logic                          active;
  logic [LINE_W-1:0]             x;
  logic [BEAT_W-1:0]             beat;
  logic [BEAT_W-1:0]             bw_m1;
  logic [BEAT_W-1:0]             rb_m1;
  logic [ADDR_W-1:0]             base;
  logic [ SUM_W-1:0]             row_addr;
  logic [ PAIRS-1:0][MULT_W-1:0] pair_off;
  logic [ DUE_W-1:0]             lead;

  logic                          beat_end;
  logic                          block_end;
  logic [LINE_W-1:0]             x_next;
  logic [MULT_W-1:0]             beat_step;

  assign issue     = active && !now[0];
  assign beat_end  = beat == rb_m1;
  assign block_end = beat_end && x == {bw_m1, 5'h1e};
  assign x_next    = x + LINE_W'(2);
  assign beat_step = MULT_W'(bw_m1) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      x        <= '0;
      beat     <= '0;
      bw_m1    <= '0;
      rb_m1    <= '0;
      base     <= '0;
      row_addr <= '0;
      pair_off <= '0;
      lead     <= '0;
    end else if (rd_start) begin
      active   <= 1'b1;
      x        <= '0;
      beat     <= '0;
      bw_m1    <= rd_bw_m1;
      rb_m1    <= rd_rb_m1;
      base     <= base_next;
      row_addr <= SUM_W'(base_next);
      for (int h = 0; h < PAIRS; h++) begin
        pair_off[h] <= MULT_W'(h * (int'(rd_bw_m1) + 1));
      end
      // the first access is one cycle later after an even start
      lead <= DUE_W'(RD_LAT - 3 - int'(!now[0]));
    end else if (issue) begin
      if (beat_end) begin
        active   <= !block_end;
        x        <= x_next;
        beat     <= '0;
        row_addr <= SUM_W'(base) + SUM_W'(x_next >> 5);
        for (int h = 0; h < PAIRS; h++) begin
          pair_off[h] <= pair_off[(h+PAIRS-1)%PAIRS];
        end
      end else begin
        beat     <= beat + 1'b1;
        row_addr <= row_addr + SUM_W'(PAIRS * int'(beat_step));
      end
    end
  end

  // ===========================================================================
  // Bank pair addresses and due offsets
  // ===========================================================================

  logic [PAIRS-1:0][SUM_W-1:0] pair_sum;

  always_comb begin
    for (int h = 0; h < PAIRS; h++) begin
      pair_sum[h] = row_addr + SUM_W'(pair_off[h]);
      issue_addr[h] = pair_sum[h] >= SUM_W'(DEPTH) ? ADDR_W'(pair_sum[h] - SUM_W'(DEPTH))
                                                   : ADDR_W'(pair_sum[h]);
    end
  end

  assign issue_rot      = x[LANE_W-1:0];
  assign issue_beat     = beat;
  assign issue_eol      = beat_end;
  assign issue_due_even = DUE_W'(int'(lead) - int'(beat));
  assign issue_due_odd  = DUE_W'(int'(lead) - int'(beat) + int'(rb_m1) + 1);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // a word is written before its read and read before it is overwritten
  logic [TIME_W-1:0] age_full;
  int                block_t;
  int                margin;

  assign age_full = now - rd_w0;
  assign block_t  = LANES * (int'(rd_bw_m1) + 1) * (int'(rd_rb_m1) + 1);
  assign margin   = 2 * (int'(rd_bw_m1) + 1) + 2 * (int'(rd_rb_m1) + 1);

  a_written_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> int'(age_full) >= block_t - margin + B_MAX + 4);

  a_read_before_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> int'(age_full) + block_t - margin - B_MAX + 3 < 2 * DEPTH);

  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> !active || (issue && block_end));

  a_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> 32'(rd_bw_m1) < B_MAX && 32'(rd_rb_m1) < B_MAX);

  a_back_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> !back_twice[DIFF_W-1] && !back_twice[0] && 32'(back) < DEPTH);

  a_due_positive :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_due_even != '0);

  if (RD_LAT < B_MAX + 4) begin : g_bad_latency
    $error("pz_tmem_rdgen: RD_LAT must be at least B_MAX + 4");
  end

  if (2 * DEPTH < T_MAX + 2 * B_MAX) begin : g_bad_depth
    $error("pz_tmem_rdgen: DEPTH too small for one conditional wrap");
  end

endmodule
