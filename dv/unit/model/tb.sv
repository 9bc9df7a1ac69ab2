// =============================================================================
// tb.sv : self-test of the fixed-point and real-valued reference models
// =============================================================================

module tb;

  import apd_pkg::*;
  import apd_model_pkg::*;

  // ===========================================================================
  // Test constants
  // ===========================================================================
  localparam int SMALL_TAPS      = 16;
  localparam int TRAIN_FRAMES    = 1000;
  localparam int EQUALIZE_FRAMES = 2500;
  localparam int FAR_AMPLITUDE   = 64;
  localparam int FULL_CYCLES     = 2000;

  int errors;
  int adc_words [4][2];
  int dac_words [4][2];

  // ===========================================================================
  // Check helpers
  // ===========================================================================
  function automatic void check(input string name, input int got, input int expected);
    if (got != expected) begin
      $display("FAIL %s: got %0d expected %0d", name, got, expected);
      errors++;
    end
  endfunction

  function automatic void check_true(input string name, input bit condition);
    if (!condition) begin
      $display("FAIL %s", name);
      errors++;
    end
  endfunction

  function automatic void set_words(input int adc_value, input int dac_value);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        adc_words[p][l] = adc_value;
        dac_words[p][l] = dac_value;
      end
  endfunction

  function automatic void run_flush(apd_model model);
    set_words(0, 0);
    for (int c = 0; c < FLUSH_CYCLES; c++) model.step(adc_words, dac_words);
  endfunction

  // ===========================================================================
  // Booth tap product and fast-FIR lanes
  // ===========================================================================
  // c = 12345 has the radix-4 digits 1, -2, 0, 1, 0, 0, -1, 1 (j = 0 to 7).
  // With x = -301 the rounded rows are 0, 2, 0, -19, 0, 0, 1204, -4816.
  task automatic test_booth();
    apd_model model;
    int       x0;
    int       x1;
    int       base;
    check("booth row sum c=12345 x=-301", booth_product_direct(12345, -301, 16), -3629);
    check("booth table c=12345 x=-301", booth_product(12345, -301), -3629);
    // c = -7000: digits 0, -2, -1, -1, 1, 1, -2, 0
    check("booth c=-7000 x=413", booth_product(-7000, 413), -2823);
    check("booth c=-7000 x=163", booth_product(-7000, 163), -1114);
    check("booth c=-7000 x=-250", booth_product(-7000, -250), 1710);

    // table against digit-by-digit rows over random operands
    for (int i = 0; i < 20000; i++) begin
      int coef;
      int x;
      coef = sign_extend($urandom(), 17);
      x    = sign_extend($urandom(), 11);
      if (booth_product(coef, x) != booth_product_direct(coef, x, 17)) begin
        check("booth table random", booth_product(coef, x), booth_product_direct(coef, x, 17));
        break;
      end
    end

    // one echo tap at lag 5 (odd polyphase, C sub-filter tap 2), impulse pair on cycle 20
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    run_flush(model);
    model.set_coef(ECHO_CLASS, 0, 0, 5, -7000 * 16);
    x0 = 413;
    x1 = -250;
    for (int c = 0; c < 60; c++) begin
      set_words(0, 0);
      if (c == 20) begin
        dac_words[0][0] = x0;
        dac_words[0][1] = x1;
      end
      model.step(adc_words, dac_words);
    end
    base = 40 + L_AFE_SYMBOLS;
    for (int n = base - 4; n < base + 12; n++) begin
      int expected;
      expected = 0;
      // lane 1: C - A - B = P(c, x0 + x1) - P(c, x1), lane 0: z^-1 B = P(c, x1)
      if (n == base + 5) expected = -(-1114 - 1710);
      if (n == base + 6) expected = -1710;
      check($sformatf("fast FIR residual symbol %0d", n), model.residual[0][n & SYM_MASK],
            expected);
    end
    check("other pair untouched", model.residual[1][(base + 5) & SYM_MASK], 0);
  endtask

  // ===========================================================================
  // LFSR and LMS arithmetic
  // ===========================================================================
  task automatic test_lfsr_lms();
    apd_model    model;
    logic [31:0] state;
    logic [31:0] expected [6];
    bit          saturated;
    int          stored;
    expected = '{32'h0000_ACE1, 32'h8020_5673, 32'hC030_2B3A, 32'h6018_159D, 32'hB02C_0ACD,
                 32'hD836_0565};
    state = LFSR_SEED[0];
    for (int i = 0; i < 6; i++) begin
      check($sformatf("lfsr value %0d", i), state, expected[i]);
      state = lfsr_next(state);
    end
    check("dither seed lane 0", lane_dither(32'h0000_ACE1, 0), 225);
    check("dither seed lane 1", lane_dither(32'h0000_ACE1, 1), 89);
    check("dither seed lane 5", lane_dither(32'h0000_ACE1, 5), 156);
    check("dither pair 1 lane 60", lane_dither(32'h1234_5678, 60), 103);
    check("dither pair 1 lane 65", lane_dither(32'h1234_5678, 65), 172);

    // C = 1000, e_q = -37, x_q = 5, m = 8, lambda = 6, d = 225:
    // t = -185, k = 4000, (t - k + d) >>> 8 = -16
    check("lms update", lms_step(1000, -37, 5, 1, 8, 6, 225, 20, saturated), 984);
    check("lms update sign", lms_step(1000, -37, 5, -1, 8, 6, 225, 20, saturated), 985);
    stored = lms_step(524000, 127, 7, 1, 0, 0, 0, 20, saturated);
    check("lms saturation value", stored, 524287);
    check_true("lms saturation flag", saturated);

    // first echo updates in the echo-only state, ADC held at 3 codes
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_OFFSET_CTRL, 15);
    model.write_reg(REG_ADDR_STEP + 4 * ECHO_CLASS, 32'h0000_0C03);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0001);
    run_flush(model);
    check("lfsr held at seed", model.lfsr[0], LFSR_SEED[0]);
    set_words(3, 0);
    for (int c = 0; c <= 22; c++) begin
      if (c == 22) check("tap 0 before write", model.get_coef(ECHO_CLASS, 0, 0, 0), 0);
      if (c == 20) check("lfsr at cycle 20", model.lfsr[0], 32'h6E34_3BED);
      model.step(adc_words, dac_words);
    end
    // e_q = errq(192, 4) = 12, x_q = 1, t = 384; dither 237 and 119 at cycle 20
    check("echo tap 0 update", model.get_coef(ECHO_CLASS, 0, 0, 0), 2);
    check("echo tap 1 update", model.get_coef(ECHO_CLASS, 0, 0, 1), 1);
    check("echo tap 2 not yet", model.get_coef(ECHO_CLASS, 0, 0, 2), 0);
    check("next untouched in echo-only", model.get_coef(NEXT_CLASS, 0, 0, 0), 0);
    check("offset held", model.read_reg(REG_ADDR_OFFSET), 0);
  endtask

  // ===========================================================================
  // Fold, final slicer and soft scaling
  // ===========================================================================
  // GAIN_INIT 8192 and the FFE main tap give y = 128 a, so a = 40 codes is
  // 20 units and folds to -12: L = -11, hard 2, e = -256, soft -48.
  task automatic test_fold();
    apd_model model;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_GAIN_INIT, 8192);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
    run_flush(model);
    set_words(40, 0);
    for (int c = 0; c < 40; c++) model.step(adc_words, dac_words);
    check("data state", model.state(), DATA_STATE);
    check_true("fold valid", model.out_valid());
    check("fold soft", model.out_soft(0, 0), -48);
    check("fold hard", model.out_hard(0, 1), 2);
    check("fold error", model.slicer_error(0, 0), -256);

    model.write_reg(REG_ADDR_SOFT_SCALE, 200);
    set_words(7, 0);
    for (int c = 0; c < 30; c++) model.step(adc_words, dac_words);
    // 3.5 units: L = 3, hard 9, e = 128, soft (896 * 200 + 2048) >>> 12 = 44
    check("soft scale", model.out_soft(2, 0), 44);
    check("soft hard", model.out_hard(2, 0), 9);
    check("soft error", model.slicer_error(2, 1), 128);

    set_words(-40, 0);
    for (int c = 0; c < 30; c++) model.step(adc_words, dac_words);
    // -20 units folds to 12: hard 14, (3072 * 200 + 2048) >>> 12 = 150 saturates
    check("soft saturation", model.out_soft(3, 1), 127);
    check("negative fold hard", model.out_hard(3, 1), 14);

    // lane crossbar: output lane 0 takes pair 3
    model.write_reg(REG_ADDR_LANE_MAP, 32'h27);
    for (int p = 0; p < NUM_PAIRS; p++) adc_words[p] = '{7 * (p + 1) - 40, 7 * (p + 1) - 40};
    for (int c = 0; c < 30; c++) model.step(adc_words, dac_words);
    check("crossbar lane 0", model.out_hard(0, 0), model.pair_hard[3][0]);
    check("crossbar lane 3", model.out_hard(3, 0), model.pair_hard[0][0]);
    check_true("crossbar pairs differ", model.pair_hard[3][0] != model.pair_hard[0][0]);

    // PAM2 training: decision +1 in bit 0, error u - 2048
    model.write_reg(REG_ADDR_AGC_CTRL, 32'h0000_0008);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    set_words(20, 0);
    for (int c = 0; c < 40; c++) model.step(adc_words, dac_words);
    check("training hard", model.out_hard(1, 0), 1);
    check("training error", model.slicer_error(1, 0), 2560 - 2048);
  endtask

  // ===========================================================================
  // Output latency with deskew, and the DFE feedback
  // ===========================================================================
  // ADC symbol 61 carries 3.5 units (hard 9) in data mode, every other symbol
  // zero (hard 8). It must leave on lane (61 + d) mod 2 in cycle
  // floor((61 + d) / 2) + 12, which is visible after step floor((61 + d) / 2) + 11.
  task automatic test_latency();
    apd_model model;
    int       deskew [NUM_PAIRS];
    int       seen   [NUM_PAIRS];
    int       target;
    deskew = '{0, 1, 5, 16};
    model  = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_GAIN_INIT, 8192);
    model.write_reg(REG_ADDR_DESKEW, 32'h1005_0100);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
    run_flush(model);
    for (int p = 0; p < NUM_PAIRS; p++) seen[p] = 0;
    for (int c = 0; c < 60; c++) begin
      set_words(0, 0);
      if (c == 30) for (int p = 0; p < NUM_PAIRS; p++) adc_words[p][1] = 7;
      model.step(adc_words, dac_words);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        target = (61 + deskew[p]) / 2 + 11;
        for (int l = 0; l < LANES; l++)
          if (model.out_hard(p, l) == 9) begin
            seen[p]++;
            check($sformatf("pair %0d symbol cycle", p), c, target);
            check($sformatf("pair %0d symbol lane", p), l, (61 + deskew[p]) % 2);
          end
      end
    end
    for (int p = 0; p < NUM_PAIRS; p++) check($sformatf("pair %0d seen once", p), seen[p], 1);

    // DFE tap 1 of 1 unit with PAM2 decisions +1: u = 10 - 1 units
    model.set_coef(DFE_CLASS, 0, 0, 1, 256 * 16);
    model.write_reg(REG_ADDR_AGC_CTRL, 32'h0000_0008);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    model.write_reg(REG_ADDR_DESKEW, 0);
    set_words(20, 0);
    for (int c = 0; c < 40; c++) model.step(adc_words, dac_words);
    check("dfe tap register", model.read_reg(REG_ADDR_DFE_TAP), 256);
    check("dfe feedback error", model.slicer_error(0, 0), 2304 - 2048);
    check("dfe pair 1 error", model.slicer_error(1, 1), 2560 - 2048);
  endtask

  // ===========================================================================
  // Sequencer transitions
  // ===========================================================================
  task automatic test_sequencer();
    apd_model model;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_DWELL + 0, 2);
    model.write_reg(REG_ADDR_DWELL + 4, 3);
    check("flush bit", model.read_reg(REG_ADDR_STATE), 32'h100);
    run_flush(model);
    check("flush over", model.read_reg(REG_ADDR_STATE), 0);
    set_words(0, 0);
    for (int c = 0; c < 80; c++) begin
      // dwell 2 frames silent, 3 frames echo-only, then crosstalk without dwell
      if (c == 15) check("silent until 15", model.state(), SILENT_STATE);
      if (c == 16) check("echo-only at 16", model.state(), ECHO_STATE);
      if (c == 39) check("echo-only until 39", model.state(), ECHO_STATE);
      if (c == 40) check("crosstalk at 40", model.state(), XTALK_STATE);
      if (c == 48) begin
        model.write_reg(REG_ADDR_SCHED_SYMBOL, 100);
        model.write_reg(REG_ADDR_SCHED_CTRL, 32'h8000_0003);
        model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
      end
      // command and schedule due at the boundary after cycle 55: command first
      if (c == 55) check("crosstalk until 55", model.state(), XTALK_STATE);
      if (c == 56) begin
        check("command taken", model.state(), DATA_STATE);
        check("go cleared", model.read_reg(REG_ADDR_CMD), 5);
        check("still armed", model.read_reg(REG_ADDR_SCHED_CTRL), 32'h8000_0003);
      end
      if (c == 64) begin
        check("schedule taken", model.state(), EQUALIZER_STATE);
        check("armed cleared", model.read_reg(REG_ADDR_SCHED_CTRL), 3);
        model.write_reg(REG_ADDR_CMD, 32'h8000_0007);
      end
      if (c == 72) begin
        check("bad command dropped", model.state(), EQUALIZER_STATE);
        check("cmd_err", model.read_reg(REG_ADDR_STATUS), 32'h1_0000);
        model.write_reg(REG_ADDR_STATUS, 32'h1_0000);
        check("cmd_err cleared", model.read_reg(REG_ADDR_STATUS), 0);
      end
      check($sformatf("phase at %0d", c), model.phi(), c % FRAME_CYCLES);
      model.step(adc_words, dac_words);
    end
    check("symbol count", model.read_reg(REG_ADDR_SYMBOL_COUNT), 160);

    // soft reset keeps configuration, clears state
    model.write_reg(REG_ADDR_CTRL, 32'h3);
    check("reset state", model.read_reg(REG_ADDR_STATE), 0);
    check("dwell kept", model.read_reg(REG_ADDR_DWELL + 4), 3);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    check("flush after soft reset", model.read_reg(REG_ADDR_STATE), 32'h100);
    model.write_reg(REG_ADDR_DESKEW, 32'h0305_0709, 4'b0101);
    check("deskew bytes", model.read_reg(REG_ADDR_DESKEW), 32'h0005_0009);
  endtask

  // ===========================================================================
  // Coefficient access channel
  // ===========================================================================
  task automatic test_access();
    apd_model model;
    int       rdata;
    bit       error;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.coef_access(0, 32'h0000_0000, 0);
    check_true("access in flush fails", model.coef_access_done(rdata, error));
    check_true("access in flush error", error);
    run_flush(model);
    set_words(0, 0);
    for (int c = 0; c < 8; c++) model.step(adc_words, dac_words);

    // write echo tap 6 of pair 2: canceller phase 3 when (E - 20) mod 8 = 3, E = 15
    model.coef_access(1, 32'h0000_2006, 32'h0012_3456);
    while (!model.coef_access_done(rdata, error)) model.step(adc_words, dac_words);
    check("access write cycle", model.cycle, 18);
    check_true("access write ok", !error);
    check("access write saturated", model.get_coef(ECHO_CLASS, 2, 0, 6), 32767 * 16 + 15);

    // read FFE main tap 4 (phase 2), begun in cycle 19 and served in cycle 26
    model.step(adc_words, dac_words);
    model.coef_access(0, 32'h0002_0004, 0);
    while (!model.coef_access_done(rdata, error)) model.step(adc_words, dac_words);
    check("access read cycle", model.cycle, 29);
    check("access read value", rdata, FFE_MAIN_STORED);
    model.coef_access(0, 32'h0003_0000, 0);
    check_true("dfe tap 0 fails", model.coef_access_done(rdata, error) && error);
    model.coef_access(0, 32'h0001_0C00, 0);
    check_true("next path 3 fails", model.coef_access_done(rdata, error) && error);
  endtask

  // ===========================================================================
  // Small four-pair channel: PAM2 far end with ISI, echo and NEXT
  // ===========================================================================
  // Kept in a class so that the simulator compiles its loops once.
  class test_channel;
    int  far      [NUM_PAIRS][SYM_RING];
    int  dac_hist [NUM_PAIRS][SYM_RING];
    real echo_h   [SMALL_TAPS];
    real next_h   [SMALL_TAPS];
    int  adc      [4][2];
    int  dac      [4][2];

    function new();
      foreach (far[p, i]) begin
        far[p][i]      = 0;
        dac_hist[p][i] = 0;
      end
      for (int k = 0; k < SMALL_TAPS; k++) begin
        echo_h[k] = 0.06 * (0.75 ** k) * ((k % 3 == 1) ? -1.0 : 1.0);
        next_h[k] = 0.015 * (0.7 ** k);
      end
    endfunction

    // words of enabled cycle c, far end silent before far_start
    function void make_words(input int c, input int far_start);
      int  n;
      real sample;
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          n = 2 * c + l;
          dac_hist[p][n & SYM_MASK] = 32 * (2 * int'($urandom_range(15)) - 15);
          // far-end symbols one cycle ahead for the precursor
          far[p][(n + 2) & SYM_MASK] = (c < far_start) ? 0 : (($urandom_range(1) != 0) ? 1 : -1);
        end
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          n      = 2 * c + l;
          sample = FAR_AMPLITUDE * (far[p][n & SYM_MASK] + 0.3 * far[p][(n - 1) & SYM_MASK] -
                                    0.1 * far[p][(n + 1) & SYM_MASK]);
          for (int k = 0; k < SMALL_TAPS; k++) begin
            sample += echo_h[k] * dac_hist[p][(n - L_AFE_SYMBOLS - k) & SYM_MASK];
            for (int q = 0; q < NUM_PAIRS; q++)
              if (q != p) sample += next_h[k] * dac_hist[q][(n - L_AFE_SYMBOLS - k) & SYM_MASK];
          end
          sample   += 0.3 * ($urandom_range(1000) / 1000.0 - 0.5);
          adc[p][l] = $rtoi(sample + 1000.5) - 1000;
          dac[p][l] = dac_hist[p][n & SYM_MASK];
        end
    endfunction
  endclass

  // ===========================================================================
  // Fixed-point against real-valued model on a small random channel
  // ===========================================================================
  task automatic test_consistency();
    apd_model      fixed_model;
    apd_real_model real_model;
    apd_err_meter  fixed_meter [NUM_PAIRS];
    test_channel   channel;
    int            cycles;
    real           worst_db;
    real           coef_gap;
    real           coef_norm;

    fixed_model = new(SMALL_TAPS, SMALL_TAPS);
    real_model  = new(SMALL_TAPS, SMALL_TAPS);
    channel     = new();
    for (int p = 0; p < NUM_PAIRS; p++) fixed_meter[p] = new();

    // identical configuration through the register writes
    for (int which = 0; which < 2; which++) begin
      apd_model_ctrl ctrl;
      if (which == 0) ctrl = fixed_model;
      else ctrl = real_model;
      ctrl.write_reg(REG_ADDR_DWELL + 0, 1);
      ctrl.write_reg(REG_ADDR_DWELL + 4, TRAIN_FRAMES / 2);
      ctrl.write_reg(REG_ADDR_DWELL + 8, TRAIN_FRAMES / 2);
      ctrl.write_reg(REG_ADDR_STEP + 0, 32'h0000_0400);
      ctrl.write_reg(REG_ADDR_STEP + 4, 32'h0000_0400);
      ctrl.write_reg(REG_ADDR_STEP + 8, 32'h0000_0801);
      ctrl.write_reg(REG_ADDR_STEP + 12, 32'h0000_0800);
      ctrl.write_reg(REG_ADDR_AGC_CTRL, 32'h0040_0006);
      ctrl.write_reg(REG_ADDR_DESKEW, 32'h0003_0100);
    end
    set_words(0, 0);
    for (int c = 0; c < FLUSH_CYCLES; c++) begin
      fixed_model.step(adc_words, dac_words);
      real_model.step(adc_words, dac_words);
    end

    cycles   = 8 * (1 + TRAIN_FRAMES + EQUALIZE_FRAMES);
    worst_db = 0.0;
    for (int c = 0; c < cycles; c++) begin
      channel.make_words(c, 8 * (1 + TRAIN_FRAMES));
      adc_words = channel.adc;
      dac_words = channel.dac;
      fixed_model.step(adc_words, dac_words);
      real_model.step(adc_words, dac_words);
      check_true("valid agrees", fixed_model.out_valid() == real_model.out_valid());
      if (fixed_model.out_valid())
        for (int p = 0; p < NUM_PAIRS; p++)
          for (int l = 0; l < LANES; l++)
            fixed_meter[p].add(fixed_model.slicer_error(p, l) / 256.0, 0);
    end

    check("consistency state", fixed_model.state(), EQUALIZER_STATE);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real gap_db;
      gap_db = real_model.snr_db(p) - fixed_meter[p].snr_db();
      $display("  pair %0d  SNR fixed %6.2f dB  real %6.2f dB  gap %5.2f dB", p,
               fixed_meter[p].snr_db(), real_model.snr_db(p), gap_db);
      if (gap_db > worst_db) worst_db = gap_db;
      check_true($sformatf("pair %0d trained", p), real_model.snr_db(p) > 20.0);
    end
    check_true("fixed within 1.5 dB of real", worst_db < 1.5);

    coef_gap  = 0.0;
    coef_norm = 0.0;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int t = 0; t < SMALL_TAPS; t++) begin
        coef_gap  += (fixed_model.get_coef(ECHO_CLASS, p, 0, t) -
                      real_model.get_coef(ECHO_CLASS, p, 0, t)) ** 2;
        coef_norm += real_model.get_coef(ECHO_CLASS, p, 0, t) ** 2;
      end
    $display("  echo coefficient relative gap %8.5f", $sqrt(coef_gap / coef_norm));
    check_true("echo coefficients agree", $sqrt(coef_gap / coef_norm) < 0.05);
  endtask

  // ===========================================================================
  // Full-size speed
  // ===========================================================================
  task automatic test_full_size();
    apd_model      model;
    apd_real_model real_model;
    model      = new();
    real_model = new();
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    real_model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    for (int c = 0; c < FLUSH_CYCLES + FULL_CYCLES; c++) begin
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int l = 0; l < LANES; l++) begin
          adc_words[p][l] = sign_extend($urandom(), 8);
          dac_words[p][l] = sign_extend($urandom(), 10);
        end
      model.step(adc_words, dac_words);
      real_model.step(adc_words, dac_words);
    end
    check("full-size runs", model.state(), EQUALIZER_STATE);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    errors = 0;
    booth_table_init();
    test_booth();
    test_lfsr_lms();
    test_fold();
    test_latency();
    test_sequencer();
    test_access();
    test_consistency();
    test_full_size();
    if (errors != 0) $fatal(1, "FAIL model self-test: %0d errors", errors);
    $display("PASS model self-test");
    $finish;
  end

endmodule
