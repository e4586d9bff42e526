// =============================================================================
// pz_tmem.sv : banked transpose memory with time-based allocation
// =============================================================================

module pz_tmem
  import pz_pkg::*;
#(
    parameter int N_MAX      = LINK_N_MAX,
    parameter int SYM_W      = R_W + W_W,
    parameter int DEPTH      = 576,
    parameter int RD_LAT     = LINK_TP_RD_LAT,
    parameter int MACRO_BITS = 4096
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // write side
    input logic                         wr_valid,
    input logic                         wr_sob,
    input logic [BEAT_W-1:0]            wr_bw_m1,
    input logic [BEAT_W-1:0]            wr_rb_m1,
    input logic [ LANES-1:0][SYM_W-1:0] wr_data,
    input logic                         abort_valid,
    input logic [ SEQ_W-1:0]            wr_seq,
    input logic [ SEQ_W-1:0]            abort_seq,

    // read side
    input  logic                         rd_start,
    input  logic [TIME_W-1:0]            rd_w0,
    input  logic [BEAT_W-1:0]            rd_bw_m1,
    input  logic [BEAT_W-1:0]            rd_rb_m1,
    output logic                         rd_valid,
    output logic                         rd_sol,
    output logic                         rd_eol,
    output logic [BEAT_W-1:0]            rd_beat,
    output logic [ LANES-1:0][SYM_W-1:0] rd_data
);

  localparam int B_MAX = N_MAX / LANES;
  localparam int WORD_W = 2 * SYM_W;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PAIRS = LANES / 2;
  localparam int DUE_W = $clog2(RD_LAT + B_MAX);

  // ===========================================================================
  // Write slot address
  // ===========================================================================

  // Steps after every even cycle, so it holds the address of the current or
  // next even cycle. Every bank writes this address in its write slot.
  logic [ADDR_W-1:0] slot_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_addr <= '0;
    end else if (!now[0]) begin
      slot_addr <= slot_addr == ADDR_W'(DEPTH - 1) ? '0 : slot_addr + 1'b1;
    end
  end

  // ===========================================================================
  // Write staging
  // ===========================================================================

  logic                         slot_write;
  logic [LANES-1:0][WORD_W-1:0] slot_words;

  pz_tmem_wstage #(
      .B_MAX(B_MAX),
      .SYM_W(SYM_W)
  ) u_wstage (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   (wr_bw_m1),
      .wr_rb_m1   (wr_rb_m1),
      .wr_seq     (wr_seq),
      .wr_data    (wr_data),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .slot_write (slot_write),
      .slot_words (slot_words)
  );

  // ===========================================================================
  // Read address generator
  // ===========================================================================

  logic                          issue;
  logic [ PAIRS-1:0][ADDR_W-1:0] issue_addr;
  logic [LANE_W-1:0]             issue_rot;
  logic [BEAT_W-1:0]             issue_beat;
  logic                          issue_eol;
  logic [ DUE_W-1:0]             issue_due_even;
  logic [ DUE_W-1:0]             issue_due_odd;

  pz_tmem_rdgen #(
      .B_MAX (B_MAX),
      .DEPTH (DEPTH),
      .RD_LAT(RD_LAT)
  ) u_rdgen (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .slot_addr     (slot_addr),
      .rd_start      (rd_start),
      .rd_w0         (rd_w0),
      .rd_bw_m1      (rd_bw_m1),
      .rd_rb_m1      (rd_rb_m1),
      .issue         (issue),
      .issue_addr    (issue_addr),
      .issue_rot     (issue_rot),
      .issue_beat    (issue_beat),
      .issue_eol     (issue_eol),
      .issue_due_even(issue_due_even),
      .issue_due_odd (issue_due_odd)
  );

  // ===========================================================================
  // Bank ports
  // ===========================================================================

  // Registered in front of the banks. Writes load in odd cycles and reads in
  // even cycles, so each access uses the opposite slot.
  logic                         port_en;
  logic                         port_we;
  logic [PAIRS-1:0][ADDR_W-1:0] port_addr;
  logic [LANES-1:0][WORD_W-1:0] port_wdata;
  logic [LANES-1:0][WORD_W-1:0] bank_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en <= 1'b0;
      port_we <= 1'b0;
    end else begin
      port_en <= slot_write || issue;
      port_we <= slot_write;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      port_addr  <= {PAIRS{slot_addr}};
      port_wdata <= slot_words;
    end else if (issue) begin
      port_addr <= issue_addr;
    end
  end

  for (genvar g = 0; g < LANES; g++) begin : g_bank
    pz_ram_sp #(
        .WIDTH     (WORD_W),
        .DEPTH     (DEPTH),
        .MACRO_BITS(MACRO_BITS)
    ) u_bank (
        .clk  (clk),
        .rst_n (rst_n),
        .en   (port_en),
        .we   (port_we),
        .addr (port_addr[g/2]),
        .wdata(port_wdata[g]),
        .rdata(bank_rdata[g])
    );
  end

  // ===========================================================================
  // Read reorder
  // ===========================================================================

  pz_tmem_reorder #(
      .B_MAX (B_MAX),
      .SYM_W (SYM_W),
      .RD_LAT(RD_LAT)
  ) u_reorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .issue_rot     (issue_rot),
      .issue_beat    (issue_beat),
      .issue_eol     (issue_eol),
      .issue_due_even(issue_due_even),
      .issue_due_odd (issue_due_odd),
      .bank_rdata    (bank_rdata),
      .rd_valid      (rd_valid),
      .rd_sol        (rd_sol),
      .rd_eol        (rd_eol),
      .rd_beat       (rd_beat),
      .rd_data       (rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_write && issue));

  a_write_even :
  assert property (@(posedge clk) disable iff (!rst_n) port_en && port_we |-> !now[0]);

  a_read_odd :
  assert property (@(posedge clk) disable iff (!rst_n) port_en && !port_we |-> now[0]);

  a_now_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> now == $past(now) + 1'b1);

  if (N_MAX % LANES != 0 || B_MAX > (1 << BEAT_W)) begin : g_bad_n_max
    $error("pz_tmem: N_MAX must be a multiple of 32 with B_MAX beats in BEAT_W bits");
  end

endmodule
