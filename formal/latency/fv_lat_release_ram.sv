// =============================================================================
// fv_lat_release_ram.sv : frame release through the RAM queues
// =============================================================================

module fv_lat_release_ram
  import pz_pkg::*;
#(
    parameter int FRAME_MAX  = 22,
    parameter int DUE_STEP   = 32,
    parameter int QUEUE_LEAD = 8,
    parameter int QUEUE_SPAN = 448,
    parameter int TRACK      = 32,
    parameter bit CUTS       = 1'b1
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

  localparam int HEADER_W = $bits(status_t) + TAG_W;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int INDEX_W = $clog2(FRAME_MAX);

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
  logic                queue_full;
  logic                buffer_store;
  logic                buffer_load;
  logic                queue_store;
  logic                queue_load;

  // elaborated with RAM queues by the proof script
  pz_out_release u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .blk_valid    (blk_valid),
      .blk_due      (blk_due),
      .blk_status   ('0),
      .blk_tag      ('0),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .out_push     (out_push),
      .out_data     (out_data),
      .out_first    (out_first),
      .out_last     (out_last),
      .out_mark_tail(out_mark_tail),
      .header_push  (header_push),
      .header       (header),
      .out_full     (out_full),
      .out_pop      (out_pop),
      .released     (released),
      .start        (start),
      .state        (state),
      .buffer_full  (buffer_full),
      .queue_full   (queue_full),
      .buffer_store (buffer_store),
      .buffer_load  (buffer_load),
      .queue_store  (queue_store),
      .queue_load   (queue_load),
      .overrun      (overrun),
      .fail         (fail)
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

  // both RAM paths are taken inside the bound
  c_buffer_load :
  cover property (@(posedge clk) rst_n && buffer_load && streaming);

  c_queue_store :
  cover property (@(posedge clk) rst_n && queue_store);

  c_two_frames :
  cover property (@(posedge clk) rst_n && start && frames_started == TRACK_W'(1));

endmodule
