// =============================================================================
// apd_formal_lane.sv : formal harness of the LMS lane's saturation
// =============================================================================

module apd_formal_lane
  import apd_pkg::*;
#(
    parameter int COEF_W = 12
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_en,
    input logic                         i_wr_gate,
    input lms_coef_t                    i_rd_coef,
    input logic                         i_upd,
    input logic signed [LMS_ERR_W-1:0]  i_err_scaled,
    input regq_t                        i_regr,
    input logic        [  DITHER_W-1:0] i_dither,
    input logic                         i_leak,
    input logic                         i_acc_wr,
    input lms_coef_t                    i_acc_wdata
);

  localparam longint COEF_MAX = (64'sd1 <<< (COEF_W - 1)) - 64'sd1;
  localparam longint COEF_MIN = -(64'sd1 <<< (COEF_W - 1));

  // ===========================================================================
  // Environment: stored values in range, odd regressor codes, and the step's
  // multiples of e_m as the engine broadcasts them
  // ===========================================================================
  logic      started_r = 1'b0;
  lms_step_t step;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign step[0] = LMS_TERM_W'(i_err_scaled);
  assign step[1] = LMS_TERM_W'(i_err_scaled) * 3;
  assign step[2] = LMS_TERM_W'(i_err_scaled) * 5;
  assign step[3] = LMS_TERM_W'(i_err_scaled) * 7;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (longint'(i_rd_coef) <= COEF_MAX && longint'(i_rd_coef) >= COEF_MIN);
    assume (longint'(i_acc_wdata) <= COEF_MAX && longint'(i_acc_wdata) >= COEF_MIN);
    if (i_upd) assume (i_regr[0]);
    // the engine opens the write gate in enabled cycles only
    if (i_wr_gate) assume (i_en);
  end

  lms_coef_t wr_coef;
  logic      wr_en;
  logic      sat;

  apd_lms_lane u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_wr_gate   (i_wr_gate),
      .i_rd_coef   (i_rd_coef),
      .i_upd       (i_upd),
      .i_step      (step),
      .i_regr      (i_regr),
      .i_dither    (i_dither),
      .i_leak      (i_leak),
      .i_acc_wr    (i_acc_wr),
      .i_acc_wdata (i_acc_wdata),
      .i_force     (1'b0),
      .i_force_coef('0),
      .o_coef      (),
      .o_wr_en     (wr_en),
      .o_wr_coef   (wr_coef),
      .o_sat       (sat)
  );

  // ===========================================================================
  // Reference: the update of the specification, exact before the clamp
  // ===========================================================================
  // C is read in enabled cycle E, the lane updates in E + 1 with the error,
  // regressor, dither and leak flag of that cycle, and writes in E + 2.
  localparam int EXACT_W = 28;

  logic signed [EXACT_W-1:0] read_r;
  logic                      read_valid_r;
  logic signed [EXACT_W-1:0] exact;
  logic signed [EXACT_W-1:0] exact_r;
  logic                      update_r;

  // x_q e_m from shifts and adds, since the codes are odd levels
  logic signed [EXACT_W-1:0] err_wide;
  logic signed [EXACT_W-1:0] term;

  assign err_wide = EXACT_W'(i_err_scaled);

  always_comb begin
    unique case (i_regr)
      4'sd1, -4'sd1: term = err_wide;
      4'sd3, -4'sd3: term = (err_wide <<< 1) + err_wide;
      4'sd5, -4'sd5: term = (err_wide <<< 2) + err_wide;
      default:       term = (err_wide <<< 3) - err_wide;
    endcase
    if (i_regr[REGQ_W-1]) term = -term;
  end

  always_comb begin
    exact = read_r <<< LMS_FRAC;
    exact = exact + term;
    if (i_leak) exact = exact - (read_r <<< (LMS_FRAC - LMS_LEAK_SHIFT));
    exact = exact + EXACT_W'({1'b0, i_dither, 4'd0}) + EXACT_W'(8);
    exact = exact >>> LMS_FRAC;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      update_r     <= 1'b0;
    end else if (i_en) begin
      read_r       <= EXACT_W'(i_rd_coef);
      read_valid_r <= 1'b1;
      exact_r      <= exact;
      update_r     <= i_upd && !i_acc_wr && read_valid_r;
    end
  end

  function automatic logic signed [EXACT_W-1:0] clamp(input logic signed [EXACT_W-1:0] value);
    if (value > EXACT_W'(COEF_MAX)) return EXACT_W'(COEF_MAX);
    if (value < EXACT_W'(COEF_MIN)) return EXACT_W'(COEF_MIN);
    return value;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n && wr_en) begin
      // every write stays inside the stored width
      assert (longint'(wr_coef) <= COEF_MAX && longint'(wr_coef) >= COEF_MIN);
      // an update saturates to the limit on its own side and flags it
      if (update_r) begin
        assert (EXACT_W'(wr_coef) == clamp(exact_r));
        assert (sat == (exact_r != clamp(exact_r)));
      end
    end
  end

endmodule
