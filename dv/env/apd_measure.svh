// =============================================================================
// apd_measure.svh : error power, latency probes and the reference link
// =============================================================================

typedef class apd_env;

class apd_measure;
  localparam int WINDOW = 4096;

  // data-mode symbol errors against the partner's symbols
  longint symbols     [NUM_PAIRS];
  longint errors      [NUM_PAIRS];
  longint first_error_cycle;

  // error power of the port soft symbols, per window of WINDOW symbols per pair
  real    window_sum  [NUM_PAIRS];
  int     window_count[NUM_PAIRS];
  real    window_mse  [NUM_PAIRS][$];
  real    window_peak;
  longint window_end  [$];
  bit     window_data [$];

  // error power of the bit-exact and real-valued models' slicer errors, data mode only
  real    model_sum   [NUM_PAIRS];
  longint model_count [NUM_PAIRS];
  real    real_sum    [NUM_PAIRS];
  longint real_count  [NUM_PAIRS];
  bit     model_on;
  bit     verbose;

  // An interval that must stay clean ends the run at its first error, unless
  // +ERRORS_TO_END asks for the full count.
  bit     stop_on_error;
  bit     errors_to_end;

  // latency probe: cycle the marked word was presented, first cycle it shows
  bit     probe_armed;
  longint probe_cycle;
  int     probe_pair;
  int     probe_adc;
  int     probe_level;
  longint probe_seen;

  function new();
    clear();
    probe_armed = 1'b0;
    probe_cycle = -1;
    probe_seen  = -1;
    model_on    = 1'b0;
    verbose     = $test$plusargs("VERBOSE");
    errors_to_end = $test$plusargs("ERRORS_TO_END");
  endfunction

  function void clear();
    first_error_cycle = -1;
    stop_on_error     = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      symbols[p]      = 0;
      errors[p]       = 0;
      window_sum[p]   = 0.0;
      window_count[p] = 0;
      window_mse[p].delete();
      model_sum[p]    = 0.0;
      model_count[p]  = 0;
      real_sum[p]     = 0.0;
      real_count[p]   = 0;
    end
    window_end.delete();
    window_data.delete();
  endfunction

  function void clear_model();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      model_sum[p]   = 0.0;
      model_count[p] = 0;
      real_sum[p]    = 0.0;
      real_count[p]  = 0;
    end
  endfunction

  // ===========================================================================
  // Output ports in the clock after an enabled cycle
  // ===========================================================================
  function void observe(apd_env env);
    longint previous;
    bit     data_mode;
    if (!env.out_valid || env.enabled <= 0) begin
      latency_probe(env);
      return;
    end
    previous  = env.enabled - 1;
    data_mode = (env.model_state == ST_DATA);

    for (int i = 0; i < NUM_PAIRS; i++) begin
      int pair;
      pair = env.lane_map_reg[i];
      for (int l = 0; l < LANES; l++) begin
        longint n;
        real    error;
        int     level;
        n = 2 * (previous - (RX_LATENCY - 1)) + l - env.deskew_reg[pair];

        // error power of the soft symbol
        if (data_mode) begin
          level = 2 * env.out_hard[i][l] - PAM16_MAX;
          error = real'(env.out_soft[i][l]) / 4.0 - real'(level);
        end else begin
          level = env.out_hard[i][l][0] ? PAM2_UNITS : -PAM2_UNITS;
          error = real'(env.out_soft[i][l]) / 4.0 - real'(level);
        end
        window_sum[pair] += error * error;
        if (error * error > window_peak) window_peak = error * error;
        window_count[pair]++;

        // symbol errors once the partner's THP symbols have settled in
        if (data_mode && n >= 0 && env.partner.mode == TX_DATA) begin
          longint sent_time;
          int     sent;
          sent_time = n + env.time_at_e0 - FAR_PRE - env.channel.skew[pair] + env.far_slip;
          sent      = env.partner.data_symbol(env.channel.pair_source[pair], sent_time);
          if (sent != 99 && sent_time >= env.partner.data_start + DATA_GUARD_SYMBOLS) begin
            symbols[pair]++;
            if (sent != level) begin
              errors[pair]++;
              if (first_error_cycle < 0) begin
                first_error_cycle = env.cycle;
                $display("SER first error cycle %0d pair %0d symbol %0d sent %0d decided %0d",
                         env.cycle, pair, n, sent, level);
              end
              if (stop_on_error && !errors_to_end)
                env.sb.fail(env.cycle, "data-mode symbol errors", "0",
                            $sformatf("1 of %0d (pair %0d)", total_symbols(), pair));
            end
          end
        end
      end
    end

    if (window_count[0] >= WINDOW) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        window_mse[p].push_back(window_count[p] ? window_sum[p] / window_count[p] : 0.0);
        window_sum[p]   = 0.0;
        window_count[p] = 0;
      end
      window_end.push_back(2 * previous);
      window_data.push_back(data_mode);
      if (verbose)
        $display("WINDOW symbol %0d state %0d mse %0.4f %0.4f %0.4f %0.4f peak %0.2f clips %0d %0d %0d %0d",
                 2 * previous, env.model_state, window_mse[0][$], window_mse[1][$], window_mse[2][$],
                 window_mse[3][$], $sqrt(window_peak), env.clip_cycles[0], env.clip_cycles[1],
                 env.clip_cycles[2], env.clip_cycles[3]);
      if (verbose && env.sb.use_real)
        $display("WINDOW real model mse %0.4f %0.4f %0.4f %0.4f state %0d", env.sb.real_model.mse(0),
                 env.sb.real_model.mse(1), env.sb.real_model.mse(2), env.sb.real_model.mse(3),
                 env.sb.real_model.state());
      window_peak = 0.0;
    end
    latency_probe(env);
  endfunction

  // the models' own slicer errors, taken after every enabled cycle
  function void after_step(apd_env env);
    if (!model_on || env.sb.model.state() != ST_DATA) return;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        real error;
        error = real'(env.sb.model.slicer_error(p, l)) / 256.0;
        model_sum[p] += error * error;
        model_count[p]++;
        if (env.sb.use_real && env.sb.real_model.state() == ST_DATA) begin
          error = env.sb.real_model.slicer_error(p, l);
          real_sum[p] += error * error;
          real_count[p]++;
        end
      end
  endfunction

  // ===========================================================================
  // Latency probe
  // ===========================================================================
  // the next ADC word of pair p, lane 0, carries an extra step of adc codes
  function void request_probe(int pair, int adc, int level);
    probe_armed = 1'b1;
    probe_pair  = pair;
    probe_adc   = adc;
    probe_level = level;
    probe_cycle = -1;
    probe_seen  = -1;
  endfunction

  function void arm_probe(longint cycle);
    probe_armed = 1'b0;
    probe_cycle = cycle;
  endfunction

  function void latency_probe(apd_env env);
    if (probe_cycle < 0 || probe_seen >= 0 || !env.out_valid) return;
    for (int l = 0; l < LANES; l++)
      if (env.out_soft[probe_pair][l] >= probe_level) probe_seen = env.cycle;
  endfunction

  // ===========================================================================
  // Figures
  // ===========================================================================
  function longint total_errors();
    longint sum;
    sum = 0;
    for (int p = 0; p < NUM_PAIRS; p++) sum += errors[p];
    return sum;
  endfunction

  function longint total_symbols();
    longint sum;
    sum = 0;
    for (int p = 0; p < NUM_PAIRS; p++) sum += symbols[p];
    return sum;
  endfunction

  // probability of at most k events at the given Poisson mean
  static function real poisson_cdf(longint k, real mean);
    real term;
    real sum;
    term = -mean;
    sum  = $exp(term);
    for (longint i = 1; i <= k; i++) begin
      term += $ln(mean / real'(i));
      sum  += $exp(term);
    end
    return sum;
  endfunction

  // One-sided 95 % upper bound of an error rate from the errors seen in the
  // symbols checked, the Poisson mean at which that many errors or fewer
  // have a 5 % chance. With no error it is close to 3 / checked.
  static function real error_bound(longint seen, longint checked);
    real low;
    real high;
    if (checked <= 0) return 1.0;
    low  = real'(seen);
    high = real'(seen) + 10.0 * $sqrt(real'(seen) + 1.0) + 10.0;
    repeat (60) begin
      real middle;
      middle = 0.5 * (low + high);
      if (poisson_cdf(seen, middle) > 0.05) low = middle;
      else high = middle;
    end
    return high / real'(checked);
  endfunction

  // mean of the last count windows of pair p, as SNR of PAM16 in dB
  static function real snr_of_mse(real mse);
    real signal;
    signal = real'((PAM16_MAX + 1) * (PAM16_MAX + 1) - 1) / 3.0;
    if (mse <= 0.0) return 99.0;
    return 10.0 * $log10(signal / mse);
  endfunction

  function real window_snr(int pair, int first, int count);
    real sum;
    sum = 0.0;
    for (int w = first; w < first + count; w++) sum += window_mse[pair][w];
    return snr_of_mse(sum / count);
  endfunction

  function real model_snr(int pair);
    if (model_count[pair] == 0) return 0.0;
    return snr_of_mse(model_sum[pair] / model_count[pair]);
  endfunction

  function real real_snr(int pair);
    if (real_count[pair] == 0) return 0.0;
    return snr_of_mse(real_sum[pair] / real_count[pair]);
  endfunction
