// =============================================================================
// fv_lat_release.sv : frame release at its due cycle, or cut
// =============================================================================

module fv_lat_release
  import pz_pkg::*;
#(
    parameter int FRAME_MAX  = 22,
    parameter int DUE_STEP   = 32,
    parameter int QUEUE_LEAD = 8,
    parameter int QUEUE_SPAN = 2048
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  TIME_W-1:0] now,
    input logic                blk_valid,
    input logic [  TIME_W-1:0] blk_due,
    input status_t             blk_status,
    input logic [   TAG_W-1:0] blk_tag,
    input logic [  ITER_W-1:0] blk_iters,
    input logic                beat_valid,
    input logic [   LANES-1:0] beat_data,
    input logic                beat_first,
    input logic                beat_last,
    input logic                out_full,
    input logic                out_pop
);

  localparam int HEADER_W = $bits(status_t) + TAG_W + ITER_W;
  localparam int BEAT_T_W = LANES + 2;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                       out_push;
  logic [          LANES-1:0] out_data;
  logic                       out_first;
  logic                       out_last;
  logic                       out_mark_tail;
  logic                       header_push;
  logic [       HEADER_W-1:0] header;
  logic                       released;
  logic                       overrun;
  logic                       fail;

  // internal points, exposed by the proof script
  logic                       start;
  logic [                1:0] state;
  logic                       head_valid;
  logic [HEADER_W+TIME_W-1:0] head_entry;
  logic                       buffer_valid;
  logic [       BEAT_T_W-1:0] buffer_head;
  logic                       buffer_pop;
  logic                       buffer_full;
  logic                       queue_full;
  logic                       due_q;
  logic [         TIME_W-1:0] now_ahead;
  logic [HEADER_W+TIME_W-1:0] queue_entry0;
  logic [HEADER_W+TIME_W-1:0] queue_entry1;
  logic                       queue_read;
  logic                       queue_write;
  logic [                1:0] queue_count;

  // elaborated with small queues by the proof script
  pz_out_release u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .blk_valid     (blk_valid),
      .blk_due       (blk_due),
      .blk_status    (blk_status),
      .blk_tag       (blk_tag),
      .blk_iters     (blk_iters),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_first    (beat_first),
      .beat_last     (beat_last),
      .out_push      (out_push),
      .out_data      (out_data),
      .out_first     (out_first),
      .out_last      (out_last),
      .out_mark_tail (out_mark_tail),
      .header_push   (header_push),
      .header        (header),
      .out_full      (out_full),
      .out_pop       (out_pop),
      .released      (released),
      .start         (start),
      .state         (state),
      .blk_head_valid(head_valid),
      .blk_head      (head_entry),
      .buffer_valid  (buffer_valid),
      .buffer_head   (buffer_head),
      .buffer_pop    (buffer_pop),
      .buffer_full   (buffer_full),
      .queue_full    (queue_full),
      .due_q         (due_q),
      .now_ahead     (now_ahead),
      .queue_entry0  (queue_entry0),
      .queue_entry1  (queue_entry1),
      .queue_read    (queue_read),
      .queue_write   (queue_write),
      .queue_count   (queue_count),
      .overrun       (overrun),
      .fail          (fail)
  );

  logic              streaming;
  logic              head_last;
  logic [TIME_W-1:0] head_due;
  logic              cut;

  assign streaming = state != 2'd0;
  assign head_last = buffer_head[0];
  assign head_due  = head_entry[HEADER_W+TIME_W-1:HEADER_W];
  assign cut       = out_full && !out_pop;

  // ===========================================================================
  // Upstream contract
  // ===========================================================================

  // The final check queues each block QUEUE_LEAD to QUEUE_SPAN cycles ahead
  // of its due cycle, with dues at least DUE_STEP apart. The packer keeps
  // the buffer ahead of the release, with frames of at most FRAME_MAX beats.
  logic [TIME_W-1:0] last_due;
  logic              any_due;
  logic [TIME_W-1:0] started_due;
  logic              any_start;
  logic [       5:0] stream_age;
  logic              settled;
  logic [TIME_W-1:0] queue_lead;
  logic [TIME_W-1:0] due_step;

  assign queue_lead = blk_due - now;
  assign due_step   = blk_due - last_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_due    <= '0;
      any_due     <= 1'b0;
      started_due <= '0;
      any_start   <= 1'b0;
      stream_age  <= '0;
      settled     <= 1'b0;
    end else begin
      settled <= 1'b1;
      if (blk_valid) begin
        last_due <= blk_due;
        any_due  <= 1'b1;
      end
      if (start) begin
        started_due <= head_due;
        any_start   <= 1'b1;
        stream_age  <= 6'd1;
      end else if (streaming) begin
        stream_age <= stream_age + 1'b1;
      end
    end
  end

  logic contract_ok;

  always_comb begin
    contract_ok = 1'b1;
    if (blk_valid) begin
      contract_ok &= queue_lead >= TIME_W'(QUEUE_LEAD) && queue_lead <= TIME_W'(QUEUE_SPAN);
      contract_ok &= !any_due || (!due_step[TIME_W-1] && due_step >= TIME_W'(DUE_STEP));
      contract_ok &= !queue_full;
    end
    contract_ok &= !(beat_valid && buffer_full);

    // the head block's first beat is packed by its release cycle, and each
    // later beat by its own
    contract_ok &= !(head_valid && !streaming && head_due == now + 1'b1 && !buffer_valid);
    contract_ok &= !(streaming && !buffer_valid);
    contract_ok &= !(streaming && stream_age >= 6'(FRAME_MAX - 1) && !head_last);
  end

  // ===========================================================================
  // Release of the head block
  // ===========================================================================

  // Blocks leave the queue only at their start, in order, so a head that
  // starts exactly one cycle before its due cycle and is never overdue gives
  // every block its slot. A started frame then leaves one beat per cycle,
  // so beat j leaves at due + j - 1, and is pushed unless the frame was cut.
  logic              frame_cut;
  logic [TIME_W-1:0] head_wait;
  logic [TIME_W-1:0] head_step;
  logic [TIME_W-1:0] stream_time;

  assign head_wait   = head_due - now - 1'b1;
  assign head_step   = head_due - started_due;
  assign stream_time = now + 1'b1 - started_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cut <= 1'b0;
    end else if (start) begin
      frame_cut <= cut;
    end else if (streaming && cut) begin
      frame_cut <= 1'b1;
    end
  end

  logic first_ok;
  logic wait_ok;
  logic stream_ok;

  assign first_ok  = !start || (head_wait == '0 && out_push == !cut && out_first);
  assign wait_ok   = !head_valid || (!head_wait[TIME_W-1] && head_wait < TIME_W'(QUEUE_SPAN));
  assign stream_ok = !streaming || (buffer_pop && !out_first && out_push == (!frame_cut && !cut));

  // Helper invariants, proved with the rest: the queue of two blocks holds
  // its head in the head register and the last block queued at its tail,
  // dues in order, the stream of the block before the head is still young,
  // and the due compare pipeline holds now + 2.
  logic [TIME_W-1:0] entry_due [2];
  logic [TIME_W-1:0] tail_due;
  logic [TIME_W-1:0] tail_step;
  logic [TIME_W-1:0] tail_wait;
  logic              queue_ok;
  logic              order_ok;
  logic              young_ok;
  logic              compare_ok;

  assign entry_due[0] = queue_entry0[HEADER_W+TIME_W-1:HEADER_W];
  assign entry_due[1] = queue_entry1[HEADER_W+TIME_W-1:HEADER_W];
  assign tail_due     = entry_due[!queue_read];
  assign tail_step    = tail_due - head_due;

  assign queue_ok = head_valid == (queue_count != '0) && queue_count <= 2'd2
      && queue_write == (queue_read ^ queue_count[0])
      && (!head_valid || (any_due && head_due == entry_due[queue_read]))
      && (queue_count != 2'd1 || head_due == last_due)
      && (queue_count != 2'd2 || tail_due == last_due)
      && (queue_count != '0 || !any_start || (any_due && last_due == started_due));

  assign tail_wait = tail_due - now - 1'b1;

  assign order_ok = (queue_count != 2'd2 || (!tail_step[TIME_W-1] && tail_step >= TIME_W'(DUE_STEP)
                                             && tail_wait < TIME_W'(QUEUE_SPAN)))
      && (!head_valid || !any_start || (!head_step[TIME_W-1] && head_step >= TIME_W'(DUE_STEP)));

  assign young_ok = !streaming
      || (any_start && stream_age < 6'(FRAME_MAX) && stream_time == TIME_W'(stream_age));

  assign compare_ok = (!settled || now_ahead == now + 2'd2) && due_q == (head_valid && head_wait == '0);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (contract_ok);
  end

  // now is the top's free-running cycle counter
  always_ff @(posedge clk) begin
    if (!init) begin
      assume (now == $past(now) + 1'b1);
    end
  end

  f_first_at_due :
  assert property (@(posedge clk) !rst_n || first_ok);

  f_head_not_overdue :
  assert property (@(posedge clk) !rst_n || wait_ok);

  f_beat_offset :
  assert property (@(posedge clk) !rst_n || stream_ok);

  f_queue :
  assert property (@(posedge clk) !rst_n || queue_ok);

  f_order :
  assert property (@(posedge clk) !rst_n || order_ok);

  f_young :
  assert property (@(posedge clk) !rst_n || young_ok);

  f_compare :
  assert property (@(posedge clk) !rst_n || compare_ok);

endmodule
