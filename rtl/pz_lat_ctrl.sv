// =============================================================================
// pz_lat_ctrl.sv : natural latency, total check and due cycle
// =============================================================================

module pz_lat_ctrl
  import pz_pkg::*;
#(
    parameter int BUILD     = 1,
    parameter int N_MAX     = LINK_N_MAX,
    parameter int P_MAX     = LINK_P_MAX,
    // terminal packing lead L_OUT_T, passed in by the terminal top
    parameter int OUT_LAT_T = out_lat(N_MAX)
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    // Each build reads only the fields its own latency depends on.
    // verilator lint_off UNUSEDSIGNAL
    input  pz_cfg_t               act_cfg,
    output logic    [TOTAL_W-1:0] natural_latency,

    input  pz_cfg_t chk_cfg,
    output logic    chk_ok,
    output logic    chk_ready,

    input  pz_cfg_t              blk_cfg,
    input  logic                 blk_start,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 blk_due_valid,
    output logic    [TIME_W-1:0] blk_due
);

  localparam int BUILD_LINK = 1;
  localparam int BUILD_TERM = 2;

  // line beats of a constant code, for reset values
  function automatic int reset_beats(code_t code, logic [SHORT_W-1:0] short_len);
    return (code_n(code) - int'(short_len) + LANES - 1) >> LANE_W;
  endfunction

  if (BUILD == BUILD_LINK) begin : g_link

    // =========================================================================
    // Link build
    // =========================================================================

    localparam int LINK_NATURAL = link_latency(N_MAX);
    localparam logic [TOTAL_W-1:0] TOTAL_MIN = TOTAL_W'(LINK_NATURAL);
    localparam logic [TOTAL_W-1:0] TOTAL_MAX = TOTAL_W'(LINK_NATURAL + P_MAX);

    logic [TIME_W-1:0] blk_delay;

    assign natural_latency = TOTAL_MIN;

    assign chk_ok = !chk_cfg.const_delay
        || (chk_cfg.total >= TOTAL_MIN && chk_cfg.total <= TOTAL_MAX);
    assign chk_ready = 1'b1;

    assign blk_delay = blk_cfg.const_delay ? TIME_W'(blk_cfg.total) : TIME_W'(TOTAL_MIN);
    assign blk_due = now + blk_delay;
    assign blk_due_valid = blk_start;

    // pz_regs only ever offers a checked configuration
    a_blk_delay_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        blk_delay >= TIME_W'(TOTAL_MIN) && blk_delay <= TIME_W'(TOTAL_MAX));

    a_chk_off_passes :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_cfg.const_delay |-> chk_ok);

  end else begin : g_term

    // =========================================================================
    // Terminal build
    // =========================================================================

    // L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT_T, T = 32*Br*Bc
    localparam int FIXED = in_lat(N_MAX) + eng_lat(N_MAX) + tp_lat(N_MAX) + OUT_LAT_T;
    localparam int BLOCK_W = 4;  // Br, Bc up to 8
    localparam int ITER2_W = ITER_W + 1;  // 2I - 1
    localparam int GRID_W = 2 * BLOCK_W - 1;  // Br*Bc up to 64
    localparam int PASSK_W = ITER2_W + 2;  // (2I - 1)*K
    localparam int SLOT_W = PASSK_W + GRID_W;  // (2I - 1)*K*Br*Bc
    localparam int SPAN_W = TOTAL_W + 2;
    localparam int LANES_LAT = 2;
    localparam int LANE_CHK = 0;
    localparam int LANE_ACT = 1;

    // cycles from a configuration to its natural latency, and to chk_ok
    localparam int NATURAL_LAT = 5;
    localparam int CHECK_LAT = NATURAL_LAT + 1;
    localparam int DUE_LAT = NATURAL_LAT + 2;

    function automatic logic [BLOCK_W-1:0] beats(code_t code, logic [SHORT_W-1:0] short_len);
      logic [POS_W:0] length;
      length = (POS_W + 1)'(code_n(code)) - (POS_W + 1)'(short_len) + 9'd31;
      return BLOCK_W'(length >> LANE_W);
    endfunction

    // Every stage resets to the value that the reset configuration gives it,
    // so that LATENCY and ACTIVE_TOTAL read their reset values from the first
    // cycle after reset and not only once the pipeline has filled.
    localparam int RESET_ROWS = reset_beats(CFG_RESET.row.code, CFG_RESET.row.short_len);
    localparam int RESET_COLS = reset_beats(CFG_RESET.col.code, CFG_RESET.col.short_len);
    localparam int RESET_PASSES = 2 * int'(CFG_RESET.iterations) - 1;
    localparam int RESET_GRID = RESET_ROWS * RESET_COLS;
    localparam int RESET_PASS_K = RESET_PASSES * (RESET_GRID == 1 ? 3 : 2);
    localparam int RESET_SLOTS = RESET_PASS_K * RESET_GRID;
    localparam int RESET_NATURAL = RESET_SLOTS * LANES + FIXED;
    localparam int RESET_LATENCY = CFG_RESET.const_delay ? int'(CFG_RESET.total) : RESET_NATURAL;

    pz_cfg_t               lane_cfg    [LANES_LAT];
    logic    [TOTAL_W-1:0] lane_natural[LANES_LAT];
    logic                  lane_const  [LANES_LAT];
    logic    [TOTAL_W-1:0] lane_total  [LANES_LAT];
    logic    [TOTAL_W-1:0] lane_latency[LANES_LAT];

    assign lane_cfg[LANE_CHK] = chk_cfg;
    assign lane_cfg[LANE_ACT] = act_cfg;

    for (genvar lane = 0; lane < LANES_LAT; lane++) begin : g_lane

      // stage 1, line beats and passes
      logic [BLOCK_W-1:0] rows_q;
      logic [BLOCK_W-1:0] cols_q;
      logic [ITER2_W-1:0] passes_q;

      // stage 2, grid beats
      logic [GRID_W-1:0] grid_q;
      logic [ITER2_W-1:0] passes2_q;

      // stage 3, passes times interleave
      logic [GRID_W-1:0] grid3_q;
      logic [PASSK_W-1:0] pass_k_q;

      // stage 4, engine slots
      logic [SLOT_W-1:0] slots_q;

      // stage 5, natural latency and the latency in force
      logic [TOTAL_W-1:0] natural_q;
      logic [TOTAL_W-1:0] latency_q;
      logic [TOTAL_W-1:0] natural;

      // delay fields ride alongside
      logic const_q[NATURAL_LAT];
      logic [TOTAL_W-1:0] total_q[NATURAL_LAT];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rows_q    <= BLOCK_W'(RESET_ROWS);
          cols_q    <= BLOCK_W'(RESET_COLS);
          passes_q  <= ITER2_W'(RESET_PASSES);
          grid_q    <= GRID_W'(RESET_GRID);
          passes2_q <= ITER2_W'(RESET_PASSES);
          grid3_q   <= GRID_W'(RESET_GRID);
          pass_k_q  <= PASSK_W'(RESET_PASS_K);
          slots_q   <= SLOT_W'(RESET_SLOTS);
          natural_q <= TOTAL_W'(RESET_NATURAL);
          latency_q <= TOTAL_W'(RESET_LATENCY);
          for (int stage = 0; stage < NATURAL_LAT; stage++) begin
            const_q[stage] <= CFG_RESET.const_delay;
            total_q[stage] <= CFG_RESET.total;
          end
        end else begin
          rows_q <= beats(lane_cfg[lane].row.code, lane_cfg[lane].row.short_len);
          cols_q <= beats(lane_cfg[lane].col.code, lane_cfg[lane].col.short_len);
          passes_q <= {lane_cfg[lane].iterations, 1'b0} - 1'b1;

          grid_q <= GRID_W'(rows_q) * GRID_W'(cols_q);
          passes2_q <= passes_q;

          // K = 3 when T = 32, else 2
          grid3_q <= grid_q;
          pass_k_q  <= grid_q == GRID_W'(1) ? PASSK_W'(passes2_q) + PASSK_W'({passes2_q, 1'b0})
                                             : PASSK_W'({passes2_q, 1'b0});

          slots_q <= SLOT_W'(pass_k_q) * SLOT_W'(grid3_q);

          natural_q <= natural;
          latency_q <= const_q[NATURAL_LAT-2] ? total_q[NATURAL_LAT-2] : natural;

          const_q[0] <= lane_cfg[lane].const_delay;
          total_q[0] <= lane_cfg[lane].total;
          for (int stage = 1; stage < NATURAL_LAT; stage++) begin
            const_q[stage] <= const_q[stage-1];
            total_q[stage] <= total_q[stage-1];
          end
        end
      end

      assign natural            = TOTAL_W'({slots_q, LANE_W'(0)}) + TOTAL_W'(FIXED);
      assign lane_natural[lane] = natural_q;
      assign lane_latency[lane] = latency_q;
      assign lane_const[lane]   = const_q[NATURAL_LAT-1];
      assign lane_total[lane]   = total_q[NATURAL_LAT-1];
    end

    assign natural_latency = lane_natural[LANE_ACT];

    // =========================================================================
    // Total range check
    // =========================================================================

    logic [SPAN_W-1:0] span_low;
    logic [SPAN_W-1:0] span_high;
    logic [SPAN_W-1:0] span_total;
    logic              ok_q;

    assign span_low   = SPAN_W'(lane_natural[LANE_CHK]);
    assign span_high  = SPAN_W'(lane_natural[LANE_CHK]) + SPAN_W'(P_MAX);
    assign span_total = SPAN_W'(lane_total[LANE_CHK]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ok_q <= 1'b0;
      end else begin
        ok_q <= !lane_const[LANE_CHK] || (span_total >= span_low && span_total <= span_high);
      end
    end

    assign chk_ok = ok_q;

    // =========================================================================
    // Settling of the check
    // =========================================================================

    // chk_ok is valid for the configuration offered now once no field that it
    // reads has changed for CHECK_LAT cycles. The history resets to changed.
    localparam int KEY_W = 2 * $bits(code_cfg_t) + ITER_W + 1 + TOTAL_W;

    logic [    KEY_W-1:0] key;
    logic [    KEY_W-1:0] key_q;
    logic                 changed;
    logic [CHECK_LAT-2:0] changed_q;

    assign key = {chk_cfg.row, chk_cfg.col, chk_cfg.iterations, chk_cfg.const_delay, chk_cfg.total};
    assign changed = key != key_q;
    assign chk_ready = !changed && changed_q == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        key_q     <= '0;
        changed_q <= '1;
      end else begin
        key_q     <= key;
        changed_q <= {changed_q[CHECK_LAT-3:0], changed};
      end
    end

    // =========================================================================
    // Due cycle
    // =========================================================================

    // The active copy takes the block's configuration in the cycle after its
    // start, and its lane gives the latency NATURAL_LAT cycles later.
    // A block aborted early can be followed by a start two cycles later, so
    // every start carries its own time down the pipeline.
    logic [ TIME_W-1:0] start_time_q[DUE_LAT-1];
    logic [DUE_LAT-1:0] start_q;
    logic [ TIME_W-1:0] due_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q <= '0;
        due_q   <= '0;
        for (int stage = 0; stage < DUE_LAT - 1; stage++) begin
          start_time_q[stage] <= '0;
        end
      end else begin
        start_q         <= {start_q[DUE_LAT-2:0], blk_start};
        start_time_q[0] <= now;
        for (int stage = 1; stage < DUE_LAT - 1; stage++) begin
          start_time_q[stage] <= start_time_q[stage-1];
        end
        if (start_q[DUE_LAT-2]) begin
          due_q <= start_time_q[DUE_LAT-2] + TIME_W'(lane_latency[LANE_ACT]);
        end
      end
    end

    assign blk_due_valid = start_q[DUE_LAT-1];
    assign blk_due = due_q;

    // =========================================================================
    // Assertions
    // =========================================================================

    a_latency_in_force :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_latency[LANE_ACT] == (lane_const[LANE_ACT] ? lane_total[LANE_ACT]
                                                        : lane_natural[LANE_ACT]));

    a_natural_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_ready && !chk_ok |-> chk_cfg.const_delay);

    a_settled_check_holds :
    assert property (@(posedge clk) disable iff (!rst_n) chk_ready && $past(
        chk_ready
    ) |-> chk_ok == $past(
        chk_ok
    ));

  end

  if (BUILD != BUILD_LINK && BUILD != BUILD_TERM) begin : g_build_check
    $error("pz_lat_ctrl: BUILD must be 1 (link) or 2 (terminal)");
  end

endmodule
