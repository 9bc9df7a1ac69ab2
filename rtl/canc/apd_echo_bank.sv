// =============================================================================
// apd_echo_bank.sv : dense echo canceller filters of the four pairs
// =============================================================================

module apd_echo_bank
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_en,
    input  dac_t      [NUM_PAIRS-1:0][               LANES-1:0]                 i_x,
    output logic      [NUM_PAIRS-1:0][               LANES-1:0][FFIR_OUT_W-1:0] o_y,
    input  logic      [  PHASE_W-1:0]                                           i_lms_rd_phase,
    input  logic      [  PHASE_W-1:0]                                           i_lms_wr_phase,
    output lms_coef_t [NUM_PAIRS-1:0][ECHO_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] o_lms_rd_coef,
    input  logic      [NUM_PAIRS-1:0][ECHO_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] i_lms_wr_en,
    input  lms_coef_t [NUM_PAIRS-1:0][ECHO_TAPS/BLOCK_TAPS-1:0][     LANES-1:0] i_lms_wr_coef
);

  // every lane of a dense filter reads and writes at the shared phase
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    apd_ffir #(
        .KIND    (KIND_ECHO),
        .NUM_TAPS(ECHO_TAPS)
    ) u_ffir (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_en          (i_en),
        .i_x           (i_x[pair]),
        .o_y           (o_y[pair]),
        .i_lms_rd_index({(2 * ECHO_TAPS / BLOCK_TAPS) {i_lms_rd_phase}}),
        .i_lms_wr_index({(2 * ECHO_TAPS / BLOCK_TAPS) {i_lms_wr_phase}}),
        .o_lms_rd_coef (o_lms_rd_coef[pair]),
        .i_lms_wr_en   (i_lms_wr_en[pair]),
        .i_lms_wr_coef (i_lms_wr_coef[pair])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> i_en)
  else $error("echo coefficient write outside an enabled cycle");

endmodule
