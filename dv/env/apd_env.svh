// =============================================================================
// apd_env.svh : cycle-level environment around the block
// =============================================================================

class apd_env;
  // ===========================================================================
  // Configuration and components
  // ===========================================================================
  string          test_name;
  longint         seed;
  int             echo_taps;
  int             next_taps;

  apd_rng         rng_near;
  apd_rng         rng_test;
  apd_prbs        prbs_master;
  apd_prbs        prbs_slave;
  bit             prbs_shared;      // both ends on PRBS_M, the hazard of one polynomial
  apd_channel     channel;
  apd_afe         afe;
  apd_partner     partner;
  apd_near_tx     near_tx;
  apd_apb_driver  apb;
  apd_scoreboard  sb;
  apd_regmap      regmap;
  apd_measure     meter;

  // transmitters follow the model's training state
  bit             auto_tx;
  bit             check_outputs_on;
  // Save store checks. A restore rewrites DESKEW and LANE_MAP, so the lane
  // views of the meter follow the model's registers when follow_lanes is set.
  bit             follow_lanes;
  bit             check_pi_on;
  bit             check_cadence_on;
  // partner kept on its PRBS through the silent state, as after a soft reset
  // that leads to a retrain
  bit             partner_training;

  // ===========================================================================
  // Pins: inputs for the coming cycle, outputs sampled in the ending cycle
  // ===========================================================================
  bit             rst_n;
  int             adc       [NUM_PAIRS][LANES];
  int             dac       [NUM_PAIRS][LANES];
  longint         word_time;

  bit             out_strobe;
  bit             out_valid;
  int             out_soft  [NUM_PAIRS][LANES];
  int             out_hard  [NUM_PAIRS][LANES];
  int             out_pi_code;
  bit [31:0]      out_prdata;
  bit             out_pready;
  bit             out_pslverr;

  // ===========================================================================
  // Cycle bookkeeping
  // ===========================================================================
  longint         cycle;
  int             reset_left;
  int             reset_age;
  bit             soft_rst_reg;
  bit             prev_stepped;
  int             release_stage;
  int             flush_left;
  longint         enabled;          // enabled cycle E, negative during the flush
  longint         time_at_e0;
  longint         strobe_count;
  longint         last_strobe_cycle;
  int             deskew_reg     [NUM_PAIRS];
  int             lane_map_reg   [NUM_PAIRS];
  int unsigned    coef_addr_reg;
  apd_apb_txn     coef_txn;
  int             model_state;
  int             model_state_prev;
  longint         state_entry    [8];
  int             clip_cycles    [NUM_PAIRS];
  longint         partner_data_time;
  longint         reset_release_cycle;
  bit             adc_override;
  int             far_slip;         // partner symbols the decisions run ahead by
  int             adc_forced     [NUM_PAIRS][LANES];
  longint         pi_checks;
  int             strobe_gap;

  function new(string test_name, longint seed, int echo_taps, int next_taps, bit use_real);
    this.test_name = test_name;
    this.seed      = seed;
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    rng_near    = new(seed, 4);
    rng_test    = new(seed, 5);
    prbs_master = new(1'b0);
    prbs_slave  = new(1'b1);
    prbs_shared = 1'b0;
    void'($value$plusargs("PRBS_SHARED=%d", prbs_shared));
    channel     = new(seed, echo_taps, next_taps);
    afe         = new(seed);
    if (!channel.randomize()) $fatal(1, "FAIL %s seed %0d: no channel within its constraints", test_name, seed);
    if (!afe.randomize()) $fatal(1, "FAIL %s seed %0d: no AFE offsets within their constraints", test_name, seed);
    partner     = new(seed, prbs_master);
    near_tx     = new(rng_near, prbs_slave);
    apb         = new();
    sb          = new(test_name, seed, echo_taps, next_taps, use_real);
    regmap      = new();
    meter       = new();
    auto_tx          = 1'b1;
    check_outputs_on = 1'b1;
    follow_lanes     = 1'b0;
    check_pi_on      = 1'b0;
    check_cadence_on = 1'b0;
    partner_training = 1'b0;
    pi_checks        = 0;
    strobe_gap       = 0;

    cycle             = 0;
    rst_n             = 1'b0;
    reset_left        = 0;
    reset_age         = 0;
    strobe_count      = 0;
    last_strobe_cycle = -1;
    clear_control_view();
    foreach (adc[p, l]) adc[p][l] = 0;
    foreach (dac[p, l]) dac[p][l] = 0;
    word_time = 0;
    partner_data_time = -1;
    adc_override      = 1'b0;
    far_slip          = 0;
    foreach (adc_forced[p, l]) adc_forced[p][l] = 0;
  endfunction

  // tb view of the registers that shape the checks, back to reset values
  function void clear_control_view();
    soft_rst_reg  = 1'b0;
    prev_stepped  = 1'b0;
    flush_left    = -1;
    enabled       = -1;
    coef_addr_reg = 0;
    coef_txn      = null;
    model_state   = 0;
    model_state_prev = 0;
    foreach (state_entry[s]) state_entry[s] = -1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      deskew_reg[p]   = 0;
      lane_map_reg[p] = p;
      clip_cycles[p]  = 0;
    end
  endfunction

  function void build_channel();
    channel.loop_latency = afe.loop_latency();
    channel.build();
    channel.report();
    next_words();
  endfunction

  // ===========================================================================
  // Test controls
  // ===========================================================================
  // hard reset: i_rst_n low for a number of cycles from the next cycle on
  function void hard_reset(int cycles);
    reset_left = cycles;
    apb.abort();
    apb.hold = 1'b1;
  endfunction

  function bit in_flush();
    return flush_left > 0;
  endfunction

  function bit live();
    return flush_left == 0 && !soft_rst_reg && rst_n;
  endfunction

  // ===========================================================================
  // One clock: called at the rising edge that ends the cycle
  // ===========================================================================
  function void clock();
    apd_apb_txn finished;
    bit         stepped;
    bit         coef_begins;

    stepped     = 1'b0;
    finished    = null;
    coef_begins = 1'b0;

    if (out_strobe) begin
      if (check_cadence_on && rst_n && last_strobe_cycle >= 0 && strobe_gap > 0 &&
          cycle - last_strobe_cycle != strobe_gap)
        sb.fail(cycle, "cycles between strobes", $sformatf("%0d", strobe_gap),
                $sformatf("%0d", cycle - last_strobe_cycle));
      strobe_count++;
      last_strobe_cycle = cycle;
    end

    // PI code against the model, sampling phase from it
    afe.slave = !sb.model.master;
    follow_role();
    if (!rst_n) begin
      afe.restart_clock();
    end else begin
      if (out_pi_code != sb.model.pi_code_out())
        sb.fail(cycle, "o_pi_code", $sformatf("%0d", sb.model.pi_code_out()), $sformatf("%0d", out_pi_code));
      // a probe run samples at the model's code, since the block no longer matches it
      if (out_strobe && !afe.clock_code(sb.model.probing ? sb.model.pi_code_out() : out_pi_code))
        sb.fail(cycle, "AFE elastic buffer fill", $sformatf("1 to %0d words", afe.ELASTIC_DEPTH),
                $sformatf("%0d words at phase count %0d", afe.elastic_fill, afe.phase_codes));
    end

    if (!rst_n) begin
      // hard reset: outputs idle from the second reset cycle
      reset_age++;
      strobe_gap = 0;
      if (reset_age > 1) sb.check_idle(cycle, out_valid, "in hard reset");
      prev_stepped = 1'b0;
    end else begin
      if (reset_age != 0) begin
        reset_age           = 0;
        reset_release_cycle = cycle;
        clear_control_view();
        sb.datapath_reset();
        flush_left = FLUSH_CYCLES;
        enabled    = -FLUSH_CYCLES;
      end

      if (check_pi_on) check_pi_code();

      // output ports of the cycle now ending
      if (prev_stepped) begin
        if (check_outputs_on) sb.check_outputs(cycle, out_valid, out_soft, out_hard);
        meter.observe(this);
      end else begin
        sb.check_idle(cycle, out_valid, "after a cycle without strobe");
      end

      // APB: reads see the registers held in this cycle
      coef_begins = apb.access_begins() && apb.current.addr == REG_COEF_DATA;
      if (coef_begins) begin
        sb.model.coef_access(apb.current.write, coef_addr_reg, int'(apb.current.wdata));
        coef_txn = apb.current;
      end
      // plain reads return the registers held in their setup cycle
      if (apb.in_setup() && !apb.current.write)
        apb.current.model_rdata = sb.model.read_reg(apb.current.addr);
      finished = apb.sample(cycle, out_pready, out_prdata, out_pslverr);
      if (finished != null && finished.addr != REG_COEF_DATA) check_plain_access(finished);

      // enabled cycle
      if (out_strobe) begin
        sb.step(adc, dac);
        stepped    = 1'b1;
        strobe_gap = sb.model.strobe_period();
        meter.after_step(this);
        if (!soft_rst_reg) begin
          if (flush_left > 0) flush_left--;
          if (enabled == 0) time_at_e0 = word_time;
          enabled++;
        end
        for (int p = 0; p < NUM_PAIRS; p++)
          if (live() && enabled > 0 && (adc[p][0] == ADC_RAIL_LOW || adc[p][0] == ADC_RAIL_HIGH ||
                                        adc[p][1] == ADC_RAIL_LOW || adc[p][1] == ADC_RAIL_HIGH))
            clip_cycles[p]++;
      end

      // writes take effect after the cycle
      if (finished != null && finished.write) apply_write(finished);

      // coefficient access against the model: a served access completes in
      // the clock after the model's enabled cycle E + 2, a refused one at any time
      if (coef_txn != null) begin
        int rdata_int;
        bit model_err;
        if (!coef_txn.model_done && sb.model.coef_access_done(rdata_int, model_err)) begin
          coef_txn.model_done       = 1'b1;
          coef_txn.model_rdata      = rdata_int;
          coef_txn.model_err        = model_err;
          coef_txn.model_done_cycle = cycle;
        end
        if (finished == coef_txn) begin
          if (!coef_txn.model_done)
            sb.fail(cycle, "COEF_DATA completion", "wait state",
                    $sformatf("PREADY with PSLVERR %0d", coef_txn.err));
          if (!coef_txn.model_err && cycle != coef_txn.model_done_cycle + 1)
            sb.fail(cycle, "COEF_DATA PREADY cycle", $sformatf("%0d", coef_txn.model_done_cycle + 1),
                    $sformatf("%0d", cycle));
          check_coef_access(coef_txn);
          coef_txn = null;
        end else if (coef_txn.model_done && !coef_txn.model_err && cycle > coef_txn.model_done_cycle) begin
          sb.fail(cycle, "COEF_DATA completion", "PREADY", "wait state");
        end
      end

      // clearing SOFT_RST releases the datapath in the second clock
      if (release_stage == 2) begin
        release_stage = 0;
        sb.datapath_reset();
        flush_left = FLUSH_CYCLES;
        enabled    = -FLUSH_CYCLES;
        for (int p = 0; p < NUM_PAIRS; p++) clip_cycles[p] = 0;
      end else if (release_stage == 1) begin
        release_stage = 2;
      end
      prev_stepped = stepped;
    end

    // training state seen by the transmitters
    model_state = sb.model.state();
    if (model_state != model_state_prev) begin
      state_entry[model_state] = cycle;
      $display("STATE cycle %0d enabled %0d: %0d -> %0d", cycle, enabled, model_state_prev, model_state);
    end
    model_state_prev = model_state;
    if (follow_lanes) follow_model_lanes();
    if (auto_tx) follow_state();

    // words for the next cycle; the channel holds still in a hard reset, so
    // the random strobe of the first cycles cannot move the stimulus
    if (out_strobe && rst_n) next_words();

    // reset pin and APB pins for the next cycle
    if (reset_left > 0) begin
      if (rst_n) sb.hard_reset();
      rst_n = 1'b0;
      reset_left--;
      apb.hold = 1'b1;
    end else begin
      rst_n    = 1'b1;
      apb.hold = 1'b0;
    end
    apb.advance(finished != null);
    cycle++;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function void next_words();
    real analog [NUM_PAIRS][LANES];
    word_time = channel.symbol_time();
    afe.place_samples(channel, word_time);
    if (partner_data_time >= 0 && channel.far_time() >= partner_data_time && partner.mode != TX_DATA) begin
      partner.mode       = TX_DATA;
      partner.data_start = channel.far_time();
    end
    near_tx.next(word_time, dac);
    if (partner.mode != TX_OFF && afe.ppm_origin < 0) afe.ppm_origin = word_time;

    // the partner sends on its own clock, as far as the samples reach
    while (channel.far_time() <= channel.far_needed()) begin
      real symbol [NUM_PAIRS];
      partner.next_symbol(channel.far_time(), symbol);
      channel.push_far(symbol);
    end
    channel.sample(dac, analog);
    afe.convert(analog, adc);
    if (adc_override) begin
      adc = adc_forced;
      if (meter.probe_armed) begin
        adc[meter.probe_pair][0] = adc[meter.probe_pair][0] + meter.probe_adc;
        meter.arm_probe(cycle + 1);
      end
    end
  endfunction

  // every end sends the polynomial of its own role, the partner from its start
  function void follow_role();
    bit local_master;
    local_master       = sb.model.master;
    near_tx.prbs       = (local_master || prbs_shared) ? prbs_master : prbs_slave;
    partner.prbs       = (local_master && !prbs_shared) ? prbs_slave : prbs_master;
    partner.prbs_start = channel.prbs_start;
  endfunction

  // decisions follow the largest far-end tap at the present phase
  function void update_far_slip();
    int  cursor;
    real best;
    cursor = 0;
    best   = 0.0;
    for (int d = -64; d < 64; d++) begin
      real value;
      value = channel.far_at(int'(channel.far_phase_fine[0]), d);
      if (value > best) begin
        best   = value;
        cursor = d;
      end
    end
    far_slip = FAR_PRE - cursor;
  endfunction

  function void follow_model_lanes();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      deskew_reg[p]   = sb.model.deskew_of(p);
      lane_map_reg[p] = sb.model.lane_map_of(p);
    end
  endfunction

  // o_pi_code of the cycle now ending against the code the model drives
  function void check_pi_code();
    pi_checks++;
    if (out_pi_code != sb.model.pi_out())
      sb.fail(cycle, "o_pi_code", $sformatf("%0d", sb.model.pi_out()), $sformatf("%0d", out_pi_code));
  endfunction

  // local PAM2 from the echo-only state, far-end PAM2 from the equalizer state
  function void follow_state();
    if (model_state == ST_SILENT) begin
      near_tx.mode = TX_OFF;
      if (!partner_training) partner.mode = TX_OFF;
      return;
    end

    // both ends train on PAM2 from the entry to state 6 until the test
    // schedules the partner's return to data
    if (model_state == ST_RETRAIN) begin
      if (state_entry[ST_RETRAIN] == cycle) begin
        near_tx.mode      = TX_PAM2;
        partner.mode      = TX_PAM2;
        partner_data_time = -1;
      end
      return;
    end
    if (near_tx.mode == TX_OFF) near_tx.mode = TX_PAM2;
    if (model_state >= ST_EQUALIZER && partner.mode == TX_OFF) partner.mode = TX_PAM2;
    if (model_state == ST_DATA) near_tx.mode = TX_DATA;
  endfunction

  // ===========================================================================
  // Register accesses
  // ===========================================================================
  function void check_plain_access(apd_apb_txn txn);
    bit expected_err;
    expected_err = regmap.error_of(txn.addr, txn.write);
    sb.check_error(cycle, txn.addr, txn.write, txn.err, expected_err);
    if (txn.expect_err >= 0)
      sb.check_error(cycle, txn.addr, txn.write, txn.err, txn.expect_err[0]);
    if (!txn.write && !txn.err) begin
      sb.check_register(cycle, txn.addr, txn.rdata, txn.model_rdata);
      if (sb.model.probing) txn.rdata = txn.model_rdata;
    end
  endfunction

  function void apply_write(apd_apb_txn txn);
    bit was_reset;
    sb.write_reg(txn.addr, txn.wdata, txn.strb);
    if (txn.err) return;
    case (txn.addr)
      REG_CTRL: if (txn.strb[0]) begin
        was_reset    = soft_rst_reg;
        soft_rst_reg = txn.wdata[0];
        if (soft_rst_reg && !was_reset) begin
          flush_left = -1;
          enabled    = -1;
        end
        if (!soft_rst_reg && was_reset) release_stage = 1;
      end
      REG_DESKEW:
        for (int p = 0; p < NUM_PAIRS; p++)
          if (txn.strb[p]) deskew_reg[p] = (txn.wdata[8*p +: 5] > 16) ? 16 : txn.wdata[8*p +: 5];
      REG_LANE_MAP:
        if (txn.strb[0]) for (int i = 0; i < NUM_PAIRS; i++) lane_map_reg[i] = txn.wdata[2*i +: 2];
      REG_COEF_ADDR: coef_addr_reg = sb.model.read_reg(REG_COEF_ADDR);
      default: ;
    endcase
  endfunction

  function void check_coef_access(apd_apb_txn txn);
    sb.coef_checks++;
    sb.check_error(cycle, txn.addr, txn.write, txn.err, txn.model_err);
    if (txn.expect_err >= 0)
      sb.check_error(cycle, txn.addr, txn.write, txn.err, txn.expect_err[0]);
    if (!txn.write && !txn.err) begin
      sb.check_register(cycle, txn.addr, txn.rdata, txn.model_rdata,
                        $sformatf(" at COEF_ADDR 0x%08h", coef_addr_reg));
      if (sb.model.probing) txn.rdata = txn.model_rdata;
    end
  endfunction
endclass
