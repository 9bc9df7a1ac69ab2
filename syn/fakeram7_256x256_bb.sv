// =============================================================================
// fakeram7_256x256_bb.sv : black box of the save store SRAM macro
// =============================================================================

// The macro has no body here, so its ports are neither read nor driven.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
(* blackbox *)
module fakeram7_256x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    input  logic         we_in,
    input  logic         ce_in
);
endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
