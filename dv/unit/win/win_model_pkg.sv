// =============================================================================
// win_model_pkg.sv : reference arithmetic of the echo windows
// =============================================================================

package win_model_pkg;

  // ===========================================================================
  // Seeded random source (xorshift64)
  // ===========================================================================
  class win_rng;
    longint unsigned state;

    function new(input longint unsigned seed);
      state = (seed == 0) ? 64'h2545_F491_4F6C_DD1D : seed;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(input int n);
      return int'(next() % longint'(n));
    endfunction

    function longint range(input longint lo, input longint hi);
      return lo + longint'(next() % longint'(hi - lo + 1));
    endfunction

    function bit chance(input int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ===========================================================================
  // Datasheet arithmetic
  // ===========================================================================
  function automatic longint sat(input longint value, input int width);
    longint hi;
    longint lo;
    hi = (longint'(1) <<< (width - 1)) - 1;
    lo = -(longint'(1) <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  // P(c, x): radix-8 rows of c, those below column 8 rounded to even
  function automatic longint tap_product(input longint c, input longint x);
    longint total;
    longint digit;
    longint check;
    longint row;
    total = 0;
    check = 0;
    for (int j = 0; j < 8; j++) begin
      digit = -4 * ((c >>> (3 * j + 2)) & 1) + 2 * ((c >>> (3 * j + 1)) & 1) + ((c >>> (3 * j)) & 1);
      if (j > 0) digit += (c >>> (3 * j - 1)) & 1;
      check += digit * (longint'(1) <<< (3 * j));
      row = digit * x * (longint'(1) <<< (3 * j));
      // a row at 3j >= 8 has no bits below column 8, so the rounding keeps it exact
      total += (row + 127 + ((row >>> 8) & 1)) >>> 8;
    end
    if (check != c) $fatal(1, "model: radix-8 digits of %0d do not sum to it", c);
    return total;
  endfunction

  // lane rotation of window lane (b, tp) at lag L and canceller LMS phase p
  function automatic int lane_index(input int lag, input int p, input int tp);
    int h;
    int r;
    h = lag / 2;
    r = lag % 2;
    return ((p - h - (tp & r)) % 8 + 8) % 8;
  endfunction

  function automatic int lane_parity(input int lag, input int tp);
    return (tp + lag % 2) % 2;
  endfunction

  // Cq = sat9((C + 2^6) >>> 7)
  function automatic longint interp_cq(input longint c);
    return sat((c + 64) >>> 7, 9);
  endfunction

  // Di = sat8((sum Cq[j] Dq[m + k + j] + 2^6) >>> 7), j = -3 to 4
  function automatic longint shadow_di(input longint cq[8], input longint dq[8]);
    longint total;
    total = 64;
    for (int t = 0; t < 8; t++) total += cq[t] * dq[t];
    return sat(total >>> 7, 8);
  endfunction

  // w = sat8((t Gq + 2^9) >>> 10), t = sum fq_i Di[m + 4 - i]
  function automatic longint shadow_w(input longint fq[8], input longint di[8], input longint gq);
    longint t;
    t = 0;
    for (int k = 0; k < 8; k++) t += fq[k] * di[k];
    return sat((t * gq + 512) >>> 10, 8);
  endfunction

endpackage
