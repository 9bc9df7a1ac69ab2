// =============================================================================
// apd_back_filter.sv : canceller errors through the time-reversed FFE
// =============================================================================

module apd_back_filter
  import apd_pkg::*;
#(
    parameter int CHANNELS = 2
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_en,
    input  logic                                      i_run,
    input  logic  [BF_TAPS-1:0][    FFE_COEF_W-1:0]   i_ffe_coef,
    input  errq_t [CHANNELS-1:0][         LANES-1:0]  i_err,
    input  logic  [   LANES-1:0]                      i_err_valid,
    output errq_t [CHANNELS-1:0][         LANES-1:0]  o_err,
    output logic  [   LANES-1:0]                      o_err_valid
);

  // ===========================================================================
  // Cycles, relative to the port cycle of the output
  // ===========================================================================
  // Output 2c + par sums the port positions 2c + par - 4 to 2c + par + 19,
  // which span the port cycles c - 2 to c + 10.
  localparam int TAP_BEHIND = FFE_PRE / LANES;
  localparam int TAP_AHEAD = (BF_TAPS - FFE_PRE) / LANES;
  localparam int PROD_CYCLE = TAP_AHEAD + 1;
  localparam int LINE_DEPTH = TAP_BEHIND + TAP_AHEAD + 1;
  localparam int ROUND_CYCLE = PROD_CYCLE + 2;
  localparam int OUT_DELAY = BF_DELAY_CYCLES - ROUND_CYCLE - 1;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int GROUP_TAPS = 4;
  localparam int GROUPS = BF_TAPS / GROUP_TAPS;
  localparam int PROD_W = BF_COEF_W + ERRQ_W;
  localparam int GROUP_W = PROD_W + $clog2(GROUP_TAPS);
  localparam int SUM_W = PROD_W + $clog2(BF_TAPS);
  localparam int ROUND_W = SUM_W - BF_SUM_SHIFT;
  localparam int COEF_MAX = 2 ** (BF_COEF_W - 1) - 1;
  localparam int COEF_MIN = -(2 ** (BF_COEF_W - 1));
  localparam int DIGITS = BF_COEF_W / 2;
  localparam int ROW_W = ERRQ_W + 2;

  typedef logic signed [BF_COEF_W-1:0] bf_coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROW_W-1:0] row_t;

  // radix-4 digit of a coefficient: negate, and magnitude 1 or 2
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  function automatic bf_coef_t round_coef(input logic signed [FFE_COEF_W-1:0] value);
    logic signed [FFE_COEF_W:0] rounded;
    rounded = ((FFE_COEF_W + 1)'(value) + (FFE_COEF_W + 1)'(2 ** (BF_COEF_SHIFT - 1))) >>>
        BF_COEF_SHIFT;
    if (rounded > (FFE_COEF_W + 1)'(COEF_MAX)) return bf_coef_t'(COEF_MAX);
    if (rounded < (FFE_COEF_W + 1)'(COEF_MIN)) return bf_coef_t'(COEF_MIN);
    return rounded[BF_COEF_W-1:0];
  endfunction

  function automatic errq_t round_err(input sum_t value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + SUM_W'(2 ** (BF_SUM_SHIFT - 1))) >>> BF_SUM_SHIFT);
    if (rounded > ROUND_W'(127)) return errq_t'(8'sd127);
    if (rounded < -ROUND_W'(128)) return errq_t'(-8'sd128);
    return rounded[ERRQ_W-1:0];
  endfunction

  // ===========================================================================
  // Rounded coefficients, loaded in every enabled cycle
  // ===========================================================================
  bf_coef_t [BF_TAPS-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) coef_r <= '0;
    else if (i_en) begin
      for (int tap = 0; tap < BF_TAPS; tap++) coef_r[tap] <= round_coef(i_ffe_coef[tap]);
    end
  end

  // Each coefficient is recoded once into three radix-4 digits, which the
  // four products of its tap share.
  digit_t [BF_TAPS-1:0][DIGITS-1:0] digit;

  always_comb begin
    logic [BF_COEF_W:0] bits;
    for (int tap = 0; tap < BF_TAPS; tap++) begin
      bits = {coef_r[tap], 1'b0};
      for (int k = 0; k < DIGITS; k++) begin
        digit[tap][k].neg = bits[2*k+2] && !(bits[2*k+1] && bits[2*k]);
        digit[tap][k].one = bits[2*k+1] ^ bits[2*k];
        digit[tap][k].two = (bits[2*k+2] && !bits[2*k+1] && !bits[2*k]) ||
            (!bits[2*k+2] && bits[2*k+1] && bits[2*k]);
      end
    end
  end

  // ===========================================================================
  // Port lines
  // ===========================================================================
  // entry m holds the port of m + 1 cycles before
  errq_t [CHANNELS-1:0][LANES-1:0] err_line_r  [LINE_DEPTH];
  logic  [           LANES-1:0]    valid_line_r[LINE_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      err_line_r[0] <= i_err;
      for (int m = 1; m < LINE_DEPTH; m++) err_line_r[m] <= err_line_r[m-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < LINE_DEPTH; m++) valid_line_r[m] <= '0;
    end else if (i_en) begin
      valid_line_r[0] <= i_run ? i_err_valid : '0;
      for (int m = 1; m < LINE_DEPTH; m++) valid_line_r[m] <= valid_line_r[m-1];
    end
  end

  // ===========================================================================
  // Products and group sums, cycle PROD_CYCLE
  // ===========================================================================
  // position 2c + par + i - 4 sits in line entry TAP_AHEAD - floor((par + i - 4) / 2)
  errq_t  [CHANNELS-1:0][LANES-1:0][BF_TAPS-1:0] err_at;
  logic   [   LANES-1:0]                         valid_nxt;
  group_t [CHANNELS-1:0][LANES-1:0][ GROUPS-1:0] group_nxt;
  group_t [CHANNELS-1:0][LANES-1:0][ GROUPS-1:0] group_r;
  logic   [   LANES-1:0]                         group_valid_r;

  always_comb begin
    int offset;
    for (int lane = 0; lane < LANES; lane++) begin
      valid_nxt[lane] = 1'b1;
      for (int tap = 0; tap < BF_TAPS; tap++) begin
        offset = lane + tap - FFE_PRE;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          err_at[ch][lane][tap] = err_line_r[TAP_AHEAD-(offset>>>1)][ch][offset&1];
        end
        valid_nxt[lane] &= valid_line_r[TAP_AHEAD-(offset>>>1)][offset&1];
      end
    end
  end

  // A negative digit selects the inverted multiple and adds its one at the
  // digit's column, so no row holds a negation of its own.
  function automatic row_t digit_row(input digit_t select, input errq_t value);
    row_t magnitude;
    if (select.two) magnitude = row_t'(value) <<< 1;
    else if (select.one) magnitude = row_t'(value);
    else magnitude = '0;
    return select.neg ? ~magnitude : magnitude;
  endfunction

  always_comb begin
    int tap;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int group = 0; group < GROUPS; group++) begin
          group_nxt[ch][lane][group] = '0;
          for (int k = 0; k < GROUP_TAPS; k++) begin
            tap = GROUP_TAPS * group + k;
            for (int d = 0; d < DIGITS; d++) begin
              group_nxt[ch][lane][group] += GROUP_W'(digit_row(digit[tap][d], err_at[ch][lane][tap]))
                  <<< (2 * d);
              group_nxt[ch][lane][group] += GROUP_W'(digit[tap][d].neg) <<< (2 * d);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) group_r <= group_nxt;
  end

  // ===========================================================================
  // Sum, then rounding to the error code
  // ===========================================================================
  sum_t  [CHANNELS-1:0][LANES-1:0] sum_nxt;
  sum_t  [CHANNELS-1:0][LANES-1:0] sum_r;
  logic  [   LANES-1:0]            sum_valid_r;
  errq_t [CHANNELS-1:0][LANES-1:0] out_line_r  [OUT_DELAY+1];
  logic  [   LANES-1:0]            valid_out_r [OUT_DELAY+1];

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_nxt[ch][lane] = '0;
        for (int group = 0; group < GROUPS; group++) begin
          sum_nxt[ch][lane] += SUM_W'(group_r[ch][lane][group]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sum_r <= sum_nxt;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          out_line_r[0][ch][lane] <= round_err(sum_r[ch][lane]);
        end
      end
      for (int m = 1; m <= OUT_DELAY; m++) out_line_r[m] <= out_line_r[m-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= '0;
      sum_valid_r   <= '0;
      for (int m = 0; m <= OUT_DELAY; m++) valid_out_r[m] <= '0;
    end else if (i_en) begin
      group_valid_r  <= valid_nxt;
      sum_valid_r    <= group_valid_r;
      valid_out_r[0] <= sum_valid_r;
      for (int m = 1; m <= OUT_DELAY; m++) valid_out_r[m] <= valid_out_r[m-1];
    end
  end

  assign o_err       = out_line_r[OUT_DELAY];
  assign o_err_valid = valid_out_r[OUT_DELAY];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (OUT_DELAY < 0) begin : g_bad_delay
    $error("apd_back_filter: the pipeline does not fit the back-filter delay");
  end
  if (BF_TAPS % GROUP_TAPS != 0 || BF_TAPS % LANES != 0) begin : g_bad_groups
    $error("apd_back_filter: the taps do not split into whole groups");
  end
  if (BF_DELAY_CYCLES % FRAME_CYCLES != 0) begin : g_bad_frames
    $error("apd_back_filter: the delay must be whole frames to keep the LMS phase");
  end

  a_reset_clears_valid :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> o_err_valid == '0)
  else $error("back-filtered error valid after a reset");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(
      {i_ffe_coef, i_err_valid}
  ))
  else $error("unknown back-filter input");

endmodule
