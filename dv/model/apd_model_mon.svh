// =============================================================================
// apd_model_mon.svh : link monitor of the bit-exact model
// =============================================================================

typedef class apd_model;

// =============================================================================
// Monitor registers and constants
// =============================================================================
localparam int unsigned REG_ADDR_MON_CTRL   = 'h220;
localparam int unsigned REG_ADDR_MON_REF    = 'h224;
localparam int unsigned REG_ADDR_MON_STATUS = 'h228;
localparam int unsigned REG_ADDR_MON_LANES  = 'h22C;
localparam int unsigned REG_ADDR_MON_SKEW   = 'h230;
localparam int unsigned REG_ADDR_MSE        = 'h340;
localparam int unsigned REG_ADDR_MARGIN     = 'h344;
localparam int unsigned MON_PAIR_STRIDE     = 8;

localparam int unsigned MON_CTRL_RESET = 'h0040_A20A;
localparam int unsigned MON_CTRL_MASK  = 'hFFFF_F31F;
localparam int unsigned MON_REF_RESET  = 11115;
localparam int unsigned MON_REF_MASK   = 'hF_FFFF;

// MON_CTRL fields
localparam int MON_MSE_W_LSB     = 0;
localparam int MON_AUTO_BIT      = 8;
localparam int MON_DETECT_BIT    = 9;
localparam int MON_DET_W_LSB     = 12;
localparam int MON_DET_START_LSB = 16;

// MON_STATUS bits
localparam int MON_DONE_BIT      = 0;
localparam int MON_SKEW_ERR_BIT  = 1;
localparam int MON_LANE_ERR_BIT  = 2;
localparam int MON_APPLIED_BIT   = 3;
localparam int MON_BUSY_BIT      = 4;

// MSE and margin
localparam int MSE_W_MIN         = 4;
localparam int MSE_W_MAX         = 20;
localparam int MSE_OUT_W         = 20;
localparam int MARGIN_W          = 12;
localparam int MSE_LOAD_CLOCKS   = 2;
localparam int MARGIN_LOAD_CLOCKS = 3;
localparam int LG_STEP           = 64;
localparam int LG_FRAC_BITS      = 4;
localparam int MARGIN_FACTOR     = 385;
localparam int MARGIN_SHIFT      = 10;
localparam int LG_TABLE [16]     = '{3, 8, 13, 18, 23, 27, 31, 35, 39, 43, 47, 50, 53, 56, 60, 63};

// skew and lane detection
localparam int DET_W_MIN         = 8;
localparam int DET_PRBS_ORDER    = 15;
localparam int DET_PRBS_PERIOD   = 32767;
localparam int DET_LANE_STEP     = 4096;
localparam int DET_R_MIN         = -3;
localparam int DET_HYPOTHESES    = 7;
localparam int DET_OFFSETS       = 33;
localparam int DET_CENTRE        = 16;
localparam int DET_SPREAD_MAX    = 16;
localparam int DET_RESULT_CLOCKS = 6;
localparam int MON_SKEW_FIELD_MAX = 31;
localparam int MON_TENT_LAG      = 8;
localparam int MON_FINAL_LAG     = 12;

// LG(x) of the margin, 1/64 steps of log2
function automatic int mon_lg(input int unsigned x);
  int lead;
  int f;
  if (x == 0) return 0;
  lead = 31;
  while (!x[lead]) lead--;
  if (lead >= LG_FRAC_BITS) f = int'(x >> (lead - LG_FRAC_BITS)) & 15;
  else f = int'(x << (LG_FRAC_BITS - lead)) & 15;
  return LG_STEP * lead + LG_TABLE[f];
endfunction

// MARGIN in 1/8 dB from MON_REF and MSE
function automatic int mon_margin(input int unsigned ref_word, input int unsigned mse);
  return ((mon_lg(ref_word) - mon_lg(mse)) * MARGIN_FACTOR + (1 << (MARGIN_SHIFT - 1)))
         >>> MARGIN_SHIFT;
endfunction

// MSE of a block of 2^w squares
function automatic int mon_mse(input longint sum, input int w);
  return int'(sat_signed(sum >>> (w - MSE_W_MIN), MSE_OUT_W));
endfunction

