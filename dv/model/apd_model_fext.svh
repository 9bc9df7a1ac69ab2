// =============================================================================
// apd_model_fext.svh : FEXT canceller of the bit-exact model
// =============================================================================

typedef class apd_model;

// =============================================================================
// FEXT register and constants
// =============================================================================
localparam int unsigned REG_ADDR_FEXT_CTRL = 'h214;
localparam int          FEXT_DWELL_RESET   = 256;
localparam int          FEXT_DWELL_MASK    = 'hFFFF;

localparam int FEXT_CLASS       = int'(CLASS_FEXT);
localparam int FEXT_STORED_W    = FEXT_COEF_W + COEF_XFRAC;
// look-ahead, product and subtraction stages behind the deskew stage
localparam int FEXT_PRODUCT_LAG = 9;
localparam int FEXT_REGR_MAX    = 7;

// regressor code of a line entry: sgn(L) min((|L| + 1) >> 1, 7)
function automatic int fext_regq(input int level);
  int magnitude;
  magnitude = (((level < 0) ? -level : level) + 1) >>> 1;
  if (magnitude > FEXT_REGR_MAX) magnitude = FEXT_REGR_MAX;
  return (level < 0) ? -magnitude : magnitude;
endfunction

class apd_model_fext;

  apd_model model;

  // stored coefficients, path j is the j-th disturber of the victim
  int coef  [NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];

  // decision line of each pair by ADC symbol index, FEXT term F by aligned index
  int line  [NUM_PAIRS][SYM_RING];
  int fext  [NUM_PAIRS][SYM_RING];

  function new(apd_model owner);
    model = owner;
    clear();
  endfunction

  function void clear();
    foreach (coef[p, j, k]) coef[p][j][k] = 0;
    foreach (line[p, n]) begin
      line[p][n] = 0;
      fext[p][n] = 0;
    end
  endfunction

  // ===========================================================================
  // Coefficients
  // ===========================================================================
  static function bit tap_exists(input int path, input int tap);
    return path >= 0 && path < OTHER_PAIRS && tap >= 0 && tap < FEXT_TAPS;
  endfunction

  function int get_coef(input int p, input int path, input int tap);
    return coef[p][path][tap];
  endfunction

  function void set_coef(input int p, input int path, input int tap, input int value);
    coef[p][path][tap] = value;
  endfunction

  static function int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Decision line: entries of the tentative register loaded in this cycle
  // ===========================================================================
  // Called after the pair's tentative stage. The zero rule uses the slicer
  // mode and the clip window held in the cycle the register is loaded.
  function void stage_line(input int p);
    int n;
    for (int l = 0; l < LANES; l++) begin
      n = (2 * (model.cycle - 7) + l) & SYM_MASK;
      if (model.tent_data[p][n] && !model.clip_open(p))
        line[p][n] = 2 * (model.tent_u[p][n] >>> FOLD_SHIFT) + 1;
      else line[p][n] = 0;
    end
  endfunction

  // entry of age A in the line of pair q as held in this cycle
  function int entry(input int q, input int age);
    return line[q][(2 * (model.cycle - 8) + 1 - age) & SYM_MASK];
  endfunction

  // ===========================================================================
  // Products of the look-ahead register, registered as F
  // ===========================================================================
  function void stage_products(input int p);
    int     m;
    int     q;
    int     skew;
    longint total;
    for (int l = 0; l < LANES; l++) begin
      m     = 2 * (model.cycle - FEXT_PRODUCT_LAG) + l;
      total = 0;
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        q    = apd_model::other_pair(p, j);
        skew = min_int(model.deskew_active[p], model.deskew_active[q]);
        for (int k = 0; k < FEXT_TAPS; k++)
          total += (longint'(coef[p][j][k]) >>> COEF_XFRAC) * entry(q, 1 - l + k + skew);
      end
      fext[p][m & SYM_MASK] = int'((total + (64'sd1 <<< (FEXT_DROP - 1))) >>> FEXT_DROP);
    end
  endfunction

  // u' of the final slicer for aligned symbol m
  function int corrected(input int p, input int m);
    return int'(sat_signed(longint'(model.desk_u[p][m & SYM_MASK]) -
                           longint'(fext[p][m & SYM_MASK]), EQ_W));
  endfunction

  // ===========================================================================
  // FEXT lanes
  // ===========================================================================
  function void stage_lms();
    int  phase;
    int  m;
    int  q;
    int  tap;
    int  skew;
    int  err_code;
    real err_exact;
    int  regr_code;
    bit  enable;
    phase = (model.cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    for (int p = 0; p < NUM_PAIRS; p++)
      for (int par = 0; par < LANES; par++) begin
        m         = (2 * (model.cycle - ALIGN_ERR_LAT) + par) & SYM_MASK;
        err_code  = errq(model.final_err[p][m], SLICER_ERR_SHIFT);
        err_exact = apd_model::err_value(model.final_err[p][m], SLICER_ERR_SHIFT);
        enable    = model.final_valid[p][m] && !model.freeze && !model.clip_open(p) &&
                    model.class_enabled(FEXT_CLASS);
        tap       = 2 * phase + par;
        for (int j = 0; j < OTHER_PAIRS; j++) begin
          // outside the data state the lane clears its tap, except in state 6
          if (model.train_state == RETRAIN_STATE) continue;
          if (model.train_state != DATA_STATE) begin
            if (!model.access_slot(FEXT_CLASS, p, j, tap))
              model.push_write(FEXT_CLASS, p, j, tap, 0);
            continue;
          end
          q         = apd_model::other_pair(p, j);
          skew      = min_int(model.deskew_active[p], model.deskew_active[q]);
          regr_code = fext_regq(entry(q, 7 - par + tap + skew));
          model.lane_update(FEXT_CLASS, p, j, tap, err_code, err_exact, regr_code,
                            real'(entry(q, 7 - par + tap + skew)) / 2.0,
                            LANE_BASE_FEXT + 2 * j + par, enable);
        end
      end
  endfunction

endclass
