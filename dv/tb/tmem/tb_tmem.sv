// =============================================================================
// tb_tmem.sv : transpose memory unit testbench
// =============================================================================
// verilator coverage_off

module tb_tmem;
  import pz_pkg::*;

  localparam int N_MAX = LINK_N_MAX;
  localparam int B_MAX = b_max(N_MAX);
  localparam int T_MAX = t_max(N_MAX);
  localparam int L_TP = tp_lat(N_MAX);
  localparam int RD_LAT = LINK_TP_RD_LAT;
  localparam int SYM_W = R_W + W_W;
  localparam int DEPTH = 576;
  localparam int LINES_MAX = LANES * B_MAX;
  localparam int SHAPES = B_MAX * B_MAX;
  localparam int RING = 64;
  localparam int DRAIN = L_TP + T_MAX + 64;

  // the cycle counter wraps early in the run
  localparam longint NOW_START = (longint'(1) << TIME_W) - 3000;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  logic [TIME_W-1:0]            now;
  logic                         wr_valid;
  logic                         wr_sob;
  logic [BEAT_W-1:0]            wr_bw_m1;
  logic [BEAT_W-1:0]            wr_rb_m1;
  logic [ SEQ_W-1:0]            wr_seq;
  logic [ LANES-1:0][SYM_W-1:0] wr_data;
  logic                         abort_valid;
  logic [ SEQ_W-1:0]            abort_seq;
  logic                         rd_start;
  logic [TIME_W-1:0]            rd_w0;
  logic [BEAT_W-1:0]            rd_bw_m1;
  logic [BEAT_W-1:0]            rd_rb_m1;
  logic                         rd_valid;
  logic                         rd_sol;
  logic                         rd_eol;
  logic [BEAT_W-1:0]            rd_beat;
  logic [ LANES-1:0][SYM_W-1:0] rd_data;

  pz_tmem #(
      .N_MAX     (N_MAX),
      .SYM_W     (SYM_W),
      .DEPTH     (DEPTH),
      .RD_LAT    (RD_LAT),
      .MACRO_BITS(4096)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .wr_valid   (wr_valid),
      .wr_sob     (wr_sob),
      .wr_bw_m1   (wr_bw_m1),
      .wr_rb_m1   (wr_rb_m1),
      .wr_seq     (wr_seq),
      .wr_data    (wr_data),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .rd_start   (rd_start),
      .rd_w0      (rd_w0),
      .rd_bw_m1   (rd_bw_m1),
      .rd_rb_m1   (rd_rb_m1),
      .rd_valid   (rd_valid),
      .rd_sol     (rd_sol),
      .rd_eol     (rd_eol),
      .rd_beat    (rd_beat),
      .rd_data    (rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Plan and reference model
  // ===========================================================================

  // cut is the first beat not sent (0 for a whole block); abort_delay counts
  // from the cycle of that beat, and gap is the idle time before the next block.
  // The engine delivers no beat of a block after the cycle that aborts it, so
  // abort_delay is -1 (abort with the last beat) or more.
  typedef struct {
    int bw;
    int br;
    int cut;
    int abort_delay;
    int gap;
    bit reset_after;
  } plan_t;

  typedef struct {
    longint cycle;
    int     slot;
  } read_t;

  typedef struct {
    longint cycle;
    int     seq;
  } abort_t;

  // written symbols by block slot, write line and position
  logic   [SYM_W-1:0] model_sym      [RING] [LINES_MAX][LINES_MAX];
  int                 model_bw       [RING];
  int                 model_br       [RING];
  longint             model_w0       [RING];
  bit                 model_busy     [RING];

  plan_t              plan           [   $];
  read_t              start_queue    [   $];
  read_t              read_queue     [   $];
  abort_t             abort_queue    [   $];

  longint             cycle;
  int                 checks;
  int                 errors;
  int                 blocks_read;
  int                 blocks_aborted;

  function automatic plan_t whole(int bw, int br, int gap);
    return '{bw: bw, br: br, cut: 0, abort_delay: 0, gap: gap, reset_after: 1'b0};
  endfunction

  function automatic int max(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // every ordered pair of shapes back to back
  task automatic plan_shape_pairs();
    int order[$];
    /*verilator unroll_disable*/
    for (int i = 0; i < SHAPES; i++) begin
      order.push_back(i);
      for (int j = i + 1; j < SHAPES; j++) begin
        order.push_back(i);
        order.push_back(j);
      end
    end
    order.push_back(0);
    foreach (order[n]) begin
      plan.push_back(whole(order[n] / B_MAX + 1, order[n] % B_MAX + 1, 0));
    end
  endtask

  task automatic plan_gaps(int count);
    for (int n = 0; n < count; n++) begin
      plan.push_back(whole(pick(1, B_MAX), pick(1, B_MAX), $urandom_range(1) != 0 ? pick(0, 7) : 0
                     ));
    end
  endtask

  // an abort at every beat of every shape, each between two good blocks
  task automatic plan_aborts();
    plan_t cut_block;
    /*verilator unroll_disable*/
    for (int shape = 0; shape < SHAPES; shape++) begin
      for (int cut = 1; cut < LANES * (shape / B_MAX + 1) * (shape % B_MAX + 1); cut++) begin
        cut_block = whole(shape / B_MAX + 1, shape % B_MAX + 1, 0);
        cut_block.cut = cut;
        cut_block.abort_delay = (cut % 4) - 1;
        cut_block.gap = cut % 4 == 3 ? 1 + cut % 3 : 0;
        plan.push_back(cut_block);
        plan.push_back(whole(pick(1, B_MAX), pick(1, B_MAX), 0));
      end
    end
  endtask

  // A block cut after an odd number of write lines leaves its staging
  // waiting for an odd line. The next block is aborted in the cycle of its
  // only beat, and the two blocks after it are read back.
  task automatic plan_odd_line_aborts();
    plan_t cut_block;
    plan_t single;
    /*verilator unroll_disable*/
    for (int shape = 0; shape < SHAPES; shape++) begin
      for (int lines = 1; lines < LANES * (shape % B_MAX + 1); lines += 2) begin
        cut_block = whole(shape / B_MAX + 1, shape % B_MAX + 1, 0);
        cut_block.cut = lines * cut_block.bw;
        cut_block.abort_delay = -1;
        cut_block.gap = pick(0, 40);
        single = whole(pick(1, B_MAX), pick(1, B_MAX), pick(0, 3));
        single.cut = 1;
        single.abort_delay = -1;
        plan.push_back(cut_block);
        plan.push_back(single);
        plan.push_back(whole(pick(1, B_MAX), pick(1, B_MAX), 0));
        plan.push_back(whole(pick(1, B_MAX), pick(1, B_MAX), 0));
      end
    end
  endtask

  task automatic plan_resets(int count);
    plan_t cut_block;
    for (int n = 0; n < count; n++) begin
      plan_gaps(pick(2, 12));
      cut_block = whole(pick(1, B_MAX), pick(1, B_MAX), 0);
      cut_block.cut = pick(1, LANES * cut_block.bw * cut_block.br - 1);
      cut_block.reset_after = 1'b1;
      plan.push_back(cut_block);
    end
    plan_gaps(4);
  endtask

  function automatic int free_slot();
    /*verilator unroll_disable*/
    for (int s = 0; s < RING; s++) begin
      if (!model_busy[s]) begin
        return s;
      end
    end
    $fatal(1, "tb_tmem: model ring full");
    return 0;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  plan_t  block;
  bit     writing;
  int     slot;
  int     beat_index;
  int     block_t;
  int     idle;
  int     seq_next;
  longint reset_release;

  task automatic drive_idle();
    wr_valid    = 1'b0;
    wr_sob      = 1'b0;
    wr_bw_m1    = BEAT_W'($urandom);
    wr_rb_m1    = BEAT_W'($urandom);
    wr_seq      = SEQ_W'($urandom);
    abort_valid = 1'b0;
    abort_seq   = SEQ_W'($urandom);
    rd_start    = 1'b0;
    rd_w0       = TIME_W'($urandom);
    rd_bw_m1    = BEAT_W'($urandom);
    rd_rb_m1    = BEAT_W'($urandom);
    /*verilator unroll_disable*/
    for (int i = 0; i < LANES; i++) begin
      wr_data[i] = SYM_W'($urandom);
    end
  endtask

  // An abort that comes after the next block's start-of-block can share its
  // cycle with that block's own abort. The later block's abort is kept, since
  // the earlier block's framing ended at that start-of-block.
  function automatic void insert_abort(abort_t item);
    int index = abort_queue.size();
    while (index > 0 && abort_queue[index-1].cycle > item.cycle) begin
      index--;
    end
    if (index > 0 && abort_queue[index-1].cycle == item.cycle) begin
      abort_queue[index-1] = item;
    end else begin
      abort_queue.insert(index, item);
    end
  endfunction

  task automatic drive_write();
    int line;
    int position;
    if (!writing) begin
      if (idle > 0 || plan.size() == 0) begin
        idle--;
        return;
      end
      block            = plan.pop_front();
      slot             = free_slot();
      writing          = 1'b1;
      beat_index       = 0;
      block_t          = LANES * block.bw * block.br;
      model_busy[slot] = 1'b1;
      model_bw[slot]   = block.bw;
      model_br[slot]   = block.br;
      model_w0[slot]   = cycle;
      wr_sob           = 1'b1;
      wr_bw_m1         = BEAT_W'(block.bw - 1);
      wr_rb_m1         = BEAT_W'(block.br - 1);
      wr_seq           = SEQ_W'(seq_next);
      if (block.cut != 0) begin
        insert_abort('{cycle: cycle + longint'(block.cut) + longint'(block.abort_delay),
                     seq: seq_next});
      end
      seq_next++;
    end

    // the block ends at its cut, where the next block may start in the same cycle
    if (block.cut != 0 && beat_index == block.cut) begin
      writing = 1'b0;
      model_busy[slot] = 1'b0;
      blocks_aborted++;
      if (block.reset_after) begin
        reset_release = cycle + 3;
      end
      idle = block.gap;
      if (idle == 0 && !block.reset_after) begin
        drive_write();
      end else begin
        idle--;
      end
      return;
    end

    wr_valid = 1'b1;
    line     = beat_index / block.bw;
    position = LANES * (beat_index % block.bw);
    /*verilator unroll_disable*/
    for (int i = 0; i < LANES; i++) begin
      model_sym[slot][line][position+i] = wr_data[i];
    end
    beat_index++;

    if (beat_index == block_t && block.cut == 0) begin
      writing = 1'b0;
      idle    = block.gap;
      start_queue.push_back('{cycle: model_w0[slot] + longint'(L_TP) - longint'(RD_LAT),
                            slot: slot});
    end
  endtask

  task automatic drive_read_start();
    int read_slot;
    if (start_queue.size() != 0 && start_queue[0].cycle == cycle) begin
      read_slot = start_queue[0].slot;
      rd_start  = 1'b1;
      rd_w0     = TIME_W'(NOW_START + model_w0[read_slot]);
      rd_bw_m1  = BEAT_W'(model_bw[read_slot] - 1);
      rd_rb_m1  = BEAT_W'(model_br[read_slot] - 1);
      read_queue.push_back('{cycle: cycle + longint'(RD_LAT), slot: read_slot});
      void'(start_queue.pop_front());
    end
  endtask

  task automatic drive_abort();
    if (abort_queue.size() != 0 && abort_queue[0].cycle < cycle) begin
      $fatal(1, "tb_tmem: an abort was missed");
    end
    if (abort_queue.size() != 0 && abort_queue[0].cycle == cycle) begin
      abort_valid = 1'b1;
      abort_seq   = SEQ_W'(abort_queue[0].seq);
      void'(abort_queue.pop_front());
    end
  endtask

  // ===========================================================================
  // Checker
  // ===========================================================================

  task automatic report(string what);
    errors++;
    if (errors <= 20) begin
      $error("tb_tmem: cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_read();
    int               read_slot;
    int               offset;
    int               x;
    int               beat;
    logic [SYM_W-1:0] expected;
    if (read_queue.size() == 0 || cycle < read_queue[0].cycle) begin
      if (rd_valid) begin
        report("read beat where none is due");
      end
      return;
    end

    read_slot = read_queue[0].slot;
    offset    = int'(cycle - read_queue[0].cycle);
    x         = offset / model_br[read_slot];
    beat      = offset % model_br[read_slot];
    checks++;
    if (!rd_valid) begin
      report($sformatf("read beat %0d of a block is missing", offset));
    end else begin
      if (rd_sol != (beat == 0) || rd_eol != (beat == model_br[read_slot] - 1)
          || int'(rd_beat) != beat) begin
        report($sformatf(
               "framing of read beat %0d: sol %0b eol %0b beat %0d", offset, rd_sol, rd_eol, rd_beat
               ));
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < LANES; i++) begin
        expected = model_sym[read_slot][LANES*beat+i][x];
        if (rd_data[i] !== expected) begin
          report(
              $sformatf(
              "line %0d beat %0d lane %0d: read %0h, written %0h", x, beat, i, rd_data[i], expected
              ));
        end
      end
    end

    if (offset == LANES * model_bw[read_slot] * model_br[read_slot] - 1) begin
      model_busy[read_slot] = 1'b0;
      blocks_read++;
      void'(read_queue.pop_front());
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic apply_reset();
    rst_n = 1'b0;
    start_queue.delete();
    read_queue.delete();
    abort_queue.delete();
    /*verilator unroll_disable*/
    foreach (model_busy[s]) begin
      model_busy[s] = 1'b0;
    end
    writing = 1'b0;
    idle    = 0;
  endtask

  initial begin
    rst_n          = 1'b0;
    cycle          = 0;
    checks         = 0;
    errors         = 0;
    blocks_read    = 0;
    blocks_aborted = 0;
    writing        = 1'b0;
    idle           = 4;
    seq_next       = int'($urandom_range(255));
    reset_release  = -1;
    /*verilator unroll_disable*/
    foreach (model_busy[s]) begin
      model_busy[s] = 1'b0;
    end
    now = TIME_W'(NOW_START);
    drive_idle();

    plan_shape_pairs();
    plan_gaps(150);
    plan_aborts();
    plan_odd_line_aborts();
    plan_resets(6);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (plan.size() != 0 || writing || start_queue.size() != 0 || read_queue.size() != 0) begin
      @(negedge clk);
      cycle++;
      now = TIME_W'(NOW_START + cycle);
      drive_idle();
      if (reset_release >= 0) begin
        // reset mid-traffic, then a block in the first cycle after it ends
        if (cycle < reset_release) begin
          if (!rst_n && rd_valid) begin
            report("read beat during reset");
          end
          apply_reset();
          continue;
        end
        rst_n         = 1'b1;
        reset_release = -1;
      end
      check_read();
      drive_read_start();
      drive_write();
      drive_abort();
      if (cycle > 4_000_000) begin
        $fatal(1, "tb_tmem: run did not finish");
      end
    end

    repeat (DRAIN) begin
      @(negedge clk);
      cycle++;
      now = TIME_W'(NOW_START + cycle);
      drive_idle();
      check_read();
    end

    if (u_dut.u_tmem_chk.checked_cycles == 0) report("pz_tmem_chk checked no cycle out of reset");
    $display("tb_tmem: %0d cycles, %0d blocks read, %0d aborted, %0d errors", cycle, blocks_read,
             blocks_aborted, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS tmem checks=%0d", checks);
    end else begin
      $error("FAIL tmem checks=%0d errors=%0d", checks, errors);
    end
    $finish;
  end

endmodule
