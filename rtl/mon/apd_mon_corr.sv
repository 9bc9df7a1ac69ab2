// =============================================================================
// apd_mon_corr.sv : skew correlators of one pair against pair 0
// =============================================================================

module apd_mon_corr
  import apd_pkg::*;
#(
    parameter int OFFSETS = 33,
    parameter int COUNT_W = 16,
    parameter int INDEX_W = 6
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_step,
    input  logic                            i_first,
    input  logic [  LANES-1:0]              i_bit,
    input  logic [  LANES-1:0][OFFSETS-1:0] i_ref,
    input  logic                            i_capture,
    input  logic                            i_find,
    input  logic [COUNT_W-1:0]              i_thresh,
    output logic                            o_found,
    output logic [INDEX_W-1:0]              o_index
);

  typedef logic [COUNT_W-1:0] count_t;

  // ===========================================================================
  // Agreement counters
  // ===========================================================================
  // Each counter holds the agreements m of the dwell so far. The signed count
  // of the specification is 2m minus the decisions, so the up/down counter
  // becomes an up counter and its threshold 3/4 of the dwell.
  count_t [OFFSETS-1:0]              count_r;
  logic   [OFFSETS-1:0]              hit_r;
  logic                              found_r;
  logic   [INDEX_W-1:0]              index_r;

  logic   [  LANES-1:0][OFFSETS-1:0] agree;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      agree[lane] = ~({OFFSETS{i_bit[lane]}} ^ i_ref[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_step) begin
      for (int j = 0; j < OFFSETS; j++) begin
        count_r[j] <= (i_first ? count_t'(0) : count_r[j]) + count_t'(agree[0][j]) +
            count_t'(agree[1][j]);
      end
    end
  end

  // ===========================================================================
  // End of dwell: threshold, then the lowest offset that reached it
  // ===========================================================================
  logic               any_hit;
  logic [INDEX_W-1:0] first_hit;

  always_comb begin
    any_hit   = |hit_r;
    first_hit = '0;
    for (int j = OFFSETS - 1; j >= 0; j--) begin
      if (hit_r[j]) first_hit = INDEX_W'(j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r   <= '0;
      found_r <= 1'b0;
      index_r <= '0;
    end else begin
      if (i_capture) begin
        for (int j = 0; j < OFFSETS; j++) begin
          hit_r[j] <= count_r[j] >= i_thresh;
        end
      end
      if (i_find) begin
        found_r <= any_hit;
        index_r <= first_hit;
      end
    end
  end

  assign o_found = found_r;
  assign o_index = index_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_capture_not_with_find :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_capture && i_find));

  a_found_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_index < INDEX_W'(OFFSETS));
`endif

endmodule
