// =============================================================================
// fv_lat_store_probe.sv : sequencer with its store state brought out
// =============================================================================

module fv_lat_store_probe
  import pz_pkg::*;
  import fv_lat_store_pkg::*;
#(
    parameter  int N_MAX  = 32,
    parameter  int STAGES = HI_LINK,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now,

    input logic                  blk_start,
    input logic     [ SEQ_W-1:0] blk_start_seq,
    input logic     [ TAG_W-1:0] blk_start_tag,
    input blk_cfg_t              blk_start_cfg,
    input logic     [TIME_W-1:0] blk_start_due,

    input logic             blk_done,
    input logic [SEQ_W-1:0] blk_done_seq,

    input logic             blk_abort,
    input logic [SEQ_W-1:0] blk_abort_seq,

    input logic             e1_abort,
    input logic [SEQ_W-1:0] e1_abort_seq,

    // holders, bit k for stage k + 1
    output logic       [STAGES-1:0]             go,
    output logic       [STAGES-1:0]             next_valid,
    output logic       [STAGES-1:0][TIME_W-1:0] next_time,
    output stage_blk_t [STAGES-1:0]             next_blk,

    output logic                out_go,
    output logic                out_next_valid,
    output logic   [TIME_W-1:0] out_next_time,
    output entry_t              out_next,

    // open block and store
    output logic                          open_valid,
    output entry_t                        open_entry,
    output logic                          store_write,
    output logic   [  ADDR_W:0]           wr_ptr,
    output logic   [STAGES-1:0][ADDR_W:0] rd_ptr,
    output logic   [STAGES-1:0]           rd_load,
    output entry_t                        rd_entry,
    output entry_t [ DEPTH-1:0]           store
);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic      [STAGES-1:0]             eng_valid;
  logic      [STAGES-1:0]             eng_sol;
  logic      [STAGES-1:0]             eng_eol;
  logic      [STAGES-1:0][BEAT_W-1:0] eng_beat;
  eng_ctx_t  [STAGES-1:0]             eng_ctx;
  logic      [STAGES-2:0]             tp_wr_sob;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_wr_bw_m1;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_wr_rb_m1;
  logic      [STAGES-2:0][ SEQ_W-1:0] tp_wr_seq;
  logic      [STAGES-2:0]             tp_rd_start;
  logic      [STAGES-2:0][TIME_W-1:0] tp_rd_w0;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_rd_bw_m1;
  logic      [STAGES-2:0][BEAT_W-1:0] tp_rd_rb_m1;
  logic                               desc_valid;
  blk_desc_t                          desc;
  logic      [TIME_W-1:0]             desc_due;

  // the store is built in flops, so that its words can be read out below
  pz_iter_seq #(
      .STAGES    (STAGES),
      .N_MAX     (N_MAX),
      .DESC_DEPTH(DEPTH),
      .MACRO_BITS(1 << 20)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_start    (blk_start),
      .blk_start_seq(blk_start_seq),
      .blk_start_tag(blk_start_tag),
      .blk_start_cfg(blk_start_cfg),
      .blk_start_due(blk_start_due),
      .blk_done     (blk_done),
      .blk_done_seq (blk_done_seq),
      .blk_done_comb('0),
      .blk_abort    (blk_abort),
      .blk_abort_seq(blk_abort_seq),
      .e1_abort     (e1_abort),
      .e1_abort_seq (e1_abort_seq),
      .eng_valid    (eng_valid),
      .eng_sol      (eng_sol),
      .eng_eol      (eng_eol),
      .eng_beat     (eng_beat),
      .eng_ctx      (eng_ctx),
      .tp_wr_sob    (tp_wr_sob),
      .tp_wr_bw_m1  (tp_wr_bw_m1),
      .tp_wr_rb_m1  (tp_wr_rb_m1),
      .tp_wr_seq    (tp_wr_seq),
      .tp_rd_start  (tp_rd_start),
      .tp_rd_w0     (tp_rd_w0),
      .tp_rd_bw_m1  (tp_rd_bw_m1),
      .tp_rd_rb_m1  (tp_rd_rb_m1),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .desc_due     (desc_due)
  );

  // ===========================================================================
  // State brought out
  // ===========================================================================

  assign go             = u_dut.go;
  assign next_valid     = u_dut.next_valid;
  assign next_time      = u_dut.next_time;
  assign next_blk       = u_dut.next_blk;
  assign out_go         = u_dut.out_go;
  assign out_next_valid = u_dut.out_next_valid;
  assign out_next_time  = u_dut.out_next_time;
  assign out_next       = u_dut.out_next;
  assign open_valid     = u_dut.open_valid;
  assign open_entry     = u_dut.open_entry;
  assign store_write    = u_dut.store_write;
  assign wr_ptr         = u_dut.u_store.wr_ptr;
  assign rd_ptr         = u_dut.u_store.rd_ptr;
  assign rd_load        = u_dut.rd_load;
  assign rd_entry       = u_dut.rd_entry;

  for (genvar i = 0; i < DEPTH; i++) begin : g_word
    assign store[i] = u_dut.u_store.u_ram.g_flops.mem[i];
  end

endmodule
