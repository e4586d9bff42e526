// =============================================================================
// fv_enc.sv : encoder blocks checked for zero syndromes
// =============================================================================

module fv_enc
  import pz_pkg::*;
#(
    parameter int N_MAX = 32,
    // one information bit set in a block, at a position held for the run
    parameter bit SINGLE_BIT = 1'b0,
    // the placed beat taken to hold at most one set lane
    parameter bit HINT = 1'b0,
    // reset only at the start and the sink always ready
    parameter bit STEADY = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_axis_info_tvalid,
    input logic [LANES-1:0] s_axis_info_tdata,
    input logic             s_axis_info_tuser,
    input logic             m_axis_code_tready,
    input code_cfg_t        enc_row,
    input code_cfg_t        enc_col,
    input logic [4:0]       pick_word,
    input logic [4:0]       pick_bit
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  pz_cfg_t          cfg_blk;
  logic             s_axis_info_tready;
  logic             m_axis_code_tvalid;
  logic [LANES-1:0] m_axis_code_tdata;
  logic             m_axis_code_tuser;
  logic             m_axis_code_tlast;
  logic             enc_blk_start;
  logic             enc_blk_done;
  logic             enc_error;
  logic             enc_discard;

  always_comb begin
    cfg_blk         = '0;
    cfg_blk.enc_row = enc_row;
    cfg_blk.enc_col = enc_col;
  end

  // read by the proof script at N_MAX = 32, without its assertions
  logic             placed_valid;
  logic [LANES-1:0] placed;
  logic             path_valid;
  logic [LANES-1:0] path_data;
  logic             path_sob;
  logic             path_eob;

  pz_enc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_info_tvalid(s_axis_info_tvalid),
      .s_axis_info_tready(s_axis_info_tready),
      .s_axis_info_tdata (s_axis_info_tdata),
      .s_axis_info_tuser (s_axis_info_tuser),
      .m_axis_code_tvalid(m_axis_code_tvalid),
      .m_axis_code_tready(m_axis_code_tready),
      .m_axis_code_tdata (m_axis_code_tdata),
      .m_axis_code_tuser (m_axis_code_tuser),
      .m_axis_code_tlast (m_axis_code_tlast),
      .cfg_blk           (cfg_blk),
      .enc_blk_start     (enc_blk_start),
      .enc_error         (enc_error),
      .enc_discard       (enc_discard),
`ifdef FORMAL
      // exposed by the proof script
      .u_path_place_valid_q(placed_valid),
      .u_path_place_data_q(placed),
      .path_valid         (path_valid),
      .path_data          (path_data),
      .path_sob           (path_sob),
      .path_eob           (path_eob),
`endif
      .enc_blk_done      (enc_blk_done)
  );

  // ===========================================================================
  // Settings of the blocks in flight
  // ===========================================================================

  // Blocks leave in the order they started. The buffer holds at most three
  // marked words and the grid one more block, so eight entries never fill.
  localparam int QUEUE = 8;

  code_cfg_t [QUEUE-1:0] queue_row_q;
  code_cfg_t [QUEUE-1:0] queue_col_q;
  logic      [      2:0] queue_in_q;
  logic      [      2:0] queue_out_q;
  logic      [      2:0] queue_path_q;
  logic      [      3:0] queue_count_q;
  logic                  first_out;

  assign first_out = m_axis_code_tvalid && m_axis_code_tready && m_axis_code_tuser;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_in_q    <= '0;
      queue_out_q   <= '0;
      queue_path_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (enc_blk_start) begin
        queue_in_q <= queue_in_q + 1'b1;
      end
      if (first_out) begin
        queue_out_q <= queue_out_q + 1'b1;
      end
      if (path_valid && path_sob) begin
        queue_path_q <= queue_path_q + 1'b1;
      end
      queue_count_q <= queue_count_q + 4'(enc_blk_start) - 4'(first_out);
    end
  end

  always_ff @(posedge clk) begin
    if (enc_blk_start) begin
      queue_row_q[queue_in_q] <= enc_row;
      queue_col_q[queue_in_q] <= enc_col;
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================

  pz_enc_syndrome_chk #(
      .N_MAX(N_MAX)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (m_axis_code_tvalid),
      .tready (m_axis_code_tready),
      .tdata  (m_axis_code_tdata),
      .tuser  (m_axis_code_tuser),
      .tlast  (m_axis_code_tlast),
      .row_cfg(queue_row_q[queue_out_q]),
      .col_cfg(queue_col_q[queue_out_q])
  );

  // The same check on the grid stream ahead of the output queue, where every
  // beat is compared in the cycle it is made.
  pz_enc_syndrome_chk #(
      .N_MAX(N_MAX)
  ) u_path_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (path_valid),
      .tready (1'b1),
      .tdata  (path_data),
      .tuser  (path_sob),
      .tlast  (path_eob),
      .row_cfg(queue_row_q[queue_path_q]),
      .col_cfg(queue_col_q[queue_path_q])
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic init = 1'b1;
  logic [4:0] word_q;
  logic [4:0] pick_word_q;
  logic [4:0] pick_bit_q;
  logic [4:0] word_index;
  logic held_q;
  logic [LANES-1:0] held_data_q;
  logic held_user_q;

  always_ff @(posedge clk) begin
    init        <= 1'b0;
    held_q      <= rst_n && s_axis_info_tvalid && !s_axis_info_tready;
    held_data_q <= s_axis_info_tdata;
    held_user_q <= s_axis_info_tuser;
    pick_word_q <= pick_word;
    pick_bit_q  <= pick_bit;
  end

  // information words of the block so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (s_axis_info_tvalid && s_axis_info_tready) begin
      word_q <= word_index + 1'b1;
    end
  end

  assign word_index = s_axis_info_tuser ? '0 : word_q;

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else if (STEADY) begin
      assume (rst_n);
      assume (m_axis_code_tready);
    end
    assume (int'(enc_row.code) < $clog2(b_max(N_MAX)) + 1);
    assume (int'(enc_col.code) < $clog2(b_max(N_MAX)) + 1);
    assume (int'(enc_row.short_len) < code_k(enc_row.code));
    assume (int'(enc_col.short_len) < code_k(enc_col.code));
    if (SINGLE_BIT) begin
      if (!init) begin
        assume (pick_word == pick_word_q && pick_bit == pick_bit_q);
      end
      assume (s_axis_info_tdata == (word_index == pick_word ? LANES'(1) << pick_bit : '0));
    end
    if (held_q && rst_n) begin
      assume (s_axis_info_tvalid);
      assume (s_axis_info_tdata == held_data_q);
      assume (s_axis_info_tuser == held_user_q);
    end
  end

  always_comb begin
    if (HINT && placed_valid) begin
      for (int i = 0; i < LANES; i++) begin
        for (int j = i + 1; j < LANES; j++) begin
          assume (!(placed[i] && placed[j]));
        end
      end
    end
  end

  f_placed_single :
  assert property (@(posedge clk)
      !rst_n || !SINGLE_BIT || !placed_valid || (placed & (placed - 1'b1)) == '0);

  f_queue_in_range :
  assert property (@(posedge clk) !rst_n || queue_count_q < 4'(QUEUE));

endmodule
