// =============================================================================
// tb_enc.sv : encoder unit testbench against model grid beats
// =============================================================================

module tb_enc
  import pz_pkg::*;
#(
    parameter int    N_MAX = LINK_N_MAX,
    parameter string TEST  = "enc"
);

  localparam int WORD_W  = 32;
  localparam int REPORTS = 20;
  localparam int STALL_LIMIT = 20000;
  localparam int L_ENC   = 8;  // start accepted by an idle encoder to its first grid beat

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                clk;
  logic                rst_n;
  logic                s_axis_info_tvalid;
  logic                s_axis_info_tready;
  logic [WORD_W-1:0]   s_axis_info_tdata;
  logic                s_axis_info_tuser;
  logic                m_axis_code_tvalid;
  logic                m_axis_code_tready;
  logic [WORD_W-1:0]   m_axis_code_tdata;
  logic                m_axis_code_tuser;
  logic                m_axis_code_tlast;
  pz_cfg_t             enc_cfg_blk;
  logic                enc_blk_start;
  logic                enc_blk_done;
  logic                enc_error;
  logic                enc_discard;

  pz_enc #(
      .N_MAX(N_MAX)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_info_tvalid(s_axis_info_tvalid),
      .s_axis_info_tready(s_axis_info_tready),
      .s_axis_info_tdata (s_axis_info_tdata),
      .s_axis_info_tuser (s_axis_info_tuser),
      .m_axis_code_tvalid(m_axis_code_tvalid),
      .m_axis_code_tready(m_axis_code_tready),
      .m_axis_code_tdata (m_axis_code_tdata),
      .m_axis_code_tuser (m_axis_code_tuser),
      .m_axis_code_tlast (m_axis_code_tlast),
      .cfg_blk           (enc_cfg_blk),
      .enc_blk_start     (enc_blk_start),
      .enc_blk_done      (enc_blk_done),
      .enc_error         (enc_error),
      .enc_discard       (enc_discard)
  );

  // rst_n falls before the first clock edge, so the flops start reset and not random
  // zero syndromes of every block, with the setting of the block on the bus
  code_cfg_t chk_row;
  code_cfg_t chk_col;

  pz_enc_syndrome_chk #(
      .N_MAX(N_MAX)
  ) u_syndrome_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (m_axis_code_tvalid),
      .tready (m_axis_code_tready),
      .tdata  (m_axis_code_tdata),
      .tuser  (m_axis_code_tuser),
      .tlast  (m_axis_code_tlast),
      .row_cfg(chk_row),
      .col_cfg(chk_col)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Case files
  // ===========================================================================

  typedef struct {
    bit                reset;
    int                idle;
    logic [WORD_W-1:0] idle_cfg;
    bit                sob;
    logic [WORD_W-1:0] data;
    logic [WORD_W-1:0] cfg;
    bit                prompt;
    bit                marked;
    bit                discard;
    int                cycles;
    bit                held;
  } item_t;

  typedef struct {
    logic [WORD_W-1:0] data;
    logic              user;
    logic              last;
    int                epoch;
    int                block;
  } code_beat_t;

  string      case_path;
  item_t      items[$];
  code_beat_t expected[$];
  logic [31:0] sink_state;
  int         sink_percent;
  bit         throughput;
  int         ready_bound;
  int         want_starts;
  int         want_errors;
  int         want_discards;

  task automatic read_stim(string path);
    int          file;
    int          count;
    string       kind;
    logic [31:0] f[8];
    item_t       item;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_enc: cannot open %s", path);
    forever begin
      count = $fscanf(file, "%s", kind);
      if (count <= 0) break;
      item = '{default: 0};
      case (kind)
        "sink": begin
          count = $fscanf(file, "%h %h\n", f[0], f[1]);
          sink_state   = f[0];
          sink_percent = int'(f[1]);
        end
        "throughput": begin
          count = $fscanf(file, "%h %h\n", f[0], f[1]);
          throughput  = f[0][0];
          ready_bound = int'(f[1]);
        end
        "b": begin
          count = $fscanf(file, "%h %h %h %h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4], f[5],
                          f[6], f[7]);
          if (count != 8) $fatal(1, "tb_enc: beat item holds %0d fields", count);
          item.idle     = int'(f[0]);
          item.idle_cfg = f[1];
          item.sob      = f[2][0];
          item.data     = f[3];
          item.cfg      = f[4];
          item.prompt   = f[5][0];
          item.marked   = f[6][0];
          item.discard  = f[7][0];
          items.push_back(item);
        end
        "r": begin
          count = $fscanf(file, "%h %h\n", f[0], f[1]);
          if (count != 2) $fatal(1, "tb_enc: reset item holds %0d fields", count);
          item.reset  = 1'b1;
          item.cycles = int'(f[0]);
          item.held   = f[1][0];
          items.push_back(item);
        end
        default: $fatal(1, "tb_enc: unknown stimulus line %s", kind);
      endcase
    end
    $fclose(file);
  endtask

  task automatic read_expected(string path);
    int          file;
    int          count;
    string       kind;
    logic [31:0] f[5];
    code_beat_t  beat;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_enc: cannot open %s", path);
    forever begin
      count = $fscanf(file, "%s", kind);
      if (count <= 0) break;
      if (kind == "o") begin
        count = $fscanf(file, "%h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4]);
        if (count != 5) $fatal(1, "tb_enc: expected beat holds %0d fields", count);
        beat.data  = f[0];
        beat.user  = f[1][0];
        beat.last  = f[2][0];
        beat.epoch = int'(f[3]);
        beat.block = int'(f[4]);
        expected.push_back(beat);
      end else if (kind == "n") begin
        count = $fscanf(file, "%h %h %h\n", f[0], f[1], f[2]);
        want_starts   = int'(f[0]);
        want_errors   = int'(f[1]);
        want_discards = int'(f[2]);
      end else begin
        $fatal(1, "tb_enc: unknown expected line %s", kind);
      end
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Source, sink and reset
  // ===========================================================================

  int  cycle;
  bit  running;
  bit  fresh;
  int  idle_left;
  int  reset_left;
  int  present_cycle;
  int  after_reset_cycle;
  bit  accept_seen;
  bit  source_done;

  function automatic pz_cfg_t setting(logic [WORD_W-1:0] word);
    pz_cfg_t cfg;
    cfg               = '0;
    cfg.enc_row.t_m1      = word[2];
    cfg.enc_row.code      = code_t'(word[1:0]);
    cfg.enc_row.short_len = word[15:8];
    cfg.enc_col.t_m1      = word[18];
    cfg.enc_col.code      = code_t'(word[17:16]);
    cfg.enc_col.short_len = word[31:24];

    // decoder fields are not the encoder's and carry noise
    cfg.row.t_m1      = word[18];
    cfg.col.t_m1      = word[2];
    cfg.row.code      = code_t'(word[17:16]);
    cfg.col.code      = code_t'(word[1:0]);
    cfg.row.short_len = word[31:24];
    cfg.col.short_len = word[15:8];
    return cfg;
  endfunction

  function automatic bit sink_ready();
    sink_state ^= sink_state << 13;
    sink_state ^= sink_state >> 17;
    sink_state ^= sink_state << 5;
    return (sink_state % 100) < sink_percent;
  endfunction

  task automatic present(item_t item);
    s_axis_info_tvalid <= 1'b1;
    s_axis_info_tuser  <= item.sob;
    s_axis_info_tdata  <= item.data;
    enc_cfg_blk        <= setting(item.cfg);
  endtask

  task automatic hold_idle(logic [WORD_W-1:0] word);
    s_axis_info_tvalid <= 1'b0;
    s_axis_info_tuser  <= 1'b1;
    s_axis_info_tdata  <= ~s_axis_info_tdata;
    enc_cfg_blk        <= setting(word);
  endtask

  // drive cycle `cycle` from the handshake at the edge that began it
  task automatic step();
    item_t item;
    m_axis_code_tready <= sink_ready();
    if (accept_seen) begin
      void'(items.pop_front());
      fresh       = 1'b1;
      accept_seen = 1'b0;
    end
    if (items.size() == 0) begin
      rst_n <= 1'b1;
      hold_idle(32'h0);
      source_done = 1'b1;
      return;
    end
    item = items[0];

    if (item.reset) begin
      if (fresh) begin
        reset_left = item.cycles;
        fresh      = 1'b0;
      end
      rst_n <= 1'b0;
      if (item.held && items.size() > 1) present(items[1]);
      else hold_idle(32'h0);
      reset_left--;
      if (reset_left == 0) begin
        void'(items.pop_front());
        fresh             = 1'b1;
        after_reset_cycle = cycle + 1;
      end
      return;
    end

    rst_n <= 1'b1;
    if (fresh) begin
      idle_left     = item.idle;
      fresh         = 1'b0;
      present_cycle = -1;
    end
    if (idle_left > 0) begin
      idle_left--;
      hold_idle(item.idle_cfg);
      return;
    end
    if (present_cycle < 0) present_cycle = cycle;
    present(item);
  endtask

  // ===========================================================================
  // Checks in the middle of every cycle
  // ===========================================================================

  int   checks;
  int   errors;
  logic rst_q;
  int   epoch;
  int   starts;
  int   error_pulses;
  int   discard_pulses;
  int   discards_taken;
  int   marked_seen;
  int   dones;
  int   last_progress;
  int   first_accept;
  int   last_accept;
  int   ready_low;
  int   first_out;
  int   out_beats;
  int   start_cycle[int];
  logic [WORD_W-1:0] block_setting[int];
  int   latency_min;
  int   latency_max;
  int   prompt_checks;
  int   idle_start;
  int   idle_starts;
  bit   marked_now;

  task automatic fail(string text);
    errors++;
    if (errors <= REPORTS) $display("ERROR: tb_enc: cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_true(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endtask

  // every earlier block has left the encoder
  function automatic bit drained();
    return expected.size() == 0 || expected[0].block >= starts;
  endfunction

  task automatic lose_block();
    int block;
    block = -1;
    while (expected.size() != 0 && expected[0].epoch == epoch) begin
      if (block < 0) block = expected[0].block;
      expect_true(expected[0].block == block && block == starts - 1,
                  $sformatf("block %0d lost in reset although the last block started is %0d",
                            expected[0].block, starts - 1));
      void'(expected.pop_front());
    end
    epoch++;
  endtask

  task automatic check_source();
    item_t item;
    bit    accept;
    if (items.size() == 0 || items[0].reset) return;
    item   = items[0];
    accept = s_axis_info_tvalid && s_axis_info_tready === 1'b1;

    if (s_axis_info_tvalid && present_cycle == cycle) begin
      if (item.marked) begin
        marked_seen++;
        marked_now = 1'b1;
        expect_true(s_axis_info_tready === 1'b0,
                    "start-of-block inside a block accepted before the block was filled");
      end else if (item.discard && cycle != after_reset_cycle) begin
        prompt_checks++;
        expect_true(s_axis_info_tready === 1'b1, "beat outside a block not taken at once");
      end else if (item.prompt && drained() && cycle != after_reset_cycle) begin
        prompt_checks++;
        expect_true(s_axis_info_tready === 1'b1, "idle encoder does not take a beat at once");
      end
    end
    if (s_axis_info_tvalid && cycle == after_reset_cycle + 1 && present_cycle == after_reset_cycle
        && item.prompt && !item.marked) begin
      prompt_checks++;
      expect_true(s_axis_info_tready === 1'b1,
                  "beat presented in the first cycle after reset not taken in the second");
    end

    if (throughput && first_accept >= 0 && s_axis_info_tvalid && s_axis_info_tready !== 1'b1) begin
      ready_low++;
    end
    expect_true(enc_blk_start === (accept && item.sob),
                $sformatf("enc_blk_start %b with beat accepted %b, start-of-block %b",
                          enc_blk_start, accept, item.sob));
    if (accept) begin
      last_progress = cycle;
      if (first_accept < 0) first_accept = cycle;
      last_accept = cycle;
      if (item.sob) begin
        if (drained()) idle_start = cycle;
        start_cycle[starts]   = cycle;
        block_setting[starts] = item.cfg;
        starts++;
      end
      if (item.discard) discards_taken++;
      accept_seen = 1'b1;
    end
  endtask

  // the first grid beat of a block started on an idle encoder is valid L_ENC cycles later
  task automatic check_idle_start();
    if (idle_start < 0 || cycle <= idle_start) return;
    if (cycle < idle_start + L_ENC) begin
      expect_true(m_axis_code_tvalid === 1'b0, "grid beat valid before L_ENC after an idle start");
    end else begin
      expect_true(m_axis_code_tvalid === 1'b1 && m_axis_code_tuser === 1'b1,
                  $sformatf("first grid beat not valid L_ENC = %0d cycles after an idle start", L_ENC));
      idle_starts++;
      idle_start = -1;
    end
  endtask

  task automatic check_sink();
    code_beat_t beat;
    pz_cfg_t    cfg;
    if (expected.size() != 0 && block_setting.exists(expected[0].block)) begin
      cfg     = setting(block_setting[expected[0].block]);
      chk_row = cfg.enc_row;
      chk_col = cfg.enc_col;
    end
    if (m_axis_code_tvalid !== 1'b1 || m_axis_code_tready !== 1'b1) begin
      expect_true(enc_blk_done === 1'b0, "enc_blk_done without a last grid beat");
      if (throughput && first_out >= 0 && expected.size() != 0) begin
        fail("output bubble with the source always valid and the sink ready");
      end
      return;
    end
    last_progress = cycle;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected grid beat %h", m_axis_code_tdata));
      return;
    end
    beat = expected.pop_front();
    out_beats++;
    if (first_out < 0) first_out = cycle;
    expect_true(beat.epoch == epoch, $sformatf("beat of block %0d after its reset", beat.block));
    expect_true(m_axis_code_tdata === beat.data && m_axis_code_tuser === beat.user
                && m_axis_code_tlast === beat.last,
                $sformatf("block %0d grid beat %h user %b last %b, expected %h %b %b", beat.block,
                          m_axis_code_tdata, m_axis_code_tuser, m_axis_code_tlast, beat.data,
                          beat.user, beat.last));
    expect_true(enc_blk_done === beat.last,
                $sformatf("enc_blk_done %b on a beat with tlast %b", enc_blk_done, beat.last));
    if (beat.last) dones++;
    if (beat.user && start_cycle.exists(beat.block)) begin
      latency_min = cycle - start_cycle[beat.block] < latency_min ?
          cycle - start_cycle[beat.block] : latency_min;
      latency_max = cycle - start_cycle[beat.block] > latency_max ?
          cycle - start_cycle[beat.block] : latency_max;
    end
  endtask

  always @(negedge clk) begin
    if (running) begin
      if (!rst_n) begin
        if (rst_q) lose_block();
        idle_start = -1;
        expect_true(s_axis_info_tready === 1'b0 && m_axis_code_tvalid === 1'b0,
                    "a port offers a transfer in reset");
        expect_true(!enc_blk_start && !enc_blk_done && !enc_error && !enc_discard,
                    "an event pulses in reset");
      end else begin
        if (!rst_q) begin
          expect_true(s_axis_info_tready === 1'b0,
                      "s_axis_info_tready high before the first edge out of reset");
        end
        if ($isunknown({s_axis_info_tready, m_axis_code_tvalid, enc_blk_start, enc_blk_done,
                        enc_error, enc_discard})) begin
          fail("encoder control output unknown");
        end
        marked_now = 1'b0;
        check_idle_start();
        check_source();
        check_sink();
        expect_true(enc_error === marked_now,
                    $sformatf("enc_error %b where a start-of-block inside a block is %0s", enc_error,
                              marked_now ? "first presented" : "not first presented"));
        if (enc_error === 1'b1) error_pulses++;
        if (enc_discard === 1'b1) discard_pulses++;
        expect_true(error_pulses <= marked_seen, "enc_error with no start-of-block inside a block");
        expect_true(discard_pulses <= discards_taken, "enc_discard with no beat discarded");
      end
    end
  end

  always @(posedge clk) rst_q <= rst_n;

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("vectors=%s", case_path)) begin
      $fatal(1, "tb_enc: no +vectors=<case path without suffix> given");
    end
    sink_percent = 100;
    sink_state   = 32'h1;
    read_stim({case_path, ".stim"});
    read_expected({case_path, ".exp"});

    s_axis_info_tvalid = 1'b0;
    s_axis_info_tuser  = 1'b0;
    s_axis_info_tdata  = '0;
    m_axis_code_tready = 1'b0;
    enc_cfg_blk        = '0;
    chk_row            = '0;
    chk_col            = '0;
    fresh              = 1'b1;
    present_cycle      = -1;
    after_reset_cycle  = 0;
    first_accept       = -1;
    first_out          = -1;
    latency_min        = 1 << 30;
    latency_max        = -1;
    idle_start         = -1;
    repeat (4) @(posedge clk);

    // opening reset, released as a reset item would be
    cycle   = -1;
    running = 1'b1;
    after_reset_cycle = 0;
    // stop once the report limit is reached, because a broken encoder can run on for hours
    while ((!source_done || expected.size() != 0) && cycle - last_progress < STALL_LIMIT
           && errors <= REPORTS) begin
      @(posedge clk);
      cycle++;
      step();
    end
    repeat (8) @(posedge clk);
    running = 1'b0;

    if (items.size() != 0) fail($sformatf("%0d source items never taken", items.size()));
    if (expected.size() != 0) begin
      fail($sformatf("%0d expected grid beats never left, next of block %0d", expected.size(),
                     expected[0].block));
    end
    expect_true(starts == want_starts,
                $sformatf("%0d blocks started, model %0d", starts, want_starts));
    expect_true(error_pulses == want_errors,
                $sformatf("%0d enc_error pulses, model %0d", error_pulses, want_errors));
    expect_true(discard_pulses == want_discards,
                $sformatf("%0d enc_discard pulses, model %0d", discard_pulses, want_discards));
    if (throughput) begin
      expect_true(ready_low <= ready_bound,
                  $sformatf("s_axis_info_tready low in %0d cycles with the source valid, bound %0d",
                            ready_low, ready_bound));
    end
    $display("MEASURED enc latency=%0d..%0d out_beats=%0d span=%0d ready_low=%0d/%0d", latency_min,
             latency_max, out_beats, first_out >= 0 ? last_progress - first_out + 1 : 0,
             ready_low, ready_bound);
    $display("tb_enc: %0d cycles, %0d grid beats, %0d blocks done, %0d starts, %0d prompt checks, %0d idle starts",
             cycle + 1, out_beats, dones, starts, prompt_checks, idle_starts);
    if (out_beats == 0) $fatal(1, "tb_enc: the case checked no grid beat");
    if (errors != 0) $fatal(1, "tb_enc: %0d errors", errors);
    $display("PASS %s checks=%0d", TEST, checks);
    $finish;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid |-> !$isunknown({m_axis_code_tdata, m_axis_code_tuser, m_axis_code_tlast}));

  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid && !m_axis_code_tready |=> m_axis_code_tvalid
      && $stable(m_axis_code_tdata) && $stable(m_axis_code_tuser) && $stable(m_axis_code_tlast));

endmodule
