// =============================================================================
// apd_rng.svh : seeded random source for the testbench classes
// =============================================================================

// Words come from randomize() of a pool on the object's own seed, one call per
// pool. Verilator draws $urandom from the calling thread, not from the object,
// so a class that needs its own stream uses this pool instead.
class apd_rng;
  localparam int POOL = 1024;

  rand longint unsigned pool [POOL];
  protected int taken;

  function new(longint unsigned seed, int stream = 0);
    srandom(seed_of(seed, stream));
    taken = POOL;
  endfunction

  // object seed from the test seed and a stream number
  static function int seed_of(longint unsigned seed, int stream);
    longint unsigned mixed;
    mixed = (seed + 64'h1000_0000 * longint'(stream + 1)) * 64'h9E37_79B9_7F4A_7C15;
    mixed ^= mixed >> 29;
    return int'(mixed >> 32);
  endfunction

  function longint unsigned next();
    if (taken == POOL) begin
      if (!randomize()) $fatal(1, "FAIL random pool: randomize() refused");
      taken = 0;
    end
    return pool[taken++];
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
