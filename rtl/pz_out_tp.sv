// =============================================================================
// pz_out_tp.sv : output transpose of the final decisions
// =============================================================================

module pz_out_tp
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter  int N_MAX       = LINK_N_MAX,
    parameter  bit SOFT        = 1'b1,
    parameter  int MACRO_BITS  = 4096,
    localparam int B_MAX       = b_max(N_MAX),
    localparam int DEPTH       = tp_depth(N_MAX),
    localparam int ADDR_W      = $clog2(DEPTH),
    localparam int BEAT_HALVES = 2
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // column beats from E8
    input  logic                          wr_valid,
    input  logic                          wr_first,
    input  logic                          wr_eol,
    input  logic [BEAT_W-1:0]             wr_beat,
    input  logic [ LANES-1:0]             wr_data,
    // unused without SOFT
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ LANES-1:0][SOFT_W-1:0] wr_soft,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ADDR_W-1:0]             wr_base,

    // row-pair reads, one address per half beat
    output logic                               read_slot,
    input  logic                               rd_issue,
    input  logic [     LANE_W-1:0]             rd_row,
    input  logic [BEAT_HALVES-1:0][ADDR_W-1:0] rd_addr,
    output logic                               rd_valid,
    output logic [      LANES-1:0]             rd_even,
    output logic [      LANES-1:0]             rd_odd,
    output logic [      LANES-1:0][SOFT_W-1:0] rd_even_soft,
    output logic [      LANES-1:0][SOFT_W-1:0] rd_odd_soft
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int PAIR_W = 2;
  localparam int BANKS = LANES / 2;
  localparam int BANK_W = $clog2(BANKS);
  localparam int HALF_BANKS = BANKS / 2;
  localparam int HALF_ROWS = LANES / 2;
  localparam int CELL_W = SOFT ? SOFT_W + 1 : 1;
  localparam int WORD_W = HALF_ROWS * PAIR_W * CELL_W;
  // An odd column pushes a pair every beat and the banks take one every
  // second cycle, so up to B_MAX/2 + 1 pairs wait. The depth is rounded up to
  // a power of two for the pointer wrap. It is at least two, because one
  // entry would leave the pointers zero bits wide and their index past the end.
  localparam int QUEUE_MIN = 2;
  localparam int QUEUE = 1 << $clog2(B_MAX / 2 + 1 > QUEUE_MIN ? B_MAX / 2 + 1 : QUEUE_MIN);
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int SLOT_W = beat_index_w(B_MAX);
  localparam int SLOTS = 1 << SLOT_W;

  // A cell holds the decision in bit 0 and, with SOFT, the soft value above it.
  typedef logic [CELL_W-1:0] cell_t;
  typedef cell_t [HALF_ROWS-1:0][PAIR_W-1:0] bank_word_t;

  typedef struct packed {
    logic [ADDR_W-1:0]            addr;
    logic [BANK_W-1:0]            pair;
    bank_word_t [BEAT_HALVES-1:0] data;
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
  // Cells
  // ===========================================================================

  cell_t [LANES-1:0] wr_cells;
  cell_t [LANES-1:0] rd_even_cells;
  cell_t [LANES-1:0] rd_odd_cells;

  for (genvar i = 0; i < LANES; i++) begin : g_cell
    if (SOFT) begin : g_soft
      assign wr_cells[i]     = {wr_soft[i], wr_data[i]};
      assign rd_even_soft[i] = rd_even_cells[i][CELL_W-1:1];
      assign rd_odd_soft[i]  = rd_odd_cells[i][CELL_W-1:1];
    end else begin : g_hard
      assign wr_cells[i]     = wr_data[i];
      assign rd_even_soft[i] = '0;
      assign rd_odd_soft[i]  = '0;
    end
    assign rd_even[i] = rd_even_cells[i][0];
    assign rd_odd[i]  = rd_odd_cells[i][0];
  end

  // ===========================================================================
  // Write staging
  // ===========================================================================

  logic        [LINE_W-1:0]            column_q;
  logic        [LINE_W-1:0]            column;
  cell_t       [ SLOTS-1:0][LANES-1:0] even_column;
  logic        [ADDR_W-1:0]            group_addr;
  logic                                pair_push;
  logic                                group_end;
  pair_write_t                         pair;

  assign column    = wr_first ? '0 : column_q;
  assign pair_push = wr_valid && column[0];
  assign group_end = pair_push && wr_eol && column[BANK_W-1:0] == '1;
  assign wr_base   = group_addr;

  // The words of eight column pairs share a bank address, one word per bank,
  // and the next eight pairs take the next Bc addresses. A block therefore
  // uses 2*Br*Bc addresses of every bank, and the next block starts where it
  // ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q   <= '0;
      group_addr <= '0;
    end else begin
      if (wr_valid) begin
        column_q <= wr_eol ? column + 1'b1 : column;
      end
      if (group_end) begin
        group_addr <= ADDR_W'(int'(group_addr) + int'(wr_beat) + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && !column[0]) begin
      even_column[wr_beat[SLOT_W-1:0]] <= wr_cells;
    end
  end

  // Half h of pair p holds rows 16h to 16h+15 of one grid row group and
  // lives in bank (p + 8h) mod 16, so a write of one pair uses two banks and
  // a read of two rows over 32 columns uses all sixteen.
  always_comb begin
    pair.addr = ADDR_W'(int'(group_addr) + int'(wr_beat));
    pair.pair = column[BANK_W:1];
    for (int h = 0; h < BEAT_HALVES; h++) begin
      for (int i = 0; i < HALF_ROWS; i++) begin
        pair.data[h][i] = {
          wr_cells[h*HALF_ROWS+i], even_column[wr_beat[SLOT_W-1:0]][h*HALF_ROWS+i]
        };
      end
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
  pair_write_t               head;

  assign queue_pop = !phase && queue_count != '0;
  assign head      = queue[queue_head];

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
  // Bank inputs
  // ===========================================================================

  // Every bank input leaves a flop, because the macro pins are heavy loads. A
  // write slot is prepared in the read slot before it, from the queue head or,
  // when the queue is empty, from the pair pushed in that cycle. The queue
  // pops only in write slots, so that is the entry the write slot pops.

  pair_write_t                         next_write;
  logic                                next_write_valid;
  logic        [BANKS-1:0]             bank_en;
  logic        [BANKS-1:0]             bank_we;
  logic        [BANKS-1:0][ADDR_W-1:0] bank_addr;
  bank_word_t  [BANKS-1:0]             bank_wdata;
  bank_word_t  [BANKS-1:0]             bank_rdata;
  logic                                read_issue_q;

  assign next_write       = queue_count != '0 ? head : pair;
  assign next_write_valid = queue_count != '0 || pair_push;

  // Bank k holds pair (k - 8h) mod 16 of a read beat, which is in the upper
  // half beat when bit 3 of k differs from h.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en      <= '0;
      bank_we      <= '0;
      read_issue_q <= 1'b0;
    end else begin
      read_issue_q <= rd_issue;
      for (int k = 0; k < BANKS; k++) begin
        bank_en[k] <= phase ? next_write_valid
            && next_write.pair[BANK_W-2:0] == (BANK_W - 1)'(k % HALF_BANKS) : rd_issue;
        bank_we[k] <= phase;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) begin
      if (phase) begin
        bank_addr[k]  <= next_write.addr;
        bank_wdata[k] <= next_write.data[1'(k/HALF_BANKS)^next_write.pair[BANK_W-1]];
      end else if (rd_issue) begin
        bank_addr[k] <= rd_addr[1'(k/HALF_BANKS)^rd_row[LANE_W-1]];
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    pz_ram_sp #(
        .WIDTH     (WORD_W),
        .DEPTH     (DEPTH),
        .MACRO_BITS(MACRO_BITS)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en[k]),
        .we   (bank_we[k]),
        .addr (bank_addr[k]),
        .wdata(bank_wdata[k]),
        .rdata(bank_rdata[k])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic              read_pending;
  logic [LANE_W-1:0] read_row;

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
      read_row <= rd_row;
    end
    if (read_pending) begin
      for (int k = 0; k < BANKS; k++) begin
        logic [BANK_W-1:0] pair_index;
        logic [BANK_W-1:0] row_index;
        pair_index = BANK_W'(k) - {read_row[LANE_W-1], (BANK_W - 1)'(0)};
        row_index  = read_row[BANK_W-1:0];
        for (int e = 0; e < PAIR_W; e++) begin
          rd_even_cells[2*pair_index+e] <= bank_rdata[k][row_index][e];
          rd_odd_cells[2*pair_index+e]  <= bank_rdata[k][row_index+1'b1][e];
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
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !rd_row[0]);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_push |-> queue_count < (QUEUE_W + 1)'(QUEUE) || queue_pop);

  a_queue_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_head) < QUEUE);

  a_queue_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_tail) < QUEUE);

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_tail - queue_head == queue_count[QUEUE_W-1:0]);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= B_MAX / 2 + 1);

  a_write_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) phase |=> queue_pop == $past(
      next_write_valid
  ));

  a_group_whole :
  assert property (@(posedge clk) disable iff (!rst_n) wr_first |-> column_q[BANK_W-1:0] == '0);

endmodule
