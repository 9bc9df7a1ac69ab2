// =============================================================================
// apd_model_util.svh : model constants, arithmetic helpers and error meter
// =============================================================================

// =============================================================================
// Register map
// =============================================================================
localparam int unsigned REG_ADDR_ID           = 'h000;
localparam int unsigned REG_ADDR_CTRL         = 'h004;
localparam int unsigned REG_ADDR_STATE        = 'h008;
localparam int unsigned REG_ADDR_CMD          = 'h00C;
localparam int unsigned REG_ADDR_SCHED_CTRL   = 'h010;
localparam int unsigned REG_ADDR_SCHED_SYMBOL = 'h014;
localparam int unsigned REG_ADDR_SYMBOL_COUNT = 'h018;
localparam int unsigned REG_ADDR_DWELL        = 'h020;
localparam int unsigned REG_ADDR_STEP         = 'h040;
localparam int unsigned REG_ADDR_GAIN_INIT    = 'h060;
localparam int unsigned REG_ADDR_AGC_CTRL     = 'h064;
localparam int unsigned REG_ADDR_OFFSET_CTRL  = 'h068;
localparam int unsigned REG_ADDR_CLIP_WINDOW  = 'h06C;
localparam int unsigned REG_ADDR_SOFT_SCALE   = 'h070;
localparam int unsigned REG_ADDR_PI_CODE      = 'h074;
localparam int unsigned REG_ADDR_DESKEW       = 'h078;
localparam int unsigned REG_ADDR_LANE_MAP     = 'h07C;
localparam int unsigned REG_ADDR_STATUS       = 'h080;
localparam int unsigned REG_ADDR_CLIP_COUNT   = 'h084;
localparam int unsigned REG_ADDR_GAIN         = 'h0A0;
localparam int unsigned REG_ADDR_OFFSET       = 'h0B0;
localparam int unsigned REG_ADDR_COEF_ADDR    = 'h0C0;
localparam int unsigned REG_ADDR_COEF_DATA    = 'h0C4;
localparam int unsigned REG_ADDR_REF_CTRL     = 'h0D0;
localparam int unsigned REG_ADDR_READY_CTRL   = 'h0D4;
localparam int unsigned REG_ADDR_READY_MSE    = 'h0D8;
localparam int unsigned REG_ADDR_READY_LIMIT  = 'h0DC;
localparam int unsigned REG_ADDR_GATE_CTRL    = 'h0E0;
localparam int unsigned REG_ADDR_GATE_MSE     = 'h0E4;
localparam int unsigned REG_ADDR_DFE_TAP      = 'h100;

localparam int unsigned REG_ID_VALUE          = 32'h4150_0100;

// training reference, readiness and canceller gate
localparam int unsigned REF_CTRL_RESET        = 32'h4008_0800;
localparam int unsigned REF_CTRL_MASK         = 32'hFFFF_0F01;
localparam int unsigned READY_CTRL_RESET      = 32'h0040_0000;
localparam int unsigned READY_CTRL_MASK       = 32'hFFFF_0001;
localparam int unsigned READY_MSE_RESET       = 16384;
localparam int unsigned MSE_LEVEL_MASK        = 32'h000F_FFFF;
localparam int unsigned READY_LIMIT_RESET     = 32'h0000_0000;
localparam int unsigned READY_LIMIT_MASK      = 32'h0000_FFFF;
localparam int unsigned GATE_CTRL_MASK        = 32'h0000_000F;
localparam int unsigned GATE_CTRL_RESET       = 32'h0000_0000;
localparam int unsigned GATE_MSE_RESET        = 32'h000F_FFFF;
localparam int unsigned STATUS_W1C_MASK       = 32'h00F3_3F0F;
localparam int          STATE_READY_BIT       = 12;
localparam int          STATE_REF_LOCK_LSB    = 16;
localparam int          STATUS_TIMEOUT_BIT    = 17;
localparam int          STATUS_REF_LOSS_LSB   = 20;
localparam int          REF_WINDOW_MIN        = 4;
localparam int          REF_COUNT_MAX         = 255;
localparam int          REF_RUN_MAX           = 15;
localparam int          READY_COUNT_MAX       = 65535;
localparam int          STEP_SHIFT_MAX        = 31;

