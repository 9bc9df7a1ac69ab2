// =============================================================================
// apd_model_ctrl.svh : register file and training sequencer of the models
// =============================================================================

class apd_model_ctrl;
  localparam int FRAME_COUNT_MAX = 'hFFFF;
  localparam int GAIN_FRAC_BITS  = 4;
  localparam int FINE_GAIN_MAX   = ((GAIN_MAX + 1) << GAIN_FRAC_BITS) - 1;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  bit              soft_reset_bit;
  bit              freeze;
  int              mode_select;
  bit              master;
  int              cmd_target;
  bit              cmd_go;
  int              sched_target;
  bit              sched_armed;
  int unsigned     sched_symbol;
  int              dwell_frames [NUM_STATES];
  int              mu_train     [NUM_CLASSES];
  int              mu_track     [NUM_CLASSES];
  int              leak_shift   [NUM_CLASSES];
  int              gain_init;
  int              agc_shift;
  int              agc_dwell;
  int              agc_restart;
  int              offset_shift;
  int              clip_window;
  int              soft_scale;
  int              pi_code;
  int unsigned     deskew_word;
  int unsigned     lane_map_word;
  int unsigned     coef_addr;
  int              fext_dwell;
  int unsigned     ref_word;
  int unsigned     ready_word;
  int unsigned     ready_mse;
  int unsigned     ready_limit;
  int unsigned     gate_word;
  int unsigned     gate_mse;

  // ===========================================================================
  // Status
  // ===========================================================================
  bit [NUM_PAIRS-1:0]   clip_sticky;
  bit [NUM_CLASSES-1:0] sat_sticky;
  bit                   cmd_err;
  bit                   ready_timeout;
  bit [NUM_PAIRS-1:0]   ref_loss;
  int                   clip_count [NUM_PAIRS];
  // A W1C write leaves a bit set that hardware sets in the same clock.
  bit [NUM_PAIRS-1:0]   clip_set_now;
  bit [NUM_CLASSES-1:0] sat_set_now;
  bit                   cmd_err_set_now;
  bit                   ready_timeout_set_now;
  bit [NUM_PAIRS-1:0]   ref_loss_set_now;

  // ===========================================================================
  // Sequencer and cycle state
  // ===========================================================================
  bit              in_reset;
  int              flush_left;
  int              cycle;
  int unsigned     symbol_count;
  int              train_state;
  int              frames_in_state;
  // frames since the later of the state's entry and the last code step
  int              frames_since_step;
  int              frames_before_step;
  bit              code_step_now;
  int              mode_active;
  int              deskew_active [NUM_PAIRS];
  int              deskew_seen   [NUM_PAIRS][DESKEW_SEEN];
  int              clip_timer    [NUM_PAIRS];
  int              ready_count;
  // MSEp loaded since the last change of the state code
  bit              mse_loaded    [NUM_PAIRS];
  bit              state_changed_now;

  // ===========================================================================
  // Training reference per pair
  // ===========================================================================
  bit              ref_lock      [NUM_PAIRS];
  int              ref_count     [NUM_PAIRS];
  int              ref_wpos      [NUM_PAIRS];
  // run of consecutive matched symbols, saturating at REF_RUN_MAX
  int              ref_run       [NUM_PAIRS];

  function new();
    reset_registers();
  endfunction

  // ===========================================================================
  // Hard reset of the register file
  // ===========================================================================
  function void reset_registers();
    soft_reset_bit = 0;
    freeze         = 0;
    mode_select    = 0;
    master         = 0;
    cmd_target     = 0;
    cmd_go         = 0;
    sched_target   = 0;
    sched_armed    = 0;
    sched_symbol   = 0;
    for (int s = 0; s < NUM_STATES; s++) dwell_frames[s] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mu_train[c]   = 8;
      mu_track[c]   = 12;
      leak_shift[c] = 0;
    end
    gain_init     = 'h0800;
    agc_shift     = 8;
    agc_dwell     = 256;
    agc_restart   = 768;
    offset_shift  = 10;
    clip_window   = 64;
    soft_scale    = 64;
    pi_code       = 0;
    deskew_word   = 0;
    lane_map_word = 'hE4;
    coef_addr     = 0;
    fext_dwell    = FEXT_DWELL_RESET;
    ref_word      = REF_CTRL_RESET;
    ready_word    = READY_CTRL_RESET;
    ready_mse     = READY_MSE_RESET;
    ready_limit   = READY_LIMIT_RESET;
    gate_word     = GATE_CTRL_RESET;
    gate_mse      = GATE_MSE_RESET;
    mode_active   = 0;
    clear_control();
  endfunction

  // ===========================================================================
  // Control state cleared by either reset
  // ===========================================================================
  function void clear_control();
    clip_sticky     = '0;
    sat_sticky      = '0;
    cmd_err         = 0;
    ready_timeout   = 0;
    ref_loss        = '0;
    clear_status_set_now();
    cycle           = 0;
    symbol_count    = 0;
    train_state     = SILENT_STATE;
    frames_in_state = 0;
    frames_since_step  = 0;
    frames_before_step = 0;
    code_step_now      = 0;
    ready_count     = 0;
    state_changed_now = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      clip_count[p]    = 0;
      clip_timer[p]    = 0;
      ref_lock[p]      = 0;
      ref_count[p]     = 0;
      ref_wpos[p]      = 0;
      ref_run[p]       = 0;
      mse_loaded[p]    = 0;
      deskew_active[p] = deskew_of(p);
      foreach (deskew_seen[p][c]) deskew_seen[p][c] = deskew_active[p];
    end
  endfunction

  function int deskew_of(input int pair);
    int value;
    value = int'((deskew_word >> (8 * pair)) & 'h1F);
    return (value > DESKEW_LIMIT) ? DESKEW_LIMIT : value;
  endfunction

  // CTRL.MODE 3 acts as 2.5G, as RETRAIN_CTRL.MODE does
  function int mode_taken();
    return (mode_select == 3) ? 2 : mode_select;
  endfunction

  function int lane_map_of(input int lane_out);
    return int'((lane_map_word >> (2 * lane_out)) & 3);
  endfunction

  function bit flushing();
    return flush_left > 0;
  endfunction

  // the datapath is live: out of reset and past the flush
  function bit running();
    return !in_reset && flush_left == 0;
  endfunction

  function int frame_phase();
    return cycle & (FRAME_CYCLES - 1);
  endfunction

  // clock cycles from this enabled cycle to the next
  virtual function int strobe_period();
    return 1 << mode_active;
  endfunction

  virtual function int pi_out();
    return pi_code;
  endfunction

  // ===========================================================================
  // Register writes
  // ===========================================================================
  // hooks for the datapath models
  virtual function void on_soft_reset_set();
  endfunction

  virtual function void on_reset_release();
  endfunction

  virtual function void on_pi_code_write();
  endfunction

  // registers of the datapath models outside the control part
  virtual function bit datapath_reg_writable(input int unsigned addr);
    return 0;
  endfunction

  virtual function bit datapath_reg_readable(input int unsigned addr);
    return 0;
  endfunction

  virtual function void write_datapath_reg(input int unsigned addr, input int unsigned data,
                                           input bit [3:0] strb);
  endfunction

  // a monitor apply at this edge wins over a DESKEW or LANE_MAP write
  virtual function bit monitor_holds_lanes();
    return 0;
  endfunction

  // so does the header of a restore
  virtual function bit store_holds_header();
    return 0;
  endfunction

  // TIM_CTRL.ENABLE held in this cycle, kept by the timing registers
  virtual function bit tim_enable_held();
    return 0;
  endfunction

  function bit reg_writable(input int unsigned addr);
    if (addr == REG_ADDR_CTRL || addr == REG_ADDR_CMD || addr == REG_ADDR_SCHED_CTRL ||
        addr == REG_ADDR_SCHED_SYMBOL || addr == REG_ADDR_STATUS || addr == REG_ADDR_COEF_ADDR ||
        addr == REG_ADDR_COEF_DATA || addr == REG_ADDR_FEXT_CTRL)
      return 1;
    if (addr >= REG_ADDR_REF_CTRL && addr <= REG_ADDR_GATE_MSE && addr % 4 == 0) return 1;
    if (datapath_reg_writable(addr)) return 1;
    if (addr >= REG_ADDR_DWELL && addr < REG_ADDR_DWELL + 4 * NUM_STATES && addr % 4 == 0)
      return 1;
    if (addr >= REG_ADDR_STEP && addr < REG_ADDR_STEP + 4 * NUM_CLASSES && addr % 4 == 0)
      return 1;
    if (addr >= REG_ADDR_GAIN_INIT && addr <= REG_ADDR_LANE_MAP && addr % 4 == 0) return 1;
    return 0;
  endfunction

  function bit reg_readable(input int unsigned addr);
    if (addr % 4 != 0) return 0;
    if (reg_writable(addr)) return 1;
    if (datapath_reg_readable(addr)) return 1;
    if (addr == REG_ADDR_ID || addr == REG_ADDR_STATE || addr == REG_ADDR_SYMBOL_COUNT) return 1;
    if (addr >= REG_ADDR_CLIP_COUNT && addr < REG_ADDR_CLIP_COUNT + 4 * NUM_PAIRS) return 1;
    if (addr >= REG_ADDR_GAIN && addr < REG_ADDR_GAIN + 4 * NUM_PAIRS) return 1;
    if (addr >= REG_ADDR_OFFSET && addr < REG_ADDR_OFFSET + 4 * NUM_PAIRS) return 1;
    if (addr >= REG_ADDR_DFE_TAP && addr < REG_ADDR_DFE_TAP + 4 * NUM_PAIRS * DFE_TAPS) return 1;
    return 0;
  endfunction

  // PSLVERR outcome of a plain register access (COEF_DATA has its own rule)
  function bit reg_access_error(input int unsigned addr, input bit write);
    if (addr % 4 != 0) return 1;
    return write ? !reg_writable(addr) : !reg_readable(addr);
  endfunction

  static function int unsigned merge(input int unsigned old_value, input int unsigned data,
                                     input bit [3:0] strb, input int unsigned field_mask);
    int unsigned byte_mask;
    byte_mask = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) byte_mask |= 32'hFF << (8 * b);
    return ((old_value & ~byte_mask) | (data & byte_mask)) & field_mask;
  endfunction

  function int unsigned ctrl_word();
    return {27'd0, master, mode_select[1:0], freeze, soft_reset_bit};
  endfunction

  function int unsigned step_word(input int cls);
    return {11'd0, leak_shift[cls][4:0], 3'd0, mu_track[cls][4:0], 3'd0, mu_train[cls][4:0]};
  endfunction

  function void write_reg(input int unsigned addr, input int unsigned data,
                          input bit [3:0] strb = 4'hF);
    int unsigned value;
    int          index;
    bit          was_reset;
    if (reg_access_error(addr, 1)) return;
    case (addr)
      REG_ADDR_CTRL: begin
        value          = merge(ctrl_word(), data, strb, 'h1F);
        was_reset      = soft_reset_bit;
        soft_reset_bit = value[0];
        freeze         = value[1];
        mode_select    = int'(value[3:2]);
        master         = value[4];
        if (soft_reset_bit && !was_reset) enter_soft_reset();
        // Clearing the bit releases the datapath reset in the second clock
        // after the write; the environment makes that call at the clock edge.
      end
      REG_ADDR_CMD: begin
        value      = merge({cmd_go, 28'd0, cmd_target[2:0]}, data, strb, 'h8000_0007);
        cmd_target = int'(value[2:0]);
        cmd_go     = value[31];
      end
      REG_ADDR_SCHED_CTRL: begin
        value        = merge({sched_armed, 28'd0, sched_target[2:0]}, data, strb, 'h8000_0007);
        sched_target = int'(value[2:0]);
        sched_armed  = value[31];
      end
      REG_ADDR_SCHED_SYMBOL: sched_symbol = merge(sched_symbol, data, strb, 'hFFFF_FFFF);
      REG_ADDR_GAIN_INIT:    gain_init    = int'(merge(gain_init, data, strb, 'h3FFF));
      REG_ADDR_AGC_CTRL: begin
        value       = merge(agc_word(), data, strb, 'hFFFF_FFFF);
        agc_shift   = int'(value[4:0]);
        agc_restart = int'(value[15:5]);
        agc_dwell   = int'(value[31:16]);
      end
      REG_ADDR_OFFSET_CTRL:  offset_shift  = int'(merge(offset_shift, data, strb, 'hF));
      REG_ADDR_CLIP_WINDOW:  clip_window   = int'(merge(clip_window, data, strb, 'hFFFF));
      REG_ADDR_SOFT_SCALE:   soft_scale    = int'(merge(soft_scale, data, strb, 'hFF));
      // the slave's restore leaves PI_CODE, so a write in the header cycle stands
      REG_ADDR_PI_CODE:
        if (!store_holds_header() || !master) begin
          pi_code = int'(merge(pi_code, data, strb, 'h7F));
          on_pi_code_write();
          if (code_step_now) begin
            frames_since_step = frames_before_step;
            code_step_now     = 0;
          end
        end
      REG_ADDR_DESKEW:
        if (!monitor_holds_lanes() && !store_holds_header())
          deskew_word = merge(deskew_word, data, strb, 'h1F1F_1F1F);
      REG_ADDR_LANE_MAP:
        if (!monitor_holds_lanes() && !store_holds_header())
          lane_map_word = merge(lane_map_word, data, strb, 'hFF);
      REG_ADDR_STATUS: begin
        value       = merge(0, data, strb, STATUS_W1C_MASK);
        clip_sticky &= ~(value[3:0] & ~clip_set_now);
        sat_sticky  &= ~(value[13:8] & ~sat_set_now);
        if (value[16] && !cmd_err_set_now) cmd_err = 0;
        if (value[STATUS_TIMEOUT_BIT] && !ready_timeout_set_now) ready_timeout = 0;
        ref_loss &= ~(value[STATUS_REF_LOSS_LSB +: NUM_PAIRS] & ~ref_loss_set_now);
      end
      REG_ADDR_COEF_ADDR:    coef_addr = merge(coef_addr, data, strb, 'h0007_3FFF);
      REG_ADDR_COEF_DATA:    ;
      REG_ADDR_FEXT_CTRL:    fext_dwell = int'(merge(fext_dwell, data, strb, FEXT_DWELL_MASK));
      REG_ADDR_REF_CTRL:     ref_word    = merge(ref_word, data, strb, REF_CTRL_MASK);
      REG_ADDR_READY_CTRL:   ready_word  = merge(ready_word, data, strb, READY_CTRL_MASK);
      REG_ADDR_READY_MSE:    ready_mse   = merge(ready_mse, data, strb, MSE_LEVEL_MASK);
      REG_ADDR_READY_LIMIT:  ready_limit = merge(ready_limit, data, strb, READY_LIMIT_MASK);
      REG_ADDR_GATE_CTRL:    gate_word   = merge(gate_word, data, strb, GATE_CTRL_MASK);
      REG_ADDR_GATE_MSE:     gate_mse    = merge(gate_mse, data, strb, MSE_LEVEL_MASK);
      default: begin
        if (addr >= REG_ADDR_DWELL && addr < REG_ADDR_DWELL + 4 * NUM_STATES) begin
          index               = int'(addr - REG_ADDR_DWELL) / 4;
          dwell_frames[index] = int'(merge(dwell_frames[index], data, strb, 'hFFFF));
        end else if (addr >= REG_ADDR_STEP && addr < REG_ADDR_STEP + 4 * NUM_CLASSES) begin
          index             = int'(addr - REG_ADDR_STEP) / 4;
          value             = merge(step_word(index), data, strb, 'h001F_1F1F);
          mu_train[index]   = int'(value[4:0]);
          mu_track[index]   = int'(value[12:8]);
          leak_shift[index] = int'(value[20:16]);
        end else begin
          write_datapath_reg(addr, data, strb);
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Register reads of the control part
  // ===========================================================================
  virtual function int unsigned read_datapath_reg(input int unsigned addr);
    return 0;
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    int index;
    if (reg_access_error(addr, 0)) return 0;
    case (addr)
      REG_ADDR_ID:           return REG_ID_VALUE;
      REG_ADDR_CTRL:         return ctrl_word();
      REG_ADDR_STATE:
        return {12'd0, ref_lock_bits(), 3'd0, ready_bit(), 3'd0, flushing(), 2'd0,
                mode_active[1:0], 1'b0, train_state[2:0]};
      REG_ADDR_CMD:          return {cmd_go, 28'd0, cmd_target[2:0]};
      REG_ADDR_SCHED_CTRL:   return {sched_armed, 28'd0, sched_target[2:0]};
      REG_ADDR_SCHED_SYMBOL: return sched_symbol;
      REG_ADDR_SYMBOL_COUNT: return symbol_count;
      REG_ADDR_GAIN_INIT:    return gain_init;
      REG_ADDR_AGC_CTRL:     return agc_word();
      REG_ADDR_OFFSET_CTRL:  return offset_shift;
      REG_ADDR_CLIP_WINDOW:  return clip_window;
      REG_ADDR_SOFT_SCALE:   return soft_scale;
      REG_ADDR_PI_CODE:      return pi_code;
      REG_ADDR_DESKEW:       return deskew_word;
      REG_ADDR_LANE_MAP:     return lane_map_word;
      REG_ADDR_STATUS:
        return {8'd0, ref_loss, 2'd0, ready_timeout, cmd_err, 2'd0, sat_sticky, 4'd0, clip_sticky};
      REG_ADDR_COEF_ADDR:    return coef_addr;
      REG_ADDR_FEXT_CTRL:    return fext_dwell;
      REG_ADDR_REF_CTRL:     return ref_word;
      REG_ADDR_READY_CTRL:   return ready_word;
      REG_ADDR_READY_MSE:    return ready_mse;
      REG_ADDR_READY_LIMIT:  return ready_limit;
      REG_ADDR_GATE_CTRL:    return gate_word;
      REG_ADDR_GATE_MSE:     return gate_mse;
      default: begin
        if (addr >= REG_ADDR_DWELL && addr < REG_ADDR_DWELL + 4 * NUM_STATES)
          return dwell_frames[(addr - REG_ADDR_DWELL) / 4];
        if (addr >= REG_ADDR_STEP && addr < REG_ADDR_STEP + 4 * NUM_CLASSES)
          return step_word((addr - REG_ADDR_STEP) / 4);
        if (addr >= REG_ADDR_CLIP_COUNT && addr < REG_ADDR_CLIP_COUNT + 4 * NUM_PAIRS) begin
          index = int'(addr - REG_ADDR_CLIP_COUNT) / 4;
          return clip_count[index];
        end
        return read_datapath_reg(addr);
      end
    endcase
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================
  function void enter_soft_reset();
    in_reset   = 1;
    flush_left = 0;
    clear_control();
    on_soft_reset_set();
  endfunction

  // a reset ends: the next step is the first flush cycle
  function void datapath_reset();
    in_reset   = 0;
    flush_left = FLUSH_CYCLES;
    clear_control();
    on_reset_release();
  endfunction

  // register file back to its reset values, then the release of the hard reset
  function void hard_reset();
    reset_registers();
    datapath_reset();
  endfunction

  // ===========================================================================
  // Clip detection on the ADC input register
  // ===========================================================================
  function bit clip_open(input int pair);
    return clip_timer[pair] != 0;
  endfunction

  function void clip_update(input int pair, input int adc_lane0, input int adc_lane1);
    bit rail;
    rail = (adc_lane0 == int'(ADC_MIN) || adc_lane0 == int'(ADC_MAX) ||
            adc_lane1 == int'(ADC_MIN) || adc_lane1 == int'(ADC_MAX));
    if (rail) begin
      if (clip_count[pair] < CLIP_COUNT_MAX) clip_count[pair]++;
      clip_sticky[pair] = 1;
      clip_set_now[pair] = 1;
      clip_timer[pair]  = clip_window;
    end else if (clip_timer[pair] != 0) begin
      clip_timer[pair]--;
    end
  endfunction

  // ===========================================================================
  // Adaptation enables and step shifts of the state held in this cycle
  // ===========================================================================
  // state 6 acts as the DFE-export state everywhere but in the sequencer
  function int unit_state();
    return (train_state == RETRAIN_STATE) ? EXPORT_STATE : train_state;
  endfunction

  function bit class_enabled(input int cls);
    int state;
    state = unit_state();
    case (cls)
      ECHO_CLASS: return state >= ECHO_STATE && state <= DATA_STATE;
      NEXT_CLASS: return state >= XTALK_STATE && state <= DATA_STATE;
      FFE_CLASS:  return state >= EQUALIZER_STATE && state <= DATA_STATE;
      DFE_CLASS:  return state == EQUALIZER_STATE;
      FEXT_CLASS: return state == DATA_STATE;
      default:    return 0;
    endcase
  endfunction

  function int mu_shift(input int cls);
    bit train;
    int state;
    state = unit_state();
    case (cls)
      ECHO_CLASS: train = state == ECHO_STATE || state == XTALK_STATE;
      NEXT_CLASS: train = state == XTALK_STATE;
      FFE_CLASS:  train = state == EQUALIZER_STATE || state == EXPORT_STATE;
      FEXT_CLASS: train = frames_in_state < fext_dwell;
      default:    train = 1;
    endcase
    return train ? mu_train[cls] : mu_track[cls];
  endfunction

  // MSEp as held in this clock, from the model's own monitor
  virtual function int unsigned mse_held(input int pair);
    return 0;
  endfunction

  // Canceller gate: the echo, NEXT and window lanes of a pair whose MSE is
  // above GATE_MSE take a longer shift in the equalizer and DFE-export states.
  // The LMS engine keeps state 6 apart, so the retrain state is not gated.
  function int gated_shift(input int cls, input int pair, input int shift);
    int widened;
    if (gate_word == 0) return shift;
    if (cls != ECHO_CLASS && cls != NEXT_CLASS && cls != WINDOW_CLASS) return shift;
    if (train_state != EQUALIZER_STATE && train_state != EXPORT_STATE) return shift;
    if (mse_held(pair) <= gate_mse) return shift;
    widened = shift + int'(gate_word);
    return (widened > STEP_SHIFT_MAX) ? STEP_SHIFT_MAX : widened;
  endfunction

  function bit slicer_on();
    return unit_state() >= EQUALIZER_STATE && unit_state() <= DATA_STATE;
  endfunction

  function bit canc_uses_final();
    return unit_state() >= EQUALIZER_STATE;
  endfunction

  // Aligned index of the final error that the canceller lanes take in this
  // cycle. The frame that starts four cycles after a deskew change takes each
  // symbol from its first pass through the deskew stage, and a symbol that a
  // decrease skipped has no error.
  function int canc_err_aligned(input int pair, input int par, output bit skipped);
    int phase;
    int start;
    int k;
    int d0;
    int d1;
    phase   = (cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    start   = cycle - phase;
    d0      = deskew_seen[pair][(start - 5) & (DESKEW_SEEN - 1)];
    d1      = deskew_seen[pair][(start - 4) & (DESKEW_SEEN - 1)];
    k       = 2 * phase + par;
    skipped = 0;
    if (k < DESKEW_LIMIT - d0) return 2 * (cycle - CANC_ERR_LAT) + par + d0;
    if (k < DESKEW_LIMIT - d1) skipped = 1;
    return 2 * (cycle - CANC_ERR_LAT) + par + d1;
  endfunction

  // ===========================================================================
  // Training reference
  // ===========================================================================
  function bit ref_enabled();
    return ref_word[0];
  endfunction

  function int ref_window();
    int field;
    field = int'(ref_word[11:8]);
    return (field < REF_WINDOW_MIN) ? REF_WINDOW_MIN : field;
  endfunction

  // the tentative slicer decides training symbols for the reference now
  function bit ref_training();
    return ref_enabled() && slicer_on() &&
           (train_state == EQUALIZER_STATE || train_state == EXPORT_STATE ||
            train_state == RETRAIN_STATE);
  endfunction

  // Next bit of the partner's sequence. Bit i of history is the bit of
  // symbol n - 1 - i, so bit 13 is x[n - 14].
  function bit ref_predict(input bit [14:0] history);
    bit value;
    value = history[13] ^ history[14];
    if (master) value ^= history[4] ^ history[9];
    return value;
  endfunction

  // end of the enabled cycle whose tentative register holds the two symbols,
  // with the mismatch of symbol n (lane 0) and of symbol n + 1 (lane 1)
  function void ref_update(input int pair, input bit train, input bit state_changed,
                           input bit clip, input bit miss0, input bit miss1);
    // outside training or at a state change
    if (!train || state_changed) begin
      ref_lock[pair]  = 0;
      ref_count[pair] = 0;
      ref_wpos[pair]  = 0;
      ref_run[pair]   = 0;
      return;
    end
    // clip window: the run restarts after it
    if (clip) begin
      ref_run[pair] = 0;
      return;
    end

    // run in symbol order, lane 0 then lane 1
    if (miss1)      ref_run[pair] = 0;
    else if (miss0) ref_run[pair] = 1;
    else            ref_run[pair] = (ref_run[pair] + LANES > REF_RUN_MAX) ? REF_RUN_MAX
                                                                          : ref_run[pair] + LANES;
    ref_count[pair] += int'(miss0) + int'(miss1);
    if (ref_count[pair] > REF_COUNT_MAX) ref_count[pair] = REF_COUNT_MAX;
    ref_wpos[pair] += LANES;
    if (ref_wpos[pair] < (1 << ref_window())) return;

    // A lock also needs a full run, which the window end leaves standing.
    if (!ref_lock[pair] && ref_count[pair] < int'(ref_word[23:16]) && ref_run[pair] == REF_RUN_MAX) begin
      ref_lock[pair] = 1;
    end else if (ref_lock[pair] && ref_count[pair] > int'(ref_word[31:24])) begin
      ref_lock[pair]         = 0;
      ref_loss[pair]         = 1;
      ref_loss_set_now[pair] = 1;
    end
    ref_count[pair] = 0;
    ref_wpos[pair]  = 0;
  endfunction

  function bit [NUM_PAIRS-1:0] ref_lock_bits();
    bit [NUM_PAIRS-1:0] bits;
    for (int p = 0; p < NUM_PAIRS; p++) bits[p] = ref_lock[p];
    return bits;
  endfunction

  // ===========================================================================
  // Readiness
  // ===========================================================================
  function bit link_ready();
    return ready_count >= int'(ready_word[31:16]);
  endfunction

  function bit ready_bit();
    return (train_state == EQUALIZER_STATE || train_state == EXPORT_STATE ||
            train_state == RETRAIN_STATE) && link_ready();
  endfunction

  // every MSEp loaded in this state and at or below READY_MSE
  function bit all_pairs_ready();
    for (int p = 0; p < NUM_PAIRS; p++) if (!mse_loaded[p] || mse_held(p) > ready_mse) return 0;
    return 1;
  endfunction

  // A load in the clock of a state change was measured in the old state, so
  // the cleared flag stands.
  function void mse_load_seen(input int pair);
    if (!state_changed_now) mse_loaded[pair] = 1;
  endfunction

  // offset loop, only while the partner is silent
  function bit offset_on();
    return unit_state() <= XTALK_STATE;
  endfunction

  function int unsigned agc_word();
    return {agc_dwell[15:0], agc_restart[10:0], agc_shift[4:0]};
  endfunction

  // AGC dwell, held through every cycle of its frames. The master's window
  // restarts at each code step, so it closes only once the loop has held
  // the code for AGC_DWELL frames. A slave whose timing loop runs takes a
  // second window from frame AGC_CTRL.RESTART, after the loop has pulled in.
  function bit agc_active();
    if (unit_state() != EQUALIZER_STATE) return 0;
    if (master) return frames_since_step < agc_dwell;
    if (frames_in_state < agc_dwell) return 1;
    return tim_enable_held() && agc_restart != 0 &&
           frames_in_state >= agc_restart && frames_in_state < agc_restart + agc_dwell;
  endfunction

  // A master window reopened by a code step, past the first AGC_DWELL frames
  // of the state, updates the gain in steps of 1/16.
  function bit agc_fine();
    return master && frames_in_state >= agc_dwell;
  endfunction

  // ===========================================================================
  // End of an enabled cycle: counters and the frame boundary
  // ===========================================================================
  function void end_of_cycle();
    bit taken;
    bit from_request;
    bit count_held;
    int target;
    int held_mode;
    int bank;
    int state_before;
    int count_before;
    bit ready_held;
    bit below;
    for (int p = 0; p < NUM_PAIRS; p++)
      deskew_seen[p][cycle & (DESKEW_SEEN - 1)] = deskew_active[p];

    // flush: configuration sampled every cycle, sequencer held
    if (flushing()) begin
      flush_left--;
      for (int p = 0; p < NUM_PAIRS; p++) deskew_active[p] = deskew_of(p);
      mode_active = mode_taken();
      return;
    end

    if (frame_phase() == FRAME_CYCLES - 1) begin
      held_mode    = mode_active;
      state_before = train_state;
      count_before = frames_in_state;
      ready_held   = link_ready();
      below        = all_pairs_ready();
      if (train_state == SILENT_STATE) mode_active = mode_taken();
      for (int p = 0; p < NUM_PAIRS; p++) deskew_active[p] = deskew_of(p);
      count_held = train_state == RETRAIN_STATE && restore_running();
      if (!count_held && frames_in_state < 32'h7FFF_FFFF) frames_in_state++;

      // command, then schedule, then dwell expiry
      taken        = 0;
      from_request = 0;
      target       = train_state;
      if (cmd_go) begin
        taken        = 1;
        from_request = 1;
        target       = cmd_target;
      end else if (sched_armed && symbol_count >= sched_symbol) begin
        taken        = 1;
        from_request = 1;
        target       = sched_target;
      end else if (dwell_expired(count_held, ready_held)) begin
        taken  = 1;
        target = (train_state == RETRAIN_STATE) ? DATA_STATE : train_state + 1;
      end

      // a state-6 request during a save leaves the boundary unused
      if (from_request && target == RETRAIN_STATE && save_running()) begin
        taken = 0;
        if (!count_held) frames_in_state--;
      end else if (taken && from_request) begin
        if (cmd_go) cmd_go = 0;
        else sched_armed = 0;
      end

      // readiness timeout, judged on R as held at this boundary
      if (state_before == EQUALIZER_STATE && ready_limit != 0 && frames_in_state != count_before &&
          frames_in_state == int'(ready_limit) && !ready_held) begin
        ready_timeout         = 1;
        ready_timeout_set_now = 1;
      end

      if (taken) begin
        if (target > RETRAIN_STATE) begin
          cmd_err         = 1;
          cmd_err_set_now = 1;
        end else if (target == RETRAIN_STATE) begin
          bank            = retrain_bank();
          frames_in_state = 0;
          if (bank_valid(bank)) begin
            if (restore_running()) stop_restore(0);
            train_state = RETRAIN_STATE;
            mode_active = bank;
            start_restore(bank);
          end else begin
            if (restore_running()) stop_restore(1);
            train_state = SILENT_STATE;
            empty_bank();
          end
        end else begin
          if (restore_running()) stop_restore(1);
          train_state     = target;
          frames_in_state = 0;
        end
      end
      store_boundary(held_mode);

      if (train_state != state_before) begin
        state_changed_now = 1;
        for (int p = 0; p < NUM_PAIRS; p++) mse_loaded[p] = 0;
      end
      if (train_state != state_before || !below) ready_count = 0;
      else if (ready_count < READY_COUNT_MAX) ready_count++;

      // frames since the step, cleared with the state's count, else rising
      // with it, also past the 16-bit limit of the state's count
      if ((taken && target <= RETRAIN_STATE) || count_held)
        frames_since_step = 0;
      else if (frames_in_state != count_before && frames_since_step < FRAME_COUNT_MAX)
        frames_since_step++;
    end

    // A code step of this cycle clears the count after the boundary. The
    // count before it is kept for a PI_CODE write that drops the step.
    frames_before_step = frames_since_step;
    if (code_step_now) frames_since_step = 0;

    cycle++;
    symbol_count += LANES;
  endfunction

  // end of every clock, after the writes of that clock
  function void clear_status_set_now();
    code_step_now         = 0;
    clip_set_now          = '0;
    sat_set_now           = '0;
    cmd_err_set_now       = 0;
    ready_timeout_set_now = 0;
    ref_loss_set_now      = '0;
  endfunction

  // with READY_CTRL.ENABLE the equalizer state also waits for readiness
  function bit dwell_expired(input bit count_held, input bit ready_held);
    if (train_state == RETRAIN_STATE)
      return !count_held && retrain_dwell() != 0 && frames_in_state >= retrain_dwell();
    if (train_state == EQUALIZER_STATE && ready_word[0] && !ready_held) return 0;
    return train_state < DATA_STATE && dwell_frames[train_state] != 0 &&
           frames_in_state >= dwell_frames[train_state];
  endfunction

  // ===========================================================================
  // Save store hooks, overridden by the bit-exact model
  // ===========================================================================
  virtual function bit save_running();
    return 0;
  endfunction

  virtual function bit restore_running();
    return 0;
  endfunction

  virtual function bit bank_valid(input int bank);
    return 0;
  endfunction

  virtual function int retrain_bank();
    return 0;
  endfunction

  virtual function int retrain_dwell();
    return 0;
  endfunction

  virtual function void start_restore(input int bank);
  endfunction

  virtual function void stop_restore(input bit aborted);
  endfunction

  virtual function void empty_bank();
  endfunction

  virtual function void store_boundary(input int held_mode);
  endfunction

  // reference walk held by a pending save or restore
  virtual function bit walk_held();
    return 0;
  endfunction

endclass
