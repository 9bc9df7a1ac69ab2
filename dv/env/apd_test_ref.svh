// =============================================================================
// apd_test_ref.svh : training reference, readiness and gate tests
// =============================================================================

  // ===========================================================================
  // Settings and bounds
  // ===========================================================================
  localparam int REF_WINDOW         = 8;
  localparam int REF_LOCK_LEVEL     = 8;
  localparam int REF_LOSS_LEVEL     = 64;
  // windows from a training state entry until every pair reads locked
  localparam int REF_LOCK_WINDOWS   = 24;
  // windows from the partner's jump until every pair has lost its lock, and
  // from the loss until every pair has locked again
  localparam int REF_LOSS_WINDOWS   = 4;
  localparam int REF_RELOCK_WINDOWS = 4;
  localparam int REF_JUMP_SYMBOLS   = 5000;
  localparam int REF_HOLD_WINDOWS   = 16;
  localparam int REF_RETRAIN_DWELL  = 128;
  localparam int REF_SOAK_CYCLES    = 16000;
  localparam int REF_CLIP_CYCLES    = 12;
  localparam int REF_SOFT_LOSS      = 96;
  localparam int REF_SOFT_GATE_MSE  = 24576;

  // Readiness counts only on MSEp blocks that end in the current state, so
  // the equalizer dwell of the readiness tests spans at least two blocks of
  // the reset MSE_W (64 frames each).
  localparam int READY_FRAMES_TEST  = 16;
  localparam int READY_DWELL        = 160;
  localparam int READY_LIMIT_FRAMES = 256;
  localparam int READY_LATE_LEVEL   = 2048;
  localparam int READY_EXPORT_LEVEL = 4096;
  localparam int READY_DFE_OFFSET   = 4096;
  localparam int MSE_BLOCK_FRAMES   = 64;
  localparam int READY_HOLD_FRAMES  = 96;
  localparam int READY_EXPORT_FRAMES = 160;

  localparam int GATE_SHIFT_TEST    = 4;
  localparam int GATE_SPAN_CYCLES   = 4000;
  // ungated movement over gated movement, at least
  localparam real GATE_RATIO_MIN    = 3.0;

  int ref_window_log;

  // ===========================================================================
  // Register helpers
  // ===========================================================================
  function int unsigned ref_ctrl_word(bit enable, int window, int lock_level, int loss_level);
    return (32'(loss_level) << REF_LOSS_LEVEL_LSB) | (32'(lock_level) << REF_LOCK_LEVEL_LSB) |
           (32'(window) << REF_WINDOW_LSB) | (enable ? REF_ENABLE : 32'h0);
  endfunction

  task ref_program(bit enable = 1'b1);
    ref_window_log = plusarg_int("REF_WINDOW", REF_WINDOW);
    write_reg(REG_REF_CTRL, ref_ctrl_word(enable, ref_window_log, plusarg_int("REF_LOCK_LEVEL", REF_LOCK_LEVEL),
                                          plusarg_int("REF_LOSS_LEVEL", REF_LOSS_LEVEL)), 4'hF, 0);
    if (ref_window_log < 4) ref_window_log = 4;
  endtask

  task ready_program(bit enable, int frames, int unsigned level, int limit);
    write_reg(REG_READY_CTRL, (32'(frames) << READY_FRAMES_LSB) | (enable ? READY_ENABLE : 32'h0), 4'hF, 0);
    write_reg(REG_READY_MSE, level, 4'hF, 0);
    write_reg(REG_READY_LIMIT, limit, 4'hF, 0);
  endtask

  // clock cycles of one reference window and of one frame at the active mode
  function longint window_clocks();
    return longint'((1 << ref_window_log) / LANES) * env.sb.model.strobe_period();
  endfunction

  function longint frame_clocks();
    return longint'(FRAME_CYCLES) * env.sb.model.strobe_period();
  endfunction

  static function int lock_field(int unsigned word);
    return int'((word >> STATE_REF_LOCK_LSB) & 'hF);
  endfunction

  static function int loss_field(int unsigned word);
    return int'((word >> STATUS_REF_LOSS_LSB) & 'hF);
  endfunction

  static function bit ready_bit(int unsigned word);
    return word[STATE_READY_BIT];
  endfunction

  // A probe run counts mismatches instead of stopping, and reports only the
  // first few, so the checks of these tests are printed there as well.
  function void ref_fail(longint cycle, string what, string expected, string seen);
    if (env.sb.model.probing) $display("CHECK %s cycle %0d: %s expected %s seen %s", test_name, cycle, what,
                                       expected, seen);
    env.sb.fail(cycle, what, expected, seen);
  endfunction

  // +REF_TRACE prints the mismatch count and run of each pair at every window end
  // seen between two reads, and the MSE of every pair every 32 frames.
  bit     trace_on;
  int     trace_count [NUM_PAIRS];
  int     trace_wpos  [NUM_PAIRS];
  longint trace_next_mse;

  function void ref_trace();
    if (!trace_on) return;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (env.sb.model.ref_wpos[p] < trace_wpos[p])
        $display("TRACE cycle %0d pair %0d: window end, %0d mismatches or more, run %0d, lock %0d", env.cycle,
                 p, trace_count[p], env.sb.model.ref_run[p], env.sb.model.ref_lock[p]);
      trace_count[p] = env.sb.model.ref_count[p];
      trace_wpos[p]  = env.sb.model.ref_wpos[p];
    end
    if (env.cycle >= trace_next_mse) begin
      trace_next_mse = env.cycle + 32 * frame_clocks();
      $display("TRACE cycle %0d state %0d: MSE %0d %0d %0d %0d", env.cycle, env.model_state,
               env.sb.model.mon.mse[0], env.sb.model.mon.mse[1], env.sb.model.mon.mse[2], env.sb.model.mon.mse[3]);
    end
  endfunction

  // ===========================================================================
  // Lock observation through back-to-back STATE reads
  // ===========================================================================
  // Every read is compared with the model by the scoreboard, so the polls
  // below also check REF_LOCK and READY cycle by cycle.
  int unsigned state_word;
  longint      lock_cycle [NUM_PAIRS];

  task read_state();
    read_reg(REG_STATE, state_word, 0);
    ref_trace();
  endtask

  // every pair of the mask reads locked within the limit; lock_cycle holds
  // the first locked read of each pair
  task wait_lock(string what, int mask, longint from, longint limit);
    int seen;
    foreach (lock_cycle[p]) lock_cycle[p] = -1;
    seen = 0;
    while ((seen & mask) != mask) begin
      read_state();
      for (int p = 0; p < NUM_PAIRS; p++)
        if (lock_field(state_word) >> p & 1 && lock_cycle[p] < 0) begin
          lock_cycle[p] = env.cycle;
          seen |= 1 << p;
        end
      if (env.cycle - from > limit)
        ref_fail(env.cycle, {"REF_LOCK ", what}, $sformatf("0x%01h within %0d windows", mask,
                 limit / window_clocks()), $sformatf("0x%01h", lock_field(state_word)));
    end
    for (int p = 0; p < NUM_PAIRS; p++)
      if (mask >> p & 1)
        $display("REF pair %0d locked %0d clock cycles (%0.1f windows) %s", p, lock_cycle[p] - from,
                 real'(lock_cycle[p] - from) / real'(window_clocks()), what);
  endtask

  // every pair of the mask reads unlocked at least once within the limit
  task wait_unlock(string what, int mask, longint limit, output longint seen_cycle);
    longint start;
    int     seen;
    start = env.cycle;
    seen  = 0;
    while ((seen & mask) != mask) begin
      read_state();
      seen |= ~lock_field(state_word) & 'hF;
      if (env.cycle - start > limit)
        ref_fail(env.cycle, {"REF_LOCK cleared ", what}, $sformatf("0x%01h within %0d cycles", mask, limit),
                 $sformatf("0x%01h still locked", lock_field(state_word) & mask));
    end
    seen_cycle = env.cycle;
  endtask

  // REF_LOCK reads exactly the expected pairs in every read for a while
  task expect_lock(string what, int expected, longint cycles, int state = -1);
    longint stop;
    stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      read_state();
      if (lock_field(state_word) != expected)
        ref_fail(env.cycle, {"REF_LOCK ", what}, $sformatf("0x%01h", expected),
                 $sformatf("0x%01h", lock_field(state_word)));
      if (state >= 0 && int'(state_word & 7) != state)
        ref_fail(env.cycle, {"STATE ", what}, $sformatf("%0d", state), $sformatf("%0d", state_word & 7));
    end
  endtask

  task expect_loss(string what, int expected);
    int unsigned data;
    read_reg(REG_STATUS, data, 0);
    if (loss_field(data) != expected)
      ref_fail(env.cycle, {"STATUS.REF_LOSS ", what}, $sformatf("0x%01h", expected),
               $sformatf("0x%01h", loss_field(data)));
  endtask

  task expect_reg(string what, int unsigned addr, int unsigned expected);
    int unsigned data;
    read_reg(addr, data, 0);
    if (data != expected)
      ref_fail(env.cycle, what, $sformatf("0x%08h", expected), $sformatf("0x%08h", data));
  endtask

  task read_mse(output int unsigned mse [NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) read_reg(mon_mse_reg(p), mse[p], 0);
    $display("MSE cycle %0d state %0d: %0d %0d %0d %0d", env.cycle, env.model_state, mse[0], mse[1],
             mse[2], mse[3]);
  endtask

  // CPU and wall seconds of this process so far, from /proc (USER_HZ is 100)
  function void process_seconds(output real cpu, output real wall);
    int     fd;
    int     code;
    string  comm;
    string  state;
    longint field [22];
    real    uptime;
    cpu  = 0.0;
    wall = 0.0;
    fd   = $fopen("/proc/self/stat", "r");
    if (fd == 0) return;
    code = $fscanf(fd, "%d %s %s", field[0], comm, state);
    for (int i = 3; i < 22; i++) code = $fscanf(fd, "%d", field[i]);
    $fclose(fd);
    fd = $fopen("/proc/uptime", "r");
    if (fd == 0) return;
    code = $fscanf(fd, "%f", uptime);
    $fclose(fd);
    cpu  = real'(field[13] + field[14]) / 100.0;
    wall = uptime - real'(field[21]) / 100.0;
  endfunction

  task ref_finish();
    real cpu;
    real wall;
    process_seconds(cpu, wall);
    $display("FIGURE %s simulated %0d clock cycles (%0.1f us at 400 MHz) in %0.1f s wall, %0.1f s CPU",
             test_name, env.cycle, real'(env.cycle) * 0.0025, wall, cpu);
  endtask

  // ===========================================================================
  // Common flow: cold start with the reference on, up to the equalizer state
  // ===========================================================================
  task ref_to_equalizer();
    wait_live();
    program_training();
    ref_program();
    wait_state(ST_EQUALIZER, STATE_LIMIT);
  endtask

  task lock_after_entry(string what);
    wait_lock(what, 'hF, env.cycle, REF_LOCK_WINDOWS * window_clocks());
  endtask

  // ===========================================================================
  // Lock on a swapped and skewed link
  // ===========================================================================
  task test_ref_lock();
    int     skew   [NUM_PAIRS];
    int     source [NUM_PAIRS];
    longint entry;
    longint cleared;
    skew   = '{7, 0, 13, 3};
    source = '{2, 0, 3, 1};
    set_channel_lanes(skew, source);
    setup_channel(100.0);
    ref_to_equalizer();
    expect_lock("at the equalizer entry", 0, 2 * frame_clocks());

    entry = env.state_entry[ST_EQUALIZER];
    wait_lock("after the equalizer entry", 'hF, entry, REF_LOCK_WINDOWS * window_clocks());
    $display("FIGURE ref_lock every pair locked %0.1f windows after the equalizer entry (bound %0d)",
             real'(env.cycle - entry) / real'(window_clocks()), REF_LOCK_WINDOWS);
    expect_lock("while the equalizer trains", 'hF, REF_HOLD_WINDOWS * window_clocks(), ST_EQUALIZER);
    expect_loss("in the equalizer state", 0);

    // the DFE-export state locks afresh
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    wait_unlock("at the DFE-export entry", 'hF, window_clocks(), cleared);
    wait_lock("after the DFE-export entry", 'hF, env.state_entry[ST_DFE_EXPORT],
              REF_LOCK_WINDOWS * window_clocks());
    expect_lock("in the DFE-export state", 'hF, 4 * window_clocks(), ST_DFE_EXPORT);
    expect_loss("in the DFE-export state", 0);
  endtask

  // ===========================================================================
  // Loss and relock when the partner's sequence jumps
  // ===========================================================================
  task ref_jump_and_relock();
    longint jump_cycle;
    longint lost_cycle;
    int unsigned data;
    env.partner.prbs_jump += REF_JUMP_SYMBOLS;
    jump_cycle = env.cycle;
    $display("REF partner sequence jumps by %0d symbols at cycle %0d", REF_JUMP_SYMBOLS, jump_cycle);
    wait_unlock("after the jump", 'hF, REF_LOSS_WINDOWS * window_clocks(), lost_cycle);
    read_reg(REG_STATUS, data, 0);
    $display("REF every pair lost its lock %0.1f windows after the jump, STATUS 0x%08h",
             real'(lost_cycle - jump_cycle) / real'(window_clocks()), data);
    if (loss_field(data) != 'hF)
      ref_fail(env.cycle, "STATUS.REF_LOSS after the jump", "0xf", $sformatf("0x%01h", loss_field(data)));
    wait_lock("after the loss", 'hF, lost_cycle, REF_RELOCK_WINDOWS * window_clocks());
  endtask

  task test_ref_jump();
    setup_channel(50.0);
    ref_to_equalizer();
    lock_after_entry("after the equalizer entry");
    expect_lock("before the jump", 'hF, 4 * window_clocks(), ST_EQUALIZER);
    ref_jump_and_relock();

    // REF_LOSS stays set until cleared, then reads zero
    expect_lock("after the relock", 'hF, REF_HOLD_WINDOWS * window_clocks(), ST_EQUALIZER);
    expect_loss("before the W1C", 'hF);
    write_reg(REG_STATUS, 32'hF << STATUS_REF_LOSS_LSB, 4'h4, 0);
    expect_loss("after the W1C", 0);
    expect_lock("after the W1C", 'hF, 4 * window_clocks(), ST_EQUALIZER);
  endtask

  // ===========================================================================
  // No lock on the other role's polynomial
  // ===========================================================================
  // The block is the master and expects PRBS_S, while the partner sends
  // PRBS_M. The equalizer still trains on its decisions, so the MSE at the
  // end shows that the decisions were right.
  task test_ref_wrong_poly();
    int unsigned mse [NUM_PAIRS];
    env.prbs_shared = 1'b1;
    setup_channel(30.0);
    write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    wait_live();
    program_training();
    ref_program();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, plusarg_int("DWELL_EQUALIZER", DWELL_EQUALIZER / 2), 4'hF, 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    while (env.model_state == ST_EQUALIZER) expect_lock("on the wrong polynomial", 0, frame_clocks());
    read_mse(mse);
    foreach (mse[p])
      if (mse[p] > READY_MSE_RESET)
        ref_fail(env.cycle, $sformatf("MSE%0d at the end of the equalizer state", p),
                 $sformatf("<= %0d", READY_MSE_RESET), $sformatf("%0d", mse[p]));
    expect_lock("in the DFE-export state", 0, EXPORT_CYCLES, ST_DFE_EXPORT);
    expect_loss("on the wrong polynomial", 0);
  endtask

  // ===========================================================================
  // Lock across a fast retrain
  // ===========================================================================
  task test_ref_retrain();
    longint cleared;
    longint boundary;
    longint entry;
    setup_channel(20.0);
    ref_to_equalizer();
    lock_after_entry("after the equalizer entry");
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    wait_unlock("at the DFE-export entry", 'hF, window_clocks(), cleared);
    wait_lock("after the DFE-export entry", 'hF, env.state_entry[ST_DFE_EXPORT],
              REF_LOCK_WINDOWS * window_clocks());
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    wait_unlock("at the data entry", 'hF, window_clocks(), cleared);
    env.meter.clear();
    run(SAVE_DATA_CYCLES);
    report_symbols(1'b1);
    expect_lock("in data mode", 0, 2 * window_clocks(), ST_DATA);
    save_bank(MODE_10G);

    // state 6: unlocked at its entry, locked again after the restore
    command_retrain(MODE_10G, REF_RETRAIN_DWELL);
    wait_state(ST_RETRAIN, 64);
    entry = env.cycle;
    read_state();
    if (lock_field(state_word) != 0)
      ref_fail(env.cycle, "REF_LOCK at the entry to state 6", "0x0",
               $sformatf("0x%01h", lock_field(state_word)));
    wait_store_idle("restore");
    boundary = env.sb.model.cycle - 1 + FRAME_CYCLES * REF_RETRAIN_DWELL;
    env.partner_data_time = env.time_at_e0 + 2 * (boundary - SLICER_LAG) - FAR_PRE;
    wait_lock("after the entry to state 6", 'hF, entry, REF_LOCK_WINDOWS * window_clocks());
    $display("FIGURE ref_retrain every pair locked %0.1f windows after the entry to state 6",
             real'(env.cycle - entry) / real'(window_clocks()));
    while (env.enabled < boundary - 2 * FRAME_CYCLES)
      expect_lock("in state 6", 'hF, frame_clocks(), ST_RETRAIN);
    wait_state(ST_DATA, 4 * FRAME_CYCLES);
    if (env.enabled != boundary + 1)
      ref_fail(env.cycle, "dwell of state 6 ended at enabled cycle", $sformatf("%0d", boundary),
               $sformatf("%0d", env.enabled - 1));
    wait_unlock("at the return to data", 'hF, window_clocks(), cleared);
    env.meter.clear();
    run(SAVE_DATA_CYCLES);
    report_symbols(1'b1);
    expect_loss("after the retrain", 0);
  endtask

  // ===========================================================================
  // Soft reset in mid-lock, access in the first cycle after it
  // ===========================================================================
  task test_ref_soft_reset();
    int unsigned kept_addr  [6];
    int unsigned kept_value [6];
    int unsigned data;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    kept_addr  = '{REG_REF_CTRL, REG_READY_CTRL, REG_READY_MSE, REG_READY_LIMIT, REG_GATE_CTRL, REG_GATE_MSE};
    setup_channel(30.0);
    wait_live();
    program_training();

    // Every value differs from its reset value, so that a reset of these
    // registers by the soft reset would show. The test levels equal the reset
    // ones, so the loss level is raised here.
    ref_program();
    write_reg(REG_REF_CTRL, ref_ctrl_word(1'b1, ref_window_log, REF_LOCK_LEVEL, REF_SOFT_LOSS), 4'hF, 0);
    ready_program(1'b0, 48, 12345, 40000);
    write_reg(REG_GATE_CTRL, 3, 4'hF, 0);
    write_reg(REG_GATE_MSE, REF_SOFT_GATE_MSE, 4'hF, 0);
    foreach (kept_addr[i]) read_reg(kept_addr[i], kept_value[i], 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    lock_after_entry("after the equalizer entry");

    // a loss and a relock, so REF_LOSS is set when the reset comes
    ref_jump_and_relock();
    run(env.rng_test.range(0, 2 * int'(window_clocks())));
    read_state();
    if (lock_field(state_word) != 'hF)
      ref_fail(env.cycle, "REF_LOCK before the soft reset", "0xf", $sformatf("0x%01h", lock_field(state_word)));
    expect_loss("before the soft reset", 'hF);

    write_reg(REG_CTRL, CTRL_SOFT_RST, 4'hF, 0);
    run(env.rng_test.range(2, 20));
    read_state();
    if (lock_field(state_word) != 0)
      ref_fail(env.cycle, "REF_LOCK in the soft reset", "0x0", $sformatf("0x%01h", lock_field(state_word)));
    expect_loss("in the soft reset", 0);

    // release, with a STATE read queued right behind it
    first       = new(1'b0, REG_STATE, 0, 4'h0, 3'b000, 0);
    release_txn = new(1'b1, REG_CTRL, 0, 4'hF, 3'b000, 0);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      ref_fail(first.end_cycle, "setup phase of the first access after the soft reset",
               $sformatf("cycle %0d", release_txn.end_cycle + 1), $sformatf("cycle %0d", first.access_cycle - 1));
    // The datapath reset is released one clock after this read, so FLUSH
    // reads 1 from the next read on.
    if (lock_field(first.rdata) != 0)
      ref_fail(first.end_cycle, "REF_LOCK in the first cycle after the soft reset", "0x0",
               $sformatf("0x%01h", lock_field(first.rdata)));
    read_state();
    if (lock_field(state_word) != 0 || !(state_word & STATE_FLUSH))
      ref_fail(env.cycle, "STATE after the soft reset", "FLUSH 1, REF_LOCK 0x0", $sformatf("0x%08h", state_word));
    expect_loss("after the soft reset", 0);
    foreach (kept_addr[i])
      expect_reg($sformatf("0x%03h kept through the soft reset", kept_addr[i]), kept_addr[i], kept_value[i]);

    // The retained dwell timers retrain the link. The lock comes from
    // cleared counts, which the STATE reads compare with the model.
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    lock_after_entry("after the soft reset");
    expect_lock("after the soft reset", 'hF, 4 * window_clocks(), ST_EQUALIZER);
    expect_loss("after the relock", 0);
  endtask

  // ===========================================================================
  // Clip burst in the equalizer state, then link-up
  // ===========================================================================
  task test_ref_clip();
    int          pair;
    int unsigned data;
    setup_channel(30.0);
    ref_to_equalizer();
    lock_after_entry("after the equalizer entry");
    expect_lock("before the burst", 'hF, 4 * window_clocks(), ST_EQUALIZER);

    // a burst inside a window, then the lock holds through the clip window
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    run(env.rng_test.range(0, int'(window_clocks()) - 1));
    $display("REF clip burst of %0d conversions on pair %0d at cycle %0d", REF_CLIP_CYCLES, pair, env.cycle);
    env.afe.clip_burst(pair, REF_CLIP_CYCLES, env.rng_test.coin() ? 1 : -1);
    expect_lock("through the clip burst", 'hF, REF_HOLD_WINDOWS * window_clocks(), ST_EQUALIZER);
    read_reg(REG_STATUS, data, 0);
    if (!data[pair]) ref_fail(env.cycle, $sformatf("STATUS.CLIP of pair %0d", pair), "1", "0");
    if (loss_field(data) != 0)
      ref_fail(env.cycle, "STATUS.REF_LOSS after the clip burst", "0x0", $sformatf("0x%01h", loss_field(data)));

    // link-up: the reference idles in data mode and sets no loss bit
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    run(DATA_CYCLES);
    report_symbols(1'b1);
    expect_lock("in data mode", 0, 4 * window_clocks(), ST_DATA);
    expect_loss("after the link-up", 0);
  endtask

  // ===========================================================================
  // Readiness: late, never, and a late pair in DFE-export
  // ===========================================================================
  // STATE reads from the equalizer entry on; ready_cycle is the first read
  // with READY set
  longint ready_cycle;
  longint ready_last_clear;

  task poll_ready_until_state_change(int state, longint limit);
    longint start;
    start            = env.cycle;
    ready_cycle      = -1;
    ready_last_clear = -1;
    while (env.model_state == state) begin
      read_state();
      if (int'(state_word & 7) != state) break;
      if (ready_bit(state_word) && ready_cycle < 0) ready_cycle = env.cycle;
      if (!ready_bit(state_word)) begin
        ready_last_clear = env.cycle;
        ready_cycle      = -1;
      end
      if (env.cycle - start > limit)
        ref_fail(env.cycle, $sformatf("end of state %0d", state), $sformatf("within %0d cycles", limit),
                 "still in it");
    end
  endtask

  // The equalizer dwell ends before the MSE reaches READY_MSE, so the state
  // must end at the first frame boundary after READY reads 1.
  task test_ready_late();
    longint dwell_end;
    longint change;
    setup_channel(100.0);
    wait_live();
    program_training();
    ref_program();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, plusarg_int("READY_DWELL", READY_DWELL), 4'hF, 0);
    ready_program(1'b1, plusarg_int("READY_FRAMES", READY_FRAMES_TEST),
                  plusarg_int("READY_LEVEL", READY_LATE_LEVEL), 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    dwell_end = env.state_entry[ST_EQUALIZER] + plusarg_int("READY_DWELL", READY_DWELL) * frame_clocks();
    poll_ready_until_state_change(ST_EQUALIZER, STATE_LIMIT);
    change = env.state_entry[ST_DFE_EXPORT];
    $display("FIGURE ready_late left the equalizer state %0d frames after the entry (dwell %0d), READY first read %0d cycles before the change",
             (change - env.state_entry[ST_EQUALIZER]) / frame_clocks(), plusarg_int("READY_DWELL", READY_DWELL),
             change - ready_cycle);
    if (env.model_state != ST_DFE_EXPORT)
      ref_fail(env.cycle, "state after the equalizer", "4", $sformatf("%0d", env.model_state));
    if (ready_last_clear < dwell_end)
      ref_fail(env.cycle, "READY at the end of the equalizer dwell", "0 (a late link)",
               $sformatf("1 from cycle %0d", ready_last_clear + 1));
    if (ready_cycle < 0 || change - ready_cycle > frame_clocks() || change <= ready_cycle)
      ref_fail(env.cycle, "state change after READY", "at the first frame boundary after it",
               $sformatf("READY first read at cycle %0d, change at cycle %0d", ready_cycle, change));
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    run(DATA_CYCLES);
    report_symbols(1'b1);
  endtask

  // READY_MSE out of reach: READY_TIMEOUT at READY_LIMIT and no move, then
  // a reachable level moves the sequencer after READY_CTRL.FRAMES frames.
  task test_ready_never();
    longint      limit_cycle;
    longint      last_clear;
    longint      first_set;
    longint      written;
    longint      change;
    int unsigned data;
    int          frames;
    int          limit;
    frames = plusarg_int("READY_FRAMES", READY_FRAMES_TEST);
    limit  = plusarg_int("READY_LIMIT", READY_LIMIT_FRAMES);
    setup_channel(30.0);
    wait_live();
    program_training();
    ref_program();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, plusarg_int("READY_DWELL", READY_DWELL), 4'hF, 0);
    ready_program(1'b1, frames, 0, limit);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    limit_cycle = env.state_entry[ST_EQUALIZER] + limit * frame_clocks();

    // STATUS across the boundary at READY_LIMIT
    while (env.cycle < limit_cycle - 2 * frame_clocks()) begin
      read_state();
      if (int'(state_word & 7) != ST_EQUALIZER || ready_bit(state_word))
        ref_fail(env.cycle, "STATE before READY_LIMIT", "equalizer, READY 0", $sformatf("0x%08h", state_word));
    end
    last_clear = -1;
    first_set  = -1;
    while (first_set < 0 && env.cycle < limit_cycle + 2 * frame_clocks()) begin
      read_reg(REG_STATUS, data, 0);
      if (data & STATUS_READY_TIMEOUT) first_set = env.cycle;
      else last_clear = env.cycle;
    end
    $display("FIGURE ready_never READY_TIMEOUT set between cycles %0d and %0d, READY_LIMIT boundary at %0d",
             last_clear, first_set, limit_cycle);
    if (first_set < 0 || last_clear > limit_cycle + 2 || first_set < limit_cycle)
      ref_fail(env.cycle, "STATUS.READY_TIMEOUT", $sformatf("set at the boundary of cycle %0d", limit_cycle),
               $sformatf("clear until %0d, set from %0d", last_clear, first_set));

    // the sequencer stays in the equalizer state
    while (env.cycle < limit_cycle + READY_HOLD_FRAMES * frame_clocks()) begin
      read_state();
      if (int'(state_word & 7) != ST_EQUALIZER || ready_bit(state_word))
        ref_fail(env.cycle, "STATE after READY_LIMIT", "equalizer, READY 0", $sformatf("0x%08h", state_word));
    end

    // a reachable level: R counts from the first boundary after the write
    write_reg(REG_READY_MSE, MSE_LEVEL_MASK, 4'hF, 0);
    written = env.cycle;
    poll_ready_until_state_change(ST_EQUALIZER, (frames + 4) * frame_clocks());
    change = env.state_entry[ST_DFE_EXPORT];
    $display("FIGURE ready_never left the equalizer state %0d cycles after the reachable level", change - written);
    if (change - written <= frames * frame_clocks() || change - written > (frames + 1) * frame_clocks() + 1)
      ref_fail(env.cycle, "state change after a reachable READY_MSE",
               $sformatf("%0d frames after the write", frames + 1), $sformatf("%0d cycles", change - written));
    read_reg(REG_STATUS, data, 0);
    if (!(data & STATUS_READY_TIMEOUT)) ref_fail(env.cycle, "STATUS.READY_TIMEOUT after the move", "1", "0");
  endtask

  // A pair above READY_MSE in DFE-export keeps READY clear, and the
  // scheduled data transition is taken all the same. The DFE is frozen in
  // DFE-export, so an offset written to one tap of one pair holds its MSE up
  // until the tap is written back.
  task test_ready_export();
    int unsigned mse [NUM_PAIRS];
    int          late;
    int          saved;
    int          offset;
    longint      start;
    setup_channel(30.0);
    wait_live();
    program_training();
    ref_program();
    ready_program(1'b1, READY_FRAMES_TEST, READY_EXPORT_LEVEL, 0);
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);

    // every pair ready while all are below the level, and the DFE exported.
    // The entry clears the loaded MSEp flags, so readiness counts only from
    // the first block that ends in the DFE-export state.
    run((MSE_BLOCK_FRAMES + READY_FRAMES_TEST + 2) * frame_clocks());
    poll_ready_span("with every pair below READY_MSE", 1'b1, 2 * frame_clocks());
    read_mse(mse);
    export_dfe();

    // one pair late from its next MSE block on
    late   = env.rng_test.range(0, NUM_PAIRS - 1);
    read_coef(CLASS_DFE, late, 0, 1, saved, 0);
    offset = (saved < 0) ? READY_DFE_OFFSET : -READY_DFE_OFFSET;
    write_coef(CLASS_DFE, late, 0, 1, saved + offset, 0);
    $display("READY pair %0d late: DFE tap 1 from %0d to %0d", late, saved, saved + offset);
    start = env.cycle;
    do begin
      read_state();
      if (env.cycle - start > 3 * MSE_BLOCK_FRAMES * frame_clocks())
        ref_fail(env.cycle, "STATE.READY with a late pair", "0 within three MSE blocks", "1");
    end while (ready_bit(state_word));
    read_mse(mse);
    poll_ready_span($sformatf("with pair %0d above READY_MSE", late), 1'b0,
                    READY_EXPORT_FRAMES * frame_clocks());

    // the schedule is taken while READY reads 0, then the tap goes back
    go_data_polled();
    write_coef(CLASS_DFE, late, 0, 1, saved, 0);
    env.meter.clear();
    run(DATA_CYCLES);
    report_symbols(1'b0);
  endtask

  // go_data at 10G, with STATE read until the schedule is taken and READY
  // required to read 0 in every read of the DFE-export state
  task go_data_polled();
    longint boundary;
    longint taken;
    longint start;
    boundary = env.enabled + DATA_LEAD_CYCLES;
    boundary += (FRAME_CYCLES - 1) - (boundary % FRAME_CYCLES);
    env.partner_data_time = env.time_at_e0 + 2 * (boundary - SLICER_LAG) - FAR_PRE;
    write_reg(REG_SCHED_SYMBOL, 32'(2 * boundary));
    write_reg(REG_SCHED_CTRL, SCHED_ARMED | ST_DATA);
    start = env.cycle;
    while (env.model_state != ST_DATA) begin
      read_state();
      if (int'(state_word & 7) == ST_DFE_EXPORT && ready_bit(state_word))
        ref_fail(env.cycle, "STATE.READY ahead of the scheduled data transition", "0", "1");
      if (env.cycle - start > 4 * DATA_LEAD_CYCLES)
        ref_fail(env.cycle, "scheduled data transition", "taken", "still in DFE-export");
    end
    taken = env.enabled - (env.cycle - env.state_entry[ST_DATA]);
    if (taken != boundary)
      ref_fail(env.cycle, "schedule to data mode taken at enabled cycle", $sformatf("%0d", boundary),
               $sformatf("%0d", taken));
  endtask

  task poll_ready_span(string what, bit expected, longint cycles);
    longint stop;
    stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      read_state();
      if (ready_bit(state_word) != expected)
        ref_fail(env.cycle, {"STATE.READY ", what}, $sformatf("%0d", expected),
                 $sformatf("%0d", ready_bit(state_word)));
    end
  endtask

  // ===========================================================================
  // Canceller gate
  // ===========================================================================
  // echo taps of every pair through COEF_DATA, each read checked by the model
  task read_echo_taps(output int taps [$]);
    taps.delete();
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int t = 0; t < echo_taps; t++) begin
        int value;
        read_coef(CLASS_ECHO, p, 0, t, value, 0);
        taps.push_back(value);
      end
  endtask

  // summed tap movement per pair over a span
  task echo_movement(string what, longint cycles, output longint moved [NUM_PAIRS]);
    int start_taps [$];
    int end_taps   [$];
    read_echo_taps(start_taps);
    run(cycles);
    read_echo_taps(end_taps);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      moved[p] = 0;
      for (int t = p * echo_taps; t < (p + 1) * echo_taps; t++)
        moved[p] += (end_taps[t] > start_taps[t]) ? end_taps[t] - start_taps[t] : start_taps[t] - end_taps[t];
    end
    $display("GATE %s: echo movement %0d %0d %0d %0d", what, moved[0], moved[1], moved[2], moved[3]);
  endtask

  task test_gate_step();
    longint gated    [NUM_PAIRS];
    longint free_run [NUM_PAIRS];
    longint regated  [NUM_PAIRS];
    setup_channel(30.0);
    wait_live();
    program_training();
    ref_program();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    write_reg(REG_GATE_CTRL, GATE_SHIFT_TEST, 4'hF, 0);
    run(400 * frame_clocks());

    // every MSE above a level of 0: every pair gated
    write_reg(REG_GATE_MSE, 0, 4'hF, 0);
    echo_movement("gated", GATE_SPAN_CYCLES, gated);

    // every MSE below the largest level: full step
    write_reg(REG_GATE_MSE, MSE_LEVEL_MASK, 4'hF, 0);
    echo_movement("full step", GATE_SPAN_CYCLES, free_run);

    // gated again
    write_reg(REG_GATE_MSE, 0, 4'hF, 0);
    echo_movement("gated again", GATE_SPAN_CYCLES, regated);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real ratio;
      ratio = real'(free_run[p]) / real'((gated[p] + regated[p]) / 2 + 1);
      $display("FIGURE gate_step pair %0d: movement at the full step %0.1f times the gated one", p, ratio);
      if (ratio < GATE_RATIO_MIN)
        ref_fail(env.cycle, $sformatf("echo movement of pair %0d, full step over gated", p),
                 $sformatf(">= %0.1f", GATE_RATIO_MIN), $sformatf("%0.2f", ratio));
    end
    if (env.model_state != ST_EQUALIZER)
      ref_fail(env.cycle, "state at the end of the gate spans", "3", $sformatf("%0d", env.model_state));
  endtask

  // ===========================================================================
  // Lock rule tracker
  // ===========================================================================
  // The tracker applies the lock rule to the training flag, state, clip flag
  // and mismatch that the model keeps for each tentative symbol, with RUN
  // cleared in every cycle in which the clip window holds the counts. It also
  // keeps RUN as a clip window that only holds it would leave it, which shows
  // whether a lock would have been taken on decisions of the clip window.
  localparam int TRACK_RUN_FULL  = 15;
  localparam int TRACK_COUNT_MAX = 255;
  // A STATE read within this many clocks of a lock change is left to the
  // scoreboard, which compares it with the model at its exact cycle.
  localparam int TRACK_SETTLE    = 16;

  bit          track_on;
  bit          track_strict;
  int          track_model_cycle;
  int unsigned track_word;
  bit          model_lock_prev [NUM_PAIRS];
  bit          track_lock      [NUM_PAIRS];
  bit          track_loss      [NUM_PAIRS];
  int          track_count     [NUM_PAIRS];
  int          track_run       [NUM_PAIRS];
  int          track_held_run  [NUM_PAIRS];
  int          track_wpos      [NUM_PAIRS];
  int          track_clean     [NUM_PAIRS];
  int          track_held      [NUM_PAIRS];
  longint      track_changed   [NUM_PAIRS];
  longint      track_first_held [NUM_PAIRS];

  // last window end of each pair
  int          ends_seen       [NUM_PAIRS];
  longint      end_cycle       [NUM_PAIRS];
  int          end_count       [NUM_PAIRS];
  int          end_run         [NUM_PAIRS];
  int          end_held_run    [NUM_PAIRS];
  int          end_clean       [NUM_PAIRS];
  bit          end_was_locked  [NUM_PAIRS];
  bit          end_locks       [NUM_PAIRS];

  // window statistics
  int          locks_taken     [NUM_PAIRS];
  int          refused_by_run  [NUM_PAIRS];
  int          refused_by_count [NUM_PAIRS];
  longint      unlocked_sum    [NUM_PAIRS];
  int          unlocked_ends   [NUM_PAIRS];

  function void track_clear(int p);
    track_lock[p]     = 1'b0;
    track_count[p]    = 0;
    track_run[p]      = 0;
    track_held_run[p] = 0;
    track_wpos[p]     = 0;
    track_clean[p]    = 0;
  endfunction

  function void track_clear_stats();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      locks_taken[p]      = 0;
      refused_by_run[p]   = 0;
      refused_by_count[p] = 0;
      unlocked_sum[p]     = 0;
      unlocked_ends[p]    = 0;
    end
  endfunction

  // RUN after the two symbols of a cycle, lane 0 first
  static function int next_run(int matched, bit miss0, bit miss1);
    if (miss1) return 0;
    if (miss0) return 1;
    return (matched + LANES > TRACK_RUN_FULL) ? TRACK_RUN_FULL : matched + LANES;
  endfunction

  // start from the model's values, which must hold no clip history
  function void track_start(bit strict);
    track_on          = 1'b1;
    track_strict      = strict;
    track_model_cycle = env.sb.model.cycle;
    track_word        = env.sb.model.ref_word;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      track_lock[p]       = env.sb.model.ref_lock[p];
      track_loss[p]       = 1'b0;
      track_count[p]      = env.sb.model.ref_count[p];
      track_run[p]        = env.sb.model.ref_run[p];
      track_held_run[p]   = env.sb.model.ref_run[p];
      track_wpos[p]       = env.sb.model.ref_wpos[p];
      track_clean[p]      = 0;
      track_held[p]       = 0;
      track_changed[p]    = env.cycle;
      track_first_held[p] = -1;
      model_lock_prev[p]  = env.sb.model.ref_lock[p];
      ends_seen[p]        = 0;
      end_locks[p]        = 1'b0;
    end
    track_clear_stats();
  endfunction

  // end of the enabled cycle whose tentative register holds symbols n and n + 1
  function void track_update(int p, bit train, bit state_changed, bit clip, bit miss0, bit miss1);
    int  lock_level;
    int  loss_level;
    int  window;
    bit  was_locked;
    bit  locked_at_last_end;
    if (!train || state_changed) begin
      track_clear(p);
      return;
    end
    if (clip) begin
      track_run[p]   = 0;
      track_clean[p] = 0;
      track_held[p]++;
      if (track_first_held[p] < 0) track_first_held[p] = env.cycle;
      return;
    end

    track_run[p]      = next_run(track_run[p], miss0, miss1);
    track_held_run[p] = next_run(track_held_run[p], miss0, miss1);
    track_clean[p]   += LANES;
    track_count[p]   += int'(miss0) + int'(miss1);
    if (track_count[p] > TRACK_COUNT_MAX) track_count[p] = TRACK_COUNT_MAX;
    track_wpos[p]    += LANES;
    window = int'(track_word[11:8]);
    if (window < 4) window = 4;
    if (track_wpos[p] < (1 << window)) return;

    // window end
    lock_level         = int'(track_word[23:16]);
    loss_level         = int'(track_word[31:24]);
    was_locked         = track_lock[p];
    locked_at_last_end = ends_seen[p] > 0 && end_locks[p];
    ends_seen[p]++;
    end_cycle[p]       = env.cycle;
    end_count[p]       = track_count[p];
    end_run[p]         = track_run[p];
    end_held_run[p]    = track_held_run[p];
    end_clean[p]       = track_clean[p];
    end_was_locked[p]  = was_locked;
    end_locks[p]       = 1'b0;
    if (!was_locked && track_count[p] < lock_level && track_run[p] == TRACK_RUN_FULL) begin
      track_lock[p] = 1'b1;
      end_locks[p]  = 1'b1;
      locks_taken[p]++;
    end else if (was_locked && track_count[p] > loss_level) begin
      track_lock[p] = 1'b0;
      track_loss[p] = 1'b1;
      if (locked_at_last_end)
        ref_fail(env.cycle, $sformatf("lock of pair %0d at the window end after its lock", p), "held",
                 $sformatf("lost with %0d mismatches", track_count[p]));
    end
    if (!was_locked) begin
      unlocked_sum[p] += track_count[p];
      unlocked_ends[p]++;
      if (!track_lock[p]) begin
        if (track_count[p] < lock_level) refused_by_run[p]++;
        else refused_by_count[p]++;
      end
    end
    track_count[p] = 0;
    track_wpos[p]  = 0;
  endfunction

  // after every clock: one update per enabled cycle of the model
  function void track_step();
    apd_model_pkg::apd_model model;
    int n;
    int previous;
    model = env.sb.model;
    if (model.cycle != track_model_cycle) begin
      n        = (2 * (model.cycle - 1 - 8)) & apd_model_pkg::SYM_MASK;
      previous = (n - 1) & apd_model_pkg::SYM_MASK;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        bit was_locked;
        was_locked = track_lock[p];
        track_update(p, model.tent_train[p][n], model.tent_state[p][n] != model.tent_state[p][previous],
                     model.tent_clip[p][n], model.tent_miss[p][n],
                     model.tent_miss[p][(n + 1) & apd_model_pkg::SYM_MASK]);
        if (track_lock[p] != was_locked) track_changed[p] = env.cycle;
        track_against_model(p);
      end
    end
    track_model_cycle = model.cycle;
    track_word        = model.ref_word;
  endfunction

  // model locks, counts, and in a strict run RUN and LOCK
  function void track_against_model(int p);
    apd_model_pkg::apd_model model;
    model = env.sb.model;
    if (model.ref_lock[p] && !model_lock_prev[p] &&
        (model.ref_wpos[p] != 0 || model.ref_run[p] != TRACK_RUN_FULL))
      ref_fail(env.cycle, $sformatf("lock of pair %0d taken by the model", p), "at a window end with RUN 15",
               $sformatf("WPOS %0d, RUN %0d", model.ref_wpos[p], model.ref_run[p]));
    model_lock_prev[p] = model.ref_lock[p];
    if (model.ref_count[p] != track_count[p] || model.ref_wpos[p] != track_wpos[p])
      ref_fail(env.cycle, $sformatf("model COUNT and WPOS of pair %0d", p),
               $sformatf("%0d and %0d", track_count[p], track_wpos[p]),
               $sformatf("%0d and %0d", model.ref_count[p], model.ref_wpos[p]));
    if (track_strict && (model.ref_run[p] != track_run[p] || model.ref_lock[p] != track_lock[p]))
      ref_fail(env.cycle, $sformatf("model RUN and LOCK of pair %0d", p),
               $sformatf("%0d and %0d", track_run[p], track_lock[p]),
               $sformatf("%0d and %0d", model.ref_run[p], model.ref_lock[p]));
  endfunction

  // STATE read against the tracker, STATUS read against its loss bits
  task track_poll_state();
    read_state();
    for (int p = 0; p < NUM_PAIRS; p++)
      if (env.cycle - track_changed[p] > TRACK_SETTLE && (lock_field(state_word) >> p & 1) != track_lock[p])
        ref_fail(env.cycle, $sformatf("REF_LOCK of pair %0d, last window end at cycle %0d with %0d mismatches, RUN %0d and %0d symbols after a clip window",
                                      p, end_cycle[p], end_count[p], end_run[p], end_clean[p]),
                 $sformatf("%0d", track_lock[p]), $sformatf("%0d", lock_field(state_word) >> p & 1));
  endtask

  task track_poll_status();
    int unsigned data;
    int          expected;
    read_reg(REG_STATUS, data, 0);
    expected = 0;
    for (int p = 0; p < NUM_PAIRS; p++) expected |= int'(track_loss[p]) << p;
    if (loss_field(data) != expected)
      ref_fail(env.cycle, "STATUS.REF_LOSS against the lock rule", $sformatf("0x%01h", expected),
               $sformatf("0x%01h", loss_field(data)));
  endtask

  task track_poll(longint cycles);
    longint stop;
    stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      track_poll_state();
      track_poll_status();
    end
  endtask

  // REF_CTRL.ENABLE cleared for one read and set again, which clears every
  // lock and count
  task ref_restart(int lock_level);
    write_reg(REG_REF_CTRL, ref_ctrl_word(1'b0, ref_window_log, lock_level, REF_LOSS_LEVEL), 4'hF, 0);
    track_poll_state();
    write_reg(REG_REF_CTRL, ref_ctrl_word(1'b1, ref_window_log, lock_level, REF_LOSS_LEVEL), 4'hF, 0);
  endtask

  // ===========================================================================
  // Lock at the highest mismatch rate that LOCK_LEVEL admits
  // ===========================================================================
  // While a pair is unlocked, a wrong decision mismatches its own prediction
  // and the two that take it 14 and 15 symbols later, so an unlocked window
  // counts about three mismatches per decision error. MAX_RATE_NOISE puts the
  // mean count of an unlocked window of 256 symbols near LOCK_LEVEL - 1 at
  // 30 m, and the test measures it before it lets the pairs lock.
  localparam real MAX_RATE_LENGTH        = 30.0;
  localparam real MAX_RATE_NOISE         = 41.0;
  localparam int  MAX_RATE_SETTLE_FRAMES = 256;
  localparam int  MAX_RATE_WINDOWS       = 64;
  localparam int  MAX_RATE_ROUNDS        = 16;
  localparam int  MAX_RATE_LOCK_WINDOWS  = 64;
  localparam real MAX_RATE_MEAN_LOW      = 2.0;

  task test_ref_lock_max_rate();
    int     lock_level;
    longint start;
    real    mean_all;
    int     ends_all;
    int     total_locks;
    int     total_run;
    int     total_count;
    env.channel.noise_nominal = MAX_RATE_NOISE;
    setup_channel(MAX_RATE_LENGTH);
    lock_level = plusarg_int("REF_LOCK_LEVEL", REF_LOCK_LEVEL);
    ref_window_log = plusarg_int("REF_WINDOW", REF_WINDOW);
    wait_live();
    program_training();
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);

    // no lock while the equalizer settles and the rate is measured
    write_reg(REG_REF_CTRL, ref_ctrl_word(1'b1, ref_window_log, 0, REF_LOSS_LEVEL), 4'hF, 0);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    track_start(1'b1);
    track_poll(MAX_RATE_SETTLE_FRAMES * frame_clocks());
    track_clear_stats();
    track_poll(MAX_RATE_WINDOWS * window_clocks());
    mean_all = 0.0;
    ends_all = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("FIGURE ref_lock_max_rate pair %0d: %0.2f mismatches per unlocked window of %0d symbols (%0d windows)",
               p, real'(unlocked_sum[p]) / real'(unlocked_ends[p]), 1 << ref_window_log, unlocked_ends[p]);
      mean_all += real'(unlocked_sum[p]);
      ends_all += unlocked_ends[p];
    end
    mean_all /= real'(ends_all);
    $display("FIGURE ref_lock_max_rate %0.2f mismatches per unlocked window over every pair, LOCK_LEVEL %0d",
             mean_all, lock_level);
    if (mean_all >= real'(lock_level) || mean_all < real'(lock_level) - MAX_RATE_MEAN_LOW)
      ref_fail(env.cycle, "mean mismatches per unlocked window",
               $sformatf("%0.1f to %0d", real'(lock_level) - MAX_RATE_MEAN_LOW, lock_level),
               $sformatf("%0.2f", mean_all));

    // every pair locks, holds to its next window end, and starts again
    track_clear_stats();
    write_reg(REG_REF_CTRL, ref_ctrl_word(1'b1, ref_window_log, lock_level, REF_LOSS_LEVEL), 4'hF, 0);
    for (int round = 0; round < MAX_RATE_ROUNDS; round++) begin
      bit done;
      start = env.cycle;
      do begin
        track_poll_state();
        track_poll_status();
        done = 1'b1;
        for (int p = 0; p < NUM_PAIRS; p++)
          if (!track_lock[p] || end_locks[p]) done = 1'b0;
        if (env.cycle - start > MAX_RATE_LOCK_WINDOWS * window_clocks())
          ref_fail(env.cycle, $sformatf("locks of round %0d", round),
                   $sformatf("every pair within %0d windows", MAX_RATE_LOCK_WINDOWS),
                   $sformatf("REF_LOCK 0x%01h", lock_field(state_word)));
      end while (!done);
      $display("REF round %0d: every pair locked and held one window end, %0.1f windows", round,
               real'(env.cycle - start) / real'(window_clocks()));
      if (env.model_state != ST_EQUALIZER)
        ref_fail(env.cycle, "training state", "3", $sformatf("%0d", env.model_state));
      ref_restart(lock_level);
    end

    total_locks = 0;
    total_run   = 0;
    total_count = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("FIGURE ref_lock_max_rate pair %0d: %0d locks in %0d unlocked window ends, %0d refused by the run alone, %0d by the count",
               p, locks_taken[p], unlocked_ends[p], refused_by_run[p], refused_by_count[p]);
      total_locks += locks_taken[p];
      total_run   += refused_by_run[p];
      total_count += refused_by_count[p];
    end
    $display("FIGURE ref_lock_max_rate %0d locks, %0d window ends refused by the run alone and %0d by the count",
             total_locks, total_run, total_count);
    if (total_run == 0)
      ref_fail(env.cycle, "unlocked window ends below LOCK_LEVEL refused by the run", "at least 1", "0");
    track_poll_status();
    expect_loss("at the end", 0);
  endtask

  // ===========================================================================
  // No lock on decisions of a clip window
  // ===========================================================================
  // Each trial restarts the reference, so every pair is unlocked, and starts
  // a rail burst on one pair so that its clip window holds the counts until
  // k counted cycles before the window end. Only 2k symbols are checked after
  // the clip window at that window end, so the pair must not lock there for
  // k up to 7, and k = 8 gives the 15 symbols that allow it.
  //
  // A burst started after a clock reaches the ADC port two enabled cycles
  // later, in cycle e. The clip window is open from e + 2, and the symbols
  // decided there update at the end of e + 3, so four counted cycles come
  // between the start and the first held update.
  localparam int CLIP_LOCK_BURST   = 2;
  localparam int CLIP_LOCK_LATENCY = 4;
  localparam int CLIP_LOCK_TRIALS  = 8;

  task test_ref_lock_after_clip();
    int     lock_level;
    longint start;
    setup_channel(30.0);
    ref_to_equalizer();
    lock_level = plusarg_int("REF_LOCK_LEVEL", REF_LOCK_LEVEL);
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, 0, 4'hF, 0);
    track_start(1'b1);
    start = env.cycle;
    while (!(track_lock[0] && track_lock[1] && track_lock[2] && track_lock[3])) begin
      track_poll_state();
      if (env.cycle - start > REF_LOCK_WINDOWS * window_clocks())
        ref_fail(env.cycle, "REF_LOCK after the equalizer entry", "0xf", $sformatf("0x%01h", lock_field(state_word)));
    end
    track_poll(2 * window_clocks());

    for (int trial = 0; trial < CLIP_LOCK_TRIALS; trial++) begin
      int     pair;
      int     k;
      int     target;
      int     ends_before;
      longint burst_cycle;
      pair = trial % NUM_PAIRS;
      k    = trial + 1;
      ref_restart(lock_level);
      target = (1 << ref_window_log) - 2 * k - 2 * CLIP_LOCK_LATENCY;
      start  = env.cycle;
      while (track_wpos[pair] != target) begin
        tick();
        if (env.cycle - start > window_clocks())
          ref_fail(env.cycle, $sformatf("WPOS of pair %0d before the burst", pair), $sformatf("%0d", target),
                   $sformatf("%0d", track_wpos[pair]));
      end
      track_held[pair]       = 0;
      track_first_held[pair] = -1;
      ends_before            = ends_seen[pair];
      burst_cycle            = env.cycle;
      env.afe.clip_burst(pair, CLIP_LOCK_BURST, env.rng_test.coin() ? 1 : -1);
      while (ends_seen[pair] == ends_before) begin
        track_poll_state();
        if (env.cycle - burst_cycle > 2 * window_clocks())
          ref_fail(env.cycle, $sformatf("window end of pair %0d after the burst", pair),
                   $sformatf("within %0d cycles", 2 * window_clocks()), "none");
      end
      $display("REF trial %0d pair %0d: burst at cycle %0d, first held update at cycle %0d, %0d held cycles, window end at cycle %0d with %0d symbols after the clip window, %0d mismatches, RUN %0d (%0d if held), lock %0d",
               trial, pair, burst_cycle, track_first_held[pair], track_held[pair], end_cycle[pair], end_clean[pair],
               end_count[pair], end_run[pair], end_held_run[pair], end_locks[pair]);

      // the window end must fall k counted cycles after the clip window, on
      // an unlocked pair that a held run would have locked
      if (track_held[pair] == 0 || end_clean[pair] != 2 * k)
        ref_fail(env.cycle, $sformatf("window end of pair %0d after its clip window", pair),
                 $sformatf("%0d symbols after it", 2 * k),
                 $sformatf("%0d symbols after %0d held cycles", end_clean[pair], track_held[pair]));
      if (end_was_locked[pair] || end_count[pair] >= lock_level || end_held_run[pair] != TRACK_RUN_FULL)
        ref_fail(env.cycle, $sformatf("window end of pair %0d after its clip window", pair),
                 $sformatf("unlocked, below %0d mismatches, held RUN 15", lock_level),
                 $sformatf("lock %0d, %0d mismatches, held RUN %0d", end_was_locked[pair], end_count[pair],
                           end_held_run[pair]));
      if (end_locks[pair] != (2 * k > TRACK_RUN_FULL - 1))
        ref_fail(env.cycle, $sformatf("lock rule of pair %0d at the window end", pair),
                 $sformatf("lock %0d", 2 * k > TRACK_RUN_FULL - 1), $sformatf("lock %0d", end_locks[pair]));

      // the design follows the rule through the next window end
      track_poll(window_clocks() + window_clocks() / 2);
      if (!track_lock[pair])
        ref_fail(env.cycle, $sformatf("lock of pair %0d one window after its clip window", pair), "1", "0");
    end
    track_poll(window_clocks());
    expect_loss("after the clip trials", 0);
  endtask

  // ===========================================================================
  // Partner-start sweep: cold start to data with the reference and readiness
  // ===========================================================================
  task test_ref_start();
    longint      entry;
    longint      locked;
    int unsigned data;
    setup_channel(100.0);
    if (plusarg_int("MASTER", 0) != 0) write_reg(REG_CTRL, CTRL_MASTER, 4'hF, 0);
    $display("REF partner start %0d, %s", env.channel.prbs_start,
             plusarg_int("MASTER", 0) != 0 ? "master" : "slave");
    wait_live();
    program_training();
    ref_program();
    ready_program(1'b1, plusarg_int("READY_FRAMES", 64), READY_MSE_RESET, 2 * DWELL_EQUALIZER);
    wait_state(ST_EQUALIZER, STATE_LIMIT);
    entry = env.cycle;
    lock_after_entry("after the equalizer entry");
    locked = env.cycle;
    wait_state(ST_DFE_EXPORT, STATE_LIMIT);
    $display("FIGURE ref_start %0d: locked after %0.1f windows, equalizer state of %0d frames",
             env.channel.prbs_start, real'(locked - entry) / real'(window_clocks()),
             (env.state_entry[ST_DFE_EXPORT] - entry) / frame_clocks());
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    run(plusarg_int("DATA_CYCLES", REF_SOAK_CYCLES));
    report_symbols(1'b1);
    read_reg(REG_STATUS, data, 0);
    if (data & (STATUS_READY_TIMEOUT | (32'hF << STATUS_REF_LOSS_LSB)))
      ref_fail(env.cycle, "STATUS after the soak", "READY_TIMEOUT and REF_LOSS clear", $sformatf("0x%08h", data));
  endtask

  task run_ref_test();
    ref_window_log = REF_WINDOW;
    trace_on       = $test$plusargs("REF_TRACE");
    trace_next_mse = 0;
    foreach (trace_wpos[p]) trace_wpos[p] = 0;
    case (test_name)
      "ref_lock":       test_ref_lock();
      "ref_jump":       test_ref_jump();
      "ref_wrong_poly": test_ref_wrong_poly();
      "ref_retrain":    test_ref_retrain();
      "ref_soft_reset": test_ref_soft_reset();
      "ref_clip":       test_ref_clip();
      "ready_late":     test_ready_late();
      "ready_never":    test_ready_never();
      "ready_export":   test_ready_export();
      "gate_step":      test_gate_step();
      "ref_start":      test_ref_start();
      "ref_lock_max_rate":  test_ref_lock_max_rate();
      "ref_lock_after_clip": test_ref_lock_after_clip();
      default: ;
    endcase
    ref_finish();
  endtask
