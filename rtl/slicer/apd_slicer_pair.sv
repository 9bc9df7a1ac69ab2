// =============================================================================
// apd_slicer_pair.sv : slicer path of one pair, DFE to final slicer
// =============================================================================

module apd_slicer_pair (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic [apd_pkg::PHASE_W-1:0] i_phi,
    input logic i_on,
    input logic i_pam16,
    input apd_pkg::eq_t [1:0] i_y,
    input logic [apd_pkg::DESKEW_W-1:0] i_deskew,
    input logic [7:0] i_soft_scale,
    input logic i_ref_enable,
    input logic i_master,
    input apd_pkg::train_state_e i_ref_state,
    input logic [3:0] i_ref_window,
    input logic [7:0] i_lock_level,
    input logic [7:0] i_loss_level,
    input logic i_clip,
    output logic [1:0] o_train_dec,
    output logic o_ref_lock,
    output logic o_ref_loss,
    output apd_pkg::soft_t [1:0] o_soft,
    output apd_pkg::hard_t [1:0] o_hard,
    output logic [1:0] o_on,
    output apd_pkg::errq_t [1:0] o_tent_err,
    output logic [1:0] o_tent_err_valid,
    output apd_pkg::errq_t [1:0] o_canc_err,
    output logic [1:0] o_canc_err_valid,
    output logic [1:0][apd_pkg::FEXT_DEC_W-1:0] o_fext_dec,
    output logic o_fext_pam16,
    output logic [apd_pkg::DESKEW_W-1:0] o_deskew,
    output logic [apd_pkg::DESKEW_W-1:0] o_deskew_nxt,
    input logic [1:0][apd_pkg::FEXT_COEF_W+apd_pkg::FEXT_DEC_W+1:0] i_fext,
    output apd_pkg::errq_t [1:0] o_fext_err,
    output logic [1:0] o_fext_err_valid,
    output apd_pkg::regq_t [1:0] o_dfe_regr,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_rd_phase,
    input logic [apd_pkg::PHASE_W-1:0] i_lms_wr_phase,
    output apd_pkg::lms_coef_t [1:0] o_lms_rd_coef,
    input logic [1:0] i_lms_wr_en,
    input apd_pkg::lms_coef_t [1:0] i_lms_wr_coef,
    output logic [apd_pkg::DFE_TAPS-1:0][apd_pkg::DFE_COEF_W-1:0] o_dfe_taps
);

  import apd_pkg::*;

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int DESKEW_SYMBOLS = LANES * DESKEW_MAX;
  localparam int LINE_CYCLES = DESKEW_SYMBOLS / LANES;
  localparam int SEQ_SYMBOLS = LANES * (LINE_CYCLES + 1);
  localparam int DFE_HIST_CYCLES = DFE_TAPS / LANES - 2;
  localparam int FEXT_STAGES = 3;

  // the final register holds what the deskew stage formed this many cycles ago
  localparam int FINAL_DIST = FEXT_STAGES + 1;

  localparam int PAM2_UNIT = PAM2_LEVEL << EQ_FRAC;
  localparam int PAM16_HALF = 1 << EQ_FRAC;
  localparam int LEVEL_SHIFT = EQ_FRAC + 1;
  localparam int ERR_SHIFT = 2;
  localparam int SOFT_SHIFT = 12;
  localparam int SCALE_W = 8;
  localparam int PROD_W = EQ_W + SCALE_W + 1;
  localparam int SOFT_FULL_W = PROD_W - SOFT_SHIFT;
  localparam int FEXT_W = FEXT_COEF_W + FEXT_DEC_W + 2;
  localparam int FEXT_DIFF_W = FEXT_W + 1;

  localparam logic signed [SOFT_FULL_W-1:0] SOFT_MAX = (1 <<< (SOFT_W - 1)) - 1;
  localparam logic signed [SOFT_FULL_W-1:0] SOFT_MIN = -(1 <<< (SOFT_W - 1));
  localparam logic signed [FEXT_DIFF_W-1:0] EQ_HIGH = (1 <<< (EQ_W - 1)) - 1;
  localparam logic signed [FEXT_DIFF_W-1:0] EQ_LOW = -(1 <<< (EQ_W - 1));

  typedef logic [DESKEW_W-1:0] deskew_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SOFT_FULL_W-1:0] soft_full_t;
  typedef logic signed [FEXT_DIFF_W-1:0] fext_diff_t;

  // error of a symbol: PAM2 against +-8 units, PAM16 against its odd level
  function automatic logic signed [31:0] slicer_error(input eq_t value, input logic dec,
                                                      input logic pam16);
    if (pam16) begin
      return 32'(value[LEVEL_SHIFT-1:0]) - PAM16_HALF;
    end
    return 32'(value) - (dec ? PAM2_UNIT : -PAM2_UNIT);
  endfunction

  // ===========================================================================
  // Tentative slicer and DFE
  // ===========================================================================
  eq_t [1:0] tent_u;
  logic [1:0] tent_on;
  logic [1:0] tent_pam16;
  logic [1:0] tent_dec;
  logic [1:0] train_dec;
  logic next_force;
  logic next_ref;
  logic [DFE_HIST_CYCLES-1:0][1:0] dec_hist;

  apd_dfe_slicer u_dfe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (i_en),
      .i_phi         (i_phi),
      .i_on          (i_on),
      .i_pam16       (i_pam16),
      .i_y           (i_y),
      .i_dec_hist    (dec_hist),
      .i_train_dec   (train_dec),
      .i_next_force  (next_force),
      .i_next_ref    (next_ref),
      .o_u           (tent_u),
      .o_on          (tent_on),
      .o_pam16       (tent_pam16),
      .o_regr        (o_dfe_regr),
      .i_lms_rd_phase(i_lms_rd_phase),
      .i_lms_wr_phase(i_lms_wr_phase),
      .o_lms_rd_coef (o_lms_rd_coef),
      .i_lms_wr_en   (i_lms_wr_en),
      .i_lms_wr_coef (i_lms_wr_coef),
      .o_taps        (o_dfe_taps)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tent_dec[lane] = ~tent_u[lane][EQ_W-1];
      o_tent_err[lane] =
          errq_code(slicer_error(tent_u[lane], train_dec[lane], tent_pam16[lane]), ERR_SHIFT);
      o_tent_err_valid[lane] = tent_on[lane];
    end
  end

  assign o_train_dec = train_dec;

  // ===========================================================================
  // Training reference
  // ===========================================================================
  apd_train_ref u_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_enable    (i_ref_enable),
      .i_master    (i_master),
      .i_on        (i_on),
      .i_pam16     (i_pam16),
      .i_state     (i_ref_state),
      .i_window    (i_ref_window),
      .i_lock_level(i_lock_level),
      .i_loss_level(i_loss_level),
      .i_clip      (i_clip),
      .i_dec       (tent_dec),
      .o_train_dec (train_dec),
      .o_next_force(next_force),
      .o_next_ref  (next_ref),
      .o_lock      (o_ref_lock),
      .o_loss      (o_ref_loss)
  );

  // unfolded level 2 (u >>> 9) + 1 for the FEXT decision lines
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_fext_dec[lane] = {tent_u[lane][EQ_W-1:LEVEL_SHIFT], 1'b1};
    end
  end

  assign o_fext_pam16 = tent_pam16[1];

  // ===========================================================================
  // Deskew line
  // ===========================================================================
  // line_*_r[j] holds the tentative register of j + 1 cycles ago, and the
  // training decisions in it are the DFE decision history. The samples are
  // not reset. The flush leaves u = 0 and an unlocked reference in the line,
  // so every decision before the first symbol after the flush reads +1.
  eq_t  [LINE_CYCLES-1:0][1:0] line_u_r;
  logic [LINE_CYCLES-1:0][1:0] line_train_r;
  logic [LINE_CYCLES-1:0][1:0] line_on_r;
  logic [LINE_CYCLES-1:0][1:0] line_pam16_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      line_u_r     <= {line_u_r[LINE_CYCLES-2:0], tent_u};
      line_train_r <= {line_train_r[LINE_CYCLES-2:0], train_dec};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_on_r    <= '0;
      line_pam16_r <= '0;
    end else if (i_en) begin
      line_on_r    <= {line_on_r[LINE_CYCLES-2:0], tent_on};
      line_pam16_r <= {line_pam16_r[LINE_CYCLES-2:0], tent_pam16};
    end
  end

  always_comb begin
    for (int j = 0; j < DFE_HIST_CYCLES; j++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        dec_hist[j][lane] = line_train_r[j][lane];
      end
    end
  end

  // deskew value, taken at a frame boundary
  deskew_t deskew_r;
  deskew_t deskew_prev_r;
  deskew_t deskew_limited;
  logic    deskew_load;

  assign deskew_limited = (i_deskew > deskew_t'(DESKEW_SYMBOLS)) ? deskew_t'(DESKEW_SYMBOLS) :
      i_deskew;

  assign deskew_load = i_en && i_phi == PHASE_W'(FRAME_CYCLES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deskew_r      <= '0;
      deskew_prev_r <= '0;
    end else if (deskew_load) begin
      deskew_r      <= deskew_limited;
      deskew_prev_r <= deskew_r;
    end
  end

  // symbols newest first; a delay of d symbols reads seq[d] on lane 1 and
  // seq[d + 1] on lane 0
  eq_t [SEQ_SYMBOLS-1:0] seq_u;
  logic [SEQ_SYMBOLS-1:0] seq_train;
  logic [SEQ_SYMBOLS-1:0] seq_on;
  logic [SEQ_SYMBOLS-1:0] seq_pam16;
  eq_t [1:0] dsk_u;
  logic [1:0] dsk_train;
  logic [1:0] dsk_on;
  logic [1:0] dsk_pam16;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      seq_u[1-lane]     = tent_u[lane];
      seq_train[1-lane] = train_dec[lane];
      seq_on[1-lane]    = tent_on[lane];
      seq_pam16[1-lane] = tent_pam16[lane];
      for (int j = 0; j < LINE_CYCLES; j++) begin
        seq_u[2*j+3-lane]     = line_u_r[j][lane];
        seq_train[2*j+3-lane] = line_train_r[j][lane];
        seq_on[2*j+3-lane]    = line_on_r[j][lane];
        seq_pam16[2*j+3-lane] = line_pam16_r[j][lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dsk_u[lane]     = seq_u[deskew_r+DESKEW_W'(1-lane)];
      dsk_train[lane] = seq_train[deskew_r+DESKEW_W'(1-lane)];
      dsk_on[lane]    = seq_on[deskew_r+DESKEW_W'(1-lane)];
      dsk_pam16[lane] = seq_pam16[deskew_r+DESKEW_W'(1-lane)];
    end
  end

  assign o_deskew = deskew_r;

  // value of deskew_r in the next cycle, for the FEXT look-ahead window
  assign o_deskew_nxt = !i_rst_n ? '0 : deskew_load ? deskew_limited : deskew_r;

  // ===========================================================================
  // FEXT stages
  // ===========================================================================
  // Look-ahead, product and subtraction. The bank forms its products from the
  // look-ahead cycle and hands F over in the product register cycle, where it
  // is subtracted. The tentative decision is carried beside u for the hard
  // output, and the training decision for the final error.
  eq_t [FEXT_STAGES-1:0][1:0] fext_u_r;
  logic [FEXT_STAGES-1:0][1:0] fext_dec_r;
  logic [FEXT_STAGES-1:0][1:0] fext_train_r;
  logic [FEXT_STAGES-1:0][1:0] fext_on_r;
  logic [FEXT_STAGES-1:0][1:0] fext_pam16_r;
  logic [1:0] dsk_dec;
  fext_diff_t [1:0] fext_diff;
  eq_t [1:0] fext_sub;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dsk_dec[lane] = ~dsk_u[lane][EQ_W-1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fext_diff[lane] = fext_diff_t'($signed(fext_u_r[1][lane])) -
          fext_diff_t'($signed(i_fext[lane]));
      if (fext_diff[lane] > EQ_HIGH) fext_sub[lane] = EQ_HIGH[EQ_W-1:0];
      else if (fext_diff[lane] < EQ_LOW) fext_sub[lane] = EQ_LOW[EQ_W-1:0];
      else fext_sub[lane] = fext_diff[lane][EQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      fext_u_r     <= {fext_sub, fext_u_r[0], dsk_u};
      fext_dec_r   <= {fext_dec_r[FEXT_STAGES-2:0], dsk_dec};
      fext_train_r <= {fext_train_r[FEXT_STAGES-2:0], dsk_train};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fext_on_r    <= '0;
      fext_pam16_r <= '0;
    end else if (i_en) begin
      fext_on_r    <= {fext_on_r[FEXT_STAGES-2:0], dsk_on};
      fext_pam16_r <= {fext_pam16_r[FEXT_STAGES-2:0], dsk_pam16};
    end
  end

  // ===========================================================================
  // Final slicer
  // ===========================================================================
  eq_t [1:0] fin_u;
  logic [1:0] fin_dec;
  logic [1:0] fin_train;
  logic [1:0] fin_pam16;
  eq_t [1:0] fold_v;
  prod_t [1:0] soft_prod;
  soft_full_t [1:0] soft_full;
  errq_t [1:0] canc_err;

  assign fin_u     = fext_u_r[FEXT_STAGES-1];
  assign fin_dec   = fext_dec_r[FEXT_STAGES-1];
  assign fin_train = fext_train_r[FEXT_STAGES-1];
  assign fin_pam16 = fext_pam16_r[FEXT_STAGES-1];
  assign o_on      = fext_on_r[FEXT_STAGES-1];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      // modulo-32 fold
      fold_v[lane] = fin_pam16[lane] ? EQ_W'(signed'(fin_u[lane][FOLD_W-1:0])) : fin_u[lane];

      if (fin_pam16[lane]) begin
        o_hard[lane] = {~fold_v[lane][FOLD_W-1], fold_v[lane][FOLD_W-2:LEVEL_SHIFT]};
      end else begin
        o_hard[lane] = hard_t'(fin_dec[lane]);
      end

      soft_prod[lane] = prod_t'(fold_v[lane]) * prod_t'({1'b0, i_soft_scale})
          + prod_t'(1 << (SOFT_SHIFT - 1));
      soft_full[lane] = SOFT_FULL_W'(soft_prod[lane] >>> SOFT_SHIFT);
      if (soft_full[lane] > SOFT_MAX) begin
        o_soft[lane] = SOFT_MAX[SOFT_W-1:0];
      end else if (soft_full[lane] < SOFT_MIN) begin
        o_soft[lane] = SOFT_MIN[SOFT_W-1:0];
      end else begin
        o_soft[lane] = soft_full[lane][SOFT_W-1:0];
      end

      canc_err[lane] =
          errq_code(slicer_error(fold_v[lane], fin_train[lane], fin_pam16[lane]), ERR_SHIFT);
    end
  end

  // ===========================================================================
  // Canceller error and complement delay
  // ===========================================================================
  // canc_err_r[0] is the final register, the others its history. A delay of
  // 16 - d symbols brings every pair to the same canceller error timing.
  localparam int INDEX_W = $clog2(2 * FRAME_SYMBOLS);

  typedef logic [INDEX_W-1:0] index_t;

  errq_t [LINE_CYCLES:0][1:0] canc_err_r;
  logic [LINE_CYCLES:0][1:0] canc_vld_r;
  errq_t [SEQ_SYMBOLS-1:0] cseq_err;
  logic [SEQ_SYMBOLS-1:0] cseq_vld;
  deskew_t canc_old_r;
  deskew_t canc_new_r;
  logic canc_frame_load;
  logic [PHASE_W-1:0] canc_phase;
  index_t [1:0] canc_symbol;
  logic [1:0] canc_take_old;
  logic [1:0] canc_take_new;
  deskew_t [1:0] complement;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      canc_err_r <= {canc_err_r[LINE_CYCLES-1:0], canc_err};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      canc_vld_r <= '0;
    end else if (i_en) begin
      canc_vld_r <= {canc_vld_r[LINE_CYCLES-1:0], o_on};
    end
  end

  // A canceller frame starts FINAL_DIST cycles after a deskew frame and reads
  // symbols of that frame and of the one before. The two deskew values are
  // held for the whole canceller frame because the next boundary can change
  // deskew_r in its middle.
  assign canc_frame_load = i_en && i_phi == PHASE_W'(FINAL_DIST - 1);
  assign canc_phase = i_phi - PHASE_W'(FINAL_DIST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      canc_old_r <= '0;
      canc_new_r <= '0;
    end else if (canc_frame_load) begin
      canc_old_r <= deskew_prev_r;
      canc_new_r <= deskew_r;
    end
  end

  // old deskew while the symbol passed before the change, new once it passed
  // after it, and no valid error for a symbol that a decrease skipped
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      canc_symbol[lane] = index_t'({canc_phase, 1'b0}) + index_t'(lane);
      canc_take_old[lane] = canc_symbol[lane] + index_t'(canc_old_r) < index_t'(FRAME_SYMBOLS);
      canc_take_new[lane] = canc_symbol[lane] + index_t'(canc_new_r) >= index_t'(FRAME_SYMBOLS);
      complement[lane] = deskew_t'(DESKEW_SYMBOLS) -
          (canc_take_old[lane] ? canc_old_r : canc_new_r);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j <= LINE_CYCLES; j++) begin
        cseq_err[2*j+1-lane] = canc_err_r[j][lane];
        cseq_vld[2*j+1-lane] = canc_vld_r[j][lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_canc_err[lane] = cseq_err[complement[lane]+DESKEW_W'(1-lane)];
      o_canc_err_valid[lane] = cseq_vld[complement[lane]+DESKEW_W'(1-lane)] &&
          (canc_take_old[lane] || canc_take_new[lane]);
    end
  end

  // the FEXT lanes take the final register on aligned timing
  assign o_fext_err       = canc_err_r[0];
  assign o_fext_err_valid = canc_vld_r[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (FINAL_DIST >= FRAME_CYCLES) begin : g_bad_dist
    $error("FINAL_DIST must stay below one frame");
  end

  a_deskew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deskew_r <= deskew_t'(DESKEW_SYMBOLS) && deskew_prev_r <= deskew_t'(DESKEW_SYMBOLS));

  a_canc_deskew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      canc_old_r <= deskew_t'(DESKEW_SYMBOLS) && canc_new_r <= deskew_t'(DESKEW_SYMBOLS));

  // only a decrease drops errors, one per skipped symbol
  a_canc_drop_on_decrease :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !canc_take_old[0] && !canc_take_new[0] |-> canc_new_r < canc_old_r);

  a_deskew_frame_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deskew_load |=> $stable(deskew_r));

  a_deskew_next :
  assert property (@(posedge i_clk) 1'b1 |=> deskew_r == $past(o_deskew_nxt));

  a_tent_lanes_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tent_on[0] == tent_on[1] && tent_pam16[0] == tent_pam16[1]);

  if (FEXT_STAGES != 3) begin : g_bad_stages
    $error("the FEXT subtraction sits in the third FEXT stage");
  end

  a_train_is_decision_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tent_pam16[0] |-> train_dec == tent_dec);

  a_final_pam16_is_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fin_pam16 & ~o_on) == '0);

`ifndef SYNTHESIS
  // Data-mode symbols of the last four enabled cycles, kept for the fold check
  // only while nothing but the fold can change them (no deskew, no FEXT term).
  logic [3:0][1:0][FOLD_W-1:0] fold_y_r;
  logic [3:0]                  fold_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_ok_r <= '0;
    end else if (i_en) begin
      fold_y_r  <= {fold_y_r[2:0], i_y[1][FOLD_W-1:0], i_y[0][FOLD_W-1:0]};
      fold_ok_r <= {fold_ok_r[2:0], i_on && i_pam16 && i_deskew == '0 && o_deskew == '0 &&
                    i_fext == '0};
    end
  end

  function automatic hard_t fold_hard(input logic signed [FOLD_W-1:0] folded);
    return hard_t'(folded >>> 9) + hard_t'(8);
  endfunction

  function automatic soft_t fold_soft(input logic signed [FOLD_W-1:0] folded, input logic [7:0] scale);
    logic signed [31:0] scaled;
    scaled = (32'(folded) * $signed({24'd0, scale}) + 32'sd2048) >>> 12;
    if (scaled > 32'sd127) return soft_t'(8'sd127);
    if (scaled < -32'sd128) return soft_t'(-8'sd128);
    return soft_t'(scaled);
  endfunction

  a_fold_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &fold_ok_r |-> o_hard[0] == fold_hard(fold_y_r[3][0]) && o_hard[1] == fold_hard(fold_y_r[3][1]));

  // The soft symbol takes SOFT_SCALE as held in the cycle that loads the
  // output register, so a write needs no settling time here.
  a_fold_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &fold_ok_r |-> o_soft[0] == fold_soft(fold_y_r[3][0], i_soft_scale) &&
                     o_soft[1] == fold_soft(fold_y_r[3][1], i_soft_scale));
`endif

endmodule
