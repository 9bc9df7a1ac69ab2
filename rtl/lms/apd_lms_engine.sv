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
  localparam int FFE_COEF_STORED_W = FFE_COEF_W + COEF_XFRAC;
  localparam int DFE_COEF_STORED_W = DFE_COEF_W + COEF_XFRAC;
  localparam int FFE_LAST_PHASE = (FFE_TAPS - BLOCK_TAPS) / LANES - 1;
  localparam int FFE_PRE_PHASES = FFE_PRE / LANES;
  localparam int CHAIN_OUTPUTS = REGR_BLOCKS + BF_DELAY_FRAMES + 1;

  // ===========================================================================
  // Phases
  // ===========================================================================
  // canceller errors arrive CANC_ERR_LAT = 20 cycles after their symbols
  logic [PHASE_W-1:0] canc_phase_r;
  logic [PHASE_W-1:0] canc_wr_phase_r;
  logic [PHASE_W-1:0] tent_phase_r;
  logic [PHASE_W-1:0] tent_wr_phase_r;

  assign o_canc_rd_phase = i_phi - PHASE_W'(CANC_ERR_LAT);
  assign o_tent_rd_phase = i_phi;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      canc_phase_r    <= o_canc_rd_phase;
      canc_wr_phase_r <= canc_phase_r;
      tent_phase_r    <= o_tent_rd_phase;
      tent_wr_phase_r <= tent_phase_r;
    end
  end

  assign o_canc_wr_phase = canc_wr_phase_r;
  assign o_tent_wr_phase = tent_wr_phase_r;

  // ===========================================================================
  // Class enables and steps of the training state
  // ===========================================================================
  logic echo_on;
  logic next_on;
  logic ffe_on;
  logic dfe_on;
  logic canc_track;
  logic ffe_track;
  logic canc_residual;
  logic canc_filtered;

  always_comb begin
    echo_on       = 1'b0;
    next_on       = 1'b0;
    ffe_on        = 1'b0;
    dfe_on        = 1'b0;
    canc_track    = 1'b0;
    ffe_track     = 1'b0;
    canc_residual = 1'b0;
    case (i_state)
      ST_ECHO: begin
        echo_on       = 1'b1;
        canc_residual = 1'b1;
      end
      ST_XTALK: begin
        echo_on       = 1'b1;
        next_on       = 1'b1;
        canc_residual = 1'b1;
      end
      ST_EQUALIZER: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        dfe_on     = 1'b1;
        canc_track = 1'b1;
      end
      ST_DFE_EXPORT: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        canc_track = 1'b1;
      end
      ST_DATA: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        canc_track = 1'b1;
        ffe_track  = 1'b1;
      end
      default: ;
    endcase
  end

  assign canc_filtered = (i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT) ||
      (i_state == ST_DATA) || (i_state == ST_RETRAIN);

  // Hold the FFE precursor taps while the slave's loop runs. An adapting
  // precursor tap nulls the same precursor as the detector, and the loop and
  // the FFE then drift together.
  logic ffe_pre_hold;
  logic loop_state;

  assign loop_state = ((i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT) ||
      (i_state == ST_DATA)) && !i_retrain;
  assign ffe_pre_hold = i_slave_loop && loop_state && (int'(o_tent_rd_phase) < FFE_PRE_PHASES);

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
  logic                       ffe_pre_hold_r;
  logic  [3:0][          1:0] ffe_block0_upd;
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
    if (!i_rst_n) ffe_pre_hold_r <= 1'b0;
    else if (i_en) ffe_pre_hold_r <= ffe_pre_hold;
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
  // Step shifts and scaled errors
  // ===========================================================================
  // Each error is scaled by the step of its class in cycle E and registered,
  // so the lanes take e_m and its multiples in E+1.
  logic [SHIFT_W-1:0] mu_echo;
  logic [SHIFT_W-1:0] mu_next;
  logic [SHIFT_W-1:0] mu_ffe;
  logic [SHIFT_W-1:0] mu_window;

  assign mu_echo = canc_track ? i_step_cfg[CLASS_ECHO].mu_track : i_step_cfg[CLASS_ECHO].mu_train;
  assign mu_next = canc_track ? i_step_cfg[CLASS_NEXT].mu_track : i_step_cfg[CLASS_NEXT].mu_train;
  assign mu_ffe = ffe_track ? i_step_cfg[CLASS_FFE].mu_track : i_step_cfg[CLASS_FFE].mu_train;
  assign mu_window = canc_track ? i_step_cfg[CLASS_WINDOW].mu_track :
                                  i_step_cfg[CLASS_WINDOW].mu_train;

  // Canceller gate. The MSE compare of cycle E is registered and picks the
  // gated scaled error in E+1, to keep the 20-bit compare off the shift path.
  logic       gate_state;
  logic [3:0] gate_nxt;
  logic [3:0] gate_r;

  // the engine takes the retrain state as the DFE-export state
  assign gate_state = ((i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT)) && !i_retrain;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      gate_nxt[pair] = gate_state && (i_mse[pair] > i_gate_mse);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_r <= '0;
    else if (i_en) gate_r <= gate_nxt;
  end

  // scaled errors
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
          .i_gate      (gate_r[pair]),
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
          .i_gate      (gate_r[pair]),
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
  // Leak schedule
  // ===========================================================================
  // A tap leaks in read cycle E when the low n bits of its frame count E >> 3
  // are zero, n = max(L - 12, 0), so one visit in 2^n leaks.
  logic [ LMS_CYCLE_W-1:0] cycle_r;
  logic [LMS_SPREAD_W-1:0] frame;
  logic [ NUM_CLASSES-1:0] leak_nxt;
  logic [ NUM_CLASSES-1:0] leak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= '0;
    else if (!i_run) cycle_r <= '0;
    else if (i_en) cycle_r <= cycle_r + LMS_CYCLE_W'(1);
  end

  assign frame = cycle_r[LMS_CYCLE_W-1:PHASE_W];

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      logic [     SHIFT_W-1:0] field;
      logic [     SHIFT_W-1:0] spread;
      logic [LMS_SPREAD_W-1:0] mask;
      field = i_step_cfg[cls].leak;
      spread = (field > SHIFT_W'(LMS_LEAK_SHIFT)) ? field - SHIFT_W'(LMS_LEAK_SHIFT) : '0;
      mask = ~({LMS_SPREAD_W{1'b1}} << spread);
      leak_nxt[cls] = field != '0 && (frame & mask) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) leak_r <= '0;
    else if (i_en) leak_r <= leak_nxt;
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
  // Lane l of the store list takes field l mod 12 of the word of group l / 12,
  // through its access write port.
  localparam int STORE_BASE_NEXT = 8 * ECHO_BLOCKS;
  localparam int STORE_BASE_FFE = STORE_BASE_NEXT + 24 * NEXT_BLOCKS;
  localparam int STORE_BASE_DFE = STORE_BASE_FFE + 4 * FFE_BLOCKS * LANES;
  localparam int STORE_BASE_WIN = STORE_BASE_DFE + NUM_PAIRS * LANES;
  localparam int STORE_BASE_FEXT = STORE_BASE_WIN + NUM_PAIRS * WIN_ENGINES * 4;

  function automatic logic restore_hit(input logic wr, input logic [STORE_GROUP_W-1:0] group,
                                       input int lane);
    return wr && (int'(group) == lane / STORE_FIELDS);
  endfunction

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

  // a window lane writes only where it read a tap, into the engine of its role
  logic      [ 3:0][            4:0][1:0][1:0] win_slot_r;
  logic      [ 3:0][  WIN_IDX_W-1:0]           win_shadow_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      win_slot_r   <= i_win_slot;
      win_shadow_r <= i_win_shadow_index;
    end
  end

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int par = 0; par < LANES; par++) begin
        for (int block = 0; block < ECHO_BLOCKS; block++) begin
          int lane;
          lane = LANES * (ECHO_BLOCKS * pair + block) + par;
          echo_wr[pair][block][par] = echo_acc_wr[pair][block][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          echo_wdata[pair][block][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              acc_wdata;
        end
        for (int other = 0; other < OTHER_PAIRS; other++) begin
          int path;
          int lane;
          path = OTHER_PAIRS * pair + other;
          for (int block = 0; block < NEXT_BLOCKS; block++) begin
            lane = STORE_BASE_NEXT + LANES * (NEXT_BLOCKS * path + block) + par;
            next_wr[path][block][par] = next_acc_wr[path][block][par] ||
                restore_hit(i_restore_wr, i_restore_group, lane);
            next_wdata[path][block][par] = i_restore_wr ?
                i_restore_word[lane%STORE_FIELDS] : acc_wdata;
          end
          lane = STORE_BASE_FEXT + LANES * path + par;
          fext_wr[pair][other][par] = fext_acc_wr[pair][other][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          fext_wdata[pair][other][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              acc_wdata;
        end
        for (int block = 0; block < FFE_BLOCKS; block++) begin
          int lane;
          lane = STORE_BASE_FFE + LANES * (FFE_BLOCKS * pair + block) + par;
          // block 1 has no tap past FFE_LAST_PHASE
          ffe_wr[pair][block][par] = ffe_acc_wr[pair][block][par] ||
              (restore_hit(i_restore_wr, i_restore_group, lane) &&
               (block == 0 || int'(tent_phase_r) <= FFE_LAST_PHASE));
          ffe_wdata[pair][block][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              acc_wdata;
        end
        begin
          int lane;
          lane = STORE_BASE_DFE + LANES * pair + par;
          dfe_wr[pair][par] = dfe_acc_wr[pair][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          dfe_wdata[pair][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] : acc_wdata;
        end
        for (int engine = 0; engine < WIN_ENGINES; engine++) begin
          for (int block = 0; block < WIN_BLOCKS; block++) begin
            win_wr[pair][engine][block][par] = win_acc_wr[pair][engine][block][par];
            win_wdata[pair][engine][block][par] = acc_wdata;
            for (int role = 0; role < WIN_ENGINES; role++) begin
              int lane;
              lane = STORE_BASE_WIN + 4 * (WIN_ENGINES * pair + role) + LANES * block + par;
              if (engine_role(win_shadow_r[pair], engine) == 3'(role) && i_restore_wr) begin
                win_wr[pair][engine][block][par] = restore_hit(1'b1, i_restore_group, lane) &&
                    win_slot_r[pair][engine][block][par];
                win_wdata[pair][engine][block][par] = i_restore_word[lane%STORE_FIELDS];
              end
            end
          end
        end
      end
    end
  end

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
            .i_upd       (echo_upd_r[pair][par]),
            .i_step      (echo_step[pair][par]),
            .i_regr      (hist_regr_r[pair][block]),
            .i_dither    (dither_field(dither_r[pair], LANE_BASE_ECHO + LANES * block + par)),
            .i_leak      (leak_r[CLASS_ECHO]),
            .i_acc_wr    (echo_wr[pair][block][par]),
            .i_acc_wdata (echo_wdata[pair][block][par]),
            .i_force     (1'b0),
            .i_force_coef('0),
            .o_coef      (echo_coef[pair][block][par]),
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
              .i_upd(next_upd_r[pair][par]),
              .i_step(next_step[pair][par]),
              .i_regr(hist_regr_r[DISTURBER][block]),
              .i_dither(dither_field(
                  dither_r[pair], LANE_BASE_NEXT + LANES * (NEXT_BLOCKS_FULL * other + block) + par
              )),
              .i_leak(leak_r[CLASS_NEXT]),
              .i_acc_wr(next_wr[PATH][block][par]),
              .i_acc_wdata(next_wdata[PATH][block][par]),
              .i_force(1'b0),
              .i_force_coef('0),
              .o_coef(next_coef[PATH][block][par]),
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
          assign upd = ffe_upd_r[pair][par] && !ffe_pre_hold_r;
          assign ffe_block0_upd[pair][par] = upd;
        end else begin : g_short
          assign upd = ffe_upd_r[pair][par] && int'(tent_phase_r) <= FFE_LAST_PHASE;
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
            .i_step      (ffe_step[pair][par]),
            .i_regr      (ffe_regr_r[pair][block]),
            .i_dither    (dither_field(dither_r[pair], LANE_BASE_FFE + LANES * block + par)),
            .i_leak      (leak_r[CLASS_FFE]),
            .i_acc_wr    (ffe_wr[pair][block][par]),
            .i_acc_wdata (ffe_wdata[pair][block][par]),
            .i_force     (1'b0),
            .i_force_coef('0),
            .o_coef      (ffe_coef[pair][block][par]),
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
          .i_upd       (dfe_upd_r[pair][par]),
          .i_step      (dfe_step[pair][par]),
          .i_regr      (dfe_regr_r[pair][par]),
          .i_dither    (dither_field(dither_r[pair], LANE_BASE_DFE + par)),
          .i_leak      (leak_r[CLASS_DFE]),
          .i_acc_wr    (dfe_wr[pair][par]),
          .i_acc_wdata (dfe_wdata[pair][par]),
          .i_force     (1'b0),
          .i_force_coef('0),
          .o_coef      (dfe_coef[pair][par]),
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
        .i_win_on    (echo_on),
        .i_shadow_on (canc_track),
        .i_err_ok    (canc_ok[pair]),
        .i_shadow_err(bf_shadow_err[pair]),
        .i_regr      (regr_view[pair]),
        .i_rd_coef   (i_win_rd_coef[pair]),
        .i_slot      (i_win_slot[pair]),
        .i_err_par   (i_win_err_par[pair]),
        .i_regr_block(i_win_regr_block[pair]),
        .i_upd_en    (i_win_upd_en[pair]),
        .i_shadow    (i_win_shadow[pair]),
        .i_force     (i_win_force[pair]),
        .i_force_coef(i_win_force_data[pair]),
        .i_canc_err  (canc_err_nxt[pair]),
        .i_mu_active (mu_window),
        .i_mu_shadow (i_step_cfg[CLASS_WINDOW].mu_train),
        .i_gate_shift(i_gate_shift),
        .i_gate      (gate_r[pair]),
        .i_lfsr_state(dither_r[pair]),
        .i_leak      (leak_r[CLASS_WINDOW]),
        .i_acc_wr    (win_wr[pair]),
        .i_acc_wdata (win_wdata[pair]),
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
      .i_adapt_ok   (adapt_ok & ~i_retrain),
      .i_clip_active(i_clip_active),
      .i_err        (i_fext_err),
      .i_err_valid  (i_fext_err_valid),
      .i_regr       (i_fext_regr),
      .i_mu_train   (i_step_cfg[CLASS_FEXT].mu_train),
      .i_mu_track   (i_step_cfg[CLASS_FEXT].mu_track),
      .i_dwell      (i_fext_dwell),
      .i_rd_coef    (i_fext_rd_coef),
      .i_lfsr_state (dither_r),
      .i_leak       (leak_r[CLASS_FEXT]),
      .i_acc_wr     (fext_wr),
      .i_acc_wdata  (fext_wdata),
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

  a_no_access_in_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_wr |-> !(|{echo_acc_wr, next_acc_wr, ffe_acc_wr, dfe_acc_wr, win_acc_wr,
                         fext_acc_wr}));

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |{o_echo_wr_en, o_next_wr_en, o_ffe_wr_en, o_dfe_wr_en, o_win_wr_en, o_fext_wr_en} |->
      i_en && i_run);

  // leak flags against the rule, with a count of enabled cycles that never wraps
  longint                   enabled_cycles;
  logic   [NUM_CLASSES-1:0] leak_expect_nxt;
  logic   [NUM_CLASSES-1:0] leak_expect_r;

  function automatic logic leak_rule(input int field, input longint cycle);
    int spread;
    if (field == 0) return 1'b0;
    spread = (field > LMS_LEAK_SHIFT) ? field - LMS_LEAK_SHIFT : 0;
    return (cycle >>> PHASE_W) % (64'sd1 <<< spread) == 0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) enabled_cycles <= 0;
    else if (i_en) enabled_cycles <= enabled_cycles + 1;
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      leak_expect_nxt[cls] = leak_rule(int'(i_step_cfg[cls].leak), enabled_cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) leak_expect_r <= '0;
    else if (i_en) leak_expect_r <= leak_expect_nxt;
  end

  a_leak_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_r == leak_expect_r);

  a_ffe_pre_hold_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ffe_pre_hold_r |-> int'(tent_phase_r) < FFE_PRE_PHASES)
  else $error("FFE precursor hold outside the precursor slots");

  a_ffe_pre_hold_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ffe_pre_hold_r |-> ffe_block0_upd == '0)
  else $error("held FFE precursor tap updated");

  logic ffe_short_wr;

  always_comb begin
    ffe_short_wr = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) ffe_short_wr |= |o_ffe_wr_en[pair][1];
  end

  // canceller gate
  a_gate_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && !gate_state |=> gate_r == '0)
  else $error("canceller gate outside the equalizer and DFE-export states");

  a_ffe_short_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ffe_short_wr |-> int'(o_tent_wr_phase) <= FFE_LAST_PHASE);
endmodule
