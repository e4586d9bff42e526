// =============================================================================
// tb_tpd_locator.sv : locator against the model, every syndrome
// =============================================================================
// verilator coverage_off

module tb_tpd_locator;

  import pz_pkg::*;
  import pz_eng_pkg::*;

  localparam int N_MAX = TERM_N_MAX;

  typedef struct {
    logic [2:0]                       code;
    logic [SHORT_W-1:0]               short_len;
    logic [M_MAX-1:0]                 syn1;
    logic [M_MAX-1:0]                 syn3;
    logic                             par;
    logic                             ok;
    logic [CORR_SLOTS-1:0]            corr_on;
    logic [CORR_SLOTS-1:0][POS_W-1:0] corr_pos;
  } case_t;

  logic                              clk;
  code_t                             code;
  logic                              t_m1;
  logic  [   SHORT_W-1:0]            short_len;
  logic  [     M_MAX-1:0]            syn1;
  logic  [     M_MAX-1:0]            syn3;
  logic                              par;
  logic                              ok;
  logic  [CORR_SLOTS-1:0]            corr_on;
  logic  [CORR_SLOTS-1:0][POS_W-1:0] corr_pos;

  initial clk = 1'b0;
  always #1 clk = !clk;

  pz_tpd_locator #(
      .N_MAX(N_MAX)
  ) u_dut (
      .clk      (clk),
      .code     (code),
      .t_m1     (t_m1),
      .short_len(short_len),
      .syn1     (syn1),
      .syn3     (syn3),
      .par      (par),
      .ok       (ok),
      .corr_on  (corr_on),
      .corr_pos (corr_pos)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  case_t cases[$];

  function automatic void read_cases(string path);
    int    file;
    int    count;
    case_t entry;
    int    values[9];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      count = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h\n",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8]
      );
      if (count != 9) break;
      entry.code        = 3'(values[0]);
      entry.short_len   = SHORT_W'(values[1]);
      entry.syn1        = M_MAX'(values[2]);
      entry.syn3        = M_MAX'(values[3]);
      entry.par         = values[4][0];
      entry.ok          = values[5][0];
      entry.corr_on     = CORR_SLOTS'(values[6]);
      entry.corr_pos[0] = POS_W'(values[7]);
      entry.corr_pos[1] = POS_W'(values[8]);
      cases.push_back(entry);
    end
    $fclose(file);
  endfunction

  // ===========================================================================
  // Driver and checks
  // ===========================================================================

  int checks;
  int errors;
  int single_slot;
  int double_slot;
  int rejected;

  initial begin
    string path;
    case_t result;
    checks      = 0;
    errors      = 0;
    single_slot = 0;
    double_slot = 0;
    rejected    = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=FOLDER is missing");
    read_cases({path, "/locator.vec"});
    $display("%0d locator cases", cases.size());

    // LOC_LAT cycles after the last case drain the pipeline
    for (int i = 0; i < cases.size() + LOC_LAT; i++) begin
      @(negedge clk);
      if (i < cases.size()) begin
        {t_m1, code} = cases[i].code;
        short_len    = cases[i].short_len;
        syn1         = cases[i].syn1;
        syn3         = cases[i].syn3;
        par          = cases[i].par;
      end
      if (i >= LOC_LAT) begin
        result = cases[i-LOC_LAT];
        checks++;
        if (ok !== result.ok || corr_on !== result.corr_on || corr_pos !== result.corr_pos) begin
          errors++;
          if (errors <= 20) begin
            $error(
                "code %0d s %0d S1 %h S3 %h Q %b: got ok %b on %b pos %0d %0d, expected %b %b %0d %0d",
                result.code, result.short_len, result.syn1, result.syn3, result.par, ok, corr_on,
                corr_pos[0], corr_pos[1], result.ok, result.corr_on, result.corr_pos[0],
                result.corr_pos[1]);
          end
        end
        if (!result.ok) rejected++;
        else if (result.corr_on == 2'b11) double_slot++;
        else if (result.corr_on == 2'b01) single_slot++;
      end
    end

    $display("%0d checks, %0d errors: %0d rejected, %0d one slot, %0d two slots", checks, errors,
             rejected, single_slot, double_slot);
    if (errors == 0 && checks > 0 && rejected > 0 && single_slot > 0 && double_slot > 0) begin
      $display("PASS tpd_locator checks=%0d", checks);
    end else begin
      $error("FAIL tpd_locator");
    end
    $finish;
  end

endmodule
