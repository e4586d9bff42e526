// =============================================================================
// pz_seq_store.sv : descriptor store with in-order readers
// =============================================================================

module pz_seq_store
  import pz_pkg::*;
#(
    parameter type entry_t    = blk_desc_t,
    parameter int  DEPTH      = 172,
    parameter int  READERS    = 8,
    parameter int  MACRO_BITS = 4096
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic   wr_valid,
    input entry_t wr_entry,

    // a reader asks while its holder is empty, and gets each entry once in order
    input  logic   [READERS-1:0] rd_want,
    output logic   [READERS-1:0] rd_load,
    output entry_t               rd_entry
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WIDTH = $bits(entry_t);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  // the lap bit tells a full store from an empty one
  typedef struct packed {
    logic              lap;
    logic [ADDR_W-1:0] index;
  } ptr_t;

  function automatic ptr_t advance(ptr_t ptr);
    ptr_t result;
    if (ptr.index == ADDR_W'(DEPTH - 1)) begin
      result.lap   = !ptr.lap;
      result.index = '0;
    end else begin
      result.lap   = ptr.lap;
      result.index = ptr.index + 1'b1;
    end
    return result;
  endfunction

  function automatic logic [LEVEL_W-1:0] level(ptr_t head, ptr_t tail);
    int difference;
    difference = int'(head.index) - int'(tail.index);
    if (head.lap != tail.lap) begin
      difference += DEPTH;
    end
    return LEVEL_W'(difference);
  endfunction

  // ===========================================================================
  // Pointers and read arbitration
  // ===========================================================================

  ptr_t               wr_ptr;
  ptr_t [READERS-1:0] rd_ptr;
  logic [READERS-1:0] request;
  logic [READERS-1:0] grant;
  logic [ ADDR_W-1:0] rd_addr;

  // The write of a completed block has the port, because the open descriptor
  // may be replaced in the next cycle. Reads wait one cycle behind it. The
  // lowest reader goes first, which keeps the readers in order.
  always_comb begin
    grant   = '0;
    rd_addr = '0;
    for (int r = 0; r < READERS; r++) begin
      request[r] = rd_want[r] && !rd_load[r] && rd_ptr[r] != wr_ptr;
    end
    for (int r = READERS - 1; r >= 0; r--) begin
      if (request[r] && !wr_valid) begin
        grant = READERS'(1) << r;
      end
    end
    for (int r = 0; r < READERS; r++) begin
      if (grant[r]) begin
        rd_addr = rd_ptr[r].index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      rd_load <= '0;
    end else begin
      if (wr_valid) begin
        wr_ptr <= advance(wr_ptr);
      end
      for (int r = 0; r < READERS; r++) begin
        if (grant[r]) begin
          rd_ptr[r] <= advance(rd_ptr[r]);
        end
      end
      rd_load <= grant;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [WIDTH-1:0] ram_rdata;

  pz_ram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MACRO_BITS(MACRO_BITS)
  ) u_ram (
      .clk  (clk),
      .rst_n (rst_n),
      .en   (wr_valid || grant != '0),
      .we   (wr_valid),
      .addr (wr_valid ? wr_ptr.index : rd_addr),
      .wdata(wr_entry),
      .rdata(ram_rdata)
  );

  assign rd_entry = entry_t'(ram_rdata);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the last reader frees entries, so every other reader stays ahead of it
  logic [LEVEL_W-1:0] used;

  assign used = level(wr_ptr, rd_ptr[READERS-1]);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> used < LEVEL_W'(DEPTH));

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  for (genvar r = 0; r < READERS - 1; r++) begin : g_order
    a_reader_order :
    assert property (@(posedge clk) disable iff (!rst_n) level(wr_ptr, rd_ptr[r]) <= used);
  end

  // A request is passed over at most once by every other reader and once by
  // a write, so it is granted within READERS cycles. Holders rely on this
  // to be full at least 21 cycles before they fire.
  localparam int WAIT_W = $clog2(READERS + 2);

  logic [READERS-1:0][WAIT_W-1:0] wait_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int r = 0; r < READERS; r++) begin
        if (!request[r] || grant[r]) begin
          wait_count[r] <= '0;
        end else if (wait_count[r] <= WAIT_W'(READERS)) begin
          wait_count[r] <= wait_count[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < READERS; r++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count[r] <= WAIT_W'(READERS));
  end

endmodule
