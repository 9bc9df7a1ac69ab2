// =============================================================================
// apd_test_random.svh : constrained-random and cover-point tests
// =============================================================================

// =============================================================================
// Random batch descriptor
// =============================================================================
typedef enum int {
  BATCH_COMMAND,
  BATCH_SCHEDULE,
  BATCH_HARD_RESET,
  BATCH_SOFT_RESET,
  BATCH_REGISTER,
  BATCH_COEF,
  BATCH_SAVE,
  BATCH_RETRAIN,
  BATCH_MODE,
  BATCH_DESKEW,
  BATCH_LANE_MAP,
  BATCH_DWELL,
  BATCH_STATUS,
  BATCH_CLIP,
  BATCH_IDLE
} batch_kind_e;

// One randomize() per batch. The payload of a batch (register data, tap
// values) is drawn from the test's own pool, because randomize() is slow.
class apd_random_batch;
  rand int unsigned draw;
  rand int unsigned target;
  rand int unsigned gap;
  rand int unsigned accesses;
  rand int unsigned reset_cycles;
  rand int unsigned mode;
  rand int unsigned dwell;
  rand bit          by_schedule;
  rand bit          freeze;

  batch_kind_e      kind;

  constraint c_draw {draw < 100;}
  constraint c_target {target <= 7;}
  constraint c_gap {gap <= 400;}
  constraint c_accesses {accesses inside {[1 : 8]};}
  constraint c_reset {reset_cycles inside {[1 : 6]};}
  constraint c_mode {mode <= 3;}
  constraint c_dwell {dwell inside {[1 : 24]};}

  function new(longint seed);
    srandom(apd_rng::seed_of(seed, 11));
  endfunction

  // weights of the kinds, in percent
  function void post_randomize();
    if (draw < 12) kind = BATCH_COMMAND;
    else if (draw < 22) kind = BATCH_SCHEDULE;
    else if (draw < 27) kind = BATCH_HARD_RESET;
    else if (draw < 33) kind = BATCH_SOFT_RESET;
    else if (draw < 47) kind = BATCH_REGISTER;
    else if (draw < 56) kind = BATCH_COEF;
    else if (draw < 61) kind = BATCH_SAVE;
    else if (draw < 67) kind = BATCH_RETRAIN;
    else if (draw < 71) kind = BATCH_MODE;
    else if (draw < 75) kind = BATCH_DESKEW;
    else if (draw < 79) kind = BATCH_LANE_MAP;
    else if (draw < 86) kind = BATCH_DWELL;
    else if (draw < 91) kind = BATCH_STATUS;
    else if (draw < 94) kind = BATCH_CLIP;
    else kind = BATCH_IDLE;
  endfunction
endclass

