// =============================================================================
// fv_lat_release_ram.sv : frame release through the RAM queues
// =============================================================================

module fv_lat_release_ram
  import pz_pkg::*;
#(
    parameter  int BEATS      = 12,
    parameter  int BLOCKS     = 12,
    parameter  int FRAME_MAX  = 2,
    parameter  int DUE_STEP   = 2,
    parameter  int QUEUE_LEAD = 8,
    parameter  int QUEUE_SPAN = 23,
    parameter  int TRACK      = 16,
    parameter  bit CUTS       = 1'b0,
    localparam int BEAT_W     = LANES + 2,
    localparam int BLOCK_W    = TIME_W + $bits(status_t) + TAG_W + ITER_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              blk_valid,
    input logic [TIME_W-1:0] blk_due,
    input logic              beat_valid,
    input logic              beat_last,
    input logic              out_full,
    input logic              out_pop
);

  localparam int HEADER_W = $bits(status_t) + TAG_W + ITER_W;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int INDEX_W = $clog2(FRAME_MAX);
  localparam int SEQ_W = $clog2(BEATS + 1);
  localparam int SEQ = 2 ** SEQ_W;
  localparam int END_W = 3;

  // ===========================================================================
  // Time base
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ===========================================================================
  // Frame numbering
  // ===========================================================================

  // Every beat carries its frame number and beat index in its data, so that
  // a beat that the RAM path loses, repeats or reorders shows at the output.
  logic [TRACK_W-1:0] blocks_queued;
  logic [TRACK_W-1:0] frames_open;
  logic [INDEX_W-1:0] beat_index;
  logic               in_frame;
  logic [ TIME_W-1:0] due_of        [TRACK];
  logic [  LANES-1:0] beat_data;
  logic               beat_first;

  assign beat_first = !in_frame;
  assign beat_data  = LANES'({beat_index, frames_open});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_queued <= '0;
      frames_open   <= '0;
      beat_index    <= '0;
      in_frame      <= 1'b0;
    end else begin
      if (blk_valid) begin
        blocks_queued <= blocks_queued + 1'b1;
      end
      if (beat_valid) begin
        if (beat_last) begin
          in_frame    <= 1'b0;
          beat_index  <= '0;
          frames_open <= frames_open + 1'b1;
        end else begin
          in_frame   <= 1'b1;
          beat_index <= beat_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_valid) begin
      due_of[blocks_queued] <= blk_due;
    end
  end

  // Every beat pushed is also noted by push order, so that the buffer head
  // can be checked against the oldest beat held.
  typedef struct packed {
    logic               last;
    logic [INDEX_W-1:0] index;
    logic [TRACK_W-1:0] frame;
  } beat_note_t;

  logic       [SEQ_W-1:0] beats_pushed;
  logic       [SEQ_W-1:0] beats_popped;
  logic       [SEQ_W-1:0] beats_held;
  beat_note_t             beat_of      [SEQ];
  logic                   buffer_pop;

  assign beats_held = beats_pushed - beats_popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_pushed <= '0;
      beats_popped <= '0;
    end else begin
      beats_pushed <= beats_pushed + SEQ_W'(beat_valid);
      beats_popped <= beats_popped + SEQ_W'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      beat_of[beats_pushed] <= beat_note_t'{
          last: beat_last,
          index: beat_index,
          frame: frames_open
      };
    end
  end

  function automatic logic [BEAT_W-1:0] beat_word(beat_note_t note);
    return {LANES'({note.index, note.frame}), note.index == '0, note.last};
  endfunction

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                out_push;
  logic [   LANES-1:0] out_data;
  logic                out_first;
  logic                out_last;
  logic                out_mark_tail;
  logic                header_push;
  logic [HEADER_W-1:0] header;
  logic                released;
  logic                overrun;
  logic                fail;

  // internal points, exposed by the proof script
  logic                start;
  logic [         1:0] state;
  logic                buffer_full;
  logic                buffer_valid;
  logic [  BEAT_W-1:0] buffer_head;
  logic                buffer_load;
  logic [     END_W:0] buffer_out_count;
  logic                queue_full;
  logic                blk_head_valid;
  logic [ BLOCK_W-1:0] blk_head;
  logic                queue_load;
  logic [     END_W:0] queue_out_count;

  // elaborated with RAM queues by the proof script
  pz_out_release u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .blk_valid       (blk_valid),
      .blk_due         (blk_due),
      .blk_status      ('0),
      .blk_tag         ('0),
      .blk_iters       ('0),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_first      (beat_first),
      .beat_last       (beat_last),
      .out_push        (out_push),
      .out_data        (out_data),
      .out_first       (out_first),
      .out_last        (out_last),
      .out_mark_tail   (out_mark_tail),
      .header_push     (header_push),
      .header          (header),
      .out_full        (out_full),
      .out_pop         (out_pop),
      .released        (released),
      .start           (start),
      .state           (state),
      .buffer_full     (buffer_full),
      .buffer_pop      (buffer_pop),
      .buffer_valid    (buffer_valid),
      .buffer_head     (buffer_head),
      .buffer_load     (buffer_load),
      .buffer_out_count(buffer_out_count),
      .queue_full      (queue_full),
      .blk_head_valid  (blk_head_valid),
      .blk_head        (blk_head),
      .queue_load      (queue_load),
      .queue_out_count (queue_out_count),
      .overrun         (overrun),
      .fail            (fail)
  );

  logic streaming;
  logic cut;

  assign streaming = state != 2'd0;
  assign cut       = out_full && !out_pop;

  // ===========================================================================
  // Upstream contract
  // ===========================================================================

  // The final check queues each block QUEUE_LEAD to QUEUE_SPAN cycles ahead
  // of its due cycle, with dues at least DUE_STEP apart, and before the
  // block's first packed beat. The packer pushes the frames in block order
  // and beat j of a frame no later than due + j - 2, which is the packing
  // lead. Nothing is assumed at the buffer's output.
  logic [ TIME_W-1:0] last_due;
  logic               any_due;
  logic [ TIME_W-1:0] queue_lead;
  logic [ TIME_W-1:0] due_step;
  logic [ TIME_W-1:0] frame_due;
  logic [ TIME_W-1:0] beat_slack;
  logic [TRACK_W-1:0] frames_ahead;

  assign queue_lead   = blk_due - now;
  assign due_step     = blk_due - last_due;
  assign frame_due    = due_of[frames_open];
  assign beat_slack   = frame_due + TIME_W'(beat_index) - TIME_W'(2) - now;
  assign frames_ahead = blocks_queued - frames_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_due <= '0;
      any_due  <= 1'b0;
    end else if (blk_valid) begin
      last_due <= blk_due;
      any_due  <= 1'b1;
    end
  end

  // the packer is late for the frame at its input
  logic overdue;

  assign overdue = frames_ahead != '0 && beat_slack[TIME_W-1];

  logic contract_ok;

  always_comb begin
    contract_ok = 1'b1;
    if (blk_valid) begin
      contract_ok &= queue_lead >= TIME_W'(QUEUE_LEAD) && queue_lead <= TIME_W'(QUEUE_SPAN);
      contract_ok &= !any_due || (!due_step[TIME_W-1] && due_step >= TIME_W'(DUE_STEP));
      contract_ok &= frames_ahead != '1;
    end
    contract_ok &= !(beat_valid && (buffer_full || frames_ahead == '0));
    contract_ok &= !(beat_valid && beat_index == INDEX_W'(FRAME_MAX - 1) && !beat_last);
    contract_ok &= !(frames_ahead != '0 && beat_slack == '0 && !beat_valid);
    contract_ok &= !overdue;
  end

  // ===========================================================================
  // Release
  // ===========================================================================

  // The harness follows the released frame on its own, from the due cycles
  // that it recorded, and checks every beat that leaves the buffer.
  logic [TRACK_W-1:0] frames_started;
  logic [INDEX_W-1:0] out_index;
  logic               frame_cut;
  logic [ TIME_W-1:0] next_due;
  logic               next_queued;

  assign next_due    = due_of[frames_started];
  assign next_queued = blocks_queued != frames_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started <= '0;
      out_index      <= '0;
      frame_cut      <= 1'b0;
    end else begin
      if (start) begin
        frames_started <= frames_started + 1'b1;
        out_index      <= INDEX_W'(1);
        frame_cut      <= cut;
      end else if (streaming) begin
        out_index <= out_index + 1'b1;
        if (cut) begin
          frame_cut <= 1'b1;
        end
      end
    end
  end

  logic [LANES-1:0] expect_first;
  logic [LANES-1:0] expect_next;
  logic             start_ok;
  logic             first_ok;
  logic             stream_ok;
  logic             queue_ok;

  assign expect_first = LANES'({INDEX_W'(0), frames_started});
  assign expect_next = LANES'({out_index, frames_started - 1'b1});

  // a frame starts exactly in the cycle before its due cycle
  assign start_ok = start == (next_queued && next_due == now + 1'b1);
  assign first_ok = !start || (out_push == !cut && out_first && out_data == expect_first);
  assign stream_ok = !streaming
      || (out_push == (!frame_cut && !cut) && !out_first && out_data == expect_next);
  assign queue_ok = !(blk_valid && queue_full);

  // ===========================================================================
  // Queue ports
  // ===========================================================================

  // What the buffer and queue tasks prove of each RAM queue at its ports,
  // checked here in the unit: the full flag, a head valid whenever an entry
  // is held, and the oldest entry at the head.
  logic [TRACK_W-1:0] blocks_held;
  logic               buffer_port_ok;
  logic               queue_port_ok;

  assign blocks_held = blocks_queued - frames_started;

  assign buffer_port_ok = 32'(beats_held) <= BEATS && buffer_full == (32'(beats_held) == BEATS)
      && buffer_valid == (beats_held != '0)
      && (beats_held == '0 || buffer_head == beat_word(
      beat_of[beats_popped]
  ));
  assign queue_port_ok = 32'(blocks_held) <= BLOCKS && queue_full == (32'(blocks_held) == BLOCKS)
      && blk_head_valid == (blocks_held != '0)
      && (blocks_held == '0 || blk_head[BLOCK_W-1-:TIME_W] == due_of[frames_started]);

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
    assume (CUTS || !out_full);
  end

  f_start_at_due :
  assert property (@(posedge clk) !rst_n || start_ok);

  f_first_beat :
  assert property (@(posedge clk) !rst_n || first_ok);

  f_beat_offset :
  assert property (@(posedge clk) !rst_n || stream_ok);

  f_no_overflow :
  assert property (@(posedge clk) !rst_n || queue_ok);

  f_buffer_port :
  assert property (@(posedge clk) !rst_n || buffer_port_ok);

  f_queue_port :
  assert property (@(posedge clk) !rst_n || queue_port_ok);

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The later entry of each pair loaded from a RAM is recorded, so that a
  // cover can show it released.
  logic [  LANES-1:0] buffer_back;
  logic               buffer_back_valid;
  logic [TRACK_W-1:0] queue_back;
  logic               queue_back_valid;
  logic [        1:0] frames_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_back       <= '0;
      buffer_back_valid <= 1'b0;
      queue_back        <= '0;
      queue_back_valid  <= 1'b0;
      frames_done       <= '0;
    end else begin
      if (buffer_load) begin
        buffer_back <= beat_word(beat_of[beats_popped+SEQ_W'(buffer_out_count)+1'b1]) [BEAT_W-1:2];
        buffer_back_valid <= 1'b1;
      end
      if (queue_load) begin
        queue_back       <= frames_started + TRACK_W'(queue_out_count) + 1'b1;
        queue_back_valid <= 1'b1;
      end
      if (released && frames_done != '1) begin
        frames_done <= frames_done + 1'b1;
      end
    end
  end

  c_two_frames :
  cover property (@(posedge clk) rst_n && frames_done == 2'd2);

  c_buffer_back :
  cover property (@(posedge clk) rst_n && buffer_back_valid && out_push && out_data == buffer_back);

  c_queue_back :
  cover property (@(posedge clk) rst_n && queue_back_valid && start && frames_started == queue_back);

endmodule
