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
    input  logic      [FEXT_LINE-1:0][FEXT_DEC_W-1:0] i_age,
    input  logic      [ DESKEW_W-1:0]                 i_offset,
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
  localparam int REGR_AGE = 7;
  localparam int REGR_SPAN = LANES * FRAME_CYCLES - 1 + DESKEW_SYMBOLS;

  localparam regq_t REGQ_MAX = 4'sd7;

  typedef logic signed [FEXT_DEC_W-1:0] dec_t;
  typedef logic signed [FEXT_COEF_W-1:0] coef_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic [DESKEW_W-1:0] deskew_t;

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
  // Window, products and path sums
  // ===========================================================================
  dec_t  [WINDOW-1:0] window;
  path_t [ LANES-1:0] path_sum;
  path_t [ LANES-1:0] path_sum_r;

  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      window[index] = '0;
      for (int shift = 0; shift <= DESKEW_SYMBOLS; shift++) begin
        if (i_offset == deskew_t'(shift)) begin
          window[index] = dec_t'(i_age[shift+index]);
        end
      end
    end
  end

  // tap k of lane l multiplies age 1 - l + k + m
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      path_sum[lane] = '0;
      for (int tap = 0; tap < FEXT_TAPS; tap++) begin
        path_sum[lane] += path_t'(coef[tap]) * path_t'(window[1-lane+tap]);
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
  always_comb begin
    o_lms_regr = '0;
    for (int index = 0; index < REGR_SPAN; index++) begin
      if ({1'b0, i_lms_rd_phase, 1'b0} + 5'(i_offset) == 5'(index)) begin
        o_lms_regr = regr_code(dec_t'(i_age[REGR_AGE+index]));
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (REGR_AGE + REGR_SPAN > FEXT_LINE || 1 + FEXT_TAPS + DESKEW_SYMBOLS > FEXT_LINE)
  begin : g_bad_line
    $error("apd_fext_path: FEXT_LINE is too short for the deskew range");
  end

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en |-> i_offset <= deskew_t'(DESKEW_SYMBOLS));

endmodule
