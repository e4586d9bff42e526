// =============================================================================
// fakeram7_256x32_box.sv : 256x32 macro as a black box
// =============================================================================

// Synthesis keeps the macro as a hard cell, so an equivalence proof of a unit
// with macros takes it as a black box and compares what reaches its pins.
(* blackbox *)
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
endmodule
