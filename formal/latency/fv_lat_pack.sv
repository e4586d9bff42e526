// =============================================================================
// fv_lat_pack.sv : packing lead of the reader and packer
// =============================================================================

module fv_lat_pack
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter int N_MAX    = 32,
    parameter int LEAD     = 32,
    parameter int BLK_STEP = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_valid,
    input logic               row_t_m1,
    input logic               col_t_m1,
    input logic [SHORT_W-1:0] row_short,
    input logic [SHORT_W-1:0] col_short
);

  localparam int L_TP = tp_lat(N_MAX);
  localparam int DEPTH = tp_depth(N_MAX);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TP_READ = 3;  // rd_issue to rd_valid in the output transpose
  localparam int TRACK = 4;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int BEATS_W = 5;
  localparam int STEP_W = $clog2(BLK_STEP + 1);

  // The release takes beat j at due + j - 1, so the size's L_OUT must cover
  // the proved lead plus two.
  if (out_lat(N_MAX) < LEAD + 2) begin : g_lead_check
    $error("fv_lat_pack: L_OUT of the package is below LEAD + 2");
  end

  // ===========================================================================
  // Time base and blocks
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // 32-by-32 codes, any shortening that a commit accepts
  blk_cfg_t   cfg;
  out_shape_t shape;

  always_comb begin
    cfg               = '0;
    cfg.row.t_m1      = row_t_m1;
    cfg.row.code      = CODE_32;
    cfg.row.short_len = row_short;
    cfg.col.t_m1      = col_t_m1;
    cfg.col.code      = CODE_32;
    cfg.col.short_len = col_short;
  end

  assign shape = out_shape(cfg);

  // information bits of a line, the bound of a commit's shortening
  logic [SHORT_W-1:0] row_info;
  logic [SHORT_W-1:0] col_info;

  assign row_info = SHORT_W'(code_k(CODE_32, row_t_m1));
  assign col_info = SHORT_W'(code_k(CODE_32, col_t_m1));

  // Blocks arrive at E8's first output beat, at least a block time apart.
  // The harness keeps the arrival cycle of each block in flight, in order.
  logic [ STEP_W-1:0] since_block;
  logic [TRACK_W-1:0] blocks_in;
  logic [TRACK_W-1:0] frames_out;
  logic [ TIME_W-1:0] arrival     [TRACK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_block <= STEP_W'(BLK_STEP);
      blocks_in   <= '0;
    end else begin
      if (blk_valid) begin
        since_block <= STEP_W'(1);
        blocks_in   <= blocks_in + 1'b1;
      end else if (since_block != STEP_W'(BLK_STEP)) begin
        since_block <= since_block + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_valid) begin
      arrival[blocks_in] <= now;
    end
  end

  // ===========================================================================
  // Reader, output transpose read timing and packer
  // ===========================================================================

  logic                           read_slot;
  logic                           rd_issue;
  logic [ LANE_W-1:0]             rd_row;
  logic [        1:0][ADDR_W-1:0] rd_addr;
  logic [TP_READ-1:0]             rd_pipe;
  logic                           word_valid;
  logic [  LANES-1:0]             word;
  logic [ LANE_W-1:0]             word_lo;
  logic [ LANE_W-1:0]             word_hi;
  logic                           word_first;
  logic                           word_last;
  logic                           beat_valid;
  logic [  LANES-1:0]             beat_data;
  logic                           beat_first;
  logic                           beat_last;

  // The transpose alternates write and read slots from reset and gives a
  // read's words three cycles after the reader issues it. The data does
  // not reach the framing, so it is tied to zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot <= 1'b0;
      rd_pipe   <= '0;
    end else begin
      read_slot <= !read_slot;
      rd_pipe   <= {rd_pipe[TP_READ-2:0], rd_issue};
    end
  end

  // elaborated at N_MAX by the proof script
  pz_out_reader u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .blk_valid (blk_valid),
      .blk_base  ('0),
      .blk_shape (shape),
      .read_slot (read_slot),
      .rd_issue  (rd_issue),
      .rd_row    (rd_row),
      .rd_addr   (rd_addr),
      .rd_valid  (rd_pipe[TP_READ-1]),
      .rd_even   ('0),
      .rd_odd    ('0),
      .word_valid(word_valid),
      .word      (word),
      .word_lo   (word_lo),
      .word_hi   (word_hi),
      .word_first(word_first),
      .word_last (word_last)
  );

  pz_out_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word      (word),
      .word_lo   (word_lo),
      .word_hi   (word_hi),
      .word_first(word_first),
      .word_last (word_last),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .beat_first(beat_first),
      .beat_last (beat_last)
  );

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Beat j of a block that arrived in cycle d must leave the packer by
  // d + L_TP + LEAD + j. The read starts at d + L_TP, and the release takes
  // beat j at due + j - 1 with due = d + L_TP + L_OUT, so any L_OUT of at
  // least LEAD + 2 finds every beat in the buffer.
  logic [BEATS_W-1:0] beat_index;
  logic [ TIME_W-1:0] head_arrival;
  logic [ TIME_W-1:0] deadline;
  logic [ TIME_W-1:0] slack;
  logic               pending;

  assign head_arrival = arrival[frames_out];
  assign pending      = blocks_in != frames_out;
  assign deadline     = head_arrival + TIME_W'(L_TP + LEAD) + TIME_W'(beat_index);
  assign slack        = deadline - now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      frames_out <= '0;
    end else if (beat_valid) begin
      if (beat_last) begin
        beat_index <= '0;
        frames_out <= frames_out + 1'b1;
      end else begin
        beat_index <= beat_index + 1'b1;
      end
    end
  end

  logic beat_ok;
  logic frame_ok;
  logic lead_ok;

  // every beat belongs to a block that arrived, and only its first is marked
  assign beat_ok  = !beat_valid || (pending && beat_first == (beat_index == '0));

  // not late
  assign lead_ok  = !pending || !slack[TIME_W-1];

  // nothing leaves before the block's read start
  assign frame_ok = !beat_valid || (now - head_arrival > TIME_W'(L_TP));

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (!blk_valid || (rst_n && since_block == STEP_W'(BLK_STEP)));
    assume (row_short < row_info && col_short < col_info);
    assume (!blk_valid || blocks_in - frames_out != TRACK_W'(TRACK - 1));

    // two blocks, the first in either slot phase just after reset and the
    // second a block time or one cycle more behind it
    assume (!blk_valid || (blocks_in == '0 && now <= TIME_W'(2))
            || (blocks_in == TRACK_W'(1) && since_block == STEP_W'(BLK_STEP)
                && arrival[0] + TIME_W'(BLK_STEP + 1) >= now));
  end

  f_lead :
  assert property (@(posedge clk) !rst_n || lead_ok);

  f_beat :
  assert property (@(posedge clk) !rst_n || beat_ok);

  f_after_read :
  assert property (@(posedge clk) !rst_n || frame_ok);

  // a beat that leaves exactly at the bound, so LEAD is the smallest that holds
  c_lead_met :
  cover property (@(posedge clk) rst_n && pending && beat_valid && slack == '0);

  c_two_frames :
  cover property (@(posedge clk) rst_n && beat_valid && beat_last && frames_out == TRACK_W'(1));

endmodule
