// =============================================================================
// apd_rx_front.sv : ADC register, residual, offset loop, gain and AGC
// =============================================================================

module apd_rx_front (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_en,
    input  logic             [apd_pkg::PHASE_W-1:0] i_phi,
    input  logic                                    i_flush,
    input  logic                                    i_run,
    input  logic                                    i_freeze,
    input  logic                                    i_offset_on,
    input  logic                                    i_agc_active,
    input  logic                                    i_agc_fine,
    input  apd_pkg::adc_t    [                 1:0] i_adc,
    input  apd_pkg::res_t    [                 1:0] i_replica,
    input  logic             [                 3:0] i_offset_shift,
    input  logic             [                15:0] i_clip_window,
    input  apd_pkg::gain_t                          i_gain_init,
    input  logic             [                 4:0] i_agc_shift,
    input  logic                                    i_load,
    input  apd_pkg::gain_t                          i_load_gain,
    input  apd_pkg::offset_t                        i_load_offset,
    output apd_pkg::eq_t     [                 1:0] o_z,
    output logic                                    o_clip_event,
    output logic                                    o_clip_active,
    output apd_pkg::gain_t                          o_gain,
    output apd_pkg::offset_t                        o_offset,
    output apd_pkg::errq_t   [                 1:0] o_res_err
);

  import apd_pkg::*;

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int CLIP_W = 16;
  localparam int RES_SUM_W = RES_W + 1;
  localparam int OFFSET_SUM_W = RES_W + 3;
  localparam int OFFSET_ACC_W = OFFSET_W + 16;
  localparam int GAIN_PROD_W = RES_W + GAIN_W + 1;
  localparam int GAIN_OUT_W = GAIN_PROD_W - GAIN_SHIFT;
  localparam int LEVEL_W = EQ_W + $clog2(LANES * FRAME_CYCLES) + 1;
  localparam int GAIN_FRAC_W = 4;
  localparam int GAIN_FINE_W = GAIN_W + GAIN_FRAC_W;
  localparam int GAIN_SUM_W = LEVEL_W + GAIN_FRAC_W + 1;
  localparam int ERR_SUM_W = RES_W + 1;
  localparam int ERR_SHIFT = 4;

  // AGC target, 16 magnitudes of 2048 (8 units) per frame
  localparam int AGC_TARGET = LANES * FRAME_CYCLES * 2048;
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = LEVEL_W'(-AGC_TARGET);
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX =
      LEVEL_W'(LANES * FRAME_CYCLES * (2 ** (EQ_W - 1)) - AGC_TARGET);

  // residual register (e+2) to the canceller error port (e+20)
  localparam int RES_ERR_DELAY = CANC_ERR_LAT - 2;

  localparam logic signed [RES_W-1:0] RES_MAX = {1'b0, {(RES_W - 1) {1'b1}}};
  localparam logic signed [RES_W-1:0] RES_MIN = {1'b1, {(RES_W - 1) {1'b0}}};
  localparam logic signed [EQ_W-1:0] EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam logic signed [EQ_W-1:0] EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};
  localparam logic signed [OFFSET_W-1:0] OFFSET_MAX = {1'b0, {(OFFSET_W - 1) {1'b1}}};
  localparam logic signed [OFFSET_W-1:0] OFFSET_MIN = {1'b1, {(OFFSET_W - 1) {1'b0}}};
  localparam logic signed [ERRQ_W-1:0] ERRQ_MAX = {1'b0, {(ERRQ_W - 1) {1'b1}}};
  localparam logic signed [ERRQ_W-1:0] ERRQ_MIN = {1'b1, {(ERRQ_W - 1) {1'b0}}};
  localparam gain_t GAIN_MAX = '1;
  localparam logic [GAIN_FINE_W-1:0] GAIN_FINE_MAX = '1;

  // ===========================================================================
  // ADC input register
  // ===========================================================================
  adc_t [LANES-1:0] adc_r;

  always_ff @(posedge i_clk) begin
    if (i_en) adc_r <= i_adc;
  end

  // ===========================================================================
  // Clip detection and window
  // ===========================================================================
  logic              rail_hit;
  logic              clip_event;
  logic              clip_active;
  logic [CLIP_W-1:0] clip_count_r;
  logic [CLIP_W-1:0] clip_count_nxt;

  always_comb begin
    rail_hit = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (adc_r[lane] == ADC_MIN || adc_r[lane] == ADC_MAX) rail_hit = 1'b1;
    end
  end

  // The ADC register is not reset, so a stale rail code must not count
  // before the run starts.
  assign clip_event  = i_en && i_run && rail_hit;
  assign clip_active = (clip_count_r != '0);

  always_comb begin
    clip_count_nxt = clip_count_r;
    if (clip_event) clip_count_nxt = i_clip_window;
    else if (i_en && clip_active) clip_count_nxt = clip_count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clip_count_r <= '0;
    else clip_count_r <= clip_count_nxt;
  end

  // ===========================================================================
  // Residual
  // ===========================================================================
  offset_t                     offset_r;
  res_t        [    LANES-1:0] res_r;
  res_t        [    LANES-1:0] res_nxt;
  logic signed [RES_SUM_W-1:0] res_sum  [LANES];

  // one three-operand add per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      res_sum[lane] = (RES_SUM_W'(adc_r[lane]) <<< RES_FRAC) - RES_SUM_W'(offset_r)
          - RES_SUM_W'(i_replica[lane]);
      if (res_sum[lane] > RES_SUM_W'(RES_MAX)) res_nxt[lane] = RES_MAX;
      else if (res_sum[lane] < RES_SUM_W'(RES_MIN)) res_nxt[lane] = RES_MIN;
      else res_nxt[lane] = res_sum[lane][RES_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) res_r <= res_nxt;
  end

  // ===========================================================================
  // Offset loop
  // ===========================================================================
  logic                           offset_run;
  logic signed [OFFSET_ACC_W-1:0] offset_round;
  logic signed [OFFSET_ACC_W-1:0] offset_acc;
  logic signed [OFFSET_SUM_W-1:0] offset_sum;
  offset_t                        offset_nxt;

  assign offset_run = i_en && i_run && i_offset_on && !i_freeze && !clip_active;

  // A shift of zero has no half-LSB to add.
  always_comb begin
    offset_round = '0;
    if (i_offset_shift != '0) offset_round = OFFSET_ACC_W'(1) <<< (i_offset_shift - 1'b1);
  end

  // o + ((s0 + s1 + rnd) >>> k) is formed as ((o << k) + s0 + s1 + rnd) >>> k,
  // which is exact and keeps a single carry-propagate add in the loop.
  always_comb begin
    offset_acc = (OFFSET_ACC_W'(offset_r) <<< i_offset_shift) + OFFSET_ACC_W'(res_r[0])
        + OFFSET_ACC_W'(res_r[1]) + offset_round;
    offset_sum = OFFSET_SUM_W'(offset_acc >>> i_offset_shift);
    if (offset_sum > OFFSET_SUM_W'(OFFSET_MAX)) offset_nxt = OFFSET_MAX;
    else if (offset_sum < OFFSET_SUM_W'(OFFSET_MIN)) offset_nxt = OFFSET_MIN;
    else offset_nxt = offset_sum[OFFSET_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offset_r <= '0;
    else if (i_load) offset_r <= i_load_offset;
    else if (offset_run) offset_r <= offset_nxt;
  end

  // ===========================================================================
  // Digital gain
  // ===========================================================================
  gain_t                         gain_r;
  logic        [GAIN_FRAC_W-1:0] gain_frac_r;
  eq_t         [      LANES-1:0] z_r;
  eq_t         [      LANES-1:0] z_nxt;
  logic signed [ GAIN_OUT_W-1:0] gain_out    [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      // rounding constant in the same expression, so it joins the product tree
      gain_out[lane] = GAIN_OUT_W'((GAIN_PROD_W'(res_r[lane]) * $signed({1'b0, gain_r}) +
                                    (GAIN_PROD_W'(1) <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
      if (gain_out[lane] > GAIN_OUT_W'(EQ_MAX)) z_nxt[lane] = EQ_MAX;
      else if (gain_out[lane] < GAIN_OUT_W'(EQ_MIN)) z_nxt[lane] = EQ_MIN;
      else z_nxt[lane] = gain_out[lane][EQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) z_r <= z_nxt;
  end

  // ===========================================================================
  // AGC
  // ===========================================================================
  logic                          agc_cycle;
  logic                          frame_first;
  logic                          frame_last;
  logic                          agc_update;
  logic        [      LANES-1:0] z_negative;
  logic signed [    LEVEL_W-1:0] level_term    [LANES];
  logic        [    LEVEL_W-1:0] level_round;
  logic signed [    LEVEL_W-1:0] level_base;
  logic signed [    LEVEL_W-1:0] level_sum;
  logic signed [    LEVEL_W-1:0] level_r;
  logic                          level_ran_r;
  logic                          level_ran_nxt;
  logic signed [    LEVEL_W-1:0] agc_step;
  logic signed [ GAIN_SUM_W-1:0] gain_delta;
  logic signed [ GAIN_SUM_W-1:0] gain_sum;
  logic        [GAIN_FINE_W-1:0] gain_nxt;

  assign agc_cycle   = i_en && i_agc_active && i_run && !i_freeze && !clip_active;
  assign frame_first = (i_phi == '0);
  assign frame_last  = (i_phi == '1);
  assign agc_update  = agc_cycle && frame_last && level_ran_r;

  // The frame target is subtracted when the sum starts, so the phi = 7 sum
  // is already the level error. A negative z is inverted and its +1 joins the
  // same carry-save add.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      z_negative[lane] = z_r[lane][EQ_W-1];
      level_term[lane] = $signed(LEVEL_W'({1'b0, z_r[lane] ^ {EQ_W{z_negative[lane]}}}));
    end
    level_round = LEVEL_W'(z_negative[0]) + LEVEL_W'(z_negative[1]);
    level_base  = frame_first ? LEVEL_MIN : level_r;
    level_sum   = level_base + level_term[0] + level_term[1] + $signed(level_round);
  end

  // A frame broken by a stopped cycle holds its sum until the next frame start,
  // so the sum never runs on across frames.
  assign level_ran_nxt = agc_cycle && (frame_first || level_ran_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      level_r     <= '0;
      level_ran_r <= 1'b0;
    end else if (i_en) begin
      level_ran_r <= level_ran_nxt;
      if (level_ran_nxt) level_r <= level_sum;
    end
  end

  // The gain carries four fraction bits below the multiplier's LSB. A normal
  // update subtracts the step at the integer LSB and a fine update at the
  // fraction LSB, sixteen times more slowly.
  always_comb begin
    agc_step   = level_sum >>> i_agc_shift;
    gain_delta = i_agc_fine ? GAIN_SUM_W'(agc_step) : GAIN_SUM_W'(agc_step) <<< GAIN_FRAC_W;
    gain_sum   = $signed(GAIN_SUM_W'({gain_r, gain_frac_r})) - gain_delta;
    if (gain_sum < 0) gain_nxt = '0;
    else if (gain_sum > $signed(GAIN_SUM_W'(GAIN_FINE_MAX))) gain_nxt = GAIN_FINE_MAX;
    else gain_nxt = gain_sum[GAIN_FINE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) {gain_r, gain_frac_r} <= {i_gain_init, GAIN_FRAC_W'(0)};
    else if (i_load) {gain_r, gain_frac_r} <= {i_load_gain, GAIN_FRAC_W'(0)};
    else if (agc_update) {gain_r, gain_frac_r} <= gain_nxt;
  end

  // ===========================================================================
  // Residual error delay
  // ===========================================================================
  logic signed [    ERR_SUM_W-1:0]            err_sum    [LANES];
  errq_t       [        LANES-1:0]            err_code;
  errq_t       [RES_ERR_DELAY-1:0][LANES-1:0] err_line_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      err_sum[lane] = (ERR_SUM_W'(res_r[lane]) + (ERR_SUM_W'(1) <<< (ERR_SHIFT - 1))) >>> ERR_SHIFT;
      if (err_sum[lane] > ERR_SUM_W'(ERRQ_MAX)) err_code[lane] = ERRQ_MAX;
      else if (err_sum[lane] < ERR_SUM_W'(ERRQ_MIN)) err_code[lane] = ERRQ_MIN;
      else err_code[lane] = err_sum[lane][ERRQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) err_line_r <= {err_line_r[RES_ERR_DELAY-2:0], err_code};
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_z           = z_r;
  assign o_clip_event  = clip_event;
  assign o_clip_active = clip_active;
  assign o_gain        = gain_r;
  assign o_offset      = offset_r;
  assign o_res_err     = err_line_r[RES_ERR_DELAY-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  property p_clip_load;
    @(posedge i_clk) disable iff (!i_rst_n) clip_event |=> clip_count_r == $past(
        i_clip_window
    );
  endproperty
  a_clip_load :
  assert property (p_clip_load)
  else $error("clip window not loaded on a rail code");

  a_clip_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(clip_count_r))
  else $error("clip window moved in a disabled cycle");

  a_clip_event_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clip_event |-> i_run && rail_hit)
  else $error("clip event outside the run");

  a_offset_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !offset_run && !i_load |=> $stable(
      offset_r
  ))
  else $error("offset moved while the loop was stopped");

  a_gain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !agc_update && !i_flush && !i_load |=> $stable(
      {gain_r, gain_frac_r}
  ))
  else $error("gain moved outside an AGC update");

  // update references in 32 bits
  logic signed [31:0] gain_fine_ref;
  logic signed [31:0] gain_whole_ref;

  always_comb begin
    gain_fine_ref = $signed(32'({gain_r, gain_frac_r})) - 32'(agc_step);
    if (gain_fine_ref < 0) gain_fine_ref = 0;
    else if (gain_fine_ref > $signed(32'(GAIN_FINE_MAX))) gain_fine_ref = 32'(GAIN_FINE_MAX);
    gain_whole_ref = $signed(32'(gain_r)) - 32'(agc_step);
    if (gain_whole_ref < 0) gain_whole_ref = 0;
    else if (gain_whole_ref > $signed(32'(GAIN_MAX))) gain_whole_ref = 32'(GAIN_MAX);
  end

  a_gain_fine_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    agc_update && i_agc_fine && !i_flush && !i_load |=> {gain_r, gain_frac_r} == GAIN_FINE_W'($past(
      gain_fine_ref
  )))
  else $error("fine AGC update off its rule");

  a_gain_whole_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    agc_update && !i_agc_fine && !i_flush && !i_load |=> gain_r == GAIN_W'($past(
      gain_whole_ref
  )))
  else $error("integer gain off the AGC update rule");

  a_gain_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && !i_flush |=> gain_r == $past(
      i_load_gain
  ) && gain_frac_r == '0)
  else $error("gain not loaded by a restore");

  a_gain_update_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) agc_update |-> i_en && i_phi == '1 && level_ran_r)
  else $error("AGC update outside the last cycle of a complete frame");

  a_level_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en && !i_flush |=> $stable(
      {level_r, level_ran_r}
  ))
  else $error("level sum moved in a disabled cycle");

  a_level_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> level_r == '0 && !level_ran_r)
  else $error("level sum not cleared by the flush");

  a_level_ran_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level_ran_r && !(i_en && frame_first) |=> !level_ran_r)
  else $error("level sum marked complete without a frame start");

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r >= LEVEL_MIN && level_r <= LEVEL_MAX)
  else $error("level sum out of range");

  a_gain_init :
  assert property (@(posedge i_clk) i_flush |=> gain_r == $past(i_gain_init) && gain_frac_r == '0)
  else $error("gain not loaded during the flush");

  property p_data_hold;
    @(posedge i_clk) !i_en |=> $stable(
        {adc_r, res_r, z_r, err_line_r}
    );
  endproperty
  a_data_hold :
  assert property (p_data_hold)
  else $error("datapath register moved in a disabled cycle");

endmodule
