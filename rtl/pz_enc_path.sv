// =============================================================================
// pz_enc_path.sv : encoder lane placement, row and column parity
// =============================================================================

module pz_enc_path
  import pz_pkg::*;
  import pz_bch2_pkg::*;
#(
    parameter  int N_MAX  = LINK_N_MAX,
    localparam int B_MAX  = b_max(N_MAX),
    localparam int CODES  = $clog2(B_MAX) + 1,
    localparam int PAR_W  = 2 * (M_MIN + CODES - 1),
    localparam int BIDX_W = B_MAX > 1 ? $clog2(B_MAX) : 1
) (
    input logic clk,
    input logic rst_n,

    // issued grid beat
    input logic                in_valid,
    input logic  [        1:0] in_kind,
    input logic  [ LANE_W-1:0] in_lo,
    input logic  [   LANE_W:0] in_hi,
    input logic                in_row_first,
    input logic                in_row_last,
    input logic                in_col_first,
    input logic  [ BIDX_W-1:0] in_beat,
    input logic                in_sob,
    input logic                in_eob,
    input code_t               in_row_code,
    input logic                in_row_t_m1,
    input code_t               in_col_code,
    input logic                in_col_t_m1,
    input logic  [        5:0] in_offset,
    input logic  [2*LANES-1:0] in_window,

    // grid beat to the output queue
    output logic             out_valid,
    output logic [LANES-1:0] out_data,
    output logic             out_sob,
    output logic             out_eob
);

  // ===========================================================================
  // Beat kinds and field constants
  // ===========================================================================

  localparam logic [1:0] KIND_ZERO = 2'd0;  // shortened row
  localparam logic [1:0] KIND_INFO = 2'd1;  // information row
  localparam logic [1:0] KIND_CPAR = 2'd2;  // column BCH parity row
  localparam logic [1:0] KIND_COVR = 2'd3;  // column overall parity row

  // A code is named by its index {t_m1, size} (4 for (32,21)). Only sizes
  // below CODES reach the logic, so a build at N_MAX = 128 holds no m = 8
  // term.
  localparam int INDEX_W = CODE_IDX_W;
  localparam int INDICES = 1 << INDEX_W;

  function automatic int index_m(int code);
    return M_MIN + code % 4;
  endfunction

  // LFSR length, m for t = 1 and 2m for t = 2
  function automatic int index_degree(int code);
    return (code / 4 + 1) * index_m(code);
  endfunction

  function automatic logic index_built(int code);
    return code % 4 < CODES;
  endfunction

  // generator polynomial without its x^degree term
  function automatic logic [PAR_W-1:0] code_poly(int code);
    logic [GEN2_W-1:0] mask;
    mask = GEN2_W'((1 << index_degree(code)) - 1);
    case (code)
      0:       return PAR_W'(POLY_M5);
      1:       return PAR_W'(POLY_M6);
      2:       return PAR_W'(POLY_M7);
      3:       return PAR_W'(POLY_M8);
      4:       return PAR_W'(GEN2_M5 & mask);
      5:       return PAR_W'(GEN2_M6 & mask);
      6:       return PAR_W'(GEN2_M7 & mask);
      7:       return PAR_W'(GEN2_M8 & mask);
      default: return '0;
    endcase
  endfunction

  // x^e mod g, right-aligned in PAR_W bits
  function automatic logic [PAR_W-1:0] x_power(int code, int e);
    int degree;
    logic [PAR_W-1:0] r;
    logic top;
    degree = index_degree(code);
    r = PAR_W'(1);
    for (int i = 0; i < e; i++) begin
      top = r[degree-1];
      r   = (r << 1) & PAR_W'((1 << degree) - 1);
      if (top) r = r ^ code_poly(code);
    end
    return r;
  endfunction

  // Lane i of a row beat weighs x^(30-i), so that after the row's last beat
  // the state is the remainder over positions 0 to n-2. Lane 31 takes x^-1,
  // which is x^(2^m - 2) for either t, because m1(x) and m3(x) both divide
  // x^(2^m - 1) + 1.
  typedef logic [LANES-1:0][PAR_W-1:0] lane_terms_t;
  typedef logic [PAR_W-1:0][PAR_W-1:0] state_terms_t;

  function automatic lane_terms_t lane_terms(int code);
    lane_terms_t terms;
    int order;
    order = (1 << index_m(code)) - 1;
    for (int i = 0; i < LANES; i++) begin
      terms[i] = x_power(code, (30 - i + order) % order);
    end
    return terms;
  endfunction

  // state bit e times x^32
  function automatic state_terms_t state_terms(int code);
    state_terms_t terms;
    for (int e = 0; e < PAR_W; e++) begin
      terms[e] = e < index_degree(code) ? x_power(code, e + LANES) : '0;
    end
    return terms;
  endfunction

  // ===========================================================================
  // Stage 2: lane placement
  // ===========================================================================

  // Lane j takes window bit j + offset - lo, so a single rotate of the
  // 64-bit window places the bits, and the lane range masks the rest.
  logic [        5:0] rotate;
  logic [3*LANES-1:0] doubled;
  logic [  LANES-1:0] rotated;
  logic [  LANES-1:0] lane_mask;

  assign rotate  = in_offset - 6'(in_lo);
  assign doubled = {in_window[LANES-1:0], in_window};
  assign rotated = doubled[{1'b0, rotate}+:LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask[lane] = in_kind == KIND_INFO && (LANE_W + 1)'(lane) >= (LANE_W + 1)'(in_lo)
                        && (LANE_W + 1)'(lane) < in_hi;
    end
  end

  logic               place_valid_q;
  logic [        1:0] place_kind_q;
  logic               place_row_first_q;
  logic               place_row_last_q;
  logic               place_col_first_q;
  logic [ BIDX_W-1:0] place_beat_q;
  logic               place_sob_q;
  logic               place_eob_q;
  logic [INDEX_W-1:0] place_row_index_q;
  logic [INDEX_W-1:0] place_col_index_q;
  logic [  LANES-1:0] place_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      place_kind_q      <= in_kind;
      place_row_first_q <= in_row_first;
      place_row_last_q  <= in_row_last;
      place_col_first_q <= in_col_first;
      place_beat_q      <= in_beat;
      place_sob_q       <= in_sob;
      place_eob_q       <= in_eob;
      place_row_index_q <= {in_row_t_m1, in_row_code};
      place_col_index_q <= {in_col_t_m1, in_col_code};
      place_data_q      <= rotated & lane_mask;
    end
  end

  // ===========================================================================
  // Stage 3: LFSR input term
  // ===========================================================================

  logic [INDICES-1:0][PAR_W-1:0] code_term;
  logic [  PAR_W-1:0]            term;

  for (genvar code = 0; code < INDICES; code++) begin : g_term
    if (index_built(code)) begin : g_built
      localparam lane_terms_t TERMS = lane_terms(code);

      always_comb begin
        code_term[code] = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          code_term[code] ^= TERMS[lane] & {PAR_W{place_data_q[lane]}};
        end
      end
    end else begin : g_absent
      assign code_term[code] = '0;
    end
  end

  assign term = code_term[place_row_index_q];

  logic               term_valid_q;
  logic [        1:0] term_kind_q;
  logic               term_row_first_q;
  logic               term_row_last_q;
  logic               term_col_first_q;
  logic [ BIDX_W-1:0] term_beat_q;
  logic               term_sob_q;
  logic               term_eob_q;
  logic [INDEX_W-1:0] term_row_index_q;
  logic [INDEX_W-1:0] term_col_index_q;
  logic [  LANES-1:0] term_data_q;
  logic [  PAR_W-1:0] term_q;
  logic               term_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= place_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (place_valid_q) begin
      term_kind_q      <= place_kind_q;
      term_row_first_q <= place_row_first_q;
      term_row_last_q  <= place_row_last_q;
      term_col_first_q <= place_col_first_q;
      term_beat_q      <= place_beat_q;
      term_sob_q       <= place_sob_q;
      term_eob_q       <= place_eob_q;
      term_row_index_q <= place_row_index_q;
      term_col_index_q <= place_col_index_q;
      term_data_q      <= place_data_q;
      term_q           <= term;
      term_parity_q    <= ^place_data_q;
    end
  end

  // ===========================================================================
  // Stage 4: row LFSR and parity insertion
  // ===========================================================================

  logic [INDICES-1:0][PAR_W-1:0] code_shift;
  logic [INDICES-1:0][PAR_W-1:0] code_degree_mask;
  logic [  PAR_W-1:0]            row_state_q;
  logic                          row_parity_q;
  logic [  PAR_W-1:0]            row_state;
  logic                          row_parity;
  logic [  LANES-1:0]            row_data;
  logic                          row_info;
  logic [  PAR_W-1:0]            shifted;
  logic [  PAR_W-1:0]            degree_mask;

  for (genvar code = 0; code < INDICES; code++) begin : g_shift
    if (index_built(code)) begin : g_built
      localparam state_terms_t TERMS = state_terms(code);

      always_comb begin
        code_shift[code] = '0;
        for (int e = 0; e < PAR_W; e++) begin
          code_shift[code] ^= TERMS[e] & {PAR_W{row_state_q[e]}};
        end
      end

      assign code_degree_mask[code] = PAR_W'((1 << index_degree(code)) - 1);
    end else begin : g_absent
      assign code_shift[code]       = '0;
      assign code_degree_mask[code] = '0;
    end
  end

  assign row_info    = term_valid_q && term_kind_q == KIND_INFO;
  assign shifted     = code_shift[term_row_index_q];
  assign degree_mask = code_degree_mask[term_row_index_q];

  assign row_state   = (term_row_first_q ? '0 : shifted) ^ term_q;
  assign row_parity  = (term_row_first_q ? 1'b0 : row_parity_q) ^ term_parity_q;

  // parity bit e goes to lane 30 - e, the overall parity to lane 31
  always_comb begin
    row_data = term_data_q;
    if (term_kind_q == KIND_INFO && term_row_last_q) begin
      for (int e = 0; e < PAR_W; e++) begin
        if (degree_mask[e]) begin
          row_data[LANES-2-e] = row_state[e];
        end
      end
      row_data[LANES-1] = row_parity ^ (^row_state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_state_q  <= '0;
      row_parity_q <= 1'b0;
    end else if (row_info) begin
      row_state_q  <= row_state;
      row_parity_q <= row_parity;
    end
  end

  logic               row_valid_q;
  logic [        1:0] row_kind_q;
  logic               row_col_first_q;
  logic [ BIDX_W-1:0] row_beat_q;
  logic               row_sob_q;
  logic               row_eob_q;
  logic [INDEX_W-1:0] row_col_index_q;
  logic [  LANES-1:0] row_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= term_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      row_kind_q      <= term_kind_q;
      row_col_first_q <= term_col_first_q;
      row_beat_q      <= term_beat_q;
      row_sob_q       <= term_sob_q;
      row_eob_q       <= term_eob_q;
      row_col_index_q <= term_col_index_q;
      row_data_q      <= row_data;
    end
  end

  // ===========================================================================
  // Stage 5: column parity
  // ===========================================================================

  // Column states are held left-aligned, so the top bit is the next parity
  // row bit for every code and a shift with no feedback emits the rows.
  logic [INDICES-1:0][PAR_W-1:0] col_poly;
  logic [INDICES-1:0][PAR_W-1:0] col_low_mask;

  for (genvar code = 0; code < INDICES; code++) begin : g_poly
    if (index_built(code)) begin : g_built
      assign col_poly[code]     = code_poly(code) << (PAR_W - index_degree(code));
      assign col_low_mask[code] = PAR_W'((1 << (PAR_W - index_degree(code))) - 1);
    end else begin : g_absent
      assign col_poly[code]     = '0;
      assign col_low_mask[code] = '0;
    end
  end

  logic [B_MAX-1:0][LANES-1:0][PAR_W-1:0] col_state_q;
  logic [B_MAX-1:0][LANES-1:0]            col_parity_q;
  logic [LANES-1:0][PAR_W-1:0]            col_state;
  logic [LANES-1:0]                       col_parity;
  logic [LANES-1:0][PAR_W-1:0]            col_state_next;
  logic [LANES-1:0]                       col_parity_next;
  logic [LANES-1:0]                       col_data;
  logic                                   col_step;

  logic [PAR_W-1:0]                       poly;

  // With one beat a row the beat index keeps a bit that is always zero, and a
  // read by it could pass the end of the column state.
  if (B_MAX == 1) begin : g_one_beat
    assign col_state  = col_state_q[0];
    assign col_parity = col_parity_q[0];
  end else begin : g_beats
    assign col_state  = col_state_q[row_beat_q];
    assign col_parity = col_parity_q[row_beat_q];
  end

  assign poly = col_poly[row_col_index_q];

  always_comb begin
    col_step = row_valid_q;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PAR_W-1:0] state;
      logic             parity;
      logic             feedback;
      state    = row_col_first_q ? '0 : col_state[lane];
      parity   = row_col_first_q ? 1'b0 : col_parity[lane];
      feedback = state[PAR_W-1] ^ row_data_q[lane];
      case (row_kind_q)
        KIND_INFO: begin
          col_data[lane]        = row_data_q[lane];
          col_state_next[lane]  = (state << 1) ^ (poly & {PAR_W{feedback}});
          col_parity_next[lane] = parity ^ row_data_q[lane];
        end
        KIND_CPAR: begin
          col_data[lane]        = col_state[lane][PAR_W-1];
          col_state_next[lane]  = col_state[lane] << 1;
          col_parity_next[lane] = col_parity[lane] ^ col_state[lane][PAR_W-1];
        end
        KIND_COVR: begin
          col_data[lane]        = col_parity[lane];
          col_state_next[lane]  = col_state[lane];
          col_parity_next[lane] = col_parity[lane];
        end
        KIND_ZERO: begin
          col_data[lane]        = 1'b0;
          col_state_next[lane]  = col_state[lane];
          col_parity_next[lane] = col_parity[lane];
        end
        default: begin
          col_data[lane]        = 1'b0;
          col_state_next[lane]  = col_state[lane];
          col_parity_next[lane] = col_parity[lane];
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_state_q  <= '0;
      col_parity_q <= '0;
    end else if (col_step) begin
      col_state_q[row_beat_q]  <= col_state_next;
      col_parity_q[row_beat_q] <= col_parity_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= row_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q) begin
      out_data <= col_data;
      out_sob  <= row_sob_q;
      out_eob  <= row_eob_q;
    end
  end

  // ===========================================================================
  // Build size
  // ===========================================================================

  if (N_MAX < LANES || N_MAX > (1 << M_MAX) || (N_MAX & (N_MAX - 1)) != 0) begin : g_size_check
    $error("pz_enc_path: N_MAX must be 32, 64, 128 or 256");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef FORMAL
  a_codes_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> int'(in_row_code) < CODES && int'(in_col_code) < CODES);

  a_column_low_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_q && row_kind_q != KIND_ZERO && !row_col_first_q
      |-> (col_state & {LANES{col_low_mask[row_col_index_q]}}) == '0);

  a_lane_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_kind == KIND_INFO |-> (LANE_W + 1)'(in_lo) < in_hi
      && in_offset < 6'(LANES) && 7'(in_offset) + 7'(in_hi) - 7'(in_lo) <= 7'(2 * LANES));

  a_row_parity_lanes_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_kind == KIND_INFO && in_row_last
      |-> int'(in_hi) == LANES - 1 - index_degree(
      int'({in_row_t_m1, in_row_code})
  ));

  a_row_state_in_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_valid_q && term_kind_q == KIND_INFO && !term_row_first_q
      |-> (row_state_q & ~degree_mask) == '0);
`endif

endmodule
