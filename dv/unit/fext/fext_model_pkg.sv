// =============================================================================
// fext_model_pkg.sv : reference arithmetic of the FEXT canceller
// =============================================================================

package fext_model_pkg;

  localparam int PAIRS = 4;
  localparam int PATHS = 3;
  localparam int TAPS = 16;
  localparam int STORED_MAX = 32767;
  localparam int STORED_MIN = -32768;
  localparam int LANE_BASE = 86;
  localparam int LANE_STEP = 8;

  localparam bit [31:0] POLY = 32'h8020_0003;
  localparam bit [31:0] SEEDS[PAIRS] = '{
      32'h0000_ACE1,
      32'h1234_5678,
      32'h9E37_79B9,
      32'h7F4A_7C15
  };

  function automatic longint floor_shift(input longint value, input int shift);
    longint divisor;
    divisor = 64'sd1 <<< shift;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  // disturber of path j: the other pairs in ascending order
  function automatic int disturber(input int victim, input int j);
    int count;
    count = 0;
    for (int q = 0; q < PAIRS; q++) begin
      if (q != victim) begin
        if (count == j) return q;
        count++;
      end
    end
    return -1;
  endfunction

  // x_q = sgn(L) min((|L| + 1) >> 1, 7)
  function automatic int regr_code(input int level);
    int magnitude;
    int code;
    magnitude = (level < 0) ? -level : level;
    code = (magnitude + 1) / 2;
    if (code > 7) code = 7;
    return (level < 0) ? -code : code;
  endfunction

  function automatic int filter_value(input int stored);
    return int'(floor_shift(stored, 4));
  endfunction

  // the dither register of the next enabled cycle: eight Galois steps
  function automatic bit [31:0] lfsr_step(input bit [31:0] state);
    for (int step = 0; step < 8; step++) state = (state >> 1) ^ (state[0] ? POLY : 32'd0);
    return state;
  endfunction

  // low 8 bits of the state rotated right by 8k mod 32
  function automatic int dither(input bit [31:0] state, input int lane);
    bit [31:0] rotated;
    int        amount;
    amount  = (LANE_STEP * lane) % 32;
    rotated = (state >> amount) | (state << ((32 - amount) % 32));
    if (amount == 0) rotated = state;
    return int'(rotated[7:0]);
  endfunction

  typedef struct {
    int value;
    bit sat;
  } update_t;

  // leak flag of a read in enabled cycle E for the LEAK field L
  function automatic bit leak_flag(input longint cycle, input int leak);
    int n;
    if (leak == 0) return 1'b0;
    n = (leak > 12) ? leak - 12 : 0;
    return floor_shift(cycle, 3) % (64'sd1 <<< n) == 0;
  endfunction

  // C' = sat(C + ((t - k + 16 d + 8) >>> 12)), t = x_q ((e_q 2^12) >>> m)
  function automatic update_t lms_update(input int coef, input int err, input int regr,
                                         input int mu, input bit leak, input int dither_value);
    update_t result;
    longint  err_scaled;
    longint  leak_term;
    longint  next;
    err_scaled = floor_shift(longint'(err) * 4096, mu);
    leak_term  = leak ? longint'(coef) : 0;
    next       = coef + floor_shift(regr * err_scaled - leak_term + 16 * dither_value + 8, 12);
    result.sat = 1'b0;
    if (next > STORED_MAX) begin
      next       = STORED_MAX;
      result.sat = 1'b1;
    end else if (next < STORED_MIN) begin
      next       = STORED_MIN;
      result.sat = 1'b1;
    end
    result.value = int'(next);
    return result;
  endfunction

  function automatic int clamp_stored(input longint value);
    if (value > STORED_MAX) return STORED_MAX;
    if (value < STORED_MIN) return STORED_MIN;
    return int'(value);
  endfunction

endpackage
