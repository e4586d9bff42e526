// =============================================================================
// tb_term_top.sv : terminal build top against model frames
// =============================================================================

module tb_term_top
  import pz_pkg::*;
#(
    parameter int    N_MAX = TERM_N_MAX,
    parameter string NAME  = "term_top"
);

  localparam int S_DATA_W    = LANES * R_W;
  localparam int M_DATA_W    = 32;
  localparam int APB_ADDR_W  = 12;
  localparam int APB_DATA_W  = 32;
  localparam int REPORTS     = 20;
  localparam int STIM_FIELDS = 14;
  localparam int EXP_FIELDS  = 5;
  localparam int WIN_FIELDS  = 4;
  localparam int WINDOWS     = 64;
  localparam int TAG_LSB     = 32;
  localparam int ITER_LSB    = 97;
  localparam int EXP_USER_W  = 101;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [  S_DATA_W-1:0]   s_axis_tdata;
  logic [  S_USER_W-1:0]   s_axis_tuser;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic [  M_DATA_W-1:0]   m_axis_tdata;
  logic                    m_axis_tlast;
  logic [  M_USER_W-1:0]   m_axis_tuser;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [           3:0]   pstrb;
  logic [           2:0]   pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    irq;

  // The shipped size takes no parameter override, because the gate-level run puts
  // the netlist, which has no parameters, in place of the top.
  if (N_MAX == TERM_N_MAX) begin : g_shipped
    pz_term_top u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata (s_axis_tdata),
        .s_axis_tuser (s_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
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
        .irq          (irq)
    );
  end else begin : g_reduced
    pz_term_top #(
        .N_MAX(N_MAX)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata (s_axis_tdata),
        .s_axis_tuser (s_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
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
        .irq          (irq)
    );
  end

  // rst_n falls before the first clock edge, so the flops start reset and not random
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

  typedef enum int {
    APB_NONE  = 0,
    APB_WRITE = 1,
    APB_READ  = 2
  } apb_op_t;

  typedef enum int {
    IRQ_ANY  = 0,
    IRQ_LOW  = 1,
    IRQ_HIGH = 2
  } irq_check_t;

  typedef struct {
    logic                  rst_n;
    logic                  tvalid;
    logic [S_USER_W-1:0]   tuser;
    logic [S_DATA_W-1:0]   tdata;
    logic                  tready;
    apb_op_t               op;
    int                    waits;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] mask;
    irq_check_t            irq;
    logic                  s_ready;
    int                    window;
    logic [31:0]           marks;
  } stim_t;

  typedef struct {
    int                    cycle;
    logic [  M_DATA_W-1:0] data;
    logic                  last;
    logic [EXP_USER_W-1:0] user;
    logic [          31:0] info;
  } transfer_t;

  // measuring window: its blocks' latency and the input rate between its starts
  typedef struct {
    int iterations;
    int latency;
    bit measure;
    int first_start;
    int last_start;
    int base_beats;
    int span_beats;
    int starts;
    int frames;
    int latency_min;
    int latency_max;
  } window_t;

  typedef struct {
    int cycle;
    int window;
  } start_t;

  string     case_path;
  int        stim_file;
  transfer_t expected[$];
  window_t   windows[WINDOWS];
  start_t    starts[logic [TAG_W-1:0]];

  function automatic bit read_stim(output stim_t rec);
    logic [31:0] rst_bit, valid_bit, ready_bit, op, addr, irq_check, s_ready, window, marks;
    logic [S_USER_W-1:0] tuser;
    logic [S_DATA_W-1:0] tdata;
    logic [APB_DATA_W-1:0] wdata, rdata, mask;
    int count;
    count = $fscanf(stim_file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", rst_bit,
                    valid_bit, tuser, tdata, ready_bit, op, addr, wdata, rdata, mask, irq_check,
                    s_ready, window, marks);
    if (count <= 0) return 1'b0;
    if (count != STIM_FIELDS) $fatal(1, "tb_term_top: stimulus line holds %0d fields", count);
    rec.rst_n   = rst_bit[0];
    rec.tvalid  = valid_bit[0];
    rec.tuser   = tuser;
    rec.tdata   = tdata;
    rec.tready  = ready_bit[0];
    rec.op      = apb_op_t'(op[3:0]);
    rec.waits   = int'(op[31:4]);
    rec.addr    = APB_ADDR_W'(addr);
    rec.wdata   = wdata;
    rec.rdata   = rdata;
    rec.mask    = mask;
    rec.irq     = irq_check_t'(irq_check);
    rec.s_ready = s_ready[0];
    rec.window  = int'(window);
    rec.marks   = marks;
    if (rec.window >= WINDOWS) $fatal(1, "tb_term_top: window %0d out of range", rec.window);
    return 1'b1;
  endfunction

  task automatic read_expected(string path);
    int          file;
    int          count;
    logic [31:0] cycle;
    logic [31:0] last;
    transfer_t   beat;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_term_top: cannot open %s", path);
    forever begin
      count = $fscanf(file, "%h %h %h %h %h\n", cycle, beat.data, last, beat.user, beat.info);
      if (count <= 0) break;
      if (count != EXP_FIELDS) $fatal(1, "tb_term_top: expected line holds %0d fields", count);
      beat.cycle = int'(cycle);
      beat.last  = last[0];
      expected.push_back(beat);
    end
    $fclose(file);
  endtask

  task automatic read_windows(string path);
    int          file;
    int          count;
    logic [31:0] index, iterations, latency, measure;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_term_top: cannot open %s", path);
    forever begin
      count = $fscanf(file, "%h %h %h %h\n", index, iterations, latency, measure);
      if (count <= 0) break;
      if (count != WIN_FIELDS) $fatal(1, "tb_term_top: window line holds %0d fields", count);
      if (index >= WINDOWS) $fatal(1, "tb_term_top: window %0d out of range", index);
      windows[index].iterations = int'(iterations);
      windows[index].latency    = int'(latency);
      windows[index].measure    = measure[0];
    end
    $fclose(file);
  endtask

  // ===========================================================================
  // Checks in the middle of every cycle
  // ===========================================================================

  int    cycle;
  bit    running;
  stim_t current;
  stim_t access;
  bit    access_live;
  int    wait_left;
  int    checks;
  int    errors;
  int    transfers;
  int    apb_checks;
  int    ready_checks;
  int    accepted;
  bit    frame_open;
  int    field_errors;

  // Set at the negative edge with the checks, so they are stable at the next
  // rising edge, where the cover points sample them.
  logic                  cover_beat;
  logic                  cover_first;
  logic                  cover_last;
  logic [EXP_USER_W-1:0] cover_user;
  logic [          31:0] cover_info;
  logic                  cover_bypass;
  logic [           1:0] cover_refused;
  logic                  cover_irq;
  logic                  cover_abort;
  logic                  cover_applied;

  task automatic fail(string text);
    errors++;
    if (errors <= REPORTS) $display("ERROR: tb_term_top: cycle %0d: %s", cycle, text);
  endtask

  task automatic note_start();
    logic [TAG_W-1:0] tag;
    int               index;
    tag   = s_axis_tuser[TAG_W:1];
    index = current.window;
    starts[tag] = '{cycle: cycle, window: index};
    if (index == 0) return;
    if (windows[index].starts == 0) begin
      windows[index].first_start = cycle;
      windows[index].base_beats  = accepted;
    end
    windows[index].last_start = cycle;
    windows[index].span_beats = accepted - windows[index].base_beats;
    windows[index].starts++;
  endtask

  task automatic note_frame();
    logic [TAG_W-1:0] tag;
    int               latency;
    int               index;
    tag = m_axis_tuser[TAG_LSB+:TAG_W];
    if (!starts.exists(tag)) begin
      fail($sformatf("frame with tag %h, which no accepted start carried", tag));
      return;
    end
    index   = starts[tag].window;
    latency = cycle - starts[tag].cycle;
    if (index == 0 || windows[index].latency == 0) return;
    if (windows[index].frames == 0 || latency < windows[index].latency_min) begin
      windows[index].latency_min = latency;
    end
    if (windows[index].frames == 0 || latency > windows[index].latency_max) begin
      windows[index].latency_max = latency;
    end
    windows[index].frames++;
    if (latency != windows[index].latency) begin
      fail($sformatf("frame of tag %h leaves %0d cycles after its start, expected %0d", tag,
                     latency, windows[index].latency));
    end
    checks++;
  endtask

  // The iterations field is compared on its own, so that a top whose tuser is
  // narrower than the specification's shows that field alone as missing.
  task automatic check_transfer();
    transfer_t             beat;
    logic [EXP_USER_W-1:0] user;
    user = EXP_USER_W'(m_axis_tuser);
    cover_first = !frame_open;
    if (!frame_open) note_frame();
    frame_open = !m_axis_tlast;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected m_axis beat %h", m_axis_tdata));
      return;
    end
    beat = expected.pop_front();
    cover_beat = 1'b1;
    cover_user = user;
    cover_info = beat.info;
    transfers++;
    if (beat.cycle != cycle) begin
      fail($sformatf("beat %h expected in cycle %0d", beat.data, beat.cycle));
    end
    if (m_axis_tdata !== beat.data || m_axis_tlast !== beat.last
        || user[ITER_LSB-1:0] !== beat.user[ITER_LSB-1:0]) begin
      fail($sformatf("m_axis data/last/user %h/%b/%h, expected %h/%b/%h", m_axis_tdata,
                     m_axis_tlast, user[ITER_LSB-1:0], beat.data, beat.last,
                     beat.user[ITER_LSB-1:0]));
    end
    if (user[EXP_USER_W-1:ITER_LSB] !== beat.user[EXP_USER_W-1:ITER_LSB]) begin
      field_errors++;
      fail($sformatf("m_axis_tuser[100:97] %h, expected %h (tuser is %0d bits)",
                     user[EXP_USER_W-1:ITER_LSB], beat.user[EXP_USER_W-1:ITER_LSB], M_USER_W));
    end
    checks++;
  endtask

  task automatic check_apb();
    if (wait_left > 0) begin
      if (pready !== 1'b0) begin
        fail($sformatf("APB access to %h has pready %b with %0d wait states left", access.addr,
                       pready, wait_left));
      end
      checks++;
      return;
    end
    if (pready !== 1'b1) begin
      fail($sformatf("APB access to %h has pready %b", access.addr, pready));
    end
    if (pslverr !== 1'b0) begin
      fail($sformatf("APB access to %h has pslverr %b", access.addr, pslverr));
    end
    if (access.op == APB_READ && (prdata & access.mask) !== access.rdata) begin
      fail($sformatf("APB read of %h gave %h, expected %h under mask %h", access.addr, prdata,
                     access.rdata, access.mask));
    end
    apb_checks++;
    checks++;
  endtask

  always @(negedge clk) begin
    if (running && !rst_n) frame_open = 1'b0;
    cover_beat      = 1'b0;
    cover_last      = m_axis_tlast;
    cover_bypass    = running && current.marks[0];
    cover_refused   = running && rst_n ? current.marks[2:1] : 2'b00;
    cover_irq       = irq === 1'b1;
    cover_abort     = running && rst_n && current.marks[3];
    cover_applied   = running && rst_n && current.marks[4];
    if (running && cycle >= 0) begin
      if (s_axis_tready !== current.s_ready) begin
        fail($sformatf("s_axis_tready %b, expected %b (tvalid %b, start %b)", s_axis_tready,
                       current.s_ready, s_axis_tvalid, s_axis_tuser[0]));
      end
      ready_checks++;
      checks++;
      if (s_axis_tvalid && s_axis_tready === 1'b1) begin
        if (s_axis_tuser[0]) note_start();
        accepted++;
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
        check_transfer();
      end else if ($isunknown(m_axis_tvalid) && rst_n) begin
        fail("m_axis_tvalid unknown");
      end
      if (access_live) check_apb();
      if (current.irq != IRQ_ANY) begin
        if (irq !== (current.irq == IRQ_HIGH)) fail($sformatf("irq %b", irq));
        checks++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(stim_t rec);
    rst_n         <= rec.rst_n;
    s_axis_tvalid <= rec.tvalid;
    s_axis_tuser  <= rec.tuser;
    s_axis_tdata  <= rec.tdata;
    m_axis_tready <= rec.tready;

    // access phase, held through its wait states, or a new setup phase
    if (access_live) begin
      penable <= 1'b1;
    end else if (rec.op != APB_NONE && rec.rst_n) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= rec.op == APB_WRITE;
      paddr   <= rec.addr;
      pwdata  <= rec.op == APB_WRITE ? rec.wdata : '0;
      pstrb   <= 4'hF;
      pprot   <= 3'b000;
    end else begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= '0;
      pwdata  <= '0;
    end
  endtask

  task automatic report_windows();
    for (int index = 1; index < WINDOWS; index++) begin
      window_t w;
      int      span;
      w = windows[index];
      if (w.iterations == 0) continue;
      span = w.last_start - w.first_start;
      if (w.latency != 0) begin
        $display("MEASURED window %0d I=%0d: %0d frames, latency %0d..%0d, expected %0d", index,
                 w.iterations, w.frames, w.latency_min, w.latency_max, w.latency);
        if (w.frames == 0) fail($sformatf("window %0d measured no frame", index));
      end
      if (!w.measure) continue;
      if (w.starts < 2 || span == 0) begin
        fail($sformatf("window %0d has %0d starts, too few to measure", index, w.starts));
        continue;
      end
      $display("MEASURED window %0d I=%0d: %0d beats in %0d cycles, %0.4f values/cycle, target %0.4f",
               index, w.iterations, w.span_beats, span, 32.0 * w.span_beats / span,
               32.0 / (2 * w.iterations));
      if (w.span_beats * 2 * w.iterations != span) begin
        fail($sformatf("window %0d input rate is not 32/(2I)", index));
      end
      checks++;
    end
  endtask

  initial begin
    stim_t rec;
    bit    setup;

    if (!$value$plusargs("vectors=%s", case_path)) begin
      $fatal(1, "tb_term_top: no +vectors=<case path without suffix> given");
    end
    stim_file = $fopen({case_path, ".stim"}, "r");
    if (stim_file == 0) $fatal(1, "tb_term_top: cannot open %s.stim", case_path);
    read_expected({case_path, ".exp"});
    read_windows({case_path, ".win"});

    s_axis_tvalid = 1'b0;
    s_axis_tuser  = '0;
    s_axis_tdata  = '0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    setup         = 1'b0;
    access_live   = 1'b0;
    wait_left     = 0;
    frame_open    = 1'b0;
    field_errors  = 0;
    cover_beat    = 1'b0;
    cover_first   = 1'b0;
    cover_last    = 1'b0;
    cover_user    = '0;
    cover_info    = '0;
    cover_bypass  = 1'b0;
    cover_refused = '0;
    cover_irq     = 1'b0;
    cover_abort   = 1'b0;
    cover_applied = 1'b0;
    repeat (3) @(posedge clk);

    cycle   = -1;
    running = 1'b1;
    while (read_stim(rec)) begin
      @(posedge clk);
      cycle++;
      if (setup) begin
        access      = current;
        access_live = 1'b1;
        wait_left   = current.waits;
      end else if (access_live && wait_left == 0) begin
        access_live = 1'b0;
      end else if (access_live) begin
        wait_left--;
      end
      drive(rec);
      setup   = !access_live && rec.op != APB_NONE && rec.rst_n;
      current = rec;
    end
    $fclose(stim_file);
    @(posedge clk);
    running = 1'b0;

    if (expected.size() != 0) begin
      fail($sformatf("%0d expected beats never left, first due in cycle %0d", expected.size(),
                     expected[0].cycle));
    end
    report_windows();
    $display("tb_term_top: %0d cycles, %0d output beats, %0d ready cycles, %0d register accesses",
             cycle + 1, transfers, ready_checks, apb_checks);
    if (field_errors != 0) begin
      $display("tb_term_top: %0d beats with a wrong iterations field", field_errors);
    end
`ifndef PZ_GATE_LEVEL
    errors += g_ran.missing();
    $display("MEASURED pz_lat_pass_chk ran %0d cycles", g_ran.pass_cycles());
    if (u_et_cover.checked_cycles == 0) fail("pz_et_cover checked no cycle out of reset");
    if (u_term_cover.checked_cycles == 0) fail("pz_term_cover checked no cycle out of reset");
`endif
    if (transfers == 0 || apb_checks == 0) $fatal(1, "tb_term_top: the case checked nothing");
    if (errors != 0) $fatal(1, "tb_term_top: %0d errors", errors);
    $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

  // checkers bound into the top, of which the gate-level netlist has none
`ifndef PZ_GATE_LEVEL
  if (N_MAX == TERM_N_MAX) begin : g_ran
    function automatic int missing();
      return g_shipped.u_dut.u_ran_chk.missing();
    endfunction
    function automatic int pass_cycles();
      return int'(g_shipped.u_dut.u_term_seq.u_lat_pass_chk.checked_cycles);
    endfunction
  end else begin : g_ran
    function automatic int missing();
      return g_reduced.u_dut.u_ran_chk.missing();
    endfunction
    function automatic int pass_cycles();
      return int'(g_reduced.u_dut.u_term_seq.u_lat_pass_chk.checked_cycles);
    endfunction
  end

  // ===========================================================================
  // Early termination cover points
  // ===========================================================================

  pz_et_cover #(
      .USER_W(EXP_USER_W)
  ) u_et_cover (
      .clk           (clk),
      .rst_n         (rst_n),
      .transfer      (cover_beat),
      .first         (cover_first),
      .last          (cover_last),
      .user          (cover_user),
      .info          (cover_info),
      .in_bypass     (cover_bypass),
      .refused_commit(cover_refused),
      .irq           (cover_irq)
  );

  pz_term_cover #(
      .APB_ADDR_W(APB_ADDR_W)
  ) u_term_cover (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_axis_tvalid),
      .s_ready        (s_axis_tready),
      .s_start        (s_axis_tuser[0]),
      .psel           (psel),
      .penable        (penable),
      .paddr          (paddr),
      .transfer       (cover_beat),
      .first          (cover_first),
      .info           (cover_info),
      .first_out_abort(cover_abort),
      .delay_left     (cover_applied)
  );
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_quiet_in_reset :
  assert property (@(negedge clk) !rst_n |-> !(s_axis_tready || m_axis_tvalid || pready
                                               || pslverr || irq));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq}));

  a_m_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}));

  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tlast) && $stable(m_axis_tuser));

endmodule
