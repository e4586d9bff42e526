// =============================================================================
// tb_tmem_term.sv : transpose memory testbench at terminal size
// =============================================================================
// verilator coverage_off

module tb_tmem_term
  import pz_pkg::*;
#(
    parameter int    N_MAX = TERM_N_MAX,
    parameter string NAME  = "tmem_term"
);

  localparam int B_MAX = b_max(N_MAX);
  localparam int RD_LAT = tp_rd_lat(N_MAX);
  localparam int DEPTH = term_tp_depth(N_MAX);
  localparam int L_ENG = eng_lat(N_MAX);
  localparam int SYM_W = R_W + W_W + 1;  // {R, W, D}
  localparam int LINES_MAX = LANES * B_MAX;
  localparam int B_SHORT = B_MAX < 4 ? B_MAX : 4;
  localparam int ITER_MAX = 8;
  localparam int PASS_KEYS = 2 * ITER_MAX;
  localparam int RING = 16;

  // Each bank is one column of macros, two 2048x39 rows at the shipped size
  // and one 256x32 below it.
  localparam int TILE_DEPTH = N_MAX == TERM_N_MAX ? 2048 : 256;
  localparam int TILE_WIDTH = N_MAX == TERM_N_MAX ? 39 : 32;
  localparam int TILE_ROWS = N_MAX == TERM_N_MAX ? 2 : 1;

  // the cycle counter wraps early in the run
  localparam longint NOW_START = (longint'(1) << TIME_W) - 5000;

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

  // One configuration runs until the memory has drained, as in the terminal
  // build. Percentages are per block (abort) and per free slot (idle).
  typedef struct {
    int br;
    int bc;
    int iterations;
    int blocks;
    int abort_percent;
    int idle_percent;
    bit reset_mid;
  } group_t;

  // key = block * PASS_KEYS + pass
  typedef struct {
    longint cycle;
    int     key;
    int     beats;
  } event_t;

  typedef struct {
    longint cycle;
    int     seq;
  } abort_t;

  typedef struct {
    longint cycle;
    int     inst;
  } read_t;

  // written symbols by pass instance, write line and position
  logic   [SYM_W-1:0] model_sym    [RING] [LINES_MAX][LINES_MAX];
  longint             model_w0     [RING];
  int                 model_bw     [RING];
  int                 model_rb     [RING];
  bit                 model_busy   [RING];
  int                 inst_of      [ int];
  int                 key_bw       [ int];
  int                 key_rb       [ int];

  group_t             plan         [   $];
  event_t             write_queue  [   $];
  event_t             start_queue  [   $];
  abort_t             abort_queue  [   $];
  read_t              read_queue   [   $];
  bit                 occupied     [ int];

  longint             cycle;
  int                 checks;
  int                 errors;
  int                 passes_read;
  int                 blocks_started;
  int                 blocks_aborted;
  int                 groups_run;
  int                 resets;

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int interleave(int block_t);
    return block_t == LANES ? 3 : 2;
  endfunction

  // every shape of code pair, each with a short run of interleaved blocks
  task automatic plan_shapes();
    /*verilator unroll_disable*/
    for (int br = 1; br <= B_MAX; br++) begin
      /*verilator unroll_disable*/
      for (int bc = 1; bc <= B_MAX; bc++) begin
        plan.push_back('{br: br, bc: bc, iterations: pick(1, 2),
                         blocks: interleave(LANES * br * bc) + 1, abort_percent: 25,
                         idle_percent: 10, reset_mid: 1'b0});
      end
    end
  endtask

  task automatic plan_long_runs();
    // largest block at every pass of eight iterations, where the memory is fullest
    plan.push_back('{br: B_MAX, bc: B_MAX, iterations: ITER_MAX, blocks: 2, abort_percent: 0,
                     idle_percent: 0, reset_mid: 1'b0});
    plan.push_back('{br: 1, bc: 1, iterations: ITER_MAX, blocks: 9, abort_percent: 30,
                     idle_percent: 10, reset_mid: 1'b0});
    /*verilator unroll_disable*/
    for (int n = 0; n < 6; n++) begin
      plan.push_back('{br: pick(1, B_MAX), bc: pick(1, B_SHORT), iterations: pick(1, ITER_MAX),
                       blocks: pick(3, 6), abort_percent: 35, idle_percent: 20,
                       reset_mid: 1'b0});
    end
  endtask

  task automatic plan_resets(int count);
    for (int n = 0; n < count; n++) begin
      plan.push_back('{br: pick(1, B_SHORT), bc: pick(1, B_SHORT), iterations: pick(2, 4),
                       blocks: 4, abort_percent: 20, idle_percent: 0, reset_mid: 1'b1});
    end
  endtask

  function automatic int free_inst();
    /*verilator unroll_disable*/
    for (int i = 0; i < RING; i++) begin
      if (!model_busy[i]) begin
        return i;
      end
    end
    $fatal(1, "tb_tmem_term: model ring full");
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Event queues, kept in cycle order
  // ---------------------------------------------------------------------------

  function automatic void insert_write(event_t item);
    int index = write_queue.size();
    while (index > 0 && write_queue[index-1].cycle > item.cycle) begin
      index--;
    end
    write_queue.insert(index, item);
  endfunction

  function automatic void insert_start(event_t item);
    int index = start_queue.size();
    while (index > 0 && start_queue[index-1].cycle > item.cycle) begin
      index--;
    end
    start_queue.insert(index, item);
  endfunction

  // The port takes one abort a cycle, so an abort that meets another moves
  // to the next free cycle. A later abort is still legal, because no beat of
  // its block follows it.
  function automatic void insert_abort(abort_t item);
    int index;
    foreach (abort_queue[n]) begin
      if (abort_queue[n].cycle == item.cycle) item.cycle++;
    end
    index = abort_queue.size();
    while (index > 0 && abort_queue[index-1].cycle > item.cycle) begin
      index--;
    end
    abort_queue.insert(index, item);
  endfunction

  // ===========================================================================
  // Slot schedule
  // ===========================================================================

  group_t group;
  bit     group_live;
  int     group_k;
  int     slot_len;
  longint anchor;
  int     slot_next;
  int     blocks_left;
  int     block_next;
  int     gap;
  longint reset_at;
  longint reset_release;

  task automatic start_group(longint first_slot);
    group       = plan.pop_front();
    group_live  = 1'b1;
    slot_len    = LANES * group.br * group.bc;
    group_k     = interleave(slot_len);
    anchor      = first_slot;
    slot_next   = 0;
    blocks_left = group.blocks;
    occupied.delete();
    groups_run++;
    reset_at = -1;
    if (group.reset_mid) begin
      reset_at = anchor + longint'(L_ENG) +
          longint'($urandom_range(group.iterations * group_k * slot_len));
    end
  endtask

  // Slot s starts a block when s, s+K, ..., s+(2I-1)K are all free.
  function automatic bit slot_free(int slot);
    for (int pass = 0; pass < 2 * group.iterations; pass++) begin
      if (occupied.exists(slot + pass * group_k)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Pass p of a block decodes rows when p is even, so its write lines are
  // rows of Br beats and the memory reads columns of Bc beats. The shapes
  // swap on every pass.
  task automatic start_block(int slot);
    longint s0;
    int     id;
    int     key;
    int     cut;
    int     offset;
    longint abort_cycle;
    s0 = anchor + longint'(slot) * longint'(slot_len);
    id = block_next++;
    blocks_left--;
    blocks_started++;
    for (int pass = 0; pass < 2 * group.iterations; pass++) begin
      key         = id * PASS_KEYS + pass;
      key_bw[key] = pass % 2 == 0 ? group.br : group.bc;
      key_rb[key] = pass % 2 == 0 ? group.bc : group.br;
    end

    if (int'($urandom_range(99)) < group.abort_percent) begin
      // pass 0 stops after cut beats at the memory, and later passes are released
      blocks_aborted++;
      occupied[slot] = 1'b1;
      cut = int'($urandom_range(slot_len - 1));
      if (cut > 0) begin
        insert_write('{cycle: s0 + longint'(L_ENG), key: id * PASS_KEYS, beats: cut});
      end
      // The engine delivers the beat in its output register in the abort
      // cycle and none after it, so an abort that leaves cut beats comes with
      // the last of them, or later. One that leaves none comes before the
      // first output beat.
      if (cut > 0) begin
        offset = L_ENG + cut - 1 + int'($urandom_range(2));
      end else begin
        offset = L_ENG - 1 - int'($urandom_range(L_ENG + 1));
      end
      abort_cycle = s0 + longint'(offset);
      insert_abort('{cycle: abort_cycle > cycle ? abort_cycle : cycle, seq: id % (1 << SEQ_W)});
      return;
    end

    for (int pass = 0; pass < 2 * group.iterations; pass++) begin
      occupied[slot+pass*group_k] = 1'b1;
    end
    // the last pass goes to the output stage, not to the memory
    for (int pass = 0; pass < 2 * group.iterations - 1; pass++) begin
      key = id * PASS_KEYS + pass;
      offset = pass * group_k * slot_len;
      insert_write('{cycle: s0 + longint'(offset) + longint'(L_ENG), key: key, beats: slot_len});
      offset = (pass + 1) * group_k * slot_len;
      insert_start('{cycle: s0 + longint'(offset) - longint'(RD_LAT), key: key, beats: slot_len});
    end
  endtask

  task automatic run_slots();
    while (group_live && anchor + longint'(slot_next) * longint'(slot_len) <= cycle) begin
      if (blocks_left > 0 && slot_free(slot_next) &&
          int'($urandom_range(99)) >= group.idle_percent) begin
        start_block(slot_next);
      end
      slot_next++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  bit writing;
  int write_inst;
  int write_key;
  int write_beats;
  int beat_index;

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

  task automatic drive_write();
    int line;
    int position;
    if (!writing && write_queue.size() != 0 && write_queue[0].cycle == cycle) begin
      write_key              = write_queue[0].key;
      write_beats            = write_queue[0].beats;
      write_inst             = free_inst();
      writing                = 1'b1;
      beat_index             = 0;
      model_busy[write_inst] = 1'b1;
      model_w0[write_inst]   = cycle;
      model_bw[write_inst]   = key_bw[write_key];
      model_rb[write_inst]   = key_rb[write_key];
      inst_of[write_key]     = write_inst;
      void'(write_queue.pop_front());
      wr_sob   = 1'b1;
      wr_bw_m1 = BEAT_W'(model_bw[write_inst] - 1);
      wr_rb_m1 = BEAT_W'(model_rb[write_inst] - 1);
    end
    if (write_queue.size() != 0 && write_queue[0].cycle <= cycle) begin
      $fatal(1, "tb_tmem_term: two passes write at once");
    end
    if (start_queue.size() != 0 && start_queue[0].cycle < cycle) begin
      $fatal(1, "tb_tmem_term: a read start was missed");
    end
    if (!writing) begin
      return;
    end

    wr_valid = 1'b1;
    wr_seq   = SEQ_W'(write_key / PASS_KEYS);
    line     = beat_index / model_bw[write_inst];
    position = LANES * (beat_index % model_bw[write_inst]);
    /*verilator unroll_disable*/
    for (int i = 0; i < LANES; i++) begin
      model_sym[write_inst][line][position+i] = wr_data[i];
    end
    beat_index++;

    if (beat_index == write_beats) begin
      writing = 1'b0;
      // an aborted pass is never read
      if (write_beats < LANES * model_bw[write_inst] * model_rb[write_inst]) begin
        model_busy[write_inst] = 1'b0;
        inst_of.delete(write_key);
      end
    end
  endtask

  task automatic drive_read_start();
    int inst;
    if (start_queue.size() != 0 && start_queue[0].cycle == cycle) begin
      if (!inst_of.exists(start_queue[0].key)) begin
        $fatal(1, "tb_tmem_term: read of a pass that was not written");
      end
      inst     = inst_of[start_queue[0].key];
      rd_start = 1'b1;
      rd_w0    = TIME_W'(NOW_START + model_w0[inst]);
      rd_bw_m1 = BEAT_W'(model_bw[inst] - 1);
      rd_rb_m1 = BEAT_W'(model_rb[inst] - 1);
      read_queue.push_back('{cycle: cycle + longint'(RD_LAT), inst: inst});
      inst_of.delete(start_queue[0].key);
      void'(start_queue.pop_front());
    end
  endtask

  task automatic drive_abort();
    if (abort_queue.size() != 0 && abort_queue[0].cycle < cycle) begin
      $fatal(1, "tb_tmem_term: an abort was missed");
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
      $error("tb_tmem_term: cycle %0d: %s", cycle, what);
    end
  endtask

  // read beat q' holds read line q'/Br' at beat q' mod Br', lane i from write
  // line 32*beat + i at position line
  task automatic check_read();
    int               inst;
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

    inst   = read_queue[0].inst;
    offset = int'(cycle - read_queue[0].cycle);
    x      = offset / model_rb[inst];
    beat   = offset % model_rb[inst];
    checks++;
    if (!rd_valid) begin
      report($sformatf("read beat %0d of a pass is missing", offset));
    end else begin
      if (rd_sol != (beat == 0) || rd_eol != (beat == model_rb[inst] - 1)
          || int'(rd_beat) != beat) begin
        report($sformatf(
               "framing of read beat %0d: sol %0b eol %0b beat %0d", offset, rd_sol, rd_eol, rd_beat
               ));
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < LANES; i++) begin
        expected = model_sym[inst][LANES*beat+i][x];
        if (rd_data[i] !== expected) begin
          report($sformatf(
                 "Bw %0d Br' %0d line %0d beat %0d lane %0d: read %0h, written %0h",
                 model_bw[inst], model_rb[inst], x, beat, i, rd_data[i], expected));
        end
      end
    end

    if (offset == LANES * model_bw[inst] * model_rb[inst] - 1) begin
      model_busy[inst] = 1'b0;
      passes_read++;
      void'(read_queue.pop_front());
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic bit drained();
    return blocks_left == 0 && !writing && write_queue.size() == 0 && start_queue.size() == 0
        && abort_queue.size() == 0 && read_queue.size() == 0;
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    write_queue.delete();
    start_queue.delete();
    abort_queue.delete();
    read_queue.delete();
    inst_of.delete();
    /*verilator unroll_disable*/
    foreach (model_busy[i]) begin
      model_busy[i] = 1'b0;
    end
    writing    = 1'b0;
    group_live = 1'b0;
  endtask

  initial begin
    rst_n          = 1'b0;
    cycle          = 0;
    checks         = 0;
    errors         = 0;
    passes_read    = 0;
    blocks_started = 0;
    blocks_aborted = 0;
    groups_run     = 0;
    resets         = 0;
    writing        = 1'b0;
    group_live     = 1'b0;
    gap            = 4;
    block_next     = int'($urandom_range(255));
    reset_at       = -1;
    reset_release  = -1;
    /*verilator unroll_disable*/
    foreach (model_busy[i]) begin
      model_busy[i] = 1'b0;
    end
    now = TIME_W'(NOW_START);
    drive_idle();

    plan_shapes();
    plan_long_runs();
    plan_resets(3);
    plan.shuffle();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (plan.size() != 0 || group_live) begin
      @(negedge clk);
      cycle++;
      now = TIME_W'(NOW_START + cycle);
      drive_idle();

      if (cycle == reset_at) begin
        reset_release = cycle + 3;
        reset_at      = -1;
        resets++;
      end
      if (reset_release >= 0) begin
        if (cycle < reset_release) begin
          if (!rst_n && rd_valid) begin
            report("read beat during reset");
          end
          apply_reset();
          continue;
        end
        // a pass is written in the first cycle after reset
        rst_n         = 1'b1;
        reset_release = -1;
        if (plan.size() != 0) begin
          start_group(cycle - longint'(L_ENG));
        end
      end

      check_read();
      if (!group_live && plan.size() != 0) begin
        if (gap > 0) begin
          gap--;
        end else begin
          start_group(cycle);
        end
      end
      run_slots();
      drive_abort();
      drive_read_start();
      drive_write();
      if (group_live && drained()) begin
        group_live = 1'b0;
        gap        = pick(0, 6);
      end
      if (cycle > 3_000_000) begin
        $fatal(1, "tb_tmem_term: run did not finish");
      end
    end

    repeat (64) begin
      @(negedge clk);
      cycle++;
      now = TIME_W'(NOW_START + cycle);
      drive_idle();
      check_read();
    end

    $display("tb_tmem_term: %0d cycles, %0d groups, %0d resets, %0d blocks, %0d aborted",
             cycle, groups_run, resets, blocks_started, blocks_aborted);
    if (u_dut.u_tmem_chk.checked_cycles == 0) report("pz_tmem_chk checked no cycle out of reset");

    if (!u_dut.g_bank[0].u_bank.USE_MACRO || u_dut.g_bank[0].u_bank.TILE_DEPTH != TILE_DEPTH
        || u_dut.g_bank[0].u_bank.TILE_WIDTH != TILE_WIDTH
        || u_dut.g_bank[0].u_bank.ROWS != TILE_ROWS || u_dut.g_bank[0].u_bank.COLS != 1) begin
      report($sformatf(
             "a bank is not one column of %0d macros of %0dx%0d", TILE_ROWS, TILE_DEPTH, TILE_WIDTH
             ));
    end
    $display("tb_tmem_term: %0d passes read, %0d errors", passes_read, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", NAME, checks);
    end else begin
      $error("FAIL %s checks=%0d errors=%0d", NAME, checks, errors);
    end
    $finish;
  end

endmodule