// =============================================================================
// Model constants
// =============================================================================
localparam int NUM_STATES       = 6;
localparam int SYM_RING         = 256;
localparam int SYM_MASK         = SYM_RING - 1;
localparam int CYC_RING         = 128;
localparam int CYC_MASK         = CYC_RING - 1;
localparam int FRAME_RING       = 32;
localparam int FRAME_MASK       = FRAME_RING - 1;
localparam int DESKEW_LIMIT     = 16;
localparam int DESKEW_SEEN      = 16;
localparam int EQ_ERR_LAT       = 8;
localparam int ECHO_ERR_SHIFT   = 4;
localparam int SLICER_ERR_SHIFT = 2;
localparam int CANC_REG_SHIFT   = 7;
localparam int FFE_REG_SHIFT    = 10;
localparam int FFE_MAIN_TAP     = FFE_PRE;
localparam int FFE_MAIN_STORED  = 1 << (FFE_COEF_FRAC + COEF_XFRAC);
localparam int PAM2_TARGET      = PAM2_LEVEL << EQ_FRAC;
localparam int PAM16_STEP       = 1 << EQ_FRAC;
localparam int FOLD_SHIFT       = EQ_FRAC + 1;
localparam int SOFT_SHIFT       = 12;
localparam int GAIN_MAX         = (1 << GAIN_W) - 1;
localparam int AGC_TARGET       = 32768;
localparam int CLIP_COUNT_MAX   = 65535;
localparam int MAX_LMS_WRITES   = NUM_PAIRS * LANES_PER_PAIR + 1;
localparam int MSE_WINDOW       = 1 << 14;
// radix-8 rows below column CANC_TRUNC are rounded, the bits they read
localparam int BOOTH_ROUNDED    = (CANC_TRUNC + 2) / 3;
localparam int BOOTH_LOW_BITS   = 3 * BOOTH_ROUNDED;
localparam int BOOTH_LOW_SIZE   = 1 << BOOTH_LOW_BITS;
localparam int BOOTH_X_SIZE     = 1 << (DAC_W + 1);
localparam int BOOTH_X_OFFSET   = 1 << DAC_W;
localparam int LMS_UPDATE_FRAC  = 12;
localparam int LEAK_SHIFT_MIN   = 12;
localparam int BACK_TAPS        = FFE_TAPS;
localparam int BACK_LEAD        = FFE_PRE;
localparam int BACK_COEF_W      = 6;
localparam int BACK_COEF_DROP   = 10;
localparam int BACK_OUT_SHIFT   = 4;
localparam int BACK_COEF_LAG    = 10;
localparam int BACK_DELAY       = 2 * FRAME_CYCLES;

// class and state codes as plain integers
localparam int ECHO_CLASS       = int'(CLASS_ECHO);
localparam int NEXT_CLASS       = int'(CLASS_NEXT);
localparam int FFE_CLASS        = int'(CLASS_FFE);
localparam int DFE_CLASS        = int'(CLASS_DFE);
localparam int SILENT_STATE     = int'(ST_SILENT);
localparam int ECHO_STATE       = int'(ST_ECHO);
localparam int XTALK_STATE      = int'(ST_XTALK);
localparam int EQUALIZER_STATE  = int'(ST_EQUALIZER);
localparam int EXPORT_STATE     = int'(ST_DFE_EXPORT);
localparam int DATA_STATE       = int'(ST_DATA);
localparam int RETRAIN_STATE    = int'(ST_RETRAIN);

// signal power of the training and data constellations in units squared
localparam real PAM2_POWER      = 64.0;
localparam real PAM16_POWER     = 85.0;

