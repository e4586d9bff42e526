// =============================================================================
// tp_dec_bench.sv : pattern decoder stimulus, reference decoder and checks
// =============================================================================
// verilator coverage_off

module tp_dec_bench
  import pz_pkg::*;
#(
    parameter int N_MAX        = LINK_N_MAX,
    parameter int MAG_LAG      = 0,
    parameter int RANDOM_LINES = 3000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int CODES = $clog2(N_MAX) - M_MIN + 1;

  // Field values of the component codes, polynomial with its x^m term
  localparam int FIELD_POLY[4] = '{'h25, 'h5B, 'h83, 'h11D};

  typedef logic [N_MAX-1:0][MAG_W-1:0] mag_line_t;

  typedef enum int {
    SYN_RANDOM,
    SYN_NEAR
  } syn_mode_t;

  typedef struct {
    bit                   reset;
    bit                   valid;
    bit                   from_model;  // expected candidates read with the line
    logic                 t_m1;
    code_t                code;
    int                   short_len;
    int                   beats;
    pat_t                 patterns;
    logic [M_MAX-1:0]     syn;
    logic [M_MAX-1:0]     syn3;
    logic                 par;
    lrp_set_t             lrp;
    mag_line_t            mag_line;
    int                   cases;       // case bits of the model's file
    cand_t [PATTERNS-1:0] cand;
  } line_t;

  typedef struct {
    longint               due;
    bit                   from_model;
    cand_t [PATTERNS-1:0] cand;
  } expect_t;

  line_t                    stimulus    [$];
  expect_t                  expected    [$];

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                     rst_n;
  logic                     in_valid;
  logic                     in_t_m1;
  code_t                    in_code;
  logic      [ SHORT_W-1:0] in_short;
  logic      [  BEAT_W-1:0] in_beats_m1;
  pat_t                     in_patterns;
  logic      [   M_MAX-1:0] in_syn;
  logic      [   M_MAX-1:0] in_syn3;
  logic                     in_par;
  lrp_set_t                 in_lrp;
  mag_line_t                in_mag_line;
  logic                     out_valid;
  cand_t     [PATTERNS-1:0] out_cand;

  pz_tp_dec #(
      .N_MAX  (N_MAX),
      .MAG_LAG(MAG_LAG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_t_m1    (in_t_m1),
      .in_code    (in_code),
      .in_short   (in_short),
      .in_beats_m1(in_beats_m1),
      .in_patterns(in_patterns),
      .in_syn     (in_syn),
      .in_syn3    (in_syn3),
      .in_par     (in_par),
      .in_lrp     (in_lrp),
      .in_mag_line(in_mag_line),
      .out_valid  (out_valid),
      .out_cand   (out_cand)
  );

  // ===========================================================================
  // Field tables, built here from the polynomials
  // ===========================================================================

  int field_power[4][256];
  int field_log  [4][256];

  function automatic void build_field();
    /*verilator unroll_disable*/
    for (int code = 0; code < 4; code++) begin
      int m;
      int value;
      m     = M_MIN + code;
      value = 1;
      for (int e = 0; e < (1 << m) - 1; e++) begin
        field_power[code][e] = value;
        field_log[code][value] = e;
        value = value << 1;
        if ((value >> m) != 0) value = value ^ FIELD_POLY[code];
      end
    end
  endfunction

  // column of H at code position j
  function automatic int column(int code, int j);
    int n;
    n = 32 << code;
    return (j == n - 1) ? 0 : field_power[code][n-2-j];
  endfunction

  // column of H3 at code position j
  function automatic int column3(int code, int j);
    int n;
    n = 32 << code;
    return (j == n - 1) ? 0 : field_power[code][3*(n-2-j)%(n-1)];
  endfunction

  function automatic int field_multiply(int code, int a, int b);
    int order;
    order = (32 << code) - 1;
    if (a == 0 || b == 0) return 0;
    return field_power[code][(field_log[code][a]+field_log[code][b])%order];
  endfunction

  function automatic int field_inverse(int code, int a);
    int order;
    order = (32 << code) - 1;
    return field_power[code][(order-field_log[code][a])%order];
  endfunction

  // ===========================================================================
  // Reference decoder
  // ===========================================================================

  // outcome counts, each of which must be reached
  int count_plain;
  int count_fix_on_flipped;
  int count_fix_on_unflipped;
  int count_fix_extra;
  int count_fix_last;
  int count_reject_short;
  int count_reject_parity;
  int count_reject_invalid;
  int count_no_codeword;
  int count_double;
  int count_reject_trace;
  int count_reject_s3;
  int count_pattern[3];
  int count_code[4];

  function automatic cand_t [PATTERNS-1:0] reference(line_t line, bit count);
    return line.t_m1 ? reference_t2(line, count) : reference_t1(line, count);
  endfunction

  // Case table of a double-error-correcting line, with the root of
  // z^2 + z = c found by search over z of bit 0 clear.
  function automatic cand_t [PATTERNS-1:0] reference_t2(line_t line, bit count);
    cand_t [PATTERNS-1:0] cand;
    int code;
    int n;
    int m;
    int offset;
    int limit;
    int kept;
    code   = int'(line.code);
    n      = 32 << code;
    m      = M_MIN + code;
    offset = n - LANES * line.beats;
    limit  = 4 << int'(line.patterns);
    cand   = '0;
    kept   = 0;
    for (int t = 0; t < limit; t++) begin
      int s1;
      int s3;
      bit q;
      bit uses_invalid;
      int located[$];
      bit shortened;
      s1           = int'(line.syn) & ((1 << m) - 1);
      s3           = int'(line.syn3) & ((1 << m) - 1);
      q            = line.par;
      uses_invalid = 0;
      /*verilator unroll_disable*/
      for (int i = 0; i < LRPS; i++) begin
        if (t[i]) begin
          if (!line.lrp.valid[i]) uses_invalid = 1;
          s1 ^= column(code, offset + int'(line.lrp.pos[i]));
          s3 ^= column3(code, offset + int'(line.lrp.pos[i]));
          q = !q;
        end
      end
      if (uses_invalid) begin
        if (count) count_reject_invalid++;
        continue;
      end

      // Case table
      if (s1 == 0 && s3 == 0) begin
        if (q) located.push_back(n - 1);
      end else if (s1 == 0) begin
        if (count) count_reject_s3++;
        continue;
      end else begin
        int c;
        int root;
        c = field_multiply(code, s3, field_inverse(
                           code, field_multiply(code, s1, field_multiply(code, s1, s1)))) ^ 1;
        if (c == 0) begin
          located.push_back(n - 2 - field_log[code][s1]);
          if (!q) located.push_back(n - 1);
        end else begin
          root = -1;
          for (int z = 2; z < n; z += 2) begin
            if ((field_multiply(code, z, z) ^ z) == c) root = z;
          end
          if (root < 0) begin
            if (count) count_reject_trace++;
            continue;
          end
          if (q) begin
            if (count) count_reject_parity++;
            continue;
          end
          located.push_back(n - 2 - field_log[code][field_multiply(code, s1, root)]);
          located.push_back(n - 2 - field_log[code][field_multiply(code, s1, root)^s1]);
        end
      end
      shortened = 0;
      foreach (located[i]) shortened |= located[i] < line.short_len;
      if (shortened) begin
        if (count) count_reject_short++;
        continue;
      end

      // Folding of each slot into the LRP flips
      cand[t].valid    = 1'b1;
      cand[t].lrp_flip = LRPS'(t);
      foreach (located[i]) begin
        int hit;
        hit = -1;
        /*verilator unroll_disable*/
        for (int k = 0; k < LRPS; k++) begin
          if (line.lrp.valid[k] && offset + int'(line.lrp.pos[k]) == located[i]) hit = k;
        end
        if (hit >= 0) begin
          cand[t].lrp_flip[hit] = !cand[t].lrp_flip[hit];
          if (count && t[hit]) count_fix_on_flipped++;
          if (count && !t[hit]) count_fix_on_unflipped++;
        end else begin
          cand[t].extra[i]     = 1'b1;
          cand[t].extra_pos[i] = POS_W'(located[i] - offset);
          cand[t].metric += MET_W'(line.mag_line[located[i]-offset]);
          if (count) count_fix_extra++;
        end
        if (count && located[i] == n - 1) count_fix_last++;
      end
      if (count && located.size() == 0) count_plain++;
      if (count && located.size() == 2) count_double++;
      /*verilator unroll_disable*/
      for (int i = 0; i < LRPS; i++) begin
        if (cand[t].lrp_flip[i]) cand[t].metric += MET_W'(line.lrp.mag[i]);
      end
      kept++;
    end
    if (count) begin
      if (kept == 0) count_no_codeword++;
      count_pattern[line.patterns]++;
      count_code[code]++;
    end
    return cand;
  endfunction

  function automatic cand_t [PATTERNS-1:0] reference_t1(line_t line, bit count);
    cand_t [PATTERNS-1:0] cand;
    int code;
    int n;
    int m;
    int offset;
    int syn;
    int limit;
    int kept;
    code   = int'(line.code);
    n      = 32 << code;
    m      = M_MIN + code;
    offset = n - LANES * line.beats;
    syn    = int'(line.syn) & ((1 << m) - 1);
    limit  = 4 << int'(line.patterns);
    cand   = '0;
    kept   = 0;
    for (int t = 0; t < limit; t++) begin
      int pattern_syn;
      bit pattern_par;
      bit uses_invalid;
      int corrected;
      int hit;
      pattern_syn  = syn;
      pattern_par  = line.par;
      uses_invalid = 0;
      /*verilator unroll_disable*/
      for (int i = 0; i < LRPS; i++) begin
        if (t[i]) begin
          if (!line.lrp.valid[i]) uses_invalid = 1;
          pattern_syn = pattern_syn ^ column(code, offset + int'(line.lrp.pos[i]));
          pattern_par = !pattern_par;
        end
      end
      if (uses_invalid) begin
        if (count) count_reject_invalid++;
        continue;
      end
      if (pattern_syn == 0 && !pattern_par) begin
        cand[t].valid    = 1'b1;
        cand[t].lrp_flip = LRPS'(t);
        if (count) count_plain++;
      end else if (pattern_par) begin
        corrected = (pattern_syn == 0) ? n - 1 : n - 2 - field_log[code][pattern_syn];
        if (corrected < line.short_len) begin
          if (count) count_reject_short++;
          continue;
        end
        hit = -1;
        /*verilator unroll_disable*/
        for (int i = 0; i < LRPS; i++) begin
          if (line.lrp.valid[i] && offset + int'(line.lrp.pos[i]) == corrected) hit = i;
        end
        cand[t].valid    = 1'b1;
        cand[t].lrp_flip = LRPS'(t);
        if (hit >= 0) begin
          cand[t].lrp_flip[hit] = !cand[t].lrp_flip[hit];
          if (count && t[hit]) count_fix_on_flipped++;
          if (count && !t[hit]) count_fix_on_unflipped++;
        end else begin
          cand[t].extra[0]     = 1'b1;
          cand[t].extra_pos[0] = POS_W'(corrected - offset);
          if (count) count_fix_extra++;
        end
        if (count && corrected == n - 1) count_fix_last++;
      end else begin
        if (count) count_reject_parity++;
        continue;
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < LRPS; i++) begin
        if (cand[t].lrp_flip[i]) cand[t].metric += MET_W'(line.lrp.mag[i]);
      end
      if (cand[t].extra[0]) cand[t].metric += MET_W'(line.mag_line[cand[t].extra_pos[0]]);
      kept++;
    end
    if (count) begin
      if (kept == 0) count_no_codeword++;
      count_pattern[line.patterns]++;
      count_code[code]++;
    end
    return cand;
  endfunction

  // ===========================================================================
  // Line generation
  // ===========================================================================

  function automatic int dimension(int code, bit t_m1 = 0);
    return (32 << code) - (t_m1 ? 2 : 1) * (M_MIN + code) - 1;
  endfunction

  // lrp_count < 0 draws it, and last_lrp puts LRP0 on position n-1.
  function automatic line_t random_line(int code, int short_len, pat_t patterns, int lrp_count,
                                        syn_mode_t syn_mode, bit last_lrp = 0, bit t_m1 = 0);
    line_t line;
    int    n;
    int    m;
    int    offset;
    int    first;
    int    unshortened;
    int    syn;
    int    syn3;
    int    parity;
    int    extra_flips;
    line           = idle_line();
    line.valid     = 1;
    line.t_m1      = t_m1;
    line.code      = code_t'(code);
    line.short_len = short_len;
    line.patterns  = patterns;
    n              = 32 << code;
    m              = M_MIN + code;
    line.beats     = (n - short_len + LANES - 1) / LANES;
    offset         = n - LANES * line.beats;
    first          = short_len - offset;
    unshortened    = n - short_len;

    /*verilator unroll_disable*/
    for (int p = 0; p < N_MAX; p++) line.mag_line[p] = MAG_W'($urandom_range(63));

    // LRPs on distinct unshortened positions, garbage in invalid entries
    if (lrp_count < 0) lrp_count = ($urandom_range(3) == 0) ? $urandom_range(3) : LRPS;
    if (lrp_count > unshortened) lrp_count = unshortened;
    line.lrp = '0;
    /*verilator unroll_disable*/
    for (int i = 0; i < LRPS; i++) begin
      line.lrp.pos[i] = POS_W'($urandom_range(255));
      line.lrp.mag[i] = MAG_W'($urandom_range(63));
    end
    for (int i = 0; i < lrp_count; i++) begin
      bit taken;
      do begin
        line.lrp.pos[i] = POS_W'($urandom_range(LANES * line.beats - 1, first));
        if (i == 0 && last_lrp) line.lrp.pos[i] = POS_W'(LANES * line.beats - 1);
        taken = 0;
        for (int k = 0; k < i; k++) taken |= line.lrp.pos[k] == line.lrp.pos[i];
      end while (taken);
      line.lrp.valid[i] = 1'b1;
      line.mag_line[line.lrp.pos[i]] = line.lrp.mag[i];
    end

    // Near syndromes lie a few flips from a codeword, so that corrections
    // land on LRPs, on other positions and on shortened ones.
    if (syn_mode == SYN_NEAR) begin
      syn    = 0;
      syn3   = 0;
      parity = 0;
      for (int i = 0; i < lrp_count; i++) begin
        if ($urandom_range(1) != 0) begin
          syn ^= column(code, offset + int'(line.lrp.pos[i]));
          syn3 ^= column3(code, offset + int'(line.lrp.pos[i]));
          parity ^= 1;
        end
      end
      extra_flips = $urandom_range(t_m1 ? 3 : 2);
      for (int e = 0; e < extra_flips; e++) begin
        int j;
        j = ($urandom_range(5) == 0) ? n - 1 : $urandom_range(n - 1);
        syn ^= column(code, j);
        syn3 ^= column3(code, j);
        parity ^= 1;
      end
      if ($urandom_range(5) == 0) parity ^= 1;
    end else begin
      syn    = $urandom_range((1 << m) - 1);
      syn3   = $urandom_range((1 << m) - 1);
      parity = $urandom_range(1);
    end

    // A t = 1 line carries a random S3, which its decoding ignores.
    if (!t_m1) syn3 = $urandom_range(255);
    line.syn  = M_MAX'(syn | ((m < M_MAX) ? ($urandom_range(255) << m) & 255 : 0));
    line.syn3 = M_MAX'(syn3 | ((m < M_MAX) ? ($urandom_range(255) << m) & 255 : 0));
    line.par  = parity[0];
    return line;
  endfunction

  function automatic int random_short(int code, bit t_m1 = 0);
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return dimension(code, t_m1) - 1;
      default: return $urandom_range(dimension(code, t_m1) - 1);
    endcase
  endfunction

  function automatic pat_t random_patterns();
    return pat_t'($urandom_range(2));
  endfunction

  function automatic line_t idle_line();
    line_t line;
    line = '{default: 0, code: CODE_32, patterns: PAT_4, cand: '0, lrp: '0, mag_line: '0};
    return line;
  endfunction

  task automatic push_reset();
    line_t line;
    line       = idle_line();
    line.reset = 1;
    stimulus.push_back(line);
  endtask

  task automatic push_idle(int cycles);
    repeat (cycles) stimulus.push_back(idle_line());
  endtask

  // ===========================================================================
  // Lines decoded by the model
  // ===========================================================================

  // Bits of the case mask that each line code must reach, t = 1 codes
  // without the cases of the double-error table
  localparam int CASE_COUNT = 13;
  localparam int CASES_T2 = (1 << CASE_COUNT) - 1;
  localparam int CASES_T1 = CASES_T2 & ~'hF0;

  line_t model_lines  [$];
  int    model_cases  [8];
  int    model_checked;

  function automatic void read_model_lines(string path);
    int                    file;
    logic  [N_MAX*MAG_W:0] value;
    logic  [N_MAX*MAG_W:0] fields[12];
    line_t                 line;
    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $error("N_MAX=%0d: cannot open %s", N_MAX, path);
      return;
    end
    while ($fscanf(
        file, "%h", value
    ) == 1) begin
      fields[0] = value;
      /*verilator unroll_disable*/
      for (int f = 1; f < 12; f++) void'($fscanf(file, "%h", fields[f]));
      line            = idle_line();
      line.valid      = 1;
      line.from_model = 1;
      line.t_m1       = fields[0][0];
      line.code       = code_t'(fields[1][1:0]);
      line.short_len  = int'(fields[2]);
      line.beats      = int'(fields[3]) + 1;
      line.patterns   = pat_t'(fields[4][1:0]);
      line.syn        = M_MAX'(fields[5]);
      line.syn3       = M_MAX'(fields[6]);
      line.par        = fields[7][0];
      line.lrp.valid  = '1;
      line.lrp.pos    = (LRPS * POS_W)'(fields[8]);
      line.lrp.mag    = (LRPS * MAG_W)'(fields[9]);
      line.mag_line   = mag_line_t'(fields[10]);
      line.cases      = int'(fields[11]);
      /*verilator unroll_disable*/
      for (int t = 0; t < PATTERNS; t++) begin
        /*verilator unroll_disable*/
        for (int f = 0; f < 6; f++) void'($fscanf(file, "%h", fields[f]));
        line.cand[t].valid        = fields[0][0];
        line.cand[t].lrp_flip     = LRPS'(fields[1]);
        line.cand[t].extra        = CORR_SLOTS'(fields[2]);
        line.cand[t].extra_pos[1] = POS_W'(fields[3]);
        line.cand[t].extra_pos[0] = POS_W'(fields[4]);
        line.cand[t].metric       = MET_W'(fields[5]);
      end
      model_lines.push_back(line);
    end
    $fclose(file);
    if (model_lines.size() == 0) begin
      errors++;
      $error("N_MAX=%0d: %s holds no line", N_MAX, path);
    end
  endfunction

  // ===========================================================================
  // Scenario
  // ===========================================================================

  task automatic build_scenario();
    line_t line;
    int    found;

    // every code of either t, pattern count and LRP count
    /*verilator unroll_disable*/
    for (int t_m1 = 0; t_m1 < 2; t_m1++) begin
      /*verilator unroll_disable*/
      for (int code = 0; code < CODES; code++) begin
        /*verilator unroll_disable*/
        for (int patterns = 0; patterns < 3; patterns++) begin
          /*verilator unroll_disable*/
          for (int lrps = 0; lrps <= LRPS; lrps++) begin
            repeat (6) begin
              stimulus.push_back(
                  random_line(
                  code, random_short(code, t_m1[0]), pat_t'(patterns), lrps, SYN_NEAR, 0, t_m1[0]));
            end
          end
          stimulus.push_back(random_line(code, 0, pat_t'(patterns), LRPS, SYN_NEAR, 1, t_m1[0]));
          stimulus.push_back(
              random_line(
              code, random_short(code, t_m1[0]), pat_t'(patterns), LRPS, SYN_RANDOM, 1, t_m1[0]));
        end
      end
    end

    // lines where no pattern yields a codeword
    found = 0;
    for (int tries = 0; tries < 20000 && found < 8; tries++) begin
      int code;
      bit any;
      cand_t [PATTERNS-1:0] cand;
      code = $urandom_range(CODES - 1);
      line = random_line(code, dimension(code) - 1 - $urandom_range(3), PAT_16, LRPS, SYN_RANDOM);
      cand = reference(line, 0);
      any  = 0;
      /*verilator unroll_disable*/
      for (int t = 0; t < PATTERNS; t++) any |= cand[t].valid;
      if (!any) begin
        stimulus.push_back(line);
        found++;
      end
    end
    if (found == 0) begin
      errors++;
      $error("N_MAX=%0d: no line without a codeword was found", N_MAX);
    end

    // Lines of the model, back to back and with gaps, reset once among them
    foreach (model_lines[i]) begin
      stimulus.push_back(model_lines[i]);
      if (i >= model_lines.size() / 2 && $urandom_range(5) == 0) push_idle($urandom_range(3, 1));
      if (i == model_lines.size() * 3 / 4) push_reset();
    end

    // reset in mid-traffic, with a line in the first cycle after it
    repeat (4) stimulus.push_back(random_line(CODES - 1, 0, PAT_16, LRPS, SYN_NEAR));
    push_reset();
    stimulus.push_back(random_line(0, 0, PAT_8, LRPS, SYN_NEAR));
    push_reset();
    push_reset();
    stimulus.push_back(random_line(0, 0, PAT_4, LRPS, SYN_NEAR));

    // random lines, mostly back to back
    /*verilator unroll_disable*/
    for (int count = 0; count < RANDOM_LINES; count++) begin
      int code;
      bit t_m1;
      code = $urandom_range(CODES - 1);
      t_m1 = 1'($urandom_range(1));
      stimulus.push_back(random_line(
                         code,
                         random_short(
                             code, t_m1
                         ),
                         random_patterns(),
                         -1,
                         syn_mode_t'($urandom_range(
                             3
                         ) != 0),
                         0,
                         t_m1
                         ));
      if ($urandom_range(7) == 0) push_idle($urandom_range(3, 1));
      if (count == RANDOM_LINES / 2) push_reset();
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  longint edge_count;

  function automatic string show(cand_t cand);
    return $sformatf(
        "valid %b flip %b extra %b pos %0d %0d metric %0d",
        cand.valid,
        cand.lrp_flip,
        cand.extra,
        cand.extra_pos[0],
        cand.extra_pos[1],
        cand.metric
    );
  endfunction

  task automatic check_outputs();
    bit      due;
    expect_t result;
    due = expected.size() > 0 && expected[0].due == edge_count;
    if (out_valid !== due) begin
      errors++;
      $error("N_MAX=%0d edge %0d: out_valid %b, expected %b", N_MAX, edge_count, out_valid, due);
    end
    if (!due) return;
    result = expected.pop_front();
    if (!out_valid) return;
    if (result.from_model) model_checked++;
    /*verilator unroll_disable*/
    for (int t = 0; t < PATTERNS; t++) begin
      checks++;
      if (out_cand[t] !== result.cand[t]) begin
        errors++;
        $error("N_MAX=%0d edge %0d: pattern %0d got %s, expected %s", N_MAX, edge_count, t, show(
               out_cand[t]), show(result.cand[t]));
      end
    end
  endtask

  task automatic check_coverage();
    int counts[$];
    counts = '{
        count_plain,
        count_fix_on_flipped,
        count_fix_on_unflipped,
        count_fix_extra,
        count_fix_last,
        count_reject_short,
        count_reject_parity,
        count_reject_invalid,
        count_no_codeword,
        count_double,
        count_reject_trace,
        count_reject_s3,
        count_pattern[0],
        count_pattern[1],
        count_pattern[2]
    };
    foreach (counts[i]) begin
      if (counts[i] == 0) begin
        errors++;
        $error("N_MAX=%0d: outcome %0d was never reached", N_MAX, i);
      end
    end
    /*verilator unroll_disable*/
    for (int code = 0; code < CODES; code++) begin
      if (count_code[code] == 0) begin
        errors++;
        $error("N_MAX=%0d: code %0d was never sent", N_MAX, code);
      end
    end
    /*verilator unroll_disable*/
    for (int code = 0; code < 8; code++) begin
      int wanted;
      if (code_n(code_t'(code[1:0])) > N_MAX) continue;
      wanted = code >= 4 ? CASES_T2 : CASES_T1;
      if ((model_cases[code] & wanted) != wanted) begin
        errors++;
        $error("N_MAX=%0d: model lines of code %0d missed cases %h", N_MAX, code,
               wanted & ~model_cases[code]);
      end
    end
    $display("N_MAX=%0d: %0d lines of the model checked", N_MAX, model_checked);
    $display("N_MAX=%0d: plain %0d, fix on flipped %0d, on unflipped %0d, extra %0d, at n-1 %0d",
             N_MAX, count_plain, count_fix_on_flipped, count_fix_on_unflipped, count_fix_extra,
             count_fix_last);
    $display("N_MAX=%0d: rejected shortened %0d, parity %0d, invalid LRP %0d, no codeword %0d",
             N_MAX, count_reject_short, count_reject_parity, count_reject_invalid,
             count_no_codeword);
    $display("N_MAX=%0d: two corrections %0d, rejected trace 1 %0d, S3 alone %0d", N_MAX,
             count_double, count_reject_trace, count_reject_s3);
  endtask

  // ===========================================================================
  // Driver
  // ===========================================================================

  // The magnitudes of a line follow it by MAG_LAG cycles.
  mag_line_t mag_history[$];

  task automatic drive(line_t line);
    mag_history.push_front(line.mag_line);
    if (mag_history.size() > MAG_LAG + 1) void'(mag_history.pop_back());
    rst_n       <= !line.reset;
    in_valid    <= line.valid;
    in_t_m1     <= line.t_m1;
    in_code     <= line.code;
    in_short    <= SHORT_W'(line.short_len);
    in_beats_m1 <= BEAT_W'(line.beats - 1);
    in_patterns <= line.patterns;
    in_syn      <= line.syn;
    in_syn3     <= line.syn3;
    in_par      <= line.par;
    in_lrp      <= line.lrp;
    in_mag_line <= mag_history[mag_history.size()-1];
  endtask

  // Model of a line sampled at edge `sample`. A reset loses every line in
  // flight.
  task automatic model_line(line_t line, longint sample);
    expect_t result;
    if (line.reset) begin
      expected.delete();
      return;
    end
    if (!line.valid) return;
    result.due        = sample + longint'(TPD_LAT);
    result.from_model = line.from_model;
    if (line.from_model) begin
      result.cand = line.cand;
      model_cases[{line.t_m1, line.code}] |= line.cases;
    end else begin
      result.cand = reference(line, 1);
    end
    expected.push_back(result);
  endtask

  initial begin
    line_t line;
    string vector_folder;
    done                   = 1'b0;
    checks                 = 0;
    errors                 = 0;
    edge_count             = 0;
    count_plain            = 0;
    count_fix_on_flipped   = 0;
    count_fix_on_unflipped = 0;
    count_fix_extra        = 0;
    count_fix_last         = 0;
    count_reject_short     = 0;
    count_reject_parity    = 0;
    count_reject_invalid   = 0;
    count_no_codeword      = 0;
    count_double           = 0;
    count_reject_trace     = 0;
    count_reject_s3        = 0;
    count_pattern          = '{default: 0};
    count_code             = '{default: 0};
    model_cases            = '{default: 0};
    model_checked          = 0;
    build_field();
    if ($value$plusargs("vectors=%s", vector_folder)) begin
      read_model_lines($sformatf("%s/lines_%0d.vec", vector_folder, N_MAX));
    end else begin
      errors++;
      $error("N_MAX=%0d: +vectors=FOLDER is missing", N_MAX);
    end
    line       = idle_line();
    line.reset = 1;
    drive(line);
    repeat (3) @(posedge clk);

    build_scenario();
    while (stimulus.size() > 0 || expected.size() > 0) begin
      @(posedge clk);
      edge_count++;
      check_outputs();
      if (stimulus.size() > 0) begin
        line = stimulus.pop_front();
      end else begin
        line = idle_line();
      end
      drive(line);
      model_line(line, edge_count + 1);
    end

    repeat (TPD_LAT + 2) begin
      @(posedge clk);
      edge_count++;
      check_outputs();
    end
    check_coverage();
    done = 1'b1;
  end

endmodule
