// =============================================================================
// apd_shadow_err.sv : shadow error through the main path copy
// =============================================================================

module apd_shadow_err
  import apd_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_en,
    input  logic                                               i_diff_on,
    input  logic         [          LANES-1:0][FFIR_OUT_W-1:0] i_y_shadow,
    input  logic         [          LANES-1:0][FFIR_OUT_W-1:0] i_y_victim,
    input  logic signed  [   TIM_ORIGIN_W-1:0]                 i_origin,
    input  interp_coef_t [    INTERP_TAPS-1:0]                 i_coef,
    input  logic signed  [   TIM_ORIGIN_W-1:0]                 i_lms_origin,
    input  logic         [SHADOW_FFE_TAPS-1:0][FFE_COEF_W-1:0] i_ffe_coef,
    input  gain_t                                              i_gain,
    input  errq_t        [          LANES-1:0]                 i_canc_err,
    output errq_t        [          LANES-1:0]                 o_shadow_err
);

  // ===========================================================================
  // Cycles, relative to floor(n/2) for symbol n
  // ===========================================================================
  // The replica sum adds the engine outputs of symbol n seven cycles before the
  // replica register, which holds them in the ADC input register cycle n/2+1.
  localparam int ADD_CYCLE = -7;
  localparam int DQ_CYCLE = ADD_CYCLE + 1;
  localparam int SEL_CYCLE = -1;
  localparam int DI_CYCLE = SEL_CYCLE + 2;
  localparam int COEF_CYCLE = 4;
  localparam int PROD_CYCLE = COEF_CYCLE + 1;
  localparam int W_CYCLE = PROD_CYCLE + 4;
  localparam int ERR_CYCLE = CANC_ERR_LAT;

  // The replica selects k in cycle -2 and multiplies in cycle -1. The copy
  // selects in its product cycle instead, with the origin registered from
  // cycle -2, so it keeps one more Dq stage in place of a select register.
  localparam int SPAN_PAIRS = 8;
  localparam int CENTRE = LANES * SPAN_PAIRS / 2 - INTERP_PRE;
  localparam int SAMPLES = LANES * (SPAN_PAIRS + 1);
  localparam int DQ_NEWEST = SEL_CYCLE - DQ_CYCLE - SPAN_PAIRS / 2;
  localparam int DQ_DEPTH = DQ_NEWEST + SPAN_PAIRS + 1;

  // Di[n + 4 - k] for k = 0 to 7 spans symbol pairs floor(n/2) - 2 to + 2
  localparam int PAIR_AHEAD = FFE_PRE / LANES;
  localparam int PAIR_BEHIND = (SHADOW_FFE_TAPS - FFE_PRE) / LANES;
  localparam int TAP_NEWEST = PROD_CYCLE - DI_CYCLE - PAIR_AHEAD;
  localparam int LINE_DEPTH = TAP_NEWEST + PAIR_AHEAD + PAIR_BEHIND + 1;

  // the error port reaches back up to 15 symbols for the lag origin
  localparam int W_DELAY = ERR_CYCLE - W_CYCLE;
  localparam int W_REACH = FRAME_CYCLES;
  localparam int W_DEPTH = W_DELAY + W_REACH + 1;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int D_W = FFIR_OUT_W + 1;
  localparam int DQ_SHIFT = REPLICA_DROP + 4;
  localparam int CQ_W = 9;
  localparam int CQ_SHIFT = 7;
  localparam int INTERP_PROD_W = ERRQ_W + CQ_W;
  localparam int INTERP_SUM_W = INTERP_PROD_W + $clog2(INTERP_TAPS);
  localparam int FQ_SHIFT = 8;
  localparam int GQ_SHIFT = 6;
  localparam int FQ_W = FFE_COEF_W - FQ_SHIFT;
  localparam int GQ_W = GAIN_W - GQ_SHIFT;
  localparam int PROD_W = ERRQ_W + FQ_W;
  localparam int T_W = PROD_W + $clog2(SHADOW_FFE_TAPS);
  localparam int TG_W = T_W + GQ_W + 1;
  localparam int W_SHIFT = 10;
  localparam int W_ROUND_W = TG_W - W_SHIFT;
  localparam int ES_W = ERRQ_W + 1;

  typedef logic signed [CQ_W-1:0] cq_t;
  typedef logic signed [INTERP_PROD_W-1:0] interp_prod_t;
  typedef logic signed [INTERP_SUM_W-1:0] interp_sum_t;
  typedef logic signed [FQ_W-1:0] fq_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [T_W-1:0] t_t;
  typedef logic signed [TG_W-1:0] tg_t;

  localparam cq_t CQ_UNIT = cq_t'(2 ** (INTERP_SHIFT - CQ_SHIFT));
  localparam interp_sum_t INTERP_ROUND = interp_sum_t'(2 ** (CQ_SHIFT - 1));

  function automatic errq_t sat_errq(input logic signed [31:0] value);
    if (value > 32'sd127) return errq_t'(8'sd127);
    if (value < -32'sd128) return errq_t'(-8'sd128);
    return value[ERRQ_W-1:0];
  endfunction

  function automatic cq_t round_coef(input interp_coef_t coef);
    logic signed [INTERP_COEF_W:0] rounded;
    rounded = ($signed({coef[INTERP_COEF_W-1], coef}) +
               (INTERP_COEF_W + 1)'(2 ** (CQ_SHIFT - 1))) >>> CQ_SHIFT;
    if (rounded > (INTERP_COEF_W + 1)'(2 ** (CQ_W - 1) - 1)) return cq_t'(2 ** (CQ_W - 1) - 1);
    if (rounded < -(INTERP_COEF_W + 1)'(2 ** (CQ_W - 1))) return cq_t'(-(2 ** (CQ_W - 1)));
    return rounded[CQ_W-1:0];
  endfunction

  // ===========================================================================
  // Shadow difference, cycle ADD_CYCLE
  // ===========================================================================
  logic  [LANES-1:0][D_W-1:0] diff;
  errq_t [LANES-1:0]          dq_nxt;
  errq_t [LANES-1:0]          dq_r   [DQ_DEPTH];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff[lane] = D_W'($signed(i_y_shadow[lane])) - D_W'($signed(i_y_victim[lane]));
      if (!i_diff_on) diff[lane] = '0;
      dq_nxt[lane] = sat_errq(32'($signed(diff[lane]) >>> DQ_SHIFT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dq_r[0] <= dq_nxt;
      for (int age = 1; age < DQ_DEPTH; age++) dq_r[age] <= dq_r[age-1];
    end
  end

  // ===========================================================================
  // Origin select and interpolator copy, cycles SEL_CYCLE to DI_CYCLE
  // ===========================================================================
  logic signed [TIM_ORIGIN_W-1:0] origin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) origin_r <= '0;
    else if (i_en) origin_r <= i_origin;
  end

  errq_t        [    SAMPLES-1:0]                  samples;
  cq_t          [INTERP_TAPS-1:0]                  cq;
  errq_t        [      LANES-1:0][INTERP_TAPS-1:0] selected;
  interp_prod_t [      LANES-1:0][INTERP_TAPS-1:0] interp_prod_r;
  errq_t        [      LANES-1:0]                  di_nxt;

  // samples[s] is Dq[2e - 8 + s] for the Di[2e], Di[2e + 1] of cycle e + 1
  always_comb begin
    for (int pair = 0; pair <= SPAN_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        samples[LANES*pair+lane] = dq_r[DQ_NEWEST+SPAN_PAIRS-pair][lane];
      end
    end
    for (int t = 0; t < INTERP_TAPS; t++) cq[t] = round_coef(i_coef[t]);
  end

  // tap t (j = t - 3) of lane l takes Dq[n + k + j]
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int t = 0; t < INTERP_TAPS; t++) begin
        selected[lane][t] = samples[lane+t+CENTRE+int'(origin_r)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int t = 0; t < INTERP_TAPS; t++) begin
          interp_prod_r[lane][t] <= interp_prod_t'(selected[lane][t]) * interp_prod_t'(cq[t]);
        end
      end
    end
  end

  always_comb begin
    interp_sum_t total;
    for (int lane = 0; lane < LANES; lane++) begin
      total = INTERP_ROUND;
      for (int t = 0; t < INTERP_TAPS; t++) total += interp_sum_t'(interp_prod_r[lane][t]);
      di_nxt[lane] = sat_errq(32'(total >>> CQ_SHIFT));
    end
  end

  // ===========================================================================
  // Interpolated difference line, from cycle DI_CYCLE
  // ===========================================================================
  errq_t [LANES-1:0] di_line[LINE_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      di_line[0] <= di_nxt;
      for (int tap = 1; tap < LINE_DEPTH; tap++) di_line[tap] <= di_line[tap-1];
    end
  end

  // ===========================================================================
  // Reduced FFE coefficients and gain, cycle COEF_CYCLE
  // ===========================================================================
  fq_t  [SHADOW_FFE_TAPS-1:0] fq_r;
  logic [           GQ_W-1:0] gq_r;
  logic [           GQ_W-1:0] gq_dly_r[2];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
        fq_r[k] <= fq_t'($signed(i_ffe_coef[k]) >>> FQ_SHIFT);
      end
      gq_r        <= i_gain[GAIN_W-1:GQ_SHIFT];
      gq_dly_r[0] <= gq_r;
      gq_dly_r[1] <= gq_dly_r[0];
    end
  end

  // ===========================================================================
  // Products, sum, gain and rounding
  // ===========================================================================
  errq_t                                  di_at   [  LANES] [SHADOW_FFE_TAPS];
  prod_t [LANES-1:0][SHADOW_FFE_TAPS-1:0] prod_r;
  t_t    [LANES-1:0]                      t_nxt;
  t_t    [LANES-1:0]                      t_r;
  tg_t   [LANES-1:0]                      tg_r;
  logic  [LANES-1:0][      W_ROUND_W-1:0] w_round;
  errq_t [LANES-1:0]                      w_line  [W_DEPTH];

  // symbol n + 4 - k of lane n mod 2 sits in pair offset floor((lane + 4 - k) / 2)
  always_comb begin
    int offset;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
        offset = lane + FFE_PRE - k;
        di_at[lane][k] = di_line[TAP_NEWEST+PAIR_AHEAD-(offset>>>1)][offset&1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
          prod_r[lane][k] <= PROD_W'(fq_r[k]) * PROD_W'(di_at[lane][k]);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      t_nxt[lane] = '0;
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) t_nxt[lane] += T_W'(prod_r[lane][k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      t_r <= t_nxt;
      for (int lane = 0; lane < LANES; lane++) begin
        tg_r[lane] <= TG_W'(t_r[lane]) * $signed({1'b0, gq_dly_r[1]});
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      w_round[lane] = W_ROUND_W'((tg_r[lane] + (TG_W'(1) <<< (W_SHIFT - 1))) >>> W_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        w_line[0][lane] <= sat_errq(32'($signed(w_round[lane])));
      end
      for (int age = 1; age < W_DEPTH; age++) w_line[age] <= w_line[age-1];
    end
  end

  // ===========================================================================
  // Shadow error of the symbol on the error port, cycle ERR_CYCLE
  // ===========================================================================
  logic  [      4:0] delay;
  errq_t [LANES-1:0] w_sel;

  always_comb begin
    if (i_lms_origin < 0) delay = 5'(FRAME_SYMBOLS + int'(i_lms_origin));
    else delay = 5'(i_lms_origin);
  end

  // symbol age 0 is lane 1 of the error cycle, age 1 its lane 0
  always_comb begin
    int age;
    for (int par = 0; par < LANES; par++) begin
      age               = (LANES - 1 - par) + int'(delay);
      w_sel[par]        = w_line[W_DELAY+age/LANES][LANES-1-(age%LANES)];
      o_shadow_err[par] = sat_errq(32'($signed(ES_W'(i_canc_err[par]) - ES_W'(w_sel[par]))));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (W_DELAY >= 0 && TAP_NEWEST >= 0 && DQ_NEWEST >= 0)
    else $fatal(1, "shadow error pipeline does not fit the cycle budget");
    assert (SHADOW_FFE_TAPS * (64'sd1 <<< (PROD_W - 2)) < (64'sd1 <<< (T_W - 1)))
    else $fatal(1, "shadow error sum too narrow");
    assert (INTERP_TAPS * (64'sd1 <<< (INTERP_PROD_W - 2)) + 64'(INTERP_ROUND) <
            (64'sd1 <<< (INTERP_SUM_W - 1)))
    else $fatal(1, "interpolator copy sum too narrow");
    assert (CENTRE - TIM_ORIGIN_MAX >= 0 &&
            LANES - 1 + INTERP_TAPS - 1 + CENTRE + TIM_ORIGIN_MAX < SAMPLES)
    else $fatal(1, "origin select reaches outside the Dq stages");
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(
      {i_diff_on, i_gain, i_ffe_coef, i_origin, i_coef, i_lms_origin}
  ))
  else $error("unknown shadow error input");

  a_origin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |->
      int'(i_origin) <= TIM_ORIGIN_MAX && int'(i_origin) >= -TIM_ORIGIN_MAX)
  else $error("lag origin outside the select range");

  a_error_origin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |->
      int'(i_lms_origin) <= TIM_ORIGIN_MAX && int'(i_lms_origin) >= -TIM_ORIGIN_MAX)
  else $error("error port origin outside the reach of the shadow difference line");

  // with k = 0 and the unit centre tap the copy passes Dq through
  logic              unit_nxt;
  logic              unit_r;
  errq_t [LANES-1:0] centre_r;

  always_comb begin
    unit_nxt = origin_r == '0;
    for (int t = 0; t < INTERP_TAPS; t++) begin
      unit_nxt &= cq[t] == ((t == INTERP_PRE) ? CQ_UNIT : cq_t'(0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unit_r <= 1'b0;
    else if (i_en) unit_r <= unit_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) centre_r[lane] <= samples[lane+INTERP_PRE+CENTRE];
    end
  end

  a_unit_interp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && unit_r |-> di_nxt == centre_r)
  else $error("interpolator copy changes Dq at origin 0 and the unit tap");

endmodule
