// =============================================================================
// apd_fext_bank.sv : FEXT canceller paths between the four pairs
// =============================================================================

module apd_fext_bank
  import apd_pkg::*;
(
    input  logic                                                                   i_clk,
    input  logic                                                                   i_rst_n,
    input  logic                                                                   i_en,
    // tentative register and deskew of every pair
    input  logic      [NUM_PAIRS-1:0][      LANES-1:0][            FEXT_DEC_W-1:0] i_dec,
    input  logic      [NUM_PAIRS-1:0]                                              i_pam16,
    input  logic      [NUM_PAIRS-1:0]                                              i_clip_active,
    input  logic      [NUM_PAIRS-1:0][   DESKEW_W-1:0]                             i_deskew,
    // F of each victim lane, FEXT_COEF_W + FEXT_DEC_W + 2 bits
    output logic      [NUM_PAIRS-1:0][      LANES-1:0][FEXT_COEF_W+FEXT_DEC_W+1:0] o_fext,
    // LMS lanes (victim, j-th disturber, parity)
    input  logic      [  PHASE_W-1:0]                                              i_lms_rd_phase,
    input  logic      [  PHASE_W-1:0]                                              i_lms_wr_phase,
    output lms_coef_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][                 LANES-1:0] o_lms_rd_coef,
    input  logic      [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][                 LANES-1:0] i_lms_wr_en,
    input  lms_coef_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][                 LANES-1:0] i_lms_wr_coef,
    output regq_t     [NUM_PAIRS-1:0][OTHER_PAIRS-1:0]                             o_lms_regr
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int STORED_W = FEXT_COEF_W + COEF_XFRAC;
  localparam int PROD_W = FEXT_COEF_W + FEXT_DEC_W;
  localparam int PATH_W = PROD_W + $clog2(FEXT_TAPS);
  localparam int SUM_W = PROD_W + $clog2(OTHER_PAIRS * FEXT_TAPS);
  localparam int OUT_W = SUM_W - FEXT_DROP;
  localparam int LINE_CYCLES = FEXT_LINE / LANES;
  localparam int DESKEW_SYMBOLS = LANES * DESKEW_MAX;

  // a product window reaches ages m to m + FEXT_TAPS for m = min(d_p, d_q)
  localparam int WINDOW = FEXT_TAPS + 1;
  // lane (j, par) at phase p takes age 7 - par + k + m with k = 2p + par
  localparam int REGR_AGE = 7;
  localparam int REGR_SPAN = LANES * FRAME_CYCLES - 1 + DESKEW_SYMBOLS;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 <<< (FEXT_DROP - 1));
  localparam regq_t REGQ_MAX = 4'sd7;

  typedef logic signed [FEXT_DEC_W-1:0] dec_t;
  typedef logic signed [FEXT_COEF_W-1:0] coef_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [DESKEW_W-1:0] deskew_t;

  function automatic int disturber(input int victim, input int j);
    return (j < victim) ? j : j + 1;
  endfunction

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
  // Decision lines
  // ===========================================================================
  // age[q][a] is the entry of age a in pair q's line. The registered part is
  // not reset, because the flush shifts zeros through it while the slicer is
  // off.
  dec_t [NUM_PAIRS-1:0][LANES-1:0] enter;
  dec_t [NUM_PAIRS-1:0][LINE_CYCLES-2:0][LANES-1:0] line_r;
  dec_t [NUM_PAIRS-1:0][FEXT_LINE-1:0] age;

  always_comb begin
    for (int q = 0; q < NUM_PAIRS; q++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        enter[q][lane] = (i_pam16[q] && !i_clip_active[q]) ? dec_t'(i_dec[q][lane]) : '0;
        age[q][1-lane] = enter[q][lane];
        for (int j = 0; j < LINE_CYCLES - 1; j++) begin
          age[q][2*j+3-lane] = line_r[q][j][lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int q = 0; q < NUM_PAIRS; q++) begin
        line_r[q] <= {line_r[q][LINE_CYCLES-3:0], enter[q]};
      end
    end
  end

  // ===========================================================================
  // Coefficients and lane access
  // ===========================================================================
  logic signed [STORED_W-1:0] coef_r[NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];
  coef_t                      coef  [NUM_PAIRS][OTHER_PAIRS][FEXT_TAPS];

  for (genvar victim = 0; victim < NUM_PAIRS; victim++) begin : g_coef_victim
    for (genvar j = 0; j < OTHER_PAIRS; j++) begin : g_coef_path
      for (genvar tap = 0; tap < FEXT_TAPS; tap++) begin : g_coef_tap
        localparam logic [PHASE_W-1:0] PHASE = PHASE_W'(tap / 2);
        localparam int PAR = tap % 2;

        logic write;

        assign write = i_lms_wr_en[victim][j][PAR] && i_lms_wr_phase == PHASE;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            coef_r[victim][j][tap] <= '0;
          end else if (write) begin
            coef_r[victim][j][tap] <= i_lms_wr_coef[victim][j][PAR][STORED_W-1:0];
          end
        end

        assign coef[victim][j][tap] = coef_t'(coef_r[victim][j][tap] >>> COEF_XFRAC);
      end
    end
  end

  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        for (int par = 0; par < LANES; par++) begin
          o_lms_rd_coef[victim][j][par] = '0;
          for (int index = 0; index < FRAME_CYCLES; index++) begin
            if (i_lms_rd_phase == PHASE_W'(index)) begin
              o_lms_rd_coef[victim][j][par] = LMS_COEF_W'(coef_r[victim][j][2*index+par]);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Path offsets
  // ===========================================================================
  deskew_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0] offset;

  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        offset[victim][j] = (i_deskew[victim] < i_deskew[disturber(victim, j)]) ? i_deskew[victim] :
            i_deskew[disturber(victim, j)];
      end
    end
  end

  // ===========================================================================
  // Product cycle: windows, products and path sums
  // ===========================================================================
  // The 48-term sum is cut after the path sums of 16 products, so the
  // registered stage adds three terms before the slicer subtracts F.
  dec_t  [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][     WINDOW-1:0] window;
  path_t [NUM_PAIRS-1:0][      LANES-1:0][OTHER_PAIRS-1:0] path_sum;
  path_t [NUM_PAIRS-1:0][      LANES-1:0][OTHER_PAIRS-1:0] path_sum_r;

  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        for (int index = 0; index < WINDOW; index++) begin
          window[victim][j][index] = '0;
          for (int shift = 0; shift <= DESKEW_SYMBOLS; shift++) begin
            if (offset[victim][j] == deskew_t'(shift)) begin
              window[victim][j][index] = age[disturber(victim, j)][shift+index];
            end
          end
        end
      end
    end
  end

  // tap k of lane l multiplies age 1 - l + k + m
  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int j = 0; j < OTHER_PAIRS; j++) begin
          path_sum[victim][lane][j] = '0;
          for (int tap = 0; tap < FEXT_TAPS; tap++) begin
            path_sum[victim][lane][j] += path_t'(coef[victim][j][tap]) *
                path_t'($signed(window[victim][j][1-lane+tap]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) path_sum_r <= path_sum;
  end

  // ===========================================================================
  // Replica of each victim lane
  // ===========================================================================
  sum_t [NUM_PAIRS-1:0][LANES-1:0] total;

  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        total[victim][lane] = ROUND;
        for (int j = 0; j < OTHER_PAIRS; j++) begin
          total[victim][lane] += sum_t'($signed(path_sum_r[victim][lane][j]));
        end
        o_fext[victim][lane] = OUT_W'(total[victim][lane] >>> FEXT_DROP);
      end
    end
  end

  // ===========================================================================
  // LMS regressors
  // ===========================================================================
  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        o_lms_regr[victim][j] = '0;
        for (int index = 0; index < REGR_SPAN; index++) begin
          if ({1'b0, i_lms_rd_phase, 1'b0} + 5'(offset[victim][j]) == 5'(index)) begin
            o_lms_regr[victim][j] = regr_code(age[disturber(victim, j)][REGR_AGE+index]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (REGR_AGE + REGR_SPAN > FEXT_LINE || 1 + FEXT_TAPS + DESKEW_SYMBOLS > FEXT_LINE)
  begin : g_bad_line
    $error("apd_fext_bank: FEXT_LINE is too short for the deskew range");
  end
  if (OUT_W != FEXT_COEF_W + FEXT_DEC_W + 2) begin : g_bad_out
    $error("apd_fext_bank: output width differs from the port");
  end

  a_deskew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en |-> i_deskew[0] <= deskew_t'(DESKEW_SYMBOLS) && i_deskew[1] <= deskew_t'(DESKEW_SYMBOLS)
      && i_deskew[2] <= deskew_t'(DESKEW_SYMBOLS) && i_deskew[3] <= deskew_t'(DESKEW_SYMBOLS));

  for (genvar q = 0; q < NUM_PAIRS; q++) begin : g_check
    a_decision_odd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_en && i_pam16[q] |-> i_dec[q][0][0] && i_dec[q][1][0]);

    a_entry_zero_outside_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pam16[q] |-> enter[q] == '0);
  end

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> i_en);

endmodule
