// =============================================================================
// apd_cover_lane.sv : LMS saturation cover point of one lane
// =============================================================================

module apd_cover_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sat,
    input logic i_low
);

  // counts from every lane are summed under one name in the coverage data
  covergroup cg_c9_lms @(posedge i_clk);
    lms_upper: coverpoint (i_sat && !i_low) iff (i_rst_n) {bins hit = {1'b1};}
    lms_lower: coverpoint (i_sat && i_low) iff (i_rst_n) {bins hit = {1'b1};}
  endgroup

  cg_c9_lms u_c9_lms = new;
endmodule
