// =============================================================================
// tb_hi_engine.sv : half-iteration engine against model vectors
// =============================================================================
// verilator coverage_off

module tb_hi_engine
  import pz_pkg::*;
#(
    parameter int    N_MAX = LINK_N_MAX,
    parameter string TEST  = "hi_engine"
);

  localparam int L_ENG   = eng_lat(N_MAX);
  localparam int RING    = 64;
  localparam int DRAIN   = L_ENG + 16;
  localparam int REPORTS = 20;
  localparam int FIELDS  = 26;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  eng_req_t         in_req;
  logic             abort_valid;
  logic [SEQ_W-1:0] abort_seq;
  logic             out_valid;
  eng_rsp_t         out_rsp;

  pz_hi_engine #(
      .N_MAX(N_MAX),
      .req_t(eng_req_t),
      .rsp_t(eng_rsp_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_req     (in_req),
      .abort_valid(abort_valid),
      .abort_seq  (abort_seq),
      .out_valid  (out_valid),
      .out_rsp    (out_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Vector record
  // ===========================================================================

  typedef struct {
    logic                         rst_n;
    logic                         valid;
    eng_req_t                     req;
    logic                         abort_valid;
    logic [SEQ_W-1:0]             abort_seq;
    logic                         expect_out;
    logic [LANES-1:0][W_W-1:0]    w;
    logic [LANES-1:0]             d;
    logic [LANES-1:0][SOFT_W-1:0] soft_value;
    int                           case_id;
  } record_t;

  int      vectors;
  string   vector_path;
  record_t record;
  int      records;

  function automatic bit read_record(output record_t rec);
    logic [31:0] rst_bit, valid_bit, sol, eol, beat, code, short_len, beats_m1, void_line, bypass;
    logic [31:0] patterns, rule, alpha, beta, gamma, seq, abort_bit, abort_value, expect_bit;
    logic [31:0] case_id;
    logic [LANES*R_W-1:0] r_bits;
    logic [LANES*W_W-1:0] w_bits;
    logic [LANES-1:0]     d_bits;
    logic [LANES*W_W-1:0] exp_w;
    logic [LANES-1:0]     exp_d;
    logic [M_SOFT_W-1:0]  exp_soft;
    int count;
    count = $fscanf(vectors,
                    "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                    rst_bit, valid_bit, sol, eol, beat, code, short_len, beats_m1, void_line,
                    bypass, patterns, rule, alpha, beta, gamma, seq, r_bits, w_bits, d_bits,
                    abort_bit, abort_value, expect_bit, exp_w, exp_d, exp_soft, case_id);
    if (count <= 0) return 1'b0;
    if (count != FIELDS) $fatal(1, "tb_hi_engine: record %0d holds %0d fields", records, count);
    rec.rst_n                  = rst_bit[0];
    rec.valid                  = valid_bit[0];
    rec.req.sol                = sol[0];
    rec.req.eol                = eol[0];
    rec.req.beat               = BEAT_W'(beat);
    rec.req.ctx.t_m1           = code[2];
    rec.req.ctx.code           = code_t'(code[1:0]);
    rec.req.ctx.short_len      = SHORT_W'(short_len);
    rec.req.ctx.beats_m1       = BEAT_W'(beats_m1);
    rec.req.ctx.void_line      = void_line[0];
    rec.req.ctx.bypass         = bypass[0];
    rec.req.ctx.patterns       = pat_t'(patterns[1:0]);
    rec.req.ctx.rule           = rule_t'(rule[0]);
    rec.req.ctx.hi.alpha       = ALPHA_W'(alpha);
    rec.req.ctx.hi.beta        = BETA_W'(beta);
    rec.req.ctx.hi.gamma       = GAMMA_W'(gamma);
    rec.req.ctx.seq            = SEQ_W'(seq);
    rec.req.r                  = r_bits;
    rec.req.w                  = w_bits;
    rec.req.d                  = d_bits;
    rec.abort_valid            = abort_bit[0];
    rec.abort_seq              = SEQ_W'(abort_value);
    rec.expect_out             = expect_bit[0];
    rec.w                      = exp_w;
    rec.d                      = exp_d;
    rec.soft_value             = exp_soft;
    rec.case_id                = int'(case_id);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Expected beats by output cycle
  // ===========================================================================

  // A beat in the output register in the abort cycle has left the engine and
  // is still delivered.
  typedef struct {
    bit                        present;
    eng_rsp_t                  rsp;
    int                        case_id;
    int                        record;
  } expect_t;

  expect_t ring          [RING];
  int      cycle;
  bit      running;
  int      checks;
  int      quiet_checks;
  int      errors;
  int      dropped_beats;
  int      reset_cycles;

  task automatic fail(string text);
    errors++;
    if (errors <= REPORTS) $display("ERROR: tb_hi_engine: cycle %0d: %s", cycle, text);
  endtask

  function automatic void clear_ring();
    /*verilator unroll_disable*/
    for (int slot = 0; slot < RING; slot++) ring[slot].present = 1'b0;
  endfunction

  // bookkeeping for the record that the DUT samples at the end of cycle now
  function automatic void schedule(record_t rec, int now, int index);
    expect_t entry;

    if (!rec.rst_n) begin
      clear_ring();
      return;
    end

    if (rec.abort_valid) begin
      for (int out = now + 1; out < now + L_ENG; out++) begin
        if (ring[out%RING].present && ring[out%RING].rsp.seq == rec.abort_seq) begin
          ring[out%RING].present = 1'b0;
          dropped_beats++;
        end
      end
    end

    if (rec.valid && rec.expect_out && !(rec.abort_valid && rec.req.ctx.seq == rec.abort_seq)) begin
      entry.present        = 1'b1;
      entry.rsp.sol        = rec.req.sol;
      entry.rsp.eol        = rec.req.eol;
      entry.rsp.beat       = rec.req.beat;
      entry.rsp.seq        = rec.req.ctx.seq;
      entry.rsp.r          = rec.req.r;
      entry.rsp.w          = rec.w;
      entry.rsp.d          = rec.d;
      entry.rsp.soft_value = rec.soft_value;
      entry.case_id        = rec.case_id;
      entry.record         = index;
      ring[(now+L_ENG)%RING] = entry;
    end else if (rec.valid && rec.expect_out) begin
      dropped_beats++;
    end
  endfunction

  // ===========================================================================
  // Output check, in the middle of every cycle
  // ===========================================================================

  function automatic string lanes_w(logic [LANES-1:0][W_W-1:0] value);
    string            text = "";
    logic [W_W-1:0]   lane_value;
    /*verilator unroll_disable*/
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      lane_value = value[lane];
      text = {text, $sformatf(" %0d", int'(lane_value) - (lane_value[W_W-1] ? 1 << W_W : 0))};
    end
    return text;
  endfunction

  function automatic string lanes_soft(logic [LANES-1:0][SOFT_W-1:0] value);
    string             text = "";
    logic [SOFT_W-1:0] lane_value;
    /*verilator unroll_disable*/
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      lane_value = value[lane];
      text = {text, $sformatf(" %0d", int'(lane_value) - (lane_value[SOFT_W-1] ? 1 << SOFT_W : 0))};
    end
    return text;
  endfunction

  task automatic compare(expect_t entry);
    string where;
    where = $sformatf("case %0d record %0d beat %0d seq %0d", entry.case_id, entry.record,
                      entry.rsp.beat, entry.rsp.seq);
    if ($isunknown(out_rsp)) begin
      fail($sformatf("%s: unknown bits in out_rsp", where));
      return;
    end
    if (out_rsp.sol != entry.rsp.sol || out_rsp.eol != entry.rsp.eol
        || out_rsp.beat != entry.rsp.beat || out_rsp.seq != entry.rsp.seq) begin
      fail($sformatf("%s: framing sol/eol/beat/seq %0b/%0b/%0d/%0d, expected %0b/%0b/%0d/%0d",
                     where, out_rsp.sol, out_rsp.eol, out_rsp.beat, out_rsp.seq, entry.rsp.sol,
                     entry.rsp.eol, entry.rsp.beat, entry.rsp.seq));
    end
    if (out_rsp.r != entry.rsp.r) begin
      fail($sformatf("%s: R %h, expected %h", where, out_rsp.r, entry.rsp.r));
    end
    if (out_rsp.w != entry.rsp.w) begin
      fail($sformatf("%s: W lanes 31..0\n  seen    %s\n  expected%s", where, lanes_w(out_rsp.w),
                     lanes_w(entry.rsp.w)));
    end
    if (out_rsp.d != entry.rsp.d) begin
      fail($sformatf("%s: D %h, expected %h", where, out_rsp.d, entry.rsp.d));
    end
    if (out_rsp.soft_value != entry.rsp.soft_value) begin
      fail($sformatf("%s: soft lanes 31..0\n  seen    %s\n  expected%s", where,
                     lanes_soft(out_rsp.soft_value), lanes_soft(entry.rsp.soft_value)));
    end
    checks++;
  endtask

  always @(negedge clk) begin
    if (running) begin
      expect_t entry;
      entry = ring[cycle%RING];
      ring[cycle%RING].present = 1'b0;
      if (entry.present) begin
        if (out_valid !== 1'b1) begin
          fail($sformatf("case %0d record %0d: beat %0d of seq %0d missing", entry.case_id,
                         entry.record, entry.rsp.beat, entry.rsp.seq));
        end else begin
          compare(entry);
        end
      end else if (out_valid !== 1'b0) begin
        fail($sformatf("unexpected output beat (out_valid %b, seq %0d, beat %0d)", out_valid,
                       out_rsp.seq, out_rsp.beat));
      end else begin
        quiet_checks++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(record_t rec);
    rst_n       <= rec.rst_n;
    in_valid    <= rec.valid;
    in_req      <= rec.req;
    abort_valid <= rec.abort_valid;
    abort_seq   <= rec.abort_seq;
  endtask

  initial begin
    record_t idle;

    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $fatal(1, "tb_hi_engine: no +vectors=<file> given");
    end
    vectors = $fopen(vector_path, "r");
    if (vectors == 0) $fatal(1, "tb_hi_engine: cannot open %s", vector_path);

    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_req      = '0;
    abort_valid = 1'b0;
    abort_seq   = '0;
    clear_ring();
    repeat (3) @(posedge clk);

    cycle   = 0;
    running = 1'b1;
    while (read_record(record)) begin
      @(posedge clk);
      cycle++;
      schedule(record, cycle, records);
      reset_cycles += int'(!record.rst_n);
      drive(record);
      records++;
    end
    $fclose(vectors);

    idle             = record;
    idle.rst_n       = 1'b1;
    idle.valid       = 1'b0;
    idle.abort_valid = 1'b0;
    repeat (DRAIN) begin
      @(posedge clk);
      cycle++;
      schedule(idle, cycle, records);
      drive(idle);
    end
    @(posedge clk);
    running = 1'b0;

    $display("tb_hi_engine: %0d records, %0d beats checked, %0d quiet cycles, %0d beats dropped",
             records, checks, quiet_checks, dropped_beats);
    if (records == 0 || reset_cycles == 0) $fatal(1, "tb_hi_engine: vector file is incomplete");
    if (u_dut.u_lrp_sel.u_lrp_sel_chk.checked_cycles == 0) begin
      fail("pz_lrp_sel_chk checked no cycle out of reset");
    end
    if (errors != 0) $fatal(1, "tb_hi_engine: %0d errors", errors);
    $display("PASS %s checks=%0d", TEST, checks);
    $finish;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_out_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_rsp));

  a_sol_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_rsp.sol |-> out_rsp.beat == 0);

  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_rsp.sol |-> out_rsp.beat != 0);

  a_quiet_in_reset :
  assert property (@(negedge clk) !rst_n |-> !out_valid);

endmodule
