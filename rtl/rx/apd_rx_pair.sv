// =============================================================================
// apd_rx_pair.sv : receive front end and FFE of one pair
// =============================================================================

module apd_rx_pair #(
    parameter int NUM_TAPS = apd_pkg::FFE_TAPS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic [apd_pkg::PHASE_W-1:0] i_phi,
    input logic i_flush,
    input logic i_run,
    input logic i_freeze,
    input logic i_offset_on,
    input logic i_agc_active,
    input logic i_agc_fine,
    input apd_pkg::adc_t [1:0] i_adc,
    input apd_pkg::res_t [1:0] i_replica,
    input logic [3:0] i_offset_shift,
    input logic [15:0] i_clip_window,
    input apd_pkg::gain_t i_gain_init,
    input logic [4:0] i_agc_shift,
    input logic i_load,
    input apd_pkg::gain_t i_load_gain,
    input apd_pkg::offset_t i_load_offset,
    output apd_pkg::eq_t [1:0] o_y,
    output logic o_clip_event,
    output logic o_clip_active,
    output apd_pkg::gain_t o_gain,
    output apd_pkg::offset_t o_offset,
    output apd_pkg::errq_t [1:0] o_res_err,
    output apd_pkg::regq_t [1:0] o_ffe_regr,
    output logic [NUM_TAPS-1:0][apd_pkg::FFE_COEF_W-1:0] o_ffe_coef,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_rd_phase,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_wr_phase,
    output apd_pkg::lms_coef_t [1:0][1:0] o_lms_rd_coef,
    input logic [1:0][1:0] i_lms_wr_en,
    input apd_pkg::lms_coef_t [1:0][1:0] i_lms_wr_coef
);

  apd_pkg::eq_t [1:0] z;

  // ===========================================================================
  // Front end
  // ===========================================================================
  apd_rx_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (i_en),
      .i_phi         (i_phi),
      .i_flush       (i_flush),
      .i_run         (i_run),
      .i_freeze      (i_freeze),
      .i_offset_on   (i_offset_on),
      .i_agc_active  (i_agc_active),
      .i_agc_fine    (i_agc_fine),
      .i_adc         (i_adc),
      .i_replica     (i_replica),
      .i_offset_shift(i_offset_shift),
      .i_clip_window (i_clip_window),
      .i_gain_init   (i_gain_init),
      .i_agc_shift   (i_agc_shift),
      .i_load        (i_load),
      .i_load_gain   (i_load_gain),
      .i_load_offset (i_load_offset),
      .o_z           (z),
      .o_clip_event  (o_clip_event),
      .o_clip_active (o_clip_active),
      .o_gain        (o_gain),
      .o_offset      (o_offset),
      .o_res_err     (o_res_err)
  );

  // ===========================================================================
  // FFE
  // ===========================================================================
  apd_ffe #(
      .NUM_TAPS(NUM_TAPS)
  ) u_ffe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (i_en),
      .i_phi         (i_phi),
      .i_z           (z),
      .o_y           (o_y),
      .o_ffe_regr    (o_ffe_regr),
      .o_ffe_coef    (o_ffe_coef),
      .i_lms_rd_phase(i_lms_rd_phase),
      .i_lms_wr_phase(i_lms_wr_phase),
      .o_lms_rd_coef (o_lms_rd_coef),
      .i_lms_wr_en   (i_lms_wr_en),
      .i_lms_wr_coef (i_lms_wr_coef)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_clip_event_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clip_event |-> i_en && i_run)
  else $error("clip event outside an enabled run cycle");

endmodule
