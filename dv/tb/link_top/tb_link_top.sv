// =============================================================================
// tb_link_top.sv : link build top against model frames
// =============================================================================

module tb_link_top
  import pz_pkg::*;
#(
    parameter int    N_MAX = LINK_N_MAX,
    parameter string NAME  = "link_top"
);

  localparam int L_LINK     = link_latency();
  localparam int S_DATA_W   = LANES * R_W;
  localparam int M_DATA_W   = 32;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int REPORTS    = 20;
  localparam int INFO_W     = 32;
  localparam int STIM_FIELDS = 14;
  localparam int EXP_FIELDS  = 5;
  localparam int ITER_LSB    = 97;
  localparam int EXP_USER_W  = 101;
  localparam int ENC_FIELDS  = 4;
  localparam int CODE_FIELDS = 7;
  localparam int L_ENC       = 8;  // start accepted by an idle encoder to its first grid beat
  localparam int INFO_WORDS  = 3;  // words of the encoder's input buffer
  localparam logic [31:0] UNPLANNED = 32'hFFFF_FFFF;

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
  logic [  M_SOFT_W-1:0]   m_axis_tsoft;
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
  logic                    s_axis_info_tvalid;
  logic                    s_axis_info_tready;
  logic [    INFO_W-1:0]   s_axis_info_tdata;
  logic                    s_axis_info_tuser;
  logic                    m_axis_code_tvalid;
  logic                    m_axis_code_tready;
  logic [    INFO_W-1:0]   m_axis_code_tdata;
  logic                    m_axis_code_tuser;
  logic                    m_axis_code_tlast;

  pz_link_top #(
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
      .m_axis_tsoft (m_axis_tsoft),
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
      .irq          (irq),
      .s_axis_info_tvalid(s_axis_info_tvalid),
      .s_axis_info_tready(s_axis_info_tready),
      .s_axis_info_tdata (s_axis_info_tdata),
      .s_axis_info_tuser (s_axis_info_tuser),
      .m_axis_code_tvalid(m_axis_code_tvalid),
      .m_axis_code_tready(m_axis_code_tready),
      .m_axis_code_tdata (m_axis_code_tdata),
      .m_axis_code_tuser (m_axis_code_tuser),
      .m_axis_code_tlast (m_axis_code_tlast)
  );

  // zero syndromes of every encoded block, with the setting of the block on the bus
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

  // soft values seen at the port
  pz_soft_port_cover u_soft_port_cover (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tsoft (m_axis_tsoft)
  );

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
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] mask;
    irq_check_t            irq;
    logic                  code_tready;
    logic                  loop;
    logic [S_DATA_W-1:0]   tdata1;
  } stim_t;

  typedef struct {
    int                not_before;
    logic              sob;
    logic [INFO_W-1:0] data;
    logic [31:0]       accept;
  } info_beat_t;

  typedef struct {
    logic [INFO_W-1:0] data;
    logic              user;
    logic              last;
    logic              loop;
    logic              follow;
    logic [31:0]       setting;
    logic              parity;
  } code_beat_t;

  typedef struct {
    int                    cycle;
    logic [  M_DATA_W-1:0] data;
    logic                  last;
    logic [EXP_USER_W-1:0] user;
    logic [  M_SOFT_W-1:0] tsoft;
  } transfer_t;

  string       case_path;
  int          stim_file;
  transfer_t   expected[$];
  info_beat_t  info_beats[$];
  code_beat_t  code_expected[$];
  logic [INFO_W-1:0] loop_beats[$];

  function automatic bit read_stim(output stim_t rec);
    logic [31:0] rst_bit, valid_bit, ready_bit, op, addr, irq_check, code_ready_bit, loop_bit;
    logic [S_USER_W-1:0] tuser;
    logic [S_DATA_W-1:0] tdata, tdata1;
    logic [APB_DATA_W-1:0] wdata, rdata, mask;
    int count;
    count = $fscanf(stim_file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", rst_bit, valid_bit,
                    tuser, tdata, ready_bit, op, addr, wdata, rdata, mask, irq_check,
                    code_ready_bit, loop_bit, tdata1);
    if (count <= 0) return 1'b0;
    if (count != STIM_FIELDS) $fatal(1, "tb_link_top: stimulus line holds %0d fields", count);
    rec.rst_n  = rst_bit[0];
    rec.tvalid = valid_bit[0];
    rec.tuser  = tuser;
    rec.tdata  = tdata;
    rec.tready = ready_bit[0];
    rec.op     = apb_op_t'(op);
    rec.addr   = APB_ADDR_W'(addr);
    rec.wdata  = wdata;
    rec.rdata  = rdata;
    rec.mask   = mask;
    rec.irq    = irq_check_t'(irq_check);
    rec.code_tready = code_ready_bit[0];
    rec.loop   = loop_bit[0];
    rec.tdata1 = tdata1;
    return 1'b1;
  endfunction

  task automatic read_encoder(string path);
    int          file;
    int          count;
    logic [31:0] f[CODE_FIELDS];
    info_beat_t  beat;
    code_beat_t  code;
    file = $fopen({path, ".enc"}, "r");
    if (file == 0) $fatal(1, "tb_link_top: cannot open %s.enc", path);
    forever begin
      count = $fscanf(file, "%h %h %h %h\n", f[0], f[1], f[2], f[3]);
      if (count <= 0) break;
      if (count != ENC_FIELDS) $fatal(1, "tb_link_top: encoder source line holds %0d fields", count);
      beat.not_before = int'(f[0]);
      beat.sob        = f[1][0];
      beat.data       = f[2];
      beat.accept     = f[3];
      info_beats.push_back(beat);
    end
    $fclose(file);
    file = $fopen({path, ".encexp"}, "r");
    if (file == 0) $fatal(1, "tb_link_top: cannot open %s.encexp", path);
    forever begin
      count = $fscanf(file, "%h %h %h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
      if (count <= 0) break;
      if (count != CODE_FIELDS) $fatal(1, "tb_link_top: encoder beat line holds %0d fields", count);
      code.data   = f[0];
      code.user   = f[1][0];
      code.last   = f[2][0];
      code.loop   = f[3][0];
      code.follow = f[4][0];
      code.setting = f[5];
      code.parity = f[6][0];
      code_expected.push_back(code);
    end
    $fclose(file);
  endtask

  task automatic read_expected(string path);
    int                  file;
    int                  count;
    logic [31:0]         cycle;
    logic [31:0]         last;
    transfer_t           beat;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_link_top: cannot open %s", path);
    forever begin
      count = $fscanf(file, "%h %h %h %h %h\n", cycle, beat.data, last, beat.user, beat.tsoft);
      if (count <= 0) break;
      if (count != EXP_FIELDS) $fatal(1, "tb_link_top: expected line holds %0d fields", count);
      beat.cycle = int'(cycle);
      beat.last  = last[0];
      expected.push_back(beat);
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
  logic  rst_q;
  int    checks;
  int    errors;
  int    field_errors;
  int    transfers;
  int    soft_fields;
  int    apb_checks;
  int    first_in;
  int    first_out;
  int    last_in;
  int    accepted;
  bit    info_taken;
  int    info_present;
  int    code_beats;
  int    code_last;
  int    loop_used;
  int    idle_start;
  int    idle_starts;
  bit    info_accept[int];
  bit    info_waiting[int];
  int    parity_first;
  int    parity_windows;

  task automatic fail(string text);
    errors++;
    if (errors <= REPORTS) $display("ERROR: tb_link_top: cycle %0d: %s", cycle, text);
  endtask

  // The iterations field is compared on its own, so that a top whose tuser is
  // narrower than the specification's shows that field alone as missing.
  task automatic check_transfer();
    transfer_t                beat;
    logic signed [SOFT_W-1:0] seen_soft;
    logic signed [SOFT_W-1:0] want_soft;
    logic [EXP_USER_W-1:0]    user;
    user = EXP_USER_W'(m_axis_tuser);
    if (expected.size() == 0) begin
      fail($sformatf("unexpected m_axis beat %h", m_axis_tdata));
      return;
    end
    beat = expected.pop_front();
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

    // soft fields, lane by lane
    for (int i = 0; i < LANES; i++) begin
      seen_soft = m_axis_tsoft[i*SOFT_W+:SOFT_W];
      want_soft = beat.tsoft[i*SOFT_W+:SOFT_W];
      if (seen_soft !== want_soft) begin
        fail($sformatf("m_axis_tsoft lane %0d is %0d, expected %0d (beat %h)", i, seen_soft,
                       want_soft, beat.data));
      end
      soft_fields++;
    end
    checks++;
  endtask

  task automatic check_info();
    info_beat_t beat;
    if (info_beats.size() == 0 || !s_axis_info_tvalid) return;
    info_waiting[cycle] = 1'b1;
    if (s_axis_info_tready === 1'b1) info_accept[cycle] = 1'b1;
    beat = info_beats[0];
    if (s_axis_info_tready === 1'b1) begin
      if (beat.accept != UNPLANNED) begin
        if (int'(beat.accept) != cycle) begin
          fail($sformatf("encoder beat %h accepted in cycle %0d, planned %0d", beat.data, cycle,
                         beat.accept));
        end
        checks++;
      end
      info_taken = 1'b1;
      if (beat.sob && (code_expected.size() == 0 || code_expected[0].user)) idle_start = cycle;
    end else if (beat.accept != UNPLANNED && int'(beat.accept) == cycle) begin
      fail($sformatf("encoder beat %h not accepted in its planned cycle", beat.data));
    end
  endtask

  // the first grid beat of a block started on an idle encoder is valid L_ENC cycles later
  task automatic check_idle_start();
    if (idle_start < 0 || cycle <= idle_start) return;
    if (cycle < idle_start + L_ENC) begin
      if (m_axis_code_tvalid !== 1'b0) fail("grid beat valid before L_ENC after an idle start");
    end else begin
      if (m_axis_code_tvalid !== 1'b1 || m_axis_code_tuser !== 1'b1) begin
        fail($sformatf("first grid beat not valid L_ENC = %0d cycles after an idle start", L_ENC));
      end
      idle_starts++;
      idle_start = -1;
      checks++;
    end
  endtask

  task automatic check_code();
    code_beat_t beat;
    if (code_expected.size() != 0) begin
      chk_row = '{t_m1: code_expected[0].setting[2],
                  code: code_t'(code_expected[0].setting[1:0]),
                  short_len: code_expected[0].setting[15:8]};
      chk_col = '{t_m1: code_expected[0].setting[18],
                  code: code_t'(code_expected[0].setting[17:16]),
                  short_len: code_expected[0].setting[31:24]};
    end
    if (m_axis_code_tvalid !== 1'b1 || m_axis_code_tready !== 1'b1) return;
    if (code_expected.size() == 0) begin
      fail($sformatf("unexpected m_axis_code beat %h", m_axis_code_tdata));
      return;
    end
    beat = code_expected.pop_front();
    if (beat.follow && code_last != cycle - 1) begin
      fail($sformatf("encoder beat %0d left %0d cycles after the one before it", code_beats,
                     cycle - code_last));
    end
    if (m_axis_code_tdata !== beat.data || m_axis_code_tuser !== beat.user
        || m_axis_code_tlast !== beat.last) begin
      fail($sformatf("m_axis_code beat %0d data/user/last %h/%b/%b, expected %h/%b/%b", code_beats,
                     m_axis_code_tdata, m_axis_code_tuser, m_axis_code_tlast, beat.data, beat.user,
                     beat.last));
    end
    if (beat.loop) loop_beats.push_back(m_axis_code_tdata);
    if (beat.parity) check_parity_window(beat.last);
    code_beats++;
    code_last = cycle;
    checks++;
  endtask

  // While a block's column parity rows leave, the encoder takes no information
  // bits, so a source that is waiting gets at most the buffer's three words in.
  // The window leaves two cycles at its start and ten at its end for the
  // pipeline between the grid sequencer and m_axis_code.
  task automatic check_parity_window(logic last);
    int taken;
    if (parity_first < 0) parity_first = cycle;
    if (!last) return;
    taken = 0;
    for (int c = parity_first + 2; c <= cycle - 10; c++) begin
      if (!info_waiting.exists(c)) begin
        fail($sformatf("no information beat waits in cycle %0d of a parity window", c));
        break;
      end
      if (info_accept.exists(c)) taken++;
    end
    if (taken > INFO_WORDS) begin
      fail($sformatf("%0d information beats accepted while the column parity rows of cycles %0d to %0d left",
                     taken, parity_first, cycle));
    end
    parity_first = -1;
    parity_windows++;
    checks++;
  endtask

  task automatic check_apb();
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
    if (running && !rst_n) begin
      first_in  = -1;
      first_out = -1;
      accepted  = 0;
    end
    if (running) begin
      if (s_axis_tready !== (rst_n && rst_q)) begin
        fail($sformatf("s_axis_tready %b, expected %b", s_axis_tready, rst_n && rst_q));
      end
      if (s_axis_tvalid && s_axis_tready === 1'b1) begin
        if (first_in < 0 && s_axis_tuser[0]) first_in = cycle;
        if (first_in >= 0) begin
          accepted++;
          last_in = cycle;
        end
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
        if (first_out < 0) first_out = cycle;
        check_transfer();
      end else if ($isunknown(m_axis_tvalid) && rst_n) begin
        fail("m_axis_tvalid unknown");
      end
      if (rst_n && !rst_q && s_axis_info_tready !== 1'b0) begin
        fail("s_axis_info_tready high before the first edge out of reset");
      end
      if (rst_n) begin
        check_idle_start();
        check_info();
        check_code();
      end else begin
        idle_start = -1;
      end
      if (access_live) check_apb();
      if (current.irq != IRQ_ANY) begin
        if (irq !== (current.irq == IRQ_HIGH)) fail($sformatf("irq %b", irq));
        checks++;
      end
    end
  end

  always @(posedge clk) rst_q <= rst_n;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // lane i from tdata where the encoder bit is 0 and from tdata1 where it is 1
  function automatic logic [S_DATA_W-1:0] loop_lanes(stim_t rec, logic [INFO_W-1:0] bits);
    logic [S_DATA_W-1:0] lanes;
    for (int i = 0; i < LANES; i++) begin
      lanes[i*R_W+:R_W] = bits[i] ? rec.tdata1[i*R_W+:R_W] : rec.tdata[i*R_W+:R_W];
    end
    return lanes;
  endfunction

  task automatic drive_info();
    if (info_taken) begin
      void'(info_beats.pop_front());
      info_taken = 1'b0;
    end
    if (info_beats.size() != 0 && cycle >= info_beats[0].not_before) begin
      s_axis_info_tvalid <= 1'b1;
      s_axis_info_tuser  <= info_beats[0].sob;
      s_axis_info_tdata  <= info_beats[0].data;
    end else begin
      s_axis_info_tvalid <= 1'b0;
      s_axis_info_tuser  <= ~s_axis_info_tuser;
      s_axis_info_tdata  <= ~s_axis_info_tdata;
    end
  endtask

  // A reset makes the source abandon the beats that were already due.
  task automatic drop_info();
    if (info_taken) begin
      void'(info_beats.pop_front());
      info_taken = 1'b0;
    end
    while (info_beats.size() != 0 && info_beats[0].not_before <= cycle) begin
      void'(info_beats.pop_front());
    end
  endtask

  task automatic drive(stim_t rec);
    if (!rec.rst_n) drop_info();
    rst_n         <= rec.rst_n;
    s_axis_tvalid <= rec.tvalid;
    s_axis_tuser  <= rec.tuser;
    s_axis_tdata  <= rec.tdata;
    m_axis_tready <= rec.tready;
    m_axis_code_tready <= rec.code_tready;
    drive_info();
    if (rec.loop) begin
      if (loop_beats.size() == 0) begin
        fail("no encoder beat has left for the loopback beat of this cycle");
      end else begin
        s_axis_tdata <= loop_lanes(rec, loop_beats.pop_front());
        loop_used++;
      end
    end

    // access phase of the previous record's transfer, or a new setup phase
    if (access_live) begin
      penable <= 1'b1;
    end else if (rec.op != APB_NONE && rec.rst_n) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= rec.op == APB_WRITE;
      paddr   <= rec.addr;
      pwdata  <= rec.wdata;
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

  initial begin
    stim_t rec;
    bit    setup;

    if (!$value$plusargs("vectors=%s", case_path)) begin
      $fatal(1, "tb_link_top: no +vectors=<case path without suffix> given");
    end
    stim_file = $fopen({case_path, ".stim"}, "r");
    if (stim_file == 0) $fatal(1, "tb_link_top: cannot open %s.stim", case_path);
    read_expected({case_path, ".exp"});
    read_encoder(case_path);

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
    s_axis_info_tvalid = 1'b0;
    s_axis_info_tuser  = 1'b0;
    s_axis_info_tdata  = '0;
    m_axis_code_tready = 1'b1;
    info_taken    = 1'b0;
    code_last     = -2;
    idle_start    = -1;
    parity_first  = -1;
    parity_windows = 0;
    chk_row       = '0;
    chk_col       = '0;
    first_in      = -1;
    first_out     = -1;
    soft_fields   = 0;
    setup         = 1'b0;
    repeat (3) @(posedge clk);

    cycle   = -1;
    running = 1'b1;
    while (read_stim(rec)) begin
      @(posedge clk);
      cycle++;
      access_live = setup;
      drive(rec);
      if (setup) access = current;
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
    if (info_beats.size() != 0) begin
      fail($sformatf("%0d encoder source beats never accepted", info_beats.size()));
    end
    if (code_expected.size() != 0) begin
      fail($sformatf("%0d expected encoder beats never left", code_expected.size()));
    end
    if (loop_beats.size() != 0) fail($sformatf("%0d loopback beats unused", loop_beats.size()));
    if (first_in >= 0 && first_out >= 0) begin
      $display("MEASURED L_LINK=%0d accepted=%0d/%0d", first_out - first_in, accepted,
               last_in - first_in + 1);
    end else begin
      $display("MEASURED L_LINK=none accepted=%0d", accepted);
    end
    $display("tb_link_top: %0d cycles, %0d output beats, %0d register accesses checked", cycle + 1,
             transfers, apb_checks);
    $display("tb_link_top: %0d soft fields checked", soft_fields);
    $display("tb_link_top: %0d encoder beats checked, %0d loopback beats, %0d idle starts",
             code_beats, loop_used, idle_starts);
    $display("tb_link_top: %0d encoder parity windows checked", parity_windows);
    errors += u_dut.u_ran_chk.missing();
    if (u_syndrome_chk.checked_cycles == 0) begin
      fail("pz_enc_syndrome_chk checked no cycle out of reset");
    end
    if (u_soft_port_cover.checked_cycles == 0) begin
      fail("pz_soft_port_cover checked no cycle out of reset");
    end
    if (transfers == 0 || apb_checks == 0) $fatal(1, "tb_link_top: the case checked nothing");
    if (field_errors != 0) begin
      $display("tb_link_top: %0d beats with a wrong iterations field", field_errors);
    end
    if (errors != 0) $fatal(1, "tb_link_top: %0d errors", errors);
    $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic ready_expected;
  assign ready_expected = rst_n && rst_q;

  a_ready_outside_reset :
  assert property (@(posedge clk) ready_expected |-> s_axis_tready);

  a_quiet_in_reset :
  assert property (@(negedge clk) !rst_n |-> !(s_axis_tready || m_axis_tvalid || pready
                                               || pslverr || irq || s_axis_info_tready
                                               || m_axis_code_tvalid));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq, s_axis_info_tready,
                   m_axis_code_tvalid}));

  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid |-> !$isunknown({m_axis_code_tdata, m_axis_code_tuser, m_axis_code_tlast}));

  a_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_code_tvalid && !m_axis_code_tready |=> m_axis_code_tvalid
      && $stable(m_axis_code_tdata) && $stable(m_axis_code_tuser) && $stable(m_axis_code_tlast));

  a_m_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tsoft}));

  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tlast) && $stable(m_axis_tuser) && $stable(m_axis_tsoft));

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

endmodule
