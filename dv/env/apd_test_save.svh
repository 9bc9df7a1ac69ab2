// =============================================================================
// apd_test_save.svh : save store and fast retrain test sequences
// =============================================================================

  // ===========================================================================
  // Coefficients through the access channel
  // ===========================================================================
  // every built coefficient read through COEF_DATA, each checked against the model
  task read_all_taps(int step);
    int value;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int t = 0; t < echo_taps; t += step) read_coef(CLASS_ECHO, p, 0, t, value, 0);
      for (int j = 0; j < OTHER_PAIRS; j++)
        for (int t = 0; t < next_taps; t += step) read_coef(CLASS_NEXT, p, j, t, value, 0);
      for (int k = 0; k < FFE_TAPS; k += step) read_coef(CLASS_FFE, p, 0, k, value, 0);
      for (int k = 1; k <= DFE_TAPS; k += step) read_coef(CLASS_DFE, p, 0, k, value, 0);
      for (int w = 0; w < WIN_ENGINES; w++)
        for (int k = 0; k < WIN_TAPS; k += step)
          read_coef(CLASS_WINDOW, p, 0, WIN_TAP_STRIDE_ENV * w + k, value, 0);
      for (int j = 0; j < OTHER_PAIRS; j++)
        for (int k = 0; k < FEXT_TAPS; k += step) read_coef(CLASS_FEXT, p, j, k, value, 0);
    end
  endtask

  // ===========================================================================
  // Save store: registers, transfers and their figures
  // ===========================================================================
  localparam int RETRAIN_DWELL      = 48;
  localparam int SAVE_DATA_CYCLES   = 6000;
  localparam int TRANSFER_LIMIT     = 8000;
  localparam int CTRL_MASTER        = 32'h10;

  // lanes, groups and frames of a transfer at the size of this build
  function int transfer_frames();
    int lanes;
    lanes = 8 * (echo_taps / BLOCK_TAPS) + 24 * (next_taps / BLOCK_TAPS) + 128;
    return (lanes + 11) / 12 + 1;
  endfunction

  function int mode_period(int mode);
    return 1 << ((mode > 2) ? 2 : mode);
  endfunction

  task expect_store(string what, int unsigned mask, int unsigned expected);
    int unsigned data;
    read_reg(REG_STORE_STATUS, data, 0);
    expect_field({"STORE_STATUS ", what}, data & mask, expected);
  endtask

  // SAVE_GO, then the start boundary as the model takes it
  task start_save(longint limit = TRANSFER_LIMIT);
    longint start;
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    start = env.cycle;
    while (!env.sb.model.store.saving) begin
      tick();
      if (env.cycle - start > limit)
        env.sb.fail(env.cycle, "start of the save", "within the limit", "not started");
    end
  endtask

  task wait_store_idle(string what, longint limit = TRANSFER_LIMIT);
    longint start;
    start = env.cycle;
    while (env.sb.model.store.busy()) begin
      tick();
      if (env.cycle - start > limit) env.sb.fail(env.cycle, what, "completed", "still running");
    end
  endtask

  // a whole save, then VALID and SAVE_CYCLES of the bank
  task save_bank(int mode);
    int unsigned data;
    int          expected;
    start_save();
    wait_store_idle("save");
    expect_store("VALID after the save", 32'h7 & (1 << mode), 1 << mode);
    read_reg(REG_STORE_CYCLES, data, 0);
    expected = 8 * transfer_frames() * mode_period(mode) + 2;
    $display("SAVE bank %0d: %0d clock cycles, %0d frames", mode, data & 'hFFFF, transfer_frames());
    expect_field("SAVE_CYCLES", data & 'hFFFF, expected);
  endtask

  // state 6 by command, taken at the next frame boundary
  task command_retrain(int mode, int dwell);
    write_reg(REG_RETRAIN_CTRL, (dwell << RETRAIN_DWELL_LSB) | mode, 4'hF, 0);
    write_reg(REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 0);
  endtask

  // the partner returns to THP data so that its first symbol meets the
  // first data-state cycle, as in go_data
  task data_after_restore(int dwell, output longint boundary);
    wait_store_idle("restore");
    if (env.model_state != ST_RETRAIN)
      env.sb.fail(env.cycle, "state at the end of the restore", "6", $sformatf("%0d", env.model_state));
    boundary = env.sb.model.cycle - 1 + FRAME_CYCLES * dwell;
    env.partner_data_time = env.time_at_e0 + 2 * (boundary - SLICER_LAG) - FAR_PRE;
    wait_state(ST_DATA, (FRAME_CYCLES * dwell + 64) * 4);
    if (env.enabled != boundary + 1)
      env.sb.fail(env.cycle, "dwell of state 6 ended at enabled cycle", $sformatf("%0d", boundary),
                  $sformatf("%0d", env.enabled - 1));
  endtask

  task cold_start_to_data(longint data_cycles);
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
    run(EXPORT_CYCLES * mode_period(env.sb.model.mode_active));
    export_dfe();
    go_data();
    env.meter.clear();
    run(data_cycles);
  endtask

  // ===========================================================================
  // Fast retrain from 10G to 5G on the master with pair skew
  // ===========================================================================
  task test_retrain();
    int          skew [NUM_PAIRS];
    int          saved_pi;
    int          moved_pi;
    int          frames;
    int unsigned saved_deskew;
    int unsigned data;
    longint      entry_cycle;
    longint      entry_enabled;
    longint      boundary;
    longint      retrain_cycles;
    longint      checked_cycles;
    longint      data_end;
    longint      target_cycles;
    foreach (skew[p]) skew[p] = env.rng_test.range(0, 6);
    foreach (skew[p]) env.channel.skew[p] = skew[p];
    setup_channel(20.0);
    env.follow_lanes = 1'b1;
    env.check_pi_on  = 1'b1;
    frames = transfer_frames();

    // 5G link with skew, saved into bank 1
    // The code is set in the silent state, because on the master a PI_CODE
    // write from the equalizer state on moves the ADC phase but not the
    // replica. With the loop off the code is the sampling phase, so it is
    // kept within 24 codes of the channel's cursor.
    write_reg(REG_CTRL, CTRL_MASTER | (MODE_5G << CTRL_MODE_LSB), 4'hF, 0);
    wait_live();
    program_skew(skew);
    read_reg(REG_DESKEW, saved_deskew, 0);
    saved_pi = plusarg_int("PI_CODE", env.rng_test.range(-24, 24) & 127);
    write_reg(REG_PI_CODE, saved_pi, 4'hF, 0);
    $display("PI code %0d from the silent state", saved_pi);
    cold_start_to_data(2 * SAVE_DATA_CYCLES);
    report_symbols(1'b1);
    save_bank(MODE_5G);

    // the same coefficients carry a 10G link, entered through silent
    env.partner_data_time = -1;
    write_reg(REG_CMD, CMD_GO | ST_SILENT, 4'hF, 0);
    wait_state(ST_SILENT, 64);
    write_reg(REG_CTRL, CTRL_MASTER | (MODE_10G << CTRL_MODE_LSB), 4'hF, 0);
    run(4 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE in silent", (data >> 4) & 3, MODE_10G);
    write_reg(REG_CMD, CMD_GO | ST_DFE_EXPORT, 4'hF, 0);
    wait_state(ST_DFE_EXPORT, 64);
    run(EXPORT_CYCLES);
    go_data();
    env.meter.clear();
    run(SAVE_DATA_CYCLES);
    report_symbols(1'b1);

    // PI code half a UI away and wrapped, DESKEW and LANE_MAP wrong, adaptation frozen
    moved_pi = (saved_pi + 64 + env.rng_test.range(1, 20)) & 127;
    $display("PI code %0d before the retrain", moved_pi);
    write_reg(REG_CTRL, CTRL_MASTER | CTRL_FREEZE, 4'hF, 0);
    write_reg(REG_PI_CODE, moved_pi, 4'hF, 0);
    write_reg(REG_DESKEW, 0, 4'hF, 0);
    write_reg(REG_LANE_MAP, 32'h1B, 4'hF, 0);

    // state 6: cadence change and restore at one boundary, refinement, data
    env.check_cadence_on = 1'b1;
    command_retrain(MODE_5G, RETRAIN_DWELL);
    wait_state(ST_RETRAIN, 64);
    entry_cycle   = env.cycle;
    entry_enabled = env.enabled - 1;
    write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    read_reg(REG_STORE_STATUS, data, 0);
    expect_field("RESTORE_BUSY in state 6", (data >> 5) & 1, 1);
    data_after_restore(RETRAIN_DWELL, boundary);
    env.meter.clear();
    retrain_cycles = env.cycle - entry_cycle;
    target_cycles  = longint'(8 * (frames + RETRAIN_DWELL) * mode_period(MODE_5G));
    $display("FIGURE retrain_10g_5g %0d clock cycles target %0d (restore %0d frames, dwell %0d frames)",
             retrain_cycles, target_cycles, frames, RETRAIN_DWELL);
    if (boundary - entry_enabled != 8 * (frames + RETRAIN_DWELL))
      env.sb.fail(env.cycle, "enabled cycles from state 6 to data", $sformatf("%0d", 8 * (frames + RETRAIN_DWELL)),
                  $sformatf("%0d", boundary - entry_enabled));

    // the saved set is back
    read_reg(REG_PI_CODE, data, 0);
    expect_field("PI_CODE after the restore", data, saved_pi);
    read_reg(REG_DESKEW, data, 0);
    expect_field("DESKEW after the restore", data, saved_deskew);
    read_reg(REG_LANE_MAP, data, 0);
    expect_field("LANE_MAP after the restore", data, 32'hE4);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE after the retrain", (data >> 4) & 3, MODE_5G);
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("RETRAIN_COUNT", data & 'hFFFF, 1);
    read_reg(REG_STORE_CYCLES, data, 0);
    expect_field("RESTORE_CYCLES", data >> 16, 8 * frames * mode_period(MODE_5G));

    // zero symbol errors once data mode resumes
    data_end = env.cycle + 2 * SAVE_DATA_CYCLES;
    while (env.meter.total_symbols() == 0 && env.cycle < data_end) tick();
    checked_cycles = env.cycle - entry_cycle;
    $display("FIGURE retrain_10g_5g first checked data symbol %0d clock cycles after the entry", checked_cycles);
    while (env.cycle < data_end) tick();
    report_symbols(1'b1);
    $display("o_pi_code compared in %0d cycles", env.pi_checks);
  endtask

  // ===========================================================================
  // Save across a due swap and a pending copy, then restore by role
  // ===========================================================================
  task test_save_window();
    localparam int SHADOW_DWELL = 4;
    int          pair;
    int          other;
    int          source;
    int          lags   [WIN_ENGINES];
    int          shadow;
    int          slot_lag [NUM_PAIRS][WIN_ENGINES];
    int          blocked;
    int          engine;
    int          victim;
    int          moves;
    int          other_moves;
    int          other_shadow;
    int          other_lags [WIN_ENGINES];
    int unsigned data;
    longint      placed;
    longint      swap_boundary;
    setup_channel(20.0);
    wait_live();
    program_training();
    program_windows();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    pair  = env.rng_test.range(0, NUM_PAIRS - 1);
    other = (pair + 1) % NUM_PAIRS;
    start_fast_moves(SHADOW_DWELL);

    // SAVE_GO a little before the swap falls due, and no further moves
    wait_move(pair, 1200);
    placed        = env.sb.model.cycle - 1;
    swap_boundary = placed + 32 + FRAME_CYCLES * SHADOW_DWELL;
    write_reg(REG_PLACER_THRESH, 32'hFF_FFFF, 4'hF, 0);
    read_reg(win_ctrl_reg(pair), data, 0);
    victim = int'((data >> WIN_VICTIM_LSB) & 7);
    read_reg(win_status_reg(pair), data, 0);
    moves = int'(data >> WIN_MOVE_COUNT_LSB);
    run_to_cycle(swap_boundary - 20);
    blocked = env.sb.model.window.blocked_boundaries;
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    $display("SAVE_GO at enabled cycle %0d, swap of pair %0d due at the boundary of cycle %0d",
             env.sb.model.cycle, pair, swap_boundary);
    run_to_cycle(swap_boundary + 2);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY after the due boundary", (data >> 24) & 1, 1);

    // positions held from SAVE_GO on, read by role
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int slot;
      read_windows(p, lags, shadow);
      slot = 0;
      for (int w = 0; w < WIN_ENGINES; w++)
        if (w != shadow) slot_lag[p][slot++] = lags[w];
      slot_lag[p][WIN_ACTIVE] = lags[shadow];
      if (p == other) begin
        other_lags   = lags;
        other_shadow = shadow;
      end
    end

    // A copy into the shadow of another pair waits as well. The save leaves
    // little time, so the move in flight and its count come from the model.
    if (!model_move_busy(other))
      env.sb.fail(env.cycle, $sformatf("move of pair %0d at the copy", other), "in flight", "none");
    other_moves = env.sb.model.window.move_count[other];
    source      = (other_shadow + 2) % WIN_ENGINES;
    write_reg(REG_WIN_CMD, WIN_CMD_GO | (1 << WIN_CMD_OP_LSB) | (other << WIN_CMD_PAIR_LSB) |
              (source << WIN_CMD_SRC_LSB) | other_shadow, 4'hF, 0);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY while the save runs", (data >> 24) & 1, 1);
    read_reg(REG_WIN_CMD, data, 0);
    expect_field("WIN_CMD.GO while the save runs", data >> 31, 1);
    expect_store("SAVE_BUSY", STORE_BUSY_SAVE, STORE_BUSY_SAVE);
    wait_store_idle("save");
    if (env.sb.model.window.blocked_boundaries <= blocked)
      env.sb.fail(env.cycle, "boundaries held by the save", "some", "none");
    expect_store("VALID after the save", 32'h1, 32'h1);

    // the held swap and copy are taken after the save
    run(3 * FRAME_CYCLES);
    read_reg(win_ctrl_reg(pair), data, 0);
    expect_field("MOVE_BUSY after the save", (data >> 24) & 1, 0);
    expect_field("shadow after the swap", (data >> WIN_SHADOW_LSB) & 7, victim);
    read_reg(win_status_reg(pair), data, 0);
    expect_field("MOVE_COUNT after the swap", data >> WIN_MOVE_COUNT_LSB, (moves + 1) & 'hFFFF);
    read_reg(REG_WIN_CMD, data, 0);
    expect_field("WIN_CMD.GO after the save", data >> 31, 0);

    // the copy ends the other pair's move without a swap
    read_reg(win_ctrl_reg(other), data, 0);
    expect_field($sformatf("MOVE_BUSY of pair %0d after the copy", other), (data >> 24) & 1, 0);
    expect_field($sformatf("shadow of pair %0d after the copy", other), (data >> WIN_SHADOW_LSB) & 7,
                 other_shadow);
    read_reg(win_lag_reg(other, other_shadow), data, 0);
    expect_field($sformatf("lag of the copy on pair %0d", other), data, other_lags[source]);
    run(WIN_SETTLE_WAIT);

    // restore of the 10G bank: every role slot back at its saved lag
    command_retrain(MODE_10G, 0);
    wait_state(ST_RETRAIN, 64);
    wait_store_idle("restore");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_windows(p, lags, shadow);
      for (int r = 0; r < WIN_ENGINES; r++) begin
        engine = (r == WIN_ACTIVE) ? shadow : ((r < shadow) ? r : r + 1);
        expect_field($sformatf("pair %0d role slot %0d lag after the restore", p, r), lags[engine],
                     slot_lag[p][r]);
      end
    end
    read_all_taps(1);
    run(400);

    // The restore found no move in flight on the other pair, so its status
    // still shows the copy alone. Only a manual placement or the placer enable
    // sets MOVE_CANCEL.
    read_reg(win_status_reg(other), data);
    expect_field($sformatf("MOVE_COUNT of pair %0d after the copy", other),
                 data >> WIN_MOVE_COUNT_LSB, other_moves);
    expect_field($sformatf("MOVE_CANCEL of pair %0d after the copy", other),
                 (data & WIN_MOVE_CANCEL) != 0, 0);
  endtask

  // ===========================================================================
  // Soft reset in mid-save and in mid-restore
  // ===========================================================================
  task test_save_soft_reset();
    int unsigned data;
    int          frames;
    frames = transfer_frames();
    setup_channel(20.0);
    wait_live();
    program_training();
    wait_state(ST_XTALK, STATE_LIMIT);
    run(200);
    save_bank(MODE_10G);

    // a stopped save leaves its bank invalid, and state 6 finds it empty
    start_save();
    run(env.rng_test.range(8, 8 * frames - 8));
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(0, 20));
    expect_store("after a soft reset in mid-save", 32'h0000_0731, STORE_SAVE_ABORT);
    write_reg(REG_CTRL, 0, 4'hF, 0);
    wait_live();
    command_retrain(MODE_10G, 16);
    run(2 * FRAME_CYCLES + 4);
    expect_store("restore from the stopped save", 32'h0000_0731, STORE_SAVE_ABORT | STORE_EMPTY_ERR);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE after the empty bank", data & 7, ST_SILENT);
    write_reg(REG_STORE_STATUS, STORE_SAVE_ABORT | STORE_EMPTY_ERR, 4'h2, 0);
    expect_store("after W1C", 32'h0000_0700, 0);

    // a stopped restore keeps the bank, and a second restore runs to the end
    wait_state(ST_XTALK, STATE_LIMIT);
    run(200);
    save_bank(MODE_10G);
    command_retrain(MODE_10G, 0);
    wait_state(ST_RETRAIN, 64);
    run(env.rng_test.range(4, 8 * frames - 12));
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(0, 20));
    expect_store("after a soft reset in mid-restore", 32'h0000_0731, STORE_RESTORE_ABORT | 1);
    write_reg(REG_CTRL, 0, 4'hF, 0);
    wait_live();
    command_retrain(MODE_10G, 0);
    wait_state(ST_RETRAIN, 64);
    wait_store_idle("restore after the soft reset");
    read_all_taps(3);

    // a save requested in the soft reset is taken after the flush
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    run(10);
    write_reg(REG_CTRL, 0, 4'hF, 0);
    wait_live();
    if (!env.sb.model.store.saving && env.sb.model.store.save_go)
      run(2 * FRAME_CYCLES);
    if (!env.sb.model.store.saving)
      env.sb.fail(env.cycle, "save requested in the soft reset", "running after the flush", "not started");
    wait_store_idle("save after the flush");
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("SAVE_COUNT", data >> 16, 3);
    run(200);
  endtask

  // ===========================================================================
  // State 6 with an empty bank
  // ===========================================================================
  task test_save_empty();
    int unsigned data;
    int          mode;
    setup_channel(10.0);
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    run(env.rng_test.range(0, 200));

    // command to silent with EMPTY_ERR, no CMD_ERR and the cadence of CTRL.MODE
    mode = env.rng_test.range(0, 3);
    env.check_cadence_on = 1'b1;
    command_retrain(mode, 16);
    wait_state(ST_SILENT, 64);
    expect_store("after state 6 on an empty bank", 32'h0000_0737, STORE_EMPTY_ERR);
    read_reg(REG_STATUS, data, 0);
    expect_field("STATUS.CMD_ERR after state 6", (data >> 16) & 1, 0);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE", (data >> 4) & 3, MODE_10G);
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("RETRAIN_COUNT", data & 'hFFFF, 0);
    write_reg(REG_STORE_STATUS, STORE_EMPTY_ERR, 4'h2, 0);

    // schedule, with bank 0 valid and the 5G bank named
    wait_state(ST_XTALK, STATE_LIMIT);
    save_bank(MODE_10G);
    write_reg(REG_RETRAIN_CTRL, (16 << RETRAIN_DWELL_LSB) | MODE_5G, 4'hF, 0);
    write_reg(REG_SCHED_SYMBOL, env.sb.model.symbol_count + 200, 4'hF, 0);
    write_reg(REG_SCHED_CTRL, SCHED_ARMED | ST_RETRAIN, 4'hF, 0);
    wait_state(ST_SILENT, 400);
    expect_store("after a schedule for state 6 on an empty bank", 32'h0000_0737,
                 STORE_EMPTY_ERR | 1);
    read_reg(REG_SCHED_CTRL, data, 0);
    expect_field("SCHED_CTRL.ARMED after the schedule", data >> 31, 0);

    // state 7 stays a command error
    write_reg(REG_CMD, CMD_GO | 3'd7, 4'hF, 0);
    run(2 * FRAME_CYCLES);
    read_reg(REG_STATUS, data, 0);
    expect_field("STATUS.CMD_ERR after state 7", (data >> 16) & 1, 1);
    wait_state(ST_ECHO, STATE_LIMIT);
    run(400);
  endtask

  // ===========================================================================
  // Accesses in the first cycle after a hard and a soft reset in mid-save
  // ===========================================================================
  task test_save_reset_access();
    int unsigned data;
    int          value;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    apd_apb_txn  coef;
    setup_channel(20.0);
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    run(100);
    save_bank(MODE_10G);

    // hard reset in mid-save, STORE_STATUS read in the first cycle after it
    start_save();
    run(env.rng_test.range(4, 60));
    if (!env.sb.model.store.saving)
      env.sb.fail(env.cycle, "save at the hard reset", "running", "completed");
    env.hard_reset(env.rng_test.range(1, 6));
    first = new(1'b0, REG_STORE_STATUS, 0, 4'h0, 3'b000, 0);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after the hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle), $sformatf("cycle %0d", first.access_cycle - 1));
    expect_field("STORE_STATUS after the hard reset", first.rdata, 0);
    read_reg(REG_STORE_COUNT, data, 0);
    expect_field("STORE_COUNT after the hard reset", data, 0);

    // soft reset in mid-save, released with a read and a COEF_DATA access behind it
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    run(100);
    save_bank(MODE_10G);
    start_save();
    run(env.rng_test.range(4, 60));
    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(0, 20));
    write_reg(REG_COEF_ADDR, coef_address(CLASS_ECHO, 0, 0, 5), 4'hF, 0);
    release_txn = new(1'b1, REG_CTRL, 0, 4'hF, 3'b000, 0);
    first       = new(1'b0, REG_STORE_STATUS, 0, 4'h0, 3'b000, 0);
    coef        = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, 1);
    env.apb.push(release_txn);
    env.apb.push(first);
    env.apb.push(coef);
    while (!coef.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after the soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    expect_field("STORE_STATUS after the soft reset", first.rdata, STORE_SAVE_ABORT);

    // the bank of the stopped save is empty, the store goes on working
    wait_live();
    command_retrain(MODE_10G, 0);
    wait_state(ST_SILENT, 64);
    expect_store("restore from the stopped save", 32'h0000_0737, STORE_SAVE_ABORT | STORE_EMPTY_ERR);
    wait_state(ST_ECHO, STATE_LIMIT);
    save_bank(MODE_10G);
    read_coef(CLASS_ECHO, 0, 0, 5, value, 0);
    run(200);
  endtask

  // ===========================================================================
  // COEF_DATA during a save and a restore
  // ===========================================================================
  // clock cycles left free ahead of a timed access
  localparam int EDGE_MARGIN = 16;

  // COEF_DATA read whose setup phase falls in clock cycle setup
  task coef_read_at(int cls, int pair, int tap, longint setup, int expect_err, output int value);
    apd_apb_txn access;
    write_reg(REG_COEF_ADDR, coef_address(cls, pair, 0, tap), 4'hF, 0);
    if (env.cycle >= setup)
      env.sb.fail(env.cycle, "setup cycle of a timed COEF_DATA read", $sformatf("%0d", setup),
                  $sformatf("%0d or later", env.cycle + 1));
    while (env.cycle < setup - 1) tick();
    access = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, expect_err);
    env.apb.push(access);
    while (!access.done) tick();
    if (access.access_cycle != setup + 1)
      env.sb.fail(env.cycle, "access phase of a timed COEF_DATA read", $sformatf("%0d", setup + 1),
                  $sformatf("%0d", access.access_cycle));
    value = int'(access.rdata);
  endtask

  task wait_restore_start(output longint boundary);
    longint start;
    start = env.cycle;
    while (!env.sb.model.store.restoring) begin
      tick();
      if (env.cycle - start > 2 * FRAME_CYCLES)
        env.sb.fail(env.cycle, "start of the restore", "within two frames", "not started");
    end
    boundary = env.cycle - 1;
  endtask

  // Every cycle is enabled at 10G, so a save runs for 8T + 2 clock cycles and
  // a restore for 8T from the clock after the start boundary. An access meets
  // the transfer when it runs in the first cycle of the access phase.
  task test_save_coef();
    int unsigned data;
    int          held_value [NUM_PAIRS];
    int          value;
    int          tap;
    int          frames;
    longint      last;
    apd_apb_txn  command;
    apd_apb_txn  access;
    frames = transfer_frames();
    setup_channel(20.0);
    wait_live();
    program_training();
    wait_state(ST_ECHO, STATE_LIMIT);
    run(200);

    // FFE taps hold still in the echo-only state
    tap = env.rng_test.range(0, FFE_TAPS - 1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      write_coef(CLASS_FFE, p, 0, tap, env.rng_test.range(-4000, 4000), 0);
      read_coef(CLASS_FFE, p, 0, tap, held_value[p], 0);
    end

    // refused reads and writes of every class while the save runs
    start_save();
    last = env.cycle - 1 + 8 * frames + 2;
    while (env.cycle + EDGE_MARGIN < last) begin
      if (env.rng_test.range(0, 1) == 0)
        write_coef(CLASS_FFE, env.rng_test.range(0, NUM_PAIRS - 1), 0, tap, 12345, 1);
      else
        read_coef(env.rng_test.range(0, 5), env.rng_test.range(0, NUM_PAIRS - 1), 0,
                  env.rng_test.range(0, 15), value, 1);
    end
    if (env.sb.coef_checks < 8)
      env.sb.fail(env.cycle, "COEF_DATA accesses during the save", "several", $sformatf("%0d", env.sb.coef_checks));

    // an access whose access phase is the completion cycle is refused as well
    coef_read_at(CLASS_FFE, 0, tap, last - 1, 1, value);
    wait_store_idle("save");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      read_coef(CLASS_FFE, p, 0, tap, value, 0);
      expect_field($sformatf("FFE tap %0d of pair %0d after refused writes", tap, p), value, held_value[p]);
    end

    // an access pending at the boundary that starts the restore ends with PSLVERR
    write_reg(REG_RETRAIN_CTRL, MODE_10G, 4'hF, 0);
    // The command lands in the frame's third cycle and the access begins in
    // its fifth, while FFE tap 2 is read in phase 1, so the access is still
    // waiting for its slot at the boundary.
    write_reg(REG_COEF_ADDR, coef_address(CLASS_FFE, 0, 0, 2), 4'hF, 0);
    while (env.sb.model.phi() != 0) tick();
    command = new(1'b1, REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 3'b000, 0);
    access  = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, 1);
    env.apb.push(command);
    env.apb.push(access);
    while (!access.done) tick();
    if (env.sb.model.store.accesses_ended != 1)
      env.sb.fail(env.cycle, "COEF_DATA accesses pending at the start of the restore", "1",
                  $sformatf("%0d", env.sb.model.store.accesses_ended));
    if (env.model_state != ST_RETRAIN)
      env.sb.fail(env.cycle, "state after the command", "6", $sformatf("%0d", env.model_state));

    // refused while the restore runs, its last boundary cycle included, and served after it
    last = env.state_entry[ST_RETRAIN] + 8 * frames;
    while (env.cycle + EDGE_MARGIN < last) read_coef(CLASS_DFE, 1, 0, 3, value, 1);
    coef_read_at(CLASS_DFE, 1, 3, last - 1, 1, value);
    read_reg(REG_STORE_STATUS, data, 0);
    expect_field("RESTORE_BUSY after the last boundary", (data & STORE_BUSY_RESTORE) != 0, 0);
    read_coef(CLASS_DFE, 1, 0, 3, value, 0);

    // an access set up in the last boundary cycle of a restore begins after it and is served
    write_reg(REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 0);
    wait_restore_start(last);
    last += 8 * frames;
    coef_read_at(CLASS_DFE, 1, 3, last, 0, value);

    // An access set up in the start boundary cycle of a save begins while the
    // save runs and is refused. SAVE_GO is written from phase 0, so it is set
    // from phase 3 and the save starts at the boundary four cycles later.
    write_reg(REG_COEF_ADDR, coef_address(CLASS_DFE, 1, 0, 3), 4'hF, 0);
    while (env.sb.model.phi() != 0) tick();
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    last   = env.cycle + FRAME_CYCLES - 1 - env.sb.model.phi();
    access = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'b000, 1);
    while (env.cycle < last - 1) tick();
    env.apb.push(access);
    while (!access.done) tick();
    if (access.access_cycle != last + 1 || !env.sb.model.store.saving)
      env.sb.fail(env.cycle, "save start and access phase",
                  $sformatf("cycles %0d and %0d", last, last + 1),
                  $sformatf("save %0d, access phase %0d", env.sb.model.store.saving,
                            access.access_cycle));

    // and one set up in its completion cycle begins after it and is served
    last += 8 * frames + 2;
    coef_read_at(CLASS_DFE, 1, 3, last, 0, value);
    read_reg(REG_STORE_STATUS, data, 0);
    run(200);
  endtask

  // ===========================================================================
  // Fast retrain from 10G to 5G with a phase count and lag origin in the set
  // ===========================================================================
  localparam int REF_FAR_CODES = 32;
  localparam int REF_TRAIN_MIN = 40;
  localparam int REF_TRAIN_MAX = 56;

  // TIM_REF in sixteenths of a code
  task read_tim_ref(output int value);
    int unsigned data;
    read_reg(REG_TIM_REF, data, 0);
    value = field(data, 0, TIM_REF_BITS);
  endtask

  // A save with TIM_REF polled from the SAVE_GO write to the completion. A
  // read counts as held when the STORE_CMD and STORE_STATUS reads after it
  // still show the save pending or running, and every held read must agree.
  task save_bank_held_ref(int mode, output int saved_ref);
    int unsigned command;
    int unsigned status;
    int          value;
    int          held_reads;
    bit          pending;
    longint      start;
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    start      = env.cycle;
    held_reads = 0;
    saved_ref  = 0;
    pending    = 1'b1;
    while (pending) begin
      read_tim_ref(value);
      read_reg(REG_STORE_CMD, command, 0);
      read_reg(REG_STORE_STATUS, status, 0);
      pending = (command & SAVE_GO) != 0 || (status & STORE_BUSY_SAVE) != 0;
      if (pending) begin
        if (held_reads == 0) saved_ref = value;
        else if (value != saved_ref)
          env.sb.fail(env.cycle, "TIM_REF while the save is pending or running",
                      $sformatf("%0d as first read", saved_ref), $sformatf("%0d", value));
        held_reads++;
      end
      if (env.cycle - start > TRANSFER_LIMIT)
        env.sb.fail(env.cycle, "save", "completed", "still running");
    end
    if (held_reads < 2)
      env.sb.fail(env.cycle, "TIM_REF reads while the save is pending or running", "2 or more",
                  $sformatf("%0d", held_reads));
    $display("FIGURE retrain_ref_far TIM_REF %0d sixteenths in %0d reads while the save was pending or running",
             saved_ref, held_reads);
    expect_store("VALID after the save", 32'h7 & (1 << mode), 1 << mode);
    read_reg(REG_STORE_CYCLES, status, 0);
    expect_field("SAVE_CYCLES", status & 'hFFFF, 8 * transfer_frames() * mode_period(mode) + 2);
  endtask

  // TIM_REF polled through a restore up to its last frame, so the caller
  // still meets the completion. Reads in frame 0 must keep the value ahead
  // of the restore, reads after the header the saved one, and a read that
  // the header boundary falls in is not judged.
  function bit restore_header_done();
    return env.sb.model.store.restoring && env.sb.model.store.restore_frame > 0;
  endfunction

  task restore_held_ref(int saved_ref);
    int unsigned status;
    int          value;
    int          before_ref;
    int          early_reads;
    int          late_reads;
    bit          late_before;
    bit          late_after;
    bit          running;
    early_reads = 0;
    late_reads  = 0;
    before_ref  = 0;
    while (env.sb.model.store.restoring && env.sb.model.store.restore_frame < env.sb.model.store.groups) begin
      late_before = restore_header_done();
      read_tim_ref(value);
      late_after = restore_header_done();
      read_reg(REG_STORE_STATUS, status, 0);
      running = (status & STORE_BUSY_RESTORE) != 0;
      if (running && late_before) begin
        if (value != saved_ref)
          env.sb.fail(env.cycle, "TIM_REF after the header of the restore", $sformatf("%0d", saved_ref),
                      $sformatf("%0d", value));
        late_reads++;
      end else if (running && !late_after) begin
        if (early_reads == 0) before_ref = value;
        else if (value != before_ref)
          env.sb.fail(env.cycle, "TIM_REF in frame 0 of the restore",
                      $sformatf("%0d as first read", before_ref), $sformatf("%0d", value));
        early_reads++;
      end
    end
    $display("FIGURE retrain_ref_far TIM_REF %0d before the header (%0d reads), %0d after it (%0d reads)",
             before_ref, early_reads, saved_ref, late_reads);
    if (late_reads < 2)
      env.sb.fail(env.cycle, "TIM_REF reads after the header of the restore", "2 or more",
                  $sformatf("%0d", late_reads));
  endtask

  // +REF_WALK runs the walk with that data dwell (0, stopped), so the save
  // takes a reference far from zero. The symbol errors ahead of the retrain
  // are then logged and not counted, so that a link the steps have broken
  // still reaches the restore. +REF_TRAIN=1 takes the steps at the start of
  // the equalizer state instead, where the walk follows them at its training
  // dwell.
  task test_retrain_loop();
    int          skew [NUM_PAIRS];
    int          ref_walk;
    bit          ref_train;
    int          walk_bound;
    int          start_pi;
    int          steps;
    int          moved_pi;
    int          frames;
    int unsigned saved_code;
    int unsigned saved_phase;
    int unsigned saved_split;
    int unsigned saved_deskew;
    int unsigned data;
    int          saved_ref;
    int          train_dwell;
    int          ref_now;
    longint      entry_cycle;
    longint      entry_enabled;
    longint      boundary;
    longint      retrain_cycles;
    longint      checked_cycles;
    longint      data_end;
    longint      target_cycles;
    foreach (skew[p]) skew[p] = env.rng_test.range(0, 6);
    foreach (skew[p]) env.channel.skew[p] = skew[p];
    setup_channel(20.0);
    env.follow_lanes = 1'b1;
    env.check_pi_on  = 1'b1;
    frames = transfer_frames();
    ref_walk  = plusarg_int("REF_WALK", 0);
    ref_train = plusarg_int("REF_TRAIN", 0) != 0;

    // 5G link with skew, timing unit enabled and frozen, walk as asked
    write_reg(REG_CTRL, CTRL_MASTER | (MODE_5G << CTRL_MODE_LSB), 4'hF, 0);
    write_reg(REG_TIM_CTRL, tim_ctrl_word(1'b1, 1'b1), 4'hF, 0);
    write_reg(REG_TIM_WALK, (ref_walk == 0) ? 0 : (ref_walk << 16) | TIM_WALK_TRAIN, 4'hF, 0);
    wait_live();
    program_skew(skew);
    read_reg(REG_DESKEW, saved_deskew, 0);
    start_pi = plusarg_int("PI_CODE", env.rng_test.range(-24, 24) & 127);
    write_reg(REG_PI_CODE, start_pi, 4'hF, 0);
    $display("PI code %0d from the silent state", start_pi);
    if (ref_train) begin
      // The steps in the equalizer state, the walk behind them at its training
      // dwell. They stay within the 63 codes that the training walk follows.
      steps = plusarg_int("STEPS", env.rng_test.range(REF_TRAIN_MIN, REF_TRAIN_MAX));
      program_training();
      wait_state(ST_EQUALIZER, STATE_LIMIT * 4);
      env.afe.hold_far = 1'b1;
      for (int i = 0; i < steps; i++) tim_step_once(1);
      tim_report("after the steps");
      wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
      tim_report("equalizer end");
      tim_residual("at the end of the equalizer state", EXPORT_CYCLES * mode_period(env.sb.model.mode_active));
      export_dfe();
      go_data();
      env.meter.clear();
      run(SAVE_DATA_CYCLES);
      report_symbols(1'b0);
    end else begin
      cold_start_to_data(SAVE_DATA_CYCLES);
      report_symbols(1'b1);

      // phase count close to one UI, so the origin is 1 and the fraction small
      // The partner's delay follows every code change from here on, so only
      // the echo and NEXT paths move with the code.
      steps = plusarg_int("STEPS", env.rng_test.range(112, 120));
      env.afe.hold_far = 1'b1;
      env.meter.clear();
      for (int i = 0; i < steps; i++) tim_step_once(1);
      run(TIM_SETTLE_CYCLES);
      tim_report("after the steps");
      report_symbols(1'b0);
      env.meter.clear();
      run(SAVE_DATA_CYCLES);
      report_symbols(ref_walk == 0);
    end

    // timing registers as the save takes them
    read_reg(REG_TIM_CODE, saved_code, 0);
    read_reg(REG_TIM_PHASE, saved_phase, 0);
    read_reg(REG_TIM_SPLIT, saved_split, 0);
    expect_field("TIM_PHASE.P before the save", field(saved_phase, 0, 16), steps);
    if (ref_walk == 0 && field(saved_split, 0, 4) == 0)
      env.sb.fail(env.cycle, "TIM_SPLIT.ORIGIN before the save", "non-zero", "0");
    $display("FIGURE retrain_loop reference %0d codes, phase count %0d before the save",
             field(saved_phase, 16, 16), field(saved_phase, 0, 16));
    if (ref_walk != 0 && field(saved_phase, 16, 16) < REF_FAR_CODES)
      env.sb.fail(env.cycle, "TIM_PHASE.P_REF before the save", $sformatf(">= %0d", REF_FAR_CODES),
                  $sformatf("%0d", field(saved_phase, 16, 16)));
    if (ref_walk == 0) save_bank(MODE_5G);
    else save_bank_held_ref(MODE_5G, saved_ref);

    // 10G on the same coefficients, the code back at the training phase
    // Every PI_CODE move stays below half a UI, because the testbench AFE
    // takes a larger move the short way round the code circle.
    env.partner_data_time = -1;
    write_reg(REG_CMD, CMD_GO | ST_SILENT, 4'hF, 0);
    wait_state(ST_SILENT, 64);
    write_reg(REG_PI_CODE, (start_pi + steps / 2) & 127, 4'hF, 0);
    run(16);
    write_reg(REG_PI_CODE, start_pi, 4'hF, 0);
    write_reg(REG_CTRL, CTRL_MASTER | (MODE_10G << CTRL_MODE_LSB), 4'hF, 0);
    run(4 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE in silent", (data >> 4) & 3, MODE_10G);
    write_reg(REG_CMD, CMD_GO | ST_DFE_EXPORT, 4'hF, 0);
    wait_state(ST_DFE_EXPORT, 64);
    run(EXPORT_CYCLES);
    go_data();
    env.meter.clear();
    run(SAVE_DATA_CYCLES);
    tim_report("10G data mode");
    report_symbols(ref_walk == 0);

    // code almost half a UI below the saved one, DESKEW and LANE_MAP wrong, frozen
    moved_pi = (saved_code - 64 + env.rng_test.range(1, 127 - steps)) & 127;
    $display("PI code %0d before the retrain", moved_pi);
    write_reg(REG_CTRL, CTRL_MASTER | CTRL_FREEZE, 4'hF, 0);
    write_reg(REG_PI_CODE, moved_pi, 4'hF, 0);
    write_reg(REG_DESKEW, 0, 4'hF, 0);
    write_reg(REG_LANE_MAP, 32'h1B, 4'hF, 0);

    // state 6, restore and refinement
    env.check_cadence_on = 1'b1;
    command_retrain(MODE_5G, RETRAIN_DWELL);
    wait_state(ST_RETRAIN, 64);
    entry_cycle   = env.cycle;
    entry_enabled = env.enabled - 1;
    write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    if (ref_walk != 0) restore_held_ref(saved_ref);
    data_after_restore(RETRAIN_DWELL, boundary);
    env.meter.clear();
    retrain_cycles = env.cycle - entry_cycle;
    target_cycles  = longint'(8 * (frames + RETRAIN_DWELL) * mode_period(MODE_5G));
    $display("FIGURE retrain_loop %0d clock cycles target %0d (restore %0d frames, dwell %0d frames)",
             retrain_cycles, target_cycles, frames, RETRAIN_DWELL);
    if (boundary - entry_enabled != 8 * (frames + RETRAIN_DWELL))
      env.sb.fail(env.cycle, "enabled cycles from state 6 to data", $sformatf("%0d", 8 * (frames + RETRAIN_DWELL)),
                  $sformatf("%0d", boundary - entry_enabled));

    // saved timing state, deskew and lane map back
    tim_report("after the restore");
    read_reg(REG_TIM_CODE, data, 0);
    expect_field("TIM_CODE after the restore", data, saved_code);
    read_reg(REG_TIM_PHASE, data, 0);
    if (ref_walk == 0) begin
      expect_field("TIM_PHASE after the restore", data, saved_phase);
      read_reg(REG_TIM_SPLIT, data, 0);
      expect_field("TIM_SPLIT after the restore", data, saved_split);
    end else begin
      // The walk goes on from the saved reference through the dwell at the
      // training dwell, because state 6 acts as the DFE-export state.
      expect_field("TIM_PHASE.P after the restore", field(data, 0, 16), steps);
      read_reg(REG_TIM_WALK, data, 0);
      train_dwell = data & 'hFFFF;
      walk_bound  = saved_ref;
      if (train_dwell != 0) walk_bound += RETRAIN_DWELL / train_dwell + 2;
      if (walk_bound > TIM_SUB_PER_CODE * steps) walk_bound = TIM_SUB_PER_CODE * steps;
      read_tim_ref(ref_now);
      $display("FIGURE retrain_ref_far TIM_REF %0d sixteenths after the dwell, saved %0d, bound %0d",
               ref_now, saved_ref, walk_bound);
      if (ref_now < saved_ref || ref_now > walk_bound)
        env.sb.fail(env.cycle, "TIM_REF after the dwell of state 6",
                    $sformatf("%0d to %0d", saved_ref, walk_bound), $sformatf("%0d", ref_now));
    end
    read_reg(REG_PI_CODE, data, 0);
    expect_field("PI_CODE after the restore", data, saved_code & 'h7F);
    read_reg(REG_DESKEW, data, 0);
    expect_field("DESKEW after the restore", data, saved_deskew);
    read_reg(REG_LANE_MAP, data, 0);
    expect_field("LANE_MAP after the restore", data, 32'hE4);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE after the retrain", (data >> 4) & 3, MODE_5G);

    // zero symbol errors once data mode resumes
    data_end = env.cycle + 2 * SAVE_DATA_CYCLES;
    while (env.meter.total_symbols() == 0 && env.cycle < data_end) tick();
    checked_cycles = env.cycle - entry_cycle;
    $display("FIGURE retrain_loop first checked data symbol %0d clock cycles after the entry", checked_cycles);
    while (env.cycle < data_end) tick();
    tim_report("end");
    report_symbols(1'b1);
  endtask
