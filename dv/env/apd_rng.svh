// =============================================================================
// apd_rng.svh : seeded random source for the testbench classes
// =============================================================================

// xorshift64* generator, so every class owns an independent stream that
// depends on the test seed only
class apd_rng;
  protected longint unsigned state;

  function new(longint unsigned seed, int stream = 0);
    state = (seed + 64'h1000_0000 * longint'(stream + 1)) ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    repeat (8) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned top;
    top = next() >> 11;
    return real'(top) / 9007199254740992.0;
  endfunction

  // uniform integer in [low, high]
  function int range(int low, int high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(next() % span);
  endfunction

  function real uniform_range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  // zero-mean unit-variance Gaussian (Box-Muller)
  function real gauss();
    real radius;
    real angle;
    radius = uniform();
    if (radius < 1.0e-300) radius = 1.0e-300;
    angle = 6.283185307179586 * uniform();
    return $sqrt(-2.0 * $ln(radius)) * $cos(angle);
  endfunction

  function bit coin();
    return next() >> 63;
  endfunction
endclass
