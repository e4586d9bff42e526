// =============================================================================
// fv_enc_path.sv : parity datapath blocks checked for zero syndromes
// =============================================================================

module fv_enc_path
  import pz_pkg::*;
#(
    parameter int N_MAX = 32,
    // information rows the set bit may take, from ROW_FIRST for ROW_SPAN rows
    parameter int ROW_FIRST = 0,
    parameter int ROW_SPAN = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic [SHORT_W-1:0]   row_short,
    input logic [SHORT_W-1:0]   col_short,
    input logic [        4:0]   pick_row,
    input logic [LANE_W-1:0]    pick_lane
);

  // ===========================================================================
  // Grid beats of 32 by 32 blocks
  // ===========================================================================

  // One beat is one row at N_MAX = 32. The harness issues the rows of a block
  // in the order and kinds of the grid sequencer, with the information of a
  // row already at its lanes, so the window needs no rotation.
  localparam int K = 26;
  localparam logic [1:0] KIND_ZERO = 2'd0;
  localparam logic [1:0] KIND_INFO = 2'd1;
  localparam logic [1:0] KIND_CPAR = 2'd2;
  localparam logic [1:0] KIND_COVR = 2'd3;

  logic [4:0]         row_q;
  code_cfg_t          row_cfg_q;
  code_cfg_t          col_cfg_q;
  code_cfg_t          row_cfg;
  code_cfg_t          col_cfg;
  logic [1:0]         kind;
  logic [LANES-1:0]   info;

  assign row_cfg = row_q == '0 ? '{code: CODE_32, short_len: row_short} : row_cfg_q;
  assign col_cfg = row_q == '0 ? '{code: CODE_32, short_len: col_short} : col_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q     <= '0;
      row_cfg_q <= '0;
      col_cfg_q <= '0;
    end else if (beat_valid) begin
      row_q     <= row_q + 1'b1;
      row_cfg_q <= row_cfg;
      col_cfg_q <= col_cfg;
    end
  end

  always_comb begin
    if (int'(row_q) < int'(col_cfg.short_len)) begin
      kind = KIND_ZERO;
    end else if (int'(row_q) < K) begin
      kind = KIND_INFO;
    end else if (int'(row_q) < LANES - 1) begin
      kind = KIND_CPAR;
    end else begin
      kind = KIND_COVR;
    end
  end

  // one information bit in a block, at a row and lane held for the run
  assign info = row_q == pick_row ? LANES'(1) << pick_lane : '0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic             out_valid;
  logic [LANES-1:0] out_data;
  logic             out_sob;
  logic             out_eob;

  pz_enc_path #(
      .N_MAX(N_MAX)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (beat_valid),
      .in_kind     (kind),
      .in_lo       (row_cfg.short_len[LANE_W-1:0]),
      .in_hi       ((LANE_W + 1)'(K)),
      .in_row_first(1'b1),
      .in_row_last (1'b1),
      .in_col_first(int'(row_q) == int'(col_cfg.short_len)),
      .in_beat     (1'b0),
      .in_sob      (row_q == '0),
      .in_eob      (row_q == 5'd31),
      .in_row_code (CODE_32),
      .in_col_code (CODE_32),
      .in_offset   (6'(row_cfg.short_len[LANE_W-1:0])),
      .in_window   ({{LANES{1'b0}}, info}),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_sob     (out_sob),
      .out_eob     (out_eob)
  );

  // ===========================================================================
  // Checker
  // ===========================================================================

  // The datapath delays every beat by exactly four cycles.
  localparam int PATH_LAT = 4;

  code_cfg_t [PATH_LAT-1:0] row_cfg_delay_q;
  code_cfg_t [PATH_LAT-1:0] col_cfg_delay_q;

  always_ff @(posedge clk) begin
    row_cfg_delay_q <= {row_cfg_delay_q[PATH_LAT-2:0], row_cfg};
    col_cfg_delay_q <= {col_cfg_delay_q[PATH_LAT-2:0], col_cfg};
  end

  pz_enc_syndrome_chk #(
      .N_MAX(N_MAX)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (out_valid),
      .tready (1'b1),
      .tdata  (out_data),
      .tuser  (out_sob),
      .tlast  (out_eob),
      .row_cfg(row_cfg_delay_q[PATH_LAT-1]),
      .col_cfg(col_cfg_delay_q[PATH_LAT-1])
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init = 1'b1;
  logic [4:0] pick_row_q;
  logic [LANE_W-1:0] pick_lane_q;

  always_ff @(posedge clk) begin
    init        <= 1'b0;
    pick_row_q  <= pick_row;
    pick_lane_q <= pick_lane;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (pick_row == pick_row_q && pick_lane == pick_lane_q);
    end
    assume (int'(pick_row) >= ROW_FIRST && int'(pick_row) < ROW_FIRST + ROW_SPAN);
    assume (int'(row_short) < K);
    assume (int'(col_short) < K);
  end

endmodule
