// =============================================================================
// apd_next_bank.sv : NEXT canceller paths between the four pairs
// =============================================================================

module apd_next_bank
  import apd_pkg::*;
#(
    parameter int NEXT_TAPS = NEXT_TAPS_FULL
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_en,
    input  dac_t      [ NUM_PAIRS-1:0][               LANES-1:0]                 i_x,
    output logic      [NEXT_PATHS-1:0][               LANES-1:0][FFIR_OUT_W-1:0] o_y,
    input  logic      [   PHASE_W-1:0]                                           i_lms_rd_phase,
    input  logic      [   PHASE_W-1:0]                                           i_lms_wr_phase,
    output lms_coef_t [NEXT_PATHS-1:0][NEXT_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] o_lms_rd_coef,
    input  logic      [NEXT_PATHS-1:0][NEXT_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] i_lms_wr_en,
    input  lms_coef_t [NEXT_PATHS-1:0][NEXT_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] i_lms_wr_coef
);

  // path OTHER_PAIRS*victim + j carries the j-th other pair in ascending order
  // every lane of a dense filter reads and writes at the shared phase
  for (genvar victim = 0; victim < NUM_PAIRS; victim++) begin : g_victim
    for (genvar j = 0; j < OTHER_PAIRS; j++) begin : g_path
      localparam int PATH = OTHER_PAIRS * victim + j;
      localparam int DISTURBER = (j < victim) ? j : j + 1;

      apd_ffir #(
          .KIND    (KIND_NEXT),
          .NUM_TAPS(NEXT_TAPS)
      ) u_ffir (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_en          (i_en),
          .i_x           (i_x[DISTURBER]),
          .o_y           (o_y[PATH]),
          .i_lms_rd_index({(2 * NEXT_TAPS / BLOCK_TAPS) {i_lms_rd_phase}}),
          .i_lms_wr_index({(2 * NEXT_TAPS / BLOCK_TAPS) {i_lms_wr_phase}}),
          .o_lms_rd_coef (o_lms_rd_coef[PATH]),
          .i_lms_wr_en   (i_lms_wr_en[PATH]),
          .i_lms_wr_coef (i_lms_wr_coef[PATH])
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> i_en)
  else $error("NEXT coefficient write outside an enabled cycle");

endmodule
