// =============================================================================
// apd_replica.sv : echo, NEXT and window replica of every pair
// =============================================================================

module apd_replica
  import apd_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_en,
    input  logic         [   NUM_PAIRS-1:0][LANES-1:0][FFIR_OUT_W-1:0] i_echo,
    input  logic         [  NEXT_PATHS-1:0][LANES-1:0][FFIR_OUT_W-1:0] i_next,
    input  logic         [   NUM_PAIRS-1:0][LANES-1:0][FFIR_OUT_W-1:0] i_win,
    input  logic signed  [TIM_ORIGIN_W-1:0]                            i_origin,
    input  interp_coef_t [ INTERP_TAPS-1:0]                            i_coef,
    output res_t         [   NUM_PAIRS-1:0][LANES-1:0]                 o_replica
);

  // ===========================================================================
  // Sum and interpolator per pair
  // ===========================================================================
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    apd_replica_pair u_pair (
        .i_clk    (i_clk),
        .i_en     (i_en),
        .i_echo   (i_echo[pair]),
        .i_next   (i_next[OTHER_PAIRS*pair+:OTHER_PAIRS]),
        .i_win    (i_win[pair]),
        .i_origin (i_origin),
        .i_coef   (i_coef),
        .o_replica(o_replica[pair])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_en))
  else $error("unknown symbol enable");

endmodule
