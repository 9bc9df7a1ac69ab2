// =============================================================================
// apd_model_window.svh : floating echo window engines of the model
// =============================================================================

typedef class apd_model;
typedef class apd_model_placer;

// =============================================================================
// Window registers and constants
// =============================================================================
localparam int unsigned REG_ADDR_PLACER_CTRL   = 'h200;
localparam int unsigned REG_ADDR_PLACER_THRESH = 'h204;
localparam int unsigned REG_ADDR_PLACER_KEEP   = 'h208;
localparam int unsigned REG_ADDR_PLACER_MISC   = 'h20C;
localparam int unsigned REG_ADDR_WIN_CMD       = 'h210;
localparam int unsigned REG_ADDR_WIN_PAIR      = 'h240;
localparam int unsigned WIN_PAIR_STRIDE        = 'h40;
localparam int unsigned WIN_OFFSET_CTRL        = 'h14;
localparam int unsigned WIN_OFFSET_STATUS      = 'h18;
localparam int unsigned WIN_OFFSET_BIN         = 'h20;

localparam int WINDOW_CLASS       = int'(CLASS_WINDOW);
localparam int WIN_TAP_STRIDE     = 32;
localparam int WIN_SUB_TAPS       = WIN_TAPS / LANES;
localparam int WIN_STORED_W       = WIN_COEF_W + COEF_XFRAC;
localparam int WIN_SETTLE_CYCLES  = WIN_SETTLE_FRAMES * FRAME_CYCLES;
localparam int WIN_FILL_CYCLES    = FRAME_CYCLES;
localparam int WIN_HIST           = 4096;
localparam int WIN_HIST_MASK      = WIN_HIST - 1;
localparam int WIN_CHAIN          = 128;
localparam int WIN_CHAIN_MASK     = WIN_CHAIN - 1;
localparam int WIN_FILL_CLEAR     = -1;

// shadow difference and the reduced FFE copy
localparam int SHADOW_DIFF_DROP   = 6;
localparam int SHADOW_FFE_DROP    = 8;
localparam int SHADOW_GAIN_DROP   = 6;
localparam int SHADOW_OUT_DROP    = 10;
localparam int SHADOW_LOOKAHEAD   = 4;
// interpolator copy: coefficients at 2^-7 in 9 bits
localparam int SHADOW_COEF_DROP   = TIM_COEF_FRAC - 7;
localparam int SHADOW_COEF_W      = 9;
// cycles from the replica sum of a symbol's engine outputs back to the symbol index
localparam int REPLICA_SUM_LAG    = 5;
localparam int SHADOW_COPY_LAG    = 4;

function automatic int win_lag_clamp(input int lag);
  return (lag > WIN_LAG_MAX) ? WIN_LAG_MAX : lag;
endfunction

// byte-strobe merge of a register write into its writable fields
function automatic int unsigned win_merge(input int unsigned old_value, input int unsigned data,
                                          input bit [3:0] strb, input int unsigned field_mask);
  int unsigned byte_mask;
  byte_mask = 0;
  for (int b = 0; b < 4; b++) if (strb[b]) byte_mask |= 32'hFF << (8 * b);
  return ((old_value & ~byte_mask) | (data & byte_mask)) & field_mask;
endfunction

