// =============================================================================
// fv_lat_due.sv : terminal due cycle against the latency formula
// =============================================================================

module fv_lat_due
  import pz_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input code_cfg_t          start_row,
    input code_cfg_t          start_col,
    input logic [ ITER_W-1:0] start_iterations,
    input logic               start_const,
    input logic [TOTAL_W-1:0] start_total,
    input pz_cfg_t            chk_cfg
);

  localparam int DUE_LAT = 7;
  localparam int START_GAP = DUE_LAT + 1;
  localparam int FIXED = in_lat(TERM_N_MAX) + eng_lat(TERM_N_MAX) + tp_lat(TERM_N_MAX) + TERM_OUT_LAT;

  // L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT_T
  function automatic logic [TIME_W-1:0] term_latency(code_cfg_t row, code_cfg_t col,
                                                     logic [ITER_W-1:0] iterations);
    logic [POS_W:0]    row_span;
    logic [POS_W:0]    col_span;
    logic [TIME_W-1:0] block_time;
    logic [TIME_W-1:0] interleave;
    row_span   = (POS_W + 1)'(code_n(row.code)) - (POS_W + 1)'(row.short_len) + 9'd31;
    col_span   = (POS_W + 1)'(code_n(col.code)) - (POS_W + 1)'(col.short_len) + 9'd31;
    block_time = TIME_W'(LANES) * TIME_W'(row_span >> LANE_W) * TIME_W'(col_span >> LANE_W);
    interleave = block_time == TIME_W'(LANES) ? TIME_W'(3) : TIME_W'(2);
    return TIME_W'(FIXED) + (2 * TIME_W'(iterations) - 1'b1) * interleave * block_time;
  endfunction

  // ===========================================================================
  // Time base and configuration copies
  // ===========================================================================

  logic [TIME_W-1:0] now;
  pz_cfg_t           start_cfg;
  pz_cfg_t           act_cfg;

  always_comb begin
    start_cfg             = '0;
    start_cfg.row         = start_row;
    start_cfg.col         = start_col;
    start_cfg.iterations  = start_iterations;
    start_cfg.const_delay = start_const;
    start_cfg.total       = start_total;
  end

  // The register block loads the active copy with the block's configuration
  // at its start, and it holds until the next start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now     <= '0;
      act_cfg <= CFG_RESET;
    end else begin
      now <= now + 1'b1;
      if (blk_start) begin
        act_cfg <= start_cfg;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [TOTAL_W-1:0] natural_latency;
  logic               chk_ok;
  logic               chk_ready;
  logic               due_valid;
  logic [ TIME_W-1:0] due;

  // elaborated as the terminal build by the proof script
  pz_lat_ctrl u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .act_cfg        (act_cfg),
      .natural_latency(natural_latency),
      .chk_cfg        (chk_cfg),
      .chk_ok         (chk_ok),
      .chk_ready      (chk_ready),
      .blk_cfg        (start_cfg),
      .blk_start      (blk_start),
      .blk_due_valid  (due_valid),
      .blk_due        (due)
  );

  // ===========================================================================
  // Expected due cycle
  // ===========================================================================

  logic [ DUE_LAT-1:0] started;
  logic [  TIME_W-1:0] expected_due;
  logic [         3:0] since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= '0;
      expected_due <= '0;
      since_start  <= 4'(START_GAP);
    end else begin
      started <= {started[DUE_LAT-2:0], blk_start};
      if (blk_start) begin
        expected_due <= now + (start_const ? TIME_W'(start_total)
                                           : term_latency(start_row, start_col, start_iterations));
        since_start  <= '0;
      end else if (since_start != 4'(START_GAP)) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  logic cfg_ok;

  assign cfg_ok = start_iterations >= ITER_W'(1) && start_iterations <= ITER_W'(8)
      && start_row.short_len <= SHORT_W'(code_k(start_row.code, start_row.t_m1) - 1)
      && start_col.short_len <= SHORT_W'(code_k(start_col.code, start_col.t_m1) - 1);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !blk_start);
    if (blk_start) begin
      assume (cfg_ok);
      assume (since_start >= 4'(START_GAP - 1));
    end
  end

  f_due_when :
  assert property (@(posedge clk) !rst_n || due_valid == started[DUE_LAT-1]);

  f_due_value :
  assert property (@(posedge clk) !rst_n || !due_valid || due == expected_due);

endmodule
