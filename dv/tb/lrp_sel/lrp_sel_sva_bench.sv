// =============================================================================
// lrp_sel_sva_bench.sv : random lines into the selector proof harness
// =============================================================================
// verilator coverage_off

module lrp_sel_sva_bench
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    parameter int LINES = 2000,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   ranked
);

  localparam int B_MAX = b_max(N_MAX);

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                         rst_n;
  logic                         in_valid;
  logic                         in_sol;
  logic                         in_eol;
  logic [BEAT_W-1:0]            in_beat;
  logic [ LANES-1:0][MAG_W-1:0] in_mag;
  logic [ LANES-1:0]            in_excl;
  logic [ POS_W-1:0]            probe;

  fv_lrp_sel #(
      .N_MAX(N_MAX)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_sol  (in_sol),
      .in_eol  (in_eol),
      .in_beat (in_beat),
      .in_mag  (in_mag),
      .in_excl (in_excl),
      .probe   (probe)
  );

  // ===========================================================================
  // Counts
  // ===========================================================================

  // Every result is checked by the harness assertions. A ranked result is
  // one whose probe is among the four smallest, so it also checks an LRP.
  always @(negedge clk) begin
    if (rst_n === 1'b1 && u_harness.out_valid === 1'b1) begin
      checks++;
      if (!u_harness.want.excl && int'(u_harness.want.rank) < LRPS) ranked++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned state;

  function automatic int draw(int limit);
    state = state * 32'd1664525 + 32'd1013904223;
    return int'((state >> 8) % limit);
  endfunction

  // Junk beats are sent only between lines, where they belong to none.
  task automatic idle_cycle(bit junk);
    @(posedge clk);
    in_valid <= junk && draw(4) == 0;
    in_sol   <= 1'b0;
    in_eol   <= draw(2) == 0;
    in_beat  <= BEAT_W'(draw(B_MAX));
    probe    <= POS_W'(draw(N_MAX));
  endtask

  // Beat b of a line. Mags come from a small range often, so ties are common,
  // and exclusions are random, a prefix as for shortened lanes, or all.
  task automatic send_beat(int b, int beats, int mag_range, int excl_mode);
    logic [LANES-1:0][MAG_W-1:0] mag;
    logic [LANES-1:0]            excl;
    int                          low;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      mag[lane] = MAG_W'(draw(mag_range));
      case (excl_mode)
        0:       excl[lane] = 1'b0;
        1:       excl[lane] = draw(4) == 0;
        2:       excl[lane] = lane < draw(LANES + 1);
        default: excl[lane] = 1'b1;
      endcase
    end

    // probe the smallest open lane of the beat half the time
    low = draw(LANES);
    /*verilator unroll_disable*/
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (!excl[lane] && (excl[low] || mag[lane] <= mag[low])) low = lane;
    end

    @(posedge clk);
    in_valid <= 1'b1;
    in_sol   <= b == 0;
    in_eol   <= b == beats - 1;
    in_beat  <= BEAT_W'(b);
    in_mag   <= mag;
    in_excl  <= excl;
    probe    <= draw(2) == 0 ? POS_W'(LANES * b + low) : POS_W'(draw(N_MAX));
  endtask

  initial begin
    done     = 1'b0;
    checks   = 0;
    ranked   = 0;
    state    = SEED;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_sol   = 1'b0;
    in_eol   = 1'b0;
    in_beat  = '0;
    in_mag   = '0;
    in_excl  = '0;
    probe    = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int line = 0; line < LINES; line++) begin
      int beats;
      int cut;
      int mag_range;
      int excl_mode;
      beats     = 1 + draw(B_MAX);
      cut       = draw(10) == 0 ? draw(beats) : beats;
      mag_range = draw(3) == 0 ? 1 << MAG_W : 1 + draw(4);
      excl_mode = draw(8);
      excl_mode = excl_mode < 3 ? 0 : excl_mode < 6 ? 1 : excl_mode < 7 ? 2 : 3;

      // A cut line ends with a new sol and gives no result.
      for (int b = 0; b < cut; b++) begin
        send_beat(b, beats, mag_range, excl_mode);
        if (draw(8) == 0) idle_cycle(1'b0);
      end

      if (line == LINES / 2) begin
        @(posedge clk);
        rst_n    <= 1'b0;
        in_valid <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end else if (draw(6) == 0) begin
        idle_cycle(cut == beats);
      end
    end

    @(posedge clk);
    in_valid <= 1'b0;
    repeat (LRP_LAT + 2) @(posedge clk);
    done = 1'b1;
  end

endmodule
