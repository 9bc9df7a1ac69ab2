// =============================================================================
// apd_lms_origin.sv : canceller error delay and regressor offset for the origin
// =============================================================================

module apd_lms_origin
  import apd_pkg::*;
#(
    parameter int REGR_BLOCKS = REGR_BLOCKS_FULL
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_en,
    input  logic signed [TIM_ORIGIN_W-1:0]                  i_origin,
    input  errq_t       [   NUM_PAIRS-1:0][      LANES-1:0] i_canc_err,
    input  logic        [   NUM_PAIRS-1:0][      LANES-1:0] i_canc_err_valid,
    input  errq_t       [   NUM_PAIRS-1:0][      LANES-1:0] i_res_err,
    input  regq_t       [   NUM_PAIRS-1:0][REGR_BLOCKS-1:0] i_regr,
    output errq_t       [   NUM_PAIRS-1:0][      LANES-1:0] o_canc_err,
    output logic        [   NUM_PAIRS-1:0][      LANES-1:0] o_canc_err_valid,
    output errq_t       [   NUM_PAIRS-1:0][      LANES-1:0] o_res_err,
    output regq_t       [   NUM_PAIRS-1:0][REGR_BLOCKS-1:0] o_regr
);

  // a negative origin reaches back 16 + k symbols, at most 15
  localparam int HISTORY = FRAME_CYCLES;
  localparam int AGES = LANES * (HISTORY + 1);
  localparam regq_t ZERO_CODE = regq_t'(1);

  // ===========================================================================
  // Error lines
  // ===========================================================================
  errq_t [HISTORY-1:0][NUM_PAIRS-1:0][LANES-1:0] canc_err_r;
  logic  [HISTORY-1:0][NUM_PAIRS-1:0][LANES-1:0] canc_valid_r;
  errq_t [HISTORY-1:0][NUM_PAIRS-1:0][LANES-1:0] res_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) canc_valid_r <= '0;
    else if (i_en) canc_valid_r <= {canc_valid_r[HISTORY-2:0], i_canc_err_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      canc_err_r <= {canc_err_r[HISTORY-2:0], i_canc_err};
      res_err_r  <= {res_err_r[HISTORY-2:0], i_res_err};
    end
  end

  // ===========================================================================
  // Delayed error select
  // ===========================================================================
  logic [4:0] delay;

  always_comb begin
    if (i_origin < 0) delay = 5'(FRAME_SYMBOLS + int'(i_origin));
    else delay = 5'(i_origin);
  end

  // age 0 is lane 1 of this cycle, age 1 lane 0, age 2 lane 1 of the last one
  always_comb begin
    errq_t [AGES-1:0] canc_age;
    logic [AGES-1:0] valid_age;
    errq_t [AGES-1:0] res_age;
    int age;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int c = 0; c <= HISTORY; c++) begin
        for (int l = 0; l < LANES; l++) begin
          age = LANES * c + (LANES - 1 - l);
          if (c == 0) begin
            canc_age[age]  = i_canc_err[p][l];
            valid_age[age] = i_canc_err_valid[p][l];
            res_age[age]   = i_res_err[p][l];
          end else begin
            canc_age[age]  = canc_err_r[c-1][p][l];
            valid_age[age] = canc_valid_r[c-1][p][l];
            res_age[age]   = res_err_r[c-1][p][l];
          end
        end
      end
      for (int par = 0; par < LANES; par++) begin
        age                      = (LANES - 1 - par) + int'(delay);
        o_canc_err[p][par]       = canc_age[age];
        o_canc_err_valid[p][par] = valid_age[age];
        o_res_err[p][par]        = res_age[age];
      end
    end
  end

  // ===========================================================================
  // Regressor block offset
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (i_origin >= 0) begin
        o_regr[p] = i_regr[p];
      end else begin
        o_regr[p] = {ZERO_CODE, i_regr[p][REGR_BLOCKS-1:1]};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_delay_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(delay) <= FRAME_SYMBOLS - 1)
  else $error("error delay beyond the line");

  a_zero_origin_transparent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_origin == '0 |-> o_canc_err == i_canc_err && o_res_err == i_res_err && o_regr == i_regr)
  else $error("origin 0 does not pass the errors through");

endmodule
