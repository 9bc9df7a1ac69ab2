// =============================================================================
// apd_pkg.sv : Apus-DSP shared types, widths and number formats
// =============================================================================

// Some constants are read only by the models and the documents.
/* verilator lint_off UNUSEDPARAM */
package apd_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int NUM_PAIRS      = 4;
  localparam int LANES          = 2;
  localparam int FRAME_SYMBOLS  = 16;
  localparam int FRAME_CYCLES   = 8;
  localparam int PHASE_W        = 3;
  localparam int BLOCK_TAPS     = 16;
  localparam int NEXT_PATHS     = NUM_PAIRS * (NUM_PAIRS - 1);
  localparam int OTHER_PAIRS    = NUM_PAIRS - 1;

  // full-size tap counts; the top level takes the canceller counts as parameters
  localparam int ECHO_TAPS_FULL = 192;
  localparam int NEXT_TAPS_FULL = 96;
  localparam int ECHO_BLOCKS_FULL = ECHO_TAPS_FULL / BLOCK_TAPS;
  localparam int NEXT_BLOCKS_FULL = NEXT_TAPS_FULL / BLOCK_TAPS;
  localparam int FFE_TAPS       = 24;
  localparam int FFE_PRE        = 4;
  localparam int FFE_BLOCKS     = 2;
  localparam int DFE_TAPS       = 16;

  // ===========================================================================
  // Floating echo windows and placer
  // ===========================================================================
  localparam int WIN_ENGINES       = 5;
  localparam int WIN_ACTIVE        = 4;
  localparam int WIN_TAPS          = 24;
  localparam int WIN_BLOCKS        = 2;
  localparam int WIN_COEF_W        = 13;
  localparam int WIN_LAG_W         = 10;
  localparam int WIN_LAG_MAX       = 1000;
  localparam int WIN_IDX_W         = 3;
  localparam int WIN_SETTLE_FRAMES = 4;
  localparam int WIN_SHADOW_RESET  = 4;
  localparam logic [WIN_LAG_W-1:0] WIN_LAG_RESET[WIN_ENGINES] = '{
      10'd192, 10'd216, 10'd240, 10'd264, 10'd288};
  localparam int SHADOW_FFE_TAPS   = 8;
  localparam int PLACER_BINS       = 64;
  localparam int PLACER_BIN_W      = 6;
  localparam int PLACER_KEPT       = 4;
  localparam int PLACER_ENERGY_W   = 24;
  localparam int PLACER_MAG_W      = 16;
  // regressor blocks that a lane or the placer names, up to the window tap at lag 1,023
  localparam int REGR_BLOCKS_FULL  = 64;

  typedef enum logic [1:0] {
    WIN_OP_NONE  = 2'd0,
    WIN_OP_COPY  = 2'd1,
    WIN_OP_CLEAR = 2'd2
  } win_op_e;

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  localparam int FEXT_TAPS   = 16;
  localparam int FEXT_COEF_W = 12;
  localparam int FEXT_FRAC   = 12;
  localparam int FEXT_DEC_W  = 8;
  localparam int FEXT_LINE   = 40;
  localparam int FEXT_DROP   = 4;

  // ===========================================================================
  // Timing recovery
  // ===========================================================================
  localparam int TIM_CODES       = 128;
  localparam int TIM_CODE_W      = 7;
  localparam int TIM_PHASE_W     = 16;
  localparam int TIM_INTEG_W     = 24;
  localparam int TIM_ORIGIN_W    = 4;
  localparam int TIM_WRAP_W      = 8;
  // reference and fraction carry sixteenths of a code below the whole codes
  localparam int TIM_SUB_W       = 4;
  localparam int TIM_REF_W       = TIM_PHASE_W + TIM_SUB_W;
  localparam int TIM_FRAC_W      = TIM_CODE_W + TIM_SUB_W;
  localparam int TIM_ROW_W       = TIM_CODE_W;
  localparam int TIM_ORIGIN_MAX  = 4;
  localparam int TIM_SHIFT_W     = 5;
  localparam int TIM_DWELL_W     = 16;
  // phase accumulator: one code is 2^TIM_ACC_FRAC
  localparam int TIM_ACC_FRAC    = 16;
  localparam int TIM_ACC_W       = TIM_ACC_FRAC + 1;
  // master training: frame sum beyond which the proportional path is geared
  localparam int TIM_PROP_KNEE   = 24576;
  // detector: term, cycle sum of 8 terms, frame sum of 8 cycles
  localparam int TIM_DEC_W       = 8;
  localparam int TIM_TERM_W      = 16;
  localparam int TIM_CYCLE_W     = TIM_TERM_W + 3;
  localparam int TIM_FRAME_W     = TIM_CYCLE_W + 3;
  // the frame sum is complete in the cycle with this phase
  localparam int TIM_SUM_PHI     = 2;
  // code update cycle: two loop stages after the frame sum
  localparam int TIM_STEP_PHI    = 4;
  // the replica of error symbols 2(E-20) was formed with the split of E-22
  localparam int TIM_ORIGIN_LAG  = 22;

  // replica interpolator: taps j = -3 to 4, coefficients LSB 2^-14
  localparam int INTERP_TAPS     = 8;
  localparam int INTERP_PRE      = 3;
  localparam int INTERP_COEF_W   = 16;
  localparam int INTERP_SHIFT    = 14;
  // table rows f = -64 to 64, read as rows fi and fi + 1 of fi = -64 to 63
  localparam int INTERP_ROWS     = TIM_CODES + 1;
  // adjacent rows differ by at most 176, checked by the table generator
  localparam int INTERP_STEP_W   = 9;

  typedef logic signed [INTERP_COEF_W-1:0] interp_coef_t;

  typedef struct packed {
    logic [TIM_CODE_W-1:0]          pi_code;
    logic signed [TIM_WRAP_W-1:0]   wrap_count;
    logic signed [TIM_PHASE_W-1:0]  phase_count;
    logic signed [TIM_REF_W-1:0]    ref_phase;
    logic signed [TIM_ORIGIN_W-1:0] lag_origin;
    logic signed [TIM_INTEG_W-1:0]  integrator;
  } tim_state_t;

  // ===========================================================================
  // Save store
  // ===========================================================================
  localparam int STORE_BANKS        = 3;
  localparam int STORE_DEPTH        = 256;
  localparam int STORE_ADDR_W       = 8;
  localparam int STORE_WORD_W       = 256;
  localparam int STORE_FIELDS       = 12;
  localparam int STORE_FIELD_W      = 20;
  localparam int STORE_GROUP_W      = 5;
  localparam int STORE_HEADER_WORDS = 3;
  // packed tim_state_t in bits 78 to 0 of the timing header word
  localparam int STORE_TIMING_BITS  = 79;
  localparam int STORE_CYCLES_W     = 16;
  localparam int STORE_COUNT_W      = 16;
  localparam logic [STORE_ADDR_W-1:0] STORE_HEADER_ADDR = 8'd248;
  // lanes of the window and FEXT classes and of the FFE and DFE, per build
  localparam int STORE_FIXED_LANES  = 128;

  typedef enum logic [1:0] {
    HDR_LAGS   = 2'd0,
    HDR_FRONT  = 2'd1,
    HDR_TIMING = 2'd2
  } store_hdr_e;

  // lane list of the store: echo, NEXT, FFE, DFE, window, FEXT
  function automatic int store_lanes(input int echo_taps, input int next_taps);
    return 8 * (echo_taps / 16) + 24 * (next_taps / 16) + STORE_FIXED_LANES;
  endfunction

  function automatic int store_groups(input int echo_taps, input int next_taps);
    return (store_lanes(echo_taps, next_taps) + STORE_FIELDS - 1) / STORE_FIELDS;
  endfunction

  // engine of role slot r: active engines in ascending order, then the shadow
  function automatic logic [2:0] role_engine(input logic [2:0] shadow, input int role);
    if (role == 4) return shadow;
    if (3'(role) < shadow) return 3'(role);
    return 3'(role + 1);
  endfunction

  // role slot of engine e, the inverse of role_engine
  function automatic logic [2:0] engine_role(input logic [2:0] shadow, input int engine);
    if (3'(engine) == shadow) return 3'd4;
    if (3'(engine) < shadow) return 3'(engine);
    return 3'(engine - 1);
  endfunction

  // ===========================================================================
  // Port words
  // ===========================================================================
  localparam int ADC_W          = 10;
  localparam int DAC_W          = 10;
  localparam int SOFT_W         = 8;
  localparam int HARD_W         = 4;
  localparam int PI_W           = 7;
  localparam int APB_ADDR_W     = 12;
  localparam int APB_DATA_W     = 32;

  localparam logic signed [ADC_W-1:0] ADC_MIN = -(2 ** (ADC_W - 1));
  localparam logic signed [ADC_W-1:0] ADC_MAX = 2 ** (ADC_W - 1) - 1;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [DAC_W-1:0] dac_t;
  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic [HARD_W-1:0] hard_t;

  // ===========================================================================
  // Receive-path number formats
  // ===========================================================================
  // residual and replica: ADC codes with RES_FRAC fraction bits
  localparam int RES_W          = 18;
  localparam int RES_FRAC       = 6;
  // offset estimate: same LSB as the residual
  localparam int OFFSET_W       = 16;
  // digital gain: unsigned, LSB 2^-14 level unit per ADC code
  localparam int GAIN_W         = 14;
  localparam int GAIN_SHIFT     = 12;
  // start frame of the second AGC window
  localparam int AGC_RESTART_W  = 11;
  // equalized signal: level units with EQ_FRAC fraction bits (PAM16 levels are odd integers)
  localparam int EQ_W           = 16;
  localparam int EQ_FRAC        = 8;
  localparam int PAM2_LEVEL     = 8;
  localparam int FOLD_W         = 13;

  typedef logic signed [RES_W-1:0] res_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [EQ_W-1:0] eq_t;

  // ===========================================================================
  // Canceller arithmetic
  // ===========================================================================
  // filter coefficients: LSB 2^-16 ADC code per DAC code
  localparam int CANC_COEF_FRAC = 16;
  // Booth rows are rounded to even at this column (product LSB 2^-16 -> 2^-8)
  localparam int CANC_TRUNC     = 8;
  localparam int CANC_FRAC      = CANC_COEF_FRAC - CANC_TRUNC;
  // fast-FIR output: exact sum, rounded and saturated only at the replica sum
  localparam int FFIR_OUT_W     = 24;
  localparam int REPLICA_DROP   = CANC_FRAC - RES_FRAC;

  // ===========================================================================
  // Adaptive coefficient storage
  // ===========================================================================
  // every adaptive coefficient is stored with COEF_XFRAC bits below the LSB the
  // filter multiplies with; the filter uses the stored value shifted right (floor)
  localparam int COEF_XFRAC     = 4;
  localparam int LMS_COEF_W     = 20;
  typedef logic signed [LMS_COEF_W-1:0] lms_coef_t;

  localparam int FFE_COEF_W     = 16;
  localparam int FFE_COEF_FRAC  = 14;
  localparam int FFE_PROD_DROP  = 10;
  localparam int FFE_OUT_DROP   = 4;
  localparam int DFE_COEF_W     = 14;
  localparam int DFE_COEF_FRAC  = 11;

  // ===========================================================================
  // LMS engine
  // ===========================================================================
  localparam int ERRQ_W         = 8;
  localparam int REGQ_W         = 4;
  localparam int DITHER_W       = 8;
  localparam int SHIFT_W        = 5;
  localparam int LFSR_W         = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [LFSR_W-1:0] LFSR_SEED [NUM_PAIRS] = '{
      32'h0000_ACE1, 32'h1234_5678, 32'h9E37_79B9, 32'h7F4A_7C15};
  localparam int LFSR_LANE_STEP = 8;
  localparam int LFSR_STEPS     = 8;

  // lane numbering inside one pair, fixed at the full-size positions
  localparam int LANE_BASE_ECHO = 0;
  localparam int LANE_BASE_NEXT = 2 * ECHO_BLOCKS_FULL;
  localparam int LANE_BASE_FFE  = LANE_BASE_NEXT + 2 * OTHER_PAIRS * NEXT_BLOCKS_FULL;
  localparam int LANE_BASE_DFE  = LANE_BASE_FFE + 2 * FFE_BLOCKS;
  localparam int LANE_BASE_WIN  = LANE_BASE_DFE + 2;
  localparam int LANE_BASE_FEXT = LANE_BASE_WIN + 4 * 5;
  localparam int LANES_PER_PAIR = LANE_BASE_FEXT + 2 * 3;

  // read to write-back delay of a lane: read in cycle E, written at the end of E+2
  localparam int LMS_WR_LAT     = 2;

  // update fraction below the stored LSB, and the fixed leak shift
  localparam int LMS_FRAC       = 12;
  localparam int LMS_LEAK_SHIFT = 12;
  // a LEAK field of 31 spreads the leak over 2^19 visits, so the enabled-cycle
  // count needs the frame phase and 19 bits of frame count
  localparam int LMS_SPREAD_W   = 2 ** SHIFT_W - 1 - LMS_LEAK_SHIFT;
  localparam int LMS_CYCLE_W    = PHASE_W + LMS_SPREAD_W;
  // step-scaled error e_m and its multiples up to 7 e_m
  localparam int LMS_ERR_W      = ERRQ_W + LMS_FRAC;
  localparam int LMS_TERM_W     = LMS_ERR_W + 3;
  localparam int LMS_MULTIPLES  = 4;

  typedef logic signed [ERRQ_W-1:0] errq_t;
  typedef logic signed [REGQ_W-1:0] regq_t;
  typedef logic signed [LMS_TERM_W-1:0] lms_term_t;
  // e_m, 3 e_m, 5 e_m and 7 e_m, broadcast to the lanes of one error
  typedef lms_term_t [LMS_MULTIPLES-1:0] lms_step_t;

  // regressor codes a lane accepts
  typedef enum logic [1:0] {
    LMS_REGR_ODD  = 2'd0,
    LMS_REGR_SIGN = 2'd1,
    LMS_REGR_ANY  = 2'd2
  } lms_regr_e;

  typedef enum logic [2:0] {
    CLASS_ECHO   = 3'd0,
    CLASS_NEXT   = 3'd1,
    CLASS_FFE    = 3'd2,
    CLASS_DFE    = 3'd3,
    CLASS_WINDOW = 3'd4,
    CLASS_FEXT   = 3'd5
  } coef_class_e;
  localparam int NUM_CLASSES    = 6;

  // ===========================================================================
  // Timing of the receive pipeline, in enabled cycles
  // ===========================================================================
  localparam int L_AFE_SYMBOLS  = 24;
  localparam int L_AFE_CYCLES   = L_AFE_SYMBOLS / LANES;
  localparam int DESKEW_MAX     = 8;
  localparam int DESKEW_W       = 5;
  localparam int RX_LATENCY     = 12;
  localparam int ALIGN_ERR_LAT  = 12;
  localparam int CANC_ERR_LAT   = ALIGN_ERR_LAT + DESKEW_MAX;
  localparam int FLUSH_CYCLES   = 128;

  // ===========================================================================
  // Back-filtered canceller error and the regressor chain
  // ===========================================================================
  // FFE filter values rounded to BF_COEF_W bits (main tap 1.0 becomes 16)
  localparam int BF_TAPS          = FFE_TAPS;
  localparam int BF_COEF_W        = 6;
  localparam int BF_COEF_SHIFT    = FFE_COEF_FRAC - 4;
  localparam int BF_SUM_SHIFT     = 4;
  localparam int BF_DELAY_FRAMES  = 2;
  localparam int BF_DELAY_CYCLES  = BF_DELAY_FRAMES * FRAME_CYCLES;
  localparam int BF_DELAY_SYMBOLS = BF_DELAY_FRAMES * FRAME_SYMBOLS;

  // The chain reaches from the newest regressor of a canceller frame, which
  // leads chain output 0 by the error latency and L_AFE, back past the last
  // window tap, one extra block for a negative lag origin and the back-filter.
  localparam int REGR_LAG_LAST     = WIN_LAG_MAX + WIN_TAPS - 1;
  localparam int REGR_ORIGIN_REACH = FRAME_SYMBOLS;
  localparam int REGR_LEAD_BLOCKS  = (LANES * CANC_ERR_LAT + L_AFE_SYMBOLS) / FRAME_SYMBOLS;
  localparam int REGR_CHAIN_LEN    = (LANES * CANC_ERR_LAT + L_AFE_SYMBOLS + BF_DELAY_SYMBOLS +
                                      REGR_ORIGIN_REACH + REGR_LAG_LAST) / FRAME_SYMBOLS + 1;
  localparam int REGR_OUTPUTS      = REGR_CHAIN_LEN - REGR_LEAD_BLOCKS;

  // ===========================================================================
  // Modes and training states
  // ===========================================================================
  typedef enum logic [1:0] {
    MODE_10G  = 2'd0,
    MODE_5G   = 2'd1,
    MODE_2G5  = 2'd2
  } mode_e;

  typedef enum logic [2:0] {
    ST_SILENT     = 3'd0,
    ST_ECHO       = 3'd1,
    ST_XTALK      = 3'd2,
    ST_EQUALIZER  = 3'd3,
    ST_DFE_EXPORT = 3'd4,
    ST_DATA       = 3'd5,
    ST_RETRAIN    = 3'd6
  } train_state_e;

  // per-class step sizes and leakage, as written in the registers
  typedef struct packed {
    logic [SHIFT_W-1:0] mu_train;
    logic [SHIFT_W-1:0] mu_track;
    logic [SHIFT_W-1:0] leak;
  } step_cfg_t;

  // adaptation enables decoded from the training state
  typedef struct packed {
    logic echo;
    logic next;
    logic ffe;
    logic dfe;
    logic track;
    logic canc_slicer_err;
  } adapt_en_t;

  // ===========================================================================
  // Coefficient access channel
  // ===========================================================================
  localparam int COEF_TAP_W     = 10;
  typedef struct packed {
    logic [2:0]            cls;
    logic [1:0]            pair;
    logic [1:0]            path;
    logic [COEF_TAP_W-1:0] tap;
  } coef_addr_t;

  // ===========================================================================
  // Graded canceller coefficient widths, per 16-tap block
  // ===========================================================================
  function automatic int echo_coef_w(input int block);
    case (block)
      0:       return 16;
      1:       return 14;
      2, 3:    return 13;
      4, 5:    return 12;
      6, 7:    return 11;
      default: return 10;
    endcase
  endfunction

  function automatic int next_coef_w(input int block);
    case (block)
      0:       return 14;
      1:       return 12;
      2:       return 11;
      default: return 10;
    endcase
  endfunction

  // filter kinds of the canceller grading
  localparam int KIND_ECHO   = 0;
  localparam int KIND_NEXT   = 1;
  localparam int KIND_WINDOW = 2;

  function automatic int canc_coef_w(input int kind, input int tap);
    case (kind)
      KIND_NEXT:   return next_coef_w(tap / BLOCK_TAPS);
      KIND_WINDOW: return WIN_COEF_W;
      default:     return echo_coef_w(tap / BLOCK_TAPS);
    endcase
  endfunction

  function automatic int clog2_int(input longint value);
    int bits;
    bits = 0;
    while ((64'sd1 <<< bits) < value) bits++;
    return bits;
  endfunction

  // bound of one truncated tap product in units of 2^CANC_TRUNC
  //   sub 0 and 1: coefficient width w, 10-bit input
  //   sub 2: coefficient width w + 1, 11-bit input (H0+H1 times X0+X1)
  function automatic longint canc_prod_bound(input int coef_w, input int sub);
    longint mag;
    if (sub == 2) mag = (64'sd1 <<< coef_w) * (64'sd1 <<< DAC_W);
    else          mag = (64'sd1 <<< (coef_w - 1)) * (64'sd1 <<< (DAC_W - 1));
    return (mag >>> CANC_TRUNC) + 64'sd8;
  endfunction

  // width of the transposed partial sum leaving sub-filter tap index idx
  // (idx counts sub-filter taps, 0 at the head; polyphase tap 2*idx+sub)
  // for the filter kind given
  function automatic int canc_psum_w(input int kind, input int num_taps, input int sub,
                                     input int idx);
    longint total;
    int     coef_w;
    total = 0;
    for (int k = idx; k < num_taps / 2; k++) begin
      if (sub == 2) coef_w = canc_coef_w(kind, 2 * k);
      else          coef_w = canc_coef_w(kind, 2 * k + sub);
      total += canc_prod_bound(coef_w, sub);
    end
    return clog2_int(total + 1) + 1;
  endfunction

  // ===========================================================================
  // Shared arithmetic helpers
  // ===========================================================================
  // odd-level 4-bit regressor code: 2*floor(v / 2^shift) + 1, clamped to +-7
  function automatic regq_t regq_code(input logic signed [31:0] value, input int shift);
    logic signed [31:0] level;
    level = 2 * (value >>> shift) + 1;
    if (level > 7) return 4'sd7;
    if (level < -7) return -4'sd7;
    return level[REGQ_W-1:0];
  endfunction

  // dither register of the next enabled cycle: LFSR_STEPS Galois steps
  function automatic logic [LFSR_W-1:0] lfsr_advance(input logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < LFSR_STEPS; step++) begin
      next = (next >> 1) ^ (next[0] ? LFSR_TAPS : '0);
    end
    return next;
  endfunction

  // dither field of LMS lane k: the state rotated right by 8k, low byte
  function automatic logic [DITHER_W-1:0] dither_field(input logic [LFSR_W-1:0] state,
                                                       input int lane);
    logic [DITHER_W-1:0] field;
    for (int bit_index = 0; bit_index < DITHER_W; bit_index++) begin
      field[bit_index] = state[(LFSR_LANE_STEP*lane+bit_index)%LFSR_W];
    end
    return field;
  endfunction

  // error quantizer: round half up at bit shift, saturate to ERRQ_W bits
  function automatic errq_t errq_code(input logic signed [31:0] value, input int shift);
    logic signed [31:0] rounded;
    rounded = (value + (32'sd1 <<< (shift - 1))) >>> shift;
    if (rounded > 127) return 8'sd127;
    if (rounded < -128) return -8'sd128;
    return rounded[ERRQ_W-1:0];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
