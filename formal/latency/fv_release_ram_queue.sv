// =============================================================================
// fv_release_ram_queue.sv : RAM queue pointers, counts and entry order
// =============================================================================

module fv_release_ram_queue #(
    parameter  int WIDTH   = 34,
    parameter  int DEPTH   = 16,
    localparam int PAIRS   = (DEPTH + 1) / 2,
    localparam int ADDR_W  = $clog2(PAIRS),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int END_N   = 8,
    localparam int END_W   = $clog2(END_N),
    localparam int PAIR_W  = 2 * WIDTH,
    localparam int SLOTS   = 2 * END_N + 2 * PAIRS + 2,
    localparam int PLACE_W = $clog2(DEPTH + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [COUNT_W-1:0] count,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head_data,

    input logic                        phase,
    input logic [END_W-1:0]            in_head,
    input logic [END_W-1:0]            in_tail,
    input logic [  END_W:0]            in_count,
    input logic [END_W-1:0]            out_head,
    input logic [END_W-1:0]            out_tail,
    input logic [  END_W:0]            out_count,
    input logic [END_N-1:0][WIDTH-1:0] in_queue,
    input logic [END_N-1:0][WIDTH-1:0] out_queue,

    input logic [ADDR_W-1:0]             ram_write,
    input logic [ADDR_W-1:0]             ram_read,
    input logic [  ADDR_W:0]             ram_pairs,
    input logic                          ram_pairs_zero,
    input logic                          ram_pairs_one,
    input logic                          ram_pending,
    input logic                          ram_store,
    input logic                          ram_load,
    input logic                          ram_en,
    input logic                          ram_we,
    input logic [ADDR_W-1:0]             ram_addr,
    input logic [PAIR_W-1:0]             ram_rdata,
    input logic [ PAIRS-1:0][PAIR_W-1:0] ram_words,

    // every slot that can hold an entry, with its place from the head
    output logic [SLOTS-1:0]              slot_valid,
    output logic [SLOTS-1:0][PLACE_W-1:0] slot_place,
    output logic [SLOTS-1:0][  WIDTH-1:0] slot_data
);

  // ===========================================================================
  // Queue order
  // ===========================================================================

  // The output end holds the oldest entries, then the pair on its way out of
  // the RAM, then the pairs in the RAM from the read pointer, then the input
  // end. Each slot gets its place from the pointers and counts alone.
  logic [PLACE_W-1:0] ram_base;
  logic [PLACE_W-1:0] in_base;

  assign ram_base = PLACE_W'(out_count) + (ram_pending ? PLACE_W'(2) : '0);
  assign in_base  = ram_base + PLACE_W'(2 * ram_pairs);

  always_comb begin
    for (int i = 0; i < END_N; i++) begin
      logic [END_W-1:0] out_offset;
      logic [END_W-1:0] in_offset;

      out_offset          = END_W'(i) - out_head;
      in_offset           = END_W'(i) - in_head;

      slot_valid[i]       = {1'b0, out_offset} < out_count;
      slot_place[i]       = PLACE_W'(out_offset);
      slot_data[i]        = out_queue[i];
      slot_valid[END_N+i] = {1'b0, in_offset} < in_count;
      slot_place[END_N+i] = in_base + PLACE_W'(in_offset);
      slot_data[END_N+i]  = in_queue[i];
    end

    for (int a = 0; a < PAIRS; a++) begin
      logic [ADDR_W:0] offset;

      offset = ADDR_W'(a) >= ram_read ? (ADDR_W + 1)'(a) - ram_read
             : (ADDR_W + 1)'(a + PAIRS) - ram_read;

      slot_valid[2*END_N+2*a] = offset < ram_pairs;
      slot_place[2*END_N+2*a] = ram_base + PLACE_W'(2 * offset);
      slot_data[2*END_N+2*a] = ram_words[a][WIDTH-1:0];
      slot_valid[2*END_N+2*a+1] = offset < ram_pairs;
      slot_place[2*END_N+2*a+1] = ram_base + PLACE_W'(2 * offset) + 1'b1;
      slot_data[2*END_N+2*a+1] = ram_words[a][PAIR_W-1:WIDTH];
    end

    slot_valid[SLOTS-2] = ram_pending;
    slot_place[SLOTS-2] = PLACE_W'(out_count);
    slot_data[SLOTS-2]  = ram_rdata[WIDTH-1:0];
    slot_valid[SLOTS-1] = ram_pending;
    slot_place[SLOTS-1] = PLACE_W'(out_count) + 1'b1;
    slot_data[SLOTS-1]  = ram_rdata[PAIR_W-1:WIDTH];
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  logic count_ok;
  logic pointer_ok;
  logic port_ok;
  logic supply_ok;
  logic head_ok;

  // write pointer expected from the read pointer and the pairs held
  logic [ADDR_W:0] ram_reach;
  logic [ADDR_W-1:0] ram_follow;

  assign ram_reach = (ADDR_W + 1)'(ram_read) + ram_pairs;
  assign ram_follow = ram_reach >= (ADDR_W + 1)'(PAIRS) ? ADDR_W'(ram_reach - (ADDR_W + 1)'(PAIRS))
                                                        : ADDR_W'(ram_reach);

  // The input end can be full in the load slot only while the RAM is empty,
  // because once it holds a pair a store drains two entries every other cycle.
  assign count_ok = 32'(count) == 32'(out_count) + 32'(in_count) + 2 * (32'(ram_pairs) + 32'(ram_pending))
      && 32'(count) <= DEPTH && 32'(in_count) <= END_N && 32'(out_count) <= END_N
      && 32'(ram_pairs) <= PAIRS
      && (in_count != (END_W + 1)'(END_N) || !phase || (ram_pairs == '0 && !ram_pending))
      && ram_pairs_zero == (ram_pairs == '0)
      && ram_pairs_one == (ram_pairs == (ADDR_W + 1)'(1));

  assign pointer_ok = in_tail == in_head + END_W'(in_count) && out_tail == out_head + END_W'(out_count)
      && 32'(ram_read) < PAIRS && 32'(ram_write) < PAIRS
      && ram_write == ram_follow;

  // The macro port is loaded a cycle ahead with the slot's own pointer.
  assign port_ok = ram_we == !phase && ram_addr == (phase ? ram_read : ram_write)
      && ram_en == (ram_store || ram_load) && (!ram_pending || !phase);

  // One pop a cycle never empties the output end while entries wait behind
  // it, because a pair is loaded whenever two slots are free.
  assign supply_ok = (!(in_count != '0 || ram_pairs != '0 || ram_pending) || out_count != '0)
      && (!ram_pending || out_count <= (END_W + 1)'(END_N - 2))
      && (ram_pairs == '0 || ram_pending || out_count >= (phase ? (END_W + 1)'(2) : (END_W + 1)'(3)));

  assign head_ok = head_valid == (count != '0) && (count == '0 || head_data == out_queue[out_head]);

  f_queue_count :
  assert property (@(posedge clk) !rst_n || count_ok);

  f_queue_pointers :
  assert property (@(posedge clk) !rst_n || pointer_ok);

  f_queue_port :
  assert property (@(posedge clk) !rst_n || port_ok);

  f_queue_supply :
  assert property (@(posedge clk) !rst_n || supply_ok);

  f_queue_head :
  assert property (@(posedge clk) !rst_n || head_ok);

endmodule
