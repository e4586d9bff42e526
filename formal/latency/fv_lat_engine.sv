// =============================================================================
// fv_lat_engine.sv : engine output beats at exactly L_ENG
// =============================================================================

module fv_lat_engine
  import pz_pkg::*;
#(
    parameter int N_MAX = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input eng_req_t         in_req,
    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq
);

  localparam int L_ENG = eng_lat(N_MAX);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic     out_valid;
  eng_rsp_t out_rsp;

  // elaborated at N_MAX by the proof script
  pz_hi_engine u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_req     (in_req),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .out_valid  (out_valid),
      .out_rsp    (out_rsp)
  );

  // ===========================================================================
  // Expected framing
  // ===========================================================================

  // A line of a 32-by-32 code is a single beat, so every accepted beat
  // closes its own line. An abort drops the beats of its block at ages 0 to L_ENG - 1.
  // A bypass beat keeps its R and D, and its lanes below the shortening and
  // every lane of a void line are fixed.
  typedef struct packed {
    logic                      valid;
    logic [SEQ_W-1:0]          seq;
    logic                      bypass;
    logic [LANES-1:0][R_W-1:0] r;
    logic [LANES-1:0]          d;
    logic [LANES-1:0]          fixed;
  } shadow_t;

  shadow_t          shadow[1:L_ENG];
  logic [LANES-1:0] in_fixed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_fixed[lane] = in_req.ctx.void_line || lane < int'(in_req.ctx.short_len);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= L_ENG; age++) begin
        shadow[age].valid <= 1'b0;
      end
    end else begin
      shadow[1].valid <= in_valid && !(abort_valid && in_req.ctx.seq == abort_seq);
      for (int age = 2; age <= L_ENG; age++) begin
        shadow[age].valid <= shadow[age-1].valid && !(abort_valid && shadow[age-1].seq == abort_seq);
      end
    end
  end

  always_ff @(posedge clk) begin
    shadow[1].seq    <= in_req.ctx.seq;
    shadow[1].bypass <= in_req.ctx.bypass;
    shadow[1].r      <= in_req.r;
    shadow[1].d      <= in_req.d;
    shadow[1].fixed  <= in_fixed;
    for (int age = 2; age <= L_ENG; age++) begin
      shadow[age].seq    <= shadow[age-1].seq;
      shadow[age].bypass <= shadow[age-1].bypass;
      shadow[age].r      <= shadow[age-1].r;
      shadow[age].d      <= shadow[age-1].d;
      shadow[age].fixed  <= shadow[age-1].fixed;
    end
  end

  logic framing_ok;

  assign framing_ok = out_rsp.sol && out_rsp.eol && out_rsp.beat == '0
      && out_rsp.seq == shadow[L_ENG].seq;

  // W and the soft value of a bypass beat are constants of its fixed lanes
  logic [LANES-1:0][W_W-1:0]    bypass_w;
  logic [LANES-1:0][SOFT_W-1:0] bypass_soft;
  logic                         bypass_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bypass_w[lane]    = shadow[L_ENG].fixed[lane] ? W_SHORT : '0;
      bypass_soft[lane] = shadow[L_ENG].fixed[lane] ? SOFT_W'(SOFT_MAX) : '0;
    end
  end

  assign bypass_ok = out_rsp.r == shadow[L_ENG].r
      && out_rsp.d == (shadow[L_ENG].d & ~shadow[L_ENG].fixed)
      && out_rsp.w == bypass_w && out_rsp.soft_value == bypass_soft;

  // Lines of 32-by-32 codes of either t as the sequencer frames them
  logic line_ok;

  assign line_ok = in_req.sol && in_req.eol && in_req.beat == '0 && in_req.ctx.beats_m1 == '0
      && in_req.ctx.code == CODE_32
      && in_req.ctx.short_len <= SHORT_W'(code_k(CODE_32, in_req.ctx.t_m1) - 1)
      && in_req.ctx.patterns != pat_t'(2'd3);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    if (in_valid) begin
      assume (line_ok);
    end
  end

  f_engine_exact :
  assert property (@(posedge clk) !rst_n || out_valid == shadow[L_ENG].valid);

  f_engine_framing :
  assert property (@(posedge clk) !rst_n || !out_valid || framing_ok);

  f_engine_r :
  assert property (@(posedge clk) !rst_n || !out_valid || out_rsp.r == shadow[L_ENG].r);

  f_engine_bypass :
  assert property (@(posedge clk) !rst_n || !out_valid || !shadow[L_ENG].bypass || bypass_ok);

endmodule
