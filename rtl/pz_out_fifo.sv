// =============================================================================
// pz_out_fifo.sv : output beat FIFO with tail marking
// =============================================================================

module pz_out_fifo
  import pz_pkg::*;
#(
    parameter  bit SOFT       = 1'b1,
    parameter  int DEPTH      = 64,
    parameter  int MACRO_BITS = 4096,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                         push,
    input  logic [LANES-1:0]             push_data,
    // unused without SOFT
    // verilator lint_off UNUSEDSIGNAL
    input  logic [LANES-1:0][SOFT_W-1:0] push_soft,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         push_first,
    input  logic                         push_last,
    // sets last and truncated on the newest entry
    input  logic                         mark_tail,
    output logic                         full,

    output logic                         head_valid,
    output logic [LANES-1:0]             head_data,
    output logic [LANES-1:0][SOFT_W-1:0] head_soft,
    output logic                         head_first,
    output logic                         head_last,
    output logic                         head_truncated,
    input  logic                         pop
);

  // ===========================================================================
  // Framing
  // ===========================================================================

  // The framing bits stay in flops, apart from the beats, because a cut
  // rewrites them on the newest entry, which the RAM cannot reach for a
  // write in every cycle.

  localparam int PTR_W = $clog2(DEPTH);
  localparam int PAYLOAD_W = SOFT ? LANES + M_SOFT_W : LANES;

  typedef struct packed {
    logic first;
    logic last;
    logic truncated;
  } entry_t;

  entry_t [  DEPTH-1:0] entries;
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] read_ptr;
  logic   [COUNT_W-1:0] count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (mark_tail) begin
      entries[write_ptr-1'b1].last      <= 1'b1;
      entries[write_ptr-1'b1].truncated <= 1'b1;
    end
    if (push) begin
      entries[write_ptr] <= '{first: push_first, last: push_last, truncated: 1'b0};
    end
  end

  assign full           = count == COUNT_W'(DEPTH);
  assign head_valid     = count != '0;
  assign head_first     = entries[read_ptr].first;
  assign head_last      = entries[read_ptr].last;
  assign head_truncated = entries[read_ptr].truncated;

  // ===========================================================================
  // Beats
  // ===========================================================================

  logic [PAYLOAD_W-1:0] push_payload;
  logic [PAYLOAD_W-1:0] head_payload;
  logic                 beats_full;
  logic                 beats_valid;

  if (SOFT) begin : g_soft
    assign push_payload = {push_soft, push_data};
    assign head_soft    = head_payload[PAYLOAD_W-1:LANES];
  end else begin : g_hard
    assign push_payload = push_data;
    assign head_soft    = '0;
  end

  assign head_data = head_payload[LANES-1:0];

  pz_fifo #(
      .WIDTH     (PAYLOAD_W),
      .DEPTH     (DEPTH),
      .MACRO_BITS(MACRO_BITS)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_payload),
      .full      (beats_full),
      .head_valid(beats_valid),
      .head_data (head_payload),
      .pop       (pop)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_power_of_two :
  assert property (@(posedge clk) DEPTH == (1 << PTR_W));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // the marked entry is still held and is not being pushed
  a_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n) mark_tail |-> count != '0 && !push);

  // a beat held is at the head at once, so tvalid has no gap inside a frame
  a_beats_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      beats_valid == head_valid && beats_full == full);

endmodule
