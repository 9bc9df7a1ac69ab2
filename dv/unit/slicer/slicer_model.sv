// =============================================================================
// slicer_model.sv : symbol-level reference of the slicer arithmetic
// =============================================================================

package slicer_model_pkg;

  // ===========================================================================
  // Integer helpers
  // ===========================================================================
  function automatic int floor_div(input int value, input int divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int sat16(input int value);
    return clamp(value, -32768, 32767);
  endfunction

  function automatic longint sat16_long(input longint value);
    if (value < -32768) return -32768;
    if (value > 32767) return 32767;
    return value;
  endfunction

  // error code: round half up at 2^2, 8-bit saturation
  function automatic int err_code(input int error);
    return clamp(floor_div(error + 2, 4), -128, 127);
  endfunction

  // stored DFE tap (18-bit two's complement) to filter value
  function automatic int filter_tap(input int stored);
    return floor_div(stored, 16);
  endfunction

  // ===========================================================================
  // Slicer decisions
  // ===========================================================================
  // fold onto [-4096, 4096) by adding a multiple of 8192
  function automatic int fold(input int value);
    int shifted;
    shifted = (value + 4096) % 8192;
    if (shifted < 0) shifted += 8192;
    return shifted - 4096;
  endfunction

  function automatic int pam16_level(input int value);
    return 2 * floor_div(value, 512) + 1;
  endfunction

  // a training symbol is measured against its training decision train (+1 or -1)
  function automatic int tent_error(input int u, input bit pam16, input int train);
    if (pam16) return u - 256 * pam16_level(u);
    return u - 2048 * train;
  endfunction

  typedef struct {
    int soft_value;
    int hard;
    int error;
  } final_t;

  // u' = sat16(u - F) is sliced; a training decision stays the tentative one of u,
  // and its error is taken against the training decision train
  function automatic final_t final_slice(input int u, input longint fext, input bit pam16,
                                         input int scale, input int train);
    final_t result;
    int     value;
    value = int'(sat16_long(longint'(u) - fext));
    if (pam16) begin
      value        = fold(value);
      result.hard  = floor_div(value, 512) + 8;
      result.error = value - 256 * pam16_level(value);
    end else begin
      result.hard  = (u >= 0) ? 1 : 0;
      result.error = value - 2048 * train;
    end
    result.soft_value = clamp(floor_div(value * scale + 2048, 4096), -128, 127);
    return result;
  endfunction

  // ===========================================================================
  // Training reference
  // ===========================================================================
  // Partner's recurrence for the symbol after history h, where bit k of h is
  // the bit k + 1 symbols back: PRBS_M for master = 0, PRBS_S for master = 1.
  function automatic bit prbs_next(input int unsigned history, input bit master);
    bit b;
    b = history[13] ^ history[14];
    if (master) b ^= history[4] ^ history[9];
    return b;
  endfunction

endpackage
