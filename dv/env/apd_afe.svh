// =============================================================================
// apd_afe.svh : ADC quantizer, offset, clipping and loop latency
// =============================================================================

// The AFE gain is folded into the channel responses.
class apd_afe;
  localparam real CLIP_DRIVE    = 4096.0;
  localparam int  PI_CODES      = 128;
  // ADC words the elastic buffer holds, and its fill at phase count zero
  localparam int  ELASTIC_DEPTH = 8;
  localparam int  ELASTIC_FILL  = 4;
  // A code first shown in strobe s reaches the words of strobe s + 3, the
  // cycle whose replica takes the split of that step.
  localparam int  PI_DELAY      = 2;
  // symbols of loop latency beyond L_AFE unless +AFE_EXTRA names others
  localparam int  MASTER_MARGIN = 2;

  rand int offset_mcodes [NUM_PAIRS];
  constraint offset_c {foreach (offset_mcodes[p]) offset_mcodes[p] inside {[-3000 : 3000]};}

  // uniform soft targets from the seeded pool, see the channel
  protected apd_rng draw_rng;
  protected int     pick_offset [NUM_PAIRS];
  constraint spread_c {foreach (offset_mcodes[p]) soft offset_mcodes[p] == pick_offset[p];}

  function void pre_randomize();
    foreach (pick_offset[p]) pick_offset[p] = draw_rng.range(-3000, 3000);
  endfunction

  real    offset       [NUM_PAIRS];
  int     extra_latency;
  int     clip_left    [NUM_PAIRS];
  int     clip_sign    [NUM_PAIRS];

  // ===========================================================================
  // Sampling clock
  // ===========================================================================
  // Master: the ADC clock is the PI output and the DAC and block clocks stay
  // on the reference, so ADC words cross an elastic buffer. Slave: the PI
  // output clocks the ADC, the DAC and the block, and the partner runs at its
  // own frequency offset.
  bit     slave;
  real    partner_ppm;
  real    far_offset;       // far-end phase at phase count zero, symbols
  bit     hold_far;         // far-end delay follows each code step
  longint ppm_origin;       // symbol time of the partner's first symbol
  int     pi_delay;         // strobes from o_pi_code to the first word at that phase
  int     code_pipe    [$];
  int     code_seen;
  int     phase_codes;      // applied code, unwrapped
  int     elastic_fill;
  int     elastic_low;
  int     elastic_high;
  longint code_moves;

  // randomize() follows new(), see the channel
  function new(longint seed);
    srandom(apd_rng::seed_of(seed, 2));
    draw_rng = new(seed, 6);
    // The echo onset sits MASTER_MARGIN symbols behind L_AFE, as the
    // interface datasheet asks of a master integration. The loop latency is
    // fixed by the board, so the slave sees the same margin.
    if (!$value$plusargs("AFE_EXTRA=%d", extra_latency)) extra_latency = MASTER_MARGIN;
    slave         = 1'b0;
    partner_ppm   = 0.0;
    far_offset    = 0.0;
    hold_far      = 1'b0;
    ppm_origin    = -1;
    pi_delay      = PI_DELAY;
    code_moves    = 0;
    restart_clock();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      clip_left[p] = 0;
      clip_sign[p] = 1;
    end
  endfunction

  function void post_randomize();
    for (int p = 0; p < NUM_PAIRS; p++) offset[p] = real'(offset_mcodes[p]) / 1000.0;
  endfunction

  // loop latency the channel places its echo and NEXT behind
  function int loop_latency();
    return L_AFE_SYMBOLS + extra_latency;
  endfunction

  // phase back to code 0 with the buffer at its centre
  function void restart_clock();
    code_pipe.delete();
    code_seen    = 0;
    phase_codes  = 0;
    elastic_fill = ELASTIC_FILL;
    elastic_low  = ELASTIC_FILL;
    elastic_high = ELASTIC_FILL;
  endfunction

  // PI code port in every strobed cycle; returns 0 when the elastic buffer
  // runs over or dry
  function bit clock_code(int code);
    int applied;
    int step;
    code_pipe.push_back(code);
    if (code_pipe.size() <= pi_delay) return 1'b1;
    applied = code_pipe.pop_front();
    step    = (applied - code_seen) & (PI_CODES - 1);
    if (step >= PI_CODES / 2) step -= PI_CODES;
    if (step != 0) code_moves++;
    code_seen    = applied;
    phase_codes += step;
    if (hold_far) far_offset -= real'(step) / real'(PI_CODES);

    // On the master a later ADC edge leaves one word fewer waiting per
    // symbol of phase. On the slave the ADC and the block share a clock.
    elastic_fill = slave ? ELASTIC_FILL : ELASTIC_FILL - (phase_codes >>> $clog2(PI_CODES));
    if (elastic_fill < elastic_low) elastic_low = elastic_fill;
    if (elastic_fill > elastic_high) elastic_high = elastic_fill;
    return elastic_fill > 0 && elastic_fill <= ELASTIC_DEPTH;
  endfunction

  // sampling phases of the coming cycle, symbol time of lane 0 given
  function void place_samples(apd_channel channel, longint time_now);
    channel.echo_phase_codes = slave ? 0 : phase_codes;
    for (int l = 0; l < LANES; l++) begin
      real phase;
      phase = real'(phase_codes) / real'(PI_CODES) + far_offset;
      if (slave && ppm_origin >= 0) phase += partner_ppm * 1.0e-6 * real'(time_now + l - ppm_origin);
      channel.far_phase_fine[l] = longint'($floor(phase * real'(apd_channel::FINE_STEPS) + 0.5));
    end
  endfunction

  // overdrive pair p to a rail for a number of conversions
  function void clip_burst(int pair, int cycles, int sign);
    clip_left[pair] = cycles;
    clip_sign[pair] = sign;
  endfunction

  function void convert(input real analog [NUM_PAIRS][LANES], output int adc [NUM_PAIRS][LANES]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        real value;
        int  code;
        value = analog[p][l] + offset[p];
        if (clip_left[p] > 0) value += clip_sign[p] * CLIP_DRIVE;
        code = $rtoi(value + 0.5 + 1.0e6) - 1000000;
        if (code > ADC_RAIL_HIGH) code = ADC_RAIL_HIGH;
        if (code < ADC_RAIL_LOW)  code = ADC_RAIL_LOW;
        adc[p][l] = code;
      end
      if (clip_left[p] > 0) clip_left[p]--;
    end
  endfunction
endclass
