// =============================================================================
// apd_measure.svh : symbol errors, error power and latency probes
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

  // error power of the bit-exact model's slicer error, data mode only
  real    model_sum   [NUM_PAIRS];
  longint model_count [NUM_PAIRS];
  bit     model_on;
  bit     verbose;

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
  endfunction

  function void clear();
    first_error_cycle = -1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      symbols[p]      = 0;
      errors[p]       = 0;
      window_sum[p]   = 0.0;
      window_count[p] = 0;
      window_mse[p].delete();
      model_sum[p]    = 0.0;
      model_count[p]  = 0;
    end
    window_end.delete();
    window_data.delete();
  endfunction

  function void clear_model();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      model_sum[p]   = 0.0;
      model_count[p] = 0;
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
          sent_time = n + env.time_at_e0 - FAR_PRE - env.channel.skew[pair];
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

  // bit-exact model's own slicer error, taken after every enabled cycle
  function void after_step(apd_env env);
    if (!model_on || env.sb.model.state() != ST_DATA) return;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        real error;
        error = real'(env.sb.model.slicer_error(p, l)) / 256.0;
        model_sum[p] += error * error;
        model_count[p]++;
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
endclass
