// =============================================================================
// apd_lms_scale.sv : step-scaled LMS error and its odd multiples
// =============================================================================

module apd_lms_scale #(
    parameter bit MULTIPLES = 1'b1,
    parameter bit GATED     = 1'b0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_en,
    input  apd_pkg::errq_t                            i_err,
    input  logic               [apd_pkg::SHIFT_W-1:0] i_shift,
    // with GATED: the shift added by the gate in cycle E, and in E+1 the gate
    // of E
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                 3:0] i_gate_shift,
    input  logic                                      i_gate,
    /* verilator lint_on UNUSEDSIGNAL */
    output apd_pkg::lms_step_t                        o_step
);
  import apd_pkg::*;

  // ===========================================================================
  // Read cycle E: step shift
  // ===========================================================================
  logic signed [LMS_ERR_W-1:0] err_frac;
  logic signed [LMS_ERR_W-1:0] err_scaled;
  logic signed [LMS_ERR_W-1:0] err_scaled_r;

  assign err_frac   = {i_err, {LMS_FRAC{1'b0}}};
  assign err_scaled = err_frac >>> i_shift;

  always_ff @(posedge i_clk) begin
    if (i_en) err_scaled_r <= err_scaled;
  end

  // The gate of cycle E is a registered compare, so both shifts are kept and
  // the choice is made in E+1 rather than in front of the shifter.
  logic signed [LMS_ERR_W-1:0] err_used;

  if (GATED) begin : g_gated
    logic        [    SHIFT_W:0] gated_sum;
    logic        [  SHIFT_W-1:0] gated_shift;
    logic signed [LMS_ERR_W-1:0] err_gated_r;

    assign gated_sum   = {1'b0, i_shift} + (SHIFT_W + 1)'(i_gate_shift);
    assign gated_shift = gated_sum[SHIFT_W] ? '1 : gated_sum[SHIFT_W-1:0];

    always_ff @(posedge i_clk) begin
      if (i_en) err_gated_r <= err_frac >>> gated_shift;
    end

    assign err_used = i_gate ? err_gated_r : err_scaled_r;
  end else begin : g_plain
    assign err_used = err_scaled_r;
  end

  // ===========================================================================
  // Cycle E+1: multiples
  // ===========================================================================
  // The multiples are formed after the register, which holds 20 bits in place
  // of 88, and the lane path still meets 2.5 ns with the adder in front of it.
  lms_term_t times1;

  assign times1 = LMS_TERM_W'(err_used);

  always_comb begin
    o_step[0] = times1;
    if (MULTIPLES) begin
      o_step[1] = times1 + (times1 <<< 1);
      o_step[2] = times1 + (times1 <<< 2);
      o_step[3] = (times1 <<< 3) - times1;
    end else begin
      o_step[1] = '0;
      o_step[2] = '0;
      o_step[3] = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_multiples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && MULTIPLES |->
      o_step[1] == 3 * times1 && o_step[2] == 5 * times1 && o_step[3] == 7 * times1);
endmodule
