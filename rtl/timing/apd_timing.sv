// =============================================================================
// apd_timing.sv : timing recovery unit
// =============================================================================

module apd_timing
  import apd_pkg::*;
(
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_dp_rst_n,
    input  logic                                                      i_en,
    input  logic         [     PHASE_W-1:0]                           i_phi,
    input  logic                                                      i_run,
    input  logic                                                      i_restore_busy,
    input  train_state_e                                              i_state,
    input  logic                                                      i_master,
    input  logic                                                      i_freeze,
    input  errq_t        [   NUM_PAIRS-1:0][LANES-1:0]                i_tent_err,
    input  logic         [   NUM_PAIRS-1:0][LANES-1:0]                i_tent_valid,
    input  logic         [   NUM_PAIRS-1:0][LANES-1:0][TIM_DEC_W-1:0] i_tent_level,
    input  logic         [   NUM_PAIRS-1:0]                           i_tent_pam16,
    input  logic         [   NUM_PAIRS-1:0]                           i_clip_active,
    input  logic                                                      i_enable,
    input  logic                                                      i_loop_freeze,
    input  logic                                                      i_invert,
    input  logic         [   NUM_PAIRS-1:0]                           i_pairs,
    input  logic         [ TIM_SHIFT_W-1:0]                           i_kp,
    input  logic         [ TIM_SHIFT_W-1:0]                           i_ki,
    input  logic         [ TIM_DWELL_W-1:0]                           i_walk_train,
    input  logic         [ TIM_DWELL_W-1:0]                           i_walk_data,
    input  logic                                                      i_walk_hold,
    input  logic                                                      i_manual_up,
    input  logic                                                      i_manual_down,
    output logic                                                      o_manual_taken,
    input  logic                                                      i_code_load,
    input  logic         [  TIM_CODE_W-1:0]                           i_code_value,
    input  logic                                                      i_restore,
    input  tim_state_t                                                i_restore_state,
    output tim_state_t                                                o_state,
    output logic         [  TIM_CODE_W-1:0]                           o_pi_code,
    output logic                                                      o_code_step,
    output logic signed  [  TIM_FRAC_W-1:0]                           o_fraction,
    output interp_coef_t [ INTERP_TAPS-1:0]                           o_coef,
    output logic signed  [TIM_ORIGIN_W-1:0]                           o_lms_origin,
    output logic                                                      o_range_event,
    output logic                                                      o_phase_sat_event
);

  logic signed [   TIM_FRAME_W:0] frame_sum;
  logic signed [   TIM_FRAME_W:0] frame_sum_neg;
  logic                           frame_lost;
  logic signed [             1:0] step;
  logic signed [  TIM_WRAP_W-1:0] wrap_count;
  logic signed [ TIM_INTEG_W-1:0] integrator;
  logic signed [ TIM_PHASE_W-1:0] phase;
  logic signed [   TIM_REF_W-1:0] ref_phase;
  logic signed [TIM_ORIGIN_W-1:0] origin;
  logic signed [  TIM_FRAC_W-1:0] fraction;
  logic signed [  TIM_FRAC_W-1:0] fraction_nxt;

  // ===========================================================================
  // Detector and loop
  // ===========================================================================
  apd_mm_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_dp_rst_n),
      .i_en           (i_en),
      .i_phi          (i_phi),
      .i_err          (i_tent_err),
      .i_valid        (i_tent_valid),
      .i_level        (i_tent_level),
      .i_pam16        (i_tent_pam16),
      .i_clip_active  (i_clip_active),
      .i_pairs        (i_pairs),
      .o_frame_sum    (frame_sum),
      .o_frame_sum_neg(frame_sum_neg),
      .o_frame_lost   (frame_lost)
  );

  apd_timing_loop u_loop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_n     (i_dp_rst_n),
      .i_en           (i_en),
      .i_phi          (i_phi),
      .i_run          (i_run),
      .i_restore_busy (i_restore_busy),
      .i_state        (i_state),
      .i_frame_sum    (frame_sum),
      .i_frame_sum_neg(frame_sum_neg),
      .i_frame_lost   (frame_lost),
      .i_enable       (i_enable),
      .i_freeze       (i_loop_freeze || i_freeze),
      .i_invert       (i_invert),
      .i_master       (i_master),
      .i_kp           (i_kp),
      .i_ki           (i_ki),
      .i_manual_up    (i_manual_up),
      .i_manual_down  (i_manual_down),
      .o_manual_taken (o_manual_taken),
      .i_code_load    (i_code_load),
      .i_code_value   (i_code_value),
      .i_restore      (i_restore),
      .i_restore_code (i_restore_state.pi_code),
      .i_restore_wrap (i_restore_state.wrap_count),
      .i_restore_integ(i_restore_state.integrator),
      .o_code         (o_pi_code),
      .o_wrap_count   (wrap_count),
      .o_integrator   (integrator),
      .o_step         (step)
  );

  // ===========================================================================
  // Phase count and split
  // ===========================================================================
  apd_phase_track u_phase (
      .i_clk            (i_clk),
      .i_rst_n          (i_dp_rst_n),
      .i_en             (i_en),
      .i_phi            (i_phi),
      .i_state          (i_state),
      .i_master         (i_master),
      .i_step           (step),
      .i_walk_train     (i_walk_train),
      .i_walk_data      (i_walk_data),
      .i_walk_hold      (i_walk_hold),
      .i_restore        (i_restore),
      .i_restore_phase  (i_restore_state.phase_count),
      .i_restore_ref    (i_restore_state.ref_phase),
      .i_restore_origin (i_restore_state.lag_origin),
      .o_phase          (phase),
      .o_ref_phase      (ref_phase),
      .o_origin         (origin),
      .o_fraction       (fraction),
      .o_fraction_nxt   (fraction_nxt),
      .o_range_event    (o_range_event),
      .o_phase_sat_event(o_phase_sat_event)
  );

  // ===========================================================================
  // Row register: table rows fi and fi + 1 and the weight fw
  // ===========================================================================
  typedef logic signed [TIM_ROW_W-1:0] row_index_t;
  typedef logic [TIM_SUB_W-1:0] weight_t;

  interp_coef_t [INTERP_TAPS-1:0] unit_row;
  interp_coef_t [INTERP_TAPS-1:0] first_row;
  row_index_t                     lower_index;
  interp_coef_t [INTERP_TAPS-1:0] lower_table;
  interp_coef_t [INTERP_TAPS-1:0] upper_table;
  interp_coef_t [INTERP_TAPS-1:0] lower_row_r;
  interp_coef_t [INTERP_TAPS-1:0] upper_row_r;
  weight_t                        weight_r;

  always_comb begin
    unit_row = '0;
    unit_row[INTERP_PRE] = interp_coef_t'(2 ** INTERP_SHIFT);
  end

  assign lower_index = row_index_t'(fraction_nxt >>> TIM_SUB_W);

  apd_interp_table #(
      .UPPER(1'b0)
  ) u_lower_table (
      .i_row (lower_index),
      .o_coef(lower_table)
  );

  apd_interp_table #(
      .UPPER(1'b1)
  ) u_upper_table (
      .i_row (lower_index),
      .o_coef(upper_table)
  );

  // row 1 is a constant, the upper row of the reset and restore value
  apd_interp_table #(
      .UPPER(1'b1)
  ) u_first_row (
      .i_row (row_index_t'(0)),
      .o_coef(first_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n || i_restore) begin
      lower_row_r <= unit_row;
      upper_row_r <= first_row;
      weight_r    <= '0;
    end else if (i_en) begin
      lower_row_r <= lower_table;
      upper_row_r <= upper_table;
      weight_r    <= weight_t'(fraction_nxt);
    end
  end

  // ===========================================================================
  // Coefficient register: linear interpolation between the rows
  // ===========================================================================
  localparam int PROD_W = INTERP_STEP_W + TIM_SUB_W + 1;
  localparam int SUM_W = INTERP_COEF_W + 2;

  typedef logic signed [INTERP_STEP_W-1:0] step_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam prod_t WEIGHT_ROUND = prod_t'(2 ** (TIM_SUB_W - 1));

  // Adjacent rows differ by less than 2^(INTERP_STEP_W - 1), so the low bits
  // of the two rows give the exact difference.
  step_t        [INTERP_TAPS-1:0] row_step;
  sum_t         [INTERP_TAPS-1:0] coef_sum;
  interp_coef_t [INTERP_TAPS-1:0] coef_nxt;
  interp_coef_t [INTERP_TAPS-1:0] coef_r;

  always_comb begin
    prod_t product;
    prod_t scaled;
    for (int t = 0; t < INTERP_TAPS; t++) begin
      row_step[t] = step_t'(upper_row_r[t]) - step_t'(lower_row_r[t]);
      product     = prod_t'(row_step[t]) * prod_t'($signed({1'b0, weight_r}));
      scaled      = (product + WEIGHT_ROUND) >>> TIM_SUB_W;
      coef_sum[t] = sum_t'(lower_row_r[t]) + sum_t'(scaled);
      coef_nxt[t] = interp_coef_t'(coef_sum[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) coef_r <= unit_row;
    else if (i_en) coef_r <= coef_nxt;
  end

  // ===========================================================================
  // Origin of the errors reaching the LMS engine
  // ===========================================================================
  logic signed [TIM_ORIGIN_LAG-1:0][TIM_ORIGIN_W-1:0] origin_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) origin_line_r <= '0;
    else if (i_en) origin_line_r <= {origin_line_r[TIM_ORIGIN_LAG-2:0], origin};
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_state.pi_code     = o_pi_code;
  assign o_state.wrap_count  = wrap_count;
  assign o_state.phase_count = phase;
  assign o_state.ref_phase   = ref_phase;
  assign o_state.lag_origin  = origin;
  assign o_state.integrator  = integrator;

  assign o_code_step         = (step != 2'sd0);
  assign o_fraction          = fraction;
  assign o_coef              = coef_r;
  assign o_lms_origin        = origin_line_r[TIM_ORIGIN_LAG-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The top maps the fast retrain state to the DFE-export state.
  a_state_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state != ST_RETRAIN)
  else $error("timing unit sees the fast retrain state");

  a_restore_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore |-> i_en && i_phi == PHASE_W'(FRAME_CYCLES - 1))
  else $error("restore outside a frame boundary");

  a_one_step_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step != 2'sd0) |-> i_en && i_phi == PHASE_W'(TIM_STEP_PHI))
  else $error("code step outside the update cycle of its frame");

  a_unit_row_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      lower_index == '0 |-> lower_table == unit_row)
  else $error("table row 0 is not the unit centre tap");

  a_coef_row_at_zero_weight :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      weight_r == '0 |-> coef_nxt == lower_row_r)
  else $error("coefficients differ from row fi at weight 0");

  for (genvar t = 0; t < INTERP_TAPS; t++) begin : g_coef_check
    a_row_step_fits :
    assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
        sum_t'(upper_row_r[t]) - sum_t'(lower_row_r[t]) == sum_t'(row_step[t]))
    else $error("adjacent table rows differ by more than the step width");

    a_coef_fits :
    assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) coef_sum[t] == sum_t'(coef_nxt[t]))
    else $error("interpolated coefficient does not fit its width");
  end

  // A PI_CODE write and a restore on the master load the code and are not
  // steps, and the restore wins over a write in the same clock. On the slave
  // a restore leaves the code as it is, and a write in its clock loads it.
  // Otherwise the code moves by one at most, and only in the step cycle of a
  // frame.
  a_code_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_en && i_phi == PHASE_W'(TIM_STEP_PHI)) && !i_code_load && !(i_restore && i_master) |=>
      $stable(
      o_pi_code
  ));

  a_code_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_phi == PHASE_W'(TIM_STEP_PHI) && !i_code_load && !i_restore |=>
      o_pi_code == $past(
      o_pi_code
  ) || o_pi_code == $past(
      o_pi_code
  ) + 1'b1 || o_pi_code == $past(
      o_pi_code
  ) - 1'b1);

  a_code_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_code_load && !(i_restore && i_master) |=> o_pi_code == $past(
      i_code_value
  ));

  a_code_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && i_master |=> o_pi_code == $past(
      i_restore_state.pi_code
  ) && wrap_count == $past(
      i_restore_state.wrap_count
  ) && integrator == $past(
      i_restore_state.integrator
  ));

  a_code_restore_slave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore && !i_master && !i_code_load |=> $stable(
      o_pi_code
  ) && $stable(
      wrap_count
  ));

endmodule
