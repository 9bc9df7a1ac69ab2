// =============================================================================
// apd_ffir_model.sv : reference model of one fast-FIR canceller filter
// =============================================================================

package apd_ffir_model_pkg;

  // ===========================================================================
  // Seeded random source (xorshift64)
  // ===========================================================================
  class apd_rng;
    longint unsigned state;

    function new(input longint unsigned seed);
      state = (seed == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // uniform in [0, n)
    function int below(input int n);
      return int'(next() % longint'(n));
    endfunction

    // uniform signed value in [lo, hi]
    function longint range(input longint lo, input longint hi);
      return lo + longint'(next() % longint'(hi - lo + 1));
    endfunction

    function bit chance(input int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ===========================================================================
  // Filter model
  // ===========================================================================
  class apd_ffir_model;
    localparam int XFRAC        = 4;
    localparam int DIGITS       = 7;
    localparam int ROUNDED_ROWS = 3;

    int     num_taps;
    int     sub_taps;
    int     kind;
    int     depth;

    // stored coefficients now, and the filter coefficients held per enabled cycle
    longint stored   [];
    longint held     [] [];
    longint x_even   [];
    longint x_odd    [];
    longint cycle;

    // kind 0 dense echo, 1 NEXT, 2 window
    function new(input int kind_in, input int num_taps_in);
      kind     = kind_in;
      num_taps = num_taps_in;
      sub_taps = num_taps / 2;
      depth    = sub_taps + 8;
      stored   = new[num_taps];
      held     = new[depth];
      x_even   = new[depth];
      x_odd    = new[depth];
      foreach (held[slot]) held[slot] = new[num_taps];
      reset();
    endfunction

    // coefficient reset; sample history is treated as zero (flushed)
    function void reset();
      foreach (stored[tap]) stored[tap] = 0;
      foreach (held[slot]) begin
        foreach (held[slot][tap]) held[slot][tap] = 0;
        x_even[slot] = 0;
        x_odd[slot]  = 0;
      end
      cycle = 0;
    endfunction

    // filter bit widths from the graded width table of the datasheet
    function int filter_w(input int tap);
      int block;
      block = tap / 16;
      if (kind == 2) return 13;
      if (kind == 1) begin
        case (block)
          0: return 14;
          1: return 12;
          2: return 11;
          default: return 10;
        endcase
      end
      case (block)
        0: return 16;
        1: return 14;
        2, 3: return 13;
        4, 5: return 12;
        6, 7: return 11;
        default: return 10;
      endcase
    endfunction

    function int stored_w(input int tap);
      return filter_w(tap) + XFRAC;
    endfunction

    function longint stored_min(input int tap);
      return -(longint'(1) <<< (stored_w(tap) - 1));
    endfunction

    function longint stored_max(input int tap);
      return (longint'(1) <<< (stored_w(tap) - 1)) - 1;
    endfunction

    // P(c, x): radix-8 rows of c, rows 0 to 2 rounded to even at 2^8 and the
    // rest exact
    static function longint tap_product(input longint c, input longint x);
      longint total;
      longint digit;
      longint row;
      longint check;
      total = 0;
      check = 0;
      for (int j = 0; j < DIGITS; j++) begin
        digit = -4 * ((c >>> (3 * j + 2)) & 1) + 2 * ((c >>> (3 * j + 1)) & 1) + ((c >>> (3 * j)) & 1);
        if (j > 0) digit += (c >>> (3 * j - 1)) & 1;
        check += digit * (longint'(1) <<< (3 * j));
        row = digit * x * (longint'(1) <<< (3 * j));
        if (j < ROUNDED_ROWS) begin
          total += (row + 127 + ((row >>> 8) & 1)) >>> 8;
        end else begin
          if ((row & 255) != 0) $fatal(1, "model: exact row %0d of %0d x %0d has low bits", j, c, x);
          total += row >>> 8;
        end
      end
      if (check != c) $fatal(1, "model: radix-8 digits of %0d do not sum to it", c);
      return total;
    endfunction

    function int slot(input longint index);
      return int'(index % longint'(depth));
    endfunction

    // filter coefficient of tap held in enabled cycle index
    function longint coef_at(input longint index, input int tap);
      if (index < 0) return 0;
      return held[slot(index)][tap];
    endfunction

    function longint x_at(input longint index, input int lane);
      if (index < 0) return 0;
      return lane == 0 ? x_even[slot(index)] : x_odd[slot(index)];
    endfunction

    // Sub-filter outputs for input cycle k. The product of a sample is formed
    // with the coefficient held when its multiples are broadcast (cycle k+1),
    // and H0+H1 is one enabled cycle older.
    function longint sub_a(input longint k);
      longint total;
      total = 0;
      for (int i = 0; i < sub_taps; i++)
      total += tap_product(coef_at(k - i + 1, 2 * i), x_at(k - i, 0));
      return total;
    endfunction

    function longint sub_b(input longint k);
      longint total;
      total = 0;
      for (int i = 0; i < sub_taps; i++)
      total += tap_product(coef_at(k - i + 1, 2 * i + 1), x_at(k - i, 1));
      return total;
    endfunction

    function longint sub_c(input longint k);
      longint total;
      total = 0;
      for (int i = 0; i < sub_taps; i++)
      total += tap_product(
          coef_at(k - i, 2 * i) + coef_at(k - i, 2 * i + 1), x_at(k - i, 0) + x_at(k - i, 1)
      );
      return total;
    endfunction

    // Lane 0 as the direct-form sum over all lags l of P(c_l, x[2k - l])
    function longint direct_even(input longint k);
      longint total;
      longint n;
      longint m;
      total = 0;
      n = 2 * k;
      for (int lag = 0; lag < num_taps; lag++) begin
        m = n - lag;
        // sample m is broadcast in the enabled cycle after its own, floor(m/2) + 1
        total += tap_product(coef_at((m >>> 1) + 1, lag), x_at(m >>> 1, int'(m & 1)));
      end
      return total;
    endfunction

    // Lane 1 direct form, for the rounding comparison only (Y1 uses C - A - B)
    function longint direct_odd(input longint k);
      longint total;
      longint n;
      longint m;
      total = 0;
      n = 2 * k + 1;
      for (int lag = 0; lag < num_taps; lag++) begin
        m = n - lag;
        total += tap_product(coef_at((m >>> 1) + 1, lag), x_at(m >>> 1, int'(m & 1)));
      end
      return total;
    endfunction

    // o_y held in the current enabled cycle: the outputs for input cycle E - 3
    function void expected(output longint y0, output longint y1);
      longint k;
      k  = cycle - 3;
      y0 = direct_even(k);
      y1 = sub_c(k) - sub_a(k) - sub_b(k);
      if (y0 != sub_a(k) + sub_b(k - 1))
        $fatal(1, "model: direct lane 0 differs from A + z^-1 B at k=%0d", k);
    endfunction

    // one enabled cycle: record inputs and the held coefficients, then writes
    function void step(input longint x0, input longint x1);
      int s;
      s = slot(cycle);
      x_even[s] = x0;
      x_odd[s] = x1;
      foreach (stored[tap]) held[s][tap] = stored[tap] >>> XFRAC;
      cycle++;
    endfunction

    // lane write at the end of the current enabled cycle (after step)
    function void write(input int block, input int par, input int phase, input longint value);
      int tap;
      tap = 16 * block + 2 * phase + par;
      if (value < stored_min(tap) || value > stored_max(tap))
        $fatal(1, "model: write value %0d outside tap %0d range", value, tap);
      stored[tap] = value;
    endfunction

    function longint read(input int block, input int par, input int phase);
      if (16 * block + 2 * phase + par >= num_taps) return 0;
      return stored[16*block+2*phase+par];
    endfunction
  endclass

endpackage
