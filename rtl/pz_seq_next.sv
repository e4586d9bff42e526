// =============================================================================
// pz_seq_next.sv : next block of a stage, fired by time
// =============================================================================

module pz_seq_next
  import pz_pkg::*;
#(
    parameter type blk_t = blk_desc_t
) (
    input logic clk,
    // Assertions are disabled on rst_n, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [TIME_W-1:0] now,

    input logic              load_valid,
    input logic [TIME_W-1:0] load_time,
    input blk_t              load_blk,

    input logic kill,

    output logic              next_valid,
    output logic [TIME_W-1:0] next_time,
    output blk_t              next_blk,
    output logic              go
);

  // ===========================================================================
  // Holder
  // ===========================================================================

  assign go = next_valid && now == next_time && !kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_time  <= '0;
      next_blk   <= '0;
    end else begin
      if (load_valid) begin
        next_valid <= 1'b1;
        next_time  <= load_time;
        next_blk   <= load_blk;
      end else if (go || kill) begin
        next_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // a held block is replaced only once it has fired or been killed
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !next_valid || go || kill);

  // a block is loaded ahead of its time, never on or after it
  logic [TIME_W-1:0] load_lead;

  assign load_lead = load_time - now;

  a_load_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_lead != '0 && !load_lead[TIME_W-1]);

endmodule
