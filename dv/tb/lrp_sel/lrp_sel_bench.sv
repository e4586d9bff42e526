// =============================================================================
// lrp_sel_bench.sv : selector stimulus, reference sort and checks
// =============================================================================
// verilator coverage_off

module lrp_sel_bench
  import pz_pkg::*;
#(
    parameter int N_MAX        = LINK_N_MAX,
    parameter int RANDOM_LINES = 1500
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int B_MAX = b_max(N_MAX);

  // ===========================================================================
  // Stimulus items
  // ===========================================================================

  typedef enum int {
    MAG_RANDOM,
    MAG_SMALL,
    MAG_EQUAL,
    MAG_NARROW
  } mag_mode_t;

  typedef enum int {
    EXCL_NONE,
    EXCL_RANDOM,
    EXCL_PREFIX,
    EXCL_KEEP_FEW,
    EXCL_ALL
  } excl_mode_t;

  typedef struct packed {
    logic                        reset;
    logic                        valid;
    logic                        sol;
    logic                        eol;
    logic [BEAT_W-1:0]           beat;
    logic [LANES-1:0][MAG_W-1:0] mag;
    logic [LANES-1:0]            excl;
  } item_t;

  typedef struct {
    longint   due;
    lrp_set_t lrp;
  } expect_t;

  item_t                            stimulus  [$];
  expect_t                          expected  [$];

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                             rst_n;
  logic                             in_valid;
  logic                             in_sol;
  logic                             in_eol;
  logic     [BEAT_W-1:0]            in_beat;
  logic     [ LANES-1:0][MAG_W-1:0] in_mag;
  logic     [ LANES-1:0]            in_excl;
  logic                             out_valid;
  lrp_set_t                         out_lrp;

  pz_lrp_sel #(
      .N_MAX(N_MAX)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sol   (in_sol),
      .in_eol   (in_eol),
      .in_beat  (in_beat),
      .in_mag   (in_mag),
      .in_excl  (in_excl),
      .out_valid(out_valid),
      .out_lrp  (out_lrp)
  );

  // ===========================================================================
  // Line generation
  // ===========================================================================

  function automatic logic [LANES*B_MAX-1:0] make_exclusion(int beats, excl_mode_t mode);
    logic [LANES*B_MAX-1:0] excl;
    int positions;
    int keep;
    positions = LANES * beats;
    excl = '0;
    case (mode)
      EXCL_RANDOM: begin
        for (int p = 0; p < positions; p++) excl[p] = ($urandom_range(3) == 0);
      end
      EXCL_PREFIX: begin
        keep = $urandom_range(positions, 1);
        for (int p = 0; p < positions - keep; p++) excl[p] = 1'b1;
      end
      EXCL_KEEP_FEW: begin
        excl = '1;
        keep = $urandom_range(4);
        for (int k = 0; k < keep; k++) excl[$urandom_range(positions-1)] = 1'b0;
      end
      EXCL_ALL: excl = '1;
      default:  excl = '0;
    endcase
    return excl;
  endfunction

  // Pushes the beats of one line, or only its first `sent` beats, with idle
  // cycles between beats when `gaps` is set.
  task automatic push_line(int beats, mag_mode_t mag_mode, excl_mode_t excl_mode, int sent = -1,
                           bit gaps = 0);
    logic [LANES*B_MAX-1:0] excl;
    logic [MAG_W-1:0] level;
    item_t item;
    if (sent < 0) sent = beats;
    excl  = make_exclusion(beats, excl_mode);
    level = MAG_W'($urandom_range(63));
    for (int b = 0; b < sent; b++) begin
      item       = '0;
      item.valid = 1'b1;
      item.sol   = (b == 0);
      item.eol   = (b == beats - 1);
      item.beat  = BEAT_W'(b);
      /*verilator unroll_disable*/
      for (int lane = 0; lane < LANES; lane++) begin
        case (mag_mode)
          MAG_SMALL:  item.mag[lane] = MAG_W'($urandom_range(3));
          MAG_EQUAL:  item.mag[lane] = level;
          MAG_NARROW: item.mag[lane] = MAG_W'($urandom_range(7));
          default:    item.mag[lane] = MAG_W'($urandom_range(63));
        endcase
        item.excl[lane] = excl[b*LANES+lane];
      end
      if (gaps && b > 0) push_idle($urandom_range(2));
      stimulus.push_back(item);
    end
  endtask

  task automatic push_idle(int cycles);
    repeat (cycles) stimulus.push_back('0);
  endtask

  task automatic push_reset();
    item_t item;
    item       = '0;
    item.reset = 1'b1;
    stimulus.push_back(item);
  endtask

  function automatic int random_beats();
    return $urandom_range(B_MAX, 1);
  endfunction

  // ===========================================================================
  // Reference: plain sort of the line's unexcluded positions
  // ===========================================================================

  int line_keys [$];
  bit line_open;

  function automatic lrp_set_t reference_lrp();
    lrp_set_t lrp;
    int sorted[$];
    sorted = line_keys;
    sorted.sort();
    lrp = '0;
    for (int i = 0; i < LRPS && i < sorted.size(); i++) begin
      lrp.valid[i] = 1'b1;
      lrp.mag[i]   = MAG_W'(sorted[i] >> POS_W);
      lrp.pos[i]   = POS_W'(sorted[i]);
    end
    return lrp;
  endfunction

  // Model of a beat sampled at edge `sample`. A reset loses every line in
  // flight.
  task automatic model_beat(item_t item, longint sample);
    expect_t result;
    if (item.reset) begin
      expected.delete();
      line_open = 1'b0;
      return;
    end
    if (!item.valid) return;
    if (item.sol) begin
      line_keys.delete();
      line_open = 1'b1;
    end
    if (!line_open) return;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < LANES; lane++) begin
      if (!item.excl[lane]) begin
        line_keys.push_back((int'(item.mag[lane]) << POS_W) | (int'(item.beat) * LANES + lane));
      end
    end
    if (item.eol) begin
      result.due = sample + longint'(LRP_LAT);
      result.lrp = reference_lrp();
      expected.push_back(result);
      line_open = 1'b0;
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  longint edge_count;

  task automatic check_outputs();
    bit due;
    expect_t result;
    due = expected.size() > 0 && expected[0].due == edge_count;
    if (out_valid !== due) begin
      errors++;
      $error("N_MAX=%0d edge %0d: out_valid %b, expected %b", N_MAX, edge_count, out_valid, due);
    end
    if (!due) return;
    result = expected.pop_front();
    if (!out_valid) return;
    checks++;
    /*verilator unroll_disable*/
    for (int i = 0; i < LRPS; i++) begin
      if (out_lrp.valid[i] !== result.lrp.valid[i] || (result.lrp.valid[i] &&
          (out_lrp.pos[i] !== result.lrp.pos[i] || out_lrp.mag[i] !== result.lrp.mag[i]))) begin
        errors++;
        $error("N_MAX=%0d edge %0d: LRP%0d got valid %b pos %0d mag %0d, expected %b %0d %0d",
               N_MAX, edge_count, i, out_lrp.valid[i], out_lrp.pos[i], out_lrp.mag[i],
               result.lrp.valid[i], result.lrp.pos[i], result.lrp.mag[i]);
      end
    end
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================

  task automatic build_scenario();
    // every B with equal and tied mags
    /*verilator unroll_disable*/
    for (int beats = 1; beats <= B_MAX; beats++) begin
      push_line(beats, MAG_EQUAL, EXCL_NONE);
      push_line(beats, MAG_SMALL, EXCL_NONE);
      push_line(beats, MAG_NARROW, EXCL_RANDOM);
      push_line(beats, MAG_NARROW, EXCL_NONE, -1, 1);
      push_idle(1);
    end

    // one line per cycle at B = 1, then back to back with changing B
    repeat (40) push_line(1, MAG_SMALL, EXCL_RANDOM);
    repeat (60) push_line(random_beats(), MAG_NARROW, EXCL_NONE);

    // new sol in mid-line, and an eol after a dropped line
    /*verilator unroll_disable*/
    for (int beats = 2; beats <= B_MAX; beats++) begin
      push_line(beats, MAG_RANDOM, EXCL_NONE, $urandom_range(beats - 1, 1));
      push_line(random_beats(), MAG_SMALL, EXCL_NONE);
    end
    push_line(B_MAX, MAG_RANDOM, EXCL_NONE, 1);
    push_line(1, MAG_RANDOM, EXCL_NONE, 1);
    begin
      item_t orphan;
      orphan       = '0;
      orphan.valid = 1'b1;
      orphan.eol   = 1'b1;
      stimulus.push_back(orphan);
    end

    // excluded lanes, fewer than four unexcluded, every position excluded
    /*verilator unroll_disable*/
    for (int beats = 1; beats <= B_MAX; beats++) begin
      repeat (4) push_line(beats, MAG_SMALL, EXCL_PREFIX);
      repeat (6) push_line(beats, MAG_RANDOM, EXCL_KEEP_FEW);
      push_line(beats, MAG_RANDOM, EXCL_ALL);
    end

    // reset in mid-traffic, with a line in the first cycle after it
    push_line(B_MAX, MAG_RANDOM, EXCL_NONE);
    push_line(B_MAX, MAG_RANDOM, EXCL_NONE, 1);
    push_reset();
    push_line(random_beats(), MAG_SMALL, EXCL_RANDOM);
    push_line(1, MAG_SMALL, EXCL_NONE);
    push_reset();
    push_reset();
    push_line(1, MAG_SMALL, EXCL_NONE);

    // random lines
    /*verilator unroll_disable*/
    for (int n = 0; n < RANDOM_LINES; n++) begin
      int beats;
      beats = random_beats();
      push_line(beats, mag_mode_t'($urandom_range(3)), excl_mode_t'($urandom_range(4)),
                ($urandom_range(15) == 0) ? $urandom_range(beats, 1) : beats, $urandom_range(7
                ) == 0);
      if ($urandom_range(3) == 0) push_idle($urandom_range(3, 1));
      if (n == RANDOM_LINES / 2) push_reset();
    end
  endtask

  // ===========================================================================
  // Driver
  // ===========================================================================

  task automatic drive(item_t item);
    rst_n    <= !item.reset;
    in_valid <= item.valid;
    in_sol   <= item.sol;
    in_eol   <= item.eol;
    in_beat  <= item.beat;
    in_mag   <= item.mag;
    in_excl  <= item.excl;
  endtask

  initial begin
    item_t item;
    done       = 1'b0;
    checks     = 0;
    errors     = 0;
    edge_count = 0;
    line_open  = 1'b0;
    item       = '0;
    item.reset = 1'b1;
    drive(item);
    repeat (3) @(posedge clk);

    build_scenario();
    while (stimulus.size() > 0 || expected.size() > 0) begin
      @(posedge clk);
      edge_count++;
      check_outputs();
      item = (stimulus.size() > 0) ? stimulus.pop_front() : item_t'('0);
      drive(item);
      model_beat(item, edge_count + 1);
    end

    repeat (LRP_LAT + 2) begin
      @(posedge clk);
      edge_count++;
      check_outputs();
    end
    done = 1'b1;
  end

endmodule
