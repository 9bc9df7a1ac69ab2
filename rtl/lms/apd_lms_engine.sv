// =============================================================================
// apd_lms_engine.sv : shared LMS engine for every adaptive coefficient
// =============================================================================

module apd_lms_engine #(
    parameter int ECHO_TAPS   = 192,
    parameter int NEXT_TAPS   = 96,
    parameter int REGR_BLOCKS = apd_pkg::REGR_BLOCKS_FULL
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic [apd_pkg::PHASE_W-1:0] i_phi,
    input logic i_run,
    input apd_pkg::train_state_e i_state,
    input logic i_freeze,
    input logic [3:0] i_clip_active,
    // timing loop enabled and not frozen on the slave
    input logic i_slave_loop,
    input apd_pkg::step_cfg_t [apd_pkg::NUM_CLASSES-1:0] i_step_cfg,
    // canceller gate: MSE of each pair, level and added shift
    input logic [3:0][19:0] i_mse,
    input logic [19:0] i_gate_mse,
    input logic [3:0] i_gate_shift,
    // errors
    input apd_pkg::errq_t [3:0][1:0] i_res_err,
    input apd_pkg::errq_t [3:0][1:0] i_canc_err,
    input logic [3:0][1:0] i_canc_err_valid,
    input apd_pkg::errq_t [3:0][1:0] i_tent_err,
    input logic [3:0][1:0] i_tent_err_valid,
    // FFE filter values, for the back-filters
    input logic [3:0][apd_pkg::FFE_TAPS-1:0][apd_pkg::FFE_COEF_W-1:0] i_ffe_coef,
    // regressors: after the origin select, and the chain itself
    input apd_pkg::regq_t [3:0][REGR_BLOCKS-1:0] i_hist_regr,
    input apd_pkg::regq_t [3:0][REGR_BLOCKS+apd_pkg::BF_DELAY_FRAMES:0] i_chain_regr,
    input logic i_origin_neg,
    output apd_pkg::regq_t [3:0][REGR_BLOCKS-1:0] o_regr,
    input apd_pkg::regq_t [3:0][1:0] i_ffe_regr,
    input apd_pkg::regq_t [3:0][1:0] i_dfe_regr,
    // phases
    output logic [apd_pkg::PHASE_W-1:0] o_canc_rd_phase,
    output logic [apd_pkg::PHASE_W-1:0] o_canc_wr_phase,
    output logic [apd_pkg::PHASE_W-1:0] o_tent_rd_phase,
    output logic [apd_pkg::PHASE_W-1:0] o_tent_wr_phase,
    // dense echo lanes
    input apd_pkg::lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_rd_coef,
    output logic [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr_en,
    output apd_pkg::lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr_coef,
    // NEXT lanes
    input apd_pkg::lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] i_next_rd_coef,
    output logic [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr_en,
    output apd_pkg::lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr_coef,
    // FFE lanes
    input apd_pkg::lms_coef_t [3:0][1:0][1:0] i_ffe_rd_coef,
    output logic [3:0][1:0][1:0] o_ffe_wr_en,
    output apd_pkg::lms_coef_t [3:0][1:0][1:0] o_ffe_wr_coef,
    // DFE lanes
    input apd_pkg::lms_coef_t [3:0][1:0] i_dfe_rd_coef,
    output logic [3:0][1:0] o_dfe_wr_en,
    output apd_pkg::lms_coef_t [3:0][1:0] o_dfe_wr_coef,
    // window lanes, cycle E
    input apd_pkg::lms_coef_t [3:0][4:0][1:0][1:0] i_win_rd_coef,
    input logic [3:0][4:0][1:0][1:0] i_win_slot,
    input logic [3:0][4:0][1:0][1:0][2:0] i_win_rd_index,
    input logic [3:0][4:0][1:0] i_win_err_par,
    input logic [3:0][4:0][1:0][1:0][5:0] i_win_regr_block,
    input logic [3:0][4:0] i_win_upd_en,
    input logic [3:0][4:0] i_win_shadow,
    input logic [3:0][4:0][1:0][1:0] i_win_force,
    input apd_pkg::lms_coef_t [3:0][4:0][1:0][1:0] i_win_force_data,
    input apd_pkg::errq_t [3:0][1:0] i_shadow_err,
    output logic [3:0][4:0][1:0][1:0] o_win_wr_en,
    output apd_pkg::lms_coef_t [3:0][4:0][1:0][1:0] o_win_wr_coef,
    // the window lanes' active error in cycle E, for the placer
    output apd_pkg::errq_t [3:0][1:0] o_win_err,
    output logic [3:0][1:0] o_win_err_ok,
    // FEXT lanes: aligned final error and the bank's regressors, cycle E
    input apd_pkg::errq_t [3:0][1:0] i_fext_err,
    input logic [3:0][1:0] i_fext_err_valid,
    input apd_pkg::regq_t [3:0][2:0] i_fext_regr,
    input logic [15:0] i_fext_dwell,
    input logic i_state_entry,
    input apd_pkg::lms_coef_t [3:0][2:0][1:0] i_fext_rd_coef,
    output logic [3:0][2:0][1:0] o_fext_wr_en,
    output apd_pkg::lms_coef_t [3:0][2:0][1:0] o_fext_wr_coef,
    // access channel
    input logic i_acc_req,
    input apd_pkg::coef_addr_t i_acc_addr,
    input logic i_acc_we,
    input apd_pkg::lms_coef_t i_acc_wdata,
    output logic o_acc_done,
    output logic o_acc_err,
    output apd_pkg::lms_coef_t o_acc_rdata,
    // save store
    input logic i_retrain,
    input logic i_store_busy,
    input logic i_store_freeze,
    input logic [3:0][apd_pkg::WIN_IDX_W-1:0] i_win_shadow_index,
    input logic i_save_capture,
    input logic [apd_pkg::STORE_GROUP_W-1:0] i_save_group,
    output logic o_save_valid,
    output apd_pkg::lms_coef_t [apd_pkg::STORE_FIELDS-1:0] o_save_word,
    input logic i_restore_wr,
    input logic [apd_pkg::STORE_GROUP_W-1:0] i_restore_group,
    input apd_pkg::lms_coef_t [apd_pkg::STORE_FIELDS-1:0] i_restore_word,
    // status
    output logic [apd_pkg::NUM_CLASSES-1:0] o_sat_event
);
  import apd_pkg::*;

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int REGR_USED = (ECHO_BLOCKS > NEXT_BLOCKS) ? ECHO_BLOCKS : NEXT_BLOCKS;
  localparam int CHAIN_OUTPUTS = REGR_BLOCKS + BF_DELAY_FRAMES + 1;

  // ===========================================================================
  // Phases, class enables, steps, canceller gate and leaks
  // ===========================================================================
  logic                   echo_on;
  logic                   next_on;
  logic                   ffe_on;
  logic                   dfe_on;
  logic                   canc_track;
  logic                   canc_residual;
  logic                   canc_filtered;
  logic                   ffe_pre_hold;
  logic [    PHASE_W-1:0] tent_phase;
  logic [    SHIFT_W-1:0] mu_echo;
  logic [    SHIFT_W-1:0] mu_next;
  logic [    SHIFT_W-1:0] mu_ffe;
  logic [    SHIFT_W-1:0] mu_window;
  logic [            3:0] gate;
  logic [NUM_CLASSES-1:0] leak;

  apd_lms_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_phi          (i_phi),
      .i_run          (i_run),
      .i_state        (i_state),
      .i_retrain      (i_retrain),
      .i_slave_loop   (i_slave_loop),
      .i_step_cfg     (i_step_cfg),
      .i_mse          (i_mse),
      .i_gate_mse     (i_gate_mse),
      .o_canc_rd_phase(o_canc_rd_phase),
      .o_canc_wr_phase(o_canc_wr_phase),
      .o_tent_rd_phase(o_tent_rd_phase),
      .o_tent_wr_phase(o_tent_wr_phase),
      .o_tent_phase   (tent_phase),
      .o_echo_on      (echo_on),
      .o_next_on      (next_on),
      .o_ffe_on       (ffe_on),
      .o_dfe_on       (dfe_on),
      .o_canc_track   (canc_track),
      .o_canc_residual(canc_residual),
      .o_canc_filtered(canc_filtered),
      .o_ffe_pre_hold (ffe_pre_hold),
      .o_mu_echo      (mu_echo),
      .o_mu_next      (mu_next),
      .o_mu_ffe       (mu_ffe),
      .o_mu_window    (mu_window),
      .o_gate         (gate),
      .o_leak         (leak)
  );

  // ===========================================================================
  // Back-filtered canceller and shadow errors
  // ===========================================================================
  errq_t [3:0][1:0] bf_err;
  errq_t [3:0][1:0] bf_shadow_err;
  logic  [3:0][1:0] bf_err_valid;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_back_filter
    errq_t [1:0][1:0] filter_out;

    apd_back_filter #(
        .CHANNELS(2)
    ) u_back_filter (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_en       (i_en),
        .i_run      (i_run),
        .i_ffe_coef (i_ffe_coef[pair]),
        .i_err      ({i_shadow_err[pair], i_canc_err[pair]}),
        .i_err_valid(i_canc_err_valid[pair]),
        .o_err      (filter_out),
        .o_err_valid(bf_err_valid[pair])
    );

    assign bf_err[pair]        = filter_out[0];
    assign bf_shadow_err[pair] = filter_out[1];
  end

  // ===========================================================================
  // Regressors of the back-filtered error
  // ===========================================================================
  // A filtered error was paired at the port with the regressors of 16 cycles
  // before, which the chain has since shifted two outputs on, and with the
  // origin of that cycle.
  logic [BF_DELAY_CYCLES-1:0] origin_neg_line_r;
  logic                       origin_neg_old;
  regq_t [3:0][REGR_BLOCKS-1:0] regr_view;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) origin_neg_line_r <= '0;
    else if (i_en) origin_neg_line_r <= {origin_neg_line_r[BF_DELAY_CYCLES-2:0], i_origin_neg};
  end

  assign origin_neg_old = origin_neg_line_r[BF_DELAY_CYCLES-1];

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int block = 0; block < REGR_BLOCKS; block++) begin
        if (!canc_filtered) begin
          regr_view[pair][block] = i_hist_regr[pair][block];
        end else if (origin_neg_old) begin
          regr_view[pair][block] = i_chain_regr[pair][block+BF_DELAY_FRAMES+1];
        end else begin
          regr_view[pair][block] = i_chain_regr[pair][block+BF_DELAY_FRAMES];
        end
      end
    end
  end

  assign o_regr = regr_view;

  // ===========================================================================
  // Read cycle E: shared enable, regressor and dither registers
  // ===========================================================================
  logic                       adapt_ok;
  errq_t [3:0][          1:0] canc_err_nxt;
  logic  [3:0][          1:0] canc_ok;
  logic  [3:0][          1:0] tent_ok;
  logic  [3:0][          1:0] echo_upd_r;
  logic  [3:0][          1:0] next_upd_r;
  logic  [3:0][          1:0] ffe_upd_r;
  logic  [3:0][          1:0] dfe_upd_r;
  regq_t [3:0][REGR_USED-1:0] hist_regr_r;
  regq_t [3:0][          1:0] ffe_regr_r;
  regq_t [3:0][          1:0] dfe_regr_r;
  logic  [3:0][   LFSR_W-1:0] lfsr_state;
  logic  [3:0][   LFSR_W-1:0] dither_r;

  assign adapt_ok = i_run & ~i_freeze & ~i_store_freeze;
  assign o_win_err = canc_err_nxt;
  assign o_win_err_ok = canc_ok;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int par = 0; par < LANES; par++) begin
        canc_err_nxt[pair][par] = canc_residual ? i_res_err[pair][par] : bf_err[pair][par];
        canc_ok[pair][par] = adapt_ok && !i_clip_active[pair] &&
            (canc_residual || bf_err_valid[pair][par]);
        tent_ok[pair][par] = adapt_ok && !i_clip_active[pair] && i_tent_err_valid[pair][par];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_upd_r <= '0;
      next_upd_r <= '0;
      ffe_upd_r  <= '0;
      dfe_upd_r  <= '0;
    end else if (i_en) begin
      echo_upd_r <= echo_on ? canc_ok : '0;
      next_upd_r <= next_on ? canc_ok : '0;
      ffe_upd_r  <= ffe_on ? tent_ok : '0;
      dfe_upd_r  <= dfe_on ? tent_ok : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      ffe_regr_r <= i_ffe_regr;
      dfe_regr_r <= i_dfe_regr;
      dither_r   <= lfsr_state;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        hist_regr_r[pair] <= regr_view[pair][REGR_USED-1:0];
      end
    end
  end

  // ===========================================================================
  // Scaled errors
  // ===========================================================================
  // Each error is scaled by the step of its class in cycle E and registered,
  // so the lanes take e_m and its multiples in E+1.
  lms_step_t [3:0][1:0] echo_step;
  lms_step_t [3:0][1:0] next_step;
  lms_step_t [3:0][1:0] ffe_step;
  lms_step_t [3:0][1:0] dfe_step;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_scale_pair
    for (genvar par = 0; par < LANES; par++) begin : g_scale_par
      apd_lms_scale #(
          .GATED(1'b1)
      ) u_echo (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_err       (canc_err_nxt[pair][par]),
          .i_shift     (mu_echo),
          .i_gate_shift(i_gate_shift),
          .i_gate      (gate[pair]),
          .o_step      (echo_step[pair][par])
      );

      apd_lms_scale #(
          .GATED(1'b1)
      ) u_next (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_err       (canc_err_nxt[pair][par]),
          .i_shift     (mu_next),
          .i_gate_shift(i_gate_shift),
          .i_gate      (gate[pair]),
          .o_step      (next_step[pair][par])
      );

      apd_lms_scale u_ffe (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_err       (i_tent_err[pair][par]),
          .i_shift     (mu_ffe),
          .i_gate_shift('0),
          .i_gate      (1'b0),
          .o_step      (ffe_step[pair][par])
      );

      // DFE regressors are +1 or -1 and need e_m alone
      apd_lms_scale #(
          .MULTIPLES(1'b0)
      ) u_dfe (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (i_en),
          .i_err       (i_tent_err[pair][par]),
          .i_shift     (i_step_cfg[CLASS_DFE].mu_train),
          .i_gate_shift('0),
          .i_gate      (1'b0),
          .o_step      (dfe_step[pair][par])
      );
    end
  end

  // ===========================================================================
  // Dither LFSRs
  // ===========================================================================
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_lfsr
    apd_lfsr #(
        .SEED(LFSR_SEED[pair])
    ) u_lfsr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en),
        .i_run  (i_run),
        .o_state(lfsr_state[pair])
    );
  end

  // ===========================================================================
  // Access channel
  // ===========================================================================
  lms_coef_t [ 3:0][ECHO_BLOCKS-1:0][1:0]      echo_coef;
  lms_coef_t [11:0][NEXT_BLOCKS-1:0][1:0]      next_coef;
  lms_coef_t [ 3:0][            1:0][1:0]      ffe_coef;
  lms_coef_t [ 3:0][            1:0]           dfe_coef;
  logic      [ 3:0][ECHO_BLOCKS-1:0][1:0]      echo_acc_wr;
  logic      [11:0][NEXT_BLOCKS-1:0][1:0]      next_acc_wr;
  logic      [ 3:0][            1:0][1:0]      ffe_acc_wr;
  logic      [ 3:0][            1:0]           dfe_acc_wr;
  logic      [ 3:0][            4:0][1:0][1:0] win_acc_wr;
  logic      [ 3:0][            2:0][1:0]      fext_acc_wr;
  lms_coef_t                                   acc_wdata;

  apd_lms_access #(
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS)
  ) u_access (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_run          (i_run & ~i_store_busy),
      .i_canc_rd_phase(o_canc_rd_phase),
      .i_tent_rd_phase(o_tent_rd_phase),
      .i_acc_req      (i_acc_req),
      .i_acc_addr     (i_acc_addr),
      .i_acc_we       (i_acc_we),
      .i_acc_wdata    (i_acc_wdata),
      .o_acc_done     (o_acc_done),
      .o_acc_err      (o_acc_err),
      .o_acc_rdata    (o_acc_rdata),
      .i_echo_coef    (echo_coef),
      .i_next_coef    (next_coef),
      .i_ffe_coef     (ffe_coef),
      .i_dfe_coef     (dfe_coef),
      .i_win_coef     (i_win_rd_coef),
      .i_win_slot     (i_win_slot),
      .i_win_rd_index (i_win_rd_index),
      .i_fext_coef    (i_fext_rd_coef),
      .o_echo_wr      (echo_acc_wr),
      .o_next_wr      (next_acc_wr),
      .o_ffe_wr       (ffe_acc_wr),
      .o_dfe_wr       (dfe_acc_wr),
      .o_win_wr       (win_acc_wr),
      .o_fext_wr      (fext_acc_wr),
      .o_wdata        (acc_wdata),
      .i_save_capture (i_save_capture),
      .i_save_group   (i_save_group),
      .i_win_shadow   (i_win_shadow_index),
      .o_save_valid   (o_save_valid),
      .o_save_word    (o_save_word)
  );

  // ===========================================================================
  // Restore writes
  // ===========================================================================
  logic      [ 3:0][ECHO_BLOCKS-1:0][1:0]      echo_wr;
  logic      [11:0][NEXT_BLOCKS-1:0][1:0]      next_wr;
  logic      [ 3:0][            1:0][1:0]      ffe_wr;
  logic      [ 3:0][            1:0]           dfe_wr;
  logic      [ 3:0][            4:0][1:0][1:0] win_wr;
  logic      [ 3:0][            2:0][1:0]      fext_wr;
  lms_coef_t [ 3:0][ECHO_BLOCKS-1:0][1:0]      echo_wdata;
  lms_coef_t [11:0][NEXT_BLOCKS-1:0][1:0]      next_wdata;
  lms_coef_t [ 3:0][            1:0][1:0]      ffe_wdata;
  lms_coef_t [ 3:0][            1:0]           dfe_wdata;
  lms_coef_t [ 3:0][            4:0][1:0][1:0] win_wdata;
  lms_coef_t [ 3:0][            2:0][1:0]      fext_wdata;

  apd_lms_restore #(
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS)
  ) u_restore (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_en              (i_en),
      .i_tent_phase      (tent_phase),
      .i_echo_acc_wr     (echo_acc_wr),
      .i_next_acc_wr     (next_acc_wr),
      .i_ffe_acc_wr      (ffe_acc_wr),
      .i_dfe_acc_wr      (dfe_acc_wr),
      .i_win_acc_wr      (win_acc_wr),
      .i_fext_acc_wr     (fext_acc_wr),
      .i_acc_wdata       (acc_wdata),
      .i_win_slot        (i_win_slot),
      .i_win_shadow_index(i_win_shadow_index),
      .i_restore_wr      (i_restore_wr),
      .i_restore_group   (i_restore_group),
      .i_restore_word    (i_restore_word),
      .o_echo_wr         (echo_wr),
      .o_next_wr         (next_wr),
      .o_ffe_wr          (ffe_wr),
      .o_dfe_wr          (dfe_wr),
      .o_win_wr          (win_wr),
      .o_fext_wr         (fext_wr),
      .o_echo_wdata      (echo_wdata),
      .o_next_wdata      (next_wdata),
      .o_ffe_wdata       (ffe_wdata),
      .o_dfe_wdata       (dfe_wdata),
      .o_win_wdata       (win_wdata),
      .o_fext_wdata      (fext_wdata)
  );

  // ===========================================================================
  // Lanes and saturation events
  // ===========================================================================
  apd_lms_lanes #(
      .ECHO_TAPS  (ECHO_TAPS),
      .NEXT_TAPS  (NEXT_TAPS),
      .REGR_BLOCKS(REGR_BLOCKS)
  ) u_lanes (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_en            (i_en),
      .i_run           (i_run),
      .i_phi           (i_phi),
      .i_state         (i_state),
      .i_retrain       (i_retrain),
      .i_state_entry   (i_state_entry),
      .i_adapt_ok      (adapt_ok),
      .i_clip_active   (i_clip_active),
      .i_echo_on       (echo_on),
      .i_canc_track    (canc_track),
      .i_ffe_pre_hold  (ffe_pre_hold),
      .i_tent_phase    (tent_phase),
      .i_tent_wr_phase (o_tent_wr_phase),
      .i_echo_upd      (echo_upd_r),
      .i_next_upd      (next_upd_r),
      .i_ffe_upd       (ffe_upd_r),
      .i_dfe_upd       (dfe_upd_r),
      .i_hist_regr     (hist_regr_r),
      .i_ffe_regr      (ffe_regr_r),
      .i_dfe_regr      (dfe_regr_r),
      .i_dither        (dither_r),
      .i_leak          (leak),
      .i_echo_step     (echo_step),
      .i_next_step     (next_step),
      .i_ffe_step      (ffe_step),
      .i_dfe_step      (dfe_step),
      .i_canc_ok       (canc_ok),
      .i_canc_err      (canc_err_nxt),
      .i_bf_shadow_err (bf_shadow_err),
      .i_regr          (regr_view),
      .i_mu_window     (mu_window),
      .i_mu_shadow     (i_step_cfg[CLASS_WINDOW].mu_train),
      .i_gate_shift    (i_gate_shift),
      .i_gate          (gate),
      .i_echo_wr       (echo_wr),
      .i_next_wr       (next_wr),
      .i_ffe_wr        (ffe_wr),
      .i_dfe_wr        (dfe_wr),
      .i_win_wr        (win_wr),
      .i_fext_wr       (fext_wr),
      .i_echo_wdata    (echo_wdata),
      .i_next_wdata    (next_wdata),
      .i_ffe_wdata     (ffe_wdata),
      .i_dfe_wdata     (dfe_wdata),
      .i_win_wdata     (win_wdata),
      .i_fext_wdata    (fext_wdata),
      .i_echo_rd_coef  (i_echo_rd_coef),
      .o_echo_wr_en    (o_echo_wr_en),
      .o_echo_wr_coef  (o_echo_wr_coef),
      .o_echo_coef     (echo_coef),
      .i_next_rd_coef  (i_next_rd_coef),
      .o_next_wr_en    (o_next_wr_en),
      .o_next_wr_coef  (o_next_wr_coef),
      .o_next_coef     (next_coef),
      .i_ffe_rd_coef   (i_ffe_rd_coef),
      .o_ffe_wr_en     (o_ffe_wr_en),
      .o_ffe_wr_coef   (o_ffe_wr_coef),
      .o_ffe_coef      (ffe_coef),
      .i_dfe_rd_coef   (i_dfe_rd_coef),
      .o_dfe_wr_en     (o_dfe_wr_en),
      .o_dfe_wr_coef   (o_dfe_wr_coef),
      .o_dfe_coef      (dfe_coef),
      .i_win_rd_coef   (i_win_rd_coef),
      .i_win_slot      (i_win_slot),
      .i_win_err_par   (i_win_err_par),
      .i_win_regr_block(i_win_regr_block),
      .i_win_upd_en    (i_win_upd_en),
      .i_win_shadow    (i_win_shadow),
      .i_win_force     (i_win_force),
      .i_win_force_data(i_win_force_data),
      .o_win_wr_en     (o_win_wr_en),
      .o_win_wr_coef   (o_win_wr_coef),
      .i_fext_err      (i_fext_err),
      .i_fext_err_valid(i_fext_err_valid),
      .i_fext_regr     (i_fext_regr),
      .i_fext_mu_train (i_step_cfg[CLASS_FEXT].mu_train),
      .i_fext_mu_track (i_step_cfg[CLASS_FEXT].mu_track),
      .i_fext_dwell    (i_fext_dwell),
      .i_fext_rd_coef  (i_fext_rd_coef),
      .o_fext_wr_en    (o_fext_wr_en),
      .o_fext_wr_coef  (o_fext_wr_coef),
      .o_sat_event     (o_sat_event)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (ECHO_TAPS % BLOCK_TAPS != 0 || ECHO_TAPS < BLOCK_TAPS || ECHO_TAPS > ECHO_TAPS_FULL)
  begin : g_bad_echo
    $error("apd_lms_engine: ECHO_TAPS must be a multiple of 16 from 16 to 192");
  end
  if (NEXT_TAPS % BLOCK_TAPS != 0 || NEXT_TAPS < BLOCK_TAPS || NEXT_TAPS > NEXT_TAPS_FULL)
  begin : g_bad_next
    $error("apd_lms_engine: NEXT_TAPS must be a multiple of 16 from 16 to 96");
  end
  if (REGR_BLOCKS != REGR_BLOCKS_FULL) begin : g_bad_regr
    $error("apd_lms_engine: the window lanes need the full regressor chain");
  end
  if (REGR_LEAD_BLOCKS + CHAIN_OUTPUTS > REGR_CHAIN_LEN) begin : g_bad_chain
    $error("apd_lms_engine: the back-filter offset reaches past the regressor chain");
  end

  // every regressor a window lane takes lies inside the chain
  logic [3:0][4:0][1:0][1:0] regr_outside;

  always_comb begin
    int offset;
    if (canc_filtered) offset = BF_DELAY_FRAMES + int'(origin_neg_old);
    else offset = int'(i_origin_neg);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int engine = 0; engine < WIN_ENGINES; engine++) begin
        for (int block = 0; block < WIN_BLOCKS; block++) begin
          for (int par = 0; par < LANES; par++) begin
            regr_outside[pair][engine][block][par] = i_win_slot[pair][engine][block][par] &&
                REGR_LEAD_BLOCKS + int'(i_win_regr_block[pair][engine][block][par]) + offset
                >= REGR_CHAIN_LEN;
          end
        end
      end
    end
  end

  a_regr_inside_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> regr_outside == '0)
  else $error("a window lane takes a regressor outside the chain");
endmodule
