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
  // Reference: the read value and the largest step of the specification
  // ===========================================================================
  // C is read in enabled cycle E, the lane updates in E + 1 and writes in
  // E + 2. With |x_q| <= 7, |e_m| <= 2^19, the leak term below half an LSB and
  // the dither and rounding below one LSB, an update moves C by at most
  // MAX_STEP, while a wrap at the stored width would move it by more than
  // 2^COEF_W - MAX_STEP.
  localparam longint MAX_STEP = 64'sd898;

  lms_coef_t read_r;
  logic      read_valid_r;
  lms_coef_t before_r;
  logic      update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      update_r     <= 1'b0;
    end else if (i_en) begin
      read_r       <= i_rd_coef;
      read_valid_r <= 1'b1;
      before_r     <= read_r;
      update_r     <= i_upd && !i_acc_wr && read_valid_r;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n && wr_en) begin
      // every write stays inside the stored width
      assert (longint'(wr_coef) <= COEF_MAX && longint'(wr_coef) >= COEF_MIN);
      if (update_r) begin
        // an update never wraps, and a saturated one sits at a limit
        assert (longint'(wr_coef) - longint'(before_r) <= MAX_STEP &&
                longint'(before_r) - longint'(wr_coef) <= MAX_STEP);
        if (sat) assert (longint'(wr_coef) == COEF_MAX || longint'(wr_coef) == COEF_MIN);
      end
    end
  end

endmodule
