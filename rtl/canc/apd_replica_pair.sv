// =============================================================================
// apd_replica_pair.sv : one pair's replica sum and interpolator
// =============================================================================

module apd_replica_pair
  import apd_pkg::*;
(
    input  logic                                                            i_clk,
    input  logic                                                            i_en,
    input  logic         [       LANES-1:0][FFIR_OUT_W-1:0]                 i_echo,
    input  logic         [ OTHER_PAIRS-1:0][     LANES-1:0][FFIR_OUT_W-1:0] i_next,
    input  logic         [       LANES-1:0][FFIR_OUT_W-1:0]                 i_win,
    input  logic signed  [TIM_ORIGIN_W-1:0]                                 i_origin,
    input  interp_coef_t [ INTERP_TAPS-1:0]                                 i_coef,
    output res_t         [       LANES-1:0]                                 o_replica
);

  // echo, three NEXT paths and the window sum
  localparam int SUM_W = FFIR_OUT_W + 3;
  localparam logic signed [SUM_W-1:0] RES_HI = SUM_W'(2 ** (RES_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] RES_LO = -SUM_W'(2 ** (RES_W - 1));
  localparam int HALF_LSB = 2 ** (REPLICA_DROP - 1);

  res_t [LANES-1:0] sum_nxt;
  res_t [LANES-1:0] sum_r;

  // ===========================================================================
  // Replica sum, rounded to even and saturated to the residual width
  // ===========================================================================
  always_comb begin
    logic signed [SUM_W-1:0] total;
    logic signed [SUM_W-1:0] tie_up;
    logic signed [SUM_W-1:0] rounded;
    for (int lane = 0; lane < LANES; lane++) begin
      total = SUM_W'($signed(i_echo[lane])) + SUM_W'($signed(i_win[lane]));
      for (int path = 0; path < OTHER_PAIRS; path++) begin
        total += SUM_W'($signed(i_next[path][lane]));
      end

      tie_up  = SUM_W'(HALF_LSB - 1) + SUM_W'({1'b0, total[REPLICA_DROP]});
      rounded = (total + tie_up) >>> REPLICA_DROP;

      if (rounded > RES_HI) sum_nxt[lane] = res_t'(RES_HI);
      else if (rounded < RES_LO) sum_nxt[lane] = res_t'(RES_LO);
      else sum_nxt[lane] = res_t'(rounded);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) sum_r <= sum_nxt;
  end

  // ===========================================================================
  // Select and interpolator
  // ===========================================================================
  apd_interp u_interp (
      .i_clk    (i_clk),
      .i_en     (i_en),
      .i_sum    (sum_r),
      .i_origin (i_origin),
      .i_coef   (i_coef),
      .o_replica(o_replica)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_sum_hold :
  assert property (@(posedge i_clk) !i_en |=> $stable(sum_r))
  else $error("replica sum changed without a symbol enable");

endmodule
