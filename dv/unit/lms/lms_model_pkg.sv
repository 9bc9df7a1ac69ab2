// =============================================================================
// lms_model_pkg.sv : reference model of the shared LMS engine
// =============================================================================

package lms_model_pkg;

  // ===========================================================================
  // Classes and lane table
  // ===========================================================================
  localparam int ECHO = 0;
  localparam int NEXT = 1;
  localparam int FFE = 2;
  localparam int DFE = 3;
  localparam int WIN = 4;
  localparam int FEXT = 5;
  localparam int WIN_ENGINES = 5;
  localparam int WIN_TAPS = 24;

  typedef struct {
    int cls;
    int unit;       // pair, or path 3p + j for NEXT
    int block;
    int par;
    int pair;       // pair of the error, the clip window and the dither LFSR
    int lfsr_lane;  // dither field number inside the pair
    int width;      // stored width
  } lane_t;

  // stored widths, four bits finer than the filter words
  function automatic int stored_width(int cls, int block);
    /* verilator no_inline_task */
    case (cls)
      ECHO: begin
        if (block == 0) return 20;
        if (block == 1) return 18;
        if (block <= 3) return 17;
        if (block <= 5) return 16;
        if (block <= 7) return 15;
        return 14;
      end
      NEXT: begin
        if (block == 0) return 18;
        if (block == 1) return 16;
        if (block == 2) return 15;
        return 14;
      end
      FFE: return 20;
      WIN: return 17;
      default: return 18;
    endcase
  endfunction

  function automatic int disturber(int victim, int j);
    return (j < victim) ? j : j + 1;
  endfunction

  // ===========================================================================
  // Schedule
  // ===========================================================================
  function automatic int read_phase(int cls, int phi);
    /* verilator no_inline_task */
    // canceller errors of symbol n arrive in cycle n/2 + 20
    if (cls == ECHO || cls == NEXT || cls == WIN) return (phi + 8 - 20 % 8) % 8;
    return phi;
  endfunction

  // tap updated by a lane at LMS phase p, -1 when the slot has no tap; a
  // window lane takes its slot index j in place of the phase
  function automatic int slot_tap(int cls, int block, int phase, int par);
    /* verilator no_inline_task */
    int tap;
    if (cls == DFE) begin
      tap = 2 * phase + par;
      return (tap == 0) ? 16 : tap;
    end
    tap = 16 * block + 2 * phase + par;
    if ((cls == FFE || cls == WIN) && tap >= 24) return -1;
    return tap;
  endfunction

  // window lane (b, tp) of an engine at start lag L = 2h + r in LMS phase p:
  // slot j = (p - h - (tp AND r)) mod 8, error parity (tp + r) mod 2, and
  // regressor block floor((L + k) / 16) for its tap k
  function automatic int win_slot(int lag, int tp, int phase);
    /* verilator no_inline_task */
    int h;
    int r;
    h = lag / 2;
    r = lag % 2;
    return ((phase - h - (tp & r)) % 8 + 8) % 8;
  endfunction

  function automatic int win_err_par(int lag, int tp);
    return (tp + lag % 2) % 2;
  endfunction

  function automatic int win_regr_block(int lag, int tap);
    return (lag + tap) / 16;
  endfunction

  // ===========================================================================
  // Sequencer table
  // ===========================================================================
  // returns 0 off, 1 train, 2 track
  function automatic int class_mode(int cls, int state);
    /* verilator no_inline_task */
    case (state)
      1: return (cls == ECHO) ? 1 : 0;
      2: return (cls == ECHO || cls == NEXT) ? 1 : 0;
      3: return (cls == ECHO || cls == NEXT) ? 2 : 1;
      4: return (cls == ECHO || cls == NEXT) ? 2 : (cls == FFE) ? 1 : 0;
      5: return (cls == DFE) ? 0 : 2;
      default: return 0;
    endcase
  endfunction

  // the slave's timing loop holds FFE taps 0 to 3 in states 3 to 5
  function automatic bit ffe_pre_hold(int cls, int tap, int state, bit slave_loop);
    /* verilator no_inline_task */
    return slave_loop && cls == FFE && tap >= 0 && tap < 4 && state >= 3 && state <= 5;
  endfunction

  // window engines: active ones train in states 1 and 2 and track from 3 on,
  // the shadow trains in states 3 to 5 only
  function automatic int win_mode(bit shadow, int state);
    /* verilator no_inline_task */
    if (state < 1 || state > 5) return 0;
    if (shadow) return (state >= 3) ? 1 : 0;
    return (state >= 3) ? 2 : 1;
  endfunction

  function automatic bit canc_uses_residual(int state);
    return state == 1 || state == 2;
  endfunction

  // the canceller lanes take the back-filtered error from the equalizer state on
  function automatic bit canc_back_filtered(int state);
    return state >= 3 && state <= 6;
  endfunction

  // ===========================================================================
  // Back-filter
  // ===========================================================================
  localparam int BF_DELAY = 16;
  localparam int BF_COEF_CYCLE = 5;

  // FFE filter value (16 bits, LSB 2^-14) to the 6-bit back-filter coefficient
  function automatic int bf_coef(int f);
    int b;
    b = floor_div_pow2(longint'(f) + 512, 10);
    if (b > 31) return 31;
    if (b < -32) return -32;
    return b;
  endfunction

  function automatic int bf_round(longint t);
    longint q;
    q = floor_div_pow2(t + 8, 4);
    if (q > 127) return 127;
    if (q < -128) return -128;
    return int'(q);
  endfunction

  // ===========================================================================
  // Dither LFSR
  // ===========================================================================
  function automatic logic [31:0] lfsr_seed(int pair);
    case (pair)
      0: return 32'h0000ACE1;
      1: return 32'h12345678;
      2: return 32'h9E3779B9;
      default: return 32'h7F4A7C15;
    endcase
  endfunction

  // eight Galois steps per enabled cycle
  function automatic logic [31:0] lfsr_next(logic [31:0] s);
    for (int step = 0; step < 8; step++) s = s[0] ? ((s >> 1) ^ 32'h80200003) : (s >> 1);
    return s;
  endfunction

  function automatic int dither(logic [31:0] s, int lane);
    /* verilator no_inline_task */
    int          r;
    logic [31:0] rotated;
    r = (8 * lane) % 32;
    rotated = (r == 0) ? s : ((s >> r) | (s << (32 - r)));
    return int'(rotated[7:0]);
  endfunction

  // ===========================================================================
  // Update
  // ===========================================================================
  function automatic longint floor_div_pow2(longint v, int k);
    /* verilator no_inline_task */
    longint q;
    q = v / (64'sd1 <<< k);
    if (q * (64'sd1 <<< k) > v) q = q - 1;
    return q;
  endfunction

  localparam int LMS_FRAC = 12;
  localparam int LEAK_SHIFT = 12;

  // leak flag of a read in enabled cycle E for the LEAK field L
  function automatic bit leak_flag(longint cycle, int leak);
    /* verilator no_inline_task */
    int n;
    if (leak == 0) return 1'b0;
    n = (leak > LEAK_SHIFT) ? leak - LEAK_SHIFT : 0;
    return ((cycle >>> 3) % (64'sd1 <<< n)) == 0;
  endfunction

  // New stored value. raw gets (t - k + 8) >>> 4, the increment in 1/256 LSB
  // that the dither rounds, for the rounding statistics.
  function automatic longint lms_update(longint c, int e, int x, int m, bit leak, int d,
                                        int sigma, int width, output bit sat, output longint raw);
    /* verilator no_inline_task */
    longint e_m;
    longint t;
    longint k;
    longint v;
    longint hi;
    longint lo;
    e_m = floor_div_pow2(longint'(e) * (64'sd1 <<< LMS_FRAC), m);
    t   = longint'(sigma) * longint'(x) * e_m;
    k   = leak ? c : 0;
    raw = floor_div_pow2(t - k + 8, 4);
    v   = c + floor_div_pow2(t - k + 16 * longint'(d) + 8, LMS_FRAC);
    hi  = (64'sd1 <<< (width - 1)) - 1;
    lo  = -(64'sd1 <<< (width - 1));
    sat = 1'b0;
    if (v > hi) begin
      v   = hi;
      sat = 1'b1;
    end
    if (v < lo) begin
      v   = lo;
      sat = 1'b1;
    end
    return v;
  endfunction

  function automatic longint clamp_width(longint v, int width);
    /* verilator no_inline_task */
    longint hi;
    longint lo;
    hi = (64'sd1 <<< (width - 1)) - 1;
    lo = -(64'sd1 <<< (width - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  // ===========================================================================
  // Access addresses
  // ===========================================================================
  function automatic bit address_valid(int cls, int path, int tap, int echo_taps, int next_taps);
    /* verilator no_inline_task */
    case (cls)
      ECHO: return tap < echo_taps;
      NEXT: return tap < next_taps && path != 3;
      FFE: return tap < 24;
      DFE: return tap >= 1 && tap <= 16;
      WIN: return tap / 32 < WIN_ENGINES && tap % 32 < WIN_TAPS;
      FEXT: return tap < 16 && path != 3;
      default: return 1'b0;
    endcase
  endfunction

endpackage
