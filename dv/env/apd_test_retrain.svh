// =============================================================================
// apd_test_retrain.svh : timing recovery through the fast retrain state
// =============================================================================

  localparam int RETRAIN_LOOP_KI       = 4;
  localparam int RETRAIN_LOOP_DWELL    = 40;
  localparam int RETRAIN_WALK_TRAIN    = 4;
  localparam int RETRAIN_WALK_DATA     = 7;
  localparam int RETRAIN_WALK_DWELL    = 60;
  localparam int RETRAIN_WALK_FRAMES   = 40;
  localparam int RETRAIN_SAVE_WAIT     = 400;
  localparam int RETRAIN_SLAVE_GAP     = 100;
  localparam int RETRAIN_SLAVE_DATA    = 4000;
  localparam int RETRAIN_CODE_READ_LEAD = 24;
  localparam int RETRAIN_SOFT_CYCLES   = 4;
  // Integrator that cancels a partner offset of one ppm, LSB 2^-16 code per
  // frame. A partner ahead in frequency steps the code down, so the sign is negative.
  localparam real TIM_INTEG_PER_PPM    = -1.0e-6 * 16.0 * 128.0 * 65536.0;
  localparam real TIM_INTEG_TOLERANCE  = 0.1;

  // ===========================================================================
  // Common steps
  // ===========================================================================
  // SAVE_GO, at least the given clock cycles, then the completed bank
  task save_after(int mode, int cycles);
    write_reg(REG_STORE_CMD, SAVE_GO, 4'h8, 0);
    run(cycles);
    wait_store_idle("save");
    expect_store("VALID after the save", 32'h7 & (1 << mode), 1 << mode);
  endtask

  // state 6 entered and its restore completed, with RESTORE_BUSY read clear;
  // returns the enabled cycle of the completing boundary
  task retrain_restored(output longint completion);
    int unsigned status;
    wait_state(ST_RETRAIN, 64);
    wait_store_idle("restore");
    completion = env.sb.model.cycle - 1;
    read_reg(REG_STORE_STATUS, status, 0);
    expect_field("RESTORE_BUSY after the restore", (status & STORE_BUSY_RESTORE) != 0, 0);
    if (env.model_state != ST_RETRAIN)
      env.sb.fail(env.cycle, "state after the restore", "6", $sformatf("%0d", env.model_state));
  endtask

  task setup_clean_far_channel();
    env.channel.clean_far = 1'b1;
    setup_channel(30.0);
  endtask

  function int integ_expected();
    return int'(env.afe.partner_ppm * TIM_INTEG_PER_PPM);
  endfunction

  // TIM_INTEG within a tenth of the integrator that cancels the partner's offset
  task expect_integ_locked(string label);
    int unsigned data;
    int          integ;
    int          expected;
    int          limit;
    read_reg(REG_TIM_INTEG, data, 0);
    integ    = field(data, 0, 24);
    expected = integ_expected();
    limit    = int'(TIM_INTEG_TOLERANCE * real'((expected < 0) ? -expected : expected)) + 64;
    $display("FIGURE retrain_slave TIM_INTEG %0d %s, %0d for %0.1f ppm", integ, label, expected,
             env.afe.partner_ppm);
    if (integ < expected - limit || integ > expected + limit)
      env.sb.fail(env.cycle, {"TIM_INTEG ", label}, $sformatf("%0d to %0d", expected - limit, expected + limit),
                  $sformatf("%0d", integ));
  endtask

  // sampling phase against the partner's symbols, in codes
  function real partner_phase_codes();
    real drift;
    drift = env.afe.partner_ppm * 1.0e-6 * real'(env.word_time - env.afe.ppm_origin);
    return real'(env.afe.phase_codes) + real'(apd_afe::PI_CODES) * (env.afe.far_offset + drift);
  endfunction

  // CTRL.SOFT_RST for RETRAIN_SOFT_CYCLES clock cycles, then the flush. The
  // partner goes back to its PRBS as the reset is set, as for a retrain, and
  // stays on it through the silent state until the test releases it.
  task retrain_soft_reset();
    int unsigned ctrl;
    apd_apb_txn  set_txn;
    apd_apb_txn  release_txn;
    read_reg(REG_CTRL, ctrl, 0);
    ctrl &= ~CTRL_SOFT_RST;
    set_txn     = new(1'b1, REG_CTRL, ctrl | CTRL_SOFT_RST, 4'hF, 3'b000, 0);
    release_txn = new(1'b1, REG_CTRL, ctrl, 4'hF, 3'b000, 0);
    env.partner_training = 1'b1;
    apb_access(set_txn);
    env.partner.mode      = TX_PAM2;
    env.partner_data_time = -1;

    // the release access adds its setup and access cycles to the wait
    run(RETRAIN_SOFT_CYCLES - 3);
    apb_access(release_txn);
    if (release_txn.end_cycle - set_txn.end_cycle != RETRAIN_SOFT_CYCLES)
      env.sb.fail(env.cycle, "clock cycles with CTRL.SOFT_RST set", $sformatf("%0d", RETRAIN_SOFT_CYCLES),
                  $sformatf("%0d", release_txn.end_cycle - set_txn.end_cycle));
    wait_live();
  endtask

  // TIM_CTRL.INVERT for the given frames, so the loop runs away from the
  // partner and its integrator winds up, then cleared again
  task retrain_lose_lock(int frames, real phase_locked);
    int unsigned ctrl;
    int unsigned integ;
    read_reg(REG_TIM_CTRL, ctrl, 0);
    write_reg(REG_TIM_CTRL, ctrl | TIM_INVERT, 4'hF, 0);
    run(FRAME_CYCLES * frames);
    read_reg(REG_TIM_INTEG, integ, 0);
    write_reg(REG_TIM_CTRL, ctrl & ~TIM_INVERT, 4'hF, 0);
    $display("FIGURE retrain_slave_lost_lock after %0d inverted frames: phase %0.1f codes from the partner's locked phase, TIM_INTEG %0d, %0d for %0.1f ppm",
             frames, partner_phase_codes() - phase_locked, field(integ, 0, 24), integ_expected(),
             env.afe.partner_ppm);
  endtask

  // ===========================================================================
  // Slave loop runs in state 6 once the restore has completed
  // ===========================================================================
  task test_retrain_tim_loop();
    int unsigned integ_restored;
    int unsigned code_restored;
    int unsigned integ;
    int unsigned code;
    int          integ_moves;
    int          code_moves;
    int          reads;
    longint      completion;
    env.afe.partner_ppm = plusarg_real("PPM", 0.0);
    env.check_pi_on     = 1'b1;
    env.follow_lanes    = 1'b1;
    setup_channel(30.0);
    write_reg(REG_CTRL, 0, 4'hF, 0);
    write_reg(REG_TIM_CTRL, TIM_ENABLE | TIM_PAIRS_ALL | (RETRAIN_LOOP_KI << TIM_KI_LSB), 4'hF, 0);
    wait_live();

    // data state by command, then a save of the 10G bank
    write_reg(REG_CMD, CMD_GO | ST_DATA, 4'hF, 0);
    wait_state(ST_DATA, 64);
    run(100);
    tim_report("before the save");
    save_after(MODE_10G, RETRAIN_SAVE_WAIT);

    // state 6, the registers read from RESTORE_BUSY clear to the end of the dwell
    command_retrain(MODE_10G, RETRAIN_LOOP_DWELL);
    retrain_restored(completion);
    read_reg(REG_TIM_INTEG, integ_restored, 0);
    read_reg(REG_TIM_CODE, code_restored, 0);
    tim_report("after the restore");
    integ_moves = 0;
    code_moves  = 0;
    reads       = 0;
    while (1) begin
      read_reg(REG_TIM_INTEG, integ, 0);
      read_reg(REG_TIM_CODE, code, 0);
      if (env.model_state != ST_RETRAIN) break;
      if (integ != integ_restored) integ_moves++;
      if (code != code_restored) code_moves++;
      integ_restored = integ;
      code_restored  = code;
      reads++;
    end
    tim_report("after state 6");
    $display("FIGURE retrain_tim_loop in state 6 after the restore: %0d TIM_INTEG and %0d TIM_CODE changes in %0d reads",
             integ_moves, code_moves, reads);
    if (integ_moves == 0)
      env.sb.fail(env.cycle, "TIM_INTEG changes in state 6 after the restore", "1 or more", "0");
    if (code_moves == 0)
      env.sb.fail(env.cycle, "TIM_CODE changes in state 6 after the restore", "1 or more", "0");
    run(400);
  endtask

  // ===========================================================================
  // Master walk in state 6 at the training dwell
  // ===========================================================================
  task test_retrain_tim_walk();
    int     ref_start;
    int     ref_end;
    int     moves;
    int     expected;
    longint start;
    longint completion;
    env.check_pi_on  = 1'b1;
    env.follow_lanes = 1'b1;
    setup_channel(30.0);
    write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    write_reg(REG_TIM_WALK, (RETRAIN_WALK_DATA << 16) | RETRAIN_WALK_TRAIN, 4'hF, 0);
    wait_live();

    // equalizer state by command, then a save of the 10G bank
    write_reg(REG_CMD, CMD_GO | ST_EQUALIZER, 4'hF, 0);
    wait_state(ST_EQUALIZER, 64);
    run(100);
    save_after(MODE_10G, RETRAIN_SAVE_WAIT);

    // one step after the restore, then the walk counted over a whole number of frames
    command_retrain(MODE_10G, RETRAIN_WALK_DWELL);
    retrain_restored(completion);
    tim_step_once(1);
    read_tim_ref(ref_start);
    start = env.enabled;
    while (env.enabled < start + FRAME_CYCLES * RETRAIN_WALK_FRAMES) tick();
    read_tim_ref(ref_end);
    tim_report("walk in state 6");
    if (env.model_state != ST_RETRAIN)
      env.sb.fail(env.cycle, "state at the end of the walk count", "6", $sformatf("%0d", env.model_state));
    moves    = ref_end - ref_start;
    expected = RETRAIN_WALK_FRAMES / RETRAIN_WALK_TRAIN;
    $display("FIGURE retrain_tim_walk TIM_REF moves %0d sixteenths in %0d frames of state 6, TRAIN dwell %0d, DATA dwell %0d",
             moves, RETRAIN_WALK_FRAMES, RETRAIN_WALK_TRAIN, RETRAIN_WALK_DATA);
    if (moves < expected - 1 || moves > expected + 1)
      env.sb.fail(env.cycle, $sformatf("TIM_REF moves in %0d frames of state 6", RETRAIN_WALK_FRAMES),
                  $sformatf("%0d to %0d", expected - 1, expected + 1), $sformatf("%0d", moves));
    wait_state(ST_DATA, FRAME_CYCLES * RETRAIN_WALK_DWELL * 4);
    run(200);
  endtask

  // ===========================================================================
  // Slave through a fast retrain with the partner off in frequency
  // ===========================================================================
  // +GAP_FRAMES gives the frames of data between the save and the retrain,
  // +DWELL the dwell of state 6 (the reset RETRAIN_CTRL.DWELL without it).
  // +SOFT_RESET=1 puts a soft reset and its flush in front of the command for
  // state 6, so the restore meets a cleared integrator, and +CMD_GAP_FRAMES
  // the frames in the silent state between the flush and the command.
  // +LOSE_LOCK_FRAMES runs the loop inverted for that many frames before the
  // command, so the restore meets a wound-up integrator.
  task test_retrain_slave();
    int          gap;
    int          dwell;
    bit          soft_reset;
    int          cmd_gap;
    int          lose_lock;
    string       figure;
    int unsigned data;
    int unsigned code_restored;
    int unsigned code_late;
    longint      completion;
    longint      boundary;
    real         phase_locked;
    env.afe.partner_ppm = plusarg_real("PPM", 100.0);
    env.check_pi_on     = 1'b1;
    env.follow_lanes    = 1'b1;
    gap        = plusarg_int("GAP_FRAMES", RETRAIN_SLAVE_GAP);
    soft_reset = plusarg_int("SOFT_RESET", 0) != 0;
    cmd_gap    = plusarg_int("CMD_GAP_FRAMES", 0);
    lose_lock  = plusarg_int("LOSE_LOCK_FRAMES", 0);
    figure     = soft_reset ? "retrain_slave_soft" : "retrain_slave_lost_lock";
    setup_clean_far_channel();
    tim_setup(1'b0, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA, TIM_KP_RESET, TIM_KI_RESET);
    tim_train(30.0);
    tim_report("data mode");
    run(DATA_CYCLES / 2);
    report_symbols(1'b1);
    expect_integ_locked("before the save");

    // save, then data for the gap
    save_bank(MODE_10G);
    run(FRAME_CYCLES * gap);
    tim_report("before the retrain");

    // state 6 at the dwell asked for, the partner on its PRBS
    read_reg(REG_RETRAIN_CTRL, data, 0);
    dwell = plusarg_int("DWELL", int'(data >> RETRAIN_DWELL_LSB));
    write_reg(REG_RETRAIN_CTRL, (dwell << RETRAIN_DWELL_LSB) | MODE_10G, 4'hF, 0);
    phase_locked = partner_phase_codes();
    if (soft_reset) begin
      retrain_soft_reset();
      while (env.enabled <= FRAME_CYCLES * cmd_gap) tick();
    end
    if (lose_lock > 0) retrain_lose_lock(lose_lock, phase_locked);
    write_reg(REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 0);
    retrain_restored(completion);
    read_reg(REG_TIM_CODE, code_restored, 0);
    tim_report("after the restore");

    // the restore starts at the first frame boundary after the command
    if (soft_reset) begin
      env.partner_training = 1'b0;
      if (completion - FRAME_CYCLES * (cmd_gap + transfer_frames()) != FRAME_CYCLES - 1)
        env.sb.fail(env.cycle, "state 6 after the flush taken at enabled cycle",
                    $sformatf("%0d", FRAME_CYCLES * (cmd_gap + transfer_frames() + 1) - 1),
                    $sformatf("%0d", completion));
    end
    if (soft_reset || lose_lock > 0) begin
      expect_integ_locked("after the restore");
      $display("FIGURE %s after the restore: phase %0.1f codes from the partner's locked phase",
               figure, partner_phase_codes() - phase_locked);
    end

    // the partner's first THP symbol meets the first data-state cycle
    boundary = completion + FRAME_CYCLES * dwell;
    env.partner_data_time = env.time_at_e0 + 2 * (boundary - SLICER_LAG) - FAR_PRE;
    while (env.enabled < boundary - RETRAIN_CODE_READ_LEAD) tick();
    read_reg(REG_TIM_CODE, code_late, 0);
    tim_report("end of state 6");
    if (soft_reset || lose_lock > 0)
      $display("FIGURE %s end of state 6: phase %0.1f codes from the partner's locked phase",
               figure, partner_phase_codes() - phase_locked);
    if (env.model_state != ST_RETRAIN)
      env.sb.fail(env.cycle, "state before the end of the dwell", "6", $sformatf("%0d", env.model_state));
    if (code_late == code_restored)
      env.sb.fail(env.cycle, $sformatf("TIM_CODE in state 6 at %0.1f ppm", env.afe.partner_ppm),
                  "moved after the restore", $sformatf("0x%0h throughout", code_late));
    wait_state(ST_DATA, (FRAME_CYCLES * dwell + 64) * 4);
    if (env.enabled != boundary + 1)
      env.sb.fail(env.cycle, "dwell of state 6 ended at enabled cycle", $sformatf("%0d", boundary),
                  $sformatf("%0d", env.enabled - 1));

    // data after the retrain
    env.meter.clear();
    run(RETRAIN_SLAVE_DATA);
    tim_report("end");
    if (soft_reset || lose_lock > 0)
      $display("FIGURE %s end: phase %0.1f codes from the partner's locked phase, %0d symbol errors in %0d",
               figure, partner_phase_codes() - phase_locked, env.meter.total_errors(), env.meter.total_symbols());
    report_symbols(1'b1);
    expect_integ_locked("after the retrain");
  endtask

  // ===========================================================================
  // Fast retrain from 10G to 5G on a slave with the partner off in frequency
  // ===========================================================================
  // The 5G bank is prepared as for the master's retrain. The PI code is not
  // moved before the retrain, because the slave's restore keeps its code.
  task test_retrain_slave_5g();
    int          skew [NUM_PAIRS];
    int          frames;
    int unsigned saved_deskew;
    int unsigned pi_before;
    int unsigned data;
    longint      entry_cycle;
    longint      entry_enabled;
    longint      boundary;
    longint      data_end;
    env.afe.partner_ppm = plusarg_real("PPM", 100.0);
    foreach (skew[p]) skew[p] = env.rng_test.range(0, 6);
    foreach (skew[p]) env.channel.skew[p] = skew[p];
    setup_channel(20.0);
    env.follow_lanes = 1'b1;
    env.check_pi_on  = 1'b1;
    frames = transfer_frames();

    // 5G slave link with skew, saved into bank 1
    write_reg(REG_CTRL, MODE_5G << CTRL_MODE_LSB, 4'hF, 0);
    write_reg(REG_TIM_CTRL, tim_ctrl_word(1'b1, 1'b0, TIM_KP_RESET, TIM_KI_RESET), 4'hF, 0);
    wait_live();
    program_skew(skew);
    read_reg(REG_DESKEW, saved_deskew, 0);
    program_training();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
    run(EXPORT_CYCLES * mode_period(MODE_5G));
    export_dfe();
    env.update_far_slip();
    go_data();
    env.meter.clear();
    run(2 * SAVE_DATA_CYCLES);
    tim_report("5G data mode");
    report_symbols(1'b1);
    expect_integ_locked("at 5G before the save");
    save_bank(MODE_5G);

    // the same coefficients carry a 10G link, entered through silent
    env.partner_data_time = -1;
    write_reg(REG_CMD, CMD_GO | ST_SILENT, 4'hF, 0);
    wait_state(ST_SILENT, 64);
    write_reg(REG_CTRL, MODE_10G << CTRL_MODE_LSB, 4'hF, 0);
    run(4 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE in silent", (data >> 4) & 3, MODE_10G);
    write_reg(REG_CMD, CMD_GO | ST_DFE_EXPORT, 4'hF, 0);
    wait_state(ST_DFE_EXPORT, 64);
    run(EXPORT_CYCLES);
    env.update_far_slip();
    go_data();
    env.meter.clear();
    run(SAVE_DATA_CYCLES);
    tim_report("10G data mode");
    report_symbols(1'b1);

    // DESKEW and LANE_MAP wrong, adaptation frozen
    write_reg(REG_CTRL, CTRL_FREEZE, 4'hF, 0);
    write_reg(REG_DESKEW, 0, 4'hF, 0);
    write_reg(REG_LANE_MAP, 32'h1B, 4'hF, 0);
    read_reg(REG_PI_CODE, pi_before, 0);

    // state 6: cadence change and restore at one boundary, refinement, data
    env.check_cadence_on = 1'b1;
    command_retrain(MODE_5G, RETRAIN_DWELL);
    wait_state(ST_RETRAIN, 64);
    entry_cycle   = env.cycle;
    entry_enabled = env.enabled - 1;
    write_reg(REG_CTRL, 0, 4'hF, 0);
    data_after_restore(RETRAIN_DWELL, boundary);
    env.meter.clear();
    $display("FIGURE retrain_slave_10g_5g %0d clock cycles from state 6 to data", env.cycle - entry_cycle);
    if (boundary - entry_enabled != 8 * (frames + RETRAIN_DWELL))
      env.sb.fail(env.cycle, "enabled cycles from state 6 to data", $sformatf("%0d", 8 * (frames + RETRAIN_DWELL)),
                  $sformatf("%0d", boundary - entry_enabled));

    // the saved set is back, and the slave kept its PI_CODE register
    tim_report("after the retrain");
    read_reg(REG_PI_CODE, data, 0);
    expect_field("PI_CODE after the slave's restore", data, pi_before);
    read_reg(REG_DESKEW, data, 0);
    expect_field("DESKEW after the restore", data, saved_deskew);
    read_reg(REG_LANE_MAP, data, 0);
    expect_field("LANE_MAP after the restore", data, 32'hE4);
    read_reg(REG_STATE, data, 0);
    expect_field("STATE.MODE_ACTIVE after the retrain", (data >> 4) & 3, MODE_5G);

    // zero symbol errors once data mode resumes
    data_end = env.cycle + 2 * SAVE_DATA_CYCLES;
    while (env.cycle < data_end) tick();
    tim_report("end");
    report_symbols(1'b1);
    expect_integ_locked("at 5G after the retrain");
  endtask

  // ===========================================================================
  // Slave trained from cold, saved in data and retrained after a gap
  // ===========================================================================
  localparam int RETRAIN_OFFSET_INTEG = 13422;
  localparam int RETRAIN_INTEG_SPAN   = 1500;

  task test_retrain_slave_train();
    int unsigned data;
    int          integ;
    longint      boundary;
    real         ppm;
    ppm = plusarg_real("PPM", 100.0);
    env.afe.partner_ppm = ppm;
    tim_setup(1'b0, 1'b1, 1'b0, TIM_WALK_TRAIN, TIM_WALK_DATA, TIM_KP_RESET, TIM_KI_RESET);
    tim_train(plusarg_real("LENGTH", 30.0));
    run(DATA_CYCLES);
    report_symbols(1'b1);

    // save, then data for the gap with the partner drifting on
    save_bank(mode_plusarg());
    run(plusarg_int("GAP_FRAMES", RETRAIN_SLAVE_GAP) * FRAME_CYCLES * (1 << mode_plusarg()));
    tim_report("before the retrain");

    command_retrain(mode_plusarg(), plusarg_int("DWELL", 48));
    wait_state(ST_RETRAIN, 64);
    data_after_restore(plusarg_int("DWELL", 48), boundary);
    env.meter.clear();
    run(DATA_CYCLES * 3);
    tim_report("end");
    report_symbols(1'b1);

    // integrator on the partner's offset, whose sign follows the ppm
    read_reg(REG_TIM_INTEG, data, 0);
    integ = int'(data[23:0] << 8) >>> 8;
    if (ppm < 0.0) integ = -integ;
    $display("FIGURE retrain_slave_train %0.0f ppm: TIM_INTEG %0d after the retrain", ppm, int'(data[23:0] << 8) >>> 8);
    if (integ > -RETRAIN_OFFSET_INTEG + RETRAIN_INTEG_SPAN || integ < -RETRAIN_OFFSET_INTEG - RETRAIN_INTEG_SPAN)
      env.sb.fail(env.cycle, "TIM_INTEG after the retrain", $sformatf("%0d +- %0d", -RETRAIN_OFFSET_INTEG, RETRAIN_INTEG_SPAN),
                  $sformatf("%0d", integ));
  endtask
