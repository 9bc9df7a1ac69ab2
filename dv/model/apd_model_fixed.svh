// =============================================================================
// apd_model_fixed.svh : bit-exact transaction-level model of the block
// =============================================================================

class apd_model extends apd_model_ctrl;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int CANC_PATHS          = 1 + OTHER_PAIRS;
  localparam int ACCESS_SETUP_CLOCKS = 2;

  int num_echo_taps;
  int num_next_taps;
  int path_taps   [CANC_PATHS];
  int path_source [NUM_PAIRS][CANC_PATHS];

  // ===========================================================================
  // Coefficients, stored values
  // ===========================================================================
  // canceller path 0 is the dense echo, path 1 + j the j-th NEXT disturber
  int canc_coef  [NUM_PAIRS][CANC_PATHS][ECHO_TAPS_FULL];
  int canc_sum   [NUM_PAIRS][CANC_PATHS][ECHO_TAPS_FULL / 2];
  int ffe_coef   [NUM_PAIRS][FFE_TAPS];
  int dfe_coef   [NUM_PAIRS][DFE_TAPS + 1];
  int dfe_held   [NUM_PAIRS][DFE_TAPS + 1];

  // ===========================================================================
  // Receive-path histories, indexed by symbol or by output position
  // ===========================================================================
  int          adc_hist     [NUM_PAIRS][SYM_RING];
  int          dac_hist     [NUM_PAIRS][SYM_RING];
  int          dac_code     [NUM_PAIRS][FRAME_RING];
  int          residual     [NUM_PAIRS][SYM_RING];
  int          gained       [NUM_PAIRS][SYM_RING];
  int          gained_code  [NUM_PAIRS][FRAME_RING];
  int          ffe_acc      [NUM_PAIRS][SYM_RING];
  int          ffe_out      [NUM_PAIRS][SYM_RING];
  int          tent_u       [NUM_PAIRS][SYM_RING];
  int          tent_d       [NUM_PAIRS][SYM_RING];
  int          tent_err     [NUM_PAIRS][SYM_RING];
  int          tent_level   [NUM_PAIRS][SYM_RING];
  bit          tent_data    [NUM_PAIRS][SYM_RING];
  bit          tent_valid   [NUM_PAIRS][SYM_RING];
  int          desk_u       [NUM_PAIRS][SYM_RING];
  int          desk_d       [NUM_PAIRS][SYM_RING];
  int          desk_t       [NUM_PAIRS][SYM_RING];
  bit          desk_data    [NUM_PAIRS][SYM_RING];
  bit          desk_valid   [NUM_PAIRS][SYM_RING];
  int          final_err    [NUM_PAIRS][SYM_RING];
  bit          final_valid  [NUM_PAIRS][SYM_RING];
  int          replica_acc  [NUM_PAIRS][LANES][CYC_RING];
  int          replica      [NUM_PAIRS][LANES][CYC_RING];
  int          offset       [NUM_PAIRS];
  int          gain         [NUM_PAIRS];
  int          gain_frac    [NUM_PAIRS];
  int          agc_sum      [NUM_PAIRS];
  bit          agc_full     [NUM_PAIRS];

  // training decision and reference flags of each tentative symbol
  int          tent_t       [NUM_PAIRS][SYM_RING];
  int          tent_state   [NUM_PAIRS][SYM_RING];
  bit          tent_train   [NUM_PAIRS][SYM_RING];
  bit          tent_clip    [NUM_PAIRS][SYM_RING];
  bit          tent_miss    [NUM_PAIRS][SYM_RING];

  // canceller error port and back-filter taps per enabled cycle
  int          back_err     [NUM_PAIRS][SYM_RING];
  real         back_exact   [NUM_PAIRS][SYM_RING];
  bit          back_valid   [NUM_PAIRS][SYM_RING];
  int          back_coef    [NUM_PAIRS][CYC_RING][BACK_TAPS];
  logic [31:0] lfsr         [NUM_PAIRS];

  // ===========================================================================
  // Output register
  // ===========================================================================
  int pair_soft [NUM_PAIRS][LANES];
  int pair_hard [NUM_PAIRS][LANES];
  int pair_err  [NUM_PAIRS][LANES];
  int lane_soft [NUM_PAIRS][LANES];
  int lane_hard [NUM_PAIRS][LANES];
  bit pair_valid [NUM_PAIRS];
  bit valid_out;

  // ===========================================================================
  // Coefficient writes in flight, one list per read cycle modulo 4
  // ===========================================================================
  int write_count [4];
  int write_class [4][MAX_LMS_WRITES];
  int write_pair  [4][MAX_LMS_WRITES];
  int write_path  [4][MAX_LMS_WRITES];
  int write_tap   [4][MAX_LMS_WRITES];
  int write_value [4][MAX_LMS_WRITES];

  // ===========================================================================
  // Coefficient access channel
  // ===========================================================================
  bit access_busy;
  bit access_done;
  bit access_error;
  bit access_write;
  int access_class;
  int access_pair;
  int access_path;
  int access_tap;
  int access_wdata;
  int access_rdata;
  longint access_first;
  int access_finish;
  bit access_serving;

  // ===========================================================================
  // Floating echo windows and placer
  // ===========================================================================
  apd_model_window window;

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  apd_model_fext fext;

  // ===========================================================================
  // Link monitor
  // ===========================================================================
  apd_model_mon mon;

  // ===========================================================================
  // Timing recovery
  // ===========================================================================
  apd_model_timing tim;

  // ===========================================================================
  // Save store
  // ===========================================================================
  apd_model_store store;

  // ===========================================================================
  // Quantizer substitutions for model-only probes
  // ===========================================================================
  // Each plusarg replaces one quantizer by its exact value, so the model is no
  // longer bit-exact with the block while any of them is set.
  bit     probing;
  bit     exact_error;
  bit     exact_regressor;
  bit     exact_update;
  bit     exact_replica;
  real    update_residue [NUM_CLASSES][NUM_PAIRS][CANC_PATHS][ECHO_TAPS_FULL];
  real    dac_exact      [NUM_PAIRS][FRAME_RING];
  real    gained_exact   [NUM_PAIRS][FRAME_RING];
  longint replica_exact  [NUM_PAIRS][LANES][CYC_RING];

  function new(int echo_taps = ECHO_TAPS_FULL, int next_taps = NEXT_TAPS_FULL);
    super.new();
    booth_table_init();
    exact_error     = $test$plusargs("PROBE_EXACT_ERROR");
    exact_regressor = $test$plusargs("PROBE_EXACT_REGRESSOR");
    exact_update    = $test$plusargs("PROBE_EXACT_UPDATE");
    exact_replica   = $test$plusargs("PROBE_EXACT_REPLICA");
    probing         = exact_error || exact_regressor || exact_update || exact_replica ||
                      $test$plusargs("PROBE_BASELINE");
    foreach (update_residue[c, p, j, k]) update_residue[c][p][j][k] = 0.0;
    num_echo_taps  = echo_taps;
    num_next_taps  = next_taps;
    path_taps[0]   = echo_taps;
    for (int j = 0; j < OTHER_PAIRS; j++) path_taps[1 + j] = next_taps;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      path_source[p][0] = p;
      for (int j = 0; j < OTHER_PAIRS; j++) path_source[p][1 + j] = other_pair(p, j);
    end
    access_busy = 0;
    access_done = 0;
    window      = new(this);
    fext        = new(this);
    mon         = new(this);
    tim         = new(this);
    store       = new(this);
    hard_reset();
  endfunction

  static function int other_pair(input int victim, input int index);
    return (index < victim) ? index : index + 1;
  endfunction

  // ===========================================================================
  // Datapath clear at reset and flush
  // ===========================================================================
  function void clear_pair(input int p);
    for (int path = 0; path < CANC_PATHS; path++) begin
      foreach (canc_coef[p][path][t]) canc_coef[p][path][t] = 0;
      foreach (canc_sum[p][path][i]) canc_sum[p][path][i] = 0;
    end
    foreach (ffe_coef[p][k]) ffe_coef[p][k] = (k == FFE_MAIN_TAP) ? FFE_MAIN_STORED : 0;
    foreach (dfe_coef[p][k]) begin
      dfe_coef[p][k] = 0;
      dfe_held[p][k] = 0;
    end
    for (int n = 0; n < SYM_RING; n++) begin
      adc_hist[p][n]    = 0;
      dac_hist[p][n]    = 0;
      residual[p][n]    = 0;
      gained[p][n]      = 0;
      ffe_acc[p][n]     = 0;
      ffe_out[p][n]     = 0;
      tent_u[p][n]      = 0;
      tent_d[p][n]      = 1;
      tent_err[p][n]    = -PAM2_TARGET;
      tent_level[p][n]  = PAM2_LEVEL;
      tent_data[p][n]   = 0;
      tent_valid[p][n]  = 0;
      tent_t[p][n]      = 1;
      tent_state[p][n]  = SILENT_STATE;
      tent_train[p][n]  = 0;
      tent_clip[p][n]   = 0;
      tent_miss[p][n]   = 0;
      desk_u[p][n]      = 0;
      desk_d[p][n]      = 1;
      desk_t[p][n]      = 1;
      desk_data[p][n]   = 0;
      desk_valid[p][n]  = 0;
      final_err[p][n]   = -PAM2_TARGET;
      final_valid[p][n] = 0;
      back_err[p][n]    = 0;
      back_exact[p][n]  = 0.0;
      back_valid[p][n]  = 0;
    end
    for (int t = 0; t < CYC_RING; t++)
      foreach (back_coef[p][t][i]) back_coef[p][t][i] = 0;
    for (int f = 0; f < FRAME_RING; f++) begin
      dac_code[p][f]     = regq(0, CANC_REG_SHIFT);
      gained_code[p][f]  = regq(0, FFE_REG_SHIFT);
      dac_exact[p][f]    = 0.0;
      gained_exact[p][f] = 0.0;
    end
    for (int l = 0; l < LANES; l++)
      for (int t = 0; t < CYC_RING; t++) begin
        replica_acc[p][l][t]   = 0;
        replica[p][l][t]       = 0;
        replica_exact[p][l][t] = 0;
      end
    offset[p] = 0;
    load_gain(p, gain_init);
    agc_sum[p]  = 0;
    agc_full[p] = 0;
    lfsr[p]     = LFSR_SEED[p];
    for (int l = 0; l < LANES; l++) begin
      pair_soft[p][l] = 0;
      pair_hard[p][l] = 1;
      pair_err[p][l]  = -PAM2_TARGET;
      lane_soft[p][l] = 0;
      lane_hard[p][l] = 1;
    end
  endfunction

  function void clear_datapath();
    for (int p = 0; p < NUM_PAIRS; p++) clear_pair(p);
    valid_out = 0;
    for (int s = 0; s < 4; s++) write_count[s] = 0;
    if (access_busy) finish_access(1);
    window.clear();
    fext.clear();
    mon.clear();
    tim.clear();
  endfunction

  virtual function void on_soft_reset_set();
    store.soft_reset();
    clear_datapath();
  endfunction

  virtual function void on_reset_release();
    clear_datapath();
  endfunction

  // ===========================================================================
  // Coefficient addressing
  // ===========================================================================
  function int stored_width(input int cls, input int tap);
    case (cls)
      ECHO_CLASS: return echo_coef_w(tap / BLOCK_TAPS) + COEF_XFRAC;
      NEXT_CLASS: return next_coef_w(tap / BLOCK_TAPS) + COEF_XFRAC;
      FFE_CLASS:  return FFE_COEF_W + COEF_XFRAC;
      WINDOW_CLASS: return WIN_STORED_W;
      FEXT_CLASS: return FEXT_STORED_W;
      default:    return DFE_COEF_W + COEF_XFRAC;
    endcase
  endfunction

  function bit coef_exists(input int cls, input int pair, input int path, input int tap);
    if (pair < 0 || pair >= NUM_PAIRS) return 0;
    case (cls)
      ECHO_CLASS: return tap >= 0 && tap < num_echo_taps;
      NEXT_CLASS: return path >= 0 && path < OTHER_PAIRS && tap >= 0 && tap < num_next_taps;
      FFE_CLASS:  return tap >= 0 && tap < FFE_TAPS;
      DFE_CLASS:  return tap >= 1 && tap <= DFE_TAPS;
      WINDOW_CLASS: return apd_model_window::tap_exists(path, tap);
      FEXT_CLASS: return apd_model_fext::tap_exists(path, tap);
      default:    return 0;
    endcase
  endfunction

  function int get_coef(int cls, int pair, int path, int tap);
    if (!coef_exists(cls, pair, path, tap)) return 0;
    case (cls)
      ECHO_CLASS: return canc_coef[pair][0][tap];
      NEXT_CLASS: return canc_coef[pair][1 + path][tap];
      FFE_CLASS:  return ffe_coef[pair][tap];
      WINDOW_CLASS: return window.get_coef(pair, tap);
      FEXT_CLASS: return fext.get_coef(pair, path, tap);
      default:    return dfe_coef[pair][tap];
    endcase
  endfunction

  // poke a stored value, saturated to the stored width of the tap
  function void set_coef(int cls, int pair, int path, int tap, int value);
    int stored;
    if (!coef_exists(cls, pair, path, tap)) return;
    stored = int'(sat_signed(longint'(value), stored_width(cls, tap)));
    case (cls)
      ECHO_CLASS: canc_coef[pair][0][tap] = stored;
      NEXT_CLASS: canc_coef[pair][1 + path][tap] = stored;
      FFE_CLASS:  ffe_coef[pair][tap] = stored;
      WINDOW_CLASS: window.set_coef(pair, tap, stored);
      FEXT_CLASS: fext.set_coef(pair, path, tap, stored);
      default:    dfe_coef[pair][tap] = stored;
    endcase
  endfunction

  // LMS phase at which the lane of a tap reads it
  static function int tap_phase(input int tap);
    return (tap % BLOCK_TAPS) / LANES;
  endfunction

  // the lane of the addressed tap reads it in this cycle
  function bit access_reads_now();
    if (access_class == WINDOW_CLASS) return window.lane_reads(access_pair, access_tap);
    return access_phase(access_class, cycle) == tap_phase(access_tap);
  endfunction

  function int access_phase(input int cls, input int e);
    if (cls == ECHO_CLASS || cls == NEXT_CLASS || cls == FEXT_CLASS)
      return (e - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    return e & (FRAME_CYCLES - 1);
  endfunction

  // ===========================================================================
  // Coefficient access channel
  // ===========================================================================
  function void finish_access(input bit error);
    access_busy    = 0;
    access_done    = 1;
    access_error   = error;
    access_serving = 0;
    if (error) access_rdata = 0;
  endfunction

  function void coef_access(bit we, int unsigned coef_addr_reg, int wdata);
    access_busy    = 1;
    access_done    = 0;
    access_error   = 0;
    access_serving = 0;
    access_write   = we;
    access_class   = int'((coef_addr_reg >> 16) & 7);
    access_pair    = int'((coef_addr_reg >> 12) & 3);
    access_path    = int'((coef_addr_reg >> 10) & 3);
    access_tap     = int'(coef_addr_reg & 'h3FF);
    access_wdata   = wdata;
    access_rdata   = 0;
    // counted in clock cycles, not enabled cycles
    access_first   = store.clock_index + ACCESS_SETUP_CLOCKS;
    access_finish  = -1;
    if (in_reset || flushing() || soft_reset_bit || store.busy() ||
        !coef_exists(access_class, access_pair, access_path, access_tap))
      finish_access(1);
  endfunction

  // An access whose slot ends in this enabled cycle has PREADY in the next
  // clock, so it is still pending at a boundary of this cycle.
  function bit access_served_now();
    return access_done && !access_error && access_finish == cycle;
  endfunction

  function bit coef_access_done(output int rdata, output bit err);
    rdata = access_rdata;
    err   = access_error;
    return access_done;
  endfunction

  // ===========================================================================
  // Register reads of the datapath
  // ===========================================================================
  virtual function int unsigned read_datapath_reg(input int unsigned addr);
    int index;
    if (addr >= REG_ADDR_GAIN && addr < REG_ADDR_GAIN + 4 * NUM_PAIRS)
      return gain[(addr - REG_ADDR_GAIN) / 4];
    if (addr >= REG_ADDR_OFFSET && addr < REG_ADDR_OFFSET + 4 * NUM_PAIRS)
      return offset[(addr - REG_ADDR_OFFSET) / 4];
    if (addr >= REG_ADDR_DFE_TAP && addr < REG_ADDR_DFE_TAP + 4 * NUM_PAIRS * DFE_TAPS) begin
      index = int'(addr - REG_ADDR_DFE_TAP) / 4;
      return dfe_coef[index / DFE_TAPS][index % DFE_TAPS + 1] >>> COEF_XFRAC;
    end
    if (addr == REG_ADDR_COEF_DATA) return access_rdata;
    if (apd_model_window::reg_readable(addr)) return window.read_reg(addr);
    if (apd_model_mon::reg_readable(addr)) return mon.read_reg(addr);
    if (apd_model_timing::reg_readable(addr)) return tim.read_reg(addr);
    if (apd_model_store::reg_readable(addr)) return store.read_reg(addr);
    return 0;
  endfunction

  virtual function bit datapath_reg_writable(input int unsigned addr);
    return apd_model_window::reg_writable(addr) || apd_model_mon::reg_writable(addr) ||
           apd_model_timing::reg_writable(addr) ||
           apd_model_store::reg_writable(addr);
  endfunction

  virtual function bit datapath_reg_readable(input int unsigned addr);
    return apd_model_window::reg_readable(addr) || apd_model_mon::reg_readable(addr) ||
           apd_model_timing::reg_readable(addr) ||
           apd_model_store::reg_readable(addr);
  endfunction

  virtual function void write_datapath_reg(input int unsigned addr, input int unsigned data,
                                           input bit [3:0] strb);
    if (apd_model_mon::reg_writable(addr)) mon.write_reg(addr, data, strb);
    else if (apd_model_timing::reg_writable(addr)) tim.write_reg(addr, data, strb);
    else if (apd_model_store::reg_writable(addr)) store.write_reg(addr, data, strb);
    else window.write_reg(addr, data, strb);
  endfunction

  virtual function void on_pi_code_write();
    tim.load_code(pi_code);
  endfunction

  function int pi_code_out();
    return tim.code;
  endfunction

  virtual function int pi_out();
    return tim.code;
  endfunction

  virtual function int unsigned mse_held(input int pair);
    return mon.mse[pair];
  endfunction

  virtual function bit monitor_holds_lanes();
    return mon.holds_lanes();
  endfunction

  virtual function bit store_holds_header();
    return store.header_clock == store.clock_index;
  endfunction

  virtual function bit tim_enable_held();
    return tim.enable_bit();
  endfunction

  // ===========================================================================
  // Save store hooks of the sequencer
  // ===========================================================================
  virtual function bit save_running();
    return store.saving;
  endfunction

  virtual function bit restore_running();
    return store.restoring;
  endfunction

  virtual function bit bank_valid(input int bank);
    return store.valid[bank];
  endfunction

  virtual function int retrain_bank();
    return (store.retrain_mode > MODE_2G5) ? MODE_2G5 : store.retrain_mode;
  endfunction

  virtual function int retrain_dwell();
    return store.retrain_dwell;
  endfunction

  virtual function void start_restore(input int bank);
    store.start_restore(bank);
  endfunction

  virtual function void stop_restore(input bit aborted);
    store.stop_restore(aborted);
  endfunction

  virtual function void empty_bank();
    store.empty_err = 1;
  endfunction

  virtual function void store_boundary(input int held_mode);
    store.boundary(held_mode);
  endfunction

  virtual function bit walk_held();
    return store.holds_walk();
  endfunction

  // no lane updates while a restore runs
  function bit lanes_held();
    return store.restoring;
  endfunction

  // ===========================================================================
  // Residual, gain and FFE
  // ===========================================================================
  // replica sum R[m] of symbol m
  function int replica_sum(input int p, input int m);
    return replica[p][m & 1][((m >>> 1) - L_AFE_CYCLES) & CYC_MASK];
  endfunction

  function void stage_residual(input int p);
    int n;
    int origin;
    int sums [TIM_TAPS];
    origin = tim.select_origin(cycle);
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (cycle - 1) + l;
      for (int i = 0; i < TIM_TAPS; i++) sums[i] = replica_sum(p, n + origin + TIM_TAP_FIRST + i);
      residual[p][n & SYM_MASK] = int'(sat_signed(
          (longint'(adc_hist[p][n & SYM_MASK]) <<< RES_FRAC) - longint'(offset[p]) -
              longint'(tim.interpolate(cycle, sums)),
          RES_W));
    end
  endfunction

  // Mueller-Muller terms of the tentative register held now, and whether a
  // counted symbol has an error below one unit
  bit terms_counted;
  bit terms_small;

  function int detector_terms();
    int sum;
    int n;
    int error;
    sum           = 0;
    terms_counted = 0;
    terms_small   = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!tim.pair_on(p) || clip_open(p)) continue;
      for (int l = 0; l < LANES; l++) begin
        n = 2 * (cycle - 8) + l;
        if (!tent_valid[p][n & SYM_MASK] || !tent_valid[p][(n - 1) & SYM_MASK]) continue;
        error = errq(tent_err[p][n & SYM_MASK], SLICER_ERR_SHIFT);
        sum += error * decision(p, n - 1)
             - errq(tent_err[p][(n - 1) & SYM_MASK], SLICER_ERR_SHIFT) * decision(p, n);
        terms_counted = 1;
        if (error >= -64 && error <= 63) terms_small = 1;
      end
    end
    return sum;
  endfunction

  function int decision(input int p, input int n);
    return tent_data[p][n & SYM_MASK] ? tent_level[p][n & SYM_MASK] : 8 * tent_t[p][n & SYM_MASK];
  endfunction

  // every load clears the fraction below the gain's LSB
  function void load_gain(input int p, input int value);
    gain[p]      = value;
    gain_frac[p] = 0;
  endfunction

  function void stage_gain(input int p);
    int n;
    int z;
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (cycle - 2) + l;
      z = int'(sat_signed((longint'(residual[p][n & SYM_MASK]) * gain[p] +
                           (64'sd1 <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT, EQ_W));
      gained[p][n & SYM_MASK] = z;

      // regressor sample z[16g + 4] of frame g
      if (l == 0 && (n & (FRAME_SYMBOLS - 1)) == FFE_PRE) begin
        gained_code[p][(n >>> 4) & FRAME_MASK]  = regq(z, FFE_REG_SHIFT);
        gained_exact[p][(n >>> 4) & FRAME_MASK] = regr_value(z, FFE_REG_SHIFT);
      end
    end
  endfunction

  function void stage_ffe(input int p);
    int n;
    int m;
    int z;
    int f;
    // output for ADC cycle cycle - 6
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (cycle - 6) + l;
      ffe_out[p][n & SYM_MASK] = int'(sat_signed(
          (longint'(ffe_acc[p][n & SYM_MASK]) + (1 << (FFE_OUT_DROP - 1))) >>> FFE_OUT_DROP,
          EQ_W));
      ffe_acc[p][n & SYM_MASK] = 0;
    end

    // products of the gained-sample register with the taps held now
    for (int l = 0; l < LANES; l++) begin
      m = 2 * (cycle - 3) + l;
      z = gained[p][m & SYM_MASK];
      for (int k = 0; k < FFE_TAPS; k++) begin
        f = ffe_coef[p][k] >>> COEF_XFRAC;
        ffe_acc[p][(m - FFE_PRE + k) & SYM_MASK] += int'((longint'(f) * z) >>> FFE_PROD_DROP);
      end
    end
  endfunction

  // ===========================================================================
  // Tentative slicer, deskew and final slicer
  // ===========================================================================
  // end of this cycle for the two symbols that the tentative register holds
  function void reference_update(input int p);
    int n;
    n = (2 * (cycle - 8)) & SYM_MASK;
    ref_update(p, tent_train[p][n], tent_state[p][n] != tent_state[p][(n - 1) & SYM_MASK],
               tent_clip[p][n], tent_miss[p][n], tent_miss[p][(n + 1) & SYM_MASK]);
  endfunction

  // partner's bit for symbol n from the training decisions before it
  function bit reference_bit(input int p, input int n);
    bit [14:0] history;
    for (int i = 0; i < 15; i++) history[i] = tent_t[p][(n - 1 - i) & SYM_MASK] > 0;
    return ref_predict(history);
  endfunction

  function void stage_tentative(input int p);
    int n;
    int y;
    int u;
    int d;
    int t;
    int level;
    bit train;
    bit predicted;
    longint feedback;
    reference_update(p);
    train = ref_training();
    for (int l = 0; l < LANES; l++) begin
      n         = 2 * (cycle - 7) + l;
      y         = ffe_out[p][n & SYM_MASK];
      predicted = reference_bit(p, n);
      if (train_state == DATA_STATE) begin
        u     = y;
        d     = (u >= 0) ? 1 : -1;
        t     = d;
        level = 2 * (u >>> FOLD_SHIFT) + 1;
        tent_err[p][n & SYM_MASK] = u - PAM16_STEP * level;
        tent_level[p][n & SYM_MASK] = level;
      end else begin
        feedback = 0;
        for (int k = 1; k <= DFE_TAPS; k++)
          feedback += longint'(tent_t[p][(n - k) & SYM_MASK]) * dfe_held[p][k];
        u = int'(sat_signed(longint'(y) - feedback, EQ_W));
        d = (u >= 0) ? 1 : -1;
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
    int m;
    int u;
    int v;
    int level;
    pair_valid[p] = 0;
    for (int l = 0; l < LANES; l++) begin
      m = (2 * (cycle - 11) + l) & SYM_MASK;
      u = fext.corrected(p, m);
      if (desk_data[p][m]) begin
        v     = sign_extend(u, FOLD_W);
        level = 2 * (v >>> FOLD_SHIFT) + 1;
        pair_hard[p][l] = (v >>> FOLD_SHIFT) + 8;
        pair_err[p][l]  = v - PAM16_STEP * level;
      end else begin
        v = u;
        pair_hard[p][l] = (desk_d[p][m] > 0) ? 1 : 0;
        pair_err[p][l]  = u - PAM2_TARGET * desk_t[p][m];
      end
      pair_soft[p][l]   = int'(sat_signed(
          (longint'(v) * soft_scale + (1 << (SOFT_SHIFT - 1))) >>> SOFT_SHIFT, SOFT_W));
      final_err[p][m]   = pair_err[p][l];
      final_valid[p][m] = desk_valid[p][m];
      pair_valid[p]    |= desk_valid[p][m];
    end
  endfunction

  // a pair that LANE_MAP does not name leaves no symbol and no valid
  function void stage_crossbar();
    for (int i = 0; i < NUM_PAIRS; i++) begin
      valid_out |= pair_valid[lane_map_of(i)];
      for (int l = 0; l < LANES; l++) begin
        lane_soft[i][l] = pair_soft[lane_map_of(i)][l];
        lane_hard[i][l] = pair_hard[lane_map_of(i)][l];
      end
    end
  endfunction

  // ===========================================================================
  // Cancellers: two-parallel fast FIR, tap products rounded to even
  // ===========================================================================
  // The multiples of DAC cycle t are broadcast now with the taps held now, and
  // the transposed sums are kept by output index, so index t is complete here.
  function void stage_canceller(input int p);
    int t;
    int x0;
    int x1;
    int xs;
    int c0;
    int c1;
    int hs;
    int pa;
    int pb;
    int pc;
    int slot;
    int source;
    t = cycle - 3;
    for (int path = 0; path < CANC_PATHS; path++) begin
      source = path_source[p][path];
      x0     = dac_hist[source][(2 * t) & SYM_MASK];
      x1     = dac_hist[source][(2 * t + 1) & SYM_MASK];
      xs     = x0 + x1;
      for (int i = 0; i < path_taps[path] / 2; i++) begin
        c0   = canc_coef[p][path][2 * i] >>> COEF_XFRAC;
        c1   = canc_coef[p][path][2 * i + 1] >>> COEF_XFRAC;
        hs   = canc_sum[p][path][i];
        pa   = canc_product(c0, x0);
        pb   = canc_product(c1, x1);
        pc   = canc_product(hs, xs);
        slot = (t + i) & CYC_MASK;
        replica_acc[p][0][slot]                  += pa;
        replica_acc[p][0][(slot + 1) & CYC_MASK] += pb;
        replica_acc[p][1][slot]                  += pc - pa - pb;
        if (exact_replica) begin
          replica_exact[p][0][slot]                  += longint'(c0) * x0;
          replica_exact[p][0][(slot + 1) & CYC_MASK] += longint'(c1) * x1;
          replica_exact[p][1][slot]                  += longint'(hs) * xs - longint'(c0) * x0 -
                                                        longint'(c1) * x1;
        end
      end
    end

    // the replica sum with the window engines follows in window.stage_engines()
  endfunction

  // ===========================================================================
  // Shared LMS engine
  // ===========================================================================
  function void push_write(input int cls, input int pair, input int path, input int tap,
                           input int value);
    int slot;
    slot = cycle & 3;
    write_class[slot][write_count[slot]] = cls;
    write_pair[slot][write_count[slot]]  = pair;
    write_path[slot][write_count[slot]]  = path;
    write_tap[slot][write_count[slot]]   = tap;
    write_value[slot][write_count[slot]] = value;
    write_count[slot]++;
  endfunction

  function bit access_slot(input int cls, input int pair, input int path, input int tap);
    return access_serving && access_write && access_class == cls && access_pair == pair &&
           access_path == path && access_tap == tap;
  endfunction

  // exact value of a regressor in units of its code
  static function real regr_value(input int value, input int shift);
    return real'(value) / real'(1 << (shift - 1));
  endfunction

  // exact value of an error in units of its code
  static function real err_value(input int value, input int shift);
    return real'(value) / real'(1 << shift);
  endfunction

  // LMS update of one tap, with the probe substitutions when any is set
  function int lms_update(input int cls, input int pair, input int path, input int tap,
                          input int stored, input int err_code, input real err_exact,
                          input int regr_code, input real regr_exact, input int mu,
                          input int lane, output bit saturated);
    int     sigma;
    bit     leak;
    int     dither;
    real    error;
    real    regressor;
    real    change;
    real    total;
    longint updated;
    sigma  = (cls == FFE_CLASS) ? -1 : 1;
    leak   = leak_visit(leak_shift[cls], cycle);
    dither = lane_dither(lfsr[pair], lane);
    if (!exact_error && !exact_regressor && !exact_update)
      return lms_step(stored, err_code, regr_code, sigma, mu, leak, dither,
                      stored_width(cls, tap), saturated);

    // probe: the update in double precision, each quantizer exact on request
    error     = exact_error ? err_exact : real'(err_code);
    regressor = exact_regressor ? regr_exact : real'(regr_code);
    change    = real'(sigma) * regressor * error / (2.0 ** mu);
    if (leak) change -= real'(stored) / real'(1 << LMS_UPDATE_FRAC);
    if (exact_update) begin
      total   = real'(stored) + update_residue[cls][pair][path][tap] + change;
      updated = longint'($floor(total));
      update_residue[cls][pair][path][tap] = total - real'(updated);
    end else begin
      updated = longint'(stored) +
                longint'($floor((change * real'(1 << LMS_UPDATE_FRAC) + 16.0 * real'(dither) + 8.0) /
                                real'(1 << LMS_UPDATE_FRAC)));
    end
    saturated = sat_check(updated, stored_width(cls, tap));
    if (saturated) update_residue[cls][pair][path][tap] = 0.0;
    return int'(sat_signed(updated, stored_width(cls, tap)));
  endfunction

  function void lane_update(input int cls, input int pair, input int path, input int tap,
                            input int err_code, input real err_exact, input int regr_code,
                            input real regr_exact, input int lane, input bit enable);
    int stored;
    int updated;
    bit saturated;
    if (!enable || lanes_held() || access_slot(cls, pair, path, tap)) return;
    stored  = get_coef(cls, pair, path, tap);
    updated = lms_update(cls, pair, path, tap, stored, err_code, err_exact, regr_code, regr_exact,
                         gated_shift(cls, pair, mu_shift(cls)), lane, saturated);
    if (saturated) begin
      sat_sticky[cls]  = 1;
      sat_set_now[cls] = 1;
    end
    push_write(cls, pair, path, tap, updated);
  endfunction

  // ===========================================================================
  // Back-filter of the canceller error
  // ===========================================================================
  function void record_back_coef(input int p);
    int value;
    for (int i = 0; i < BACK_TAPS; i++) begin
      value = ((ffe_coef[p][i] >>> COEF_XFRAC) + (1 << (BACK_COEF_DROP - 1))) >>> BACK_COEF_DROP;
      back_coef[p][cycle & CYC_MASK][i] = int'(sat_signed(longint'(value), BACK_COEF_W));
    end
  endfunction

  // filter output j over the port error, or over the shadow error
  function int back_filter(input int p, input int j, input bit shadow);
    longint sum;
    int     held;
    int     k;
    held = ((j >>> 1) + BACK_COEF_LAG) & CYC_MASK;
    sum  = 0;
    for (int i = 0; i < BACK_TAPS; i++) begin
      k    = (j + i - BACK_LEAD) & SYM_MASK;
      sum += longint'(back_coef[p][held][i]) * (shadow ? window.back_shadow[p][k] : back_err[p][k]);
    end
    return errq(int'(sum), BACK_OUT_SHIFT);
  endfunction

  function real back_filter_exact(input int p, input int j, input bit shadow);
    real sum;
    int  held;
    int  k;
    held = ((j >>> 1) + BACK_COEF_LAG) & CYC_MASK;
    sum  = 0.0;
    for (int i = 0; i < BACK_TAPS; i++) begin
      k    = (j + i - BACK_LEAD) & SYM_MASK;
      sum += real'(back_coef[p][held][i]) *
             (shadow ? window.back_shadow_exact[p][k] : back_exact[p][k]);
    end
    return sum / real'(1 << BACK_OUT_SHIFT);
  endfunction

  function bit back_filter_valid(input int p, input int j);
    for (int i = 0; i < BACK_TAPS; i++)
      if (!back_valid[p][(j + i - BACK_LEAD) & SYM_MASK]) return 0;
    return 1;
  endfunction

  // chain outputs the canceller regressors are moved by in this cycle
  function int regressor_offset();
    if (canc_uses_final()) return 2 + (tim.regressor_shift(cycle - BACK_DELAY) ? 1 : 0);
    return tim.regressor_shift(cycle) ? 1 : 0;
  endfunction

  // precursor taps held on the slave while the timing loop runs
  function bit ffe_tap_held(input int tap);
    return tap < FFE_PRE && !master && tim.enable_bit() && !tim.freeze_bit() &&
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
    int  lane;
    int  cls;
    int  canc_code;
    int  eq_code;
    int  regressor;
    real canc_exact;
    real eq_exact;
    real regr_exact;
    int  error_delay;
    int  chain_shift;
    bit  pair_ok;
    bit  canc_ok;
    bit  eq_ok;
    bit  skipped;
    canc_phase = (cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    canc_frame = (cycle - CANC_ERR_LAT) >>> PHASE_W;
    error_delay = tim.error_delay(cycle);
    chain_shift = regressor_offset();
    eq_phase   = cycle & (FRAME_CYCLES - 1);
    eq_frame   = (cycle - EQ_ERR_LAT) >>> PHASE_W;

    // access served in this slot
    if (access_serving) begin
      if (!access_write)
        access_rdata = get_coef(access_class, access_pair, access_path, access_tap);
      else push_write(access_class, access_pair, access_path, access_tap,
                      int'(sat_signed(longint'(access_wdata),
                                      stored_width(access_class, access_tap))));
    end

    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_ok = !freeze && !clip_open(p);
      record_back_coef(p);
      for (int par = 0; par < LANES; par++) begin
        // final error at the port, in every state
        m = (canc_err_aligned(p, par, skipped) - error_delay) & SYM_MASK;
        n = (2 * cycle + par) & SYM_MASK;
        back_err[p][n]   = errq(final_err[p][m], SLICER_ERR_SHIFT);
        back_exact[p][n] = err_value(final_err[p][m], SLICER_ERR_SHIFT);
        back_valid[p][n] = final_valid[p][m] && !skipped;
        window.take_port(p, par, back_err[p][n], back_exact[p][n]);

        // canceller error of the state held now
        canc_ok    = 0;
        canc_code  = 0;
        canc_exact = 0.0;
        if (train_state == ECHO_STATE || train_state == XTALK_STATE) begin
          n          = 2 * (cycle - CANC_ERR_LAT) + par - error_delay;
          canc_code  = errq(residual[p][n & SYM_MASK], ECHO_ERR_SHIFT);
          canc_exact = err_value(residual[p][n & SYM_MASK], ECHO_ERR_SHIFT);
          canc_ok    = 1;
        end else if (canc_uses_final()) begin
          n          = 2 * (cycle - BACK_DELAY) + par;
          canc_code  = back_filter(p, n, 0);
          canc_exact = back_filter_exact(p, n, 0);
          canc_ok    = back_filter_valid(p, n);
        end
        window.take_error(p, par, canc_code, canc_exact, canc_ok);
        canc_ok &= pair_ok;

        // dense echo and NEXT lanes
        for (int path = 0; path < CANC_PATHS; path++) begin
          cls = (path == 0) ? ECHO_CLASS : NEXT_CLASS;
          for (int b = 0; b < path_taps[path] / BLOCK_TAPS; b++) begin
            tap       = BLOCK_TAPS * b + 2 * canc_phase + par;
            lane      = (path == 0) ? LANE_BASE_ECHO + 2 * b + par :
                        LANE_BASE_NEXT + 2 * NEXT_BLOCKS_FULL * (path - 1) + 2 * b + par;
            regressor  = dac_code[path_source[p][path]][(canc_frame - b - chain_shift - 2) & FRAME_MASK];
            regr_exact = dac_exact[path_source[p][path]][(canc_frame - b - chain_shift - 2) & FRAME_MASK];
            lane_update(cls, p, (path == 0) ? 0 : path - 1, tap, canc_code, canc_exact, regressor,
                        regr_exact, lane, canc_ok && class_enabled(cls));
          end
        end

        // tentative error for the FFE and DFE
        n       = 2 * (cycle - EQ_ERR_LAT) + par;
        eq_code  = errq(tent_err[p][n & SYM_MASK], SLICER_ERR_SHIFT);
        eq_exact = err_value(tent_err[p][n & SYM_MASK], SLICER_ERR_SHIFT);
        eq_ok   = pair_ok && tent_valid[p][n & SYM_MASK];

        for (int b = 0; b < FFE_BLOCKS; b++) begin
          tap = BLOCK_TAPS * b + 2 * eq_phase + par;
          if (tap < FFE_TAPS)
            lane_update(FFE_CLASS, p, 0, tap, eq_code, eq_exact,
                        gained_code[p][(eq_frame - b) & FRAME_MASK],
                        gained_exact[p][(eq_frame - b) & FRAME_MASK], LANE_BASE_FFE + 2 * b + par,
                        eq_ok && class_enabled(FFE_CLASS) && !ffe_tap_held(tap));
        end

        tap       = 2 * eq_phase + par;
        if (tap == 0) tap = DFE_TAPS;
        regressor = (tap == DFE_TAPS) ? tent_t[p][(FRAME_SYMBOLS * (eq_frame - 1)) & SYM_MASK] :
                                        tent_t[p][(FRAME_SYMBOLS * eq_frame) & SYM_MASK];
        lane_update(DFE_CLASS, p, 0, tap, eq_code, eq_exact, regressor, real'(regressor),
                    LANE_BASE_DFE + par, eq_ok && class_enabled(DFE_CLASS));
      end
    end
  endfunction

  // writes of the read cycle two cycles back land at the end of this cycle
  function void apply_writes();
    int slot;
    int pair;
    int tap;
    int stored;
    slot = (cycle - LMS_WR_LAT) & 3;
    for (int w = 0; w < write_count[slot]; w++) begin
      pair   = write_pair[slot][w];
      tap    = write_tap[slot][w];
      stored = write_value[slot][w];
      case (write_class[slot][w])
        ECHO_CLASS: canc_coef[pair][0][tap] = stored;
        NEXT_CLASS: canc_coef[pair][1 + write_path[slot][w]][tap] = stored;
        FFE_CLASS:  ffe_coef[pair][tap] = stored;
        WINDOW_CLASS: window.set_coef(pair, tap, stored);
        FEXT_CLASS: fext.set_coef(pair, write_path[slot][w], tap, stored);
        default:    dfe_coef[pair][tap] = stored;
      endcase
    end
    write_count[slot] = 0;
  endfunction

  // ===========================================================================
  // Offset loop, AGC and clip windows
  // ===========================================================================
  function void stage_loops(input int p);
    int n;
    int sum;
    int z0;
    int z1;
    int level;
    bit agc_run;
    longint step_size;
    longint fine_gain;
    if (offset_on() && !freeze && !clip_open(p)) begin
      n   = 2 * (cycle - 2);
      sum = residual[p][n & SYM_MASK] + residual[p][(n + 1) & SYM_MASK];
      if (offset_shift > 0) sum += 1 << (offset_shift - 1);
      sum = sum >>> offset_shift;
      offset[p] = int'(sat_signed(longint'(offset[p]) + longint'(sum), OFFSET_W));
    end

    // level sum of the frame, taken only if the AGC runs in all its cycles
    n     = 2 * (cycle - 3);
    z0    = gained[p][n & SYM_MASK];
    z1    = gained[p][(n + 1) & SYM_MASK];
    level = ((z0 < 0) ? -z0 : z0) + ((z1 < 0) ? -z1 : z1);
    agc_run = agc_active() && !freeze && !clip_open(p);
    if (frame_phase() == 0) begin
      agc_sum[p]  = level;
      agc_full[p] = agc_run;
    end else begin
      agc_sum[p]  += level;
      agc_full[p] &= agc_run;
    end
    if (frame_phase() == FRAME_CYCLES - 1 && agc_full[p]) begin
      step_size = longint'(agc_sum[p] - AGC_TARGET) >>> agc_shift;
      if (!agc_fine()) step_size = step_size <<< GAIN_FRAC_BITS;
      fine_gain = (longint'(gain[p]) <<< GAIN_FRAC_BITS) + longint'(gain_frac[p]) - step_size;
      if (fine_gain < 0) fine_gain = 0;
      if (fine_gain > FINE_GAIN_MAX) fine_gain = FINE_GAIN_MAX;
      gain[p]      = int'(fine_gain >>> GAIN_FRAC_BITS);
      gain_frac[p] = int'(fine_gain) & ((1 << GAIN_FRAC_BITS) - 1);
    end

    n = 2 * (cycle - 1);
    clip_update(p, adc_hist[p][n & SYM_MASK], adc_hist[p][(n + 1) & SYM_MASK]);
  endfunction

  // registers loaded from the taps held now
  function void load_tap_registers(input int p);
    for (int path = 0; path < CANC_PATHS; path++)
      for (int i = 0; i < path_taps[path] / 2; i++)
        canc_sum[p][path][i] = (canc_coef[p][path][2 * i] >>> COEF_XFRAC) +
                               (canc_coef[p][path][2 * i + 1] >>> COEF_XFRAC);
    for (int k = 1; k <= DFE_TAPS; k++) dfe_held[p][k] = dfe_coef[p][k] >>> COEF_XFRAC;
  endfunction

  // ===========================================================================
  // One enabled cycle
  // ===========================================================================
  function void step(input int adc[4][2], input int dac[4][2]);
    int n;
    if (in_reset) begin
      valid_out = 0;
      return;
    end

    // flush: histories already hold the response to zero input
    if (flushing()) begin
      for (int p = 0; p < NUM_PAIRS; p++) load_gain(p, gain_init);
      valid_out = 0;
      end_of_cycle();
      return;
    end

    tim.hold_split(cycle);
    tim.detect(detector_terms(), terms_counted, terms_small);

    access_serving = access_busy && access_finish < 0 && store.clock_index >= access_first &&
                     access_reads_now();
    if (access_serving) access_finish = cycle + LMS_WR_LAT;
    store.begin_cycle();

    // receive path, downstream readers see the registers held now
    valid_out = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      stage_residual(p);
      stage_gain(p);
      stage_ffe(p);
      stage_tentative(p);
      fext.stage_line(p);
      stage_deskew(p);
      fext.stage_products(p);
      stage_final(p);
      stage_canceller(p);
      window.stage_engines(p);
    end
    stage_crossbar();
    stage_lms();
    window.stage_lms();
    fext.stage_lms();
    store.stage();
    access_serving = 0;
    mon.stage();

    // port words of this cycle
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        n = 2 * cycle + l;
        adc_hist[p][n & SYM_MASK] = sign_extend(adc[p][l], ADC_W);
        dac_hist[p][n & SYM_MASK] = sign_extend(dac[p][l], DAC_W);
        if (l == 0 && (n & (FRAME_SYMBOLS - 1)) == FRAME_SYMBOLS / 2) begin
          dac_code[p][(n >>> 4) & FRAME_MASK]  = regq(dac_hist[p][n & SYM_MASK], CANC_REG_SHIFT);
          dac_exact[p][(n >>> 4) & FRAME_MASK] = regr_value(dac_hist[p][n & SYM_MASK],
                                                            CANC_REG_SHIFT);
        end
      end

    for (int p = 0; p < NUM_PAIRS; p++) begin
      stage_loops(p);
      load_tap_registers(p);
    end
    window.end_of_cycle();
    apply_writes();
    if (access_busy && access_finish == cycle) finish_access(0);

    for (int p = 0; p < NUM_PAIRS; p++) lfsr[p] = lfsr_next(lfsr[p]);
    tim.end_cycle();
    end_of_cycle();
    mon.after_cycle();
  endfunction

  // end of every clock cycle, enabled or not, after the writes of that clock
  function void end_of_clock();
    clear_status_set_now();
    window.end_of_clock();
    mon.end_of_clock();
    tim.end_of_clock();
    store.end_of_clock();
    state_changed_now = 0;
  endfunction

  // ===========================================================================
  // Output ports and probes
  // ===========================================================================
  function bit out_valid();
    return valid_out;
  endfunction

  function int out_soft(int lane_out, int l);
    return lane_soft[lane_out][l];
  endfunction

  function int out_hard(int lane_out, int l);
    return lane_hard[lane_out][l];
  endfunction

  function int slicer_error(int pair, int l);
    return pair_err[pair][l];
  endfunction

  function int state();
    return train_state;
  endfunction

  function int phi();
    return frame_phase();
  endfunction

endclass
