// =============================================================================
// pz_comb.sv : soft-combining buffers, outcomes and combiner
// =============================================================================

module pz_comb
  import pz_pkg::*;
#(
    parameter int N_MAX      = LINK_N_MAX,
    parameter int NB         = LINK_NB,
    parameter int MACRO_BITS = 4096
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // block events from the formatter
    input  logic                  blk_start,
    input  logic      [SEQ_W-1:0] blk_seq,
    input  comb_req_t             blk_req,
    // only the codes and the combining rule are used
    // verilator lint_off UNUSEDSIGNAL
    input  blk_cfg_t              blk_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  blk_done,
    input  logic      [SEQ_W-1:0] done_seq,
    input  logic                  blk_abort,
    input  logic      [SEQ_W-1:0] abort_seq,
    output blk_comb_t             cur_comb,

    // formatter beats in, engine beats out
    input  logic                       in_valid,
    input  logic                       in_sol,
    input  logic                       in_eol,
    input  logic [BEAT_W-1:0]          in_beat,
    input  logic [ LANES-1:0][R_W-1:0] in_r,
    input  logic [ SEQ_W-1:0]          in_seq,
    output logic                       out_valid,
    output logic                       out_sol,
    output logic                       out_eol,
    output logic [BEAT_W-1:0]          out_beat,
    output logic [ LANES-1:0][R_W-1:0] out_r,
    output logic [ SEQ_W-1:0]          out_seq,
    output logic                       out_abort_valid,
    output logic [ SEQ_W-1:0]          out_abort_seq,

    // column lines of the last half-iteration
    input  logic                                wr_valid,
    input  logic                                wr_first,
    // only the keep flag and the codes are used
    // verilator lint_off UNUSEDSIGNAL
    input  blk_desc_t                           wr_desc,
    input  logic                                wr_sol,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                wr_eol,
    input  logic      [    BEAT_W-1:0]          wr_beat,
    input  logic      [     LANES-1:0][R_W-1:0] wr_r,
    output logic                                wr_taken,
    output logic      [COMB_IDX_W-1:0]          wr_index,

    // final check and frame report
    input logic                  chk_valid,
    input logic                  chk_pass,
    input logic                  chk_keep,
    input logic                  chk_taken,
    input logic [COMB_IDX_W-1:0] chk_index,
    input logic                  rep_valid,
    input logic                  rep_dropped,
    input logic [COMB_IDX_W-1:0] rep_index,

    // registers
    input  logic          rel_valid,
    input  logic [NB-1:0] rel_mask,
    output logic [NB-1:0] held,
    output logic          ev_missed,
    output logic          ev_not_kept
);

  localparam int LAT = comb_lat(N_MAX);
  localparam int BUF_W = NB > 1 ? $clog2(NB) : 1;

  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_FILLING = 2'd1,
    BUF_HELD    = 2'd2
  } buf_state_t;

  // grid beats of a code, the code's beats less whole beats of shortening
  function automatic logic [BEAT_W-1:0] grid_beats_m1(code_t code,
                                                      logic [SHORT_W-LANE_W-1:0] short_beats);
    logic [BEAT_W:0] beats;
    beats = ((BEAT_W + 1)'(1) << code) - (BEAT_W + 1)'(short_beats);
    return BEAT_W'(beats - 1'b1);
  endfunction

  // ===========================================================================
  // Buffer states
  // ===========================================================================

  buf_state_t [NB-1:0] state_q;
  code_cfg_t  [NB-1:0] header_row_q;
  code_cfg_t  [NB-1:0] header_col_q;
  logic       [NB-1:0] checked_q;
  logic       [NB-1:0] release_q;
  logic       [NB-1:0] free;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      free[b] = state_q[b] == BUF_FREE;
      held[b] = state_q[b] == BUF_HELD;
    end
  end

  // ===========================================================================
  // Buffer taken at the first final beat
  // ===========================================================================

  logic [BUF_W-1:0] take_index;

  always_comb begin
    take_index = '0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (free[b]) begin
        take_index = BUF_W'(b);
      end
    end
  end

  assign wr_taken = wr_valid && wr_first && wr_desc.comb.keep && free != '0;
  always_comb begin
    wr_index            = '0;
    wr_index[BUF_W-1:0] = take_index;
  end

  // ===========================================================================
  // Combining decision at the start beat
  // ===========================================================================

  comb_outcome_t             start_outcome;
  logic          [BUF_W-1:0] start_buf;
  logic                      start_read;

  assign start_buf = blk_req.index[BUF_W-1:0];

  always_comb begin
    if (!blk_req.combine) begin
      start_outcome = COMB_NONE;
    end else if (32'(blk_req.index) >= NB) begin
      start_outcome = COMB_REFUSED;
    end else if (held[start_buf] && header_row_q[start_buf] == blk_cfg.row &&
                 header_col_q[start_buf] == blk_cfg.col) begin
      start_outcome = COMB_DONE;
    end else begin
      start_outcome = COMB_MISSED;
    end
  end

  assign start_read = blk_start && start_outcome == COMB_DONE;

  // combining read of the block in progress at the formatter
  logic             reading_q;
  logic [BUF_W-1:0] read_buf_q;
  logic [SEQ_W-1:0] cur_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q  <= 1'b0;
      read_buf_q <= '0;
      cur_seq_q  <= '0;
      cur_comb   <= '0;
    end else if (blk_start) begin
      reading_q        <= start_read;
      read_buf_q       <= start_buf;
      cur_seq_q        <= blk_seq;
      cur_comb.keep    <= blk_req.keep;
      cur_comb.outcome <= start_outcome;
    end else if (blk_done || blk_abort) begin
      reading_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Buffer state updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= {NB{BUF_FREE}};
      header_row_q <= '0;
      header_col_q <= '0;
      checked_q    <= '0;
      release_q    <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        logic taken;
        logic checked;
        logic reported;
        logic start_b;
        logic reading_b;
        logic released;
        taken     = wr_taken && take_index == BUF_W'(b);
        checked   = chk_valid && chk_taken && chk_index == COMB_IDX_W'(b);
        reported  = rep_valid && rep_index == COMB_IDX_W'(b);
        start_b   = start_read && start_buf == BUF_W'(b);
        reading_b = reading_q && read_buf_q == BUF_W'(b);
        released  = rel_valid && rel_mask[b];

        case (state_q[b])
          BUF_FREE: begin
            if (taken) begin
              state_q[b]      <= BUF_FILLING;
              header_row_q[b] <= wr_desc.cfg.row;
              header_col_q[b] <= wr_desc.cfg.col;
              checked_q[b]    <= 1'b0;
            end
          end

          BUF_FILLING: begin
            if (checked && chk_pass) begin
              state_q[b] <= BUF_FREE;
            end else if (checked) begin
              checked_q[b] <= 1'b1;
            end else if (reported) begin
              state_q[b] <= rep_dropped ? BUF_FREE : BUF_HELD;
            end
          end

          // BUF_HELD, the only other state that a_state_legal allows
          default: begin
            // A release that meets a combining read, including one that
            // starts in the same cycle, waits for that read to end.
            if (reading_b && blk_done) begin
              state_q[b]   <= BUF_FREE;
              release_q[b] <= 1'b0;
            end else if (reading_b && blk_abort && !start_b) begin
              if (release_q[b] || released) begin
                state_q[b]   <= BUF_FREE;
                release_q[b] <= 1'b0;
              end
            end else if (reading_b || start_b) begin
              release_q[b] <= release_q[b] || released;
            end else if (released) begin
              state_q[b] <= BUF_FREE;
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_missed   <= 1'b0;
      ev_not_kept <= 1'b0;
    end else begin
      ev_missed <= blk_done &&
          (cur_comb.outcome == COMB_MISSED || cur_comb.outcome == COMB_REFUSED);
      ev_not_kept <= chk_valid && chk_keep && !chk_pass && !chk_taken;
    end
  end

  // ===========================================================================
  // Store
  // ===========================================================================

  logic                       read_go_q;
  logic                       read_cancel_q;
  logic [ BUF_W-1:0]          read_go_buf_q;
  logic [BEAT_W-1:0]          read_br_m1_q;
  logic [BEAT_W-1:0]          read_bc_m1_q;
  logic [ LANES-1:0][R_W-1:0] stored_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_go_q     <= 1'b0;
      read_cancel_q <= 1'b0;
    end else begin
      read_go_q     <= start_read;
      read_cancel_q <= blk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (start_read) begin
      read_go_buf_q <= start_buf;
      read_br_m1_q  <= grid_beats_m1(blk_cfg.row.code, blk_cfg.row.short_len[SHORT_W-1:LANE_W]);
      read_bc_m1_q  <= grid_beats_m1(blk_cfg.col.code, blk_cfg.col.short_len[SHORT_W-1:LANE_W]);
    end
  end

  pz_comb_store #(
      .N_MAX     (N_MAX),
      .NB        (NB),
      .MACRO_BITS(MACRO_BITS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (wr_valid),
      .wr_first (wr_first),
      .wr_eol   (wr_eol),
      .wr_beat  (wr_beat),
      .wr_r     (wr_r),
      .wr_take  (wr_taken),
      .wr_buf   (take_index),
      .rd_start (read_go_q),
      .rd_buf   (read_go_buf_q),
      .rd_br_m1 (read_br_m1_q),
      .rd_bc_m1 (read_bc_m1_q),
      .rd_cancel(read_cancel_q),
      .rd_r     (stored_r),
      .held     (held)
  );

  // ===========================================================================
  // Beat delay
  // ===========================================================================

  typedef struct packed {
    logic                      sol;
    logic                      eol;
    logic [BEAT_W-1:0]         beat;
    logic [SEQ_W-1:0]          seq;
    logic                      combine;
    comb_rule_t                rule;
    logic [LANES-1:0][R_W-1:0] r;
  } beat_t;

  // start decisions reach the beats FMT_LAT cycles later, with beat 0
  logic       [FMT_LAT-1:0] mark_q;
  logic       [FMT_LAT-1:0] mark_combine_q;
  comb_rule_t [FMT_LAT-1:0] mark_rule_q;
  logic                     in_combine_q;
  comb_rule_t               in_rule_q;
  beat_t                    in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q         <= '0;
      mark_combine_q <= '0;
      mark_rule_q    <= '0;
      in_combine_q   <= 1'b0;
      in_rule_q      <= COMB_SUM;
    end else begin
      mark_q         <= {mark_q[FMT_LAT-2:0], blk_start};
      mark_combine_q <= {mark_combine_q[FMT_LAT-2:0], start_read};
      mark_rule_q    <= {mark_rule_q[FMT_LAT-2:0], blk_cfg.comb_rule};
      if (mark_q[FMT_LAT-1]) begin
        in_combine_q <= mark_combine_q[FMT_LAT-1];
        in_rule_q    <= mark_rule_q[FMT_LAT-1];
      end
    end
  end

  always_comb begin
    in_data.sol     = in_sol;
    in_data.eol     = in_eol;
    in_data.beat    = in_beat;
    in_data.seq     = in_seq;
    in_data.combine = mark_q[FMT_LAT-1] ? mark_combine_q[FMT_LAT-1] : in_combine_q;
    in_data.rule    = mark_q[FMT_LAT-1] ? mark_rule_q[FMT_LAT-1] : in_rule_q;
    in_data.r       = in_r;
  end

  logic  [LAT-2:0] delay_valid_q;
  beat_t           delay_q       [LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[LAT-3:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    delay_q[0] <= in_data;
    for (int i = 1; i < LAT - 1; i++) begin
      delay_q[i] <= delay_q[i-1];
    end
  end

  // ===========================================================================
  // Combiner
  // ===========================================================================

  function automatic logic [R_W-1:0] combine_value(comb_rule_t rule, logic [R_W-1:0] stored,
                                                   logic [R_W-1:0] incoming);
    logic signed [R_W:0] sum;
    logic signed [R_W:0] one;
    logic [R_W-1:0] result;
    one = (R_W + 1)'(1);
    sum = (R_W + 1)'(signed'(stored)) + (R_W + 1)'(signed'(incoming));
    if (rule == COMB_MEAN) begin
      // halves round away from zero, so a sum of -1 gives -1 and not 0
      result = R_W'(sum[R_W] ? -((-sum + one) >>> 1) : (sum + one) >>> 1);
    end else if (sum > (R_W + 1)'(R_MAX)) begin
      result = R_W'(R_MAX);
    end else if (sum < -(R_W + 1)'(R_MAX)) begin
      result = -R_W'(R_MAX);
    end else begin
      result = R_W'(sum);
    end
    return result;
  endfunction

  beat_t last;

  assign last = delay_q[LAT-2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= delay_valid_q[LAT-2];
    end
  end

  always_ff @(posedge clk) begin
    out_sol  <= last.sol;
    out_eol  <= last.eol;
    out_beat <= last.beat;
    out_seq  <= last.seq;
    for (int lane = 0; lane < LANES; lane++) begin
      out_r[lane] <= last.combine ? combine_value(last.rule, stored_r[lane], last.r[lane]) :
          last.r[lane];
    end
  end

  // ===========================================================================
  // Abort delay
  // ===========================================================================

  logic [LAT-1:0]            abort_q;
  logic [LAT-1:0][SEQ_W-1:0] abort_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q     <= '0;
      abort_seq_q <= '0;
    end else begin
      abort_q     <= {abort_q[LAT-2:0], blk_abort};
      abort_seq_q <= {abort_seq_q[LAT-2:0], abort_seq};
    end
  end

  assign out_abort_valid = abort_q[LAT-1];
  assign out_abort_seq   = abort_seq_q[LAT-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // cycles since reset, up to the latency
  logic [$clog2(LAT+1)-1:0] settle_q;
  logic                     settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q == ($clog2(LAT + 1))'(LAT);

  // The latency checks look back the whole store read lead.
  // verilator lint_off TICKCOUNT
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_valid == $past(
      in_valid, LAT
  ));

  a_out_seq :
  assert property (@(posedge clk) disable iff (!rst_n) settled && out_valid |-> out_seq == $past(
      in_seq, LAT
  ));

  a_abort_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_abort_valid == $past(
      blk_abort, LAT
  ));
  // verilator lint_on TICKCOUNT

  for (genvar b = 0; b < NB; b++) begin : g_buffer_checks
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[b] == BUF_FREE || state_q[b] == BUF_FILLING || state_q[b] == BUF_HELD);
  end

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_taken |-> free[take_index]);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) reading_q |-> held[read_buf_q]);

  a_release_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_q != '0 |-> reading_q && release_q == (NB'(1) << read_buf_q));

  a_check_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid && chk_taken |-> 32'(chk_index) < NB && state_q[chk_index[BUF_W-1:0]] == BUF_FILLING &&
      !checked_q[chk_index[BUF_W-1:0]]);

  a_report_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> 32'(rep_index) < NB && state_q[rep_index[BUF_W-1:0]] == BUF_FILLING &&
      checked_q[rep_index[BUF_W-1:0]]);

  a_events_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading_q && blk_done |-> done_seq == cur_seq_q);

  a_abort_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading_q && blk_abort |-> abort_seq == cur_seq_q);

  if (FMT_LAT < 2 || LAT < 3) begin : g_bad_lat
    $error("pz_comb: the start mark needs FMT_LAT of at least 2 and a latency of at least 3");
  end

endmodule
