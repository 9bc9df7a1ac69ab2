// =============================================================================
// apd_lms_fext.sv : FEXT LMS lanes of the four victims
// =============================================================================

module apd_lms_fext
  import apd_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_en,
    input  logic                                                     i_wr_gate,
    // read cycle E
    input  logic         [  PHASE_W-1:0]                             i_phi,
    input  train_state_e                                             i_state,
    input  logic                                                     i_state_entry,
    input  logic                                                     i_adapt_ok,
    input  logic         [NUM_PAIRS-1:0]                             i_clip_active,
    input  errq_t        [NUM_PAIRS-1:0][      LANES-1:0]            i_err,
    input  logic         [NUM_PAIRS-1:0][      LANES-1:0]            i_err_valid,
    input  regq_t        [NUM_PAIRS-1:0][OTHER_PAIRS-1:0]            i_regr,
    input  logic         [  SHIFT_W-1:0]                             i_mu_train,
    input  logic         [  SHIFT_W-1:0]                             i_mu_track,
    input  logic         [         15:0]                             i_dwell,
    input  lms_coef_t    [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] i_rd_coef,
    // cycle E+1
    input  logic         [NUM_PAIRS-1:0][     LFSR_W-1:0]            i_lfsr_state,
    input  logic                                                     i_leak,
    input  logic         [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] i_acc_wr,
    input  lms_coef_t    [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] i_acc_wdata,
    // write cycle E+2
    output logic         [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] o_wr_en,
    output lms_coef_t    [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] o_wr_coef,
    output logic                                                     o_sat
);

  localparam int FEXT_COEF_STORED_W = FEXT_COEF_W + COEF_XFRAC;
  localparam int FRAMES_W = 16;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;

  // ===========================================================================
  // Data-state frame count
  // ===========================================================================
  // A command or schedule that names the data state while it is held enters
  // it again and restarts the count.
  logic                data_on;
  logic [FRAMES_W-1:0] frames_r;

  assign data_on = i_state == ST_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
    end else if (i_en) begin
      if (!data_on || i_state_entry) frames_r <= '0;
      else if (i_phi == PHASE_W'(FRAME_CYCLES - 1) && frames_r != FRAMES_MAX) begin
        frames_r <= frames_r + FRAMES_W'(1);
      end
    end
  end

  // ===========================================================================
  // Read cycle E: enables, regressors and scaled errors
  // ===========================================================================
  logic      [NUM_PAIRS-1:0][      LANES-1:0] upd_r;
  regq_t     [NUM_PAIRS-1:0][OTHER_PAIRS-1:0] regr_r;
  logic      [  SHIFT_W-1:0]                  mu;
  lms_step_t [NUM_PAIRS-1:0][      LANES-1:0] step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_r <= '0;
    else if (i_en) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int par = 0; par < LANES; par++) begin
          upd_r[pair][par] <= data_on && i_adapt_ok && !i_clip_active[pair] &&
              i_err_valid[pair][par];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) regr_r <= i_regr;
  end

  assign mu = (frames_r < i_dwell) ? i_mu_train : i_mu_track;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_scale_pair
    for (genvar par = 0; par < LANES; par++) begin : g_scale_par
      apd_lms_scale u_scale (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_err       (i_err[pair][par]),
          .i_shift     (mu),
          .i_gate_shift('0),
          .i_gate      (1'b0),
          .o_step      (step[pair][par])
      );
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  // Outside the data state every lane writes zero in place of its update, so
  // the slot is forced whatever the freeze, clip and error state.
  logic [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] lane_sat;
  // an access read of a FEXT lane takes the bank's value in cycle E
  /* verilator lint_off UNUSEDSIGNAL */
  lms_coef_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] lane_coef;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar j = 0; j < OTHER_PAIRS; j++) begin : g_path
      for (genvar par = 0; par < LANES; par++) begin : g_par
        apd_lms_lane #(
            .COEF_W(FEXT_COEF_STORED_W),
            .NEGATE(1'b0),
            .FORCE     (1'b1),
            .FORCE_ZERO(1'b1),
            .REGR      (LMS_REGR_ANY)
        ) u_lane (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_en        (i_en),
            .i_wr_gate   (i_wr_gate),
            .i_rd_coef   (i_rd_coef[pair][j][par]),
            .i_upd       (upd_r[pair][par]),
            .i_step      (step[pair][par]),
            .i_regr      (regr_r[pair][j]),
            .i_dither    (dither_field(i_lfsr_state[pair], LANE_BASE_FEXT + LANES * j + par)),
            .i_leak      (i_leak),
            .i_acc_wr    (i_acc_wr[pair][j][par]),
            .i_acc_wdata (i_acc_wdata[pair][j][par]),
            .i_force     (!data_on),
            .i_force_coef('0),
            .o_coef      (lane_coef[pair][j][par]),
            .o_wr_en     (o_wr_en[pair][j][par]),
            .o_wr_coef   (o_wr_coef[pair][j][par]),
            .o_sat       (lane_sat[pair][j][par])
        );
      end
    end
  end

  assign o_sat = |lane_sat;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (LANE_BASE_FEXT + LANES * OTHER_PAIRS != LANES_PER_PAIR) begin : g_bad_lanes
    $error("apd_lms_fext: FEXT lanes must close the lane numbering of a pair");
  end

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_wr_en |-> i_en);

  a_no_update_outside_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && !data_on |=> upd_r == '0);

  a_frames_reset_outside_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && !data_on |=> frames_r == '0);
endmodule
