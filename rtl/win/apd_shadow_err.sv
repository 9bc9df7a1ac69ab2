// =============================================================================
// apd_shadow_err.sv : shadow error through a reduced FFE copy
// =============================================================================

module apd_shadow_err
  import apd_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_en,
    input  logic                                        i_diff_on,
    input  logic  [          LANES-1:0][FFIR_OUT_W-1:0] i_y_shadow,
    input  logic  [          LANES-1:0][FFIR_OUT_W-1:0] i_y_victim,
    input  logic  [SHADOW_FFE_TAPS-1:0][FFE_COEF_W-1:0] i_ffe_coef,
    input  gain_t                                       i_gain,
    input  errq_t [          LANES-1:0]                 i_canc_err,
    output errq_t [          LANES-1:0]                 o_shadow_err
);

  // ===========================================================================
  // Cycles, relative to floor(n/2) for symbol n
  // ===========================================================================
  // The replica sum adds the engine outputs of symbol n seven cycles before the
  // replica register, which holds them in the ADC input register cycle n/2+1.
  localparam int ADD_CYCLE = -7;
  localparam int DQ_CYCLE = ADD_CYCLE + 1;
  localparam int COEF_CYCLE = 4;
  localparam int PROD_CYCLE = COEF_CYCLE + 1;
  localparam int W_CYCLE = PROD_CYCLE + 4;
  localparam int ERR_CYCLE = CANC_ERR_LAT;

  // Dq[n + 4 - k] for k = 0 to 7 spans symbol pairs floor(n/2) - 2 to + 2
  localparam int PAIR_AHEAD = FFE_PRE / LANES;
  localparam int PAIR_BEHIND = (SHADOW_FFE_TAPS - FFE_PRE) / LANES;
  localparam int TAP_NEWEST = PROD_CYCLE - DQ_CYCLE - PAIR_AHEAD;
  localparam int LINE_DEPTH = TAP_NEWEST + PAIR_AHEAD + PAIR_BEHIND + 1;
  localparam int W_DELAY = ERR_CYCLE - W_CYCLE;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int D_W = FFIR_OUT_W + 1;
  localparam int DQ_SHIFT = REPLICA_DROP + 4;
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

  typedef logic signed [FQ_W-1:0] fq_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [T_W-1:0] t_t;
  typedef logic signed [TG_W-1:0] tg_t;

  function automatic errq_t sat_errq(input logic signed [31:0] value);
    if (value > 32'sd127) return errq_t'(8'sd127);
    if (value < -32'sd128) return errq_t'(-8'sd128);
    return value[ERRQ_W-1:0];
  endfunction

  // ===========================================================================
  // Shadow difference, cycle ADD_CYCLE
  // ===========================================================================
  logic  [LANES-1:0][D_W-1:0] diff;
  errq_t [LANES-1:0]          dq_nxt;
  errq_t [LANES-1:0]          dq_line[LINE_DEPTH];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff[lane] = D_W'($signed(i_y_shadow[lane])) - D_W'($signed(i_y_victim[lane]));
      if (!i_diff_on) diff[lane] = '0;
      dq_nxt[lane] = sat_errq(32'($signed(diff[lane]) >>> DQ_SHIFT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dq_line[0] <= dq_nxt;
      for (int tap = 1; tap < LINE_DEPTH; tap++) dq_line[tap] <= dq_line[tap-1];
    end
  end

  // ===========================================================================
  // Reduced FFE coefficients and gain, cycle COEF_CYCLE
  // ===========================================================================
  fq_t [SHADOW_FFE_TAPS-1:0] fq_r;
  logic [GQ_W-1:0] gq_r;
  logic [GQ_W-1:0] gq_dly_r[2];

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
  errq_t                                  dq_at   [    LANES] [SHADOW_FFE_TAPS];
  prod_t [LANES-1:0][SHADOW_FFE_TAPS-1:0] prod_r;
  t_t    [LANES-1:0]                      t_nxt;
  t_t    [LANES-1:0]                      t_r;
  tg_t   [LANES-1:0]                      tg_r;
  logic  [LANES-1:0][      W_ROUND_W-1:0] w_round;
  errq_t [LANES-1:0]                      w_line  [W_DELAY+1];

  // symbol n + 4 - k of lane n mod 2 sits in pair offset floor((lane + 4 - k) / 2)
  always_comb begin
    int offset;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
        offset = lane + FFE_PRE - k;
        dq_at[lane][k] = dq_line[TAP_NEWEST+PAIR_AHEAD-(offset>>>1)][offset&1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
          prod_r[lane][k] <= PROD_W'(fq_r[k]) * PROD_W'(dq_at[lane][k]);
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
      for (int tap = 1; tap <= W_DELAY; tap++) w_line[tap] <= w_line[tap-1];
    end
  end

  // ===========================================================================
  // Shadow error, cycle ERR_CYCLE
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_shadow_err[lane] =
          sat_errq(32'($signed(ES_W'(i_canc_err[lane]) - ES_W'(w_line[W_DELAY][lane]))));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (W_DELAY >= 0 && TAP_NEWEST >= 0)
    else $fatal(1, "shadow error pipeline does not fit the cycle budget");
    assert (SHADOW_FFE_TAPS * (64'sd1 <<< (PROD_W - 2)) < (64'sd1 <<< (T_W - 1)))
    else $fatal(1, "shadow error sum too narrow");
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(
      {i_diff_on, i_gain, i_ffe_coef}
  ))
  else $error("unknown shadow error input");

endmodule
