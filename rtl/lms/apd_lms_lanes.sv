// =============================================================================
// apd_lms_lanes.sv : every LMS lane and the saturation events
// =============================================================================

module apd_lms_lanes
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS   = 192,
    parameter int NEXT_TAPS   = 96,
    parameter int REGR_BLOCKS = REGR_BLOCKS_FULL
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_run,
    input  logic [PHASE_W-1:0] i_phi,
    input  train_state_e i_state,
    input  logic i_retrain,
    input  logic i_state_entry,
    input  logic i_adapt_ok,
    input  logic [3:0] i_clip_active,
    // class enables and phases
    input  logic i_echo_on,
    input  logic i_canc_track,
    input  logic i_ffe_pre_hold,
    input  logic [PHASE_W-1:0] i_tent_phase,
    input  logic [PHASE_W-1:0] i_tent_wr_phase,
    // registered enables, regressors, dither and leaks of cycle E
    input  logic [3:0][1:0] i_echo_upd,
    input  logic [3:0][1:0] i_next_upd,
    input  logic [3:0][1:0] i_ffe_upd,
    input  logic [3:0][1:0] i_dfe_upd,
    input  regq_t [3:0][(ECHO_TAPS > NEXT_TAPS ? ECHO_TAPS : NEXT_TAPS)/16-1:0] i_hist_regr,
    input  regq_t [3:0][1:0] i_ffe_regr,
    input  regq_t [3:0][1:0] i_dfe_regr,
    input  logic [3:0][LFSR_W-1:0] i_dither,
    input  logic [NUM_CLASSES-1:0] i_leak,
    // scaled errors
    input  lms_step_t [3:0][1:0] i_echo_step,
    input  lms_step_t [3:0][1:0] i_next_step,
    input  lms_step_t [3:0][1:0] i_ffe_step,
    input  lms_step_t [3:0][1:0] i_dfe_step,
    // window lanes: errors, regressors and step of cycle E
    input  logic [3:0][1:0] i_canc_ok,
    input  errq_t [3:0][1:0] i_canc_err,
    input  errq_t [3:0][1:0] i_bf_shadow_err,
    input  regq_t [3:0][REGR_BLOCKS-1:0] i_regr,
    input  logic [SHIFT_W-1:0] i_mu_window,
    input  logic [SHIFT_W-1:0] i_mu_shadow,
    input  logic [3:0] i_gate_shift,
    input  logic [3:0] i_gate,
    // access and restore writes
    input  logic [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_wr,
    input  logic [11:0][NEXT_TAPS/16-1:0][1:0] i_next_wr,
    input  logic [3:0][1:0][1:0] i_ffe_wr,
    input  logic [3:0][1:0] i_dfe_wr,
    input  logic [3:0][4:0][1:0][1:0] i_win_wr,
    input  logic [3:0][2:0][1:0] i_fext_wr,
    input  lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_wdata,
    input  lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] i_next_wdata,
    input  lms_coef_t [3:0][1:0][1:0] i_ffe_wdata,
    input  lms_coef_t [3:0][1:0] i_dfe_wdata,
    input  lms_coef_t [3:0][4:0][1:0][1:0] i_win_wdata,
    input  lms_coef_t [3:0][2:0][1:0] i_fext_wdata,
    // dense echo lanes
    input  lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_rd_coef,
    output logic [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr_en,
    output lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr_coef,
    output lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_coef,
    // NEXT lanes
    input  lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] i_next_rd_coef,
    output logic [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr_en,
    output lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr_coef,
    output lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] o_next_coef,
    // FFE lanes
    input  lms_coef_t [3:0][1:0][1:0] i_ffe_rd_coef,
    output logic [3:0][1:0][1:0] o_ffe_wr_en,
    output lms_coef_t [3:0][1:0][1:0] o_ffe_wr_coef,
    output lms_coef_t [3:0][1:0][1:0] o_ffe_coef,
    // DFE lanes
    input  lms_coef_t [3:0][1:0] i_dfe_rd_coef,
    output logic [3:0][1:0] o_dfe_wr_en,
    output lms_coef_t [3:0][1:0] o_dfe_wr_coef,
    output lms_coef_t [3:0][1:0] o_dfe_coef,
    // window lanes, cycle E
    input  lms_coef_t [3:0][4:0][1:0][1:0] i_win_rd_coef,
    input  logic [3:0][4:0][1:0][1:0] i_win_slot,
    input  logic [3:0][4:0][1:0] i_win_err_par,
    input  logic [3:0][4:0][1:0][1:0][5:0] i_win_regr_block,
    input  logic [3:0][4:0] i_win_upd_en,
    input  logic [3:0][4:0] i_win_shadow,
    input  logic [3:0][4:0][1:0][1:0] i_win_force,
    input  lms_coef_t [3:0][4:0][1:0][1:0] i_win_force_data,
    output logic [3:0][4:0][1:0][1:0] o_win_wr_en,
    output lms_coef_t [3:0][4:0][1:0][1:0] o_win_wr_coef,
    // FEXT lanes: aligned final error and the bank's regressors, cycle E
    input  errq_t [3:0][1:0] i_fext_err,
    input  logic [3:0][1:0] i_fext_err_valid,
    input  regq_t [3:0][2:0] i_fext_regr,
    input  logic [SHIFT_W-1:0] i_fext_mu_train,
    input  logic [SHIFT_W-1:0] i_fext_mu_track,
    input  logic [15:0] i_fext_dwell,
    input  lms_coef_t [3:0][2:0][1:0] i_fext_rd_coef,
    output logic [3:0][2:0][1:0] o_fext_wr_en,
    output lms_coef_t [3:0][2:0][1:0] o_fext_wr_coef,
    // status
    output logic [NUM_CLASSES-1:0] o_sat_event
);

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int FFE_COEF_STORED_W = FFE_COEF_W + COEF_XFRAC;
  localparam int DFE_COEF_STORED_W = DFE_COEF_W + COEF_XFRAC;
  localparam int FFE_LAST_PHASE = (FFE_TAPS - BLOCK_TAPS) / LANES - 1;

  // ===========================================================================
  // Lanes
  // ===========================================================================
  logic                              wr_gate;
  logic [ 3:0][ECHO_BLOCKS-1:0][1:0] echo_sat;
  logic [11:0][NEXT_BLOCKS-1:0][1:0] next_sat;
  logic [ 3:0][            1:0][1:0] ffe_sat;
  logic [ 3:0][            1:0]      dfe_sat;
  logic [ 3:0]                       win_sat;
  logic                              fext_sat;
  logic [ 3:0][            1:0]      ffe_block0_upd;

  // writes land only in enabled cycles outside reset and flush
  assign wr_gate = i_en & i_run & i_rst_n;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar par = 0; par < LANES; par++) begin : g_par

      // dense echo
      for (genvar block = 0; block < ECHO_BLOCKS; block++) begin : g_echo
        apd_lms_lane #(
            .COEF_W(echo_coef_w(block) + COEF_XFRAC),
            .NEGATE(1'b0),
            .REGR  (LMS_REGR_ODD)
        ) u_lane (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_en        (i_en),
            .i_wr_gate   (wr_gate),
            .i_rd_coef   (i_echo_rd_coef[pair][block][par]),
            .i_upd       (i_echo_upd[pair][par]),
            .i_step      (i_echo_step[pair][par]),
            .i_regr      (i_hist_regr[pair][block]),
            .i_dither    (dither_field(i_dither[pair], LANE_BASE_ECHO + LANES * block + par)),
            .i_leak      (i_leak[CLASS_ECHO]),
            .i_acc_wr    (i_echo_wr[pair][block][par]),
            .i_acc_wdata (i_echo_wdata[pair][block][par]),
            .i_force     (1'b0),
            .i_force_coef('0),
            .o_coef      (o_echo_coef[pair][block][par]),
            .o_wr_en     (o_echo_wr_en[pair][block][par]),
            .o_wr_coef   (o_echo_wr_coef[pair][block][par]),
            .o_sat       (echo_sat[pair][block][par])
        );
      end

      // NEXT: path 3p + j of victim p takes the j-th other pair as disturber
      for (genvar other = 0; other < OTHER_PAIRS; other++) begin : g_path
        localparam int PATH = OTHER_PAIRS * pair + other;
        localparam int DISTURBER = (other < pair) ? other : other + 1;
        for (genvar block = 0; block < NEXT_BLOCKS; block++) begin : g_next
          apd_lms_lane #(
              .COEF_W(next_coef_w(block) + COEF_XFRAC),
              .NEGATE(1'b0),
              .REGR  (LMS_REGR_ODD)
          ) u_lane (
              .i_clk(i_clk),
              .i_rst_n(i_rst_n),
              .i_en(i_en),
              .i_wr_gate(wr_gate),
              .i_rd_coef(i_next_rd_coef[PATH][block][par]),
              .i_upd(i_next_upd[pair][par]),
              .i_step(i_next_step[pair][par]),
              .i_regr(i_hist_regr[DISTURBER][block]),
              .i_dither(dither_field(
                  i_dither[pair], LANE_BASE_NEXT + LANES * (NEXT_BLOCKS_FULL * other + block) + par
              )),
              .i_leak(i_leak[CLASS_NEXT]),
              .i_acc_wr(i_next_wr[PATH][block][par]),
              .i_acc_wdata(i_next_wdata[PATH][block][par]),
              .i_force(1'b0),
              .i_force_coef('0),
              .o_coef(o_next_coef[PATH][block][par]),
              .o_wr_en(o_next_wr_en[PATH][block][par]),
              .o_wr_coef(o_next_wr_coef[PATH][block][par]),
              .o_sat(next_sat[PATH][block][par])
          );
        end
      end

      // FFE: block 1 holds taps 16 to 23, so it has no tap past FFE_LAST_PHASE
      for (genvar block = 0; block < FFE_BLOCKS; block++) begin : g_ffe
        logic upd;
        if (block == 0) begin : g_full
          assign upd = i_ffe_upd[pair][par] && !i_ffe_pre_hold;
          assign ffe_block0_upd[pair][par] = upd;
        end else begin : g_short
          assign upd = i_ffe_upd[pair][par] && int'(i_tent_phase) <= FFE_LAST_PHASE;
        end
        apd_lms_lane #(
            .COEF_W(FFE_COEF_STORED_W),
            .NEGATE(1'b1),
            .REGR  (LMS_REGR_ODD)
        ) u_lane (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_en        (i_en),
            .i_wr_gate   (wr_gate),
            .i_rd_coef   (i_ffe_rd_coef[pair][block][par]),
            .i_upd       (upd),
            .i_step      (i_ffe_step[pair][par]),
            .i_regr      (i_ffe_regr[pair][block]),
            .i_dither    (dither_field(i_dither[pair], LANE_BASE_FFE + LANES * block + par)),
            .i_leak      (i_leak[CLASS_FFE]),
            .i_acc_wr    (i_ffe_wr[pair][block][par]),
            .i_acc_wdata (i_ffe_wdata[pair][block][par]),
            .i_force     (1'b0),
            .i_force_coef('0),
            .o_coef      (o_ffe_coef[pair][block][par]),
            .o_wr_en     (o_ffe_wr_en[pair][block][par]),
            .o_wr_coef   (o_ffe_wr_coef[pair][block][par]),
            .o_sat       (ffe_sat[pair][block][par])
        );
      end

      // DFE
      apd_lms_lane #(
          .COEF_W(DFE_COEF_STORED_W),
          .NEGATE(1'b0),
          .REGR  (LMS_REGR_SIGN)
      ) u_dfe_lane (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_wr_gate   (wr_gate),
          .i_rd_coef   (i_dfe_rd_coef[pair][par]),
          .i_upd       (i_dfe_upd[pair][par]),
          .i_step      (i_dfe_step[pair][par]),
          .i_regr      (i_dfe_regr[pair][par]),
          .i_dither    (dither_field(i_dither[pair], LANE_BASE_DFE + par)),
          .i_leak      (i_leak[CLASS_DFE]),
          .i_acc_wr    (i_dfe_wr[pair][par]),
          .i_acc_wdata (i_dfe_wdata[pair][par]),
          .i_force     (1'b0),
          .i_force_coef('0),
          .o_coef      (o_dfe_coef[pair][par]),
          .o_wr_en     (o_dfe_wr_en[pair][par]),
          .o_wr_coef   (o_dfe_wr_coef[pair][par]),
          .o_sat       (dfe_sat[pair][par])
      );
    end

    // floating echo windows adapt in the dense echo's states, the shadow only
    // while the cancellers track
    apd_lms_win u_win (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_en        (i_en),
        .i_wr_gate   (wr_gate),
        .i_win_on    (i_echo_on),
        .i_shadow_on (i_canc_track),
        .i_err_ok    (i_canc_ok[pair]),
        .i_shadow_err(i_bf_shadow_err[pair]),
        .i_regr      (i_regr[pair]),
        .i_rd_coef   (i_win_rd_coef[pair]),
        .i_slot      (i_win_slot[pair]),
        .i_err_par   (i_win_err_par[pair]),
        .i_regr_block(i_win_regr_block[pair]),
        .i_upd_en    (i_win_upd_en[pair]),
        .i_shadow    (i_win_shadow[pair]),
        .i_force     (i_win_force[pair]),
        .i_force_coef(i_win_force_data[pair]),
        .i_canc_err  (i_canc_err[pair]),
        .i_mu_active (i_mu_window),
        .i_mu_shadow (i_mu_shadow),
        .i_gate_shift(i_gate_shift),
        .i_gate      (i_gate[pair]),
        .i_lfsr_state(i_dither[pair]),
        .i_leak      (i_leak[CLASS_WINDOW]),
        .i_acc_wr    (i_win_wr[pair]),
        .i_acc_wdata (i_win_wdata[pair]),
        .o_wr_en     (o_win_wr_en[pair]),
        .o_wr_coef   (o_win_wr_coef[pair]),
        .o_sat       (win_sat[pair])
    );
  end

  // ===========================================================================
  // FEXT lanes
  // ===========================================================================
  apd_lms_fext u_fext (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_en),
      .i_wr_gate    (wr_gate),
      .i_phi        (i_phi),
      .i_state      (i_retrain ? ST_DATA : i_state),
      .i_state_entry(i_state_entry),
      .i_adapt_ok   (i_adapt_ok & ~i_retrain),
      .i_clip_active(i_clip_active),
      .i_err        (i_fext_err),
      .i_err_valid  (i_fext_err_valid),
      .i_regr       (i_fext_regr),
      .i_mu_train   (i_fext_mu_train),
      .i_mu_track   (i_fext_mu_track),
      .i_dwell      (i_fext_dwell),
      .i_rd_coef    (i_fext_rd_coef),
      .i_lfsr_state (i_dither),
      .i_leak       (i_leak[CLASS_FEXT]),
      .i_acc_wr     (i_fext_wr),
      .i_acc_wdata  (i_fext_wdata),
      .o_wr_en      (o_fext_wr_en),
      .o_wr_coef    (o_fext_wr_coef),
      .o_sat        (fext_sat)
  );

  // ===========================================================================
  // Saturation events
  // ===========================================================================
  logic [NUM_CLASSES-1:0] sat_nxt;
  logic [NUM_CLASSES-1:0] sat_r;

  always_comb begin
    sat_nxt               = '0;
    sat_nxt[CLASS_ECHO]   = |echo_sat;
    sat_nxt[CLASS_NEXT]   = |next_sat;
    sat_nxt[CLASS_FFE]    = |ffe_sat;
    sat_nxt[CLASS_DFE]    = |dfe_sat;
    sat_nxt[CLASS_WINDOW] = |win_sat;
    sat_nxt[CLASS_FEXT]   = fext_sat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sat_r <= '0;
    else sat_r <= sat_nxt;
  end

  assign o_sat_event = sat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |{o_echo_wr_en, o_next_wr_en, o_ffe_wr_en, o_dfe_wr_en, o_win_wr_en, o_fext_wr_en} |->
      i_en && i_run);

  a_ffe_pre_hold_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ffe_pre_hold |-> ffe_block0_upd == '0)
  else $error("held FFE precursor tap updated");

  logic ffe_short_wr;

  always_comb begin
    ffe_short_wr = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) ffe_short_wr |= |o_ffe_wr_en[pair][1];
  end

  a_ffe_short_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ffe_short_wr |-> int'(i_tent_wr_phase) <= FFE_LAST_PHASE);
endmodule
