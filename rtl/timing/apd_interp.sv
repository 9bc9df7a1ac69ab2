// =============================================================================
// apd_interp.sv : replica whole-symbol select and fractional interpolator
// =============================================================================

module apd_interp
  import apd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_en,
    input  res_t         [       LANES-1:0] i_sum,
    input  logic signed  [TIM_ORIGIN_W-1:0] i_origin,
    input  interp_coef_t [ INTERP_TAPS-1:0] i_coef,
    output res_t         [       LANES-1:0] o_replica
);

  // the newest sum register covers symbols 2e + 8 and 2e + 9 of the replica
  // leaving in cycle e + 1; eight older cycles reach back to 2e - 8
  localparam int HISTORY = 8;
  localparam int SAMPLES = LANES * (HISTORY + 1);
  localparam int CENTRE = LANES * HISTORY / 2 - INTERP_PRE;
  localparam int PROD_W = RES_W + INTERP_COEF_W;
  localparam int ACC_W = PROD_W + 3;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  localparam acc_t ROUND = acc_t'(2 ** (INTERP_SHIFT - 1));
  localparam acc_t RES_HI = acc_t'(2 ** (RES_W - 1) - 1);
  localparam acc_t RES_LO = -acc_t'(2 ** (RES_W - 1));

  // ===========================================================================
  // Look-ahead history
  // ===========================================================================
  res_t [HISTORY-1:0][LANES-1:0] history_r;
  res_t [SAMPLES-1:0]            samples;

  always_ff @(posedge i_clk) begin
    if (i_en) history_r <= {history_r[HISTORY-2:0], i_sum};
  end

  // samples[m] is R[2e - 8 + m]
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      samples[LANES*HISTORY+lane] = i_sum[lane];
      for (int i = 0; i < HISTORY; i++) begin
        samples[LANES*(HISTORY-1-i)+lane] = history_r[i][lane];
      end
    end
  end

  // ===========================================================================
  // Whole-symbol select
  // ===========================================================================
  res_t [LANES-1:0][INTERP_TAPS-1:0] window_nxt;
  res_t [LANES-1:0][INTERP_TAPS-1:0] window_r;

  // tap t (j = t - 3) of lane l takes R[n + k + j], sample l + k + t + 5
  always_comb begin
    int index;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int t = 0; t < INTERP_TAPS; t++) begin
        index = lane + t + CENTRE + int'(i_origin);
        window_nxt[lane][t] = samples[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) window_r <= window_nxt;
  end

  // ===========================================================================
  // Interpolator products
  // ===========================================================================
  prod_t [LANES-1:0][INTERP_TAPS-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int t = 0; t < INTERP_TAPS; t++) begin
          product_r[lane][t] <= prod_t'(window_r[lane][t]) * prod_t'(i_coef[t]);
        end
      end
    end
  end

  // ===========================================================================
  // Sum, rounding and saturation
  // ===========================================================================
  res_t [LANES-1:0] replica_nxt;
  res_t [LANES-1:0] replica_r;

  always_comb begin
    acc_t total;
    acc_t scaled;
    for (int lane = 0; lane < LANES; lane++) begin
      total = ROUND;
      for (int t = 0; t < INTERP_TAPS; t++) total += acc_t'(product_r[lane][t]);
      scaled = total >>> INTERP_SHIFT;
      if (scaled > RES_HI) replica_nxt[lane] = res_t'(RES_HI);
      else if (scaled < RES_LO) replica_nxt[lane] = res_t'(RES_LO);
      else replica_nxt[lane] = res_t'(scaled);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) replica_r <= replica_nxt;
  end

  assign o_replica = replica_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_data_hold :
  assert property (@(posedge i_clk) !i_en |=> $stable({history_r, window_r, product_r, replica_r}))
  else $error("interpolator register moved in a disabled cycle");

endmodule