// =============================================================================
// Tests
// =============================================================================
class apd_test_random extends apd_test;
  localparam int BATCHES        = 240;
  localparam int REQUEST_LIMIT  = 4096;
  localparam int SAT_RUN_CYCLES = 600;
  localparam int CLIP_LONG      = 66000;
  // cycles from the last rail conversion to its count in CLIP_COUNT
  localparam int CLIP_SETTLE    = 200;

  // the 24 permutations of four lanes, lane 0 in bits 1:0
  localparam bit [7:0] PERMUTATIONS[24] = '{
      8'h1B, 8'h1E, 8'h27, 8'h2D, 8'h36, 8'h39, 8'h4B, 8'h4E, 8'h63, 8'h6C, 8'h72, 8'h78,
      8'h87, 8'h8D, 8'h93, 8'h9C, 8'hB1, 8'hB4, 8'hC6, 8'hC9, 8'hD2, 8'hD8, 8'hE1, 8'hE4
  };

  apd_random_batch batch;
  bit              trace;
  int              skip_kinds;
  int              deskew_max;
  int              hard_resets [8];
  int              soft_resets [8];
  int              entries     [8];

  function new(virtual apd_if vif, string test_name, longint seed, int echo_taps, int next_taps);
    super.new(vif, test_name, seed, echo_taps, next_taps);
    batch = new(seed);
    trace = $test$plusargs("TRACE");
    // kinds left out and the largest DESKEW field, to narrow down a failure
    skip_kinds = plusarg_int("SKIP_KINDS", 0);
    deskew_max = plusarg_int("DESKEW_MAX", 31);
    foreach (hard_resets[s]) hard_resets[s] = 0;
    foreach (soft_resets[s]) soft_resets[s] = 0;
    foreach (entries[s]) entries[s] = 0;
  endfunction

  task run_selected();
    init_pins();
    case (test_name)
      "random":     test_random();
      "cover_seq":  test_cover_seq();
      "cover_sat":  test_cover_sat();
      "cover_clip": test_cover_clip();
      "cover_tim":  test_cover_tim();
      default: begin
        run_test();
        return;
      end
    endcase
    env.sb.summary();
  endtask

  // ===========================================================================
  // Traced accesses of the random test
  // ===========================================================================
  task trace_write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF, int expect_err = -1);
    write_reg(addr, data, strb, expect_err);
    if (trace)
      $display("APB cycle %0d state %0d write 0x%03h 0x%08h strobe %b", env.cycle, env.model_state,
               addr, data, strb);
  endtask

  task trace_read(int unsigned addr, output int unsigned data, input int expect_err = -1);
    read_reg(addr, data, expect_err);
    if (trace)
      $display("APB cycle %0d state %0d read 0x%03h 0x%08h", env.cycle, env.model_state, addr, data);
  endtask

  // ===========================================================================
  // Sequencer requests
  // ===========================================================================
  // command written, then the boundary that takes it
  task command_state(int state);
    longint start;
    write_reg(REG_CMD, CMD_GO | state, 4'hF, 0);
    start = env.cycle;
    while (env.sb.model.cmd_go) begin
      tick();
      if (env.cycle - start > REQUEST_LIMIT)
        env.sb.fail(env.cycle, $sformatf("command for state %0d", state), "taken", "pending");
    end
  endtask

  // schedule a number of symbols ahead, then the boundary that takes it
  task schedule_state(int state, int symbols);
    longint start;
    write_reg(REG_SCHED_SYMBOL, env.sb.model.symbol_count + symbols, 4'hF, 0);
    write_reg(REG_SCHED_CTRL, SCHED_ARMED | state, 4'hF, 0);
    start = env.cycle;
    while (env.sb.model.sched_armed) begin
      tick();
      if (env.cycle - start > REQUEST_LIMIT + 8 * symbols)
        env.sb.fail(env.cycle, $sformatf("schedule for state %0d", state), "taken", "armed");
    end
  endtask

  task expect_state(string what, int state);
    if (env.model_state != state)
      env.sb.fail(env.cycle, what, $sformatf("state %0d", state), $sformatf("state %0d", env.model_state));
  endtask

  // the clock after an enabled cycle that ended a frame
  task wait_boundary();
    longint start;
    start = env.cycle;
    do begin
      tick();
      if (env.cycle - start > REQUEST_LIMIT)
        env.sb.fail(env.cycle, "frame boundary", "within the limit", "none");
    end while (!(env.out_strobe && env.sb.model.running() && env.sb.model.frame_phase() == 0));
  endtask

  // a bank of the active mode saved from the running block
  task save_active_bank();
    start_save();
    wait_store_idle("save");
  endtask

  // ===========================================================================
  // Resets with an access in the first cycle after them
  // ===========================================================================
  function int unsigned random_read_addr();
    int index;
    index = env.rng_test.range(0, env.regmap.regs.size() - 1);
    return env.regmap.regs[index].addr;
  endfunction

  task hard_reset_access(int cycles);
    apd_apb_txn first;
    hard_resets[env.model_state]++;
    env.hard_reset(cycles);
    first = new(1'b0, random_read_addr(), 0, 4'h0, 3'b000, -1);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != env.reset_release_cycle + 1)
      env.sb.fail(first.end_cycle, "setup phase of the first access after hard reset",
                  $sformatf("cycle %0d", env.reset_release_cycle),
                  $sformatf("cycle %0d", first.access_cycle - 1));
  endtask

  task soft_reset_access(int hold_cycles);
    int unsigned ctrl;
    apd_apb_txn  first;
    apd_apb_txn  release_txn;
    soft_resets[env.model_state]++;
    ctrl = env.sb.model.ctrl_word() & ~CTRL_SOFT_RST;
    write_reg(REG_CTRL, ctrl | CTRL_SOFT_RST, 4'h1, 0);
    run(hold_cycles);
    release_txn = new(1'b1, REG_CTRL, ctrl, 4'h1, 3'b000, 0);
    first       = new(1'b0, random_read_addr(), 0, 4'h0, 3'b000, -1);
    env.apb.push(release_txn);
    env.apb.push(first);
    while (!first.done) tick();
    if (first.access_cycle != release_txn.end_cycle + 2)
      env.sb.fail(first.end_cycle, "setup phase of the first access after soft reset",
                  $sformatf("cycle %0d", release_txn.end_cycle + 1),
                  $sformatf("cycle %0d", first.access_cycle - 1));
  endtask

  // ===========================================================================
  // Register and coefficient traffic
  // ===========================================================================
  // Requests that start long runs of their own (soft reset, mode, command,
  // schedule, save, placer) have their own batches, so their bits are held here.
  function int unsigned writable_data(int unsigned addr, int unsigned data);
    case (addr)
      REG_CMD:         return data & ~CMD_GO;
      REG_SCHED_CTRL:  return data & ~SCHED_ARMED;
      REG_STORE_CMD:   return data & ~SAVE_GO;
      REG_PLACER_CTRL: return data & ~PLACER_ENABLE;
      REG_TIM_CTRL:    return data & ~TIM_ENABLE;
      default:         return data;
    endcase
  endfunction

  task random_register();
    reg_desc_t   desc;
    int unsigned data;
    int unsigned wdata;
    desc = env.regmap.regs[env.rng_test.range(0, env.regmap.regs.size() - 1)];
    if (desc.access == ACC_COEF || desc.addr == REG_CTRL) begin
      trace_read(REG_STATE, data);
      return;
    end
    if (desc.access == ACC_RW && env.rng_test.coin()) begin
      wdata = writable_data(desc.addr, 32'(env.rng_test.next()));
      if (desc.addr >= REG_DWELL && desc.addr < REG_DWELL + 24) wdata &= 32'h3F;
      trace_write(desc.addr, wdata, 4'(env.rng_test.range(0, 15)));
    end else if (desc.access == ACC_RO && env.rng_test.range(0, 7) == 0) begin
      trace_write(desc.addr, 32'(env.rng_test.next()), 4'hF, 1);
    end
    trace_read(desc.addr, data);
    if (env.rng_test.range(0, 15) == 0) trace_read(12'h400 + 4 * env.rng_test.range(0, 255), data, 1);
  endtask

  function void random_tap(output int cls, output int pair, output int path, output int tap);
    cls  = env.rng_test.range(CLASS_ECHO, CLASS_FEXT);
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    path = (cls == CLASS_NEXT || cls == CLASS_FEXT) ? env.rng_test.range(0, OTHER_PAIRS - 1) : 0;
    case (cls)
      CLASS_ECHO:   tap = env.rng_test.range(0, echo_taps + 2);
      CLASS_NEXT:   tap = env.rng_test.range(0, next_taps + 2);
      CLASS_FFE:    tap = env.rng_test.range(0, FFE_TAPS);
      CLASS_DFE:    tap = env.rng_test.range(0, DFE_TAPS + 1);
      CLASS_WINDOW: tap = WIN_TAP_STRIDE_ENV * env.rng_test.range(0, WIN_ENGINES) + env.rng_test.range(0, WIN_TAPS);
      default:      tap = env.rng_test.range(0, FEXT_TAPS);
    endcase
  endfunction

  // limits and mid-range values, the model decides PSLVERR and the data
  task random_coef(int accesses);
    for (int i = 0; i < accesses; i++) begin
      int cls;
      int pair;
      int path;
      int tap;
      int value;
      random_tap(cls, pair, path, tap);
      trace_write(REG_COEF_ADDR, coef_address(cls, pair, path, tap));
      if (env.rng_test.coin()) begin
        case (env.rng_test.range(0, 3))
          0:       value = 32'h7FFF_FFFF;
          1:       value = 32'h8000_0000;
          default: value = env.rng_test.range(-(1 << 14), (1 << 14) - 1);
        endcase
        trace_write(REG_COEF_DATA, value);
      end
      trace_read(REG_COEF_DATA, value);
    end
  endtask

  task random_dwells(int frames);
    for (int s = ST_SILENT; s <= ST_DATA; s++)
      trace_write(REG_DWELL + 4 * s, (s == ST_DATA) ? 0 : env.rng_test.range(1, frames));
  endtask

  task random_status();
    case (env.rng_test.range(0, 3))
      0: trace_write(REG_STATUS, 32'(env.rng_test.next()), 4'(env.rng_test.range(0, 15)));
      1: trace_write(REG_STORE_STATUS, 32'(env.rng_test.next()), 4'(env.rng_test.range(0, 15)));
      2: trace_write(win_status_reg(env.rng_test.range(0, NUM_PAIRS - 1)), 32'(env.rng_test.next()));
      default: trace_write(REG_TIM_STATUS, 32'(env.rng_test.next()));
    endcase
  endtask

  // ===========================================================================
  // Random test
  // ===========================================================================
  task run_batch();
    int unsigned data;
    case (batch.kind)
      BATCH_COMMAND: trace_write(REG_CMD, CMD_GO | batch.target);
      BATCH_SCHEDULE: begin
        trace_write(REG_SCHED_SYMBOL, env.sb.model.symbol_count + 2 * batch.gap);
        trace_write(REG_SCHED_CTRL, SCHED_ARMED | batch.target);
      end
      BATCH_HARD_RESET: begin
        hard_reset_access(batch.reset_cycles);
        if (batch.dwell > 4) begin
          random_dwells(batch.dwell);
          if (batch.by_schedule) trace_write(REG_STEP + 4 * CLASS_ECHO, step_word(2, 6));
        end
      end
      BATCH_SOFT_RESET: soft_reset_access(batch.reset_cycles * 4);
      BATCH_REGISTER: for (int i = 0; i < batch.accesses; i++) random_register();
      BATCH_COEF: random_coef(batch.accesses);
      BATCH_SAVE: begin
        trace_write(REG_STORE_CMD, SAVE_GO, 4'h8);
        // a save withdrawn before its boundary now and then
        if (batch.accesses == 1) trace_write(REG_STORE_CMD, 0, 4'h8);
      end
      BATCH_RETRAIN: begin
        // the bank of the active mode is the one a save has filled
        data = (batch.mode == 3 && batch.freeze) ? env.sb.model.mode_active : batch.mode;
        trace_write(REG_RETRAIN_CTRL, ((batch.dwell - 1) << RETRAIN_DWELL_LSB) | data);
        if (batch.by_schedule) begin
          trace_write(REG_SCHED_SYMBOL, env.sb.model.symbol_count + 2 * batch.gap);
          trace_write(REG_SCHED_CTRL, SCHED_ARMED | ST_RETRAIN);
        end else begin
          trace_write(REG_CMD, CMD_GO | ST_RETRAIN);
        end
      end
      BATCH_MODE: begin
        // 10G most of the time, so the slow cadences do not take the run
        data = (batch.mode == 0 || env.sb.model.mode_select != 0) ? 0 : batch.mode;
        trace_write(REG_CTRL, (batch.freeze ? CTRL_FREEZE : 0) | (data << CTRL_MODE_LSB), 4'h1);
      end
      BATCH_DESKEW: begin
        data = 0;
        for (int p = 0; p < NUM_PAIRS; p++) data |= env.rng_test.range(0, deskew_max) << (8 * p);
        trace_write(REG_DESKEW, data, 4'(env.rng_test.range(1, 15)));
      end
      BATCH_LANE_MAP:
        if (batch.by_schedule) trace_write(REG_LANE_MAP, 32'(env.rng_test.range(0, 255)));
        else trace_write(REG_LANE_MAP, PERMUTATIONS[env.rng_test.range(0, 23)]);
      BATCH_DWELL: random_dwells(batch.dwell);
      BATCH_STATUS: random_status();
      BATCH_CLIP: env.afe.clip_burst(env.rng_test.range(0, NUM_PAIRS - 1), env.rng_test.range(1, 40),
                                     env.rng_test.coin() ? 1 : -1);
      default: ;
    endcase
    run(batch.gap);
  endtask

  task test_random();
    int batches;
    int unsigned data;
    batches = plusarg_int("BATCHES", BATCHES);
    setup_channel(env.rng_test.range(5, 100));
    env.follow_lanes = 1'b1;
    wait_live();
    program_training();
    random_dwells(12);
    write_reg(REG_CLIP_WINDOW, 32);

    for (int i = 0; i < batches; i++) begin
      int state_before;
      if (!batch.randomize()) env.sb.fail(env.cycle, "batch randomize()", "success", "refused");
      if (skip_kinds[batch.kind]) batch.kind = BATCH_IDLE;
      state_before = env.model_state;
      if (trace) $display("BATCH %0d cycle %0d state %0d kind %s", i, env.cycle, env.model_state, batch.kind.name());
      run_batch();
      entries[env.model_state] += (env.model_state != state_before);
    end

    // every register read back against the model at the end
    wait_live();
    foreach (env.regmap.regs[i])
      if (env.regmap.regs[i].access != ACC_COEF) read_reg(env.regmap.regs[i].addr, data, 0);
    $display("RANDOM %0d batches in %0d cycles", batches, env.cycle);
    for (int s = ST_SILENT; s <= ST_RETRAIN; s++)
      $display("RANDOM state %0d: %0d entries, %0d hard resets, %0d soft resets", s, entries[s],
               hard_resets[s], soft_resets[s]);
  endtask

  // ===========================================================================
  // Sequencer cover test: entries, resets in every state, meeting requests
  // ===========================================================================
  task test_cover_seq();
    int unsigned data;
    setup_channel(30.0);
    env.follow_lanes = 1'b1;
    wait_live();
    program_training();
    write_reg(REG_OFFSET_CTRL, 15);

    // dwell expiry into states 1 to 5
    for (int s = ST_SILENT; s <= ST_DFE_EXPORT; s++) write_reg(REG_DWELL + 4 * s, 6 + 2 * s);
    wait_state(ST_DATA, STATE_LIMIT);
    run(200);

    // a bank for state 6, then retrain back to data by its dwell
    save_active_bank();
    write_reg(REG_RETRAIN_CTRL, (4 << RETRAIN_DWELL_LSB) | MODE_10G, 4'hF, 0);
    command_state(ST_RETRAIN);
    expect_state("state after a command for state 6", ST_RETRAIN);
    wait_state(ST_DATA, REQUEST_LIMIT);

    // command into every state, then a soft reset in it
    for (int s = ST_SILENT; s <= ST_RETRAIN; s++) begin
      for (int d = ST_SILENT; d <= ST_DFE_EXPORT; d++) write_reg(REG_DWELL + 4 * d, 40);
      command_state(s);
      expect_state("state after a command", s);
      run(env.rng_test.range(0, 40));
      soft_reset_access(env.rng_test.range(1, 12));
      wait_live();
    end

    // schedule into every state, then a hard reset in it
    for (int s = ST_SILENT; s <= ST_RETRAIN; s++) begin
      for (int d = ST_SILENT; d <= ST_DFE_EXPORT; d++) write_reg(REG_DWELL + 4 * d, 40);
      if (s == ST_RETRAIN) begin
        save_active_bank();
        write_reg(REG_RETRAIN_CTRL, MODE_10G, 4'hF, 0);
      end
      schedule_state(s, 2 * env.rng_test.range(0, 40));
      expect_state("state after a schedule", s);
      run(env.rng_test.range(0, 40));
      hard_reset_access(env.rng_test.range(1, 6));
      wait_live();
      program_training();
    end

    cover_meeting_requests();
    cover_mode_outside_silent();
    cover_deskew_lanes();
    $display("COVER_SEQ hard resets per state %0d %0d %0d %0d %0d %0d %0d", hard_resets[0], hard_resets[1],
             hard_resets[2], hard_resets[3], hard_resets[4], hard_resets[5], hard_resets[6]);
    $display("COVER_SEQ soft resets per state %0d %0d %0d %0d %0d %0d %0d", soft_resets[0], soft_resets[1],
             soft_resets[2], soft_resets[3], soft_resets[4], soft_resets[5], soft_resets[6]);
    for (int s = ST_SILENT; s <= ST_RETRAIN; s++)
      if (hard_resets[s] == 0 || soft_resets[s] == 0)
        env.sb.fail(env.cycle, $sformatf("resets in state %0d", s), "hard and soft", "missing");
    read_reg(REG_STATUS, data, 0);
  endtask

  // Command, schedule and dwell expiry due at one boundary, and a SCHED_CTRL
  // write in the cycle a schedule is taken. The writes are placed at every
  // phase of the frame, so the meeting cycle needs no pipeline figure.
  task cover_meeting_requests();
    int unsigned data;
    int          dwell;
    int          state;
    apd_apb_txn  schedule_txn;
    apd_apb_txn  command_txn;
    write_reg(REG_SCHED_SYMBOL, 0, 4'hF, 0);
    dwell = 6;
    for (int phase = 0; phase < FRAME_CYCLES; phase++) begin
      state = ST_ECHO + phase % 3;
      write_reg(REG_DWELL + 4 * state, dwell, 4'hF, 0);
      command_state(state);
      // the clock after the boundary one frame ahead of the expiry
      while (env.sb.model.frames_in_state < dwell - 1) tick();
      run(phase);
      schedule_txn = new(1'b1, REG_SCHED_CTRL, SCHED_ARMED | ST_XTALK, 4'hF);
      command_txn  = new(1'b1, REG_CMD, CMD_GO | ST_ECHO, 4'hF);
      env.apb.push(schedule_txn);
      env.apb.push(command_txn);
      run(3 * FRAME_CYCLES);
      command_state(ST_SILENT);
    end

    // SCHED_CTRL written back to back over two frames, from every phase
    for (int phase = 0; phase < FRAME_CYCLES; phase++) begin
      command_state(ST_ECHO);
      wait_boundary();
      run(phase);
      for (int i = 0; i < FRAME_CYCLES; i++) write_reg(REG_SCHED_CTRL, SCHED_ARMED | ST_ECHO, 4'hF, 0);
      run(2 * FRAME_CYCLES);
    end
    read_reg(REG_SCHED_CTRL, data, 0);
  endtask

  // CTRL.MODE written with a new value outside the silent state, taken in silent
  task cover_mode_outside_silent();
    int unsigned data;
    command_state(ST_ECHO);
    write_reg(REG_CTRL, MODE_5G << CTRL_MODE_LSB, 4'h1, 0);
    run(4 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
    command_state(ST_SILENT);
    run(8 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
    write_reg(REG_CTRL, MODE_10G << CTRL_MODE_LSB, 4'h1, 0);
    command_state(ST_SILENT);
    run(8 * FRAME_CYCLES);
    read_reg(REG_STATE, data, 0);
  endtask

  // every DESKEW value and every lane permutation held over a frame boundary
  task cover_deskew_lanes();
    int unsigned data;
    command_state(ST_EQUALIZER);
    for (int value = 0; value < 32; value++) begin
      int pair;
      pair = value % NUM_PAIRS;
      write_reg(REG_DESKEW, 32'(value) << (8 * pair), 4'(1 << pair), 0);
      run(2 * FRAME_CYCLES);
      read_reg(REG_DESKEW, data, 0);
    end
    write_reg(REG_DESKEW, 0, 4'hF, 0);
    foreach (PERMUTATIONS[i]) begin
      write_reg(REG_LANE_MAP, PERMUTATIONS[i], 4'h1, 0);
      run(2 * FRAME_CYCLES);
      read_reg(REG_LANE_MAP, data, 0);
    end
    run(4 * FRAME_CYCLES);
  endtask

  // ===========================================================================
  // Saturation cover test: every class pushed into its limits by the LMS
  // ===========================================================================
  // Taps of one class are written to alternate limits with a large step, so
  // that updates clamp in both directions, and cleared again afterwards so
  // that the next class saturates on its own.
  task class_limits(int cls, bit clear);
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      for (int i = 0; i < 4; i++) begin
        int path;
        int tap;
        int value;
        path = (cls == CLASS_NEXT || cls == CLASS_FEXT) ? i % OTHER_PAIRS : 0;
        case (cls)
          CLASS_ECHO:   tap = 3 + 5 * i;
          CLASS_NEXT:   tap = 2 + 3 * i;
          CLASS_FFE:    tap = 2 + 5 * i;
          CLASS_DFE:    tap = 1 + 3 * i;
          CLASS_WINDOW: tap = WIN_TAP_STRIDE_ENV * i + 4 + 5 * i;
          default:      tap = 1 + 4 * i;
        endcase
        value = clear ? 0 : (((pair + i) % 2 == 0) ? 32'h7FFF_FFFF : 32'h8000_0000);
        write_coef(cls, pair, path, tap, value, 0);
      end
  endtask

  task saturate_class(int cls, int state);
    int unsigned data;
    write_reg(REG_STEP + 4 * cls, step_word(0, 0), 4'hF, 0);
    if (env.model_state != state) command_state(state);
    write_reg(REG_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
    class_limits(cls, 1'b0);
    run(SAT_RUN_CYCLES);
    read_reg(REG_STATUS, data, 0);
    $display("SAT class %0d in state %0d: STATUS 0x%08h", cls, state, data);
    if (!data[STATUS_SAT_LSB + cls])
      env.sb.fail(env.cycle, $sformatf("STATUS.SAT of class %0d", cls), "1", "0");
    class_limits(cls, 1'b1);
    write_reg(REG_STEP + 4 * cls, step_word(8, 12), 4'hF, 0);
    run(4 * FRAME_CYCLES);
  endtask

  // DAC words at the rails for a number of cycles. The words go to the pins
  // and to the model alike, and the channel keeps its own, since only the
  // regressor quantizer is of interest.
  task run_dac_rails(int cycles);
    repeat (cycles) begin
      tick();
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          env.dac[p][l] = env.rng_test.coin() ? DAC_MAX : DAC_MIN;
          vif.dac[p][l] <= DAC_W'(env.dac[p][l]);
        end
    end
  endtask

  task test_cover_sat();
    setup_channel(30.0);
    wait_live();

    // offset loop at shift 0 and the regressor quantizer at both rails
    write_reg(REG_OFFSET_CTRL, 0);
    saturate_class(CLASS_ECHO, ST_ECHO);
    run_dac_rails(400);
    write_reg(REG_OFFSET_CTRL, 15);
    saturate_class(CLASS_WINDOW, ST_ECHO);
    saturate_class(CLASS_NEXT, ST_XTALK);
    // the gain loop at shift 0 while the FFE saturates
    write_reg(REG_AGC_CTRL, agc_ctrl_word(AGC_DWELL, 0));
    saturate_class(CLASS_FFE, ST_EQUALIZER);
    write_reg(REG_AGC_CTRL, agc_ctrl_word(AGC_DWELL, AGC_SHIFT));
    saturate_class(CLASS_DFE, ST_EQUALIZER);
    saturate_class(CLASS_FEXT, ST_DATA);
  endtask

  // ===========================================================================
  // Clip cover test: every pair, W1C meeting a clip, counter saturation
  // ===========================================================================
  task test_cover_clip();
    int unsigned data;
    int          pair;
    longint      burst_cycles;
    longint      start;
    setup_channel(30.0);
    wait_live();
    program_training();
    write_reg(REG_CLIP_WINDOW, 16, 4'hF, 0);
    wait_state(ST_ECHO, STATE_LIMIT);
    run(500);

    // a short burst on every pair, each window closing
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.afe.clip_burst(p, env.rng_test.range(2, 8), env.rng_test.coin() ? 1 : -1);
      run(80);
      read_reg(REG_CLIP_COUNT + 4 * p, data, 0);
    end

    // a single rail conversion and a STATUS clear of its bit, the clear
    // ending at each offset around the conversion; the model decides
    for (int offset = 0; offset < 12; offset++) begin
      pair = offset % NUM_PAIRS;
      write_reg(REG_STATUS, 32'h0000_000F, 4'h1, 0);
      run(40);
      env.afe.clip_burst(pair, 1, 1);
      run(offset);
      write_reg(REG_STATUS, 1 << pair, 4'h1, 0);
      read_reg(REG_STATUS, data, 0);
      run(40);
      read_reg(REG_STATUS, data, 0);
    end

    // a burst long enough to saturate the counter of one pair, cleared on the way
    pair = env.rng_test.range(0, NUM_PAIRS - 1);
    burst_cycles = longint'(CLIP_LONG) * env.sb.model.strobe_period();
    start = env.cycle;
    env.afe.clip_burst(pair, CLIP_LONG, 1);
    for (int i = 0; i < CLIP_LONG / 4096; i++) begin
      run(4000);
      write_reg(REG_STATUS, 1 << pair, 4'h1, 0);
      read_reg(REG_CLIP_COUNT + 4 * pair, data, 0);
    end
    if (env.cycle - start < burst_cycles) run(burst_cycles - (env.cycle - start));
    run(CLIP_SETTLE);
    if (env.afe.clip_left[pair] != 0)
      env.sb.fail(env.cycle, $sformatf("clip burst on pair %0d", pair), "ended",
                  $sformatf("%0d conversions left", env.afe.clip_left[pair]));
    read_reg(REG_CLIP_COUNT + 4 * pair, data, 0);
    if (data != 32'h0000_FFFF)
      env.sb.fail(env.cycle, $sformatf("CLIP_COUNT%0d after %0d rail conversions", pair, CLIP_LONG),
                  "65535", $sformatf("%0d", data));
    read_reg(REG_STATUS, data, 0);
    run(2000);
  endtask

  // ===========================================================================
  // Timing cover test: the master's phase count through every fraction
  // ===========================================================================
  // The phase count is cleared in every cycle of the echo-only state, so the
  // steps there move the code alone. In the equalizer state the walk is
  // stopped and the reference stays at zero, so the split of the phase count
  // takes every fraction and the origins -1 to 1 on the way.
  localparam int TIM_COVER_SPAN = 140;
  localparam int TIM_COVER_ECHO = 8;

  bit tim_fraction_seen [128];
  bit tim_origin_seen   [9];

  task tim_cover_ramp(string label, int count, int direction, int phase_end);
    int unsigned split;
    int unsigned phase;
    for (int i = 0; i < count; i++) begin
      tim_step_once(direction);
      run(2 * env.sb.model.strobe_period());
      read_reg(REG_TIM_SPLIT, split, 0);
      tim_fraction_seen[field(split, 8, 7)+64] = 1'b1;
      tim_origin_seen[field(split, 0, 4)+4]    = 1'b1;
    end
    tim_report(label);
    read_reg(REG_TIM_PHASE, phase, 0);
    if (field(phase, 0, 16) != phase_end)
      env.sb.fail(env.cycle, $sformatf("TIM_PHASE.P after the %s ramp", label),
                  $sformatf("%0d", phase_end), $sformatf("%0d", field(phase, 0, 16)));
  endtask

  task test_cover_tim();
    int missed;
    setup_channel(30.0);
    tim_setup(1'b1, 1'b1, 1'b1, 0, 0, 6, 16);
    wait_live();
    foreach (tim_fraction_seen[f]) tim_fraction_seen[f] = 1'b0;
    foreach (tim_origin_seen[k]) tim_origin_seen[k] = 1'b0;

    // echo-only: the code moves, the phase count stays at 0
    command_state(ST_ECHO);
    tim_cover_ramp("echo up", TIM_COVER_ECHO, 1, 0);
    tim_cover_ramp("echo down", TIM_COVER_ECHO, -1, 0);

    // equalizer: the phase count to +SPAN, -SPAN and back to 0
    command_state(ST_EQUALIZER);
    tim_cover_ramp("up", TIM_COVER_SPAN, 1, TIM_COVER_SPAN);
    tim_cover_ramp("down", 2 * TIM_COVER_SPAN, -1, -TIM_COVER_SPAN);
    tim_cover_ramp("back", TIM_COVER_SPAN, 1, 0);
    run(200);

    missed = 0;
    foreach (tim_fraction_seen[f]) if (!tim_fraction_seen[f]) missed++;
    if (missed != 0)
      env.sb.fail(env.cycle, "TIM_SPLIT fractions read after the steps", "all 128",
                  $sformatf("%0d missing", missed));
    for (int k = -1; k <= 1; k++)
      if (!tim_origin_seen[k+4])
        env.sb.fail(env.cycle, "TIM_SPLIT origins read after the steps", "-1, 0 and 1",
                    $sformatf("origin %0d missing", k));
  endtask
endclass
