// =============================================================================
// pz_regs.sv : APB4 registers, configuration copies, counters
// =============================================================================

module pz_regs
  import pz_pkg::*;
#(
    parameter int N_MAX = LINK_N_MAX,
    parameter int BUILD = 1,
    parameter logic [15:0] VERSION = 16'h0001,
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
    output pz_cfg_t               lat_chk_cfg,
    input  logic                  lat_chk_ok,

    // configuration of a block starting this cycle
    output pz_cfg_t                   cfg_blk,
    output logic    [CFG_INDEX_W-1:0] cfg_blk_index,
    input  logic                      blk_start,
    input  logic                      in_block_beat,
    // The link top holds this low until the encoder is built, so an
    // ENC_COMMIT stays pending there.
    input  logic                      enc_blk_start,

    // events
    input logic             ev_blk_done,
    input logic             ev_blk_abort,
    input logic [TAG_W-1:0] ev_abort_tag,
    input logic             ev_discard,
    input logic             ev_overrun,
    input logic             ev_fail,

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
  localparam logic [ADDR_W-1:0] ADDR_ABORT_TAG_LO = 12'h0A0;
  localparam logic [ADDR_W-1:0] ADDR_ABORT_TAG_HI = 12'h0A4;
  localparam logic [ADDR_W-1:0] ADDR_LATENCY = 12'h0B0;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_TOTAL = 12'h0B4;

  localparam int HI_SEL_W = $clog2(HI_MAX);
  localparam int HI_BASE_LSB = 2 + HI_SEL_W;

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
  localparam int IRQS = 6;

  // counters
  localparam int CNT_BLOCKS = 0;
  localparam int CNT_ABORTS = 1;
  localparam int CNT_OVERRUNS = 2;
  localparam int CNT_DISCARDS = 3;
  localparam int CNT_FAILS = 4;
  localparam int COUNTERS = 5;

  localparam logic [DATA_W-1:0] COUNT_MAX = '1;

  // ===========================================================================
  // Reset configuration
  // ===========================================================================

  localparam code_cfg_t CODE_RESET = '{code: CODE_32, short_len: '0};

  localparam pz_cfg_t CFG_RESET = '{
      row: CODE_RESET,
      col: CODE_RESET,
      patterns: PAT_16,
      rule: RULE_COMPETITOR,
      iterations: ITER_W'(4),
      const_delay: 1'b0,
      total: TOTAL_W'(link_latency()),
      hi: HI_RESET,
      enc_row: CODE_RESET,
      enc_col: CODE_RESET
  };

  // ===========================================================================
  // Register images
  // ===========================================================================

  function automatic logic [DATA_W-1:0] code_word(code_cfg_t row, code_cfg_t col);
    logic [DATA_W-1:0] word;
    word        = '0;
    word[1:0]   = row.code;
    word[15:8]  = row.short_len;
    word[17:16] = col.code;
    word[31:24] = col.short_len;
    return word;
  endfunction

  function automatic logic [DATA_W-1:0] decode_word(
      pat_t patterns, rule_t rule, logic [ITER_W-1:0] iterations, logic const_delay);
    logic [DATA_W-1:0] word;
    word       = '0;
    word[1:0]  = patterns;
    word[4]    = rule;
    word[11:8] = iterations;
    word[16]   = const_delay;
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
    return code_n(code_cfg.code) <= N_MAX && int'(code_cfg.short_len) < code_k(code_cfg.code);
  endfunction

  pz_cfg_t shadow_q;
  logic [IRQS-1:0] irq_enable_q;
  logic dec_ok;
  logic enc_ok;

  assign dec_ok = code_ok(
      shadow_q.row
  ) && code_ok(
      shadow_q.col
  ) && shadow_q.patterns != 2'd3 && lat_chk_ok;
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
  logic              write;

  assign pready  = ready_q;
  assign pslverr = error_q;
  assign prdata  = rdata_q;

  assign write   = psel && penable && pwrite && ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= psel && !penable;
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
  // Shadow copy
  // ===========================================================================

  logic [DATA_W-1:0] write_word;

  // the read image of the addressed register is the base for byte strobes
  assign write_word = strobe_merge(read_data, pwdata, pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q     <= CFG_RESET;
      irq_enable_q <= '0;
    end else if (write) begin
      case (paddr)
        ADDR_IRQ_ENABLE: irq_enable_q <= write_word[IRQS-1:0];
        ADDR_CODE: begin
          shadow_q.row <= '{code: code_t'(write_word[1:0]), short_len: write_word[15:8]};
          shadow_q.col <= '{code: code_t'(write_word[17:16]), short_len: write_word[31:24]};
        end
        ADDR_DECODE: begin
          shadow_q.patterns    <= pat_t'(write_word[1:0]);
          shadow_q.rule        <= rule_t'(write_word[4]);
          shadow_q.iterations  <= write_word[11:8];
          shadow_q.const_delay <= write_word[16];
        end
        ADDR_TOTAL:      shadow_q.total <= write_word[TOTAL_W-1:0];
        ADDR_ENC_CODE: begin
          shadow_q.enc_row <= '{code: code_t'(write_word[1:0]), short_len: write_word[15:8]};
          shadow_q.enc_col <= '{code: code_t'(write_word[17:16]), short_len: write_word[31:24]};
        end
        default: begin
          if (hi_hit) begin
            shadow_q.hi[hi_sel] <= '{
                alpha: write_word[4:0],
                beta: write_word[13:8],
                gamma: write_word[21:16]
            };
          end
        end
      endcase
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

  assign ctrl_write = write && paddr == ADDR_CTRL && pstrb[0];
  assign commit = ctrl_write && pwdata[CTRL_COMMIT];
  assign enc_commit = ctrl_write && pwdata[CTRL_ENC_COMMIT];
  assign commit_ok = commit && dec_ok;
  assign enc_commit_ok = enc_commit && enc_ok;
  assign cfg_error = (commit && !dec_ok) || (enc_commit && !enc_ok);

  // ===========================================================================
  // Pending and active copies
  // ===========================================================================

  // The decoder fields and the encoder codes of one struct are pending and
  // applied independently.
  pz_cfg_t pending_q;
  pz_cfg_t pending_d;
  pz_cfg_t active_q;
  pz_cfg_t active_d;
  logic pending_valid_q;
  logic pending_valid_d;
  logic enc_pending_q;
  logic apply_now;
  logic apply;
  logic [CFG_INDEX_W-1:0] cfg_index_q;

  assign apply = blk_start && apply_now;

  always_comb begin
    cfg_blk         = apply_now ? pending_q : active_q;
    cfg_blk.enc_row = enc_pending_q ? pending_q.enc_row : active_q.enc_row;
    cfg_blk.enc_col = enc_pending_q ? pending_q.enc_col : active_q.enc_col;
  end

  assign cfg_blk_index = apply_now ? cfg_index_q + 1'b1 : cfg_index_q;

  always_comb begin
    pending_d = pending_q;
    if (commit_ok) begin
      pending_d         = shadow_q;
      pending_d.enc_row = pending_q.enc_row;
      pending_d.enc_col = pending_q.enc_col;
    end
    if (enc_commit_ok) begin
      pending_d.enc_row = shadow_q.enc_row;
      pending_d.enc_col = shadow_q.enc_col;
    end
  end

  always_comb begin
    active_d = active_q;
    if (blk_start) begin
      active_d         = cfg_blk;
      active_d.enc_row = active_q.enc_row;
      active_d.enc_col = active_q.enc_col;
    end
    if (enc_blk_start) begin
      active_d.enc_row = cfg_blk.enc_row;
      active_d.enc_col = cfg_blk.enc_col;
    end
  end

  assign pending_valid_d = commit_ok || (pending_valid_q && !apply);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= CFG_RESET;
      active_q        <= CFG_RESET;
      pending_valid_q <= 1'b0;
      enc_pending_q   <= 1'b0;
      cfg_index_q     <= '0;
    end else begin
      pending_q       <= pending_d;
      active_q        <= active_d;
      pending_valid_q <= pending_valid_d;
      enc_pending_q   <= enc_commit_ok || (enc_pending_q && !enc_blk_start);
      if (apply) begin
        cfg_index_q <= cfg_index_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Lowering the total
  // ===========================================================================

  // A pending commit may apply once the input has been idle for at least
  // drop cycles, where drop is how far it lowers the total in force (zero or
  // negative when it does not).
  localparam int DROP_W = TOTAL_W + 1;

  function automatic logic signed [DROP_W-1:0] effective_total(
      logic const_delay, logic [TOTAL_W-1:0] total, logic [TOTAL_W-1:0] natural_total);
    return $signed({1'b0, const_delay ? total : natural_total});
  endfunction

  logic [TOTAL_W-1:0] idle_q;
  logic [TOTAL_W-1:0] idle_inc;
  logic signed [DROP_W-1:0] idle_signed;
  logic signed [DROP_W-1:0] drop_q;
  logic signed [DROP_W-1:0] drop_d;
  logic signed [DROP_W-1:0] active_effective;
  logic signed [DROP_W-1:0] pending_effective;
  logic signed [DROP_W-1:0] shadow_effective;
  logic signed [DROP_W-1:0] drop_from_active;
  logic signed [DROP_W-1:0] drop_from_pending;

  assign idle_inc = idle_q + TOTAL_W'(idle_q != '1);
  assign idle_signed = $signed({1'b0, idle_inc});

  assign active_effective = effective_total(active_q.const_delay, active_q.total, lat_natural);
  assign pending_effective = effective_total(pending_q.const_delay, pending_q.total, lat_natural);
  assign shadow_effective = effective_total(shadow_q.const_delay, shadow_q.total, lat_natural);

  assign drop_from_active = active_effective - shadow_effective;
  assign drop_from_pending = pending_effective - shadow_effective;

  // the reference is the configuration in force after this cycle
  always_comb begin
    drop_d = drop_q;
    if (commit_ok) begin
      drop_d = apply ? drop_from_pending : drop_from_active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      drop_q <= '0;
    end else begin
      idle_q <= in_block_beat ? '0 : idle_inc;
      drop_q <= drop_d;
    end
  end

  // ===========================================================================
  // Apply decision
  // ===========================================================================

  // The start-of-block and the beat come straight from the input port, and
  // synthesis moves a late select in front of the compares. The decision for
  // the next cycle is therefore registered for each input case (idle, beat,
  // start-of-block), and the registered beat and start pick one of them.
  logic apply_idle_q;
  logic apply_beat_q;
  logic apply_start_q;
  logic beat_q;
  logic start_q;

  function automatic logic next_apply(logic applied, logic committed, logic pending,
                                      logic hold_ok, logic active_ok, logic pending_ok);
    if (committed) begin
      return applied ? pending_ok : active_ok;
    end
    return pending && !applied && hold_ok;
  endfunction

  assign apply_now = start_q ? apply_start_q : beat_q ? apply_beat_q : apply_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_idle_q  <= 1'b0;
      apply_beat_q  <= 1'b0;
      apply_start_q <= 1'b0;
      beat_q        <= 1'b0;
      start_q       <= 1'b0;
    end else begin
      apply_idle_q <= next_apply(
          1'b0,
          commit_ok,
          pending_valid_q,
          drop_q <= idle_signed,
          drop_from_active <= idle_signed,
          drop_from_pending <= idle_signed
      );
      apply_beat_q <= next_apply(
          1'b0,
          commit_ok,
          pending_valid_q,
          drop_q <= 0,
          drop_from_active <= 0,
          drop_from_pending <= 0
      );
      apply_start_q <= next_apply(
          apply_now,
          commit_ok,
          pending_valid_q,
          drop_q <= 0,
          drop_from_active <= 0,
          drop_from_pending <= 0
      );
      beat_q <= in_block_beat;
      start_q <= blk_start;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0] count_clear;
  logic [DATA_W-1:0] count_q[COUNTERS];
  logic [TAG_W-1:0] abort_tag_q;

  assign count_event[CNT_BLOCKS] = ev_blk_done;
  assign count_event[CNT_ABORTS] = ev_blk_abort;
  assign count_event[CNT_OVERRUNS] = ev_overrun;
  assign count_event[CNT_DISCARDS] = ev_discard;
  assign count_event[CNT_FAILS] = ev_fail;

  assign count_clear[CNT_BLOCKS] = write && paddr == ADDR_BLOCKS;
  assign count_clear[CNT_ABORTS] = write && paddr == ADDR_ABORTS;
  assign count_clear[CNT_OVERRUNS] = write && paddr == ADDR_OVERRUNS;
  assign count_clear[CNT_DISCARDS] = write && paddr == ADDR_DISCARDS;
  assign count_clear[CNT_FAILS] = write && paddr == ADDR_FAILS;

  // Each counter is incremented as two halves, with the carry taken from an
  // and of the low half, to avoid a 32-bit ripple chain.
  localparam int HALF_W = DATA_W / 2;

  for (genvar i = 0; i < COUNTERS; i++) begin : g_count
    logic [HALF_W-1:0] low;
    logic [HALF_W-1:0] high;
    logic              low_full;
    logic              high_full;

    assign low       = count_q[i][HALF_W-1:0];
    assign high      = count_q[i][DATA_W-1:HALF_W];
    assign low_full  = &low;
    assign high_full = &high;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= DATA_W'(count_event[i]);
      end else if (count_event[i] && !(low_full && high_full)) begin
        count_q[i][HALF_W-1:0] <= low + 1'b1;
        if (low_full) begin
          count_q[i][DATA_W-1:HALF_W] <= high + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_tag_q <= '0;
    end else if (ev_blk_abort) begin
      abort_tag_q <= ev_abort_tag;
    end
  end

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

  assign irq_clear = write && paddr == ADDR_IRQ_STATUS && pstrb[0] ? pwdata[IRQS-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;

  // irq follows the status and enable registers without a cycle of lag
  assign irq_enable_d = write && paddr == ADDR_IRQ_ENABLE ? write_word[IRQS-1:0] : irq_enable_q;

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

  always_comb begin
    status_word = '0;
    status_word[0] = pending_valid_q;
    status_word[1] = enc_pending_q;
    status_word[2] = active_q.const_delay;
    status_word[15:8] = cfg_index_q;
  end

  assign active_total = active_q.const_delay ? active_q.total : lat_natural;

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
      read_data =
          decode_word(shadow_q.patterns, shadow_q.rule, shadow_q.iterations, shadow_q.const_delay);
      ADDR_TOTAL: read_data = DATA_W'(shadow_q.total);
      ADDR_ENC_CODE: read_data = code_word(shadow_q.enc_row, shadow_q.enc_col);
      ADDR_BLOCKS: read_data = count_q[CNT_BLOCKS];
      ADDR_ABORTS: read_data = count_q[CNT_ABORTS];
      ADDR_OVERRUNS: read_data = count_q[CNT_OVERRUNS];
      ADDR_DISCARDS: read_data = count_q[CNT_DISCARDS];
      ADDR_FAILS: read_data = count_q[CNT_FAILS];
      ADDR_ABORT_TAG_LO: read_data = abort_tag_q[31:0];
      ADDR_ABORT_TAG_HI: read_data = abort_tag_q[63:32];
      ADDR_LATENCY: read_data = DATA_W'(lat_natural);
      ADDR_ACTIVE_TOTAL: read_data = DATA_W'(active_total);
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

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !pslverr && !irq);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  a_apply_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) apply_now |-> pending_valid_q);

  a_cfg_blk_checked :
  assert property (@(posedge clk) disable iff (!rst_n) code_ok(
      cfg_blk.row
  ) && code_ok(
      cfg_blk.col
  ) && cfg_blk.patterns != 2'd3);

  a_enc_cfg_checked :
  assert property (@(posedge clk) disable iff (!rst_n) code_ok(
      cfg_blk.enc_row
  ) && code_ok(
      cfg_blk.enc_col
  ));

  a_lowering_waits :
  assert property (@(posedge clk) disable iff (!rst_n) apply_now |-> drop_q <= $signed(
      {1'b0, idle_q}
  ));

  for (genvar i = 0; i < COUNTERS; i++) begin : g_count_assert
    a_count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[i] == COUNT_MAX && !count_clear[i] |=> count_q[i] == COUNT_MAX);
  end

  // pprot and the data bits that no register holds are ignored
  logic unused_ok;
  assign unused_ok = ^{pprot, write_word[23:22]};

endmodule
