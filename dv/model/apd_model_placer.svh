// =============================================================================
// apd_model_placer.svh : window placer of the model
// =============================================================================

localparam int PLACER_BIN_PAIRS   = PLACER_BINS / 2;
localparam int PLACER_ACC_SLOTS   = FRAME_SYMBOLS;
localparam int PLACER_HOLD_MAX    = 15;
localparam int PLACER_ENERGY_MAX  = (1 << PLACER_ENERGY_W) - 1;
localparam int PLACER_POS_BACK    = 4;

class apd_model_placer;

  apd_model        model;
  apd_model_window window;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  bit enable;
  int dwell;
  int sweep_dwell;
  int shadow_dwell;
  int thresh;
  int keep;
  int shift;
  int hold_passes;

  // ===========================================================================
  // Pass state, common to the pairs
  // ===========================================================================
  bit in_pass;
  int state_seen;
  int bin_pair;
  int frames;
  int passes;

  // ===========================================================================
  // Per-pair search state
  // ===========================================================================
  longint acc          [NUM_PAIRS][2][PLACER_ACC_SLOTS];
  int     kept_count   [NUM_PAIRS];
  int     kept_bin     [NUM_PAIRS][PLACER_KEPT];
  int     kept_energy  [NUM_PAIRS][PLACER_KEPT];
  int     last_count   [NUM_PAIRS];
  int     last_bin     [NUM_PAIRS][PLACER_KEPT];
  int     last_energy  [NUM_PAIRS][PLACER_KEPT];
  int     hold         [NUM_PAIRS][WIN_ENGINES];
  int     energy_seen  [NUM_PAIRS][PLACER_BINS];

  function new(apd_model owner, apd_model_window engines);
    model  = owner;
    window = engines;
  endfunction

  function void reset_registers();
    enable       = 0;
    dwell        = 32;
    sweep_dwell  = 8;
    shadow_dwell = 64;
    thresh       = 4096;
    keep         = 256;
    shift        = 6;
    hold_passes  = 2;
  endfunction

  function void clear();
    restart();
    state_seen = SILENT_STATE;
    passes     = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      last_count[p] = 0;
      for (int i = 0; i < PLACER_KEPT; i++) begin
        last_bin[p][i]    = 0;
        last_energy[p][i] = 0;
      end
      for (int w = 0; w < WIN_ENGINES; w++) hold[p][w] = PLACER_HOLD_MAX;
      foreach (energy_seen[p][b]) energy_seen[p][b] = 0;
    end
  endfunction

  // back to bin pair 0, waiting for a canceller LMS frame boundary
  function void restart();
    in_pass  = 0;
    tail_on  = 0;
    bin_pair = 0;
    frames   = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      clear_acc(p);
      kept_count[p] = 0;
    end
  endfunction

  function void clear_acc(input int p);
    for (int h = 0; h < 2; h++)
      for (int m = 0; m < PLACER_ACC_SLOTS; m++) acc[p][h][m] = 0;
  endfunction

  function bit searching_state(input int state);
    return state >= ECHO_STATE && state <= DATA_STATE;
  endfunction

  function bit sweep_state(input int state);
    return state == ECHO_STATE || state == XTALK_STATE;
  endfunction

  // ===========================================================================
  // Correlation of the canceller error with the pair's regressor chain
  // ===========================================================================
  function void stage();
    int state;
    int phase;
    int bin;
    state = model.unit_state();
    phase = window.canc_phase();
    if (!enable || !searching_state(state) || state != state_seen) restart();
    state_seen = state;
    if (!enable || !searching_state(state)) return;
    if (!in_pass && phase == 0) in_pass = 1;
    if (!in_pass) return;

    for (int p = 0; p < NUM_PAIRS; p++)
      for (int par = 0; par < LANES; par++) begin
        if (!window.lane_ok[p][par] || model.clip_open(p)) continue;
        for (int h = 0; h < 2; h++) begin
          bin = 2 * bin_pair + h;
          acc[p][h][2 * phase + par] += longint'(window.lane_code[p][par]) * window.regressor(p, bin);
        end
      end
  endfunction

  function int bin_energy(input int p, input int h);
    longint total;
    longint level;
    total = 0;
    for (int m = 0; m < PLACER_ACC_SLOTS; m++) begin
      level  = sat_signed(acc[p][h][m] >>> shift, ERRQ_W);
      total += level * level;
    end
    return int'((total > longint'(PLACER_ENERGY_MAX)) ? longint'(PLACER_ENERGY_MAX) : total);
  endfunction

  function bit covered(input int p, input int bin);
    int lo;
    int hi;
    lo = BLOCK_TAPS * bin;
    hi = lo + BLOCK_TAPS - 1;
    if (lo < model.num_echo_taps) return 1;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      if (window.is_active(p, w) && window.engine_meets(p, w, lo, hi)) return 1;
      if (!window.is_active(p, w) && window.move_busy[p] && window.engine_meets(p, w, lo, hi))
        return 1;
    end
    return 0;
  endfunction

  // sorted by energy, the lower bin first on a tie
  function void keep_bin(input int p, input int bin, input int energy);
    int at;
    if (kept_count[p] == PLACER_KEPT && energy <= kept_energy[p][PLACER_KEPT - 1]) return;
    at = kept_count[p];
    while (at > 0 && kept_energy[p][at - 1] < energy) at--;
    for (int i = PLACER_KEPT - 1; i > at; i--) begin
      kept_bin[p][i]    = kept_bin[p][i - 1];
      kept_energy[p][i] = kept_energy[p][i - 1];
    end
    kept_bin[p][at]    = bin;
    kept_energy[p][at] = energy;
    if (kept_count[p] < PLACER_KEPT) kept_count[p]++;
  endfunction

  function int window_position(input int bin);
    int position;
    position = BLOCK_TAPS * bin - PLACER_POS_BACK;
    if (position < model.num_echo_taps) position = model.num_echo_taps;
    if (position > WIN_LAG_MAX) position = WIN_LAG_MAX;
    return position;
  endfunction

  // ===========================================================================
  // Canceller LMS frame boundary: dwell, bin pair and pass ends
  // ===========================================================================
  bit tail_on;
  bit tail_last;
  int tail_pair;
  int tail_energy [NUM_PAIRS][2];
  int tail_mag    [NUM_PAIRS][WIN_ENGINES];

  function void end_of_cycle();
    int bin;
    int energy;
    int phase;
    int saved [NUM_PAIRS][WIN_ENGINES];
    phase = window.canc_phase();
    if (!in_pass) tail_on = 0;
    if (tail_on && (phase == 4 || phase == 5)) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        bin = 2 * tail_pair + phase - 4;
        if (!covered(p, bin)) keep_bin(p, bin, tail_energy[p][phase - 4]);
      end
    end
    if (tail_on && phase == 7) begin
      tail_on = 0;
      if (tail_last) begin
        saved = window.mag;
        window.mag = tail_mag;
        pass_end();
        window.mag = saved;
        for (int p = 0; p < NUM_PAIRS; p++) kept_count[p] = 0;
      end
    end
    if (!in_pass || phase != FRAME_CYCLES - 1) return;
    frames++;
    if (frames < (sweep_state(model.unit_state()) ? sweep_dwell : dwell)) return;
    frames = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int h = 0; h < 2; h++) begin
        bin    = 2 * bin_pair + h;
        energy = bin_energy(p, h);
        energy_seen[p][bin] = energy;
        tail_energy[p][h] = energy;
      end
      clear_acc(p);
    end
    tail_mag  = window.mag;
    tail_on   = 1;
    tail_pair = bin_pair;
    tail_last = bin_pair == PLACER_BIN_PAIRS - 1;
    bin_pair++;
    if (bin_pair == PLACER_BIN_PAIRS) bin_pair = 0;
  endfunction

  function bit candidate(input int p, input int w);
    return window.is_active(p, w) && !lock_bit(p, w) && window.mag[p][w] < keep &&
           hold[p][w] >= hold_passes;
  endfunction

  // free candidate of least magnitude, the lowest engine on a tie; -1 if none
  function int least_candidate(input int p, input bit taken [WIN_ENGINES]);
    int best;
    best = -1;
    for (int w = 0; w < WIN_ENGINES; w++)
      if (candidate(p, w) && !taken[w] && (best < 0 || window.mag[p][w] < window.mag[p][best]))
        best = w;
    return best;
  endfunction

  function bit lock_bit(input int p, input int w);
    return ((window.lock[p] >> w) & 1) != 0;
  endfunction

  function void pass_end();
    int state;
    int w;
    bit taken [WIN_ENGINES];
    state = model.unit_state();
    passes++;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      last_count[p] = kept_count[p];
      for (int i = 0; i < PLACER_KEPT; i++) begin
        last_bin[p][i]    = (i < kept_count[p]) ? kept_bin[p][i] : 0;
        last_energy[p][i] = (i < kept_count[p]) ? kept_energy[p][i] : 0;
      end
      for (int e = 0; e < WIN_ENGINES; e++) begin
        if (hold[p][e] < PLACER_HOLD_MAX) hold[p][e]++;
        taken[e] = 0;
      end

      // kept bins of one pass may give overlapping positions, which the
      // overlap rule of the window section allows
      if (sweep_state(state)) begin
        for (int i = 0; i < kept_count[p]; i++) begin
          if (kept_energy[p][i] <= thresh) break;
          w = least_candidate(p, taken);
          if (w < 0) break;
          taken[w] = 1;
          window.request_direct(p, w, window_position(kept_bin[p][i]));
          hold[p][w] = 0;
        end
      end else if (!window.move_busy[p] && !window.move_pending[p] && kept_count[p] > 0 &&
                   kept_energy[p][0] > thresh) begin
        w = least_candidate(p, taken);
        if (w >= 0) begin
          window.request_move(p, w, window_position(kept_bin[p][0]));
          hold[p][w]                = 0;
          hold[p][window.shadow[p]] = 0;
        end
      end
    end
  endfunction

  function void took_part(input int p, input int w);
    hold[p][w] = 0;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  function int unsigned ctrl_word();
    return (shadow_dwell << 24) | (sweep_dwell << 16) | (dwell << 8) | int'(enable);
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    case (addr)
      REG_ADDR_PLACER_CTRL:   return ctrl_word();
      REG_ADDR_PLACER_THRESH: return thresh;
      REG_ADDR_PLACER_KEEP:   return keep;
      REG_ADDR_PLACER_MISC:   return (hold_passes << 8) | shift;
      default:                return 0;
    endcase
  endfunction

  function void write_reg(input int unsigned addr, input int unsigned data, input bit [3:0] strb);
    int unsigned value;
    bit          was_enabled;
    case (addr)
      REG_ADDR_PLACER_CTRL: begin
        value        = win_merge(ctrl_word(), data, strb, 'hFFFF_FF01);
        was_enabled  = enable;
        enable       = value[0];
        dwell        = int'(value[15:8]);
        sweep_dwell  = int'(value[23:16]);
        shadow_dwell = int'(value[31:24]);
        if (was_enabled && !enable) window.drop_placer_requests();
      end
      REG_ADDR_PLACER_THRESH: thresh = int'(win_merge(thresh, data, strb, 'hFF_FFFF));
      REG_ADDR_PLACER_KEEP:   keep   = int'(win_merge(keep, data, strb, 'hFFFF));
      REG_ADDR_PLACER_MISC: begin
        value       = win_merge(read_reg(addr), data, strb, 'h0F0F);
        shift       = int'(value[3:0]);
        hold_passes = int'(value[11:8]);
      end
      default: ;
    endcase
  endfunction

  function int unsigned bin_word(input int p, input int i);
    return (last_energy[p][i] << 8) | last_bin[p][i];
  endfunction

endclass
