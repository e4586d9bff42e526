// =============================================================================
// pz_hi_engine.sv : Chase-Pyndiah half-iteration engine
// =============================================================================

module pz_hi_engine
  import pz_pkg::*;
  import pz_eng_pkg::*;
#(
    parameter int  N_MAX = LINK_N_MAX,
    parameter type req_t = eng_req_t,
    parameter type rsp_t = eng_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input req_t in_req,

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    output logic out_valid,
    output rsp_t out_rsp
);

  // ===========================================================================
  // Timing
  // ===========================================================================

  // A beat presented at cycle c sits in the register of age a at cycle c + a.
  // Every line is timed from its sol beat, as if it had B_MAX beats, so the
  // decision reaches pz_rel in the cycle that the sol beat does.
  localparam int B_MAX = b_max(N_MAX);
  localparam int L_ENG = eng_lat(N_MAX);
  localparam int CODES = $clog2(N_MAX) - LANE_W + 1;
  localparam int CODE_VALUES = 1 << $bits(code_t);
  localparam int LINE_AGE = 3;  // line buffer input
  localparam int REL_AGE = L_ENG - REL_OUT_LAT;  // beat enters pz_rel
  localparam int SCAN_AGE = REL_AGE - B_MAX - LRP_LAT - TPD_LAT - REL_LAT;
  localparam int MAG_LAG = 2 + LOC_LAT;  // pz_tp_dec folds the corrections and reads the mags
  localparam int MAG_AGE = SCAN_AGE + LRP_LAT + B_MAX + MAG_LAG;  // beat 0 at that read
  localparam int TPD_AGE = REL_AGE - REL_LAT - TPD_LAT;  // sol beat as its line enters pz_tp_dec
  localparam int DEPTH = REL_AGE - LINE_AGE + 1;
  localparam int SCAN_IDX = SCAN_AGE - LINE_AGE;
  localparam int MAG_IDX = MAG_AGE - LINE_AGE;
  localparam int ALIGN_MAX = B_MAX - 1;
  localparam int ALIGN_W = $clog2(ALIGN_MAX + 1);
  localparam int PROD_W = ALPHA_W + W_W + 1;
  localparam int ALPHA_COPIES = 8;
  localparam int COPY_LANES = LANES / ALPHA_COPIES;

  // ===========================================================================
  // Field constants
  // ===========================================================================

  typedef logic [LANES-1:0][M_MAX-1:0] lane_columns_t;
  typedef logic [M_MAX-1:0][M_MAX-1:0] step_columns_t;

  function automatic logic [M_MAX-1:0] alpha_power(input int code, input int exponent);
    logic [M_MAX-1:0] poly;
    logic [M_MAX-1:0] value;
    logic             carry;
    int               m;
    int               order;
    m     = M_MIN + code;
    order = (1 << m) - 1;
    case (code)
      0:       poly = POLY_M5;
      1:       poly = POLY_M6;
      2:       poly = POLY_M7;
      default: poly = POLY_M8;
    endcase
    value = M_MAX'(1);
    for (int k = 0; k < ((exponent % order) + order) % order; k++) begin
      carry = value[m-1];
      value = (value << 1) & M_MAX'(order);
      value = carry ? value ^ poly : value;
    end
    return value;
  endfunction

  // Lane i of a beat weighs alpha^(p*(30 - i)) in the syndrome of power p.
  // Accumulating beat by beat with a factor alpha^(32*p) gives position j
  // its column alpha^(p*(n - 2 - j)), H1 for p = 1 and H3 for p = 3.
  function automatic lane_columns_t lane_columns(input int code, input int power);
    lane_columns_t columns;
    for (int lane = 0; lane < LANES; lane++) begin
      columns[lane] = alpha_power(code, power * (LANES - 2 - lane));
    end
    return columns;
  endfunction

  function automatic step_columns_t step_columns(input int code, input int power);
    step_columns_t columns;
    columns = '0;
    for (int bit_index = 0; bit_index < M_MIN + code; bit_index++) begin
      columns[bit_index] = alpha_power(code, bit_index + power * LANES);
    end
    return columns;
  endfunction

  function automatic logic [LANES-1:0] short_mask(input logic [SHORT_LANES_W-1:0] count);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = SHORT_LANES_W'(lane) < count;
    end
    return mask;
  endfunction

  // ===========================================================================
  // Age 1: input register
  // ===========================================================================

  logic                           a1_valid;
  logic                           a1_sol;
  logic                           a1_eol;
  logic     [BEAT_W-1:0]          a1_beat;
  eng_ctx_t                       a1_ctx;
  logic     [ LANES-1:0][R_W-1:0] a1_r;
  logic     [ LANES-1:0][W_W-1:0] a1_w;
  logic     [ LANES-1:0]          a1_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
    end else begin
      a1_valid <= in_valid && !(abort_valid && in_req.ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    a1_sol  <= in_req.sol;
    a1_eol  <= in_req.eol;
    a1_beat <= in_req.beat;
    a1_ctx  <= in_req.ctx;
    a1_r    <= in_req.r;
    a1_w    <= in_req.w;
    a1_d    <= in_req.d;
  end

  // Alpha is registered once per group of COPY_LANES lanes and kept apart in
  // synthesis, because a single register driving the multipliers of all 32
  // lanes misses the clock on its fan-out.
  (* keep *) logic [ALPHA_COPIES-1:0][ALPHA_W-1:0] a1_alpha;

  always_ff @(posedge clk) begin
    a1_alpha <= {ALPHA_COPIES{in_req.ctx.hi.alpha}};
  end

  // ===========================================================================
  // Age 2: alpha*W and shortened lanes
  // ===========================================================================

  logic [        LANES-1:0][RP_W-1:0] scaled_w;
  logic [SHORT_LANES_W-1:0]           short_lanes;

  // aw = (alpha*W + 8) >>> 4, rounding half up
  always_comb begin
    for (int copy = 0; copy < ALPHA_COPIES; copy++) begin
      for (int offset = 0; offset < COPY_LANES; offset++) begin
        logic signed [PROD_W-1:0] product;
        int                       lane;
        lane           = copy * COPY_LANES + offset;
        product        = $signed({1'b0, a1_alpha[copy]}) * $signed(a1_w[lane]);
        product        = product + PROD_W'(1 << (ALPHA_FRAC - 1));
        scaled_w[lane] = RP_W'(product >>> ALPHA_FRAC);
      end
    end
  end

  // Shortened grid positions of the line are s - (n - 32*B). Beat b holds
  // that count minus 32*b of them, clamped to 0..32.
  always_comb begin
    int shortened;
    shortened = int'(a1_ctx.short_len) + LANES * (int'(a1_ctx.beats_m1) + 1) - code_n(a1_ctx.code) -
        LANES * int'(a1_beat);
    short_lanes = shortened <= 0 ? '0 :
                  shortened >= LANES ? SHORT_LANES_W'(LANES) : SHORT_LANES_W'(shortened);
  end

  logic                                   a2_valid;
  logic                                   a2_sol;
  logic                                   a2_eol;
  logic     [       BEAT_W-1:0]           a2_beat;
  eng_ctx_t                               a2_ctx;
  logic     [SHORT_LANES_W-1:0]           a2_short_lanes;
  logic     [        LANES-1:0][ R_W-1:0] a2_r;
  logic     [        LANES-1:0][RP_W-1:0] a2_scaled_w;
  logic     [        LANES-1:0]           a2_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
    end else begin
      a2_valid <= a1_valid && !(abort_valid && a1_ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    a2_sol         <= a1_sol;
    a2_eol         <= a1_eol;
    a2_beat        <= a1_beat;
    a2_ctx         <= a1_ctx;
    a2_short_lanes <= short_lanes;
    a2_r           <= a1_r;
    a2_scaled_w    <= scaled_w;
    a2_d           <= a1_d;
  end

  // ===========================================================================
  // Age 3: R', hard decision and reliability
  // ===========================================================================

  // A bypass beat carries its input D in y, and repeats the mags of the beat
  // ahead of it, so the selector and the pattern decoder, which read mags from
  // the line buffer, see no change while bypass lines stream.
  eng_beat_t             line_in;
  logic      [DEPTH-1:0] line_valid;
  eng_beat_t             line_beat  [DEPTH];

  always_comb begin
    logic [LANES-1:0] shortened;
    shortened           = short_mask(a2_short_lanes);

    line_in.sol         = a2_sol;
    line_in.eol         = a2_eol;
    line_in.beat        = a2_beat;
    line_in.ctx         = a2_ctx;
    line_in.short_lanes = a2_short_lanes;
    line_in.r           = a2_r;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] r_value;
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] r_prime;
      // an input of -16 is read as -15
      r_value = a2_r[lane] == R_W'(1 << (R_W - 1)) ? -SUM_W'(R_MAX) : SUM_W'($signed(a2_r[lane]));
      sum = r_value + SUM_W'($signed(a2_scaled_w[lane]));
      r_prime = sum > SUM_W'(RP_MAX) ? SUM_W'(RP_MAX) :
                sum < -SUM_W'(RP_MAX) ? -SUM_W'(RP_MAX) : sum;
      if (a2_ctx.bypass) begin
        line_in.y[lane]   = a2_d[lane] && !shortened[lane];
        line_in.mag[lane] = line_beat[0].mag[lane];
      end else begin
        line_in.y[lane]   = r_prime < 0 && !shortened[lane];
        line_in.mag[lane] = r_prime < 0 ? MAG_W'(-r_prime) : MAG_W'(r_prime);
      end
    end
  end

  // ===========================================================================
  // Line buffer, ages 3 to REL_AGE
  // ===========================================================================

  pz_eng_delay #(
      .DEPTH (DEPTH),
      .data_t(eng_beat_t)
  ) u_line_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (a2_valid),
      .in_seq     (a2_ctx.seq),
      .in_data    (line_in),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .stage_valid(line_valid),
      .stage_data (line_beat)
  );

  // ===========================================================================
  // Line scan: framing, syndrome and parity
  // ===========================================================================

  // R passes the scan point untouched.
  /* verilator lint_off UNUSEDSIGNAL */
  eng_beat_t             scan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  scan_live;
  logic                  scan_decode;
  logic                  scan_close;
  logic                  scan_end;
  logic                  scan_pass_end;
  logic                  line_open;
  logic      [SEQ_W-1:0] open_seq;

  // Bypass lines keep the framing of every line but never reach the units.
  assign scan          = line_beat[SCAN_IDX];
  assign scan_live     = line_valid[SCAN_IDX] && !(abort_valid && scan.ctx.seq == abort_seq);
  assign scan_decode   = scan_live && !scan.ctx.bypass;
  assign scan_close    = scan_live && scan.eol && (scan.sol || line_open);
  assign scan_end      = scan_close && !scan.ctx.bypass;
  assign scan_pass_end = scan_close && scan.ctx.bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      open_seq  <= '0;
    end else if (scan_live) begin
      line_open <= (scan.sol || line_open) && !scan.eol;
      if (scan.sol) begin
        open_seq <= scan.ctx.seq;
      end
    end else if (abort_valid && open_seq == abort_seq) begin
      line_open <= 1'b0;
    end
  end

  // The overall parity position n-1 is lane 31 of the last beat, and its
  // columns are zero. S3 is formed for every line and read only by t = 2.
  logic [LANES-1:0]            scan_bits;
  logic [CODES-1:0][M_MAX-1:0] syn_acc;
  logic [CODES-1:0][M_MAX-1:0] syn_next;
  logic [CODES-1:0][M_MAX-1:0] syn3_acc;
  logic [CODES-1:0][M_MAX-1:0] syn3_next;
  logic                        par_acc;
  logic                        par_next;

  assign scan_bits = scan.y & ~(LANES'(scan.eol) << (LANES - 1));
  assign par_next  = (scan.sol ? 1'b0 : par_acc) ^ (^scan.y);

  for (genvar code = 0; code < CODES; code++) begin : g_code
    localparam lane_columns_t LANE_COLUMNS = lane_columns(code, 1);
    localparam step_columns_t STEP_COLUMNS = step_columns(code, 1);
    localparam lane_columns_t LANE_COLUMNS3 = lane_columns(code, 3);
    localparam step_columns_t STEP_COLUMNS3 = step_columns(code, 3);

    always_comb begin
      logic [M_MAX-1:0] beat_syn;
      logic [M_MAX-1:0] beat_syn3;
      logic [M_MAX-1:0] stepped;
      logic [M_MAX-1:0] stepped3;
      beat_syn  = '0;
      beat_syn3 = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        beat_syn  = beat_syn ^ (scan_bits[lane] ? LANE_COLUMNS[lane] : '0);
        beat_syn3 = beat_syn3 ^ (scan_bits[lane] ? LANE_COLUMNS3[lane] : '0);
      end
      stepped  = '0;
      stepped3 = '0;
      for (int bit_index = 0; bit_index < M_MAX; bit_index++) begin
        stepped  = stepped ^ (syn_acc[code][bit_index] ? STEP_COLUMNS[bit_index] : '0);
        stepped3 = stepped3 ^ (syn3_acc[code][bit_index] ? STEP_COLUMNS3[bit_index] : '0);
      end
      syn_next[code]  = (scan.sol ? '0 : stepped) ^ beat_syn;
      syn3_next[code] = (scan.sol ? '0 : stepped3) ^ beat_syn3;
    end
  end

  // codes past the build read zero syndromes
  logic [CODE_VALUES-1:0][M_MAX-1:0] syn_by_code;
  logic [CODE_VALUES-1:0][M_MAX-1:0] syn3_by_code;

  always_comb begin
    syn_by_code  = '0;
    syn3_by_code = '0;
    for (int code = 0; code < CODES; code++) begin
      syn_by_code[code]  = syn_next[code];
      syn3_by_code[code] = syn3_next[code];
    end
  end

  always_ff @(posedge clk) begin
    if (scan_decode) begin
      syn_acc  <= syn_next;
      syn3_acc <= syn3_next;
      par_acc  <= par_next;
    end
  end

  // ===========================================================================
  // Least reliable positions
  // ===========================================================================

  // The selector's beat fields are a copy of the scan point's that keeps its
  // value through bypass beats. It loads a stage ahead, so no hold mux sits in
  // front of the selector.
  typedef struct packed {
    logic                     sol;
    logic                     eol;
    logic [BEAT_W-1:0]        beat;
    logic [SHORT_LANES_W-1:0] short_lanes;
  } select_beat_t;

  select_beat_t select_beat;
  logic         select_valid;

  assign select_valid = scan_decode;

  always_ff @(posedge clk) begin
    if (!line_beat[SCAN_IDX-1].ctx.bypass) begin
      select_beat.sol         <= line_beat[SCAN_IDX-1].sol;
      select_beat.eol         <= line_beat[SCAN_IDX-1].eol;
      select_beat.beat        <= line_beat[SCAN_IDX-1].beat;
      select_beat.short_lanes <= line_beat[SCAN_IDX-1].short_lanes;
    end
  end

  logic     lrp_valid;
  lrp_set_t lrp_set;

  pz_lrp_sel #(
      .N_MAX(N_MAX)
  ) u_lrp_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_valid),
      .in_sol   (select_beat.sol),
      .in_eol   (select_beat.eol),
      .in_beat  (select_beat.beat),
      .in_mag   (scan.mag),
      .in_excl  (short_mask(select_beat.short_lanes)),
      .out_valid(lrp_valid),
      .out_lrp  (lrp_set)
  );

  // ===========================================================================
  // Line record, held until the selector answers
  // ===========================================================================

  typedef struct packed {
    logic               t_m1;
    code_t              code;
    logic [SHORT_W-1:0] short_len;
    logic [BEAT_W-1:0]  beats_m1;
    pat_t               patterns;
    rule_t              rule;
    logic [BETA_W-1:0]  beta;
    logic [GAMMA_W-1:0] gamma;
    logic [SEQ_W-1:0]   seq;
    logic [M_MAX-1:0]   syn;
    logic [M_MAX-1:0]   syn3;
    logic               par;
  } record_t;

  record_t               record_in;
  record_t               record_next;
  logic    [LRP_LAT-1:0] record_valid;
  record_t               record       [LRP_LAT];

  always_comb begin
    record_in.t_m1      = scan.ctx.t_m1;
    record_in.code      = scan.ctx.code;
    record_in.short_len = scan.ctx.short_len;
    record_in.beats_m1  = scan.ctx.beats_m1;
    record_in.patterns  = scan.ctx.patterns;
    record_in.rule      = scan.ctx.rule;
    record_in.beta      = scan.ctx.hi.beta;
    record_in.gamma     = scan.ctx.hi.gamma;
    record_in.seq       = scan.ctx.seq;
    record_in.syn       = syn_by_code[scan.ctx.code];
    record_in.syn3      = syn3_by_code[scan.ctx.code];
    record_in.par       = par_next;
  end

  // a bypass beat reloads the record already in the first stage
  assign record_next = scan.ctx.bypass ? record[0] : record_in;

  pz_eng_delay #(
      .DEPTH (LRP_LAT),
      .data_t(record_t)
  ) u_record_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (scan_end),
      .in_seq     (scan.ctx.seq),
      .in_data    (record_next),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .stage_valid(record_valid),
      .stage_data (record)
  );

  // ===========================================================================
  // Alignment to the line start
  // ===========================================================================

  typedef struct packed {
    record_t  record;
    lrp_set_t lrp;
  } line_t;

  line_t line_done;
  logic  aligned_valid;
  line_t aligned;

  assign line_done.record = record[LRP_LAT-1];
  assign line_done.lrp    = lrp_set;

  // Every line of a one-beat build is as long as B_MAX, so a plain register
  // stands in for the alignment stage, which needs a delay range of one or
  // more.
  if (ALIGN_MAX > 0) begin : g_align
    logic [ALIGN_W-1:0] line_delay;

    assign line_delay = ALIGN_W'(ALIGN_MAX - int'(line_done.record.beats_m1));

    pz_eng_align #(
        .MAX_DELAY(ALIGN_MAX),
        .data_t   (line_t)
    ) u_align (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (record_valid[LRP_LAT-1]),
        .in_delay   (line_delay),
        .in_seq     (line_done.record.seq),
        .in_data    (line_done),
        .abort_valid(abort_valid),
        .abort_seq  (abort_seq),
        .out_valid  (aligned_valid),
        .out_data   (aligned)
    );
  end else begin : g_register
    line_t registered[1];

    pz_eng_delay #(
        .DEPTH (1),
        .data_t(line_t)
    ) u_align (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (record_valid[LRP_LAT-1]),
        .in_seq     (line_done.record.seq),
        .in_data    (line_done),
        .abort_valid(abort_valid),
        .abort_seq  (abort_seq),
        .stage_valid(aligned_valid),
        .stage_data (registered)
    );

    assign aligned = registered[0];
  end

  // ===========================================================================
  // Test patterns
  // ===========================================================================

  // line context beside the pattern decoder
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    rule_t              rule;
    logic [BETA_W-1:0]  beta;
    logic [GAMMA_W-1:0] gamma;
    logic               syn_zero;
    logic [BEAT_W-1:0]  beats_m1;
    lrp_set_t           lrp;
  } side_t;

  side_t               side_in;
  logic  [TPD_LAT-1:0] side_valid;
  side_t               side       [TPD_LAT];
  logic                syn_zero;

  // a t = 1 line ignores S3
  assign syn_zero = aligned.record.syn == '0 && !aligned.record.par &&
      (!aligned.record.t_m1 || aligned.record.syn3 == '0);

  always_comb begin
    side_in.seq      = aligned.record.seq;
    side_in.rule     = aligned.record.rule;
    side_in.beta     = aligned.record.beta;
    side_in.gamma    = aligned.record.gamma;
    side_in.syn_zero = syn_zero;
    side_in.beats_m1 = aligned.record.beats_m1;
    side_in.lrp      = aligned.lrp;
  end

  pz_eng_delay #(
      .DEPTH (TPD_LAT),
      .data_t(side_t)
  ) u_side_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aligned_valid),
      .in_seq     (side_in.seq),
      .in_data    (side_in),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .stage_valid(side_valid),
      .stage_data (side)
  );

  // Beat b of the line is B_MAX - 1 - b stages behind its last possible beat.
  // The mags are taken from the line buffer MAG_LAG cycles after the line
  // enters pz_tp_dec, which spares that unit a delay line of the whole line.
  // Lanes past the line's own beats are zero.
  logic [N_MAX-1:0][MAG_W-1:0] mag_line;

  always_comb begin
    for (int b = 0; b < B_MAX; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        mag_line[LANES*b+lane] = b <= int'(side[MAG_LAG-1].beats_m1) ?
            line_beat[MAG_IDX-b].mag[lane] : '0;
      end
    end
  end

  logic                 cand_valid;
  cand_t [PATTERNS-1:0] cand;

  pz_tp_dec #(
      .N_MAX  (N_MAX),
      .MAG_LAG(MAG_LAG)
  ) u_tp_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aligned_valid),
      .in_t_m1    (aligned.record.t_m1),
      .in_code    (aligned.record.code),
      .in_short   (aligned.record.short_len),
      .in_beats_m1(aligned.record.beats_m1),
      .in_patterns(aligned.record.patterns),
      .in_syn     (aligned.record.syn),
      .in_syn3    (aligned.record.syn3),
      .in_par     (aligned.record.par),
      .in_lrp     (aligned.lrp),
      .in_mag_line(mag_line),
      .out_valid  (cand_valid),
      .out_cand   (cand)
  );

  // ===========================================================================
  // Bypass line framing
  // ===========================================================================

  // A bypass line that closes at the scan point marks its sol beat, which is
  // beats_m1 stages further on. The mark moves with the beat to the last line
  // buffer stage, where it lets the line out, so a bypass line cut short by a
  // new sol leaves no beat, as a decoded line does.
  localparam int MARK_FIRST = SCAN_AGE + 1;

  logic [REL_AGE:MARK_FIRST] pass_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_mark <= '0;
    end else begin
      pass_mark[MARK_FIRST] <= scan_pass_end && scan.ctx.beats_m1 == '0;
      for (int age = MARK_FIRST + 1; age <= REL_AGE; age++) begin
        pass_mark[age] <= pass_mark[age-1] ||
            (scan_pass_end && age == MARK_FIRST + int'(scan.ctx.beats_m1));
      end
    end
  end

  eng_beat_t             pass_beat;
  logic                  pass_live;
  logic                  pass_now;
  logic                  pass_open;
  logic      [SEQ_W-1:0] pass_open_seq;
  logic                  pass_valid;

  assign pass_beat = line_beat[DEPTH-1];
  assign pass_live  = line_valid[DEPTH-1] && pass_beat.ctx.bypass &&
      !(abort_valid && pass_beat.ctx.seq == abort_seq);
  assign pass_now = pass_beat.sol ? pass_mark[REL_AGE] : pass_open;
  assign pass_valid = pass_live && pass_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open     <= 1'b0;
      pass_open_seq <= '0;
    end else if (pass_live) begin
      pass_open <= pass_now && !pass_beat.eol;
      if (pass_beat.sol) begin
        pass_open_seq <= pass_beat.ctx.seq;
      end
    end else if (abort_valid && pass_open_seq == abort_seq) begin
      pass_open <= 1'b0;
    end
  end

  // ===========================================================================
  // Reliability and output
  // ===========================================================================

  // pz_rel takes its beats from a copy of the last line buffer stage that
  // keeps its value through bypass beats. The copy and its valid bit load a
  // stage ahead, because the lane lookup behind them is among the engine's
  // longest paths.
  logic      rel_valid;
  eng_beat_t rel_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
    end else begin
      rel_valid <= line_valid[DEPTH-2] && !line_beat[DEPTH-2].ctx.bypass &&
          !(abort_valid && line_beat[DEPTH-2].ctx.seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    if (!line_beat[DEPTH-2].ctx.bypass) begin
      rel_beat <= line_beat[DEPTH-2];
    end
  end

  rel_line_t rel_line;

  always_comb begin
    rel_line.seq      = side[TPD_LAT-1].seq;
    rel_line.rule     = side[TPD_LAT-1].rule;
    rel_line.beta     = side[TPD_LAT-1].beta;
    rel_line.gamma    = side[TPD_LAT-1].gamma;
    rel_line.syn_zero = side[TPD_LAT-1].syn_zero;
    rel_line.lrp      = side[TPD_LAT-1].lrp;
    rel_line.cand     = cand;
  end

  pz_rel #(
      .line_t(rel_line_t),
      .beat_t(eng_beat_t),
      .rsp_t (rsp_t)
  ) u_rel (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_valid (side_valid[TPD_LAT-1]),
      .line_req   (rel_line),
      .beat_valid (rel_valid),
      .beat_req   (rel_beat),
      .pass_valid (pass_valid),
      .pass_req   (pass_beat),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .out_valid  (out_valid),
      .out_rsp    (out_rsp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The assertions sample rst_n through disable iff, which the linter reports
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    if (SCAN_AGE < LINE_AGE) $error("pz_hi_engine: pipeline does not fit in L_ENG");
    if (ALPHA_COPIES * COPY_LANES != LANES)
      $error("pz_hi_engine: alpha copies do not split the lanes");
    if (MAG_IDX >= DEPTH || MAG_LAG > TPD_LAT)
      $error("pz_hi_engine: mag read past the line buffer");
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Input framing
  // ---------------------------------------------------------------------------

  logic             in_accept;
  logic             in_open;
  logic [SEQ_W-1:0] in_open_seq;
  logic             in_in_line;
  logic             in_close;
  logic             in_restart;

  assign in_accept  = in_valid && !(abort_valid && in_req.ctx.seq == abort_seq);
  assign in_in_line = in_accept && (in_req.sol || in_open);
  assign in_close   = in_in_line && in_req.eol;
  assign in_restart = in_accept && in_req.sol && in_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open     <= 1'b0;
      in_open_seq <= '0;
    end else if (in_accept) begin
      in_open <= in_in_line && !in_req.eol;
      if (in_req.sol) begin
        in_open_seq <= in_req.ctx.seq;
      end
    end else if (abort_valid && in_open_seq == abort_seq) begin
      in_open <= 1'b0;
    end
  end

  a_in_beats :
  assert property (in_valid |-> int'(in_req.ctx.beats_m1) < B_MAX &&
                   in_req.beat <= in_req.ctx.beats_m1);

  a_in_sol_beat :
  assert property (in_valid && in_req.sol |-> in_req.beat == '0);

  a_in_short_in_code :
  assert property (in_valid |-> int'(in_req.ctx.short_len) < code_k(
      in_req.ctx.code, in_req.ctx.t_m1
  ));

  a_in_eol_beat :
  assert property (in_valid && in_req.eol |-> in_req.beat == in_req.ctx.beats_m1);

  // the beats of a line are consecutive unless the line is aborted
  a_in_consecutive :
  assert property (in_in_line && !in_req.eol |=> in_valid || abort_valid);

  // A sol may cut a line short, and the cut line is dropped.
  a_in_next_beat :
  assert property (in_in_line && !in_req.eol ##1 in_valid && !in_req.sol |-> in_req.beat == $past(
      in_req.beat
  ) + 1'b1);

  // every beat of a line is a bypass beat or none is
  a_in_bypass_line :
  assert property (in_in_line && !in_req.eol ##1 in_valid && !in_req.sol |->
                   in_req.ctx.bypass == $past(
      in_req.ctx.bypass
  ));

  // ---------------------------------------------------------------------------
  // Alpha copies
  // ---------------------------------------------------------------------------

  a_alpha_copies :
  assert property (a1_valid |-> a1_alpha == {ALPHA_COPIES{a1_ctx.hi.alpha}});

  // ---------------------------------------------------------------------------
  // Unit alignment
  // ---------------------------------------------------------------------------

  a_lrp_in_time :
  assert property (record_valid[LRP_LAT-1] |-> lrp_valid);

  a_cand_in_time :
  assert property (side_valid[TPD_LAT-1] |-> cand_valid);

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------

  // Shadow of every accepted beat, marked done once its line has closed. A
  // beat of a closed line that no abort has touched must leave exactly L_ENG
  // cycles after it entered, and nothing else may leave.
  typedef struct packed {
    logic                      valid;
    logic                      open;
    logic                      done;
    logic                      sol;
    logic                      eol;
    logic [BEAT_W-1:0]         beat;
    logic [SEQ_W-1:0]          seq;
    logic [LANES-1:0][R_W-1:0] r;
    logic [LANES-1:0]          shortened;
    logic                      void_line;
    logic                      bypass;
    logic [LANES-1:0]          d;
  } shadow_t;

  function automatic shadow_t shadow_step(input shadow_t entry, input logic close,
                                          input logic restart, input logic kill);
    shadow_t next;
    next       = entry;
    next.valid = entry.valid && !kill;
    // a restart with a one-beat line closes only that new line
    next.done  = entry.done || entry.open && close && !restart;
    next.open  = entry.open && !close && !restart;
    return next;
  endfunction

  shadow_t shadow_in;
  shadow_t shadow[1:L_ENG];

  // Code position of lane i of beat b is n - 32*B + 32*b + i.
  logic [LANES-1:0] in_shortened;

  int in_first_position;

  assign in_first_position = code_n(
      in_req.ctx.code
  ) - LANES * (int'(in_req.ctx.beats_m1) + 1) + LANES * int'(in_req.beat);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_shortened[lane] = in_first_position + lane < int'(in_req.ctx.short_len);
    end
  end

  always_comb begin
    shadow_in.valid     = in_accept;
    shadow_in.open      = in_in_line && !in_req.eol;
    shadow_in.done      = in_close;
    shadow_in.sol       = in_req.sol;
    shadow_in.eol       = in_req.eol;
    shadow_in.beat      = in_req.beat;
    shadow_in.seq       = in_req.ctx.seq;
    shadow_in.r         = in_req.r;
    shadow_in.shortened = in_shortened;
    shadow_in.void_line = in_req.ctx.void_line;
    shadow_in.bypass    = in_req.ctx.bypass;
    shadow_in.d         = in_req.d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= L_ENG; age++) begin
        shadow[age] <= '0;
      end
    end else begin
      shadow[1] <= shadow_in;
      for (int age = 2; age <= L_ENG; age++) begin
        shadow[age] <= shadow_step(shadow[age-1], in_close, in_restart,
                                   abort_valid && shadow[age-1].seq == abort_seq);
      end
    end
  end

  a_exact_latency :
  assert property (shadow[L_ENG].valid && shadow[L_ENG].done |-> out_valid);

  a_no_stray_beat :
  assert property (out_valid |-> shadow[L_ENG].valid && shadow[L_ENG].done &&
                   out_rsp.sol == shadow[L_ENG].sol && out_rsp.eol == shadow[L_ENG].eol &&
                   out_rsp.beat == shadow[L_ENG].beat && out_rsp.seq == shadow[L_ENG].seq &&
                   out_rsp.r == shadow[L_ENG].r);

  a_out_sol_beat :
  assert property (out_valid && out_rsp.sol |-> out_rsp.beat == '0);

  // ---------------------------------------------------------------------------
  // Shortened positions
  // ---------------------------------------------------------------------------

  a_short_not_flipped :
  assert property (out_valid |-> (out_rsp.d & shadow[L_ENG].shortened) == '0);

  // Each lane's result is a bit of a vector that one assertion covers,
  // because the simulator's cost follows the number of assertions.
  logic [LANES-1:0] short_w_max;
  logic [LANES-1:0] short_soft_max;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_short_w
    assign short_w_max[lane] = !shadow[L_ENG].shortened[lane] || out_rsp.w[lane] == W_SHORT;
    assign short_soft_max[lane] = !(shadow[L_ENG].shortened[lane] || shadow[L_ENG].void_line) ||
        out_rsp.soft_value[lane] == SOFT_W'(SOFT_MAX);
  end

  a_short_w_max :
  assert property (out_valid |-> &short_w_max);

  a_short_soft_max :
  assert property (out_valid |-> &short_soft_max);

  // ---------------------------------------------------------------------------
  // Bypass lines
  // ---------------------------------------------------------------------------

  // A bypass beat leaves with its own D, W = 0 and soft value 0, or with the
  // values of a shortened lane or void line. Its timing and R are checked
  // above with every other beat.
  logic [LANES-1:0] out_fixed;
  logic [LANES-1:0] bypass_lane_ok;

  assign out_fixed = shadow[L_ENG].shortened | {LANES{shadow[L_ENG].void_line}};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_bypass
    assign bypass_lane_ok[lane] = out_fixed[lane] ?
        out_rsp.d[lane] == 1'b0 && out_rsp.w[lane] == W_SHORT &&
        out_rsp.soft_value[lane] == SOFT_W'(SOFT_MAX) :
        out_rsp.d[lane] == shadow[L_ENG].d[lane] && out_rsp.w[lane] == '0 &&
        out_rsp.soft_value[lane] == '0;
  end

  a_bypass_beat :
  assert property (out_valid && shadow[L_ENG].bypass |-> &bypass_lane_ok);

  // The units see a line only at the sol beat of a decoded line, at the age
  // that the sol beat has when the line reaches each of them.
  localparam int SIDE_AGE = REL_AGE - REL_LAT;

  a_bypass_no_select_line :
  assert property (select_valid |-> shadow[SCAN_AGE].valid && !shadow[SCAN_AGE].bypass);

  a_bypass_no_decoder_line :
  assert property (aligned_valid |-> shadow[TPD_AGE].valid && shadow[TPD_AGE].sol &&
                   !shadow[TPD_AGE].bypass);

  a_bypass_no_rel_line :
  assert property (side_valid[TPD_LAT-1] |-> shadow[SIDE_AGE].valid && shadow[SIDE_AGE].sol &&
                   !shadow[SIDE_AGE].bypass);

  // The data inputs of the units hold their values while a bypass beat passes.
  a_bypass_select_held :
  assert property (line_valid[SCAN_IDX] && scan.ctx.bypass |-> $stable(
      select_beat
  ) && $stable(
      scan.mag
  ));

  record_t record_head;

  assign record_head = record[0];

  a_bypass_record_held :
  assert property (line_valid[SCAN_IDX] && scan.ctx.bypass |=> $stable(record_head));

  a_rel_copy :
  assert property (rel_valid == (line_valid[DEPTH-1] && !line_beat[DEPTH-1].ctx.bypass) &&
                   (!rel_valid || rel_beat == line_beat[DEPTH-1]));

  a_bypass_rel_held :
  assert property (line_valid[DEPTH-1] && line_beat[DEPTH-1].ctx.bypass |-> $stable(rel_beat));

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
