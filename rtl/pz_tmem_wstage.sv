// =============================================================================
// pz_tmem_wstage.sv : transpose write staging and pair scheduling
// =============================================================================

module pz_tmem_wstage
  import pz_pkg::*;
#(
    parameter  int B_MAX  = 4,
    parameter  int SYM_W  = 11,
    localparam int WORD_W = 2 * SYM_W
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now,

    // write beats
    input logic                         wr_valid,
    input logic                         wr_sob,
    input logic [BEAT_W-1:0]            wr_bw_m1,
    input logic [BEAT_W-1:0]            wr_rb_m1,
    input logic [ SEQ_W-1:0]            wr_seq,
    input logic [ LANES-1:0][SYM_W-1:0] wr_data,
    input logic                         abort_valid,
    input logic [ SEQ_W-1:0]            abort_seq,

    // pair-beat for the write slot of the next cycle, by bank
    output logic                         slot_write,
    output logic [LANES-1:0][WORD_W-1:0] slot_words
);

  // at most B_MAX/2 pair-beats wait when another arrives
  localparam int ENTRIES = B_MAX / 2 + 1;
  localparam int PTR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int TARGET_W = $clog2(B_MAX) + 4;
  localparam int ROT_W = LANE_W - 1;
  localparam int LEAD = B_MAX + 2;

  typedef struct packed {
    logic [TARGET_W-1:0]          target;
    logic [LANES-1:0][WORD_W-1:0] words;
  } entry_t;

  // ===========================================================================
  // Block framing
  // ===========================================================================

  logic                active;
  logic [   SEQ_W-1:0] seq;
  logic [  BEAT_W-1:0] bw_m1;
  logic [  BEAT_W-1:0] rb_m1;
  logic [  BEAT_W-1:0] beat;
  logic [  LINE_W-1:0] line;
  logic [TARGET_W-1:0] target;

  logic                accept;
  logic [  BEAT_W-1:0] cur_beat;
  logic [  LINE_W-1:0] cur_line;
  logic [  BEAT_W-1:0] cur_bw_m1;
  logic [  BEAT_W-1:0] cur_rb_m1;
  logic                line_end;
  logic                block_end;
  logic [   SEQ_W-1:0] cur_seq;
  logic                cut;
  logic                push;

  assign accept    = wr_valid && (wr_sob || active);
  assign cur_beat  = wr_sob ? '0 : beat;
  assign cur_line  = wr_sob ? '0 : line;
  assign cur_bw_m1 = wr_sob ? wr_bw_m1 : bw_m1;
  assign cur_rb_m1 = wr_sob ? wr_rb_m1 : rb_m1;
  assign line_end  = cur_beat == cur_bw_m1;
  assign block_end = line_end && cur_line == {cur_rb_m1, 5'h1f};
  assign push      = accept && cur_line[0];

  // The engine still delivers the beat of the abort cycle, so it is taken
  // before the framing ends. Later beats follow no start-of-block and are
  // dropped, to avoid pairing them with this block's lines.
  assign cur_seq   = wr_sob ? wr_seq : seq;
  assign cut       = abort_valid && abort_seq == cur_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      seq    <= '0;
      bw_m1  <= '0;
      rb_m1  <= '0;
      beat   <= '0;
      line   <= '0;
      target <= '0;
    end else begin
      if (accept) begin
        if (wr_sob) begin
          seq    <= wr_seq;
          bw_m1  <= wr_bw_m1;
          rb_m1  <= wr_rb_m1;
          // first write slot at or after w0 + B_MAX + 2, on an even cycle
          target <= TARGET_W'(now + TIME_W'(LEAD) + TIME_W'(now[0] ^ LEAD[0]));
        end

        active <= !block_end && !cut;
        beat   <= line_end ? '0 : cur_beat + 1'b1;
        line   <= line_end ? cur_line + 1'b1 : cur_line;
      end else if (cut) begin
        active <= 1'b0;
      end

      if (push) begin
        target <= target + TARGET_W'(2);
      end
    end
  end

  // ===========================================================================
  // Even line buffer
  // ===========================================================================

  logic [B_MAX-1:0][LANES-1:0][SYM_W-1:0] even_line;

  always_ff @(posedge clk) begin
    if (accept && !cur_line[0]) begin
      even_line[cur_beat] <= wr_data;
    end
  end

  // ===========================================================================
  // Pair words, rotated onto banks
  // ===========================================================================

  // word (p, x) goes to bank (x + 2p) mod 32
  logic [LANES-1:0][WORD_W-1:0] pair_words;
  logic [LANES-1:0][WORD_W-1:0] bank_words;
  logic [ROT_W-1:0]             pair_rot;

  assign pair_rot = cur_line[ROT_W:1];

  logic [LANES-1:0][SYM_W-1:0] even_beat;

  always_comb begin
    even_beat = '0;
    for (int b = 0; b < B_MAX; b++) begin
      even_beat |= even_line[b] & {(LANES * SYM_W) {cur_beat == BEAT_W'(b)}};
    end
    for (int j = 0; j < LANES; j++) begin
      pair_words[j] = {wr_data[j], even_beat[j]};
    end
    for (int g = 0; g < LANES; g++) begin
      bank_words[g] = pair_words[LANE_W'(unsigned'(g-2*int'(pair_rot)))];
    end
  end

  // ===========================================================================
  // Pair FIFO
  // ===========================================================================

  entry_t [ ENTRIES-1:0] entry;
  entry_t                head_entry;
  logic   [   PTR_W-1:0] head;
  logic   [   PTR_W-1:0] tail;
  logic   [ COUNT_W-1:0] count;
  logic                  pop;
  logic   [TARGET_W-1:0] now_next;

  // and-or select, so a pointer past the last entry reads zero in every model
  always_comb begin
    head_entry = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      head_entry |= entry[i] & {$bits(entry_t) {head == PTR_W'(i)}};
    end
  end

  // a write slot is an even cycle, so the head leaves in the odd cycle before it
  assign now_next   = TARGET_W'(now) + 1'b1;
  assign pop        = count != '0 && now[0] && head_entry.target == now_next;
  assign slot_write = pop;
  assign slot_words = head_entry.words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail == PTR_W'(ENTRIES - 1) ? '0 : tail + 1'b1;
      end

      if (pop) begin
        head <= head == PTR_W'(ENTRIES - 1) ? '0 : head + 1'b1;
      end

      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[tail].target <= target;
      entry[tail].words  <= bank_words;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic signed [TARGET_W-1:0] head_lead;

  assign head_lead = $signed(head_entry.target - TARGET_W'(now));

  a_sob_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sob |-> wr_valid);

  // a beat outside a block is dropped, and shows a fault of the writer
  a_beat_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_sob || active);

  a_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sob |-> 32'(wr_bw_m1) < B_MAX && 32'(wr_rb_m1) < B_MAX);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(ENTRIES) || pop);

  a_pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(head) < ENTRIES && 32'(tail) < ENTRIES);

  // the head is never behind its slot
  a_head_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> head_lead > 0);

  a_target_even :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !target[0]);

endmodule
