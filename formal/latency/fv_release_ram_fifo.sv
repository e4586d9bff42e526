// =============================================================================
// fv_release_ram_fifo.sv : RAM queue of the release, order and supply
// =============================================================================

module fv_release_ram_fifo #(
    parameter  int WIDTH   = 34,
    parameter  int DEPTH   = 12,
    localparam int PAIRS   = (DEPTH + 1) / 2,
    localparam int ADDR_W  = $clog2(PAIRS),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int END_N   = 8,
    localparam int END_W   = $clog2(END_N)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             watch
);

  localparam int SEQ_W = $clog2(DEPTH + 1);
  localparam int SLOTS = 2 * END_N + 2 * PAIRS + 2;
  localparam int PLACE_W = $clog2(DEPTH + 1) + 1;

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  // One entry, chosen freely when it is pushed, is followed through the
  // queue by its place from the head. Since any entry can be the one chosen,
  // every entry leaves in order with the data it was pushed with.
  logic [COUNT_W-1:0] count;
  logic               watching;
  logic [  WIDTH-1:0] watch_data;
  logic [  SEQ_W-1:0] watch_place;
  logic [  SEQ_W-1:0] pushed;
  logic [  SEQ_W-1:0] popped;
  logic [  SEQ_W-1:0] held;

  assign held = pushed - popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching    <= 1'b0;
      watch_data  <= '0;
      watch_place <= '0;
      pushed      <= '0;
      popped      <= '0;
    end else begin
      pushed <= pushed + SEQ_W'(push);
      popped <= popped + SEQ_W'(pop);
      if (!watching && push && watch) begin
        watching    <= 1'b1;
        watch_data  <= push_data;
        watch_place <= SEQ_W'(count) - SEQ_W'(pop);
      end else if (watching && pop) begin
        watching    <= watch_place != '0;
        watch_place <= watch_place - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                            full;
  logic                            head_valid;
  logic [  WIDTH-1:0]              head_data;

  // internal points, exposed by the proof script
  logic                            phase;
  logic [  END_W-1:0]              in_head;
  logic [  END_W-1:0]              in_tail;
  logic [    END_W:0]              in_count;
  logic [  END_W-1:0]              out_head;
  logic [  END_W-1:0]              out_tail;
  logic [    END_W:0]              out_count;
  logic [  END_N-1:0][  WIDTH-1:0] in_queue;
  logic [  END_N-1:0][  WIDTH-1:0] out_queue;
  logic [ ADDR_W-1:0]              ram_write;
  logic [ ADDR_W-1:0]              ram_read;
  logic [   ADDR_W:0]              ram_pairs;
  logic                            ram_pairs_zero;
  logic                            ram_pairs_one;
  logic                            ram_pending;
  logic                            ram_store;
  logic                            ram_load;
  logic                            ram_en;
  logic                            ram_we;
  logic [ ADDR_W-1:0]              ram_addr;
  logic [2*WIDTH-1:0]              ram_rdata;
  logic [  PAIRS-1:0][      255:0] ram_word;
  logic [  PAIRS-1:0][2*WIDTH-1:0] ram_pair;

  // elaborated in RAM by the proof script
  pz_fifo u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (push),
      .push_data     (push_data),
      .full          (full),
      .head_valid    (head_valid),
      .head_data     (head_data),
      .pop           (pop),
      .count         (count),
      .phase         (phase),
      .in_head       (in_head),
      .in_tail       (in_tail),
      .in_count      (in_count),
      .out_head      (out_head),
      .out_tail      (out_tail),
      .out_count     (out_count),
      .in_queue0     (in_queue[0]),
      .in_queue1     (in_queue[1]),
      .in_queue2     (in_queue[2]),
      .in_queue3     (in_queue[3]),
      .in_queue4     (in_queue[4]),
      .in_queue5     (in_queue[5]),
      .in_queue6     (in_queue[6]),
      .in_queue7     (in_queue[7]),
      .out_queue0    (out_queue[0]),
      .out_queue1    (out_queue[1]),
      .out_queue2    (out_queue[2]),
      .out_queue3    (out_queue[3]),
      .out_queue4    (out_queue[4]),
      .out_queue5    (out_queue[5]),
      .out_queue6    (out_queue[6]),
      .out_queue7    (out_queue[7]),
      .ram_write     (ram_write),
      .ram_read      (ram_read),
      .ram_pairs     (ram_pairs),
      .ram_pairs_zero(ram_pairs_zero),
      .ram_pairs_one (ram_pairs_one),
      .ram_pending   (ram_pending),
      .ram_store     (ram_store),
      .ram_load      (ram_load),
      .ram_en        (ram_en),
      .ram_we        (ram_we),
      .ram_addr      (ram_addr),
      .ram_rdata     (ram_rdata),
      .ram_word0     (ram_word[0]),
      .ram_word1     (ram_word[1]),
      .ram_word2     (ram_word[2]),
      .ram_word3     (ram_word[3]),
      .ram_word4     (ram_word[4]),
      .ram_word5     (ram_word[5])
  );

  always_comb begin
    for (int a = 0; a < PAIRS; a++) begin
      ram_pair[a] = ram_word[a][2*WIDTH-1:0];
    end
  end

  // ===========================================================================
  // Queue invariants
  // ===========================================================================

  logic [SLOTS-1:0]              slot_valid;
  logic [SLOTS-1:0][PLACE_W-1:0] slot_place;
  logic [SLOTS-1:0][  WIDTH-1:0] slot_data;

  fv_release_ram_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .count         (count),
      .head_valid    (head_valid),
      .head_data     (head_data),
      .phase         (phase),
      .in_head       (in_head),
      .in_tail       (in_tail),
      .in_count      (in_count),
      .out_head      (out_head),
      .out_tail      (out_tail),
      .out_count     (out_count),
      .in_queue      (in_queue),
      .out_queue     (out_queue),
      .ram_write     (ram_write),
      .ram_read      (ram_read),
      .ram_pairs     (ram_pairs),
      .ram_pairs_zero(ram_pairs_zero),
      .ram_pairs_one (ram_pairs_one),
      .ram_pending   (ram_pending),
      .ram_store     (ram_store),
      .ram_load      (ram_load),
      .ram_en        (ram_en),
      .ram_we        (ram_we),
      .ram_addr      (ram_addr),
      .ram_rdata     (ram_rdata),
      .ram_words     (ram_pair),
      .slot_valid    (slot_valid),
      .slot_place    (slot_place),
      .slot_data     (slot_data)
  );

  // The watched entry sits in exactly the slot at its place.
  logic slots_ok;

  always_comb begin
    slots_ok = !watching || 32'(watch_place) < 32'(count);
    for (int k = 0; k < SLOTS; k++) begin
      if (watching && slot_valid[k] && 32'(slot_place[k]) == 32'(watch_place)) begin
        slots_ok &= slot_data[k] == watch_data;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // What the release reads of the queue: the full flag follows the count,
  // the head is valid whenever an entry is held, and the watched entry is
  // the head when its place reaches zero.
  logic port_ok;

  assign port_ok = SEQ_W'(count) == held && 32'(held) <= DEPTH
      && full == (count == COUNT_W'(DEPTH)) && head_valid == (count != '0)
      && (!watching || watch_place != '0 || head_data == watch_data);

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (!(push && full));
    assume (!(pop && !head_valid));
  end

  f_port :
  assert property (@(posedge clk) !rst_n || port_ok);

  f_slots :
  assert property (@(posedge clk) !rst_n || slots_ok);

endmodule
