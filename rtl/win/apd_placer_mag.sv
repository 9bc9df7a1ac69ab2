// =============================================================================
// apd_placer_mag.sv : placer magnitudes of the window engines
// =============================================================================

module apd_placer_mag
  import apd_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_en,
    input  logic      [     PHASE_W-1:0]                                i_lms_rd_phase,
    // a window lane read holds WIN_COEF_W filter bits above COEF_XFRAC fraction bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  lms_coef_t [ WIN_ENGINES-1:0][     WIN_BLOCKS-1:0][LANES-1:0] i_lane_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ WIN_ENGINES-1:0][     WIN_BLOCKS-1:0][LANES-1:0] i_lane_slot,
    // magnitude M_w of each engine over the last frame
    output logic      [ WIN_ENGINES-1:0][   PLACER_MAG_W-1:0]            o_mag
);

  // verilog_format: off
  // magnitudes: window filter values, up to 32 reads per frame
  localparam int COEF_W      = WIN_COEF_W;
  localparam int ABS_W       = COEF_W;
  localparam int HALF_W      = ABS_W + 1;
  localparam int MSUM_W      = ABS_W + 5;

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(FRAME_CYCLES - 1);
  // verilog_format: on

  typedef logic signed [COEF_W-1:0] coef_t;

  // ===========================================================================
  // Magnitudes, cycles E+1 to E+4
  // ===========================================================================
  coef_t [WIN_ENGINES-1:0][  WIN_BLOCKS-1:0][ LANES-1:0] mag_coef_r;
  logic  [WIN_ENGINES-1:0][  WIN_BLOCKS-1:0][HALF_W-1:0] mag_half_r;
  logic  [WIN_ENGINES-1:0][      MSUM_W-1:0]             mag_sum_r;
  logic  [WIN_ENGINES-1:0][PLACER_MAG_W-1:0]             mag_r;
  logic  [            1:0]                               mag_first_r;
  logic  [            2:0]                               mag_end_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        for (int b = 0; b < WIN_BLOCKS; b++) begin
          for (int t = 0; t < LANES; t++) begin
            mag_coef_r[w][b][t] <= i_lane_slot[w][b][t] ?
                i_lane_coef[w][b][t][COEF_XFRAC+:COEF_W] : '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        for (int b = 0; b < WIN_BLOCKS; b++) begin
          logic [ABS_W-1:0] mag_even;
          logic [ABS_W-1:0] mag_odd;
          mag_even = mag_coef_r[w][b][0] < 0 ? -mag_coef_r[w][b][0] : mag_coef_r[w][b][0];
          mag_odd  = mag_coef_r[w][b][1] < 0 ? -mag_coef_r[w][b][1] : mag_coef_r[w][b][1];
          mag_half_r[w][b] <= HALF_W'(mag_even) + HALF_W'(mag_odd);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        mag_sum_r[w] <= (mag_first_r[1] ? '0 : mag_sum_r[w]) + MSUM_W'(mag_half_r[w][0]) +
            MSUM_W'(mag_half_r[w][1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_first_r <= '0;
      mag_end_r   <= '0;
      mag_r       <= '0;
    end else if (i_en) begin
      mag_first_r <= {mag_first_r[0], i_lms_rd_phase == '0};
      mag_end_r   <= {mag_end_r[1:0], i_lms_rd_phase == LAST_PHASE};
      if (mag_end_r[2]) begin
        for (int w = 0; w < WIN_ENGINES; w++) begin
          mag_r[w] <= (mag_sum_r[w] > MSUM_W'({PLACER_MAG_W{1'b1}})) ?
              {PLACER_MAG_W{1'b1}} : mag_sum_r[w][PLACER_MAG_W-1:0];
        end
      end
    end
  end

  assign o_mag = mag_r;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  // window lane reads stay inside the window coefficient range
  for (genvar w = 0; w < WIN_ENGINES; w++) begin : g_coef_range
    for (genvar b = 0; b < WIN_BLOCKS; b++) begin : g_block
      for (genvar t = 0; t < LANES; t++) begin : g_lane
        a_coef_range :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_en && i_lane_slot[w][b][t] |->
              i_lane_coef[w][b][t] == LMS_COEF_W'($signed(
            i_lane_coef[w][b][t][COEF_XFRAC+COEF_W-1:0]
        )));
      end
    end
  end
`endif

endmodule
