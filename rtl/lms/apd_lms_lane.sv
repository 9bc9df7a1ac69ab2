// =============================================================================
// apd_lms_lane.sv : one LMS update lane with its pipeline
// =============================================================================

module apd_lms_lane #(
    parameter int COEF_W = 20,
    parameter bit NEGATE = 1'b0,
    parameter bit FORCE  = 1'b0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_en,
    input  logic                                       i_wr_gate,
    // the bits above COEF_W repeat the sign
    /* verilator lint_off UNUSEDSIGNAL */
    input  apd_pkg::lms_coef_t                         i_rd_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_upd,
    input  apd_pkg::errq_t                             i_err,
    input  apd_pkg::regq_t                             i_regr,
    input  logic               [apd_pkg::DITHER_W-1:0] i_dither,
    input  logic               [ apd_pkg::SHIFT_W-1:0] i_mu,
    input  logic               [ apd_pkg::SHIFT_W-1:0] i_leak,
    input  logic                                       i_acc_wr,
    input  apd_pkg::lms_coef_t                         i_acc_wdata,
    // forced write of cycle E, used with FORCE only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                       i_force,
    input  apd_pkg::lms_coef_t                         i_force_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    output apd_pkg::lms_coef_t                         o_coef,
    output logic                                       o_wr_en,
    output apd_pkg::lms_coef_t                         o_wr_coef,
    output logic                                       o_sat
);
  import apd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  // The product e_q * x_q lies within +-1024 and fits PROD_W. For COEF_W of 12 or
  // more, the scaled coefficient with its dither, the step and the leak together
  // stay below 2^(COEF_W+8) in magnitude, which SUM_W holds.
  localparam int PROD_W = ERRQ_W + REGQ_W;
  localparam int STEP_W = PROD_W + DITHER_W;
  localparam int SCALED_W = COEF_W + DITHER_W;
  localparam int SUM_W = SCALED_W + 1;
  localparam int NEW_W = COEF_W + 1;

  localparam logic signed [COEF_W-1:0] COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam logic signed [COEF_W-1:0] COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};

  // ===========================================================================
  // Read cycle E: stored coefficient, or the forced value in its place
  // ===========================================================================
  logic signed [COEF_W-1:0] coef_nxt;
  logic signed [COEF_W-1:0] coef_r;
  logic                     force_r;

  // The forced value shares the coefficient register because a forced slot
  // discards the update. o_coef then holds the forced value, so an access read
  // of such a lane takes the stored value in cycle E.
  if (FORCE) begin : g_force
    localparam int HIGH_W = LMS_COEF_W - COEF_W + 1;
    logic [HIGH_W-1:0] force_high;
    logic              force_fits;

    assign force_high = i_force_coef[LMS_COEF_W-1:COEF_W-1];
    assign force_fits = force_high == '0 || force_high == '1;

    always_comb begin
      if (!i_force) coef_nxt = i_rd_coef[COEF_W-1:0];
      else if (force_fits) coef_nxt = i_force_coef[COEF_W-1:0];
      else if (i_force_coef[LMS_COEF_W-1]) coef_nxt = COEF_MIN;
      else coef_nxt = COEF_MAX;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) force_r <= 1'b0;
      else if (i_en) force_r <= i_force;
    end
  end else begin : g_no_force
    assign coef_nxt = i_rd_coef[COEF_W-1:0];
    assign force_r  = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (i_en) coef_r <= coef_nxt;
  end

  assign o_coef = LMS_COEF_W'(coef_r);

  // ===========================================================================
  // Cycle E+1: gradient, step, leak and dithered sum
  // ===========================================================================
  logic signed [    REGQ_W:0] regr_signed;
  logic signed [  PROD_W-1:0] gradient;
  logic signed [  STEP_W-1:0] gradient_scaled;
  logic signed [  STEP_W-1:0] step;
  logic signed [SCALED_W-1:0] coef_scaled;
  logic signed [SCALED_W-1:0] leak;
  logic signed [SCALED_W-1:0] coef_dither;
  logic signed [   SUM_W-1:0] sum;
  logic signed [   NEW_W-1:0] new_nxt;
  logic signed [   NEW_W-1:0] new_r;
  logic                       wr_nxt;
  logic                       wr_r;

  // sign of the class folded into the regressor
  assign regr_signed = NEGATE ? -(REGQ_W + 1)'(i_regr) : (REGQ_W + 1)'(i_regr);
  assign gradient = PROD_W'(i_err) * PROD_W'(regr_signed);
  assign gradient_scaled = {gradient, {DITHER_W{1'b0}}};
  assign step = gradient_scaled >>> i_mu;

  assign coef_scaled = {coef_r, {DITHER_W{1'b0}}};

  // kept out of a conditional operator, whose unsigned zero would make the shift logical
  always_comb begin
    if (i_leak == '0) leak = '0;
    else leak = coef_scaled >>> i_leak;
  end

  // C * 2^8 + d is the coefficient with the dither appended below it
  assign coef_dither = {coef_r, i_dither};
  assign sum = SUM_W'(coef_dither) + SUM_W'(step) - SUM_W'(leak);

  // an access write takes the slot over a forced write; both are inside the stored range
  always_comb begin
    if (i_acc_wr) new_nxt = NEW_W'($signed(i_acc_wdata[COEF_W-1:0]));
    else if (force_r) new_nxt = NEW_W'(coef_r);
    else new_nxt = sum[SUM_W-1:DITHER_W];
  end

  assign wr_nxt = i_upd | i_acc_wr | force_r;

  always_ff @(posedge i_clk) begin
    if (i_en) new_r <= new_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_r <= 1'b0;
    else if (i_en) wr_r <= wr_nxt;
  end

  // ===========================================================================
  // Cycle E+2: clamp and write port
  // ===========================================================================
  logic                     overflow;
  logic signed [COEF_W-1:0] clamped;

  assign overflow = new_r[NEW_W-1] != new_r[NEW_W-2];
  assign clamped = !overflow ? new_r[COEF_W-1:0] : new_r[NEW_W-1] ? COEF_MIN : COEF_MAX;

  assign o_wr_en = wr_r & i_wr_gate;
  assign o_wr_coef = LMS_COEF_W'(clamped);
  assign o_sat = o_wr_en & overflow;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (COEF_W < 12 || COEF_W > LMS_COEF_W) begin : g_bad_width
    $error("apd_lms_lane: COEF_W out of range");
  end

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |->
      longint'(sum) == longint'(coef_dither) + longint'(step) - longint'(leak));

  a_acc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_acc_wr |->
      i_acc_wdata == LMS_COEF_W'($signed(
      i_acc_wdata[COEF_W-1:0]
  )));

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> i_en);

  a_forced_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && force_r |->
      new_nxt[NEW_W-1] == new_nxt[NEW_W-2]);
endmodule
