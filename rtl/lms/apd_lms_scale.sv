// =============================================================================
// apd_lms_scale.sv : step-scaled LMS error and its odd multiples
// =============================================================================

module apd_lms_scale #(
    parameter bit MULTIPLES = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_en,
    input  apd_pkg::errq_t                     i_err,
    input  logic           [apd_pkg::SHIFT_W-1:0] i_shift,
    output apd_pkg::lms_step_t                 o_step
);
  import apd_pkg::*;

  // ===========================================================================
  // Read cycle E: step shift and multiples
  // ===========================================================================
  logic signed [LMS_ERR_W-1:0] err_frac;
  logic signed [LMS_ERR_W-1:0] err_scaled;
  lms_term_t                   times1;
  lms_step_t                   step_nxt;
  lms_step_t                   step_r;

  assign err_frac   = {i_err, {LMS_FRAC{1'b0}}};
  assign err_scaled = err_frac >>> i_shift;
  assign times1     = LMS_TERM_W'(err_scaled);

  always_comb begin
    step_nxt[0] = times1;
    if (MULTIPLES) begin
      step_nxt[1] = times1 + (times1 <<< 1);
      step_nxt[2] = times1 + (times1 <<< 2);
      step_nxt[3] = (times1 <<< 3) - times1;
    end else begin
      step_nxt[1] = '0;
      step_nxt[2] = '0;
      step_nxt[3] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) step_r <= step_nxt;
  end

  assign o_step = step_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_multiples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && MULTIPLES |->
      step_nxt[1] == 3 * times1 && step_nxt[2] == 5 * times1 && step_nxt[3] == 7 * times1);
endmodule
