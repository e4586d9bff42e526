// =============================================================================
// pz_output_cover.sv : overrun cuts and sink stalls at the output stage
// =============================================================================

module pz_output_cover
  import pz_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                desc_valid,
    input blk_desc_t           desc,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic                m_axis_tlast,
    input logic [M_USER_W-1:0] m_axis_tuser,
    input logic                overrun
);

  localparam int STALL_LIMIT = 63;

  typedef struct {
    logic [TAG_W-1:0] tag;
    int               beats;
    logic             t2;
  } frame_t;

  function automatic int frame_beats(blk_cfg_t cfg);
    int rows;
    int columns;
    rows    = code_k(cfg.col.code, cfg.col.t_m1) - int'(cfg.col.short_len);
    columns = code_k(cfg.row.code, cfg.row.t_m1) - int'(cfg.row.short_len);
    return (rows * columns + LANES - 1) / LANES;
  endfunction

  // ===========================================================================
  // Frames against descriptors
  // ===========================================================================

  // Frames leave in descriptor order and are matched by tag. A descriptor
  // passed over by a later frame, after an overrun, was dropped whole.
  frame_t frames[$];
  frame_t current;
  int     beat;
  int     overruns;
  int     stall;
  logic   cut_first;
  logic   cut_middle;
  logic   cut_last;
  logic   cut_first_t2;
  logic   cut_middle_t2;
  logic   stall_absorbed;

  initial begin
    beat           = 0;
    overruns       = 0;
    stall          = 0;
    cut_first      = 1'b0;
    cut_middle     = 1'b0;
    cut_last       = 1'b0;
    cut_first_t2   = 1'b0;
    cut_middle_t2  = 1'b0;
    stall_absorbed = 1'b0;
    current        = '{tag: '0, beats: 0, t2: 1'b0};
  end

  always @(posedge clk) begin
    frame_t entry;

    cut_first      = 1'b0;
    cut_middle     = 1'b0;
    cut_last       = 1'b0;
    cut_first_t2   = 1'b0;
    cut_middle_t2  = 1'b0;
    stall_absorbed = 1'b0;
    if (!rst_n) begin
      frames.delete();
      beat     = 0;
      overruns = 0;
      stall    = 0;
    end else begin
      if (overrun) overruns++;
      stall_absorbed = m_axis_tvalid && m_axis_tready && stall >= STALL_LIMIT;
      stall = m_axis_tvalid && !m_axis_tready ? stall + 1 : 0;

      if (m_axis_tvalid && m_axis_tready) begin
        if (beat == 0) begin
          while (frames.size() != 0 && frames[0].tag != m_axis_tuser[95:32]) begin
            entry = frames.pop_front();
            if (overruns > 0) begin
              cut_first    = 1'b1;
              cut_first_t2 = cut_first_t2 || entry.t2;
              overruns--;
            end
          end
          current = frames.size() != 0 ? frames.pop_front() : '{tag: '0, beats: 0, t2: 1'b0};
        end
        beat++;
        if (m_axis_tlast) begin
          if (m_axis_tuser[96]) begin
            cut_last   = beat == current.beats - 1;
            cut_middle = beat >= 1 && beat < current.beats - 1;
            cut_middle_t2 = cut_middle && current.t2;
            if (overruns > 0) overruns--;
          end
          beat = 0;
        end
      end

      if (desc_valid) begin
        entry.tag   = desc.tag;
        entry.beats = frame_beats(desc.cfg);
        entry.t2    = desc.cfg.row.t_m1 || desc.cfg.col.t_m1;
        frames.push_back(entry);
      end
    end
  end

  // ===========================================================================
  // Run count
  // ===========================================================================

  // cycles out of reset, which the testbench requires above zero
  int unsigned checked_cycles = 0;

  always @(posedge clk) if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_cut_first :
  cover property (@(posedge clk) disable iff (!rst_n) cut_first);

  c_cut_middle :
  cover property (@(posedge clk) disable iff (!rst_n) cut_middle);

  c_cut_last :
  cover property (@(posedge clk) disable iff (!rst_n) cut_last);

  c_t2_cut_first :
  cover property (@(posedge clk) disable iff (!rst_n) cut_first_t2);

  c_t2_cut_middle :
  cover property (@(posedge clk) disable iff (!rst_n) cut_middle_t2);

  c_stall_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) stall_absorbed);

endmodule
