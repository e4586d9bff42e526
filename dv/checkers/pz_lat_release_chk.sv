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

    input logic beat_valid,
    input logic beat_last,
    input logic buffer_valid,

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
  // Packing lead
  // ===========================================================================

  // Frames are packed in block order, each after its block was queued. Beat j
  // must leave the packer by due + j - 2, so that it is in the buffer when
  // the release takes it at due + j - 1.
  logic [TIME_W-1:0] pack_queue[$];
  int                pack_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_queue.delete();
      pack_beat <= 0;
    end else begin
      if (beat_valid && beat_last && pack_queue.size() != 0) begin
        void'(pack_queue.pop_front());
      end
      if (blk_valid) begin
        pack_queue.push_back(blk_due);
      end
      if (beat_valid) begin
        pack_beat <= beat_last ? 0 : pack_beat + 1;
      end
    end
  end

  logic [TIME_W-1:0] pack_slack;
  logic              pack_queued;

  always_comb begin
    pack_queued = pack_queue.size() != 0;
    pack_slack  = '0;
    if (pack_queued) begin
      pack_slack = pack_queue[0] + TIME_W'(pack_beat) - TIME_W'(2) - now;
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // first beat exactly one cycle before due, for every queued block
  a_release_at_due :
  assert property (@(posedge clk) disable iff (!rst_n) start == due_next);

  a_pack_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> pack_queued && !pack_slack[TIME_W-1]);

  // the buffer head is there whenever the release takes a beat
  a_release_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) due_next || streaming |-> buffer_valid);

  a_release_first_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> out_push == !cut && out_first);

  // one beat a cycle, so beat j leaves at due + j - 1, and none after a cut
  a_release_beat_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      streaming |-> buffer_pop && !out_first && out_push == (!frame_cut && !cut));

endmodule
