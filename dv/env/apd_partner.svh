// =============================================================================
// apd_partner.svh : far-end transmitter and local transmitter
// =============================================================================

typedef enum int {TX_OFF, TX_PAM2, TX_DATA} tx_mode_e;

// =============================================================================
// Link partner: PAM2 training, then THP-precoded PAM16
// =============================================================================
class apd_partner;
  localparam int LOG_SIZE = 65536;
  localparam int LOG_MASK = LOG_SIZE - 1;
  localparam int BATCH    = 512;

  // PAM16 symbol indices, one randomize() per batch of symbol times
  rand bit [3:0] symbol_index [BATCH][NUM_PAIRS];
  protected int  batch_taken;

  apd_prbs  prbs;                          // the partner's role, set by the environment
  int       prbs_start;                    // sequence index at partner time 0
  int       prbs_jump;                     // added to the index from the time it is set
  tx_mode_e mode;
  int       thp_taps   [NUM_PAIRS][DFE_TAPS];
  longint   data_start;                     // first THP symbol time
  protected real    sent     [NUM_PAIRS][DFE_TAPS];
  protected int     data_log [NUM_PAIRS][LOG_SIZE];
  protected longint data_log_time [LOG_SIZE];

  function new(longint seed, apd_prbs prbs);
    this.prbs = prbs;
    prbs_start = 0;
    prbs_jump  = 0;
    srandom(apd_rng::seed_of(seed, 3));
    batch_taken = BATCH;
    mode       = TX_OFF;
    data_start = -1;
    foreach (thp_taps[p, k]) thp_taps[p][k] = 0;
    foreach (sent[p, k]) sent[p][k] = 0.0;
    foreach (data_log_time[i]) data_log_time[i] = -1;
  endfunction

  // DFE taps as read from the DFE_TAP registers, LSB 2^-11 of the cursor
  function void set_thp(int pair, int taps [DFE_TAPS]);
    for (int k = 0; k < DFE_TAPS; k++) thp_taps[pair][k] = taps[k];
  endfunction

  static function real modulo(real value);
    return value - THP_MODULO * $floor((value + THP_MODULO / 2.0) / THP_MODULO);
  endfunction

  // symbols of one cycle; time is the symbol time of lane 0
  function void next(longint time_now, output real tx [NUM_PAIRS][LANES]);
    for (int l = 0; l < LANES; l++) begin
      real symbol [NUM_PAIRS];
      next_symbol(time_now + l, symbol);
      for (int p = 0; p < NUM_PAIRS; p++) tx[p][l] = symbol[p];
    end
  endfunction

  // one symbol per pair at partner symbol time t
  function void next_symbol(longint t, output real tx [NUM_PAIRS]);
    if (mode == TX_DATA && batch_taken == BATCH) begin
      if (!randomize()) $fatal(1, "FAIL partner: randomize() refused");
      batch_taken = 0;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real value;
      case (mode)
        TX_PAM2: value = PAM2_UNITS * prbs.level(t + prbs_start + prbs_jump + PRBS_LANE_STEP * p);
        TX_DATA: begin
          int  symbol;
          real feedback;
          symbol   = 2 * int'(symbol_index[batch_taken][p]) - PAM16_MAX;
          feedback = 0.0;
          for (int k = 0; k < DFE_TAPS; k++)
            feedback += real'(thp_taps[p][k]) / DFE_TAP_SCALE * sent[p][k];
          value = modulo(real'(symbol) - feedback);
          data_log[p][t & LOG_MASK] = symbol;
          data_log_time[t & LOG_MASK] = t;
        end
        default: value = 0.0;
      endcase
      for (int k = DFE_TAPS - 1; k > 0; k--) sent[p][k] = sent[p][k-1];
      sent[p][0] = value;
      tx[p]      = value;
    end
    if (mode == TX_DATA) batch_taken++;
  endfunction

  // data symbol sent at time t on pair p, or a value outside PAM16 when unknown
  function int data_symbol(int pair, longint t);
    if (t < 0 || data_log_time[t & LOG_MASK] != t) return 99;
    return data_log[pair][t & LOG_MASK];
  endfunction
endclass

// =============================================================================
// Local transmitter: the DAC words the block sees
// =============================================================================
class apd_near_tx;
  apd_rng   rng;
  apd_prbs  prbs;                          // the local role, set by the environment
  tx_mode_e mode;
  int       lane_step;

  // +LANE_DELAY gives the lanes a shorter step than the rule allows, so that
  // a test can show the echo and NEXT regressors it makes identical
  function new(apd_rng rng, apd_prbs prbs);
    this.rng  = rng;
    this.prbs = prbs;
    mode = TX_OFF;
    if (!$value$plusargs("LANE_DELAY=%d", lane_step)) lane_step = PRBS_LANE_STEP;
  endfunction

  function void next(longint time_now, output int dac [NUM_PAIRS][LANES]);
    for (int l = 0; l < LANES; l++)
      for (int p = 0; p < NUM_PAIRS; p++)
        case (mode)
          TX_PAM2: dac[p][l] = PAM2_UNITS * DAC_CODES_PER_UNIT
                               * prbs.level(time_now + l + PRBS_NEAR_OFFSET + lane_step * p);
          TX_DATA: dac[p][l] = rng.range(-DAC_DATA_PEAK, DAC_DATA_PEAK - 1);
          default: dac[p][l] = 0;
        endcase
  endfunction
endclass
