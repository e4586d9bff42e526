// =============================================================================
// fv_tmem_write.sv : transpose write bank map
// =============================================================================

module fv_tmem_write
  import pz_pkg::*;
#(
    parameter int B_MAX = 4,
    parameter int SYM_W = 1
) (
    input logic                        clk,
    // The assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0]           now,
    input logic                        wr_valid,
    input logic                        wr_sob,
    input logic [BEAT_W-1:0]           wr_bw_m1,
    input logic [BEAT_W-1:0]           wr_rb_m1,
    input logic [LANES-1:0][SYM_W-1:0] wr_data,
    input logic [LINE_W-1:0]           probe_line,
    input logic [BEAT_W-1:0]           probe_beat,
    input logic [LANE_W-1:0]           probe_lane
);

  localparam int WORD_W = 2 * SYM_W;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         slot_write;
  logic [LANES-1:0][WORD_W-1:0] slot_words;

  // The formal read sizes the unit on its own, because its assertions use
  // implications that the formal front end does not take.
`ifdef FORMAL
  pz_tmem_wstage u_dut (
`else
  pz_tmem_wstage #(
      .B_MAX(B_MAX),
      .SYM_W(SYM_W)
  ) u_dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   (wr_bw_m1),
      .wr_rb_m1   (wr_rb_m1),
      .wr_data    (wr_data),
      .abort_valid(1'b0),
      .slot_write (slot_write),
      .slot_words (slot_words)
  );

  // ===========================================================================
  // Write framing
  // ===========================================================================

  logic              active;
  logic [BEAT_W-1:0] bw_m1;
  logic [BEAT_W-1:0] rb_m1;
  logic [BEAT_W-1:0] beat;
  logic [LINE_W-1:0] line;
  logic [TIME_W-1:0] now_last;
  logic              now_known;
  logic [LINE_W-1:0] probe_line_last;
  logic [BEAT_W-1:0] probe_beat_last;
  logic [LANE_W-1:0] probe_lane_last;

  logic [BEAT_W-1:0] cur_beat;
  logic [LINE_W-1:0] cur_line;
  logic [BEAT_W-1:0] cur_bw_m1;
  logic [BEAT_W-1:0] cur_rb_m1;
  logic              line_end;
  logic              block_end;

  assign cur_beat  = wr_sob ? '0 : beat;
  assign cur_line  = wr_sob ? '0 : line;
  assign cur_bw_m1 = wr_sob ? wr_bw_m1 : bw_m1;
  assign cur_rb_m1 = wr_sob ? wr_rb_m1 : rb_m1;
  assign line_end  = cur_beat == cur_bw_m1;
  assign block_end = line_end && cur_line == {cur_rb_m1, 5'h1f};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      bw_m1     <= '0;
      rb_m1     <= '0;
      beat      <= '0;
      line      <= '0;
      now_last        <= '0;
      now_known       <= 1'b0;
      probe_line_last <= '0;
      probe_beat_last <= '0;
      probe_lane_last <= '0;
    end else begin
      now_last        <= now;
      now_known       <= 1'b1;
      probe_line_last <= probe_line;
      probe_beat_last <= probe_beat;
      probe_lane_last <= probe_lane;
      if (wr_valid) begin
        bw_m1  <= cur_bw_m1;
        rb_m1  <= cur_rb_m1;
        active <= !block_end;
        beat   <= line_end ? '0 : cur_beat + 1'b1;
        line   <= line_end ? cur_line + 1'b1 : cur_line;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Probed symbol
  // ---------------------------------------------------------------------------

  // Every symbol of a block is zero except the one at the probe, whose line,
  // beat and lane are free and held, so one proof covers every symbol.
  logic data_probed;

  always_comb begin
    data_probed = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      data_probed &= wr_data[lane] == SYM_W'(cur_line == probe_line && cur_beat == probe_beat &&
                                             LANE_W'(lane) == probe_lane);
    end
  end

  // ===========================================================================
  // Bank map check
  // ===========================================================================

  // Word (p, x) must sit in bank (x + 2p) mod 32, which puts the 32 positions
  // of a pair-beat on 32 distinct banks. A slot that holds the probe holds it
  // in that bank alone, in the half of its line.
  logic [LANE_W-1:0] probe_bank;
  logic              bank_map;

  assign probe_bank = probe_lane + LANE_W'({probe_line[LANE_W-1:1], 1'b0});

  always_comb begin
    bank_map = 1'b1;
    for (int g = 0; g < LANES; g++) begin
      bank_map &= slot_words[g] == '0 || (LANE_W'(g) == probe_bank &&
          slot_words[g] == {SYM_W'(probe_line[0]), SYM_W'(!probe_line[0])});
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

  // The unit uses only the low bits of now, so the count may start at zero.
  p_now_start :
  assume property (@(posedge clk) now_known || now == '0);

  p_now_steps :
  assume property (@(posedge clk) !now_known || now == now_last + 1'b1);

  p_sob_valid :
  assume property (@(posedge clk) !wr_sob || wr_valid);

  p_block_whole :
  assume property (@(posedge clk) !wr_sob || !active);

  p_beats_back_to_back :
  assume property (@(posedge clk) !active || wr_valid);

  p_no_stray_beat :
  assume property (@(posedge clk) !wr_valid || wr_sob || active);

  p_shape :
  assume property (@(posedge clk) !wr_sob || (int'(wr_bw_m1) < B_MAX && int'(wr_rb_m1) < B_MAX));

  p_probed :
  assume property (@(posedge clk) !wr_valid || data_probed);

  p_probe_held :
  assume property (@(posedge clk) !now_known ||
      {probe_line, probe_beat, probe_lane} == {probe_line_last, probe_beat_last, probe_lane_last});

  f_write_slot_odd :
  assert property (@(posedge clk) !rst_n || !slot_write || now[0]);

  f_bank_map :
  assert property (@(posedge clk) !rst_n || !slot_write || bank_map);

`else

  // ---------------------------------------------------------------------------
  // Simulation form
  // ---------------------------------------------------------------------------

  a_now_steps :
  assert property (@(posedge clk) disable iff (!rst_n) now_known |-> now == now_last + 1'b1);

  a_sob_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> wr_valid);

  a_block_whole :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> !active);

  a_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> wr_valid);

  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_sob || active);

  a_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sob |-> int'(wr_bw_m1) < B_MAX && int'(wr_rb_m1) < B_MAX);

  a_probed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> data_probed);

  a_write_slot_odd :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> now[0]);

  a_bank_map :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> bank_map);

`endif

endmodule
