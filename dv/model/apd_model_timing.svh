// =============================================================================
// apd_model_timing.svh : timing detector, loop, phase count and interpolator
// =============================================================================

localparam int unsigned REG_ADDR_TIM_CTRL   = 'h380;
localparam int unsigned REG_ADDR_TIM_WALK   = 'h384;
localparam int unsigned REG_ADDR_TIM_STEP   = 'h388;
localparam int unsigned REG_ADDR_TIM_CODE   = 'h38C;
localparam int unsigned REG_ADDR_TIM_PHASE  = 'h390;
localparam int unsigned REG_ADDR_TIM_SPLIT  = 'h394;
localparam int unsigned REG_ADDR_TIM_INTEG  = 'h398;
localparam int unsigned REG_ADDR_TIM_STATUS = 'h39C;
localparam int unsigned REG_ADDR_TIM_REF    = 'h3A0;

localparam int unsigned TIM_CTRL_MASK       = 32'h001F_1FF7;
localparam int unsigned TIM_CTRL_RESET      = 32'h000A_02F0;
localparam int unsigned TIM_WALK_RESET      = 32'h0010_0001;

localparam int TIM_CODES        = 128;
localparam int TIM_SUB_BITS     = 4;
localparam int TIM_SUB_MASK     = (1 << TIM_SUB_BITS) - 1;
localparam int TIM_FRACTION_MAX = (TIM_CODES << TIM_SUB_BITS) / 2 - 1;
localparam int TIM_FRACTION_MIN = -(TIM_CODES << TIM_SUB_BITS) / 2;
localparam int TIM_ROW_FIRST    = -TIM_CODES / 2;
localparam int TIM_ROWS         = TIM_CODES + 1;
localparam int TIM_ORIGIN_MAX   = 4;
localparam int TIM_TAPS         = 8;
localparam int TIM_TAP_FIRST    = -3;
localparam int TIM_COEF_FRAC    = 14;
localparam int TIM_COEF_W       = 16;
localparam int TIM_ACC_LIMIT    = 1 << 16;
localparam int TIM_KNEE         = 24576;
localparam int TIM_HIST         = 64;
localparam int TIM_HIST_MASK    = TIM_HIST - 1;
// residual stage of model cycle e: split register of e - 3, coefficients of e - 2
localparam int TIM_SPLIT_LAG    = 3;
localparam int TIM_COEF_LAG     = 2;
// origin of cycle E - 22 moves the canceller error of cycle E
localparam int TIM_ORIGIN_LAG   = 22;

// =============================================================================
// Interpolator table from the windowed-sinc rule
// =============================================================================
function automatic real tim_sinc(input real x);
  real arg;
  if (x == 0.0) return 1.0;
  arg = 3.141592653589793 * x;
  return $sin(arg) / arg;
endfunction

// windowed sinc of row f, delay f / 128 UI, and its sum G
function automatic void tim_row_gains(input int f, output real g [TIM_TAPS], output real total);
  real t;
  t     = real'(f) / 128.0;
  total = 0.0;
  for (int i = 0; i < TIM_TAPS; i++) begin
    real x;
    x     = t - real'(i + TIM_TAP_FIRST);
    g[i]  = tim_sinc(x) * (0.5 + 0.5 * $cos(3.141592653589793 * x / 4.5));
    total = total + g[i];
  end
endfunction

function automatic void tim_table_row(input int f, output int row [TIM_TAPS]);
  real g [TIM_TAPS];
  real total;
  int  others;
  tim_row_gains(f, g, total);
  others = 0;
  for (int i = 0; i < TIM_TAPS; i++) begin
    if (i + TIM_TAP_FIRST == 0) continue;
    row[i] = int'($floor(16384.0 * g[i] / total + 0.5));
    others += row[i];
  end
  row[-TIM_TAP_FIRST] = (1 << TIM_COEF_FRAC) - others;
endfunction

