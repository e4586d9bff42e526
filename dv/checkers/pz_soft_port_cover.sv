// =============================================================================
// pz_soft_port_cover.sv : soft values on the link m_axis port
// =============================================================================

module pz_soft_port_cover
  import pz_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic [   LANES-1:0] m_axis_tdata,
    input logic                m_axis_tlast,
    input logic [M_USER_W-1:0] m_axis_tuser,
    input logic [M_SOFT_W-1:0] m_axis_tsoft
);

  localparam int TRUNCATED = 96;
  localparam logic signed [SOFT_W-1:0] PLUS_MAX = SOFT_W'(SOFT_MAX);
  localparam logic signed [SOFT_W-1:0] MINUS_MAX = SOFT_W'(-SOFT_MAX);

  // ===========================================================================
  // Beat classes
  // ===========================================================================

  logic                     transfer;
  logic                     first_beat;
  logic signed [SOFT_W-1:0] field         [LANES];
  logic                     plus_max;
  logic                     minus_max;
  logic                     sign_differs;
  logic                     cut_last;
  logic                     one_bit_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_beat <= 1'b1;
    else if (transfer) first_beat <= m_axis_tlast;
  end

  always_comb begin
    transfer     = m_axis_tvalid && m_axis_tready;
    plus_max     = 1'b0;
    minus_max    = 1'b0;
    sign_differs = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      field[i] = m_axis_tsoft[i*SOFT_W+:SOFT_W];
      plus_max |= field[i] == PLUS_MAX;
      minus_max |= field[i] == MINUS_MAX;
      sign_differs |= m_axis_tdata[i] ? field[i] > 0 : field[i] < 0;
    end
    cut_last = m_axis_tlast && m_axis_tuser[TRUNCATED] && m_axis_tsoft != '0;

    // a whole one-beat frame with soft only in lane 0 holds one information bit
    one_bit_frame = first_beat && m_axis_tlast && !m_axis_tuser[TRUNCATED]
        && m_axis_tsoft[M_SOFT_W-1:SOFT_W] == '0 && m_axis_tsoft[SOFT_W-1:0] != '0;
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_soft_plus_max :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && plus_max);

  c_soft_minus_max :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && minus_max);

  c_soft_sign_differs :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && sign_differs);

  c_soft_cut_last :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && cut_last);

  c_soft_one_bit :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && one_bit_frame);

endmodule
