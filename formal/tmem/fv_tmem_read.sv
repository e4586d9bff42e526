// =============================================================================
// fv_tmem_read.sv : transpose read bank map and slot separation
// =============================================================================

module fv_tmem_read
  import pz_pkg::*;
#(
    parameter int B_MAX = 4,
    parameter int DEPTH = 576
) (
    input logic              clk,
    // The assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0] now,
    input logic              rd_start,
    input logic [TIME_W-1:0] rd_w0,
    input logic [BEAT_W-1:0] rd_bw_m1,
    input logic [BEAT_W-1:0] rd_rb_m1,
    input logic              wr_valid,
    input logic              wr_sob,
    input logic [BEAT_W-1:0] wr_bw_m1,
    input logic [BEAT_W-1:0] wr_rb_m1,
    input logic              abort_valid
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PAIRS = LANES / 2;
  localparam int DUE_W = $clog2(LINK_TP_RD_LAT + B_MAX);
  localparam int SUM_W = ADDR_W + 2;

  // the sequencer starts a read this long after the block's first write
  localparam int READ_AGE = tp_lat(LANES * B_MAX) - LINK_TP_RD_LAT;

  // ===========================================================================
  // Write slot address
  // ===========================================================================

  // Same stepping as the transpose memory, which drives the generator with it
  logic [ADDR_W-1:0] slot_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_addr <= '0;
    end else if (!now[0]) begin
      slot_addr <= slot_addr == ADDR_W'(DEPTH - 1) ? '0 : slot_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  logic                         issue;
  logic [PAIRS-1:0][ADDR_W-1:0] issue_addr;
  logic [LANE_W-1:0]            issue_rot;
  logic [BEAT_W-1:0]            issue_beat;
  logic                         issue_eol;
  logic [ DUE_W-1:0]            issue_due_even;
  logic [ DUE_W-1:0]            issue_due_odd;

  // The formal read sizes the units on their own, because their assertions
  // use implications that the formal front end does not take.
`ifdef FORMAL
  pz_tmem_rdgen u_rdgen (
`else
  pz_tmem_rdgen #(
      .B_MAX(B_MAX),
      .DEPTH(DEPTH)
  ) u_rdgen (
`endif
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
      .issue_due_odd (issue_due_odd)
  );

  logic                   slot_write;
  logic [LANES-1:0][1:0] slot_words;

`ifdef FORMAL
  pz_tmem_wstage u_wstage (
`else
  pz_tmem_wstage #(
      .B_MAX(B_MAX),
      .SYM_W(1)
  ) u_wstage (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   (wr_bw_m1),
      .wr_rb_m1   (wr_rb_m1),
      .wr_data    ('0),
      .abort_valid(abort_valid),
      .slot_write (slot_write),
      .slot_words (slot_words)
  );

  // ===========================================================================
  // Read sequence
  // ===========================================================================

  // Read beat b' of lines x and x+1 takes pairs 16b' to 16b'+15. Word (p, x)
  // was written at pair-beat p*Bw + x/32 of the block, in bank (x + 2p) mod 32.
  logic              active;
  logic              first;
  logic [LINE_W-1:0] x;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] bw_m1;
  logic [BEAT_W-1:0] rb_m1;
  logic [ADDR_W-1:0] base;
  logic [TIME_W-1:0] now_last;
  logic              now_known;

  logic              beat_end;
  logic              block_end;
  logic [ADDR_W-1:0] block_base;

  assign beat_end   = beat == rb_m1;
  assign block_end  = beat_end && x == {bw_m1, 5'h1e};
  assign block_base = first ? issue_addr[0] : base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      first     <= 1'b0;
      x         <= '0;
      beat      <= '0;
      bw_m1     <= '0;
      rb_m1     <= '0;
      base      <= '0;
      now_last  <= '0;
      now_known <= 1'b0;
    end else begin
      now_last  <= now;
      now_known <= 1'b1;
      if (rd_start) begin
        active <= 1'b1;
        first  <= 1'b1;
        x      <= '0;
        beat   <= '0;
        bw_m1  <= rd_bw_m1;
        rb_m1  <= rd_rb_m1;
      end else if (issue) begin
        first <= 1'b0;
        base  <= block_base;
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

  logic issue_framed;
  logic read_map;

  assign issue_framed = issue_rot == x[LANE_W-1:0] && issue_beat == beat && issue_eol == beat_end;

  // Bw is 1 to 4, so p*Bw is formed from shifts to keep the proof small.
  always_comb begin
    logic [LINE_W-1:0] pair;
    logic [LANE_W-1:0] bank;
    logic [ SUM_W-1:0] offset;
    logic [ SUM_W-1:0] addr;
    read_map = 1'b1;
    for (int i = 0; i < PAIRS; i++) begin
      pair = LINE_W'({beat, 4'(i)});
      bank = LANE_W'(x) + {pair[LANE_W-2:0], 1'b0};
      case (bw_m1[1:0])
        2'd0:    offset = SUM_W'(pair);
        2'd1:    offset = SUM_W'(pair) << 1;
        2'd2:    offset = (SUM_W'(pair) << 1) + SUM_W'(pair);
        default: offset = SUM_W'(pair) << 2;
      endcase
      addr = SUM_W'(block_base) + offset + SUM_W'(x >> LANE_W);
      addr = addr >= SUM_W'(DEPTH) ? addr - SUM_W'(DEPTH) : addr;
      read_map &= issue_addr[bank[LANE_W-1:1]] == ADDR_W'(addr);
    end
  end

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Proof form
  // ---------------------------------------------------------------------------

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

  p_now_steps :
  assume property (@(posedge clk) !now_known || now == now_last + 1'b1);

  p_start_after_last :
  assume property (@(posedge clk) !rd_start || !active || (issue && block_end));

  p_read_age :
  assume property (@(posedge clk) !rd_start || now - rd_w0 == TIME_W'(READ_AGE));

  p_read_shape :
  assume property (@(posedge clk) !rd_start || (int'(rd_bw_m1) < B_MAX && int'(rd_rb_m1) < B_MAX));

  p_sob_valid :
  assume property (@(posedge clk) !wr_sob || wr_valid);

  p_write_shape :
  assume property (@(posedge clk) !wr_sob || (int'(wr_bw_m1) < B_MAX && int'(wr_rb_m1) < B_MAX));

  f_issue_on_time :
  assert property (@(posedge clk) !rst_n || issue == (active && !now[0]));

  f_issue_framed :
  assert property (@(posedge clk) !rst_n || !issue || issue_framed);

  f_read_map :
  assert property (@(posedge clk) !rst_n || !issue || read_map);

  f_no_meet :
  assert property (@(posedge clk) !rst_n || !(slot_write && issue));

  f_write_odd :
  assert property (@(posedge clk) !rst_n || !slot_write || now[0]);

  c_last_access :
  cover property (@(posedge clk) rst_n && issue && block_end && bw_m1 == 3'd1 && rb_m1 == 3'd1);

`else

  // ---------------------------------------------------------------------------
  // Simulation form
  // ---------------------------------------------------------------------------

  a_now_steps :
  assert property (@(posedge clk) disable iff (!rst_n) now_known |-> now == now_last + 1'b1);

  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> !active || (issue && block_end));

  a_read_age :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> now - rd_w0 == TIME_W'(READ_AGE));

  a_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> int'(rd_bw_m1) < B_MAX && int'(rd_rb_m1) < B_MAX);

  a_sob_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> wr_valid);

  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sob |-> int'(wr_bw_m1) < B_MAX && int'(wr_rb_m1) < B_MAX);

  a_issue_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) issue == (active && !now[0]));

  a_issue_framed :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_framed);

  a_read_map :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> read_map);

  a_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_write && issue));

  a_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> now[0]);

`endif

endmodule