// =============================================================================
// Split of D = 16 P - P_ref
// =============================================================================
function automatic bit tim_split(input int difference, output int origin, output int fraction);
  int whole;
  whole = (difference + (TIM_CODES << TIM_SUB_BITS) / 2) >>> (7 + TIM_SUB_BITS);
  if (whole > TIM_ORIGIN_MAX || whole < -TIM_ORIGIN_MAX) begin
    origin   = (whole > 0) ? TIM_ORIGIN_MAX : -TIM_ORIGIN_MAX;
    fraction = (whole > 0) ? TIM_FRACTION_MAX : TIM_FRACTION_MIN;
    return 1;
  end
  origin   = whole;
  fraction = difference - (TIM_CODES << TIM_SUB_BITS) * whole;
  return 0;
endfunction

function automatic int tim_row_index(input int fraction);
  return fraction >>> TIM_SUB_BITS;
endfunction

function automatic int tim_row_weight(input int fraction);
  return fraction & TIM_SUB_MASK;
endfunction

// proportional sum with the gear on the part beyond the knee, or with the
// square of the gear on the whole sum for a lost frame
function automatic longint tim_geared_sum(input longint sum, input int gear, input bit lost);
  longint limited;
  if (lost) return gear * gear * sum;
  limited = (sum > TIM_KNEE) ? TIM_KNEE : (sum < -TIM_KNEE) ? -TIM_KNEE : sum;
  return limited + gear * (sum - limited);
endfunction

function automatic real tim_geared_real(input real sum, input int gear, input bit lost);
  real limited;
  if (lost) return gear * gear * sum;
  limited = (sum > TIM_KNEE) ? TIM_KNEE : (sum < -TIM_KNEE) ? -TIM_KNEE : sum;
  return limited + gear * (sum - limited);
endfunction

// one walk move of the reference towards 16 P
function automatic int tim_walk_move(input int phase_count, input int phase_ref);
  int target;
  target = phase_count * (1 << TIM_SUB_BITS);
  return (target > phase_ref) ? phase_ref + 1 : (target < phase_ref) ? phase_ref - 1 : phase_ref;
endfunction

