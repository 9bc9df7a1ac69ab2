// =============================================================================
// apd_test_agc.svh : AGC windows on a clean far end
// =============================================================================

  // ===========================================================================
  // Slave cold start by commands at a given partner phase
  // ===========================================================================
  localparam int  AGC_SILENT_CYCLES    = 10000;
  localparam int  AGC_XTALK_CYCLES     = 1000;
  localparam int  AGC_EQUALIZER_CYCLES = 10000;
  localparam int  AGC_EXPORT_CYCLES    = 1000;
  localparam int  AGC_DATA_CYCLES      = 3000;
  localparam int  AGC_OFFSET_SHIFT     = 12;
  localparam int  AGC_COMMAND_LIMIT    = 64;
  localparam int  AGC_DWELL_RESET      = 256;
  localparam int  AGC_SHIFT_RESET      = 8;
  // magnitude the AGC aims at, unity gain, residual LSBs per ADC code
  localparam real AGC_MAGNITUDE        = 2048.0;
  localparam real AGC_GAIN_ONE         = 4096.0;
  localparam real AGC_RESIDUAL_SCALE   = 64.0;
  // Gain band about the far-end level's gain that the AGC may end in. The
  // update floor((A - 32768) / 256) cannot lower G within 16 LSB above the
  // level, and the +-1 code noise spreads G by about 1.25 LSB rms (the AGC
  // recursion run alone). The locked loop's phase wobble at 100 ppm moves
  // the sampled level by a few LSB more (2,047 to 2,067 seen), so the band
  // is 20 LSB below the level and 35 above, about 1 % either way. A gain
  // fixed while the loop pulls in ends about 9 % high.
  localparam int  AGC_GAIN_BELOW       = 20;
  localparam int  AGC_GAIN_ABOVE       = 35;

  // G that brings the clean channel's PAM2 level to 16 magnitudes of 2048
  function int agc_level_gain();
    real level;
    level = apd_channel::CLEAN_PEAK * real'(PAM2_UNITS);
    return int'(AGC_MAGNITUDE * AGC_GAIN_ONE / (AGC_RESIDUAL_SCALE * level));
  endfunction

  task agc_read_gains(string label, output int gain [NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int unsigned data;
      read_reg(REG_GAIN + 4 * p, data, 0);
      gain[p] = int'(data);
    end
    $display("AGC %s cycle %0d frame %0d: GAIN %0d %0d %0d %0d", label, env.cycle,
             env.sb.model.frames_in_state, gain[0], gain[1], gain[2], gain[3]);
  endtask

  // command written, back when a frame boundary has taken it
  task agc_command(int state);
    longint start;
    write_reg(REG_CMD, CMD_GO | state, 4'hF, 0);
    start = env.cycle;
    while (env.sb.model.cmd_go) begin
      tick();
      if (env.cycle - start > AGC_COMMAND_LIMIT)
        env.sb.fail(env.cycle, $sformatf("command for state %0d", state), "taken", "pending");
    end
  endtask

  task agc_run_state(int cycles);
    longint stop_cycle;
    stop_cycle = env.cycle + cycles;
    while (env.cycle < stop_cycle) tick();
  endtask

  task test_agc_slave();
    int     gain  [NUM_PAIRS];
    int     level;
    int     window_end;
    longint entry;
    env.afe.partner_ppm  = plusarg_real("PPM", 100.0);
    env.channel.clean_far = 1'b1;
    env.afe.far_offset   = 0.25;
    setup_channel(plusarg_real("LENGTH", 30.0));
    $display("AGC partner phase %0.4f UI at %0.1f ppm", env.afe.far_offset, env.afe.partner_ppm);

    // slave with the loop at its reset gains, offset shift 12
    wait_live();
    write_reg(REG_TIM_CTRL, TIM_CTRL_RESET_VALUE | TIM_ENABLE, 4'hF, 0);
    write_reg(REG_OFFSET_CTRL, AGC_OFFSET_SHIFT, 4'hF, 0);
    if (plusarg_int("AGC_RESTART", -1) >= 0)
      write_reg(REG_AGC_CTRL, agc_ctrl_word(AGC_DWELL_RESET, AGC_SHIFT_RESET), 4'hF, 0);
    if (env.sb.model.master || !env.sb.model.tim_enable_held())
      env.sb.fail(env.cycle, "role and loop", "slave with TIM_CTRL.ENABLE", "other");

    agc_command(ST_ECHO);
    agc_run_state(AGC_SILENT_CYCLES);
    agc_command(ST_XTALK);
    agc_run_state(AGC_XTALK_CYCLES);

    // The partner starts with the equalizer state, and with it the drift.
    // The phase at the entry is the far-end offset only while the slave's
    // PI code has not moved.
    agc_command(ST_EQUALIZER);
    entry = env.cycle;
    if (env.model_state != ST_EQUALIZER)
      env.sb.fail(env.cycle, "training state after the command", $sformatf("%0d", ST_EQUALIZER),
                  $sformatf("%0d", env.model_state));
    if (env.afe.phase_codes != 0)
      env.sb.fail(env.cycle, "PI phase count at the equalizer entry", "0",
                  $sformatf("%0d", env.afe.phase_codes));
    while (env.sb.model.frames_in_state < env.sb.model.agc_dwell && env.model_state == ST_EQUALIZER) tick();
    agc_read_gains("first window", gain);
    tim_report("first window");
    agc_run_state(AGC_EQUALIZER_CYCLES - (env.cycle - entry));
    if (env.afe.ppm_origin < 0 || env.afe.ppm_origin > env.word_time)
      env.sb.fail(env.cycle, "partner start in the equalizer state", "drift running", "no start");

    // Both windows must have closed, else the gain check below cannot run.
    window_end = env.sb.model.agc_dwell;
    if (env.sb.model.agc_restart != 0 && env.sb.model.agc_restart + env.sb.model.agc_dwell > window_end)
      window_end = env.sb.model.agc_restart + env.sb.model.agc_dwell;
    if (env.sb.model.frames_in_state < window_end)
      env.sb.fail(env.cycle, "frames of the equalizer state", $sformatf("%0d or more", window_end),
                  $sformatf("%0d", env.sb.model.frames_in_state));
    agc_read_gains("equalizer end", gain);
    tim_report("equalizer end");

    // gain against the far-end level
    level = agc_level_gain();
    for (int p = 0; p < NUM_PAIRS; p++)
      if (gain[p] < level - AGC_GAIN_BELOW || gain[p] > level + AGC_GAIN_ABOVE)
        env.sb.fail(env.cycle, $sformatf("GAIN%0d after the AGC windows", p),
                    $sformatf("%0d to %0d", level - AGC_GAIN_BELOW, level + AGC_GAIN_ABOVE),
                    $sformatf("%0d", gain[p]));

    agc_command(ST_DFE_EXPORT);
    agc_run_state(AGC_EXPORT_CYCLES);
    export_dfe();

    // The schedule, not a command, starts the data state, so that the
    // partner's first precoded symbol meets the first data-state decision.
    env.update_far_slip();
    go_data();
    env.meter.clear();
    tim_report("data mode");
    run(plusarg_int("DATA_CYCLES", AGC_DATA_CYCLES));
    tim_report("end");
    agc_read_gains("end", gain);
    $display("FIGURE agc_slave phase %0.4f: code moves %0d, far-end slip %0d, %0d symbols, %0d errors",
             env.afe.far_offset, env.afe.code_moves, env.far_slip, env.meter.total_symbols(),
             env.meter.total_errors());
    report_symbols(1'b1);
  endtask

  // ===========================================================================
  // Master cold start by commands at a given partner phase
  // ===========================================================================
  localparam int  AGC_MASTER_KP          = 6;
  localparam int  AGC_MASTER_EQUALIZER   = 20000;
  localparam int  AGC_MASTER_DATA_SKIP   = 2000;
  localparam int  AGC_MASTER_DATA_COUNT  = 3000;
  // STEP0 for the first 8,000 cycles of state 1, then the slower shift
  localparam int  AGC_MASTER_ECHO_FAST   = 8000;
  localparam int unsigned AGC_STEP_FAST  = 32'h0000_0C02;
  localparam int unsigned AGC_STEP_SLOW  = 32'h0000_0C04;
  // Codes the master may lie from the partner's centre at the end of the
  // equalizer state, inside the data-mode detector's linear range of +-5.
  localparam int  AGC_MASTER_PHASE_BOUND = 4;

  // sampling phase less the partner's symbol centre, codes in [-64, 64)
  function int agc_phase_error();
    int codes;
    codes = env.afe.phase_codes + int'($floor(env.afe.far_offset * real'(apd_afe::PI_CODES) + 0.5));
    codes = ((codes % apd_afe::PI_CODES) + apd_afe::PI_CODES) % apd_afe::PI_CODES;
    return (codes >= apd_afe::PI_CODES / 2) ? codes - apd_afe::PI_CODES : codes;
  endfunction

  // ticks into the second cycle of the state's last frame, so that a command
  // written next is taken at the boundary that ends the state
  task agc_hold_frames(int frames);
    while (env.sb.model.frames_in_state < frames - 1 || env.sb.model.frame_phase() != 1) tick();
  endtask

  // clock cycles from the entry of a state to the entry of the next
  task agc_check_length(int state, int next, longint cycles);
    longint seen;
    seen = env.state_entry[next] - env.state_entry[state];
    if (env.state_entry[state] < 0 || seen != cycles)
      env.sb.fail(env.cycle, $sformatf("clock cycles in state %0d", state), $sformatf("%0d", cycles),
                  $sformatf("%0d", seen));
  endtask

  task agc_master_report(string label, int last_move_frame);
    string window;
    window = env.sb.model.agc_active() ? "active" : "idle";
    $display("AGC %s frame %0d: phase %0d codes from the partner's centre, %0d code moves, last at frame %0d, AGC %s",
             label, env.sb.model.frames_in_state, agc_phase_error(), env.afe.code_moves, last_move_frame, window);
  endtask

  task test_agc_master();
    int          gain  [NUM_PAIRS];
    int          level;
    int          last_move_frame;
    int          equalizer_phase;
    longint      equalizer_end;
    longint      moves;
    longint      start;
    bit          window_seen;
    int unsigned tim_word;
    env.afe.partner_ppm   = plusarg_real("PPM", 0.0);
    env.channel.clean_far = 1'b1;
    env.afe.far_offset    = 0.25;
    setup_channel(plusarg_real("LENGTH", 30.0));
    $display("AGC partner phase %0.4f UI at %0.1f ppm", env.afe.far_offset, env.afe.partner_ppm);

    // master, loop enabled at KP 6, offset shift 12, fast echo step
    wait_live();
    write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);

    // The rows keep GAIN_INIT and AGC_CTRL at reset. +GAIN_INIT with
    // +AGC_DWELL=0 fixes the gain, so that a run can tell a gain loss from
    // a phase loss.
    if (plusarg_int("GAIN_INIT", -1) >= 0) load_gain_init(plusarg_int("GAIN_INIT", 0), CTRL_MASTER);
    if (plusarg_int("AGC_DWELL", -1) >= 0)
      write_reg(REG_AGC_CTRL, agc_ctrl_word(plusarg_int("AGC_DWELL", 0), AGC_SHIFT_RESET), 4'hF, 0);
    tim_word = (TIM_CTRL_RESET_VALUE & ~(32'h1F << TIM_KP_LSB)) | TIM_ENABLE | (AGC_MASTER_KP << TIM_KP_LSB);
    write_reg(REG_TIM_CTRL, tim_word, 4'hF, 0);
    write_reg(REG_OFFSET_CTRL, AGC_OFFSET_SHIFT, 4'hF, 0);
    write_reg(REG_STEP + 4 * CLASS_ECHO, AGC_STEP_FAST, 4'hF, 0);
    if (!env.sb.model.master || !env.sb.model.tim_enable_held())
      env.sb.fail(env.cycle, "role and loop", "master with TIM_CTRL.ENABLE", "other");

    agc_command(ST_ECHO);
    start = env.cycle;
    agc_run_state(AGC_MASTER_ECHO_FAST);
    write_reg(REG_STEP + 4 * CLASS_ECHO, AGC_STEP_SLOW, 4'hF, 0);
    agc_hold_frames(AGC_SILENT_CYCLES / FRAME_CYCLES);
    agc_command(ST_XTALK);
    agc_hold_frames(AGC_XTALK_CYCLES / FRAME_CYCLES);

    // The master's code stays at zero until the loop runs, so the phase at
    // the entry is the far-end offset.
    agc_command(ST_EQUALIZER);
    if (env.model_state != ST_EQUALIZER)
      env.sb.fail(env.cycle, "training state after the command", $sformatf("%0d", ST_EQUALIZER),
                  $sformatf("%0d", env.model_state));
    if (env.afe.phase_codes != 0)
      env.sb.fail(env.cycle, "PI phase count at the equalizer entry", "0",
                  $sformatf("%0d", env.afe.phase_codes));

    // code moves counted by the AFE, the frame of the last one kept here
    last_move_frame = -1;
    moves           = env.afe.code_moves;
    window_seen     = 1'b0;
    while (env.sb.model.frames_in_state < AGC_MASTER_EQUALIZER / FRAME_CYCLES - 1 ||
           env.sb.model.frame_phase() != 1) begin
      tick();
      if (env.afe.code_moves != moves) begin
        moves           = env.afe.code_moves;
        last_move_frame = env.sb.model.frames_in_state;
      end
      if (!window_seen && env.sb.model.frames_in_state >= env.sb.model.agc_dwell) begin
        window_seen = 1'b1;
        agc_master_report("first dwell", last_move_frame);
        agc_read_gains("first dwell", gain);
        tim_report("first dwell");
      end
    end
    agc_command(ST_DFE_EXPORT);
    equalizer_phase = agc_phase_error();
    equalizer_end   = env.cycle;
    agc_master_report("equalizer end", last_move_frame);
    tim_report("equalizer end");

    // The AGC holds from the DFE-export state on, so the gain read there is
    // the one the data state uses. It and the phase are checked after the
    // data state, so that a run that misses either still reports its symbol
    // errors.
    agc_read_gains("equalizer end", gain);
    export_dfe();

    // The schedule, not a command, starts the data state, so that the
    // partner's first precoded symbol meets the first data-state decision.
    // It is armed DATA_LEAD_CYCLES before the end of the DFE-export state.
    while (env.sb.model.frames_in_state < (AGC_EXPORT_CYCLES - DATA_LEAD_CYCLES) / FRAME_CYCLES - 1 ||
           env.sb.model.frame_phase() != 3)
      tick();
    env.update_far_slip();
    go_data();
    start = env.cycle;

    // state lengths of the cold start
    agc_check_length(ST_ECHO, ST_XTALK, AGC_SILENT_CYCLES);
    agc_check_length(ST_XTALK, ST_EQUALIZER, AGC_XTALK_CYCLES);
    agc_check_length(ST_EQUALIZER, ST_DFE_EXPORT, AGC_MASTER_EQUALIZER);
    agc_check_length(ST_DFE_EXPORT, ST_DATA, AGC_EXPORT_CYCLES);
    tim_report("data mode");
    agc_run_state(AGC_MASTER_DATA_SKIP - (env.cycle - start));
    env.meter.clear();
    run(plusarg_int("DATA_CYCLES", AGC_MASTER_DATA_COUNT));
    $display("FIGURE agc_master phase %0.4f: code moves %0d, phase %0d codes at the equalizer end and %0d at the end, gains %0d %0d %0d %0d, %0d symbols, %0d errors",
             env.afe.far_offset, env.afe.code_moves, equalizer_phase, agc_phase_error(), gain[0], gain[1],
             gain[2], gain[3], env.meter.total_symbols(), env.meter.total_errors());

    // phase and gain at the end of the equalizer state, then the symbols
    if (equalizer_phase < -AGC_MASTER_PHASE_BOUND || equalizer_phase > AGC_MASTER_PHASE_BOUND)
      env.sb.fail(equalizer_end, "phase at the end of the equalizer state",
                  $sformatf("within %0d codes of the partner's centre", AGC_MASTER_PHASE_BOUND),
                  $sformatf("%0d codes", equalizer_phase));
    level = agc_level_gain();
    for (int p = 0; p < NUM_PAIRS; p++)
      if (gain[p] < level - AGC_GAIN_BELOW || gain[p] > level + AGC_GAIN_ABOVE)
        env.sb.fail(env.cycle, $sformatf("GAIN%0d after the equalizer state", p),
                    $sformatf("%0d to %0d", level - AGC_GAIN_BELOW, level + AGC_GAIN_ABOVE),
                    $sformatf("%0d", gain[p]));
    report_symbols(1'b1);
    tim_report("end");
  endtask
