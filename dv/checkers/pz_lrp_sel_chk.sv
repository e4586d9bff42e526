// =============================================================================
// pz_lrp_sel_chk.sv : selector stage and result checker
// =============================================================================

module pz_lrp_sel_chk
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    localparam int KEY_W = 1 + MAG_W + POS_W
) (
    input logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    input logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                     in_valid,
    input logic                                     in_sol,
    input logic                                     in_eol,
    input logic     [BEAT_W-1:0]                    in_beat,
    input logic     [ LANES-1:0][MAG_W-1:0]         in_mag,
    input logic     [ LANES-1:0]                    in_excl,
    input logic                                     out_valid,
    input lrp_set_t                                 out_lrp,
    input logic     [       3:0][ LRPS-1:0][KEY_W-1:0] s1_best,
    input logic     [       1:0][ LRPS-1:0][KEY_W-1:0] s2_best,
    input logic     [ LRPS-1:0][KEY_W-1:0]          s3_best,
    input logic     [ LRPS-1:0][KEY_W-1:0]          line_best
);

  localparam int B_MAX = b_max(N_MAX);
  localparam logic [KEY_W-1:0] EMPTY = '1;

  typedef logic [KEY_W-1:0] key_t;
  typedef key_t [LRPS-1:0] list_t;

  // ===========================================================================
  // Reference four-minimum
  // ===========================================================================

  // Keys are {excl, mag, pos}, so excluded positions sort last and equal
  // magnitudes go to the lower position.
  function automatic list_t insert(input list_t list, input key_t key);
    list_t result;
    key_t  carry;
    carry = key;
    for (int i = 0; i < LRPS; i++) begin
      if (carry < list[i]) begin
        result[i] = carry;
        carry     = list[i];
      end else begin
        result[i] = list[i];
      end
    end
    return result;
  endfunction

  function automatic list_t merged(input list_t first, input list_t second);
    list_t result;
    result = {LRPS{EMPTY}};
    for (int i = 0; i < LRPS; i++) begin
      result = insert(result, first[i]);
      result = insert(result, second[i]);
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage references
  // ===========================================================================

  key_t  [LANES-1:0] beat_keys;
  list_t [      3:0] group_ref;
  list_t [      1:0] half_ref;
  list_t             beat_ref;
  list_t             line_ref;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_keys[lane] = {in_excl[lane], in_mag[lane], POS_W'(int'(in_beat) * LANES + lane)};
    end
    for (int g = 0; g < 4; g++) begin
      group_ref[g] = {LRPS{EMPTY}};
      for (int a = 0; a < 8; a++) begin
        group_ref[g] = insert(group_ref[g], beat_keys[g*8+a]);
      end
    end
    for (int h = 0; h < 2; h++) begin
      half_ref[h] = merged(s1_best[2*h], s1_best[2*h+1]);
    end
    beat_ref = merged(s2_best[0], s2_best[1]);
    line_ref = merged(line_best, s3_best);
  end

  // ---------------------------------------------------------------------------
  // Stage valid bits
  // ---------------------------------------------------------------------------

  logic       line_open;
  logic       in_line;
  logic [3:0] valid_pipe;
  logic [3:0] sol_pipe;
  logic [3:0] line_pipe;
  logic       line_begun;

  assign in_line = in_valid && (in_sol || line_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open  <= 1'b0;
      valid_pipe <= '0;
      sol_pipe   <= '0;
      line_pipe  <= '0;
      line_begun <= 1'b0;
    end else begin
      if (in_valid) begin
        line_open <= in_line && !in_eol;
      end
      valid_pipe <= {valid_pipe[2:0], in_valid};
      sol_pipe   <= {sol_pipe[2:0], in_valid && in_sol};
      line_pipe  <= {line_pipe[2:0], in_line && in_eol};
      if (valid_pipe[2] && sol_pipe[2]) begin
        line_begun <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Whole line reference
  // ===========================================================================

  // The line's four smallest, formed from every beat of the line as it
  // arrives and held for the result LRP_LAT cycles after its eol.
  list_t                   line_so_far;
  list_t                   line_next;
  list_t [LRP_LAT-1:0]     result_pipe;

  always_comb begin
    line_next = in_sol ? {LRPS{EMPTY}} : line_so_far;
    for (int lane = 0; lane < LANES; lane++) begin
      line_next = insert(line_next, beat_keys[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (in_line) begin
      line_so_far <= line_next;
    end
    result_pipe <= {result_pipe[LRP_LAT-2:0], line_next};
  end

  logic result_match;

  always_comb begin
    result_match = 1'b1;
    for (int i = 0; i < LRPS; i++) begin
      result_match &= out_lrp.valid[i] == !result_pipe[LRP_LAT-1][i][KEY_W-1];
      if (out_lrp.valid[i]) begin
        result_match &= {out_lrp.mag[i], out_lrp.pos[i]} == result_pipe[LRP_LAT-1][i][KEY_W-2:0];
      end
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_group :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> s1_best == $past(group_ref));

  a_merge_halves :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[0] |=> s2_best == $past(half_ref));

  a_merge_beat :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[1] |=> s3_best == $past(beat_ref));

  a_accumulate :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[2] && !sol_pipe[2] && line_begun |=> line_best == $past(line_ref));

  a_take_sol :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[2] && sol_pipe[2] |=> line_best == $past(s3_best));

  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == line_pipe[3]);

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> result_match);

endmodule

bind pz_lrp_sel pz_lrp_sel_chk #(
    .N_MAX(N_MAX)
) u_lrp_sel_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_sol   (in_sol),
    .in_eol   (in_eol),
    .in_beat  (in_beat),
    .in_mag   (in_mag),
    .in_excl  (in_excl),
    .out_valid(out_valid),
    .out_lrp  (out_lrp),
    .s1_best  (s1_best),
    .s2_best  (s2_best),
    .s3_best  (s3_best),
    .line_best(line_best)
);
