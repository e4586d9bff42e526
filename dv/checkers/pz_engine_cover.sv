// =============================================================================
// pz_engine_cover.sv : engine cover points seen at its ports
// =============================================================================

module pz_engine_cover
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX
) (
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input eng_req_t in_req,
    input logic     out_valid,
    input eng_rsp_t out_rsp
);

  localparam int L_ENG   = eng_lat(N_MAX);
  localparam int HISTORY = 64;

  typedef struct packed {
    logic             valid;
    logic             t2;
    logic [LANES-1:0] live;
    logic             saturated;
  } beat_note_t;

  localparam int MAGS = RP_MAX + 1;

  // ===========================================================================
  // Input beats
  // ===========================================================================

  function automatic logic [LANES-1:0] live_lanes(eng_req_t req);
    logic [LANES-1:0] live;
    int n;
    int first;
    n     = code_n(req.ctx.code);
    first = n - LANES * (int'(req.ctx.beats_m1) + 1) + LANES * int'(req.beat);
    for (int lane = 0; lane < LANES; lane++) begin
      live[lane] = !req.ctx.void_line && first + lane >= int'(req.ctx.short_len);
    end
    return live;
  endfunction

  // R' = R + ((alpha*W + 8) >>> 4) beyond +-63 on every live lane
  function automatic logic rp_saturated(eng_req_t req, logic [LANES-1:0] live);
    int r;
    int w;
    int sum;
    logic all_lanes;
    all_lanes = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      r = int'($signed(req.r[lane]));
      w = int'($signed(req.w[lane]));
      if (r < -R_MAX) r = -R_MAX;
      sum = r + ((int'(req.ctx.hi.alpha) * w + 8) >>> ALPHA_FRAC);
      if (live[lane] && sum <= RP_MAX && sum >= -RP_MAX) all_lanes = 1'b0;
    end
    return all_lanes;
  endfunction

  function automatic int lane_mag(eng_req_t req, int lane);
    int r;
    int sum;
    r = int'($signed(req.r[lane]));
    if (r < -R_MAX) r = -R_MAX;
    sum = r + ((int'(req.ctx.hi.alpha) * int'($signed(req.w[lane])) + 8) >>> ALPHA_FRAC);
    if (sum < 0) sum = -sum;
    return sum > RP_MAX ? RP_MAX : sum;
  endfunction

  beat_note_t history[HISTORY];
  int         now;

  // Reliabilities of the t = 2 line at the input, kept as a histogram until
  // its eol beat, where the fourth and fifth smallest are compared.
  int   line_mags[MAGS];
  logic tied_t2;

  initial begin
    now     = 0;
    tied_t2 = 1'b0;
    for (int i = 0; i < HISTORY; i++) history[i] = '0;
    foreach (line_mags[m]) line_mags[m] = 0;
  end

  function automatic logic fourth_tied();
    int below;
    below = 0;
    for (int m = 0; m < MAGS; m++) begin
      if (below < LRPS && below + line_mags[m] > LRPS) return 1'b1;
      below += line_mags[m];
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Output beats
  // ===========================================================================

  beat_note_t source;
  logic       line_live;
  logic       line_saturated;
  logic       saturated_line;
  logic       saturated_line_t2;
  logic       shortened_ok;

  initial begin
    line_live         = 1'b0;
    line_saturated    = 1'b0;
    saturated_line    = 1'b0;
    saturated_line_t2 = 1'b0;
  end

  always_comb begin
    source = history[(now + HISTORY - L_ENG) % HISTORY];
    shortened_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!source.live[lane] && (out_rsp.w[lane] != W_SHORT || out_rsp.d[lane])) begin
        shortened_ok = 1'b0;
      end
    end
  end

  function automatic logic w_saturated(eng_rsp_t rsp, logic [LANES-1:0] live);
    logic all_lanes;
    all_lanes = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (live[lane] && rsp.w[lane] != W_W'(W_MAX) && rsp.w[lane] != W_W'(-W_MAX)) begin
        all_lanes = 1'b0;
      end
    end
    return all_lanes;
  endfunction

  // The output side reads the note of its input beat before this edge's note
  // is written, so both sides live in one block.
  always @(posedge clk) begin
    beat_note_t input_note;
    beat_note_t output_note;
    logic live;
    logic saturated;

    output_note = history[(now + HISTORY - L_ENG) % HISTORY];
    saturated_line = 1'b0;
    saturated_line_t2 = 1'b0;
    if (rst_n && out_valid && output_note.valid) begin
      live      = (out_rsp.sol ? 1'b0 : line_live) || |output_note.live;
      saturated = (out_rsp.sol ? 1'b1 : line_saturated) && output_note.saturated
                  && w_saturated(out_rsp, output_note.live);
      if (out_rsp.eol) begin
        saturated_line    = live && saturated;
        saturated_line_t2 = live && saturated && output_note.t2;
      end
      line_live      = live;
      line_saturated = saturated;
    end

    input_note.valid     = in_valid && rst_n;
    input_note.t2        = in_req.ctx.t_m1;
    input_note.live      = live_lanes(in_req);
    input_note.saturated = rp_saturated(in_req, input_note.live);
    history[now%HISTORY] = input_note;
    now++;

    tied_t2 = 1'b0;
    if (in_valid && rst_n && in_req.ctx.t_m1) begin
      if (in_req.sol) foreach (line_mags[m]) line_mags[m] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (input_note.live[lane]) line_mags[lane_mag(in_req, lane)]++;
      end
      if (in_req.eol) tied_t2 = fourth_tied();
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points and assertions
  // ===========================================================================

  c_max_shortening :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_req.sol && !in_req.ctx.void_line
      && int'(in_req.ctx.short_len) == code_k(in_req.ctx.code, in_req.ctx.t_m1) - 1);

  c_saturated_line :
  cover property (@(posedge clk) disable iff (!rst_n) saturated_line);

  c_t2_max_shortening :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_req.sol && !in_req.ctx.void_line && in_req.ctx.t_m1
      && int'(in_req.ctx.short_len) == code_k(in_req.ctx.code, 1'b1) - 1);

  c_t2_saturated_line :
  cover property (@(posedge clk) disable iff (!rst_n) saturated_line_t2);

  c_t2_tied_lrp :
  cover property (@(posedge clk) disable iff (!rst_n) tied_t2);

  a_shortened_unflipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && source.valid |-> shortened_ok);

endmodule
