// =============================================================================
// apd_slicer.sv : four-pair slicer, lane crossbar and soft output
// =============================================================================

module apd_slicer (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic [apd_pkg::PHASE_W-1:0] i_phi,
    input logic i_run,
    input apd_pkg::train_state_e i_state,
    input logic i_retrain,
    input apd_pkg::eq_t [3:0][1:0] i_y,
    input logic [3:0][apd_pkg::DESKEW_W-1:0] i_deskew,
    input logic [3:0][1:0] i_lane_map,
    input logic [7:0] i_soft_scale,
    // training reference
    input logic i_ref_enable,
    input logic i_master,
    input logic [3:0] i_ref_window,
    input logic [7:0] i_lock_level,
    input logic [7:0] i_loss_level,
    input logic [3:0] i_clip,
    output logic [3:0][1:0] o_train_dec,
    output logic [3:0] o_ref_lock,
    output logic [3:0] o_ref_loss,
    output apd_pkg::soft_t [3:0][1:0] o_soft,
    output apd_pkg::hard_t [3:0][1:0] o_hard,
    output logic o_soft_valid,
    output apd_pkg::errq_t [3:0][1:0] o_tent_err,
    output logic [3:0][1:0] o_tent_err_valid,
    output apd_pkg::errq_t [3:0][1:0] o_canc_err,
    output logic [3:0][1:0] o_canc_err_valid,
    // FEXT bank: tentative decisions, deskew, F and the aligned final error
    output logic [3:0][1:0][apd_pkg::FEXT_DEC_W-1:0] o_fext_dec,
    output logic [3:0] o_fext_pam16,
    output logic [3:0][apd_pkg::DESKEW_W-1:0] o_deskew,
    output logic [3:0][apd_pkg::DESKEW_W-1:0] o_deskew_nxt,
    input logic [3:0][1:0][apd_pkg::FEXT_COEF_W+apd_pkg::FEXT_DEC_W+1:0] i_fext,
    output apd_pkg::errq_t [3:0][1:0] o_fext_err,
    output logic [3:0][1:0] o_fext_err_valid,
    output apd_pkg::regq_t [3:0][1:0] o_dfe_regr,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_rd_phase,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_wr_phase,
    output apd_pkg::lms_coef_t [3:0][1:0] o_lms_rd_coef,
    input logic [3:0][1:0] i_lms_wr_en,
    input apd_pkg::lms_coef_t [3:0][1:0] i_lms_wr_coef,
    output logic [3:0][15:0][apd_pkg::DFE_COEF_W-1:0] o_dfe_taps
);

  import apd_pkg::*;

  // ===========================================================================
  // Slicer mode
  // ===========================================================================
  // States 6 and 7 are not built and leave the slicer off. Symbols of an off
  // state take the PAM2 path and keep the off flag down the pipeline.
  logic slicer_on;
  logic slicer_pam16;

  always_comb begin
    case (i_state)
      ST_EQUALIZER, ST_DFE_EXPORT, ST_DATA: slicer_on = i_run;
      default:                              slicer_on = 1'b0;
    endcase
  end

  assign slicer_pam16 = slicer_on && i_state == ST_DATA;

  // The retrain state runs the slicer as DFE-export does, but the reference
  // must see it as a state of its own to lock afresh on entry.
  train_state_e ref_state;

  assign ref_state = i_retrain ? ST_RETRAIN : i_state;

  // ===========================================================================
  // Pairs
  // ===========================================================================
  soft_t [NUM_PAIRS-1:0][1:0] pair_soft;
  hard_t [NUM_PAIRS-1:0][1:0] pair_hard;
  logic  [NUM_PAIRS-1:0][1:0] pair_on;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    apd_slicer_pair u_pair (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_en            (i_en),
        .i_phi           (i_phi),
        .i_on            (slicer_on),
        .i_pam16         (slicer_pam16),
        .i_y             (i_y[p]),
        .i_deskew        (i_deskew[p]),
        .i_soft_scale    (i_soft_scale),
        .i_ref_enable    (i_ref_enable),
        .i_master        (i_master),
        .i_ref_state     (ref_state),
        .i_ref_window    (i_ref_window),
        .i_lock_level    (i_lock_level),
        .i_loss_level    (i_loss_level),
        .i_clip          (i_clip[p]),
        .o_train_dec     (o_train_dec[p]),
        .o_ref_lock      (o_ref_lock[p]),
        .o_ref_loss      (o_ref_loss[p]),
        .o_soft          (pair_soft[p]),
        .o_hard          (pair_hard[p]),
        .o_on            (pair_on[p]),
        .o_tent_err      (o_tent_err[p]),
        .o_tent_err_valid(o_tent_err_valid[p]),
        .o_canc_err      (o_canc_err[p]),
        .o_canc_err_valid(o_canc_err_valid[p]),
        .o_fext_dec      (o_fext_dec[p]),
        .o_fext_pam16    (o_fext_pam16[p]),
        .o_deskew        (o_deskew[p]),
        .o_deskew_nxt    (o_deskew_nxt[p]),
        .i_fext          (i_fext[p]),
        .o_fext_err      (o_fext_err[p]),
        .o_fext_err_valid(o_fext_err_valid[p]),
        .o_dfe_regr      (o_dfe_regr[p]),
        .i_lms_rd_phase  (i_lms_rd_phase),
        .i_lms_wr_phase  (i_lms_wr_phase),
        .o_lms_rd_coef   (o_lms_rd_coef[p]),
        .i_lms_wr_en     (i_lms_wr_en[p]),
        .i_lms_wr_coef   (i_lms_wr_coef[p]),
        .o_dfe_taps      (o_dfe_taps[p])
    );
  end

  // ===========================================================================
  // Lane crossbar and output register
  // ===========================================================================
  soft_t [NUM_PAIRS-1:0][1:0] soft_r;
  hard_t [NUM_PAIRS-1:0][1:0] hard_r;
  logic  [NUM_PAIRS-1:0][1:0] mapped_on;
  logic                       soft_valid_r;

  always_comb begin
    for (int slot = 0; slot < NUM_PAIRS; slot++) begin
      mapped_on[slot] = pair_on[i_lane_map[slot]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int slot = 0; slot < NUM_PAIRS; slot++) begin
        soft_r[slot] <= pair_soft[i_lane_map[slot]];
        hard_r[slot] <= pair_hard[i_lane_map[slot]];
      end
    end
  end

  // one clock per loaded output, whatever the cadence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_valid_r <= 1'b0;
    end else begin
      soft_valid_r <= i_en && (|mapped_on);
    end
  end

  assign o_soft       = soft_r;
  assign o_hard       = hard_r;
  assign o_soft_valid = soft_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_valid_after_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> $past(i_en));

  a_valid_one_clock_per_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> !o_soft_valid);

  a_off_without_run :
  assert property (@(posedge i_clk) !i_run |-> !slicer_on && !slicer_pam16);

endmodule
