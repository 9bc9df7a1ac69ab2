// =============================================================================
// apd_test_phase.svh : master phase moves and a window at the top lag
// =============================================================================

  // ===========================================================================
  // Master: one-code steps written at every cycle offset of a frame
  // ===========================================================================
  localparam int STEP_SWEEP_SETTLE = 400;
  localparam int STEP_HALF_UI      = 64;

  bit [FRAME_CYCLES-1:0] step_phases;
  int                    step_writes;

  // TIM_STEP written from a given frame phase, back when the unit has taken
  // it; the frame phase at the end of the access is recorded
  task tim_step_from(int offset, int direction);
    int unsigned data;
    while (env.sb.model.phi() != offset) tick();
    write_reg(REG_TIM_STEP, (direction > 0) ? TIM_STEP_UP : TIM_STEP_DOWN, 4'hF, 0);
    step_phases[env.sb.model.phi()] = 1'b1;
    for (int i = 0; i < TIM_STEP_LIMIT; i++) begin
      read_reg(REG_TIM_STEP, data, 0);
      if (data == 0) return;
    end
    env.sb.fail(env.cycle, "TIM_STEP request taken", "within a frame", "still pending");
  endtask

  // one step in the given direction and one back, from every frame phase
  task tim_step_sweep(string label, int direction);
    step_phases = '0;
    for (int offset = 0; offset < FRAME_CYCLES; offset++) begin
      longint errors;
      errors = env.meter.total_errors();
      tim_step_from(offset, direction);
      run(STEP_SWEEP_SETTLE);
      tim_step_from(offset, -direction);
      run(STEP_SWEEP_SETTLE);
      step_writes++;
      $display("STEP %s offset %0d at cycle %0d: %0d symbol errors", label, offset, env.cycle,
               env.meter.total_errors() - errors);
    end
    if (step_phases != '1)
      env.sb.fail(env.cycle, {"frame phases of the TIM_STEP writes ", label}, "all 8",
                  $sformatf("0b%08b", step_phases));
    tim_report(label);
  endtask

  task expect_phase_count(string label, int expected);
    int unsigned phase;
    read_reg(REG_TIM_PHASE, phase, 0);
    if (field(phase, 0, 16) != expected)
      env.sb.fail(env.cycle, {"TIM_PHASE.P ", label}, $sformatf("%0d", expected),
                  $sformatf("%0d", field(phase, 0, 16)));
  endtask

  // The walk runs at its reset dwells, so the reference stays within a few
  // codes of zero and the steps at 64 and 65 meet the interpolator near
  // half a UI.
  task test_tim_step_frame();
    step_writes = 0;
    tim_setup(1'b1, 1'b1, 1'b1, TIM_WALK_RESET_VALUE & 'hFFFF, TIM_WALK_RESET_VALUE >> 16);
    tim_train(plusarg_real("LENGTH", 100.0));
    expect_clean();
    tim_report("data mode");

    // ordinary fraction
    tim_step_sweep("ordinary fraction", 1);
    expect_phase_count("after the ordinary fraction", 0);

    // partner delay held up to 63, then 63 to 64 moves the origin
    env.afe.hold_far = 1'b1;
    tim_ramp(STEP_HALF_UI - 1, 1, 0);
    env.afe.hold_far = 1'b0;
    tim_step_once(1);
    tim_residual("at phase 64", TIM_SETTLE_CYCLES);
    tim_report("phase 64");

    // half a UI: 64 to 65 and back
    tim_step_sweep("half a UI", 1);
    expect_phase_count("after the half-UI sweep", STEP_HALF_UI);
    tim_residual("at the end", TIM_SETTLE_CYCLES);

    // every write of both sweeps made, the model compared in every cycle
    if (step_writes != 2 * FRAME_CYCLES)
      env.sb.fail(env.cycle, "TIM_STEP writes of both sweeps", $sformatf("%0d", 2 * FRAME_CYCLES),
                  $sformatf("%0d", step_writes));
    $display("STEP %0d writes from every frame phase at P 0 and 64 to 65, bit-exact", step_writes);
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master: ramp across the code wrap at the fastest data-mode drift
  // ===========================================================================
  // One code per 16 TIM_WALK.DATA frames is the walk's own rate. The code
  // starts two below the wrap and each ramp takes two codes, so the ramp up
  // crosses the wrap on its second step and the ramp down on its first. Both
  // crossings come one drift interval after the step before them, with the
  // walk's pace checked in between, and the phase count ends where it began.
  localparam int DRIFT_FRAMES = 16 * TIM_WALK_DATA;
  localparam int DRIFT_CODES  = 2;
  localparam int DRIFT_START  = 126;

  int drift_worst;

  // D = 16 P - P_ref read through TIM_PHASE and TIM_REF
  task tim_drift_distance(output int distance);
    int unsigned phase;
    int unsigned reference;
    read_reg(REG_TIM_PHASE, phase, 0);
    read_reg(REG_TIM_REF, reference, 0);
    distance = TIM_SUB_PER_CODE * field(phase, 0, 16) - field(reference, 0, TIM_REF_BITS);
  endtask

  // One step per DRIFT_FRAMES frames, the residual measured over the last
  // cycles of each. The walk must keep pace, so before every step the
  // reference is within one sixteenth of 16 P. It can be one short because
  // the move that closes the gap may fall in the cycle of the next step.
  task tim_drift_ramp(string label, int direction);
    for (int i = 0; i < DRIFT_CODES; i++) begin
      longint start;
      int     distance;
      start = env.cycle;
      tim_drift_distance(distance);
      if (distance > 1 || distance < -1)
        env.sb.fail(env.cycle, $sformatf("16 P - P_ref before step %0d of the %s", i + 1, label),
                    "within one sixteenth", $sformatf("%0d", distance));
      tim_step_once(direction);
      tim_drift_distance(distance);
      if (distance > drift_worst) drift_worst = distance;
      if (-distance > drift_worst) drift_worst = -distance;
      run(DRIFT_FRAMES * FRAME_CYCLES - TIM_SETTLE_CYCLES - (env.cycle - start));
      tim_residual($sformatf("%s, end of step %0d", label, i + 1), TIM_SETTLE_CYCLES);
    end
    tim_report(label);
  endtask

  task test_tim_drift();
    int unsigned code_word;
    int          wrap_start;
    int          wrap_up;
    int          wrap_end;
    drift_worst = 0;
    tim_setup(1'b1, 1'b1, 1'b1, TIM_WALK_TRAIN, TIM_WALK_DATA);
    setup_channel(30.0);
    wait_live();
    write_reg(REG_PI_CODE, DRIFT_START, 4'hF, 0);
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * (1 << mode_plusarg()));
    run(EXPORT_CYCLES);
    export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
    expect_clean();
    tim_report("data mode");
    read_reg(REG_TIM_CODE, code_word, 0);
    wrap_start = field(code_word, 8, 8);
    $display("FIGURE tim_drift %0d frames per code, %0.3g codes per frame, %0.4f ppm", DRIFT_FRAMES,
             1.0 / real'(DRIFT_FRAMES), 1.0e6 / 2048.0 / real'(DRIFT_FRAMES));

    // the partner's delay follows, so only the echo path moves
    env.afe.hold_far = 1'b1;
    tim_drift_ramp("ramp up", 1);
    read_reg(REG_TIM_CODE, code_word, 0);
    wrap_up = field(code_word, 8, 8);
    if (wrap_up != wrap_start + 1)
      env.sb.fail(env.cycle, "TIM_CODE.WRAP after the ramp up", $sformatf("%0d", wrap_start + 1),
                  $sformatf("%0d", wrap_up));

    tim_drift_ramp("ramp down", -1);
    read_reg(REG_TIM_CODE, code_word, 0);
    wrap_end = field(code_word, 8, 8);
    if (wrap_end != wrap_start)
      env.sb.fail(env.cycle, "TIM_CODE.WRAP after the ramp down", $sformatf("%0d", wrap_start),
                  $sformatf("%0d", wrap_end));
    expect_phase_count("at the end", 0);
    if (env.afe.elastic_high == env.afe.elastic_low)
      env.sb.fail(env.cycle, "elastic buffer fill range over the ramp", "one word or more", "none");
    $display("FIGURE tim_drift largest 16 P - P_ref after a step %0d sixteenths", drift_worst);
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Window at the top start lag with every tap pulled off its value
  // ===========================================================================
  // Every tap is written PRELOAD_LSB away from the channel before training,
  // alternating in sign, so a tap that never adapts keeps that error.
  localparam int  TOP_LAG         = 1000;
  localparam int  TOP_REFL_LAG    = 1002;
  localparam real TOP_REFL_DB     = 33.0;
  localparam int  PRELOAD_LSB     = 400;
  localparam int  PRELOAD_LIMIT   = PRELOAD_LSB / 2;

  task test_window_top();
    int          engine [NUM_PAIRS];
    int          lags   [WIN_ENGINES];
    int          shadow;
    int          worst_tap;
    int          worst_pair;
    real         worst_error;
    real         fit_db;
    real         worst_fit;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      engine[p] = p % WIN_ACTIVE;
      env.channel.add_reflection(p, TOP_REFL_LAG, TOP_REFL_DB, env.rng_test.coin());
    end
    setup_channel(plusarg_real("LENGTH", 50.0));
    wait_live();
    program_training();
    program_windows();

    // silent until the taps are loaded
    write_reg(REG_DWELL + 4 * ST_SILENT, 0, 4'hF, 0);
    for (int p = 0; p < NUM_PAIRS; p++) write_reg(win_lag_reg(p, engine[p]), TOP_LAG, 4'hF, 0);
    run(WIN_SETTLE_WAIT);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_windows(p, lags, shadow);
      expect_field($sformatf("WIN_LAG%0d_%0d after placement", p, engine[p]), lags[engine[p]], TOP_LAG);
      for (int k = 0; k < WIN_TAPS; k++) begin
        int preload;
        preload = ((k % 2) ? -PRELOAD_LSB : PRELOAD_LSB) + int'(reflection_lsb(p, TOP_LAG + k));
        write_coef(CLASS_WINDOW, p, 0, WIN_TAP_STRIDE_ENV * engine[p] + k, preload << COEF_XFRAC, 0);
      end
    end
    write_reg(REG_CMD, CMD_GO | ST_ECHO, 4'hF, 0);

    // every tap back at the channel by the end of crosstalk training
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    worst_error = 0.0;
    worst_fit   = 99.0;
    worst_tap   = 0;
    worst_pair  = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      string line;
      line = "";
      for (int k = 0; k < WIN_TAPS; k++) begin
        int  value;
        real error;
        read_coef(CLASS_WINDOW, p, 0, WIN_TAP_STRIDE_ENV * engine[p] + k, value, 0);
        error = real'(value) / real'(1 << COEF_XFRAC) - reflection_lsb(p, TOP_LAG + k);
        line  = {line, $sformatf(" %0.0f", error)};
        if (error > worst_error || -error > worst_error) begin
          worst_error = (error > 0.0) ? error : -error;
          worst_tap   = k;
          worst_pair  = p;
        end
      end
      window_fit(p, engine[p], TOP_LAG, fit_db);
      if (fit_db < worst_fit) worst_fit = fit_db;
      $display("WINDOW pair %0d engine %0d lag %0d: fit %0.1f dB, tap errors in LSB%s", p, engine[p],
               TOP_LAG, fit_db, line);
    end
    $display("FIGURE window_lag_top worst tap error %0.1f LSB (pair %0d tap %0d) of a %0d LSB preload, limit %0d; fit %0.1f dB",
             worst_error, worst_pair, worst_tap, PRELOAD_LSB, PRELOAD_LIMIT, worst_fit);
    if (worst_error > real'(PRELOAD_LIMIT))
      env.sb.fail(env.cycle, $sformatf("window tap %0d of pair %0d at lag %0d against the channel",
                                       worst_tap, worst_pair, TOP_LAG + worst_tap),
                  $sformatf("within %0d LSB", PRELOAD_LIMIT), $sformatf("%0.1f LSB", worst_error));
    if (worst_fit < 10.0)
      env.sb.fail(env.cycle, "window coefficients against the reflection", ">= 10 dB below it",
                  $sformatf("%0.1f dB", worst_fit));

    // the rest of the cold start with the windows in place
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    expect_clean();
    run(DATA_CYCLES);
    report_symbols(1'b1);
  endtask
