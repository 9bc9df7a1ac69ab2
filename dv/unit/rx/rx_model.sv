// =============================================================================
// rx_model.sv : symbol-level model of the pair front end and FFE
// =============================================================================

package rx_model_pkg;

  // ===========================================================================
  // Formats
  // ===========================================================================
  localparam int TAPS = 24;
  localparam int PRE = 4;
  localparam int MAIN_TAP_INIT = 1 << 18;
  localparam int GAIN_LIMIT = 16383;
  localparam int FRAC_BITS = 4;
  localparam int FINE_LIMIT = 262143;
  localparam int AGC_TARGET = 32768;
  localparam int FRAME_CYCLES = 8;
  localparam int ADC_RAIL_LO = -512;
  localparam int ADC_RAIL_HI = 511;

  // cycle of each stage relative to the ADC port cycle
  localparam int S_STAGE = 2;
  localparam int Z_STAGE = 3;
  localparam int Y_STAGE = 7;
  localparam int ERR_STAGE = 20;

  function automatic longint sat(input longint value, input int width);
    longint hi;
    longint lo;
    hi = (64'sd1 <<< (width - 1)) - 1;
    lo = -(64'sd1 <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic int errq(input int value, input int shift);
    return int'(sat((longint'(value) + (64'sd1 <<< (shift - 1))) >>> shift, 8));
  endfunction

  function automatic int regq(input int value, input int shift);
    int level;
    level = 2 * (value >>> shift) + 1;
    if (level > 7) level = 7;
    if (level < -7) level = -7;
    return level;
  endfunction

  function automatic int abs_value(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic bit is_rail(input int a);
    return a == ADC_RAIL_LO || a == ADC_RAIL_HI;
  endfunction

  // ===========================================================================
  // Inputs of one enabled cycle
  // ===========================================================================
  typedef struct {
    int adc[2];
    int replica[2];
    bit run;
    bit freeze;
    bit offset_on;
    bit agc_active;
    bit agc_fine;
    int offset_shift;
    int clip_window;
    int agc_shift;
    bit wr_en[2][2];
    int wr_phase;
    int wr_coef[2][2];
  } cycle_in_t;

  // ===========================================================================
  // Model
  // ===========================================================================
  class rx_model;
    int max_cycles;
    int cycle;

    // per symbol
    int a_sym[];
    int s_sym[];
    int z_sym[];

    // stored coefficients held in each enabled cycle
    int coef[TAPS];
    int coef_hist[];

    int offset;
    int gain;
    int gain_frac;
    int agc_sum;
    bit agc_full;
    int clip_count;

    // coverage
    int cov_s_hi, cov_s_lo, cov_z_hi, cov_z_lo, cov_y_hi, cov_y_lo, cov_y_inside;
    int cov_s_edge_hi, cov_s_edge_lo, cov_z_edge_hi, cov_z_edge_lo;
    int cov_gain_hi, cov_gain_lo, cov_gain_edge_hi, cov_gain_edge_lo, cov_offset_hi, cov_offset_lo;
    int cov_offset_steps, cov_offset_holds, cov_agc_steps, cov_clip_events, cov_clip_close, cov_clip_reload;
    int cov_writes, cov_writes_dropped;
    int cov_fine_steps, cov_fine_lo, cov_fine_hi, cov_frac_carry, cov_frac_kept;

    function new(input int cycles);
      max_cycles = cycles;
      a_sym = new[2 * cycles];
      s_sym = new[2 * cycles];
      z_sym = new[2 * cycles];
      coef_hist = new[TAPS * (cycles + 1)];
    endfunction

    function void reset(input int gain_init);
      cycle = 0;
      foreach (a_sym[n]) a_sym[n] = 0;
      foreach (s_sym[n]) s_sym[n] = 0;
      foreach (z_sym[n]) z_sym[n] = 0;
      for (int k = 0; k < TAPS; k++) coef[k] = (k == PRE) ? MAIN_TAP_INIT : 0;
      record_coef();
      offset = 0;
      gain = gain_init;
      gain_frac = 0;
      agc_sum = 0;
      agc_full = 0;
      clip_count = 0;
    endfunction

    function void record_coef();
      for (int k = 0; k < TAPS; k++) coef_hist[TAPS*cycle+k] = coef[k];
    endfunction

    function int sym(ref int values[], input int n);
      return (n < 0) ? 0 : values[n];
    endfunction

    // -------------------------------------------------------------------------
    // Values held in the current cycle
    // -------------------------------------------------------------------------
    function int adc_reg(input int lane);
      return sym(a_sym, 2 * (cycle - 1) + lane);
    endfunction

    function int res_reg(input int lane);
      return sym(s_sym, 2 * (cycle - S_STAGE) + lane);
    endfunction

    function int z_reg(input int lane);
      return sym(z_sym, 2 * (cycle - Z_STAGE) + lane);
    endfunction

    function int clip_active();
      return int'(clip_count != 0);
    endfunction

    function int rail_in_adc_reg();
      return int'(is_rail(adc_reg(0)) || is_rail(adc_reg(1)));
    endfunction

    // y[n] = sat16((sum_k floor(f_k z[n+4-k] / 2^10) + 8) >>> 4), with f_k taken
    // in the cycle where z[n+4-k] sits in the gained-sample register
    function int y_out(input int lane);
      int n;
      longint acc;
      longint y;
      n = 2 * (cycle - Y_STAGE) + lane;
      if (n + PRE < 0) return 0;
      acc = 0;
      for (int k = 0; k < TAPS; k++) begin
        int m;
        int held;
        longint f;
        m = n + PRE - k;
        if (m < 0) continue;
        held = m / 2 + Z_STAGE;
        f = longint'(coef_hist[TAPS*held+k]) >>> 4;
        acc += (f * longint'(z_sym[m])) >>> 10;
      end
      y = sat((acc + 8) >>> 4, 16);
      if (y == 32767) cov_y_hi++;
      if (y == -32768) cov_y_lo++;
      if (y > -32768 && y < 32767 && y != 0) cov_y_inside++;
      return int'(y);
    endfunction

    function int res_err(input int lane);
      return errq(sym(s_sym, 2 * (cycle - ERR_STAGE) + lane), 4);
    endfunction

    // frame F covers cycles 8F+8 .. 8F+15
    function int ffe_regr(input int block);
      int frame;
      frame = (cycle - 8 < 0) ? -((8 - cycle + 7) / 8) : (cycle - 8) / 8;
      return regq(sym(z_sym, 16 * (frame - block) + PRE), 10);
    endfunction

    function int rd_coef(input int block, input int phase, input int par);
      int tap;
      tap = 16 * block + 2 * phase + par;
      return (tap < TAPS) ? coef[tap] : 0;
    endfunction

    // -------------------------------------------------------------------------
    // One enabled cycle
    // -------------------------------------------------------------------------
    function void step(input cycle_in_t in);
      int n;
      longint value;
      bit clip_event;
      int next_offset;
      int next_gain;
      int next_frac;
      longint step_size;
      int next_count;
      int mag;
      bit agc_run;

      if (cycle + 1 >= max_cycles) $fatal(1, "model: out of cycles");

      // residual of the ADC register contents
      for (int lane = 0; lane < 2; lane++) begin
        n = 2 * (cycle - 1) + lane;
        if (n >= 0) begin
          value = longint'(a_sym[n]) * 64 - longint'(offset) - longint'(in.replica[lane]);
          s_sym[n] = int'(sat(value, 18));
          if (value == 131072) cov_s_edge_hi++;
          if (value == -131073) cov_s_edge_lo++;
          if (value > 131071) cov_s_hi++;
          if (value < -131072) cov_s_lo++;
        end
        a_sym[2*cycle+lane] = in.adc[lane];
      end

      // gained sample of the residual register contents
      for (int lane = 0; lane < 2; lane++) begin
        n = 2 * (cycle - S_STAGE) + lane;
        if (n >= 0) begin
          value = (longint'(s_sym[n]) * gain + 2048) >>> 12;
          z_sym[n] = int'(sat(value, 16));
          if (value == 32768) cov_z_edge_hi++;
          if (value == -32769) cov_z_edge_lo++;
          if (value > 32767) cov_z_hi++;
          if (value < -32768) cov_z_lo++;
        end
      end

      // offset loop
      next_offset = offset;
      if (in.run && !in.freeze && clip_active() == 0) begin
        longint rnd;
        rnd = (in.offset_shift == 0) ? 0 : (64'sd1 <<< (in.offset_shift - 1));
        value = longint'(offset) +
            ((longint'(res_reg(0)) + longint'(res_reg(1)) + rnd) >>> in.offset_shift);
        if (in.offset_on) begin
          next_offset = int'(sat(value, 16));
          if (value > 32767) cov_offset_hi++;
          if (value < -32768) cov_offset_lo++;
          cov_offset_steps++;
        end else if (sat(value, 16) != offset) begin
          cov_offset_holds++;
        end
      end

      // AGC level sum over the frame, applied in its last cycle
      next_gain = gain;
      next_frac = gain_frac;
      mag = abs_value(z_reg(0)) + abs_value(z_reg(1));
      agc_run = in.agc_active && in.run && !in.freeze && clip_active() == 0;
      if (cycle % FRAME_CYCLES == 0) begin
        agc_sum = mag;
        agc_full = agc_run;
      end else begin
        agc_sum += mag;
        agc_full &= agc_run;
      end
      // Gx = 16 G + f, moved by 16 steps of the shifted error, or by one
      // step when the update is fine
      if (cycle % FRAME_CYCLES == FRAME_CYCLES - 1 && agc_full) begin
        step_size = (longint'(agc_sum) - AGC_TARGET) >>> in.agc_shift;
        if (!in.agc_fine) step_size = step_size <<< FRAC_BITS;
        value = (longint'(gain) <<< FRAC_BITS) + longint'(gain_frac) - step_size;
        if (value >>> FRAC_BITS == -1) cov_gain_edge_lo++;
        if (value >>> FRAC_BITS == longint'(GAIN_LIMIT) + 1) cov_gain_edge_hi++;
        if (value < 0) begin
          value = 0;
          cov_gain_lo++;
          if (in.agc_fine) cov_fine_lo++;
        end
        if (value > longint'(FINE_LIMIT)) begin
          value = longint'(FINE_LIMIT);
          cov_gain_hi++;
          if (in.agc_fine) cov_fine_hi++;
        end
        next_gain = int'(value >>> FRAC_BITS);
        next_frac = int'(value) & ((1 << FRAC_BITS) - 1);
        if (in.agc_fine) begin
          cov_fine_steps++;
          // a step below one LSB of G that still moves G
          if (step_size > -(1 << FRAC_BITS) && step_size < (1 << FRAC_BITS) && next_gain != gain)
            cov_frac_carry++;
        end else if (gain_frac != 0 && next_frac == gain_frac) begin
          cov_frac_kept++;
        end
        cov_agc_steps++;
      end

      // clip window
      clip_event = in.run && rail_in_adc_reg() != 0;
      if (clip_event) begin
        next_count = in.clip_window;
        cov_clip_events++;
        if (clip_count > 1) cov_clip_reload++;
      end else begin
        next_count = (clip_count > 0) ? clip_count - 1 : 0;
        if (clip_count == 1) cov_clip_close++;
      end

      // lane writes
      for (int block = 0; block < 2; block++) begin
        for (int par = 0; par < 2; par++) begin
          if (in.wr_en[block][par]) begin
            int tap;
            tap = 16 * block + 2 * in.wr_phase + par;
            if (tap < TAPS) begin
              coef[tap] = in.wr_coef[block][par];
              cov_writes++;
            end else begin
              cov_writes_dropped++;
            end
          end
        end
      end

      offset = next_offset;
      gain = next_gain;
      gain_frac = next_frac;
      clip_count = next_count;
      cycle++;
      record_coef();
    endfunction

  endclass

endpackage
