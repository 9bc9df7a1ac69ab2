// =============================================================================
// apd_test_access.svh : COEF_DATA access pending at a restore's start
// =============================================================================

  // ===========================================================================
  // Saved set against the model's coefficients
  // ===========================================================================
  localparam int ACCESS_DWELL       = 40;
  localparam int ACCESS_WRITE_VALUE = 1234;
  localparam int ACCESS_REPORTS     = 5;

  // Every lane is visited at every frame phase through the store's own lane
  // map, which takes the phase from the model's enabled cycle. The cycle is
  // set for the visit and put back, and nothing else reads it meanwhile.
  // With a tap given, only its value is looked up.
  function int saved_mismatches(int bank, output int saved_value, input int pair_only = -1,
                                input int tap_only = -1);
    apd_model_pkg::apd_model model;
    int cls;
    int pair;
    int path;
    int tap;
    int expected;
    int base;
    int mismatches;
    model       = env.sb.model;
    base        = model.cycle;
    mismatches  = 0;
    saved_value = 0;
    for (int phase = 0; phase < FRAME_CYCLES; phase++) begin
      model.cycle = (base & ~(FRAME_CYCLES - 1)) + phase;
      for (int l = 0; l < model.store.num_lanes; l++) begin
        if (!model.store.lane_tap(l, cls, pair, path, tap)) continue;
        expected = int'(apd_model_pkg::sat_signed(longint'(model.store.field[bank][l][phase]),
                                                  model.stored_width(cls, tap)));
        if (tap_only >= 0) begin
          if (cls == CLASS_ECHO && pair == pair_only && tap == tap_only) saved_value = expected;
        end else if (model.get_coef(cls, pair, path, tap) != expected) begin
          if (mismatches < ACCESS_REPORTS)
            $display("RESTORED class %0d pair %0d path %0d tap %0d: saved %0d, model %0d", cls, pair,
                     path, tap, expected, model.get_coef(cls, pair, path, tap));
          mismatches++;
        end
      end
    end
    model.cycle = base;
    return mismatches;
  endfunction

  function int saved_tap(int bank, int pair, int tap);
    int value;
    void'(saved_mismatches(bank, value, pair, tap));
    return value;
  endfunction

  // ===========================================================================
  // One restore with a COEF_DATA access whose access phase begins at offset
  // ===========================================================================
  // The restore's start boundary B is taken two frames after the boundary
  // that the sequence waits for. The CMD write completes two clock cycles
  // before the access phase, which begins offset clock cycles from B. The
  // dense-echo tap is the one its lane reads in the enabled cycle B - 2, so
  // the engine's slot for an access begun early enough ends in the clock of
  // B. Returns 1 when the model's slot ended there.
  task access_at_restore(int mode, int pair, bit write, int offset, output bit hit);
    apd_model_pkg::apd_model model;
    apd_apb_txn  command;
    apd_apb_txn  access;
    apd_apb_txn  next_read;
    int          period;
    int          tap;
    int          saved;
    int          written;
    int          ended;
    int          value;
    int          mismatches;
    int          last_enabled;
    bit          compared;
    string       kind;
    string       slot;
    longint      boundary_enabled;
    longint      boundary;
    longint      last_boundary;
    longint      start;
    model  = env.sb.model;
    period = 1 << mode;
    tap    = BLOCK_TAPS * env.rng_test.range(0, echo_taps / BLOCK_TAPS - 1) +
             2 * model.access_phase(CLASS_ECHO, FRAME_CYCLES - 3) + env.rng_test.range(0, 1);
    saved  = saved_tap(mode, pair, tap);

    // The tap is moved off its saved value before a read, so that the
    // restore shows in it. A write stores a third value.
    written = saved + ((saved < 0) ? ACCESS_WRITE_VALUE : -ACCESS_WRITE_VALUE);
    if (!write) write_coef(CLASS_ECHO, pair, 0, tap, written, 0);
    written = saved + ((saved < 0) ? 2 * ACCESS_WRITE_VALUE : -2 * ACCESS_WRITE_VALUE);
    written = int'(apd_model_pkg::sat_signed(longint'(written), model.stored_width(CLASS_ECHO, tap)));
    if (written == saved)
      env.sb.fail(env.cycle, "written value of the write variant", "off the saved value", "equal");
    write_reg(REG_COEF_ADDR, coef_address(CLASS_ECHO, pair, 0, tap), 4'hF, 0);

    // boundary reference
    start = env.cycle;
    do begin
      last_enabled = model.cycle;
      tick();
      if (env.cycle - start > 2 * FRAME_CYCLES * period)
        env.sb.fail(env.cycle, "frame boundary ahead of the restore", "within two frames", "not seen");
    end while (!(model.cycle != last_enabled && model.phi() == 0));
    boundary_enabled = model.cycle - 1 + 2 * FRAME_CYCLES;
    boundary         = env.cycle - 1 + 2 * FRAME_CYCLES * period;
    last_boundary    = boundary + FRAME_CYCLES * model.store.frames() * period;

    // CMD and the access, queued together
    while (env.cycle < boundary + offset - 4) tick();
    command = new(1'b1, REG_CMD, CMD_GO | ST_RETRAIN, 4'hF, 3'(env.rng_test.range(0, 7)), 0);
    access  = new(write, REG_COEF_DATA, written, 4'hF, 3'(env.rng_test.range(0, 7)), 1);
    ended   = model.store.accesses_ended;
    env.apb.push(command);
    env.apb.push(access);
    value = saved;
    while (!access.done) begin
      tick();
      if (env.cycle == boundary + 1) value = model.get_coef(CLASS_ECHO, pair, 0, tap);
    end
    hit  = model.access_finish == boundary_enabled;
    kind = write ? "write" : "read";
    slot = hit ? "ends at B" : ((model.access_finish < 0) ? "not reached" : "elsewhere");
    $display("ACCESS %s offset %0d: tap %0d of pair %0d, access phase from cycle %0d, PREADY in cycle %0d (B %0d) with PSLVERR %0d, slot %s",
             kind, offset, tap, pair, access.access_cycle, access.end_cycle, boundary, access.err, slot);

    // state 6 and the restore taken at B
    if (env.state_entry[ST_RETRAIN] != boundary || !model.store.restoring)
      env.sb.fail(env.cycle, "restore start", $sformatf("boundary cycle %0d", boundary),
                  $sformatf("state 6 entered in cycle %0d, restoring %0d", env.state_entry[ST_RETRAIN],
                            model.store.restoring));
    if (access.access_cycle != boundary + offset)
      env.sb.fail(env.cycle, "access phase of the COEF_DATA access", $sformatf("%0d", boundary + offset),
                  $sformatf("%0d", access.access_cycle));

    // pending at B: PSLVERR in the restore's first clock
    if (offset <= 0 && access.end_cycle != boundary + 1)
      env.sb.fail(env.cycle, "PREADY cycle of the access pending at the restore's start",
                  $sformatf("%0d", boundary + 1), $sformatf("%0d", access.end_cycle));
    if (model.store.accesses_ended != ended + ((offset <= 0) ? 1 : 0))
      env.sb.fail(env.cycle, "COEF_DATA accesses ended by the restore", $sformatf("%0d", (offset <= 0) ? 1 : 0),
                  $sformatf("%0d", model.store.accesses_ended - ended));
    if (write && hit && value != written)
      env.sb.fail(env.cycle, "tap after the write made in the clock of B", $sformatf("%0d", written),
                  $sformatf("%0d", value));

    // The next read is set up in the clock after the last boundary. The last
    // writes of the restore land two enabled cycles after that boundary, and
    // the first updates after it a cycle later, so the model's set is
    // compared with the saved one in between.
    while (env.cycle < last_boundary) tick();
    if (!model.store.restoring)
      env.sb.fail(env.cycle, "restore in its last boundary cycle", "running", "completed");
    next_read = new(1'b0, REG_COEF_DATA, 0, 4'h0, 3'(env.rng_test.range(0, 7)), 0);
    env.apb.push(next_read);
    tick();
    if (model.store.restoring || model.store.restore_abort)
      env.sb.fail(env.cycle, "restore after its last boundary", "completed",
                  $sformatf("restoring %0d, aborted %0d", model.store.restoring, model.store.restore_abort));
    last_enabled = model.cycle;
    compared     = 1'b0;
    forever begin
      if (!compared && model.cycle == last_enabled + 2) begin
        mismatches = saved_mismatches(mode, value);
        if (mismatches != 0)
          env.sb.fail(env.cycle, "model coefficients two enabled cycles after the restore", "the saved set",
                      $sformatf("%0d differ", mismatches));
        compared = 1'b1;
      end
      if (next_read.done && compared) break;
      tick();
    end
    if (next_read.access_cycle != last_boundary + 2)
      env.sb.fail(env.cycle, "access phase of the read after the restore", $sformatf("%0d", last_boundary + 2),
                  $sformatf("%0d", next_read.access_cycle));
    expect_field($sformatf("dense-echo tap %0d of pair %0d read after the restore", tap, pair),
                 next_read.rdata, saved);
    wait_state(ST_DATA, 8 * (ACCESS_DWELL + 2) * period);
  endtask

  // ===========================================================================
  // Sweep of the access phase over the cycles around the restore's start
  // ===========================================================================
  // The slot of the swept tap is in enabled cycle B - 2, 2 period clock
  // cycles before B, and an access is served at least two clock cycles after
  // its access phase begins, so the slot ends in the clock of B for the first
  // three offsets. The fourth waits for the next slot, offsets -1 and 0
  // begin before B and offset 1 begins while the restore runs. The write
  // variant runs the first four offsets.
  task test_restore_access();
    int mode;
    int pair;
    int first;
    int read_hits;
    int write_hits;
    int offsets [$];
    bit hit;
    mode  = plusarg_int("MODE", MODE_10G);
    first = -(2 * (1 << mode) + 4);
    setup_channel(20.0);
    write_reg(REG_CTRL, mode << CTRL_MODE_LSB, 4'hF, 0);
    wait_live();
    for (int c = CLASS_ECHO; c <= CLASS_FEXT; c++) write_reg(REG_STEP + 4 * c, RESTART_STEP, 4'hF, 0);
    restart_adapt();
    save_bank(mode);
    write_reg(REG_RETRAIN_CTRL, (ACCESS_DWELL << RETRAIN_DWELL_LSB) | mode, 4'hF, 0);

    read_hits  = 0;
    write_hits = 0;
    for (int k = 0; k < 4; k++) offsets.push_back(first + k);
    for (int offset = -1; offset <= 1; offset++) if (offset >= first + 4) offsets.push_back(offset);
    foreach (offsets[i]) begin
      pair = env.rng_test.range(0, NUM_PAIRS - 1);
      access_at_restore(mode, pair, 1'b0, offsets[i], hit);
      read_hits += hit;
    end
    for (int i = 0; i < 4; i++) begin
      pair = env.rng_test.range(0, NUM_PAIRS - 1);
      access_at_restore(mode, pair, 1'b1, offsets[i], hit);
      write_hits += hit;
    end
    $display("ACCESS slot ending at the restore's start: %0d reads, %0d writes", read_hits, write_hits);
    if (read_hits != 3 || write_hits != 3)
      env.sb.fail(env.cycle, "accesses whose slot ends at the restore's start", "3 reads and 3 writes",
                  $sformatf("%0d reads and %0d writes", read_hits, write_hits));
  endtask
