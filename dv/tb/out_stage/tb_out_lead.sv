// =============================================================================
// tb_out_lead.sv : packing lead over every code pair and shortening
// =============================================================================
// verilator coverage_off

module tb_out_lead #(
    parameter int    N_MAX     = 128,
    // a latency to measure against in place of the specification's
    parameter int    L_OUT_SET = 0,
    parameter string NAME      = "out_lead"
);
  import pz_pkg::*;

  localparam int HALF = 5;
  localparam int CODES = $clog2(N_MAX / 32) + 1;
  localparam int L_TP = 32 * (N_MAX / 32) * (N_MAX / 32) + 8;
  localparam int P_MAX = 64;
  localparam int GAP = 40;

  // L_OUT of each size, from the output latency table of the specification
  function automatic int spec_out_lat(int n_max);
    case (n_max)
      32:      return 41;
      64:      return 96;
      128:     return 194;
      default: return 400;
    endcase
  endfunction

  localparam int L_OUT = L_OUT_SET != 0 ? L_OUT_SET : spec_out_lat(N_MAX);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic      [  TIME_W-1:0] now;
  logic                     in_valid;
  eng_rsp_t                 in_rsp;
  logic                     desc_valid;
  blk_desc_t                desc;
  logic      [  TIME_W-1:0] due;
  logic                     m_axis_tvalid;
  logic      [   LANES-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic      [M_USER_W-1:0] m_axis_tuser;
  logic      [M_SOFT_W-1:0] m_axis_tsoft;
  logic                     idle;
  logic                     overrun;
  logic                     fail;

  always #HALF clk = ~clk;

  // An output stage sized for its own L_OUT, with a short pad, since every
  // block here runs at its natural latency.
  pz_out_stage #(
      .N_MAX      (N_MAX),
      .L_OUT      (L_OUT),
      .P_MAX      (P_MAX),
      .BEAT_DEPTH (L_OUT + P_MAX + 64),
      .BLOCK_DEPTH((L_TP + L_OUT + P_MAX) / 32 + 2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (in_valid),
      .in_rsp       (in_rsp),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .due          (due),
      .desc_iters   (ITER_W'(LINK_ITER)),
      .comb_taken   (1'b0),
      .comb_index   ('0),
      .chk_valid    (),
      .chk_pass     (),
      .chk_keep     (),
      .chk_taken    (),
      .chk_index    (),
      .rep_valid    (),
      .rep_dropped  (),
      .rep_index    (),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tsoft (m_axis_tsoft),
      .idle         (idle),
      .overrun      (overrun),
      .fail         (fail)
  );

  // ===========================================================================
  // Blocks
  // ===========================================================================

  typedef struct {
    int col_t;
    int col_code;
    int s1;
    int row_t;
    int row_code;
    int s2;
    int bc;
    int t;
    int e0;
    int beats;
  } block_t;

  // k = n - t*m - 1
  function automatic int code_k_of(int code, int t);
    return (32 << code) - t * (5 + code) - 1;
  endfunction

  function automatic block_t make_block(int col_t, int col_code, int s1, int row_t, int row_code,
                                        int s2, int e0);
    block_t blk;
    int br;
    blk.col_t = col_t;
    blk.row_t = row_t;
    blk.col_code = col_code;
    blk.s1 = s1;
    blk.row_code = row_code;
    blk.s2 = s2;
    blk.bc = ((32 << col_code) - s1 + 31) / 32;
    br = ((32 << row_code) - s2 + 31) / 32;
    blk.t = 32 * blk.bc * br;
    blk.e0 = e0;
    blk.beats = ((code_k_of(col_code, col_t) - s1) * (code_k_of(row_code, row_t) - s2) + 31) / 32;
    return blk;
  endfunction

  // Every column code of either t, s1, row code of either t and s2 of the
  // size, in that nesting. A code is taken in the order of its index {t - 1, m - 5}.
  block_t blocks[$];

  initial begin
    automatic int e0 = GAP;
    for (int col_t = 1; col_t <= 2; col_t++)
    for (int col_code = 0; col_code < CODES; col_code++)
    for (int s1 = 0; s1 < code_k_of(col_code, col_t); s1++)
    for (int row_t = 1; row_t <= 2; row_t++)
    for (int row_code = 0; row_code < CODES; row_code++)
    for (int s2 = 0; s2 < code_k_of(row_code, row_t); s2++) begin
      blocks.push_back(make_block(col_t, col_code, s1, row_t, row_code, s2, e0));
      e0 += blocks[blocks.size()-1].t;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int cycle = 0;
  int drive_index = 0;

  assign now = TIME_W'(cycle);

  // column beats of E8, back to back, decisions all zero
  always @(negedge clk) begin
    in_valid   <= 1'b0;
    desc_valid <= 1'b0;
    in_rsp     <= '0;
    if (drive_index < blocks.size() && cycle >= blocks[drive_index].e0 + blocks[drive_index].t)
      drive_index++;
    if (drive_index < blocks.size() && cycle >= blocks[drive_index].e0) begin
      automatic block_t blk = blocks[drive_index];
      automatic int q = cycle - blk.e0;
      automatic int b = q % blk.bc;
      automatic eng_rsp_t rsp = '0;
      rsp.sol  = b == 0;
      rsp.eol  = b == blk.bc - 1;
      rsp.beat = 3'(b);
      rsp.seq  = 8'(drive_index);
      in_valid <= 1'b1;
      in_rsp   <= rsp;
      if (q == 0) begin
        automatic blk_desc_t d = '0;
        d.seq               = 8'(drive_index);
        d.cfg.col.t_m1      = 1'(blk.col_t - 1);
        d.cfg.col.code      = code_t'(blk.col_code);
        d.cfg.col.short_len = 8'(blk.s1);
        d.cfg.row.t_m1      = 1'(blk.row_t - 1);
        d.cfg.row.code      = code_t'(blk.row_code);
        d.cfg.row.short_len = 8'(blk.s2);
        desc_valid <= 1'b1;
        desc       <= d;
        due        <= TIME_W'(blk.e0 + L_TP + L_OUT);
      end
    end
  end

  // ===========================================================================
  // Measurement
  // ===========================================================================

  int unsigned checks = 0;
  int unsigned errors = 0;
  int          read_index = 0;
  int          read_cycle           [$];
  int          pack_index = 0;
  int          pack_beat = 0;
  int          pack_lead = -1000000;
  int          pack_late = -1000000;
  int          lead_max = -1000000;
  int          late_max = -1000000;
  int          lead_block = 0;
  int          late_block = 0;
  int          frames = 0;
  int          m_beats = 0;

  task automatic fault(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // The lead of beat j is the cycle it leaves the packer, less the cycle of
  // the block's first bank read (the cycle after the reader's start) and j.
  // The lateness is the same cycle against the read start of the schedule,
  // L_TP after the first E8 beat, and must leave two cycles for the release.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_reader.start_due) begin
        read_cycle.push_back(cycle + 1);
        read_index++;
      end
      if (dut.beat_valid) begin
        automatic block_t blk;
        automatic int lead;
        automatic int late;
        if (pack_index >= read_index) begin
          fault("packed beat before its block's first read");
        end else begin
          blk  = blocks[pack_index];
          lead = cycle - read_cycle[pack_index] - pack_beat;
          late = cycle - (blk.e0 + L_TP) - pack_beat;
          if (dut.beat_first !== (pack_beat == 0)) begin
            fault($sformatf(
                  "block %0d beat %0d: first flag %b", pack_index, pack_beat, dut.beat_first));
          end
          if (lead > pack_lead) pack_lead = lead;
          if (late > pack_late) pack_late = late;
          checks++;
          if (cycle > blk.e0 + L_TP + L_OUT + pack_beat - 2) begin
            fault($sformatf(
                  "block %0d (t %0d code %0d s1 %0d, t %0d code %0d s2 %0d) beat %0d packed at %0d, after due + j - 2 = %0d",
                  pack_index,
                  blk.col_t,
                  blk.col_code,
                  blk.s1,
                  blk.row_t,
                  blk.row_code,
                  blk.s2,
                  pack_beat,
                  cycle,
                  blk.e0 + L_TP + L_OUT + pack_beat - 2
                  ));
          end
          if (dut.beat_last) begin
            checks++;
            if (pack_beat + 1 != blk.beats) begin
              fault($sformatf(
                    "block %0d: %0d beats, expected %0d", pack_index, pack_beat + 1, blk.beats));
            end
            if (pack_lead > lead_max) begin
              lead_max   = pack_lead;
              lead_block = pack_index;
            end
            if (pack_late > late_max) begin
              late_max   = pack_late;
              late_block = pack_index;
            end
            pack_lead = -1000000;
            pack_late = -1000000;
            pack_index++;
            pack_beat = 0;
          end else begin
            pack_beat++;
          end
        end
      end
      if (overrun) fault("overrun with the sink always ready");
      if (m_axis_tvalid) begin
        m_beats++;
        if (m_axis_tlast) frames++;
      end
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid   = 1'b0;
    desc_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (blocks.size() != 0);
    wait (frames == blocks.size() || cycle > blocks[blocks.size()-1].e0 + 4 * L_TP + 10000);
    repeat (4) @(posedge clk);

    checks++;
    if (frames != blocks.size()) fault($sformatf("%0d frames of %0d", frames, blocks.size()));
    $display("N_MAX %0d: %0d blocks, %0d beats, L_OUT %0d", N_MAX, blocks.size(), m_beats, L_OUT);
    $display("largest lead %0d at column t %0d code %0d s1 %0d, row t %0d code %0d s2 %0d",
             lead_max, blocks[lead_block].col_t, blocks[lead_block].col_code, blocks[lead_block].s1,
             blocks[lead_block].row_t, blocks[lead_block].row_code, blocks[lead_block].s2);
    $display(
        "largest lateness %0d at column t %0d code %0d s1 %0d, row t %0d code %0d s2 %0d, least L_OUT %0d",
        late_max, blocks[late_block].col_t, blocks[late_block].col_code, blocks[late_block].s1,
        blocks[late_block].row_t, blocks[late_block].row_code, blocks[late_block].s2, late_max + 2);
    if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

endmodule