endclass

// =============================================================================
// Reference link of the accuracy figure
// =============================================================================
// The partner's precoder is matched to one receiver only. The real-valued
// model has its own DFE taps, so it sees the ADC words of a second link whose
// partner precodes the same symbols with those taps. Both links share the
// echo, NEXT, noise and ADC rounding of every sample.
class apd_ref_partner extends apd_partner;
  function new(longint seed, apd_prbs prbs);
    super.new(seed, prbs);
  endfunction

  // value sent age symbols before the newest one
  function real sent_value(int pair, int age);
    return sent[pair][age];
  endfunction
endclass

class apd_ref_link extends apd_model_pkg::apd_real_model;
  localparam int RING = 256;
  localparam int RING_MASK = RING - 1;

  apd_env         env;
  apd_ref_partner partner;
  real            ref_taps [NUM_PAIRS][DFE_TAPS];
  real            main_tx  [NUM_PAIRS][RING];
  real            ref_tx   [NUM_PAIRS][RING];
  longint         logged;

  function new(int echo_taps, int next_taps, apd_env env, apd_ref_partner partner);
    super.new(echo_taps, next_taps);
    this.env     = env;
    this.partner = partner;
    logged       = -1;
    foreach (ref_taps[p, k]) ref_taps[p][k] = 0.0;
    foreach (main_tx[p, t]) begin
      main_tx[p][t] = 0.0;
      ref_tx[p][t]  = 0.0;
    end
  endfunction

  // the model's own DFE taps to the reference partner, unrounded
  function void export_dfe();
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int k = 1; k <= DFE_TAPS; k++)
        ref_taps[env.channel.pair_source[p]][k - 1] = dfe_tap(p, k);
  endfunction

  // both partners' symbols up to the newest one sent
  function void log_partner(longint newest);
    for (longint t = (logged < newest - 1) ? newest - 1 : logged + 1; t <= newest; t++) begin
      for (int q = 0; q < NUM_PAIRS; q++) begin
        real value;
        main_tx[q][t & RING_MASK] = partner.sent_value(q, int'(newest - t));
        value = main_tx[q][t & RING_MASK];
        if (partner.mode == TX_DATA && partner.data_start >= 0 && t >= partner.data_start) begin
          value = real'(partner.data_symbol(q, t));
          for (int k = 0; k < DFE_TAPS; k++)
            value -= ref_taps[q][k] / DFE_TAP_SCALE * ref_tx[q][(t - 1 - k) & RING_MASK];
          value = apd_partner::modulo(value);
        end
        ref_tx[q][t & RING_MASK] = value;
      end
      logged = t;
    end
  endfunction

  // far-end and FEXT difference between the links at ADC symbol time n
  function real far_difference(int pair, longint n);
    real sum;
    int  source;
    sum    = 0.0;
    source = env.channel.pair_source[pair];
    for (int k = 0; k < FAR_LEN; k++) begin
      longint m;
      int     slot;
      m = n - k - env.channel.skew[pair];
      if (m < 0 || n - m >= RING) break;
      slot = int'(m & RING_MASK);
      sum += env.channel.far_response[pair][k] * (ref_tx[source][slot] - main_tx[source][slot]);
      if (env.channel.fext_loss_db > 0.0)
        for (int q = 0; q < NUM_PAIRS; q++)
          if (q != source)
            sum += env.channel.fext_response[q][pair][k] * (ref_tx[q][slot] - main_tx[q][slot]);
    end
    return sum;
  endfunction

  virtual function void step(input int adc[4][2], input int dac[4][2]);
    real sample[4][2];
    bit  data_sent;
    log_partner(env.word_time + LANES - 1);
    data_sent = partner.mode == TX_DATA;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        sample[p][l] = real'(adc[p][l]);
        if (data_sent) sample[p][l] += far_difference(p, env.word_time + l);
        if (sample[p][l] > real'(ADC_RAIL_HIGH)) sample[p][l] = real'(ADC_RAIL_HIGH);
        if (sample[p][l] < real'(ADC_RAIL_LOW)) sample[p][l] = real'(ADC_RAIL_LOW);
      end
    step_samples(adc, sample, dac);
  endfunction
endclass
