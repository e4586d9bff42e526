// =============================================================================
// pz_out_release.sv : release buffer, due-cycle release and overrun cut
// =============================================================================

module pz_out_release
  import pz_pkg::*;
#(
    parameter  bit SOFT       = 1'b1,
    parameter  int BEATS      = LINK_OUT_BEATS,
    parameter  int BLOCKS     = LINK_OUT_BLOCKS,
    parameter  int MACRO_BITS = 4096,
    localparam int HEADER_W   = $bits(status_t) + TAG_W + ITER_W
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // block result, before its first packed beat
    input logic                 blk_valid,
    input logic    [TIME_W-1:0] blk_due,
    input status_t              blk_status,
    input logic    [ TAG_W-1:0] blk_tag,
    input logic    [ITER_W-1:0] blk_iters,

    // packed beats
    input logic                         beat_valid,
    input logic [LANES-1:0]             beat_data,
    // unused without SOFT
    // verilator lint_off UNUSEDSIGNAL
    input logic [LANES-1:0][SOFT_W-1:0] beat_soft,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         beat_first,
    input logic                         beat_last,

    // output FIFO
    output logic                            out_push,
    output logic [   LANES-1:0]             out_data,
    output logic [   LANES-1:0][SOFT_W-1:0] out_soft,
    output logic                            out_first,
    output logic                            out_last,
    output logic                            out_mark_tail,
    output logic                            header_push,
    output logic [HEADER_W-1:0]             header,
    input  logic                            out_full,
    input  logic                            out_pop,

    // last beat of a block taken from the buffer, released or discarded
    output logic released,

    // a frame with status.kept starts, dropped whole if its first beat is cut
    output logic                  rep_valid,
    output logic                  rep_dropped,
    output logic [COMB_IDX_W-1:0] rep_index,

    output logic overrun,
    output logic fail
);

  // ===========================================================================
  // Types
  // ===========================================================================

  // The soft fields sit above the decisions and are left out without SOFT.
  localparam int PAYLOAD_W = SOFT ? LANES + M_SOFT_W : LANES;

  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic                 first;
    logic                 last;
  } beat_t;

  typedef struct packed {
    logic [TIME_W-1:0] due;
    status_t           status;
    logic [TAG_W-1:0]  tag;
    logic [ITER_W-1:0] iters;
  } blk_t;

  typedef enum logic [1:0] {
    REL_IDLE,
    REL_STREAM,
    REL_DISCARD
  } rel_state_t;

  // ===========================================================================
  // Release buffer and block queue
  // ===========================================================================

  beat_t                 buffer_head;
  logic  [PAYLOAD_W-1:0] beat_payload;
  logic                  buffer_valid;
  logic                  buffer_pop;
  logic                  buffer_full;
  blk_t                  blk_head;
  logic                  blk_head_valid;
  logic                  blk_pop;
  logic                  queue_full;

  if (SOFT) begin : g_soft
    assign beat_payload = {beat_soft, beat_data};
    assign out_soft     = buffer_head.payload[PAYLOAD_W-1:LANES];
  end else begin : g_hard
    assign beat_payload = beat_data;
    assign out_soft     = '0;
  end

  pz_fifo #(
      .WIDTH     ($bits(beat_t)),
      .DEPTH     (BEATS),
      .MACRO_BITS(MACRO_BITS)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (beat_valid),
      .push_data (beat_t'{payload: beat_payload, first: beat_first, last: beat_last}),
      .full      (buffer_full),
      .head_valid(buffer_valid),
      .head_data (buffer_head),
      .pop       (buffer_pop)
  );

  pz_fifo #(
      .WIDTH     ($bits(blk_t)),
      .DEPTH     (BLOCKS),
      .MACRO_BITS(MACRO_BITS),
      .HEAD_REG  (1'b1)
  ) u_blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (blk_valid),
      .push_data (blk_t'{due: blk_due, status: blk_status, tag: blk_tag, iters: blk_iters}),
      .full      (queue_full),
      .head_valid(blk_head_valid),
      .head_data (blk_head),
      .pop       (blk_pop)
  );

  // ===========================================================================
  // Release
  // ===========================================================================

  // A beat released in cycle t is valid on m_axis in cycle t + 1, so a block
  // starts one cycle before its due cycle.

  rel_state_t              state;
  logic                    due_q;
  logic       [TIME_W-1:0] now_ahead;
  logic                    start;
  logic                    cut;

  // The due compare is made a cycle ahead, to keep the time subtract off the
  // FIFO write enables. A new head reads as not due in its first cycle, which
  // is exact because blocks are due at least 32 cycles apart and arrive well
  // ahead of their due cycle. The queue head and now + 2 both come from flops,
  // so the compare is one subtract. now_ahead is loaded with now + 3 because
  // now advances every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_ahead <= '0;
      due_q     <= 1'b0;
    end else begin
      now_ahead <= now + TIME_W'(3);
      due_q     <= blk_head_valid && !blk_pop && $signed(now_ahead - blk_head.due) >= 0;
    end
  end

  assign start = state == REL_IDLE && blk_head_valid && buffer_valid && due_q;
  assign cut = out_full && !out_pop;

  assign buffer_pop = start || (state != REL_IDLE && buffer_valid);
  assign blk_pop = start;
  assign out_push = (start || (state == REL_STREAM && buffer_valid)) && !cut;
  assign out_data = buffer_head.payload[LANES-1:0];
  assign out_first = start;
  assign out_last = buffer_head.last;
  assign out_mark_tail = state == REL_STREAM && buffer_valid && cut;
  assign header_push = start && !cut;
  assign header = {blk_head.iters, blk_head.tag, blk_head.status};
  assign released = buffer_pop && buffer_head.last;

  // The report is combinational with the start, so the combining buffer
  // changes state at the end of the cycle that pushes or drops the frame.
  assign rep_valid = start && blk_head.status.kept;
  assign rep_dropped = cut;
  assign rep_index = blk_head.status.kept_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= REL_IDLE;
      overrun <= 1'b0;
      fail    <= 1'b0;
    end else begin
      overrun <= (start || (state == REL_STREAM && buffer_valid)) && cut;
      fail    <= start && !cut && !blk_head.status.pass;
      case (state)
        REL_IDLE: begin
          if (start && !buffer_head.last) begin
            state <= cut ? REL_DISCARD : REL_STREAM;
          end
        end
        REL_STREAM: begin
          if (buffer_valid && buffer_head.last) begin
            state <= REL_IDLE;
          end else if (buffer_valid && cut) begin
            state <= REL_DISCARD;
          end
        end
        REL_DISCARD: begin
          if (buffer_valid && buffer_head.last) begin
            state <= REL_IDLE;
          end
        end
        default: state <= REL_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !buffer_full);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> !queue_full);

  a_now_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> now_ahead == now + TIME_W'(2));

  a_due_exact :
  assert property (@(posedge clk) disable iff (!rst_n) blk_head_valid |-> due_q == ($signed(
      now + 1'b1 - blk_head.due
  ) >= 0));

  a_start_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> buffer_head.first);

  // first beat exactly one cycle before due, and no gap inside a block
  a_start_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == REL_IDLE && blk_head_valid |-> $signed(
      now + 1'b1 - blk_head.due
  ) <= 0 || start);

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) state != REL_IDLE |-> buffer_valid);

  a_rep_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> out_first && (rep_dropped == !header_push));

  a_stream_not_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != REL_IDLE && buffer_valid |-> !buffer_head.first);

endmodule
