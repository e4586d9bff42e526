// =============================================================================
// fifo_bench.sv : queue checks of one FIFO size
// =============================================================================
// verilator coverage_off

module fifo_bench #(
    parameter int    WIDTH      = 34,
    parameter int    DEPTH      = 64,
    parameter int    MACRO_BITS = 4096,
    parameter bit    HEAD_REG   = 1'b0,
    parameter int    CYCLES     = 100_000,
    parameter int    SEED       = 1,
    // A word can wait this long for the port while the queue holds it: a slot
    // to reach a read slot, the read slot and the cycle its pair is written.
    parameter int    MAX_HIDDEN = 3,
    parameter string NAME       = "fifo"
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             full;
  logic             head_valid;
  logic [WIDTH-1:0] head_data;
  logic             pop;

  pz_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MACRO_BITS(MACRO_BITS),
      .HEAD_REG  (HEAD_REG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .full      (full),
      .head_valid(head_valid),
      .head_data (head_data),
      .pop       (pop)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    MIX,
    FILL,
    DRAIN,
    STREAM
  } mode_t;

  int unsigned seed;
  mode_t       mode;
  int          push_percent;
  int          pop_percent;
  int          cycle;

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1103515245 + 32'd12345;
    return ((seed >> 8) ^ (seed << 3)) % range;
  endfunction

  function automatic logic [WIDTH-1:0] draw_word();
    logic [WIDTH-1:0] word = '0;
    /*verilator unroll_disable*/
    for (int i = 0; i < WIDTH; i += 16) begin
      word = (word << 16) | WIDTH'(draw(65536));
    end
    return word;
  endfunction

  // Inputs change on the falling edge, legal for the outputs of the cycle.
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      push <= 1'b0;
      pop  <= 1'b0;
    end else begin
      logic pop_now;
      pop_now = head_valid && draw(100) < pop_percent;
      pop       <= pop_now;
      push      <= (!full || pop_now) && draw(100) < push_percent;
      push_data <= draw_word();
    end
  end

  // new rates at random intervals in mixed traffic
  always @(negedge clk) begin
    if (mode == MIX && draw(1000) == 0) begin
      int unsigned pick;
      pick = draw(5);
      case (pick)
        0: {push_percent, pop_percent} = {32'd90, 32'd30};
        1: {push_percent, pop_percent} = {32'd30, 32'd90};
        2: {push_percent, pop_percent} = {32'd100, 32'd100};
        3: {push_percent, pop_percent} = {32'd50, 32'd50};
        default: {push_percent, pop_percent} = {32'(draw(101)), 32'(draw(101))};
      endcase
    end
  end

  // ===========================================================================
  // Reference queue and checks
  // ===========================================================================

  logic [WIDTH-1:0] model       [$];
  int               hidden;
  logic             empty_push;
  int               full_cycles;
  int               most;

  task automatic fault(string what);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, what);
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycle++;

      checks++;
      if (full !== (model.size() == DEPTH)) begin
        fault($sformatf("full %b with %0d words held", full, model.size()));
      end

      if (head_valid === 1'b1) begin
        checks++;
        if (model.size() == 0) fault("head valid with no word held");
        else if (head_data !== model[0]) begin
          fault($sformatf("head %h, expected %h", head_data, model[0]));
        end
      end else if (head_valid !== 1'b0) begin
        fault("head valid unknown");
      end

      if (empty_push) begin
        checks++;
        if (head_valid !== 1'b1) fault("a word pushed into the empty queue is not at the head");
      end

      hidden = model.size() != 0 && head_valid !== 1'b1 ? hidden + 1 : 0;
      if (hidden > MAX_HIDDEN) fault($sformatf("words held but no head for %0d cycles", hidden));

      if (pop) model.pop_front();
      empty_push = push && model.size() == 0;
      if (push) model.push_back(push_data);
      if (model.size() > DEPTH) fault("pushed past the capacity");

      full_cycles += full;
      if (model.size() > most) most = model.size();
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic run_mode(mode_t next, int push_rate, int pop_rate, int cycles);
    mode         = next;
    push_percent = push_rate;
    pop_percent  = pop_rate;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_until_full();
    mode         = FILL;
    push_percent = 100;
    pop_percent  = 5;
    while (full !== 1'b1) @(posedge clk);
  endtask

  task automatic run_until_empty();
    mode         = DRAIN;
    push_percent = 5;
    pop_percent  = 100;
    while (model.size() != 0) @(posedge clk);
  endtask

  // Reset falls and rises just after a falling edge, so it acts before the
  // next clock. The push set here overrides the one driven at that edge and
  // sends a word in the first cycle after reset.
  task automatic reset_in_traffic();
    @(negedge clk);
    #1 rst_n = 1'b0;
    model.delete();
    hidden     = 0;
    empty_push = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #1;
    checks++;
    if (full !== 1'b0 || head_valid !== 1'b0) fault("full or head valid during reset");
    rst_n     = 1'b1;
    push      = 1'b1;
    pop       = 1'b0;
    push_data = draw_word();
  endtask

  initial begin
    seed = SEED;
    if ($value$plusargs("seed=%d", seed)) seed = seed ^ SEED;
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    cycle        = 0;
    hidden       = 0;
    empty_push   = 1'b0;
    full_cycles  = 0;
    most         = 0;
    mode         = MIX;
    push_percent = 50;
    pop_percent  = 50;
    push         = 1'b0;
    pop          = 1'b0;
    push_data    = '0;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_mode(MIX, 50, 50, CYCLES / 4);
    run_until_full();
    run_mode(STREAM, 100, 100, 200);
    run_until_empty();
    run_mode(STREAM, 100, 100, 2000);
    run_mode(MIX, 70, 40, CYCLES / 4);
    reset_in_traffic();
    run_mode(MIX, 60, 60, CYCLES / 4);
    run_until_full();
    reset_in_traffic();
    run_mode(MIX, 50, 50, CYCLES / 4);
    run_until_empty();

    checks++;
    if (full_cycles == 0) fault("the queue was never full");
    $display("%s: %0d cycles, %0d checks, %0d errors, %0d words at most, full in %0d cycles", NAME,
             cycle, checks, errors, most, full_cycles);
    done = 1'b1;
  end

endmodule
