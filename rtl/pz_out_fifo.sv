// =============================================================================
// pz_out_fifo.sv : output beat FIFO with tail marking
// =============================================================================

module pz_out_fifo #(
    parameter  int DEPTH   = 64,
    parameter  int DATA_W  = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic              push,
    input  logic [DATA_W-1:0] push_data,
    input  logic              push_first,
    input  logic              push_last,
    // sets last and truncated on the newest entry
    input  logic              mark_tail,
    output logic              full,

    output logic              head_valid,
    output logic [DATA_W-1:0] head_data,
    output logic              head_first,
    output logic              head_last,
    output logic              head_truncated,
    input  logic              pop
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              first;
    logic              last;
    logic              truncated;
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
      entries[write_ptr] <= '{
          data: push_data,
          first: push_first,
          last: push_last,
          truncated: 1'b0
      };
    end
  end

  assign full           = count == COUNT_W'(DEPTH);
  assign head_valid     = count != '0;
  assign head_data      = entries[read_ptr].data;
  assign head_first     = entries[read_ptr].first;
  assign head_last      = entries[read_ptr].last;
  assign head_truncated = entries[read_ptr].truncated;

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

endmodule
