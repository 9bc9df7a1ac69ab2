// =============================================================================
// apd_channel.svh : four-pair cable, hybrid and crosstalk model
// =============================================================================

class apd_channel;
  localparam int  HIST            = 4096;
  localparam int  HIST_MASK       = HIST - 1;
  localparam real NEXT_REF        = 0.5;
  localparam real ECHO_REF        = 0.5;
  localparam int  MAX_REFLECTIONS = 4;
  localparam int  REFLECTION_LAST = 1000;
  localparam int  REFLECTION_PRE  = 1;
  localparam int  REFLECTION_TAPS = 8;
  localparam int  SKEW_MAX        = 2 * DESKEW_MAX;
  localparam int  FEXT_SEGMENTS   = 32;
  localparam int  FEXT_OFFSETS    = SKEW_MAX + 1;
  // round-trip cable length per symbol of echo lag at 800 MBd
  localparam real METRES_PER_LAG  = 0.25;
  localparam int  PI_CODES        = 128;
  localparam int  FINE_STEPS      = 1024;
  localparam int  FINE_PER_CODE   = FINE_STEPS / PI_CODES;
  localparam int  SINC_HALF       = 8;
  // clean far-end channel: raised-cosine pulse, peak codes per unit, noise
  localparam real CLEAN_ROLL_OFF  = 0.5;
  localparam real CLEAN_PEAK      = 8.0;
  localparam real CLEAN_NOISE     = 1.0;

  // ===========================================================================
  // Random parameters, one randomize() per channel
  // ===========================================================================
  rand int unsigned length_dm;
  rand int unsigned insertion_loss_mdb;                // per metre
  rand int unsigned noise_mcodes;
  rand int unsigned hybrid_cdb         [NUM_PAIRS];
  rand int unsigned echo_tau_milli     [NUM_PAIRS];
  rand int unsigned echo_phase_milli   [NUM_PAIRS];
  rand int unsigned next_cdb           [NUM_PAIRS][NUM_PAIRS];
  rand int unsigned next_tau_milli     [NUM_PAIRS][NUM_PAIRS];
  rand int unsigned next_phase_milli   [NUM_PAIRS][NUM_PAIRS];
  rand int unsigned fext_cdb;
  rand int          skew               [NUM_PAIRS];
  rand int unsigned reflections        [NUM_PAIRS];
  rand int          reflection_peak    [NUM_PAIRS][MAX_REFLECTIONS];
  rand int unsigned reflection_cdb     [NUM_PAIRS][MAX_REFLECTIONS];
  rand bit          reflection_negative[NUM_PAIRS][MAX_REFLECTIONS];

  constraint length_c {length_dm inside {[10 : 1000]};}
  constraint insertion_loss_c {insertion_loss_mdb inside {[35 : 45]};}
  constraint noise_c {noise_mcodes inside {[280 : 320]};}
  constraint hybrid_c {
    foreach (hybrid_cdb[p]) {
      hybrid_cdb[p] inside {[1000 : 1600]};
      echo_tau_milli[p] inside {[500 : 1000]};
      echo_phase_milli[p] inside {[0 : 999]};
    }
  }
  constraint next_c {
    foreach (next_cdb[q, p]) {
      next_cdb[q][p] inside {[2500 : 3500]};
      next_tau_milli[q][p] inside {[600 : 1600]};
      next_phase_milli[q][p] inside {[0 : 999]};
    }
  }
  constraint fext_c {fext_cdb inside {[4000 : 6000]};}
  constraint skew_c {foreach (skew[p]) skew[p] inside {[0 : SKEW_MAX]};}
  // skew stays zero until a test programs DESKEW for it
  constraint skew_zero_c {foreach (skew[p]) skew[p] == 0;}
  // pulses of one pair stay apart and beyond the dense span
  constraint reflection_c {
    foreach (reflections[p]) reflections[p] inside {[0 : MAX_REFLECTIONS]};
    foreach (reflection_peak[p, r]) {
      reflection_peak[p][r] inside {[echo_taps + REFLECTION_PRE : REFLECTION_LAST]};
      reflection_cdb[p][r] inside {[3000 : 6000]};
      if (r > 0) reflection_peak[p][r] >= reflection_peak[p][r-1] + REFLECTION_TAPS;
    }
  }

  // The solver alone returns values crowded at the range limits and takes
  // seconds per call, so every field gets a soft target drawn uniformly from
  // the seeded pool in pre_randomize(). Hard constraints of a test still win,
  // but each soft target they overrule costs the solver another pass, so the
  // targets follow the switches below and a test that pins a field inline
  // should pin few.
  protected bit skew_on;
  protected bit strongest_on;

  // random skew instead of zero
  function void use_skew(bit on);
    skew_on = on;
    skew_zero_c.constraint_mode(!on);
  endfunction

  // strongest hybrid echo, NEXT coupling and reflections
  function void use_strongest(bit on);
    strongest_on = on;
    strongest_c.constraint_mode(on);
  endfunction
  protected int pick_scalar [4];
  protected int pick_pair   [NUM_PAIRS][6];
  protected int pick_path   [NUM_PAIRS][NUM_PAIRS][3];
  protected int pick_peak   [NUM_PAIRS][MAX_REFLECTIONS];
  protected int pick_level  [NUM_PAIRS][MAX_REFLECTIONS];
  protected int pick_sign   [NUM_PAIRS][MAX_REFLECTIONS];

  constraint spread_c {
    soft length_dm == pick_scalar[0];
    soft insertion_loss_mdb == pick_scalar[1];
    soft noise_mcodes == pick_scalar[2];
    soft fext_cdb == pick_scalar[3];
    foreach (hybrid_cdb[p]) {
      soft hybrid_cdb[p] == pick_pair[p][0];
      soft echo_tau_milli[p] == pick_pair[p][1];
      soft echo_phase_milli[p] == pick_pair[p][2];
      soft skew[p] == pick_pair[p][3];
      soft reflections[p] == pick_pair[p][4];
    }
    foreach (next_cdb[q, p]) {
      soft next_cdb[q][p] == pick_path[q][p][0];
      soft next_tau_milli[q][p] == pick_path[q][p][1];
      soft next_phase_milli[q][p] == pick_path[q][p][2];
    }
    foreach (reflection_peak[p, r]) {
      soft reflection_peak[p][r] == pick_peak[p][r];
      soft reflection_cdb[p][r] == pick_level[p][r];
      soft reflection_negative[p][r] == pick_sign[p][r];
    }
  }

  function void pre_randomize();
    pick_scalar[0] = draw_rng.range(10, 1000);
    pick_scalar[1] = draw_rng.range(35, 45);
    pick_scalar[2] = draw_rng.range(280, 320);
    pick_scalar[3] = draw_rng.range(4000, 6000);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int span;
      pick_pair[p][0] = draw_rng.range(1000, 1600);
      pick_pair[p][1] = draw_rng.range(500, 1000);
      pick_pair[p][2] = draw_rng.range(0, 999);
      pick_pair[p][3] = skew_on ? draw_rng.range(0, SKEW_MAX) : 0;
      pick_pair[p][4] = draw_rng.range(0, MAX_REFLECTIONS);
      for (int q = 0; q < NUM_PAIRS; q++) begin
        pick_path[q][p][0] = draw_rng.range(2500, 3500);
        pick_path[q][p][1] = draw_rng.range(600, 1600);
        pick_path[q][p][2] = draw_rng.range(0, 999);
      end

      // ordered peaks: uniform points in the span left after the spacing
      span = REFLECTION_LAST - (echo_taps + REFLECTION_PRE)
             - (MAX_REFLECTIONS - 1) * REFLECTION_TAPS;
      for (int r = 0; r < MAX_REFLECTIONS; r++) begin
        int value;
        int slot;
        value = draw_rng.range(0, span);
        for (slot = r; slot > 0 && pick_peak[p][slot-1] > value; slot--)
          pick_peak[p][slot] = pick_peak[p][slot-1];
        pick_peak[p][slot] = value;
      end
      for (int r = 0; r < MAX_REFLECTIONS; r++) begin
        pick_peak[p][r] += echo_taps + REFLECTION_PRE + r * REFLECTION_TAPS;
        pick_level[p][r] = draw_rng.range(3000, 6000);
        pick_sign[p][r]  = draw_rng.range(0, 1);
      end

      if (strongest_on) begin
        pick_pair[p][0] = 1000;
        pick_pair[p][4] = MAX_REFLECTIONS;
        for (int q = 0; q < NUM_PAIRS; q++) pick_path[q][p][0] = 2500;
        for (int r = 0; r < MAX_REFLECTIONS; r++) pick_level[p][r] = 3000;
      end
    end
  endfunction

  // strongest hybrid echo, NEXT and reflections, off unless a test enables it
  constraint strongest_c {
    foreach (hybrid_cdb[p]) hybrid_cdb[p] == 1000;
    foreach (next_cdb[q, p]) next_cdb[q][p] == 2500;
    foreach (reflections[p]) reflections[p] == MAX_REFLECTIONS;
    foreach (reflection_cdb[p, r]) reflection_cdb[p][r] == 3000;
  }

  // ===========================================================================
  // Configuration in engineering units, set from the random parameters
  // ===========================================================================
  apd_rng draw_rng;
  apd_rng shape_rng;
  apd_rng noise_rng;
  apd_rng start_rng;
  int     echo_taps;
  int     next_taps;
  real    length_m;
  real    insertion_loss_db;    // per metre
  real    noise_nominal;        // ADC codes rms at 100 m
  real    hybrid_rejection_db [NUM_PAIRS];
  real    return_loss_level;
  real    next_loss_db        [NUM_PAIRS][NUM_PAIRS];
  real    fext_loss_db;         // 0 switches FEXT off
  int     reflection_count;     // negative takes the random count of each pair
  int     pair_source         [NUM_PAIRS];
  bit     invert              [NUM_PAIRS];     // polarity swap inside the pair
  int     loop_latency;         // symbols from DAC word to the echo onset
  int     prbs_start;           // partner's sequence index minus the local one
  bit     clean_far;            // raised-cosine far end, no echo or crosstalk, uniform noise
  bit     randomized;
  bit     built;

  // reflections placed by a test, kept through a rebuild
  int     placed_pair         [$];
  int     placed_lag          [$];
  real    placed_db           [$];
  bit     placed_negative     [$];

  // ===========================================================================
  // Responses, all referred to the ADC input in codes
  // ===========================================================================
  real    far_response        [NUM_PAIRS][FAR_LEN];
  real    echo_response       [NUM_PAIRS][];
  real    next_response       [NUM_PAIRS][NUM_PAIRS][];
  real    fext_response       [NUM_PAIRS][NUM_PAIRS][FAR_LEN];
  int     reflection_lag      [NUM_PAIRS][$];        // one entry per tap
  real    reflection_amp      [NUM_PAIRS][$];
  real    noise_rms;
  real    far_pga;

  // ===========================================================================
  // Shapes behind the responses, kept for sampling between symbols
  // ===========================================================================
  protected real    far_gain;
  protected real    far_peak;
  protected real    far_tau;
  protected real    fext_gain;
  protected real    echo_amp          [NUM_PAIRS];
  protected real    echo_tau          [NUM_PAIRS];
  protected real    echo_offset       [NUM_PAIRS];
  protected real    echo_main         [NUM_PAIRS];
  protected real    echo_ripple       [NUM_PAIRS][];
  protected real    next_amp          [NUM_PAIRS][NUM_PAIRS];
  protected real    next_tau          [NUM_PAIRS][NUM_PAIRS];
  protected real    next_offset       [NUM_PAIRS][NUM_PAIRS];
  protected real    next_main         [NUM_PAIRS][NUM_PAIRS];
  protected real    next_ripple       [NUM_PAIRS][NUM_PAIRS][];
  protected int     shape_first_lag   [NUM_PAIRS][$];
  protected real    shape_level       [NUM_PAIRS][$];
  protected real    shape_tau         [NUM_PAIRS][$];
  protected real    shape_peak        [NUM_PAIRS][$];

  // responses at a fractional phase, built on first use
  protected bit     far_row_built     [FINE_STEPS];
  protected real    far_row           [FINE_STEPS][FAR_LEN + 1];
  protected bit     code_built        [PI_CODES];
  protected real    echo_code         [PI_CODES][NUM_PAIRS][];
  protected real    next_code         [PI_CODES][NUM_PAIRS][NUM_PAIRS][];
  protected int     reflection_code_lag [PI_CODES][NUM_PAIRS][$];
  protected real    reflection_code_amp [PI_CODES][NUM_PAIRS][$];

  // ===========================================================================
  // Sampling phase of the coming cycle
  // ===========================================================================
  // The echo phase counts PI codes from the phase the responses were built
  // at, unwrapped (128 codes per symbol). The far-end phase is in steps of
  // 1/FINE_STEPS symbol per lane, unwrapped.
  int     echo_phase_codes;
  longint far_phase_fine    [LANES];

  // ===========================================================================
  // Histories
  // ===========================================================================
  protected int  dac_hist [NUM_PAIRS][HIST];
  protected real far_hist [NUM_PAIRS][HIST];
  real           echo_part [NUM_PAIRS][HIST];   // echo, NEXT and reflections
  protected longint now;
  protected longint far_next;

  // The owner calls randomize() after new(). Inside the constructor Verilator
  // returns success without solving, and every field stays zero.
  function new(longint seed, int echo_taps, int next_taps);
    this.echo_taps = echo_taps;
    this.next_taps = next_taps;
    draw_rng  = new(seed, 10);
    shape_rng = new(seed, 11);
    noise_rng = new(seed, 12);
    srandom(apd_rng::seed_of(seed, 13));

    // The two ends start at an arbitrary relative time. The draw has its own
    // stream, so the other channel fields keep their values on every seed.
    start_rng = new(seed, 14);
    if (!$value$plusargs("PRBS_START=%d", prbs_start)) prbs_start = start_rng.range(0, PRBS_PERIOD - 1);
    prbs_start = prbs_start % PRBS_PERIOD;
    if (prbs_start < 0) prbs_start += PRBS_PERIOD;

    return_loss_level = 0.012;
    reflection_count  = -1;
    clean_far         = 1'b0;
    loop_latency      = L_AFE_SYMBOLS;
    randomized        = 1'b0;
    built             = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_source[p] = p;
      invert[p]      = 1'b0;
    end
    use_skew(1'b0);
    use_strongest(1'b0);
    now      = 0;
    far_next = 0;
    echo_phase_codes = 0;
    foreach (far_phase_fine[l]) far_phase_fine[l] = 0;
  endfunction

  function void post_randomize();
    randomized        = 1'b1;
    length_m          = real'(length_dm) / 10.0;
    insertion_loss_db = real'(insertion_loss_mdb) / 1000.0;
    noise_nominal     = real'(noise_mcodes) / 1000.0;
    fext_loss_db      = real'(fext_cdb) / 100.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      hybrid_rejection_db[p] = real'(hybrid_cdb[p]) / 100.0;
      for (int q = 0; q < NUM_PAIRS; q++) next_loss_db[q][p] = real'(next_cdb[q][p]) / 100.0;
    end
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

  // raised-cosine pulse of the clean channel, 1 at t = 0
  static function real raised_cosine(real t);
    real pi;
    real taper;
    pi    = 3.14159265358979;
    taper = 1.0 - 4.0 * CLEAN_ROLL_OFF * CLEAN_ROLL_OFF * t * t;
    if (t == 0.0) return 1.0;
    if (taper < 1.0e-9 && taper > -1.0e-9)
      return pi / 4.0 * $sin(pi / (2.0 * CLEAN_ROLL_OFF)) / (pi / (2.0 * CLEAN_ROLL_OFF));
    return $sin(pi * t) / (pi * t) * $cos(pi * CLEAN_ROLL_OFF * t) / taper;
  endfunction

  // far-end pulse at t symbols from the cursor
  function real far_shape(real t);
    if (clean_far) return CLEAN_PEAK * raised_cosine(t);
    return far_gain * pulse(far_peak + t, far_tau, 0.3);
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

    if (!randomized) $fatal(1, "FAIL channel: build() before randomize()");

    // far-end path and AFE gain
    tau1       = cable_tau(length_m);
    peak       = pulse_peak(tau1, 0.3);
    cursor_raw = pulse(peak, tau1, 0.3);
    flat       = $pow(10.0, -insertion_loss_db * length_m / 20.0);
    far_pga    = FAR_CURSOR_CODES / (cursor_raw * flat);
    pga_100    = FAR_CURSOR_CODES / (pulse(pulse_peak(cable_tau(100.0), 0.3), cable_tau(100.0), 0.3)
                                     * $pow(10.0, -insertion_loss_db * 100.0 / 20.0));
    noise_rms  = noise_nominal * far_pga / pga_100;
    far_gain   = far_pga * flat;
    far_peak   = peak;
    far_tau    = tau1;

    // the clean channel has no cable, so its gain and noise are fixed
    if (clean_far) begin
      far_pga      = 1.0;
      noise_rms    = CLEAN_NOISE / $sqrt(3.0);
      fext_loss_db = 0.0;
    end
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int k = 0; k < FAR_LEN; k++)
        far_response[p][k] = far_shape(real'(k - FAR_PRE));

    // hybrid echo and cable return loss
    scale_echo = real'(echo_taps) / real'(ECHO_TAPS_FULL);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real amp;
      real tau_h;
      real phase;
      real main_peak;
      echo_response[p] = new[echo_taps];
      echo_ripple[p]   = new[echo_taps];
      amp   = clean_far ? 0.0 : ECHO_REF * $pow(10.0, -hybrid_rejection_db[p] / 20.0);
      tau_h = real'(echo_tau_milli[p]) / 1000.0;
      phase = real'(echo_phase_milli[p]) / 1000.0;
      main_peak = pulse(pulse_peak(tau_h, 0.3), tau_h, 0.3);
      echo_amp[p]    = amp;
      echo_tau[p]    = tau_h;
      echo_offset[p] = phase;
      echo_main[p]   = main_peak;
      for (int j = 0; j < echo_taps; j++) begin
        real value;
        real ripple;
        value  = echo_shape(p, real'(j));
        ripple = 0.0;
        if (j >= 4 && !clean_far)
          ripple = return_loss_level * 0.6 * shape_rng.gauss()
                   * $exp(-real'(j - 4) / (40.0 * scale_echo));
        echo_ripple[p][j]    = ripple;
        echo_response[p][j]  = value + ripple;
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
        next_ripple[q][p]   = new[next_taps];
        next_amp[q][p]      = 0.0;
        if (q == p) begin
          foreach (next_response[q][p][j]) begin
            next_response[q][p][j] = 0.0;
            next_ripple[q][p][j]   = 0.0;
          end
          continue;
        end
        amp   = clean_far ? 0.0 : NEXT_REF * $pow(10.0, -next_loss_db[q][p] / 20.0);
        tau_n = real'(next_tau_milli[q][p]) / 1000.0;
        phase = real'(next_phase_milli[q][p]) / 1000.0;
        main_peak = pulse(pulse_peak(tau_n, 0.3), tau_n, 0.3);
        next_amp[q][p]    = amp;
        next_tau[q][p]    = tau_n;
        next_offset[q][p] = phase;
        next_main[q][p]   = main_peak;
        for (int j = 0; j < next_taps; j++) begin
          real value;
          real ripple;
          value  = next_shape(q, p, real'(j));
          ripple = amp * 0.15 * shape_rng.gauss() * $exp(-real'(j) / (12.0 * scale_next));
          next_ripple[q][p][j]   = ripple;
          next_response[q][p][j] = value + ripple;
        end
      end

    // FEXT, partner pair q into pair p, off when fext_loss_db is zero
    fext_gain = $pow(10.0, -fext_loss_db / 20.0);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int q = 0; q < NUM_PAIRS; q++)
        for (int k = 0; k < FAR_LEN; k++) begin
          fext_response[q][p][k] = 0.0;
          if (q != p && fext_loss_db > 0.0 && k > 0)
            fext_response[q][p][k] = $pow(10.0, -fext_loss_db / 20.0)
                                     * (far_response[q][k] - far_response[q][k-1]);
        end

    // reflections beyond the dense span, random ones first
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int count;
      reflection_lag[p].delete();
      reflection_amp[p].delete();
      shape_first_lag[p].delete();
      shape_level[p].delete();
      shape_tau[p].delete();
      shape_peak[p].delete();
      count = (reflection_count < 0) ? int'(reflections[p]) : reflection_count;
      if (clean_far) count = 0;
      if (count > MAX_REFLECTIONS) count = MAX_REFLECTIONS;
      for (int r = 0; r < count; r++)
        insert_reflection(p, reflection_peak[p][r], real'(reflection_cdb[p][r]) / 100.0,
                          reflection_negative[p][r]);
    end
    foreach (placed_pair[i])
      insert_reflection(placed_pair[i], placed_lag[i] - lag_offset(), placed_db[i], placed_negative[i]);
    foreach (far_row_built[i]) far_row_built[i] = 1'b0;
    foreach (code_built[c]) code_built[c] = 1'b0;
    built = 1'b1;
  endfunction

  // ===========================================================================
  // Reflections
  // ===========================================================================
  // Pulse of a reflection whose peak sits at the given lag, shaped by the
  // cable of the round trip and scaled to its peak.
  static function void reflection_shape(int lag, real below_ref_db, bit negative,
                                        output real taps [REFLECTION_TAPS]);
    real tau_r;
    real peak;
    real level;
    tau_r = cable_tau(METRES_PER_LAG * real'(lag));
    peak  = pulse_peak(tau_r, 0.3);
    level = (negative ? -ECHO_REF : ECHO_REF) * $pow(10.0, -below_ref_db / 20.0)
            / pulse(peak, tau_r, 0.3);
    for (int k = 0; k < REFLECTION_TAPS; k++)
      taps[k] = level * pulse(peak + real'(k - REFLECTION_PRE), tau_r, 0.3);
  endfunction

  protected function void insert_reflection(int pair, int lag, real below_ref_db, bit negative);
    real taps [REFLECTION_TAPS];
    real tau_r;
    real peak;
    reflection_shape(lag, below_ref_db, negative, taps);
    for (int k = 0; k < REFLECTION_TAPS; k++) begin
      reflection_lag[pair].push_back(lag + k - REFLECTION_PRE);
      reflection_amp[pair].push_back(taps[k]);
    end

    // shape for fractional phases
    tau_r = cable_tau(METRES_PER_LAG * real'(lag));
    peak  = pulse_peak(tau_r, 0.3);
    shape_first_lag[pair].push_back(lag - REFLECTION_PRE);
    shape_level[pair].push_back((negative ? -ECHO_REF : ECHO_REF) * $pow(10.0, -below_ref_db / 20.0)
                                / pulse(peak, tau_r, 0.3));
    shape_tau[pair].push_back(tau_r);
    shape_peak[pair].push_back(peak - real'(REFLECTION_PRE));
    foreach (code_built[c]) code_built[c] = 1'b0;
  endfunction

  // canceller lag of channel lag 0, the loop latency beyond L_AFE
  function int lag_offset();
    return loop_latency - L_AFE_SYMBOLS;
  endfunction

  // Reflection with its peak at a canceller lag (symbols) and a level in dB
  // below ECHO_REF. Before build() it joins the built channel, later it takes
  // effect from the next symbol on. The response arrays hold channel lags,
  // which sit lag_offset() below the canceller lags.
  function void add_reflection(int pair, int lag, real below_ref_db, bit negative = 1'b0);
    if (lag < REFLECTION_PRE + lag_offset() ||
        lag + REFLECTION_TAPS - REFLECTION_PRE > HIST - L_AFE_SYMBOLS - LANES)
      $fatal(1, "FAIL channel: reflection lag %0d outside the history", lag);
    placed_pair.push_back(pair);
    placed_lag.push_back(lag);
    placed_db.push_back(below_ref_db);
    placed_negative.push_back(negative);
    if (built) insert_reflection(pair, lag - lag_offset(), below_ref_db, negative);
  endfunction

  // echo and NEXT responses at a canceller lag, zero outside the channel
  function real echo_at_lag(int p, int lag);
    int j;
    j = lag - lag_offset();
    return (j >= 0 && j < echo_taps) ? echo_response[p][j] : 0.0;
  endfunction

  function real next_at_lag(int q, int p, int lag);
    int j;
    j = lag - lag_offset();
    return (j >= 0 && j < next_taps) ? next_response[q][p][j] : 0.0;
  endfunction

  // every reflection off, random ones included, from the next symbol on
  function void clear_reflections();
    reflection_count = 0;
    placed_pair.delete();
    placed_lag.delete();
    placed_db.delete();
    placed_negative.delete();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      reflection_lag[p].delete();
      reflection_amp[p].delete();
      shape_first_lag[p].delete();
      shape_level[p].delete();
      shape_tau[p].delete();
      shape_peak[p].delete();
    end
    foreach (code_built[c]) code_built[c] = 1'b0;
  endfunction

  // ===========================================================================
  // Responses between the symbol instants
  // ===========================================================================
  function real echo_shape(int p, real x);
    return echo_amp[p] * (pulse(x + echo_offset[p], echo_tau[p], 0.3) / echo_main[p]
                          - 0.35 * pulse(x + echo_offset[p] - 2.0, 1.2, 0.4) / echo_main[p]);
  endfunction

  function real next_shape(int q, int p, real x);
    return next_amp[q][p] * pulse(x + next_offset[q][p], next_tau[q][p], 0.3) / next_main[q][p];
  endfunction

  // Hann-windowed sinc, the band-limited kernel for the random ripple taps
  static function real kernel(real d);
    real arg;
    if (d >= real'(SINC_HALF) || d <= -real'(SINC_HALF)) return 0.0;
    if (d == 0.0) return 1.0;
    arg = 3.14159265358979 * d;
    return $sin(arg) / arg * (0.5 + 0.5 * $cos(arg / real'(SINC_HALF)));
  endfunction

  static function real interpolate(real taps [], real x);
    real sum;
    int  first;
    sum   = 0.0;
    first = int'($floor(x)) - SINC_HALF + 1;
    for (int m = first; m < first + 2 * SINC_HALF; m++)
      if (m >= 0 && m < taps.size()) sum += taps[m] * kernel(x - real'(m));
    return sum;
  endfunction

  // far-end taps 0 to FAR_LEN at a fraction of a symbol later
  protected function void build_far_row(int step);
    real fraction;
    fraction = real'(step) / real'(FINE_STEPS);
    for (int k = 0; k <= FAR_LEN; k++)
      far_row[step][k] = far_shape(real'(k - FAR_PRE) + fraction);
    far_row_built[step] = 1'b1;
  endfunction

  // Echo, NEXT and reflections at code c of one symbol. The echo and NEXT
  // rows hold taps -1 to taps-1, so the row at code 127 runs into the row at
  // code 0 of the next symbol without a jump.
  protected function void build_code(int c);
    real fraction;
    fraction = real'(c) / real'(PI_CODES);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      echo_code[c][p] = new[echo_taps + 1];
      for (int j = -1; j < echo_taps; j++)
        echo_code[c][p][j + 1] = echo_shape(p, real'(j) + fraction)
                                 + interpolate(echo_ripple[p], real'(j) + fraction);
      for (int q = 0; q < NUM_PAIRS; q++) begin
        next_code[c][q][p] = new[next_taps + 1];
        for (int j = -1; j < next_taps; j++)
          next_code[c][q][p][j + 1] = (q == p) ? 0.0
                                      : next_shape(q, p, real'(j) + fraction)
                                        + interpolate(next_ripple[q][p], real'(j) + fraction);
      end
      reflection_code_lag[c][p].delete();
      reflection_code_amp[c][p].delete();
      foreach (shape_first_lag[p][r])
        for (int k = -1; k < REFLECTION_TAPS; k++) begin
          reflection_code_lag[c][p].push_back(shape_first_lag[p][r] + k);
          reflection_code_amp[c][p].push_back(shape_level[p][r]
                                              * pulse(shape_peak[p][r] + real'(k) + fraction,
                                                      shape_tau[p][r], 0.3));
        end
    end
    code_built[c] = 1'b1;
  endfunction

  // echo tap j of a pair with the samples taken code/128 symbol late
  function real echo_at(int p, int code, int j);
    int c;
    c = code & (PI_CODES - 1);
    j += code >>> $clog2(PI_CODES);
    if (c == 0) return (j >= 0 && j < echo_taps) ? echo_response[p][j] : 0.0;
    if (!code_built[c]) build_code(c);
    return (j >= -1 && j < echo_taps) ? echo_code[c][p][j + 1] : 0.0;
  endfunction

  // far-end tap k with the samples taken step/FINE_STEPS symbol late
  function real far_at(int step, int k);
    int s;
    s = step & (FINE_STEPS - 1);
    k += step >>> $clog2(FINE_STEPS);
    if (s == 0) return (k >= 0 && k < FAR_LEN) ? far_response[0][k] : 0.0;
    if (!far_row_built[s]) build_far_row(s);
    return (k >= 0 && k <= FAR_LEN) ? far_row[s][k] : 0.0;
  endfunction

  // ===========================================================================
  // Far-end symbols on the partner's own clock
  // ===========================================================================
  // newest partner symbol the coming cycle samples
  function longint far_needed();
    longint newest;
    newest = -1;
    for (int l = 0; l < LANES; l++) begin
      longint reach;
      reach = now + l + (far_phase_fine[l] >>> $clog2(FINE_STEPS));
      if (reach > newest) newest = reach;
    end
    return newest;
  endfunction

  function longint far_time();
    return far_next;
  endfunction

  function void push_far(real far_tx [NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) far_hist[p][far_next & HIST_MASK] = far_tx[p];
    far_next++;
  endfunction

  // ===========================================================================
  // FEXT coupling along the cable
  // ===========================================================================
  // FEXT couples evenly along the cable. A segment near the partner reaches
  // the ADC with the victim's skew and one near the receiver with the
  // disturber's, because the coupled wave travels the rest of the length on
  // the victim pair. The cable loss is the full length either way, so every
  // segment has the same response and only its delay differs.

  // physical pair that carries a partner lane, or -1 if none does
  function int carrier(int lane);
    for (int p = 0; p < NUM_PAIRS; p++)
      if (pair_source[p] == lane) return p;
    return -1;
  endfunction

  // disturber skew minus victim skew
  function int fext_relative(int p, int q);
    int pair;
    pair = carrier(q);
    return (pair < 0) ? 0 : skew[pair] - skew[p];
  endfunction

  // delay of the coupling term with the given offset from the earlier timing
  function int fext_delay(int p, int q, int offset);
    int relative;
    relative = fext_relative(p, q);
    return ((relative < 0) ? skew[p] + relative : skew[p]) + offset;
  endfunction

  // Share of the path coupled with each delay offset, from FEXT_SEGMENTS
  // equal segments whose delays are rounded to whole symbols.
  function void fext_spread(int p, int q, output real weight [FEXT_OFFSETS]);
    int relative;
    int span;
    foreach (weight[i]) weight[i] = 0.0;
    relative = fext_relative(p, q);
    span     = (relative < 0) ? -relative : relative;
    for (int segment = 0; segment < FEXT_SEGMENTS; segment++) begin
      real position;
      int  offset;
      // 0 at the partner, 1 at the receiver
      position = (real'(segment) + 0.5) / real'(FEXT_SEGMENTS);
      offset   = int'($floor(real'(relative) * position + 0.5));
      if (relative < 0) offset += span;
      weight[offset] += 1.0 / real'(FEXT_SEGMENTS);
    end
  endfunction

  // ===========================================================================
  // One cycle: two symbols per pair in, two analog samples per pair out
  // ===========================================================================
  function void step(input int dac [NUM_PAIRS][LANES], input real far_tx [NUM_PAIRS][LANES],
                     output real analog [NUM_PAIRS][LANES]);
    for (int l = 0; l < LANES; l++) begin
      real symbol [NUM_PAIRS];
      for (int p = 0; p < NUM_PAIRS; p++) symbol[p] = far_tx[p][l];
      push_far(symbol);
    end
    sample(dac, analog);
  endfunction

  // samples of the coming cycle from the far-end symbols pushed so far
  function void sample(input int dac [NUM_PAIRS][LANES], output real analog [NUM_PAIRS][LANES]);
    int echo_shift;
    int echo_c;
    echo_shift = echo_phase_codes >>> $clog2(PI_CODES);
    echo_c     = echo_phase_codes & (PI_CODES - 1);
    if (echo_c != 0 && !code_built[echo_c]) build_code(echo_c);

    for (int l = 0; l < LANES; l++) begin
      longint n;
      longint far_n;
      int     far_step;
      n        = now + l;
      far_n    = n + (far_phase_fine[l] >>> $clog2(FINE_STEPS));
      far_step = int'(far_phase_fine[l] & (FINE_STEPS - 1));
      if (far_n >= far_next)
        $fatal(1, "FAIL channel: far-end symbol %0d sampled before it was sent", far_n);
      if (far_step != 0 && !far_row_built[far_step]) build_far_row(far_step);
      for (int p = 0; p < NUM_PAIRS; p++) dac_hist[p][n & HIST_MASK] = dac[p][l];

      for (int p = 0; p < NUM_PAIRS; p++) begin
        real    sum;
        real    far_sum;
        int     source;
        longint echo_n;
        sum    = 0.0;
        source = pair_source[p];
        echo_n = n + echo_shift - loop_latency;

        // far-end signal, and FEXT with one term per coupling delay
        if (far_step == 0) begin
          for (int k = 0; k < FAR_LEN; k++) begin
            longint m;
            m = far_n - k - skew[p];
            if (m < 0) break;
            sum += far_response[p][k] * far_hist[source][m & HIST_MASK];
          end
          if (fext_loss_db > 0.0)
            for (int q = 0; q < NUM_PAIRS; q++) begin
              real weight [FEXT_OFFSETS];
              if (q == source) continue;
              fext_spread(p, q, weight);
              for (int offset = 0; offset < FEXT_OFFSETS; offset++) begin
                if (weight[offset] == 0.0) continue;
                for (int k = 0; k < FAR_LEN; k++) begin
                  longint m;
                  m = far_n - k - fext_delay(p, q, offset);
                  if (m < 0) break;
                  sum += weight[offset] * fext_response[q][p][k] * far_hist[q][m & HIST_MASK];
                end
              end
            end
        end else begin
          // Between the symbol instants the FEXT keeps one coupling delay, so
          // the spread along the cable holds at phase 0 only.
          for (int k = 0; k <= FAR_LEN; k++) begin
            longint m;
            m = far_n - k - skew[p];
            if (m < 0) break;
            sum += far_row[far_step][k] * far_hist[source][m & HIST_MASK];
            if (fext_loss_db > 0.0 && k > 0)
              for (int q = 0; q < NUM_PAIRS; q++)
                if (q != source)
                  sum += fext_gain * (far_row[far_step][k] - far_row[far_step][k-1])
                         * far_hist[q][m & HIST_MASK];
          end
        end
        if (invert[p]) sum = -sum;
        far_sum = sum;

        // echo, NEXT and reflections behind the AFE loop latency
        if (echo_c == 0) begin
          for (int j = 0; j < echo_taps; j++) begin
            longint m;
            m = echo_n - j;
            if (m < 0) break;
            sum += echo_response[p][j] * real'(dac_hist[p][m & HIST_MASK]);
          end
          for (int q = 0; q < NUM_PAIRS; q++) begin
            if (q == p) continue;
            for (int j = 0; j < next_taps; j++) begin
              longint m;
              m = echo_n - j;
              if (m < 0) break;
              sum += next_response[q][p][j] * real'(dac_hist[q][m & HIST_MASK]);
            end
          end
          foreach (reflection_lag[p][r]) begin
            longint m;
            m = echo_n - reflection_lag[p][r];
            if (m >= 0) sum += reflection_amp[p][r] * real'(dac_hist[p][m & HIST_MASK]);
          end
        end else begin
          for (int j = -1; j < echo_taps; j++) begin
            longint m;
            m = echo_n - j;
            if (m < 0) break;
            sum += echo_code[echo_c][p][j + 1] * real'(dac_hist[p][m & HIST_MASK]);
          end
          for (int q = 0; q < NUM_PAIRS; q++) begin
            if (q == p) continue;
            for (int j = -1; j < next_taps; j++) begin
              longint m;
              m = echo_n - j;
              if (m < 0) break;
              sum += next_code[echo_c][q][p][j + 1] * real'(dac_hist[q][m & HIST_MASK]);
            end
          end
          foreach (reflection_code_lag[echo_c][p][r]) begin
            longint m;
            m = echo_n - reflection_code_lag[echo_c][p][r];
            if (m >= 0) sum += reflection_code_amp[echo_c][p][r] * real'(dac_hist[p][m & HIST_MASK]);
          end
        end

        echo_part[p][n & HIST_MASK] = sum - far_sum;
        analog[p][l] = sum + (clean_far ? CLEAN_NOISE * noise_rng.uniform_range(-1.0, 1.0)
                                        : noise_rms * noise_rng.gauss());
      end
    end
    now += LANES;
  endfunction

  function longint symbol_time();
    return now;
  endfunction

  // one line per pair for the log
  function void report();
    if (clean_far)
      $display("CHANNEL clean far end: raised cosine, roll-off %0.2f, peak %0.1f codes a unit, uniform noise of %0.1f codes",
               CLEAN_ROLL_OFF, CLEAN_PEAK, CLEAN_NOISE);
    $display("CHANNEL length %0.1f m  noise %0.3f codes  pga %0.3f  loop latency %0d  partner start %0d",
             length_m, noise_rms, far_pga, loop_latency, prbs_start);
    for (int p = 0; p < NUM_PAIRS; p++)
      $display("CHANNEL pair %0d  far %0.2f %0.2f [%0.2f] %0.2f %0.2f %0.2f  echo peak %0.4f  skew %0d  reflection taps %0d",
               p, far_response[p][FAR_PRE-2], far_response[p][FAR_PRE-1], far_response[p][FAR_PRE],
               far_response[p][FAR_PRE+1], far_response[p][FAR_PRE+2], far_response[p][FAR_PRE+3],
               peak_abs(echo_response[p]), skew[p], reflection_lag[p].size());
  endfunction

  static function real peak_abs(real values []);
    real best;
    best = 0.0;
    foreach (values[i]) if (values[i] > best || -values[i] > best) best = (values[i] > 0.0) ? values[i] : -values[i];
    return best;
  endfunction
endclass
