// =============================================================================
// pz_out_check.sv : final syndrome check and corrected-bit count
// =============================================================================

module pz_out_check
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter int  N_MAX  = LINK_N_MAX,
    parameter type rsp_t  = eng_rsp_t,
    parameter type info_t = logic
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // E8 beats, in_first on the first beat of a block
    input logic       in_valid,
    input logic       in_first,
    // verilator lint_off UNUSEDSIGNAL
    input rsp_t       in_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input out_shape_t in_shape,
    input info_t      in_info,

    // one pulse per block, after its last beat
    output logic               result_valid,
    output logic               result_pass,
    output logic  [CORR_W-1:0] result_corrected,
    output info_t              result_info
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int B_MAX = b_max(N_MAX);
  localparam int CODES = $clog2(B_MAX) + 1;
  localparam int SLOT_W = beat_index_w(B_MAX);
  localparam int SLOTS = 1 << SLOT_W;
  localparam int SYN_W = M_MIN + CODES - 1;  // largest m of the size
  localparam int POP_W = LANE_W + 1;

  typedef logic [LANES-1:0][SYN_W-1:0] lane_table_t;
  typedef logic [SYN_W-1:0][SYN_W-1:0] shift_table_t;

  // Lane i of a beat weighs a^(31-i) in S1 and a^(3*(31-i)) in S3.
  function automatic lane_table_t lane_table(int code, int power);
    lane_table_t             table_out;
    // the bits above the size's largest m are zero
    // verilator lint_off UNUSEDSIGNAL
    logic        [M_MAX-1:0] weight;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < LANES; i++) begin
      weight       = gf_pow(code, power * (LANES - 1 - i));
      table_out[i] = weight[SYN_W-1:0];
    end
    return table_out;
  endfunction

  // images of the basis under multiplication by a^power
  function automatic shift_table_t shift_table(int code, int power);
    shift_table_t             table_out;
    // verilator lint_off UNUSEDSIGNAL
    logic         [M_MAX-1:0] image;
    // verilator lint_on UNUSEDSIGNAL
    for (int j = 0; j < SYN_W; j++) begin
      image    = '0;
      image[j] = 1'b1;
      for (int p = 0; p < power; p++) begin
        image = gf_mul_a(code, image);
      end
      table_out[j] = image[SYN_W-1:0];
    end
    return table_out;
  endfunction

  typedef lane_table_t [CODES-1:0] code_lane_tables_t;
  typedef shift_table_t [CODES-1:0] code_shift_tables_t;

  function automatic code_lane_tables_t code_lane_tables(int power);
    for (int c = 0; c < CODES; c++) begin
      code_lane_tables[c] = lane_table(c, power);
    end
  endfunction

  function automatic code_shift_tables_t code_shift_tables(int power);
    for (int c = 0; c < CODES; c++) begin
      code_shift_tables[c] = shift_table(c, power);
    end
  endfunction

  // The tables are constants, because the simulator would otherwise run the
  // field loops that build them on every cycle.
  localparam code_lane_tables_t LANE_TABLES_1 = code_lane_tables(1);
  localparam code_lane_tables_t LANE_TABLES_3 = code_lane_tables(3);
  localparam code_shift_tables_t ROW_SHIFT_1 = code_shift_tables(1);
  localparam code_shift_tables_t ROW_SHIFT_3 = code_shift_tables(3);
  localparam code_shift_tables_t COLUMN_SHIFT_1 = code_shift_tables(LANES);
  localparam code_shift_tables_t COLUMN_SHIFT_3 = code_shift_tables(3 * LANES);

  // a syndrome times a^power, as the XOR of the images of its set bits
  function automatic logic [SYN_W-1:0] shift(code_t code, code_shift_tables_t tables,
                                             logic [SYN_W-1:0] value);
    logic [SYN_W-1:0] product;
    product = '0;
    for (int c = 0; c < CODES; c++) begin
      if (code == code_t'(c)) begin
        for (int j = 0; j < SYN_W; j++) begin
          product = product ^ (tables[c][j] & {SYN_W{value[j]}});
        end
      end
    end
    return product;
  endfunction

  // XOR of the weights of the set lanes
  function automatic logic [SYN_W-1:0] lane_syndrome(code_t code, code_lane_tables_t tables,
                                                     logic [LANES-1:0] bits);
    logic [SYN_W-1:0] sum;
    sum = '0;
    for (int c = 0; c < CODES; c++) begin
      if (code == code_t'(c)) begin
        for (int i = 0; i < LANES; i++) begin
          sum = sum ^ (tables[c][i] & {SYN_W{bits[i]}});
        end
      end
    end
    return sum;
  endfunction

  // ===========================================================================
  // Stage 0: framing and masks
  // ===========================================================================

  logic       [LINE_W-1:0] column_q;
  logic       [LINE_W-1:0] column;
  out_shape_t              shape_q;
  out_shape_t              shape;
  info_t                   info_q;
  info_t                   info_done;
  logic       [ LANES-1:0] lane_live;
  logic                    column_live;
  logic                    last_column;

  assign column = in_first ? '0 : column_q;
  assign shape  = in_first ? in_shape : shape_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      shape_q  <= '0;
    end else if (in_valid) begin
      shape_q  <= shape;
      column_q <= in_rsp.eol ? column + 1'b1 : column;
    end
  end

  // The next block may start in the cycle after this one's last beat, so the
  // info is copied aside at the last beat and read two cycles later.
  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      info_q <= in_info;
    end
    if (in_valid && last_column && in_rsp.eol) begin
      info_done <= info_q;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_live[i] = in_rsp.beat != '0 || LANE_W'(i) >= shape.top_skip;
    end
  end

  assign column_live = column >= LINE_W'(shape.left_skip);
  assign last_column = column == {shape.row_beats_m1, {LANE_W{1'b1}}};

  // ===========================================================================
  // Stage 1: masked decisions
  // ===========================================================================

  logic               s1_valid;
  logic               s1_block_first;
  logic               s1_block_last;
  logic               s1_first_column;
  logic               s1_last_column;
  logic               s1_eol;
  logic  [BEAT_W-1:0] s1_beat;
  code_t              s1_col_code;
  logic               s1_col_t2;
  code_t              s1_row_code;
  logic               s1_row_t2;
  logic  [ LANES-1:0] s1_decision;
  logic  [ LANES-1:0] s1_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_block_first  <= in_first;
      s1_block_last   <= last_column && in_rsp.eol;
      s1_first_column <= column == '0;
      s1_last_column  <= last_column;
      s1_eol          <= in_rsp.eol;
      s1_beat         <= in_rsp.beat;
      s1_col_code     <= shape.col_code;
      s1_col_t2       <= shape.col_t_m1;
      s1_row_code     <= shape.row_code;
      s1_row_t2       <= shape.row_t_m1;
      for (int i = 0; i < LANES; i++) begin
        s1_decision[i] <= in_rsp.d[i] && lane_live[i] && column_live;
        s1_changed[i]  <= (in_rsp.d[i] ^ in_rsp.r[i][R_W-1]) && lane_live[i] && column_live;
      end
    end
  end

  // ===========================================================================
  // Stage 2: row accumulators, lane sums and count
  // ===========================================================================

  // One Horner accumulator per grid row and syndrome over the columns:
  // S1 = S1*a + d and S3 = S3*a^3 + d. A t = 1 row keeps S3 and ignores it.
  logic [ SLOTS-1:0][LANES-1:0][SYN_W-1:0] row_syn1;
  logic [ SLOTS-1:0][LANES-1:0][SYN_W-1:0] row_syn3;
  logic [ SLOTS-1:0][LANES-1:0]            row_par;
  logic [SLOT_W-1:0]                       s1_slot;
  logic [ LANES-1:0]                       row_bad;
  logic [ SYN_W-1:0]                       lane_sum1;
  logic [ SYN_W-1:0]                       lane_sum3;
  logic [ POP_W-1:0]                       changed_count;

  assign s1_slot = s1_beat[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_syn1 <= '0;
      row_syn3 <= '0;
      row_par  <= '0;
    end else if (s1_valid) begin
      for (int i = 0; i < LANES; i++) begin
        logic [SYN_W-1:0] decision;
        decision = {{(SYN_W - 1) {1'b0}}, s1_decision[i]};
        if (s1_first_column) begin
          row_syn1[s1_slot][i] <= decision;
          row_syn3[s1_slot][i] <= decision;
          row_par[s1_slot][i]  <= s1_decision[i];
        end else begin
          row_syn1[s1_slot][i] <= shift(s1_row_code, ROW_SHIFT_1, row_syn1[s1_slot][i]) ^ decision;
          row_syn3[s1_slot][i] <= shift(s1_row_code, ROW_SHIFT_3, row_syn3[s1_slot][i]) ^ decision;
          row_par[s1_slot][i]  <= row_par[s1_slot][i] ^ s1_decision[i];
        end
      end
    end
  end

  // The last column holds position n-1, whose H1 and H3 columns are zero, so
  // a row is a codeword when its accumulators are zero before the last column.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      row_bad[i] = row_syn1[s1_slot][i] != '0
          || (s1_row_t2 && row_syn3[s1_slot][i] != '0)
          || (row_par[s1_slot][i] ^ s1_decision[i]);
    end
  end

  assign lane_sum1 = lane_syndrome(s1_col_code, LANE_TABLES_1, s1_decision);
  assign lane_sum3 = lane_syndrome(s1_col_code, LANE_TABLES_3, s1_decision);

  always_comb begin
    changed_count = '0;
    for (int i = 0; i < LANES; i++) begin
      changed_count = changed_count + POP_W'(s1_changed[i]);
    end
  end

  logic              s2_valid;
  logic              s2_block_first;
  logic              s2_block_last;
  logic              s2_sol;
  logic              s2_eol;
  logic              s2_row_fail;
  logic              s2_last_lane;
  logic              s2_parity;
  code_t             s2_col_code;
  logic              s2_col_t2;
  logic  [SYN_W-1:0] s2_lane_sum1;
  logic  [SYN_W-1:0] s2_lane_sum3;
  logic  [POP_W-1:0] s2_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_block_first <= s1_block_first;
      s2_block_last  <= s1_block_last;
      s2_sol         <= s1_beat == '0;
      s2_eol         <= s1_eol;
      s2_row_fail    <= s1_last_column && |row_bad;
      s2_last_lane   <= s1_decision[LANES-1];
      s2_parity      <= ^s1_decision;
      s2_col_code    <= s1_col_code;
      s2_col_t2      <= s1_col_t2;
      s2_lane_sum1   <= lane_sum1;
      s2_lane_sum3   <= lane_sum3;
      s2_count       <= changed_count;
    end
  end

  // ===========================================================================
  // Stage 3: column syndromes and block result
  // ===========================================================================

  logic [ SYN_W-1:0] col_syn1_q;
  logic [ SYN_W-1:0] col_syn3_q;
  logic              col_par_q;
  logic [ SYN_W-1:0] col_syn1;
  logic [ SYN_W-1:0] col_syn3;
  logic              col_par;
  logic [ SYN_W-1:0] last_lane;
  logic              col_fail;
  logic              fail_q;
  logic              fail;
  logic [CORR_W-1:0] count_q;
  logic [CORR_W-1:0] count;

  // Lane 31 of the last beat is position n-1, which the lane tables weigh
  // by 1 where H1 and H3 hold 0, so it is taken back out at the compare.
  assign last_lane = {{(SYN_W - 1) {1'b0}}, s2_last_lane};
  assign col_syn1 = (s2_sol ? '0 : shift(s2_col_code, COLUMN_SHIFT_1, col_syn1_q)) ^ s2_lane_sum1;
  assign col_syn3 = (s2_sol ? '0 : shift(s2_col_code, COLUMN_SHIFT_3, col_syn3_q)) ^ s2_lane_sum3;
  assign col_par = (s2_sol ? 1'b0 : col_par_q) ^ s2_parity;
  assign col_fail = s2_eol
      && (col_syn1 != last_lane || (s2_col_t2 && col_syn3 != last_lane) || col_par);
  assign fail = (s2_block_first ? 1'b0 : fail_q) || col_fail || s2_row_fail;
  assign count = (s2_block_first ? '0 : count_q) + CORR_W'(s2_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_syn1_q   <= '0;
      col_syn3_q   <= '0;
      col_par_q    <= 1'b0;
      fail_q       <= 1'b0;
      count_q      <= '0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= s2_valid && s2_block_last;
      if (s2_valid) begin
        col_syn1_q <= col_syn1;
        col_syn3_q <= col_syn3;
        col_par_q <= col_par;
        fail_q    <= fail;
        count_q   <= count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_block_last) begin
      result_pass      <= !fail;
      result_corrected <= count;
      result_info      <= info_done;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_first_is_sol :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> in_rsp.sol);

  a_beat_in_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_rsp.beat <= shape.col_beats_m1
                   && in_rsp.eol == (in_rsp.beat == shape.col_beats_m1));

  a_codes_in_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_first |-> int'(in_shape.col_code) < CODES && int'(in_shape.row_code) < CODES);

  a_no_late_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> column_q <= {shape.row_beats_m1, {LANE_W{1'b1}}});

endmodule
