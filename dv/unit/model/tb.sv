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

  // one enabled cycle per clock, as at 10G, since the access setup counts clocks
  function automatic void serve_access(apd_model model, output int rdata, output bit error);
    while (!model.coef_access_done(rdata, error)) begin
      model.step(adc_words, dac_words);
      model.end_of_clock();
    end
  endfunction

  // ===========================================================================
  // Radix-8 tap product and fast-FIR lanes
  // ===========================================================================
  // c = 12345 has the radix-8 digits 1, -1, 1, 0, 3 (j = 0 to 4). With
  // x = -301 the rows below column 8, rounded to even, are -1, 9 and -75, and
  // the exact rows 0 and -14,448.
  task automatic test_booth();
    apd_model model;
    int       x0;
    int       x1;
    int       base;
    check("booth row sum c=12345 x=-301", booth_product_direct(12345, -301, 16), -14515);
    check("booth table c=12345 x=-301", booth_product(12345, -301), -14515);
    // c = -7000: digits 0, -3, 3, 2, -2, and x = -250 gives the tie -187.5
    // in row 2
    check("booth c=-7000 x=413", booth_product(-7000, 413), -11293);
    check("booth c=-7000 x=163", booth_product(-7000, 163), -4457);
    check("booth c=-7000 x=-250", booth_product(-7000, -250), 6835);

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
      // lane 1: C - A - B = P(c, x0 + x1) - P(c, x1), lane 0: z^-1 B = P(c, x1),
      // each rounded to even from 2^-8 to 2^-6 in the replica sum
      if (n == base + 5) expected = 2823;
      if (n == base + 6) expected = -1709;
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
    // eight Galois steps per enabled cycle
    expected = '{32'h0000_ACE1, 32'hFB3E_C0AE, 32'hE2C3_BEC2, 32'hF6DF_43BC, 32'hE4CF_DF41,
                 32'h1BE2_0FDF};
    state = LFSR_SEED[0];
    for (int i = 0; i < 6; i++) begin
      check($sformatf("lfsr value %0d", i), state, expected[i]);
      state = lfsr_next(state);
    end
    check("dither seed lane 0", lane_dither(32'h0000_ACE1, 0), 225);
    check("dither seed lane 1", lane_dither(32'h0000_ACE1, 1), 172);
    check("dither seed lane 5", lane_dither(32'h0000_ACE1, 5), 172);
    check("dither pair 1 lane 60", lane_dither(32'h1234_5678, 60), 120);
    check("dither pair 1 lane 65", lane_dither(32'h1234_5678, 65), 86);

    // C = 1000, e_q = -37, x_q = 5, d = 225, so 16 d + 8 = 3608. At m = 8,
    // e_m = -592 and t = -2960; at m = 2, e_m = -37888 and t = -189440.
    check("lms update", lms_step(1000, -37, 5, 1, 8, 0, 225, 20, saturated), 1000);
    check("lms update leak", lms_step(1000, -37, 5, 1, 8, 1, 225, 20, saturated), 999);
    check("lms update sign", lms_step(1000, -37, 5, -1, 8, 1, 225, 20, saturated), 1001);
    check("lms update m=2", lms_step(1000, -37, 5, 1, 2, 1, 225, 20, saturated), 954);
    check("lms update m=2 sign", lms_step(1000, -37, 5, -1, 2, 1, 225, 20, saturated), 1046);
    // m = 14 floors e_m to -10, t = -50
    check("lms update m=14", lms_step(1000, -37, 5, 1, 14, 0, 0, 20, saturated), 999);
    check("lms update m=14 dither", lms_step(1000, -37, 5, 1, 14, 0, 225, 20, saturated), 1000);
    // leakage alone: C = -4000 gives 4008 without dither and 4168 with d = 10
    check("lms leak negative", lms_step(-4000, 0, 5, 1, 8, 1, 0, 20, saturated), -4000);
    check("lms leak negative dither", lms_step(-4000, 0, 5, 1, 8, 1, 10, 20, saturated), -3999);
    check("lms leak positive", lms_step(4100, 0, 5, 1, 8, 1, 0, 20, saturated), 4099);
    check("lms update no error", lms_step(4100, 0, 5, 1, 8, 0, 255, 20, saturated), 4100);

    // leak flag: every visit for L up to 12, one visit in 2^(L-12) above
    check("leak off", leak_visit(0, 0), 0);
    check("leak L=8 cycle 5", leak_visit(8, 5), 1);
    check("leak L=12 cycle 13", leak_visit(12, 13), 1);
    check("leak L=14 cycle 0", leak_visit(14, 0), 1);
    check("leak L=14 cycle 7", leak_visit(14, 7), 1);
    check("leak L=14 cycle 8", leak_visit(14, 8), 0);
    check("leak L=14 cycle 24", leak_visit(14, 24), 0);
    check("leak L=14 cycle 32", leak_visit(14, 32), 1);
    check("leak L=31 cycle 2^22", leak_visit(31, 1 << 22), 1);
    check("leak L=31 cycle 2^21", leak_visit(31, 1 << 21), 0);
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
      if (c == 20) check("lfsr at cycle 20", model.lfsr[0], 32'hC44B_DE46);
      model.step(adc_words, dac_words);
    end
    // e_q = errq(192, 4) = 12, x_q = 1, e_m = t = 6144; dither 70 and 222 at cycle 20
    check("echo tap 0 update", model.get_coef(ECHO_CLASS, 0, 0, 0), 1);
    check("echo tap 1 update", model.get_coef(ECHO_CLASS, 0, 0, 1), 2);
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
      end
      // a clear in the clock that sets the bit would keep it, so clear in a later clock
      if (c == 73) begin
        model.end_of_clock();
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
    check("held until the release", model.read_reg(REG_ADDR_STATE), 0);
    // the environment releases the datapath in the second clock after the write
    model.datapath_reset();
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
    serve_access(model, rdata, error);
    check("access write cycle", model.cycle, 18);
    check_true("access write ok", !error);
    check("access write saturated", model.get_coef(ECHO_CLASS, 2, 0, 6), 32767 * 16 + 15);

    // read FFE main tap 4 (phase 2), begun in cycle 19 and served in cycle 26
    model.step(adc_words, dac_words);
    model.coef_access(0, 32'h0002_0004, 0);
    serve_access(model, rdata, error);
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
  // Window engines
  // ===========================================================================
  function automatic int unsigned win_lag_addr(input int p, input int w);
    return REG_ADDR_WIN_PAIR + WIN_PAIR_STRIDE * p + 4 * w;
  endfunction

  function automatic int unsigned win_reg_addr(input int p, input int unsigned offset);
    return REG_ADDR_WIN_PAIR + WIN_PAIR_STRIDE * p + offset;
  endfunction

  function automatic void run_to(apd_model model, input int cycle);
    while (model.cycle < cycle) model.step(adc_words, dac_words);
  endfunction

  // Engine 1 of pair 0 placed at lag 37 with tap 3 at c = -1000 (absolute lag
  // 40). The radix-8 digits of -1000 are 0, 3, 0, -2, so P(c, 413) =
  // 39 - 1,652 = -1,613 and P(c, -250) = -23 + 1,000 = 977, which the replica
  // rounds to -403 and 244. Tap 3 is odd, so
  // lane 0 takes B of the previous cycle and lane 1 takes C - A - B.
  task automatic test_window_engine();
    apd_model model;
    int       c0;
    int       base;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.set_coef(WINDOW_CLASS, 0, 0, 32 + 5, 999 * 16);
    model.write_reg(win_lag_addr(0, 1), 37);
    model.write_reg(win_lag_addr(0, 4), 40);
    model.write_reg(win_lag_addr(1, 2), 1023);
    // byte 1 from the lag in use (192), not from the pending 0x155
    model.write_reg(win_lag_addr(1, 0), 32'h0000_0155);
    model.write_reg(win_lag_addr(1, 0), 32'h0000_0077, 4'b0001);
    model.write_reg(win_lag_addr(1, 1), 32'h0000_0300, 4'b1100);
    check("lag in use before the boundary", model.read_reg(win_lag_addr(0, 1)), 216);
    run_flush(model);
    set_words(0, 0);
    run_to(model, 7);
    check("lag before the first boundary", model.read_reg(win_lag_addr(0, 1)), 216);
    run_to(model, 8);
    check("manual placement taken", model.read_reg(win_lag_addr(0, 1)), 37);
    check("shadow placed with it", model.read_reg(win_lag_addr(0, 4)), 40);
    check("lag above 1000 clamped", model.read_reg(win_lag_addr(1, 2)), 1000);
    check("partial write over a pending one", model.read_reg(win_lag_addr(1, 0)), 32'h077);
    check("write without byte 0 or 1 ignored", model.read_reg(win_lag_addr(1, 1)), 216);
    check("settling engines of pair 1", model.read_reg(win_reg_addr(1, WIN_OFFSET_CTRL)), 32'h0005_0400);
    check("settling engines", model.read_reg(win_reg_addr(0, WIN_OFFSET_CTRL)), 32'h0012_0400);
    run_to(model, 40);
    check("settle over", model.read_reg(win_reg_addr(0, WIN_OFFSET_CTRL)), 32'h0000_0400);
    check("placement clears the engine", model.get_coef(WINDOW_CLASS, 0, 0, 32 + 5), 0);

    model.set_coef(WINDOW_CLASS, 0, 0, 32 + 3, -1000 * 16);
    model.set_coef(WINDOW_CLASS, 0, 0, 4 * 32 + 0, 2000 * 16);
    c0 = 50;
    run_to(model, c0);
    dac_words[0][0] = 413;
    dac_words[0][1] = -250;
    model.step(adc_words, dac_words);
    set_words(0, 0);
    run_to(model, c0 + 60);
    base = 2 * c0 + L_AFE_SYMBOLS + 40;
    for (int n = base - 40; n < base + 40; n++) begin
      int expected;
      expected = 0;
      if (n == base) expected = 403;
      if (n == base + 1) expected = -244;
      check($sformatf("window residual symbol %0d", n), model.residual[0][n & SYM_MASK], expected);
    end
  endtask

  // Echo-only state, ADC at 3 codes and DAC at zero: e_q = 12, x_q = 1 and a
  // training shift of 3 give t = 384, so each update is 1 or 2 by the dither.
  // Engine 1 at lag 37 (h = 18, r = 1) settles in cycles 8 to 39. In cycle 40
  // the canceller phase is 4: lanes of tap parity 0 read slot 2 (taps 4, 20)
  // and take parity 1, lanes of parity 1 read slot 1 (taps 3, 19). The LFSR
  // of pair 0 holds 0x34E9C905 in cycle 40, so lanes 70 to 73 take the
  // dither 233, 52, 5 and 201.
  task automatic test_window_lms();
    apd_model model;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_OFFSET_CTRL, 15);
    model.write_reg(REG_ADDR_STEP + 4 * WINDOW_CLASS, 32'h0000_0C03);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0001);
    model.write_reg(win_lag_addr(0, 1), 37);
    run_flush(model);
    set_words(3, 0);
    run_to(model, 40);
    check("lfsr in cycle 40", model.lfsr[0], 32'h34E9_C905);
    for (int k = 0; k < WIN_TAPS; k++)
      check($sformatf("engine 1 tap %0d held while settling", k),
            model.get_coef(WINDOW_CLASS, 0, 0, 32 + k), 0);
    run_to(model, 43);
    for (int k = 0; k < WIN_TAPS; k++) begin
      int expected;
      case (k)
        4, 19:    expected = 2;
        3, 20:    expected = 1;
        default:  expected = 0;
      endcase
      check($sformatf("engine 1 tap %0d after cycle 40", k),
            model.get_coef(WINDOW_CLASS, 0, 0, 32 + k), expected);
    end
    for (int k = 0; k < WIN_TAPS; k++)
      check($sformatf("shadow tap %0d without a move", k),
            model.get_coef(WINDOW_CLASS, 0, 0, 4 * 32 + k), 0);
    check_true("engine 0 adapts", model.get_coef(WINDOW_CLASS, 0, 0, 0) > 0);
  endtask

  // Regressor block of the absolute lag: DAC symbol 24 (frame 1, phase 8) at
  // -320 gives the code -5, every other frame the code 1. Taps 3 and 4 of the
  // engine at lag 37 take block 2 and see frame 1 in canceller frame 5 (cycle
  // 64); taps 19 and 20 take block 3 and see it in frame 6 (cycle 72).
  task automatic test_window_regressor();
    apd_model model;
    int       expected_64 [4];
    int       expected_72 [4];
    int       taps        [4];
    taps        = '{3, 4, 19, 20};
    expected_64 = '{-3, -1, 7, 6};
    expected_72 = '{-2, 0, 0, -2};
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_OFFSET_CTRL, 15);
    model.write_reg(REG_ADDR_STEP + 4 * WINDOW_CLASS, 32'h0000_0C03);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0001);
    model.write_reg(win_lag_addr(0, 1), 37);
    run_flush(model);
    set_words(3, 0);
    run_to(model, 12);
    dac_words[0][0] = -320;
    model.step(adc_words, dac_words);
    set_words(3, 0);
    run_to(model, 67);
    foreach (taps[i])
      check($sformatf("tap %0d after frame 5", taps[i]),
            model.get_coef(WINDOW_CLASS, 0, 0, 32 + taps[i]), expected_64[i]);
    run_to(model, 75);
    foreach (taps[i])
      check($sformatf("tap %0d after frame 6", taps[i]),
            model.get_coef(WINDOW_CLASS, 0, 0, 32 + taps[i]), expected_72[i]);
  endtask

  // FFE main tap 1.0 (fq = 64) and tap 5 at -0.25 (fq = -16), G = 2048
  // (Gq = 32), origin 0 and the unit centre tap, so Di = Dq:
  // t = 64 Di[n] - 16 Di[n - 1] and w = (32 t + 512) >>> 10.
  task automatic test_window_shadow();
    apd_model model;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.cycle = 100;
    model.ffe_coef[2][5] = -65536;
    model.gain[2]        = 2048;
    model.window.diff_q[2][192] = 10;
    model.window.diff_q[2][191] = -7;
    model.window.diff_q[3][192] = 127;
    model.window.diff_q[3][191] = -128;
    // the interpolator copy (origin 0, unit centre tap) passes Dq to Di in the
    // stages before the FFE copy reads it
    for (int cycle = 95; cycle <= 100; cycle++) begin
      model.cycle = cycle;
      model.window.stage_shadow_copy(2);
      model.window.stage_shadow_copy(3);
    end
    check("shadow copy 64 * 10 + 16 * 7", model.window.shadow_fb[2][192], 24);
    check("shadow copy -16 * 10, floor", model.window.shadow_fb[2][193], -5);
    check("shadow copy saturates", model.window.shadow_fb[3][192], 127);
    model.cycle = 116;
    model.window.err_code[2][0] = -120;
    model.window.err_code[2][1] = 3;
    check("shadow error saturates", model.window.shadow_error(2, 0), -128);
    check("shadow error", model.window.shadow_error(2, 1), 8);
  endtask

  // ===========================================================================
  // Placer arithmetic
  // ===========================================================================
  task automatic test_placer();
    apd_model        model;
    apd_model_placer placer;
    int              bin_list [6];
    int              energies [6];
    model  = new(SMALL_TAPS, SMALL_TAPS);
    placer = model.window.placer;

    // acc = 100 m - 700, shift 6: levels -11 to 12, energy 815
    for (int m = 0; m < 16; m++) placer.acc[1][0][m] = 100 * m - 700;
    for (int m = 0; m < 16; m++) placer.acc[1][1][m] = (m % 2 == 0) ? 9000 : -9000;
    check("bin energy", placer.bin_energy(1, 0), 815);
    check("bin energy at the 8-bit limits", placer.bin_energy(1, 1), 260104);

    // ties keep the lower bin
    bin_list = '{5, 6, 7, 8, 9, 10};
    energies = '{100, 300, 100, 300, 50, 301};
    foreach (bin_list[i]) placer.keep_bin(0, bin_list[i], energies[i]);
    check("kept count", placer.kept_count[0], 4);
    check("kept 0", placer.kept_bin[0][0], 10);
    check("kept 1", placer.kept_bin[0][1], 6);
    check("kept 2", placer.kept_bin[0][2], 8);
    check("kept 3", placer.kept_bin[0][3], 5);

    check("position clamped to the dense span", placer.window_position(1), SMALL_TAPS);
    check("position of bin 20", placer.window_position(20), 316);
    check("position clamped to 1000", placer.window_position(63), 1000);
    check_true("dense span covered", placer.covered(0, 0));
    check_true("engine 0 covers bin 12", placer.covered(0, 12));
    check_true("engine 3 covers bin 17", placer.covered(0, 17));
    check_true("bin 18 open", !placer.covered(0, 18));
    check_true("shadow without a move", !placer.covered(0, 19));
  endtask

  // ===========================================================================
  // Window commands, precedence and the class-4 access slot
  // ===========================================================================
  task automatic test_window_commands();
    apd_model model;
    int       rdata;
    bit       error;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    for (int k = 0; k < WIN_TAPS; k++) model.set_coef(WINDOW_CLASS, 1, 0, k, 1600 + k);

    // manual placement and copy due together: manual first, copy at the next boundary
    model.write_reg(REG_ADDR_WIN_CMD, 32'h8000_1104);
    model.write_reg(win_lag_addr(1, 2), 500);
    run_flush(model);
    set_words(0, 0);
    run_to(model, 8);
    check("manual first", model.read_reg(win_lag_addr(1, 2)), 500);
    check("copy waits", model.read_reg(REG_ADDR_WIN_CMD), 32'h8000_1104);
    check("shadow lag before the copy", model.read_reg(win_lag_addr(1, 4)), 288);
    run_to(model, 16);
    check("copy taken", model.read_reg(REG_ADDR_WIN_CMD), 32'h0000_1104);
    check("copy takes the source lag", model.read_reg(win_lag_addr(1, 4)), 192);
    run_to(model, 26);
    for (int k = 0; k < WIN_TAPS; k++)
      check($sformatf("copied tap %0d", k), model.get_coef(WINDOW_CLASS, 1, 0, 4 * 32 + k),
            1600 + k);

    // copy into an active engine is refused
    model.write_reg(REG_ADDR_WIN_CMD, 32'h8000_1103);
    run_to(model, 32);
    check("refused copy", model.read_reg(win_reg_addr(1, WIN_OFFSET_STATUS)), 1);
    check("refused copy keeps the lag", model.read_reg(win_lag_addr(1, 3)), 264);
    check("refused copy clears GO", model.read_reg(REG_ADDR_WIN_CMD), 32'h0000_1103);
    model.write_reg(win_reg_addr(1, WIN_OFFSET_STATUS), 1);
    check("CMD_ERR kept by a clear in the clock that sets it",
          model.read_reg(win_reg_addr(1, WIN_OFFSET_STATUS)), 1);
    model.end_of_clock();
    model.write_reg(win_reg_addr(1, WIN_OFFSET_STATUS), 1);
    check("CMD_ERR cleared", model.read_reg(win_reg_addr(1, WIN_OFFSET_STATUS)), 0);
    model.write_reg(REG_ADDR_WIN_CMD, 32'h8000_3100);
    run_to(model, 40);
    check("opcode 3 refused", model.read_reg(win_reg_addr(1, WIN_OFFSET_STATUS)), 1);

    // clear of an active engine
    model.write_reg(REG_ADDR_WIN_CMD, 32'h8000_2100);
    run_to(model, 58);
    check("clear keeps the lag", model.read_reg(win_lag_addr(1, 0)), 192);
    for (int k = 0; k < WIN_TAPS; k++)
      check($sformatf("cleared tap %0d", k), model.get_coef(WINDOW_CLASS, 1, 0, k), 0);

    // engine 4 tap 5 at lag 192 is read in phase 2, (E - 20) mod 8 = 2: E = 62
    model.coef_access(0, 32'h0004_1085, 0);
    serve_access(model, rdata, error);
    check("window access served in cycle 62", model.cycle, 65);
    check_true("window access ok", !error);
    check("window access value", rdata, 1605);
    model.coef_access(0, 32'h0004_1098, 0);
    check_true("tap 24 of an engine refused", model.coef_access_done(rdata, error) && error);
    model.coef_access(0, 32'h0004_14A0, 0);
    check_true("window path 1 refused", model.coef_access_done(rdata, error) && error);
  endtask

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  // GAIN_INIT 8192 gives u = 128 a in data mode, so a zero ADC word decides
  // L = 1, 40 codes decide L = 21, -24 codes L = -11 and a rail L = 127.
  // Victim 0 holds tap 3 of its path from pair 1 at 100 and tap 0 of its
  // path from pair 2 at -50, so its baseline term is (100 - 50 + 8) >>> 4 = 3.
  // DESKEW 4, 6, 0, 0 puts the pair-1 window at min(4, 6) = 4 and the pair-2
  // window at 0, so tap k meets disturber symbol m + 2 - k - 4 or m + 2 - k.
  // Victim 1 holds tap 5 of its path from pair 3 at 160 (baseline 10), and
  // the clip window of pair 3 (open in cycles 42 to 45) zeroes its symbols
  // 70 to 77.
  task automatic test_fext_products();
    apd_model model;
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_GAIN_INIT, 8192);
    model.write_reg(REG_ADDR_DESKEW, 32'h0000_0604);
    model.write_reg(REG_ADDR_CLIP_WINDOW, 4);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
    run_flush(model);
    set_words(0, 0);
    run_to(model, 10);
    model.set_coef(FEXT_CLASS, 0, 0, 3, 100 * 16);
    model.set_coef(FEXT_CLASS, 0, 1, 0, -50 * 16);
    model.set_coef(FEXT_CLASS, 1, 2, 5, 160 * 16);
    while (model.cycle < 60) begin
      set_words(0, 0);
      if (model.cycle == 30) adc_words[1][1] = 40;
      if (model.cycle == 35) adc_words[2][1] = -24;
      if (model.cycle == 40) adc_words[3][0] = 511;
      model.step(adc_words, dac_words);
    end

    // e = 256 - F while F stays below 256
    for (int m = 56; m < 80; m++) begin
      int expected;
      case (m)
        66:      expected = 256 - 128;
        69:      expected = 256 - 41;
        default: expected = 256 - 3;
      endcase
      check($sformatf("victim 0 error of aligned symbol %0d", m), model.final_err[0][m], expected);
    end
    for (int m = 66; m < 90; m++) begin
      int expected;
      if (m >= 73 && m <= 80) expected = -256;
      else if (m == 83) expected = -1270 + 1280;
      else expected = 256 - 10;
      check($sformatf("victim 1 error of aligned symbol %0d", m), model.final_err[1][m], expected);
    end
    check("held under FREEZE", model.get_coef(FEXT_CLASS, 0, 0, 3), 1600);

    // regressor codes
    check("code of 0", fext_regq(0), 0);
    check("code of 1", fext_regq(1), 1);
    check("code of -3", fext_regq(-3), -2);
    check("code of 13", fext_regq(13), 7);
    check("code of -15", fext_regq(-15), -7);
    check("code of 127", fext_regq(127), 7);

    // leaving the data state clears every tap within one frame
    model.write_reg(REG_ADDR_CTRL, 32'h0);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    run_to(model, 64);
    check("equalizer state", model.state(), EQUALIZER_STATE);
    run_to(model, 74);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int j = 0; j < OTHER_PAIRS; j++)
        for (int k = 0; k < FEXT_TAPS; k++)
          check($sformatf("tap %0d of path %0d of victim %0d cleared", k, j, p),
                model.get_coef(FEXT_CLASS, p, j, k), 0);
  endtask

  // GAIN_INIT 9216 gives u = 144 a. Victim 0 at 3 codes has e = 176 and
  // e_q = 44, so e_m = 704 at the reset training shift of 8. Pair 1 carries 40 codes (L = 23, code 7) on symbol 32 and the
  // other symbols decide L = 1 (code 1). With DESKEW 2 and 5, tap k of the
  // pair-1 lane reads the decision of age 9 - par + k, which is symbol
  // 16 + 16 f for every tap in its update of frame f, so every tap meets
  // symbol 32 in the frame of cycles 28 to 35. The first valid error is the
  // one of cycle 14. The taps stay below 16, so F stays zero.
  task automatic test_fext_lms();
    apd_model    model;
    logic [31:0] state;
    int          expected [OTHER_PAIRS][FEXT_TAPS];
    int          window_min [OTHER_PAIRS];
    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_GAIN_INIT, 9216);
    model.write_reg(REG_ADDR_DESKEW, 32'h0000_0502);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
    run_flush(model);
    while (model.cycle < 40) begin
      set_words(0, 0);
      for (int l = 0; l < LANES; l++) adc_words[0][l] = 3;
      if (model.cycle == 16) adc_words[1][0] = 40;
      model.step(adc_words, dac_words);
    end

    window_min = '{2, 0, 0};
    foreach (expected[j, k]) expected[j][k] = 0;
    state = LFSR_SEED[0];
    for (int e = 0; e < 38; e++) begin
      if (e >= 14)
        for (int par = 0; par < LANES; par++)
          for (int j = 0; j < OTHER_PAIRS; j++) begin
            int k;
            int symbol;
            int code;
            k      = 2 * ((e - 20) & 7) + par;
            symbol = 2 * (e - 8) + 1 - (7 - par + k + window_min[j]);
            code   = (symbol < 2) ? 0 : (j == 0 && symbol == 32) ? 7 : 1;
            expected[j][k] += (704 * code + 16 * lane_dither(state, 86 + 2 * j + par) + 8) >>> 12;
          end
      state = lfsr_next(state);
    end
    foreach (expected[j, k])
      check($sformatf("victim 0 path %0d tap %0d after LMS", j, k),
            model.get_coef(FEXT_CLASS, 0, j, k), expected[j][k]);
  endtask

  // Class-5 access of tap 9 (phase 4, E = 0 mod 8), FEXT_CTRL and the switch
  // from the training to the tracking shift after FEXT_DWELL frames.
  task automatic test_fext_access();
    apd_model model;
    int       rdata;
    bit       error;
    model = new(SMALL_TAPS, SMALL_TAPS);
    check("FEXT_CTRL reset", model.read_reg(REG_ADDR_FEXT_CTRL), 256);
    model.write_reg(REG_ADDR_FEXT_CTRL, 32'h1234_5678, 4'b1101);
    check("FEXT_CTRL strobed", model.read_reg(REG_ADDR_FEXT_CTRL), 32'h0000_0178);
    model.write_reg(REG_ADDR_FEXT_CTRL, 2);
    model.write_reg(REG_ADDR_STEP + 4 * FEXT_CLASS, 32'h0000_0C03);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0005);
    run_flush(model);
    set_words(0, 0);
    run_to(model, 8);
    check("training shift in frame 0", model.mu_shift(FEXT_CLASS), 3);
    run_to(model, 23);
    check("training shift in frame 1", model.mu_shift(FEXT_CLASS), 3);
    run_to(model, 24);
    check("tracking shift from frame 2", model.mu_shift(FEXT_CLASS), 12);

    model.coef_access(1, 32'h0005_1809, 32'h7FFF_FFFF);
    serve_access(model, rdata, error);
    check("class-5 write served in cycle 32", model.cycle, 35);
    check_true("class-5 write ok", !error);
    check("class-5 write saturated", model.get_coef(FEXT_CLASS, 1, 2, 9), 32767);
    model.coef_access(0, 32'h0005_1809, 0);
    serve_access(model, rdata, error);
    check("class-5 read served in cycle 40", model.cycle, 43);
    check("class-5 read value", rdata, 32767);
    model.coef_access(1, 32'h0005_1809, -40000);
    serve_access(model, rdata, error);
    check("class-5 write of the lower limit", model.get_coef(FEXT_CLASS, 1, 2, 9), -32768);
    model.coef_access(0, 32'h0005_1810, 0);
    check_true("class-5 tap 16 refused", model.coef_access_done(rdata, error) && error);
    model.coef_access(0, 32'h0005_1C00, 0);
    check_true("class-5 path 3 refused", model.coef_access_done(rdata, error) && error);
  endtask

  // ===========================================================================
  // Link monitor: log2 table, MSE and margin timing
  // ===========================================================================
  // Zero ADC words under FREEZE decide +1 with e = -2048, so e_q = -128 and a
  // block of 16 squares gives MSE = 16 x 16384 = 2^18, LG = 64 x 18 + 3 =
  // 1155. With MON_REF 11115 (LG 832 + 27 = 859) the margin is
  // ((859 - 1155) x 385 + 512) >>> 10 = -111, with MON_REF 1 (LG 3) -433.
  // The first valid symbol is in the final register in cycle B + 6 after the
  // boundary B that enters the equalizer state, so with MSE_W 4 the first
  // block ends in cycle B + 13 and MSEp is loaded at the end of clock B + 15.
  function automatic void mon_cycle(apd_model model);
    model.step(adc_words, dac_words);
    model.end_of_clock();
  endfunction

  task automatic test_monitor_mse();
    apd_model model;
    int       first;
    int       table_value;
    check("LG(0)", mon_lg(0), 0);
    check("LG(1)", mon_lg(1), 3);
    check("LG(3)", mon_lg(3), 103);
    check("LG(11115)", mon_lg(11115), 859);
    check("LG(1111)", mon_lg(1111), 648);
    check("LG(2^18)", mon_lg(1 << 18), 1155);
    check("LG(2^20 - 1)", mon_lg((1 << 20) - 1), 64 * 19 + 63);
    for (int f = 0; f < 16; f++) begin
      table_value = int'($floor(64.0 * $ln(1.0 + (2.0 * f + 1.0) / 32.0) / $ln(2.0) + 0.5));
      check($sformatf("log2 table entry %0d", f), LG_TABLE[f], table_value);
    end
    check("margin 11115 over 1111", mon_margin(11115, 1111), 79);
    check("margin 1 over 11115", mon_margin(1, 11115), -322);
    check("margin of a zero MSE", mon_margin(11115, 0), 323);

    model = new(SMALL_TAPS, SMALL_TAPS);
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_MON_CTRL, 32'h0040_A204);
    check("MON_CTRL read-back", model.read_reg(REG_ADDR_MON_CTRL), 32'h0040_A204);
    check("MON_REF reset", model.read_reg(REG_ADDR_MON_REF), 11115);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    run_flush(model);
    set_words(0, 0);
    while (model.state() != EQUALIZER_STATE) mon_cycle(model);
    first = model.cycle;
    while (model.cycle < first + 14) mon_cycle(model);
    check("MSE0 before the first block", model.read_reg(REG_ADDR_MSE), 0);
    mon_cycle(model);
    for (int p = 0; p < NUM_PAIRS; p++)
      check($sformatf("MSE%0d of the first block", p), model.read_reg(REG_ADDR_MSE + 8 * p), 1 << 18);
    mon_cycle(model);
    mon_cycle(model);
    check("MARGIN0 two clocks after the load", model.read_reg(REG_ADDR_MARGIN), 0);
    mon_cycle(model);
    check("MARGIN0 three clocks after the load", model.read_reg(REG_ADDR_MARGIN), 32'hFFFF_FF91);

    // MON_REF written at the edge that ends the load clock counts
    while (model.cycle < first + 22) mon_cycle(model);
    model.step(adc_words, dac_words);
    model.write_reg(REG_ADDR_MON_REF, 1);
    model.end_of_clock();
    for (int c = 0; c < 3; c++) mon_cycle(model);
    check("MARGIN0 with MON_REF 1", model.read_reg(REG_ADDR_MARGIN), -433);

    // MON_REF written one clock later waits for the next block
    while (model.cycle < first + 30) mon_cycle(model);
    mon_cycle(model);
    model.write_reg(REG_ADDR_MON_REF, 11115);
    for (int c = 0; c < 3; c++) mon_cycle(model);
    check("MARGIN0 with the MON_REF of the load", model.read_reg(REG_ADDR_MARGIN), -433);

    // the soft reset clears the results and keeps the configuration
    model.write_reg(REG_ADDR_CTRL, 32'h3);
    check("MSE0 after soft reset", model.read_reg(REG_ADDR_MSE), 0);
    check("MARGIN0 after soft reset", model.read_reg(REG_ADDR_MARGIN), 0);
    check("MON_CTRL kept", model.read_reg(REG_ADDR_MON_CTRL), 32'h0040_A204);
  endtask

  // ===========================================================================
  // Link monitor: skew and lane detection on synthetic PAM2 lanes
  // ===========================================================================
  // Under FREEZE with GAIN_INIT 2048 the tentative value is 32 a, so ADC words
  // of +-5 decide the PRBS bit of each symbol. Pair p sends lane src[p] of the
  // partner, advanced by step x src[p], and arrives skew[p] symbols late.
  bit mon_prbs [2][32767];
  int mon_poly;
  int mon_skew [NUM_PAIRS];
  int mon_src  [NUM_PAIRS];
  int mon_step;
  bit mon_invert [NUM_PAIRS];

  // PRBS_M, then PRBS_S with the taps 5 and 10 added
  function automatic void mon_prbs_init();
    for (int poly = 0; poly < 2; poly++)
      for (int i = 0; i < 32767; i++) begin
        if (i < 15) mon_prbs[poly][i] = 1;
        else mon_prbs[poly][i] = mon_prbs[poly][i-14] ^ mon_prbs[poly][i-15]
                                 ^ (poly == 1 && (mon_prbs[poly][i-5] ^ mon_prbs[poly][i-10]));
      end
    mon_poly = 0;
  endfunction

  function automatic bit mon_bit(input longint index);
    longint wrapped;
    wrapped = index % 32767;
    if (wrapped < 0) wrapped += 32767;
    return mon_prbs[mon_poly][wrapped];
  endfunction

  function automatic void mon_lane_cycle(apd_model model);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        bit value;
        value = mon_bit(2 * model.cycle + l - mon_skew[p] + mon_step * mon_src[p]) ^ mon_invert[p];
        adc_words[p][l] = value ? 5 : -5;
        dac_words[p][l] = 0;
      end
    mon_cycle(model);
  endfunction

  function automatic void mon_channel(input int skew0, input int skew1, input int skew2,
                                      input int skew3, input int src0, input int src1,
                                      input int src2, input int src3);
    mon_skew = '{skew0, skew1, skew2, skew3};
    mon_src  = '{src0, src1, src2, src3};
    foreach (mon_invert[p]) mon_invert[p] = 0;
    mon_step = 4096;
  endfunction

  // restart at the next edge, then run to the result load; returns the
  // cycle after the last dwell cycle
  function automatic int mon_run(apd_model model, input int unsigned ctrl_word, input string name);
    int start;
    for (int c = 0; c < 48; c++) mon_lane_cycle(model);
    model.step(adc_words, dac_words);
    model.write_reg(REG_ADDR_MON_CTRL, ctrl_word);
    model.end_of_clock();
    check({name, ": status cleared at the restart"}, model.read_reg(REG_ADDR_MON_STATUS), 0);
    while (model.phi() != 0) mon_lane_cycle(model);
    start = model.cycle;
    mon_lane_cycle(model);
    check({name, ": BUSY after the first dwell cycle"}, model.read_reg(REG_ADDR_MON_STATUS), 32'h10);
    while (model.cycle < start + 7 * 128 + 5) mon_lane_cycle(model);
    check({name, ": BUSY at c + 5"}, model.read_reg(REG_ADDR_MON_STATUS), 32'h10);
    mon_lane_cycle(model);
    return start + 7 * 128;
  endfunction

  task automatic test_monitor_detect();
    apd_model    model;
    int          end_cycle;
    int unsigned mask;
    int unsigned window;
    bit          parity;
    int          shift;
    mon_prbs_init();

    // shift masks of both polynomials against the sequences
    model = new(SMALL_TAPS, SMALL_TAPS);
    for (int poly = 0; poly < 2; poly++) begin
      mon_poly = poly;
      for (int h = 0; h < 7; h++) begin
        shift = 4096 * (h - 3);
        for (int k = 100; k < 32767 + 100; k += 997) begin
          parity = 0;
          for (int i = 0; i < 15; i++) if (model.mon.shift_mask[poly][h][i]) parity ^= mon_bit(k - i);
          check($sformatf("shift mask of polynomial %0d, r = %0d at %0d", poly, h - 3, k), parity,
                mon_bit(k + shift));
        end
      end
    end
    mon_poly = 0;

    // DET_START 2 frames, DET_W 8, AUTO, MSE_W 10. Below DET_W 8 a wrong
    // hypothesis of the PRBS reaches half the dwell on clean lanes.
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    model.write_reg(REG_ADDR_DWELL + 4 * EQUALIZER_STATE, 0);
    model.write_reg(REG_ADDR_MON_CTRL, 32'h0002_830A);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0003);
    run_flush(model);
    mon_channel(6, 0, 16, 11, 2, 0, 3, 1);
    while (model.state() != EQUALIZER_STATE) mon_lane_cycle(model);

    // maximum skew with a swap that moves pair 0: found, then applied
    end_cycle = mon_run(model, 32'h0002_830A, "skew and swap");
    check("skew and swap: DONE at c + 6", model.read_reg(REG_ADDR_MON_STATUS), 32'h1);
    check("skew and swap: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'h72);
    check("skew and swap: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 32'h0500_100A);
    while (model.cycle < end_cycle + 7) mon_lane_cycle(model);
    check("skew and swap: DESKEW before the apply", model.read_reg(REG_ADDR_DESKEW), 0);
    model.step(adc_words, dac_words);
    model.write_reg(REG_ADDR_DESKEW, 32'h0101_0101);
    model.write_reg(REG_ADDR_LANE_MAP, 32'hE4);
    model.end_of_clock();
    check("skew and swap: DESKEW applied over a write", model.read_reg(REG_ADDR_DESKEW), 32'h0500_100A);
    check("skew and swap: LANE_MAP applied", model.read_reg(REG_ADDR_LANE_MAP), 32'h8D);
    check("skew and swap: APPLIED", model.read_reg(REG_ADDR_MON_STATUS), 32'h9);
    check("skew and swap: deskew held to the next boundary", model.deskew_active[1], 0);
    for (int c = 0; c < FRAME_CYCLES; c++) mon_lane_cycle(model);
    check("skew and swap: deskew taken at the next boundary", model.deskew_active[1], 16);
    mon_lane_cycle(model);
    model.write_reg(REG_ADDR_LANE_MAP, 32'hE4);
    check("LANE_MAP write after the apply", model.read_reg(REG_ADDR_LANE_MAP), 32'hE4);

    // spread of 24 symbols: SKEW_ERR, nothing applied
    mon_channel(10, 0, 24, 5, 0, 1, 2, 3);
    end_cycle = mon_run(model, 32'h0002_830A, "spread 24");
    check("spread 24: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h3);
    check("spread 24: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 32'h1300_180E);
    check("spread 24: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'hE4);
    for (int c = 0; c < 24; c++) mon_lane_cycle(model);
    check("spread 24: DESKEW kept", model.read_reg(REG_ADDR_DESKEW), 32'h0500_100A);

    // pair 2 inverted: not found
    mon_channel(0, 0, 0, 0, 0, 1, 2, 3);
    mon_invert[2] = 1;
    end_cycle = mon_run(model, 32'h0002_830A, "inverted pair");
    check("inverted pair: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h5);
    check("inverted pair: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'hC4);
    check("inverted pair: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 0);

    // partner lanes 5000 apart, more than 16 symbols from every multiple of
    // the 4096 step up to 3 steps: no pair found
    mon_channel(0, 0, 0, 0, 0, 1, 2, 3);
    mon_step = 5000;
    end_cycle = mon_run(model, 32'h0002_830A, "lane step 5000");
    check("lane step 5000: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h5);
    check("lane step 5000: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 0);

    // two pairs on one lane
    mon_channel(0, 3, 0, 0, 0, 1, 1, 3);
    end_cycle = mon_run(model, 32'h0002_830A, "lane twice");
    check("lane twice: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h5);
    check("lane twice: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'hD4);
    check("lane twice: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 32'h0303_0003);

    // AUTO clear: found, nothing loaded
    mon_channel(2, 0, 5, 1, 3, 2, 1, 0);
    end_cycle = mon_run(model, 32'h0002_820A, "no AUTO");
    check("no AUTO: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h1);
    check("no AUTO: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'h1B);
    check("no AUTO: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 32'h0400_0503);
    for (int c = 0; c < 24; c++) mon_lane_cycle(model);
    check("no AUTO: LANE_MAP kept", model.read_reg(REG_ADDR_LANE_MAP), 32'hE4);

    // master role: the partner's PRBS_S is found, PRBS_M is not
    model.write_reg(REG_ADDR_CTRL, 32'h12);
    mon_poly = 1;
    end_cycle = mon_run(model, 32'h0002_820A, "master, PRBS_S");
    check("master, PRBS_S: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h1);
    check("master, PRBS_S: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 32'h1B);
    check("master, PRBS_S: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 32'h0400_0503);
    mon_poly = 0;
    end_cycle = mon_run(model, 32'h0002_820A, "master, PRBS_M");
    check("master, PRBS_M: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h5);
    check("master, PRBS_M: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 0);
    check("master, PRBS_M: MON_SKEW", model.read_reg(REG_ADDR_MON_SKEW), 0);

    // slave role: PRBS_S is not found
    model.write_reg(REG_ADDR_CTRL, 32'h2);
    mon_poly = 1;
    end_cycle = mon_run(model, 32'h0002_820A, "slave, PRBS_S");
    check("slave, PRBS_S: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h5);
    check("slave, PRBS_S: MON_LANES", model.read_reg(REG_ADDR_MON_LANES), 0);
    mon_poly = 0;
    for (int c = 0; c < 24; c++) mon_lane_cycle(model);

    // a restart in the fourth dwell, then an abandon by command
    for (int c = 0; c < 24; c++) mon_lane_cycle(model);
    model.write_reg(REG_ADDR_MON_CTRL, 32'h0002_830A);
    while (model.phi() != 0) mon_lane_cycle(model);
    for (int c = 0; c < 3 * 128 + 5; c++) mon_lane_cycle(model);
    check("BUSY in the fourth dwell", model.read_reg(REG_ADDR_MON_STATUS), 32'h10);
    end_cycle = mon_run(model, 32'h0002_830A, "restart");
    check("restart: status", model.read_reg(REG_ADDR_MON_STATUS), 32'h1);
    for (int c = 0; c < 40; c++) mon_lane_cycle(model);
    model.write_reg(REG_ADDR_MON_CTRL, 32'h0002_830A);
    for (int c = 0; c < 40; c++) mon_lane_cycle(model);
    model.write_reg(REG_ADDR_CMD, 32'h8000_0004);
    while (model.state() == EQUALIZER_STATE) mon_lane_cycle(model);
    check("BUSY until the abandon", model.read_reg(REG_ADDR_MON_STATUS), 32'h10);
    mon_lane_cycle(model);
    check("abandoned", model.read_reg(REG_ADDR_MON_STATUS), 0);
    for (int c = 0; c < 7 * 128; c++) mon_lane_cycle(model);
    check("no result after the abandon", model.read_reg(REG_ADDR_MON_STATUS), 0);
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
    test_window_engine();
    test_window_lms();
    test_window_regressor();
    test_window_shadow();
    test_placer();
    test_window_commands();
    test_fext_products();
    test_fext_lms();
    test_fext_access();
    test_monitor_mse();
    test_monitor_detect();
    test_consistency();
    test_full_size();
    if (errors != 0) $fatal(1, "FAIL model self-test: %0d errors", errors);
    $display("PASS model self-test");
    $finish;
  end

endmodule
