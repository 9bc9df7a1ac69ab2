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

  function new(virtual apd_if vif, string test_name, longint seed, int echo_taps, int next_taps);
    this.vif       = vif;
    this.test_name = test_name;
    this.seed      = seed;
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    env = new(test_name, seed, echo_taps, next_taps, test_name == "accuracy");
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
    drive_pins();
    if (env.cycle > CYCLE_LIMIT) env.sb.fail(env.cycle, "cycle budget", "test end", "still running");
  endtask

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
  localparam int AGC_SHIFT       = 5;
  localparam int AGC_DWELL       = 128;

  // dwell frames of silent, echo-only, crosstalk and equalizer
  localparam int DWELL_SILENT    = 8;
  localparam int DWELL_ECHO      = 700;
  localparam int DWELL_XTALK     = 600;
  localparam int DWELL_EQUALIZER = 2500;

  localparam int OFFSET_SHIFT_TRACK = 15;
  localparam int CANC_TAPS_FAST  = 128;
  localparam int DATA_LEAD_CYCLES = 64;
  localparam int SLICER_LAG      = 6;
  // windows of 4096 symbols averaged for the convergence figure
  localparam int SMOOTH_WINDOWS  = 4;
  // below this the real-valued reference decides no better than chance
  localparam real REAL_SNR_VALID = 27.0;
  localparam int CANC_SHIFT_SLOW = 2;
  localparam int EXPORT_CYCLES   = 400;
  localparam int DATA_CYCLES     = 8000;
  localparam int STATE_LIMIT     = 200000;

  function int unsigned step_word(int train, int track);
    return (track << 8) | train;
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
                        plusarg_int("MU_ECHO_TRACK", MU_ECHO_TRACK));
    next_mu = step_word(plusarg_int("MU_NEXT_TRAIN", canc_train_shift()),
                        plusarg_int("MU_NEXT_TRACK", MU_NEXT_TRACK));
    ffe_mu  = step_word(plusarg_int("MU_FFE_TRAIN", MU_FFE_TRAIN), plusarg_int("MU_FFE_TRACK", MU_FFE_TRACK));
    dfe_mu  = step_word(plusarg_int("MU_DFE_TRAIN", MU_DFE_TRAIN), plusarg_int("MU_DFE_TRACK", MU_DFE_TRACK));
    write_reg(REG_STEP + 4 * CLASS_ECHO, echo_mu);
    write_reg(REG_STEP + 4 * CLASS_NEXT, next_mu);
    write_reg(REG_STEP + 4 * CLASS_FFE,  ffe_mu);
    write_reg(REG_STEP + 4 * CLASS_DFE,  dfe_mu);
    write_reg(REG_AGC_CTRL, (plusarg_int("AGC_DWELL", AGC_DWELL) << 16) | plusarg_int("AGC_SHIFT", AGC_SHIFT));
    write_reg(REG_DWELL + 4 * ST_ECHO,      plusarg_int("DWELL_ECHO", DWELL_ECHO * canc_dwell));
    write_reg(REG_DWELL + 4 * ST_XTALK,     plusarg_int("DWELL_XTALK", DWELL_XTALK * canc_dwell));
    write_reg(REG_DWELL + 4 * ST_EQUALIZER, plusarg_int("DWELL_EQUALIZER", DWELL_EQUALIZER * equalizer_scale));
    write_reg(REG_DWELL + 4 * ST_SILENT,    DWELL_SILENT);
  endtask

  // The offset loop sees the far-end signal from the equalizer state on, so
  // its shift is raised there to keep the offset jitter well below a code.
  task track_offset();
    write_reg(REG_OFFSET_CTRL, plusarg_int("OFFSET_TRACK", OFFSET_SHIFT_TRACK));
  endtask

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
    wait_state(ST_DATA, 2 * DATA_LEAD_CYCLES);
    if (env.enabled != boundary + 1)
      env.sb.fail(env.cycle, "schedule to data mode taken at enabled cycle",
                  $sformatf("%0d", boundary), $sformatf("%0d", env.enabled - 1));
  endtask

  // cold start to data mode and symbol check
  task train_to_data(int dwell_scale, longint data_cycles);
    program_training(dwell_scale);
    wait_state(ST_EQUALIZER, STATE_LIMIT * dwell_scale);
    track_offset();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * dwell_scale);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    env.meter.clear();
    run(data_cycles);
  endtask

  // a target figure only counts on a link that carries data
  task check_link_up();
    if (env.meter.total_errors() * 1000 > env.meter.total_symbols())
      env.sb.fail(env.cycle, "data-mode symbol error rate of the measured link", "below 1e-3",
                  $sformatf("%0d of %0d", env.meter.total_errors(), env.meter.total_symbols()));
  endtask

  task report_symbols(bit must_be_clean);
    longint errors;
    longint symbols;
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
    if (first.rdata != 32'h0100_0008)
      env.sb.fail(first.end_cycle, "first access after hard reset", "AGC_CTRL 0x01000008",
                  $sformatf("0x%08h", first.rdata));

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
                                 12'h09C, 12'h0C8, 12'h0FC, 12'h200, 12'h400, 12'hFFC, 12'h006};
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
        if (desc.addr == REG_COEF_ADDR)  continue;
        byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        expected  = ((shadow[desc.addr] & ~byte_mask) | (wdata & byte_mask)) & desc.mask;
        write_reg(desc.addr, wdata, strb, 0);
        read_reg(desc.addr, data, 0);
        if (data != expected)
          env.sb.fail(env.cycle, $sformatf("readback of 0x%03h after strobe %b", desc.addr, strb),
                      $sformatf("0x%08h", expected), $sformatf("0x%08h", data));
        shadow[desc.addr] = data;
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

    // commands for the states that are not built set CMD_ERR
    write_reg(REG_CMD, CMD_GO | 3'd6, 4'hF, 0);
    run(16);
    read_reg(REG_STATUS, data, 0);
    if (!(data & STATUS_CMD_ERR))
      env.sb.fail(env.cycle, "STATUS.CMD_ERR after a command for state 6", "1", "0");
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
    env.channel.echo_response[0][PUSH_TAP]     =  0.3;
    env.channel.echo_response[0][PUSH_TAP + 1] = -0.3;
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
      path = (cls == CLASS_NEXT) ? env.rng_test.range(0, OTHER_PAIRS - 1) : 0;
      case (cls)
        CLASS_ECHO: tap = env.rng_test.range(0, echo_taps + 8);
        CLASS_NEXT: tap = env.rng_test.range(0, next_taps + 8);
        CLASS_FFE:  tap = env.rng_test.range(0, FFE_TAPS + 4);
        CLASS_DFE:  tap = env.rng_test.range(0, DFE_TAPS + 2);
        default:    tap = env.rng_test.range(0, 15);
      endcase
      case (cls)
        CLASS_ECHO: error = tap >= echo_taps;
        CLASS_NEXT: error = tap >= next_taps;
        CLASS_FFE:  error = tap >= FFE_TAPS;
        CLASS_DFE:  error = tap < 1 || tap > DFE_TAPS;
        default:    error = 1'b1;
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
    real    worst;
    bit     reference_ok;
    longint data_cycles;
    setup_channel(100.0);
    env.meter.model_on = 1'b1;
    data_cycles = plusarg_int("DATA_CYCLES", 40000);
    wait_live();
    train_to_data(plusarg_int("DWELL_SCALE", 2), data_cycles / 2);
    env.meter.clear_model();
    run(data_cycles - data_cycles / 2);

    // The ports carry the error in quarter units only, so the figure takes the
    // full-resolution slicer error of the bit-exact model, whose ports matched
    // the block in every cycle of the run.
    worst        = -99.0;
    reference_ok = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int  windows;
      real port_snr;
      real real_snr;
      real fixed_snr;
      windows   = env.meter.window_mse[p].size();
      port_snr  = env.meter.window_snr(p, windows / 2, windows - windows / 2);
      real_snr  = env.sb.real_model.snr_db(p);
      fixed_snr = env.meter.model_snr(p);
      $display("SNR pair %0d: block %0.2f dB, ports %0.2f dB, real model %0.2f dB",
               p, fixed_snr, port_snr, real_snr);
      if (!(real_snr >= REAL_SNR_VALID)) reference_ok = 1'b0;
      if (real_snr - fixed_snr > worst) worst = real_snr - fixed_snr;
    end
    report_symbols(1'b0);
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
  task test_convergence();
    real    steady;
    longint reached;
    int     windows;
    setup_channel(100.0);
    wait_live();
    program_training(plusarg_int("DWELL_SCALE", 2));
    wait_state(ST_EQUALIZER, STATE_LIMIT * 4);
    track_offset();
    wait_state(ST_DFE_EXPORT, STATE_LIMIT * 4);
    run(EXPORT_CYCLES);
    export_dfe();
    go_data();
    run(plusarg_int("DATA_CYCLES", 60000));

    // steady state from the last quarter, then the first point after which
    // the SNR over the last SMOOTH_WINDOWS windows stays within 1 dB of it
    reached = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint pair_reached;
      windows = env.meter.window_mse[p].size();
      steady  = env.meter.window_snr(p, windows - windows / 4, windows / 4);
      pair_reached = -1;
      for (int w = windows - 1; w >= SMOOTH_WINDOWS - 1; w--) begin
        if (!env.meter.window_data[w - SMOOTH_WINDOWS + 1] ||
            env.meter.window_snr(p, w - SMOOTH_WINDOWS + 1, SMOOTH_WINDOWS) < steady - 1.0)
          break;
        pair_reached = env.meter.window_end[w];
      end
      $display("CONVERGENCE pair %0d steady %0.2f dB, within 1 dB from symbol %0d", p, steady, pair_reached);
      if (pair_reached < 0 || reached < 0) reached = -1;
      else if (pair_reached > reached) reached = pair_reached;
    end
    $display("FIGURE convergence_100m %0d symbols target 400000", reached);
    report_symbols(1'b0);
    check_link_up();
    if (reached < 0 || reached >= 400000)
      env.sb.fail(env.cycle, "convergence", "< 400000 symbols", $sformatf("%0d", reached));
  endtask
endclass
