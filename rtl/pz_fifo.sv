// =============================================================================
// pz_fifo.sv : first-in first-out queue, flops or RAM
// =============================================================================

module pz_fifo #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 16,
    parameter  int MACRO_BITS = 4096,
    parameter  bit HEAD_REG   = 1'b0,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,

    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  logic [COUNT_W-1:0] count;
  logic [        1:0] step;

  assign step = {push, pop};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      case (step)
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  assign full = count == COUNT_W'(DEPTH);

  if (WIDTH * DEPTH <= MACRO_BITS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    localparam int PTR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] entries     [DEPTH];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;
    logic [WIDTH-1:0] head_select;

    function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
      return ptr == PTR_W'(DEPTH - 1) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push) begin
          write_ptr <= next_ptr(write_ptr);
        end
        if (pop) begin
          read_ptr <= next_ptr(read_ptr);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        entries[write_ptr] <= push_data;
      end
    end

    assign head_valid = count != '0;

    // and-or select, so a pointer past DEPTH reads zero in every model
    always_comb begin
      head_select = '0;
      for (int i = 0; i < DEPTH; i++) begin
        head_select |= entries[i] & {WIDTH{read_ptr == PTR_W'(i)}};
      end
    end

    if (HEAD_REG) begin : g_head_reg
      logic [PTR_W-1:0] read_next;
      logic [WIDTH-1:0] next_select;
      logic [WIDTH-1:0] head_q;

      assign read_next = next_ptr(read_ptr);

      always_comb begin
        next_select = '0;
        for (int i = 0; i < DEPTH; i++) begin
          next_select |= entries[i] & {WIDTH{read_next == PTR_W'(i)}};
        end
      end

      // A queue left empty by this cycle's pop takes the entry written in the
      // same cycle as its next head.
      always_ff @(posedge clk) begin
        if (count == COUNT_W'(pop)) begin
          if (push) begin
            head_q <= push_data;
          end
        end else if (pop) begin
          head_q <= next_select;
        end
      end

      assign head_data = head_q;

    end else begin : g_head_select
      assign head_data = head_select;
    end

    // =========================================================================
    // Assertions
    // =========================================================================

    a_head_reg_exact :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data == head_select);

  end else begin : g_ram

    // =========================================================================
    // RAM with flop ends
    // =========================================================================

    // Entries move through the RAM two at a time, written in even slots and
    // read in odd slots of its single port. Small queues at both ends carry
    // the entries that have no partner yet, and a push goes straight to the
    // output queue while the RAM is empty, so the latency stays one cycle.

    localparam int PAIRS = (DEPTH + 1) / 2;
    localparam int ADDR_W = $clog2(PAIRS);
    localparam int END_N = 8;
    localparam int END_W = $clog2(END_N);
    localparam int PAIR_W = 2 * WIDTH;
    localparam int STEPS = 4;

    logic              phase;
    logic [ WIDTH-1:0] in_queue            [END_N];
    logic [ WIDTH-1:0] out_queue           [END_N];
    logic [ END_W-1:0] in_head;
    logic [ END_W-1:0] in_tail;
    logic [   END_W:0] in_count;
    logic [   END_W:0] in_count_next;
    logic [ END_W-1:0] out_head;
    logic [ END_W-1:0] out_tail;
    logic [   END_W:0] out_count;
    logic [   END_W:0] out_count_next;
    logic [ADDR_W-1:0] ram_write;
    logic [ADDR_W-1:0] ram_read;
    logic [  ADDR_W:0] ram_pairs;
    logic              ram_pairs_zero;
    logic              ram_pairs_one;
    logic              ram_pairs_zero_next;
    logic [ADDR_W-1:0] ram_addr;
    logic              ram_pending;
    logic              ram_empty;
    logic              direct_ready;
    logic              direct;
    logic              bypass;
    logic              ram_store;
    logic              ram_load;
    logic [   END_W:0] in_count_stay;
    logic [   END_W:0] in_count_push;
    logic [   END_W:0] out_count_fill;
    logic [   END_W:0] in_count_step       [STEPS];
    logic [   END_W:0] out_count_step      [STEPS];
    logic [ STEPS-1:0] port_en_step;
    logic              ram_en;
    logic              ram_we;
    logic [PAIR_W-1:0] ram_rdata;
    logic [ END_N-1:0] out_direct_slot;
    logic [ END_N-1:0] out_hold_write;
    logic [ WIDTH-1:0] out_hold_data       [END_N];

    function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr);
      return addr == ADDR_W'(PAIRS - 1) ? '0 : addr + 1'b1;
    endfunction

    assign ram_empty = ram_pairs_zero && !ram_pending;
    assign direct_ready = in_count == '0 && ram_empty && out_count < (END_W + 1)'(END_N);
    assign direct = push && direct_ready;
    assign bypass = in_count != '0 && ram_empty && out_count < (END_W + 1)'(END_N);
    assign ram_store = !phase && !bypass && in_count >= (END_W + 1)'(2);
    assign ram_load  = phase && !ram_pairs_zero && !ram_pending
                       && out_count <= (END_W + 1)'(END_N - 2);

    // Push and pop can arrive late, behind the sink ready of the output
    // stage. Counts, enables and queue writes are therefore prepared for each
    // push and pop case, and the two strobes select at the last level.

    // count candidates
    assign in_count_stay = in_count - (END_W + 1)'(bypass) - (ram_store ? (END_W + 1)'(2) : '0);
    assign in_count_push = in_count_stay + (END_W + 1)'(!direct_ready);
    assign out_count_fill = out_count + (ram_pending ? (END_W + 1)'(2) : (END_W + 1)'(bypass));
    assign ram_pairs_zero_next = ram_store ? 1'b0 : ram_load ? ram_pairs_one : ram_pairs_zero;

    // The macro port is driven from flops loaded a cycle ahead, to keep the
    // store and load decisions off the macro pins of deep queues. The enable
    // is decided again from the next state. Stores fall only in even slots and
    // loads only in odd ones, so the pointer of the next slot does not move in
    // this one and the write enable is the parity of the next slot.
    always_comb begin
      for (int c = 0; c < STEPS; c++) begin
        logic bypass_next;
        logic store_next;
        logic load_next;

        in_count_step[c] = c >= 2 ? in_count_push : in_count_stay;
        out_count_step[c] = out_count_fill + (END_W + 1)'(c >= 2 && direct_ready) - (END_W + 1)'(c % 2);
        bypass_next = in_count_step[c] != '0 && ram_pairs_zero_next && !ram_load
                      && out_count_step[c] < (END_W + 1)'(END_N);
        store_next = phase && !bypass_next && in_count_step[c] >= (END_W + 1)'(2);
        load_next = !phase && !ram_pairs_zero_next && !ram_load
                    && out_count_step[c] <= (END_W + 1)'(END_N - 2);
        port_en_step[c] = store_next || load_next;
      end
    end

    assign in_count_next  = in_count_step[step];
    assign out_count_next = out_count_step[step];

    // output queue writes without the push
    always_comb begin
      for (int i = 0; i < END_N; i++) begin
        logic pair_slot;

        pair_slot = ram_pending && out_tail + 1'b1 == END_W'(i);
        out_direct_slot[i] = direct_ready && out_tail == END_W'(i);
        out_hold_write[i] = (ram_pending || bypass) && out_tail == END_W'(i) || pair_slot;
        out_hold_data[i] = pair_slot ? ram_rdata[PAIR_W-1:WIDTH]
                         : ram_pending ? ram_rdata[WIDTH-1:0] : in_queue[in_head];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase          <= 1'b0;
        in_head        <= '0;
        in_tail        <= '0;
        in_count       <= '0;
        out_head       <= '0;
        out_tail       <= '0;
        out_count      <= '0;
        ram_write      <= '0;
        ram_read       <= '0;
        ram_pairs      <= '0;
        ram_pairs_zero <= 1'b1;
        ram_pairs_one  <= 1'b0;
        ram_addr       <= '0;
        ram_en         <= 1'b0;
        ram_we         <= 1'b1;
        ram_pending    <= 1'b0;
      end else begin
        phase       <= !phase;
        ram_pending <= ram_load;

        // input queue
        if (push && !direct) begin
          in_tail <= in_tail + 1'b1;
        end
        if (bypass) begin
          in_head <= in_head + 1'b1;
        end else if (ram_store) begin
          in_head <= in_head + END_W'(2);
        end
        in_count <= in_count_next;

        // RAM
        if (ram_store) begin
          ram_write <= next_addr(ram_write);
        end
        if (ram_load) begin
          ram_read <= next_addr(ram_read);
        end
        ram_pairs <= ram_pairs + (ADDR_W + 1)'(ram_store) - (ADDR_W + 1)'(ram_load);

        // pair count flags
        ram_pairs_zero <= ram_pairs_zero_next;
        if (ram_store) begin
          ram_pairs_one <= ram_pairs_zero;
        end else if (ram_load) begin
          ram_pairs_one <= ram_pairs == (ADDR_W + 1)'(2);
        end

        // macro port, a cycle ahead
        ram_addr <= phase ? ram_write : ram_read;
        ram_en   <= port_en_step[step];
        ram_we   <= phase;

        // output queue
        if (ram_pending) begin
          out_tail <= out_tail + END_W'(2);
        end else if (direct || bypass) begin
          out_tail <= out_tail + 1'b1;
        end
        if (pop) begin
          out_head <= out_head + 1'b1;
        end
        out_count <= out_count_next;
      end
    end

    always_ff @(posedge clk) begin
      if (push && !direct) begin
        in_queue[in_tail] <= push_data;
      end
      for (int i = 0; i < END_N; i++) begin
        if (out_hold_write[i] || push && out_direct_slot[i]) begin
          out_queue[i] <= out_direct_slot[i] ? push_data : out_hold_data[i];
        end
      end
    end

    pz_ram_sp #(
        .WIDTH     (PAIR_W),
        .DEPTH     (PAIRS),
        .MACRO_BITS(MACRO_BITS)
    ) u_ram (
        .clk  (clk),
        .rst_n (rst_n),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata({in_queue[in_head+1'b1], in_queue[in_head]}),
        .rdata(ram_rdata)
    );

    assign head_valid = out_count != '0;

    if (HEAD_REG) begin : g_head_reg
      logic             fill;
      logic [WIDTH-1:0] fill_data;
      logic [WIDTH-1:0] head_fill;
      logic [WIDTH-1:0] head_popped;
      logic [WIDTH-1:0] head_kept;
      logic [WIDTH-1:0] head_q;

      // entry written at the output queue tail
      assign fill = ram_pending || bypass || direct;
      assign fill_data = ram_pending ? ram_rdata[WIDTH-1:0] : bypass ? in_queue[in_head] : push_data;

      // A queue left empty by this cycle's pop takes the entry written in the
      // same cycle as its next head.
      assign head_fill = fill ? fill_data : head_q;
      assign head_popped = out_count == (END_W + 1)'(1) ? head_fill : out_queue[out_head+1'b1];
      assign head_kept = out_count == '0 ? head_fill : head_q;

      always_ff @(posedge clk) begin
        head_q <= pop ? head_popped : head_kept;
      end

      assign head_data = head_q;

    end else begin : g_head_select
      assign head_data = out_queue[out_head];
    end

    // =========================================================================
    // Assertions
    // =========================================================================

    a_direct_and_bypass_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(direct && bypass));

    a_in_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) in_count <= (END_W + 1)'(END_N));

    a_out_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) out_count <= (END_W + 1)'(END_N));

    a_pairs_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ram_pairs <= (ADDR_W + 1)'(PAIRS));

    a_pairs_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_pairs_zero == (ram_pairs == '0)
        && ram_pairs_one == (ram_pairs == (ADDR_W + 1)'(1)));

    a_ram_en :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en == (ram_store || ram_load));

    a_ram_we :
    assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> ram_we == ram_store);

    a_ram_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_store || ram_load |-> ram_addr == (ram_store ? ram_write : ram_read));

    a_head_reg_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid |-> head_data == out_queue[out_head]);

    // a direct write never meets a write from the RAM or the input queue
    a_direct_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        direct_ready |-> !ram_pending && !bypass && out_hold_write == '0);

    a_direct_slot_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_direct_slot));

    a_step_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_count_next == out_count_fill + (END_W + 1)'(direct) - (END_W + 1)'(pop)
        && in_count_next == in_count_stay + (END_W + 1)'(push && !direct));

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

endmodule
