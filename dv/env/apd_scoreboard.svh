// =============================================================================
// apd_scoreboard.svh : lockstep comparison against the bit-exact model
// =============================================================================

class apd_scoreboard;
  localparam int PROBE_REPORTS = 5;

  apd_model_pkg::apd_model      model;
  apd_model_pkg::apd_real_model real_model;

  string  test_name;
  longint seed;
  int     echo_taps;
  int     next_taps;
  bit     use_real;

  longint output_checks;
  longint symbol_checks;
  longint register_checks;
  longint coef_checks;
  longint probe_mismatches;

  function new(string test_name, longint seed, int echo_taps, int next_taps, bit use_real);
    this.test_name = test_name;
    this.seed      = seed;
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    this.use_real  = use_real;
    output_checks   = 0;
    symbol_checks   = 0;
    register_checks = 0;
    coef_checks     = 0;
    probe_mismatches = 0;
    hard_reset();
  endfunction

  // models with the register file at its reset values
  function void hard_reset();
    model = new(echo_taps, next_taps);
    if (use_real) real_model = new(echo_taps, next_taps);
  endfunction

  function void datapath_reset();
    model.datapath_reset();
    if (use_real) real_model.datapath_reset();
  endfunction

  function void step(int adc [NUM_PAIRS][LANES], int dac [NUM_PAIRS][LANES]);
    model.step(adc, dac);
    if (use_real) real_model.step(adc, dac);
  endfunction

  function void write_reg(int unsigned addr, int unsigned data, bit [3:0] strb);
    model.write_reg(addr, data, strb);
    if (use_real) real_model.write_reg(addr, data, strb);
  endfunction

  // A model-only probe substitutes a quantizer in the model, so the block no
  // longer matches. Mismatches are then counted and the run goes on for the
  // model's figures.
  function void fail(longint cycle, string what, string expected, string seen);
    if (model.probing) begin
      probe_mismatches++;
      if (probe_mismatches <= PROBE_REPORTS)
        $display("PROBE %s seed %0d cycle %0d: %s expected %s seen %s", test_name, seed, cycle,
                 what, expected, seen);
      return;
    end
    $fatal(1, "FAIL %s seed %0d cycle %0d: %s expected %s seen %s",
           test_name, seed, cycle, what, expected, seen);
  endfunction

  // ===========================================================================
  // Output ports in the clock after an enabled cycle
  // ===========================================================================
  function void check_outputs(longint cycle, bit valid, int soft_word [NUM_PAIRS][LANES],
                              int hard [NUM_PAIRS][LANES]);
    bit expected_valid;
    expected_valid = model.out_valid();
    output_checks++;
    if (valid !== expected_valid)
      fail(cycle, "o_soft_valid", $sformatf("%0d", expected_valid), $sformatf("%0d", valid));
    if (!expected_valid) return;
    for (int i = 0; i < NUM_PAIRS; i++)
      for (int l = 0; l < LANES; l++) begin
        int expected_soft;
        int expected_hard;
        expected_soft = model.out_soft(i, l);
        expected_hard = model.out_hard(i, l);
        if (soft_word[i][l] != expected_soft)
          fail(cycle, $sformatf("o_soft[%0d][%0d]", i, l), $sformatf("%0d", expected_soft),
               $sformatf("%0d", soft_word[i][l]));
        if (hard[i][l] != expected_hard)
          fail(cycle, $sformatf("o_hard[%0d][%0d]", i, l), $sformatf("%0d", expected_hard),
               $sformatf("%0d", hard[i][l]));
        symbol_checks++;
      end
  endfunction

  // outside the clock after an enabled cycle, and in reset, nothing is valid
  function void check_idle(longint cycle, bit valid, string reason);
    output_checks++;
    if (valid !== 1'b0) fail(cycle, {"o_soft_valid ", reason}, "0", $sformatf("%0d", valid));
  endfunction

  function void check_register(longint cycle, int unsigned addr, int unsigned seen,
                               int unsigned expected);
    register_checks++;
    if (seen !== expected)
      fail(cycle, $sformatf("PRDATA of 0x%03h", addr), $sformatf("0x%08h", expected),
           $sformatf("0x%08h", seen));
  endfunction

  function void check_error(longint cycle, int unsigned addr, bit write, bit seen, bit expected);
    if (seen !== expected)
      fail(cycle, $sformatf("PSLVERR of %s 0x%03h", write ? "write" : "read", addr),
           $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  function void summary();
    $display("SCOREBOARD %s: %0d output checks, %0d symbols, %0d register reads, %0d coefficient accesses",
             test_name, output_checks, symbol_checks, register_checks, coef_checks);
    if (model.probing)
      $display("PROBE %s: model substitution set, %0d mismatches against the block, not bit-exact",
               test_name, probe_mismatches);
  endfunction
endclass
