// =============================================================================
// fv_regs.sv : active configuration moves only at a block start
// =============================================================================

module fv_regs
  import pz_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       11:0] paddr,
    input logic [       31:0] pwdata,
    input logic [        3:0] pstrb,
    input logic [        2:0] pprot,
    input logic [TOTAL_W-1:0] lat_natural,
    input logic               lat_chk_ok,
    input logic               lat_chk_ready,
    input logic               drained,
    input logic               blk_start,
    input logic               in_block_beat,
    input logic               enc_blk_start,
    input logic               ev_blk_done,
    input logic               ev_blk_abort,
    input logic [  TAG_W-1:0] ev_abort_tag,
    input logic               ev_discard,
    input logic               ev_overrun,
    input logic               ev_fail,
    input logic               enc_blk_done,
    input logic               enc_error,
    input logic               enc_discard,
    input logic [LINK_NB-1:0] comb_held,
    input logic               ev_comb_missed,
    input logic               ev_not_kept,
    input logic               ev_et_term,
    input logic               ev_et_bypass
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                      pready;
  logic    [           31:0] prdata;
  logic                      pslverr;
  pz_cfg_t                   lat_chk_cfg;
  pz_cfg_t                   lat_act_cfg;
  pz_cfg_t                   enc_cfg_blk;
  logic                      cfg_wait;
  pz_cfg_t                   cfg_blk;
  logic    [CFG_INDEX_W-1:0] cfg_blk_index;
  logic                      irq;
  pz_cfg_t                   active;
  pz_cfg_t                   pending;
  logic                      comb_rel_valid;
  logic    [    LINK_NB-1:0] comb_rel_mask;

  pz_regs u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .lat_natural   (lat_natural),
      .lat_act_cfg   (lat_act_cfg),
      .lat_chk_cfg   (lat_chk_cfg),
      .lat_chk_ok    (lat_chk_ok),
      .lat_chk_ready (lat_chk_ready),
      .cfg_blk       (cfg_blk),
      .cfg_blk_index (cfg_blk_index),
      .blk_start     (blk_start),
      .in_block_beat (in_block_beat),
      .cfg_wait      (cfg_wait),
      .drained       (drained),
      .enc_cfg_blk   (enc_cfg_blk),
      .enc_blk_start (enc_blk_start),
      .ev_blk_done   (ev_blk_done),
      .ev_blk_abort  (ev_blk_abort),
      .ev_abort_tag  (ev_abort_tag),
      .ev_discard    (ev_discard),
      .ev_overrun    (ev_overrun),
      .ev_fail       (ev_fail),
      .enc_blk_done  (enc_blk_done),
      .enc_error     (enc_error),
      .enc_discard   (enc_discard),
      .comb_held     (comb_held),
      .comb_rel_valid(comb_rel_valid),
      .comb_rel_mask (comb_rel_mask),
      .ev_comb_missed(ev_comb_missed),
      .ev_not_kept   (ev_not_kept),
      .ev_et_term    (ev_et_term),
      .ev_et_bypass  (ev_et_bypass),
`ifdef FORMAL
      // exposed from the unit's active and pending copies by the proof script
      .active_q      (active),
      .pending_q     (pending),
`endif
      .irq           (irq)
  );

`ifndef FORMAL
  assign active  = u_dut.active_q;
  assign pending = u_dut.u_cfg.pending_q;
`endif

  // ===========================================================================
  // Code range
  // ===========================================================================

  // Every copy that a block or the encoder can take holds codes of the link
  // build, n <= 128 and s <= k - 1 with k of the code's own t.
  function automatic logic code_held(input code_cfg_t code_cfg);
    return code_n(code_cfg.code) <= LINK_N_MAX &&
        int'(code_cfg.short_len) < code_k(code_cfg.code, code_cfg.t_m1);
  endfunction

  function automatic logic codes_held(input pz_cfg_t cfg);
    return code_held(cfg.row) && code_held(cfg.col) && code_held(cfg.enc_row) &&
        code_held(cfg.enc_col);
  endfunction

  logic active_held;
  logic pending_held;
  logic offered_held;
  logic enc_offered_held;
  logic copies_held;

  assign active_held = codes_held(active);
  assign pending_held = codes_held(pending);
  assign offered_held = codes_held(cfg_blk);
  assign enc_offered_held = code_held(enc_cfg_blk.enc_row) && code_held(enc_cfg_blk.enc_col);
  assign copies_held = active_held && pending_held && offered_held && enc_offered_held;

  // ===========================================================================
  // Active copy history
  // ===========================================================================

  // The decoder fields follow blk_start and the encoder fields enc_blk_start.
  function automatic pz_cfg_t decoder_part(input pz_cfg_t cfg);
    pz_cfg_t part;
    part         = cfg;
    part.enc_row = '0;
    part.enc_col = '0;
    return part;
  endfunction

  function automatic pz_cfg_t encoder_part(input pz_cfg_t cfg);
    pz_cfg_t part;
    part         = '0;
    part.enc_row = cfg.enc_row;
    part.enc_col = cfg.enc_col;
    return part;
  endfunction

  logic    known;
  logic    start_last;
  logic    enc_start_last;
  pz_cfg_t active_last;
  pz_cfg_t started_last;
  pz_cfg_t enc_started_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known            <= 1'b0;
      start_last       <= 1'b0;
      enc_start_last   <= 1'b0;
      active_last      <= '0;
      started_last     <= '0;
      enc_started_last <= '0;
    end else begin
      known            <= 1'b1;
      start_last       <= blk_start;
      enc_start_last   <= enc_blk_start;
      active_last      <= active;
      started_last     <= cfg_blk;
      enc_started_last <= enc_cfg_blk;
    end
  end

  logic decoder_held;
  logic encoder_held;
  logic start_taken;
  logic enc_start_taken;

  assign decoder_held = decoder_part(active) == decoder_part(active_last);
  assign encoder_held = encoder_part(active) == encoder_part(active_last);
  assign start_taken = decoder_part(active) == decoder_part(started_last);
  assign enc_start_taken = encoder_part(active) == encoder_part(enc_started_last);

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Proof form
  // ---------------------------------------------------------------------------

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  f_decoder_at_start :
  assert property (@(posedge clk) !rst_n || !known || start_last || decoder_held);

  f_encoder_at_start :
  assert property (@(posedge clk) !rst_n || !known || enc_start_last || encoder_held);

  f_start_takes_block_cfg :
  assert property (@(posedge clk) !rst_n || !known || !start_last || start_taken);

  f_enc_start_takes_setting :
  assert property (@(posedge clk) !rst_n || !known || !enc_start_last || enc_start_taken);

  f_code_range :
  assert property (@(posedge clk) !rst_n || copies_held);

  c_decoder_change :
  cover property (@(posedge clk) rst_n && known && !decoder_held);

  c_encoder_change :
  cover property (@(posedge clk) rst_n && known && !encoder_held);

`else

  // ---------------------------------------------------------------------------
  // Simulation form
  // ---------------------------------------------------------------------------

  a_decoder_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) known && !start_last |-> decoder_held);

  a_encoder_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) known && !enc_start_last |-> encoder_held);

  a_start_takes_block_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) known && start_last |-> start_taken);

  a_enc_start_takes_setting :
  assert property (@(posedge clk) disable iff (!rst_n) known && enc_start_last |-> enc_start_taken);

  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n) copies_held);

`endif

endmodule
