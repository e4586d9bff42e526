// =============================================================================
// pz_regs.sv : APB4 registers, commit checks, counters, interrupts
// =============================================================================

module pz_regs
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    parameter int BUILD = 1,
    parameter int NB = LINK_NB,
    parameter logic [15:0] VERSION = 16'h0004,
    localparam int ADDR_W = 12,
    localparam int DATA_W = 32,
    localparam int STRB_W = DATA_W / 8
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // APB4
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [DATA_W-1:0] pwdata,
    input  logic [STRB_W-1:0] pstrb,
    input  logic [       2:0] pprot,
    output logic              pready,
    output logic [DATA_W-1:0] prdata,
    output logic              pslverr,

    // latency controller
    input  logic    [TOTAL_W-1:0] lat_natural,
    output pz_cfg_t               lat_act_cfg,
    output pz_cfg_t               lat_chk_cfg,
    input  logic                  lat_chk_ok,
    input  logic                  lat_chk_ready,

    // configuration of a decoder block starting this cycle
    output pz_cfg_t                   cfg_blk,
    output logic    [CFG_INDEX_W-1:0] cfg_blk_index,
    input  logic                      blk_start,
    input  logic                      in_block_beat,
    output logic                      cfg_wait,
    input  logic                      drained,

    // encoder codes of an encoder block starting this cycle
    output pz_cfg_t enc_cfg_blk,
    input  logic    enc_blk_start,

    // events
    input logic             ev_blk_done,
    input logic             ev_blk_abort,
    input logic [TAG_W-1:0] ev_abort_tag,
    input logic             ev_discard,
    input logic             ev_overrun,
    input logic             ev_fail,
    // The terminal build has no encoder, so it leaves these unread.
    // verilator lint_off UNUSEDSIGNAL
    input logic             enc_blk_done,
    input logic             enc_error,
    input logic             enc_discard,
    // verilator lint_on UNUSEDSIGNAL

    // soft combining
    input  logic [NB-1:0] comb_held,
    output logic          comb_rel_valid,
    output logic [NB-1:0] comb_rel_mask,
    input  logic          ev_comb_missed,
    input  logic          ev_not_kept,

    // early termination
    // The link build has no early termination, so it leaves these unread.
    // verilator lint_off UNUSEDSIGNAL
    input logic ev_et_term,
    input logic ev_et_bypass,
    // verilator lint_on UNUSEDSIGNAL

    output logic irq
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_CODE = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_DECODE = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_TOTAL = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_ENC_CODE = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_HI = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_BLOCKS = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_ABORTS = 12'h084;
  localparam logic [ADDR_W-1:0] ADDR_OVERRUNS = 12'h088;
  localparam logic [ADDR_W-1:0] ADDR_DISCARDS = 12'h08C;
  localparam logic [ADDR_W-1:0] ADDR_FAILS = 12'h090;
  localparam logic [ADDR_W-1:0] ADDR_ENC_BLOCKS = 12'h094;
  localparam logic [ADDR_W-1:0] ADDR_ENC_DISCARDS = 12'h098;
  localparam logic [ADDR_W-1:0] ADDR_ABORT_TAG_LO = 12'h0A0;
  localparam logic [ADDR_W-1:0] ADDR_ABORT_TAG_HI = 12'h0A4;
  localparam logic [ADDR_W-1:0] ADDR_LATENCY = 12'h0B0;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_TOTAL = 12'h0B4;
  localparam logic [ADDR_W-1:0] ADDR_COMB_HELD = 12'h0C0;
  localparam logic [ADDR_W-1:0] ADDR_COMB_RELEASE = 12'h0C4;
  localparam logic [ADDR_W-1:0] ADDR_COMB_MISSES = 12'h0C8;
  localparam logic [ADDR_W-1:0] ADDR_NOT_KEPT = 12'h0CC;
  localparam logic [ADDR_W-1:0] ADDR_ET_BLOCKS = 12'h0D0;
  localparam logic [ADDR_W-1:0] ADDR_ET_BYPASSES = 12'h0D4;

  localparam int HI_SEL_W = $clog2(HI_MAX);
  localparam int HI_BASE_LSB = 2 + HI_SEL_W;

  // the encoder registers exist in the link build only
  localparam int BUILD_LINK = 1;
  localparam logic HAS_ENC = BUILD == BUILD_LINK;

  // early termination exists in the terminal build only
  localparam logic HAS_ET = BUILD != BUILD_LINK;

  // The terminal build keeps the link build's full-size figure for TOTAL.
  localparam int TOTAL_RESET = BUILD == BUILD_LINK ? link_latency(N_MAX) : link_latency();
  localparam pz_cfg_t RESET_CFG = cfg_reset(TOTAL_W'(TOTAL_RESET));
  localparam int ITER_MAX = 8;

  // CTRL bits
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_ENC_COMMIT = 1;

  // interrupt bits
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
  localparam int IRQS = 11;
  localparam logic [IRQS-1:0] IRQ_BUILT = HAS_ENC ? 11'h7FF : 11'h63F;

  // counters
  localparam int CNT_BLOCKS = 0;
  localparam int CNT_ABORTS = 1;
  localparam int CNT_OVERRUNS = 2;
  localparam int CNT_DISCARDS = 3;
  localparam int CNT_FAILS = 4;
  localparam int CNT_ENC_BLOCKS = 5;
  localparam int CNT_ENC_DISCARDS = 6;
  localparam int CNT_COMB_MISSES = 7;
  localparam int CNT_NOT_KEPT = 8;
  localparam int CNT_ET_BLOCKS = 9;
  localparam int CNT_ET_BYPASSES = 10;
  localparam int COUNTERS = 11;

  localparam logic [DATA_W-1:0] COUNT_MAX = '1;

  // ===========================================================================
  // Register images
  // ===========================================================================

  function automatic logic [DATA_W-1:0] code_word(code_cfg_t row, code_cfg_t col);
    logic [DATA_W-1:0] word;
    word        = '0;
    word[2:0]   = {row.t_m1, row.code};
    word[15:8]  = row.short_len;
    word[18:16] = {col.t_m1, col.code};
    word[31:24] = col.short_len;
    return word;
  endfunction

  // a code field {t - 1, m - 5} and its shortening
  function automatic code_cfg_t code_field(logic [CODE_IDX_W-1:0] index,
                                           logic [SHORT_W-1:0] short_len);
    code_cfg_t field;
    field.t_m1      = index[CODE_IDX_W-1];
    field.code      = code_t'(index[CODE_IDX_W-2:0]);
    field.short_len = short_len;
    return field;
  endfunction

  // the link build reads the early termination fields as zero
  function automatic logic [DATA_W-1:0] decode_word(
      pat_t patterns, rule_t rule, comb_rule_t comb_rule, logic [ITER_W-1:0] iterations,
      logic const_delay, logic et_enable, logic [ITER_W-1:0] et_min);
    logic [DATA_W-1:0] word;
    word        = '0;
    word[1:0]   = patterns;
    word[4]     = rule;
    word[5]     = comb_rule;
    word[11:8]  = iterations;
    word[16]    = const_delay;
    word[20]    = et_enable && HAS_ET;
    word[27:24] = HAS_ET ? et_min : '0;
    return word;
  endfunction

  function automatic logic [DATA_W-1:0] hi_word(hi_param_t hi);
    logic [DATA_W-1:0] word;
    word        = '0;
    word[4:0]   = hi.alpha;
    word[13:8]  = hi.beta;
    word[21:16] = hi.gamma;
    return word;
  endfunction

  function automatic logic [DATA_W-1:0] strobe_merge(
      logic [DATA_W-1:0] old_word, logic [DATA_W-1:0] new_word, logic [STRB_W-1:0] strobes);
    logic [DATA_W-1:0] word;
    for (int i = 0; i < STRB_W; i++) begin
      word[8*i+:8] = strobes[i] ? new_word[8*i+:8] : old_word[8*i+:8];
    end
    return word;
  endfunction

  // ===========================================================================
  // Configuration checks
  // ===========================================================================

  function automatic logic code_ok(code_cfg_t code_cfg);
    return code_n(code_cfg.code) <= N_MAX &&
        int'(code_cfg.short_len) < code_k(code_cfg.code, code_cfg.t_m1);
  endfunction

  pz_cfg_t shadow_q;
  logic [IRQS-1:0] irq_enable_q;
  logic iterations_ok;
  logic et_ok;
  logic dec_ok;
  logic enc_ok;

  // the link build ignores the iteration field
  assign iterations_ok = HAS_ENC || (shadow_q.iterations != '0
      && shadow_q.iterations <= ITER_W'(ITER_MAX));

  assign et_ok = !HAS_ET || !shadow_q.et_enable || (shadow_q.et_min != '0
      && shadow_q.et_min <= ITER_W'(ITER_MAX));

  assign dec_ok = code_ok(
      shadow_q.row
  ) && code_ok(
      shadow_q.col
  ) && shadow_q.patterns != 2'd3 && iterations_ok && et_ok && lat_chk_ok;
  assign enc_ok = code_ok(shadow_q.enc_row) && code_ok(shadow_q.enc_col);

  // ===========================================================================
  // APB transfer
  // ===========================================================================

  // The read data and the error are registered at the end of the setup
  // phase, so every APB output leaves a flop. A read therefore returns the
  // register as it stood in the setup phase.
  logic              ready_q;
  logic              error_q;
  logic [DATA_W-1:0] rdata_q;
  logic              read_hit;
  logic [DATA_W-1:0] read_data;
  logic              access;
  logic              commit_request;
  logic              setup_ready;

  assign pready = ready_q;
  assign pslverr = error_q;
  assign prdata = rdata_q;

  assign access = psel && penable && ready_q;

  // A COMMIT holds pready low until the latency check has settled on the
  // shadow, and completes in the cycle after it has.
  assign commit_request = pwrite && paddr == ADDR_CTRL && pstrb[0] && pwdata[CTRL_COMMIT];
  assign setup_ready = !commit_request || lat_chk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= psel && (penable ? !ready_q && lat_chk_ready : setup_ready);
      error_q <= psel && !penable && !read_hit;
      if (psel && !penable) begin
        rdata_q <= read_data;
      end
    end
  end

  logic hi_hit;
  logic [HI_SEL_W-1:0] hi_sel;

  assign hi_hit = paddr[ADDR_W-1:HI_BASE_LSB] == ADDR_HI[ADDR_W-1:HI_BASE_LSB] && paddr[1:0] == 2'd0;
  assign hi_sel = paddr[HI_BASE_LSB-1:2];

  // ===========================================================================
  // Write decode
  // ===========================================================================

  // The APB inputs arrive late in the cycle, so the written register is
  // decoded in the setup phase and the access phase uses the registered
  // decode. The address is stable from setup to completion.
  typedef struct packed {
    logic                ctrl;
    logic                irq_status;
    logic                irq_enable;
    logic                code;
    logic                decode;
    logic                total;
    logic                enc_code;
    logic                hi;
    logic                comb_release;
    logic [COUNTERS-1:0] count;
  } target_t;

  target_t                target;
  target_t                target_q;
  logic    [HI_SEL_W-1:0] hi_sel_q;

  always_comb begin
    target                         = '0;
    target.ctrl                    = paddr == ADDR_CTRL;
    target.irq_status              = paddr == ADDR_IRQ_STATUS;
    target.irq_enable              = paddr == ADDR_IRQ_ENABLE;
    target.code                    = paddr == ADDR_CODE;
    target.decode                  = paddr == ADDR_DECODE;
    target.total                   = paddr == ADDR_TOTAL;
    target.enc_code                = paddr == ADDR_ENC_CODE && HAS_ENC;
    target.hi                      = hi_hit;
    target.comb_release            = paddr == ADDR_COMB_RELEASE;
    target.count[CNT_BLOCKS]       = paddr == ADDR_BLOCKS;
    target.count[CNT_ABORTS]       = paddr == ADDR_ABORTS;
    target.count[CNT_OVERRUNS]     = paddr == ADDR_OVERRUNS;
    target.count[CNT_DISCARDS]     = paddr == ADDR_DISCARDS;
    target.count[CNT_FAILS]        = paddr == ADDR_FAILS;
    target.count[CNT_ENC_BLOCKS]   = paddr == ADDR_ENC_BLOCKS;
    target.count[CNT_ENC_DISCARDS] = paddr == ADDR_ENC_DISCARDS;
    target.count[CNT_COMB_MISSES]  = paddr == ADDR_COMB_MISSES;
    target.count[CNT_NOT_KEPT]     = paddr == ADDR_NOT_KEPT;
    target.count[CNT_ET_BLOCKS]    = paddr == ADDR_ET_BLOCKS && HAS_ET;
    target.count[CNT_ET_BYPASSES]  = paddr == ADDR_ET_BYPASSES && HAS_ET;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      hi_sel_q <= '0;
    end else if (psel && !penable) begin
      target_q <= pwrite ? target : '0;
      hi_sel_q <= hi_sel;
    end
  end

  target_t written;

  assign written = access ? target_q : '0;

  // ===========================================================================
  // Shadow copy
  // ===========================================================================

  logic [DATA_W-1:0] write_word;

  // The read image of the addressed register, as registered in the setup
  // phase, is the base for byte strobes. Only APB writes change these
  // registers, so it still holds in the access phase.
  assign write_word = strobe_merge(rdata_q, pwdata, pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q     <= RESET_CFG;
      irq_enable_q <= '0;
    end else begin
      if (written.irq_enable) begin
        irq_enable_q <= write_word[IRQS-1:0] & IRQ_BUILT;
      end
      if (written.code) begin
        shadow_q.row <= code_field(write_word[2:0], write_word[15:8]);
        shadow_q.col <= code_field(write_word[18:16], write_word[31:24]);
      end
      if (written.decode) begin
        shadow_q.patterns    <= pat_t'(write_word[1:0]);
        shadow_q.rule        <= rule_t'(write_word[4]);
        shadow_q.comb_rule   <= comb_rule_t'(write_word[5]);
        shadow_q.iterations  <= write_word[11:8];
        shadow_q.const_delay <= write_word[16];
        if (HAS_ET) begin
          shadow_q.et_enable <= write_word[20];
          shadow_q.et_min    <= write_word[27:24];
        end
      end
      if (written.total) begin
        shadow_q.total <= write_word[TOTAL_W-1:0];
      end
      if (written.enc_code) begin
        shadow_q.enc_row <= code_field(write_word[2:0], write_word[15:8]);
        shadow_q.enc_col <= code_field(write_word[18:16], write_word[31:24]);
      end
      if (written.hi) begin
        shadow_q.hi[hi_sel_q] <= '{
            alpha: write_word[4:0],
            beta: write_word[13:8],
            gamma: write_word[21:16]
        };
      end
    end
  end

  assign lat_chk_cfg = shadow_q;

  // ===========================================================================
  // Commit requests
  // ===========================================================================

  logic ctrl_write;
  logic commit;
  logic enc_commit;
  logic commit_ok;
  logic enc_commit_ok;
  logic cfg_error;

  assign ctrl_write = written.ctrl && pstrb[0];
  assign commit = ctrl_write && pwdata[CTRL_COMMIT];
  assign enc_commit = ctrl_write && pwdata[CTRL_ENC_COMMIT] && HAS_ENC;
  assign commit_ok = commit && dec_ok;
  assign enc_commit_ok = enc_commit && enc_ok;
  assign cfg_error = (commit && !dec_ok) || (enc_commit && !enc_ok);

  // ===========================================================================
  // Combining release
  // ===========================================================================

  assign comb_rel_valid = written.comb_release;

  always_comb begin
    for (int i = 0; i < NB; i++) begin
      comb_rel_mask[i] = written.comb_release && pstrb[i/8] && pwdata[i];
    end
  end

  // ===========================================================================
  // Pending and active copies
  // ===========================================================================

  pz_cfg_t                   active_q;
  logic                      pending_valid_q;
  logic                      enc_pending_q;
  logic                      apply;
  logic    [CFG_INDEX_W-1:0] cfg_index_q;

  pz_regs_cfg #(
      .BUILD      (BUILD),
      .TOTAL_RESET(TOTAL_RESET)
  ) u_cfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .shadow         (shadow_q),
      .commit_ok      (commit_ok),
      .enc_commit_ok  (enc_commit_ok),
      .lat_natural    (lat_natural),
      .in_block_beat  (in_block_beat),
      .drained        (drained),
      .blk_start      (blk_start),
      .enc_blk_start  (enc_blk_start),
      .cfg_blk        (cfg_blk),
      .cfg_blk_index  (cfg_blk_index),
      .enc_cfg_blk    (enc_cfg_blk),
      .cfg_wait       (cfg_wait),
      .active_q       (active_q),
      .pending_valid_q(pending_valid_q),
      .enc_pending_q  (enc_pending_q),
      .apply          (apply),
      .cfg_index_q    (cfg_index_q)
  );

  assign lat_act_cfg = active_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0] count_clear;
  logic [DATA_W-1:0] count_q[COUNTERS];

  assign count_event[CNT_BLOCKS] = ev_blk_done;
  assign count_event[CNT_ABORTS] = ev_blk_abort;
  assign count_event[CNT_OVERRUNS] = ev_overrun;
  assign count_event[CNT_DISCARDS] = ev_discard;
  assign count_event[CNT_FAILS] = ev_fail;
  assign count_event[CNT_ENC_BLOCKS] = enc_blk_done && HAS_ENC;
  assign count_event[CNT_ENC_DISCARDS] = enc_discard && HAS_ENC;
  assign count_event[CNT_COMB_MISSES] = ev_comb_missed;
  assign count_event[CNT_NOT_KEPT] = ev_not_kept;
  assign count_event[CNT_ET_BLOCKS] = ev_et_term && HAS_ET;
  assign count_event[CNT_ET_BYPASSES] = ev_et_bypass && HAS_ET;

  assign count_clear = written.count;

  // Each counter is incremented as two halves, with the carry taken from an
  // and of the low half, to avoid a 32-bit ripple chain. The saturating step
  // is formed from the counter alone, and the clear selects over it last.
  //
  // Synthesis lint can trace an unknown into the add below from the RAM
  // macro model, which drives its read data unknown after a write. That data
  // reaches the overrun and fail events only through the output stage's
  // valid flags, so no unknown arrives here.
  localparam int HALF_W = DATA_W / 2;

  for (genvar i = 0; i < COUNTERS; i++) begin : g_count
    logic [HALF_W-1:0] low;
    logic [HALF_W-1:0] high;
    logic              low_full;
    logic              high_full;
    logic [DATA_W-1:0] step;

    assign low       = count_q[i][HALF_W-1:0];
    assign high      = count_q[i][DATA_W-1:HALF_W];
    assign low_full  = &low;
    assign high_full = &high;

    always_comb begin
      step = count_q[i];
      if (count_event[i] && !(low_full && high_full)) begin
        step[HALF_W-1:0] = low + 1'b1;
        if (low_full) begin
          step[DATA_W-1:HALF_W] = high + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else begin
        count_q[i] <= count_clear[i] ? DATA_W'(count_event[i]) : step;
      end
    end
  end

  // Abort tag
  // The tag is staged for a cycle before it is loaded, to keep the 64 enables
  // of ABORT_TAG off the abort event, which comes late from the input port.
  // Reads take the staged tag while it waits.
  logic             abort_staged_q;
  logic [TAG_W-1:0] abort_tag_staged_q;
  logic [TAG_W-1:0] abort_tag_q;
  logic [TAG_W-1:0] abort_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_staged_q <= 1'b0;
      abort_tag_q    <= '0;
    end else begin
      abort_staged_q <= ev_blk_abort;
      if (abort_staged_q) begin
        abort_tag_q <= abort_tag_staged_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    abort_tag_staged_q <= ev_abort_tag;
  end

  assign abort_tag = abort_staged_q ? abort_tag_staged_q : abort_tag_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQS-1:0] irq_event;
  logic [IRQS-1:0] irq_clear;
  logic [IRQS-1:0] irq_status_q;
  logic [IRQS-1:0] irq_status_d;
  logic [IRQS-1:0] irq_enable_d;
  logic irq_q;

  assign irq_event[IRQ_ABORT] = ev_blk_abort;
  assign irq_event[IRQ_OVERRUN] = ev_overrun;
  assign irq_event[IRQ_CFG_ERROR] = cfg_error;
  assign irq_event[IRQ_DISCARD] = ev_discard;
  assign irq_event[IRQ_FAIL] = ev_fail;
  assign irq_event[IRQ_APPLIED] = apply;
  assign irq_event[IRQ_ENC_DONE] = enc_blk_done && HAS_ENC;
  assign irq_event[IRQ_ENC_ERROR] = enc_error && HAS_ENC;
  assign irq_event[IRQ_ENC_DISCARD] = enc_discard && HAS_ENC;
  assign irq_event[IRQ_COMB_MISSED] = ev_comb_missed;
  assign irq_event[IRQ_NOT_KEPT] = ev_not_kept;

  // bits 8 to 10 sit in the second byte and follow its strobe
  always_comb begin
    for (int i = 0; i < IRQS; i++) begin
      irq_clear[i] = written.irq_status && pstrb[i/8] && pwdata[i];
    end
  end

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;

  // irq follows the status and enable registers without a cycle of lag
  assign irq_enable_d = written.irq_enable ? write_word[IRQS-1:0] & IRQ_BUILT : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [ DATA_W-1:0] status_word;
  logic [TOTAL_W-1:0] active_total;

  // the encoder error bit is a view of its sticky interrupt status
  always_comb begin
    status_word = '0;
    status_word[0] = pending_valid_q;
    status_word[1] = enc_pending_q;
    status_word[2] = active_q.const_delay;
    status_word[3] = irq_status_q[IRQ_ENC_ERROR];
    status_word[15:8] = cfg_index_q;
  end

  // The terminal latency controller gives LATENCY for the active copy five
  // cycles after the copy moves, so the constant-delay flag and total that
  // select against it are delayed to match. Without the delay, a start that
  // leaves constant delay would read the old LATENCY for five cycles.
  localparam int TOTAL_LAG = BUILD == BUILD_LINK ? 0 : 5;

  logic               const_in_force;
  logic [TOTAL_W-1:0] total_in_force;

  if (TOTAL_LAG == 0) begin : g_total_now
    assign const_in_force = active_q.const_delay;
    assign total_in_force = active_q.total;
  end else begin : g_total_lag
    logic               const_q[TOTAL_LAG];
    logic [TOTAL_W-1:0] total_q[TOTAL_LAG];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < TOTAL_LAG; stage++) begin
          const_q[stage] <= RESET_CFG.const_delay;
          total_q[stage] <= RESET_CFG.total;
        end
      end else begin
        const_q[0] <= active_q.const_delay;
        total_q[0] <= active_q.total;
        for (int stage = 1; stage < TOTAL_LAG; stage++) begin
          const_q[stage] <= const_q[stage-1];
          total_q[stage] <= total_q[stage-1];
        end
      end
    end

    assign const_in_force = const_q[TOTAL_LAG-1];
    assign total_in_force = total_q[TOTAL_LAG-1];
  end

  assign active_total = const_in_force ? total_in_force : lat_natural;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    case (paddr)
      ADDR_ID: read_data = {16'(BUILD), VERSION};
      ADDR_CTRL: read_data = '0;
      ADDR_STATUS: read_data = status_word;
      ADDR_IRQ_STATUS: read_data = DATA_W'(irq_status_q);
      ADDR_IRQ_ENABLE: read_data = DATA_W'(irq_enable_q);
      ADDR_CODE: read_data = code_word(shadow_q.row, shadow_q.col);
      ADDR_DECODE:
      read_data = decode_word(
        shadow_q.patterns,
        shadow_q.rule,
        shadow_q.comb_rule,
        shadow_q.iterations,
        shadow_q.const_delay,
        shadow_q.et_enable,
        shadow_q.et_min
      );
      ADDR_TOTAL: read_data = DATA_W'(shadow_q.total);
      ADDR_ENC_CODE: begin
        read_hit  = HAS_ENC;
        read_data = HAS_ENC ? code_word(shadow_q.enc_row, shadow_q.enc_col) : '0;
      end
      ADDR_BLOCKS: read_data = count_q[CNT_BLOCKS];
      ADDR_ABORTS: read_data = count_q[CNT_ABORTS];
      ADDR_OVERRUNS: read_data = count_q[CNT_OVERRUNS];
      ADDR_DISCARDS: read_data = count_q[CNT_DISCARDS];
      ADDR_FAILS: read_data = count_q[CNT_FAILS];
      ADDR_ENC_BLOCKS: begin
        read_hit  = HAS_ENC;
        read_data = HAS_ENC ? count_q[CNT_ENC_BLOCKS] : '0;
      end
      ADDR_ENC_DISCARDS: begin
        read_hit  = HAS_ENC;
        read_data = HAS_ENC ? count_q[CNT_ENC_DISCARDS] : '0;
      end
      ADDR_ABORT_TAG_LO: read_data = abort_tag[31:0];
      ADDR_ABORT_TAG_HI: read_data = abort_tag[63:32];
      ADDR_LATENCY: read_data = DATA_W'(lat_natural);
      ADDR_ACTIVE_TOTAL: read_data = DATA_W'(active_total);
      ADDR_COMB_HELD: read_data = DATA_W'(comb_held);
      ADDR_COMB_RELEASE: read_data = '0;
      ADDR_COMB_MISSES: read_data = count_q[CNT_COMB_MISSES];
      ADDR_NOT_KEPT: read_data = count_q[CNT_NOT_KEPT];
      ADDR_ET_BLOCKS: begin
        read_hit  = HAS_ET;
        read_data = HAS_ET ? count_q[CNT_ET_BLOCKS] : '0;
      end
      ADDR_ET_BYPASSES: begin
        read_hit  = HAS_ET;
        read_data = HAS_ET ? count_q[CNT_ET_BYPASSES] : '0;
      end
      default: begin
        read_hit  = hi_hit;
        read_data = hi_hit ? hi_word(shadow_q.hi[hi_sel]) : '0;
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_wait_only_for_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |-> commit_request);

  a_commit_on_settled_check :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> lat_chk_ready);

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  a_cfg_blk_checked :
  assert property (@(posedge clk) disable iff (!rst_n) code_ok(
      cfg_blk.row
  ) && code_ok(
      cfg_blk.col
  ) && cfg_blk.patterns != 2'd3);

  a_active_checked :
  assert property (@(posedge clk) disable iff (!rst_n) code_ok(
      active_q.row
  ) && code_ok(
      active_q.col
  ) && code_ok(
      active_q.enc_row
  ) && code_ok(
      active_q.enc_col
  ));

  a_enc_cfg_checked :
  assert property (@(posedge clk) disable iff (!rst_n) code_ok(
      enc_cfg_blk.enc_row
  ) && code_ok(
      enc_cfg_blk.enc_col
  ));

  // The active copy moves only at a block start, the decoder fields at
  // blk_start and the encoder fields at enc_blk_start, and each start loads
  // the setting that its unit was offered in that cycle.
  function automatic pz_cfg_t decoder_fields(pz_cfg_t cfg);
    pz_cfg_t fields;
    fields         = cfg;
    fields.enc_row = '0;
    fields.enc_col = '0;
    return fields;
  endfunction

  pz_cfg_t         decoder_active;
  pz_cfg_t         decoder_offered;
  code_cfg_t [1:0] encoder_active;
  code_cfg_t [1:0] encoder_offered;

  assign decoder_active  = decoder_fields(active_q);
  assign decoder_offered = decoder_fields(cfg_blk);
  assign encoder_active  = {active_q.enc_row, active_q.enc_col};
  assign encoder_offered = {enc_cfg_blk.enc_row, enc_cfg_blk.enc_col};

  a_decoder_cfg_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !blk_start |=> decoder_active == $past(
      decoder_active
  ));

  a_encoder_cfg_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !enc_blk_start |=> encoder_active == $past(
      encoder_active
  ));

  a_start_takes_block_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) blk_start |=> decoder_active == $past(
      decoder_offered
  ));

  a_enc_start_takes_setting :
  assert property (@(posedge clk) disable iff (!rst_n) enc_blk_start |=> encoder_active == $past(
      encoder_offered
  ));

  // LATENCY moves only TOTAL_LAG cycles after the active copy does
  a_total_lag_matches :
  assert property (@(posedge clk) disable iff (!rst_n) lat_natural != $past(
      lat_natural
  ) |-> $past(
      apply, TOTAL_LAG + 1
  ));

  a_release_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) comb_rel_mask != '0 |-> comb_rel_valid);

  a_unbuilt_irq_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status_q & ~IRQ_BUILT) == '0);

  a_abort_tag_loads :
  assert property (@(posedge clk) disable iff (!rst_n) ev_blk_abort |=> abort_tag == $past(
      ev_abort_tag
  ));

  a_abort_tag_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !ev_blk_abort |=> abort_tag == $past(
      abort_tag
  ));

  for (genvar i = 0; i < COUNTERS; i++) begin : g_count_assert
    a_count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[i] == COUNT_MAX && !count_clear[i] |=> count_q[i] == COUNT_MAX);
  end

  // early termination fields and counters
  function automatic logic et_fields_ok(logic et_enable, logic [ITER_W-1:0] et_min);
    return !et_enable || (et_min != '0 && et_min <= ITER_W'(ITER_MAX));
  endfunction

  a_et_cfg_blk_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      et_fields_ok(cfg_blk.et_enable, cfg_blk.et_min)
      && et_fields_ok(active_q.et_enable, active_q.et_min));

  a_et_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && HAS_ET && !et_fields_ok(shadow_q.et_enable, shadow_q.et_min)
      |-> cfg_error && !commit_ok);

  // Each count is checked against a flop of its own, because the lint
  // simulator refuses $past of an element of the unpacked counter array and
  // samples a wire copy of it late. Synthesis leaves the flops out.
`ifndef SYNTHESIS
  for (genvar i = CNT_ET_BLOCKS; i <= CNT_ET_BYPASSES; i++) begin : g_et_count_assert
    logic              tracked_q;
    logic [DATA_W-1:0] expected_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tracked_q  <= 1'b0;
        expected_q <= '0;
      end else begin
        tracked_q  <= count_q[i] != COUNT_MAX || count_clear[i];
        expected_q <= (count_clear[i] ? '0 : count_q[i]) + DATA_W'(count_event[i]);
      end
    end

    a_et_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) tracked_q |-> count_q[i] == expected_q);
  end
`endif

  if (!HAS_ET) begin : g_no_et
    a_et_fields_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_q.et_enable == RESET_CFG.et_enable && shadow_q.et_min == RESET_CFG.et_min
        && cfg_blk.et_enable == RESET_CFG.et_enable && cfg_blk.et_min == RESET_CFG.et_min);

    a_et_counters_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[CNT_ET_BLOCKS] == '0 && count_q[CNT_ET_BYPASSES] == '0);
  end

  // pprot and the data bits that no register holds are ignored
  logic unused_ok;
  assign unused_ok = ^{pprot, write_word[23:22]};

endmodule
