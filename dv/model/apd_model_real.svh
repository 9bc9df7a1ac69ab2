// =============================================================================
// apd_model_real.svh : double-precision model of the same architecture
// =============================================================================

class apd_real_model extends apd_model_ctrl;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int CANC_PATHS = 1 + OTHER_PAIRS;

  int num_echo_taps;
  int num_next_taps;
  int path_taps   [CANC_PATHS];
  int path_source [NUM_PAIRS][CANC_PATHS];

  // ===========================================================================
  // Coefficients in stored units, no quantization
  // ===========================================================================
  real canc_coef [NUM_PAIRS][CANC_PATHS][ECHO_TAPS_FULL];
  real canc_sum  [NUM_PAIRS][CANC_PATHS][ECHO_TAPS_FULL / 2];
  real ffe_coef  [NUM_PAIRS][FFE_TAPS];
  real dfe_coef  [NUM_PAIRS][DFE_TAPS + 1];
  real dfe_held  [NUM_PAIRS][DFE_TAPS + 1];

  // ===========================================================================
  // Histories in the fixed-point model's units
  // ===========================================================================
  int  adc_code    [NUM_PAIRS][SYM_RING];
  real adc_hist    [NUM_PAIRS][SYM_RING];
  int  dac_hist    [NUM_PAIRS][SYM_RING];
  real dac_regr    [NUM_PAIRS][FRAME_RING];
  real residual    [NUM_PAIRS][SYM_RING];
  real gained      [NUM_PAIRS][SYM_RING];
  real gained_regr [NUM_PAIRS][FRAME_RING];
  real ffe_acc     [NUM_PAIRS][SYM_RING];
  real ffe_out     [NUM_PAIRS][SYM_RING];
  real tent_u      [NUM_PAIRS][SYM_RING];
  int  tent_d      [NUM_PAIRS][SYM_RING];
  real tent_level  [NUM_PAIRS][SYM_RING];
  real tent_err    [NUM_PAIRS][SYM_RING];
  bit  tent_data   [NUM_PAIRS][SYM_RING];
  bit  tent_valid  [NUM_PAIRS][SYM_RING];
  real desk_u      [NUM_PAIRS][SYM_RING];
  int  desk_d      [NUM_PAIRS][SYM_RING];
  bit  desk_data   [NUM_PAIRS][SYM_RING];
  bit  desk_valid  [NUM_PAIRS][SYM_RING];
  real final_err   [NUM_PAIRS][SYM_RING];
  bit  final_valid [NUM_PAIRS][SYM_RING];
  int  desk_t      [NUM_PAIRS][SYM_RING];

  // training decision and reference flags of each tentative symbol
  int  tent_t      [NUM_PAIRS][SYM_RING];
  int  tent_state  [NUM_PAIRS][SYM_RING];
  bit  tent_train  [NUM_PAIRS][SYM_RING];
  bit  tent_clip   [NUM_PAIRS][SYM_RING];
  bit  tent_miss   [NUM_PAIRS][SYM_RING];

  // MSE blocks of the link monitor, unquantized
  int unsigned mon_ctrl_word;
  real         mse_sum   [NUM_PAIRS];
  int          mse_count [NUM_PAIRS];
  int          mse_w_prev;
  int unsigned mse_level [NUM_PAIRS];
  bit          mse_load  [NUM_PAIRS];
  real replica_acc [NUM_PAIRS][LANES][CYC_RING];
  real replica     [NUM_PAIRS][LANES][CYC_RING];
  real offset      [NUM_PAIRS];
  real gain        [NUM_PAIRS];
  real agc_sum     [NUM_PAIRS];
  bit  agc_full    [NUM_PAIRS];

  // canceller error port and back-filter taps per enabled cycle
  real back_err    [NUM_PAIRS][SYM_RING];
  bit  back_valid  [NUM_PAIRS][SYM_RING];
  real back_coef   [NUM_PAIRS][CYC_RING][BACK_TAPS];

  real          pair_err [NUM_PAIRS][LANES];
  apd_model_timing tim_regs;
  apd_real_timing  tim;
  bit           valid_out;
  apd_err_meter meter    [NUM_PAIRS];

  // ===========================================================================
  // Window engines, placed by register and command only
  // ===========================================================================
  int          win_lag     [NUM_PAIRS][WIN_ENGINES];
  int          win_shadow  [NUM_PAIRS];
  int          win_settle  [NUM_PAIRS][WIN_ENGINES];
  int          win_fill    [NUM_PAIRS][WIN_ENGINES];
  real         win_coef    [NUM_PAIRS][WIN_ENGINES][WIN_TAPS];
  real         win_sum     [NUM_PAIRS][WIN_ENGINES][WIN_SUB_TAPS];
  real         win_acc     [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];
  real         win_out     [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];
  int          win_dac     [NUM_PAIRS][WIN_HIST];
  real         win_chain   [NUM_PAIRS][WIN_CHAIN];
  real         win_err     [NUM_PAIRS][LANES];
  bit          win_err_ok  [NUM_PAIRS][LANES];
  bit          manual_pending [NUM_PAIRS][WIN_ENGINES];
  int          manual_lag  [NUM_PAIRS][WIN_ENGINES];
  int unsigned win_cmd;

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  real fext_coef [NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];
  int  fext_line [NUM_PAIRS][SYM_RING];
  real fext_term [NUM_PAIRS][SYM_RING];

  // ===========================================================================
  // Coefficient writes in flight, one list per read cycle modulo 4
  // ===========================================================================
  int  write_count [4];
  int  write_class [4][MAX_LMS_WRITES];
  int  write_pair  [4][MAX_LMS_WRITES];
  int  write_path  [4][MAX_LMS_WRITES];
  int  write_tap   [4][MAX_LMS_WRITES];
  real write_value [4][MAX_LMS_WRITES];

  function new(int echo_taps = ECHO_TAPS_FULL, int next_taps = NEXT_TAPS_FULL);
    super.new();
    num_echo_taps  = echo_taps;
    num_next_taps  = next_taps;
    path_taps[0]   = echo_taps;
    for (int j = 0; j < OTHER_PAIRS; j++) path_taps[1 + j] = next_taps;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      path_source[p][0] = p;
      for (int j = 0; j < OTHER_PAIRS; j++)
        path_source[p][1 + j] = (j < p) ? j : j + 1;
      meter[p] = new();
    end
    tim_regs      = new(this);
    tim           = new(this, tim_regs);
    mon_ctrl_word = MON_CTRL_RESET;
    hard_reset();
  endfunction

  // ===========================================================================
  // Datapath clear at reset and flush
  // ===========================================================================
  function void clear_datapath();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int path = 0; path < CANC_PATHS; path++) begin
        foreach (canc_coef[p][path][t]) canc_coef[p][path][t] = 0.0;
        foreach (canc_sum[p][path][i]) canc_sum[p][path][i] = 0.0;
      end
      foreach (ffe_coef[p][k]) ffe_coef[p][k] = (k == FFE_MAIN_TAP) ? real'(FFE_MAIN_STORED) : 0.0;
      for (int t = 0; t < CYC_RING; t++)
        foreach (back_coef[p][t][i]) back_coef[p][t][i] = 0.0;
      foreach (dfe_coef[p][k]) begin
        dfe_coef[p][k] = 0.0;
        dfe_held[p][k] = 0.0;
      end
      for (int n = 0; n < SYM_RING; n++) begin
        back_err[p][n]    = 0.0;
        back_valid[p][n]  = 0;
        adc_code[p][n]    = 0;
        adc_hist[p][n]    = 0.0;
        dac_hist[p][n]    = 0;
        residual[p][n]    = 0.0;
        gained[p][n]      = 0.0;
        ffe_acc[p][n]     = 0.0;
        ffe_out[p][n]     = 0.0;
        tent_u[p][n]      = 0.0;
        tent_d[p][n]      = 1;
        tent_err[p][n]    = -PAM2_TARGET;
        tent_data[p][n]   = 0;
        tent_valid[p][n]  = 0;
        tent_t[p][n]      = 1;
        tent_state[p][n]  = SILENT_STATE;
        tent_train[p][n]  = 0;
        tent_clip[p][n]   = 0;
        tent_miss[p][n]   = 0;
        desk_u[p][n]      = 0.0;
        desk_d[p][n]      = 1;
        desk_t[p][n]      = 1;
        desk_data[p][n]   = 0;
        desk_valid[p][n]  = 0;
        final_err[p][n]   = -PAM2_TARGET;
        final_valid[p][n] = 0;
      end
      for (int f = 0; f < FRAME_RING; f++) begin
        dac_regr[p][f]    = 0.0;
        gained_regr[p][f] = 0.0;
      end
      for (int l = 0; l < LANES; l++)
        for (int t = 0; t < CYC_RING; t++) begin
          replica_acc[p][l][t] = 0.0;
          replica[p][l][t]     = 0.0;
        end
      offset[p] = 0.0;
      gain[p]     = gain_init;
      agc_sum[p]  = 0.0;
      agc_full[p] = 0;
      for (int l = 0; l < LANES; l++) pair_err[p][l] = -PAM2_TARGET / real'(PAM16_STEP);
      meter[p].clear();
      mse_sum[p]   = 0.0;
      mse_count[p] = 0;
      mse_level[p] = 0;
      mse_load[p]  = 0;
    end
    mse_w_prev = -1;
    valid_out = 0;
    for (int s = 0; s < 4; s++) write_count[s] = 0;
    tim.clear();
    clear_windows();
    foreach (fext_coef[p, j, k]) fext_coef[p][j][k] = 0.0;
    foreach (fext_line[p, n]) begin
      fext_line[p][n] = 0;
      fext_term[p][n] = 0.0;
    end
  endfunction

  function void clear_windows();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      win_shadow[p] = WIN_SHADOW_RESET;
      for (int w = 0; w < WIN_ENGINES; w++) begin
        win_lag[p][w]        = int'(WIN_LAG_RESET[w]);
        win_settle[p][w]     = 0;
        win_fill[p][w]       = WIN_FILL_CLEAR;
        manual_pending[p][w] = 0;
        manual_lag[p][w]     = 0;
        foreach (win_coef[p][w][k]) win_coef[p][w][k] = 0.0;
        foreach (win_sum[p][w][i]) win_sum[p][w][i] = 0.0;
        for (int l = 0; l < LANES; l++)
          for (int t = 0; t < CYC_RING; t++) begin
            win_acc[p][w][l][t] = 0.0;
            win_out[p][w][l][t] = 0.0;
          end
      end
      foreach (win_dac[p][n]) win_dac[p][n] = 0;
      foreach (win_chain[p][f]) win_chain[p][f] = 0.0;
      for (int l = 0; l < LANES; l++) begin
        win_err[p][l]    = 0.0;
        win_err_ok[p][l] = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Timing registers, held in a bit-exact copy
  // ===========================================================================
  virtual function int unsigned read_datapath_reg(input int unsigned addr);
    if (apd_model_timing::reg_readable(addr)) return tim_regs.read_reg(addr);
    return 0;
  endfunction

  virtual function bit datapath_reg_readable(input int unsigned addr);
    return apd_model_timing::reg_readable(addr);
  endfunction

  virtual function bit tim_enable_held();
    return tim_regs.enable_bit();
  endfunction

  function real replica_sum(input int p, input int m);
    return replica[p][m & 1][((m >>> 1) - L_AFE_CYCLES) & CYC_MASK];
  endfunction

  bit terms_counted;
  bit terms_small;

  function real detector_terms();
    real sum;
    real error;
    int  n;
    sum           = 0.0;
    terms_counted = 0;
    terms_small   = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!tim_regs.pair_on(p) || clip_open(p)) continue;
      for (int l = 0; l < LANES; l++) begin
        n = 2 * (cycle - 8) + l;
        if (!tent_valid[p][n & SYM_MASK] || !tent_valid[p][(n - 1) & SYM_MASK]) continue;
        error = tent_err[p][n & SYM_MASK] / real'(1 << SLICER_ERR_SHIFT);
        sum += error * decision(p, n - 1)
             - tent_err[p][(n - 1) & SYM_MASK] / real'(1 << SLICER_ERR_SHIFT) * decision(p, n);
        terms_counted = 1;
        if (error > -64.0 && error < 64.0) terms_small = 1;
      end
    end
    return sum;
  endfunction

  function real decision(input int p, input int n);
    return tent_data[p][n & SYM_MASK] ? tent_level[p][n & SYM_MASK] :
                                        8.0 * real'(tent_t[p][n & SYM_MASK]);
  endfunction

  virtual function void on_soft_reset_set();
    clear_datapath();
  endfunction

  virtual function void on_reset_release();
    clear_datapath();
  endfunction

  // ===========================================================================
  // Coefficient peek and poke, stored units
  // ===========================================================================
  // DFE tap k in the 2^-11 LSB of the DFE_TAP registers, unrounded
  function real dfe_tap(int pair, int k);
    return dfe_coef[pair][k] / real'(1 << COEF_XFRAC);
  endfunction

  function real get_coef(int cls, int pair, int path, int tap);
    case (cls)
      ECHO_CLASS:   return canc_coef[pair][0][tap];
      NEXT_CLASS:   return canc_coef[pair][1 + path][tap];
      FFE_CLASS:    return ffe_coef[pair][tap];
      WINDOW_CLASS: return win_coef[pair][tap / WIN_TAP_STRIDE][tap % WIN_TAP_STRIDE];
      FEXT_CLASS:   return fext_coef[pair][path][tap];
      default:      return dfe_coef[pair][tap];
    endcase
  endfunction

  function void set_coef(int cls, int pair, int path, int tap, real value);
    case (cls)
      ECHO_CLASS:   canc_coef[pair][0][tap] = value;
      NEXT_CLASS:   canc_coef[pair][1 + path][tap] = value;
      FFE_CLASS:    ffe_coef[pair][tap] = value;
      WINDOW_CLASS: win_coef[pair][tap / WIN_TAP_STRIDE][tap % WIN_TAP_STRIDE] = value;
      FEXT_CLASS:   fext_coef[pair][path][tap] = value;
      default:      dfe_coef[pair][tap] = value;
    endcase
  endfunction

  function int stored_width(input int cls, input int tap);
    case (cls)
      ECHO_CLASS:   return echo_coef_w(tap / BLOCK_TAPS) + COEF_XFRAC;
      NEXT_CLASS:   return next_coef_w(tap / BLOCK_TAPS) + COEF_XFRAC;
      FFE_CLASS:    return FFE_COEF_W + COEF_XFRAC;
      WINDOW_CLASS: return WIN_STORED_W;
      FEXT_CLASS:   return FEXT_STORED_W;
      default:      return DFE_COEF_W + COEF_XFRAC;
    endcase
  endfunction

  // stored range of the tap, the only limit the real-valued taps keep
  function real clamp_stored(input int cls, input int tap, input real value);
    real limit;
    limit = 2.0 ** (stored_width(cls, tap) - 1);
    if (value > limit - 1.0) return limit - 1.0;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // ===========================================================================
  // Window and monitor registers
  // ===========================================================================
  virtual function bit datapath_reg_writable(input int unsigned addr);
    return apd_model_window::reg_writable(addr) || apd_model_mon::reg_writable(addr) ||
           apd_model_timing::reg_writable(addr);
  endfunction

  virtual function int unsigned mse_held(input int pair);
    return mse_level[pair];
  endfunction

  // Only the lag registers and WIN_CMD act here, because the real-valued
  // model has no placer and no monitor apply.
  virtual function void write_datapath_reg(input int unsigned addr, input int unsigned data,
                                           input bit [3:0] strb);
    int          p;
    int          w;
    int unsigned value;
    if (apd_model_timing::reg_writable(addr)) begin
      tim_regs.write_reg(addr, data, strb);
      return;
    end
    if (addr == REG_ADDR_MON_CTRL) begin
      mon_ctrl_word = apd_model_ctrl::merge(mon_ctrl_word, data, strb, MON_CTRL_MASK);
      return;
    end
    if (addr == REG_ADDR_WIN_CMD) begin
      win_cmd = win_merge(win_cmd, data, strb, 'h8000_3377);
      return;
    end
    if (apd_model_window::pair_register(addr, p, w) != 0) return;
    value = win_merge(manual_pending[p][w] ? manual_lag[p][w] : win_lag[p][w], data, strb, 'h3FF);
    manual_pending[p][w] = 1;
    manual_lag[p][w]     = win_lag_clamp(int'(value));
  endfunction

  // ===========================================================================
  // Receive path
  // ===========================================================================
  function void stage_front(input int p);
    int  n;
    int  m;
    int  slot;
    real z;
    // residual through the select and interpolator, then gain
    for (int l = 0; l < LANES; l++) begin
      real sums [TIM_TAPS];
      n = 2 * (cycle - 1) + l;
      for (int i = 0; i < TIM_TAPS; i++)
        sums[i] = replica_sum(p, n + tim.select_origin(cycle) + TIM_TAP_FIRST + i);
      residual[p][n & SYM_MASK] = adc_hist[p][n & SYM_MASK] * (1 << RES_FRAC) -
                                  offset[p] - tim.interpolate(cycle, sums);
      n = 2 * (cycle - 2) + l;
      z = residual[p][n & SYM_MASK] * gain[p] / real'(1 << GAIN_SHIFT);
      gained[p][n & SYM_MASK] = z;
      if (l == 0 && (n & (FRAME_SYMBOLS - 1)) == FFE_PRE)
        gained_regr[p][(n >>> 4) & FRAME_MASK] = z / real'(1 << (FFE_REG_SHIFT - 1));
    end

    // FFE output for ADC cycle cycle - 6
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (cycle - 6) + l;
      ffe_out[p][n & SYM_MASK] = ffe_acc[p][n & SYM_MASK] / real'(1 << FFE_OUT_DROP);
      ffe_acc[p][n & SYM_MASK] = 0.0;
    end

    // FFE products with the taps held now
    for (int l = 0; l < LANES; l++) begin
      m = 2 * (cycle - 3) + l;
      z = gained[p][m & SYM_MASK];
      for (int k = 0; k < FFE_TAPS; k++)
        ffe_acc[p][(m - FFE_PRE + k) & SYM_MASK] +=
            ffe_coef[p][k] * z / real'(1 << (FFE_PROD_DROP + COEF_XFRAC));
    end
  endfunction

  // ===========================================================================
  // Training reference on the model's own decisions
  // ===========================================================================
  function void reference_update(input int p);
    int n;
    n = (2 * (cycle - 8)) & SYM_MASK;
    ref_update(p, tent_train[p][n], tent_state[p][n] != tent_state[p][(n - 1) & SYM_MASK],
               tent_clip[p][n], tent_miss[p][n], tent_miss[p][(n + 1) & SYM_MASK]);
  endfunction

  function bit reference_bit(input int p, input int n);
    bit [14:0] history;
    for (int i = 0; i < 15; i++) history[i] = tent_t[p][(n - 1 - i) & SYM_MASK] > 0;
    return ref_predict(history);
  endfunction

  function void stage_tentative(input int p);
    int  n;
    real y;
    real u;
    real feedback;
    int  d;
    int  t;
    real level;
    bit  train;
    bit  predicted;
    reference_update(p);
    train = ref_training();
    for (int l = 0; l < LANES; l++) begin
      n         = 2 * (cycle - 7) + l;
      y         = ffe_out[p][n & SYM_MASK];
      predicted = reference_bit(p, n);
      if (train_state == DATA_STATE) begin
        u     = y;
        d     = (u >= 0.0) ? 1 : -1;
        t     = d;
        level = 2.0 * $floor(u / (1 << FOLD_SHIFT)) + 1.0;
        tent_err[p][n & SYM_MASK] = u - PAM16_STEP * level;
        tent_level[p][n & SYM_MASK] = level;
      end else begin
        feedback = 0.0;
        for (int k = 1; k <= DFE_TAPS; k++)
          feedback += tent_t[p][(n - k) & SYM_MASK] * dfe_held[p][k];
        u = y - feedback;
        d = (u >= 0.0) ? 1 : -1;
        t = (ref_lock[p] && train) ? (predicted ? 1 : -1) : d;
        tent_err[p][n & SYM_MASK] = u - PAM2_TARGET * t;
      end
      tent_u[p][n & SYM_MASK]     = u;
      tent_d[p][n & SYM_MASK]     = d;
      tent_t[p][n & SYM_MASK]     = t;
      tent_state[p][n & SYM_MASK] = train_state;
      tent_train[p][n & SYM_MASK] = train;
      tent_clip[p][n & SYM_MASK]  = clip_open(p);
      tent_miss[p][n & SYM_MASK]  = (d > 0) != predicted;
      tent_data[p][n & SYM_MASK]  = (train_state == DATA_STATE);
      tent_valid[p][n & SYM_MASK] = slicer_on();

      // FEXT decision line, zero outside data mode and in the clip window
      if (train_state == DATA_STATE && !clip_open(p))
        fext_line[p][n & SYM_MASK] = 2 * $rtoi($floor(u / (1 << FOLD_SHIFT))) + 1;
      else fext_line[p][n & SYM_MASK] = 0;
    end
  endfunction

  function void stage_deskew(input int p);
    int m;
    int source;
    for (int l = 0; l < LANES; l++) begin
      m      = 2 * (cycle - 8) + l;
      source = (m - deskew_active[p]) & SYM_MASK;
      desk_u[p][m & SYM_MASK]     = tent_u[p][source];
      desk_d[p][m & SYM_MASK]     = tent_d[p][source];
      desk_t[p][m & SYM_MASK]     = tent_t[p][source];
      desk_data[p][m & SYM_MASK]  = tent_data[p][source];
      desk_valid[p][m & SYM_MASK] = tent_valid[p][source];
    end
  endfunction

  function void stage_final(input int p);
    int  m;
    real u;
    real v;
    real level;
    for (int l = 0; l < LANES; l++) begin
      m = (2 * (cycle - 11) + l) & SYM_MASK;
      u = desk_u[p][m] - fext_term[p][m];
      if (desk_data[p][m]) begin
        v = u - 8192.0 * $floor((u + 4096.0) / 8192.0);
        level = 2.0 * $floor(v / (1 << FOLD_SHIFT)) + 1.0;
        final_err[p][m] = v - PAM16_STEP * level;
      end else begin
        final_err[p][m] = u - PAM2_TARGET * desk_t[p][m];
      end
      final_valid[p][m] = desk_valid[p][m];
      pair_err[p][l]    = final_err[p][m] / real'(PAM16_STEP);
      if (desk_valid[p][m]) meter[p].add(pair_err[p][l], desk_data[p][m]);
      valid_out |= desk_valid[p][m];
    end
  endfunction

  // MSEp of the monitor's block rule, in its LSB of 2^-16 unit^2
  function void stage_mse(input int p);
    int  raw;
    int  w;
    int  m;
    real error;
    raw = int'(mon_ctrl_word & 'h1F);
    w   = (raw < MSE_W_MIN) ? MSE_W_MIN : (raw > MSE_W_MAX) ? MSE_W_MAX : raw;
    if (p == 0) begin
      if (raw != mse_w_prev)
        for (int q = 0; q < NUM_PAIRS; q++) begin
          mse_sum[q]   = 0.0;
          mse_count[q] = 0;
        end
      mse_w_prev = raw;
    end
    for (int l = 0; l < LANES; l++) begin
      m = (2 * (cycle - 11) + l) & SYM_MASK;
      if (!final_valid[p][m]) begin
        mse_sum[p]   = 0.0;
        mse_count[p] = 0;
        continue;
      end
      error         = final_err[p][m] / real'(1 << SLICER_ERR_SHIFT);
      mse_sum[p]   += error * error;
      mse_count[p] += 1;
      if (mse_count[p] == (1 << w)) begin
        error        = mse_sum[p] / real'(1 << (w - MSE_W_MIN));
        mse_level[p] = (error > real'(MSE_LEVEL_MASK)) ? MSE_LEVEL_MASK : int'($floor(error));
        mse_load[p]  = 1;
        mse_sum[p]   = 0.0;
        mse_count[p] = 0;
      end
    end
  endfunction

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  function int fext_entry(input int q, input int age);
    return fext_line[q][(2 * (cycle - 8) + 1 - age) & SYM_MASK];
  endfunction

  function int fext_skew(input int p, input int q);
    return (deskew_active[p] < deskew_active[q]) ? deskew_active[p] : deskew_active[q];
  endfunction

  function void stage_fext(input int p);
    int  m;
    int  q;
    int  skew;
    real total;
    for (int l = 0; l < LANES; l++) begin
      m     = 2 * (cycle - FEXT_PRODUCT_LAG) + l;
      total = 0.0;
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        q    = (j < p) ? j : j + 1;
        skew = fext_skew(p, q);
        for (int k = 0; k < FEXT_TAPS; k++)
          total += fext_coef[p][j][k] * fext_entry(q, 1 - l + k + skew);
      end
      fext_term[p][m & SYM_MASK] = total / real'(1 << (COEF_XFRAC + FEXT_DROP));
    end
  endfunction

  // The regressor is the decision at the scale of its 4-bit code, unclamped.
  function void fext_lms();
    int  phase;
    int  m;
    int  q;
    int  tap;
    real err;
    bit  enable;
    phase = (cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int par = 0; par < LANES; par++) begin
        m      = (2 * (cycle - ALIGN_ERR_LAT) + par) & SYM_MASK;
        err    = final_err[p][m] / real'(1 << SLICER_ERR_SHIFT);
        enable = final_valid[p][m] && !freeze && !clip_open(p) && class_enabled(FEXT_CLASS);
        tap    = 2 * phase + par;
        for (int j = 0; j < OTHER_PAIRS; j++) begin
          if (train_state != DATA_STATE) begin
            push_write(FEXT_CLASS, p, j, tap, 0.0);
            continue;
          end
          q = (j < p) ? j : j + 1;
          lane_update(FEXT_CLASS, p, j, tap, err,
                      real'(fext_entry(q, 7 - par + tap + fext_skew(p, q))) / 2.0,
                      mu_shift(FEXT_CLASS), enable);
        end
      end
  endfunction

  // ===========================================================================
  // Cancellers, same transposed structure in real arithmetic
  // ===========================================================================
  function void stage_canceller(input int p);
    int  t;
    int  slot;
    int  source;
    real x0;
    real x1;
    real pa;
    real pb;
    real pc;
    real scale;
    scale = 1.0 / real'(1 << (CANC_COEF_FRAC + COEF_XFRAC - RES_FRAC));
    t     = cycle - 3;
    for (int path = 0; path < CANC_PATHS; path++) begin
      source = path_source[p][path];
      x0     = dac_hist[source][(2 * t) & SYM_MASK] * scale;
      x1     = dac_hist[source][(2 * t + 1) & SYM_MASK] * scale;
      for (int i = 0; i < path_taps[path] / 2; i++) begin
        pa   = canc_coef[p][path][2 * i] * x0;
        pb   = canc_coef[p][path][2 * i + 1] * x1;
        pc   = canc_sum[p][path][i] * (x0 + x1);
        slot = (t + i) & CYC_MASK;
        replica_acc[p][0][slot]                  += pa;
        replica_acc[p][0][(slot + 1) & CYC_MASK] += pb;
        replica_acc[p][1][slot]                  += pc - pa - pb;
      end
    end
  endfunction

  // ===========================================================================
  // Window engines and the replica sum
  // ===========================================================================
  function bit win_active(input int p, input int w);
    return w != win_shadow[p];
  endfunction

  function void stage_windows(input int p);
    int  t;
    int  slot;
    real x0;
    real x1;
    real pa;
    real pb;
    real pc;
    real sum;
    real scale;
    scale = 1.0 / real'(1 << (CANC_COEF_FRAC + COEF_XFRAC - RES_FRAC));
    t     = cycle - 3;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      x0 = win_dac[p][(2 * t - win_lag[p][w]) & WIN_HIST_MASK] * scale;
      x1 = win_dac[p][(2 * t + 1 - win_lag[p][w]) & WIN_HIST_MASK] * scale;
      for (int i = 0; i < WIN_SUB_TAPS; i++) begin
        pa   = win_coef[p][w][2 * i] * x0;
        pb   = win_coef[p][w][2 * i + 1] * x1;
        pc   = win_sum[p][w][i] * (x0 + x1);
        slot = (t + i) & CYC_MASK;
        win_acc[p][w][0][slot]                  += pa;
        win_acc[p][w][0][(slot + 1) & CYC_MASK] += pb;
        win_acc[p][w][1][slot]                  += pc - pa - pb;
      end
      slot = t & CYC_MASK;
      for (int l = 0; l < LANES; l++) begin
        win_out[p][w][l][slot] = win_acc[p][w][l][slot];
        win_acc[p][w][l][slot] = 0.0;
      end
    end

    // replica sum with the roles and settle counts held now
    slot = (cycle - REPLICA_SUM_LAG) & CYC_MASK;
    for (int l = 0; l < LANES; l++) begin
      sum = replica_acc[p][l][slot];
      for (int w = 0; w < WIN_ENGINES; w++)
        if (win_active(p, w) && win_settle[p][w] == 0) sum += win_out[p][w][l][slot];
      replica[p][l][slot]     = sum;
      replica_acc[p][l][slot] = 0.0;
    end
  endfunction

  // chain output block, moved by the lag origin and the back-filter delay
  function real window_regressor(input int p, input int frame, input int block);
    return win_chain[p][(frame - block - 2 - regressor_offset()) & WIN_CHAIN_MASK];
  endfunction

  // Lane schedule of the block at absolute lag L_w + k. The shadow never
  // adapts, because the real-valued model starts no shadow move.
  function void window_lms();
    int  phase;
    int  frame;
    int  j;
    int  k;
    int  par;
    int  shift;
    int  block;
    real value;
    bit  adapt;
    phase = (cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    frame = (cycle - CANC_ERR_LAT) >>> PHASE_W;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int w = 0; w < WIN_ENGINES; w++) begin
        shift = gated_shift(WINDOW_CLASS, p, (train_state <= XTALK_STATE) ?
                                                 mu_train[WINDOW_CLASS] : mu_track[WINDOW_CLASS]);
        adapt = win_active(p, w) && train_state >= ECHO_STATE && train_state <= DATA_STATE &&
                win_settle[p][w] == 0;
        for (int b = 0; b < WIN_BLOCKS; b++)
          for (int tp = 0; tp < LANES; tp++) begin
            j = (phase - (win_lag[p][w] >>> 1) - (tp & win_lag[p][w] & 1)) & (FRAME_CYCLES - 1);
            k = BLOCK_TAPS * b + 2 * j + tp;
            if (k >= WIN_TAPS) continue;
            par = (tp + (win_lag[p][w] & 1)) & 1;

            // copy or clear in the first cycles of a settle
            if (win_settle[p][w] > WIN_SETTLE_CYCLES - WIN_FILL_CYCLES) begin
              value = (win_fill[p][w] == WIN_FILL_CLEAR) ? 0.0 : win_coef[p][win_fill[p][w]][k];
              push_write(WINDOW_CLASS, p, 0, WIN_TAP_STRIDE * w + k, value);
              continue;
            end

            if (!win_err_ok[p][par] || freeze || clip_open(p)) continue;
            block = (win_lag[p][w] + k) / BLOCK_TAPS;
            lane_update(WINDOW_CLASS, p, 0, WIN_TAP_STRIDE * w + k, win_err[p][par],
                        window_regressor(p, frame, block), shift, adapt);
          end
      end
  endfunction

  function void window_place(input int p, input int w, input int new_lag, input int source);
    win_lag[p][w]    = new_lag;
    win_settle[p][w] = WIN_SETTLE_CYCLES;
    win_fill[p][w]   = source;
  endfunction

  // manual placements first, then a copy into the shadow or a clear
  function void window_boundary(input int p);
    bit any;
    int op;
    int dst;
    int src;
    any = 0;
    for (int w = 0; w < WIN_ENGINES; w++)
      if (manual_pending[p][w]) begin
        window_place(p, w, manual_lag[p][w], WIN_FILL_CLEAR);
        manual_pending[p][w] = 0;
        any                  = 1;
      end
    if (any || !win_cmd[31] || int'(win_cmd[9:8]) != p) return;
    op         = int'(win_cmd[13:12]);
    dst        = int'(win_cmd[2:0]);
    src        = int'(win_cmd[6:4]);
    win_cmd[31] = 1'b0;
    if (op == int'(WIN_OP_COPY) && dst < WIN_ENGINES && src < WIN_ENGINES && dst == win_shadow[p])
      window_place(p, dst, win_lag[p][src], src);
    else if (op == int'(WIN_OP_CLEAR) && dst < WIN_ENGINES)
      window_place(p, dst, win_lag[p][dst], WIN_FILL_CLEAR);
  endfunction

  function void window_end_of_cycle();
    int n;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++)
        for (int i = 0; i < WIN_SUB_TAPS; i++)
          win_sum[p][w][i] = win_coef[p][w][2 * i] + win_coef[p][w][2 * i + 1];
      for (int l = 0; l < LANES; l++) begin
        n = 2 * cycle + l;
        win_dac[p][n & WIN_HIST_MASK] = dac_hist[p][n & SYM_MASK];
        if ((n & (FRAME_SYMBOLS - 1)) == FRAME_SYMBOLS / 2)
          win_chain[p][(n >>> 4) & WIN_CHAIN_MASK] =
              dac_hist[p][n & SYM_MASK] / real'(1 << (CANC_REG_SHIFT - 1));
      end
      for (int w = 0; w < WIN_ENGINES; w++) if (win_settle[p][w] != 0) win_settle[p][w]--;
      if (frame_phase() == FRAME_CYCLES - 1) window_boundary(p);
    end
  endfunction

  // ===========================================================================
  // LMS engine, real step equal to the fixed-point step
  // ===========================================================================
  function void push_write(input int cls, input int pair, input int path, input int tap,
                           input real value);
    int slot;
    slot = cycle & 3;
    write_class[slot][write_count[slot]] = cls;
    write_pair[slot][write_count[slot]]  = pair;
    write_path[slot][write_count[slot]]  = path;
    write_tap[slot][write_count[slot]]   = tap;
    write_value[slot][write_count[slot]] = value;
    write_count[slot]++;
  endfunction

  function void lane_update(input int cls, input int pair, input int path, input int tap,
                            input real err, input real regr, input int shift, input bit enable);
    real stored;
    real updated;
    if (!enable) return;
    stored  = get_coef(cls, pair, path, tap);
    updated = stored + ((cls == FFE_CLASS) ? -1.0 : 1.0) * err * regr / (2.0 ** shift);
    if (leak_shift[cls] != 0)
      updated -= stored / (2.0 ** ((leak_shift[cls] > LEAK_SHIFT_MIN) ? leak_shift[cls] :
                                                                        LEAK_SHIFT_MIN));
    push_write(cls, pair, path, tap, clamp_stored(cls, tap, updated));
  endfunction

  // ===========================================================================
  // Back-filter of the canceller error, unrounded
  // ===========================================================================
  function real back_filter(input int p, input int j);
    real sum;
    int  held;
    held = ((j >>> 1) + BACK_COEF_LAG) & CYC_MASK;
    sum  = 0.0;
    for (int i = 0; i < BACK_TAPS; i++)
      sum += back_coef[p][held][i] * back_err[p][(j + i - BACK_LEAD) & SYM_MASK];
    return sum;
  endfunction

  function bit back_filter_valid(input int p, input int j);
    for (int i = 0; i < BACK_TAPS; i++)
      if (!back_valid[p][(j + i - BACK_LEAD) & SYM_MASK]) return 0;
    return 1;
  endfunction

  function int regressor_offset();
    if (canc_uses_final()) return 2 + (tim.regressor_shift(cycle - BACK_DELAY) ? 1 : 0);
    return tim.regressor_shift(cycle) ? 1 : 0;
  endfunction

  // precursor taps held on the slave while the timing loop runs
  function bit ffe_tap_held(input int tap);
    return tap < FFE_PRE && !master && tim_regs.enable_bit() && !tim_regs.freeze_bit() &&
           unit_state() >= EQUALIZER_STATE && unit_state() <= DATA_STATE;
  endfunction

  function void stage_lms();
    int  canc_phase;
    int  canc_frame;
    int  eq_phase;
    int  eq_frame;
    int  n;
    int  m;
    int  tap;
    int  cls;
    real canc_err;
    real eq_err;
    real regressor;
    bit  pair_ok;
    bit  canc_ok;
    bit  eq_ok;
    bit  skipped;
    canc_phase = (cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    canc_frame = (cycle - CANC_ERR_LAT) >>> PHASE_W;
    eq_phase   = cycle & (FRAME_CYCLES - 1);
    eq_frame   = (cycle - EQ_ERR_LAT) >>> PHASE_W;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_ok = !freeze && !clip_open(p);
      for (int k = 0; k < BACK_TAPS; k++)
        back_coef[p][cycle & CYC_MASK][k] = ffe_coef[p][k] / real'(FFE_MAIN_STORED);
      for (int par = 0; par < LANES; par++) begin
        // final error at the port, in every state
        m = (canc_err_aligned(p, par, skipped) - tim.error_delay(cycle)) & SYM_MASK;
        n = (2 * cycle + par) & SYM_MASK;
        back_err[p][n]   = final_err[p][m] / real'(1 << SLICER_ERR_SHIFT);
        back_valid[p][n] = final_valid[p][m] && !skipped;

        canc_ok  = 0;
        canc_err = 0.0;
        if (train_state == ECHO_STATE || train_state == XTALK_STATE) begin
          n        = 2 * (cycle - CANC_ERR_LAT) + par - tim.error_delay(cycle);
          canc_err = residual[p][n & SYM_MASK] / real'(1 << ECHO_ERR_SHIFT);
          canc_ok  = 1;
        end else if (canc_uses_final()) begin
          n        = 2 * (cycle - BACK_DELAY) + par;
          canc_err = back_filter(p, n);
          canc_ok  = back_filter_valid(p, n);
        end
        win_err[p][par]    = canc_err;
        win_err_ok[p][par] = canc_ok;
        canc_ok &= pair_ok;

        for (int path = 0; path < CANC_PATHS; path++) begin
          cls = (path == 0) ? ECHO_CLASS : NEXT_CLASS;
          if (canc_ok && class_enabled(cls))
            for (int b = 0; b < path_taps[path] / BLOCK_TAPS; b++) begin
              tap = BLOCK_TAPS * b + 2 * canc_phase + par;
              lane_update(cls, p, (path == 0) ? 0 : path - 1, tap, canc_err,
                          dac_regr[path_source[p][path]][(canc_frame - b - 2 - regressor_offset()) &
                                                         FRAME_MASK],
                          gated_shift(cls, p, mu_shift(cls)), 1);
            end
        end

        n      = 2 * (cycle - EQ_ERR_LAT) + par;
        eq_err = tent_err[p][n & SYM_MASK] / real'(1 << SLICER_ERR_SHIFT);
        eq_ok  = pair_ok && tent_valid[p][n & SYM_MASK];
        for (int b = 0; b < FFE_BLOCKS; b++) begin
          tap = BLOCK_TAPS * b + 2 * eq_phase + par;
          if (tap < FFE_TAPS)
            lane_update(FFE_CLASS, p, 0, tap, eq_err, gained_regr[p][(eq_frame - b) & FRAME_MASK],
                        mu_shift(FFE_CLASS),
                        eq_ok && class_enabled(FFE_CLASS) && !ffe_tap_held(tap));
        end

        tap       = 2 * eq_phase + par;
        if (tap == 0) tap = DFE_TAPS;
        regressor = (tap == DFE_TAPS) ? tent_t[p][(FRAME_SYMBOLS * (eq_frame - 1)) & SYM_MASK] :
                                        tent_t[p][(FRAME_SYMBOLS * eq_frame) & SYM_MASK];
        lane_update(DFE_CLASS, p, 0, tap, eq_err, regressor, mu_shift(DFE_CLASS),
                    eq_ok && class_enabled(DFE_CLASS));
      end
    end
  endfunction

  function void apply_writes();
    int slot;
    slot = (cycle - LMS_WR_LAT) & 3;
    for (int w = 0; w < write_count[slot]; w++)
      set_coef(write_class[slot][w], write_pair[slot][w], write_path[slot][w], write_tap[slot][w],
               write_value[slot][w]);
    write_count[slot] = 0;
  endfunction

  // ===========================================================================
  // One enabled cycle
  // ===========================================================================
  virtual function void step(input int adc[4][2], input int dac[4][2]);
    real sample[4][2];
    foreach (sample[p, l]) sample[p][l] = real'(sign_extend(adc[p][l], ADC_W));
    step_samples(adc, sample, dac);
  endfunction

  // The clip detector takes the port words and the datapath takes the samples,
  // which a reference link may give with a fraction.
  function void step_samples(input int adc[4][2], input real sample[4][2], input int dac[4][2]);
    int  n;
    real z0;
    real z1;
    real level;
    bit  agc_run;
    if (in_reset) begin
      valid_out = 0;
      return;
    end
    if (flushing()) begin
      for (int p = 0; p < NUM_PAIRS; p++) gain[p] = gain_init;
      valid_out = 0;
      end_of_cycle();
      return;
    end

    tim.hold_split(cycle);
    tim.detect(detector_terms(), terms_counted, terms_small);
    valid_out = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      stage_front(p);
      stage_tentative(p);
      stage_deskew(p);
      stage_fext(p);
      stage_final(p);
      stage_mse(p);
      stage_canceller(p);
      stage_windows(p);
    end
    stage_lms();
    window_lms();
    fext_lms();

    // port words of this cycle
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        n = 2 * cycle + l;
        adc_code[p][n & SYM_MASK] = sign_extend(adc[p][l], ADC_W);
        adc_hist[p][n & SYM_MASK] = sample[p][l];
        dac_hist[p][n & SYM_MASK] = sign_extend(dac[p][l], DAC_W);
        if (l == 0 && (n & (FRAME_SYMBOLS - 1)) == FRAME_SYMBOLS / 2)
          dac_regr[p][(n >>> 4) & FRAME_MASK] =
              dac_hist[p][n & SYM_MASK] / real'(1 << (CANC_REG_SHIFT - 1));
      end

    // offset loop, AGC and clip windows
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (offset_on() && !freeze && !clip_open(p)) begin
        n = 2 * (cycle - 2);
        offset[p] += (residual[p][n & SYM_MASK] + residual[p][(n + 1) & SYM_MASK]) /
                     (2.0 ** offset_shift);
      end

      n     = 2 * (cycle - 3);
      z0    = gained[p][n & SYM_MASK];
      z1    = gained[p][(n + 1) & SYM_MASK];
      level = ((z0 < 0.0) ? -z0 : z0) + ((z1 < 0.0) ? -z1 : z1);
      agc_run = agc_active() && !freeze && !clip_open(p);
      if (frame_phase() == 0) begin
        agc_sum[p]  = level;
        agc_full[p] = agc_run;
      end else begin
        agc_sum[p]  += level;
        agc_full[p] &= agc_run;
      end
      if (frame_phase() == FRAME_CYCLES - 1 && agc_full[p])
        gain[p] -= (agc_sum[p] - AGC_TARGET) /
                   (2.0 ** (agc_fine() ? agc_shift + GAIN_FRAC_BITS : agc_shift));

      n = 2 * (cycle - 1);
      clip_update(p, adc_code[p][n & SYM_MASK], adc_code[p][(n + 1) & SYM_MASK]);
    end

    // registers loaded from the taps held now, then the write-back
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int path = 0; path < CANC_PATHS; path++)
        for (int i = 0; i < path_taps[path] / 2; i++)
          canc_sum[p][path][i] = canc_coef[p][path][2 * i] + canc_coef[p][path][2 * i + 1];
      for (int k = 1; k <= DFE_TAPS; k++) dfe_held[p][k] = dfe_coef[p][k] / real'(1 << COEF_XFRAC);
    end
    window_end_of_cycle();
    apply_writes();
    tim.end_cycle();
    end_of_cycle();

    // loads of this cycle count from the next boundary
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (mse_load[p]) mse_load_seen(p);
      mse_load[p] = 0;
    end
    state_changed_now = 0;
  endfunction

  // ===========================================================================
  // Outputs and measurements
  // ===========================================================================
  function bit out_valid();
    return valid_out;
  endfunction

  function real slicer_error(int pair, int l);
    return pair_err[pair][l];
  endfunction

  function real mse(int pair);
    return meter[pair].mse();
  endfunction

  function real snr_db(int pair);
    return meter[pair].snr_db();
  endfunction

  function int state();
    return train_state;
  endfunction

  function int phi();
    return frame_phase();
  endfunction

endclass
