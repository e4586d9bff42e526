// =============================================================================
// tb_regs.sv : register block and latency controller unit testbench
// =============================================================================

module tb_regs #(
    parameter int BUILD = 1,
    // a register block of smaller N_MAX, 0 for the shipped size
    parameter int N_MAX = 0
);
  import pz_pkg::*;

  localparam int HALF = 5;
  localparam bit LINK = BUILD == 1;
  localparam bit REDUCED = N_MAX != 0;
  localparam int N_LIMIT = REDUCED ? N_MAX : LINK ? 128 : 256;
  localparam string NAME = N_MAX == 32 ? "regs_32"
      : N_MAX == 64 ? (LINK ? "regs_64" : "regs_term64") : LINK ? "regs" : "regs_term";

  // Latency terms of the size with B = N_MAX/32: L_FMT, L_COMB = B + 6,
  // L_ENG = B + 28, L_TP = 32*B*B + 8 and the output lead L_OUT, which
  // depends on N_MAX alone.
  localparam int B_MAX = N_LIMIT / 32;
  localparam int L_FMT = 2;
  localparam int L_COMB = B_MAX + 6;
  localparam int L_ENG = B_MAX + 28;
  localparam int L_TP = 32 * B_MAX * B_MAX + 8;
  localparam int L_OUT = N_LIMIT == 32 ? 41 : N_LIMIT == 64 ? 96 : N_LIMIT == 128 ? 194 : 400;

  // L_LINK = L_FMT + L_COMB + 8*L_ENG + 8*L_TP + L_OUT. The terminal build's
  // TOTAL resets to the link build's figure at N_MAX = 128.
  localparam int L_LINK = LINK ? L_FMT + L_COMB + 8 * L_ENG + 8 * L_TP + L_OUT : 4622;
  localparam int P_MAX = LINK ? 1024 : 65536;
  localparam int ITER_LIMIT = 8;
  localparam int NB = LINK ? 8 : 4;
  localparam logic [31:0] VERSION = 32'h0004;

  // LATENCY and TOTAL out of reset, as the register map lists them
  localparam int RESET_LATENCY = LINK ? (N_LIMIT == 32 ? 602 : N_LIMIT == 64 ? 1434 : 4622)
      : N_LIMIT == 64 ? 944 : 3180;
  localparam int RESET_TOTAL = LINK ? RESET_LATENCY : 4622;

  // cycles from blk_start to blk_due_valid, and from the access cycle of a
  // write that changes a checked field to the earliest COMMIT completion
  localparam int DUE_DELAY = LINK ? 0 : 7;
  localparam int COMMIT_SETTLE = 8;

  // ===========================================================================
  // Map, from the interface document
  // ===========================================================================

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] CODE = 12'h014;
  localparam logic [11:0] DECODE = 12'h018;
  localparam logic [11:0] TOTAL = 12'h01C;
  localparam logic [11:0] ENC_CODE = 12'h020;
  localparam logic [11:0] ENC_BLOCKS = 12'h094;
  localparam logic [11:0] ENC_DISCARDS = 12'h098;
  localparam logic [11:0] HI0 = 12'h040;
  localparam logic [11:0] BLOCKS = 12'h080;
  localparam logic [11:0] ABORTS = 12'h084;
  localparam logic [11:0] OVERRUNS = 12'h088;
  localparam logic [11:0] DISCARDS = 12'h08C;
  localparam logic [11:0] FAILS = 12'h090;
  localparam logic [11:0] ABORT_TAG_LO = 12'h0A0;
  localparam logic [11:0] ABORT_TAG_HI = 12'h0A4;
  localparam logic [11:0] LATENCY = 12'h0B0;
  localparam logic [11:0] ACTIVE_TOTAL = 12'h0B4;
  localparam logic [11:0] COMB_HELD = 12'h0C0;
  localparam logic [11:0] COMB_RELEASE = 12'h0C4;
  localparam logic [11:0] COMB_MISSES = 12'h0C8;
  localparam logic [11:0] NOT_KEPT = 12'h0CC;
  localparam logic [11:0] ET_BLOCKS = 12'h0D0;
  localparam logic [11:0] ET_BYPASSES = 12'h0D4;

  localparam logic [31:0] CODE_MASK = 32'hFF07_FF07;
  localparam logic [31:0] DECODE_MASK = LINK ? 32'h0001_0F33 : 32'h0F11_0F33;
  localparam logic [31:0] DECODE_RESET = LINK ? 32'h0000_0402 : 32'h0100_0402;
  localparam logic [31:0] TOTAL_MASK = 32'h000F_FFFF;
  localparam logic [31:0] HI_MASK = 32'h003F_3F1F;
  localparam logic [31:0] IRQ_MASK = LINK ? 32'h0000_07FF : 32'h0000_063F;

  // the encoder counters exist in the link build only, the early
  // termination counters in the terminal build only
  localparam logic [11:0] COUNTER_ADDR[11] = '{
      BLOCKS,
      ABORTS,
      OVERRUNS,
      DISCARDS,
      FAILS,
      COMB_MISSES,
      NOT_KEPT,
      ENC_BLOCKS,
      ENC_DISCARDS,
      ET_BLOCKS,
      ET_BYPASSES
  };
  localparam logic [11:0] READ_ONLY_ADDR[7] = '{
      ID,
      STATUS,
      ABORT_TAG_LO,
      ABORT_TAG_HI,
      LATENCY,
      ACTIVE_TOTAL,
      COMB_HELD
  };
  localparam logic [11:0] UNMAPPED_ADDR[14] = '{
      12'h024,
      12'h03C,
      12'h09C,
      12'h0A8,
      12'h0AC,
      12'h0B8,
      12'h0BC,
      12'h0D8,
      12'h0FC,
      12'h100,
      12'hFFC,
      12'h002,
      12'h041,
      12'h081
  };

  localparam int IRQ_ABORT = 0;
  localparam int IRQ_OVERRUN = 1;
  localparam int IRQ_CFG_ERROR = 2;
  localparam int IRQ_DISCARD = 3;
  localparam int IRQ_FAIL = 4;
  localparam int IRQ_APPLIED = 5;
  localparam int IRQ_ENC_DONE = 6;
  localparam int IRQ_ENC_ERROR = 7;
  localparam int IRQ_ENC_DISCARD = 8;
  localparam int IRQ_COMB_MISSED = 9;
  localparam int IRQ_NOT_KEPT = 10;

  // k of each code index {t - 1, m - 5}
  localparam int CODE_K[8] = '{26, 57, 120, 247, 21, 51, 113, 239};

  // alpha, beta, gamma reset values of HI0 and HI1, HI2 to HI15 as HI2
  localparam int HI_ALPHA[3] = '{0, 4, 8};
  localparam int HI_BETA[3] = '{10, 15, 18};
  localparam int HI_GAMMA[3] = '{30, 30, 30};

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic    [           11:0] paddr;
  logic    [           31:0] pwdata;
  logic    [            3:0] pstrb;
  logic    [            2:0] pprot;
  logic                      pready;
  logic    [           31:0] prdata;
  logic                      pslverr;
  logic    [    TOTAL_W-1:0] lat_natural;
  pz_cfg_t                   lat_chk_cfg;
  logic                      lat_chk_ok;
  pz_cfg_t                   cfg_blk;
  logic    [CFG_INDEX_W-1:0] cfg_blk_index;
  logic                      blk_start;
  logic                      in_block_beat;
  logic                      enc_blk_start;
  logic                      ev_blk_done;
  logic                      ev_blk_abort;
  logic    [      TAG_W-1:0] ev_abort_tag;
  logic                      ev_discard;
  logic                      ev_overrun;
  logic                      ev_fail;
  logic                      irq;
  pz_cfg_t                   lat_act_cfg;
  logic                      lat_chk_ready;
  logic                      cfg_wait;
  logic                      drained = 1'b0;
  pz_cfg_t                   enc_cfg_blk;
  logic                      enc_blk_done;
  logic                      enc_error;
  logic                      enc_discard;
  logic                      blk_due_valid;
  logic    [     TIME_W-1:0] now;
  logic    [     TIME_W-1:0] blk_due;
  logic    [         NB-1:0] comb_held = '0;
  logic                      comb_rel_valid;
  logic    [         NB-1:0] comb_rel_mask;
  logic                      ev_comb_missed;
  logic                      ev_not_kept;
  logic                      ev_et_term;
  logic                      ev_et_bypass;

  always #HALF clk = ~clk;

  pz_regs #(
      .N_MAX(N_LIMIT),
      .BUILD(BUILD),
      .NB   (NB)
  ) regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .lat_natural  (lat_natural),
      .lat_act_cfg  (lat_act_cfg),
      .lat_chk_cfg  (lat_chk_cfg),
      .lat_chk_ok   (lat_chk_ok),
      .lat_chk_ready(lat_chk_ready),
      .cfg_blk      (cfg_blk),
      .cfg_blk_index(cfg_blk_index),
      .blk_start    (blk_start),
      .in_block_beat(in_block_beat),
      .cfg_wait     (cfg_wait),
      .drained      (drained),
      .enc_cfg_blk  (enc_cfg_blk),
      .enc_blk_start(enc_blk_start),
      .ev_blk_done  (ev_blk_done),
      .ev_blk_abort (ev_blk_abort),
      .ev_abort_tag (ev_abort_tag),
      .ev_discard   (ev_discard),
      .ev_overrun   (ev_overrun),
      .ev_fail      (ev_fail),
      .enc_blk_done (enc_blk_done),
      .enc_error    (enc_error),
      .enc_discard   (enc_discard),
      .comb_held     (comb_held),
      .comb_rel_valid(comb_rel_valid),
      .comb_rel_mask (comb_rel_mask),
      .ev_comb_missed(ev_comb_missed),
      .ev_not_kept   (ev_not_kept),
      .ev_et_term    (ev_et_term),
      .ev_et_bypass  (ev_et_bypass),
      .irq           (irq)
  );

  // The output lead is left at the package's figure, so that L_OUT above
  // checks it.
  pz_lat_ctrl #(
      .BUILD(BUILD),
      .N_MAX(N_LIMIT),
      .P_MAX(P_MAX)
  ) lat (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .act_cfg        (lat_act_cfg),
      .natural_latency(lat_natural),
      .chk_cfg        (lat_chk_cfg),
      .chk_ok         (lat_chk_ok),
      .chk_ready      (lat_chk_ready),
      .blk_cfg        (cfg_blk),
      .blk_start      (blk_start),
      .blk_due_valid  (blk_due_valid),
      .blk_due        (blk_due)
  );

  always @(posedge clk) now <= now + 1'b1;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Checking
  // ===========================================================================

  int checks = 0;
  int errors = 0;

  // side inputs of one cycle
  typedef struct {
    bit blk_start;
    bit in_block_beat;
    bit enc_blk_start;
    bit done;
    bit abort;
    bit discard;
    bit overrun;
    bit fail;
    bit enc_done;
    bit enc_error;
    bit enc_discard;
    bit comb_missed;
    bit not_kept;
    bit et_term;
    bit et_bypass;
    logic [63:0] tag;
  } side_t;

  localparam side_t NO_SIDE = '{default: 0};

  // every release pulse, counted apart from the APB task
  int releases_seen = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (comb_rel_valid === 1'b1) releases_seen++;
      else if (comb_rel_mask !== '0) begin
        checks++;
        errors++;
        $error("release mask without its valid");
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  // The tasks are methods of a class, because Verilator compiles a method
  // once where it copies a module task into every call.
  class register_test;

    task check(input bit ok, input string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("%s", what);
      end
    endtask

    // =========================================================================
    // Expected state
    // =========================================================================

    logic [31:0] shadow_word[logic [11:0]];
    pz_cfg_t pending;
    pz_cfg_t active;
    bit pending_valid;
    bit enc_pending_valid;
    int index;
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    logic [31:0] counter[logic [11:0]];
    logic [63:0] abort_tag;

    function logic [31:0] hi_reset(int set);
      int row;
      row = set < 2 ? set : 2;
      return {10'd0, 6'(HI_GAMMA[row]), 2'd0, 6'(HI_BETA[row]), 3'd0, 5'(HI_ALPHA[row])};
    endfunction

    function code_cfg_t code_field(logic [7:0] code, logic [7:0] short_len);
      return '{t_m1: code[2], code: code_t'(code[1:0]), short_len: short_len};
    endfunction

    // the configuration that the register images describe
    function pz_cfg_t shadow_cfg();
      pz_cfg_t cfg;
      logic [31:0] word;
      word            = shadow_word[CODE];
      cfg.row         = code_field(word[7:0], word[15:8]);
      cfg.col         = code_field(word[23:16], word[31:24]);
      word            = shadow_word[DECODE];
      cfg.patterns    = pat_t'(word[1:0]);
      cfg.rule        = rule_t'(word[4]);
      cfg.comb_rule   = comb_rule_t'(word[5]);
      cfg.iterations  = word[11:8];
      cfg.const_delay = word[16];
      // the link build keeps the package's reset values in its copies
      cfg.et_enable   = LINK ? 1'b0 : word[20];
      cfg.et_min      = LINK ? ITER_W'(1) : word[27:24];
      cfg.total       = shadow_word[TOTAL][19:0];
      for (int set = 0; set < HI_MAX; set++) begin
        word = shadow_word[HI0+12'(4*set)];
        cfg.hi[set] = '{alpha: word[4:0], beta: word[13:8], gamma: word[21:16]};
      end
      word        = shadow_word[ENC_CODE];
      cfg.enc_row = code_field(word[7:0], word[15:8]);
      cfg.enc_col = code_field(word[23:16], word[31:24]);
      return cfg;
    endfunction

    // eBCH(n, k) with n = 32 << (m - 5) and k from the code tables
    function int length(code_cfg_t code_cfg);
      return 32 << int'(code_cfg.code);
    endfunction

    function int info(code_cfg_t code_cfg);
      return CODE_K[{code_cfg.t_m1, code_cfg.code}];
    endfunction

    // L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT
    function int natural(pz_cfg_t cfg);
      int rows;
      int cols;
      int block_time;
      int interleave;
      if (LINK) return L_LINK;
      rows       = (length(cfg.row) - int'(cfg.row.short_len) + 31) / 32;
      cols       = (length(cfg.col) - int'(cfg.col.short_len) + 31) / 32;
      block_time = 32 * rows * cols;
      interleave = block_time == 32 ? 3 : 2;
      return L_FMT + L_COMB + (2 * int'(cfg.iterations) - 1) * interleave * block_time + L_ENG
          + L_TP + L_OUT;
    endfunction

    function int effective(pz_cfg_t cfg);
      return cfg.const_delay ? int'(cfg.total) : natural(cfg);
    endfunction

    function bit code_valid(code_cfg_t code_cfg);
      return length(code_cfg) <= N_LIMIT && int'(code_cfg.short_len) <= info(code_cfg) - 1;
    endfunction

    function bit commit_valid(pz_cfg_t cfg);
      int low;
      low = natural(cfg);
      return code_valid(cfg.row) && code_valid(cfg.col) && cfg.patterns != 2'd3 &&
          (LINK || (int'(cfg.iterations) >= 1 && int'(cfg.iterations) <= ITER_LIMIT)) &&
          (LINK || !cfg.et_enable || (int'(cfg.et_min) >= 1 && int'(cfg.et_min) <= ITER_LIMIT)) &&
          (!cfg.const_delay || (int'(cfg.total) >= low && int'(cfg.total) <= low + P_MAX));
    endfunction

    function bit counter_built(logic [11:0] addr);
      if (addr == ENC_BLOCKS || addr == ENC_DISCARDS) return LINK;
      if (addr == ET_BLOCKS || addr == ET_BYPASSES) return !LINK;
      return 1;
    endfunction

    // fields whose change restarts the terminal latency check
    function logic [63:0] checked_key(pz_cfg_t cfg);
      return 64'({cfg.row, cfg.col, cfg.iterations, cfg.const_delay, cfg.total});
    endfunction

    task model_reset();
      shadow_word.delete();
      shadow_word[CODE]     = 0;
      shadow_word[DECODE]   = DECODE_RESET;
      shadow_word[TOTAL]    = L_LINK;
      shadow_word[ENC_CODE] = 0;
      for (int set = 0; set < HI_MAX; set++) shadow_word[HI0+12'(4*set)] = hi_reset(set);
      active            = shadow_cfg();
      pending           = active;
      pending_valid     = 0;
      enc_pending_valid = 0;
      index             = 0;
      irq_status        = 0;
      irq_enable        = 0;
      abort_tag         = 0;
      foreach (COUNTER_ADDR[i]) counter[COUNTER_ADDR[i]] = 0;
    endtask

    // =========================================================================
    // Side inputs and APB
    // =========================================================================

    side_t access_side = NO_SIDE;
    pz_cfg_t access_cfg;
    int access_index;

    task drive_side(input side_t side);
      blk_start     = side.blk_start;
      in_block_beat = side.in_block_beat;
      enc_blk_start = side.enc_blk_start;
      ev_blk_done   = side.done;
      ev_blk_abort  = side.abort;
      ev_abort_tag  = side.tag;
      ev_discard    = side.discard;
      ev_overrun    = side.overrun;
      ev_fail       = side.fail;
      enc_blk_done  = side.enc_done;
      enc_error     = side.enc_error;
      enc_discard   = side.enc_discard;
      ev_comb_missed = side.comb_missed;
      ev_not_kept    = side.not_kept;
      ev_et_term     = side.et_term;
      ev_et_bypass   = side.et_bypass;
    endtask

    // Runs one transfer. The side inputs of access_side are applied in the
    // cycle in which the transfer completes, where cfg_blk is also sampled.
    // A COMMIT in the terminal build must complete exactly COMMIT_SETTLE
    // cycles after the last change of a checked field, or at once.
    int last_change = -100;
    int last_access;
    int waits;
    logic access_release;
    logic [NB-1:0] access_release_mask;

    task apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strobes, output logic [31:0] rdata, output bit error);
      int setup;
      int expected_waits;
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = addr;
      pwdata  = data;
      pstrb   = write ? strobes : 4'd0;
      pprot   = 3'($urandom());
      drive_side(NO_SIDE);
      setup = cycle;
      expected_waits = 0;
      if (!LINK && write && addr == CTRL && strobes[0] && data[0]) begin
        expected_waits = last_change + COMMIT_SETTLE - (setup + 1);
        if (expected_waits < 0) expected_waits = 0;
      end
      #1;
      check(pready === 1'b0 && pslverr === 1'b0, "pready or pslverr in the setup phase");
      waits = 0;
      forever begin
        @(negedge clk);
        penable = 1'b1;
        #1;
        if (pready === 1'b1) begin
          last_access = cycle;
          break;
        end
        check(pslverr === 1'b0, "pslverr without pready");
        waits++;
        if (waits > 20) break;
      end
      drive_side(access_side);
      #1;
      access_cfg   = cfg_blk;
      access_index = int'(cfg_blk_index);
      access_release = comb_rel_valid;
      access_release_mask = comb_rel_mask;
      check(pready === 1'b1, $sformatf("no pready in the access phase at %h", addr));
      check(waits == expected_waits, $sformatf(
            "%0d wait states at %h, expected %0d", waits, addr, expected_waits));
      rdata = prdata;
      error = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      drive_side(NO_SIDE);
      access_side = NO_SIDE;
      #1;
      check(pready === 1'b0, "pready outside an access");
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strobes = 4'hF, input bit expect_error = 0);
      logic [31:0] rdata;
      bit error;
      apb(1, addr, data, strobes, rdata, error);
      check(error == expect_error, $sformatf(
            "write %h: pslverr %b, expected %b", addr, error, expect_error));
    endtask

    task read(input logic [11:0] addr, input logic [31:0] expected,
                        input bit expect_error = 0);
      logic [31:0] rdata;
      bit error;
      apb(0, addr, 32'($urandom()), 4'hF, rdata, error);
      check(error == expect_error, $sformatf(
            "read %h: pslverr %b, expected %b", addr, error, expect_error));
      check(rdata === expected, $sformatf("read %h: %h, expected %h", addr, rdata, expected));
    endtask

    task idle(input int cycles, input side_t side = NO_SIDE);
      repeat (cycles) begin
        @(negedge clk);
        drive_side(side);
      end
      @(negedge clk);
      drive_side(NO_SIDE);
    endtask

    // =========================================================================
    // Expected reads
    // =========================================================================

    function logic [31:0] status_word();
      return {
        16'd0,
        8'(index),
        4'd0,
        1'(irq_status[IRQ_ENC_ERROR]),
        1'(active.const_delay),
        1'(enc_pending_valid),
        1'(pending_valid)
      };
    endfunction

    task read_shadow();
      read(CODE, shadow_word[CODE]);
      read(DECODE, shadow_word[DECODE]);
      read(TOTAL, shadow_word[TOTAL]);
      if (LINK) read(ENC_CODE, shadow_word[ENC_CODE]);
      for (int set = 0; set < HI_MAX; set++) read(HI0 + 12'(4 * set), shadow_word[HI0+12'(4*set)]);
    endtask

    task read_all();
      logic [31:0] rdata;
      bit error;
      apb(0, ID, 0, 0, rdata, error);
      check(!error && rdata == {16'(BUILD), VERSION[15:0]}, $sformatf(
            "ID %h, expected build %0d version %0d", rdata, BUILD, VERSION));
      read(CTRL, 0);
      read(STATUS, status_word());
      read(IRQ_STATUS, irq_status);
      read(IRQ_ENABLE, irq_enable);
      read_shadow();
      read(BLOCKS, counter[BLOCKS]);
      read(ABORTS, counter[ABORTS]);
      read(OVERRUNS, counter[OVERRUNS]);
      read(DISCARDS, counter[DISCARDS]);
      read(FAILS, counter[FAILS]);
      read(COMB_HELD, 32'(comb_held));
      read(COMB_RELEASE, 0);
      read(COMB_MISSES, counter[COMB_MISSES]);
      read(NOT_KEPT, counter[NOT_KEPT]);
      if (LINK) begin
        read(ENC_BLOCKS, counter[ENC_BLOCKS]);
        read(ENC_DISCARDS, counter[ENC_DISCARDS]);
        read(ET_BLOCKS, 0, 1);
        read(ET_BYPASSES, 0, 1);
      end else begin
        read(ENC_CODE, 0, 1);
        read(ENC_BLOCKS, 0, 1);
        read(ENC_DISCARDS, 0, 1);
        read(ET_BLOCKS, counter[ET_BLOCKS]);
        read(ET_BYPASSES, counter[ET_BYPASSES]);
      end
      read(ABORT_TAG_LO, abort_tag[31:0]);
      read(ABORT_TAG_HI, abort_tag[63:32]);
      read(LATENCY, natural(active));
      read(ACTIVE_TOTAL, effective(active));
    endtask

    // cfg_blk is the pending copy when it may apply, else the active one
    task check_cfg_blk(input bit expect_pending, input string where);
      pz_cfg_t view;
      view = expect_pending ? pending : active;
      view.enc_row = enc_pending_valid ? pending.enc_row : active.enc_row;
      view.enc_col = enc_pending_valid ? pending.enc_col : active.enc_col;
      check(cfg_blk == view, $sformatf("cfg_blk %s: %h, expected %h", where, cfg_blk, view));
      check(enc_cfg_blk.enc_row == view.enc_row && enc_cfg_blk.enc_col == view.enc_col, {
            "enc_cfg_blk ", where});
      check(cfg_wait === (!LINK && pending_valid), {"cfg_wait ", where});
      check(int'(cfg_blk_index) == (expect_pending ? index + 1 : index) % 256, {
            "cfg_blk_index ", where});
    endtask

    // =========================================================================
    // Model actions
    // =========================================================================

    function logic [31:0] strobe_mask(logic [3:0] strobes);
      return {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    endfunction

    task write_shadow(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strobes = 4'hF);
      logic [31:0] mask;
      logic [63:0] key;
      mask = addr == CODE || addr == ENC_CODE ? CODE_MASK : addr == DECODE ? DECODE_MASK :
          addr == TOTAL ? TOTAL_MASK : HI_MASK;
      mask = mask & strobe_mask(strobes);
      key  = checked_key(shadow_cfg());
      write(addr, data, strobes);
      shadow_word[addr] = (shadow_word[addr] & ~mask) | (data & mask);
      if (checked_key(shadow_cfg()) != key) last_change = last_access;
    endtask

    // COMMIT as software sees it, with the model's outcome
    task commit();
      pz_cfg_t cfg;
      bit valid;
      cfg   = shadow_cfg();
      valid = commit_valid(cfg);
      write(CTRL, 32'd1, 4'h1);
      if (valid) begin
        cfg.enc_row   = pending.enc_row;
        cfg.enc_col   = pending.enc_col;
        pending       = cfg;
        pending_valid = 1;
      end else begin
        irq_status[IRQ_CFG_ERROR] = 1;
      end
    endtask

    // codes are indices {t - 1, m - 5}
    task set_code(input int row_code, input int s2, input int col_code, input int s1);
      write_shadow(CODE, {8'(s1), 5'd0, 3'(col_code), 8'(s2), 5'd0, 3'(row_code)});
    endtask

    task set_delay(input bit const_delay, input int total);
      write_shadow(DECODE, (shadow_word[DECODE] & ~32'h0001_0000) | {15'd0, const_delay, 16'd0});
      write_shadow(TOTAL, 32'(total));
    endtask

    // decoder fields of a commit applied at a start-of-block
    task apply_pending(input pz_cfg_t cfg);
      active.row              = cfg.row;
      active.col              = cfg.col;
      active.patterns         = cfg.patterns;
      active.rule             = cfg.rule;
      active.comb_rule        = cfg.comb_rule;
      active.iterations       = cfg.iterations;
      active.et_enable        = cfg.et_enable;
      active.et_min           = cfg.et_min;
      active.const_delay      = cfg.const_delay;
      active.total            = cfg.total;
      active.hi               = cfg.hi;
      pending_valid           = 0;
      irq_status[IRQ_APPLIED] = 1;
      index++;
    endtask

    task model_events(input side_t side);
      counter[BLOCKS] += 32'(side.done);
      counter[ABORTS] += 32'(side.abort);
      counter[DISCARDS] += 32'(side.discard);
      counter[OVERRUNS] += 32'(side.overrun);
      counter[FAILS] += 32'(side.fail);
      counter[COMB_MISSES] += 32'(side.comb_missed);
      counter[NOT_KEPT] += 32'(side.not_kept);
      irq_status[IRQ_COMB_MISSED] |= side.comb_missed;
      irq_status[IRQ_NOT_KEPT] |= side.not_kept;
      if (!LINK) begin
        counter[ET_BLOCKS] += 32'(side.et_term);
        counter[ET_BYPASSES] += 32'(side.et_bypass);
      end
      if (LINK) begin
        counter[ENC_BLOCKS] += 32'(side.enc_done);
        counter[ENC_DISCARDS] += 32'(side.enc_discard);
        irq_status[IRQ_ENC_DONE] |= side.enc_done;
        irq_status[IRQ_ENC_ERROR] |= side.enc_error;
        irq_status[IRQ_ENC_DISCARD] |= side.enc_discard;
      end
      if (side.abort) abort_tag = side.tag;
      irq_status |= {26'd0, 1'b0, side.fail, side.discard, 1'b0, side.overrun, side.abort};
    endtask

    // a start-of-block in its own cycle, checking the configuration offered
    logic [TIME_W-1:0] start_time;
    logic [TIME_W-1:0] start_due;

    task start_block(input bit expect_apply);
      side_t side;
      side = NO_SIDE;
      side.blk_start = 1;
      side.in_block_beat = 1;
      @(negedge clk);
      drive_side(side);
      #1;
      check_cfg_blk(expect_apply, "at a start-of-block");
      start_time = now;
      start_due  = now + TIME_W'(effective(expect_apply ? pending : active));
      if (LINK) begin
        check(blk_due_valid === 1'b1 && blk_due == start_due, $sformatf(
              "due %0d at now %0d, expected %0d", blk_due, now, start_due));
      end
      if (expect_apply) apply_pending(pending);
      @(negedge clk);
      drive_side(NO_SIDE);
      if (!LINK) begin
        for (int delay = 1; delay <= DUE_DELAY; delay++) begin
          #1;
          check(blk_due_valid === (delay == DUE_DELAY), $sformatf(
                "blk_due_valid %b %0d cycles after the start", blk_due_valid, delay));
          if (delay == DUE_DELAY) begin
            check(blk_due == start_due, $sformatf(
                  "due %0d for a start at %0d, expected %0d", blk_due, start_time, start_due));
          end
          @(negedge clk);
        end
      end
    endtask

    // =========================================================================
    // Encoder registers (link build)
    // =========================================================================

    task enc_commit();
      pz_cfg_t cfg;
      cfg = shadow_cfg();
      write(CTRL, 32'd2, 4'h1);
      if (code_valid(cfg.enc_row) && code_valid(cfg.enc_col)) begin
        pending.enc_row   = cfg.enc_row;
        pending.enc_col   = cfg.enc_col;
        enc_pending_valid = 1;
      end else begin
        irq_status[IRQ_CFG_ERROR] = 1;
      end
    endtask

    task enc_start();
      idle(1, '{enc_blk_start: 1, default: 0});
      if (enc_pending_valid) begin
        active.enc_row = pending.enc_row;
        active.enc_col = pending.enc_col;
      end
      enc_pending_valid = 0;
    endtask

    task run_encoder();
      pz_cfg_t older;

      // counter reads in the cycle of an increment return the old value
      access_side.enc_done = 1;
      read(ENC_BLOCKS, counter[ENC_BLOCKS]);
      model_events('{enc_done: 1, default: 0});
      read(ENC_BLOCKS, counter[ENC_BLOCKS]);
      access_side.enc_discard = 1;
      read(ENC_DISCARDS, counter[ENC_DISCARDS]);
      model_events('{enc_discard: 1, default: 0});
      read(ENC_DISCARDS, counter[ENC_DISCARDS]);

      // the encoder error is sticky in IRQ_STATUS and seen in STATUS
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      idle(1, '{enc_error: 1, default: 0});
      model_events('{enc_error: 1, default: 0});
      read(STATUS, status_word());
      idle(20);
      read(STATUS, status_word());
      write(IRQ_STATUS, 32'h80, 4'h2);
      read(STATUS, status_word());
      access_side.enc_error = 1;
      write(IRQ_STATUS, 32'h80, 4'h1);
      model_events('{enc_error: 1, default: 0});
      read(STATUS, status_word());
      write(IRQ_STATUS, 32'h80, 4'h1);
      irq_status[IRQ_ENC_ERROR] = 0;
      read(STATUS, status_word());

      // bit 8 follows the strobe of its own byte
      idle(1, '{enc_discard: 1, default: 0});
      model_events('{enc_discard: 1, default: 0});
      write(IRQ_STATUS, 32'h100, 4'h1);
      read(IRQ_STATUS, irq_status);
      write(IRQ_STATUS, 32'h100, 4'h2);
      irq_status[IRQ_ENC_DISCARD] = 0;
      read(IRQ_STATUS, irq_status);

      // each encoder cause raises irq through its own enable
      for (int bit_index = IRQ_ENC_DONE; bit_index <= IRQ_ENC_DISCARD; bit_index++) begin
        side_t side;
        side = NO_SIDE;
        side.enc_done = bit_index == IRQ_ENC_DONE;
        side.enc_error = bit_index == IRQ_ENC_ERROR;
        side.enc_discard = bit_index == IRQ_ENC_DISCARD;
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        write(IRQ_ENABLE, 32'(1) << bit_index);
        irq_enable = 32'(1) << bit_index;
        idle(1, side);
        model_events(side);
        #1;
        check(irq === 1'b1, $sformatf("irq not raised by encoder cause %0d", bit_index));
        read(IRQ_STATUS, irq_status);
        write(IRQ_STATUS, 32'(1) << bit_index);
        irq_status = 0;
        #1;
        check(irq === 1'b0, $sformatf("irq high after clearing encoder cause %0d", bit_index));
      end
      write(IRQ_ENABLE, 0);
      irq_enable = 0;

      // a second ENC_COMMIT replaces the first, and a racing encoder start
      // takes the older one
      write_shadow(ENC_CODE, {8'd3, 6'd0, 2'd1, 8'd7, 6'd0, 2'd2});
      enc_commit();
      older = pending;
      check_cfg_blk(0, "first encoder commit");
      write_shadow(ENC_CODE, {8'd119, 6'd0, 2'd2, 8'd0, 6'd0, 2'd0});
      access_side.enc_blk_start = 1;
      enc_commit();
      check(access_cfg.enc_row == older.enc_row && access_cfg.enc_col == older.enc_col,
            "racing encoder start did not take the older encoder commit");
      active.enc_row = older.enc_row;
      active.enc_col = older.enc_col;
      check_cfg_blk(0, "newer encoder commit pending after the race");
      read(STATUS, status_word());
      enc_start();
      check_cfg_blk(0, "newer encoder commit applied");
      read(STATUS, status_word());

      // shortening k-1 is the limit of the encoder check, and (256,247) is refused
      write_shadow(ENC_CODE, {8'd57, 6'd0, 2'd1, 8'd56, 6'd0, 2'd1});
      enc_commit();
      read(IRQ_STATUS, irq_status);
      write_shadow(ENC_CODE, {8'd56, 6'd0, 2'd1, 8'd0, 6'd0, 2'd3});
      enc_commit();
      read(IRQ_STATUS, irq_status);
      write_shadow(ENC_CODE, {8'd119, 6'd0, 2'd2, 8'd25, 6'd0, 2'd0});
      enc_commit();
      check_cfg_blk(0, "encoder commit at the shortening limit");
      enc_start();

      // COMMIT and ENC_COMMIT in one write act independently
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      set_code(2, 17, 1, 3);
      set_delay(1, L_LINK + P_MAX);
      write_shadow(ENC_CODE, {8'd1, 6'd0, 2'd0, 8'd2, 6'd0, 2'd0});
      begin
        pz_cfg_t cfg;
        cfg = shadow_cfg();
        write(CTRL, 32'd3, 4'h1);
        cfg.enc_row = cfg.enc_row;
        pending = cfg;
        pending_valid = 1;
        enc_pending_valid = 1;
      end
      read(STATUS, status_word());
      check_cfg_blk(1, "COMMIT and ENC_COMMIT together");
      start_block(1);
      check_cfg_blk(0, "decoder applied, encoder still pending");
      enc_start();
      check_cfg_blk(0, "encoder applied");

      // a refused COMMIT beside a valid ENC_COMMIT
      set_code(3, 0, 0, 0);
      write_shadow(ENC_CODE, {8'd0, 6'd0, 2'd1, 8'd0, 6'd0, 2'd1});
      begin
        pz_cfg_t cfg;
        cfg = shadow_cfg();
        write(CTRL, 32'd3, 4'h1);
        pending.enc_row = cfg.enc_row;
        pending.enc_col = cfg.enc_col;
        enc_pending_valid = 1;
        irq_status[IRQ_CFG_ERROR] = 1;
      end
      read(IRQ_STATUS, irq_status);
      read(STATUS, status_word());
      check_cfg_blk(0, "refused COMMIT beside a valid ENC_COMMIT");
      enc_start();
      set_code(0, 0, 0, 0);
      read_all();
    endtask

    // =========================================================================
    // Terminal build
    // =========================================================================

    task set_iterations(input int iterations);
      write_shadow(DECODE, (shadow_word[DECODE] & ~32'h0000_0F00) | 32'(iterations << 8));
    endtask

    // a commit that must be valid, applied at the next drained start
    task term_apply();
      check(commit_valid(shadow_cfg()), "scenario commit is not valid");
      commit();
      drained = 1'b1;
      start_block(1);
      drained = 1'b0;
    endtask

    // =========================================================================
    // Early termination fields and counters
    // =========================================================================

    task set_et(input bit enable, input int minimum);
      write_shadow(DECODE, (shadow_word[DECODE] & ~32'h0F10_0000) | {4'd0, 4'(minimum), 3'd0,
                                                                      enable, 20'd0});
    endtask

    // ET_MIN is checked only with termination on, and the fields are
    // applied after drain like the other decoder fields
    task et_fields();
      foreach (COUNTER_ADDR[i]) begin
        if (COUNTER_ADDR[i] == ET_BLOCKS || COUNTER_ADDR[i] == ET_BYPASSES) begin
          read(COUNTER_ADDR[i], counter[COUNTER_ADDR[i]]);
        end
      end
      for (int i = 0; i < 3; i++) begin
        int bad;
        bad = i == 0 ? 0 : i == 1 ? 9 : 15;
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        set_et(1, bad);
        check(!commit_valid(shadow_cfg()), "model accepts a bad ET_MIN");
        commit();
        read(IRQ_STATUS, 32'h04);
        read(STATUS, status_word());
        check_cfg_blk(0, $sformatf("refused ET_MIN %0d", bad));
      end
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      set_et(0, 0);
      term_apply();
      set_et(0, 12);
      term_apply();
      read(IRQ_STATUS, irq_status);
      check(irq_status[IRQ_CFG_ERROR] == 0, "ET_MIN refused with termination off");

      // both ends of ET_MIN, each offered only once drained
      for (int minimum = 1; minimum <= ITER_LIMIT; minimum += ITER_LIMIT - 1) begin
        set_et(1, minimum);
        commit();
        read(STATUS, status_word());
        check_cfg_blk(0, "early termination commit before drain");
        idle(5);
        check_cfg_blk(0, "early termination commit still before drain");
        drained = 1'b1;
        #1;
        check_cfg_blk(1, "early termination commit once drained");
        start_block(1);
        drained = 1'b0;
        check(active.et_enable && int'(active.et_min) == minimum, "early termination not applied");
        check_cfg_blk(0, "early termination applied");
      end

      // a refused commit keeps the pending one
      set_et(1, 3);
      commit();
      set_et(1, 0);
      commit();
      drained = 1'b1;
      #1;
      check_cfg_blk(1, "pending kept over a refused ET_MIN");
      start_block(1);
      drained = 1'b0;

      // the fields follow the strobes of bytes 2 and 3
      write_shadow(DECODE, 32'h0000_0000, 4'h4);
      read(DECODE, shadow_word[DECODE]);
      write_shadow(DECODE, 32'hF5FF_FFFF, 4'h8);
      read(DECODE, shadow_word[DECODE]);
      write_shadow(DECODE, 32'h0010_0000, 4'h4);
      read(DECODE, shadow_word[DECODE]);
      term_apply();
      check(active.et_enable && int'(active.et_min) == 5, "strobed fields not applied");

      // the counters count only their own event and raise no interrupt
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      write(IRQ_ENABLE, IRQ_MASK);
      irq_enable = IRQ_MASK;
      repeat (20) begin
        side_t side;
        side           = NO_SIDE;
        side.et_term   = 1'($urandom());
        side.et_bypass = 1'($urandom());
        idle(1, side);
        model_events(side);
      end
      idle(1, '{et_term: 1, default: 0});
      model_events('{et_term: 1, default: 0});
      idle(1, '{et_bypass: 1, default: 0});
      model_events('{et_bypass: 1, default: 0});
      #1;
      check(irq === 1'b0, "irq raised by an early termination event");
      write(IRQ_ENABLE, 0);
      irq_enable = 0;
      read(ET_BLOCKS, counter[ET_BLOCKS]);
      read(ET_BYPASSES, counter[ET_BYPASSES]);
      set_et(0, 1);
      term_apply();
      read_all();
    endtask

    // the link build reads the fields as zero, ignores writes and has no
    // early termination counters
    task et_absent();
      write_shadow(DECODE, shadow_word[DECODE] | 32'h0F10_0000);
      read(DECODE, shadow_word[DECODE]);
      commit();
      read(STATUS, status_word());
      check_cfg_blk(1, "commit with the early termination bits written");
      start_block(1);
      write(ET_BLOCKS, 32'hFFFF_FFFF, 4'hF, 1);
      write(ET_BYPASSES, 32'hFFFF_FFFF, 4'hF, 1);
      idle(3, '{et_term: 1, et_bypass: 1, default: 0});
      read(ET_BLOCKS, 0, 1);
      read(ET_BYPASSES, 0, 1);
      read(IRQ_STATUS, irq_status);
      read_all();
    endtask

    // Totals just outside the range of the shadow's natural latency are
    // refused, both ends are applied, then constant delay is turned off.
    task total_range();
      int low;
      low = natural(shadow_cfg());
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      set_delay(1, low - 1);
      commit();
      set_delay(1, low + P_MAX + 1);
      commit();
      read(IRQ_STATUS, 32'h04);
      check_cfg_blk(0, "total outside the range");
      set_delay(1, low);
      term_apply();
      read(ACTIVE_TOTAL, low);
      set_delay(1, low + P_MAX);
      term_apply();
      set_delay(0, low);
      term_apply();
      read(LATENCY, low);
      read(ACTIVE_TOTAL, low);
    endtask

    // ACTIVE_TOTAL around a start that applies a commit
    task set_switch_cfg(input int row_code, input int iterations, input bit const_delay,
                        input int above);
      set_code(row_code, 0, 0, 0);
      set_iterations(iterations);
      set_delay(const_delay, natural(shadow_cfg()) + above);
    endtask

    // A read whose setup cycle falls within 5 cycles of the start gives the
    // total before the commit, and from the sixth cycle on the one after it.
    // Turning constant delay off sets a TOTAL field unlike either total, so
    // that a read of a stale field shows.
    task active_total_switch();
      int old_total;
      int new_total;
      int seen;
      logic [31:0] rdata;
      bit error;
      for (int scenario = 0; scenario < 3; scenario++) begin
        for (int offset = 1; offset <= 12; offset += offset < 8 ? 1 : 4) begin
          case (scenario)
            0: set_switch_cfg(0, 1, 1, 1000);
            1: set_switch_cfg(4, 2, 0, 500);
            default: set_switch_cfg(0, 1, 1, 1000);
          endcase
          term_apply();
          old_total = effective(active);

          case (scenario)
            0: set_switch_cfg(4, 2, 0, 500);
            1: set_switch_cfg(0, 1, 1, 1000);
            default: set_switch_cfg(4, 2, 1, 3000);
          endcase
          commit();
          new_total = effective(pending);

          // start in cycle S, then a read set up in cycle S + offset
          drained   = 1'b1;
          @(negedge clk);
          drive_side('{blk_start: 1, in_block_beat: 1, default: 0});
          #1;
          check_cfg_blk(1, "start before an ACTIVE_TOTAL read");
          apply_pending(pending);
          repeat (offset - 1) begin
            @(negedge clk);
            drive_side(NO_SIDE);
          end
          apb(0, ACTIVE_TOTAL, 0, 0, rdata, error);
          drained = 1'b0;
          seen = int'(rdata);
          check(!error && seen == (offset <= 5 ? old_total : new_total), $sformatf(
                "ACTIVE_TOTAL %0d at S+%0d, totals %0d, %0d", seen, offset, old_total, new_total));
          idle(DUE_DELAY);
        end
      end
      read(LATENCY, natural(active));
      read(ACTIVE_TOTAL, effective(active));

      // A reset in constant delay must clear the whole delay line, so
      // ACTIVE_TOTAL is read back to back from the first cycle after it, on
      // even and on odd cycles.
      for (int phase = 0; phase < 2; phase++) begin
        set_switch_cfg(0, 1, 1, 1000);
        term_apply();
        idle(8);
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        last_change = cycle - 1;
        model_reset();
        if (phase == 1) idle(1);
        repeat (5) read(ACTIVE_TOTAL, effective(active));
      end
    endtask

    task run_terminal();
      int low;
      side_t side;

      set_code(0, 0, 0, 0);
      write_shadow(DECODE, 32'h0000_0402);
      set_delay(0, L_LINK);

      // no encoder registers, bits or counters
      write(ENC_CODE, 32'h0101_0101, 4'hF, 1);
      write(ENC_BLOCKS, 0, 4'hF, 1);
      write(ENC_DISCARDS, 0, 4'hF, 1);
      write(CTRL, 32'd2, 4'h1);
      read(STATUS, status_word());
      side = '{enc_blk_start: 1, enc_done: 1, enc_error: 1, enc_discard: 1, default: 0};
      idle(3, side);
      read(IRQ_STATUS, irq_status);
      read(STATUS, status_word());
      write(IRQ_ENABLE, 32'hFFFF_FFFF);
      read(IRQ_ENABLE, IRQ_MASK);
      write(IRQ_ENABLE, 0);
      check_cfg_blk(0, "encoder events in the terminal build");

      // the iteration field is checked at COMMIT
      for (int i = 0; i < 3; i++) begin
        int bad;
        bad = i == 0 ? 0 : i == 1 ? 9 : 15;
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        set_iterations(bad);
        commit();
        read(IRQ_STATUS, 32'h04);
        check_cfg_blk(0, "refused iteration count");
      end
      set_iterations(1);
      term_apply();
      read(LATENCY, natural(active));

      // the combining rule is not a checked field, and applies after drain
      write_shadow(DECODE, shadow_word[DECODE] | 32'h0000_0020);
      term_apply();
      check(active.comb_rule == COMB_MEAN, "combining rule not applied");
      write_shadow(DECODE, shadow_word[DECODE] & ~32'h0000_0020);
      term_apply();
      set_iterations(8);
      term_apply();
      read(ACTIVE_TOTAL, effective(active));

      // a valid commit waits for drain, and is offered only while drained
      set_code(3, 0, 3, 0);
      commit();
      read(STATUS, status_word());
      check_cfg_blk(0, "pending commit before drain");
      idle(30);
      check_cfg_blk(0, "pending commit still before drain");
      @(negedge clk);
      drained = 1'b1;
      #1;
      check_cfg_blk(1, "pending commit once drained");
      @(negedge clk);
      drained = 1'b0;
      #1;
      check_cfg_blk(0, "pending commit after drained fell");
      drained = 1'b1;
      start_block(1);
      drained = 1'b0;
      check_cfg_blk(0, "after the drained start");
      read(STATUS, status_word());
      read(LATENCY, natural(active));

      // a start without a pending commit needs no drain
      start_block(0);

      // a COMMIT in the cycle of a start does not reach that block
      set_code(1, 5, 2, 9);
      access_side.blk_start = 1;
      commit();
      check(access_cfg.row == active.row && access_cfg.col == active.col && access_index == index,
            "COMMIT reached the block starting in its cycle");
      check_cfg_blk(0, "COMMIT raced a start");
      read(STATUS, status_word());
      idle(DUE_DELAY);
      drained = 1'b1;
      start_block(1);
      drained = 1'b0;

      // with an older commit pending and drained, a racing start takes the
      // older one and the newer one waits for the next drain
      set_code(2, 30, 0, 1);
      commit();
      begin
        pz_cfg_t older;
        older = pending;
        set_code(0, 3, 3, 40);
        set_iterations(3);
        drained = 1'b1;
        idle(10);
        access_side.blk_start = 1;
        commit();
        check(access_cfg.row == older.row && access_cfg.col == older.col && access_index == index + 1,
              "racing start did not take the older commit");
        apply_pending(older);
        pending_valid = 1;
        drained = 1'b0;
        #1;
      end
      check_cfg_blk(0, "newer commit waits for the next drain");
      read(STATUS, status_word());
      idle(DUE_DELAY);
      drained = 1'b1;
      start_block(1);
      drained = 1'b0;

      // wait states: a COMMIT right after a changed field, after an unchanged
      // write, and after a half-iteration write
      set_code(1, 0, 1, 0);
      term_apply();
      set_code(1, 0, 1, 0);
      idle(COMMIT_SETTLE);
      write_shadow(HI0 + 12'h3C, 32'h0001_0203);
      write_shadow(CODE, shadow_word[CODE]);
      term_apply();
      write_shadow(TOTAL, shadow_word[TOTAL] ^ 32'h1);
      idle(3);
      term_apply();

      // the total range follows the shadow's natural latency
      for (int i = 0; i < 4; i++) begin
        case (i)
          0: begin
            set_code(3, 0, 3, 0);
            set_iterations(8);
          end
          1: begin
            set_code(0, 0, 0, 0);
            set_iterations(1);
          end
          2: begin
            set_code(3, 224, 1, 32);
            set_iterations(5);
          end
          default: begin
            set_code(3, 223, 2, 96);
            set_iterations(2);
          end
        endcase
        total_range();
      end
      active_total_switch();

      // natural latency and due cycle over random configurations
      repeat (40) begin
        int row_code;
        int col_code;
        row_code = $urandom_range(0, 7);
        col_code = $urandom_range(0, 7);
        set_code(row_code, $urandom_range(0, CODE_K[row_code] - 1), col_code, $urandom_range(
                 0, CODE_K[col_code] - 1));
        set_iterations($urandom_range(1, 8));
        low = natural(shadow_cfg());
        set_delay(1'($urandom_range(0, 1)), low + int'($urandom_range(0, P_MAX)));
        if ($urandom_range(0, 1) == 1) idle($urandom_range(0, 9));
        term_apply();
        read(LATENCY, natural(active));
        start_block(0);
      end

      // reset alone, then a COMMIT as the first access
      @(negedge clk);
      rst_n = 1'b0;
      #1;
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0 && cfg_wait === 1'b0,
            "outputs in reset");
      @(negedge clk);
      rst_n = 1'b1;
      last_change = cycle - 1;
      model_reset();
      commit();
      check(waits == 5, $sformatf("first COMMIT after reset took %0d wait states", waits));
      drained = 1'b1;
      start_block(1);
      drained = 1'b0;
      read_all();

      // reset, then the latency registers as the first accesses
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      last_change = cycle - 1;
      model_reset();
      read(LATENCY, natural(active));
      read(ACTIVE_TOTAL, effective(active));
    endtask

    // =========================================================================
    // Soft combining
    // =========================================================================

    task release_buffers(input logic [31:0] data, input logic [3:0] strobes);
      logic [NB-1:0] expected;
      int pulses_before;
      expected = NB'(data & strobe_mask(strobes));
      pulses_before   = releases_seen;
      write(COMB_RELEASE, data, strobes);
      check(access_release === 1'b1 && access_release_mask === expected, $sformatf(
            "COMB_RELEASE %h strobes %b gave valid %b mask %b, expected mask %b", data, strobes,
            access_release, access_release_mask, expected));
      check(releases_seen == pulses_before + 1, "COMB_RELEASE write did not give exactly one pulse");
    endtask

    task run_combining();
      int pulses_before;

      // held buffers, with the bits above NB zero
      for (int i = 0; i < 20; i++) begin
        @(negedge clk);
        comb_held = i == 0 ? '1 : NB'($urandom());
        read(COMB_HELD, 32'(comb_held));
      end
      comb_held = '0;

      // release masks follow the data and the strobe of byte 0
      release_buffers(32'hFFFF_FFFF, 4'hF);
      release_buffers(32'hFFFF_FFFF, 4'hE);
      release_buffers(32'h0000_0000, 4'hF);
      repeat (30) release_buffers($urandom(), 4'($urandom()));

      // no pulse from other registers or from a read
      pulses_before = releases_seen;
      read(COMB_RELEASE, 0);
      write(COMB_HELD, 32'hFFFF_FFFF);
      write(COMB_MISSES, 32'hFFFF_FFFF);
      counter[COMB_MISSES] = 0;
      write(COUNTER_ADDR[0], 32'hFFFF_FFFF);
      counter[COUNTER_ADDR[0]] = 0;
      idle(5);
      check(releases_seen == pulses_before, "release pulse without a COMB_RELEASE write");

      // a release written while the unit reports a buffer held
      @(negedge clk);
      comb_held = NB'(1);
      release_buffers(32'h1, 4'h1);
      comb_held = '0;

      // events of both combining bits, cleared through the strobe of byte 1 only
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      write(IRQ_ENABLE, 32'h0000_0200);
      irq_enable = 32'h0000_0200;
      idle(1, '{not_kept: 1, default: 0});
      model_events('{not_kept: 1, default: 0});
      #1;
      check(irq === 1'b0, "irq raised by a disabled not-kept event");
      idle(1, '{comb_missed: 1, default: 0});
      model_events('{comb_missed: 1, default: 0});
      #1;
      check(irq === 1'b1, "irq not raised by an enabled combining miss");
      read(IRQ_STATUS, irq_status);
      write(IRQ_STATUS, 32'h0000_0600, 4'h1);
      read(IRQ_STATUS, irq_status);
      write(IRQ_STATUS, 32'h0000_0200, 4'h2);
      irq_status[IRQ_COMB_MISSED] = 0;
      read(IRQ_STATUS, irq_status);
      #1;
      check(irq === 1'b0, "irq still high after its bit was cleared");
      write(IRQ_ENABLE, 32'h0000_0400, 4'h2);
      irq_enable = 32'h0000_0400;
      #1;
      check(irq === 1'b1, "irq not raised when the not-kept enable was set");
      access_side.not_kept = 1;
      write(IRQ_STATUS, 32'h0000_0400, 4'h2);
      model_events('{not_kept: 1, default: 0});
      read(IRQ_STATUS, irq_status);
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      write(IRQ_ENABLE, 0);
      irq_enable = 0;
      read_all();
    endtask

    // =========================================================================
    // Code table
    // =========================================================================

    // Every code index in each field of CODE, at the shortening limit of its own
    // t and one above it. A code is held when n <= N_MAX, whatever its t.
    task code_table();
      write_shadow(DECODE, 32'h0000_0402);
      set_delay(0, L_LINK);
      for (int code_index = 0; code_index < 8; code_index++) begin
        for (int field = 0; field < 2; field++) begin
          for (int over = 0; over < 2; over++) begin
            int shortening;
            bit held;
            string code_name;
            shortening = CODE_K[code_index] - 1 + over;
            held = (32 << (code_index % 4)) <= N_LIMIT && over == 0;
            code_name = $sformatf("code %0d, s = %0d", code_index, shortening);
            write(IRQ_STATUS, IRQ_MASK);
            irq_status = 0;
            if (field == 0) set_code(code_index, shortening, 0, 0);
            else set_code(0, 0, code_index, shortening);
            check(commit_valid(shadow_cfg()) == held, {
                  "model and code table disagree on ", code_name});
            commit();
            read(IRQ_STATUS, held ? 32'h0 : 32'h4);
            read(STATUS, status_word());
            if (held) begin
              drained = 1'b1;
              #1;
              check_cfg_blk(1, {"after a commit of ", code_name});
              start_block(1);
              drained = 1'b0;
              check((field == 0 ? active.row : active.col) == code_field(
                    8'(code_index), 8'(shortening)), {code_name, " not active after its commit"});
              read(LATENCY, natural(active));
              read(ACTIVE_TOTAL, effective(active));
            end else begin
              check_cfg_blk(0, {"after a refused ", code_name});
            end
          end
        end
      end

      // a t = 1 row with a t = 2 column, and s2 = k of the t = 2 code refused
      // although the t = 1 code of the same length would hold it
      if (N_LIMIT >= 64) begin
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        set_code(1, 56, 5, 50);
        commit();
        read(IRQ_STATUS, 32'h0);
        drained = 1'b1;
        start_block(1);
        drained = 1'b0;
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        set_code(5, 51, 1, 56);
        commit();
        read(IRQ_STATUS, 32'h4);
        check_cfg_blk(0, "after s2 = k of (64,51)");
      end
      set_code(0, 0, 0, 0);
      read_all();
    endtask

    // ENC_COMMIT over the same table (link build)
    task enc_code_table();
      for (int code_index = 0; code_index < 8; code_index++) begin
        for (int field = 0; field < 2; field++) begin
          for (int over = 0; over < 2; over++) begin
            logic [15:0] half;
            int shortening;
            bit held;
            string code_name;
            shortening = CODE_K[code_index] - 1 + over;
            held = (32 << (code_index % 4)) <= N_LIMIT && over == 0;
            code_name = $sformatf("code %0d, s = %0d", code_index, shortening);
            half = {8'(shortening), 5'd0, 3'(code_index)};
            write(IRQ_STATUS, IRQ_MASK);
            irq_status = 0;
            write_shadow(ENC_CODE, field == 0 ? {16'd0, half} : {half, 16'd0});
            enc_commit();
            read(IRQ_STATUS, held ? 32'h0 : 32'h4);
            read(STATUS, status_word());
            check_cfg_blk(0, {"after an encoder commit of ", code_name});
            if (held) begin
              code_cfg_t probe;
              code_cfg_t other;
              probe = code_field(8'(code_index), 8'(shortening));
              other = code_field(0, 0);
              check(
                  enc_pending_valid && enc_cfg_blk.enc_row == (field == 0 ? probe : other)
                    && enc_cfg_blk.enc_col == (field == 0 ? other : probe),
                  {"encoder ", code_name, " not offered"});
              enc_start();
              check_cfg_blk(0, $sformatf("after encoder code %0d applied", code_index));
            end
          end
        end
      end
      write_shadow(ENC_CODE, 0);
      enc_commit();
      enc_start();
      read_all();
    endtask

    // =========================================================================
    // Reset
    // =========================================================================

    task reset_mid_access();
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = CODE;
      @(negedge clk);
      penable = 1'b1;
      #1;
      check(pready === 1'b1, "pready before reset");
      #1 rst_n = 1'b0;
      #1;
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0, "APB outputs high in reset");
      repeat (2) begin
        @(negedge clk);
        psel    = 1'b1;
        penable = 1'b0;
        #1;
        check(pready === 1'b0, "pready in reset");
        @(negedge clk);
        penable = 1'b1;
        #1;
        check(pready === 1'b0 && pslverr === 1'b0, "pready in reset");
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      rst_n   = 1'b1;
      last_change = cycle - 1;
      model_reset();
    endtask

    // =========================================================================
    // Reduced link size
    // =========================================================================

    // Codes up to N_MAX are accepted and longer ones refused, in both commits,
    // and the total range and the latency reads follow the size's own L_LINK.
    task reduced_size();
      int top;
      int k_top;
      top   = $clog2(N_MAX / 32);
      k_top = (32 << top) - 6 - top;

      // refused commits
      for (int i = 0; i < 4; i++) begin
        write(IRQ_STATUS, IRQ_MASK);
        irq_status = 0;
        case (i)
          0: set_code(top + 1, 0, 0, 0);
          1: set_code(0, 0, top + 1, 0);
          2: set_delay(1, L_LINK - 1);
          default: set_delay(1, L_LINK + P_MAX + 1);
        endcase
        commit();
        read(IRQ_STATUS, 32'h04);
        read(STATUS, status_word());
        check_cfg_blk(0, "after a refused commit");
        set_code(0, 0, 0, 0);
        set_delay(0, L_LINK);
      end

      // the largest code and both ends of the total range
      set_code(top, k_top - 1, top, k_top - 1);
      set_delay(1, L_LINK);
      commit();
      read(STATUS, status_word());
      check_cfg_blk(1, "after a commit at the limits");
      start_block(1);
      read(LATENCY, L_LINK);
      read(ACTIVE_TOTAL, L_LINK);
      set_delay(1, L_LINK + P_MAX);
      commit();
      start_block(1);
      read(ACTIVE_TOTAL, L_LINK + P_MAX);

      // back to the natural latency after an idle gap as long as the drop
      set_delay(0, L_LINK);
      commit();
      idle(P_MAX);
      start_block(1);
      read(ACTIVE_TOTAL, L_LINK);

      // encoder codes
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      write_shadow(ENC_CODE, {8'd0, 6'd0, 2'(top + 1), 8'd0, 6'd0, 2'd0});
      enc_commit();
      read(IRQ_STATUS, irq_status);
      write_shadow(ENC_CODE, {8'(k_top - 1), 6'd0, 2'(top), 8'(k_top - 1), 6'd0, 2'(top)});
      enc_commit();
      check_cfg_blk(0, "encoder commit of the largest code");
      enc_start();
      read_all();
      idle(2);
    endtask

    // A terminal block of smaller N_MAX takes every latency term from its own
    // size. Codes up to N_MAX of either t are drawn, with 1 to 8 iterations.
    task reduced_terminal();
      int top;
      int low;
      top = $clog2(N_MAX / 32);

      // the largest and smallest grids, and grids of 2 and 4 beats
      for (int i = 0; i < 4; i++) begin
        case (i)
          0: begin
            set_code(top, 0, top, 0);
            set_iterations(8);
          end
          1: begin
            set_code(0, 0, 0, 0);
            set_iterations(1);
          end
          2: begin
            set_code(top + 4, 31, top, 32);
            set_iterations(5);
          end
          default: begin
            set_code(top, 0, top + 4, 0);
            set_iterations(2);
          end
        endcase
        total_range();
      end
      active_total_switch();

      // natural latency and due cycle over random configurations
      repeat (40) begin
        int row_code;
        int col_code;
        row_code = $urandom_range(0, top) + 4 * $urandom_range(0, 1);
        col_code = $urandom_range(0, top) + 4 * $urandom_range(0, 1);
        set_code(row_code, $urandom_range(0, CODE_K[row_code] - 1), col_code, $urandom_range(
                 0, CODE_K[col_code] - 1));
        set_iterations($urandom_range(1, 8));
        low = natural(shadow_cfg());
        set_delay(1'($urandom_range(0, 1)), low + int'($urandom_range(0, P_MAX)));
        if ($urandom_range(0, 1) == 1) idle($urandom_range(0, 9));
        term_apply();
        read(LATENCY, natural(active));
        start_block(0);
      end
      read_all();
      idle(2);
    endtask

    task finish_run();
      if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", NAME, checks);
      else $display("FAIL %s errors=%0d checks=%0d", NAME, errors, checks);
      $finish;
    endtask

    // =========================================================================
    // Scenarios
    // =========================================================================

    task hold_reset();
      rst_n   = 1'b0;
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = '0;
      pwdata  = '0;
      pstrb   = '0;
      pprot   = '0;
      // The cycle counter is loaded without blocking, as its always block
      // drives it, because Verilator refuses a blocking load from a class.
      now     <= '0;
      drive_side(NO_SIDE);
    endtask

    task run();
      logic [31:0] rdata;
      bit error;
      int drop;

      hold_reset();
      model_reset();
      repeat (3) @(negedge clk);
      #1;
      check(pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0, "outputs in reset");
      @(negedge clk);
      rst_n = 1'b1;
      last_change = cycle - 1;

      // ACTIVE_TOTAL back to back while its terminal delay line drains
      repeat (4) read(ACTIVE_TOTAL, RESET_LATENCY);

      // every reset value, and cfg_blk out of reset
      read_all();
      check_cfg_blk(0, "after reset");

      // the register map's figures, apart from the model's latency formula
      check(natural(active) == RESET_LATENCY, $sformatf(
            "model latency %0d out of reset, the register map gives %0d", natural(active),
            RESET_LATENCY));
      read(LATENCY, RESET_LATENCY);
      read(ACTIVE_TOTAL, RESET_LATENCY);
      read(TOTAL, RESET_TOTAL);
      read(DECODE, DECODE_RESET);
      check(cfg_blk.et_enable == 1'b0 && cfg_blk.et_min == ITER_W'(1),
            "early termination fields of cfg_blk out of reset");

      if (LINK) et_absent();
      else et_fields();

      if (REDUCED) begin
        code_table();
        if (LINK) begin
          enc_code_table();
          reduced_size();
        end else begin
          reduced_terminal();
        end
        finish_run();
      end

      // unmapped addresses
      foreach (UNMAPPED_ADDR[i]) begin
        read(UNMAPPED_ADDR[i], 0, 1);
        write(UNMAPPED_ADDR[i], 32'($urandom()), 4'hF, 1);
      end

      // read-write registers with random data and strobes
      repeat (200) begin
        logic [11:0] addr;
        logic [3:0] strobes;
        int choice;
        choice = $urandom_range(0, 5);
        strobes = 4'($urandom());
        addr = choice == 0 ? CODE : choice == 1 ? DECODE : choice == 2 ? TOTAL :
            choice == 3 ? (LINK ? ENC_CODE : CODE) : HI0 + 12'(4 * $urandom_range(0, HI_MAX - 1));
        if (choice == 5) begin
          logic [31:0] data;
          data = 32'($urandom());
          write(IRQ_ENABLE, data, strobes);
          irq_enable = (irq_enable & ~strobe_mask(strobes)) | (data & strobe_mask(strobes) & IRQ_MASK);
          read(IRQ_ENABLE, irq_enable);
        end else begin
          write_shadow(addr, 32'($urandom()), strobes);
          read(addr, shadow_word[addr]);
        end
      end
      read_shadow();
      write(IRQ_ENABLE, 0);
      irq_enable = 0;

      // read-only registers ignore writes without error
      foreach (READ_ONLY_ADDR[i]) write(READ_ONLY_ADDR[i], 32'($urandom()));
      write(CTRL, 32'hFFFF_FFFC);
      read_all();

      // a COMMIT bit without its byte strobe does nothing
      write(CTRL, 32'd3, 4'hE);
      read(STATUS, status_word());

      // ---- events, counters and the last aborted tag ----
      begin
        side_t side;
        repeat (60) begin
          side         = NO_SIDE;
          side.done    = 1'($urandom());
          side.abort   = 1'($urandom());
          side.discard = 1'($urandom());
          side.overrun = 1'($urandom());
          side.fail    = 1'($urandom());
          side.enc_done    = 1'($urandom());
          side.enc_error   = 1'($urandom());
          side.enc_discard = 1'($urandom());
          side.comb_missed = 1'($urandom());
          side.not_kept    = 1'($urandom());
          side.et_term     = 1'($urandom());
          side.et_bypass   = 1'($urandom());
          side.tag     = {$urandom(), $urandom()};
          idle(1, side);
          model_events(side);
        end
      end
      read_all();

      // read in the cycle of an increment returns the old value
      access_side.done = 1;
      read(BLOCKS, counter[BLOCKS]);
      model_events('{done: 1, default: 0});
      read(BLOCKS, counter[BLOCKS]);
      if (!LINK) begin
        access_side.et_term = 1;
        read(ET_BLOCKS, counter[ET_BLOCKS]);
        model_events('{et_term: 1, default: 0});
        read(ET_BLOCKS, counter[ET_BLOCKS]);
        access_side.et_bypass = 1;
        read(ET_BYPASSES, counter[ET_BYPASSES]);
        model_events('{et_bypass: 1, default: 0});
        read(ET_BYPASSES, counter[ET_BYPASSES]);
      end

      // clear, and clear with an increment in the same cycle
      foreach (COUNTER_ADDR[i]) begin
        logic [11:0] addr;
        side_t every;
        addr  = COUNTER_ADDR[i];
        if (!counter_built(addr)) continue;
        every = '{
            done: 1,
            abort: 1,
            discard: 1,
            overrun: 1,
            fail: 1,
            enc_done: 1,
            enc_discard: 1,
            comb_missed: 1,
            not_kept: 1,
            et_term: 1,
            et_bypass: 1,
            tag: 64'(i),
            default: 0
        };
        write(addr, 32'($urandom()), 4'($urandom()));
        counter[addr] = 0;
        read(addr, 0);
        idle(1, every);
        model_events(every);
        read(addr, 1);
        every.tag   = 64'(i + 100);
        access_side = every;
        write(addr, 32'hFFFF_FFFF, 4'h0);
        model_events(every);
        counter[addr] = 1;
        read(addr, 1);
      end
      read_all();

      // ---- W1C and interrupts ----
      write(IRQ_STATUS, 32'h3F, 4'hE);
      read(IRQ_STATUS, irq_status);
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      read(IRQ_STATUS, 0);
      check(irq === 1'b0, "irq with nothing pending");

      write(IRQ_ENABLE, IRQ_MASK);
      irq_enable = IRQ_MASK;
      idle(1, '{fail: 1, default: 0});
      model_events('{fail: 1, default: 0});
      #1;
      check(irq === 1'b1, "irq not raised the cycle after an enabled event");

      // W1C meeting a new event of the same bit leaves it set
      access_side.fail = 1;
      write(IRQ_STATUS, 32'h10);
      model_events('{fail: 1, default: 0});
      read(IRQ_STATUS, irq_status);
      check(irq === 1'b1, "irq lost when W1C met an event");
      write(IRQ_STATUS, 32'h10);
      irq_status[IRQ_FAIL] = 0;
      #1;
      check(irq === 1'b0, "irq still high after W1C");
      read(IRQ_STATUS, irq_status);

      // a disabled event raises its status bit but not irq
      write(IRQ_ENABLE, IRQ_MASK & ~32'h10);
      irq_enable = IRQ_MASK & ~32'h10;
      idle(1, '{fail: 1, default: 0});
      model_events('{fail: 1, default: 0});
      #1;
      check(irq === 1'b0, "irq raised by a disabled event");
      write(IRQ_ENABLE, IRQ_MASK);
      irq_enable = IRQ_MASK;
      #1;
      check(irq === 1'b1, "irq not raised when its enable was set");
      write(IRQ_STATUS, IRQ_MASK);
      irq_status = 0;
      write(IRQ_ENABLE, 0);
      irq_enable = 0;

      // ---- soft combining ----
      run_combining();

      // ---- every code of either t ----
      code_table();
      if (LINK) enc_code_table();

      if (!LINK) begin
        run_terminal();
      end else begin
      // ---- commits ----
      // a valid commit is pending and offered at once, then applied at a start
      set_code(1, 10, 2, 40);
      write_shadow(DECODE, 32'h0000_0031);
      write_shadow(HI0 + 12'h0C, 32'h0015_2A07);
      commit();
      read(STATUS, status_word());
      check_cfg_blk(1, "after a valid commit");
      start_block(1);
      read(STATUS, status_word());
      read(IRQ_STATUS, irq_status);
      check_cfg_blk(0, "after the commit applied");
      start_block(0);

      // every refused case leaves the pending and active copies alone
      for (int i = 0; i < 8; i++) begin
        write(IRQ_STATUS, 32'h3F);
        irq_status = 0;
        case (i)
          0: set_code(3, 0, 0, 0);
          1: set_code(0, 0, 3, 0);
          2: set_code(0, 26, 0, 0);
          3: set_code(2, 0, 1, 57);
          4: begin
            set_code(2, 119, 2, 119);
            write_shadow(DECODE, 32'h0000_0003);
          end
          5: set_delay(1, L_LINK - 1);
          6: set_delay(1, L_LINK + P_MAX + 1);
          default: set_delay(1, 0);
        endcase
        commit();
        read(IRQ_STATUS, 32'h04);
        read(STATUS, status_word());
        check_cfg_blk(0, "after a refused commit");
        set_code(0, 0, 0, 0);
        set_delay(0, L_LINK);
        write_shadow(DECODE, 32'h0000_0402);
      end

      // the limits of every field are accepted
      set_code(2, 119, 2, 119);
      write_shadow(DECODE, 32'h0001_0F12);
      set_delay(1, L_LINK);
      commit();
      read(STATUS, status_word());
      check_cfg_blk(1, "after a commit at the limits");
      start_block(1);
      write_shadow(DECODE, 32'h0001_0002);
      set_delay(1, L_LINK + P_MAX);
      commit();
      start_block(1);
      set_code(0, 25, 1, 56);
      set_delay(0, L_LINK + 3);
      commit();
      idle(P_MAX);
      start_block(1);

      // an invalid commit while one is pending keeps the pending one
      set_code(1, 33, 0, 0);
      commit();
      set_code(3, 0, 0, 0);
      commit();
      check_cfg_blk(1, "pending kept over a refused commit");
      read(STATUS, status_word());
      start_block(1);

      // a second valid commit replaces the pending one, one index step
      set_code(2, 1, 2, 2);
      commit();
      set_code(0, 5, 2, 64);
      commit();
      check_cfg_blk(1, "second commit replaced the first");
      start_block(1);
      read(STATUS, status_word());

      // a COMMIT in the cycle of a start-of-block does not reach that block
      set_code(1, 7, 1, 9);
      access_side.blk_start = 1;
      access_side.in_block_beat = 1;
      commit();
      check(access_cfg.row == active.row && access_cfg.col == active.col && access_index == index,
            "COMMIT reached the block starting in its cycle");
      read(STATUS, status_word());
      start_block(1);

      // with an older commit pending, the racing start takes the older one and
      // the newer commit lowers the total from the older one's
      set_code(2, 3, 0, 4);
      set_delay(1, L_LINK + 500);
      commit();
      begin
        pz_cfg_t older;
        older = pending;
        set_code(0, 11, 1, 12);
        set_delay(1, L_LINK + 100);
        access_side.blk_start = 1;
        access_side.in_block_beat = 1;
        commit();
        check(access_cfg.row == older.row && access_cfg.col == older.col && access_index == index + 1,
              "racing start did not take the older commit");
        apply_pending(older);
        pending_valid = 1;
      end
      check_cfg_blk(0, "newer commit applied before the idle time of its drop");
      read(STATUS, status_word());
      idle(200);
      check_cfg_blk(0, "newer commit measured against the block before the race");
      idle(200);
      check_cfg_blk(1, "newer commit pending after the race");
      start_block(1);

      // a start in the cycle after a racing COMMIT keeps the older total, one cycle above
      set_code(0, 7, 2, 5);
      set_delay(1, L_LINK + 400);
      commit();
      commit();
      set_delay(1, L_LINK + 399);
      begin
        pz_cfg_t older;
        pz_cfg_t newer;
        older = pending;
        newer = shadow_cfg();
        newer.enc_row = older.enc_row;
        newer.enc_col = older.enc_col;
        @(negedge clk);
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b1;
        paddr   = CTRL;
        pwdata  = 32'd1;
        pstrb   = 4'h1;
        drive_side('{in_block_beat: 1, default: 0});
        @(negedge clk);
        penable = 1'b1;
        drive_side('{blk_start: 1, in_block_beat: 1, default: 0});
        #1;
        check(pready === 1'b1, "no pready for the racing COMMIT");
        check_cfg_blk(1, "at a start racing a COMMIT");
        apply_pending(older);
        pending       = newer;
        pending_valid = 1;
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
        drive_side('{blk_start: 1, in_block_beat: 1, default: 0});
        #1;
        check_cfg_blk(0, "at a start in the cycle after the race");
      end
      idle(2);
      check_cfg_blk(1, "after one idle cycle for a drop of one");
      start_block(1);
      read(STATUS, status_word());

      // a shadow write after a COMMIT waits for the next COMMIT
      set_code(1, 2, 1, 3);
      commit();
      set_code(2, 100, 0, 20);
      check_cfg_blk(1, "shadow write reached the pending copy");
      start_block(1);
      read_shadow();
      commit();
      start_block(1);
      read(STATUS, status_word());

      // ---- lowering the total ----
      set_delay(1, L_LINK + 1000);
      commit();
      check_cfg_blk(1, "raising the total applies at once");
      start_block(1);
      read(ACTIVE_TOTAL, L_LINK + 1000);
      read(STATUS, status_word());

      // under back-to-back traffic a lowering commit stays pending
      drop = 600;
      set_delay(1, L_LINK + 1000 - drop);
      access_side.in_block_beat = 1;
      commit();
      repeat (5) begin
        idle(40, '{in_block_beat: 1, default: 0});
        start_block(0);
        read(STATUS, status_word());
      end

      // drop - 1 idle cycles are not enough, drop are
      for (int pass = 0; pass < 2; pass++) begin
        start_block(0);
        for (int cycle = 1; cycle <= drop - 2 + pass; cycle++) begin
          @(negedge clk);
          #1;
          if (cycle % 97 == 0 || cycle >= drop - 4) check_cfg_blk(0, "lowering commit before idle");
        end
        start_block(pass == 1);
      end
      read(ACTIVE_TOTAL, L_LINK + 400);
      read(STATUS, status_word());

      // leaving constant-delay mode lowers the total to the natural latency
      drop = 400;
      set_delay(0, L_LINK + 7);
      idle(5, '{in_block_beat: 1, default: 0});
      commit();
      read(STATUS, status_word());
      idle(drop - 10);
      check_cfg_blk(0, "leaving constant delay too early");
      idle(drop);
      check_cfg_blk(1, "leaving constant delay after the idle time");
      start_block(1);
      read(ACTIVE_TOTAL, L_LINK);
      read(STATUS, status_word());

      // idle time before the commit counts
      set_delay(1, L_LINK + 300);
      commit();
      start_block(1);
      idle(320);
      set_delay(1, L_LINK + 200);
      commit();
      check_cfg_blk(1, "idle time before a lowering commit");
      start_block(1);

      // a raising commit replaces a waiting lowering one and applies at once
      set_delay(1, L_LINK);
      commit();
      start_block(0);
      set_delay(1, L_LINK + 250);
      commit();
      check_cfg_blk(1, "raising commit replaced a lowering one");
      start_block(1);

      // a lowering commit that replaces a waiting one drops from the total in force
      set_delay(1, L_LINK + 1000);
      commit();
      start_block(1);
      set_delay(1, L_LINK + 600);
      commit();
      drop = 500;
      set_delay(1, L_LINK + 1000 - drop);
      commit();
      read(STATUS, status_word());
      for (int pass = 0; pass < 2; pass++) begin
        start_block(0);
        for (int cycle = 1; cycle <= drop - 2 + pass; cycle++) begin
          @(negedge clk);
          #1;
          if (cycle % 50 == 0 || cycle >= drop - 4) begin
            check_cfg_blk(0, "replacing lowering commit before its idle time");
          end
        end
        start_block(pass == 1);
      end
      read(ACTIVE_TOTAL, L_LINK + 1000 - drop);

      // under back-to-back traffic a commit that keeps or raises the total applies at the next start
      for (int pass = 0; pass < 2; pass++) begin
        set_code(1, 3 + pass, 0, 2);
        set_delay(1, L_LINK + 1000 - drop + 200 * pass);
        commit();
        repeat (2) begin
          @(negedge clk);
          drive_side('{in_block_beat: 1, default: 0});
        end
        start_block(1);
        read(STATUS, status_word());
      end

      // due cycle across the wrap of the cycle counter
      @(negedge clk);
      now <= TIME_W'(-3);
      start_block(0);
      set_delay(1, L_LINK + P_MAX);
      commit();
      @(negedge clk);
      now <= TIME_W'(-L_LINK / 2);
      start_block(1);
      start_block(0);

      // ---- encoder setting ----
      write_shadow(ENC_CODE, {8'd9, 6'd0, 2'd2, 8'd40, 6'd0, 2'd1});
      write(CTRL, 32'd2, 4'h1);
      pending.enc_row   = shadow_cfg().enc_row;
      pending.enc_col   = shadow_cfg().enc_col;
      enc_pending_valid = 1;
      read(STATUS, status_word());
      check_cfg_blk(0, "encoder commit pending");
      start_block(0);
      read(STATUS, status_word());
      check_cfg_blk(0, "encoder setting after a decoder start");
      idle(1, '{enc_blk_start: 1, default: 0});
      active.enc_row = pending.enc_row;
      active.enc_col = pending.enc_col;
      enc_pending_valid = 0;
      read(STATUS, status_word());
      check_cfg_blk(0, "encoder setting applied");

      // ENC_COMMIT racing an encoder start, and an invalid encoder code
      write_shadow(ENC_CODE, {8'd0, 6'd0, 2'd0, 8'd25, 6'd0, 2'd0});
      access_side.enc_blk_start = 1;
      write(CTRL, 32'd2, 4'h1);
      check(access_cfg.enc_row == active.enc_row, "ENC_COMMIT reached the racing encoder block");
      pending.enc_row   = shadow_cfg().enc_row;
      pending.enc_col   = shadow_cfg().enc_col;
      enc_pending_valid = 1;
      check_cfg_blk(0, "encoder commit pending after the race");
      write_shadow(ENC_CODE, {8'd0, 6'd0, 2'd3, 8'd0, 6'd0, 2'd0});
      write(CTRL, 32'd2, 4'h1);
      irq_status[IRQ_CFG_ERROR] = 1;
      read(IRQ_STATUS, irq_status);
      check_cfg_blk(0, "refused encoder commit");
      idle(1, '{enc_blk_start: 1, default: 0});
      active.enc_row = pending.enc_row;
      active.enc_col = pending.enc_col;
      enc_pending_valid = 0;
      check_cfg_blk(0, "encoder setting applied after the race");
      read_all();

      run_encoder();
      end

      // ---- reset in mid-access, then an access right after ----
      write_shadow(CODE, 32'h0102_0304);
      idle(1, '{abort: 1, tag: 64'h1234, default: 0});
      reset_mid_access();
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = CODE;
      #1;
      check(pready === 1'b0, "pready in the setup phase after reset");
      @(negedge clk);
      penable = 1'b1;
      #1;
      check(pready === 1'b1 && pslverr === 1'b0 && prdata === 32'd0,
            "first access after reset did not return the reset value");
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      read_all();
      check_cfg_blk(0, "after the second reset");

      idle(2);
      finish_run();
    endtask

  endclass

  // Every size shares one build, and the plusarg +regs=NAME picks the one
  // that runs. The others stay in reset until it finishes.
  initial begin
    register_test test;
    string chosen;
    test = new();
    if ($value$plusargs("regs=%s", chosen) && chosen == NAME) test.run();
    else test.hold_reset();
  end

  initial begin
    #(2 * HALF * 100000);
    $error("timeout");
    $finish;
  end

endmodule
