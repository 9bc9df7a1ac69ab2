// =============================================================================
// apd_formal_ram.sv : contents-free RAM wrapper for formal runs
// =============================================================================

// The read data is left undriven and becomes a free value in every cycle, so
// the proofs hold for any SRAM contents.
module apd_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ WIDTH-1:0] o_rdata
);
endmodule
