// =============================================================================
// apd_lms_lane.sv : one LMS update lane with its pipeline
// =============================================================================

module apd_lms_lane #(
    parameter int                 COEF_W = 20,
    parameter bit                 NEGATE = 1'b0,
    parameter bit                 FORCE  = 1'b0,
    // the forced value is always zero, so i_force_coef is not read
    parameter bit                 FORCE_ZERO = 1'b0,
    parameter apd_pkg::lms_regr_e REGR   = apd_pkg::LMS_REGR_ODD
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
    // a lane for +1 and -1 takes e_m alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  apd_pkg::lms_step_t                         i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  apd_pkg::regq_t                             i_regr,
    input  logic               [apd_pkg::DITHER_W-1:0] i_dither,
    input  logic                                       i_leak,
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
  // The sum C 2^12 + t - k + 16 d + 8 stays below 2^(COEF_W+12) in magnitude
  // for COEF_W of 12 or more, because abs(t) is below 2^22.
  localparam int SUM_W = COEF_W + LMS_FRAC + 1;
  localparam int NEW_W = COEF_W + 1;
  localparam int ROUND_W = LMS_FRAC - DITHER_W;
  localparam logic [ROUND_W-1:0] ROUND = ROUND_W'(1) << (ROUND_W - 1);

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
    if (FORCE_ZERO) begin : g_zero
      assign coef_nxt = i_force ? '0 : i_rd_coef[COEF_W-1:0];

      a_force_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_force |-> i_force_coef == '0);
    end else begin : g_value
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
  // Cycle E+1: term, leak and rounded sum
  // ===========================================================================
  logic                      update_on;
  logic                      leak_on;
  logic                      negative;
  lms_term_t                 product;
  lms_term_t                 term;
  logic signed [  SUM_W-1:0] leak;
  logic        [  SUM_W-1:0] base;
  logic        [  SUM_W-1:0] partial;
  logic        [  SUM_W-1:0] majority;
  logic        [ROUND_W-1:0] round;
  // the fraction bits of the sum only carry into the new value
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  NEW_W-1:0] new_nxt;
  logic signed [  NEW_W-1:0] new_r;
  logic                      wr_nxt;
  logic                      wr_r;

  // A forced slot adds no term and no leak, so the sum returns the forced
  // value and no multiplexer is needed for it.
  assign update_on = !force_r;
  assign leak_on   = i_leak & update_on;

  // sign of the class folded into the regressor sign
  assign negative  = (i_regr[REGQ_W-1] ^ NEGATE) & update_on;

  // abs(x_q) e_m from the broadcast multiples, selected by AND-OR with a
  // one-hot select, which maps to about two thirds of a multiplexer tree
  if (REGR == LMS_REGR_SIGN) begin : g_sign
    assign product = i_step[0] & {LMS_TERM_W{update_on}};
  end else if (REGR == LMS_REGR_ODD) begin : g_odd
    // 2j + 1 carries j in bits 2:1, and -(2j + 1) carries its complement
    logic [              1:0] index;
    logic [LMS_MULTIPLES-1:0] select;

    assign index  = i_regr[2:1] ^ {2{i_regr[REGQ_W-1]}};
    assign select = update_on ? LMS_MULTIPLES'(1) << index : '0;

    always_comb begin
      product = '0;
      for (int multiple = 0; multiple < LMS_MULTIPLES; multiple++) begin
        product |= i_step[multiple] & {LMS_TERM_W{select[multiple]}};
      end
    end
  end else begin : g_any
    localparam int LEVELS = 2 ** (REGQ_W - 1);
    logic      [REGQ_W-2:0] level;
    logic      [LEVELS-1:0] select;
    lms_term_t [LEVELS-1:0] level_term;

    assign level = i_regr[REGQ_W-1] ? (REGQ_W - 1)'(-i_regr) : i_regr[REGQ_W-2:0];
    assign select = update_on ? LEVELS'(1) << level : '0;

    // 0 to 7 e_m, the even ones shifted from the odd ones
    assign level_term[0] = '0;
    assign level_term[1] = i_step[0];
    assign level_term[2] = i_step[0] <<< 1;
    assign level_term[3] = i_step[1];
    assign level_term[4] = i_step[0] <<< 2;
    assign level_term[5] = i_step[2];
    assign level_term[6] = i_step[1] <<< 1;
    assign level_term[7] = i_step[3];

    always_comb begin
      product = '0;
      for (int index = 1; index < LEVELS; index++) begin
        product |= level_term[index] & {LMS_TERM_W{select[index]}};
      end
    end
  end

  assign term = negative ? ~product : product;

  always_comb begin
    if (leak_on) leak = ~(SUM_W'(coef_r) <<< (LMS_FRAC - LMS_LEAK_SHIFT));
    else leak = '0;
  end

  // The negated term and the leak enter as one's complements. Both increments
  // go into the rounding bits below the dither, which hold 8 and cannot carry
  // out. The carry-save stage is written out, because the mapping of a
  // three-operand add came out larger.
  assign round    = ROUND + ROUND_W'(leak_on) + ROUND_W'(negative);
  assign base     = SUM_W'($signed({coef_r, i_dither, round}));
  assign partial  = base ^ SUM_W'(term) ^ leak;
  assign majority = (base & SUM_W'(term)) | (base & leak) | (SUM_W'(term) & leak);
  assign sum      = partial + (majority << 1);

  // an access write takes the slot over a forced write; both are inside the stored range
  always_comb begin
    if (i_acc_wr) new_nxt = NEW_W'($signed(i_acc_wdata[COEF_W-1:0]));
    else new_nxt = sum[SUM_W-1:LMS_FRAC];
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
  if (LMS_LEAK_SHIFT > LMS_FRAC || ROUND_W < 3) begin : g_bad_fraction
    $error("apd_lms_lane: the leak and the carries must fit the update fraction");
  end

  // exact update of cycle E+1, held for the saturation check of E+2
  longint exact_nxt;
  longint exact_r;
  logic   upd_slot_r;

  always_comb begin
    exact_nxt = longint'(coef_r) * (64'sd1 <<< LMS_FRAC);
    exact_nxt += (NEGATE ? -64'sd1 : 64'sd1) * longint'(i_regr) * longint'(i_step[0]);
    if (i_leak) exact_nxt -= longint'(coef_r) * (64'sd1 <<< (LMS_FRAC - LMS_LEAK_SHIFT));
    exact_nxt += 64'sd16 * longint'({1'b0, i_dither}) + 64'sd8;
    exact_nxt = exact_nxt >>> LMS_FRAC;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_slot_r <= 1'b0;
    else if (i_en) upd_slot_r <= i_upd && !i_acc_wr && !force_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_en) exact_r <= exact_nxt;
  end

  function automatic longint clamp_coef(input longint value);
    if (value > longint'(COEF_MAX)) return longint'(COEF_MAX);
    if (value < longint'(COEF_MIN)) return longint'(COEF_MIN);
    return value;
  endfunction

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_upd && !force_r |->
      longint'($signed(
      sum[SUM_W-1:LMS_FRAC]
  )) == exact_nxt);

  a_forced_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && force_r && !i_acc_wr |->
      new_nxt == NEW_W'(coef_r));

  a_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en && upd_slot_r |->
      longint'(clamped) == clamp_coef(
      exact_r
  ) && o_sat == (exact_r != clamp_coef(
      exact_r
  )));

  a_regressor_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_upd |->
      (REGR == LMS_REGR_ODD && i_regr[0]) ||
      (REGR == LMS_REGR_SIGN && (i_regr == 4'sd1 || i_regr == -4'sd1)) ||
      (REGR == LMS_REGR_ANY && i_regr != -4'sd8));

  a_acc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_acc_wr |->
      i_acc_wdata == LMS_COEF_W'($signed(
      i_acc_wdata[COEF_W-1:0]
  )));

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> i_en);
endmodule
