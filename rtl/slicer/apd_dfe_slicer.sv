// =============================================================================
// apd_dfe_slicer.sv : tentative slicer and training DFE of one pair
// =============================================================================

module apd_dfe_slicer #(
    parameter int HIST_CYCLES = apd_pkg::DFE_TAPS / apd_pkg::LANES - 2
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_en,
    input  logic               [ apd_pkg::PHASE_W-1:0]                          i_phi,
    input  logic                                                                i_on,
    input  logic                                                                i_pam16,
    input  apd_pkg::eq_t       [                  1:0]                          i_y,
    input  logic               [      HIST_CYCLES-1:0][                    1:0] i_dec_hist,
    input  logic               [                  1:0]                          i_train_dec,
    input  logic                                                                i_next_force,
    input  logic                                                                i_next_ref,
    output apd_pkg::eq_t       [                  1:0]                          o_u,
    output logic               [                  1:0]                          o_on,
    output logic               [                  1:0]                          o_pam16,
    output apd_pkg::regq_t     [                  1:0]                          o_regr,
    input  logic               [ apd_pkg::PHASE_W-1:0]                          i_lms_rd_phase,
    input  logic               [ apd_pkg::PHASE_W-1:0]                          i_lms_wr_phase,
    output apd_pkg::lms_coef_t [                  1:0]                          o_lms_rd_coef,
    input  logic               [                  1:0]                          i_lms_wr_en,
    input  apd_pkg::lms_coef_t [                  1:0]                          i_lms_wr_coef,
    output logic               [apd_pkg::DFE_TAPS-1:0][apd_pkg::DFE_COEF_W-1:0] o_taps
);

  import apd_pkg::*;

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int STORE_W = DFE_COEF_W + COEF_XFRAC;
  localparam int TAP_IDX_W = $clog2(DFE_TAPS);

  // older decisions summed a cycle ahead: d[n0-3] .. d[n0-16] of lane 0
  localparam int TAIL_DECISIONS = DFE_TAPS - 2;

  // tail sums hold at most 14 terms of magnitude 2^13, candidates all 16 plus y
  localparam int TAIL_W = DFE_COEF_W + TAP_IDX_W;
  localparam int HEAD_W = DFE_COEF_W + 2;
  localparam int CAND_W = TAIL_W + 1;

  localparam logic signed [EQ_W-1:0] EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam logic signed [EQ_W-1:0] EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};

  localparam regq_t REGQ_PLUS = 4'sd1;
  localparam regq_t REGQ_MINUS = -4'sd1;

  typedef logic signed [STORE_W-1:0] store_t;
  typedef logic signed [DFE_COEF_W-1:0] dfe_coef_t;
  typedef logic signed [TAIL_W-1:0] tail_t;
  typedef logic signed [HEAD_W-1:0] head_t;
  typedef logic signed [CAND_W-1:0] cand_t;

  function automatic tail_t feedback(input logic dec, input dfe_coef_t tap);
    return dec ? tail_t'(tap) : -tail_t'(tap);
  endfunction

  function automatic eq_t sat_eq(input cand_t value);
    if (value > cand_t'(EQ_MAX)) return EQ_MAX;
    if (value < cand_t'(EQ_MIN)) return EQ_MIN;
    return value[EQ_W-1:0];
  endfunction

  // ===========================================================================
  // Coefficients
  // ===========================================================================
  // stored at position r = k mod 16, so tap 16 sits at r = 0
  store_t [DFE_TAPS-1:0] coef_r;
  dfe_coef_t [DFE_TAPS-1:0] tap_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r <= '0;
    end else begin
      for (int par = 0; par < LANES; par++) begin
        if (i_lms_wr_en[par]) begin
          coef_r[{i_lms_wr_phase, 1'(par)}] <= i_lms_wr_coef[par][STORE_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int par = 0; par < LANES; par++) begin
      o_lms_rd_coef[par] = LMS_COEF_W'(coef_r[{i_lms_rd_phase, 1'(par)}]);
    end
  end

  // tap_b[k-1] is b_k
  always_comb begin
    for (int k = 1; k <= DFE_TAPS; k++) begin
      tap_b[k-1] = DFE_COEF_W'(coef_r[k%DFE_TAPS] >>> COEF_XFRAC);
    end
  end

  assign o_taps = tap_b;

  // ===========================================================================
  // Tentative register
  // ===========================================================================
  eq_t  [1:0] tent_u_r;
  eq_t  [1:0] tent_u_nxt;
  logic [1:0] tent_on_r;
  logic [1:0] tent_pam16_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      tent_u_r <= tent_u_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tent_on_r    <= '0;
      tent_pam16_r <= '0;
    end else if (i_en) begin
      tent_on_r    <= {LANES{i_on}};
      tent_pam16_r <= {LANES{i_pam16}};
    end
  end

  assign o_u     = tent_u_r;
  assign o_on    = tent_on_r;
  assign o_pam16 = tent_pam16_r;

  // ===========================================================================
  // Feedback a cycle ahead
  // ===========================================================================
  // The sums use the taps held in this cycle and the decisions older than the
  // two in the tentative register, so the symbols decided next cycle see taps
  // that are one enabled cycle old.
  logic [TAIL_DECISIONS-1:0] dec_seq;
  tail_t [1:0] tail_nxt;
  tail_t [1:0] tail_r;
  head_t [1:0] head0_nxt;
  head_t [1:0] head0_r;
  head_t [3:0] head1_nxt;
  head_t [3:0] head1_r;

  // newest first: dec_seq[i] = t[n0 - 3 - i] for the next lane 0 symbol n0,
  // where t is the training decision that replaces d once the reference locks
  always_comb begin
    dec_seq[0] = i_train_dec[1];
    dec_seq[1] = i_train_dec[0];
    for (int j = 0; j < HIST_CYCLES; j++) begin
      dec_seq[2*j+2] = i_dec_hist[j][1];
      dec_seq[2*j+3] = i_dec_hist[j][0];
    end
  end

  // taps 3 to 16 for lane 0, 4 to 16 for lane 1
  always_comb begin
    tail_nxt = '0;
    for (int k = 3; k <= DFE_TAPS; k++) begin
      tail_nxt[0] = tail_nxt[0] + feedback(dec_seq[k-3], tap_b[k-1]);
    end
    for (int k = 4; k <= DFE_TAPS; k++) begin
      tail_nxt[1] = tail_nxt[1] + feedback(dec_seq[k-4], tap_b[k-1]);
    end
  end

  // head terms with d[n-1] = +1, indexed by the signs of the older speculated taps
  always_comb begin
    for (int s2 = 0; s2 < 2; s2++) begin
      head0_nxt[s2] = head_t'(tap_b[0]) + (s2 != 0 ? head_t'(tap_b[1]) : -head_t'(tap_b[1]));
      for (int s3 = 0; s3 < 2; s3++) begin
        head1_nxt[2*s2+s3] = head0_nxt[s2] + (s3 != 0 ? head_t'(tap_b[2]) : -head_t'(tap_b[2]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      tail_r  <= tail_nxt;
      head0_r <= head0_nxt;
      head1_r <= head1_nxt;
    end
  end

  // ===========================================================================
  // Speculative decisions
  // ===========================================================================
  // Lane 0 speculates on d[n0-1] and d[n0-2] from the tentative register, lane
  // 1 on the same two and the new lane 0 decision. A negative d[n-1] takes the
  // head term of the opposite signs, negated. A locked reference knows the new
  // lane 0 symbol ahead of the compare and forces the lane 1 select.
  logic [1:0] spec_idx;
  cand_t [3:0] cand0;
  cand_t [3:0] cand1_pos;
  cand_t [3:0] cand1_neg;
  cand_t pick0;
  cand_t pick1_pos;
  cand_t pick1_neg;
  cand_t pick1;
  logic dec0;
  logic sel1;

  always_comb begin
    for (int idx = 0; idx < 4; idx++) begin
      if (idx >= 2) begin
        cand0[idx] = cand_t'(i_y[0]) - cand_t'(tail_r[0]) - cand_t'(head0_r[idx%2]);
      end else begin
        cand0[idx] = cand_t'(i_y[0]) - cand_t'(tail_r[0]) + cand_t'(head0_r[1-idx%2]);
      end
      cand1_pos[idx] = cand_t'(i_y[1]) - cand_t'(tail_r[1]) - cand_t'(head1_r[idx]);
      cand1_neg[idx] = cand_t'(i_y[1]) - cand_t'(tail_r[1]) + cand_t'(head1_r[3-idx]);
    end
  end

  assign spec_idx      = i_train_dec;
  assign pick0         = cand0[spec_idx];
  assign dec0          = ~pick0[CAND_W-1];
  assign sel1          = i_next_force ? i_next_ref : dec0;
  assign pick1_pos     = cand1_pos[spec_idx];
  assign pick1_neg     = cand1_neg[spec_idx];
  assign pick1         = sel1 ? pick1_pos : pick1_neg;

  // data mode passes y, so its decision is the sign of y
  assign tent_u_nxt[0] = i_pam16 ? i_y[0] : sat_eq(pick0);
  assign tent_u_nxt[1] = i_pam16 ? i_y[1] : sat_eq(pick1);

  // ===========================================================================
  // LMS regressors
  // ===========================================================================
  // regr_hold_r takes d[16F] at phase 0 of frame F and keeps it until phase 0
  // of frame F + 1, where it is still d[16F] for tap 16
  logic regr_hold_r;
  logic regr_load;

  assign regr_load = i_en && i_phi == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regr_hold_r <= 1'b1;
    end else if (regr_load) begin
      regr_hold_r <= i_train_dec[0];
    end
  end

  assign o_regr[0] = regr_hold_r ? REGQ_PLUS : REGQ_MINUS;
  assign o_regr[1] = (i_phi == '0 ? i_train_dec[0] : regr_hold_r) ? REGQ_PLUS : REGQ_MINUS;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (HIST_CYCLES != DFE_TAPS / LANES - 2) begin : g_bad_hist
    $error("HIST_CYCLES must cover taps 3 to 16");
  end

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_lms_wr_en) |-> i_en);

  a_pam16_is_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tent_pam16_r & ~tent_on_r) == '0);

  a_coef_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|i_lms_wr_en) |=> $stable(coef_r));

  a_regr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !regr_load |=> $stable(regr_hold_r));

  a_force_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next_force |-> i_on && !i_pam16);

endmodule
