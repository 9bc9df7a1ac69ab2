// =============================================================================
// apd_test_restart.svh : SOFT_SCALE writes and restarted restores
// =============================================================================

  // ===========================================================================
  // SOFT_SCALE written in data mode
  // ===========================================================================
  localparam int SCALE_FIRST_OFFSET = 60;
  localparam int SCALE_FIRST_VALUE  = 128;
  localparam int SCALE_WRITES       = 6;
  localparam int SCALE_GAP_MIN      = 12;
  localparam int SCALE_GAP_MAX      = 300;
  localparam int SCALE_SETTLE       = 64;

  // Constant ADC words inside the fold range and a silent DAC, FREEZE set, so
  // every soft symbol depends on the scale alone. Each write is started at
  // its enabled-cycle offset from the entry to data mode and every output is
  // compared with the model. An RTL assertion stops the run without PASS.
  task test_soft_scale();
    int          mode;
    int          writes;
    int          values  [$];
    int          offset;
    int unsigned data;
    longint      entry;
    longint      checks;
    int          seen    [int];
    mode   = plusarg_int("MODE", MODE_10G);
    writes = plusarg_int("WRITES", SCALE_WRITES);
    setup_channel(1.0);
    env.auto_tx      = 1'b0;
    env.adc_override = 1'b1;
    env.near_tx.mode = TX_OFF;
    env.partner.mode = TX_OFF;
    foreach (env.adc_forced[p, l]) env.adc_forced[p][l] = 40 + 10 * p;

    // the reported case first, then 0, 255 and random scales
    values.push_back(SCALE_FIRST_VALUE);
    for (int i = 1; i < writes; i++) begin
      if (i == 1) values.push_back(0);
      else if (i == 2) values.push_back(255);
      else values.push_back(env.rng_test.range(0, 255));
    end

    write_reg(REG_CTRL, CTRL_FREEZE | (mode << CTRL_MODE_LSB), 4'hF, 0);
    wait_live();
    write_reg(REG_CMD, CMD_GO | ST_DATA, 4'hF, 0);
    wait_state(ST_DATA, 64 << mode);
    entry = env.enabled - 1;
    $display("data mode at enabled cycle %0d, mode %0d", entry, mode);

    offset = SCALE_FIRST_OFFSET;
    foreach (values[i]) begin
      if (i > 0) offset = int'(env.enabled - entry) + env.rng_test.range(SCALE_GAP_MIN, SCALE_GAP_MAX);
      while (env.enabled < entry + offset) tick();
      $display("SOFT_SCALE %0d written from data-mode enabled cycle %0d (cycle %0d)", values[i], offset,
               env.cycle);
      write_reg(REG_SOFT_SCALE, values[i], 4'hF, 0);
      checks = env.sb.symbol_checks;
      run(SCALE_SETTLE << mode);
      if (env.sb.symbol_checks == checks)
        env.sb.fail(env.cycle, $sformatf("soft symbols compared after SOFT_SCALE %0d", values[i]),
                    "some", "none");
      for (int p = 0; p < NUM_PAIRS; p++) seen[env.sb.model.out_soft(p, 0)] = 1;
      read_reg(REG_SOFT_SCALE, data, 0);
      expect_field("SOFT_SCALE read back", data, values[i]);
    end

    // the scale must show in the outputs, or the comparison proves nothing
    if (seen.num() < 2)
      env.sb.fail(env.cycle, "distinct soft symbols over the scales", "2 or more",
                  $sformatf("%0d", seen.num()));
    $display("%0d SOFT_SCALE writes, %0d distinct soft symbols, %0d symbols compared", values.size(),
             seen.num(), env.sb.symbol_checks);
  endtask

  // ===========================================================================
  // A state-6 request in state 6
  // ===========================================================================
  localparam int RESTART_STEP        = 'h0404;
  localparam int RESTART_DWELL       = 30;
  localparam int RESTART_TRAIN       = 200;
  localparam int RESTART_DATA        = 200;
  localparam int RESTART_XTALK       = 100;
  localparam int RESTART_WRITE_LAT   = 2;

  // every stored coefficient of the model, in the order of read_all_taps
  function void model_coefs(bit with_windows, ref int values [$]);
    apd_model_pkg::apd_model model;
    model = env.sb.model;
    values.delete();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int t = 0; t < echo_taps; t++) values.push_back(model.get_coef(CLASS_ECHO, p, 0, t));
      for (int j = 0; j < OTHER_PAIRS; j++)
        for (int t = 0; t < next_taps; t++) values.push_back(model.get_coef(CLASS_NEXT, p, j, t));
      for (int k = 0; k < FFE_TAPS; k++) values.push_back(model.get_coef(CLASS_FFE, p, 0, k));
      for (int k = 1; k <= DFE_TAPS; k++) values.push_back(model.get_coef(CLASS_DFE, p, 0, k));
      if (with_windows)
        for (int w = 0; w < WIN_ENGINES; w++)
          for (int k = 0; k < WIN_TAPS; k++)
            values.push_back(model.get_coef(CLASS_WINDOW, p, 0, WIN_TAP_STRIDE_ENV * w + k));
      for (int j = 0; j < OTHER_PAIRS; j++)
        for (int k = 0; k < FEXT_TAPS; k++) values.push_back(model.get_coef(CLASS_FEXT, p, j, k));
    end
  endfunction

  function int coef_changes(ref int earlier [$], ref int later [$]);
    int changes;
    changes = 0;
    foreach (earlier[i]) if (later[i] != earlier[i]) changes++;
    return changes;
  endfunction

  // every class read back through COEF_DATA and compared with the model
  task read_back_all(string what);
    longint checks;
    checks = env.sb.coef_checks;
    read_all_taps(1);
    if (env.sb.coef_checks - checks < NUM_PAIRS * (echo_taps + FFE_TAPS))
      env.sb.fail(env.cycle, {"coefficients read back ", what}, "every tap",
                  $sformatf("%0d", env.sb.coef_checks - checks));
    $display("%0d coefficients read back %s", env.sb.coef_checks - checks, what);
  endtask

  // training in state 3, then data mode, with the restart step on every class
  task restart_adapt();
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64 << env.sb.model.mode_active);
    run(RESTART_TRAIN);
    write_reg(REG_CMD, CMD_GO | ST_DATA, 4'hF, 0);
    wait_state(ST_DATA, 64 << env.sb.model.mode_active);
    run(RESTART_DATA);
  endtask

  // CTRL.MODE changes only in the silent state
  task restart_mode(int mode);
    write_reg(REG_CMD, CMD_GO | ST_SILENT, 4'hF, 0);
    wait_state(ST_SILENT, 64 << env.sb.model.mode_active);
    write_reg(REG_CTRL, mode << CTRL_MODE_LSB, 4'hF, 0);
    run(4 * FRAME_CYCLES << mode);
    if (env.sb.model.mode_active != mode)
      env.sb.fail(env.cycle, "active mode in the silent state", $sformatf("%0d", mode),
                  $sformatf("%0d", env.sb.model.mode_active));
  endtask

  // The second state-6 command is written in the first cycle of the given
  // restore frame, so it is taken at the boundary that ends it. The model's
  // restart is then checked against the rule that frame 0 of the new restore
  // writes no coefficient. Writes issued in the last two cycles of the old
  // frame land in its first two cycles, so the frame is judged from its third
  // enabled cycle to the last landing of its own writes. Window taps are
  // judged only up to the header boundary, and not at all when the restart
  // ends frame 0 of the old restore, because the header placement clears them.
  task restart_restore(int frame, int mode);
    int     earlier [$];
    int     later   [$];
    int     window_earlier [$];
    int     window_later   [$];
    int     count;
    int     old_frame;
    int     window_changes;
    int     changes;
    int unsigned data;
    longint boundary;
    longint checks;
    longint start;
    start = env.cycle;
    while (!(env.sb.model.store.restoring && env.sb.model.store.restore_frame == frame &&
             env.sb.model.phi() == 0)) begin
      tick();
      if (env.cycle - start > 16 * FRAME_CYCLES * env.sb.model.store.frames())
        env.sb.fail(env.cycle, $sformatf("frame %0d of the restore", frame), "reached", "not reached");
    end
    if (env.sb.model.store.retrain_mode != mode)
      write_reg(REG_RETRAIN_CTRL, (RESTART_DWELL << RETRAIN_DWELL_LSB) | mode, 4'hF, 0);
    count = env.sb.model.store.retrain_count;
    write_reg(REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 0);

    // the boundary that takes it
    old_frame = env.sb.model.store.restore_frame;
    while (env.sb.model.store.retrain_count == count) begin
      old_frame = env.sb.model.store.restore_frame;
      tick();
      if (env.cycle - start > 32 * FRAME_CYCLES)
        env.sb.fail(env.cycle, "second state-6 command", "taken", "not taken");
    end
    boundary = env.sb.model.cycle - 1;
    $display("restore restarted at enabled cycle %0d (cycle %0d) after frame %0d, bank %0d", boundary,
             env.cycle, old_frame, env.sb.model.store.restore_bank);
    if (old_frame != frame)
      env.sb.fail(env.cycle, "frame of the restore that the restart ends", $sformatf("%0d", frame),
                  $sformatf("%0d", old_frame));
    if (!env.sb.model.store.restoring || env.sb.model.store.restore_frame != 0 ||
        env.model_state != ST_RETRAIN || env.sb.model.mode_active != mode)
      env.sb.fail(env.cycle, "model after the restart", $sformatf("restore of bank %0d in frame 0", mode),
                  $sformatf("restoring %0d, frame %0d, state %0d, mode %0d", env.sb.model.store.restoring,
                            env.sb.model.store.restore_frame, env.model_state, env.sb.model.mode_active));

    // no coefficient written by frame 0 of the new restore
    checks = env.sb.symbol_checks;
    run_to_cycle(boundary + 1 + RESTART_WRITE_LAT);
    model_coefs(1'b0, earlier);
    model_coefs(1'b1, window_earlier);
    run_to_cycle(boundary + FRAME_CYCLES);
    model_coefs(1'b1, window_later);
    window_changes = coef_changes(window_earlier, window_later);
    run_to_cycle(boundary + 1 + FRAME_CYCLES + RESTART_WRITE_LAT);
    model_coefs(1'b0, later);
    changes = coef_changes(earlier, later);
    $display("model coefficients changed in frame 0 of the new restore: %0d outside the windows, %0d in them",
             changes, window_changes);
    if (old_frame != 0) changes += window_changes;
    if (changes != 0)
      env.sb.fail(env.cycle, "model coefficients written in frame 0 of the new restore", "0",
                  $sformatf("%0d", changes));

    // the new restore to its end, outputs compared throughout
    wait_store_idle("restarted restore");
    if (env.sb.model.store.restore_cycles != 8 * env.sb.model.store.frames() << mode)
      env.sb.fail(env.cycle, "RESTORE_CYCLES of the model",
                  $sformatf("%0d", 8 * env.sb.model.store.frames() << mode),
                  $sformatf("%0d", env.sb.model.store.restore_cycles));
    if (env.sb.symbol_checks == checks)
      env.sb.fail(env.cycle, "soft symbols compared during the new restore", "some", "none");
    $display("%0d symbols compared from the restart to the end of the restore", env.sb.symbol_checks - checks);
    read_reg(REG_STORE_CYCLES, data, 0);
    expect_field("RESTORE_CYCLES", data >> 16, 8 * env.sb.model.store.frames() << mode);
  endtask

  // +RESTART_FRAME gives the frame of the first restore that the second
  // command ends, 0 by default
  task test_restart_same();
    int frame;
    int unsigned data;
    frame = plusarg_int("RESTART_FRAME", 0);
    setup_channel(20.0);
    wait_live();
    for (int c = CLASS_ECHO; c <= CLASS_FEXT; c++) write_reg(REG_STEP + 4 * c, RESTART_STEP, 4'hF, 0);
    restart_adapt();
    save_bank(MODE_10G);

    // the running set moves away from the saved one
    write_reg(REG_CMD, CMD_GO | ST_XTALK, 4'hF, 0);
    wait_state(ST_XTALK, 64);
    run(RESTART_XTALK);

    command_retrain(MODE_10G, RESTART_DWELL);
    wait_state(ST_RETRAIN, 64);
    restart_restore(frame, MODE_10G);
    read_back_all("after the restarted restore");
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("RETRAIN_COUNT", data & 'hFFFF, 2);
    read_reg(REG_STORE_STATUS, data, 0);
    expect_field("RESTORE_ABORT", (data >> 10) & 1, 0);
  endtask

  // bank 1 at 5G and bank 0 at 10G, a restore of bank 0 restarted as one of
  // bank 1 in frame 12 to 14
  task test_restart_bank();
    int frame;
    int last;
    int unsigned data;
    last  = env.sb.model.store.frames() - 1;
    frame = plusarg_int("RESTART_FRAME", env.rng_test.range(12 < last ? 12 : last, last));
    setup_channel(20.0);
    write_reg(REG_CTRL, MODE_5G << CTRL_MODE_LSB, 4'hF, 0);
    wait_live();
    for (int c = CLASS_ECHO; c <= CLASS_FEXT; c++) write_reg(REG_STEP + 4 * c, RESTART_STEP, 4'hF, 0);
    restart_adapt();
    save_bank(MODE_5G);

    restart_mode(MODE_10G);
    restart_adapt();
    save_bank(MODE_10G);
    write_reg(REG_CMD, CMD_GO | ST_XTALK, 4'hF, 0);
    wait_state(ST_XTALK, 64);
    run(RESTART_XTALK);

    command_retrain(MODE_10G, RESTART_DWELL);
    wait_state(ST_RETRAIN, 64);
    restart_restore(frame, MODE_5G);
    read_back_all("after the restore of bank 1");
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE after the restart", (data >> 4) & 3, MODE_5G);
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("RETRAIN_COUNT", data & 'hFFFF, 2);
  endtask
