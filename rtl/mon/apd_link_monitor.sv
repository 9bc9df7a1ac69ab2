// =============================================================================
// apd_link_monitor.sv : link monitor, MSE, margin, skew and lanes
// =============================================================================

module apd_link_monitor
  import apd_pkg::*;
#(
    parameter int PRBS_LANE_STEP = 4096
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_en,
    input  logic                                       i_master,
    input  logic         [  PHASE_W-1:0]               i_phi,
    input  logic                                       i_run,
    input  train_state_e                               i_state,
    input  logic         [NUM_PAIRS-1:0][   LANES-1:0] i_dec_bit,
    input  errq_t        [NUM_PAIRS-1:0][   LANES-1:0] i_err,
    input  logic         [NUM_PAIRS-1:0][   LANES-1:0] i_err_valid,
    input  logic         [          4:0]               i_mse_w,
    input  logic                                       i_auto,
    input  logic                                       i_detect,
    input  logic                                       i_detect_restart,
    input  logic         [          3:0]               i_det_w,
    input  logic         [         15:0]               i_det_start,
    input  logic         [         19:0]               i_ref,
    output logic         [NUM_PAIRS-1:0][        19:0] o_mse,
    // MSEp is loaded at the end of a cycle in which its bit is set
    output logic         [NUM_PAIRS-1:0]               o_mse_load,
    output logic         [NUM_PAIRS-1:0][        11:0] o_margin,
    output logic                                       o_done,
    output logic                                       o_skew_err,
    output logic                                       o_lane_err,
    output logic                                       o_applied,
    output logic                                       o_busy,
    output logic         [NUM_PAIRS-1:0][         1:0] o_lanes,
    output logic         [NUM_PAIRS-1:0][DESKEW_W-1:0] o_skew,
    output logic                                       o_apply,
    output logic         [NUM_PAIRS-1:0][DESKEW_W-1:0] o_apply_deskew,
    output logic         [NUM_PAIRS-1:0][         1:0] o_apply_lane_map
);

  localparam int MSE_W = 20;
  localparam int MARGIN_W = 12;
  localparam int LOG_W = 11;

  // ===========================================================================
  // MSE and margin per pair
  // ===========================================================================
  logic [LOG_W-1:0] ref_log;
  logic [LOG_W-1:0] ref_log_r;

  apd_mon_log2 #(
      .IN_W (MSE_W),
      .OUT_W(LOG_W)
  ) u_ref_log2 (
      .i_value(i_ref),
      .o_log  (ref_log)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_log_r <= '0;
    end else begin
      ref_log_r <= ref_log;
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_mse
    apd_mon_mse #(
        .MSE_W   (MSE_W),
        .MARGIN_W(MARGIN_W),
        .LOG_W   (LOG_W)
    ) u_mse (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_en       (i_en),
        .i_err      (i_err[p]),
        .i_err_valid(i_err_valid[p]),
        .i_mse_w    (i_mse_w),
        .i_ref_log  (ref_log_r),
        .o_mse      (o_mse[p]),
        .o_mse_load (o_mse_load[p]),
        .o_margin   (o_margin[p])
    );
  end

  // ===========================================================================
  // Skew and lane detection
  // ===========================================================================
  apd_mon_detect #(
      .PRBS_LANE_STEP(PRBS_LANE_STEP)
  ) u_detect (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_en            (i_en),
      .i_master        (i_master),
      .i_phi           (i_phi),
      .i_state         (i_state),
      .i_dec_bit       (i_dec_bit),
      .i_auto          (i_auto),
      .i_detect        (i_detect),
      .i_detect_restart(i_detect_restart),
      .i_det_w         (i_det_w),
      .i_det_start     (i_det_start),
      .o_done          (o_done),
      .o_skew_err      (o_skew_err),
      .o_lane_err      (o_lane_err),
      .o_applied       (o_applied),
      .o_busy          (o_busy),
      .o_lanes         (o_lanes),
      .o_skew          (o_skew),
      .o_apply         (o_apply),
      .o_apply_deskew  (o_apply_deskew),
      .o_apply_lane_map(o_apply_lane_map)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_apply_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |-> i_en);

  a_idle_without_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> i_err_valid == '0);
`endif

endmodule
