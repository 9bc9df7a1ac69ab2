// =============================================================================
// apd_fext_path.sv : one FEXT path, 16 taps on two lanes
// =============================================================================

module apd_fext_path
  import apd_pkg::*;
#(
    parameter int PATH_W = FEXT_COEF_W + FEXT_DEC_W + $clog2(FEXT_TAPS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_en,
    // disturber's decision line, age 0 first
    /* verilator lint_off UNUSEDSIGNAL */
    // the two oldest ages are not read
    input  logic      [FEXT_LINE-1:0][FEXT_DEC_W-1:0] i_age,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ DESKEW_W-1:0]                 i_offset,
    // offset that the next enabled cycle will hold
    input  logic      [ DESKEW_W-1:0]                 i_offset_nxt,
    output logic      [    LANES-1:0][    PATH_W-1:0] o_path_sum,
    input  logic      [  PHASE_W-1:0]                 i_lms_rd_phase,
    input  logic      [  PHASE_W-1:0]                 i_lms_wr_phase,
    output lms_coef_t [    LANES-1:0]                 o_lms_rd_coef,
    input  logic      [    LANES-1:0]                 i_lms_wr_en,
    input  lms_coef_t [    LANES-1:0]                 i_lms_wr_coef,
    output regq_t                                     o_lms_regr
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int STORED_W = FEXT_COEF_W + COEF_XFRAC;
  localparam int DESKEW_SYMBOLS = LANES * DESKEW_MAX;
  localparam int WINDOW = FEXT_TAPS + 1;
  localparam int AHEAD = WINDOW + DESKEW_SYMBOLS;
  localparam int DIGITS = FEXT_DEC_W / 2;
  localparam int ROW_W = FEXT_COEF_W + 1;
  localparam int REGR_AGE = 7;
  localparam int REGR_SPAN = LANES * FRAME_CYCLES - 1 + DESKEW_SYMBOLS;
  localparam int REGR_INDEX_W = $clog2(REGR_SPAN);

  localparam regq_t REGQ_MAX = 4'sd7;

  typedef logic signed [FEXT_DEC_W-1:0] dec_t;
  typedef logic signed [FEXT_COEF_W-1:0] coef_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic [DESKEW_W-1:0] deskew_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef dec_t [WINDOW-1:0] window_t;

  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } booth_t;

  // sgn(L) min((|L| + 1) >> 1, 7)
  function automatic regq_t regr_code(input dec_t level);
    logic  [FEXT_DEC_W-1:0] magnitude;
    logic  [FEXT_DEC_W-1:0] half;
    regq_t                  code;
    magnitude = level[FEXT_DEC_W-1] ? FEXT_DEC_W'(-level) : FEXT_DEC_W'(level);
    half = (magnitude + FEXT_DEC_W'(1)) >> 1;
    code = (half > FEXT_DEC_W'(REGQ_MAX)) ? REGQ_MAX : regq_t'(half);
    return level[FEXT_DEC_W-1] ? -code : code;
  endfunction

  // radix-4 digit -2 b[2] + b[1] + b[0]
  function automatic booth_t booth_digit(input logic [2:0] bits);
    booth_t digit;
    digit.neg = bits[2];
    digit.one = bits[1] ^ bits[0];
    digit.two = (bits == 3'b100) || (bits == 3'b011);
    return digit;
  endfunction

  // digit times g, minus neg, in offset binary (value + 2^(ROW_W-1)). The
  // row picks one of g, 2g and their complements with a one-hot select, so
  // the complement costs no XOR per row bit: the inverted multiples are
  // shared by the 8 rows of a coefficient.
  function automatic row_t booth_row(input coef_t coef, input booth_t digit);
    row_t one;
    row_t two;
    row_t flipped;
    one = {coef[FEXT_COEF_W-1], coef};
    two = {coef, 1'b0};
    flipped = (one & {ROW_W{digit.one & !digit.neg}}) | (two & {ROW_W{digit.two & !digit.neg}}) |
        (~one & {ROW_W{digit.one & digit.neg}}) | (~two & {ROW_W{digit.two & digit.neg}}) |
        {ROW_W{!digit.one && !digit.two && digit.neg}};
    return {~flipped[ROW_W-1], flipped[ROW_W-2:0]};
  endfunction

  // removes the offset-binary bias of every row of one lane
  function automatic path_t row_bias();
    path_t bias;
    bias = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      bias -= path_t'(FEXT_TAPS) <<< (ROW_W - 1 + 2 * digit);
    end
    return bias;
  endfunction

  localparam path_t ROW_BIAS = row_bias();

  // ===========================================================================
  // Coefficients and lane access
  // ===========================================================================
  logic signed [STORED_W-1:0] coef_r[FEXT_TAPS];
  coef_t                      coef  [FEXT_TAPS];

  for (genvar tap = 0; tap < FEXT_TAPS; tap++) begin : g_coef
    localparam logic [PHASE_W-1:0] PHASE = PHASE_W'(tap / 2);
    localparam int PAR = tap % 2;

    logic write;

    assign write = i_lms_wr_en[PAR] && i_lms_wr_phase == PHASE;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        coef_r[tap] <= '0;
      end else if (write) begin
        coef_r[tap] <= i_lms_wr_coef[PAR][STORED_W-1:0];
      end
    end

    assign coef[tap] = coef_t'(coef_r[tap] >>> COEF_XFRAC);
  end

  always_comb begin
    for (int par = 0; par < LANES; par++) begin
      o_lms_rd_coef[par] = '0;
      for (int index = 0; index < FRAME_CYCLES; index++) begin
        if (i_lms_rd_phase == PHASE_W'(index)) begin
          o_lms_rd_coef[par] = LMS_COEF_W'(coef_r[2*index+par]);
        end
      end
    end
  end

  // ===========================================================================
  // Look-ahead window
  // ===========================================================================
  // The window of the product cycle is taken one enabled cycle early, where
  // every entry but the two newest is already in the line two ages younger.
  // This keeps the offset multiplexer out of the product cycle.
  dec_t    [AHEAD-1:0] ahead;
  dec_t    [AHEAD-1:0] shifted;
  window_t             window_nxt;
  window_t             window_r;
  logic                offset_zero_r;
  logic                offset_one_r;

  assign ahead = {i_age[AHEAD-LANES-1:0], {LANES{dec_t'(0)}}};

  // An offset of DESKEW_SYMBOLS has no other bit set, so the low bits shift
  // by up to 15 entries and the top bit picks the far window on its own.
  always_comb begin
    shifted = ahead;
    for (int bit_index = DESKEW_W - 2; bit_index >= 0; bit_index--) begin
      if (i_offset_nxt[bit_index]) begin
        for (int index = 0; index < AHEAD - (1 << bit_index); index++) begin
          shifted[index] = shifted[index+(1<<bit_index)];
        end
      end
    end
    if (i_offset_nxt[DESKEW_W-1]) window_nxt = ahead[DESKEW_SYMBOLS+:WINDOW];
    else window_nxt = shifted[WINDOW-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (i_en) window_r <= window_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_zero_r <= 1'b1;
      offset_one_r  <= 1'b0;
    end else if (i_en) begin
      offset_zero_r <= i_offset_nxt == '0;
      offset_one_r  <= i_offset_nxt == deskew_t'(1);
    end
  end

  // newest entries
  window_t window;

  always_comb begin
    window = window_r;
    if (offset_zero_r) begin
      window[0] = dec_t'(i_age[0]);
      window[1] = dec_t'(i_age[1]);
    end else if (offset_one_r) begin
      window[0] = dec_t'(i_age[1]);
    end
  end

  // ===========================================================================
  // Products and path sums
  // ===========================================================================
  // Every window entry is recoded once for both lanes. The rows of all 16
  // products of a lane go into one sum, so a single carry-save tree and one
  // carry-propagate adder are left per lane. The negation bits of a digit
  // place depend on the window entry alone, and entries 1 to 15 serve both
  // lanes, so the bits of the registered entries 2 to 15 are counted once
  // and the count enters both sums. The newest entries and the two end
  // entries add their bits on their own, which keeps the count off the path
  // from i_age.
  booth_t [WINDOW-1:0][DIGITS-1:0] digit;

  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      digit[index][0] = booth_digit({window[index][1:0], 1'b0});
      for (int place = 1; place < DIGITS; place++) begin
        digit[index][place] = booth_digit(window[index][2*place+1-:3]);
      end
    end
  end

  path_t [LANES-1:0] path_sum;
  path_t [LANES-1:0] path_sum_r;

  localparam int SHARED_FIRST = 2;
  localparam int SHARED_LAST = WINDOW - 2;
  localparam int COUNT_W = $clog2(SHARED_LAST - SHARED_FIRST + 2);

  logic [DIGITS-1:0][COUNT_W-1:0] neg_count;

  always_comb begin
    for (int place = 0; place < DIGITS; place++) begin
      neg_count[place] = '0;
      for (int index = SHARED_FIRST; index <= SHARED_LAST; index++) begin
        neg_count[place] += COUNT_W'(digit[index][place].neg);
      end
    end
  end

  // tap k of lane l multiplies age 1 - l + k + m, which is window entry
  // 1 - l + k, so lane 0 takes entries 1 to 16 and lane 1 entries 0 to 15
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      path_sum[lane] = ROW_BIAS;
      for (int place = 0; place < DIGITS; place++) begin
        path_sum[lane] += path_t'(neg_count[place]) << (2 * place);
        path_sum[lane] += path_t'(digit[1][place].neg) << (2 * place);
        path_sum[lane] += path_t'(digit[lane == 0 ? WINDOW - 1 : 0][place].neg) << (2 * place);
      end
      for (int tap = 0; tap < FEXT_TAPS; tap++) begin
        for (int place = 0; place < DIGITS; place++) begin
          path_sum[lane] += path_t'(booth_row(coef[tap], digit[1-lane+tap][place])) << (2 * place);
        end
      end
    end
  end

  // The path sum is registered here, so the bank's own cycle adds only three
  // path sums before the slicer subtracts F.
  always_ff @(posedge i_clk) begin
    if (i_en) path_sum_r <= path_sum;
  end

  assign o_path_sum = path_sum_r;

  // ===========================================================================
  // LMS regressor
  // ===========================================================================
  dec_t [REGR_SPAN-1:0] regr_line;
  logic [REGR_INDEX_W-1:0] regr_index;

  assign regr_line  = i_age[REGR_AGE+:REGR_SPAN];
  assign regr_index = {1'b0, i_lms_rd_phase, 1'b0} + REGR_INDEX_W'(i_offset);
  assign o_lms_regr = regr_code(regr_line[regr_index]);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (REGR_AGE + REGR_SPAN > FEXT_LINE || AHEAD - LANES > FEXT_LINE) begin : g_bad_line
    $error("apd_fext_path: FEXT_LINE is too short for the deskew range");
  end

  if (DESKEW_SYMBOLS != 1 << (DESKEW_W - 1)) begin : g_bad_deskew
    $error("apd_fext_path: the window shifter needs DESKEW_SYMBOLS = 2^(DESKEW_W - 1)");
  end

  if (FEXT_DEC_W % 2 != 0) begin : g_bad_digits
    $error("apd_fext_path: the radix-4 recoding needs an even decision width");
  end

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en |-> i_offset <= deskew_t'(DESKEW_SYMBOLS) && i_offset_nxt <= deskew_t'(DESKEW_SYMBOLS));

  a_offset_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en ##1 i_en |-> i_offset == $past(
      i_offset_nxt
  ));

endmodule
