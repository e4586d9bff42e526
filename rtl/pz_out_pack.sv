// =============================================================================
// pz_out_pack.sv : dense packing of information bits into beats
// =============================================================================

module pz_out_pack
  import pz_pkg::*;
#(
    parameter bit SOFT = 1'b1
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // row words, bits word_lo to word_hi hold information
    input logic                          word_valid,
    input logic [ LANES-1:0]             word,
    // unused without SOFT
    // verilator lint_off UNUSEDSIGNAL
    input logic [ LANES-1:0][SOFT_W-1:0] word_soft,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LANE_W-1:0]             word_lo,
    input logic [LANE_W-1:0]             word_hi,
    input logic                          word_first,
    input logic                          word_last,

    // packed beats, the last of a block zero-padded
    output logic                         beat_valid,
    output logic [LANES-1:0]             beat_data,
    output logic [LANES-1:0][SOFT_W-1:0] beat_soft,
    output logic                         beat_first,
    output logic                         beat_last
);

  localparam int FILL_W = LANE_W + 1;

  // ===========================================================================
  // Lane fields
  // ===========================================================================

  // Each lane moves as one field, the decision in bit 0 and the soft value
  // above it, so one shifter packs both.

  localparam int FIELD_W = SOFT ? SOFT_W + 1 : 1;

  typedef logic [LANES-1:0][FIELD_W-1:0] fields_t;
  typedef logic [2*LANES-1:0][FIELD_W-1:0] wide_t;

  fields_t word_fields;
  fields_t beat_fields;

  if (SOFT) begin : g_soft
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign word_fields[i] = {word_soft[i], word[i]};
      assign beat_data[i]   = beat_fields[i][0];
      assign beat_soft[i]   = beat_fields[i][FIELD_W-1:1];
    end
  end else begin : g_hard
    assign word_fields = word;
    assign beat_data   = beat_fields;
    assign beat_soft   = '0;
  end

  function automatic fields_t keep_lanes(fields_t value, logic [LANES-1:0] keep);
    fields_t kept;
    for (int i = 0; i < LANES; i++) begin
      kept[i] = value[i] & {FIELD_W{keep[i]}};
    end
    return kept;
  endfunction

  // ===========================================================================
  // Stage 1: alignment
  // ===========================================================================

  // The fill level that each word lands on is counted here, a stage ahead of
  // the merge, so the merge shift does not wait for the fill add. Lanes above
  // word_hi are cleared before the shift, so the mask does not wait for
  // word_hi - word_lo, and the shift itself drops the lanes below word_lo.

  logic                 aligned_valid;
  fields_t              aligned;
  logic    [ LANES-1:0] word_keep;
  logic    [FILL_W-1:0] aligned_fill;
  logic                 aligned_full;
  logic                 aligned_exact;
  logic                 aligned_first;
  logic                 aligned_last;
  logic    [FILL_W-1:0] count;
  logic    [  FILL_W:0] total;
  logic    [FILL_W-1:0] fill;

  assign count = FILL_W'(word_hi - word_lo) + 1'b1;
  assign word_keep = {LANES{1'b1}} >> (LANE_W'(LANES - 1) - word_hi);
  assign total = (FILL_W + 1)'(fill) + (FILL_W + 1)'(count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid <= 1'b0;
      fill          <= '0;
    end else begin
      aligned_valid <= word_valid;
      if (word_valid) begin
        fill <= word_last ? '0 : FILL_W'(total[LANE_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      aligned <= keep_lanes(word_fields, word_keep) >> (FIELD_W * word_lo);
      aligned_fill <= fill;
      aligned_full <= total >= (FILL_W + 1)'(LANES);
      aligned_exact <= total == (FILL_W + 1)'(LANES);
      aligned_first <= word_first;
      aligned_last <= word_last;
    end
  end

  // ===========================================================================
  // Stage 2: accumulation
  // ===========================================================================

  fields_t held;
  wide_t   merged;
  logic    first_pending;
  logic    flush;
  fields_t flush_data;

  assign merged = {{$bits(
      fields_t
  ) {1'b0}}, held} | ({{$bits(
      fields_t
  ) {1'b0}}, aligned} << (FIELD_W * aligned_fill));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held          <= '0;
      first_pending <= 1'b0;
      flush         <= 1'b0;
      flush_data    <= '0;
      beat_valid    <= 1'b0;
      beat_fields   <= '0;
      beat_first    <= 1'b0;
      beat_last     <= 1'b0;
    end else begin
      flush      <= 1'b0;
      beat_valid <= 1'b0;
      beat_first <= 1'b0;
      beat_last  <= 1'b0;

      if (flush) begin
        // remainder of a last word that filled one beat and spilled into another
        beat_valid  <= 1'b1;
        beat_fields <= flush_data;
        beat_last   <= 1'b1;
      end

      if (aligned_valid) begin
        if (aligned_full) begin
          beat_valid    <= 1'b1;
          beat_fields   <= merged[LANES-1:0];
          beat_first    <= first_pending || aligned_first;
          beat_last     <= aligned_last && aligned_exact;
          held          <= merged[2*LANES-1:LANES];
          first_pending <= 1'b0;
          if (aligned_last && !aligned_exact) begin
            flush      <= 1'b1;
            flush_data <= merged[2*LANES-1:LANES];
          end
        end else if (aligned_last) begin
          beat_valid    <= 1'b1;
          beat_fields   <= merged[LANES-1:0];
          beat_first    <= first_pending || aligned_first;
          beat_last     <= 1'b1;
          first_pending <= 1'b0;
        end else begin
          held          <= merged[LANES-1:0];
          first_pending <= first_pending || aligned_first;
        end
        if (aligned_last) begin
          held <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_flush_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !aligned_valid);

  a_block_starts_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      aligned_valid && aligned_first |-> aligned_fill == '0 && !first_pending);

  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> word_lo <= word_hi);

endmodule
