// =============================================================================
// fv_tpd_locator.sv : pattern locator against the field, one m
// =============================================================================

module fv_tpd_locator
  import pz_pkg::*;
  import pz_eng_pkg::*;
#(
    parameter int N_MAX  = TERM_N_MAX,
    parameter int CODE   = 3,
    parameter bit SOUND  = 1'b1,
    parameter bit LOCATE = 1'b1,
    parameter bit REJECT = 1'b1,
    parameter bit LEMMA  = 1'b0
) (
    input logic               clk,
    input logic               t_m1,
    input logic [SHORT_W-1:0] short_len,
    input logic [  M_MAX-1:0] syn1,
    input logic [  M_MAX-1:0] syn3,
    input logic               par,
    input logic [        1:0] weight,
    input logic [  POS_W-1:0] error_pos[3]
);

  localparam int M = M_MIN + CODE;
  localparam int N = 1 << M;
  localparam code_t FIELD = code_t'(CODE);

  typedef logic [M-1:0] element_t;

  // ===========================================================================
  // Field of this m, built from its polynomial
  // ===========================================================================

  function automatic element_t low_terms();
    case (CODE)
      0:       return element_t'(POLY_M5);
      1:       return element_t'(POLY_M6);
      2:       return element_t'(POLY_M7);
      default: return element_t'(POLY_M8);
    endcase
  endfunction

  function automatic element_t times_x(element_t a);
    return a[M-1] ? (a << 1) ^ low_terms() : a << 1;
  endfunction

  function automatic element_t multiply(element_t a, element_t b);
    element_t result;
    element_t shifted;
    result  = '0;
    shifted = a;
    for (int i = 0; i < M; i++) begin
      if (b[i]) begin
        result = result ^ shifted;
      end
      shifted = times_x(shifted);
    end
    return result;
  endfunction

  function automatic element_t cube(element_t a);
    return multiply(multiply(a, a), a);
  endfunction

  // a^e by repeated multiplication by x, for constant e only
  function automatic element_t alpha_power(int exponent);
    element_t result;
    result = element_t'(1);
    for (int step = 0; step < exponent; step++) begin
      result = times_x(result);
    end
    return result;
  endfunction

  // Columns of H1 and H3 of every position, a^(n-2-j) and its cube, zero
  // for the parity position. They are constants of elaboration, so the
  // solver meets a table and no field multiply.
  element_t h1_table[N];
  element_t h3_table[N];

  for (genvar j = 0; j < N; j++) begin : g_column
    localparam element_t H1 = j == N - 1 ? '0 : alpha_power(N - 2 - j);

    assign h1_table[j] = H1;
    assign h3_table[j] = cube(H1);
  end

  function automatic element_t h1(logic [POS_W-1:0] position);
    return h1_table[position[M-1:0]];
  endfunction

  function automatic element_t h3(logic [POS_W-1:0] position);
    return h3_table[position[M-1:0]];
  endfunction

  // ===========================================================================
  // Unit under proof and its inputs LOC_LAT cycles back
  // ===========================================================================

  typedef struct packed {
    logic               t_m1;
    logic [SHORT_W-1:0] short_len;
    logic [M_MAX-1:0]   syn1;
    logic [M_MAX-1:0]   syn3;
    logic               par;
  } request_t;

  logic                             ok;
  logic [CORR_SLOTS-1:0]            corr_on;
  logic [CORR_SLOTS-1:0][POS_W-1:0] corr_pos;

  pz_tpd_locator #(
      .N_MAX(N_MAX)
  ) u_locator (
      .clk      (clk),
      .code     (FIELD),
      .t_m1     (t_m1),
      .short_len(short_len),
      .syn1     (syn1),
      .syn3     (syn3),
      .par      (par),
      .ok       (ok),
      .corr_on  (corr_on),
      .corr_pos (corr_pos)
  );

  // Checks start at LOC_LAT + 1, one cycle after the pipeline first fills,
  // so that the base case checks nothing and the solver meets the locator
  // once, in the induction step. The locator has no reset and takes a free
  // request every cycle, so from that cycle on it gives every output it can.
  localparam int FIRST_CHECK = LOC_LAT + 1;

  request_t               request;
  request_t [LOC_LAT-1:0] past;
  logic     [        2:0] filled = '0;

  assign request = '{t_m1: t_m1, short_len: short_len, syn1: syn1, syn3: syn3, par: par};

  always_ff @(posedge clk) begin
    past <= {past[LOC_LAT-2:0], request};
    if (filled != 3'(FIRST_CHECK)) begin
      filled <= filled + 1'b1;
    end
  end

  request_t asked;
  logic     check;

  assign asked = past[LOC_LAT-1];
  assign check = filled == 3'(FIRST_CHECK);

  // ===========================================================================
  // What the returned corrections flip
  // ===========================================================================

  element_t returned_s1;
  element_t returned_s3;
  logic     returned_par;
  logic     returned_ok;

  always_comb begin
    returned_s1  = '0;
    returned_s3  = '0;
    returned_par = 1'b0;
    returned_ok  = 1'b1;
    for (int i = 0; i < CORR_SLOTS; i++) begin
      if (corr_on[i]) begin
        returned_s1  = returned_s1 ^ h1(corr_pos[i]);
        returned_s3  = returned_s3 ^ h3(corr_pos[i]);
        returned_par = !returned_par;
        returned_ok &= corr_pos[i] >= asked.short_len && int'(corr_pos[i]) < N;
      end
    end
    returned_ok &= !(corr_on == '1 && corr_pos[0] == corr_pos[1]);
  end

  // Sound: a pattern taken has at most t corrections at distinct unshortened
  // positions whose flip gives exactly the syndromes and parity asked.
  logic sound;

  assign sound = !ok || (returned_ok && returned_s1 == element_t'(asked.syn1)
      && (!asked.t_m1 || returned_s3 == element_t'(asked.syn3)) && returned_par == asked.par
      && (asked.t_m1 || !corr_on[1]));

  // ===========================================================================
  // Errors of weight 0 to 3
  // ===========================================================================

  // The error is a set of distinct unshortened positions, and the syndromes
  // asked are its own.
  element_t error_s1;
  element_t error_s3;
  logic     error_distinct;
  logic     error_valid;
  logic     error_sorted;

  always_comb begin
    error_s1       = '0;
    error_s3       = '0;
    error_distinct = 1'b1;
    error_valid    = 1'b1;
    error_sorted   = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if (i < int'(weight)) begin
        error_s1 = error_s1 ^ h1(error_pos[i]);
        error_s3 = error_s3 ^ h3(error_pos[i]);
        error_distinct &= int'(error_pos[i]) < N;
        error_valid &= error_pos[i] >= asked.short_len;
        for (int j = 0; j < i; j++) begin
          error_distinct &= error_pos[i] != error_pos[j];
        end
        if (i > 0) begin
          error_sorted &= error_pos[i] > error_pos[i-1];
        end
      end
    end
    error_valid &= error_distinct;
  end

  logic error_asked;

  assign error_asked = error_valid && element_t'(asked.syn1) == error_s1
      && (!asked.t_m1 || element_t'(asked.syn3) == error_s3) && asked.par == weight[0];

  // the error's positions are exactly the ones returned
  logic located;

  always_comb begin
    case (weight)
      2'd0: located = ok && corr_on == '0;
      2'd1: located = ok && corr_on == 2'b01 && corr_pos[0] == error_pos[0];
      default: begin
        located = ok && corr_on == 2'b11
            && ((corr_pos[0] == error_pos[0] && corr_pos[1] == error_pos[1])
                || (corr_pos[0] == error_pos[1] && corr_pos[1] == error_pos[0]));
      end
    endcase
  end

  // every error up to t is located, and one of weight t + 1 is rejected
  logic locate_ok;
  logic reject_ok;

  assign locate_ok = !error_asked || int'(weight) > int'(asked.t_m1) + 1 || located;
  assign reject_ok = !error_asked || int'(weight) != int'(asked.t_m1) + 2 || !ok;

  // Three distinct positions never have S3 = S1^3, because the sum of
  // their cubes differs from the cube of their sum by (a+b)(b+c)(c+a).
  logic three_apart;

  assign three_apart = weight != 2'd3 || !error_distinct || error_s3 != cube(error_s1);

  // ===========================================================================
  // Properties
  // ===========================================================================

  // the syndromes have no bits above m, and the shortening is a commit's
  always_comb begin
    assume (syn1 >> M == '0 && syn3 >> M == '0);
    assume (int'(short_len) < code_k(FIELD, t_m1));
  end

  // The reject tasks take the lemma, which the lemma task proves alone. The
  // syndromes of an error do not depend on the order of its positions, so
  // both take them in increasing order.
  always_comb begin
    if (LEMMA || REJECT) begin
      a_sorted : assume (error_sorted);
    end
    if (LEMMA) begin
      f_three_apart : assert (three_apart);
    end else if (REJECT) begin
      a_three_apart : assume (three_apart);
    end
  end

  always_comb begin
    f_sound : assert (!SOUND || !check || sound);
    f_locate : assert (!LOCATE || !check || locate_ok);
    f_reject : assert (!REJECT || !check || reject_ok);
    c_double : cover (check && ok && corr_on == 2'b11 && asked.t_m1);
  end

endmodule
