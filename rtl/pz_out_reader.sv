// =============================================================================
// pz_out_reader.sv : information row reader of the output transpose
// =============================================================================

module pz_out_reader
  import pz_pkg::*;
  import pz_out_pkg::*;
#(
    parameter  int N_MAX  = LINK_N_MAX,
    parameter  int ADDR_W = 10,
    localparam int B_MAX  = b_max(N_MAX)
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

    // transpose reads
    input  logic              read_slot,
    output logic              rd_issue,
    output logic [LINE_W-1:0] rd_row,
    output logic [BEAT_W-1:0] rd_group,
    output logic [ADDR_W-1:0] rd_base,
    output logic [BEAT_W-1:0] rd_col_beats_m1,
    input  logic              rd_valid,
    input  logic [ LANES-1:0] rd_even,
    input  logic [ LANES-1:0] rd_odd,

    // row words in row-major order
    output logic              word_valid,
    output logic [ LANES-1:0] word,
    output logic [LANE_W-1:0] word_lo,
    output logic [LANE_W-1:0] word_hi,
    output logic              word_first,
    output logic              word_last
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int L_TP = tp_lat(N_MAX);
  localparam int QUEUE = L_TP / LANES + 2;
  localparam int RD_LAT = 2;  // transpose issue to rd_valid
  localparam int DELAY_N = B_MAX + RD_LAT;  // emission lag behind the reads
  localparam int CYCLE_W = BEAT_W + 1;

  typedef struct packed {
    logic [TIME_W-1:0] start;
    logic [ADDR_W-1:0] base;
    out_shape_t        shape;
  } read_blk_t;

  typedef struct packed {
    logic               valid;
    logic [CYCLE_W-1:0] cycle;
    logic [LINE_W-1:0]  row;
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
      .WIDTH($bits(read_blk_t)),
      .DEPTH(QUEUE)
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
  // The codes and the row beat count are already folded into the other fields.
  // verilator lint_off UNUSEDSIGNAL
  out_shape_t               shape;
  // verilator lint_on UNUSEDSIGNAL
  logic       [ ADDR_W-1:0] base;
  logic       [ BEAT_W-1:0] info_beats_m1;
  logic       [CYCLE_W-1:0] cycle;
  logic       [CYCLE_W-1:0] cycle_last;
  logic       [ LINE_W-1:0] row;
  logic       [ LINE_W-1:0] row_last;
  logic                     start_due;

  // reads begin in the first read slot at or after the start cycle
  assign start_due = head_valid && !active && !read_slot && $signed(now + 1'b1 - head.start) >= 0;
  assign head_pop = start_due;
  assign info_beats_m1 = BEAT_W'(shape.info_col_hi >> LANE_W);
  assign cycle_last = {info_beats_m1, 1'b1};
  assign row_last = {shape.info_row_hi[LINE_W-1:1], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      shape  <= '0;
      base   <= '0;
      cycle  <= '0;
      row    <= '0;
    end else if (start_due) begin
      active <= 1'b1;
      shape  <= head.shape;
      base   <= head.base;
      cycle  <= '0;
      row    <= LINE_W'({head.shape.top_skip[LANE_W-1:1], 1'b0});
    end else if (active) begin
      if (cycle == cycle_last) begin
        cycle <= '0;
        row   <= row + LINE_W'(2);
        if (row == row_last) begin
          active <= 1'b0;
        end
      end else begin
        cycle <= cycle + 1'b1;
      end
    end
  end

  assign rd_issue        = active && !cycle[0];
  assign rd_row          = row;
  assign rd_group        = cycle[CYCLE_W-1:1];
  assign rd_base         = base;
  assign rd_col_beats_m1 = shape.col_beats_m1;

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================

  logic [RD_LAT-1:0][BEAT_W-1:0] group_delay;
  logic [ B_MAX-1:0][ LANES-1:0] even_words;
  logic [ B_MAX-1:0][ LANES-1:0] odd_words;

  always_ff @(posedge clk) begin
    group_delay <= {group_delay[RD_LAT-2:0], rd_group};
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
  // entry only after it has left.

  read_step_t [ DELAY_N:1] steps;
  read_step_t              step;
  logic       [  BEAT_W:0] lag;
  logic       [BEAT_W-1:0] beat;
  logic                    odd_row;
  logic       [LINE_W-1:0] out_row;
  logic                    row_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps <= '0;
    end else begin
      steps <= {steps[DELAY_N-1:1], read_step_t'{valid: active, cycle: cycle, row: row}};
    end
  end

  assign lag = (BEAT_W + 1)'(info_beats_m1) + (BEAT_W + 1)'(RD_LAT + 1);

  always_comb begin
    step = '0;
    for (int d = 1; d <= DELAY_N; d++) begin
      if (lag == (BEAT_W + 1)'(d)) begin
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
    word       <= odd_row ? odd_words[beat] : even_words[beat];
    word_lo    <= beat == '0 ? shape.left_skip : '0;
    word_hi    <= beat == info_beats_m1 ? shape.info_col_hi[LANE_W-1:0] : '1;
    word_first <= beat == '0 && out_row == LINE_W'(shape.top_skip);
    word_last  <= beat == info_beats_m1 && out_row == shape.info_row_hi;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_issue_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> read_slot);

  a_start_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !active |-> $signed(
      now - head.start
  ) <= 1);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> !queue_full);

endmodule
