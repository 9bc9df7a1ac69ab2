// =============================================================================
// apd_test.svh : top-level test sequences
// =============================================================================

class apd_test;
  localparam int     RESET_CYCLES = 8;
  localparam longint CYCLE_LIMIT  = 64'd4_000_000;

  virtual apd_if vif;
  apd_env        env;
  string         test_name;
  longint        seed;
  int            echo_taps;
  int            next_taps;
  int            walk_frames;      // frames between coefficient walk reports, 0 off

  function new(virtual apd_if vif, string test_name, longint seed, int echo_taps, int next_taps);
    this.vif       = vif;
    this.test_name = test_name;
    this.seed      = seed;
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    env = new(test_name, seed, echo_taps, next_taps, test_name == "accuracy" || test_name == "tim_half" ||
              test_name == "tim_half_ui" || $test$plusargs("REAL_MODEL"));
    walk_frames = plusarg_int("PROBE_WALK", 0);
    walk_clear();
    env.hard_reset(RESET_CYCLES);
  endfunction

  // pins before the first clock edge
  function void init_pins();
    vif.rst_n   = 1'b0;
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
    vif.adc     = '0;
    vif.dac     = '0;
  endfunction

  task run_test();
    init_pins();
    case (test_name)
      "cold_start":  test_cold_start();
      "reset_hard":  test_reset_hard();
      "reset_soft":  test_reset_soft();
      "apb_regs":    test_apb_regs();
      "clip_burst":  test_clip_burst();
      "coef_sat":    test_coef_sat();
      "coef_access": test_coef_access();
      "cadence":     test_cadence();
      "latency":     test_latency();
      "accuracy":    test_accuracy();
      "convergence": test_convergence();
      "window_manual":     test_window_manual();
      "window_cold_start": test_window_cold_start();
      "window_move":       test_window_move();
      "window_meet":       test_window_meet();
      "window_reset":      test_window_reset();
      "fext_entry":        test_fext_entry();
      "fext_skew":         test_fext_skew();
      "fext_deskew":       test_fext_deskew();
      "fext_clip":         test_fext_clip();
      "fext_access":       test_fext_access();
      "mon_skew_swap":     test_mon_skew_swap();
      "mon_errors":        test_mon_errors();
      "mon_mse":           test_mon_mse();
      "tim_step":          test_tim_step();
      "tim_wrap":          test_tim_wrap();
      "tim_half":          test_tim_half();
      "tim_half_ui":       test_tim_half_ui();
      "tim_slave":         test_tim_slave();
      "tim_reset":         test_tim_reset();
      "tim_reset_master":  test_tim_reset_master();
      "agc_slave":         test_agc_slave();
      "agc_master":        test_agc_master();
      "retrain":           test_retrain();
      "save_window":       test_save_window();
      "save_soft_reset":   test_save_soft_reset();
      "save_empty":        test_save_empty();
      "save_reset_access": test_save_reset_access();
      "save_coef":         test_save_coef();
      "soft_scale":        test_soft_scale();
      "restart_same":      test_restart_same();
      "restart_bank":      test_restart_bank();
      "restore_access":    test_restore_access();
      "retrain_loop":      test_retrain_loop();
      "s5_lane_delay":     test_s5_lane_delay();
      "t5_far_in_span":    test_t5_far_in_span();
      "tim_step_frame":    test_tim_step_frame();
      "tim_drift":         test_tim_drift();
      "window_top":        test_window_top();
      "retrain_tim_loop":  test_retrain_tim_loop();
      "retrain_tim_walk":  test_retrain_tim_walk();
      "retrain_slave":     test_retrain_slave();
      "retrain_slave_5g":  test_retrain_slave_5g();
      "retrain_slave_train": test_retrain_slave_train();
      "ref_lock", "ref_jump", "ref_wrong_poly", "ref_retrain", "ref_soft_reset", "ref_clip",
      "ready_late", "ready_never", "ready_export", "gate_step", "ref_start", "ref_lock_max_rate",
      "ref_lock_after_clip": run_ref_test();
      default: $fatal(1, "FAIL %s seed %0d cycle 0: unknown test", test_name, seed);
    endcase
    env.sb.summary();
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  function void sample_pins();
    env.out_strobe  = vif.sym_strobe;
    env.out_valid   = vif.soft_valid;
    env.out_pi_code = int'(vif.pi_code);
    env.out_prdata  = vif.prdata;
    env.out_pready  = vif.pready;
    env.out_pslverr = vif.pslverr;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        env.out_soft[p][l] = int'($signed(vif.soft_word[p][l]));
        env.out_hard[p][l] = int'(vif.hard[p][l]);
      end
  endfunction

  task drive_pins();
    vif.rst_n   <= env.rst_n;
    vif.psel    <= env.apb.psel;
    vif.penable <= env.apb.penable;
    vif.pwrite  <= env.apb.pwrite;
    vif.paddr   <= env.apb.paddr;
    vif.pwdata  <= env.apb.pwdata;
    vif.pstrb   <= env.apb.pstrb;
    vif.pprot   <= env.apb.pprot;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        vif.adc[p][l] <= ADC_W'(env.adc[p][l]);
        vif.dac[p][l] <= DAC_W'(env.dac[p][l]);
      end
  endtask

  task tick();
    @(posedge vif.clk);
    sample_pins();
    env.clock();
    env.sb.model.end_of_clock();
    if (track_on) track_step();
    drive_pins();
    if (walk_frames > 0 && env.sb.use_real) walk_probe();
    if (env.cycle > CYCLE_LIMIT) env.sb.fail(env.cycle, "cycle budget", "test end", "still running");
  endtask

  // ===========================================================================
  // Probe: coefficient walk of the bit-exact model against the real-valued one
  // ===========================================================================
  // Both models see the same words, so their coefficient difference is what
  // the fixed-point arithmetic adds. Each report gives, per pair and canceller
  // path, the rms of that difference and of each model against the channel in
  // filter LSBs, the rms of the difference per tap over the taps that the
  // channel leaves below 2 LSBs, and the residual of both models over the
  // interval, as tim_echo_residual measures it.
  real    walk_fixed  [NUM_PAIRS];
  real    walk_real   [NUM_PAIRS];
  real    walk_echo   [NUM_PAIRS];

  function void walk_clear();
    foreach (walk_echo[p]) begin
      walk_fixed[p] = 0.0;
      walk_real[p]  = 0.0;
      walk_echo[p]  = 0.0;
    end
  endfunction

  function real channel_tap(int p, int path, int k);
    int q;
    if (path == 0) return (k < echo_taps) ? env.channel.echo_at_lag(p, k) * real'(1 << CANC_COEF_FRAC) : 0.0;
    q = disturber(p, path - 1);
    return (k < next_taps) ? env.channel.next_at_lag(q, p, k) * real'(1 << CANC_COEF_FRAC) : 0.0;
  endfunction

  function void walk_probe();
    if (env.out_strobe && env.enabled > 2)
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          int  n;
          real echo;
          real fixed_res;
          real real_res;
          n         = 2 * (env.sb.model.cycle - 2) + l;
          echo      = env.channel.echo_part[p][(n + env.time_at_e0) & (apd_channel::HIST - 1)] +
                      env.afe.offset[p];
          fixed_res = echo - real'(env.sb.model.adc_hist[p][n & 255]) +
                      real'(env.sb.model.residual[p][n & 255]) / 64.0;
          real_res  = echo - env.sb.real_model.adc_hist[p][n & 255] +
                      env.sb.real_model.residual[p][n & 255] / 64.0;
          walk_fixed[p] += fixed_res * fixed_res;
          walk_real[p]  += real_res * real_res;
          walk_echo[p]  += echo * echo;
        end
    if (env.cycle % (walk_frames * FRAME_CYCLES) != 0) return;

    for (int p = 0; p < NUM_PAIRS; p++) begin
      string line;
      line = $sformatf("WALK cycle %0d state %0d pair %0d: residual %0.2f / %0.2f dB below the echo,",
                       env.cycle, env.model_state, p,
                       10.0 * $log10(walk_echo[p] / (walk_fixed[p] + 1.0e-30)),
                       10.0 * $log10(walk_echo[p] / (walk_real[p] + 1.0e-30)));
      line = {line, $sformatf(" offset %0d / %0.1f, gain %0d / %0.1f", env.sb.model.offset[p],
                              env.sb.real_model.offset[p], env.sb.model.gain[p], env.sb.real_model.gain[p])};
      line = {line, $sformatf(", FFE taps 3 to 5 %0.3f %0.3f %0.3f / %0.3f %0.3f %0.3f",
                              real'(env.sb.model.ffe_coef[p][3]) / FFE_STORED_SCALE,
                              real'(env.sb.model.ffe_coef[p][4]) / FFE_STORED_SCALE,
                              real'(env.sb.model.ffe_coef[p][5]) / FFE_STORED_SCALE,
                              env.sb.real_model.ffe_coef[p][3] / FFE_STORED_SCALE,
                              env.sb.real_model.ffe_coef[p][4] / FFE_STORED_SCALE,
                              env.sb.real_model.ffe_coef[p][5] / FFE_STORED_SCALE)};
      for (int path = 0; path < 4; path++) begin
        int  taps;
        real diff;
        real fixed_err;
        real real_err;
        real quiet;
        int  quiet_taps;
        taps       = (path == 0) ? echo_taps : next_taps;
        diff       = 0.0;
        fixed_err  = 0.0;
        real_err   = 0.0;
        quiet      = 0.0;
        quiet_taps = 0;
        for (int k = 0; k < taps; k++) begin
          real fixed_tap;
          real real_tap;
          real truth;
          fixed_tap  = real'(env.sb.model.canc_coef[p][path][k]) / real'(1 << COEF_XFRAC);
          real_tap   = env.sb.real_model.canc_coef[p][path][k] / real'(1 << COEF_XFRAC);
          truth      = channel_tap(p, path, k);
          diff      += (fixed_tap - real_tap) ** 2;
          fixed_err += (fixed_tap - truth) ** 2;
          real_err  += (real_tap - truth) ** 2;
          if (truth < 2.0 && truth > -2.0) begin
            quiet += (fixed_tap - real_tap) ** 2;
            quiet_taps++;
          end
        end
        line = {line, $sformatf(" | path %0d: walk %0.2f, bit-exact %0.2f, real %0.2f, quiet walk %0.2f (%0d taps)",
                                path, $sqrt(diff / taps), $sqrt(fixed_err / taps), $sqrt(real_err / taps),
                                (quiet_taps > 0) ? $sqrt(quiet / quiet_taps) : 0.0, quiet_taps)};
      end
      $display("%s", line);
    end
    walk_clear();
  endfunction

  task run(longint cycles);
    repeat (cycles) tick();
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  task apb_access(apd_apb_txn txn);
    txn.prot = 3'(env.rng_test.range(0, 7));
    env.apb.push(txn);
    while (!txn.done) tick();
  endtask

  task write_reg(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF,
                 int expect_err = -1);
    apd_apb_txn txn;
    txn = new(1'b1, addr, data, strb, 3'b000, expect_err);
    apb_access(txn);
  endtask

  task read_reg(int unsigned addr, output int unsigned data, input int expect_err = -1);
    apd_apb_txn txn;
    txn = new(1'b0, addr, 0, 4'h0, 3'b000, expect_err);
    apb_access(txn);
    data = txn.rdata;
  endtask

  // COEF_ADDR word of the interface table
  function int unsigned coef_address(int cls, int pair, int path, int tap);
    return (cls << 16) | (pair << 12) | (path << 10) | tap;
  endfunction

  task read_coef(int cls, int pair, int path, int tap, output int value,
                 input int expect_err = -1);
    int unsigned data;
    write_reg(REG_COEF_ADDR, coef_address(cls, pair, path, tap));
    read_reg(REG_COEF_DATA, data, expect_err);
    value = int'(data);
  endtask

  task write_coef(int cls, int pair, int path, int tap, int value,
                  int expect_err = -1);
    write_reg(REG_COEF_ADDR, coef_address(cls, pair, path, tap));
    write_reg(REG_COEF_DATA, value, 4'hF, expect_err);
  endtask

  // ===========================================================================
  // Common sequences
  // ===========================================================================
  task wait_state(int state, longint limit);
    longint start;
    start = env.cycle;
    while (env.model_state != state) begin
      tick();
      if (env.cycle - start > limit)
        env.sb.fail(env.cycle, "training state", $sformatf("%0d", state),
                    $sformatf("%0d", env.model_state));
    end
  endtask

  task wait_live();
    while (!env.live() || env.enabled <= 0) tick();
  endtask

  // ===========================================================================
  // Training settings
  // ===========================================================================
  // step shifts per class: train, track
  localparam int MU_ECHO_TRACK   = 5;
  localparam int MU_NEXT_TRACK   = 5;
  localparam int MU_FFE_TRAIN    = 0;
  localparam int MU_FFE_TRACK    = 3;
  localparam int MU_DFE_TRAIN    = 0;
  localparam int MU_DFE_TRACK    = 4;
  localparam int STEP_TRAIN_RESET = 8;
  localparam int STEP_TRACK_RESET = 12;
  localparam int AGC_SHIFT       = 8;
  localparam int AGC_DWELL       = 128;

  // dwell frames of silent, echo-only, crosstalk and equalizer
  localparam int DWELL_SILENT    = 8;
  localparam int DWELL_ECHO      = 700;
  localparam int DWELL_XTALK     = 600;
  localparam int DWELL_EQUALIZER = 2500;

  localparam int CANC_TAPS_FAST  = 128;
  localparam int DATA_LEAD_CYCLES = 64;
  localparam int SLICER_LAG      = 6;
  // windows of 4096 symbols averaged for the convergence figure
  localparam int SMOOTH_WINDOWS  = 4;
  // below this the real-valued reference decides no better than chance
  localparam real REAL_SNR_VALID = 27.0;
  // symbol error rate of a link that a target figure counts on
  localparam real LINK_ERROR_LIMIT = 1.0e-3;
  localparam int CANC_SHIFT_SLOW = 2;
  localparam int EXPORT_CYCLES   = 400;
  localparam int DATA_CYCLES     = 8000;
  localparam int STATE_LIMIT     = 200000;

  // The LEAK field is 0 (off) unless a test asks for it. +LEAK_CLASSES (hex,
  // bit c for class c) keeps it off every class outside the mask.
  function int unsigned step_word(int train, int track, int cls = -1);
    int unsigned mask;
    int          leak;
    mask = '1;
    void'($value$plusargs("LEAK_CLASSES=%h", mask));
    leak = (cls < 0 || mask[cls]) ? plusarg_int("LEAK", 0) : 0;
    return (leak << 16) | (track << 8) | train;
  endfunction

  // The LMS of one pair's cancellers is mean-square stable only while
  // mu x^2 N stays well below 2 per frame, so the full-size cancellers train
  // with a shift of 2 and the echo-only and crosstalk states dwell 4 times
  // longer. The equalizer dwell takes a further scale for the target runs.
  function int canc_train_shift();
    return (echo_taps + OTHER_PAIRS * next_taps > CANC_TAPS_FAST) ? CANC_SHIFT_SLOW : 0;
  endfunction

  task program_training(int equalizer_scale = 1);
    int echo_mu;
    int next_mu;
    int ffe_mu;
    int dfe_mu;
    int canc_dwell;
    canc_dwell = 1 << canc_train_shift();
    echo_mu = step_word(plusarg_int("MU_ECHO_TRAIN", canc_train_shift()),
                        plusarg_int("MU_ECHO_TRACK", MU_ECHO_TRACK), CLASS_ECHO);
    next_mu = step_word(plusarg_int("MU_NEXT_TRAIN", canc_train_shift()),
                        plusarg_int("MU_NEXT_TRACK", MU_NEXT_TRACK), CLASS_NEXT);
    ffe_mu  = step_word(plusarg_int("MU_FFE_TRAIN", MU_FFE_TRAIN), plusarg_int("MU_FFE_TRACK", MU_FFE_TRACK),
                        CLASS_FFE);
    dfe_mu  = step_word(plusarg_int("MU_DFE_TRAIN", MU_DFE_TRAIN), plusarg_int("MU_DFE_TRACK", MU_DFE_TRACK),
                        CLASS_DFE);
    write_reg(REG_STEP + 4 * CLASS_ECHO, echo_mu);
    write_reg(REG_STEP + 4 * CLASS_NEXT, next_mu);
    write_reg(REG_STEP + 4 * CLASS_FFE,  ffe_mu);
    write_reg(REG_STEP + 4 * CLASS_DFE,  dfe_mu);

    // with a class mask the window and FEXT classes keep their reset steps
    // and take the leak as well
    if ($test$plusargs("LEAK_CLASSES")) begin
      write_reg(REG_STEP + 4 * CLASS_WINDOW, step_word(STEP_TRAIN_RESET, STEP_TRACK_RESET, CLASS_WINDOW));
      write_reg(REG_STEP + 4 * CLASS_FEXT,   step_word(STEP_TRAIN_RESET, STEP_TRACK_RESET, CLASS_FEXT));
    end
    write_reg(REG_AGC_CTRL, agc_ctrl_word(plusarg_int("AGC_DWELL", AGC_DWELL), plusarg_int("AGC_SHIFT", AGC_SHIFT)));
    write_reg(REG_DWELL + 4 * ST_ECHO,      plusarg_int("DWELL_ECHO", DWELL_ECHO * canc_dwell));
    write_reg(REG_DWELL + 4 * ST_XTALK,     plusarg_int("DWELL_XTALK", DWELL_XTALK * canc_dwell));
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, plusarg_int("DWELL_EQUALIZER", DWELL_EQUALIZER * equalizer_scale));
    write_reg(REG_DWELL + 4 * ST_SILENT,    DWELL_SILENT);
  endtask

  // AGC_CTRL with RESTART at its reset value unless +AGC_RESTART names another
  function int unsigned agc_ctrl_word(int dwell, int shift);
    return (dwell << AGC_DWELL_LSB) | (plusarg_int("AGC_RESTART", AGC_RESTART_RESET) << AGC_RESTART_LSB) | shift;
  endfunction

  function real plusarg_real(string name, real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task setup_channel(real default_length);
    env.channel.length_m      = plusarg_real("LENGTH", default_length);
    env.channel.noise_nominal = plusarg_real("NOISE", env.channel.noise_nominal);
    env.channel.fext_loss_db  = plusarg_real("FEXT_DB", 0.0);
    env.channel.reflection_count = plusarg_int("REFLECTIONS", 0);

    // +CLEAN_FAR=1 swaps the cable for the raised-cosine far end. +FAR_PHASE
    // places the partner's symbol centres that fraction of a UI ahead of the
    // sampling phase at phase count zero, which the slave holds until the
    // partner starts in the equalizer state.
    env.channel.clean_far = plusarg_int("CLEAN_FAR", env.channel.clean_far);
    env.afe.far_offset    = plusarg_real("FAR_PHASE", env.afe.far_offset);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.channel.hybrid_rejection_db[p] = plusarg_real("HYBRID_DB", env.channel.hybrid_rejection_db[p]);
      for (int q = 0; q < NUM_PAIRS; q++)
        env.channel.next_loss_db[q][p] = plusarg_real("NEXT_DB", env.channel.next_loss_db[q][p]);
    end
    env.build_channel();
  endtask

  // DFE taps of every pair to the partner's precoder
  task export_dfe();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int taps [DFE_TAPS];
      for (int k = 1; k <= DFE_TAPS; k++) begin
        int unsigned data;
        read_reg(REG_DFE_TAP + 4 * (DFE_TAPS * p + k - 1), data, 0);
        taps[k-1] = int'(data);
      end
      env.partner.set_thp(env.channel.pair_source[p], taps);
      $display("DFE pair %0d taps %0d %0d %0d %0d %0d %0d %0d %0d", p, taps[0], taps[1], taps[2],
               taps[3], taps[4], taps[5], taps[6], taps[7]);
    end
  endtask

  // Data mode by schedule at a known frame boundary, so the partner's first
  // THP symbol reaches the tentative slicer in the first data-state cycle.
  // The slicer of cycle E + 1 works on the ADC words of cycle E - 6.
  task go_data();
    longint boundary;
    boundary = env.enabled + DATA_LEAD_CYCLES;
    boundary += (FRAME_CYCLES - 1) - (boundary % FRAME_CYCLES);
    env.partner_data_time = env.time_at_e0 + 2 * (boundary - SLICER_LAG) - FAR_PRE;
    write_reg(REG_SCHED_SYMBOL, 32'(2 * boundary));
    write_reg(REG_SCHED_CTRL, SCHED_ARMED | ST_DATA);
    wait_state(ST_DATA, (2 * DATA_LEAD_CYCLES) << env.sb.model.mode_active);
    if (env.enabled != boundary + 1)
      env.sb.fail(env.cycle, "schedule to data mode taken at enabled cycle",
                  $sformatf("%0d", boundary), $sformatf("%0d", env.enabled - 1));
  endtask

  // cold start to data mode and symbol check
  task train_to_data(int dwell_scale, longint data_cycles);
    program_training(dwell_scale);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * dwell_scale);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    run(data_cycles);
  endtask

  // Upper bounds of the data-mode symbol error rate at 95 % confidence, per
  // pair and over the link
  task report_bound(real limit);
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("SER bound pair %0d: %0d errors in %0d symbols, rate below %0.2e at 95 %% confidence", p,
               env.meter.errors[p], env.meter.symbols[p],
               apd_measure::error_bound(env.meter.errors[p], env.meter.symbols[p]));
    $display("SER bound link: %0d errors in %0d symbols, rate below %0.2e at 95 %% confidence, limit %0.0e",
             env.meter.total_errors(), env.meter.total_symbols(),
             apd_measure::error_bound(env.meter.total_errors(), env.meter.total_symbols()), limit);
  endtask

  // a target figure only counts on a link that carries data
  task check_link_up();
    if (env.meter.total_errors() * 1000 > env.meter.total_symbols())
      env.sb.fail(env.cycle, "data-mode symbol error rate of the measured link", "below 1e-3",
                  $sformatf("%0d of %0d", env.meter.total_errors(), env.meter.total_symbols()));
  endtask

  // the data check that ends the interval from here on allows no error
  function void expect_clean();
    env.meter.stop_on_error = 1'b1;
  endfunction

  task report_symbols(bit must_be_clean);
    longint errors;
    longint symbols;
    env.meter.stop_on_error = 1'b0;
    errors  = env.meter.total_errors();
    symbols = env.meter.total_symbols();
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("SER pair %0d: %0d errors in %0d symbols", p, env.meter.errors[p], env.meter.symbols[p]);
    if (symbols == 0)
      env.sb.fail(env.cycle, "data-mode symbols", "some symbols checked", "none");
    if (must_be_clean && errors != 0)
      env.sb.fail(env.meter.first_error_cycle, "data-mode symbol errors", "0",
                  $sformatf("%0d of %0d", errors, symbols));
  endtask

  // ===========================================================================
  // Cold start through every state on a short or long channel
  // ===========================================================================
  task test_cold_start();
    setup_channel(100.0);
    wait_live();
    train_to_data(1, plusarg_int("DATA_CYCLES", DATA_CYCLES));
    expect_clean();
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Hard reset in mid-traffic, access in the first cycle after it
  // ===========================================================================
  task test_reset_hard();
    int unsigned data;
    apd_apb_txn  first;
    setup_channel(50.0);
    wait_live();
    program_training();
    wait_state(ST_XTALK, STATE_LIMIT);
    run(env.rng_test.range(100, 900));

    // reset with a read queued behind it
    env.hard_reset(env.rng_test.range(1, 6));
    first = new(1'b0, REG_AGC_CTRL, 0, 4'h0, 3'b000, 0);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle), $sformatf("cycle %0d", first.access_cycle - 1));
    if (first.rdata != AGC_CTRL_RESET_VALUE)
      env.sb.fail(first.end_cycle, "first access after hard reset",
                  $sformatf("AGC_CTRL 0x%08h", AGC_CTRL_RESET_VALUE), $sformatf("0x%08h", first.rdata));

    // every register at its reset value, then retrain
    foreach (env.regmap.regs[i])
      if (env.regmap.regs[i].access != ACC_COEF) begin
        read_reg(env.regmap.regs[i].addr, data, 0);
        if (env.regmap.regs[i].reset_known && data != env.regmap.regs[i].reset)
          env.sb.fail(env.cycle, $sformatf("reset value of 0x%03h", env.regmap.regs[i].addr),
                      $sformatf("0x%08h", env.regmap.regs[i].reset), $sformatf("0x%08h", data));
      end
    program_training();
    wait_state(ST_XTALK, STATE_LIMIT);
    run(2000);
  endtask

  // ===========================================================================
  // Soft reset in mid-traffic, access in the first cycle after it
  // ===========================================================================
  task test_reset_soft();
    int unsigned data;
    int          value;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    setup_channel(50.0);
    wait_live();
    program_training();
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    run(env.rng_test.range(100, 900));

    write_reg(REG_CTRL, CTRL_SOFT_RST);
    run(env.rng_test.range(0, 20));
    read_reg(REG_DWELL + 4 * ST_ECHO, data, 0);
    if (data != DWELL_ECHO)
      env.sb.fail(env.cycle, "DWELL1 kept through soft reset", $sformatf("%0d", DWELL_ECHO),
                  $sformatf("%0d", data));
    read_reg(REG_STATE, data, 0);
    read_coef(CLASS_ECHO, 0, 0, 3, value, 1);

    // release, with a coefficient read queued right behind it
    first = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, 1);
    release_txn = new(1'b1, REG_CTRL, 0, 4'hF, 3'b000, 0);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    read_reg(REG_STATE, data, 0);
    if (!(data & STATE_FLUSH))
      env.sb.fail(env.cycle, "STATE.FLUSH after soft reset", "1", "0");
    read_reg(REG_CLIP_COUNT, data, 0);

    // the retained dwell timers retrain the link
    wait_state(ST_XTALK, STATE_LIMIT);
    run(2000);
  endtask

  // ===========================================================================
  // Register file: reset values, access types, PSTRB and PSLVERR
  // ===========================================================================
  task test_apb_regs();
    int unsigned data;
    int unsigned shadow [int unsigned];
    int unsigned unmapped [] = '{12'h01C, 12'h038, 12'h03C, 12'h058, 12'h05C, 12'h094, 12'h098,
                                 12'h09C, 12'h0C8, 12'h0FC, 12'h218, 12'h23C, 12'h25C, 12'h270,
                                 12'h33C, 12'h3D4, 12'h3FC, 12'h400, 12'hFFC, 12'h006};
    setup_channel(10.0);
    env.auto_tx = 1'b0;

    // reset values, read while the flush runs and after it
    foreach (env.regmap.regs[i]) begin
      reg_desc_t desc;
      desc = env.regmap.regs[i];
      if (desc.access == ACC_COEF) begin
        read_reg(desc.addr, data, 1);
        continue;
      end
      read_reg(desc.addr, data, 0);
      if (desc.reset_known && data != desc.reset)
        env.sb.fail(env.cycle, $sformatf("reset value of 0x%03h", desc.addr),
                    $sformatf("0x%08h", desc.reset), $sformatf("0x%08h", data));
      shadow[desc.addr] = data;
    end
    wait_live();

    // unmapped and unaligned addresses
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], data, 1);
      write_reg(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end

    // read-only registers refuse writes and keep their value
    foreach (env.regmap.regs[i])
      if (env.regmap.regs[i].access == ACC_RO && env.rng_test.range(0, 3) == 0)
        write_reg(env.regmap.regs[i].addr, env.rng_test.next(), 4'hF, 1);
    read_reg(REG_ID, data, 0);
    if (data != ID_VALUE) env.sb.fail(env.cycle, "ID after a write", $sformatf("0x%08h", ID_VALUE),
                                      $sformatf("0x%08h", data));

    // read-write registers with random data and byte strobes
    for (int round = 0; round < 6; round++)
      foreach (env.regmap.regs[i]) begin
        reg_desc_t   desc;
        int unsigned wdata;
        bit [3:0]    strb;
        int unsigned byte_mask;
        int unsigned expected;
        desc = env.regmap.regs[i];
        if (desc.access != ACC_RW) continue;
        wdata = env.rng_test.next();
        strb  = 4'(env.rng_test.range(0, 15));
        // no soft reset, mode change, command or schedule here
        if (desc.addr == REG_CTRL)       wdata &= ~(CTRL_SOFT_RST | 32'h0000_000C);
        if (desc.addr == REG_CMD)        wdata &= ~CMD_GO;
        if (desc.addr == REG_SCHED_CTRL) wdata &= ~SCHED_ARMED;
        if (desc.addr == REG_STORE_CMD)  wdata &= ~SAVE_GO;
        if (desc.addr == REG_COEF_ADDR)  continue;
        // no placer run or window command, and a lag write is a placement
        if (desc.addr == REG_PLACER_CTRL) wdata &= ~PLACER_ENABLE;
        if (desc.addr == REG_WIN_CMD)     wdata &= ~WIN_CMD_GO;
        if (is_win_lag_reg(desc.addr))    continue;
        // a step request clears when taken, so it has no plain readback
        if (desc.addr == REG_TIM_STEP)    continue;
        byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        // read-only fields of a read-write register keep their value
        expected  = (((shadow[desc.addr] & ~byte_mask) | (wdata & byte_mask)) & desc.mask) |
                    (shadow[desc.addr] & ~desc.mask);
        write_reg(desc.addr, wdata, strb, 0);
        read_reg(desc.addr, data, 0);
        if (data != expected)
          env.sb.fail(env.cycle, $sformatf("readback of 0x%03h after strobe %b", desc.addr, strb),
                      $sformatf("0x%08h", expected), $sformatf("0x%08h", data));
        shadow[desc.addr] = data;
      end

    // a lag write is taken at the next frame boundary, clamped to 1000
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int unsigned lag;
      lag = env.rng_test.range(0, 1023);
      write_reg(win_lag_reg(p, p), lag, 4'hF, 0);
      run(2 * FRAME_CYCLES);
      read_reg(win_lag_reg(p, p), data, 0);
      if (data != ((lag > 1000) ? 1000 : lag))
        env.sb.fail(env.cycle, $sformatf("WIN_LAG%0d_%0d after a write of %0d", p, p, lag),
                    $sformatf("%0d", (lag > 1000) ? 1000 : lag), $sformatf("%0d", data));
    end

    // COEF_ADDR keeps only its fields
    write_reg(REG_COEF_ADDR, 32'hFFFF_FFFF, 4'hF, 0);
    read_reg(REG_COEF_ADDR, data, 0);
    if (data != 32'h0007_3FFF)
      env.sb.fail(env.cycle, "COEF_ADDR fields", "0x00073fff", $sformatf("0x%08h", data));

    // STATUS is write-one-to-clear
    write_reg(REG_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
    read_reg(REG_STATUS, data, 0);
    if (data != 0) env.sb.fail(env.cycle, "STATUS after W1C", "0", $sformatf("0x%08h", data));

    // a command for state 7 sets CMD_ERR
    write_reg(REG_CMD, CMD_GO | 3'd7, 4'hF, 0);
    run(16);
    read_reg(REG_STATUS, data, 0);
    if (!(data & STATUS_CMD_ERR))
      env.sb.fail(env.cycle, "STATUS.CMD_ERR after a command for state 7", "1", "0");
    write_reg(REG_STATUS, STATUS_CMD_ERR, 4'h4, 0);
    read_reg(REG_STATUS, data, 0);
    if (data & STATUS_CMD_ERR) env.sb.fail(env.cycle, "STATUS.CMD_ERR after W1C", "0", "1");
    run(64);
  endtask

  // ===========================================================================
  // ADC clipping burst
  // ===========================================================================
  task test_clip_burst();
    localparam int WINDOW = 200;
    int unsigned count_before [NUM_PAIRS];
    int unsigned data;
    int unsigned offset_a;
    int unsigned offset_b;
    int          tap_a;
    int          tap_b;
    int          pair;
    int          burst;
    int          tb_before;
    setup_channel(30.0);
    wait_live();
    program_training();
    write_reg(REG_CLIP_WINDOW, WINDOW);
    wait_state(ST_ECHO, STATE_LIMIT);
    run(2000);

    pair  = env.rng_test.range(0, NUM_PAIRS - 1);
    burst = env.rng_test.range(3, 12);
    // offsets held by FREEZE, then running
    write_reg(REG_CTRL, CTRL_FREEZE);
    run(4);
    for (int p = 0; p < NUM_PAIRS; p++) read_reg(REG_OFFSET + 4 * p, data, 0);
    write_reg(REG_CTRL, 0);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_reg(REG_CLIP_COUNT + 4 * p, count_before[p], 0);
      read_reg(REG_OFFSET + 4 * p, data, 0);
    end
    read_reg(REG_STATUS, data, 0);
    tb_before = env.clip_cycles[pair];
    env.afe.clip_burst(pair, burst, env.rng_test.coin() ? 1 : -1);
    run(burst + 4);

    // the offset loop and the pair's own taps hold while the window is open
    read_reg(REG_OFFSET + 4 * pair, offset_a, 0);
    read_coef(CLASS_ECHO, pair, 0, 5, tap_a);
    run(40);
    read_reg(REG_OFFSET + 4 * pair, offset_b, 0);
    read_coef(CLASS_ECHO, pair, 0, 5, tap_b);
    if (offset_a != offset_b)
      env.sb.fail(env.cycle, "offset inside the clip window", $sformatf("0x%08h", offset_a),
                  $sformatf("0x%08h", offset_b));
    if (tap_a != tap_b)
      env.sb.fail(env.cycle, "echo tap inside the clip window", $sformatf("%0d", tap_a),
                  $sformatf("%0d", tap_b));

    // counter and sticky bit, then W1C
    read_reg(REG_CLIP_COUNT + 4 * pair, data, 0);
    if (data != count_before[pair] + (env.clip_cycles[pair] - tb_before))
      env.sb.fail(env.cycle, $sformatf("CLIP_COUNT%0d", pair),
                  $sformatf("%0d", count_before[pair] + (env.clip_cycles[pair] - tb_before)),
                  $sformatf("%0d", data));
    if (env.clip_cycles[pair] - tb_before != burst)
      $display("NOTE clip burst of %0d cycles gave %0d rail cycles", burst, env.clip_cycles[pair] - tb_before);
    read_reg(REG_STATUS, data, 0);
    if (!data[pair]) env.sb.fail(env.cycle, "STATUS.CLIP sticky bit", "1", "0");
    write_reg(REG_STATUS, 1 << pair, 4'h1, 0);
    read_reg(REG_STATUS, data, 0);
    run(WINDOW + 100);

    // adaptation resumes after the window
    read_reg(REG_OFFSET + 4 * pair, offset_b, 0);
    run(2000);
  endtask

  // ===========================================================================
  // Coefficient saturation at both limits
  // ===========================================================================
  function int stored_width(int cls, int tap);
    case (cls)
      CLASS_ECHO: return canc_coef_w(1'b0, tap) + COEF_XFRAC;
      CLASS_NEXT: return canc_coef_w(1'b1, tap) + COEF_XFRAC;
      CLASS_FFE:  return FFE_COEF_W + COEF_XFRAC;
      default:    return DFE_COEF_W + COEF_XFRAC;
    endcase
  endfunction

  task test_coef_sat();
    localparam int PUSH_TAP = 20;
    int value;
    int width;
    int maximum;
    int minimum;
    int unsigned data;
    setup_channel(30.0);

    // channel echo beyond the representable range on two taps of pair 0
    env.channel.echo_response[0][PUSH_TAP - env.channel.lag_offset()]     =  0.3;
    env.channel.echo_response[0][PUSH_TAP - env.channel.lag_offset() + 1] = -0.3;
    wait_live();
    write_reg(REG_CTRL, CTRL_FREEZE);

    // written limits saturate and never wrap
    for (int cls = CLASS_ECHO; cls <= CLASS_DFE; cls++)
      for (int trial = 0; trial < 4; trial++) begin
        int tap;
        int pair;
        int path;
        pair = env.rng_test.range(0, NUM_PAIRS - 1);
        path = (cls == CLASS_NEXT) ? env.rng_test.range(0, OTHER_PAIRS - 1) : 0;
        case (cls)
          CLASS_ECHO: tap = env.rng_test.range(0, echo_taps - 1);
          CLASS_NEXT: tap = env.rng_test.range(0, next_taps - 1);
          CLASS_FFE:  tap = env.rng_test.range(0, FFE_TAPS - 1);
          default:    tap = env.rng_test.range(1, DFE_TAPS);
        endcase
        width   = stored_width(cls, cls == CLASS_DFE ? 0 : tap);
        maximum = (1 << (width - 1)) - 1;
        minimum = -(1 << (width - 1));
        write_coef(cls, pair, path, tap, 32'h7FFF_FFFF, 0);
        read_coef(cls, pair, path, tap, value, 0);
        if (value != maximum)
          env.sb.fail(env.cycle, $sformatf("class %0d tap %0d after writing +max", cls, tap),
                      $sformatf("%0d", maximum), $sformatf("%0d", value));
        write_coef(cls, pair, path, tap, maximum + 1, 0);
        read_coef(cls, pair, path, tap, value, 0);
        if (value != maximum)
          env.sb.fail(env.cycle, $sformatf("class %0d tap %0d after writing max+1", cls, tap),
                      $sformatf("%0d", maximum), $sformatf("%0d", value));
        write_coef(cls, pair, path, tap, minimum - 1, 0);
        read_coef(cls, pair, path, tap, value, 0);
        if (value != minimum)
          env.sb.fail(env.cycle, $sformatf("class %0d tap %0d after writing min-1", cls, tap),
                      $sformatf("%0d", minimum), $sformatf("%0d", value));
        write_coef(cls, pair, path, tap, 0, 0);
      end

    // LMS drives two echo taps into their limits
    write_reg(REG_CTRL, 0);
    write_reg(REG_STATUS, 32'hFFFF_FFFF);
    write_reg(REG_STEP + 4 * CLASS_ECHO, step_word(0, MU_ECHO_TRACK));
    write_reg(REG_DWELL + 4 * ST_SILENT, DWELL_SILENT);
    wait_state(ST_ECHO, STATE_LIMIT);
    run(12000);
    width   = stored_width(CLASS_ECHO, PUSH_TAP);
    maximum = (1 << (width - 1)) - 1;
    minimum = -(1 << (width - 1));
    read_coef(CLASS_ECHO, 0, 0, PUSH_TAP, value, 0);
    if (value > maximum || value < maximum - (1 << 12))
      env.sb.fail(env.cycle, "echo tap pushed up", $sformatf("%0d", maximum), $sformatf("%0d", value));
    read_coef(CLASS_ECHO, 0, 0, PUSH_TAP + 1, value, 0);
    if (value < minimum || value > minimum + (1 << 12))
      env.sb.fail(env.cycle, "echo tap pushed down", $sformatf("%0d", minimum), $sformatf("%0d", value));
    read_reg(REG_STATUS, data, 0);
    if (!data[STATUS_SAT_LSB + CLASS_ECHO])
      env.sb.fail(env.cycle, "STATUS.SAT of the echo class", "1", "0");
  endtask

  // ===========================================================================
  // Coefficient access channel against the model
  // ===========================================================================
  task test_coef_access();
    setup_channel(20.0);
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    for (int trial = 0; trial < 160; trial++) begin
      int cls;
      int pair;
      int path;
      int tap;
      int value;
      bit error;
      cls  = env.rng_test.range(0, 5);
      pair = env.rng_test.range(0, NUM_PAIRS - 1);
      path = (cls == CLASS_NEXT) ? env.rng_test.range(0, OTHER_PAIRS - 1) :
             (cls == CLASS_FEXT) ? env.rng_test.range(0, OTHER_PAIRS) : 0;
      case (cls)
        CLASS_ECHO: tap = env.rng_test.range(0, echo_taps + 8);
        CLASS_NEXT: tap = env.rng_test.range(0, next_taps + 8);
        CLASS_FFE:  tap = env.rng_test.range(0, FFE_TAPS + 4);
        CLASS_DFE:  tap = env.rng_test.range(0, DFE_TAPS + 2);
        CLASS_WINDOW: tap = env.rng_test.range(0, WIN_TAP_STRIDE_ENV * WIN_ENGINES + 8);
        default:    tap = env.rng_test.range(0, FEXT_TAPS + 4);
      endcase
      case (cls)
        CLASS_ECHO: error = tap >= echo_taps;
        CLASS_NEXT: error = tap >= next_taps;
        CLASS_FFE:  error = tap >= FFE_TAPS;
        CLASS_DFE:  error = tap < 1 || tap > DFE_TAPS;
        CLASS_WINDOW: error = tap / WIN_TAP_STRIDE_ENV >= WIN_ENGINES || tap % WIN_TAP_STRIDE_ENV >= WIN_TAPS;
        default:    error = path >= OTHER_PAIRS || tap >= FEXT_TAPS;
      endcase
      if (env.rng_test.range(0, 2) == 0) begin
        value = env.rng_test.range(-(1 << 13), (1 << 13) - 1);
        write_coef(cls, pair, path, tap, value, error);
      end
      read_coef(cls, pair, path, tap, value, error);
      run(env.rng_test.range(0, 30));
    end
    run(1000);
  endtask

  // ===========================================================================
  // 5G and 2.5G cadence
  // ===========================================================================
  task test_cadence();
    int          mode;
    int          period;
    longint      strobes;
    longint      start;
    int unsigned data;
    mode   = plusarg_int("MODE", 1);
    period = 1 << mode;
    setup_channel(30.0);
    write_reg(REG_CTRL, mode << CTRL_MODE_LSB);
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    read_reg(REG_STATE, data, 0);
    if (((data >> 4) & 3) != mode)
      env.sb.fail(env.cycle, "STATE.MODE_ACTIVE", $sformatf("%0d", mode), $sformatf("%0d", (data >> 4) & 3));

    // strobe every period-th cycle
    strobes = env.strobe_count;
    start   = env.cycle;
    run(800 * period);
    if (env.strobe_count - strobes != (env.cycle - start) / period)
      env.sb.fail(env.cycle, "strobe count", $sformatf("%0d", (env.cycle - start) / period),
                  $sformatf("%0d", env.strobe_count - strobes));
    run(3000 * period);
  endtask

  // ===========================================================================
  // Target: latency from ADC word to soft symbol at 10G
  // ===========================================================================
  task measure_latency(string name);
    int unsigned data;
    longint      latency;
    int          target;
    target = 20;
    env.adc_override = 1'b1;
    env.meter.request_probe(0, 64, 16);
    run(40);
    if (env.meter.probe_seen < 0)
      env.sb.fail(env.cycle, {"impulse at the soft output, ", name}, "seen", "not seen");
    latency = env.meter.probe_seen - env.meter.probe_cycle;
    $display("FIGURE %s %0d cycles target %0d", name, latency, target);
    if (latency > target)
      env.sb.fail(env.cycle, name, $sformatf("<= %0d cycles", target), $sformatf("%0d", latency));
  endtask

  task test_latency();
    setup_channel(1.0);
    env.auto_tx      = 1'b0;
    env.adc_override = 1'b1;
    wait_live();
    write_reg(REG_CTRL, CTRL_FREEZE);
    write_reg(REG_CMD, CMD_GO | ST_DATA);
    wait_state(ST_DATA, 64);
    run(64);
    measure_latency("latency_10g_deskew0");
    write_reg(REG_DESKEW, 16);
    run(64);
    measure_latency("latency_10g_deskew16");
  endtask

  // ===========================================================================
  // Target: slicer SNR against the real-valued model, 100 m at 10G
  // ===========================================================================
  task test_accuracy();
    apd_ref_partner ref_partner;
    apd_ref_link    ref_link;
    real            worst;
    bit             reference_ok;
    longint         data_cycles;
    int             dwell_scale;

    // the real-valued model on its own reference link
    ref_partner = new(seed, env.prbs_master);
    env.partner = ref_partner;
    ref_link = new(echo_taps, next_taps, env, ref_partner);
    env.sb.real_model = ref_link;

    setup_channel(100.0);
    env.meter.model_on = 1'b1;
    data_cycles = plusarg_int("DATA_CYCLES", 40000);
    dwell_scale = plusarg_int("DWELL_SCALE", 2);
    wait_live();
    program_training(dwell_scale);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * dwell_scale);
    run(EXPORT_CYCLES);
    export_dfe();
    ref_link.export_dfe();
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("DFE pair %0d real model taps %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f", p,
               ref_link.dfe_tap(p, 1), ref_link.dfe_tap(p, 2), ref_link.dfe_tap(p, 3),
               ref_link.dfe_tap(p, 4), ref_link.dfe_tap(p, 5), ref_link.dfe_tap(p, 6),
               ref_link.dfe_tap(p, 7), ref_link.dfe_tap(p, 8));
    go_data();
    env.meter.clear();
    run(data_cycles / 2);
    env.meter.clear_model();
    run(data_cycles - data_cycles / 2);

    // The ports carry the error in quarter units only, so the figure takes the
    // full-resolution slicer error of the bit-exact model, whose ports matched
    // the block in every cycle of the run, over the same symbols as the
    // real-valued model.
    worst        = -99.0;
    reference_ok = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int  windows;
      real port_snr;
      real real_snr;
      real fixed_snr;
      windows   = env.meter.window_mse[p].size();
      port_snr  = env.meter.window_snr(p, windows / 2, windows - windows / 2);
      real_snr  = env.meter.real_snr(p);
      fixed_snr = env.meter.model_snr(p);
      $display("SNR pair %0d: block %0.2f dB, ports %0.2f dB, real model %0.2f dB, loss %0.2f dB",
               p, fixed_snr, port_snr, real_snr, real_snr - fixed_snr);
      if (!(real_snr >= REAL_SNR_VALID)) reference_ok = 1'b0;
      if (real_snr - fixed_snr > worst) worst = real_snr - fixed_snr;
    end
    report_symbols(1'b0);
    report_bound(LINK_ERROR_LIMIT);
    $display("FIGURE snr_loss_100m %0.2f dB target 0.5", worst);
    if (!reference_ok)
      env.sb.fail(env.cycle, "real-valued model SNR of every pair", $sformatf(">= %0.1f dB", REAL_SNR_VALID),
                  "lower on at least one pair");
    check_link_up();
    if (worst > 0.5) env.sb.fail(env.cycle, "SNR loss against the real model", "<= 0.5 dB",
                                 $sformatf("%0.2f dB", worst));
  endtask

  // ===========================================================================
  // Target: convergence from cold start
  // ===========================================================================
  // Steady state of each pair from the last quarter of the data-mode windows,
  // then the first point after which the SNR over the last SMOOTH_WINDOWS
  // windows stays within 1 dB of it (-1 if it never does). The figure is the
  // latest pair's point.
  function longint convergence_point(output real steady [NUM_PAIRS], output longint reached [NUM_PAIRS],
                                     output int data_windows);
    longint figure;
    int     windows;
    int     first_data;
    windows    = env.meter.window_end.size();
    first_data = windows;
    for (int w = windows - 1; w >= 0 && env.meter.window_data[w]; w--) first_data = w;
    data_windows = windows - first_data;
    figure       = -1;
    if (data_windows < 4 * SMOOTH_WINDOWS) return figure;

    figure     = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      steady[p]  = env.meter.window_snr(p, windows - data_windows / 4, data_windows / 4);
      reached[p] = -1;
      for (int w = windows - 1; w >= first_data + SMOOTH_WINDOWS - 1; w--) begin
        if (env.meter.window_snr(p, w - SMOOTH_WINDOWS + 1, SMOOTH_WINDOWS) < steady[p] - 1.0) break;
        reached[p] = env.meter.window_end[w];
      end
      if (reached[p] < 0 || figure < 0) figure = -1;
      else if (reached[p] > figure) figure = reached[p];
    end
    return figure;
  endfunction

  task test_convergence();
    real    steady  [NUM_PAIRS];
    longint reached [NUM_PAIRS];
    longint figure;
    int     data_windows;
    string  name;
    setup_channel(100.0);
    name = $sformatf("convergence_%0dm", $rtoi(env.channel.length_m));
    wait_live();
    program_training(plusarg_int("DWELL_SCALE", 2));
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();

    run(plusarg_int("DATA_CYCLES", 60000));
    figure = convergence_point(steady, reached, data_windows);

    if (data_windows < 4 * SMOOTH_WINDOWS)
      env.sb.fail(env.cycle, "data-mode windows of the convergence run",
                  $sformatf(">= %0d", 4 * SMOOTH_WINDOWS), $sformatf("%0d", data_windows));
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("CONVERGENCE pair %0d steady %0.2f dB, within 1 dB from symbol %0d", p, steady[p], reached[p]);
    $display("FIGURE %s %0d symbols target 400000", name, figure);
    report_symbols(1'b0);
    report_bound(LINK_ERROR_LIMIT);
    check_link_up();
    if (figure < 0 || figure >= 400000)
      env.sb.fail(env.cycle, name, "< 400000 symbols", $sformatf("%0d", figure));
  endtask

  // ===========================================================================
  // Windows and placer: settings and helpers
  // ===========================================================================
  localparam int MU_WIN_TRACK      = 5;
  localparam int WIN_SETTLE_WAIT   = 48;
  localparam int WIN_SPAN          = 24;
  localparam int WIN_REFL_LOW      = 330;
  localparam int WIN_REFL_HIGH     = 970;
  localparam int WIN_REFL_APART    = 64;
  localparam int PLACER_SETTLE     = 64;
  localparam int PLACER_BIN_PAIRS_N = 32;
  localparam int HOLD_FIELD_LSB    = 8;
  // At a dwell of 128 frames the bins of a reflection 40 dB down stay inside
  // the spread of the noise bins, so the move dwells the longest allowed.
  localparam int MOVE_DWELL        = 255;

  function int win_train_shift();
    return canc_train_shift() + 1;
  endfunction

  task program_windows(int train = -1, int track = -1);
    if (train < 0) train = plusarg_int("MU_WIN_TRAIN", win_train_shift());
    if (track < 0) track = plusarg_int("MU_WIN_TRACK", MU_WIN_TRACK);
    write_reg(REG_STEP + 4 * CLASS_WINDOW, step_word(train, track, CLASS_WINDOW), 4'hF, 0);
  endtask

  task program_placer(int dwell, int sweep, int shadow_dwell, int thresh, int keep, int shift,
                      int hold, bit enable);
    write_reg(REG_PLACER_THRESH, thresh, 4'hF, 0);
    write_reg(REG_PLACER_KEEP, keep, 4'hF, 0);
    write_reg(REG_PLACER_MISC, (hold << HOLD_FIELD_LSB) | shift, 4'hF, 0);
    write_reg(REG_PLACER_CTRL, (shadow_dwell << 24) | (sweep << 16) | (dwell << 8) | enable,
              4'hF, 0);
  endtask

  task set_placer_enable(bit enable);
    int unsigned data;
    read_reg(REG_PLACER_CTRL, data, 0);
    write_reg(REG_PLACER_CTRL, (data & ~PLACER_ENABLE) | enable, 4'hF, 0);
  endtask

  // window state of the register file, checked against the model by the scoreboard
  task read_windows(int p, output int lags [WIN_ENGINES], output int shadow);
    int unsigned data;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      read_reg(win_lag_reg(p, w), data, 0);
      lags[w] = int'(data);
    end
    read_reg(win_ctrl_reg(p), data, 0);
    shadow = int'((data >> WIN_SHADOW_LSB) & 7);
  endtask

  // channel reflection in filter LSB (2^-16 code per DAC code) at a canceller lag
  function real reflection_lsb(int p, int lag);
    real total;
    total = 0.0;
    foreach (env.channel.reflection_lag[p][i])
      if (env.channel.reflection_lag[p][i] + env.channel.lag_offset() == lag)
        total += env.channel.reflection_amp[p][i];
    return total * real'(1 << CANC_COEF_FRAC);
  endfunction

  // lags apart from each other, beyond the dense span and the reset windows
  function void pick_reflections(int p, int count, output int lags [$]);
    lags.delete();
    while (lags.size() < count) begin
      int lag;
      bit apart;
      lag   = env.rng_test.range(WIN_REFL_LOW, WIN_REFL_HIGH);
      apart = 1'b1;
      foreach (lags[i]) if (lag < lags[i] + WIN_REFL_APART && lags[i] < lag + WIN_REFL_APART) apart = 1'b0;
      if (apart) lags.push_back(lag);
    end
  endfunction

  // misadjustment of one engine against the channel, in dB below the reflection
  task window_fit(int p, int w, int lag, output real fit_db);
    real error_sum;
    real ref_sum;
    error_sum = 0.0;
    ref_sum   = 0.0;
    for (int k = 0; k < WIN_TAPS; k++) begin
      int  value;
      real expected;
      read_coef(CLASS_WINDOW, p, 0, WIN_TAP_STRIDE_ENV * w + k, value, 0);
      expected   = reflection_lsb(p, lag + k);
      error_sum += (real'(value) / 16.0 - expected) ** 2;
      ref_sum   += expected ** 2;
    end
    fit_db = (error_sum <= 0.0) ? 99.0 : 10.0 * $log10(ref_sum / error_sum);
  endtask

  // symbols from the first enabled cycle until the SNR stays within 1 dB of
  // the steady state of the last quarter; -1 if it never does
  function longint settled_symbols(output real steady [NUM_PAIRS]);
    longint reached;
    int     windows;
    reached = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint pair_reached;
      windows      = env.meter.window_mse[p].size();
      steady[p]    = env.meter.window_snr(p, windows - windows / 4, windows / 4);
      pair_reached = -1;
      for (int w = windows - 1; w >= SMOOTH_WINDOWS - 1; w--) begin
        if (!env.meter.window_data[w - SMOOTH_WINDOWS + 1] ||
            env.meter.window_snr(p, w - SMOOTH_WINDOWS + 1, SMOOTH_WINDOWS) < steady[p] - 1.0)
          break;
        pair_reached = env.meter.window_end[w];
      end
      if (pair_reached < 0 || reached < 0) reached = -1;
      else if (pair_reached > reached) reached = pair_reached;
    end
    return reached;
  endfunction

  // the model names the cycles of a move; the block is checked against it
  // bin energies of the model's last completed bin pairs, for the log
  function void show_energies(int p);
    string line;
    line = "";
    for (int b = 0; b < PLACER_BINS; b++)
      line = {line, $sformatf(" %0d:%0d", b, env.sb.model.window.placer.energy_seen[p][b])};
    $display("PLACER pair %0d energies%s", p, line);
    $display("PLACER pair %0d magnitudes %0d %0d %0d %0d %0d", p, env.sb.model.window.mag[p][0],
             env.sb.model.window.mag[p][1], env.sb.model.window.mag[p][2],
             env.sb.model.window.mag[p][3], env.sb.model.window.mag[p][4]);
  endfunction

  function int model_move_busy(int p);
    return env.sb.model.window.move_busy[p];
  endfunction

  // fast moves in the equalizer state: every pass of 32 frames starts one
  task start_fast_moves(int shadow_dwell);
    program_placer(1, 1, shadow_dwell, 0, 32'hFFFF, 0, 0, 1'b0);
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64);
    set_placer_enable(1'b1);
  endtask

  task wait_move(int p, longint limit);
    longint start;
    start = env.cycle;
    while (!model_move_busy(p)) begin
      tick();
      if (env.cycle - start > limit) begin
        show_energies(p);
        env.sb.fail(env.cycle, $sformatf("placer move on pair %0d", p), "started", "none");
      end
    end
  endtask

  task run_to_cycle(longint model_cycle);
    while (env.sb.model.cycle < model_cycle) tick();
  endtask

  // ===========================================================================
  // Manual placement onto reflections beyond the dense span
  // ===========================================================================
  task test_window_manual();
    int  refl     [NUM_PAIRS];
    int  engine   [NUM_PAIRS];
    int  lags     [WIN_ENGINES];
    int  shadow;
    real fit_db;
    real worst;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int picked [$];
      pick_reflections(p, 1, picked);
      refl[p]   = picked[0];
      engine[p] = p % WIN_ACTIVE;
      env.channel.add_reflection(p, refl[p], plusarg_real("REFL_DB", 33.0), env.rng_test.coin());
    end
    setup_channel(50.0);
    wait_live();
    program_training();
    program_windows();

    // placements in the silent state, then settle and check the lags
    for (int p = 0; p < NUM_PAIRS; p++) write_reg(win_lag_reg(p, engine[p]), refl[p] - 6, 4'hF, 0);
    run(WIN_SETTLE_WAIT);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_windows(p, lags, shadow);
      if (lags[engine[p]] != refl[p] - 6)
        env.sb.fail(env.cycle, $sformatf("WIN_LAG%0d_%0d after placement", p, engine[p]),
                    $sformatf("%0d", refl[p] - 6), $sformatf("%0d", lags[engine[p]]));
    end

    // echo-only and crosstalk training, then the fit of each placed engine
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    worst = 99.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      window_fit(p, engine[p], refl[p] - 6, fit_db);
      $display("WINDOW pair %0d engine %0d lag %0d reflection %0d: fit %0.1f dB", p, engine[p],
               refl[p] - 6, refl[p], fit_db);
      if (fit_db < worst) worst = fit_db;
    end
    $display("FIGURE window_manual_fit %0.1f dB target 10", worst);
    if (worst < 10.0)
      env.sb.fail(env.cycle, "window coefficients against the reflection", ">= 10 dB below it",
                  $sformatf("%0.1f dB", worst));
    run(2000);
  endtask

  // ===========================================================================
  // Cold start with the placer sweeping in the echo-only state
  // ===========================================================================
  task test_window_cold_start();
    int     refl [NUM_PAIRS][$];
    int     sweep;
    int     thresh;
    int     warm_frames;
    int     echo_frames;
    int     lags [WIN_ENGINES];
    int     shadow;
    longint reached;
    real    steady [NUM_PAIRS];
    int     ghosts;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pick_reflections(p, plusarg_int("REFLECTIONS_PER_PAIR", 1), refl[p]);
      foreach (refl[p][r])
        env.channel.add_reflection(p, refl[p][r], plusarg_real("REFL_DB", 30.0) + 2.0 * r,
                                   env.rng_test.coin());
    end
    setup_channel(100.0);
    wait_live();
    program_training(plusarg_int("DWELL_SCALE", 1));
    program_windows();

    // one pass after the echo has settled, inside a longer echo-only dwell
    sweep       = plusarg_int("SWEEP_DWELL", 128);
    thresh      = plusarg_int("PLACER_THRESH", 10000);
    warm_frames = plusarg_int("WARM_FRAMES", 300 << canc_train_shift());
    echo_frames = warm_frames + PLACER_BIN_PAIRS_N * sweep + plusarg_int("TRAIN_FRAMES", 1400);
    if (echo_frames < (DWELL_ECHO << canc_train_shift())) echo_frames = DWELL_ECHO << canc_train_shift();
    write_reg(REG_DWELL + 4 * ST_ECHO, echo_frames, 4'hF, 0);
    program_placer(32, sweep, 64, thresh, plusarg_int("PLACER_KEEP", 4000),
                   plusarg_int("PLACER_SHIFT", 7), 2, 1'b0);
    wait_state(ST_ECHO, STATE_LIMIT);
    run(FRAME_CYCLES * warm_frames);
    set_placer_enable(1'b1);
    run(FRAME_CYCLES * (PLACER_BIN_PAIRS_N * sweep + 8) + PLACER_SETTLE);
    if (env.model_state != ST_ECHO)
      env.sb.fail(env.cycle, "state at the end of the first pass", "echo-only",
                  $sformatf("%0d", env.model_state));

    // every reflection under an active engine; a kept bin above the level away
    // from a reflection is a sidelobe of the correlation, counted. Overlapping
    // engines are allowed (functional specification, Floating Echo Windows).
    ghosts = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      show_energies(p);
      foreach (refl[p][r]) $display("PLACER pair %0d reflection at lag %0d", p, refl[p][r]);
      read_windows(p, lags, shadow);
      for (int i = 0; i < PLACER_KEPT; i++) begin
        int unsigned data;
        int          bin;
        int          energy;
        bit          near;
        read_reg(placer_bin_reg(p, i), data, 0);
        bin    = int'(data & 'h3F);
        energy = int'(data >> 8);
        near   = 1'b0;
        foreach (refl[p][r]) if (refl[p][r] + 7 >= 16 * bin && refl[p][r] - 2 <= 16 * bin + 15) near = 1'b1;
        $display("PLACER pair %0d kept %0d: bin %0d energy %0d%s", p, i, bin, energy,
                 near ? " (reflection)" : "");
        if (energy > thresh && !near) ghosts++;
      end
      foreach (refl[p][r]) begin
        bit covered;
        covered = 1'b0;
        for (int w = 0; w < WIN_ENGINES; w++)
          if (w != shadow && lags[w] <= refl[p][r] && lags[w] + WIN_TAPS > refl[p][r]) covered = 1'b1;
        $display("PLACER pair %0d reflection at lag %0d: %s, lags %0d %0d %0d %0d %0d shadow %0d", p,
                 refl[p][r], covered ? "covered" : "NOT covered", lags[0], lags[1], lags[2],
                 lags[3], lags[4], shadow);
        if (!covered)
          env.sb.fail(env.cycle, $sformatf("pair %0d reflection at lag %0d", p, refl[p][r]),
                      "under an active window", "not covered");
      end
    end

    $display("PLACER %0d kept bins above the level away from a reflection", ghosts);

    // the rest of the cold start with the windows where the pass put them
    set_placer_enable(1'b0);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    run(plusarg_int("DATA_CYCLES", 12000));
    reached = settled_symbols(steady);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real fit_db;
      read_windows(p, lags, shadow);
      for (int w = 0; w < WIN_ENGINES; w++)
        if (w != shadow && lags[w] <= refl[p][0] && lags[w] + WIN_TAPS > refl[p][0]) begin
          window_fit(p, w, lags[w], fit_db);
          $display("WINDOW pair %0d engine %0d lag %0d: fit %0.1f dB", p, w, lags[w], fit_db);
        end
      $display("CONVERGENCE pair %0d steady %0.2f dB", p, steady[p]);
    end
    $display("FIGURE window_convergence %0d symbols target 400000", reached);
    report_symbols(1'b0);
    report_bound(LINK_ERROR_LIMIT);
    check_link_up();
    if (reached < 0 || reached >= 400000)
      env.sb.fail(env.cycle, "convergence with windows", "< 400000 symbols", $sformatf("%0d", reached));
  endtask

  // ===========================================================================
  // Corner case: a window moves onto a new reflection under live traffic
  // ===========================================================================
  task test_window_move();
    int     pair;
    int     refl;
    int     lags [WIN_ENGINES];
    int     shadow;
    int     count_before;
    int     unsigned data;
    int     base_windows;
    int     dip_windows;
    int     windows;
    int     pass_cycles;
    real    snr_before;
    real    snr_dip;
    real    snr_after;
    longint swap_cycle;
    longint errors_uncancelled;
    int     origin_steps;
    int     gain_init;

    // +ORIGIN_STEPS makes the block a master whose lag origin the steps move,
    // +GAIN_INIT a held digital gain (with +AGC_DWELL=0)
    origin_steps = plusarg_int("ORIGIN_STEPS", 0);
    gain_init    = plusarg_int("GAIN_INIT", -1);
    if (origin_steps > 0) tim_setup(1'b1, 1'b1, 1'b1, 0, 0);
    setup_channel(100.0);
    wait_live();
    if (gain_init >= 0) load_gain_init(gain_init, (origin_steps > 0) ? CTRL_MASTER : 0);
    program_training();
    program_windows(plusarg_int("MU_WIN_TRAIN", 0), plusarg_int("MU_WIN_TRACK", MU_WIN_TRACK));
    if (plusarg_int("FEXT_DWELL", -1) >= 0) write_reg(REG_FEXT_CTRL, plusarg_int("FEXT_DWELL", 0), 4'hF, 0);
    program_placer(plusarg_int("PLACER_DWELL", MOVE_DWELL), 8, plusarg_int("SHADOW_DWELL", 255),
                   plusarg_int("PLACER_THRESH", 4096), plusarg_int("PLACER_KEEP", 256),
                   plusarg_int("PLACER_SHIFT", 6), 2, 1'b0);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    if (origin_steps > 0) move_origin(origin_steps);
    if (gain_init >= 0) check_gain(2 * GAIN_INIT_RESET);
    run(4 * 2048 + 64);
    base_windows = env.meter.window_mse[0].size();

    // the reflection arrives uncancelled, the placer starts a pass with it
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    begin
      int picked [$];
      pick_reflections(pair, 1, picked);
      refl = picked[0];
    end
    read_reg(win_status_reg(pair), data, 0);
    count_before = int'(data >> WIN_MOVE_COUNT_LSB);
    env.channel.add_reflection(pair, refl, plusarg_real("REFL_DB", 40.0), env.rng_test.coin());
    $display("MOVE reflection at lag %0d on pair %0d, cycle %0d", refl, pair, env.cycle);
    set_placer_enable(1'b1);
    run(4 * 2048);
    dip_windows = env.meter.window_mse[0].size();

    // the move: shadow placed, trained on the shadow error, swapped in
    pass_cycles = FRAME_CYCLES * PLACER_BIN_PAIRS_N * plusarg_int("PLACER_DWELL", MOVE_DWELL);
    wait_move(pair, 2 * pass_cycles);
    errors_uncancelled = env.meter.total_errors();
    $display("MOVE shadow placed on pair %0d at cycle %0d, lag %0d", pair, env.cycle,
             env.sb.model.window.lag[pair][env.sb.model.window.shadow[pair]]);
    show_energies(pair);
    if ($test$plusargs("PROBE_SWAP")) begin
      // WIN_CTRL polled across the swap, each read checked against the model
      while (model_move_busy(pair)) read_reg(win_ctrl_reg(pair), data, 0);
      repeat (12) read_reg(win_ctrl_reg(pair), data, 0);
    end
    while (model_move_busy(pair)) tick();
    swap_cycle = env.cycle;
    read_reg(win_status_reg(pair), data, 0);
    if (int'(data >> WIN_MOVE_COUNT_LSB) != count_before + 1)
      env.sb.fail(env.cycle, "MOVE_COUNT after the swap", $sformatf("%0d", count_before + 1),
                  $sformatf("%0d", data >> WIN_MOVE_COUNT_LSB));
    if (data & WIN_MOVE_CANCEL) env.sb.fail(env.cycle, "MOVE_CANCEL after the swap", "0", "1");
    read_windows(pair, lags, shadow);
    begin
      bit covered;
      covered = 1'b0;
      for (int w = 0; w < WIN_ENGINES; w++)
        if (w != shadow && lags[w] <= refl && lags[w] + WIN_TAPS > refl) covered = 1'b1;
      if (!covered)
        env.sb.fail(env.cycle, $sformatf("reflection at lag %0d after the swap", refl),
                    "under an active window", $sformatf("lags %0d %0d %0d %0d %0d shadow %0d",
                    lags[0], lags[1], lags[2], lags[3], lags[4], shadow));
    end
    set_placer_enable(1'b0);
    run(plusarg_int("RECOVER_CYCLES", 8 * 2048));

    // SNR before the reflection, while uncancelled, and at the end
    windows    = env.meter.window_mse[pair].size();
    snr_before = env.meter.window_snr(pair, 1, base_windows - 1);
    snr_dip    = env.meter.window_snr(pair, base_windows, dip_windows - base_windows);
    snr_after  = env.meter.window_snr(pair, windows - 2, 2);
    $display("MOVE pair %0d SNR before %0.2f dB, uncancelled %0.2f dB, after the swap %0.2f dB (swap at cycle %0d)",
             pair, snr_before, snr_dip, snr_after, swap_cycle);
    $display("FIGURE window_move_recovery %0.2f dB target 1.0", snr_before - snr_after);
    report_symbols(1'b0);
    $display("MOVE symbol errors: %0d before the shadow was placed, %0d from then on",
             errors_uncancelled, env.meter.total_errors() - errors_uncancelled);
    if (env.meter.total_errors() != errors_uncancelled)
      env.sb.fail(env.cycle, "symbol errors from the shadow placement on", "0",
                  $sformatf("%0d", env.meter.total_errors() - errors_uncancelled));
    if (snr_before - snr_after > 1.0)
      env.sb.fail(env.cycle, "SNR after the move", $sformatf("within 1 dB of %0.2f dB", snr_before),
                  $sformatf("%0.2f dB", snr_after));
  endtask

  // GAIN_INIT is taken at a flush, so a soft reset follows the write
  localparam int GAIN_INIT_RESET = 32'h0800;

  task load_gain_init(int gain, int unsigned ctrl);
    write_reg(REG_GAIN_INIT, gain, 4'hF, 0);
    write_reg(REG_CTRL, ctrl | CTRL_SOFT_RST, 4'hF, 0);
    write_reg(REG_CTRL, ctrl, 4'hF, 0);
    wait_live();
  endtask

  task check_gain(int minimum);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int unsigned data;
      read_reg(REG_GAIN + 4 * p, data, 0);
      $display("FIGURE gain pair %0d: %0d in data mode, minimum %0d", p, data, minimum);
      if (int'(data) < minimum)
        env.sb.fail(env.cycle, $sformatf("GAIN%0d in data mode", p), $sformatf(">= %0d", minimum),
                    $sformatf("%0d", data));
    end
  endtask

  // Master steps up to a lag origin away from zero with the walk stopped and
  // the partner's delay held. The errors of the ramp are logged, not counted.
  task move_origin(int steps);
    int unsigned split;
    env.afe.hold_far = 1'b1;
    tim_ramp(steps, 1, 0);
    run(TIM_SETTLE_CYCLES);
    tim_report("origin moved");
    read_reg(REG_TIM_SPLIT, split, 0);
    $display("FIGURE lag origin %0d, fraction %0d", field(split, 0, 4), field(split, 8, 7));
    if (field(split, 0, 4) == 0) env.sb.fail(env.cycle, "TIM_SPLIT.ORIGIN after the steps", "non-zero", "0");
    report_symbols(1'b0);
    env.meter.clear();
  endtask

  // ===========================================================================
  // Requests that meet: swap and access, manual placement and move, commands
  // ===========================================================================
  // the tap of engine w that its lane reads in enabled cycle e, tap parity 0
  function int tap_read_at(int lag, longint e);
    int phase;
    phase = int'((e - CANC_ERR_LAT) & (FRAME_CYCLES - 1));
    return 2 * ((phase - (lag >>> 1)) & (FRAME_CYCLES - 1));
  endfunction

  task expect_field(string what, int unsigned seen, int unsigned expected);
    if (seen != expected)
      env.sb.fail(env.cycle, what, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endtask

  task test_window_meet();
    localparam int SHADOW_DWELL = 4;
    int          pair;
    int          other;
    int          lags [WIN_ENGINES];
    int          shadow;
    int          old_shadow;
    int          tap;
    int          value;
    int          source;
    int          engine_a;
    int          engine_b;
    int unsigned data;
    longint      placed;
    longint      swap_boundary;
    apd_apb_txn  access;
    setup_channel(20.0);
    wait_live();
    program_training();
    program_windows();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    start_fast_moves(SHADOW_DWELL);

    // swap due while a window access is pending: it waits one boundary
    wait_move(pair, 1200);
    placed = env.sb.model.cycle - 1;
    if ($test$plusargs("PROBE_SHADOW")) begin
      // shadow taps read during the dwell, each checked against the model
      run_to_cycle(placed + 40);
      for (int k = 0; k < WIN_TAPS; k++)
        begin
          read_coef(CLASS_WINDOW, pair, 0, WIN_TAP_STRIDE_ENV * env.sb.model.window.shadow[pair] + k,
                    value, 0);
          $display("PROBE shadow tap %0d read %0d", k, value);
        end
      $display("PROBE shadow taps read, cycle %0d", env.sb.model.cycle);
    end
    write_reg(REG_PLACER_THRESH, 32'hFF_FFFF, 4'hF, 0);
    swap_boundary = placed + 32 + FRAME_CYCLES * SHADOW_DWELL;
    old_shadow = env.sb.model.window.shadow[pair];
    other = (old_shadow + 1) % WIN_ENGINES;
    if (other == env.sb.model.window.victim[pair]) other = (other + 1) % WIN_ENGINES;
    if (other == old_shadow) other = (other + 1) % WIN_ENGINES;
    tap = tap_read_at(env.sb.model.window.lag[pair][other], swap_boundary + 3);
    write_reg(REG_COEF_ADDR, coef_address(CLASS_WINDOW, pair, 0, WIN_TAP_STRIDE_ENV * other + tap), 4'hF, 0);
    if (env.sb.model.cycle > swap_boundary - 3)
      env.sb.fail(env.cycle, "time left before the swap", "an access can begin", "too late");
    run_to_cycle(swap_boundary - 3);
    access = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, 0);
    env.apb.push(access);
    while (!access.done) tick();
    if (env.sb.model.window.blocked_boundaries == 0)
      env.sb.fail(env.cycle, "boundary held by the window access", "one", "none");
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY while the swap waits", (data >> 24) & 1, 1);
    expect_field("SHADOW while the swap waits", (data >> WIN_SHADOW_LSB) & 7, old_shadow);
    run_to_cycle(swap_boundary + FRAME_CYCLES + 2);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY after the delayed swap", (data >> 24) & 1, 0);
    if (((data >> WIN_SHADOW_LSB) & 7) == old_shadow)
      env.sb.fail(env.cycle, "SHADOW after the delayed swap", "the victim", "unchanged");

    // manual placement meets a move in flight: the move is cancelled
    write_reg(REG_PLACER_THRESH, 0, 4'hF, 0);
    wait_move(pair, 1200);
    write_reg(REG_PLACER_THRESH, 32'hFF_FFFF, 4'hF, 0);
    read_windows(pair, lags, shadow);
    engine_a = (shadow + 1) % WIN_ENGINES;
    write_reg(win_lag_reg(pair, engine_a), 700, 4'hF, 0);
    read_reg(win_status_reg(pair), data, 0);
    expect_field("MOVE_CANCEL after a manual placement", (data >> 1) & 1, 1);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY after a manual placement", (data >> 24) & 1, 0);
    expect_field("SHADOW kept by the cancel", (data >> WIN_SHADOW_LSB) & 7, shadow);
    run(2 * FRAME_CYCLES);
    read_reg(win_lag_reg(pair, engine_a), data, 0);
    expect_field("manual lag after the cancel", data, 700);
    read_reg(win_lag_reg(pair, shadow), data, 0);
    expect_field("shadow lag after the cancel", data, lags[shadow]);
    write_reg(win_status_reg(pair), WIN_MOVE_CANCEL, 4'h1, 0);
    run(WIN_SETTLE_WAIT);

    // copy of an active engine into the shadow
    source = (shadow + 2) % WIN_ENGINES;
    write_reg(REG_WIN_CMD, WIN_CMD_GO | (1 << WIN_CMD_OP_LSB) | (pair << WIN_CMD_PAIR_LSB) |
              (source << WIN_CMD_SRC_LSB) | shadow, 4'hF, 0);
    run(2 * FRAME_CYCLES + 4);
    read_reg(REG_WIN_CMD, data, 0);
    expect_field("WIN_CMD.GO after the copy", data >> 31, 0);
    read_reg(win_lag_reg(pair, shadow), data, 0);
    expect_field("shadow lag after the copy", data, lags[source]);
    for (int k = 0; k < WIN_TAPS; k += 7) begin
      int copied;
      read_coef(CLASS_WINDOW, pair, 0, WIN_TAP_STRIDE_ENV * source + k, value, 0);
      read_coef(CLASS_WINDOW, pair, 0, WIN_TAP_STRIDE_ENV * shadow + k, copied, 0);
      if (copied - value > 256 || value - copied > 256)
        env.sb.fail(env.cycle, $sformatf("copied tap %0d", k), $sformatf("near %0d", value),
                    $sformatf("%0d", copied));
    end

    // copy into an active engine is refused
    write_reg(REG_WIN_CMD, WIN_CMD_GO | (1 << WIN_CMD_OP_LSB) | (pair << WIN_CMD_PAIR_LSB) |
              (shadow << WIN_CMD_SRC_LSB) | source, 4'hF, 0);
    run(2 * FRAME_CYCLES);
    read_reg(win_status_reg(pair), data, 0);
    expect_field("CMD_ERR after a copy into an active engine", data & 1, 1);
    read_reg(win_lag_reg(pair, source), data, 0);
    expect_field("active engine untouched by the refused copy", data, lags[source]);
    write_reg(win_status_reg(pair), WIN_CMD_ERR, 4'h1, 0);
    read_reg(win_status_reg(pair), data, 0);
    expect_field("CMD_ERR after W1C", data & 1, 0);

    // clear of the shadow
    write_reg(REG_WIN_CMD, WIN_CMD_GO | (2 << WIN_CMD_OP_LSB) | (pair << WIN_CMD_PAIR_LSB) | shadow,
              4'hF, 0);
    run(2 * FRAME_CYCLES + 4);
    for (int k = 0; k < WIN_TAPS; k += 5) begin
      read_coef(CLASS_WINDOW, pair, 0, WIN_TAP_STRIDE_ENV * shadow + k, value, 0);
      expect_field($sformatf("cleared shadow tap %0d", k), value, 0);
    end

    // manual placement and a command due at one boundary: manual first
    engine_b = (shadow + 3) % WIN_ENGINES;
    while (env.sb.model.phi() != 0) tick();
    placed = env.sb.model.cycle;
    write_reg(win_lag_reg(pair, engine_b), 800, 4'hF, 0);
    write_reg(REG_WIN_CMD, WIN_CMD_GO | (2 << WIN_CMD_OP_LSB) | (pair << WIN_CMD_PAIR_LSB) | engine_a,
              4'hF, 0);
    if (env.sb.model.cycle > placed + FRAME_CYCLES - 1)
      env.sb.fail(env.cycle, "placement and command in one frame", "same frame", "crossed a boundary");
    while (env.sb.model.phi() != 1) tick();
    read_reg(REG_WIN_CMD, data, 0);
    expect_field("command waits a boundary", data >> 31, 1);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("settling after the first boundary", (data >> WIN_SETTLING_LSB) & 'h1F, 1 << engine_b);
    read_reg(win_lag_reg(pair, engine_b), data, 0);
    expect_field("manual placement first", data, 800);
    while (env.sb.model.phi() != 1) tick();
    read_reg(REG_WIN_CMD, data, 0);
    expect_field("command at the next boundary", data >> 31, 0);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("settling after the second boundary", (data >> WIN_SETTLING_LSB) & 'h1F,
                 (1 << engine_b) | (1 << engine_a));
    run(200);
  endtask

  // ===========================================================================
  // Soft and hard reset in the middle of a move
  // ===========================================================================
  task check_window_reset_values(string which);
    int unsigned data;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        read_reg(win_lag_reg(p, w), data, 0);
        expect_field($sformatf("WIN_LAG%0d_%0d after %s", p, w, which), data, WIN_LAG_RESET[w]);
      end
      read_reg(win_ctrl_reg(p), data, 0);
      expect_field($sformatf("WIN_CTRL%0d read-only fields after %s", p, which), data & ~32'h1F,
                   WIN_SHADOW_RESET << WIN_SHADOW_LSB);
      read_reg(win_status_reg(p), data, 0);
      expect_field($sformatf("WIN_STATUS%0d after %s", p, which), data, 0);
    end
  endtask

  task test_window_reset();
    int          pair;
    int unsigned data;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    setup_channel(20.0);
    wait_live();
    program_training();
    program_windows();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    write_reg(win_ctrl_reg(pair), 32'h0000_0001, 4'hF, 0);
    start_fast_moves(8);

    // soft reset while the shadow adapts
    wait_move(pair, 1200);
    run(WIN_SETTLE_WAIT + env.rng_test.range(0, 40));
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(0, 20));
    first       = new(1'b0, win_ctrl_reg(pair), 0, 4'h0, 3'b000, 0);
    release_txn = new(1'b1, REG_CTRL, 0, 4'hF, 3'b000, 0);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    expect_field("WIN_CTRL after soft reset, LOCK kept", first.rdata,
                 (WIN_SHADOW_RESET << WIN_SHADOW_LSB) | 1);
    check_window_reset_values("soft reset");
    read_reg(REG_PLACER_CTRL, data, 0);
    expect_field("PLACER_CTRL.ENABLE kept through soft reset", data & 1, 1);

    // again in the equalizer state, then a hard reset while the shadow adapts
    wait_live();
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64);
    wait_move(pair, 1200);
    run(WIN_SETTLE_WAIT + env.rng_test.range(0, 40));
    env.hard_reset(env.rng_test.range(1, 6));
    first = new(1'b0, win_ctrl_reg(pair), 0, 4'h0, 3'b000, 0);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle), $sformatf("cycle %0d", first.access_cycle - 1));
    expect_field("WIN_CTRL after hard reset", first.rdata, WIN_SHADOW_RESET << WIN_SHADOW_LSB);
    check_window_reset_values("hard reset");
    read_reg(REG_PLACER_CTRL, data, 0);
    expect_field("PLACER_CTRL after hard reset", data, PLACER_CTRL_RESET);
    wait_live();
    run(500);
  endtask
  // ===========================================================================
  // FEXT canceller: settings and helpers
  // ===========================================================================
  localparam int  MU_FEXT_TRAIN      = 5;
  localparam int  MU_FEXT_TRACK      = 6;
  localparam int  FEXT_DWELL_FRAMES  = 2048;
  localparam int  FEXT_MEASURE       = 8192;
  localparam real FEXT_SUPPRESS_DB   = 10.0;
  localparam real FEXT_GAIN_DB       = 1.0;
  localparam real FEXT_STORED_SCALE  = 65536.0;
  localparam real FFE_STORED_SCALE   = 262144.0;
  localparam real GAIN_SCALE         = 16384.0;
  localparam int  FEXT_CLIP_WINDOW   = 8000;
  localparam int  FEXT_CLIP_BURST    = 8;
  // line entries reach back 38 symbols, so a clip window holds every lane
  // that reads the clipping pair from about 20 cycles after it opens
  localparam int  FEXT_LINE_DRAIN    = 40;
  // equalized FEXT by partner-symbol offset delta = k + k' - 7, from -6 on
  localparam int  FEXT_DELTA_FIRST   = -6;
  localparam int  FEXT_SPAN          = FFE_TAPS + FAR_LEN;

  real fext_ffe  [NUM_PAIRS][FFE_TAPS];
  real fext_gain [NUM_PAIRS];
  int  fext_coef [NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];

  static function int disturber(int victim, int index);
    return (index < victim) ? index : index + 1;
  endfunction

  // a FEXT test on a channel without FEXT checks nothing
  task require_fext();
    if (!(env.channel.fext_loss_db > 0.0))
      env.sb.fail(env.cycle, "FEXT loss of the channel (+FEXT_DB)", "above 0 dB", "FEXT off");
    $display("FEXT loss %0.1f dB", env.channel.fext_loss_db);
  endtask

  task program_fext();
    write_reg(REG_STEP + 4 * CLASS_FEXT, step_word(plusarg_int("MU_FEXT_TRAIN", MU_FEXT_TRAIN),
                                                   plusarg_int("MU_FEXT_TRACK", MU_FEXT_TRACK), CLASS_FEXT),
              4'hF, 0);
    write_reg(REG_FEXT_CTRL, plusarg_int("FEXT_DWELL", FEXT_DWELL_FRAMES), 4'hF, 0);
  endtask

  // channel skew per pair and the DESKEW that aligns it
  task program_skew(int skew [NUM_PAIRS]);
    int unsigned word;
    int          largest;
    largest = 0;
    foreach (skew[p]) if (skew[p] > largest) largest = skew[p];
    word = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.channel.skew[p] = skew[p];
      word |= (largest - skew[p]) << (8 * p);
    end
    write_reg(REG_DESKEW, word, 4'hF, 0);
  endtask

  // cold start with FEXT, then data mode through the FEXT dwell; symbol
  // errors count from the end of the dwell
  task fext_to_data(int skew [NUM_PAIRS]);
    foreach (skew[p]) skew[p] = plusarg_int($sformatf("SKEW%0d", p), skew[p]);
    foreach (skew[p]) env.channel.skew[p] = skew[p];
    // +REAL_MODEL runs the real-valued model on its own reference link
    fext_ref = null;
    if (env.sb.use_real) begin
      apd_ref_partner ref_partner;
      ref_partner = new(seed, env.prbs_master);
      env.partner = ref_partner;
      fext_ref = new(echo_taps, next_taps, env, ref_partner);
      env.sb.real_model = fext_ref;
    end
    setup_channel(100.0);
    require_fext();
    wait_live();
    program_skew(skew);
    program_fext();
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    export_dfe();
    if (fext_ref != null) fext_ref.export_dfe();
    go_data();
    run(FRAME_CYCLES * plusarg_int("FEXT_DWELL", FEXT_DWELL_FRAMES));
    env.meter.clear();
  endtask

  // ===========================================================================
  // Probe: depth that 16 taps on unfolded decisions can reach, zero skew
  // ===========================================================================
  // The FEXT of path q into p through the victim's gain and FFE is h[i]
  // against the disturber's precoded symbols, and the unfolded decisions are
  // those symbols through 1 + B of the disturber's precoder. Sixteen taps W
  // on the decisions leave h - (1 + B) * W, whose least-squares minimum is
  // the bound on the power removed. The truncation figure is the test's own
  // metric, h / (1 + B) outside the window.
  apd_ref_link fext_ref;

  function void fext_bound(int p, int j, real ffe [FFE_TAPS], real gain, real dfe [DFE_TAPS],
                           real taps [FEXT_TAPS], output real trunc_db, output real ls_db,
                           output real taps_db);
    localparam int ROWS = FEXT_SPAN + FEXT_TAPS + DFE_TAPS;
    int  q;
    int  first;
    real precoded [ROWS];
    real decided  [ROWS];
    real one_b    [DFE_TAPS + 1];
    real matrix   [FEXT_TAPS][FEXT_TAPS + 1];
    real total;
    real outside;
    real energy;
    real residual;
    real fit      [ROWS];
    q     = disturber(p, j);
    first = -FEXT_DELTA_FIRST - 2;
    one_b[0] = 1.0;
    for (int k = 1; k <= DFE_TAPS; k++) one_b[k] = dfe[k - 1];
    for (int i = 0; i < ROWS; i++) begin
      precoded[i] = 0.0;
      for (int k = 0; k < FFE_TAPS; k++) begin
        int lag;
        lag = i + FEXT_DELTA_FIRST + 7 - k;
        if (lag >= 1 && lag < FAR_LEN)
          precoded[i] += ffe[k] * gain * env.channel.fext_response[q][p][lag];
      end
      decided[i] = precoded[i];
      for (int m = 1; m <= DFE_TAPS && m <= i; m++) decided[i] -= one_b[m] * decided[i - m];
    end

    // tap k meets the decision of partner offset k - 2, row k + first
    total   = 0.0;
    outside = 0.0;
    energy  = 0.0;
    foreach (decided[i]) begin
      total += decided[i] ** 2;
      if (i < first || i >= first + FEXT_TAPS) outside += decided[i] ** 2;
      energy += precoded[i] ** 2;
    end
    trunc_db = 10.0 * $log10(total / outside);

    // normal equations of the least-squares taps, Gauss-Jordan elimination
    for (int a = 0; a < FEXT_TAPS; a++) begin
      for (int b = 0; b < FEXT_TAPS; b++) begin
        matrix[a][b] = 0.0;
        for (int m = 0; m <= DFE_TAPS; m++)
          if (m + a - b >= 0 && m + a - b <= DFE_TAPS) matrix[a][b] += one_b[m] * one_b[m + a - b];
      end
      matrix[a][FEXT_TAPS] = 0.0;
      for (int m = 0; m <= DFE_TAPS; m++)
        if (first + a + m < ROWS) matrix[a][FEXT_TAPS] += one_b[m] * precoded[first + a + m];
    end
    for (int c = 0; c < FEXT_TAPS; c++) begin
      real pivot;
      pivot = matrix[c][c];
      for (int b = 0; b <= FEXT_TAPS; b++) matrix[c][b] /= pivot;
      for (int a = 0; a < FEXT_TAPS; a++)
        if (a != c) begin
          real factor;
          factor = matrix[a][c];
          for (int b = 0; b <= FEXT_TAPS; b++) matrix[a][b] -= factor * matrix[c][b];
        end
    end

    // residual of the least-squares taps and of the given taps
    foreach (fit[i]) fit[i] = precoded[i];
    for (int k = 0; k < FEXT_TAPS; k++)
      for (int m = 0; m <= DFE_TAPS; m++)
        if (first + k + m < ROWS) fit[first + k + m] -= one_b[m] * matrix[k][FEXT_TAPS];
    residual = 0.0;
    foreach (fit[i]) residual += fit[i] ** 2;
    ls_db = 10.0 * $log10(energy / residual);
    foreach (fit[i]) fit[i] = precoded[i];
    for (int k = 0; k < FEXT_TAPS; k++)
      for (int m = 0; m <= DFE_TAPS; m++)
        if (first + k + m < ROWS) fit[first + k + m] -= one_b[m] * taps[k];
    residual = 0.0;
    foreach (fit[i]) residual += fit[i] ** 2;
    taps_db = 10.0 * $log10(energy / residual);
  endfunction

  // the bound with the block's equalizers and, with +REAL_MODEL, the
  // real-valued model's, each against its own FEXT taps
  function void fext_bound_report();
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        int  q;
        real dfe   [DFE_TAPS];
        real taps  [FEXT_TAPS];
        real ffe   [FFE_TAPS];
        real trunc_db;
        real ls_db;
        real taps_db;
        string line;
        q = disturber(p, j);
        for (int k = 0; k < DFE_TAPS; k++)
          dfe[k] = real'(env.partner.thp_taps[env.channel.pair_source[q]][k]) / DFE_TAP_SCALE;
        for (int k = 0; k < FEXT_TAPS; k++) taps[k] = real'(fext_coef[p][j][k]) / FEXT_STORED_SCALE;
        fext_bound(p, j, fext_ffe[p], fext_gain[p], dfe, taps, trunc_db, ls_db, taps_db);
        line = $sformatf("FEXT bound path %0d->%0d: block equalizer, truncation %0.1f dB, 16 taps %0.1f dB, block taps %0.1f dB",
                         q, p, trunc_db, ls_db, taps_db);
        if (fext_ref != null) begin
          for (int k = 0; k < DFE_TAPS; k++) dfe[k] = fext_ref.ref_taps[env.channel.pair_source[q]][k] / DFE_TAP_SCALE;
          for (int k = 0; k < FEXT_TAPS; k++) taps[k] = fext_ref.fext_coef[p][j][k] / FEXT_STORED_SCALE;
          for (int k = 0; k < FFE_TAPS; k++) ffe[k] = fext_ref.ffe_coef[p][k] / FFE_STORED_SCALE;
          fext_bound(p, j, ffe, fext_ref.gain[p] / GAIN_SCALE, dfe, taps, trunc_db, ls_db, taps_db);
          line = {line, $sformatf("; real-valued, truncation %0.1f dB, 16 taps %0.1f dB, its taps %0.1f dB",
                                  trunc_db, ls_db, taps_db)};
        end
        $display("%s", line);
      end
  endfunction

  // Error power of the final slicer with and without the FEXT term over the
  // data symbols of the next cycles. The figures come from the bit-exact
  // model, whose ports match the block in every cycle, because the term
  // itself is not observed at the ports.
  task fext_snr(longint cycles, output real with_db [NUM_PAIRS], output real without_db [NUM_PAIRS]);
    real    sum_with    [NUM_PAIRS];
    real    sum_without [NUM_PAIRS];
    longint count       [NUM_PAIRS];
    int     last;
    apd_model_pkg::apd_model model;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      sum_with[p]    = 0.0;
      sum_without[p] = 0.0;
      count[p]       = 0;
    end
    model = env.sb.model;
    last  = model.cycle;
    repeat (cycles) begin
      tick();
      model = env.sb.model;
      if (model.cycle == last) continue;
      last = model.cycle;
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          int m;
          int v;
          int e;
          m = (2 * (last - 12) + l) & apd_model_pkg::SYM_MASK;
          if (!model.desk_data[p][m] || !model.desk_valid[p][m]) continue;
          v = apd_model_pkg::sign_extend(model.desk_u[p][m], FOLD_W);
          e = v - 256 * (2 * (v >>> 9) + 1);
          sum_with[p]    += (real'(model.final_err[p][m]) / 256.0) ** 2;
          sum_without[p] += (real'(e) / 256.0) ** 2;
          count[p]++;
        end
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (count[p] == 0)
        env.sb.fail(env.cycle, $sformatf("data symbols of pair %0d in the FEXT measurement", p),
                    "some", "none");
      with_db[p]    = apd_measure::snr_of_mse(sum_with[p] / count[p]);
      without_db[p] = apd_measure::snr_of_mse(sum_without[p] / count[p]);
    end
  endtask

  // gain and FFE of every pair, read through the registers
  task read_equalizers();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int unsigned data;
      read_reg(REG_GAIN + 4 * p, data, 0);
      fext_gain[p] = real'(data) / GAIN_SCALE;
      for (int k = 0; k < FFE_TAPS; k++) begin
        int value;
        read_coef(CLASS_FFE, p, 0, k, value, 0);
        fext_ffe[p][k] = real'(value) / FFE_STORED_SCALE;
      end
    end
  endtask

  // every FEXT coefficient through COEF_DATA
  task read_fext(int victim = -1);
    for (int p = 0; p < NUM_PAIRS; p++)
      if (victim < 0 || victim == p)
        for (int j = 0; j < OTHER_PAIRS; j++)
          for (int k = 0; k < FEXT_TAPS; k++) read_coef(CLASS_FEXT, p, j, k, fext_coef[p][j][k], 0);
  endtask

  // The channel's FEXT of path j of victim p seen through the victim's gain
  // and FFE, as the response to the disturber's unfolded decisions: the
  // response to the precoded symbols divided by the disturber's 1 + B. A
  // term coupled with the victim's timing meets tap k at partner offset
  // delta = k - 2 - d_q + min(d_p, d_q), and a term coupled nearer the
  // receiver moves towards the disturber's timing by its delay offset.
  function void fext_expected(int p, int j, output real taps [FEXT_TAPS], output real total,
                              output real outside);
    int  q;
    int  window;
    int  first;
    real precoded [FEXT_SPAN];
    real decided  [FEXT_SPAN];
    real weight   [apd_channel::FEXT_OFFSETS];
    real spread   [FEXT_SPAN + apd_channel::FEXT_OFFSETS];
    q      = disturber(p, j);
    window = (env.deskew_reg[p] < env.deskew_reg[q]) ? env.deskew_reg[p] : env.deskew_reg[q];
    for (int i = 0; i < FEXT_SPAN; i++) begin
      precoded[i] = 0.0;
      for (int k = 0; k < FFE_TAPS; k++) begin
        int lag;
        lag = i + FEXT_DELTA_FIRST + 7 - k;
        if (lag >= 1 && lag < FAR_LEN)
          precoded[i] += fext_ffe[p][k] * fext_gain[p] * env.channel.fext_response[q][p][lag];
      end
      decided[i] = precoded[i];
      for (int m = 1; m <= DFE_TAPS && m <= i; m++)
        decided[i] -= real'(env.partner.thp_taps[env.channel.pair_source[q]][m - 1]) / DFE_TAP_SCALE
                      * decided[i - m];
    end

    // coupling along the cable
    env.channel.fext_spread(p, q, weight);
    foreach (spread[i]) spread[i] = 0.0;
    for (int i = 0; i < FEXT_SPAN; i++)
      foreach (weight[offset]) spread[i + offset] += weight[offset] * decided[i];
    first = env.channel.fext_relative(p, q);
    if (first > 0) first = 0;

    foreach (taps[k]) taps[k] = 0.0;
    total   = 0.0;
    outside = 0.0;
    foreach (spread[i]) begin
      int k;
      k      = i + FEXT_DELTA_FIRST + 2 + env.deskew_reg[q] - window + first;
      total += spread[i] ** 2;
      if (k >= 0 && k < FEXT_TAPS) taps[k] = spread[i];
      else outside += spread[i] ** 2;
    end
  endfunction

  // residual of every path against the channel, in dB below the path's FEXT
  function void fext_suppression(output real suppression [NUM_PAIRS][OTHER_PAIRS],
                                 output real outside_db [NUM_PAIRS][OTHER_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        real taps [FEXT_TAPS];
        real total;
        real outside;
        real residual;
        fext_expected(p, j, taps, total, outside);
        residual = outside;
        for (int k = 0; k < FEXT_TAPS; k++)
          residual += (real'(fext_coef[p][j][k]) / FEXT_STORED_SCALE - taps[k]) ** 2;
        suppression[p][j] = (residual <= 0.0) ? 99.0 : 10.0 * $log10(total / residual);
        outside_db[p][j]  = (outside <= 0.0) ? 99.0 : 10.0 * $log10(total / outside);
        $display("FEXT path %0d->%0d: deskew %0d/%0d, taps 0-5 %0d %0d %0d %0d %0d %0d (channel %0.0f %0.0f %0.0f %0.0f %0.0f %0.0f), residual %0.1f dB below, outside the window %0.1f dB below",
                 disturber(p, j), p, env.deskew_reg[disturber(p, j)], env.deskew_reg[p],
                 fext_coef[p][j][0], fext_coef[p][j][1], fext_coef[p][j][2], fext_coef[p][j][3],
                 fext_coef[p][j][4], fext_coef[p][j][5], taps[0] * FEXT_STORED_SCALE,
                 taps[1] * FEXT_STORED_SCALE, taps[2] * FEXT_STORED_SCALE, taps[3] * FEXT_STORED_SCALE,
                 taps[4] * FEXT_STORED_SCALE, taps[5] * FEXT_STORED_SCALE, suppression[p][j],
                 outside_db[p][j]);
      end
  endfunction

  // worst path against the suppression target
  function void check_suppression(string name, real suppression [NUM_PAIRS][OTHER_PAIRS]);
    real worst;
    int  worst_p;
    int  worst_j;
    worst = 99.0;
    worst_p = 0;
    worst_j = 0;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int j = 0; j < OTHER_PAIRS; j++)
        if (suppression[p][j] < worst) begin
          worst   = suppression[p][j];
          worst_p = p;
          worst_j = j;
        end
    $display("FIGURE %s %0.1f dB target %0.1f", name, worst, FEXT_SUPPRESS_DB);
    if (worst < FEXT_SUPPRESS_DB)
      env.sb.fail(env.cycle, $sformatf("FEXT residual of path %0d->%0d", disturber(worst_p, worst_j), worst_p),
                  $sformatf(">= %0.1f dB below the path", FEXT_SUPPRESS_DB), $sformatf("%0.1f dB", worst));
  endfunction

  task fext_report_snr(string name, real with_db [NUM_PAIRS], real without_db [NUM_PAIRS]);
    real worst;
    worst = 99.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("SNR pair %0d: %0.2f dB with the FEXT canceller, %0.2f dB without, gain %0.2f dB",
               p, with_db[p], without_db[p], with_db[p] - without_db[p]);
      if (with_db[p] - without_db[p] < worst) worst = with_db[p] - without_db[p];
    end
    $display("FIGURE %s %0.2f dB target %0.1f", name, worst, FEXT_GAIN_DB);
    if (worst < FEXT_GAIN_DB)
      env.sb.fail(env.cycle, "SNR gain of the FEXT canceller", $sformatf(">= %0.1f dB", FEXT_GAIN_DB),
                  $sformatf("%0.2f dB", worst));
  endtask

  // ===========================================================================
  // FEXT: data-mode entry with the strongest FEXT of the channel class
  // ===========================================================================
  task test_fext_entry();
    int  skew [NUM_PAIRS];
    real with_db     [NUM_PAIRS];
    real without_db  [NUM_PAIRS];
    real suppression [NUM_PAIRS][OTHER_PAIRS];
    real outside_db  [NUM_PAIRS][OTHER_PAIRS];
    skew = '{0, 0, 0, 0};
    fext_to_data(skew);
    fext_snr(FEXT_MEASURE, with_db, without_db);
    read_equalizers();
    read_fext();
    fext_suppression(suppression, outside_db);
    fext_bound_report();
    fext_report_snr("fext_entry_gain", with_db, without_db);
    check_suppression("fext_entry_residual", suppression);
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // FEXT: sixteen symbols of skew
  // ===========================================================================
  task test_fext_skew();
    int  skew [NUM_PAIRS];
    real with_db     [NUM_PAIRS];
    real without_db  [NUM_PAIRS];
    real suppression [NUM_PAIRS][OTHER_PAIRS];
    real outside_db  [NUM_PAIRS][OTHER_PAIRS];
    skew = '{0, 16, 5, 11};
    fext_to_data(skew);
    fext_snr(FEXT_MEASURE, with_db, without_db);
    read_equalizers();
    read_fext();
    fext_suppression(suppression, outside_db);
    fext_report_snr("fext_skew_gain", with_db, without_db);
    report_symbols(1'b1);
    check_suppression("fext_skew_residual", suppression);
  endtask

  // ===========================================================================
  // FEXT: unequal deskew, adaptation against the model
  // ===========================================================================
  task test_fext_deskew();
    int  skew [NUM_PAIRS];
    int  first [NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];
    real with_db     [NUM_PAIRS];
    real without_db  [NUM_PAIRS];
    real early       [NUM_PAIRS][OTHER_PAIRS];
    real suppression [NUM_PAIRS][OTHER_PAIRS];
    real outside_db  [NUM_PAIRS][OTHER_PAIRS];
    bit  moved;
    skew = '{0, 6, 0, 2};
    fext_to_data(skew);

    // every read is compared with the model by the scoreboard
    read_equalizers();
    read_fext();
    first = fext_coef;
    fext_suppression(early, outside_db);
    fext_snr(FEXT_MEASURE, with_db, without_db);
    read_equalizers();
    read_fext();
    fext_suppression(suppression, outside_db);
    moved = 1'b0;
    foreach (first[p, j, k]) if (first[p][j][k] != fext_coef[p][j][k]) moved = 1'b1;
    if (!moved) env.sb.fail(env.cycle, "FEXT coefficients under tracking", "adapting", "all held");
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int j = 0; j < OTHER_PAIRS; j++)
        $display("FEXT path %0d->%0d: residual %0.1f dB after the dwell, %0.1f dB at the end",
                 disturber(p, j), p, early[p][j], suppression[p][j]);
    fext_report_snr("fext_deskew_gain", with_db, without_db);
    check_suppression("fext_deskew_residual", suppression);
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // FEXT: clip burst on one pair
  // ===========================================================================
  task test_fext_clip();
    int  skew [NUM_PAIRS];
    int  pair;
    int  held_a [NUM_PAIRS][FEXT_TAPS];
    int  held_b [NUM_PAIRS][FEXT_TAPS];
    int  own_a  [OTHER_PAIRS][FEXT_TAPS];
    int  own_b  [OTHER_PAIRS][FEXT_TAPS];
    real before_with     [NUM_PAIRS];
    real before_without  [NUM_PAIRS];
    real during_with     [NUM_PAIRS];
    real during_without  [NUM_PAIRS];
    real after_with      [NUM_PAIRS];
    real after_without   [NUM_PAIRS];
    skew = '{0, 0, 0, 0};
    fext_to_data(skew);
    write_reg(REG_CLIP_WINDOW, FEXT_CLIP_WINDOW, 4'hF, 0);
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    fext_snr(FEXT_MEASURE / 2, before_with, before_without);

    // burst, then the taps that read the clipping pair twice inside its window
    env.meter.clear();
    env.afe.clip_burst(pair, FEXT_CLIP_BURST, env.rng_test.coin() ? 1 : -1);
    run(FEXT_CLIP_BURST + FEXT_LINE_DRAIN);
    if (!env.sb.model.clip_open(pair))
      env.sb.fail(env.cycle, $sformatf("clip window of pair %0d after the burst", pair), "open", "closed");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p == pair) continue;
      for (int k = 0; k < FEXT_TAPS; k++)
        read_coef(CLASS_FEXT, p, (pair < p) ? pair : pair - 1, k, held_a[p][k], 0);
    end
    for (int j = 0; j < OTHER_PAIRS; j++)
      for (int k = 0; k < FEXT_TAPS; k++) read_coef(CLASS_FEXT, pair, j, k, own_a[j][k], 0);
    fext_snr(FEXT_MEASURE / 8, during_with, during_without);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p == pair) continue;
      for (int k = 0; k < FEXT_TAPS; k++)
        read_coef(CLASS_FEXT, p, (pair < p) ? pair : pair - 1, k, held_b[p][k], 0);
    end
    for (int j = 0; j < OTHER_PAIRS; j++)
      for (int k = 0; k < FEXT_TAPS; k++) read_coef(CLASS_FEXT, pair, j, k, own_b[j][k], 0);
    if (!env.sb.model.clip_open(pair))
      env.sb.fail(env.cycle, $sformatf("clip window of pair %0d at the second reading", pair), "open",
                  "closed");

    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p == pair) continue;
      for (int k = 0; k < FEXT_TAPS; k++)
        if (held_a[p][k] != held_b[p][k])
          env.sb.fail(env.cycle, $sformatf("FEXT tap %0d of path %0d->%0d inside the clip window", k, pair, p),
                      $sformatf("%0d", held_a[p][k]), $sformatf("%0d", held_b[p][k]));
    end
    for (int j = 0; j < OTHER_PAIRS; j++)
      for (int k = 0; k < FEXT_TAPS; k++)
        if (own_a[j][k] != own_b[j][k])
          env.sb.fail(env.cycle, $sformatf("FEXT tap %0d of path %0d->%0d inside the clip window", k,
                                           disturber(pair, j), pair),
                      $sformatf("%0d", own_a[j][k]), $sformatf("%0d", own_b[j][k]));

    // after the window
    while (env.sb.model.clip_open(pair)) tick();
    run(FEXT_LINE_DRAIN);
    fext_snr(FEXT_MEASURE / 2, after_with, after_without);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("SNR pair %0d%s: before %0.2f dB (%0.2f without FEXT correction), in the window %0.2f dB (%0.2f), after %0.2f dB (%0.2f)",
               p, (p == pair) ? " (clipped)" : "", before_with[p], before_without[p], during_with[p],
               during_without[p], after_with[p], after_without[p]);
      if (p == pair) continue;
      if (during_with[p] < during_without[p])
        env.sb.fail(env.cycle, $sformatf("SNR of pair %0d in the clip window of pair %0d", p, pair),
                    $sformatf(">= %0.2f dB without FEXT correction", during_without[p]),
                    $sformatf("%0.2f dB", during_with[p]));
      if (env.meter.errors[p] != 0)
        env.sb.fail(env.cycle, $sformatf("symbol errors of pair %0d around the clip of pair %0d", p, pair),
                    "0", $sformatf("%0d", env.meter.errors[p]));
    end
    if (env.meter.symbols[(pair + 1) % NUM_PAIRS] == 0)
      env.sb.fail(env.cycle, "data-mode symbols checked around the clip", "some", "none");
  endtask

  // ===========================================================================
  // FEXT: class-5 access and FEXT_CTRL
  // ===========================================================================
  task test_fext_access();
    int unsigned data;
    int          value;
    int          limit;
    setup_channel(20.0);
    wait_live();
    read_reg(REG_FEXT_CTRL, data, 0);
    if (data != FEXT_CTRL_RESET)
      env.sb.fail(env.cycle, "FEXT_CTRL reset value", $sformatf("0x%08h", FEXT_CTRL_RESET),
                  $sformatf("0x%08h", data));
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned word;
      bit [3:0]    strb;
      word = 32'(env.rng_test.next());
      strb = 4'(env.rng_test.range(0, 15));
      write_reg(REG_FEXT_CTRL, word, strb, 0);
    end
    write_reg(REG_FEXT_CTRL, 32'hABCD_0123, 4'hF, 0);
    read_reg(REG_FEXT_CTRL, data, 0);
    if (data != 32'h0123)
      env.sb.fail(env.cycle, "FEXT_CTRL read-back", "0x00000123", $sformatf("0x%08h", data));

    // writes and reads held by FREEZE in the data state
    write_reg(REG_CTRL, CTRL_FREEZE, 4'hF, 0);
    write_reg(REG_CMD, CMD_GO | ST_DATA, 4'hF, 0);
    wait_state(ST_DATA, 64);
    limit = (1 << (FEXT_COEF_W + COEF_XFRAC - 1)) - 1;
    for (int trial = 0; trial < 24; trial++) begin
      int pair;
      int path;
      int tap;
      int written;
      int expected;
      pair    = env.rng_test.range(0, NUM_PAIRS - 1);
      path    = env.rng_test.range(0, OTHER_PAIRS - 1);
      tap     = env.rng_test.range(0, FEXT_TAPS - 1);
      case (trial % 4)
        0:       written = limit + 1 + env.rng_test.range(0, 1000);
        1:       written = -limit - 2 - env.rng_test.range(0, 1000);
        default: written = env.rng_test.range(-limit - 1, limit);
      endcase
      expected = (written > limit) ? limit : (written < -limit - 1) ? -limit - 1 : written;
      write_coef(CLASS_FEXT, pair, path, tap, written, 0);
      read_coef(CLASS_FEXT, pair, path, tap, value, 0);
      if (value != expected)
        env.sb.fail(env.cycle, $sformatf("FEXT tap %0d path %0d pair %0d after writing %0d", tap, path, pair,
                                         written), $sformatf("%0d", expected), $sformatf("%0d", value));
    end

    // outside the built taps
    for (int trial = 0; trial < 8; trial++) begin
      int pair;
      pair = env.rng_test.range(0, NUM_PAIRS - 1);
      if (trial % 2 == 0) read_coef(CLASS_FEXT, pair, OTHER_PAIRS, env.rng_test.range(0, FEXT_TAPS - 1), value, 1);
      else write_coef(CLASS_FEXT, pair, env.rng_test.range(0, OTHER_PAIRS - 1),
                      env.rng_test.range(FEXT_TAPS, 1023), 5, 1);
    end

    // adaptation in the data state, then every tap cleared within a frame of leaving it
    write_reg(REG_CTRL, 0, 4'hF, 0);
    run(200);
    read_reg(REG_STATUS, data, 0);
    $display("STATUS 0x%08h, FEXT saturation bit %0d", data, data[STATUS_SAT_LSB + CLASS_FEXT]);
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64);
    run(2 * FRAME_CYCLES);
    read_fext();
    foreach (fext_coef[p, j, k])
      if (fext_coef[p][j][k] != 0)
        env.sb.fail(env.cycle, $sformatf("FEXT tap %0d path %0d pair %0d outside the data state", k, j, p),
                    "0", $sformatf("%0d", fext_coef[p][j][k]));
  endtask

  // ===========================================================================
  // Link monitor
  // ===========================================================================
  localparam int MON_DET_W           = 10;
  localparam int MON_DET_W_FAST      = 8;
  localparam int MON_DET_START       = 1024;
  localparam int MON_DET_START_FAST  = 256;
  localparam int MON_SPREAD_MAX      = 16;
  localparam int MON_SKEW_FIELD      = 31;
  localparam int MON_MARGIN_TOL      = 3;
  localparam int MON_POLL_READS      = 8;
  localparam longint MON_WAIT_LIMIT  = 200000;

  function int unsigned mon_ctrl_word(int mse_w, bit auto_apply, bit detect, int det_w,
                                      int det_start);
    return (32'(det_start) << MON_DET_START_LSB_ENV) | (32'(det_w) << MON_DET_W_LSB_ENV) |
           (detect ? MON_DETECT : 32'h0) | (auto_apply ? MON_AUTO : 32'h0) | 32'(mse_w);
  endfunction

  // Results the monitor must report for the channel: pair p carries partner
  // lane source[p] and arrives skew[p] symbols late; a pair not found counts
  // as lane offset 0 and skew 0.
  function void mon_expected(int skew [NUM_PAIRS], int source [NUM_PAIRS], bit found [NUM_PAIRS],
                             output int unsigned status, output int unsigned lanes,
                             output int unsigned skew_word, output int unsigned lane_map);
    int lane  [NUM_PAIRS];
    int delta [NUM_PAIRS];
    bit taken [NUM_PAIRS];
    int lowest;
    int largest;
    int smallest;
    bit lane_err;
    bit skew_err;
    lane_err = 1'b0;
    lowest   = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      bit seen;
      seen     = (p == 0) || found[p];
      lane[p]  = seen ? source[p] - source[0] : 0;
      delta[p] = seen ? skew[p] - skew[0] : 0;
      if (!seen) lane_err = 1'b1;
      if (lane[p] < lowest) lowest = lane[p];
    end
    foreach (taken[s]) taken[s] = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      lane[p] -= lowest;
      if (lane[p] >= NUM_PAIRS || taken[lane[p]]) lane_err = 1'b1;
      else taken[lane[p]] = 1'b1;
    end
    largest  = 0;
    smallest = 0;
    foreach (delta[p]) begin
      if (delta[p] > largest) largest = delta[p];
      if (delta[p] < smallest) smallest = delta[p];
    end
    skew_err  = largest - smallest > MON_SPREAD_MAX;
    status    = MON_DONE | (skew_err ? MON_SKEW_ERR : 0) | (lane_err ? MON_LANE_ERR : 0);
    lanes     = 0;
    skew_word = 0;
    lane_map  = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int deskew;
      deskew     = largest - delta[p];
      lanes     |= (lane[p] & 3) << (2 * p);
      skew_word |= ((deskew > MON_SKEW_FIELD) ? MON_SKEW_FIELD : deskew) << (8 * p);
      if (lane[p] < NUM_PAIRS) lane_map |= p << (2 * lane[p]);
    end
  endfunction

  // back-to-back reads, each one compared with the model by the scoreboard
  task poll_reg(int unsigned addr, int reads);
    apd_apb_txn last;
    for (int i = 0; i < reads; i++) begin
      last = new(1'b0, addr, 0, 4'h0, 3'(env.rng_test.range(0, 7)), 0);
      env.apb.push(last);
    end
    while (!last.done) tick();
  endtask

  // the last dwell has ended and its results are on their way
  function bit mon_result_due();
    return !env.sb.model.mon.running && env.sb.model.mon.busy;
  endfunction

  task wait_mon(string what, bit poll_offset);
    longint start;
    start = env.cycle;
    while (!mon_result_due()) begin
      tick();
      if (env.cycle - start > MON_WAIT_LIMIT)
        env.sb.fail(env.cycle, {"end of the last dwell, ", what}, "reached", "still waiting");
    end
    if (poll_offset) tick();
    poll_reg(REG_MON_STATUS, MON_POLL_READS);
    while (!env.sb.model.mon.done) tick();
  endtask

  task mon_check(string what, int skew [NUM_PAIRS], int source [NUM_PAIRS], bit found [NUM_PAIRS],
                 output int unsigned skew_word, output int unsigned lane_map);
    int unsigned status;
    int unsigned lanes;
    int unsigned data;
    mon_expected(skew, source, found, status, lanes, skew_word, lane_map);
    read_reg(REG_MON_STATUS, data, 0);
    $display("MONITOR %s: status 0x%02h lanes 0x%02h (expected 0x%02h 0x%02h)", what, data,
             env.sb.model.mon.lanes_word, status, lanes);
    if ((data & ~MON_APPLIED) != status)
      env.sb.fail(env.cycle, {"MON_STATUS, ", what}, $sformatf("0x%02h", status), $sformatf("0x%02h", data));
    read_reg(REG_MON_LANES, data, 0);
    if (data != lanes)
      env.sb.fail(env.cycle, {"MON_LANES, ", what}, $sformatf("0x%02h", lanes), $sformatf("0x%02h", data));
    read_reg(REG_MON_SKEW, data, 0);
    if (data != skew_word)
      env.sb.fail(env.cycle, {"MON_SKEW, ", what}, $sformatf("0x%08h", skew_word), $sformatf("0x%08h", data));
  endtask

  // DESKEW and LANE_MAP after a frame boundary, and the testbench view of them
  task mon_check_lanes(string what, int unsigned deskew, int unsigned lane_map);
    int unsigned data;
    read_reg(REG_DESKEW, data, 0);
    if (data != deskew)
      env.sb.fail(env.cycle, {"DESKEW, ", what}, $sformatf("0x%08h", deskew), $sformatf("0x%08h", data));
    read_reg(REG_LANE_MAP, data, 0);
    if (data != lane_map)
      env.sb.fail(env.cycle, {"LANE_MAP, ", what}, $sformatf("0x%02h", lane_map), $sformatf("0x%02h", data));
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.deskew_reg[p]   = (deskew >> (8 * p)) & 'h1F;
      env.lane_map_reg[p] = (lane_map >> (2 * p)) & 3;
    end
  endtask

  task set_channel_lanes(int skew [NUM_PAIRS], int source [NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.channel.skew[p]        = skew[p];
      env.channel.pair_source[p] = source[p];
    end
  endtask

  // ===========================================================================
  // Link monitor: sixteen symbols of skew and a pair swap, found and applied
  // ===========================================================================
  task test_mon_skew_swap();
    int          skew   [NUM_PAIRS];
    int          source [NUM_PAIRS];
    bit          found  [NUM_PAIRS];
    int unsigned skew_word;
    int unsigned lane_map;
    int unsigned data;
    longint      start;
    skew   = '{6, 0, 16, 11};
    source = '{2, 0, 3, 1};
    found  = '{1, 1, 1, 1};
    set_channel_lanes(skew, source);
    setup_channel(100.0);
    $display("FEXT loss %0.1f dB", env.channel.fext_loss_db);
    wait_live();
    program_fext();
    program_training();
    write_reg(REG_MON_CTRL, mon_ctrl_word(10, 1'b1, 1'b1, MON_DET_W,
                                          plusarg_int("DET_START", MON_DET_START)), 4'hF, 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);

    // found, then loaded at a frame boundary while the equalizer trains
    wait_mon("skew and swap", 1'b0);
    mon_check("skew and swap", skew, source, found, skew_word, lane_map);
    start = env.cycle;
    while (!env.sb.model.mon.applied) begin
      tick();
      if (env.cycle - start > 4 * FRAME_CYCLES * 4)
        env.sb.fail(env.cycle, "APPLIED after the results", "within two frames", "not set");
    end
    poll_reg(REG_DESKEW, 2);
    read_reg(REG_MON_STATUS, data, 0);
    if (data != (MON_DONE | MON_APPLIED))
      env.sb.fail(env.cycle, "MON_STATUS after the apply", "0x09", $sformatf("0x%02h", data));
    mon_check_lanes("skew and swap", skew_word, lane_map);
    if (env.model_state != ST_EQUALIZER)
      env.sb.fail(env.cycle, "training state at the apply", "equalizer", $sformatf("%0d", env.model_state));

    // every output lane carries its partner lane, aligned, in data mode
    for (int i = 0; i < NUM_PAIRS; i++)
      if (source[env.lane_map_reg[i]] != i)
        env.sb.fail(env.cycle, $sformatf("partner lane on output lane %0d", i), $sformatf("%0d", i),
                    $sformatf("%0d", source[env.lane_map_reg[i]]));
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    run(FRAME_CYCLES * plusarg_int("FEXT_DWELL", FEXT_DWELL_FRAMES));
    env.meter.clear();
    expect_clean();
    run(plusarg_int("DATA_CYCLES", DATA_CYCLES));
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Link monitor: SKEW_ERR and LANE_ERR, nothing applied
  // ===========================================================================
  // The near end is silent and the partner sends PAM2 from the start, so the
  // equalizer state is entered by CMD without canceller training.
  task mon_fast_link();
    env.auto_tx      = 1'b0;
    env.near_tx.mode = TX_OFF;
    env.partner.mode = TX_PAM2;
    write_reg(REG_CTRL, plusarg_int("MODE", 0) << CTRL_MODE_LSB, 4'hF, 0);
    wait_live();
    program_training();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
  endtask

  task mon_restart(int unsigned ctrl);
    run(64);
    write_reg(REG_MON_CTRL, ctrl, 4'hF, 0);
  endtask

  task test_mon_errors();
    int          skew   [NUM_PAIRS];
    int          source [NUM_PAIRS];
    bit          found  [NUM_PAIRS];
    int unsigned skew_word;
    int unsigned lane_map;
    int unsigned data;
    int unsigned ctrl;
    longint      start;
    skew   = '{10, 0, 24, 5};
    source = '{0, 1, 2, 3};
    found  = '{1, 1, 1, 1};
    set_channel_lanes(skew, source);
    setup_channel(50.0);
    mon_fast_link();
    ctrl = mon_ctrl_word(10, 1'b1, 1'b1, MON_DET_W_FAST, MON_DET_START_FAST);
    write_reg(REG_MON_CTRL, ctrl, 4'hF, 0);
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64 * (1 << plusarg_int("MODE", 0)));

    // spread of 24 symbols: SKEW_ERR
    wait_mon("spread 24", 1'b0);
    mon_check("spread 24", skew, source, found, skew_word, lane_map);
    run(2 * FRAME_CYCLES * (1 << plusarg_int("MODE", 0)));
    mon_check_lanes("after SKEW_ERR", 0, 32'hE4);

    // polarity swap on pair 2: not found, LANE_ERR
    skew = '{0, 0, 0, 0};
    set_channel_lanes(skew, source);
    env.channel.invert[2] = 1'b1;
    found[2] = 1'b0;
    mon_restart(ctrl);
    wait_mon("inverted pair 2", 1'b1);
    mon_check("inverted pair 2", skew, source, found, skew_word, lane_map);
    env.channel.invert[2] = 1'b0;
    found[2] = 1'b1;

    // pairs 1 and 2 on one partner lane: LANE_ERR
    skew   = '{0, 3, 0, 0};
    source = '{0, 1, 1, 3};
    set_channel_lanes(skew, source);
    mon_restart(ctrl);
    wait_mon("lane twice", 1'b0);
    mon_check("lane twice", skew, source, found, skew_word, lane_map);
    run(2 * FRAME_CYCLES * (1 << plusarg_int("MODE", 0)));
    mon_check_lanes("after LANE_ERR", 0, 32'hE4);

    // a clean swap without AUTO: found, nothing loaded
    skew   = '{2, 0, 5, 1};
    source = '{3, 2, 1, 0};
    set_channel_lanes(skew, source);
    mon_restart(mon_ctrl_word(10, 1'b0, 1'b1, MON_DET_W_FAST, MON_DET_START_FAST));
    wait_mon("no AUTO", 1'b1);
    mon_check("no AUTO", skew, source, found, skew_word, lane_map);
    run(2 * FRAME_CYCLES * (1 << plusarg_int("MODE", 0)));
    read_reg(REG_MON_STATUS, data, 0);
    mon_check_lanes("without AUTO", 0, 32'hE4);

    // with AUTO, restarted in its fourth dwell, then applied
    mon_restart(ctrl);
    start = env.cycle;
    while (!(env.sb.model.mon.running && env.sb.model.mon.run_cycle > 3 * (1 << (MON_DET_W_FAST - 1))))
      tick();
    poll_reg(REG_MON_STATUS, 2);
    write_reg(REG_MON_CTRL, ctrl, 4'hF, 0);
    poll_reg(REG_MON_STATUS, 2);
    wait_mon("AUTO after a restart", 1'b0);
    poll_reg(REG_DESKEW, 6 * (1 << plusarg_int("MODE", 0)));
    mon_check("AUTO after a restart", skew, source, found, skew_word, lane_map);
    read_reg(REG_MON_STATUS, data, 0);
    if (data != (MON_DONE | MON_APPLIED))
      env.sb.fail(env.cycle, "MON_STATUS after the apply", "0x09", $sformatf("0x%02h", data));
    mon_check_lanes("applied", skew_word, lane_map);

    // a state change in a dwell abandons the detection
    mon_restart(ctrl);
    while (!(env.sb.model.mon.running && env.sb.model.mon.run_cycle > (1 << (MON_DET_W_FAST - 1))))
      tick();
    write_reg(REG_CMD, CMD_GO | ST_DFE_EXPORT, 4'hF, 0);
    wait_state(ST_DFE_EXPORT, 64 * (1 << plusarg_int("MODE", 0)));
    poll_reg(REG_MON_STATUS, 4);
    run(8 * (1 << (MON_DET_W_FAST - 1)) * (1 << plusarg_int("MODE", 0)));
    read_reg(REG_MON_STATUS, data, 0);
    if (data != 0)
      env.sb.fail(env.cycle, "MON_STATUS after an abandoned detection", "0x00", $sformatf("0x%02h", data));
  endtask

  // ===========================================================================
  // Link monitor: MSEp and MARGINp
  // ===========================================================================
  // Under FREEZE, with GAIN_INIT 2048 and no transmitter, a constant ADC word
  // a gives u = 32 a (LSB 2^-8 unit) and every symbol decides +1, so the
  // error e = 32 a - 2048 is constant and MSE = 16 e_q^2 whatever MSE_W:
  // a = 0, 60, 64, 56 give e_q = -128, -32, 0, -64 and MSE = 262,144,
  // 16,384, 0 and 65,536.
  localparam int MON_ADC_WORD [NUM_PAIRS] = '{0, 60, 64, 56};
  localparam int MON_MSE_HAND [NUM_PAIRS] = '{262144, 16384, 0, 65536};

  task mon_read_all(int w, int unsigned mon_ref, bit hand);
    int          period;
    int unsigned mse;
    int unsigned data;
    int          margin;
    real         exact;
    period = (1 << plusarg_int("MODE", 0)) * (1 << (((w < 4) ? 4 : w) - 1));
    write_reg(REG_MON_REF, mon_ref, 4'hF, 0);
    write_reg(REG_MON_CTRL, mon_ctrl_word(w, 1'b0, 1'b0, 10, 64), 4'hF, 0);
    run(2 * period + 16);
    poll_reg(mon_mse_reg(0), MON_POLL_READS);
    tick();
    poll_reg(mon_margin_reg(0), MON_POLL_READS);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_reg(mon_mse_reg(p), mse, 0);
      read_reg(mon_margin_reg(p), data, 0);
      margin = int'(data);
      if (hand && mse != MON_MSE_HAND[p])
        env.sb.fail(env.cycle, $sformatf("MSE%0d at MSE_W %0d", p, w), $sformatf("%0d", MON_MSE_HAND[p]),
                    $sformatf("%0d", mse));
      exact = (mse == 0 || mon_ref == 0) ? 0.0 : 80.0 * $log10(real'(mon_ref) / real'(mse));
      $display("FIGURE mon_margin pair %0d MSE_W %0d MON_REF %0d: MSE %0d margin %0d/8 dB, exact %0.2f/8 dB",
               p, w, mon_ref, mse, margin, exact);
      if (mse != 0 && mon_ref != 0 && (real'(margin) - exact > MON_MARGIN_TOL ||
                                         exact - real'(margin) > MON_MARGIN_TOL))
        env.sb.fail(env.cycle, $sformatf("MARGIN%0d at MON_REF %0d, MSE %0d", p, mon_ref, mse),
                    $sformatf("%0.2f +- %0d", exact, MON_MARGIN_TOL), $sformatf("%0d", margin));
    end
  endtask

  task test_mon_mse();
    int          ws   [4] = '{4, 2, 9, 6};
    int unsigned refs [4] = '{11115, 1, 32'hF_FFFF, 0};
    setup_channel(30.0);
    env.adc_override = 1'b1;
    foreach (env.adc_forced[p, l]) env.adc_forced[p][l] = MON_ADC_WORD[p];
    env.auto_tx      = 1'b0;
    env.near_tx.mode = TX_OFF;
    env.partner.mode = TX_PAM2;
    write_reg(REG_CTRL, CTRL_FREEZE | (plusarg_int("MODE", 0) << CTRL_MODE_LSB), 4'hF, 0);
    wait_live();
    program_training();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    write_reg(REG_MON_CTRL, mon_ctrl_word(4, 1'b0, 1'b0, 10, 64), 4'hF, 0);
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64 * (1 << plusarg_int("MODE", 0)));

    // constant errors, hand values
    foreach (ws[i]) mon_read_all(ws[i], refs[i], 1'b1);

    // the partner's PAM2 through the training equalizer
    env.adc_override = 1'b0;
    write_reg(REG_CTRL, plusarg_int("MODE", 0) << CTRL_MODE_LSB, 4'hF, 0);
    mon_read_all(5, 11115, 1'b0);
    mon_read_all(11, 300, 1'b0);
    mon_read_all(7, 32'hF_FFFF, 1'b0);
    mon_read_all(8, 11115, 1'b0);
  endtask
  // ===========================================================================
  // Timing recovery
  // ===========================================================================
  // master tests program their own shifts, the slave test the reset ones
  localparam int TIM_KP_DEFAULT     = 6;
  localparam int TIM_KI_DEFAULT     = 16;
  localparam int TIM_KP_RESET       = (TIM_CTRL_RESET_VALUE >> TIM_KP_LSB) & 'h1F;
  localparam int TIM_KI_RESET       = (TIM_CTRL_RESET_VALUE >> TIM_KI_LSB) & 'h1F;
  // Walk dwells in frames per sixteenth of a code. The training walk takes
  // half a UI inside the equalizer dwell, the data walk suits a tracking
  // shift of 5.
  localparam int TIM_WALK_TRAIN     = 1;
  localparam int TIM_WALK_DATA      = 1024;
  // tim_reset_master moves the reference within a short ramp and catches the
  // walk counter between two moves
  localparam int TIM_RESET_WALK_TRAIN = 1;
  localparam int TIM_RESET_WALK_DATA  = 4;
  localparam int TIM_STEP_LIMIT     = 64;
  localparam int TIM_SETTLE_CYCLES  = 2000;
  localparam int TIM_LOCK_TOLERANCE = 8;
  // The echo bound is the accuracy target against the real-valued model,
  // because the walk may cost no more than the fixed-point arithmetic does.
  localparam real TIM_ECHO_MARGIN_DB = 0.5;
  // far-end phase of tim_half_ui and the phase count it must reach
  localparam real TIM_HALF_UI_OFFSET = -0.5;
  localparam int  TIM_HALF_UI_MOVE   = 56;

  function int mode_plusarg();
    return plusarg_int("MODE", 0);
  endfunction

  function int unsigned tim_ctrl_word(bit enable, bit freeze, int kp = TIM_KP_DEFAULT,
                                      int ki = TIM_KI_DEFAULT);
    return (enable ? TIM_ENABLE : 0) | (freeze ? TIM_FREEZE : 0) |
           (plusarg_int("TIM_INVERT", 0) ? TIM_INVERT : 0) | TIM_PAIRS_ALL |
           (plusarg_int("TIM_KP", kp) << TIM_KP_LSB) |
           (plusarg_int("TIM_KI", ki) << TIM_KI_LSB);
  endfunction

  task tim_setup(bit master, bit enable, bit freeze, int walk_train, int walk_data,
                 int kp = TIM_KP_DEFAULT, int ki = TIM_KI_DEFAULT);
    write_reg(REG_CTRL, (master ? CTRL_MASTER : 0) | (mode_plusarg() << CTRL_MODE_LSB), 4'hF, 0);
    write_reg(REG_TIM_CTRL, tim_ctrl_word(enable, freeze, kp, ki), 4'hF, 0);
    write_reg(REG_TIM_WALK, (walk_data << 16) | walk_train, 4'hF, 0);
  endtask

  // one manual step, back when the unit has taken it
  task tim_step_once(int direction);
    int unsigned data;
    write_reg(REG_TIM_STEP, (direction > 0) ? TIM_STEP_UP : TIM_STEP_DOWN, 4'hF, 0);
    for (int i = 0; i < TIM_STEP_LIMIT; i++) begin
      read_reg(REG_TIM_STEP, data, 0);
      if (data == 0) return;
    end
    env.sb.fail(env.cycle, "TIM_STEP request taken", "within a frame", "still pending");
  endtask

  // phase count, reference and split as the block reads them
  static function int field(int unsigned word, int lsb, int width);
    int value;
    value = int'((word >> lsb) & ((1 << width) - 1));
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  task tim_report(string label);
    int unsigned code;
    int unsigned phase;
    int unsigned split;
    int unsigned integ;
    read_reg(REG_TIM_CODE, code, 0);
    read_reg(REG_TIM_PHASE, phase, 0);
    read_reg(REG_TIM_SPLIT, split, 0);
    read_reg(REG_TIM_INTEG, integ, 0);
    $display("TIM %s cycle %0d: code %0d wrap %0d P %0d P_ref %0d k %0d f %0d fw %0d I %0d AFE phase %0d fill %0d (%0d to %0d) errors %0d",
             label, env.cycle, code & 'h7F, field(code, 8, 8), field(phase, 0, 16), field(phase, 16, 16),
             field(split, 0, 4), field(split, 8, 7), (split >> 16) & 'hF, int'(integ), env.afe.phase_codes,
             env.afe.elastic_fill, env.afe.elastic_low, env.afe.elastic_high, env.meter.total_errors());
  endtask

  // train to data mode with the timing unit as programmed
  task tim_train(real length);
    setup_channel(length);
    wait_live();
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * (1 << mode_plusarg()));
    run(EXPORT_CYCLES);
    export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
  endtask

  // ===========================================================================
  // Master: paced steps and the residual against the channel's echo
  // ===========================================================================
  // one step every given number of frames, or back to back with 0
  task tim_ramp(int count, int direction, int frames);
    for (int i = 0; i < count; i++) begin
      longint start;
      start = env.cycle;
      tim_step_once(direction);
      if (env.cycle - start < frames * FRAME_CYCLES) run(frames * FRAME_CYCLES - (env.cycle - start));
    end
  endtask

  // Runs the given cycles and prints, per pair, the echo and NEXT residual
  // of the bit-exact model below the channel's echo and NEXT. The figure
  // only reports and never fails the test.
  task tim_residual(string label, int cycles);
    real    residual_power [NUM_PAIRS];
    real    echo_power     [NUM_PAIRS];
    longint count;
    string  line;
    foreach (residual_power[p]) begin
      residual_power[p] = 0.0;
      echo_power[p]     = 0.0;
    end
    count = 0;
    repeat (cycles) begin
      tick();
      if (!env.out_strobe) continue;
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          int  n;
          real echo;
          real residual;
          n        = 2 * (env.sb.model.cycle - 2) + l;
          echo     = env.channel.echo_part[p][(n + env.time_at_e0) & (apd_channel::HIST - 1)] +
                     env.afe.offset[p];
          residual = echo - real'(env.sb.model.adc_hist[p][n & 255]) +
                     real'(env.sb.model.residual[p][n & 255]) / 64.0;
          residual_power[p] += residual * residual;
          echo_power[p]     += echo * echo;
        end
      count++;
    end
    line = "";
    for (int p = 0; p < NUM_PAIRS; p++)
      line = {line, $sformatf(" %0.1f", (residual_power[p] > 0.0) ?
                                        10.0 * $log10(echo_power[p] / residual_power[p]) : 99.0)};
    $display("FIGURE tim residual %s over %0d output cycles, dB below the echo per pair:%s",
             label, count, line);
  endtask

  // Echo power of the channel ahead of canceller lag 0 at the applied phase,
  // which no canceller tap reaches while the lag origin is 0
  task tim_precursor(string label);
    string line;
    line = "";
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real ahead;
      real total;
      ahead = 0.0;
      total = 0.0;
      for (int j = -1 - (env.afe.phase_codes >>> 7); j < env.channel.echo_taps; j++) begin
        real value;
        value = env.channel.echo_at(p, env.afe.phase_codes, j);
        total += value * value;
        if (j + env.channel.lag_offset() < 0) ahead += value * value;
      end
      line = {line, $sformatf(" %0.1f", (ahead > 0.0) ? 10.0 * $log10(total / ahead) : 99.0)};
    end
    $display("FIGURE tim echo ahead of lag 0 %s, dB below the echo per pair:%s", label, line);
  endtask

  // ===========================================================================
  // Master: one-code steps at an ordinary fraction and at the half-UI point
  // ===========================================================================
  // WALK_TRAIN and WALK_DATA run the walk (0 stops it), RAMP_FRAMES paces
  // the ramp to phase 63
  task test_tim_step();
    int ramp_frames;
    ramp_frames = plusarg_int("RAMP_FRAMES", 0);
    tim_setup(1'b1, 1'b1, 1'b1, plusarg_int("WALK_TRAIN", 0), plusarg_int("WALK_DATA", 0));
    tim_train(plusarg_real("LENGTH", 30.0));
    expect_clean();
    tim_report("data mode");

    // ordinary fraction: up, jitter, back
    tim_step_once(1);
    run(TIM_SETTLE_CYCLES);
    for (int i = 0; i < 8; i++) begin
      tim_step_once(-1);
      tim_step_once(1);
    end
    run(TIM_SETTLE_CYCLES);
    tim_report("phase 1");

    // the partner's delay follows the code up to phase 63
    env.afe.hold_far = 1'b1;
    tim_ramp(62, 1, ramp_frames);
    env.afe.hold_far = 1'b0;
    tim_precursor("at phase 63");
    tim_residual("at phase 63, first 200", 200);
    tim_residual("at phase 63, rest", TIM_SETTLE_CYCLES - 200);
    tim_report("phase 63");

    // 63 to 64 moves the origin, 64 to 65 the fraction, then jitter
    tim_step_once(1);
    tim_residual("at phase 64", TIM_SETTLE_CYCLES);
    tim_report("phase 64");
    tim_step_once(1);
    tim_residual("at phase 65", TIM_SETTLE_CYCLES);
    tim_report("phase 65");
    for (int i = 0; i < 16; i++) begin
      tim_step_once(-1);
      tim_step_once(-1);
      tim_step_once(1);
      tim_step_once(1);
    end
    run(TIM_SETTLE_CYCLES);
    tim_report("after jitter");
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master: phase ramp across PI wraps in both directions
  // ===========================================================================
  // RAMP_FRAMES paces the ramp, 0 steps back to back
  task test_tim_wrap();
    int ramp;
    int ramp_frames;
    ramp        = plusarg_int("RAMP", 160);
    ramp_frames = plusarg_int("RAMP_FRAMES", 0);
    tim_setup(1'b1, 1'b1, 1'b1, TIM_WALK_TRAIN, TIM_WALK_DATA);
    tim_train(plusarg_real("LENGTH", 30.0));
    expect_clean();
    tim_report("data mode");

    // the partner's delay follows, so only the echo path moves
    env.afe.hold_far = 1'b1;
    tim_ramp(ramp, 1, ramp_frames);
    tim_report("ramp up");
    tim_residual("after the ramp up", TIM_SETTLE_CYCLES);
    tim_ramp(2 * ramp, -1, ramp_frames);
    tim_report("ramp down");
    tim_residual("after the ramp down", TIM_SETTLE_CYCLES);
    tim_ramp(ramp, 1, ramp_frames);
    tim_report("back");
    tim_residual("at the end", 4 * TIM_SETTLE_CYCLES);
    tim_report("end");
    if (env.afe.elastic_high - env.afe.elastic_low < 2)
      env.sb.fail(env.cycle, "elastic buffer fill range over the ramp", "two wraps", "fewer");
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master: loop acquisition far from the training phase, reference walk
  // ===========================================================================
  // echo, NEXT and reflection residual of both models against the channel,
  // dB below the echo per pair and over all pairs
  task tim_measure_residual(output real fixed_db [NUM_PAIRS], output real real_db [NUM_PAIRS],
                            output real fixed_all, output real real_all, output longint count);
    real fixed_power [NUM_PAIRS];
    real real_power  [NUM_PAIRS];
    real echo_power  [NUM_PAIRS];
    real fixed_total;
    real real_total;
    real echo_total;
    foreach (echo_power[p]) begin
      fixed_power[p] = 0.0;
      real_power[p]  = 0.0;
      echo_power[p]  = 0.0;
    end
    count = 0;
    repeat (plusarg_int("MEASURE_CYCLES", TIM_SETTLE_CYCLES)) begin
      tick();
      align_observe();
      if (!env.out_strobe) continue;
      if (env.sb.real_model.tim.phase_count != env.sb.model.tim.phase_count ||
          env.sb.real_model.tim.phase_ref != env.sb.model.tim.phase_ref)
        env.sb.fail(env.cycle, "real-valued phase count and reference",
                    $sformatf("P %0d P_ref %0d", env.sb.model.tim.phase_count, env.sb.model.tim.phase_ref),
                    $sformatf("P %0d P_ref %0d", env.sb.real_model.tim.phase_count,
                              env.sb.real_model.tim.phase_ref));
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          int  n;
          real echo;
          real fixed_res;
          real real_res;
          n         = 2 * (env.sb.model.cycle - 2) + l;
          echo      = env.channel.echo_part[p][(n + env.time_at_e0) & (apd_channel::HIST - 1)] +
                      env.afe.offset[p];
          fixed_res = echo - real'(env.sb.model.adc_hist[p][n & 255]) +
                      real'(env.sb.model.residual[p][n & 255]) / 64.0;
          real_res  = echo - env.sb.real_model.adc_hist[p][n & 255] +
                      env.sb.real_model.residual[p][n & 255] / 64.0;
          fixed_power[p] += fixed_res * fixed_res;
          real_power[p]  += real_res * real_res;
          echo_power[p]  += echo * echo;
          if (p == 0) count++;
        end
    end
    fixed_total = 0.0;
    real_total  = 0.0;
    echo_total  = 0.0;
    foreach (echo_power[p]) begin
      fixed_db[p]  = 10.0 * $log10(echo_power[p] / fixed_power[p]);
      real_db[p]   = 10.0 * $log10(echo_power[p] / real_power[p]);
      fixed_total += fixed_power[p];
      real_total  += real_power[p];
      echo_total  += echo_power[p];
    end
    fixed_all = 10.0 * $log10(echo_total / fixed_total);
    real_all  = 10.0 * $log10(echo_total / real_total);
    foreach (echo_power[p]) begin
      residual_rms[p][0] = $sqrt(fixed_power[p] / real'(count));
      residual_rms[p][1] = $sqrt(real_power[p] / real'(count));
    end
  endtask

  // rms residual of the last window per pair, bit-exact and real-valued, ADC codes
  real residual_rms [NUM_PAIRS][2];

  // Decisions against the partner's symbols at the meter's alignment and
  // one and two symbols either side of it, in data mode
  localparam int ALIGN_SPAN = 2;
  bit     align_on;
  longint align_total;
  longint align_match [2 * ALIGN_SPAN + 1];
  real    align_power [2 * ALIGN_SPAN + 1];

  function void align_observe();
    longint previous;
    if (!align_on || !env.out_valid || env.enabled <= 0 || env.model_state != ST_DATA ||
        env.partner.mode != TX_DATA)
      return;
    previous = env.enabled - 1;
    for (int i = 0; i < NUM_PAIRS; i++) begin
      int pair;
      pair = env.lane_map_reg[i];
      for (int l = 0; l < LANES; l++) begin
        longint n;
        longint sent_time;
        int     level;
        n = 2 * (previous - (RX_LATENCY - 1)) + l - env.deskew_reg[pair];
        sent_time = n + env.time_at_e0 - FAR_PRE - env.channel.skew[pair] + env.far_slip;
        if (n < 0 || sent_time < env.partner.data_start + DATA_GUARD_SYMBOLS + ALIGN_SPAN) continue;
        level = 2 * env.out_hard[i][l] - PAM16_MAX;
        align_total++;
        for (int d = -ALIGN_SPAN; d <= ALIGN_SPAN; d++) begin
          int  sent;
          real error;
          sent  = env.partner.data_symbol(env.channel.pair_source[pair], sent_time + d);
          error = real'(env.out_soft[i][l]) / 4.0 - real'(sent);
          error -= THP_MODULO * $floor(error / THP_MODULO + 0.5);
          if (sent == level) align_match[d + ALIGN_SPAN]++;
          align_power[d + ALIGN_SPAN] += error * error;
        end
      end
    end
  endfunction

  // Canceller taps of both models against the channel per path (echo, then
  // NEXT from each disturber), as dB below the pair's echo and NEXT taps
  function void tim_class_report(string label);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real   total;
      real   fixed_error [4];
      real   real_error  [4];
      string line;
      total = 0.0;
      for (int path = 0; path < 4; path++) begin
        int taps;
        taps              = (path == 0) ? echo_taps : next_taps;
        fixed_error[path] = 0.0;
        real_error[path]  = 0.0;
        for (int k = 0; k < taps; k++) begin
          real truth;
          truth              = channel_tap(p, path, k);
          total             += truth * truth;
          fixed_error[path] += (real'(env.sb.model.canc_coef[p][path][k]) / real'(1 << COEF_XFRAC) - truth) ** 2;
          real_error[path]  += (env.sb.real_model.canc_coef[p][path][k] / real'(1 << COEF_XFRAC) - truth) ** 2;
        end
      end
      line = "";
      for (int path = 0; path < 4; path++)
        line = {line, $sformatf(" %0.1f/%0.1f", 10.0 * $log10(total / (fixed_error[path] + 1.0e-30)),
                                10.0 * $log10(total / (real_error[path] + 1.0e-30)))};
      $display("TIM tim_half_ui class residual %s pair %0d, taps against the channel dB below its taps, echo then NEXT 1 to 3, bit-exact/real-valued:%s",
               label, p, line);
    end
  endfunction

  function void tim_ffe_report(string label);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      string fixed_line;
      string real_line;
      fixed_line = "";
      real_line  = "";
      for (int k = 0; k < FFE_TAPS; k++) begin
        fixed_line = {fixed_line, $sformatf(" %0.3f", real'(env.sb.model.ffe_coef[p][k]) / FFE_STORED_SCALE)};
        real_line  = {real_line, $sformatf(" %0.3f", env.sb.real_model.ffe_coef[p][k] / FFE_STORED_SCALE)};
      end
      $display("TIM tim_half_ui FFE %s pair %0d bit-exact:%s", label, p, fixed_line);
      $display("TIM tim_half_ui FFE %s pair %0d real-valued:%s", label, p, real_line);
    end
  endfunction

  task tim_echo_residual(string name, bit check);
    real    fixed_db [NUM_PAIRS];
    real    real_db  [NUM_PAIRS];
    real    fixed_all;
    real    real_all;
    real    excess;
    longint count;
    tim_measure_residual(fixed_db, real_db, fixed_all, real_all, count);
    if (check)
      foreach (fixed_db[p])
        $display("FIGURE %s echo residual pair %0d: bit-exact %0.2f dB, real-valued %0.2f dB below the echo",
                 name, p, fixed_db[p], real_db[p]);
    excess = real_all - fixed_all;
    $display("%s %s echo residual cycle %0d: bit-exact %0.2f dB, real-valued %0.2f dB below the echo over %0d samples per pair, excess %0.2f dB (limit %0.1f dB)",
             check ? "FIGURE" : "TIM", name, env.cycle, fixed_all, real_all, count, excess,
             TIM_ECHO_MARGIN_DB);
    if (check && excess > TIM_ECHO_MARGIN_DB)
      env.sb.fail(env.cycle, "echo residual against the real-valued model",
                  $sformatf("within %0.1f dB", TIM_ECHO_MARGIN_DB), $sformatf("%0.2f dB above", excess));
  endtask

  task tim_check_walk();
    int unsigned phase;
    read_reg(REG_TIM_PHASE, phase, 0);
    if (field(phase, 0, 16) - field(phase, 16, 16) > TIM_LOCK_TOLERANCE ||
        field(phase, 16, 16) - field(phase, 0, 16) > TIM_LOCK_TOLERANCE)
      env.sb.fail(env.cycle, "reference phase after the walk",
                  $sformatf("within %0d codes of P", TIM_LOCK_TOLERANCE),
                  $sformatf("P %0d P_ref %0d", field(phase, 0, 16), field(phase, 16, 16)));
  endtask

  // The real-valued model runs on its own reference link, so that its
  // data-mode decisions use its own DFE, and it takes the block's phase steps.
  function apd_ref_link tim_real_link();
    apd_ref_partner ref_partner;
    apd_ref_link    ref_link;
    ref_partner = new(seed, env.prbs_master);
    env.partner = ref_partner;
    ref_link = new(echo_taps, next_taps, env, ref_partner);
    env.sb.real_model = ref_link;
    ref_link.tim.follow = env.sb.model.tim;
    return ref_link;
  endfunction

  task tim_go_data(apd_ref_link ref_link);
    run(EXPORT_CYCLES);
    export_dfe();
    ref_link.export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
  endtask

  task test_tim_half();
    apd_ref_link ref_link;
    ref_link = tim_real_link();
    tim_setup(1'b1, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA);
    env.afe.far_offset = plusarg_real("FAR_OFFSET", 0.0);
    setup_channel(plusarg_real("LENGTH", 100.0));
    wait_live();
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    tim_go_data(ref_link);
    expect_clean();
    tim_report("data mode");
    run(plusarg_int("DATA_CYCLES", 4 * TIM_SETTLE_CYCLES));
    tim_report("after the walk");
    tim_check_walk();
    tim_echo_residual("tim_half", 1'b1);
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master: equalizer state settles half a UI from the training phase
  // ===========================================================================
  // The residual of each model must not fall by more than this below its
  // value over the first window of the equalizer state.
  localparam real TIM_HOLD_FALL_DB = 1.0;

  real   hold_start_fixed [NUM_PAIRS];
  real   hold_start_real  [NUM_PAIRS];
  real   hold_fall;
  string hold_worst;

  // one residual window of both models, the first one taken as the start
  task tim_hold_window(string label, bit first);
    real    fixed_db [NUM_PAIRS];
    real    real_db  [NUM_PAIRS];
    real    fixed_all;
    real    real_all;
    longint count;
    string  line;
    tim_measure_residual(fixed_db, real_db, fixed_all, real_all, count);
    line = "";
    foreach (fixed_db[p]) line = {line, $sformatf(" %0.2f/%0.2f", fixed_db[p], real_db[p])};
    $display("TIM tim_half_ui residual %s cycle %0d P %0d, dB below the echo per pair, bit-exact/real-valued:%s, all %0.2f/%0.2f, rms codes %0.2f/%0.2f %0.2f/%0.2f %0.2f/%0.2f %0.2f/%0.2f",
             label, env.cycle, env.sb.model.tim.phase_count, line, fixed_all, real_all,
             residual_rms[0][0], residual_rms[0][1], residual_rms[1][0], residual_rms[1][1],
             residual_rms[2][0], residual_rms[2][1], residual_rms[3][0], residual_rms[3][1]);
    if (first) begin
      hold_start_fixed = fixed_db;
      hold_start_real  = real_db;
      hold_fall        = -99.0;
      hold_worst       = "none";
      $display("FIGURE tim_half_ui residual at the start of the equalizer state, bit-exact/real-valued:%s", line);
      return;
    end
    foreach (fixed_db[p]) begin
      if (hold_start_fixed[p] - fixed_db[p] > hold_fall) begin
        hold_fall  = hold_start_fixed[p] - fixed_db[p];
        hold_worst = $sformatf("bit-exact pair %0d %s cycle %0d, %0.2f dB from %0.2f dB", p, label,
                               env.cycle, fixed_db[p], hold_start_fixed[p]);
      end
      if (hold_start_real[p] - real_db[p] > hold_fall) begin
        hold_fall  = hold_start_real[p] - real_db[p];
        hold_worst = $sformatf("real-valued pair %0d %s cycle %0d, %0.2f dB from %0.2f dB", p, label,
                               env.cycle, real_db[p], hold_start_real[p]);
      end
    end
  endtask

  // +TIM_HOLD=1 freezes the loop, so the phase count stays at zero and the
  // equalizer alone takes up the far-end phase. +RESIDUAL_ONLY=1 checks only
  // that the residual of both models holds, and logs the symbol errors.
  task test_tim_half_ui();
    apd_ref_link ref_link;
    int unsigned phase;
    int          moved;
    int          windows;
    bit          hold;
    bit          residual_only;
    hold          = plusarg_int("TIM_HOLD", 0) != 0;
    residual_only = plusarg_int("RESIDUAL_ONLY", 0) != 0;
    ref_link = tim_real_link();
    tim_setup(1'b1, 1'b1, hold, plusarg_int("TIM_WALK_TRAIN", TIM_WALK_TRAIN),
              plusarg_int("TIM_WALK_DATA", TIM_WALK_DATA));
    env.afe.far_offset = plusarg_real("FAR_OFFSET", TIM_HALF_UI_OFFSET);
    setup_channel(plusarg_real("LENGTH", 100.0));
    wait_live();
    program_training();
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    tim_report("equalizer entry");

    // the loop moves the phase count while the equalizer trains
    windows = 0;
    while (env.model_state == ST_EQUALIZER) begin
      tim_hold_window("equalizer", windows == 0);
      if (windows == 0) tim_class_report("at the start");
      tim_report("equalizer");
      windows++;
    end
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    tim_report("equalizer end");
    tim_class_report("at the end of the equalizer state");
    tim_ffe_report("at the end of the equalizer state");
    read_reg(REG_TIM_PHASE, phase, 0);
    moved = field(phase, 0, 16);
    $display("FIGURE tim_half_ui phase count at the end of the equalizer state: %0d codes", moved);
    if (hold && moved != 0)
      env.sb.fail(env.cycle, "phase count with the loop frozen", "0", $sformatf("%0d codes", moved));
    if (!hold && moved < TIM_HALF_UI_MOVE && moved > -TIM_HALF_UI_MOVE)
      env.sb.fail(env.cycle, "phase count moved in the equalizer state",
                  $sformatf("at least %0d codes", TIM_HALF_UI_MOVE), $sformatf("%0d codes", moved));

    // data mode in residual windows
    env.meter.model_on = 1'b1;
    align_on           = 1'b1;
    align_total        = 0;
    foreach (align_match[d]) begin
      align_match[d] = 0;
      align_power[d] = 0.0;
    end
    tim_go_data(ref_link);
    tim_report("data mode");
    windows = plusarg_int("DATA_CYCLES", 4 * TIM_SETTLE_CYCLES) /
              plusarg_int("MEASURE_CYCLES", TIM_SETTLE_CYCLES);
    for (int i = 0; i < windows + residual_only; i++) tim_hold_window("data", 1'b0);
    run(plusarg_int("DATA_CYCLES", 4 * TIM_SETTLE_CYCLES) -
        windows * plusarg_int("MEASURE_CYCLES", TIM_SETTLE_CYCLES));
    tim_report("after the walk");
    tim_class_report("in data mode");
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("FIGURE tim_half_ui data-mode slicer SNR pair %0d: bit-exact %0.2f dB, real-valued %0.2f dB",
               p, env.meter.model_snr(p), env.meter.real_snr(p));
    $display("FIGURE tim_half_ui data-mode decisions equal to the sent symbol at offsets -2 to 2 (far slip %0d): %0d %0d %0d %0d %0d of %0d",
             env.far_slip, align_match[0], align_match[1], align_match[2], align_match[3], align_match[4],
             align_total);
    if (align_total > 0)
      $display("FIGURE tim_half_ui data-mode SNR of the port soft symbols against the sent symbol at offsets -2 to 2, modulo 32: %0.2f %0.2f %0.2f %0.2f %0.2f dB",
               apd_measure::snr_of_mse(align_power[0] / real'(align_total)),
               apd_measure::snr_of_mse(align_power[1] / real'(align_total)),
               apd_measure::snr_of_mse(align_power[2] / real'(align_total)),
               apd_measure::snr_of_mse(align_power[3] / real'(align_total)),
               apd_measure::snr_of_mse(align_power[4] / real'(align_total)));
    $display("FIGURE tim_half_ui largest residual fall from the start of the equalizer state: %0.2f dB (limit %0.1f dB), %s",
             hold_fall, TIM_HOLD_FALL_DB, hold_worst);
    if (residual_only) begin
      report_symbols(1'b0);
      if (hold_fall > TIM_HOLD_FALL_DB)
        env.sb.fail(env.cycle, "echo residual from the start of the equalizer state",
                    $sformatf("within %0.1f dB", TIM_HOLD_FALL_DB), hold_worst);
      return;
    end
    tim_check_walk();
    tim_echo_residual("tim_half_ui", 1'b1);
    tim_report("end");
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Slave: partner frequency offset, lock from cold start
  // ===========================================================================
  // mean frame sum of the model over a number of frames
  task tim_mean_sum(int frames, output real mean);
    mean = 0.0;
    repeat (frames) begin
      run(FRAME_CYCLES << mode_plusarg());
      mean += real'(env.sb.model.tim.frame_sum);
    end
    mean /= real'(frames);
  endtask

  // detector slope: frame sum against manual code offsets, equalizer held
  task tim_gain_sweep(string label, int span, int frames);
    real mean;
    real low;
    real high;
    real centre_low;
    real centre_high;
    for (int i = 0; i < span; i++) tim_step_once(-1);
    tim_mean_sum(frames, low);
    $display("GAIN %s offset %0d sum %0.0f", label, -span, low);
    for (int offset = -span + 1; offset <= span; offset++) begin
      tim_step_once(1);
      tim_mean_sum(frames, mean);
      $display("GAIN %s offset %0d sum %0.0f", label, offset, mean);
      if (offset == -2) centre_low = mean;
      if (offset == 2) centre_high = mean;
      if (offset == span) high = mean;
    end
    for (int i = 0; i < span; i++) tim_step_once(-1);
    $display("FIGURE tim_slave %s detector slope %0.1f per code over +-2 codes, %0.1f over +-%0d codes",
             label, (centre_high - centre_low) / 4.0, (high - low) / real'(2 * span), span);
  endtask

  // The DFE-export state freezes the DFE, and a step shift of 31 holds the
  // FFE, so only the code moves the frame sum.
  task test_tim_gain();
    env.afe.partner_ppm = 0.0;
    tim_setup(1'b0, 1'b0, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA);
    setup_channel(plusarg_real("LENGTH", 30.0));
    wait_live();
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * (1 << mode_plusarg()));
    write_reg(REG_STEP + 4 * CLASS_FFE, step_word(31, 31), 4'hF, 0);
    tim_gain_sweep("training", plusarg_int("GAIN_SPAN", 16), plusarg_int("GAIN_FRAMES", 64));
    write_reg(REG_STEP + 4 * CLASS_FFE, step_word(MU_FFE_TRAIN, MU_FFE_TRACK), 4'hF, 0);
    run(EXPORT_CYCLES);
    export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
    run(TIM_SETTLE_CYCLES);
    write_reg(REG_STEP + 4 * CLASS_FFE, step_word(31, 31), 4'hF, 0);
    tim_gain_sweep("data", plusarg_int("GAIN_SPAN", 16), plusarg_int("GAIN_FRAMES", 64));
  endtask

  task test_tim_slave();
    int unsigned integ;
    // +TIM_GAIN=1 measures the detector slope instead
    if (plusarg_int("TIM_GAIN", 0)) begin
      test_tim_gain();
      return;
    end
    env.afe.partner_ppm = plusarg_real("PPM", 100.0);

    // loop shifts at their reset values unless a plusarg names them
    tim_setup(1'b0, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA, TIM_KP_RESET, TIM_KI_RESET);
    tim_train(plusarg_real("LENGTH", 30.0));
    expect_clean();
    tim_report("data mode");
    run(plusarg_int("DATA_CYCLES", DATA_CYCLES));
    tim_report("end");
    read_reg(REG_TIM_INTEG, integ, 0);
    $display("FIGURE tim_slave ppm %0.1f: code moves %0d, far-end slip %0d, integrator %0d",
             env.afe.partner_ppm, env.afe.code_moves, env.far_slip, int'(integ));
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Soft and hard reset in mid-lock, access in the first cycle after each
  // ===========================================================================
  task check_tim_reg(string what, int unsigned addr, int unsigned expected);
    int unsigned data;
    read_reg(addr, data, 0);
    if (data != expected)
      env.sb.fail(env.cycle, what, $sformatf("0x%08h", expected), $sformatf("0x%08h", data));
  endtask

  task test_tim_reset();
    int unsigned code_word;
    int unsigned data;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    env.afe.partner_ppm = plusarg_real("PPM", 100.0);
    tim_setup(1'b0, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA);
    setup_channel(plusarg_real("LENGTH", 30.0));
    wait_live();
    program_training();
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    run(env.rng_test.range(3000, 6000));
    tim_report("before soft reset");

    // soft reset keeps the code, the wrap count, the configuration and a
    // step request made in it
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(0, 20));
    write_reg(REG_TIM_STEP, TIM_STEP_DOWN, 4'hF, 0);
    read_reg(REG_TIM_CODE, code_word, 0);
    check_tim_reg("TIM_PHASE in soft reset", REG_TIM_PHASE, 0);
    check_tim_reg("TIM_INTEG in soft reset", REG_TIM_INTEG, 0);
    check_tim_reg("TIM_CTRL in soft reset", REG_TIM_CTRL, tim_ctrl_word(1'b1, 1'b0));
    check_tim_reg("TIM_STEP in soft reset", REG_TIM_STEP, TIM_STEP_DOWN);

    // release with a read of the code queued right behind it
    first = new(1'b0, REG_TIM_CODE, 0, 4'h0, 3'b000, 0);
    release_txn = new(1'b1, REG_CTRL, 0, 4'hF, 3'b000, 0);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    if (first.rdata != code_word)
      env.sb.fail(first.end_cycle, "TIM_CODE in the first access after soft reset",
                  $sformatf("0x%08h", code_word), $sformatf("0x%08h", first.rdata));
    wait_live();
    run(FRAME_CYCLES * 2);
    check_tim_reg("TIM_STEP after the flush", REG_TIM_STEP, 0);

    // relock, then a hard reset with a read queued behind it
    program_training();
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    run(env.rng_test.range(3000, 6000));
    tim_report("before hard reset");
    env.hard_reset(env.rng_test.range(1, 6));
    first = new(1'b0, REG_TIM_CTRL, 0, 4'h0, 3'b000, 0);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle), $sformatf("cycle %0d", first.access_cycle - 1));
    if (first.rdata != TIM_CTRL_RESET_VALUE)
      env.sb.fail(first.end_cycle, "TIM_CTRL in the first access after hard reset",
                  $sformatf("0x%08h", TIM_CTRL_RESET_VALUE), $sformatf("0x%08h", first.rdata));
    check_tim_reg("TIM_CODE after hard reset", REG_TIM_CODE, 0);
    check_tim_reg("TIM_WALK after hard reset", REG_TIM_WALK, TIM_WALK_RESET_VALUE);

    // the loop locks again from the reset state
    tim_setup(1'b0, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA);
    tim_train(plusarg_real("LENGTH", 30.0));
    expect_clean();
    run(DATA_CYCLES);
    tim_report("end");
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master: soft and hard reset with the phase count and reference moved
  // ===========================================================================
  localparam int TIM_RESET_STEPS_MIN = 80;
  localparam int TIM_RESET_STEPS_MAX = 96;

  // TIM_CODE word after one step in the given direction
  static function int unsigned tim_code_stepped(int unsigned word, int direction);
    int code;
    int wrap;
    code = int'(word & 'h7F) + direction;
    wrap = field(word, 8, 8);
    if (code > 127) wrap++;
    if (code < 0) wrap--;
    return ((wrap & 'hFF) << 8) | (code & 'h7F);
  endfunction

  task tim_master_data();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * (1 << mode_plusarg()));
    run(EXPORT_CYCLES);
    export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
  endtask

  // P stepped with the walk running must equal the steps taken, with the
  // reference behind it
  task tim_master_move(string label, int steps, int direction);
    int unsigned phase;
    int unsigned split;
    int          count;
    int          reference;
    tim_ramp(steps, direction, 0);
    run(env.rng_test.range(0, 4) * (FRAME_CYCLES << mode_plusarg()));
    tim_report(label);
    read_reg(REG_TIM_PHASE, phase, 0);
    read_reg(REG_TIM_SPLIT, split, 0);
    count     = field(phase, 0, 16);
    reference = field(phase, 16, 16);
    if (count != direction * steps)
      env.sb.fail(env.cycle, {"TIM_PHASE.P ", label}, $sformatf("%0d", direction * steps), $sformatf("%0d", count));
    if (reference == 0 || reference == count || (reference > 0) != (count > 0))
      env.sb.fail(env.cycle, {"TIM_PHASE.P_REF ", label}, $sformatf("between 0 and %0d", count),
                  $sformatf("%0d", reference));
    if (split == 0) env.sb.fail(env.cycle, {"TIM_SPLIT ", label}, "non-zero", "0");
  endtask

  // Waits for a walk counter that the next walk cycle leaves above zero, so
  // the counter is not zero when a reset begins in the frame that follows.
  task tim_wait_walk();
    while (env.sb.model.tim.walk_count == 0 || env.sb.model.tim.walk_count + 2 > TIM_RESET_WALK_DATA) tick();
    $display("TIM walk counter of the model %0d at cycle %0d", env.sb.model.tim.walk_count, env.cycle);
  endtask

  task test_tim_reset_master();
    int unsigned ctrl;
    int unsigned code_word;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;

    // master in data mode, loop enabled and frozen, walk at 1 and 4 frames
    ctrl = CTRL_MASTER | (mode_plusarg() << CTRL_MODE_LSB);
    tim_setup(1'b1, 1'b1, 1'b1, TIM_RESET_WALK_TRAIN, TIM_RESET_WALK_DATA);
    env.afe.hold_far = 1'b1;
    tim_train(plusarg_real("LENGTH", 30.0));
    tim_report("data mode");

    // P down across the code wrap, origin -1
    tim_master_move("before soft reset", env.rng_test.range(TIM_RESET_STEPS_MIN, TIM_RESET_STEPS_MAX), -1);
    read_reg(REG_TIM_CODE, code_word, 0);
    tim_wait_walk();

    // The partner returns to training with the near end, so its scheduled
    // data start is withdrawn.
    write_reg(REG_CTRL, ctrl | CTRL_SOFT_RST, 4'hF, 0);
    env.partner_data_time = -1;
    run(env.rng_test.range(0, 20));
    write_reg(REG_TIM_STEP, TIM_STEP_DOWN, 4'hF, 0);
    check_tim_reg("TIM_CODE in soft reset", REG_TIM_CODE, code_word);
    check_tim_reg("TIM_PHASE in soft reset", REG_TIM_PHASE, 0);
    check_tim_reg("TIM_SPLIT in soft reset", REG_TIM_SPLIT, 0);
    check_tim_reg("TIM_INTEG in soft reset", REG_TIM_INTEG, 0);
    check_tim_reg("TIM_CTRL in soft reset", REG_TIM_CTRL, tim_ctrl_word(1'b1, 1'b1));
    check_tim_reg("TIM_WALK in soft reset", REG_TIM_WALK, (TIM_RESET_WALK_DATA << 16) | TIM_RESET_WALK_TRAIN);
    check_tim_reg("TIM_STEP in soft reset", REG_TIM_STEP, TIM_STEP_DOWN);
    check_tim_reg("CTRL in soft reset", REG_CTRL, ctrl | CTRL_SOFT_RST);

    // release with a read of the code queued right behind it
    first = new(1'b0, REG_TIM_CODE, 0, 4'h0, 3'b000, 0);
    release_txn = new(1'b1, REG_CTRL, ctrl, 4'hF, 3'b000, 0);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    if (first.rdata != code_word)
      env.sb.fail(first.end_cycle, "TIM_CODE in the first access after soft reset",
                  $sformatf("0x%08h", code_word), $sformatf("0x%08h", first.rdata));
    wait_live();
    run(FRAME_CYCLES * 2 << mode_plusarg());
    check_tim_reg("TIM_STEP after the flush", REG_TIM_STEP, 0);
    check_tim_reg("TIM_CODE after the flush", REG_TIM_CODE, tim_code_stepped(code_word, -1));
    check_tim_reg("TIM_PHASE after the flush", REG_TIM_PHASE, 0);

    // the retained dwells retrain the link at the kept code
    tim_master_data();
    expect_clean();
    run(DATA_CYCLES);
    tim_report("after soft reset");
    report_symbols(1'b1);

    // P up past half a UI, origin 1, then a hard reset with a read queued
    tim_master_move("before hard reset", env.rng_test.range(TIM_RESET_STEPS_MIN, TIM_RESET_STEPS_MAX), 1);
    tim_wait_walk();
    env.hard_reset(env.rng_test.range(1, 6));
    first = new(1'b0, REG_TIM_CTRL, 0, 4'h0, 3'b000, 0);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle), $sformatf("cycle %0d", first.access_cycle - 1));
    if (first.rdata != TIM_CTRL_RESET_VALUE)
      env.sb.fail(first.end_cycle, "TIM_CTRL in the first access after hard reset",
                  $sformatf("0x%08h", TIM_CTRL_RESET_VALUE), $sformatf("0x%08h", first.rdata));
    check_tim_reg("TIM_CODE after hard reset", REG_TIM_CODE, 0);
    check_tim_reg("TIM_PHASE after hard reset", REG_TIM_PHASE, 0);
    check_tim_reg("TIM_SPLIT after hard reset", REG_TIM_SPLIT, 0);
    check_tim_reg("TIM_INTEG after hard reset", REG_TIM_INTEG, 0);
    check_tim_reg("TIM_STEP after hard reset", REG_TIM_STEP, 0);
    check_tim_reg("TIM_WALK after hard reset", REG_TIM_WALK, TIM_WALK_RESET_VALUE);
    check_tim_reg("TIM_STATUS after hard reset", REG_TIM_STATUS, 0);
    check_tim_reg("CTRL after hard reset", REG_CTRL, 0);

    // The AFE returns to code 0, and the partner's delay, which followed
    // every step, returns with it.
    env.partner_data_time = -1;
    env.afe.far_offset    = 0.0;
    tim_setup(1'b1, 1'b1, 1'b1, TIM_RESET_WALK_TRAIN, TIM_RESET_WALK_DATA);
    wait_live();
    program_training();
    tim_master_data();
    expect_clean();
    run(DATA_CYCLES);
    tim_report("end");
    report_symbols(1'b1);
  endtask

  `include "apd_test_save.svh"
  `include "apd_test_phase.svh"
  `include "apd_test_ref.svh"
  `include "apd_test_retrain.svh"
  `include "apd_test_restart.svh"
  `include "apd_test_access.svh"
  `include "apd_test_agc.svh"

  // ===========================================================================
  // Training pattern with a short lane delay on the local transmitter
  // ===========================================================================
  // Pair 0 trails pair 1 by the lane delay, so NEXT path 0 of pair 1 (from
  // pair 0) at lag k shares its regressor with the echo of pair 1 at lag
  // delay + k.
  localparam int  S5_PAIR         = 1;
  localparam int  S5_PATH         = 0;
  localparam int  S5_XTALK_FRAMES = 600;
  localparam real S5_FIT_DB       = 10.0;
  localparam real S5_COUPLED_DB   = 0.0;

  // coupled echo and NEXT taps against the channel, dB below the NEXT path
  task s5_fit(string label, int delay, output real split_db, output real sum_db);
    real path_power;
    real split_power;
    real sum_power;
    int  source;
    source      = disturber(S5_PAIR, S5_PATH);
    path_power  = 0.0;
    split_power = 0.0;
    sum_power   = 0.0;
    for (int k = 0; k < next_taps; k++) begin
      int  echo_value;
      int  next_value;
      real echo_tap;
      real next_tap;
      real echo_expected;
      real next_expected;
      read_coef(CLASS_ECHO, S5_PAIR, 0, delay + k, echo_value, 0);
      read_coef(CLASS_NEXT, S5_PAIR, S5_PATH, k, next_value, 0);
      echo_tap      = real'(echo_value) / real'(1 << COEF_XFRAC);
      next_tap      = real'(next_value) / real'(1 << COEF_XFRAC);
      echo_expected = env.channel.echo_at_lag(S5_PAIR, delay + k) * real'(1 << CANC_COEF_FRAC);
      next_expected = env.channel.next_at_lag(source, S5_PAIR, k) * real'(1 << CANC_COEF_FRAC);
      path_power  += next_expected ** 2;
      split_power += (echo_tap - echo_expected) ** 2 + (next_tap - next_expected) ** 2;
      sum_power   += (echo_tap + next_tap - echo_expected - next_expected) ** 2;
      $display("S5 %s k %2d  echo tap %3d %8.1f channel %8.1f  NEXT tap %2d %8.1f channel %8.1f",
               label, k, delay + k, echo_tap, echo_expected, k, next_tap, next_expected);
    end
    split_db = (split_power > 0.0) ? 10.0 * $log10(path_power / split_power) : 99.0;
    sum_db   = (sum_power > 0.0) ? 10.0 * $log10(path_power / sum_power) : 99.0;
    $display("S5 %s lane delay %0d: taps %0.2f dB, sums %0.2f dB below the NEXT path from pair %0d",
             label, env.near_tx.lane_step, split_db, sum_db, source);
  endtask

  // cold start to the crosstalk state, which is held for a fixed time
  task s5_train();
    wait_live();
    program_training();
    write_reg(REG_DWELL + 4 * ST_XTALK, 0, 4'hF, 0);
    wait_state(ST_XTALK, STATE_LIMIT);
    run(FRAME_CYCLES * S5_XTALK_FRAMES);
    write_reg(REG_CTRL, CTRL_FREEZE, 4'hF, 0);
  endtask

  task test_s5_lane_delay();
    int  delay;
    real short_split_db;
    real short_sum_db;
    real normal_split_db;
    real normal_sum_db;
    setup_channel(30.0);
    delay = env.near_tx.lane_step;
    if (delay <= 0 || delay + next_taps > echo_taps)
      env.sb.fail(env.cycle, "+LANE_DELAY", $sformatf("1 to %0d", echo_taps - next_taps),
                  $sformatf("%0d", delay));

    // short lane delay from the plusarg
    s5_train();
    s5_fit("short", delay, short_split_db, short_sum_db);

    // same channel, soft reset, the lane step of the training pattern rule
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    env.near_tx.lane_step = PRBS_LANE_STEP;
    write_reg(REG_CTRL, 0, 4'hF, 0);
    s5_train();
    s5_fit("normal", delay, normal_split_db, normal_sum_db);

    if (!(short_split_db < S5_COUPLED_DB))
      env.sb.fail(env.cycle, "coupled taps at the short lane delay, dB below the NEXT path",
                  $sformatf("< %0.1f", S5_COUPLED_DB), $sformatf("%0.2f", short_split_db));
    if (!(short_sum_db >= S5_FIT_DB))
      env.sb.fail(env.cycle, "tap sums at the short lane delay, dB below the NEXT path",
                  $sformatf(">= %0.1f", S5_FIT_DB), $sformatf("%0.2f", short_sum_db));
    if (!(normal_split_db >= S5_FIT_DB))
      env.sb.fail(env.cycle, "taps at the normal lane delay, dB below the NEXT path",
                  $sformatf(">= %0.1f", S5_FIT_DB), $sformatf("%0.2f", normal_split_db));
    if (!(normal_sum_db >= S5_FIT_DB))
      env.sb.fail(env.cycle, "tap sums at the normal lane delay, dB below the NEXT path",
                  $sformatf(">= %0.1f", S5_FIT_DB), $sformatf("%0.2f", normal_sum_db));
  endtask

  // ===========================================================================
  // Design review T5: far-end lanes inside the canceller spans
  // ===========================================================================
  // With one polynomial at both ends, the far-end cursor of pair p at local
  // time n is b[n - FAR_PRE + S + 4096 s_p] (S the partner's start, s_p its
  // lane) and the regressor of canceller lag k from local pair q is
  // b[n - L_AFE - k + 2048 + 4096 q]. They are equal for
  // S = FAR_PRE - L_AFE - k + 2048 + 4096 (q - s_p) modulo the period. The
  // start below takes q = s_p and k = T5_LAG. With the lanes swapped as
  // {0, 2, 1, 3} this puts far lanes 0 and 3 on the dense echo of pairs 0
  // and 3 and far lanes 2 and 1 on the NEXT paths from pair 2 into pair 1
  // and from pair 1 into pair 2, all at lag 8, which lies inside the reduced
  // spans (32 echo and 16 NEXT taps) too.
  localparam int  T5_LAG       = 8;
  // The slicer takes the far cursor out of the canceller error from the
  // equalizer state on, so an aliased tap learns only part of the far-end
  // pulse. With one polynomial the taps missed the channel by 24.9 to 29.7 dB
  // below the cursor on seed 46, with two by 57.8 to 65.7 dB.
  localparam real T5_CLEAR_DB  = 40.0;

  // taps at the aliased lag against the channel, in dB below the far cursor
  task t5_tap_check(int pair, int cls, int path, real expected, string what);
    int  value;
    real tap;
    real cursor;
    real error_db;
    read_coef(cls, pair, path, T5_LAG, value, 0);
    tap      = real'(value) / real'(1 << COEF_XFRAC);
    expected = expected * real'(1 << CANC_COEF_FRAC);
    cursor   = env.channel.far_response[pair][FAR_PRE] / real'(DAC_CODES_PER_UNIT) * real'(1 << CANC_COEF_FRAC);
    error_db = (tap != expected) ? 20.0 * $log10(cursor / ((tap > expected) ? tap - expected : expected - tap))
                                 : 99.0;
    $display("T5 %s lag %0d: tap %0.1f channel %0.1f far cursor %0.1f, error %0.2f dB below the cursor",
             what, T5_LAG, tap, expected, cursor, error_db);
    if (!(error_db >= T5_CLEAR_DB))
      env.sb.fail(env.cycle, $sformatf("%s tap %0d error, dB below the far cursor", what, T5_LAG),
                  $sformatf(">= %0.1f", T5_CLEAR_DB), $sformatf("%0.2f", error_db));
  endtask

  task test_t5_far_in_span();
    int          skew   [NUM_PAIRS];
    int          source [NUM_PAIRS];
    bit          found  [NUM_PAIRS];
    int unsigned skew_word;
    int unsigned lane_map;
    int          start;
    skew   = '{0, 0, 0, 0};
    source = '{0, 2, 1, 3};
    found  = '{1, 1, 1, 1};
    set_channel_lanes(skew, source);
    setup_channel(100.0);
    start = FAR_PRE - L_AFE_SYMBOLS - T5_LAG + PRBS_NEAR_OFFSET;
    start = plusarg_int("PRBS_START", (start % PRBS_PERIOD + PRBS_PERIOD) % PRBS_PERIOD);
    env.channel.prbs_start = start;
    $display("T5 partner start %0d, one polynomial at both ends %0d", start, env.prbs_shared);

    // +MASTER=1 makes the block the master, which detects PRBS_S
    if (plusarg_int("MASTER", 0) != 0) write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    wait_live();
    program_training();
    write_reg(REG_MON_CTRL, mon_ctrl_word(10, 1'b1, 1'b1, MON_DET_W,
                                          plusarg_int("DET_START", MON_DET_START)), 4'hF, 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);

    // lanes found and applied while the equalizer trains
    wait_mon("far lanes in the spans", 1'b0);
    mon_check("far lanes in the spans", skew, source, found, skew_word, lane_map);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    if (!env.sb.model.mon.applied)
      env.sb.fail(env.cycle, "APPLIED by the DFE export state", "set", "clear");
    mon_check_lanes("far lanes in the spans", skew_word, lane_map);

    // no far-end training signal learned as echo or NEXT
    t5_tap_check(0, CLASS_ECHO, 0, env.channel.echo_at_lag(0, T5_LAG), "echo of pair 0");
    t5_tap_check(3, CLASS_ECHO, 0, env.channel.echo_at_lag(3, T5_LAG), "echo of pair 3");
    t5_tap_check(1, CLASS_NEXT, 1, env.channel.next_at_lag(2, 1, T5_LAG), "NEXT from pair 2 into pair 1");
    t5_tap_check(2, CLASS_NEXT, 1, env.channel.next_at_lag(1, 2, T5_LAG), "NEXT from pair 1 into pair 2");

    export_dfe();
    go_data();
    env.meter.clear();
    expect_clean();
    run(plusarg_int("DATA_CYCLES", DATA_CYCLES));
    report_symbols(1'b1);
  endtask

endclass
