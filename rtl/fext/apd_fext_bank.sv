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
    // deskew that the next enabled cycle will hold
    input  logic      [NUM_PAIRS-1:0][   DESKEW_W-1:0]                             i_deskew_nxt,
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
  localparam int PROD_W = FEXT_COEF_W + FEXT_DEC_W;
  localparam int PATH_W = PROD_W + $clog2(FEXT_TAPS);
  localparam int SUM_W = PROD_W + $clog2(OTHER_PAIRS * FEXT_TAPS);
  localparam int OUT_W = SUM_W - FEXT_DROP;
  localparam int LINE_CYCLES = FEXT_LINE / LANES;
  localparam int DESKEW_SYMBOLS = LANES * DESKEW_MAX;

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 <<< (FEXT_DROP - 1));

  typedef logic signed [FEXT_DEC_W-1:0] dec_t;
  typedef logic signed [PATH_W-1:0] path_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [DESKEW_W-1:0] deskew_t;

  function automatic int disturber(input int victim, input int j);
    return (j < victim) ? j : j + 1;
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
  // Path offsets
  // ===========================================================================
  deskew_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0] offset;
  deskew_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0] offset_nxt;

  always_comb begin
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        offset[victim][j] = (i_deskew[victim] < i_deskew[disturber(victim, j)]) ? i_deskew[victim] :
            i_deskew[disturber(victim, j)];
        offset_nxt[victim][j] = (i_deskew_nxt[victim] < i_deskew_nxt[disturber(victim, j)]) ?
            i_deskew_nxt[victim] : i_deskew_nxt[disturber(victim, j)];
      end
    end
  end

  // ===========================================================================
  // Paths
  // ===========================================================================
  path_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] path_sum_r;

  for (genvar victim = 0; victim < NUM_PAIRS; victim++) begin : g_victim
    for (genvar j = 0; j < OTHER_PAIRS; j++) begin : g_path
      apd_fext_path #(
          .PATH_W(PATH_W)
      ) u_path (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_en          (i_en),
          .i_age         (age[disturber(victim, j)]),
          .i_offset      (offset[victim][j]),
          .i_offset_nxt  (offset_nxt[victim][j]),
          .o_path_sum    (path_sum_r[victim][j]),
          .i_lms_rd_phase(i_lms_rd_phase),
          .i_lms_wr_phase(i_lms_wr_phase),
          .o_lms_rd_coef (o_lms_rd_coef[victim][j]),
          .i_lms_wr_en   (i_lms_wr_en[victim][j]),
          .i_lms_wr_coef (i_lms_wr_coef[victim][j]),
          .o_lms_regr    (o_lms_regr[victim][j])
      );
    end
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
          total[victim][lane] += sum_t'($signed(path_sum_r[victim][j][lane]));
        end
        o_fext[victim][lane] = OUT_W'(total[victim][lane] >>> FEXT_DROP);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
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
