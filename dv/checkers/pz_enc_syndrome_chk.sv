// =============================================================================
// pz_enc_syndrome_chk.sv : zero syndromes of every encoded block
// =============================================================================

module pz_enc_syndrome_chk
  import pz_pkg::*;
#(
    parameter  int N_MAX = LINK_N_MAX,
    localparam int B_MAX = b_max(N_MAX)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // code stream, as the sink sees it
    input logic             tvalid,
    input logic             tready,
    input logic [LANES-1:0] tdata,
    input logic             tuser,
    input logic             tlast,

    // setting of the block, read on its first beat
    input code_cfg_t row_cfg,
    input code_cfg_t col_cfg
);

  // ===========================================================================
  // Field tables
  // ===========================================================================

  localparam int CODES = $clog2(B_MAX) + 1;
  localparam int PAR_W = M_MIN + CODES - 1;
  localparam int COLUMNS = LANES * B_MAX;
  localparam int BEAT_IDX_W = B_MAX > 1 ? $clog2(B_MAX) : 1;
  localparam int ROW_IDX_W = $clog2(COLUMNS);

  typedef logic [COLUMNS-1:0][PAR_W-1:0] powers_t;

  function automatic logic [PAR_W-1:0] poly_of(int code);
    case (code)
      0:       return PAR_W'(POLY_M5);
      1:       return PAR_W'(POLY_M6);
      2:       return PAR_W'(POLY_M7);
      default: return PAR_W'(POLY_M8);
    endcase
  endfunction

  // a^e for e = 0 to COLUMNS-1, written out by repeated multiplication by a
  function automatic powers_t powers(int code);
    powers_t result;
    logic [PAR_W-1:0] value;
    logic top;
    value = PAR_W'(1);
    for (int e = 0; e < COLUMNS; e++) begin
      result[e] = value;
      top       = value[M_MIN+code-1];
      value     = (value << 1) & PAR_W'((1 << (M_MIN + code)) - 1);
      if (top) value = value ^ poly_of(code);
    end
    return result;
  endfunction

  // H1 (power 1) or H3 (power 3) columns of a row beat's lanes with d beats
  // of the row after it: the last position holds the overall parity and
  // weighs 0.
  typedef logic [B_MAX-1:0][LANES-1:0][PAR_W-1:0] lane_columns_t;

  function automatic lane_columns_t lane_columns(int code, int power);
    powers_t       table_of_code;
    lane_columns_t result;
    int            order;
    table_of_code = powers(code);
    order         = (1 << (M_MIN + code)) - 1;
    for (int d = 0; d < B_MAX; d++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        result[d][lane] = (d == 0 && lane == LANES - 1) ? '0
                        : table_of_code[(power*(LANES*d+LANES-2-lane))%order];
      end
    end
    return result;
  endfunction

  lane_columns_t [CODES-1:0] lane_table;
  lane_columns_t [CODES-1:0] lane_table3;

  for (genvar code = 0; code < CODES; code++) begin : g_tables
    assign lane_table[code]  = lane_columns(code, 1);
    assign lane_table3[code] = lane_columns(code, 3);
  end

  // ===========================================================================
  // Block framing
  // ===========================================================================

  logic                  fire;
  logic                  in_block_q;
  code_cfg_t             row_cfg_q;
  code_cfg_t             col_cfg_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic [ ROW_IDX_W-1:0] row_q;

  code_cfg_t             row_now;
  code_cfg_t             col_now;
  logic [BEAT_IDX_W-1:0] beat_now;
  logic [ ROW_IDX_W-1:0] row_now_idx;
  logic [  BEAT_IDX_W:0] row_beats;
  logic [   ROW_IDX_W:0] grid_rows;
  logic [BEAT_IDX_W-1:0] beats_left;
  logic [ ROW_IDX_W-1:0] rows_left;
  logic                  row_end;
  logic                  block_end;

  assign fire        = tvalid && tready;
  assign row_now     = tuser ? row_cfg : row_cfg_q;
  assign col_now     = tuser ? col_cfg : col_cfg_q;
  assign beat_now    = tuser ? '0 : beat_q;
  assign row_now_idx = tuser ? '0 : row_q;

  // grid shape (Penzance-TPC specification, section 3)
  assign row_beats = ((BEAT_IDX_W + 1)'(1) << row_now.code)
                     - (BEAT_IDX_W + 1)'(row_now.short_len[SHORT_W-1:LANE_W]);
  assign grid_rows = ((ROW_IDX_W + 1)'(1) << (int'(col_now.code) + LANE_W))
                     - ((ROW_IDX_W + 1)'(col_now.short_len[SHORT_W-1:LANE_W]) << LANE_W);
  assign beats_left = BEAT_IDX_W'(row_beats - 1'b1) - beat_now;
  assign rows_left  = ROW_IDX_W'(grid_rows - 1'b1) - row_now_idx;
  assign row_end    = beats_left == '0;
  assign block_end  = row_end && rows_left == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      row_cfg_q  <= '0;
      col_cfg_q  <= '0;
      beat_q     <= '0;
      row_q      <= '0;
    end else if (fire) begin
      in_block_q <= !block_end;
      row_cfg_q  <= row_now;
      col_cfg_q  <= col_now;
      beat_q     <= row_end ? '0 : beat_now + 1'b1;
      row_q      <= row_end ? row_now_idx + 1'b1 : row_now_idx;
    end
  end

  // ===========================================================================
  // Syndromes
  // ===========================================================================

  // S3 is summed for every line and tested only where the line's code has
  // t = 2.
  logic [  PAR_W-1:0]              row_syn_q;
  logic [  PAR_W-1:0]              row_syn3_q;
  logic                            row_par_q;
  logic [COLUMNS-1:0][PAR_W-1:0]   col_syn_q;
  logic [COLUMNS-1:0][PAR_W-1:0]   col_syn3_q;
  logic [COLUMNS-1:0]              col_par_q;

  logic [  PAR_W-1:0]              row_syn;
  logic [  PAR_W-1:0]              row_syn3;
  logic                            row_par;
  logic [COLUMNS-1:0][PAR_W-1:0]   col_syn;
  logic [COLUMNS-1:0][PAR_W-1:0]   col_syn3;
  logic [COLUMNS-1:0]              col_par;
  logic                            short_clear;

  lane_columns_t               row_columns;
  lane_columns_t               row_columns3;
  logic [LANES-1:0][PAR_W-1:0] beat_columns;
  logic [LANES-1:0][PAR_W-1:0] beat_columns3;
  logic [PAR_W-1:0]            col_poly;
  logic                        col_weighed;

  always_comb begin
    row_columns  = lane_table[0];
    row_columns3 = lane_table3[0];
    col_poly     = poly_of(0);
    for (int code = 1; code < CODES; code++) begin
      if (int'(row_now.code) == code) begin
        row_columns  = lane_table[code];
        row_columns3 = lane_table3[code];
      end
      if (int'(col_now.code) == code) col_poly = poly_of(code);
    end
  end

  assign beat_columns  = row_columns[beats_left];
  assign beat_columns3 = row_columns3[beats_left];
  assign col_weighed   = rows_left != '0;

  // A column syndrome is summed by Horner's rule, one row at a time: the sum
  // so far is multiplied by a (a^3 for S3) and the row's bit added. After row
  // n-2 it is the syndrome, and the overall parity row n-1 weighs 0.
  function automatic logic [PAR_W-1:0] times_alpha(logic [PAR_W-1:0] value,
                                                   logic [PAR_W-1:0] poly, code_t code);
    logic [PAR_W-1:0] result;
    result = value << 1;
    if (value[M_MIN+int'(code)-1]) result = result ^ poly;
    return result & PAR_W'((1 << (M_MIN + int'(code))) - 1);
  endfunction

  function automatic logic [PAR_W-1:0] times_alpha3(logic [PAR_W-1:0] value,
                                                    logic [PAR_W-1:0] poly, code_t code);
    return times_alpha(times_alpha(times_alpha(value, poly, code), poly, code), poly, code);
  endfunction

  always_comb begin
    row_syn     = beat_now == '0 ? '0 : row_syn_q;
    row_syn3    = beat_now == '0 ? '0 : row_syn3_q;
    row_par     = beat_now == '0 ? 1'b0 : row_par_q;
    col_syn     = tuser ? '0 : col_syn_q;
    col_syn3    = tuser ? '0 : col_syn3_q;
    col_par     = tuser ? '0 : col_par_q;
    short_clear = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < B_MAX; b++) begin
        if (int'(beat_now) == b && col_weighed) begin
          col_syn[LANES*b+lane] = times_alpha(col_syn[LANES*b+lane], col_poly, col_now.code)
                                  ^ PAR_W'(tdata[lane]);
          col_syn3[LANES*b+lane] = times_alpha3(col_syn3[LANES*b+lane], col_poly, col_now.code)
                                   ^ PAR_W'(tdata[lane]);
        end
      end
      if (tdata[lane]) begin
        row_syn ^= beat_columns[lane];
        row_syn3 ^= beat_columns3[lane];
        row_par ^= 1'b1;
        for (int b = 0; b < B_MAX; b++) begin
          if (int'(beat_now) == b) begin
            col_par[LANES*b+lane] ^= 1'b1;
          end
        end
        // grid rows and positions below the shortening
        if (row_now_idx < ROW_IDX_W'(col_now.short_len[LANE_W-1:0])
            || (beat_now == '0 && LANE_W'(lane) < row_now.short_len[LANE_W-1:0])) begin
          short_clear = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_syn_q  <= '0;
      row_syn3_q <= '0;
      row_par_q  <= 1'b0;
      col_syn_q  <= '0;
      col_syn3_q <= '0;
      col_par_q  <= '0;
    end else if (fire) begin
      row_syn_q  <= row_syn;
      row_syn3_q <= row_syn3;
      row_par_q  <= row_par;
      col_syn_q  <= col_syn;
      col_syn3_q <= col_syn3;
      col_par_q  <= col_par;
    end
  end

  logic row_zero;
  logic columns_zero;
  logic first_marked;
  logic last_marked;

  assign row_zero     = row_syn == '0 && !row_par && (!row_now.t_m1 || row_syn3 == '0);
  assign columns_zero = col_syn == '0 && col_par == '0 && (!col_now.t_m1 || col_syn3 == '0);
  assign first_marked = tuser == !in_block_q;
  assign last_marked  = tlast == block_end;

`ifndef FORMAL
  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  f_row_zero_syndrome :
  assert property (@(posedge clk) !rst_n || !(fire && row_end) || row_zero);

  f_column_zero_syndrome :
  assert property (@(posedge clk) !rst_n || !(fire && block_end) || columns_zero);

  f_shortened_clear :
  assert property (@(posedge clk) !rst_n || !fire || short_clear);

  f_first_marked :
  assert property (@(posedge clk) !rst_n || !fire || first_marked);

  f_last_marked :
  assert property (@(posedge clk) !rst_n || !fire || last_marked);

  c_block_end :
  cover property (@(posedge clk) rst_n && fire && block_end);
`else
  a_row_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n) fire && row_end |-> row_zero);

  a_column_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n) fire && block_end |-> columns_zero);

  a_shortened_clear :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> short_clear);

  a_first_marked :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> first_marked);

  a_last_marked :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> last_marked);
`endif

endmodule
