// =============================================================================
// pz_out_tp.sv : output transpose of the final decisions
// =============================================================================

module pz_out_tp
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter  int N_MAX      = LINK_N_MAX,
    parameter  int MACRO_BITS = 4096,
    localparam int B_MAX      = b_max(N_MAX),
    localparam int WORDS      = tp_words(N_MAX),
    localparam int ADDR_W     = $clog2(WORDS),
    localparam int HALVES     = LANES / 2
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // column beats from E8
    input  logic              wr_valid,
    input  logic              wr_first,
    input  logic              wr_eol,
    input  logic [BEAT_W-1:0] wr_beat,
    input  logic [ LANES-1:0] wr_data,
    output logic [ADDR_W-1:0] wr_base,

    // row-pair reads, one address per pair of banks
    output logic                          read_slot,
    input  logic                          rd_issue,
    input  logic [LANE_W-1:0]             rd_rotation,
    input  logic [HALVES-1:0][ADDR_W-1:0] rd_addr,
    output logic                          rd_valid,
    output logic [ LANES-1:0]             rd_even,
    output logic [ LANES-1:0]             rd_odd
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int PAIR_W = 2;
  // An odd column pushes a word every beat and the banks take one every
  // second cycle, so up to B_MAX/2 + 1 words wait. The depth is rounded up to
  // a power of two for the pointer wrap.
  localparam int QUEUE = 1 << $clog2(B_MAX / 2 + 1);
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int SLOT_W = beat_index_w(B_MAX);
  localparam int SLOTS = 1 << SLOT_W;

  typedef logic [LANES-1:0][PAIR_W-1:0] bank_word_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    bank_word_t        data;
  } pair_write_t;

  // ===========================================================================
  // Slot phase
  // ===========================================================================

  // Banks are written in even slots and read in odd slots, so one port serves both.
  // A read is issued in the write slot before its own slot, so the bank
  // addresses leave flops.
  logic phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  assign read_slot = phase;

  // ===========================================================================
  // Write staging
  // ===========================================================================

  logic        [LINE_W-1:0]            column_q;
  logic        [LINE_W-1:0]            column;
  logic        [ SLOTS-1:0][LANES-1:0] even_column;
  logic        [ADDR_W-1:0]            wr_next;
  logic                                pair_push;
  pair_write_t                         pair;

  assign column    = wr_first ? '0 : column_q;
  assign pair_push = wr_valid && column[0];
  assign wr_base   = wr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      wr_next  <= '0;
    end else begin
      if (wr_valid) begin
        column_q <= wr_eol ? column + 1'b1 : column;
      end
      if (pair_push) begin
        wr_next <= wr_next == ADDR_W'(WORDS - 1) ? '0 : wr_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && !column[0]) begin
      even_column[wr_beat[SLOT_W-1:0]] <= wr_data;
    end
  end

  // Word (p, g) holds columns 2p and 2p+1 of grid row g and lives in bank
  // (g + 2p) mod 32, so a write of 32 rows and a read of two rows over 32
  // columns each touch every bank once.
  always_comb begin
    pair.addr = wr_next;
    for (int k = 0; k < LANES; k++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(k) - {column[LANE_W-1:1], 1'b0};
      pair.data[k] = {wr_data[lane], even_column[wr_beat[SLOT_W-1:0]][lane]};
    end
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================

  pair_write_t [  QUEUE-1:0] queue;
  logic        [QUEUE_W-1:0] queue_head;
  logic        [QUEUE_W-1:0] queue_tail;
  logic        [  QUEUE_W:0] queue_count;
  logic                      queue_pop;

  assign queue_pop = !phase && queue_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (pair_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(pair_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pair_push) begin
      queue[queue_tail] <= pair;
    end
  end

  // ===========================================================================
  // Read addresses
  // ===========================================================================

  logic [LANES-1:0][ADDR_W-1:0] read_addr_q;
  logic                         read_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= 1'b0;
    end else begin
      read_issue_q <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      for (int k = 0; k < LANES; k++) begin
        read_addr_q[k] <= rd_addr[k/2];
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  bank_word_t bank_rdata;

  for (genvar k = 0; k < LANES; k++) begin : g_bank
    pz_ram_sp #(
        .WIDTH     (PAIR_W),
        .DEPTH     (WORDS),
        .MACRO_BITS(MACRO_BITS)
    ) u_bank (
        .clk  (clk),
        .rst_n (rst_n),
        .en   (queue_pop || read_issue_q),
        .we   (!phase),
        .addr (phase ? read_addr_q[k] : queue[queue_head].addr),
        .wdata(queue[queue_head].data[k]),
        .rdata(bank_rdata[k])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic              read_pending;
  logic [LANE_W-1:0] read_rotation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      rd_valid     <= 1'b0;
    end else begin
      read_pending <= read_issue_q;
      rd_valid     <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      read_rotation <= rd_rotation;
    end
    if (read_pending) begin
      for (int j = 0; j < LANES / 2; j++) begin
        for (int e = 0; e < PAIR_W; e++) begin
          rd_even[2*j+e] <= bank_rdata[read_rotation+LANE_W'(2*j)][e];
          rd_odd[2*j+e]  <= bank_rdata[read_rotation+LANE_W'(2*j+1)][e];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !phase);

  a_write_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_beat) < B_MAX);

  a_read_row_even :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !rd_rotation[0]);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_push |-> queue_count < (QUEUE_W + 1)'(QUEUE) || queue_pop);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= B_MAX / 2 + 1);

endmodule
