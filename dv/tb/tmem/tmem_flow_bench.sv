// =============================================================================
// tmem_flow_bench.sv : one probed symbol through the whole transpose
// =============================================================================
// verilator coverage_off

module tmem_flow_bench
  import pz_pkg::*;
#(
    parameter int DEPTH     = 34,
    parameter int RD_LAT    = 5,
    parameter int LEAD_MIN  = 0,
    parameter int LEAD_MAX  = 3,
    parameter int DELAY_MIN = 33,
    parameter int DELAY_MAX = 37
) (
    input  logic              clk,
    // The assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [TIME_W-1:0] now,
    input  logic [       1:0] lead_beats,
    input  logic [LANE_W-1:0] probe_line,
    input  logic [LANE_W-1:0] probe_lane,
    input  logic [       6:0] delay,
    output logic              check
);

  localparam int N_MAX = 32;
  localparam int BLOCK_T = LANES;
  localparam int TICK_W = 8;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         wr_valid;
  logic                         wr_sob;
  logic [ LANES-1:0]            wr_data;
  logic                         abort_valid;
  logic                         rd_start;
  logic [TIME_W-1:0]            rd_w0;
  logic                         rd_valid;
  logic                         rd_sol;
  logic                         rd_eol;
  logic [BEAT_W-1:0]            rd_beat;
  logic [ LANES-1:0]            rd_data;

  pz_tmem #(
      .N_MAX     (N_MAX),
      .SYM_W     (1),
      .DEPTH     (DEPTH),
      .RD_LAT    (RD_LAT),
      .MACRO_BITS(1 << 20)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   ('0),
      .wr_rb_m1   ('0),
      .wr_seq     (SEQ_W'(tick >= probe_start)),
      .wr_data    (wr_data),
      .abort_valid(abort_valid),
      .abort_seq  ('0),
      .rd_start   (rd_start),
      .rd_w0      (rd_w0),
      .rd_bw_m1   ('0),
      .rd_rb_m1   ('0),
      .rd_valid   (rd_valid),
      .rd_sol     (rd_sol),
      .rd_eol     (rd_eol),
      .rd_beat    (rd_beat),
      .rd_data    (rd_data)
  );

  // ===========================================================================
  // Write and read schedule
  // ===========================================================================

  // An aborted block of lead_beats beats (none when zero) comes first, as
  // sequence 0. The probed block follows at once, and blocks of zeros follow
  // it back to back, as sequence 1.
  // Only symbol (probe_line, probe_lane) of the probed block is one.
  logic [TICK_W-1:0] tick;
  logic [TICK_W-1:0] probe_start;
  logic [TICK_W-1:0] since_probe;
  logic [TICK_W-1:0] read_first;
  logic [TICK_W-1:0] read_index;
  logic [TIME_W-1:0] probe_w0;
  logic              in_probe;
  logic              in_read;
  logic [ LANES-1:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick     <= '0;
      probe_w0 <= '0;
    end else begin
      tick <= tick == '1 ? tick : tick + 1'b1;
      if (tick == probe_start) begin
        probe_w0 <= now;
      end
    end
  end

  assign probe_start = TICK_W'(lead_beats);
  assign since_probe = tick - probe_start;
  assign in_probe    = tick >= probe_start && since_probe < TICK_W'(BLOCK_T);

  assign wr_valid    = rst_n;
  assign wr_sob      = tick == '0 || (tick >= probe_start && since_probe[LANE_W-1:0] == '0);
  assign abort_valid = lead_beats != '0 && tick == probe_start;

  always_comb begin
    wr_data = '0;
    if (in_probe && since_probe[LANE_W-1:0] == probe_line) begin
      wr_data[probe_lane] = 1'b1;
    end
  end

  assign rd_start   = tick == probe_start + TICK_W'(delay);
  assign rd_w0      = probe_w0;

  // read beat q' holds read line q', lane i from write line i
  assign read_first = probe_start + TICK_W'(delay) + TICK_W'(RD_LAT);
  assign read_index = tick - read_first;
  assign in_read    = tick >= read_first && read_index < TICK_W'(BLOCK_T);
  assign expected   = read_index[LANE_W-1:0] == probe_lane ? LANES'(1) << probe_line : '0;
  assign check      = rst_n && in_read;

  // ===========================================================================
  // Free choices held after reset
  // ===========================================================================

  logic              held;
  logic [       1:0] lead_beats_last;
  logic [LANE_W-1:0] probe_line_last;
  logic [LANE_W-1:0] probe_lane_last;
  logic [       6:0] delay_last;
  logic [TIME_W-1:0] now_last;

  always_ff @(posedge clk) begin
    held            <= rst_n;
    lead_beats_last <= lead_beats;
    probe_line_last <= probe_line;
    probe_lane_last <= probe_lane;
    delay_last      <= delay;
    now_last        <= now;
  end

  logic choices_held;
  logic choices_legal;

  assign choices_held = !held || (lead_beats == lead_beats_last && probe_line == probe_line_last
                                  && probe_lane == probe_lane_last && delay == delay_last
                                  && now == now_last + 1'b1);
  assign choices_legal = int'(lead_beats) >= LEAD_MIN && int'(lead_beats) <= LEAD_MAX
      && int'(delay) >= DELAY_MIN && int'(delay) <= DELAY_MAX;

  // ===========================================================================
  // Checks
  // ===========================================================================

  a_choices_held :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> choices_held);

  a_choices_legal :
  assert property (@(posedge clk) disable iff (!rst_n) choices_legal);

  a_read_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == in_read);

  a_read_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_sol && rd_eol && rd_beat == '0);

  a_symbol_once :
  assert property (@(posedge clk) disable iff (!rst_n) in_read |-> rd_data == expected);

endmodule
