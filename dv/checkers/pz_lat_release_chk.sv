// =============================================================================
// pz_lat_release_chk.sv : release at the due cycle and beat offsets
// =============================================================================

module pz_lat_release_chk
  import pz_pkg::*;
(
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    input logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [TIME_W-1:0] now,

    input logic              blk_valid,
    input logic [TIME_W-1:0] blk_due,

    input logic start,
    input logic streaming,
    input logic buffer_pop,
    input logic out_push,
    input logic out_first,
    input logic cut
);

  // ===========================================================================
  // Queued due cycles
  // ===========================================================================

  logic [TIME_W-1:0] due_queue[$];
  logic              frame_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cut <= 1'b0;
      due_queue.delete();
    end else begin
      if (start && due_queue.size() != 0) begin
        void'(due_queue.pop_front());
      end
      if (blk_valid) begin
        due_queue.push_back(blk_due);
      end
      if (start) begin
        frame_cut <= cut;
      end else if (streaming && cut) begin
        frame_cut <= 1'b1;
      end
    end
  end

  logic due_next;

  always_comb begin
    due_next = due_queue.size() != 0 && due_queue[0] == now + 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // first beat exactly one cycle before due, for every queued block
  a_release_at_due :
  assert property (@(posedge clk) disable iff (!rst_n) start == due_next);

  a_release_first_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> out_push == !cut && out_first);

  // one beat a cycle, so beat j leaves at due + j - 1, and none after a cut
  a_release_beat_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      streaming |-> buffer_pop && !out_first && out_push == (!frame_cut && !cut));

endmodule
