// =============================================================================
// pz_regs_cfg.sv : pending and active configuration copies
// =============================================================================

module pz_regs_cfg
  import pz_pkg::*;
#(
    parameter int BUILD       = 1,
    parameter int TOTAL_RESET = link_latency()
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // checked requests
    input pz_cfg_t shadow,
    input logic    commit_ok,
    input logic    enc_commit_ok,

    // The link build reads the idle count and the natural latency, the
    // terminal build the drain flag.
    // verilator lint_off UNUSEDSIGNAL
    input logic [TOTAL_W-1:0] lat_natural,
    input logic               in_block_beat,
    input logic               drained,
    // verilator lint_on UNUSEDSIGNAL

    // block starts
    input  logic                      blk_start,
    input  logic                      enc_blk_start,
    output pz_cfg_t                   cfg_blk,
    output logic    [CFG_INDEX_W-1:0] cfg_blk_index,
    output pz_cfg_t                   enc_cfg_blk,
    output logic                      cfg_wait,

    // state for status and interrupts
    output pz_cfg_t                   active_q,
    output logic                      pending_valid_q,
    output logic                      enc_pending_q,
    output logic                      apply,
    output logic    [CFG_INDEX_W-1:0] cfg_index_q
);

  localparam int BUILD_LINK = 1;
  localparam pz_cfg_t RESET_CFG = cfg_reset(TOTAL_W'(TOTAL_RESET));

  // ===========================================================================
  // Copies
  // ===========================================================================

  // The decoder fields and the encoder codes of one struct are pending and
  // applied independently.
  pz_cfg_t   pending_q;
  pz_cfg_t   pending_d;
  pz_cfg_t   active_d;
  logic      pending_valid_d;
  logic      enc_pending_d;
  logic      apply_now;
  code_cfg_t enc_row_q;
  code_cfg_t enc_col_q;
  code_cfg_t enc_row_d;
  code_cfg_t enc_col_d;

  assign apply = blk_start && apply_now;

  // The encoder codes for a block starting now are registered from the next
  // pending and active copies, so the encoder's block setup arithmetic starts
  // at a flop rather than behind the pending select.
  always_comb begin
    enc_cfg_blk         = active_q;
    enc_cfg_blk.enc_row = enc_row_q;
    enc_cfg_blk.enc_col = enc_col_q;
    cfg_blk             = apply_now ? pending_q : active_q;
    cfg_blk.enc_row     = enc_row_q;
    cfg_blk.enc_col     = enc_col_q;
  end

  assign cfg_blk_index = apply_now ? cfg_index_q + 1'b1 : cfg_index_q;

  always_comb begin
    pending_d = pending_q;
    if (commit_ok) begin
      pending_d         = shadow;
      pending_d.enc_row = pending_q.enc_row;
      pending_d.enc_col = pending_q.enc_col;
    end
    if (enc_commit_ok) begin
      pending_d.enc_row = shadow.enc_row;
      pending_d.enc_col = shadow.enc_col;
    end
  end

  always_comb begin
    active_d = active_q;
    if (blk_start) begin
      active_d         = cfg_blk;
      active_d.enc_row = active_q.enc_row;
      active_d.enc_col = active_q.enc_col;
    end
    if (enc_blk_start) begin
      active_d.enc_row = enc_cfg_blk.enc_row;
      active_d.enc_col = enc_cfg_blk.enc_col;
    end
  end

  assign pending_valid_d = commit_ok || (pending_valid_q && !apply);
  assign enc_pending_d   = enc_commit_ok || (enc_pending_q && !enc_blk_start);
  assign enc_row_d       = enc_pending_d ? pending_d.enc_row : active_d.enc_row;
  assign enc_col_d       = enc_pending_d ? pending_d.enc_col : active_d.enc_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= RESET_CFG;
      active_q        <= RESET_CFG;
      pending_valid_q <= 1'b0;
      enc_pending_q   <= 1'b0;
      enc_row_q       <= RESET_CFG.enc_row;
      enc_col_q       <= RESET_CFG.enc_col;
      cfg_index_q     <= '0;
    end else begin
      pending_q       <= pending_d;
      active_q        <= active_d;
      pending_valid_q <= pending_valid_d;
      enc_pending_q   <= enc_pending_d;
      enc_row_q       <= enc_row_d;
      enc_col_q       <= enc_col_d;
      if (apply) begin
        cfg_index_q <= cfg_index_q + 1'b1;
      end
    end
  end

  if (BUILD == BUILD_LINK) begin : g_link

    // =========================================================================
    // Lowering the total
    // =========================================================================

    // A pending commit may apply once the input has been idle for at least
    // drop cycles, where drop is how far it lowers the total in force (zero
    // or negative when it does not).
    localparam int DROP_W = TOTAL_W + 1;

    function automatic logic signed [DROP_W-1:0] effective_total(
        logic const_delay, logic [TOTAL_W-1:0] total, logic [TOTAL_W-1:0] natural_total);
      return $signed({1'b0, const_delay ? total : natural_total});
    endfunction

    logic        [TOTAL_W-1:0] idle_q;
    logic        [TOTAL_W-1:0] idle_inc;
    logic signed [ DROP_W-1:0] idle_signed;
    logic signed [ DROP_W-1:0] drop_q;
    logic signed [ DROP_W-1:0] drop_d;
    logic signed [ DROP_W-1:0] active_effective;
    logic signed [ DROP_W-1:0] pending_effective;
    logic signed [ DROP_W-1:0] shadow_effective;
    logic signed [ DROP_W-1:0] drop_from_active;
    logic signed [ DROP_W-1:0] drop_from_pending;

    assign idle_inc = idle_q + TOTAL_W'(idle_q != '1);
    assign idle_signed = $signed({1'b0, idle_inc});

    assign active_effective = effective_total(active_q.const_delay, active_q.total, lat_natural);
    assign pending_effective = effective_total(pending_q.const_delay, pending_q.total, lat_natural);
    assign shadow_effective = effective_total(shadow.const_delay, shadow.total, lat_natural);

    assign drop_from_active = active_effective - shadow_effective;
    assign drop_from_pending = pending_effective - shadow_effective;

    // the reference is the configuration in force after this cycle
    always_comb begin
      drop_d = drop_q;
      if (commit_ok) begin
        drop_d = apply ? drop_from_pending : drop_from_active;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q <= '0;
        drop_q <= '0;
      end else begin
        idle_q <= in_block_beat ? '0 : idle_inc;
        drop_q <= drop_d;
      end
    end

    // =========================================================================
    // Apply decision
    // =========================================================================

    // The start-of-block and the beat come straight from the input port, and
    // synthesis moves a late select in front of the compares. The decision
    // for the next cycle is therefore registered for each input case (idle,
    // beat, start-of-block), and the registered beat and start pick one.
    logic apply_idle_q;
    logic apply_beat_q;
    logic apply_start_q;
    logic beat_q;
    logic start_q;

    function automatic logic next_apply(logic applied, logic committed, logic pending,
                                        logic hold_ok, logic active_ok, logic pending_ok);
      if (committed) begin
        return applied ? pending_ok : active_ok;
      end
      return pending && !applied && hold_ok;
    endfunction

    assign apply_now = start_q ? apply_start_q : beat_q ? apply_beat_q : apply_idle_q;
    assign cfg_wait  = 1'b0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apply_idle_q  <= 1'b0;
        apply_beat_q  <= 1'b0;
        apply_start_q <= 1'b0;
        beat_q        <= 1'b0;
        start_q       <= 1'b0;
      end else begin
        apply_idle_q <= next_apply(
            1'b0,
            commit_ok,
            pending_valid_q,
            drop_q <= idle_signed,
            drop_from_active <= idle_signed,
            drop_from_pending <= idle_signed
        );
        apply_beat_q <= next_apply(
            1'b0,
            commit_ok,
            pending_valid_q,
            drop_q <= 0,
            drop_from_active <= 0,
            drop_from_pending <= 0
        );
        apply_start_q <= next_apply(
            apply_now,
            commit_ok,
            pending_valid_q,
            drop_q <= 0,
            drop_from_active <= 0,
            drop_from_pending <= 0
        );
        beat_q <= in_block_beat;
        start_q <= blk_start;
      end
    end

    a_lowering_waits :
    assert property (@(posedge clk) disable iff (!rst_n) apply_now |-> drop_q <= $signed(
        {1'b0, idle_q}
    ));

  end else begin : g_term

    // =========================================================================
    // Drain
    // =========================================================================

    // Every valid commit waits until the sequencer reports the decoder and
    // the output drained, and no block starts in between.
    assign apply_now = pending_valid_q && drained;
    assign cfg_wait  = pending_valid_q;

    a_start_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n) blk_start && cfg_wait |-> drained);

    a_no_encoder :
    assert property (@(posedge clk) disable iff (!rst_n) !enc_commit_ok && !enc_pending_q);

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_apply_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) apply_now |-> pending_valid_q);

  a_enc_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_row_q == (enc_pending_q ? pending_q.enc_row : active_q.enc_row)
      && enc_col_q == (enc_pending_q ? pending_q.enc_col : active_q.enc_col));

  a_enc_apply_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enc_blk_start |=> active_q.enc_row == $past(active_q.enc_row)
                         && active_q.enc_col == $past(active_q.enc_col));

  // early termination fields move with the other decoder fields, and stay
  // at their reset values in the link build
  a_et_apply_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apply |=> active_q.et_enable == $past(active_q.et_enable)
                 && active_q.et_min == $past(active_q.et_min));

  if (BUILD == BUILD_LINK) begin : g_link_et
    a_et_link_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q.et_enable == RESET_CFG.et_enable && pending_q.et_min == RESET_CFG.et_min
        && active_q.et_enable == RESET_CFG.et_enable && active_q.et_min == RESET_CFG.et_min);
  end

endmodule
