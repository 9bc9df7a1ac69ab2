// =============================================================================
// apd_afe.svh : ADC quantizer, offset, clipping and loop latency
// =============================================================================

// The AFE gain is folded into the channel responses. The PI code is not used,
// because the timing loop is not built and the sampling phase stays fixed.
class apd_afe;
  localparam real CLIP_DRIVE = 4096.0;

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

  // randomize() follows new(), see the channel
  function new(longint seed);
    srandom(apd_rng::seed_of(seed, 2));
    draw_rng = new(seed, 6);
    extra_latency = 0;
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
