// =============================================================================
// pz_tmem_reorder.sv : transpose read unrotation and beat reorder buffer
// =============================================================================

module pz_tmem_reorder
  import pz_pkg::*;
#(
    parameter  int B_MAX  = 4,
    parameter  int SYM_W  = 11,
    parameter  int RD_LAT = LINK_TP_RD_LAT,
    localparam int WORD_W = 2 * SYM_W,
    localparam int DUE_W  = $clog2(RD_LAT + B_MAX)
) (
    input logic clk,
    input logic rst_n,

    // read issued this cycle, data two cycles later
    input logic              issue,
    input logic [LANE_W-1:0] issue_rot,
    input logic [BEAT_W-1:0] issue_beat,
    input logic              issue_eol,
    input logic [ DUE_W-1:0] issue_due_even,
    input logic [ DUE_W-1:0] issue_due_odd,

    input logic [LANES-1:0][WORD_W-1:0] bank_rdata,

    // read beats
    output logic                         rd_valid,
    output logic                         rd_sol,
    output logic                         rd_eol,
    output logic [BEAT_W-1:0]            rd_beat,
    output logic [ LANES-1:0][SYM_W-1:0] rd_data
);

  // a beat waits at most RD_LAT - 3 + B_MAX cycles
  localparam int SLOTS = RD_LAT + B_MAX - 2;
  localparam int SLOT_W = $clog2(SLOTS);

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] rot;
    logic [BEAT_W-1:0] beat;
    logic              eol;
    logic [DUE_W-1:0]  due_even;
    logic [DUE_W-1:0]  due_odd;
  } meta_t;

  typedef struct packed {
    logic                        sol;
    logic                        eol;
    logic [BEAT_W-1:0]           beat;
    logic [LANES-1:0][SYM_W-1:0] data;
  } beat_t;

  // ===========================================================================
  // Access and fetch stages
  // ===========================================================================

  meta_t access;
  meta_t fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access  <= '0;
      fetched <= '0;
    end else begin
      access <= '{
          valid: issue,
          rot: issue_rot,
          beat: issue_beat,
          eol: issue_eol,
          due_even: issue_due_even,
          due_odd: issue_due_odd
      };
      fetched <= access;
    end
  end

  // ===========================================================================
  // Unrotation
  // ===========================================================================

  // Bank x + m holds pair m/2 of line x in its low half and of line x+1 in the
  // high half, shifted by one bank for the odd line.
  logic [LANES-1:0][WORD_W-1:0] aligned;
  logic [LANES-1:0][ SYM_W-1:0] even_data;
  logic [LANES-1:0][ SYM_W-1:0] odd_data;

  always_comb begin
    for (int m = 0; m < LANES; m++) begin
      aligned[m] = bank_rdata[LANE_W'(unsigned'(m+int'(fetched.rot)))];
    end
    for (int i = 0; i < LANES; i += 2) begin
      even_data[i]   = aligned[i][SYM_W-1:0];
      even_data[i+1] = aligned[i][WORD_W-1:SYM_W];
      odd_data[i]    = aligned[i+1][SYM_W-1:0];
      odd_data[i+1]  = aligned[i+1][WORD_W-1:SYM_W];
    end
  end

  // ===========================================================================
  // Reorder slots
  // ===========================================================================

  logic  [ SLOTS-1:0] slot_valid;
  beat_t [ SLOTS-1:0] slot;
  logic  [SLOT_W-1:0] out_ptr;
  logic  [SLOT_W-1:0] even_slot;
  logic  [SLOT_W-1:0] odd_slot;

  function automatic logic [SLOT_W-1:0] slot_after(logic [SLOT_W-1:0] ptr, logic [DUE_W-1:0] due);
    int sum;
    sum = int'(ptr) + int'(due);
    return SLOT_W'(sum >= SLOTS ? sum - SLOTS : sum);
  endfunction

  assign even_slot = slot_after(out_ptr, fetched.due_even);
  assign odd_slot  = slot_after(out_ptr, fetched.due_odd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ptr    <= '0;
      slot_valid <= '0;
    end else begin
      out_ptr             <= out_ptr == SLOT_W'(SLOTS - 1) ? '0 : out_ptr + 1'b1;
      slot_valid[out_ptr] <= 1'b0;
      if (fetched.valid) begin
        slot_valid[even_slot] <= 1'b1;
        slot_valid[odd_slot]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetched.valid) begin
      slot[even_slot] <= '{
          sol: fetched.beat == '0,
          eol: fetched.eol,
          beat: fetched.beat,
          data: even_data
      };
      slot[odd_slot] <= '{
          sol: fetched.beat == '0,
          eol: fetched.eol,
          beat: fetched.beat,
          data: odd_data
      };
    end
  end

  beat_t out_beat;

  always_comb begin
    rd_valid = 1'b0;
    out_beat = '0;
    for (int r = 0; r < SLOTS; r++) begin
      rd_valid |= slot_valid[r] && out_ptr == SLOT_W'(r);
      out_beat |= slot[r] & {$bits(beat_t) {out_ptr == SLOT_W'(r)}};
    end
  end

  assign rd_sol  = out_beat.sol;
  assign rd_eol  = out_beat.eol;
  assign rd_beat = out_beat.beat;
  assign rd_data = out_beat.data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_due_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetched.valid |-> fetched.due_even != '0 && fetched.due_even < fetched.due_odd
                     && 32'(fetched.due_odd) < SLOTS);

  a_no_slot_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetched.valid |-> !slot_valid[even_slot] && !slot_valid[odd_slot]);

  a_sol_first :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_sol == (rd_beat == '0));

  a_line_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_eol |=> rd_valid && !rd_sol && rd_beat == $past(
      rd_beat
  ) + 1'b1);

  a_line_starts :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_eol ##1 rd_valid |-> rd_sol);

endmodule