class apd_model_window;

  apd_model        model;
  apd_model_placer placer;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  int          lock     [NUM_PAIRS];
  int unsigned cmd_word;

  // ===========================================================================
  // Engines
  // ===========================================================================
  int lag          [NUM_PAIRS][WIN_ENGINES];
  int shadow       [NUM_PAIRS];
  int settle       [NUM_PAIRS][WIN_ENGINES];
  int fill_source  [NUM_PAIRS][WIN_ENGINES];
  int coef         [NUM_PAIRS][WIN_ENGINES][WIN_TAPS];
  int coef_sum     [NUM_PAIRS][WIN_ENGINES][WIN_SUB_TAPS];
  int engine_acc   [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];
  int engine_out   [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];

  // exact engine sums and regressors of the model-only probes
  longint engine_exact_acc [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];
  longint engine_exact     [NUM_PAIRS][WIN_ENGINES][LANES][CYC_RING];
  real    chain_exact      [NUM_PAIRS][WIN_CHAIN];
  real    err_exact        [NUM_PAIRS][LANES];
  int mag_acc      [NUM_PAIRS][WIN_ENGINES];
  int mag          [NUM_PAIRS][WIN_ENGINES];

  // transmit history and decimated regressor chain of each pair
  int dac          [NUM_PAIRS][WIN_HIST];
  int chain        [NUM_PAIRS][WIN_CHAIN];

  // shadow difference, interpolator and reduced FFE copies, canceller errors
  int diff_q       [NUM_PAIRS][SYM_RING];
  int diff_i       [NUM_PAIRS][SYM_RING];
  int shadow_fb    [NUM_PAIRS][SYM_RING];
  int err_code     [NUM_PAIRS][LANES];
  int lane_code    [NUM_PAIRS][LANES];
  bit lane_ok      [NUM_PAIRS][LANES];
  real lane_exact  [NUM_PAIRS][LANES];

  // shadow error at the port, the back-filter input of the shadow lanes
  int  back_shadow       [NUM_PAIRS][SYM_RING];
  real back_shadow_exact [NUM_PAIRS][SYM_RING];

  // ===========================================================================
  // Moves, requests and status
  // ===========================================================================
  bit move_busy       [NUM_PAIRS];
  int victim          [NUM_PAIRS];
  int move_frames     [NUM_PAIRS];
  int move_count      [NUM_PAIRS];
  bit cmd_err         [NUM_PAIRS];
  bit move_cancel     [NUM_PAIRS];
  // A W1C write leaves a bit set that hardware sets in the same clock.
  bit cmd_err_set_now     [NUM_PAIRS];
  bit move_cancel_set_now [NUM_PAIRS];
  bit manual_pending  [NUM_PAIRS][WIN_ENGINES];
  int manual_lag      [NUM_PAIRS][WIN_ENGINES];
  bit direct_pending  [NUM_PAIRS][WIN_ENGINES];
  int direct_lag      [NUM_PAIRS][WIN_ENGINES];
  bit move_pending    [NUM_PAIRS];
  int pending_victim  [NUM_PAIRS];
  int pending_lag     [NUM_PAIRS];

  // boundaries at which a window access held every change back
  int blocked_boundaries;

  function new(apd_model owner);
    model  = owner;
    placer = new(owner, this);
    reset_registers();
    clear();
  endfunction

  // ===========================================================================
  // Hard reset of the configuration, datapath clear at either reset
  // ===========================================================================
  function void reset_registers();
    foreach (lock[p]) lock[p] = 0;
    cmd_word = 0;
    placer.reset_registers();
  endfunction

  function void clear();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      shadow[p]         = WIN_SHADOW_RESET;
      move_busy[p]      = 0;
      victim[p]         = 0;
      move_frames[p]    = 0;
      move_count[p]     = 0;
      cmd_err[p]        = 0;
      move_cancel[p]    = 0;
      cmd_err_set_now[p]     = 0;
      move_cancel_set_now[p] = 0;
      move_pending[p]   = 0;
      pending_victim[p] = 0;
      pending_lag[p]    = 0;
      for (int w = 0; w < WIN_ENGINES; w++) begin
        lag[p][w]            = int'(WIN_LAG_RESET[w]);
        settle[p][w]         = 0;
        fill_source[p][w]    = WIN_FILL_CLEAR;
        mag_acc[p][w]        = 0;
        mag[p][w]            = 0;
        manual_pending[p][w] = 0;
        manual_lag[p][w]     = 0;
        direct_pending[p][w] = 0;
        direct_lag[p][w]     = 0;
        foreach (coef[p][w][k]) coef[p][w][k] = 0;
        foreach (coef_sum[p][w][i]) coef_sum[p][w][i] = 0;
        for (int l = 0; l < LANES; l++)
          for (int t = 0; t < CYC_RING; t++) begin
            engine_acc[p][w][l][t]       = 0;
            engine_out[p][w][l][t]       = 0;
            engine_exact_acc[p][w][l][t] = 0;
            engine_exact[p][w][l][t]     = 0;
          end
      end
      foreach (dac[p][n]) dac[p][n] = 0;
      foreach (chain[p][f]) begin
        chain[p][f]       = regq(0, CANC_REG_SHIFT);
        chain_exact[p][f] = 0.0;
      end
      foreach (diff_q[p][n]) begin
        diff_q[p][n]            = 0;
        diff_i[p][n]            = 0;
        shadow_fb[p][n]         = 0;
        back_shadow[p][n]       = 0;
        back_shadow_exact[p][n] = 0.0;
      end
      for (int l = 0; l < LANES; l++) begin
        err_code[p][l]   = 0;
        err_exact[p][l]  = 0.0;
        lane_code[p][l]  = 0;
        lane_exact[p][l] = 0.0;
        lane_ok[p][l]    = 0;
      end
    end
    blocked_boundaries = 0;
    placer.clear();
  endfunction

  // ===========================================================================
  // Roles and schedule
  // ===========================================================================
  function bit is_active(input int p, input int w);
    return w != shadow[p];
  endfunction

  function bit settling(input int p, input int w);
    return settle[p][w] != 0;
  endfunction

  function int canc_phase();
    return (model.cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
  endfunction

  function int canc_frame();
    return (model.cycle - CANC_ERR_LAT) >>> PHASE_W;
  endfunction

  // tap slot j that lane (b, tp) of an engine at this lag reads in this cycle
  function int lane_slot(input int engine_lag, input int tp);
    int half;
    int odd;
    half = engine_lag >>> 1;
    odd  = engine_lag & 1;
    return (canc_phase() - half - (tp & odd)) & (FRAME_CYCLES - 1);
  endfunction

  function int lane_parity(input int engine_lag, input int tp);
    return (tp + (engine_lag & 1)) & 1;
  endfunction

  // class-4 access: the lane of tap k reads it in this cycle
  function bit lane_reads(input int p, input int tap);
    int w;
    int k;
    w = tap / WIN_TAP_STRIDE;
    k = tap % WIN_TAP_STRIDE;
    return lane_slot(lag[p][w], k & 1) == (k % BLOCK_TAPS) / LANES;
  endfunction

  static function bit tap_exists(input int path, input int tap);
    return path == 0 && tap >= 0 && tap / WIN_TAP_STRIDE < WIN_ENGINES &&
           tap % WIN_TAP_STRIDE < WIN_TAPS;
  endfunction

  // chain output block, moved by the lag origin and the back-filter delay
  function int regressor(input int p, input int block);
    return chain[p][(canc_frame() - block - 2 - model.regressor_offset()) & WIN_CHAIN_MASK];
  endfunction

  function real regressor_exact(input int p, input int block);
    return chain_exact[p][(canc_frame() - block - 2 - model.regressor_offset()) & WIN_CHAIN_MASK];
  endfunction

  // lags of the taps of an engine meet the lags lo to hi
  function bit engine_meets(input int p, input int w, input int lo, input int hi);
    return lag[p][w] <= hi && lag[p][w] + WIN_TAPS - 1 >= lo;
  endfunction

  // ===========================================================================
  // Engines: fast FIR on the shifted stream, replica sum, shadow difference
  // ===========================================================================
  // Called after the dense cancellers of the cycle. The multiples of DAC cycle
  // t = cycle - 3 are broadcast now; the replica sum of slot cycle - 5 adds the
  // engine outputs with the roles and settle flags held now.
  function void stage_engines(input int p);
    int t;
    int x0;
    int x1;
    int c0;
    int c1;
    int pa;
    int pb;
    int pc;
    int     slot;
    int     sum;
    int     diff;
    int     n;
    longint exact_sum;
    t = model.cycle - 3;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      x0 = dac[p][(2 * t - lag[p][w]) & WIN_HIST_MASK];
      x1 = dac[p][(2 * t + 1 - lag[p][w]) & WIN_HIST_MASK];
      for (int i = 0; i < WIN_SUB_TAPS; i++) begin
        c0   = coef[p][w][2 * i] >>> COEF_XFRAC;
        c1   = coef[p][w][2 * i + 1] >>> COEF_XFRAC;
        pa   = canc_product(c0, x0);
        pb   = canc_product(c1, x1);
        pc   = canc_product(coef_sum[p][w][i], x0 + x1);
        slot = (t + i) & CYC_MASK;
        engine_acc[p][w][0][slot]                  += pa;
        engine_acc[p][w][0][(slot + 1) & CYC_MASK] += pb;
        engine_acc[p][w][1][slot]                  += pc - pa - pb;
        if (model.exact_replica) begin
          engine_exact_acc[p][w][0][slot]                  += longint'(c0) * x0;
          engine_exact_acc[p][w][0][(slot + 1) & CYC_MASK] += longint'(c1) * x1;
          engine_exact_acc[p][w][1][slot] += longint'(coef_sum[p][w][i]) * (x0 + x1) -
                                             longint'(c0) * x0 - longint'(c1) * x1;
        end
      end
      slot = t & CYC_MASK;
      for (int l = 0; l < LANES; l++) begin
        engine_out[p][w][l][slot]       = engine_acc[p][w][l][slot];
        engine_acc[p][w][l][slot]       = 0;
        engine_exact[p][w][l][slot]     = engine_exact_acc[p][w][l][slot];
        engine_exact_acc[p][w][l][slot] = 0;
      end
    end

    // replica sum of echo, NEXT and the settled active engines
    slot = (model.cycle - REPLICA_SUM_LAG) & CYC_MASK;
    for (int l = 0; l < LANES; l++) begin
      sum = model.replica_acc[p][l][slot];
      for (int w = 0; w < WIN_ENGINES; w++)
        if (is_active(p, w) && !settling(p, w)) sum += engine_out[p][w][l][slot];
      model.replica[p][l][slot]     = replica_round(longint'(sum));
      model.replica_acc[p][l][slot] = 0;

      // probe: exact products, the whole sum rounded once
      if (model.exact_replica) begin
        exact_sum = model.replica_exact[p][l][slot];
        for (int w = 0; w < WIN_ENGINES; w++)
          if (is_active(p, w) && !settling(p, w)) exact_sum += engine_exact[p][w][l][slot];
        model.replica[p][l][slot]       = replica_round_exact(exact_sum);
        model.replica_exact[p][l][slot] = 0;
      end

      diff = 0;
      if (move_busy[p] && !settling(p, shadow[p]))
        diff = engine_out[p][shadow[p]][l][slot] - engine_out[p][victim[p]][l][slot];
      n = 2 * (model.cycle - REPLICA_SUM_LAG) + L_AFE_SYMBOLS + l;
      diff_q[p][n & SYM_MASK] = int'(sat_signed(longint'(diff) >>> SHADOW_DIFF_DROP, ERRQ_W));
    end
  endfunction

  // Di of symbol m with the origin and coefficients that form the replica of m
  function int shadow_interp(input int p, input int m);
    int     e;
    int     origin;
    int     coef_q;
    longint total;
    e      = (m >>> 1) + 1;
    origin = model.tim.select_origin(e);
    total  = 64'sd1 <<< (SHADOW_COEF_DROP - 1);
    for (int i = 0; i < TIM_TAPS; i++) begin
      coef_q = (model.tim.coef_at(e, i) + (1 << (SHADOW_COEF_DROP - 1))) >>> SHADOW_COEF_DROP;
      coef_q = int'(sat_signed(longint'(coef_q), SHADOW_COEF_W));
      total += longint'(coef_q) * diff_q[p][(m + origin + TIM_TAP_FIRST + i) & SYM_MASK];
    end
    return int'(sat_signed(total >>> SHADOW_COEF_DROP, ERRQ_W));
  endfunction

  // interpolator copy ahead of the reduced FFE copy, with the FFE taps and gain held now
  function void stage_shadow_copy(input int p);
    int     n;
    int     gain_q;
    longint total;
    for (int l = 0; l < LANES; l++) begin
      n = 2 * (model.cycle - SHADOW_COPY_LAG) + SHADOW_LOOKAHEAD + l;
      diff_i[p][n & SYM_MASK] = shadow_interp(p, n);
    end

    gain_q = model.gain[p] >>> SHADOW_GAIN_DROP;
    for (int l = 0; l < LANES; l++) begin
      n     = 2 * (model.cycle - SHADOW_COPY_LAG) + l;
      total = 0;
      for (int k = 0; k < SHADOW_FFE_TAPS; k++)
        total += longint'(model.ffe_coef[p][k] >>> (COEF_XFRAC + SHADOW_FFE_DROP)) *
                 diff_i[p][(n + SHADOW_LOOKAHEAD - k) & SYM_MASK];
      shadow_fb[p][n & SYM_MASK] = int'(sat_signed(
          (total * gain_q + (64'sd1 <<< (SHADOW_OUT_DROP - 1))) >>> SHADOW_OUT_DROP, ERRQ_W));
    end
  endfunction

  // ===========================================================================
  // Window LMS lanes
  // ===========================================================================
  // error of the active lanes and the placer, and the final error at the port
  function void take_error(input int p, input int par, input int code, input real exact,
                           input bit valid);
    lane_code[p][par]  = code;
    lane_exact[p][par] = exact;
    lane_ok[p][par]    = valid;
  endfunction

  function void take_port(input int p, input int par, input int code, input real exact);
    err_code[p][par]  = code;
    err_exact[p][par] = exact;
  endfunction

  function bit lane_valid(input int p, input int par);
    return lane_ok[p][par] && !model.freeze && !model.clip_open(p);
  endfunction

  // shadow error e_s of the port error held now, both of symbol n'
  function int shadow_symbol(input int par);
    return 2 * (model.cycle - CANC_ERR_LAT) + par - model.tim.error_delay(model.cycle);
  endfunction

  function int shadow_error(input int p, input int par);
    int n;
    n = shadow_symbol(par);
    return int'(sat_signed(longint'(err_code[p][par] - shadow_fb[p][n & SYM_MASK]), ERRQ_W));
  endfunction

  function real shadow_error_exact(input int p, input int par);
    int n;
    n = shadow_symbol(par);
    return err_exact[p][par] - real'(shadow_fb[p][n & SYM_MASK]);
  endfunction

  // the back-filter input of the shadow lanes, after the shadow copy
  function void take_shadow_port(input int p);
    int j;
    for (int par = 0; par < LANES; par++) begin
      j = (2 * model.cycle + par) & SYM_MASK;
      back_shadow[p][j]       = shadow_error(p, par);
      back_shadow_exact[p][j] = shadow_error_exact(p, par);
    end
  endfunction

  // the shadow adapts only from the equalizer state on, on the filtered error
  function int shadow_lane_error(input int p, input int par);
    return model.back_filter(p, 2 * (model.cycle - BACK_DELAY) + par, 1);
  endfunction

  function real shadow_lane_exact(input int p, input int par);
    return model.back_filter_exact(p, 2 * (model.cycle - BACK_DELAY) + par, 1);
  endfunction

  function void stage_lms();
    int state;
    int j;
    int k;
    int tp;
    int par;
    int tap;
    int stored;
    int value;
    int  error;
    real exact;
    int  block;
    int  shift;
    int  lane;
    bit  adapt;
    bit  saturated;
    state = model.unit_state();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      stage_shadow_copy(p);
      take_shadow_port(p);
    end

    for (int p = 0; p < NUM_PAIRS; p++)
      for (int w = 0; w < WIN_ENGINES; w++) begin
        if (is_active(p, w)) begin
          adapt = state >= ECHO_STATE && state <= DATA_STATE && !settling(p, w);
          shift = (state <= XTALK_STATE) ? model.mu_train[WINDOW_CLASS] :
                                           model.mu_track[WINDOW_CLASS];
        end else begin
          adapt = state >= EQUALIZER_STATE && state <= DATA_STATE && move_busy[p] &&
                  !settling(p, w);
          shift = model.mu_train[WINDOW_CLASS];
        end
        shift = model.gated_shift(WINDOW_CLASS, p, shift);

        for (int b = 0; b < WIN_BLOCKS; b++)
          for (tp = 0; tp < LANES; tp++) begin
            j = lane_slot(lag[p][w], tp);
            k = BLOCK_TAPS * b + 2 * j + tp;
            if (k >= WIN_TAPS) continue;
            par    = lane_parity(lag[p][w], tp);
            tap    = WIN_TAP_STRIDE * w + k;
            lane   = LANE_BASE_WIN + 4 * w + 2 * b + tp;
            stored = coef[p][w][k];
            mag_acc[p][w] += ((stored >>> COEF_XFRAC) < 0) ? -(stored >>> COEF_XFRAC) :
                                                             (stored >>> COEF_XFRAC);
            if (model.access_slot(WINDOW_CLASS, p, 0, tap)) continue;

            // copy or clear in the first cycles of a settle
            if (settle[p][w] > WIN_SETTLE_CYCLES - WIN_FILL_CYCLES) begin
              value = (fill_source[p][w] == WIN_FILL_CLEAR) ? 0 : coef[p][fill_source[p][w]][k];
              model.push_write(WINDOW_CLASS, p, 0, tap, value);
              continue;
            end

            if (!adapt || !lane_valid(p, par) || model.lanes_held()) continue;
            error = is_active(p, w) ? lane_code[p][par] : shadow_lane_error(p, par);
            exact = is_active(p, w) ? lane_exact[p][par] : shadow_lane_exact(p, par);
            block = (lag[p][w] + k) / BLOCK_TAPS;
            value = model.lms_update(WINDOW_CLASS, p, 0, tap, stored, error, exact,
                                     regressor(p, block), regressor_exact(p, block), shift, lane,
                                     saturated);
            if (saturated) begin
              model.sat_sticky[WINDOW_CLASS]  = 1;
              model.sat_set_now[WINDOW_CLASS] = 1;
            end
            model.push_write(WINDOW_CLASS, p, 0, tap, value);
          end
      end

    // magnitudes over the canceller LMS frame that ends now
    if (canc_phase() == FRAME_CYCLES - 1)
      for (int p = 0; p < NUM_PAIRS; p++)
        for (int w = 0; w < WIN_ENGINES; w++) begin
          mag[p][w]     = mag_acc[p][w];
          mag_acc[p][w] = 0;
        end

    placer.stage();
  endfunction

  // ===========================================================================
  // Coefficients
  // ===========================================================================
  function int get_coef(input int p, input int tap);
    return coef[p][tap / WIN_TAP_STRIDE][tap % WIN_TAP_STRIDE];
  endfunction

  function void set_coef(input int p, input int tap, input int value);
    coef[p][tap / WIN_TAP_STRIDE][tap % WIN_TAP_STRIDE] = value;
  endfunction

  // ===========================================================================
  // End of an enabled cycle, ahead of the coefficient writes
  // ===========================================================================
  function void end_of_cycle();
    int  n;
    bit  pending;
    bit  shadow_adapted [NUM_PAIRS];

    // H0+H1 registers from the taps held now
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int w = 0; w < WIN_ENGINES; w++)
        for (int i = 0; i < WIN_SUB_TAPS; i++)
          coef_sum[p][w][i] = (coef[p][w][2 * i] >>> COEF_XFRAC) +
                              (coef[p][w][2 * i + 1] >>> COEF_XFRAC);

    // port words of this cycle into the history and the regressor chain
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int l = 0; l < LANES; l++) begin
        n = 2 * model.cycle + l;
        dac[p][n & WIN_HIST_MASK] = model.dac_hist[p][n & SYM_MASK];
        if ((n & (FRAME_SYMBOLS - 1)) == FRAME_SYMBOLS / 2) begin
          chain[p][(n >>> 4) & WIN_CHAIN_MASK]       = regq(dac[p][n & WIN_HIST_MASK], CANC_REG_SHIFT);
          chain_exact[p][(n >>> 4) & WIN_CHAIN_MASK] = apd_model::regr_value(dac[p][n & WIN_HIST_MASK],
                                                                              CANC_REG_SHIFT);
        end
      end

    // settle counts
    for (int p = 0; p < NUM_PAIRS; p++) begin
      shadow_adapted[p] = move_busy[p] && !settling(p, shadow[p]);
      for (int w = 0; w < WIN_ENGINES; w++) if (settle[p][w] != 0) settle[p][w]--;
    end

    placer.end_of_cycle();

    if (model.frame_phase() != FRAME_CYCLES - 1) return;

    // frame boundary: one kind of change per pair, none while an access is pending
    pending = (model.access_busy && model.access_class == WINDOW_CLASS) ||
              model.store.holds_windows();
    if (pending) blocked_boundaries++;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (shadow_adapted[p]) move_frames[p]++;
      if (!pending) boundary_change(p);
    end
  endfunction

  function void place(input int p, input int w, input int new_lag, input int source);
    lag[p][w]         = new_lag;
    settle[p][w]      = WIN_SETTLE_CYCLES;
    fill_source[p][w] = source;
  endfunction

  function bit swap_due(input int p);
    return move_busy[p] && !settling(p, shadow[p]) &&
           move_frames[p] >= placer.shadow_dwell;
  endfunction

  function void boundary_change(input int p);
    bit any;
    int op;
    int dst;
    int src;
    int old_shadow;

    // manual placements, all pending ones of the pair together
    any = 0;
    for (int w = 0; w < WIN_ENGINES; w++)
      if (manual_pending[p][w]) begin
        place(p, w, manual_lag[p][w], WIN_FILL_CLEAR);
        manual_pending[p][w] = 0;
        any                  = 1;
      end
    if (any) return;

    // copy or clear; a refused command is dropped and is no change
    if (cmd_word[31] && int'(cmd_word[9:8]) == p) begin
      op          = int'(cmd_word[13:12]);
      dst         = int'(cmd_word[2:0]);
      src         = int'(cmd_word[6:4]);
      cmd_word[31] = 1'b0;
      if (op == int'(WIN_OP_COPY) && dst < WIN_ENGINES && src < WIN_ENGINES && dst == shadow[p]) begin
        place(p, dst, lag[p][src], src);
        end_move(p, dst);
        return;
      end
      if (op == int'(WIN_OP_CLEAR) && dst < WIN_ENGINES) begin
        place(p, dst, lag[p][dst], WIN_FILL_CLEAR);
        end_move(p, dst);
        return;
      end
      cmd_err[p]         = 1;
      cmd_err_set_now[p] = 1;
    end

    // swap of shadow and victim
    if (swap_due(p)) begin
      old_shadow   = shadow[p];
      shadow[p]    = victim[p];
      move_busy[p] = 0;
      move_count[p] = (move_count[p] + 1) & 'hFFFF;
      placer.took_part(p, old_shadow);
      placer.took_part(p, victim[p]);
      return;
    end

    // placer: direct placements of one pass together, or the start of a move
    any = 0;
    for (int w = 0; w < WIN_ENGINES; w++)
      if (direct_pending[p][w]) begin
        place(p, w, direct_lag[p][w], WIN_FILL_CLEAR);
        end_move(p, w);
        direct_pending[p][w] = 0;
        any                  = 1;
      end
    if (any) return;
    if (move_pending[p]) begin
      place(p, shadow[p], pending_lag[p], WIN_FILL_CLEAR);
      move_pending[p] = 0;
      move_busy[p]    = 1;
      victim[p]       = pending_victim[p];
      move_frames[p]  = 0;
    end
  endfunction

  // A copy, clear or direct placement of the shadow or the victim ends a move
  // in flight without a swap. MOVE_CANCEL is left alone, because only a manual
  // placement and the placer enable cancel a move.
  function void end_move(input int p, input int w);
    if (move_busy[p] && (w == shadow[p] || w == victim[p])) move_busy[p] = 0;
  endfunction

  // a move in flight or about to start ends without a swap
  function void cancel_move(input int p);
    if (move_busy[p] || move_pending[p]) begin
      move_cancel[p]         = 1;
      move_cancel_set_now[p] = 1;
    end
    move_busy[p]    = 0;
    move_pending[p] = 0;
  endfunction

  // ===========================================================================
  // Placer requests
  // ===========================================================================
  function void request_direct(input int p, input int w, input int new_lag);
    direct_pending[p][w] = 1;
    direct_lag[p][w]     = new_lag;
  endfunction

  function void request_move(input int p, input int engine_victim, input int new_lag);
    move_pending[p]   = 1;
    pending_victim[p] = engine_victim;
    pending_lag[p]    = new_lag;
  endfunction

  function void drop_placer_requests();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) direct_pending[p][w] = 0;
      cancel_move(p);
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  // pair-block register of an address: 0 lag, 1 control, 2 status, 3 bin; -1 none
  static function int pair_register(input int unsigned addr, output int p, output int index);
    int unsigned offset;
    p     = 0;
    index = 0;
    if (addr < REG_ADDR_WIN_PAIR || addr >= REG_ADDR_WIN_PAIR + NUM_PAIRS * WIN_PAIR_STRIDE ||
        addr % 4 != 0)
      return -1;
    p      = int'((addr - REG_ADDR_WIN_PAIR) / WIN_PAIR_STRIDE);
    offset = (addr - REG_ADDR_WIN_PAIR) % WIN_PAIR_STRIDE;
    index  = int'(offset / 4);
    if (offset < 4 * WIN_ENGINES) return 0;
    if (offset == WIN_OFFSET_CTRL) return 1;
    if (offset == WIN_OFFSET_STATUS) return 2;
    if (offset >= WIN_OFFSET_BIN && offset < WIN_OFFSET_BIN + 4 * PLACER_KEPT) begin
      index = int'((offset - WIN_OFFSET_BIN) / 4);
      return 3;
    end
    return -1;
  endfunction

  static function bit reg_writable(input int unsigned addr);
    int p;
    int index;
    int kind;
    if (addr >= REG_ADDR_PLACER_CTRL && addr <= REG_ADDR_WIN_CMD && addr % 4 == 0) return 1;
    kind = pair_register(addr, p, index);
    return kind >= 0 && kind <= 2;
  endfunction

  static function bit reg_readable(input int unsigned addr);
    int p;
    int index;
    return reg_writable(addr) || pair_register(addr, p, index) == 3;
  endfunction

  function int unsigned ctrl_word(input int p);
    int unsigned value;
    value = lock[p] & 'h1F;
    value |= shadow[p] << 8;
    for (int w = 0; w < WIN_ENGINES; w++) if (settling(p, w)) value |= 1 << (16 + w);
    value |= int'(move_busy[p]) << 24;
    value |= victim[p] << 28;
    return value;
  endfunction

  function int unsigned status_word(input int p);
    return (move_count[p] << 16) | (int'(move_cancel[p]) << 1) | int'(cmd_err[p]);
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    int p;
    int index;
    case (addr)
      REG_ADDR_PLACER_CTRL, REG_ADDR_PLACER_THRESH, REG_ADDR_PLACER_KEEP, REG_ADDR_PLACER_MISC:
        return placer.read_reg(addr);
      REG_ADDR_WIN_CMD: return cmd_word;
      default: ;
    endcase
    case (pair_register(addr, p, index))
      0:       return lag[p][index];
      1:       return ctrl_word(p);
      2:       return status_word(p);
      3:       return placer.bin_word(p, index);
      default: return 0;
    endcase
  endfunction

  function void write_reg(input int unsigned addr, input int unsigned data, input bit [3:0] strb);
    int          p;
    int          index;
    int unsigned value;
    case (addr)
      REG_ADDR_PLACER_CTRL, REG_ADDR_PLACER_THRESH, REG_ADDR_PLACER_KEEP, REG_ADDR_PLACER_MISC: begin
        placer.write_reg(addr, data, strb);
        return;
      end
      REG_ADDR_WIN_CMD: begin
        cmd_word = win_merge(cmd_word, data, strb, 'h8000_3377);
        return;
      end
      default: ;
    endcase
    case (pair_register(addr, p, index))
      // a manual placement cancels a move of the pair at once
      0: begin
        if (strb[1:0] == 2'b00) return;
        value = win_merge(lag[p][index], data, strb, 'h3FF);
        manual_pending[p][index] = 1;
        manual_lag[p][index]     = win_lag_clamp(int'(value));
        cancel_move(p);
      end
      1: lock[p] = int'(win_merge(lock[p], data, strb, 'h1F));
      2: begin
        value = win_merge(0, data, strb, 'h3);
        if (value[0] && !cmd_err_set_now[p]) cmd_err[p] = 0;
        if (value[1] && !move_cancel_set_now[p]) move_cancel[p] = 0;
      end
      default: ;
    endcase
  endfunction

  // end of every clock, after the writes of that clock
  function void end_of_clock();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cmd_err_set_now[p]     = 0;
      move_cancel_set_now[p] = 0;
    end
  endfunction

endclass
