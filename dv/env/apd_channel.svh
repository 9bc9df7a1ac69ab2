// =============================================================================
// apd_channel.svh : four-pair cable, hybrid and crosstalk model
// =============================================================================

class apd_channel;
  localparam int  HIST      = 4096;
  localparam int  HIST_MASK = HIST - 1;
  localparam real NEXT_REF  = 0.5;
  localparam real ECHO_REF  = 0.5;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  apd_rng rng;
  int     echo_taps;
  int     next_taps;
  real    length_m;
  real    noise_nominal;        // ADC codes rms at 100 m
  real    hybrid_rejection_db [NUM_PAIRS];
  real    return_loss_level;
  real    next_loss_db        [NUM_PAIRS][NUM_PAIRS];
  real    fext_loss_db;         // 0 switches FEXT off
  int     reflection_count;
  real    reflection_loss_db;
  int     skew                [NUM_PAIRS];
  int     pair_source         [NUM_PAIRS];
  int     loop_latency;         // symbols from DAC word to the echo at canceller lag 0

  // ===========================================================================
  // Responses, all referred to the ADC input in codes
  // ===========================================================================
  real    far_response        [NUM_PAIRS][FAR_LEN];
  real    echo_response       [NUM_PAIRS][];
  real    next_response       [NUM_PAIRS][NUM_PAIRS][];
  real    fext_response       [NUM_PAIRS][NUM_PAIRS][FAR_LEN];
  int     reflection_lag      [NUM_PAIRS][$];
  real    reflection_amp      [NUM_PAIRS][$];
  real    noise_rms;
  real    far_pga;

  // ===========================================================================
  // Histories
  // ===========================================================================
  protected int  dac_hist [NUM_PAIRS][HIST];
  protected real far_hist [NUM_PAIRS][HIST];
  protected longint now;

  function new(apd_rng rng, int echo_taps, int next_taps);
    this.rng       = rng;
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    length_m           = 100.0;
    noise_nominal      = 0.3;
    return_loss_level  = 0.012;
    fext_loss_db       = 0.0;
    reflection_count   = 0;
    reflection_loss_db = 60.0;
    loop_latency       = L_AFE_SYMBOLS;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      hybrid_rejection_db[p] = rng.uniform_range(10.0, 16.0);
      skew[p]                = 0;
      pair_source[p]         = p;
      for (int q = 0; q < NUM_PAIRS; q++) next_loss_db[q][p] = rng.uniform_range(25.0, 35.0);
    end
    now = 0;
  endfunction

  // ===========================================================================
  // Cable pulse response
  // ===========================================================================
  // Two-pole cable step response; the first time constant grows with length.
  static function real step_response(real t, real tau1, real tau2);
    if (t <= 0.0) return 0.0;
    return 1.0 - (tau1 * $exp(-t / tau1) - tau2 * $exp(-t / tau2)) / (tau1 - tau2);
  endfunction

  static function real pulse(real t, real tau1, real tau2);
    return step_response(t, tau1, tau2) - step_response(t - 1.0, tau1, tau2);
  endfunction

  static function real cable_tau(real length);
    return 0.25 + 0.022 * length;
  endfunction

  // sampling instant of the pulse peak
  static function real pulse_peak(real tau1, real tau2);
    real best;
    real best_t;
    best   = 0.0;
    best_t = 1.0;
    for (int i = 1; i < 600; i++) begin
      real value;
      value = pulse(0.01 * i, tau1, tau2);
      if (value > best) begin
        best   = value;
        best_t = 0.01 * i;
      end
    end
    return best_t;
  endfunction

  // largest coefficient magnitude the canceller widths expect, 6 dB below full range
  static function real canc_limit(bit is_next, int lag);
    return real'(64'sd1 <<< (canc_coef_w(is_next, lag) - 1)) / 65536.0 / 2.0;
  endfunction

  // ===========================================================================
  // Build every response from the configuration
  // ===========================================================================
  function void build();
    real tau1;
    real peak;
    real cursor_raw;
    real flat;
    real pga_100;
    real scale_echo;
    real scale_next;

    // far-end path and AFE gain
    tau1       = cable_tau(length_m);
    peak       = pulse_peak(tau1, 0.3);
    cursor_raw = pulse(peak, tau1, 0.3);
    flat       = $pow(10.0, -0.04 * length_m / 20.0);
    far_pga    = FAR_CURSOR_CODES / (cursor_raw * flat);
    pga_100    = FAR_CURSOR_CODES / (pulse(pulse_peak(cable_tau(100.0), 0.3), cable_tau(100.0), 0.3)
                                     * $pow(10.0, -0.04 * 100.0 / 20.0));
    noise_rms  = noise_nominal * far_pga / pga_100;
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int k = 0; k < FAR_LEN; k++)
        far_response[p][k] = far_pga * flat * pulse(peak + real'(k - FAR_PRE), tau1, 0.3);

    // hybrid echo and cable return loss
    scale_echo = real'(echo_taps) / real'(ECHO_TAPS_FULL);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real amp;
      real tau_h;
      real phase;
      real main_peak;
      echo_response[p] = new[echo_taps];
      amp   = ECHO_REF * $pow(10.0, -hybrid_rejection_db[p] / 20.0);
      tau_h = rng.uniform_range(0.5, 1.0);
      phase = rng.uniform_range(0.0, 1.0);
      main_peak = pulse(pulse_peak(tau_h, 0.3), tau_h, 0.3);
      for (int j = 0; j < echo_taps; j++) begin
        real value;
        value = pulse(real'(j) + phase, tau_h, 0.3) / main_peak
              - 0.35 * pulse(real'(j) + phase - 2.0, 1.2, 0.4) / main_peak;
        value = amp * value;
        if (j >= 4)
          value += return_loss_level * 0.6 * rng.gauss()
                   * $exp(-real'(j - 4) / (40.0 * scale_echo));
        echo_response[p][j] = clamp_real(value, canc_limit(1'b0, j));
      end
    end

    // NEXT, pair q into pair p
    scale_next = real'(next_taps) / real'(NEXT_TAPS_FULL);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int q = 0; q < NUM_PAIRS; q++) begin
        real amp;
        real tau_n;
        real phase;
        real main_peak;
        next_response[q][p] = new[next_taps];
        if (q == p) begin
          foreach (next_response[q][p][j]) next_response[q][p][j] = 0.0;
          continue;
        end
        amp   = NEXT_REF * $pow(10.0, -next_loss_db[q][p] / 20.0);
        tau_n = rng.uniform_range(0.6, 1.6);
        phase = rng.uniform_range(0.0, 1.0);
        main_peak = pulse(pulse_peak(tau_n, 0.3), tau_n, 0.3);
        for (int j = 0; j < next_taps; j++) begin
          real value;
          value = amp * pulse(real'(j) + phase, tau_n, 0.3) / main_peak;
          value += amp * 0.15 * rng.gauss() * $exp(-real'(j) / (12.0 * scale_next));
          next_response[q][p][j] = clamp_real(value, canc_limit(1'b1, j));
        end
      end

    // FEXT, partner pair q into pair p, off when fext_loss_db is zero
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int q = 0; q < NUM_PAIRS; q++)
        for (int k = 0; k < FAR_LEN; k++) begin
          fext_response[q][p][k] = 0.0;
          if (q != p && fext_loss_db > 0.0 && k > 0)
            fext_response[q][p][k] = $pow(10.0, -fext_loss_db / 20.0)
                                     * (far_response[q][k] - far_response[q][k-1]);
        end

    // weak reflections beyond the dense span
    for (int p = 0; p < NUM_PAIRS; p++) begin
      reflection_lag[p].delete();
      reflection_amp[p].delete();
      for (int r = 0; r < reflection_count; r++) begin
        reflection_lag[p].push_back(rng.range(echo_taps, 1000));
        reflection_amp[p].push_back((rng.coin() ? 1.0 : -1.0) * ECHO_REF
                                    * $pow(10.0, -reflection_loss_db / 20.0));
      end
    end
  endfunction

  static function real clamp_real(real value, real limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // ===========================================================================
  // One cycle: two symbols per pair in, two analog samples per pair out
  // ===========================================================================
  function void step(input int dac [NUM_PAIRS][LANES], input real far_tx [NUM_PAIRS][LANES],
                     output real analog [NUM_PAIRS][LANES]);
    for (int l = 0; l < LANES; l++) begin
      longint n;
      n = now + l;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        dac_hist[p][n & HIST_MASK] = dac[p][l];
        far_hist[p][n & HIST_MASK] = far_tx[p][l];
      end

      for (int p = 0; p < NUM_PAIRS; p++) begin
        real sum;
        int  source;
        sum    = 0.0;
        source = pair_source[p];

        // far-end signal and FEXT
        for (int k = 0; k < FAR_LEN; k++) begin
          longint m;
          m = n - k - skew[p];
          if (m < 0) break;
          sum += far_response[p][k] * far_hist[source][m & HIST_MASK];
          if (fext_loss_db > 0.0)
            for (int q = 0; q < NUM_PAIRS; q++)
              if (q != source)
                sum += fext_response[q][p][k] * far_hist[q][m & HIST_MASK];
        end

        // echo, NEXT and reflections behind the AFE loop latency
        for (int j = 0; j < echo_taps; j++) begin
          longint m;
          m = n - loop_latency - j;
          if (m < 0) break;
          sum += echo_response[p][j] * real'(dac_hist[p][m & HIST_MASK]);
        end
        for (int q = 0; q < NUM_PAIRS; q++) begin
          if (q == p) continue;
          for (int j = 0; j < next_taps; j++) begin
            longint m;
            m = n - loop_latency - j;
            if (m < 0) break;
            sum += next_response[q][p][j] * real'(dac_hist[q][m & HIST_MASK]);
          end
        end
        foreach (reflection_lag[p][r]) begin
          longint m;
          m = n - loop_latency - reflection_lag[p][r];
          if (m >= 0) sum += reflection_amp[p][r] * real'(dac_hist[p][m & HIST_MASK]);
        end

        analog[p][l] = sum + noise_rms * rng.gauss();
      end
    end
    now += LANES;
  endfunction

  function longint symbol_time();
    return now;
  endfunction

  // one line per pair for the log
  function void report();
    $display("CHANNEL length %0.1f m  noise %0.3f codes  pga %0.3f  loop latency %0d",
             length_m, noise_rms, far_pga, loop_latency);
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("CHANNEL pair %0d  far %0.2f %0.2f [%0.2f] %0.2f %0.2f %0.2f  echo peak %0.4f  skew %0d",
               p, far_response[p][FAR_PRE-2], far_response[p][FAR_PRE-1], far_response[p][FAR_PRE],
               far_response[p][FAR_PRE+1], far_response[p][FAR_PRE+2], far_response[p][FAR_PRE+3],
               peak_abs(echo_response[p]), skew[p]);
  endfunction

  static function real peak_abs(real values []);
    real best;
    best = 0.0;
    foreach (values[i]) if (values[i] > best || -values[i] > best) best = (values[i] > 0.0) ? values[i] : -values[i];
    return best;
  endfunction
endclass
