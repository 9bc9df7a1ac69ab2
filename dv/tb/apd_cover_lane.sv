// =============================================================================
// apd_cover_lane.sv : LMS saturation events of every lane
// =============================================================================

// Each lane adds its clamps to one pair of counters, which apd_cover samples.
// A covergroup in the bound module counted in one lane only, because every
// instance registers its bins under the same name.
package apd_cover_pkg;
  int unsigned lms_upper_count = 0;
  int unsigned lms_lower_count = 0;
endpackage

module apd_cover_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sat,
    input logic i_low
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_sat) begin
      if (i_low) apd_cover_pkg::lms_lower_count++;
      else apd_cover_pkg::lms_upper_count++;
    end
  end
endmodule