class apd_model_mon;

  apd_model model;

  // ===========================================================================
  // Registers: value for the next clock and value held in this clock
  // ===========================================================================
  int unsigned ctrl;
  int unsigned ref_word;
  int unsigned ctrl_held;
  int          state_held;
  longint      clock_count;

  // ===========================================================================
  // MSE blocks and results
  // ===========================================================================
  longint block_sum   [NUM_PAIRS];
  int     block_count [NUM_PAIRS];
  int     mse_w_prev;
  int     mse         [NUM_PAIRS];
  int     margin      [NUM_PAIRS];

  // loads in flight: clock, kind, pair, value
  localparam int LOAD_MSE    = 0;
  localparam int LOAD_MARGIN = 1;
  localparam int LOAD_RESULT = 2;
  longint load_due   [$];
  int     load_kind  [$];
  int     load_pair  [$];
  int     load_value [$];

  // ===========================================================================
  // Detection
  // ===========================================================================
  int unsigned shift_mask [2][DET_HYPOTHESES];   // PRBS_M, PRBS_S
  int          prev_state;
  bit          armed;
  bit          running;
  int          det_w;
  int          dwell_cycles;
  int          run_cycle;
  int          count       [NUM_PAIRS][DET_OFFSETS];
  int          found_times [NUM_PAIRS];
  int          found_r     [NUM_PAIRS];
  int          found_delta [NUM_PAIRS];

  // results of the last evaluation, waiting for their load
  bit          next_skew_err;
  bit          next_lane_err;
  int unsigned next_lanes;
  int unsigned next_skew;
  int unsigned next_deskew_word;
  int unsigned next_lane_map_word;

  // status and results
  bit          done;
  bit          skew_err;
  bit          lane_err;
  bit          applied;
  bit          busy;
  int unsigned lanes_word;
  int unsigned skew_word;
  bit          apply_pending;
  int unsigned apply_deskew_word;
  int unsigned apply_lane_map_word;
  bit          applied_this_clock;

  function new(apd_model owner);
    model          = owner;
    ctrl           = MON_CTRL_RESET;
    ref_word       = MON_REF_RESET;
    ctrl_held      = ctrl;
    state_held     = SILENT_STATE;
    clock_count    = 0;
    build_masks();
    clear();
  endfunction

  // ===========================================================================
  // Shift masks: b[k + 4096 r] as the parity of mask & {b[k-14], ..., b[k]}
  // ===========================================================================
  // Bit i of a mask selects b[k - i]. Set 0 is PRBS_M, b[n] = b[n - 14] ^
  // b[n - 15], and set 1 is PRBS_S, which adds b[n - 5] and b[n - 10]. The
  // mask of a shift s + 1 follows from those of the earlier shifts by the
  // same recurrence.
  function void build_masks();
    int unsigned ahead [];
    int          shift;
    ahead = new[DET_PRBS_PERIOD + DET_PRBS_ORDER];
    for (int poly = 0; poly < 2; poly++) begin
      for (int i = 0; i < DET_PRBS_ORDER; i++) ahead[i] = 1 << (DET_PRBS_ORDER - 1 - i);
      for (int s = DET_PRBS_ORDER; s < DET_PRBS_PERIOD + DET_PRBS_ORDER; s++) begin
        ahead[s] = ahead[s - 14] ^ ahead[s - 15];
        if (poly == 1) ahead[s] ^= ahead[s - 5] ^ ahead[s - 10];
      end
      for (int h = 0; h < DET_HYPOTHESES; h++) begin
        shift = DET_LANE_STEP * (DET_R_MIN + h);
        if (shift < 0) shift += DET_PRBS_PERIOD;
        shift_mask[poly][h] = ahead[shift + DET_PRBS_ORDER - 1];
      end
    end
  endfunction

  // ===========================================================================
  // Either reset
  // ===========================================================================
  function void clear();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      block_sum[p]   = 0;
      block_count[p] = 0;
      mse[p]         = 0;
      margin[p]      = 0;
    end
    mse_w_prev = -1;
    load_due.delete();
    load_kind.delete();
    load_pair.delete();
    load_value.delete();
    prev_state         = SILENT_STATE;
    state_held         = SILENT_STATE;
    armed              = 0;
    running            = 0;
    done               = 0;
    skew_err           = 0;
    lane_err           = 0;
    applied            = 0;
    busy               = 0;
    lanes_word         = 0;
    skew_word          = 0;
    apply_pending      = 0;
    applied_this_clock = 0;
  endfunction

  // ===========================================================================
  // Fields
  // ===========================================================================
  function int mse_w_field(input int unsigned word);
    return int'((word >> MON_MSE_W_LSB) & 'h1F);
  endfunction

  static function int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function bit detect_on(input int unsigned word);
    return word[MON_DETECT_BIT];
  endfunction

  function int det_w_of(input int unsigned word);
    return clamp(int'((word >> MON_DET_W_LSB) & 'hF), DET_W_MIN, 15);
  endfunction

  function int det_start_of(input int unsigned word);
    return int'((word >> MON_DET_START_LSB) & 'hFFFF);
  endfunction

  function int unsigned status_word();
    return (int'(busy) << MON_BUSY_BIT) | (int'(applied) << MON_APPLIED_BIT) |
           (int'(lane_err) << MON_LANE_ERR_BIT) | (int'(skew_err) << MON_SKEW_ERR_BIT) |
           (int'(done) << MON_DONE_BIT);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  static function bit pair_register(input int unsigned addr, output int pair, output bit is_margin);
    pair      = 0;
    is_margin = 0;
    if (addr < REG_ADDR_MSE || addr >= REG_ADDR_MSE + MON_PAIR_STRIDE * NUM_PAIRS || addr % 4 != 0)
      return 0;
    pair      = int'(addr - REG_ADDR_MSE) / MON_PAIR_STRIDE;
    is_margin = (addr - REG_ADDR_MSE) % MON_PAIR_STRIDE != 0;
    return 1;
  endfunction

  static function bit reg_writable(input int unsigned addr);
    return addr == REG_ADDR_MON_CTRL || addr == REG_ADDR_MON_REF;
  endfunction

  static function bit reg_readable(input int unsigned addr);
    int pair;
    bit is_margin;
    if (reg_writable(addr)) return 1;
    if (addr == REG_ADDR_MON_STATUS || addr == REG_ADDR_MON_LANES || addr == REG_ADDR_MON_SKEW)
      return 1;
    return pair_register(addr, pair, is_margin);
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    int pair;
    bit is_margin;
    case (addr)
      REG_ADDR_MON_CTRL:   return ctrl;
      REG_ADDR_MON_REF:    return ref_word;
      REG_ADDR_MON_STATUS: return status_word();
      REG_ADDR_MON_LANES:  return lanes_word;
      REG_ADDR_MON_SKEW:   return skew_word;
      default: begin
        if (!pair_register(addr, pair, is_margin)) return 0;
        return is_margin ? int'(sign_extend(margin[pair], MARGIN_W)) : mse[pair];
      end
    endcase
  endfunction

  // A write lands at the end of the clock; a restart is taken at that edge.
  function void write_reg(input int unsigned addr, input int unsigned data, input bit [3:0] strb);
    case (addr)
      REG_ADDR_MON_CTRL: begin
        ctrl = apd_model_ctrl::merge(ctrl, data, strb, MON_CTRL_MASK);
        if (strb[1] && data[MON_DETECT_BIT] && state_held == EQUALIZER_STATE) restart();
      end
      REG_ADDR_MON_REF: ref_word = apd_model_ctrl::merge(ref_word, data, strb, MON_REF_MASK);
      default: ;
    endcase
  endfunction

  function void restart();
    running       = 0;
    busy          = 0;
    done          = 0;
    skew_err      = 0;
    lane_err      = 0;
    applied       = 0;
    apply_pending = 0;
    armed         = 1;
    drop_loads(LOAD_RESULT);
  endfunction

  function void drop_loads(input int kind);
    for (int i = load_due.size() - 1; i >= 0; i--)
      if (load_kind[i] == kind) begin
        load_due.delete(i);
        load_kind.delete(i);
        load_pair.delete(i);
        load_value.delete(i);
      end
  endfunction

  function void push_load(input int delay, input int kind, input int pair, input int value);
    load_due.push_back(clock_count + longint'(delay));
    load_kind.push_back(kind);
    load_pair.push_back(pair);
    load_value.push_back(value);
  endfunction

  // the found values stand against a DESKEW or LANE_MAP write at the apply edge
  function bit holds_lanes();
    return applied_this_clock;
  endfunction

  // ===========================================================================
  // MSE blocks: the final register of this enabled cycle, lane 0 first
  // ===========================================================================
  function void stage_mse();
    int raw;
    int w;
    int m;
    int e;
    raw = mse_w_field(ctrl_held);
    w   = clamp(raw, MSE_W_MIN, MSE_W_MAX);
    if (raw != mse_w_prev)
      for (int p = 0; p < NUM_PAIRS; p++) begin
        block_sum[p]   = 0;
        block_count[p] = 0;
      end
    mse_w_prev = raw;

    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        m = (2 * (model.cycle - MON_FINAL_LAG) + l) & SYM_MASK;
        if (!model.final_valid[p][m]) begin
          block_sum[p]   = 0;
          block_count[p] = 0;
          continue;
        end
        e = errq(model.final_err[p][m], SLICER_ERR_SHIFT);
        block_sum[p] += longint'(e) * e;
        block_count[p]++;
        if (block_count[p] == (1 << w)) begin
          push_load(MSE_LOAD_CLOCKS, LOAD_MSE, p, mon_mse(block_sum[p], w));
          block_sum[p]   = 0;
          block_count[p] = 0;
        end
      end
  endfunction

  // ===========================================================================
  // Detection
  // ===========================================================================
  function bit decision(input int p, input int n);
    return model.tent_d[p][n & SYM_MASK] > 0;
  endfunction

  // reference bit of hypothesis h for symbol k, from pair 0's decisions,
  // in the partner's polynomial: PRBS_S when the block is the master
  function bit reference_bit(input int h, input int k);
    bit value;
    int poly;
    value = 0;
    poly  = model.master ? 1 : 0;
    for (int i = 0; i < DET_PRBS_ORDER; i++)
      if (shift_mask[poly][h][i]) value ^= decision(0, k - i);
    return value;
  endfunction

  function void start_detection();
    running      = 1;
    busy         = 1;
    done         = 0;
    skew_err     = 0;
    lane_err     = 0;
    applied      = 0;
    det_w        = det_w_of(ctrl_held);
    dwell_cycles = 1 << (det_w - 1);
    run_cycle    = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      found_times[p] = 0;
      found_r[p]     = 0;
      found_delta[p] = 0;
      for (int j = 0; j < DET_OFFSETS; j++) count[p][j] = 0;
    end
  endfunction

  function void accumulate(input int h);
    int n;
    bit ref_bits [DET_OFFSETS];
    bit own;
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (model.cycle - MON_TENT_LAG) + l;
      for (int j = 0; j < DET_OFFSETS; j++) ref_bits[j] = reference_bit(h, n - j);
      for (int p = 1; p < NUM_PAIRS; p++) begin
        own = decision(p, n - DET_CENTRE);
        for (int j = 0; j < DET_OFFSETS; j++) count[p][j] += (own == ref_bits[j]) ? 1 : -1;
      end
    end
  endfunction

  function void end_of_dwell(input int h);
    for (int p = 1; p < NUM_PAIRS; p++) begin
      for (int j = 0; j < DET_OFFSETS; j++)
        if (count[p][j] >= (1 << (det_w - 1))) begin
          if (found_times[p] == 0) begin
            found_r[p]     = DET_R_MIN + h;
            found_delta[p] = j - DET_CENTRE;
          end
          found_times[p]++;
          break;
        end
      for (int j = 0; j < DET_OFFSETS; j++) count[p][j] = 0;
    end
  endfunction

  function void evaluate();
    int lowest;
    int lane   [NUM_PAIRS];
    int delta  [NUM_PAIRS];
    int largest;
    int smallest;
    int deskew;
    bit taken  [NUM_PAIRS];
    next_lane_err = 0;
    lowest        = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      lane[p]  = (p == 0) ? 0 : found_r[p];
      delta[p] = (p == 0) ? 0 : found_delta[p];
      if (p > 0 && found_times[p] != 1) next_lane_err = 1;
      if (lane[p] < lowest) lowest = lane[p];
    end

    // lanes relative to pair 0, then absolute
    for (int s = 0; s < NUM_PAIRS; s++) taken[s] = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      lane[p] = lane[p] - lowest;
      if (lane[p] >= NUM_PAIRS || taken[lane[p]]) next_lane_err = 1;
      else taken[lane[p]] = 1;
    end

    largest  = 0;
    smallest = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (delta[p] > largest) largest = delta[p];
      if (delta[p] < smallest) smallest = delta[p];
    end
    next_skew_err = (largest - smallest) > DET_SPREAD_MAX;

    next_lanes         = 0;
    next_skew          = 0;
    next_deskew_word   = 0;
    next_lane_map_word = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      deskew = largest - delta[p];
      next_lanes       |= (lane[p] & 3) << (2 * p);
      next_skew        |= ((deskew > MON_SKEW_FIELD_MAX) ? MON_SKEW_FIELD_MAX : deskew) << (8 * p);
      next_deskew_word |= (deskew & 'h1F) << (8 * p);
      if (lane[p] < NUM_PAIRS) next_lane_map_word |= p << (2 * lane[p]);
    end
  endfunction

  // one enabled cycle, the state and registers as held in it
  function void stage_detect();
    int state;
    int h;
    state = model.unit_state();
    if (state == EQUALIZER_STATE && (prev_state != EQUALIZER_STATE || model.frames_in_state == 0) &&
        model.frame_phase() == 0)
      armed = 1;
    if (state != EQUALIZER_STATE) armed = 0;
    prev_state = state;

    if (armed && !running && model.frame_phase() == 0 &&
        model.frames_in_state >= det_start_of(ctrl_held)) begin
      armed = 0;
      if (detect_on(ctrl_held)) start_detection();
    end
    if (!running) return;

    // a dwell cycle outside the equalizer state abandons the detection
    if (state != EQUALIZER_STATE) begin
      running = 0;
      busy    = 0;
      return;
    end

    h = run_cycle / dwell_cycles;
    accumulate(h);
    run_cycle++;
    if (run_cycle % dwell_cycles != 0) return;
    end_of_dwell(h);
    if (h < DET_HYPOTHESES - 1) return;
    running = 0;
    evaluate();
    push_load(DET_RESULT_CLOCKS, LOAD_RESULT, 0, 0);
  endfunction

  // ===========================================================================
  // Hooks of the enabled cycle
  // ===========================================================================
  function void stage();
    stage_detect();
    stage_mse();
  endfunction

  // after the sequencer's frame boundary, so the apply of a cycle with
  // phi = 7 reaches the slicer at the following boundary
  function void after_cycle();
    if (!apply_pending || ((model.cycle - 1) & (FRAME_CYCLES - 1)) != FRAME_CYCLES - 1) return;
    model.deskew_word   = apply_deskew_word;
    model.lane_map_word = apply_lane_map_word;
    applied             = 1;
    apply_pending       = 0;
    applied_this_clock  = 1;
  endfunction

  // ===========================================================================
  // End of a clock cycle, after every write of that clock
  // ===========================================================================
  function void end_of_clock();
    int i;
    i = 0;
    while (i < load_due.size()) begin
      if (load_due[i] != clock_count) begin
        i++;
        continue;
      end
      case (load_kind[i])
        LOAD_MSE: begin
          mse[load_pair[i]] = load_value[i];
          model.mse_load_seen(load_pair[i]);
          // the MON_REF of the next clock, after this clock's writes
          push_load(MARGIN_LOAD_CLOCKS, LOAD_MARGIN, load_pair[i],
                    mon_margin(ref_word, load_value[i]));
        end
        LOAD_MARGIN: margin[load_pair[i]] = load_value[i];
        default: begin
          done       = 1;
          busy       = 0;
          skew_err   = next_skew_err;
          lane_err   = next_lane_err;
          lanes_word = next_lanes;
          skew_word  = next_skew;
          if (ctrl_held[MON_AUTO_BIT] && !next_skew_err && !next_lane_err) begin
            apply_pending       = 1;
            apply_deskew_word   = next_deskew_word;
            apply_lane_map_word = next_lane_map_word;
          end
        end
      endcase
      load_due.delete(i);
      load_kind.delete(i);
      load_pair.delete(i);
      load_value.delete(i);
    end
    applied_this_clock = 0;
    ctrl_held          = ctrl;
    state_held         = model.unit_state();
    clock_count++;
  endfunction

endclass
