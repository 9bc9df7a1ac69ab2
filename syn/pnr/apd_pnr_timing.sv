// =============================================================================
// apd_pnr_timing.sv : timing unit and one pair's replica
// =============================================================================

module apd_pnr_timing
  import apd_pkg::*;
(
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_dp_rst_n,
    input  logic                                                            i_en,
    input  logic         [     PHASE_W-1:0]                                 i_phi,
    input  logic                                                            i_run,
    input  logic                                                            i_restore_busy,
    input  train_state_e                                                    i_state,
    input  logic                                                            i_master,
    input  logic                                                            i_freeze,
    input  errq_t        [   NUM_PAIRS-1:0][     LANES-1:0]                 i_tent_err,
    input  logic         [   NUM_PAIRS-1:0][     LANES-1:0]                 i_tent_valid,
    input  logic         [   NUM_PAIRS-1:0][     LANES-1:0][ TIM_DEC_W-1:0] i_tent_level,
    input  logic         [   NUM_PAIRS-1:0]                                 i_tent_pam16,
    input  logic         [   NUM_PAIRS-1:0]                                 i_clip_active,
    input  logic                                                            i_enable,
    input  logic                                                            i_loop_freeze,
    input  logic                                                            i_invert,
    input  logic         [   NUM_PAIRS-1:0]                                 i_pairs,
    input  logic         [ TIM_SHIFT_W-1:0]                                 i_kp,
    input  logic         [ TIM_SHIFT_W-1:0]                                 i_ki,
    input  logic         [ TIM_DWELL_W-1:0]                                 i_walk_train,
    input  logic         [ TIM_DWELL_W-1:0]                                 i_walk_data,
    input  logic                                                            i_walk_hold,
    input  logic                                                            i_manual_up,
    input  logic                                                            i_manual_down,
    output logic                                                            o_manual_taken,
    input  logic                                                            i_code_load,
    input  logic         [  TIM_CODE_W-1:0]                                 i_code_value,
    input  logic                                                            i_restore,
    input  tim_state_t                                                      i_restore_state,
    output tim_state_t                                                      o_state,
    output logic         [  TIM_CODE_W-1:0]                                 o_pi_code,
    output logic                                                            o_code_step,
    output logic signed  [  TIM_FRAC_W-1:0]                                 o_fraction,
    output interp_coef_t [ INTERP_TAPS-1:0]                                 o_coef,
    output logic signed  [TIM_ORIGIN_W-1:0]                                 o_lms_origin,
    output logic                                                            o_range_event,
    output logic                                                            o_phase_sat_event,
    input  logic         [       LANES-1:0][FFIR_OUT_W-1:0]                 i_echo,
    input  logic         [ OTHER_PAIRS-1:0][     LANES-1:0][FFIR_OUT_W-1:0] i_next,
    input  logic         [       LANES-1:0][FFIR_OUT_W-1:0]                 i_win,
    output res_t         [       LANES-1:0]                                 o_replica
);

  interp_coef_t [ INTERP_TAPS-1:0] coef;
  logic signed  [TIM_ORIGIN_W-1:0] origin;

  assign o_coef       = coef;
  assign o_lms_origin = origin;

  apd_timing u_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_dp_rst_n),
      .i_en             (i_en),
      .i_phi            (i_phi),
      .i_run            (i_run),
      .i_restore_busy   (i_restore_busy),
      .i_state          (i_state),
      .i_master         (i_master),
      .i_freeze         (i_freeze),
      .i_tent_err       (i_tent_err),
      .i_tent_valid     (i_tent_valid),
      .i_tent_level     (i_tent_level),
      .i_tent_pam16     (i_tent_pam16),
      .i_clip_active    (i_clip_active),
      .i_enable         (i_enable),
      .i_loop_freeze    (i_loop_freeze),
      .i_invert         (i_invert),
      .i_pairs          (i_pairs),
      .i_kp             (i_kp),
      .i_ki             (i_ki),
      .i_walk_train     (i_walk_train),
      .i_walk_data      (i_walk_data),
      .i_walk_hold      (i_walk_hold),
      .i_manual_up      (i_manual_up),
      .i_manual_down    (i_manual_down),
      .o_manual_taken   (o_manual_taken),
      .i_code_load      (i_code_load),
      .i_code_value     (i_code_value),
      .i_restore        (i_restore),
      .i_restore_state  (i_restore_state),
      .o_state          (o_state),
      .o_pi_code        (o_pi_code),
      .o_code_step      (o_code_step),
      .o_fraction       (o_fraction),
      .o_coef           (coef),
      .o_lms_origin     (origin),
      .o_range_event    (o_range_event),
      .o_phase_sat_event(o_phase_sat_event)
  );

  apd_replica_pair u_replica (
      .i_clk    (i_clk),
      .i_en     (i_en),
      .i_echo   (i_echo),
      .i_next   (i_next),
      .i_win    (i_win),
      .i_origin (origin),
      .i_coef   (coef),
      .o_replica(o_replica)
  );

endmodule