// =============================================================================
// Integer helpers
// =============================================================================
function automatic longint sat_signed(input longint value, input int width);
  longint upper;
  longint lower;
  upper = (64'sd1 <<< (width - 1)) - 1;
  lower = -(64'sd1 <<< (width - 1));
  if (value > upper) return upper;
  if (value < lower) return lower;
  return value;
endfunction

function automatic bit sat_check(input longint value, input int width);
  return value != sat_signed(value, width);
endfunction

// signed value of the low width bits
function automatic int sign_extend(input int value, input int width);
  int shift;
  shift = 32 - width;
  return (value <<< shift) >>> shift;
endfunction

function automatic int errq(input int value, input int shift);
  return int'(errq_code(value, shift));
endfunction

function automatic int regq(input int value, input int shift);
  return int'(regq_code(value, shift));
endfunction

// dither generator of the next enabled cycle: LFSR_STEPS Galois steps
function automatic logic [LFSR_W-1:0] lfsr_next(input logic [LFSR_W-1:0] state);
  logic [LFSR_W-1:0] next;
  next = state;
  for (int step = 0; step < LFSR_STEPS; step++) next = (next >> 1) ^ (next[0] ? LFSR_TAPS : '0);
  return next;
endfunction

// dither of lane k: low bits of the state rotated right by 8k
function automatic int lane_dither(input logic [LFSR_W-1:0] state, input int lane);
  int                rotate;
  logic [LFSR_W-1:0] rotated;
  rotate  = (LFSR_LANE_STEP * lane) % LFSR_W;
  rotated = (rotate == 0) ? state : ((state >> rotate) | (state << (LFSR_W - rotate)));
  return int'(rotated[DITHER_W-1:0]);
endfunction

// one LMS update of a stored coefficient, LSB 2^-12 of the stored LSB
function automatic int lms_step(input int stored, input int err_code, input int regr_code,
                                input int sigma, input int mu_shift, input bit leak,
                                input int dither, input int stored_w, output bit saturated);
  longint err_scaled;
  longint step;
  longint leakage;
  longint updated;
  err_scaled = (longint'(err_code) <<< LMS_UPDATE_FRAC) >>> mu_shift;
  step       = longint'(sigma) * regr_code * err_scaled;
  leakage    = leak ? longint'(stored) : 0;
  updated    = longint'(stored) +
               ((step - leakage + (longint'(dither) <<< (LMS_UPDATE_FRAC - DITHER_W)) +
                 (64'sd1 <<< (LMS_UPDATE_FRAC - DITHER_W - 1))) >>> LMS_UPDATE_FRAC);
  saturated  = sat_check(updated, stored_w);
  return int'(sat_signed(updated, stored_w));
endfunction

// leak flag of a read in enabled cycle E: one visit in every 2^n of a tap
function automatic bit leak_visit(input int leak_field, input int read_cycle);
  int period_log;
  if (leak_field == 0) return 0;
  period_log = (leak_field > LEAK_SHIFT_MIN) ? leak_field - LEAK_SHIFT_MIN : 0;
  return ((read_cycle >>> PHASE_W) & ((1 << period_log) - 1)) == 0;
endfunction

// =============================================================================
// Booth row rounding table
// =============================================================================
// The three rounded radix-8 digits of a coefficient depend only on its bits
// 8:0, and the rows from column 8 up are exact, so a tap product is
// x * high + a table entry. The table is laid out by input so one broadcast
// input walks one row.
shortint booth_low_table [BOOTH_X_SIZE][BOOTH_LOW_SIZE];
bit      booth_table_ready;

// row rounded to the nearest multiple of 2^CANC_TRUNC, ties to even
function automatic longint booth_row_round(input longint row);
  return (row + (64'sd1 <<< (CANC_TRUNC - 1)) - 1 + ((row >>> CANC_TRUNC) & 1)) >>> CANC_TRUNC;
endfunction

// rows first to last of the radix-8 digits, rounded below column 8
function automatic int booth_row_sum(input int coef, input int x, input int first, input int last);
  int     sum;
  int     digit;
  int     bit_low;
  longint row;
  sum = 0;
  for (int j = first; j <= last; j++) begin
    bit_low = (j == 0) ? 0 : ((coef >>> (3 * j - 1)) & 1);
    digit   = -4 * ((coef >>> (3 * j + 2)) & 1) + 2 * ((coef >>> (3 * j + 1)) & 1) +
              ((coef >>> (3 * j)) & 1) + bit_low;
    row     = longint'(digit) * x * (64'sd1 <<< (3 * j));
    sum    += (j < BOOTH_ROUNDED) ? int'(booth_row_round(row)) : int'(row >>> CANC_TRUNC);
  end
  return sum;
endfunction

function automatic void booth_table_init();
  if (booth_table_ready) return;
  for (int x = -BOOTH_X_OFFSET; x < BOOTH_X_OFFSET; x++)
    for (int low = 0; low < BOOTH_LOW_SIZE; low++)
      booth_low_table[x + BOOTH_X_OFFSET][low] =
          shortint'(booth_row_sum(sign_extend(low, BOOTH_LOW_BITS), x, 0, BOOTH_ROUNDED - 1));
  booth_table_ready = 1;
endfunction

// exact coefficient above the rounded digits, in units of 2^CANC_TRUNC
function automatic int booth_high(input int coef);
  return (coef - sign_extend(coef, BOOTH_LOW_BITS)) >>> CANC_TRUNC;
endfunction

// tap product P(c, x) through the table, LSB 2^-8 ADC code
function automatic int booth_product(input int coef, input int x);
  return x * booth_high(coef) +
         int'(booth_low_table[x + BOOTH_X_OFFSET][coef & (BOOTH_LOW_SIZE - 1)]);
endfunction

// tap product P(c, x) digit by digit, for checks of the table path
function automatic int booth_product_direct(input int coef, input int x, input int coef_w);
  return booth_row_sum(coef, x, 0, (coef_w + 2) / 3 - 1);
endfunction

// tap product P(c, x) of the fast-FIR filters, LSB 2^-8 ADC code
function automatic int canc_product(input int coef, input int x);
  return booth_product(coef, x);
endfunction

// replica sum S at 2^-8 ADC code to the 18-bit replica, ties to even
function automatic int replica_round(input longint sum);
  return int'(sat_signed((sum + (64'sd1 <<< (REPLICA_DROP - 1)) - 1 + ((sum >>> REPLICA_DROP) & 1))
                         >>> REPLICA_DROP, RES_W));
endfunction

// exact sum of tap products at 2^-16 ADC code to the replica, for the probes
function automatic int replica_round_exact(input longint sum);
  localparam int DROP = CANC_TRUNC + REPLICA_DROP;
  return int'(sat_signed((sum + (64'sd1 <<< (DROP - 1)) - 1 + ((sum >>> DROP) & 1)) >>> DROP, RES_W));
endfunction

// =============================================================================
// Final-error meter
// =============================================================================
class apd_err_meter;
  real    square [MSE_WINDOW];
  int     count;
  int     head;
  real    total;
  bit     data_mode;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (square[i]) square[i] = 0.0;
    count     = 0;
    head      = 0;
    total     = 0.0;
    data_mode = 0;
  endfunction

  // error in units
  function void add(input real error, input bit is_data);
    real value;
    value = error * error;
    if (count == MSE_WINDOW) total -= square[head];
    else count++;
    square[head] = value;
    total       += value;
    head         = (head + 1) % MSE_WINDOW;
    data_mode    = is_data;

    // rebuild the running sum once per window to avoid drift
    if (head == 0) begin
      total = 0.0;
      foreach (square[i]) total += square[i];
    end
  endfunction

  function real mse();
    if (count == 0) return 0.0;
    return total / count;
  endfunction

  function real snr_db();
    real power;
    power = data_mode ? PAM16_POWER : PAM2_POWER;
    if (count == 0 || total <= 0.0) return 999.0;
    return 10.0 * $log10(power / mse());
  endfunction
endclass
