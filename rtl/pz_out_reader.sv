// =============================================================================
// pz_out_reader.sv : information row reader of the output transpose
// =============================================================================

module pz_out_reader
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    parameter bit SOFT = 1'b1,
    localparam int B_MAX = b_max(N_MAX),
    localparam int DEPTH = tp_depth(N_MAX),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int BEAT_HALVES = 2
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // block queued in the cycle of its first E8 beat
    input logic                    blk_valid,
    input logic       [ADDR_W-1:0] blk_base,
    input out_shape_t              blk_shape,

    // transpose reads, one address per half beat
    input  logic                               read_slot,
    output logic                               rd_issue,
    output logic [     LANE_W-1:0]             rd_row,
    output logic [BEAT_HALVES-1:0][ADDR_W-1:0] rd_addr,
    input  logic                               rd_valid,
    input  logic [      LANES-1:0]             rd_even,
    input  logic [      LANES-1:0]             rd_odd,
    // unused without SOFT
    // verilator lint_off UNUSEDSIGNAL
    input  logic [      LANES-1:0][SOFT_W-1:0] rd_even_soft,
    input  logic [      LANES-1:0][SOFT_W-1:0] rd_odd_soft,
    // verilator lint_on UNUSEDSIGNAL

    // row words in row-major order
    output logic                          word_valid,
    output logic [ LANES-1:0]             word,
    output logic [ LANES-1:0][SOFT_W-1:0] word_soft,
    output logic [LANE_W-1:0]             word_lo,
    output logic [LANE_W-1:0]             word_hi,
    output logic                          word_first,
    output logic                          word_last
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int L_TP = tp_lat(N_MAX);
  localparam int QUEUE = L_TP / LANES + 2;
  localparam int RD_LAT = 2;  // bank read to rd_valid
  localparam int DELAY_N = B_MAX + RD_LAT;  // emission lag behind the reads
  localparam int CYCLE_W = BEAT_W + 1;
  localparam int SLOT_W = beat_index_w(B_MAX);
  localparam int SLOTS = 1 << SLOT_W;

  typedef struct packed {
    logic [TIME_W-1:0] start;
    logic [ADDR_W-1:0] base;
    out_shape_t        shape;
  } read_blk_t;

  typedef struct packed {
    logic               valid;
    logic [CYCLE_W-1:0] cycle;
    logic [LINE_W-1:0]  row;
    logic [BEAT_W:0]    lag;
  } read_step_t;

  // ===========================================================================
  // Block queue
  // ===========================================================================

  read_blk_t queue_in;
  read_blk_t head;
  logic      head_valid;
  logic      head_pop;
  logic      queue_full;

  assign queue_in = '{start: now + TIME_W'(L_TP), base: blk_base, shape: blk_shape};

  pz_fifo #(
      .WIDTH   ($bits(read_blk_t)),
      .DEPTH   (QUEUE),
      .HEAD_REG(1'b1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (blk_valid),
      .push_data (queue_in),
      .full      (queue_full),
      .head_valid(head_valid),
      .head_data (head),
      .pop       (head_pop)
  );

  // ===========================================================================
  // Read sequence
  // ===========================================================================

  // A block is read as pairs of grid rows. Each pair takes two cycles per
  // information beat of a row, reading one beat of both rows in every read slot.

  logic                     active;
  logic                     active_d;
  // The codes and the row beat count are already folded into the other fields.
  // verilator lint_off UNUSEDSIGNAL
  out_shape_t               shape;
  out_shape_t               shape_d;
  // verilator lint_on UNUSEDSIGNAL
  logic       [ BEAT_W-1:0] info_beats_m1;
  logic       [CYCLE_W-1:0] cycle;
  logic       [CYCLE_W-1:0] cycle_d;
  logic       [CYCLE_W-1:0] cycle_last;
  logic       [ LINE_W-1:0] row;
  logic       [ LINE_W-1:0] row_d;
  logic       [ LINE_W-1:0] row_last;
  logic                     row_step;
  logic                     group_step;
  logic                     start_ready_q;
  logic       [ TIME_W-1:0] now_ahead;
  logic                     start_due;
  logic       [ ADDR_W-1:0] head_base;
  out_shape_t               head_shape;

  // The start compare is made a cycle ahead, off the read address path. A new
  // head reads as not ready in its first cycle, which is exact because the
  // reader is still busy after a pop and a pushed block starts L_TP later.
  // The head is copied in the same cycle, so a start loads from flops. The
  // queue head and now + 2 come from flops, the latter loaded with now + 3
  // because now advances every cycle. The slot phase is folded in as well,
  // since the phase flop drives every bank and is too loaded for the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_ahead     <= '0;
      start_ready_q <= 1'b0;
    end else begin
      now_ahead <= now + TIME_W'(3);
      start_ready_q <= head_valid && !head_pop && read_slot && $signed(now_ahead - head.start) >= 0;
    end
  end

  always_ff @(posedge clk) begin
    head_base  <= head.base;
    head_shape <= head.shape;
  end

  // reads begin in the first read slot at or after the start cycle
  assign start_due = head_valid && !active && start_ready_q;
  assign head_pop = start_due;
  assign info_beats_m1 = BEAT_W'(shape.info_col_hi >> LANE_W);
  assign cycle_last = {info_beats_m1, 1'b1};
  assign row_last = {shape.info_row_hi[LINE_W-1:1], 1'b0};
  assign row_step = active && cycle == cycle_last;
  assign group_step = active && cycle != cycle_last && cycle[0];

  always_comb begin
    active_d = active;
    shape_d  = shape;
    cycle_d  = cycle;
    row_d    = row;
    if (start_due) begin
      active_d = 1'b1;
      shape_d  = head_shape;
      cycle_d  = '0;
      row_d    = LINE_W'({head_shape.top_skip[LANE_W-1:1], 1'b0});
    end else if (row_step) begin
      cycle_d = '0;
      row_d   = row + LINE_W'(2);
      if (row == row_last) begin
        active_d = 1'b0;
      end
    end else if (active) begin
      cycle_d = cycle + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      shape  <= '0;
      cycle  <= '0;
      row    <= '0;
    end else begin
      active <= active_d;
      shape  <= shape_d;
      cycle  <= cycle_d;
      row    <= row_d;
    end
  end

  // ===========================================================================
  // Read addresses
  // ===========================================================================

  // Pairs 16b to 16b+7 of row group g sit at base + 2b*Bc + g and pairs
  // 16b+8 to 16b+15 at Bc above. The depth is a power of two, so the
  // addresses wrap by themselves. The address of beat 0 steps by one at each
  // row group, and a read of beat b adds 2*Bc per beat.

  logic [ADDR_W-1:0] head_beats;
  logic [ADDR_W-1:0] row_addr;
  logic [ADDR_W-1:0] row_addr_d;
  logic [ADDR_W-1:0] row_next;
  logic [ADDR_W-1:0] group_addr;
  logic [ADDR_W-1:0] group_next;
  logic [ADDR_W-1:0] group_addr_d;
  logic [ADDR_W-1:0] col_beats;
  logic [ADDR_W-1:0] col_beats_d;

  always_ff @(posedge clk) begin
    head_beats <= ADDR_W'({1'b0, head.shape.col_beats_m1} + 1'b1);
  end

  always_comb begin
    row_addr_d   = row_addr;
    group_addr_d = group_addr;
    col_beats_d  = col_beats;
    if (start_due) begin
      row_addr_d   = head_base;
      group_addr_d = head_base;
      col_beats_d  = head_beats;
    end else if (row_step) begin
      row_addr_d   = row_next;
      group_addr_d = row_next;
    end else if (group_step) begin
      group_addr_d = group_next;
    end
  end

  // The addresses of the next row pair and beat are prepared a cycle ahead,
  // so a read adds only the half-beat offset.
  always_ff @(posedge clk) begin
    row_addr   <= row_addr_d;
    group_addr <= group_addr_d;
    col_beats  <= col_beats_d;
    row_next   <= row_addr_d + ADDR_W'(row_d[LANE_W-1:1] == '1);
    group_next <= group_addr_d + {col_beats_d[ADDR_W-2:0], 1'b0};
  end

  // Each read is handed to the transpose a cycle before its slot, from the
  // next state, so that the bank addresses leave flops.
  assign rd_issue   = active_d && !cycle_d[0];
  assign rd_row     = row_d[LANE_W-1:0];
  assign rd_addr[0] = group_addr_d;
  assign rd_addr[1] = group_addr_d + col_beats_d;

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================

  logic [RD_LAT-1:0][SLOT_W-1:0] group_delay;
  logic [ SLOTS-1:0][ LANES-1:0] even_words;
  logic [ SLOTS-1:0][ LANES-1:0] odd_words;

  always_ff @(posedge clk) begin
    group_delay <= {group_delay[RD_LAT-2:0], cycle[SLOT_W:1]};
    if (rd_valid) begin
      even_words[group_delay[RD_LAT-1]] <= rd_even;
      odd_words[group_delay[RD_LAT-1]]  <= rd_odd;
    end
  end

  // ===========================================================================
  // Emission
  // ===========================================================================

  // The even row's beat b leaves (info beats + 2) cycles after the pair's
  // first read, and the odd row's beats follow it. That is the earliest lag
  // at which the last beat has arrived, and the next pair overwrites each
  // entry only after it has left. Each step keeps the lag of its own block,
  // so that a block with more information beats does not pick up the last
  // steps of the block before it again.

  read_step_t [ DELAY_N:1] steps;
  logic       [ DELAY_N:1] steps_due;
  // The lag of the picked step is not needed again.
  // verilator lint_off UNUSEDSIGNAL
  read_step_t              step;
  // verilator lint_on UNUSEDSIGNAL
  logic       [  BEAT_W:0] lag;
  logic       [BEAT_W-1:0] beat;
  logic                    odd_row;
  logic       [LINE_W-1:0] out_row;
  logic                    row_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps <= '0;
    end else begin
      steps <= {
        steps[DELAY_N-1:1], read_step_t'{valid: active, cycle: cycle, row: row, lag: lag}
      };
    end
  end

  assign lag = (BEAT_W + 1)'(info_beats_m1) + (BEAT_W + 1)'(RD_LAT + 1);

  always_comb begin
    for (int d = 1; d <= DELAY_N; d++) begin
      steps_due[d] = steps[d].valid && steps[d].lag == (BEAT_W + 1)'(d);
    end
  end

  always_comb begin
    step = '0;
    for (int d = 1; d <= DELAY_N; d++) begin
      if (steps_due[d]) begin
        step = steps[d];
      end
    end
  end

  assign odd_row = step.cycle > {1'b0, info_beats_m1};
  assign beat = odd_row ? BEAT_W'(step.cycle - {1'b0, info_beats_m1} - 1'b1) : BEAT_W'(step.cycle);
  assign out_row = {step.row[LINE_W-1:1], odd_row};
  assign row_info = out_row >= LINE_W'(shape.top_skip) && out_row <= shape.info_row_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= step.valid && row_info;
    end
  end

  always_ff @(posedge clk) begin
    word       <= odd_row ? odd_words[beat[SLOT_W-1:0]] : even_words[beat[SLOT_W-1:0]];
    word_lo    <= beat == '0 ? shape.left_skip : '0;
    word_hi    <= beat == info_beats_m1 ? shape.info_col_hi[LANE_W-1:0] : '1;
    word_first <= beat == '0 && out_row == LINE_W'(shape.top_skip);
    word_last  <= beat == info_beats_m1 && out_row == shape.info_row_hi;
  end

  // soft values beside the decisions, none stored without SOFT
  if (SOFT) begin : g_soft

    logic [SLOTS-1:0][LANES-1:0][SOFT_W-1:0] even_soft;
    logic [SLOTS-1:0][LANES-1:0][SOFT_W-1:0] odd_soft;

    always_ff @(posedge clk) begin
      if (rd_valid) begin
        even_soft[group_delay[RD_LAT-1]] <= rd_even_soft;
        odd_soft[group_delay[RD_LAT-1]]  <= rd_odd_soft;
      end
      word_soft <= odd_row ? odd_soft[beat[SLOT_W-1:0]] : even_soft[beat[SLOT_W-1:0]];
    end

  end else begin : g_hard

    assign word_soft = '0;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_issue_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !read_slot);

  a_now_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> now_ahead == now + TIME_W'(2));

  a_start_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !active |-> start_ready_q == (!read_slot && $signed(
      now + 1'b1 - head.start
  ) >= 0));

  a_start_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !active |-> $signed(
      now - head.start
  ) <= 1);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> !queue_full);

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(steps_due));

endmodule
