// =============================================================================
// apd_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module apd_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Macro selection
  // ===========================================================================
  localparam int MACRO_WIDTH = 256;

  if ((DEPTH != 64 && DEPTH != 256) || WIDTH > MACRO_WIDTH || WIDTH < 1) begin : g_no_macro
    $error("apd_ram_sp: no macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

  // ===========================================================================
  // Macro
  // ===========================================================================
  logic [MACRO_WIDTH-1:0] macro_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bits above WIDTH are padding
  logic [MACRO_WIDTH-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_wdata = MACRO_WIDTH'(i_wdata);

  if (DEPTH == 256) begin : g_256
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .rd_out (macro_rdata),
        .addr_in(i_addr),
        .wd_in  (macro_wdata),
        .we_in  (i_we),
        .ce_in  (i_ce)
    );
  end else begin : g_64
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .rd_out (macro_rdata),
        .addr_in(i_addr),
        .wd_in  (macro_wdata),
        .we_in  (i_we),
        .ce_in  (i_ce)
    );
  end

  assign o_rdata = macro_rdata[WIDTH-1:0];

endmodule
