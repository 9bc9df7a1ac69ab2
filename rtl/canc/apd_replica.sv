// =============================================================================
// apd_replica.sv : echo, NEXT and window replica sum and interpolator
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

  // echo, three NEXT paths and the window sum
  localparam int SUM_W = FFIR_OUT_W + 3;
  localparam logic signed [SUM_W-1:0] RES_HI = SUM_W'(2 ** (RES_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] RES_LO = -SUM_W'(2 ** (RES_W - 1));
  localparam int HALF_LSB = 2 ** (REPLICA_DROP - 1);

  res_t [NUM_PAIRS-1:0][LANES-1:0] sum_nxt;
  res_t [NUM_PAIRS-1:0][LANES-1:0] sum_r;

  // ===========================================================================
  // Replica sum, rounded to even and saturated to the residual width
  // ===========================================================================
  always_comb begin
    logic signed [SUM_W-1:0] total;
    logic signed [SUM_W-1:0] tie_up;
    logic signed [SUM_W-1:0] rounded;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        total = SUM_W'($signed(i_echo[pair][lane])) + SUM_W'($signed(i_win[pair][lane]));
        for (int j = 0; j < OTHER_PAIRS; j++) begin
          total += SUM_W'($signed(i_next[OTHER_PAIRS*pair+j][lane]));
        end

        tie_up  = SUM_W'(HALF_LSB - 1) + SUM_W'({1'b0, total[REPLICA_DROP]});
        rounded = (total + tie_up) >>> REPLICA_DROP;

        if (rounded > RES_HI) sum_nxt[pair][lane] = res_t'(RES_HI);
        else if (rounded < RES_LO) sum_nxt[pair][lane] = res_t'(RES_LO);
        else sum_nxt[pair][lane] = res_t'(rounded);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) sum_r <= sum_nxt;
  end

  // ===========================================================================
  // Select and interpolator
  // ===========================================================================
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_interp
    apd_interp u_interp (
        .i_clk    (i_clk),
        .i_en     (i_en),
        .i_sum    (sum_r[pair]),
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
