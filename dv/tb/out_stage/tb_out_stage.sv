// =============================================================================
// tb_out_stage.sv : output stage unit testbench
// =============================================================================
// verilator coverage_off

module tb_out_stage
  import pz_pkg::*;
#(
    parameter bit    SOFT        = 1'b1,
    parameter int    N_MAX       = LINK_N_MAX,
    // least output latency the reader needs, plus 8
    parameter int    L_OUT       = 194,
    parameter int    P_MAX       = LINK_P_MAX,
    parameter int    BEAT_DEPTH  = L_OUT + P_MAX + 64,
    parameter int    BLOCK_DEPTH = (tp_lat(N_MAX) + L_OUT + P_MAX) / 32 + 2,
    parameter int    MAX_CYCLES  = 200000,
    parameter string NAME        = "out_stage"
);

  localparam int HALF = 5;
  localparam int CODES = N_MAX == 256 ? 4 : 3;
  localparam int L_TP = tp_lat(N_MAX);
  localparam int NATURAL = L_TP + L_OUT;  // E8 first beat to due
  localparam int FIFO_DEPTH = 64;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic      [    TIME_W-1:0] now;
  logic                       in_valid;
  eng_rsp_t                   in_rsp;
  logic                       desc_valid;
  blk_desc_t                  desc;
  logic      [    TIME_W-1:0] due;
  logic      [    ITER_W-1:0] desc_iters;
  logic                       comb_taken;
  logic      [COMB_IDX_W-1:0] comb_index;
  logic                       chk_valid;
  logic                       chk_pass;
  logic                       chk_keep;
  logic                       chk_taken;
  logic      [COMB_IDX_W-1:0] chk_index;
  logic                       rep_valid;
  logic                       rep_dropped;
  logic      [COMB_IDX_W-1:0] rep_index;
  logic                       m_axis_tvalid;
  logic                       m_axis_tready;
  logic      [     LANES-1:0] m_axis_tdata;
  logic                       m_axis_tlast;
  logic      [  M_USER_W-1:0] m_axis_tuser;
  logic      [  M_SOFT_W-1:0] m_axis_tsoft;
  logic                       idle;
  logic                       overrun;
  logic                       fail;

  always #HALF clk = ~clk;

  pz_out_stage #(
      .SOFT       (SOFT),
      .N_MAX      (N_MAX),
      .L_OUT      (L_OUT),
      .P_MAX      (P_MAX),
      .BEAT_DEPTH (BEAT_DEPTH),
      .BLOCK_DEPTH(BLOCK_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (in_valid),
      .in_rsp       (in_rsp),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .due          (due),
      .desc_iters   (desc_iters),
      .comb_taken   (comb_taken),
      .comb_index   (comb_index),
      .chk_valid    (chk_valid),
      .chk_pass     (chk_pass),
      .chk_keep     (chk_keep),
      .chk_taken    (chk_taken),
      .chk_index    (chk_index),
      .rep_valid    (rep_valid),
      .rep_dropped  (rep_dropped),
      .rep_index    (rep_index),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tsoft (m_axis_tsoft),
      .idle         (idle),
      .overrun      (overrun),
      .fail         (fail)
  );

  // ===========================================================================
  // Checking
  // ===========================================================================

  int unsigned checks = 0;
  int unsigned errors = 0;
  int          cycle = 0;
  int unsigned seed = 1;

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1103515245 + 32'd12345;
    return ((seed >> 8) ^ (seed << 3)) % range;
  endfunction

  task automatic fault(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ===========================================================================
  // Component codes, from the code tables of the specification
  // ===========================================================================

  // field polynomials of m = 5 to 8, and g(x) = m1(x)*m3(x) of the t = 2 codes
  function automatic int field_poly(int code);
    case (code)
      0: return 'h25;
      1: return 'h5B;
      2: return 'h83;
      default: return 'h11D;
    endcase
  endfunction

  function automatic int generator(int code, int t);
    if (t == 1) return field_poly(code);
    case (code)
      0: return 'h769;
      1: return 'h1927;
      2: return 'h547D;
      default: return 'h16F63;
    endcase
  endfunction

  function automatic int code_k(int code, int t);
    return (32 << code) - t * (5 + code) - 1;
  endfunction

  // powers of a, a^e = alog[code][e] for 0 <= e < n - 1
  int alog[4][256];

  function automatic void fill_alog();
    /*verilator unroll_disable*/
    for (int code = 0; code < 4; code++) begin
      int value = 1;
      for (int e = 0; e < (32 << code) - 1; e++) begin
        alog[code][e] = value;
        value = value << 1;
        if ((value >> (5 + code)) != 0) value = value ^ field_poly(code);
      end
    end
  endfunction

  // h1(j) = a^(n-2-j) and h3(j) = a^(3(n-2-j)), both zero at n-1
  function automatic int h_col(int code, int power, int j);
    int n = 32 << code;
    if (j == n - 1) return 0;
    return alog[code][(power*(n-2-j))%(n-1)];
  endfunction

  // x^degree mod g(x)
  function automatic int poly_remainder(int code, int t, int degree);
    int g = generator(code, t);
    int parity_bits = t * (5 + code);
    int value = 1;
    for (int d = 0; d < degree; d++) begin
      value = value << 1;
      if ((value >> parity_bits) != 0) value = value ^ g;
    end
    return value;
  endfunction

  // ===========================================================================
  // Blocks
  // ===========================================================================

  // content of a block
  typedef enum int {
    CONTENT_CODEWORD,   // product codeword
    CONTENT_FLIPS,      // codeword with one to three flips
    CONTENT_RANDOM,     // random decisions
    CONTENT_LAST,       // codeword with one flip in the last column
    CONTENT_S3_ROWS,    // rows with S1 = 0, even parity and S3 != 0, columns codewords
    CONTENT_S3_COLUMNS  // the same with rows and columns swapped
  } content_t;

  class block_c;
    int col_t, col_code, s1, row_t, row_code, s2;
    int n1, n2, k1, k2, bc, br, t;
    int e0, due;
    content_t content;
    logic [63:0] tag;
    logic [7:0] cfg_index;
    int iterations;
    bit pass;
    int corrected;
    bit keep;
    bit taken;
    int index;
    comb_outcome_t outcome;
    // lines that fail by S3 alone, and lines of a t = 1 code that pass with S3 != 0
    int s3_rows, s3_columns;
    int s3_ignored_rows, s3_ignored_columns;
    int other_fails;
    bit grid_d[256][256];
    logic [4:0] grid_r[256][256];
    logic [6:0] grid_soft[256][256];
    bit line[256];
    bit outer_row[256];
    bit outer_col[256];
    logic [31:0] beats[$];
    logic [M_SOFT_W-1:0] beats_soft[$];

    function new(int col_code, int s1, int row_code, int s2, content_t content, int col_t = 1,
                 int row_t = 1);
      this.col_t    = col_t;
      this.col_code = col_code;
      this.s1       = s1;
      this.row_t    = row_t;
      this.row_code = row_code;
      this.s2       = s2;
      this.content  = content;
      n1            = 32 << col_code;
      n2            = 32 << row_code;
      k1            = code_k(col_code, col_t);
      k2            = code_k(row_code, row_t);
      bc            = (n1 - s1 + 31) / 32;
      br            = (n2 - s2 + 31) / 32;
      t             = 32 * bc * br;
      tag           = {draw(32'hffff_ffff), draw(32'hffff_ffff)};
      cfg_index     = 8'(draw(256));
      iterations    = int'(draw(8)) + 1;
      keep          = draw(2) == 0;
      taken         = keep && draw(4) != 0;
      index         = int'(draw(8));
      outcome       = comb_outcome_t'(draw(4));
      fill();
      expect_result();
    endfunction

    // Systematic eBCH of line: parity position n-2-e holds bit e of the
    // remainder of the information polynomial times x^(t*m) by g(x), and n-1
    // the overall parity. Information is drawn at positions s to k-1.
    function void encode_line(int code, int t, int s);
      int n = 32 << code;
      int k = code_k(code, t);
      int remainder = 0;
      bit parity = 0;
      for (int j = 0; j < n; j++) line[j] = 0;
      for (int j = s; j < k; j++) line[j] = bit'(draw(2));
      for (int j = 0; j < k; j++) if (line[j]) remainder ^= poly_remainder(code, t, n - 2 - j);
      for (int e = 0; e < t * (5 + code); e++) line[n-2-e] = bit'(remainder >> e);
      for (int j = 0; j < n - 1; j++) parity ^= line[j];
      line[n-1] = parity;
    endfunction

    function void draw_codeword(int code, int t, int s);
      bit nonzero;
      do begin
        encode_line(code, t, s);
        nonzero = 0;
        for (int j = 0; j < (32 << code); j++) nonzero |= line[j];
      end while (!nonzero);
    endfunction

    // A nonzero word with S1 = 0 and even parity but S3 != 0: a word of the
    // t = 1 code that is not a word of the t = 2 code of the same length.
    function void draw_s3_word(int code, int s);
      int s3;
      do begin
        s3 = 0;
        encode_line(code, 1, s);
        for (int j = 0; j < (32 << code); j++) if (line[j]) s3 ^= h_col(code, 3, j);
      end while (s3 == 0);
    endfunction

    function void fill();
      for (int r = 0; r < n1; r++) for (int j = 0; j < n2; j++) grid_d[r][j] = 0;
      if (content == CONTENT_RANDOM) begin
        for (int r = s1; r < n1; r++) for (int j = s2; j < n2; j++) grid_d[r][j] = bit'(draw(2));
      end else begin
        for (int r = s1; r < k1; r++) begin
          encode_line(row_code, row_t, s2);
          for (int j = 0; j < n2; j++) grid_d[r][j] = line[j];
        end
        for (int j = s2; j < n2; j++) begin
          for (int r = 0; r < k1; r++) line[r] = grid_d[r][j];
          encode_column_parity(j);
        end
        if (content == CONTENT_LAST) begin
          int row = n1 - 1 - int'(draw(8));
          grid_d[row][n2-1] = !grid_d[row][n2-1];
        end
        if (content == CONTENT_FLIPS) begin
          int flips = 1 + int'(draw(3));
          for (int f = 0; f < flips; f++) begin
            int r = s1 + int'(draw(n1 - s1));
            int j = s2 + int'(draw(n2 - s2));
            grid_d[r][j] = !grid_d[r][j];
          end
        end
        // The outer product of a codeword of one axis and an S3 word of the
        // other keeps every line of the first axis a codeword.
        if (content == CONTENT_S3_ROWS) begin
          draw_codeword(col_code, col_t, s1);
          for (int r = 0; r < n1; r++) outer_col[r] = line[r];
          draw_s3_word(row_code, s2);
          for (int j = 0; j < n2; j++) outer_row[j] = line[j];
          add_outer();
        end
        if (content == CONTENT_S3_COLUMNS) begin
          draw_s3_word(col_code, s1);
          for (int r = 0; r < n1; r++) outer_col[r] = line[r];
          draw_codeword(row_code, row_t, s2);
          for (int j = 0; j < n2; j++) outer_row[j] = line[j];
          add_outer();
        end
      end
      for (int r = 0; r < n1; r++)
      for (int j = 0; j < n2; j++) begin
        int magnitude = 1 + int'(draw(15));
        bit negative = draw(8) == 0 ? !grid_d[r][j] : grid_d[r][j];
        if (r < s1 || j < s2) negative = bit'(draw(2));  // never counted
        grid_r[r][j] = negative ? 5'(-magnitude) : 5'(magnitude);
        grid_soft[r][j] = soft_value();
      end
    endfunction

    // column j's parity from the information rows 0 to k1-1 in line
    function void encode_column_parity(int j);
      int remainder = 0;
      bit parity = 0;
      for (int r = 0; r < k1; r++)
      if (line[r]) remainder ^= poly_remainder(col_code, col_t, n1 - 2 - r);
      for (int e = 0; e < col_t * (5 + col_code); e++) grid_d[n1-2-e][j] = bit'(remainder >> e);
      for (int r = 0; r < n1 - 1; r++) parity ^= grid_d[r][j];
      grid_d[n1-1][j] = parity;
    endfunction

    function void add_outer();
      for (int r = 0; r < n1; r++)
      for (int j = 0; j < n2; j++) grid_d[r][j] ^= outer_col[r] & outer_row[j];
    endfunction

    // soft values over -63..63, the ends and zero included
    function logic [6:0] soft_value();
      case (draw(
          8
      ))
        0: return 7'd63;
        1: return 7'(-63);
        2: return 7'd0;
        default: return 7'(int'(draw(127)) - 63);
      endcase
    endfunction

    // S1, S3 and parity of a line, and whether it passes for its code
    function void judge_line(int code, int t, int length, bit is_row);
      int s1_syn = 0;
      int s3_syn = 0;
      bit parity = 0;
      for (int j = 0; j < length; j++)
      if (line[j]) begin
        s1_syn ^= h_col(code, 1, j);
        s3_syn ^= h_col(code, 3, j);
        parity ^= 1;
      end
      if (s1_syn != 0 || parity) begin
        pass = 0;
        other_fails++;
      end else if (s3_syn != 0) begin
        if (t == 2) begin
          pass = 0;
          if (is_row) s3_rows++;
          else s3_columns++;
        end else begin
          if (is_row) s3_ignored_rows++;
          else s3_ignored_columns++;
        end
      end
    endfunction

    function void expect_result();
      logic [31:0] beat = '0;
      logic [M_SOFT_W-1:0] beat_soft = '0;
      int fill_bits = 0;
      pass = 1;
      s3_rows = 0;
      s3_columns = 0;
      s3_ignored_rows = 0;
      s3_ignored_columns = 0;
      other_fails = 0;
      for (int r = 0; r < n1; r++) begin
        for (int j = 0; j < n2; j++) line[j] = grid_d[r][j];
        judge_line(row_code, row_t, n2, 1);
      end
      for (int j = 0; j < n2; j++) begin
        for (int r = 0; r < n1; r++) line[r] = grid_d[r][j];
        judge_line(col_code, col_t, n1, 0);
      end
      corrected = 0;
      for (int r = s1; r < n1; r++)
      for (int j = s2; j < n2; j++) if (grid_d[r][j] != grid_r[r][j][4]) corrected++;
      beats = {};
      beats_soft = {};
      for (int r = s1; r < k1; r++)
      for (int j = s2; j < k2; j++) begin
        beat[fill_bits] = grid_d[r][j];
        beat_soft[7*fill_bits+:7] = grid_soft[r][j];
        fill_bits++;
        if (fill_bits == 32) begin
          beats.push_back(beat);
          beats_soft.push_back(beat_soft);
          beat = '0;
          beat_soft = '0;
          fill_bits = 0;
        end
      end
      if (fill_bits != 0) begin
        beats.push_back(beat);
        beats_soft.push_back(beat_soft);
      end
    endfunction

    function int info_bits();
      return (k1 - s1) * (k2 - s2);
    endfunction

    function bit kept();
      return taken && !pass;
    endfunction

    function logic [31:0] status();
      return {cfg_index, kept() ? 3'(index) : 3'd0, kept(), 2'(outcome), 17'(corrected), pass};
    endfunction
  endclass

  block_c blocks[$];

  // ===========================================================================
  // Schedule
  // ===========================================================================

  int next_e0 = 40;

  function automatic void add_block(int col_code, int s1, int row_code, int s2, int content,
                                    int gap, int pad, int col_t = 1, int row_t = 1);
    block_c blk = new(col_code, s1, row_code, s2, content_t'(content), col_t, row_t);
    blk.e0  = next_e0 + gap;
    blk.due = blk.e0 + NATURAL + pad;
    next_e0 = blk.e0 + blk.t;
    blocks.push_back(blk);
  endfunction

  function automatic void keep_block(int block, int index);
    blocks[block].keep  = 1;
    blocks[block].taken = 1;
    blocks[block].index = index;
  endfunction

  function automatic int max_short(int code, int t = 1);
    return code_k(code, t) - 1;
  endfunction

  // every code of either t at its largest shortening, alone and against an
  // unshortened code of the other t, back to back
  function automatic void add_max_short();
    /*verilator unroll_disable*/
    for (int t = 1; t <= 2; t++)
    for (int code = 0; code < CODES; code++) begin
      add_block(code, max_short(code, t), code, max_short(code, t), code % 3, 0, 0, t, t);
      add_block(code, max_short(code, t), CODES - 1, 0, 0, 0, 0, t, 3 - t);
      add_block(CODES - 1, 0, code, max_short(code, t), 1, 0, 0, 3 - t, t);
    end
  endfunction

  function automatic int random_short(int code, int t);
    int k = code_k(code, t);
    case (draw(
        4
    ))
      0: return 0;
      1: return k - 1;
      default: return int'(draw(k));
    endcase
  endfunction

  function automatic void add_random(int count, int pad);
    for (int i = 0; i < count; i++) begin
      int col_code = int'(draw(CODES));
      int row_code = int'(draw(CODES));
      int col_t = 1 + int'(draw(2));
      int row_t = 1 + int'(draw(2));
      add_block(col_code, random_short(col_code, col_t), row_code, random_short(row_code, row_t),
                int'(draw(3)), draw(4) == 0 ? int'(draw(40)) : 0, pad, col_t, row_t);
    end
  endfunction

  // Blocks whose only nonzero syndrome is S3, in rows or in columns. On a
  // t = 2 axis they fail, and on a t = 1 axis they pass, since S3 is not
  // part of a t = 1 check.
  function automatic void add_s3_cases();
    /*verilator unroll_disable*/
    for (int code = 0; code < CODES; code++)
    for (int t = 1; t <= 2; t++) begin
      int other = int'(draw(CODES));
      int other_t = 1 + int'(draw(2));
      add_block(other, int'(draw(code_k(other, other_t) / 2)), code, int'(draw(code_k(code, t) / 2
                )), CONTENT_S3_ROWS, 0, 0, other_t, t);
      add_block(code, int'(draw(code_k(code, t) / 2)), other, int'(draw(code_k(other, other_t) / 2
                )), CONTENT_S3_COLUMNS, 0, 0, t, other_t);
    end
  endfunction

  // sink ready pattern
  int stall_from[$];
  int stall_to  [$];

  function automatic bit sink_ready(int at);
    foreach (stall_from[i]) if (at >= stall_from[i] && at < stall_to[i]) return 0;
    return 1;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int drive_index = 0;

  always @(negedge clk) begin
    in_valid      <= 1'b0;
    desc_valid    <= 1'b0;
    in_rsp        <= '0;
    comb_taken    <= 1'(draw(2));
    comb_index    <= 3'(draw(8));
    desc_iters    <= ITER_W'(draw(16));
    m_axis_tready <= sink_ready(cycle);
    while (drive_index < blocks.size() && cycle >= blocks[drive_index].e0 + blocks[drive_index].t)
    drive_index++;
    if (drive_index < blocks.size() && cycle >= blocks[drive_index].e0) begin
      automatic block_c blk = blocks[drive_index];
      automatic int q = cycle - blk.e0;
      automatic int x = q / blk.bc;
      automatic int b = q % blk.bc;
      automatic eng_rsp_t rsp = '0;
      rsp.sol  = b == 0;
      rsp.eol  = b == blk.bc - 1;
      rsp.beat = 3'(b);
      rsp.seq  = 8'(drive_index);
      /*verilator unroll_disable*/
      for (int i = 0; i < LANES; i++) begin
        automatic int r = blk.n1 - 32 * blk.bc + 32 * b + i;
        automatic int j = blk.n2 - 32 * blk.br + x;
        rsp.d[i] = blk.grid_d[r][j];
        rsp.r[i] = blk.grid_r[r][j];
        rsp.soft_value[i] = blk.grid_soft[r][j];
        rsp.w[i] = 6'(draw(64));
      end
      in_valid <= 1'b1;
      in_rsp   <= rsp;
      if (q == 0) begin
        automatic blk_desc_t d = '0;
        d.seq               = 8'(drive_index);
        d.cfg.col.t_m1      = 1'(blk.col_t - 1);
        d.cfg.col.code      = code_t'(blk.col_code);
        d.cfg.col.short_len = 8'(blk.s1);
        d.cfg.row.t_m1      = 1'(blk.row_t - 1);
        d.cfg.row.code      = code_t'(blk.row_code);
        d.cfg.row.short_len = 8'(blk.s2);
        d.cfg.cfg_index     = blk.cfg_index;
        d.tag               = blk.tag;
        d.comb.keep         = blk.keep;
        d.comb.outcome      = blk.outcome;
        desc_valid <= 1'b1;
        comb_taken <= blk.taken;
        comb_index <= 3'(blk.index);
        desc_iters <= ITER_W'(blk.iterations);
        desc       <= d;
        due        <= TIME_W'(blk.due);
      end
    end
  end

  assign now = TIME_W'(cycle);

  // ===========================================================================
  // Reference of the release and the output FIFO
  // ===========================================================================

  typedef struct {
    logic [31:0]         data;
    logic [M_SOFT_W-1:0] soft_fields;
    bit                  last;
    bit                  first;
    bit                  truncated;
    int                  block;
    int                  data_bits;
  } out_beat_t;

  out_beat_t model_fifo[$];
  int release_index = 0;
  int release_beat = 0;
  bit release_cut = 0;
  int expect_overruns = 0;
  int expect_fails = 0;
  int seen_overruns = 0;
  int seen_fails = 0;
  int cut_first = 0;
  int cut_middle = 0;
  int cut_last = 0;
  int frames_done = 0;
  int presented = 0;
  int idle_high = 0;
  int idle_low = 0;
  int first_beats_on_time = 0;
  int soft_checks = 0;
  int soft_padded = 0;
  int check_index = 0;
  int kept_sent = 0;
  int kept_dropped = 0;
  int kept_statuses = 0;

  // status [31:0], tag [95:32] and iterations [100:97] on a first beat only,
  // truncated [96] on a cut frame's last beat
  int iterations_seen[9];

  function automatic logic [M_USER_W-1:0] expected_user(out_beat_t beat);
    logic [M_USER_W-1:0] user = '0;
    if (beat.first) begin
      user[95:0]   = {blocks[beat.block].tag, blocks[beat.block].status()};
      user[100:97] = 4'(blocks[beat.block].iterations);
    end
    user[96] = beat.truncated;
    return user;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit pop;
      automatic bit is_full;
      automatic bit expect_idle;
      automatic bit expect_rep;
      automatic bit expect_dropped;
      automatic int expect_rep_index;

      // A block is held from the cycle after its first beat until its last
      // beat has been released or dropped and its frame has left the FIFO.
      while (presented < blocks.size() && blocks[presented].e0 < cycle) presented++;
      expect_idle = presented == release_index && model_fifo.size() == 0;
      checks++;
      if (idle !== expect_idle) fault($sformatf("idle %b, expected %b", idle, expect_idle));
      if (expect_idle) idle_high++;
      else idle_low++;

      // Without soft output the port stays zero in every cycle.
      if (!SOFT) begin
        checks++;
        if (m_axis_tsoft !== '0) fault($sformatf("soft port %h without soft output", m_axis_tsoft));
      end

      // compare this cycle's outputs
      if (m_axis_tvalid !== (model_fifo.size() != 0)) begin
        fault($sformatf("tvalid %b, expected %b", m_axis_tvalid, model_fifo.size() != 0));
      end else if (m_axis_tvalid) begin
        automatic out_beat_t head = model_fifo[0];
        checks++;
        if (head.first && m_axis_tready) iterations_seen[blocks[head.block].iterations]++;
        if (m_axis_tdata !== head.data || m_axis_tlast !== head.last
            || m_axis_tuser !== expected_user(
                head
            )) begin
          fault($sformatf(
                "block %0d beat: data %h last %b user %h, expected %h %b %h",
                head.block,
                m_axis_tdata,
                m_axis_tlast,
                m_axis_tuser,
                head.data,
                head.last,
                expected_user(
                    head
                )
                ));
        end
        if (SOFT) begin
          soft_checks++;
          if (head.last && head.data_bits < 32) soft_padded++;
          /*verilator unroll_disable*/
          for (int i = 0; i < LANES; i++) begin
            if (m_axis_tsoft[7*i+:7] !== head.soft_fields[7*i+:7]) begin
              fault($sformatf(
                    "block %0d beat: soft field %0d is %h, expected %h",
                    head.block,
                    i,
                    m_axis_tsoft[7*i+:7],
                    head.soft_fields[7*i+:7]
                    ));
            end
          end
        end
      end
      seen_overruns += int'(overrun);
      seen_fails += int'(fail);

      // final check results, one per block in order
      if (chk_valid === 1'b1) begin
        checks++;
        if (check_index >= blocks.size()) begin
          fault("check result with no block");
        end else begin
          automatic block_c blk = blocks[check_index];
          if (chk_pass !== blk.pass || chk_keep !== blk.keep || chk_taken !== blk.taken
              || chk_index !== 3'(blk.index)) begin
            fault($sformatf(
                  "block %0d check: pass %b keep %b taken %b index %0d, expected %b %b %b %0d",
                  check_index,
                  chk_pass,
                  chk_keep,
                  chk_taken,
                  chk_index,
                  blk.pass,
                  blk.keep,
                  blk.taken,
                  blk.index
                  ));
          end
          if (blk.kept()) kept_statuses++;
        end
        check_index++;
      end else if (chk_valid !== 1'b0) begin
        fault("chk_valid unknown");
      end

      // FIFO pop, then the beat released in this cycle
      pop = model_fifo.size() != 0 && m_axis_tready;
      is_full = model_fifo.size() == FIFO_DEPTH && !pop;
      if (pop) begin
        if (model_fifo[0].last) frames_done++;
        void'(model_fifo.pop_front());
      end
      expect_rep = 0;
      expect_dropped = 0;
      expect_rep_index = 0;
      if (release_index < blocks.size() && cycle >= blocks[release_index].due - 1) begin
        automatic block_c blk = blocks[release_index];
        automatic int j = release_beat;
        automatic bit last = j == blk.beats.size() - 1;
        if (j == 0 && blk.kept()) begin
          expect_rep = 1;
          expect_dropped = is_full;
          expect_rep_index = blk.index;
          if (is_full) kept_dropped++;
          else kept_sent++;
        end
        if (!release_cut) begin
          if (is_full) begin
            release_cut = 1;
            expect_overruns++;
            if (j == 0) cut_first++;
            else if (last) cut_last++;
            else cut_middle++;
            if (j != 0) begin
              model_fifo[model_fifo.size()-1].last = 1;
              model_fifo[model_fifo.size()-1].truncated = 1;
            end
          end else begin
            model_fifo.push_back('{data: blk.beats[j], soft_fields: blk.beats_soft[j],
                                 last: last, first: j == 0, truncated: 0, block: release_index,
                                 data_bits: last ? blk.info_bits() - 32 * j : 32});
            if (j == 0) begin
              if (!blk.pass) expect_fails++;
              if (model_fifo.size() == 1 && pop == 0) first_beats_on_time++;
            end
          end
        end
        release_beat++;
        if (last) begin
          release_index++;
          release_beat = 0;
          release_cut  = 0;
        end
      end

      // kept frames reported as they start, sent or dropped whole
      checks++;
      if (rep_valid !== expect_rep) begin
        fault($sformatf("rep_valid %b, expected %b", rep_valid, expect_rep));
      end else if (expect_rep && (rep_dropped !== expect_dropped
                                  || rep_index !== 3'(expect_rep_index))) begin
        fault($sformatf(
              "kept frame of block %0d: dropped %b index %0d, expected %b %0d",
              release_index,
              rep_dropped,
              rep_index,
              expect_dropped,
              expect_rep_index
              ));
      end
    end
    cycle <= cycle + 1;
  end

  // tvalid of an uncongested first beat rises exactly at due
  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && model_fifo.size() != 0 && model_fifo[0].first
        && blocks[model_fifo[0].block].due == cycle) begin
      checks++;
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  int stall_block;
  int first_lowered;

  function automatic void link_blocks();
    // mixed codes and shortenings, back to back, sink always ready
    add_random(24, 0);

    // worst shortening pairs for the reader, back to back
    add_block(2, 1, 2, 31, 0, 0, 0);
    add_block(0, 25, 0, 25, 0, 0, 0);
    add_block(2, 119, 2, 119, 1, 0, 0);
    add_block(2, 31, 2, 119, 0, 0, 0);
    add_block(2, 119, 2, 31, 2, 0, 0);
    add_block(2, 0, 2, 0, 0, 0, 0);
    add_block(0, 0, 2, 118, 0, 0, 0);
    add_block(2, 0, 0, 0, 1, 0, 0);
    add_block(1, 33, 2, 97, 0, 0, 0);
    add_block(2, 0, 1, 7, 3, 0, 0);
    add_block(0, 3, 0, 0, 3, 0, 0);
    add_block(1, 40, 2, 100, 3, 0, 0);
    add_block(2, 1, 2, 31, 0, 0, 0, 1, 2);
    add_block(2, 1, 2, 31, 0, 0, 0, 2, 2);
    add_block(2, 0, 2, 0, 1, 0, 0, 2, 2);
    add_block(2, 0, 2, 0, 0, 0, 0, 1, 2);
    add_block(0, 20, 0, 20, 0, 0, 0, 2, 2);
    add_block(2, 112, 2, 112, 1, 0, 0, 2, 2);
    add_block(1, 7, 2, 30, 2, 0, 0, 2, 1);
    add_max_short();
    add_s3_cases();

    // a 64-cycle stall inside a long frame, absorbed by the FIFO
    add_block(2, 0, 2, 0, 0, 0, 0);
    stall_block = blocks.size() - 1;
    stall_from.push_back(blocks[stall_block].due + 20);
    stall_to.push_back(blocks[stall_block].due + 20 + FIFO_DEPTH);
    add_block(2, 119, 2, 119, 0, 300, 0);

    // cut in the middle: a 100-beat frame under a long stall
    add_block(2, 20, 2, 88, 0, 400, 0);
    stall_from.push_back(blocks[blocks.size()-1].due);
    stall_to.push_back(blocks[blocks.size()-1].due + 200);

    // cut on the last beat: 65 beats under a long stall
    add_block(2, 55, 2, 88, 0, 600, 0);
    stall_from.push_back(blocks[blocks.size()-1].due);
    stall_to.push_back(blocks[blocks.size()-1].due + 200);

    // cut on a first beat: 64 beats fill the FIFO, the next frame is dropped
    // and it was kept, then a kept frame right after is sent
    add_block(2, 56, 2, 88, 0, 600, 0);
    stall_from.push_back(blocks[blocks.size()-1].due);
    add_block(0, 0, 0, 0, 2, 0, 0);
    keep_block(blocks.size() - 1, 5);
    add_block(2, 100, 1, 40, 1, 0, 0);
    keep_block(blocks.size() - 1, 7);
    stall_to.push_back(blocks[blocks.size()-1].due + 2);

    // constant delay at the largest pad, then a lower pad after an idle gap
    add_random(10, P_MAX);
    add_block(2, 1, 2, 31, 0, 0, P_MAX);
    add_random(8, 300);
    first_lowered = blocks.size() - 8;
    blocks[first_lowered].e0 = blocks[first_lowered].e0 + P_MAX;
    for (int i = first_lowered; i < blocks.size(); i++) begin
      if (i > first_lowered) blocks[i].e0 = blocks[i-1].e0 + blocks[i-1].t;
      blocks[i].due = blocks[i].e0 + NATURAL + 300;
    end
    add_random(12, 0);
    for (int i = blocks.size() - 12; i < blocks.size(); i++) begin
      blocks[i].e0  = blocks[i-1].e0 + blocks[i-1].t + (i == blocks.size() - 12 ? 400 : 0);
      blocks[i].due = blocks[i].e0 + NATURAL;
    end
  endfunction

  function automatic void terminal_blocks();
    // mixed codes and shortenings, back to back, sink always ready
    add_random(16, 0);

    // the largest packing lead, full and fully shortened blocks, back to back
    add_block(3, 1, 3, 31, 0, 0, 0);
    add_block(3, 0, 3, 0, 1, 0, 0);
    add_block(3, 246, 3, 246, 0, 0, 0);
    add_block(3, 31, 3, 246, 2, 0, 0);
    add_block(0, 25, 3, 31, 0, 0, 0);
    add_block(3, 100, 0, 0, 3, 0, 0);
    add_block(2, 1, 3, 200, 1, 0, 0);
    add_block(3, 33, 1, 7, 3, 0, 0);
    add_block(3, 1, 3, 31, 2, 0, 0);
    add_block(3, 1, 3, 31, 0, 0, 0, 2, 2);
    add_block(3, 0, 3, 0, 1, 0, 0, 2, 2);
    add_block(3, 238, 3, 238, 0, 0, 0, 2, 2);
    add_block(3, 0, 2, 0, 3, 0, 0, 2, 1);
    add_max_short();
    add_s3_cases();

    // the largest blocks back to back, so that every bank address is in use
    /*verilator unroll_disable*/
    for (int content = 0; content < 4; content++) add_block(3, 0, 3, 0, content, 0, 0);

    // a 64-cycle stall inside a long frame, absorbed by the FIFO
    add_block(3, 0, 3, 0, 0, 0, 0);
    stall_block = blocks.size() - 1;
    stall_from.push_back(blocks[stall_block].due + 700);
    stall_to.push_back(blocks[stall_block].due + 700 + FIFO_DEPTH);
    add_block(3, 246, 3, 246, 0, 300, 0);

    // cut in the middle: a 400-beat frame under a long stall
    add_block(3, 120, 3, 150, 0, 400, 0);
    stall_from.push_back(blocks[blocks.size()-1].due + 100);
    stall_to.push_back(blocks[blocks.size()-1].due + 600);

    // cut on the last beat: 65 beats under a long stall
    add_block(2, 55, 2, 88, 0, 800, 0);
    stall_from.push_back(blocks[blocks.size()-1].due);
    stall_to.push_back(blocks[blocks.size()-1].due + 200);

    // cut on a first beat: 64 beats fill the FIFO, the next frame is dropped
    // and it was kept, then a kept frame right after is sent
    add_block(2, 56, 2, 88, 0, 600, 0);
    stall_from.push_back(blocks[blocks.size()-1].due);
    add_block(0, 0, 0, 0, 2, 0, 0);
    keep_block(blocks.size() - 1, 3);
    add_block(3, 200, 1, 40, 1, 0, 0);
    keep_block(blocks.size() - 1, 0);
    stall_to.push_back(blocks[blocks.size()-1].due + 2);

    // constant delay at the largest pad, then the natural latency after an
    // idle gap as long as the pad
    add_random(4, P_MAX);
    add_block(3, 1, 3, 31, 0, 0, P_MAX);
    add_random(6, 0);
    first_lowered = blocks.size() - 6;
    blocks[first_lowered].e0 = blocks[first_lowered].e0 + P_MAX;
    for (int i = first_lowered; i < blocks.size(); i++) begin
      if (i > first_lowered) blocks[i].e0 = blocks[i-1].e0 + blocks[i-1].t;
      blocks[i].due = blocks[i].e0 + NATURAL;
    end

    // eight column beats (Bc = 8) from first beats on both cycle parities
    next_e0 = blocks[blocks.size()-1].e0 + blocks[blocks.size()-1].t;
    add_block(3, 0, 3, 0, 0, 1, 0);
    add_block(3, 31, 2, 0, 1, 0, 0);
    add_block(3, 0, 3, 0, 2, 1, 0);
    add_block(3, 5, 0, 0, 0, 0, 0);
    add_block(3, 0, 1, 3, 0, 3, 0);
    add_block(3, 0, 3, 0, 0, 0, 0);
  endfunction

  // Each S3 block must be what its construction claims, judged by the
  // reference alone: on a t = 2 axis it fails by S3 and nothing else, and on
  // a t = 1 axis it passes with S3 != 0 on some line.
  task automatic check_s3_cases();
    int fail_rows = 0;
    int fail_columns = 0;
    int pass_rows = 0;
    int pass_columns = 0;
    int codewords_t2 = 0;
    foreach (blocks[b]) begin
      if (blocks[b].content == CONTENT_CODEWORD) begin
        checks++;
        if (!blocks[b].pass) fault($sformatf("block %0d: a product codeword fails", b));
        if (blocks[b].col_t == 2 && blocks[b].row_t == 2) codewords_t2++;
      end
    end
    foreach (blocks[b]) begin
      automatic block_c blk = blocks[b];
      automatic bit by_rows = blk.content == CONTENT_S3_ROWS;
      automatic int t = by_rows ? blk.row_t : blk.col_t;
      automatic int s3_lines = by_rows ? blk.s3_rows : blk.s3_columns;
      automatic int ignored = by_rows ? blk.s3_ignored_rows : blk.s3_ignored_columns;
      if (blk.content != CONTENT_S3_ROWS && blk.content != CONTENT_S3_COLUMNS) continue;
      checks++;
      if (blk.other_fails != 0 || (by_rows ? blk.s3_columns : blk.s3_rows) != 0
          || (t == 2 ? s3_lines == 0 || blk.pass : ignored == 0 || !blk.pass)) begin
        fault($sformatf(
              "block %0d: S3 %s case, t = %0d, other fails %0d, S3 lines %0d, ignored %0d, pass %b",
              b,
              by_rows ? "row" : "column",
              t,
              blk.other_fails,
              s3_lines,
              ignored,
              blk.pass
              ));
      end else if (t == 2) begin
        if (by_rows) fail_rows++;
        else fail_columns++;
      end else begin
        if (by_rows) pass_rows++;
        else pass_columns++;
      end
    end
    $display("product codewords with t = 2 on both axes %0d", codewords_t2);
    $display("S3 alone: rows fail %0d, columns fail %0d, t = 1 rows pass %0d, columns pass %0d",
             fail_rows, fail_columns, pass_rows, pass_columns);
    checks++;
    if (codewords_t2 == 0 || fail_rows == 0 || fail_columns == 0 || pass_rows == 0
        || pass_columns == 0) begin
      fault("an S3 case is missing");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // a falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid = 1'b0;
    desc_valid = 1'b0;
    m_axis_tready = 1'b1;

    fill_alog();
    if (N_MAX == TERM_N_MAX) terminal_blocks();
    else link_blocks();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (release_index == blocks.size() && model_fifo.size() == 0 || cycle > MAX_CYCLES);
    repeat (10) @(posedge clk);

    if (release_index != blocks.size()) fault("timeout before every block was released");
    checks++;
    if (seen_overruns != expect_overruns) begin
      fault($sformatf("overrun pulses %0d, expected %0d", seen_overruns, expect_overruns));
    end
    checks++;
    if (seen_fails != expect_fails) begin
      fault($sformatf("fail pulses %0d, expected %0d", seen_fails, expect_fails));
    end
    checks++;
    if (cut_first == 0 || cut_middle == 0 || cut_last == 0) begin
      fault($sformatf(
            "cuts first %0d middle %0d last %0d, each expected", cut_first, cut_middle, cut_last));
    end
    $display("blocks %0d frames %0d fails %0d first beats on time %0d", blocks.size(), frames_done,
             expect_fails, first_beats_on_time);
    $display("cuts at a first beat %0d, a middle beat %0d, a last beat %0d", cut_first, cut_middle,
             cut_last);
    if (SOFT) begin
      $display("soft fields checked in %0d cycles, %0d of them on a zero-padded beat", soft_checks,
               soft_padded);
      checks++;
      if (soft_checks == 0 || soft_padded == 0) begin
        fault($sformatf("soft beats %0d, padded %0d, both expected", soft_checks, soft_padded));
      end
    end
    $display("kept frames sent %0d, dropped %0d, kept statuses %0d", kept_sent, kept_dropped,
             kept_statuses);
    check_s3_cases();
    checks++;
    for (int i = 1; i <= 8; i++) begin
      if (iterations_seen[i] == 0) fault($sformatf("no first beat with %0d iterations", i));
    end
    $display("first beats sent with 1 to 8 iterations: %0d %0d %0d %0d %0d %0d %0d %0d",
             iterations_seen[1], iterations_seen[2], iterations_seen[3], iterations_seen[4],
             iterations_seen[5], iterations_seen[6], iterations_seen[7], iterations_seen[8]);
    checks++;
    if (check_index != blocks.size()) begin
      fault($sformatf("%0d check results, expected %0d", check_index, blocks.size()));
    end
    checks++;
    if (kept_sent == 0 || kept_dropped == 0 || kept_sent + kept_dropped != kept_statuses) begin
      fault($sformatf(
            "kept frames sent %0d and dropped %0d of %0d, both expected",
            kept_sent,
            kept_dropped,
            kept_statuses
            ));
    end
    checks++;
    if (idle_high == 0 || idle_low == 0) begin
      fault($sformatf("idle high in %0d cycles and low in %0d, both expected", idle_high, idle_low
            ));
    end
    if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

endmodule
