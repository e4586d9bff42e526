// =============================================================================
// pz_tpd_locator.sv : error locator of one test pattern
// =============================================================================

module pz_tpd_locator
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
    input  logic                              clk,
    input  code_t                             code,
    input  logic                              t_m1,
    input  logic  [   SHORT_W-1:0]            short_len,
    input  logic  [     M_MAX-1:0]            syn1,
    input  logic  [     M_MAX-1:0]            syn3,
    input  logic                              par,
    output logic                              ok,
    output logic  [CORR_SLOTS-1:0]            corr_on,
    output logic  [CORR_SLOTS-1:0][POS_W-1:0] corr_pos
);

  // ===========================================================================
  // Field arithmetic
  // ===========================================================================

  localparam int FIELD_W = $clog2(N_MAX);  // largest m of the build
  localparam int PRODUCT_W = 2 * M_MAX - 1;

  typedef logic [M_MAX-1:0] element_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  typedef element_t [PRODUCT_W-1:0] power_row_t;

  // x^d reduced by the field polynomial of one m, for every bit d of a
  // carry-free product
  function automatic power_row_t reduced_powers(logic [3:0] m, element_t low_terms);
    logic [M_MAX:0] value;
    value = (M_MAX + 1)'(1);
    for (int d = 0; d < PRODUCT_W; d++) begin
      reduced_powers[d] = element_t'(value);
      value             = value << 1;
      if (value[m]) begin
        value[m] = 1'b0;
        value    = value ^ (M_MAX + 1)'(low_terms);
      end
    end
  endfunction

  localparam power_row_t POWERS_M5 = reduced_powers(4'd5, POLY_M5);
  localparam power_row_t POWERS_M6 = reduced_powers(4'd6, POLY_M6);
  localparam power_row_t POWERS_M7 = reduced_powers(4'd7, POLY_M7);
  localparam power_row_t POWERS_M8 = reduced_powers(4'd8, POLY_M8);

  // The product and its reduction are written without branches, because the
  // simulator otherwise evaluates and counts coverage on one branch per bit
  // in every locator.
  function automatic element_t field_multiply(code_t field, element_t a, element_t b);
    product_t   product;
    power_row_t powers;
    element_t   result;
    product = '0;
    for (int i = 0; i < M_MAX; i++) begin
      product = product ^ ((product_t'(a) << i) & {PRODUCT_W{b[i]}});
    end
    case (field)
      CODE_32:  powers = POWERS_M5;
      CODE_64:  powers = POWERS_M6;
      CODE_128: powers = POWERS_M7;
      default:  powers = POWERS_M8;
    endcase
    result = '0;
    for (int d = 0; d < PRODUCT_W; d++) begin
      result = result ^ (powers[d] & {M_MAX{product[d]}});
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage 1: syndromes masked to m bits, inverse cube of S1
  // ===========================================================================

  // The table of each m reads only the low m bits, so its address skips the
  // mask, which would lengthen the lookup.
  element_t field_mask;
  element_t syn1_masked;
  element_t syn3_masked;
  element_t inv_cube;

  assign field_mask  = M_MAX'((32 << code) - 1);
  assign syn1_masked = syn1 & field_mask;
  assign syn3_masked = syn3 & field_mask;

  pz_tpd_invcube_rom #(
      .N_MAX(N_MAX)
  ) u_invcube_rom (
      .code    (code),
      .syndrome(syn1[FIELD_W-1:0]),
      .inv_cube(inv_cube)
  );

  // Every locator of the pattern decoder registers the same code. Synthesis
  // would join these registers into one, which then drives the field tables
  // of all 16 locators and misses the clock on its fan-out.
  (* keep *)code_t                  st1_code;
  logic                   st1_t_m1;
  logic     [SHORT_W-1:0] st1_short;
  element_t               st1_syn1;
  element_t               st1_syn3;
  logic                   st1_par;
  element_t               st1_inv_cube;
  logic                   st1_syn1_zero;
  logic                   st1_syn3_zero;

  always_ff @(posedge clk) begin
    st1_code      <= code;
    st1_t_m1      <= t_m1;
    st1_short     <= short_len;
    st1_syn1      <= syn1_masked;
    st1_syn3      <= syn3_masked;
    st1_par       <= par;
    st1_inv_cube  <= inv_cube;
    st1_syn1_zero <= syn1_masked == '0;
    st1_syn3_zero <= syn3_masked == '0;
  end

  // ===========================================================================
  // Stage 2: c = S3 * S1^-3 + 1
  // ===========================================================================

  code_t                  st2_code;
  logic                   st2_t_m1;
  logic     [SHORT_W-1:0] st2_short;
  element_t               st2_syn1;
  logic                   st2_par;
  logic                   st2_syn1_zero;
  logic                   st2_syn3_zero;
  element_t               st2_constant;

  always_ff @(posedge clk) begin
    st2_constant  <= field_multiply(st1_code, st1_syn3, st1_inv_cube) ^ element_t'(1);
    st2_code      <= st1_code;
    st2_t_m1      <= st1_t_m1;
    st2_short     <= st1_short;
    st2_syn1      <= st1_syn1;
    st2_par       <= st1_par;
    st2_syn1_zero <= st1_syn1_zero;
    st2_syn3_zero <= st1_syn3_zero;
  end

  // ===========================================================================
  // Stage 3: root of z^2 + z = c and its trace flag
  // ===========================================================================

  element_t root;
  logic     trace_one;

  pz_tpd_root_rom #(
      .N_MAX(N_MAX)
  ) u_root_rom (
      .code     (st2_code),
      .constant (st2_constant[FIELD_W-1:0]),
      .root     (root),
      .trace_one(trace_one)
  );

  code_t                  st3_code;
  logic                   st3_t_m1;
  logic     [SHORT_W-1:0] st3_short;
  element_t               st3_syn1;
  logic                   st3_par;
  logic                   st3_syn1_zero;
  logic                   st3_syn3_zero;
  element_t               st3_root;
  logic                   st3_trace_one;
  logic                   st3_constant_zero;

  always_ff @(posedge clk) begin
    st3_root          <= root;
    st3_trace_one     <= trace_one;
    st3_constant_zero <= st2_constant == '0;
    st3_code          <= st2_code;
    st3_t_m1          <= st2_t_m1;
    st3_short         <= st2_short;
    st3_syn1          <= st2_syn1;
    st3_par           <= st2_par;
    st3_syn1_zero     <= st2_syn1_zero;
    st3_syn3_zero     <= st2_syn3_zero;
  end

  // ===========================================================================
  // Stage 4: X1 = S1*z and X2 = X1 + S1, case of the pattern
  // ===========================================================================

  // With z = 0, X1 is 0 and X2 is S1, so the slot of X2 locates the single
  // error, and n-1 when S1 is 0. A t = 1 line takes that path whatever S3
  // holds.
  element_t               root_used;
  logic     [FIELD_W-1:0] error_one;
  logic                   no_error;
  logic                   single_error;
  logic                   double_error;
  logic                   found;
  logic                   use_first;
  logic                   use_second;

  assign root_used    = st3_t_m1 ? st3_root : '0;
  assign error_one    = FIELD_W'(field_multiply(st3_code, st3_syn1, root_used));

  assign no_error     = st3_syn1_zero && st3_syn3_zero;
  assign single_error = !st3_syn1_zero && st3_constant_zero;
  assign double_error = !st3_syn1_zero && !st3_constant_zero && !st3_trace_one && !st3_par;

  always_comb begin
    if (st3_t_m1) begin
      found      = no_error || single_error || double_error;
      use_first  = (no_error && st3_par) || single_error || double_error;
      use_second = (single_error && !st3_par) || double_error;
    end else begin
      found      = st3_syn1_zero || st3_par;
      use_first  = st3_par;
      use_second = 1'b0;
    end
  end

  code_t               st4_code;
  logic  [SHORT_W-1:0] st4_short;
  logic  [FIELD_W-1:0] st4_error_one;
  logic  [FIELD_W-1:0] st4_error_two;
  logic                st4_found;
  logic                st4_use_first;
  logic                st4_use_second;
  logic                st4_double;

  always_ff @(posedge clk) begin
    st4_error_one  <= error_one;
    st4_error_two  <= error_one ^ st3_syn1[FIELD_W-1:0];
    st4_found      <= found;
    st4_use_first  <= use_first;
    st4_use_second <= use_second;
    st4_double     <= st3_t_m1 && double_error;
    st4_code       <= st3_code;
    st4_short      <= st3_short;
  end

  // ===========================================================================
  // Stage 5: positions of X1 and X2
  // ===========================================================================

  logic [POS_W-1:0] position_one;
  logic [POS_W-1:0] position_two;

  pz_tpd_locate_rom #(
      .N_MAX(N_MAX)
  ) u_locate_one (
      .code    (st4_code),
      .syndrome(st4_error_one),
      .position(position_one)
  );

  pz_tpd_locate_rom #(
      .N_MAX(N_MAX)
  ) u_locate_two (
      .code    (st4_code),
      .syndrome(st4_error_two),
      .position(position_two)
  );

  code_t               st5_code;
  logic  [SHORT_W-1:0] st5_short;
  logic  [  POS_W-1:0] st5_position_one;
  logic  [  POS_W-1:0] st5_position_two;
  logic                st5_found;
  logic                st5_use_first;
  logic                st5_use_second;
  logic                st5_double;

  always_ff @(posedge clk) begin
    st5_position_one <= position_one;
    st5_position_two <= position_two;
    st5_found        <= st4_found;
    st5_use_first    <= st4_use_first;
    st5_use_second   <= st4_use_second;
    st5_double       <= st4_double;
    st5_code         <= st4_code;
    st5_short        <= st4_short;
  end

  // ===========================================================================
  // Stage 6: slot order and shortening check
  // ===========================================================================

  logic [CORR_SLOTS-1:0]            slot_used;
  logic [CORR_SLOTS-1:0][POS_W-1:0] slot_pos;
  logic [CORR_SLOTS-1:0]            slot_shortened;
  logic                             ok_next;
  logic [CORR_SLOTS-1:0]            corr_on_next;
  logic [CORR_SLOTS-1:0][POS_W-1:0] corr_pos_next;

  assign slot_used   = {st5_use_second, st5_use_first};
  assign slot_pos[0] = st5_double ? st5_position_one : st5_position_two;
  assign slot_pos[1] = st5_double ? st5_position_two : POS_W'(code_n(st5_code) - 1);

  always_comb begin
    for (int i = 0; i < CORR_SLOTS; i++) begin
      slot_shortened[i] = slot_used[i] && slot_pos[i] < st5_short;
    end
    ok_next = st5_found && slot_shortened == '0;
    for (int i = 0; i < CORR_SLOTS; i++) begin
      corr_on_next[i]  = ok_next && slot_used[i];
      corr_pos_next[i] = corr_on_next[i] ? slot_pos[i] : '0;
    end
  end

  always_ff @(posedge clk) begin
    ok       <= ok_next;
    corr_on  <= corr_on_next;
    corr_pos <= corr_pos_next;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The pipeline has no reset, so each property checks the logic of one
  // stage, which holds whatever its input registers contain.

  default clocking @(posedge clk);
  endclocking

  a_single_slot_t1 :
  assert property (!st3_t_m1 |-> !use_second);

  a_slot_order :
  assert property (use_second |-> use_first);

  a_double_two_slots :
  assert property (st3_t_m1 && double_error |-> found && use_first && use_second);

  a_located_in_code :
  assert property (int'(position_one) < code_n(st4_code) && int'(position_two) < code_n(st4_code));

  a_rejected_clear :
  assert property (!ok_next |-> corr_on_next == '0 && corr_pos_next == '0);

  // one assertion for both slots, because the simulator's cost follows the
  // number of assertions
  logic [CORR_SLOTS-1:0] slot_unshortened;

  for (genvar i = 0; i < CORR_SLOTS; i++) begin : g_slot
    assign slot_unshortened[i] = !corr_on_next[i] || corr_pos_next[i] >= st5_short;
  end

  a_unshortened :
  assert property (&slot_unshortened);

`endif

endmodule
