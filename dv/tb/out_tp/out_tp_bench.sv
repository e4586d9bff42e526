// =============================================================================
// out_tp_bench.sv : transpose and reader checks of one size
// =============================================================================
// verilator coverage_off

module out_tp_bench
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter int    N_MAX      = LINK_N_MAX,
    parameter bit    SOFT       = 1'b1,
    parameter int    MACRO_BITS = 1024,
    parameter int    BLOCKS     = 40,
    parameter int    SEED       = 1,
    parameter string NAME       = "out_tp"
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int DEPTH = tp_depth(N_MAX);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int BEAT_HALVES = 2;
  localparam int GRID_MAX = N_MAX;
  localparam int CODE_MAX = $clog2(N_MAX / LANES);
  // The first word of a block leaves the reader at most this long after the
  // block's first beat. After L_TP the reads wait up to a cycle for a read
  // slot, and when the top information row is odd, the even row's words of
  // the first pair are dropped, so the odd row's first word is the first out.
  localparam int FIRST_WORD_MAX = tp_lat(N_MAX) + 2 * b_max(N_MAX) + 4;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                     rst_n;
  logic       [     TIME_W-1:0]             now;
  logic                                     wr_valid;
  logic                                     wr_first;
  logic                                     wr_eol;
  logic       [     BEAT_W-1:0]             wr_beat;
  logic       [      LANES-1:0]             wr_data;
  logic       [      LANES-1:0][SOFT_W-1:0] wr_soft;
  logic       [     ADDR_W-1:0]             wr_base;
  out_shape_t                               blk_shape;
  logic                                     read_slot;
  logic                                     rd_issue;
  logic       [     LANE_W-1:0]             rd_row;
  logic       [BEAT_HALVES-1:0][ADDR_W-1:0] rd_addr;
  logic                                     rd_valid;
  logic       [      LANES-1:0]             rd_even;
  logic       [      LANES-1:0]             rd_odd;
  logic       [      LANES-1:0][SOFT_W-1:0] rd_even_soft;
  logic       [      LANES-1:0][SOFT_W-1:0] rd_odd_soft;
  logic                                     word_valid;
  logic       [      LANES-1:0]             word;
  logic       [      LANES-1:0][SOFT_W-1:0] word_soft;
  logic       [     LANE_W-1:0]             word_lo;
  logic       [     LANE_W-1:0]             word_hi;
  logic                                     word_first;
  logic                                     word_last;

  pz_out_tp #(
      .N_MAX     (N_MAX),
      .SOFT      (SOFT),
      .MACRO_BITS(MACRO_BITS)
  ) u_tp (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (wr_valid),
      .wr_first    (wr_first),
      .wr_eol      (wr_eol),
      .wr_beat     (wr_beat),
      .wr_data     (wr_data),
      .wr_soft     (wr_soft),
      .wr_base     (wr_base),
      .read_slot   (read_slot),
      .rd_issue    (rd_issue),
      .rd_row      (rd_row),
      .rd_addr     (rd_addr),
      .rd_valid    (rd_valid),
      .rd_even     (rd_even),
      .rd_odd      (rd_odd),
      .rd_even_soft(rd_even_soft),
      .rd_odd_soft (rd_odd_soft)
  );

  pz_out_reader #(
      .N_MAX(N_MAX),
      .SOFT (SOFT)
  ) u_reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .blk_valid   (wr_first),
      .blk_base    (wr_base),
      .blk_shape   (blk_shape),
      .read_slot   (read_slot),
      .rd_issue    (rd_issue),
      .rd_row      (rd_row),
      .rd_addr     (rd_addr),
      .rd_valid    (rd_valid),
      .rd_even     (rd_even),
      .rd_odd      (rd_odd),
      .rd_even_soft(rd_even_soft),
      .rd_odd_soft (rd_odd_soft),
      .word_valid  (word_valid),
      .word        (word),
      .word_soft   (word_soft),
      .word_lo     (word_lo),
      .word_hi     (word_hi),
      .word_first  (word_first),
      .word_last   (word_last)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef struct {
    logic [LANES-1:0]             word;
    logic [LANES-1:0][SOFT_W-1:0] soft_word;
    int                           lo;
    int                           hi;
    bit                           first;
    bit                           last;
    int                           block;
  } expect_t;

  expect_t                  expected    [       $];
  int                       block_start [       $];
  int unsigned              seed;
  int                       cycle;
  int                       blocks_seen;

  logic                     grid_d      [GRID_MAX] [GRID_MAX];
  logic        [SOFT_W-1:0] grid_soft   [GRID_MAX] [GRID_MAX];

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1103515245 + 32'd12345;
    return ((seed >> 8) ^ (seed << 3)) % range;
  endfunction

  task automatic fault(string what);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, what);
  endtask

  // Grid rows and positions after whole beats of shortening leave the grid,
  // information from the partial beat to k - 1 less the whole beats.
  function automatic void line_span(input int code, input int t, input int short_len,
                                    output int beats, output int skip, output int info_hi);
    int n = LANES << code;
    int k = n - t * (M_MIN + code) - 1;
    int whole = short_len / LANES * LANES;
    beats   = (n - whole) / LANES;
    skip    = short_len % LANES;
    info_hi = k - 1 - whole;
  endfunction

  // Every information row gives its words from the beat of the first
  // information position to the beat of the last.
  task automatic expect_block(int block, int col_beats, int row_beats, int top, int row_hi,
                              int left, int col_hi);
    int last_beat = col_hi / LANES;
    for (int r = 0; r < LANES * col_beats; r++) begin
      for (int c = 0; c < LANES * row_beats; c++) begin
        grid_d[r][c]    = 1'(draw(2));
        grid_soft[r][c] = SOFT_W'(int'(draw(2 * SOFT_MAX + 1)) - SOFT_MAX);
      end
    end
    for (int r = top; r <= row_hi; r++) begin
      for (int b = 0; b <= last_beat; b++) begin
        expect_t entry;
        /*verilator unroll_disable*/
        for (int i = 0; i < LANES; i++) begin
          entry.word[i] = grid_d[r][LANES*b+i];
          entry.soft_word[i] = SOFT ? grid_soft[r][LANES*b+i] : '0;
        end
        entry.lo    = b == 0 ? left : 0;
        entry.hi    = b == last_beat ? col_hi % LANES : LANES - 1;
        entry.first = r == top && b == 0;
        entry.last  = r == row_hi && b == last_beat;
        entry.block = block;
        expected.push_back(entry);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Inputs change on the falling edge. A block's column beats follow each
  // other without a gap, as E8 gives them, and blocks follow at random gaps.
  task automatic send_block(int block);
    blk_cfg_t cfg;
    int col_beats, row_beats, top, row_hi, left, col_hi;
    int col_code = int'(draw(CODE_MAX + 1));
    int row_code = int'(draw(CODE_MAX + 1));
    int col_t = 1 + int'(draw(2));
    int row_t = 1 + int'(draw(2));
    int col_k = (LANES << col_code) - col_t * (M_MIN + col_code) - 1;
    int row_k = (LANES << row_code) - row_t * (M_MIN + row_code) - 1;

    cfg               = '0;
    cfg.col.t_m1      = 1'(col_t - 1);
    cfg.col.code      = code_t'(col_code);
    cfg.row.t_m1      = 1'(row_t - 1);
    cfg.row.code      = code_t'(row_code);
    cfg.col.short_len = SHORT_W'(draw(4) == 0 ? 0 : draw(col_k));
    cfg.row.short_len = SHORT_W'(draw(4) == 0 ? 0 : draw(row_k));
    line_span(col_code, col_t, int'(cfg.col.short_len), col_beats, top, row_hi);
    line_span(row_code, row_t, int'(cfg.row.short_len), row_beats, left, col_hi);
    expect_block(block, col_beats, row_beats, top, row_hi, left, col_hi);

    for (int c = 0; c < LANES * row_beats; c++) begin
      for (int g = 0; g < col_beats; g++) begin
        @(negedge clk);
        wr_valid  <= 1'b1;
        wr_first  <= c == 0 && g == 0;
        wr_eol    <= g == col_beats - 1;
        wr_beat   <= BEAT_W'(g);
        blk_shape <= out_shape(cfg);
        for (int i = 0; i < LANES; i++) begin
          wr_data[i] <= grid_d[LANES*g+i][c];
          wr_soft[i] <= grid_soft[LANES*g+i][c];
        end
        if (c == 0 && g == 0) begin
          block_start.push_back(cycle + 1);
        end
      end
    end

    @(negedge clk);
    wr_valid <= 1'b0;
    wr_first <= 1'b0;
    wr_data  <= LANES'(draw(1 << 16));
    repeat (draw(4) == 0 ? draw(3 * LANES) : 0) @(negedge clk);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycle++;
      now <= now + 1'b1;

      if (word_valid === 1'b1) begin
        checks++;
        if (expected.size() == 0) begin
          fault("word with none expected");
        end else begin
          expect_t entry;
          entry = expected.pop_front();
          if (word !== entry.word) begin
            fault($sformatf("block %0d word %h, expected %h", entry.block, word, entry.word));
          end
          if (word_soft !== entry.soft_word) begin
            fault($sformatf(
                  "block %0d soft %h, expected %h", entry.block, word_soft, entry.soft_word));
          end
          if (int'(word_lo) != entry.lo || int'(word_hi) != entry.hi) begin
            fault($sformatf(
                  "block %0d lanes %0d to %0d, expected %0d to %0d",
                  entry.block,
                  word_lo,
                  word_hi,
                  entry.lo,
                  entry.hi
                  ));
          end
          if (word_first !== entry.first || word_last !== entry.last) begin
            fault($sformatf(
                  "block %0d first %b last %b, expected %b %b",
                  entry.block,
                  word_first,
                  word_last,
                  entry.first,
                  entry.last
                  ));
          end
          if (entry.first) begin
            int delay;
            delay = cycle - block_start.pop_front();
            if (delay > FIRST_WORD_MAX) begin
              fault($sformatf(
                    "block %0d first word %0d cycles after its first beat", entry.block, delay));
            end
          end
          if (entry.last) blocks_seen++;
        end
      end else if (word_valid !== 1'b0) begin
        fault("word valid unknown");
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done        = 1'b0;
    checks      = 0;
    errors      = 0;
    cycle       = 0;
    blocks_seen = 0;
    seed        = SEED;
    rst_n       = 1'b0;
    now         = '0;
    wr_valid    = 1'b0;
    wr_first    = 1'b0;
    wr_eol      = 1'b0;
    wr_beat     = '0;
    wr_data     = '0;
    wr_soft     = '0;
    blk_shape   = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (draw(2)) @(negedge clk);

    /*verilator unroll_disable*/
    for (int block = 0; block < BLOCKS; block++) begin
      send_block(block);
    end

    repeat (tp_lat(N_MAX) + 2 * t_max(N_MAX) + 64) @(posedge clk);
    checks++;
    if (expected.size() != 0 || blocks_seen != BLOCKS) begin
      fault($sformatf(
            "%0d of %0d blocks seen, %0d words missing", blocks_seen, BLOCKS, expected.size()));
    end
    $display("%s: %0d blocks, %0d checks, %0d errors", NAME, blocks_seen, checks, errors);
    done = 1'b1;
  end

endmodule