class apd_model_timing;
  apd_model_ctrl ctrl;

  // ===========================================================================
  // Registers
  // ===========================================================================
  int unsigned ctrl_word;
  int unsigned walk_word;
  int          step_request;      // +1, -1 or 0
  int          code;
  int          wrap_count;
  bit          range_sticky;
  bit          phase_sat_sticky;

  // ===========================================================================
  // Loop and phase state
  // ===========================================================================
  int          cycle_sum;
  int          frame_sum;
  bit          cycle_counted;
  bit          cycle_small;
  bit          frame_lost;
  int          integrator;
  int          accumulator;
  longint      proportional;
  longint      total;
  bit          run_held;
  bit          coast_held;
  bit          master_held;
  int          phase_count;
  int          phase_ref;         // sixteenths of a code
  int          walk_count;
  bit          walk_hold_now;

  // ===========================================================================
  // Split, row and coefficient registers
  // ===========================================================================
  int          split_origin;
  int          split_fraction;    // sixteenths of a code
  int          row_low       [TIM_TAPS];
  int          row_high      [TIM_TAPS];
  int          row_weight;
  int          coef          [TIM_TAPS];
  int          origin_hist   [TIM_HIST];
  int          coef_hist     [TIM_HIST][TIM_TAPS];
  int          table_rows    [TIM_ROWS][TIM_TAPS];

  // a PI_CODE write in the clock of a step takes the step back
  bit          stepped_now;
  int          code_before;
  int          wrap_before;
  int          phase_added;
  bit [1:0]    status_set_now;
  // step added to P in this enabled cycle, read by the real-valued model
  int          step_taken;

  function new(apd_model_ctrl ctrl);
    this.ctrl = ctrl;
    for (int f = TIM_ROW_FIRST; f < TIM_ROW_FIRST + TIM_ROWS; f++) begin
      int row [TIM_TAPS];
      tim_table_row(f, row);
      for (int i = 0; i < TIM_TAPS; i++) table_rows[f - TIM_ROW_FIRST][i] = row[i];
    end
    check_blends();
    ctrl_word        = TIM_CTRL_RESET;
    walk_word        = TIM_WALK_RESET;
    step_request     = 0;
    code             = 0;
    wrap_count       = 0;
    stepped_now      = 0;
    status_set_now   = '0;
    step_taken       = 0;
    clear();
  endfunction

  // state cleared by the soft reset; code, wrap count and requests stay
  function void clear();
    cycle_sum        = 0;
    frame_sum        = 0;
    cycle_counted    = 0;
    cycle_small      = 0;
    frame_lost       = 0;
    integrator       = 0;
    accumulator      = 0;
    proportional     = 0;
    total            = 0;
    run_held         = 0;
    coast_held       = 0;
    master_held      = 0;
    phase_count      = 0;
    phase_ref        = 0;
    walk_count       = 0;
    walk_hold_now    = 0;
    split_origin     = 0;
    split_fraction   = 0;
    range_sticky     = 0;
    phase_sat_sticky = 0;
    load_rows(0);
    blend(coef);
    foreach (origin_hist[e]) begin
      origin_hist[e] = 0;
      for (int i = 0; i < TIM_TAPS; i++) coef_hist[e][i] = coef[i];
    end
  endfunction

  // ===========================================================================
  // Fields
  // ===========================================================================
  function bit enable_bit();
    return ctrl_word[0];
  endfunction

  function bit freeze_bit();
    return ctrl_word[1];
  endfunction

  function bit invert_bit();
    return ctrl_word[2];
  endfunction

  function bit pair_on(input int p);
    return ctrl_word[4 + p];
  endfunction

  function int kp();
    return int'(ctrl_word[12:8]);
  endfunction

  function int ki();
    return int'(ctrl_word[20:16]);
  endfunction

  // ===========================================================================
  // Row register and the linear interpolation between its rows
  // ===========================================================================
  function void load_rows(input int fraction);
    int index;
    index = tim_row_index(fraction) - TIM_ROW_FIRST;
    for (int i = 0; i < TIM_TAPS; i++) begin
      row_low[i]  = table_rows[index][i];
      row_high[i] = table_rows[index + 1][i];
    end
    row_weight = tim_row_weight(fraction);
  endfunction

  function void blend(output int result [TIM_TAPS]);
    for (int i = 0; i < TIM_TAPS; i++)
      result[i] = row_low[i] + ((row_weight * (row_high[i] - row_low[i]) + 8) >>> TIM_SUB_BITS);
  endfunction

  // every fraction's coefficients fit their register, and fw = 0 gives row fi
  function void check_blends();
    int result [TIM_TAPS];
    for (int f = TIM_FRACTION_MIN; f <= TIM_FRACTION_MAX; f++) begin
      load_rows(f);
      blend(result);
      for (int i = 0; i < TIM_TAPS; i++) begin
        if (result[i] >= (1 << (TIM_COEF_W - 1)) || result[i] < -(1 << (TIM_COEF_W - 1)))
          $fatal(1, "MODEL interpolator coefficient %0d of fraction %0d is %0d", i, f, result[i]);
        if (row_weight == 0 && result[i] != row_low[i])
          $fatal(1, "MODEL interpolator fraction %0d differs from its row", f);
      end
    end
    if (table_rows[-TIM_ROW_FIRST][-TIM_TAP_FIRST] != 1 << TIM_COEF_FRAC)
      $fatal(1, "MODEL interpolator row 0 is not the unit centre tap");
  endfunction

  // ===========================================================================
  // Split history read by the replica and the LMS
  // ===========================================================================
  function void hold_split(input int e);
    origin_hist[e & TIM_HIST_MASK] = split_origin;
    for (int i = 0; i < TIM_TAPS; i++) coef_hist[e & TIM_HIST_MASK][i] = coef[i];
  endfunction

  function int origin_at(input int e);
    return origin_hist[e & TIM_HIST_MASK];
  endfunction

  // symbols the canceller error of cycle e is taken back by
  function int error_delay(input int e);
    int k;
    k = origin_at(e - TIM_ORIGIN_LAG);
    return (k >= 0) ? k : 16 + k;
  endfunction

  function bit regressor_shift(input int e);
    return origin_at(e - TIM_ORIGIN_LAG) < 0;
  endfunction

  // coefficient i of the products in the residual stage of cycle e
  function int coef_at(input int e, input int i);
    return coef_hist[(e - TIM_COEF_LAG) & TIM_HIST_MASK][i];
  endfunction

  // replica from the selected replica sums in the residual stage of cycle e
  function int interpolate(input int e, input int sums [TIM_TAPS]);
    longint acc;
    acc = longint'(1) <<< (TIM_COEF_FRAC - 1);
    for (int i = 0; i < TIM_TAPS; i++) acc += longint'(coef_at(e, i)) * longint'(sums[i]);
    return int'(sat_signed(acc >>> TIM_COEF_FRAC, RES_W));
  endfunction

  function int select_origin(input int e);
    return origin_at(e - TIM_SPLIT_LAG);
  endfunction

  // ===========================================================================
  // Detector: one cycle sum from the tentative register
  // ===========================================================================
  // A frame is lost when it counts symbols and none has an error below one unit.
  function void detect(input int term_sum, input bit counted, input bit any_small);
    if ((ctrl.cycle & (FRAME_CYCLES - 1)) == 0) begin
      cycle_sum     = term_sum;
      cycle_counted = counted;
      cycle_small   = any_small;
    end else begin
      cycle_sum     += term_sum;
      cycle_counted |= counted;
      cycle_small   |= any_small;
    end
    if ((ctrl.cycle & (FRAME_CYCLES - 1)) == FRAME_CYCLES - 1) begin
      frame_sum  = cycle_sum;
      frame_lost = cycle_counted && !cycle_small;
    end
  endfunction

  // ===========================================================================
  // End of an enabled cycle outside the flush
  // ===========================================================================
  function bit sweep_state(input int state);
    return state == SILENT_STATE || state == ECHO_STATE || state == XTALK_STATE;
  endfunction

  function void end_cycle();
    int     phi;
    int     state;
    int     step;
    int     signed_sum;
    int     gear;
    int     dwell;
    int     difference;
    int     new_accumulator;
    bit     clearing;
    bit     loop_ok;
    longint next;
    phi           = ctrl.cycle & (FRAME_CYCLES - 1);
    state         = ctrl.unit_state();
    walk_hold_now = ctrl.walk_held();

    // coefficient, row and split registers from the values held in this cycle
    blend(coef);
    difference = (phase_count <<< TIM_SUB_BITS) - phase_ref;
    if (tim_split(difference, split_origin, split_fraction)) begin
      range_sticky      = 1;
      status_set_now[0] = 1;
    end
    load_rows(split_fraction);

    // loop filter over three cycles
    step = 0;
    new_accumulator = accumulator;
    if (phi == 2) begin
      // While a restore runs the master's loop holds, and the slave's coasts
      // on A and I without the detector, because its partner drifts on.
      loop_ok      = enable_bit() && !freeze_bit() && !ctrl.freeze &&
                     state >= EQUALIZER_STATE && state <= DATA_STATE;
      run_held     = loop_ok && !ctrl.restore_running();
      coast_held   = loop_ok && ctrl.restore_running() && !ctrl.master;
      master_held  = ctrl.master;
      gear         = (state == EQUALIZER_STATE || state == EXPORT_STATE) ? 8 : 1;
      signed_sum   = invert_bit() ? -frame_sum : frame_sum;
      proportional = coast_held ? 0 :
                     tim_geared_sum(longint'(signed_sum), master_held ? gear : 1,
                                    master_held && gear == 8 && frame_lost) >>> kp();
      if (run_held && !master_held)
        integrator = int'(sat_signed(longint'(integrator) + ((longint'(signed_sum) * gear) >>> ki()),
                                     TIM_INTEG_W));
    end else if (phi == 3) begin
      total = longint'(accumulator) + proportional + (master_held ? 0 : longint'(integrator));
    end else if (phi == 4) begin
      if (run_held || coast_held) begin
        if (total >= TIM_ACC_LIMIT) begin
          step = 1;
          next = total - TIM_ACC_LIMIT;
          new_accumulator = int'((next > TIM_ACC_LIMIT - 1) ? TIM_ACC_LIMIT - 1 : next);
        end else if (total < -TIM_ACC_LIMIT) begin
          step = -1;
          next = total + TIM_ACC_LIMIT;
          new_accumulator = int'((next < -TIM_ACC_LIMIT) ? -TIM_ACC_LIMIT : next);
        end else begin
          new_accumulator = int'(total);
        end
      end
      if (step_request != 0) begin
        step = step_request;
        step_request = 0;
        if (run_held || coast_held)
          new_accumulator = int'((total > TIM_ACC_LIMIT - 1) ? TIM_ACC_LIMIT - 1 :
                                 (total < -TIM_ACC_LIMIT) ? -TIM_ACC_LIMIT : total);
      end
      accumulator = new_accumulator;
    end

    // code and wrap count
    code_before  = code;
    wrap_before  = wrap_count;
    phase_added  = 0;
    stepped_now  = step != 0;
    ctrl.code_step_now = stepped_now;
    if (step == 1 && code == TIM_CODES - 1) wrap_count = (wrap_count + 1) & 'hFF;
    if (step == -1 && code == 0) wrap_count = (wrap_count - 1) & 'hFF;
    code = (code + step) & (TIM_CODES - 1);

    // phase count and the reference walk
    clearing = !ctrl.master || sweep_state(state);
    if (clearing) begin
      phase_count = 0;
      phase_ref   = 0;
      walk_count  = 0;
    end else begin
      if (phi == 4 && !walk_hold_now) begin
        dwell = (state == EQUALIZER_STATE || state == EXPORT_STATE) ? int'(walk_word[15:0]) :
                                                                       int'(walk_word[31:16]);
        if (dwell == 0) begin
          walk_count = 0;
        end else if (walk_count + 1 >= dwell) begin
          walk_count = 0;
          phase_ref  = tim_walk_move(phase_count, phase_ref);
        end else begin
          walk_count++;
        end
      end
      if (step != 0) begin
        if (phase_count + step > 32767 || phase_count + step < -32768) begin
          phase_sat_sticky  = 1;
          status_set_now[1] = 1;
        end else begin
          phase_count += step;
          phase_added  = step;
        end
      end
    end
    step_taken = phase_added;
  endfunction

  // end of every clock
  function void end_of_clock();
    stepped_now    = 0;
    status_set_now = '0;
    step_taken     = 0;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  static function bit reg_writable(input int unsigned addr);
    return addr == REG_ADDR_TIM_CTRL || addr == REG_ADDR_TIM_WALK || addr == REG_ADDR_TIM_STEP ||
           addr == REG_ADDR_TIM_STATUS;
  endfunction

  static function bit reg_readable(input int unsigned addr);
    return (addr >= REG_ADDR_TIM_CTRL && addr <= REG_ADDR_TIM_STATUS && addr % 4 == 0) ||
           addr == REG_ADDR_TIM_REF;
  endfunction

  function int unsigned step_word();
    return (step_request > 0) ? 1 : (step_request < 0) ? 2 : 0;
  endfunction

  function int unsigned phase_word();
    return (((phase_ref >>> TIM_SUB_BITS) & 'hFFFF) << 16) | (phase_count & 'hFFFF);
  endfunction

  function int unsigned split_word();
    return (tim_row_weight(split_fraction) << 16) | ((tim_row_index(split_fraction) & 'h7F) << 8) |
           (split_origin & 'hF);
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    case (addr)
      REG_ADDR_TIM_CTRL:   return ctrl_word;
      REG_ADDR_TIM_WALK:   return walk_word;
      REG_ADDR_TIM_STEP:   return step_word();
      REG_ADDR_TIM_CODE:   return ((wrap_count & 'hFF) << 8) | code;
      REG_ADDR_TIM_PHASE:  return phase_word();
      REG_ADDR_TIM_SPLIT:  return split_word();
      REG_ADDR_TIM_INTEG:  return integrator;
      REG_ADDR_TIM_STATUS: return {30'd0, phase_sat_sticky, range_sticky};
      REG_ADDR_TIM_REF:    return phase_ref;
      default:             return 0;
    endcase
  endfunction

  function void write_reg(input int unsigned addr, input int unsigned data, input bit [3:0] strb);
    int unsigned value;
    case (addr)
      REG_ADDR_TIM_CTRL: ctrl_word = apd_model_ctrl::merge(ctrl_word, data, strb, TIM_CTRL_MASK);
      REG_ADDR_TIM_WALK: walk_word = apd_model_ctrl::merge(walk_word, data, strb, 32'hFFFF_FFFF);
      REG_ADDR_TIM_STEP: begin
        value = apd_model_ctrl::merge(step_word(), data, strb, 3);
        step_request = (value == 1) ? 1 : (value == 2) ? -1 : 0;
      end
      REG_ADDR_TIM_STATUS: begin
        if (ctrl.soft_reset_bit) return;
        value = apd_model_ctrl::merge(0, data, strb, 3);
        if (value[0] && !status_set_now[0]) range_sticky = 0;
        if (value[1] && !status_set_now[1]) phase_sat_sticky = 0;
      end
      default: ;
    endcase
  endfunction

  // restore at the end of a boundary cycle, after every other change of it
  // The slave keeps its code, wrap count and accumulator, because its partner
  // has drifted since the save. It takes the saved integrator, which still
  // holds the partner's frequency offset after a soft reset has cleared its own.
  function void restore(input int saved_code, input int saved_wrap, input int saved_phase,
                        input int saved_ref, input int saved_origin, input int saved_integ);
    integrator = saved_integ;
    if (ctrl.master) begin
      code        = saved_code & (TIM_CODES - 1);
      wrap_count  = saved_wrap & 'hFF;
      accumulator = 0;
    end
    phase_count    = saved_phase;
    phase_ref      = saved_ref;
    walk_count     = 0;
    split_origin   = saved_origin;
    split_fraction = 0;
    load_rows(0);
  endfunction

  // PI_CODE loads the code; a step of the same clock is dropped
  function void load_code(input int value);
    if (stepped_now) begin
      wrap_count   = wrap_before;
      phase_count -= phase_added;
      step_taken   = 0;
      stepped_now  = 0;
    end
    code = value & (TIM_CODES - 1);
  endfunction
endclass

// =============================================================================
// Same loop in real arithmetic for the real-valued model
// =============================================================================
class apd_real_timing;
  apd_model_timing regs;
  apd_model_ctrl   ctrl;
  // The testbench AFE samples at the code of the block, so a model that runs
  // beside the block takes its phase steps from the unit set here. Its own
  // loop then only decides when no unit is set.
  apd_model_timing follow;

  real cycle_sum;
  real frame_sum;
  bit  cycle_counted;
  bit  cycle_small;
  bit  frame_lost;
  real integrator;
  real accumulator;
  real proportional;
  real total;
  bit  run_held;
  bit  coast_held;
  bit  master_held;
  int  phase_count;
  int  phase_ref;
  int  walk_count;
  bit  walk_hold_now;
  int  split_origin;
  int  split_fraction;
  real row_low       [TIM_TAPS];
  real row_high      [TIM_TAPS];
  int  row_weight;
  real coef          [TIM_TAPS];
  int  origin_hist   [TIM_HIST];
  real coef_hist     [TIM_HIST][TIM_TAPS];
  real table_rows    [TIM_ROWS][TIM_TAPS];

  // configuration from the register copy of a bit-exact timing unit
  function new(apd_model_ctrl ctrl, apd_model_timing regs);
    this.ctrl   = ctrl;
    this.regs   = regs;
    this.follow = null;
    for (int f = TIM_ROW_FIRST; f < TIM_ROW_FIRST + TIM_ROWS; f++) begin
      real g [TIM_TAPS];
      real gain_sum;
      tim_row_gains(f, g, gain_sum);
      for (int i = 0; i < TIM_TAPS; i++) table_rows[f - TIM_ROW_FIRST][i] = g[i] / gain_sum;
    end
    clear();
  endfunction

  function void clear();
    cycle_sum      = 0.0;
    frame_sum      = 0.0;
    cycle_counted  = 0;
    cycle_small    = 0;
    frame_lost     = 0;
    integrator     = 0.0;
    accumulator    = 0.0;
    proportional   = 0.0;
    total          = 0.0;
    run_held       = 0;
    coast_held     = 0;
    master_held    = 0;
    phase_count    = 0;
    phase_ref      = 0;
    walk_count     = 0;
    walk_hold_now  = 0;
    split_origin   = 0;
    split_fraction = 0;
    load_rows(0);
    blend(coef);
    foreach (origin_hist[e]) begin
      origin_hist[e] = 0;
      for (int i = 0; i < TIM_TAPS; i++) coef_hist[e][i] = coef[i];
    end
  endfunction

  // same registers as the bit-exact unit, the interpolation left unrounded
  function void load_rows(input int fraction);
    int index;
    index = tim_row_index(fraction) - TIM_ROW_FIRST;
    for (int i = 0; i < TIM_TAPS; i++) begin
      row_low[i]  = table_rows[index][i];
      row_high[i] = table_rows[index + 1][i];
    end
    row_weight = tim_row_weight(fraction);
  endfunction

  function void blend(output real result [TIM_TAPS]);
    for (int i = 0; i < TIM_TAPS; i++)
      result[i] = row_low[i] + real'(row_weight) * (row_high[i] - row_low[i]) /
                               real'(1 << TIM_SUB_BITS);
  endfunction

  function void hold_split(input int e);
    origin_hist[e & TIM_HIST_MASK] = split_origin;
    for (int i = 0; i < TIM_TAPS; i++) coef_hist[e & TIM_HIST_MASK][i] = coef[i];
  endfunction

  function int error_delay(input int e);
    int k;
    k = origin_hist[(e - TIM_ORIGIN_LAG) & TIM_HIST_MASK];
    return (k >= 0) ? k : 16 + k;
  endfunction

  function bit regressor_shift(input int e);
    return origin_hist[(e - TIM_ORIGIN_LAG) & TIM_HIST_MASK] < 0;
  endfunction

  function int select_origin(input int e);
    return origin_hist[(e - TIM_SPLIT_LAG) & TIM_HIST_MASK];
  endfunction

  function real interpolate(input int e, input real sums [TIM_TAPS]);
    real acc;
    int  slot;
    slot = (e - TIM_COEF_LAG) & TIM_HIST_MASK;
    acc  = 0.0;
    for (int i = 0; i < TIM_TAPS; i++) acc += coef_hist[slot][i] * sums[i];
    return acc;
  endfunction

  function void detect(input real term_sum, input bit counted, input bit any_small);
    if ((ctrl.cycle & (FRAME_CYCLES - 1)) == 0) begin
      cycle_sum     = term_sum;
      cycle_counted = counted;
      cycle_small   = any_small;
    end else begin
      cycle_sum     += term_sum;
      cycle_counted |= counted;
      cycle_small   |= any_small;
    end
    if ((ctrl.cycle & (FRAME_CYCLES - 1)) == FRAME_CYCLES - 1) begin
      frame_sum  = cycle_sum;
      frame_lost = cycle_counted && !cycle_small;
    end
  endfunction

  static function real clamp(input real value, input real low, input real high);
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  function void end_cycle();
    int  phi;
    int  state;
    int  step;
    int  gear;
    int  dwell;
    real signed_sum;
    real integ_limit;
    real acc_high;
    real acc_low;
    bit  loop_ok;
    phi         = ctrl.cycle & (FRAME_CYCLES - 1);
    state       = ctrl.unit_state();
    integ_limit = 2.0 ** (TIM_INTEG_W - 1);
    acc_high    = real'(TIM_ACC_LIMIT - 1);
    acc_low     = -real'(TIM_ACC_LIMIT);
    // the real-valued model has no save store, so it takes the hold of the unit it follows
    walk_hold_now = (follow != null) ? follow.walk_hold_now : ctrl.walk_held();

    // coefficient, row and split registers from the values held in this cycle
    blend(coef);
    void'(tim_split((phase_count <<< TIM_SUB_BITS) - phase_ref, split_origin, split_fraction));
    load_rows(split_fraction);

    // loop filter over three cycles
    step = 0;
    if (phi == 2) begin
      loop_ok      = regs.enable_bit() && !regs.freeze_bit() && !ctrl.freeze &&
                     state >= EQUALIZER_STATE && state <= DATA_STATE;
      run_held     = loop_ok && !ctrl.restore_running();
      coast_held   = loop_ok && ctrl.restore_running() && !ctrl.master;
      master_held  = ctrl.master;
      gear         = (state == EQUALIZER_STATE || state == EXPORT_STATE) ? 8 : 1;
      signed_sum   = regs.invert_bit() ? -frame_sum : frame_sum;
      proportional = coast_held ? 0.0 :
                     tim_geared_real(signed_sum, master_held ? gear : 1,
                                     master_held && gear == 8 && frame_lost) / (2.0 ** regs.kp());
      if (run_held && !master_held)
        integrator = clamp(integrator + signed_sum * real'(gear) / (2.0 ** regs.ki()),
                           -integ_limit, integ_limit - 1.0);
    end else if (phi == 3) begin
      total = accumulator + proportional + (master_held ? 0.0 : integrator);
    end else if (phi == 4) begin
      if (run_held || coast_held) begin
        if (total >= real'(TIM_ACC_LIMIT)) begin
          step        = 1;
          accumulator = clamp(total - real'(TIM_ACC_LIMIT), acc_low, acc_high);
        end else if (total < -real'(TIM_ACC_LIMIT)) begin
          step        = -1;
          accumulator = clamp(total + real'(TIM_ACC_LIMIT), acc_low, acc_high);
        end else begin
          accumulator = total;
        end
      end

      // manual request in place of the loop step
      if (regs.step_request != 0) begin
        step              = regs.step_request;
        regs.step_request = 0;
        if (run_held || coast_held) accumulator = clamp(total, acc_low, acc_high);
      end
    end
    if (follow != null) step = follow.step_taken;
    ctrl.code_step_now = step != 0;

    // phase count and the reference walk
    if (!ctrl.master || regs.sweep_state(state)) begin
      phase_count = 0;
      phase_ref   = 0;
      walk_count  = 0;
    end else begin
      if (phi == 4 && !walk_hold_now) begin
        dwell = (state == EQUALIZER_STATE || state == EXPORT_STATE) ? int'(regs.walk_word[15:0]) :
                                                                       int'(regs.walk_word[31:16]);
        if (dwell == 0) begin
          walk_count = 0;
        end else if (walk_count + 1 >= dwell) begin
          walk_count = 0;
          phase_ref  = tim_walk_move(phase_count, phase_ref);
        end else begin
          walk_count++;
        end
      end
      if (phase_count + step <= 32767 && phase_count + step >= -32768) phase_count += step;
    end
  endfunction
endclass
