// =============================================================================
// pz_comb_store.sv : soft-combining store banks and access paths
// =============================================================================

module pz_comb_store
  import pz_pkg::*;
#(
    parameter  int N_MAX      = LINK_N_MAX,
    parameter  int NB         = LINK_NB,
    parameter  int MACRO_BITS = 4096,
    localparam int B_MAX      = N_MAX / LANES,
    localparam int BUF_W      = NB > 1 ? $clog2(NB) : 1
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // column lines of the last half-iteration
    input logic                       wr_valid,
    input logic                       wr_first,
    input logic                       wr_eol,
    // beats past B_MAX - 1 never occur
    // verilator lint_off UNUSEDSIGNAL
    input logic [BEAT_W-1:0]          wr_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ LANES-1:0][R_W-1:0] wr_r,
    input logic                       wr_take,
    input logic [ BUF_W-1:0]          wr_buf,

    // combining read, one cycle after the start beat
    input  logic                       rd_start,
    input  logic [ BUF_W-1:0]          rd_buf,
    input  logic [BEAT_W-1:0]          rd_br_m1,
    input  logic [BEAT_W-1:0]          rd_bc_m1,
    input  logic                       rd_cancel,
    output logic [ LANES-1:0][R_W-1:0] rd_r,

    // buffers that no bank write may touch
    input logic [NB-1:0] held
);

  localparam int WORD_W = 2 * R_W;
  localparam int PAIRS = LANES / 2;
  localparam int ROT_W = LANE_W - 1;
  localparam int BUF_WORDS = PAIRS * B_MAX * B_MAX;
  localparam int DEPTH = NB * BUF_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int GROUP_W = B_MAX > 1 ? $clog2(B_MAX) : 1;
  localparam int PAIR_W = $clog2(PAIRS * B_MAX);
  localparam int PAIR_ROW_W = $clog2(PAIRS * B_MAX);
  // a power of two, so that no pointer value falls outside the queue
  localparam int QUEUE = 1 << $clog2(B_MAX / 2 + 2);
  localparam int QUEUE_PTR_W = $clog2(QUEUE);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE + 1);
  localparam int SLOTS = 2 * B_MAX + 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int DUE_LEAD = (B_MAX + 6) % SLOTS;

  // ===========================================================================
  // Address arithmetic
  // ===========================================================================

  // word (row y, column pair p) of a buffer sits in bank (y + 2p) mod 32
  function automatic logic [ADDR_W-1:0] word_addr(logic [BUF_W-1:0] buffer, logic [PAIR_W-1:0] pair,
                                                  logic [GROUP_W-1:0] group);
    int unsigned value;
    value = int'(buffer) * BUF_WORDS + int'(pair) * B_MAX;
    if (B_MAX > 1) begin
      value = value + int'(group);
    end
    return ADDR_W'(value);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_add(logic [SLOT_W-1:0] a, logic [SLOT_W:0] b);
    logic [SLOT_W:0] sum;
    sum = {1'b0, a} + b;
    return sum >= (SLOT_W + 1)'(SLOTS) ? SLOT_W'(sum - (SLOT_W + 1)'(SLOTS)) : SLOT_W'(sum);
  endfunction

  // ===========================================================================
  // Slot phase
  // ===========================================================================

  // Port registers load writes in odd-phase cycles and reads in even-phase
  // cycles, so banks write and read on alternate cycles.
  logic              phase;
  logic [SLOT_W-1:0] tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
      tick  <= '0;
    end else begin
      phase <= !phase;
      tick  <= tick == SLOT_W'(SLOTS - 1) ? '0 : tick + 1'b1;
    end
  end

  // ===========================================================================
  // Write staging
  // ===========================================================================

  typedef struct packed {
    logic [BUF_W-1:0]             buffer;
    logic [ADDR_W-1:0]            addr;
    logic [ROT_W-1:0]             rot;
    logic [LANES-1:0][WORD_W-1:0] words;
  } wr_entry_t;

  logic                            take_q;
  logic      [ BUF_W-1:0]          buf_q;
  logic                            odd_q;
  logic      [PAIR_W-1:0]          pair_q;
  logic      [ LANES-1:0][R_W-1:0] even_line  [B_MAX];

  logic                            cur_take;
  logic      [ BUF_W-1:0]          cur_buf;
  logic                            cur_odd;
  logic      [PAIR_W-1:0]          cur_pair;
  logic                            push;
  wr_entry_t                       push_entry;

  assign cur_take = wr_first ? wr_take : take_q;
  assign cur_buf  = wr_first ? wr_buf : buf_q;
  assign cur_odd  = wr_first ? 1'b0 : odd_q;
  assign cur_pair = wr_first ? '0 : pair_q;
  assign push     = wr_valid && cur_take && cur_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      buf_q  <= '0;
      odd_q  <= 1'b0;
      pair_q <= '0;
    end else if (wr_valid) begin
      take_q <= cur_take;
      buf_q  <= cur_buf;
      if (wr_eol) begin
        odd_q  <= !cur_odd;
        pair_q <= cur_odd ? cur_pair + 1'b1 : cur_pair;
      end else begin
        odd_q  <= cur_odd;
        pair_q <= cur_pair;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && !cur_odd) begin
      even_line[wr_beat[GROUP_W-1:0]] <= wr_r;
    end
  end

  always_comb begin
    push_entry.buffer = cur_buf;
    push_entry.addr   = word_addr(cur_buf, cur_pair, wr_beat[GROUP_W-1:0]);
    push_entry.rot    = cur_pair[ROT_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      push_entry.words[lane] = {wr_r[lane], even_line[wr_beat[GROUP_W-1:0]][lane]};
    end
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================

  wr_entry_t                     queue   [QUEUE];
  logic      [  QUEUE_PTR_W-1:0] head_q;
  logic      [  QUEUE_PTR_W-1:0] tail_q;
  logic      [QUEUE_COUNT_W-1:0] count_q;
  logic                          pop;
  wr_entry_t                     head;

  assign head = queue[head_q];
  assign pop  = phase && count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q == QUEUE_PTR_W'(QUEUE - 1) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q == QUEUE_PTR_W'(QUEUE - 1) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[tail_q] <= push_entry;
    end
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  // A block's reads run at one access every two cycles from the first
  // even-phase cycle after rd_start, so a sequence ends before the following
  // block's first access even when the two blocks are back to back.
  logic                  rd_active_q;
  logic [     BUF_W-1:0] rd_buf_q;
  logic [    BEAT_W-1:0] rd_br_m1_q;
  logic [PAIR_ROW_W-1:0] rd_last_row_q;
  logic [PAIR_ROW_W-1:0] rd_row_q;
  logic [    BEAT_W-1:0] rd_beat_q;
  logic [    SLOT_W-1:0] rd_due_q;
  logic                  issue;
  logic                  issue_last;

  assign issue      = rd_active_q && !phase;
  assign issue_last = rd_beat_q == rd_br_m1_q && rd_row_q == rd_last_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q   <= 1'b0;
      rd_buf_q      <= '0;
      rd_br_m1_q    <= '0;
      rd_last_row_q <= '0;
      rd_row_q      <= '0;
      rd_beat_q     <= '0;
      rd_due_q      <= '0;
    end else if (rd_start) begin
      rd_active_q   <= 1'b1;
      rd_buf_q      <= rd_buf;
      rd_br_m1_q    <= rd_br_m1;
      rd_last_row_q <= PAIR_ROW_W'(int'(rd_bc_m1) * PAIRS + PAIRS - 1);
      rd_row_q      <= '0;
      rd_beat_q     <= '0;
      rd_due_q      <= slot_add(tick, (SLOT_W + 1)'(DUE_LEAD));
    end else if (rd_cancel) begin
      rd_active_q <= 1'b0;
    end else if (issue) begin
      if (issue_last) begin
        rd_active_q <= 1'b0;
      end
      if (rd_beat_q == rd_br_m1_q) begin
        rd_beat_q <= '0;
        rd_row_q  <= rd_row_q + 1'b1;
        rd_due_q  <= slot_add(rd_due_q, (SLOT_W + 1)'(2 * (int'(rd_br_m1_q) + 1)));
      end else begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

  // 32-row group of the access, always 0 when lines have one beat
  logic [GROUP_W-1:0] rd_group;

  if (B_MAX > 1) begin : g_rd_group
    assign rd_group = rd_row_q[PAIR_ROW_W-1:ROT_W];
  end else begin : g_rd_group_one
    assign rd_group = '0;
  end

  // due slots of the two rows of this access, and the bank pair addresses
  logic [SLOT_W-1:0]             issue_slot_even;
  logic [SLOT_W-1:0]             issue_slot_odd;
  logic [ PAIRS-1:0][ADDR_W-1:0] issue_addr;

  always_comb begin
    logic [ ROT_W-1:0] k;
    logic [PAIR_W-1:0] pair;
    issue_slot_even = slot_add(rd_due_q, (SLOT_W + 1)'(rd_beat_q));
    issue_slot_odd  = slot_add(issue_slot_even, (SLOT_W + 1)'(rd_br_m1_q) + 1'b1);
    for (int m = 0; m < PAIRS; m++) begin
      k = ROT_W'(m) - rd_row_q[ROT_W-1:0];
      pair = PAIR_W'(int'(rd_beat_q) * PAIRS + int'(k));
      issue_addr[m] = word_addr(rd_buf_q, pair, rd_group);
    end
  end

  // ===========================================================================
  // Bank ports
  // ===========================================================================

  logic                         port_en;
  logic                         port_we;
  logic [BUF_W-1:0]             port_buf;
  logic [PAIRS-1:0][ADDR_W-1:0] port_addr;
  logic [LANES-1:0][WORD_W-1:0] port_wdata;
  logic [LANES-1:0][WORD_W-1:0] bank_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en  <= 1'b0;
      port_we  <= 1'b0;
      port_buf <= '0;
    end else begin
      port_en  <= pop || issue;
      port_we  <= pop;
      port_buf <= pop ? head.buffer : rd_buf_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      port_addr <= {PAIRS{head.addr}};
      for (int bank = 0; bank < LANES; bank++) begin
        port_wdata[bank] <= head.words[LANE_W'(bank)-{head.rot, 1'b0}];
      end
    end else if (issue) begin
      port_addr <= issue_addr;
    end
  end

  // Lanes 2m and 2m+1 always share an address, so one macro word holds both.
  for (genvar m = 0; m < PAIRS; m++) begin : g_bank
    pz_ram_sp #(
        .WIDTH     (2 * WORD_W),
        .DEPTH     (DEPTH),
        .MACRO_BITS(MACRO_BITS)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (port_en),
        .we   (port_we),
        .addr (port_addr[m]),
        .wdata({port_wdata[2*m+1], port_wdata[2*m]}),
        .rdata({bank_rdata[2*m+1], bank_rdata[2*m]})
    );
  end

  // ===========================================================================
  // Read reorder
  // ===========================================================================

  logic                       fetch_q;
  logic [ ROT_W-1:0]          fetch_rot_q;
  logic [SLOT_W-1:0]          fetch_slot_even_q;
  logic [SLOT_W-1:0]          fetch_slot_odd_q;
  logic                       bank_q;
  logic [ ROT_W-1:0]          bank_rot_q;
  logic [SLOT_W-1:0]          bank_slot_even_q;
  logic [SLOT_W-1:0]          bank_slot_odd_q;
  logic [ LANES-1:0][R_W-1:0] row_even;
  logic [ LANES-1:0][R_W-1:0] row_odd;
  logic [ LANES-1:0][R_W-1:0] slots             [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
      bank_q  <= 1'b0;
    end else begin
      fetch_q <= issue;
      bank_q  <= fetch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      fetch_rot_q       <= rd_row_q[ROT_W-1:0];
      fetch_slot_even_q <= issue_slot_even;
      fetch_slot_odd_q  <= issue_slot_odd;
    end
    if (fetch_q) begin
      bank_rot_q       <= fetch_rot_q;
      bank_slot_even_q <= fetch_slot_even_q;
      bank_slot_odd_q  <= fetch_slot_odd_q;
    end
  end

  // column pair k of both rows sits in bank pair (k + row pair) mod 16
  always_comb begin
    logic [ROT_W-1:0] m;
    for (int k = 0; k < PAIRS; k++) begin
      m = ROT_W'(k) + bank_rot_q;
      row_even[2*k]   = bank_rdata[2*m][R_W-1:0];
      row_even[2*k+1] = bank_rdata[2*m][WORD_W-1:R_W];
      row_odd[2*k]    = bank_rdata[2*m+1][R_W-1:0];
      row_odd[2*k+1]  = bank_rdata[2*m+1][WORD_W-1:R_W];
    end
  end

  always_ff @(posedge clk) begin
    if (bank_q) begin
      slots[bank_slot_even_q] <= row_even;
      slots[bank_slot_odd_q]  <= row_odd;
    end
  end

  // and-or select, so no tick value reads past the last slot
  always_comb begin
    rd_r = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      rd_r |= slots[slot] & {(LANES * R_W) {tick == SLOT_W'(slot)}};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && issue));

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_en && port_we |-> phase == 1'b0);

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_en && !port_we |-> phase == 1'b1);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push && !pop && count_q == QUEUE_COUNT_W'(QUEUE)));

  a_write_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) port_en && port_we |-> !held[port_buf]);

  a_write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> !(rd_active_q && rd_buf_q == head.buffer));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start |-> !rd_active_q || (issue && issue_last) || rd_cancel);

  a_slots_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) bank_q |-> bank_slot_even_q != bank_slot_odd_q);

  if (N_MAX % LANES != 0 || B_MAX > (1 << BEAT_W) || NB > (1 << COMB_IDX_W)) begin : g_bad_size
    $error("pz_comb_store: N_MAX must be a multiple of 32 and NB at most 8");
  end

endmodule
