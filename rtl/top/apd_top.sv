// =============================================================================
// apd_top.sv : Apus-DSP receive signal processor top level
// =============================================================================

module apd_top
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL,
    parameter int NEXT_TAPS = NEXT_TAPS_FULL
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [NUM_PAIRS-1:0][LANES-1:0][ADC_W-1:0] i_adc,
    input  logic [NUM_PAIRS-1:0][LANES-1:0][DAC_W-1:0] i_dac,
    output logic                                    o_sym_strobe,
    output logic [NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] o_soft,
    output logic [NUM_PAIRS-1:0][LANES-1:0][HARD_W-1:0] o_hard,
    output logic                                    o_soft_valid,
    output logic [PI_W-1:0]                         o_pi_code,
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic [APB_ADDR_W-1:0]                   i_paddr,
    input  logic [APB_DATA_W-1:0]                   i_pwdata,
    input  logic [3:0]                              i_pstrb,
    input  logic [2:0]                              i_pprot,
    output logic [APB_DATA_W-1:0]                   o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr
);

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int REGR_BLOCKS = (ECHO_BLOCKS > NEXT_BLOCKS) ? ECHO_BLOCKS : NEXT_BLOCKS;
  localparam int STREAMS = 6;
  localparam int LAG_W = 10;

  // ===========================================================================
  // Control: registers, cadence and sequencer
  // ===========================================================================
  logic                                     soft_rst;
  logic                                     freeze;
  logic          [                     1:0] mode_req;
  // The master bit has no consumer until the timing unit is built.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     master;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     cmd_go;
  logic          [                     2:0] cmd_target;
  logic                                     sched_armed;
  logic          [                     2:0] sched_target;
  logic          [                    31:0] sched_symbol;
  logic          [                5:0][15:0] dwell;
  step_cfg_t     [         NUM_CLASSES-1:0] step_cfg;
  gain_t                                    gain_init;
  logic          [                     4:0] agc_shift;
  logic          [                    15:0] agc_dwell;
  logic          [                     3:0] offset_shift;
  logic          [                    15:0] clip_window;
  logic          [                     7:0] soft_scale;
  logic          [            NUM_PAIRS-1:0][DESKEW_W-1:0] deskew;
  logic          [            NUM_PAIRS-1:0][1:0] lane_map;

  logic                                     sym_en;
  logic          [             PHASE_W-1:0] phi;
  logic                                     frame_end;
  logic                                     dp_rst_n;
  logic                                     dp_rst_run_n;
  logic                                     flush;
  logic                                     run;
  logic          [                     1:0] mode_active;
  logic          [                    31:0] symbol_count;

  train_state_e                             state;
  logic                                     agc_active;
  logic                                     cmd_taken;
  logic                                     sched_taken;
  logic                                     cmd_err;

  logic          [           NUM_PAIRS-1:0] clip_event;
  logic          [           NUM_PAIRS-1:0] clip_active;
  logic          [         NUM_CLASSES-1:0] sat_event;
  gain_t         [           NUM_PAIRS-1:0] gain;
  offset_t       [           NUM_PAIRS-1:0] offset;
  logic          [NUM_PAIRS-1:0][DFE_TAPS-1:0][DFE_COEF_W-1:0] dfe_taps;

  logic                                     acc_req;
  coef_addr_t                               acc_addr;
  logic                                     acc_we;
  lms_coef_t                                acc_wdata;
  logic                                     acc_done;
  logic                                     acc_err;
  lms_coef_t                                acc_rdata;

  apd_regfile u_regfile (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_soft_rst     (soft_rst),
      .o_freeze       (freeze),
      .o_mode_req     (mode_req),
      .o_master       (master),
      .o_cmd_go       (cmd_go),
      .o_cmd_target   (cmd_target),
      .o_sched_armed  (sched_armed),
      .o_sched_target (sched_target),
      .o_sched_symbol (sched_symbol),
      .o_dwell        (dwell),
      .o_step_cfg     (step_cfg),
      .o_gain_init    (gain_init),
      .o_agc_shift    (agc_shift),
      .o_agc_dwell    (agc_dwell),
      .o_offset_shift (offset_shift),
      .o_clip_window  (clip_window),
      .o_soft_scale   (soft_scale),
      .o_pi_code      (o_pi_code),
      .o_deskew       (deskew),
      .o_lane_map     (lane_map),
      .i_cmd_taken    (cmd_taken),
      .i_sched_taken  (sched_taken),
      .i_state        (state),
      .i_mode_active  (mode_active),
      .i_flush        (flush),
      .i_run          (run),
      .i_symbol_count (symbol_count),
      .i_clip_event   (clip_event),
      .i_sat_event    (sat_event),
      .i_cmd_err      (cmd_err),
      .i_gain         (gain),
      .i_offset       (offset),
      .i_dfe_taps     (dfe_taps),
      .o_acc_req      (acc_req),
      .o_acc_addr     (acc_addr),
      .o_acc_we       (acc_we),
      .o_acc_wdata    (acc_wdata),
      .i_acc_done     (acc_done),
      .i_acc_err      (acc_err),
      .i_acc_rdata    (acc_rdata)
  );

  apd_cadence u_cadence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_rst     (soft_rst),
      .i_mode_req     (mode_req),
      .i_state        (state),
      .o_en           (sym_en),
      .o_phi          (phi),
      .o_frame_end    (frame_end),
      .o_dp_rst_n     (dp_rst_run_n),
      .o_flush        (flush),
      .o_run          (run),
      .o_mode_active  (mode_active),
      .o_symbol_count (symbol_count)
  );

  apd_sequencer u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_run          (run),
      .i_frame_end    (frame_end),
      .i_symbol_count (symbol_count),
      .i_dwell        (dwell),
      .i_agc_dwell    (agc_dwell),
      .i_cmd_go       (cmd_go),
      .i_cmd_target   (cmd_target),
      .i_sched_armed  (sched_armed),
      .i_sched_target (sched_target),
      .i_sched_symbol (sched_symbol),
      .o_state        (state),
      .o_agc_active   (agc_active),
      .o_cmd_taken    (cmd_taken),
      .o_sched_taken  (sched_taken),
      .o_cmd_err      (cmd_err)
  );

  assign o_sym_strobe = sym_en;

  // The hard reset reaches the datapath directly as well, so no unit sees the
  // power-up value of the cadence's reset register.
  assign dp_rst_n = i_rst_n & dp_rst_run_n;

  // ===========================================================================
  // Port words
  // ===========================================================================
  // Both port words read as zero outside the running state, so the flush feeds
  // zeros through every delay line that has no reset.
  adc_t [NUM_PAIRS-1:0][LANES-1:0] adc_gated;
  dac_t [NUM_PAIRS-1:0][LANES-1:0] dac_r;
  dac_t [NUM_PAIRS-1:0][LANES-1:0] dac_far_r;

  assign adc_gated = run ? i_adc : '0;

  always_ff @(posedge i_clk) begin
    if (sym_en) begin
      dac_r     <= run ? i_dac : '0;
      dac_far_r <= dac_r;
    end
  end

  // ===========================================================================
  // Cancellers
  // ===========================================================================
  logic      [PHASE_W-1:0] canc_rd_phase;
  logic      [PHASE_W-1:0] canc_wr_phase;
  logic      [PHASE_W-1:0] tent_rd_phase;
  logic      [PHASE_W-1:0] tent_wr_phase;

  logic      [NUM_PAIRS-1:0][LANES-1:0][FFIR_OUT_W-1:0] echo_y;
  lms_coef_t [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_rd_coef;
  logic      [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_wr_coef;

  logic      [NEXT_PATHS-1:0][LANES-1:0][FFIR_OUT_W-1:0] next_y;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_rd_coef;
  logic      [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_wr_en;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_wr_coef;

  res_t      [NUM_PAIRS-1:0][LANES-1:0] replica;

  apd_echo_bank #(
      .ECHO_TAPS(ECHO_TAPS)
  ) u_echo_bank (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_x            (dac_far_r),
      .o_y            (echo_y),
      .i_lms_rd_phase (canc_rd_phase),
      .i_lms_wr_phase (canc_wr_phase),
      .o_lms_rd_coef  (echo_rd_coef),
      .i_lms_wr_en    (echo_wr_en),
      .i_lms_wr_coef  (echo_wr_coef)
  );

  apd_next_bank #(
      .NEXT_TAPS(NEXT_TAPS)
  ) u_next_bank (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_x            (dac_far_r),
      .o_y            (next_y),
      .i_lms_rd_phase (canc_rd_phase),
      .i_lms_wr_phase (canc_wr_phase),
      .o_lms_rd_coef  (next_rd_coef),
      .i_lms_wr_en    (next_wr_en),
      .i_lms_wr_coef  (next_wr_coef)
  );

  apd_replica u_replica (
      .i_clk     (i_clk),
      .i_en      (sym_en),
      .i_echo    (echo_y),
      .i_next    (next_y),
      .o_replica (replica)
  );

  // ===========================================================================
  // Transmit history
  // ===========================================================================
  // The window and placer streams are served but have no consumer yet.
  regq_t [NUM_PAIRS-1:0][REGR_BLOCKS-1:0] hist_regr;
  /* verilator lint_off UNUSEDSIGNAL */
  dac_t  [NUM_PAIRS-1:0][STREAMS-1:0][LANES-1:0] hist_stream;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_hist
    apd_hist_store #(
        .REGR_BLOCKS(REGR_BLOCKS)
    ) u_hist_store (
        .i_clk        (i_clk),
        .i_rst_n      (dp_rst_n),
        .i_en         (sym_en),
        .i_phi        (phi),
        .i_x          (dac_r[pair]),
        .i_stream_lag ({STREAMS{LAG_W'(0)}}),
        .o_stream     (hist_stream[pair]),
        .o_regr       (hist_regr[pair])
    );
  end

  // ===========================================================================
  // Receive front end and FFE
  // ===========================================================================
  eq_t       [NUM_PAIRS-1:0][LANES-1:0] ffe_y;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] res_err;
  regq_t     [NUM_PAIRS-1:0][FFE_BLOCKS-1:0] ffe_regr;
  lms_coef_t [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_rd_coef;
  logic      [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_wr_coef;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_rx
    apd_rx_pair u_rx_pair (
        .i_clk          (i_clk),
        .i_rst_n        (dp_rst_n),
        .i_en           (sym_en),
        .i_phi          (phi),
        .i_flush        (flush),
        .i_run          (run),
        .i_freeze       (freeze),
        .i_agc_active   (agc_active),
        .i_adc          (adc_gated[pair]),
        .i_replica      (replica[pair]),
        .i_offset_shift (offset_shift),
        .i_clip_window  (clip_window),
        .i_gain_init    (gain_init),
        .i_agc_shift    (agc_shift),
        .o_y            (ffe_y[pair]),
        .o_clip_event   (clip_event[pair]),
        .o_clip_active  (clip_active[pair]),
        .o_gain         (gain[pair]),
        .o_offset       (offset[pair]),
        .o_res_err      (res_err[pair]),
        .o_ffe_regr     (ffe_regr[pair]),
        .i_lms_rd_phase (tent_rd_phase),
        .i_lms_wr_phase (tent_wr_phase),
        .o_lms_rd_coef  (ffe_rd_coef[pair]),
        .i_lms_wr_en    (ffe_wr_en[pair]),
        .i_lms_wr_coef  (ffe_wr_coef[pair])
    );
  end

  // ===========================================================================
  // Slicer
  // ===========================================================================
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] tent_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] tent_err_valid;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] canc_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] canc_err_valid;
  regq_t     [NUM_PAIRS-1:0][LANES-1:0] dfe_regr;
  lms_coef_t [NUM_PAIRS-1:0][LANES-1:0] dfe_rd_coef;
  logic      [NUM_PAIRS-1:0][LANES-1:0] dfe_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][LANES-1:0] dfe_wr_coef;

  logic slicer_soft_valid;

  // Symbols stop at the port in the clock after SOFT_RST is written, one clock
  // before the datapath reset reaches the slicer.
  assign o_soft_valid = slicer_soft_valid && !soft_rst;

  apd_slicer u_slicer (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_en             (sym_en),
      .i_phi            (phi),
      .i_run            (run),
      .i_state          (state),
      .i_y              (ffe_y),
      .i_deskew         (deskew),
      .i_lane_map       (lane_map),
      .i_soft_scale     (soft_scale),
      .o_soft           (o_soft),
      .o_hard           (o_hard),
      .o_soft_valid     (slicer_soft_valid),
      .o_tent_err       (tent_err),
      .o_tent_err_valid (tent_err_valid),
      .o_canc_err       (canc_err),
      .o_canc_err_valid (canc_err_valid),
      .o_dfe_regr       (dfe_regr),
      .i_lms_rd_phase   (tent_rd_phase),
      .i_lms_wr_phase   (tent_wr_phase),
      .o_lms_rd_coef    (dfe_rd_coef),
      .i_lms_wr_en      (dfe_wr_en),
      .i_lms_wr_coef    (dfe_wr_coef),
      .o_dfe_taps       (dfe_taps)
  );

  // ===========================================================================
  // Shared LMS engine
  // ===========================================================================
  apd_lms_engine #(
      .ECHO_TAPS  (ECHO_TAPS),
      .NEXT_TAPS  (NEXT_TAPS),
      .REGR_BLOCKS(REGR_BLOCKS)
  ) u_lms_engine (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_en             (sym_en),
      .i_phi            (phi),
      .i_run            (run),
      .i_state          (state),
      .i_freeze         (freeze),
      .i_clip_active    (clip_active),
      .i_step_cfg       (step_cfg),
      .i_res_err        (res_err),
      .i_canc_err       (canc_err),
      .i_canc_err_valid (canc_err_valid),
      .i_tent_err       (tent_err),
      .i_tent_err_valid (tent_err_valid),
      .i_hist_regr      (hist_regr),
      .i_ffe_regr       (ffe_regr),
      .i_dfe_regr       (dfe_regr),
      .o_canc_rd_phase  (canc_rd_phase),
      .o_canc_wr_phase  (canc_wr_phase),
      .o_tent_rd_phase  (tent_rd_phase),
      .o_tent_wr_phase  (tent_wr_phase),
      .i_echo_rd_coef   (echo_rd_coef),
      .o_echo_wr_en     (echo_wr_en),
      .o_echo_wr_coef   (echo_wr_coef),
      .i_next_rd_coef   (next_rd_coef),
      .o_next_wr_en     (next_wr_en),
      .o_next_wr_coef   (next_wr_coef),
      .i_ffe_rd_coef    (ffe_rd_coef),
      .o_ffe_wr_en      (ffe_wr_en),
      .o_ffe_wr_coef    (ffe_wr_coef),
      .i_dfe_rd_coef    (dfe_rd_coef),
      .o_dfe_wr_en      (dfe_wr_en),
      .o_dfe_wr_coef    (dfe_wr_coef),
      .i_acc_req        (acc_req),
      .i_acc_addr       (acc_addr),
      .i_acc_we         (acc_we),
      .i_acc_wdata      (acc_wdata),
      .o_acc_done       (acc_done),
      .o_acc_err        (acc_err),
      .o_acc_rdata      (acc_rdata),
      .o_sat_event      (sat_event)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (ECHO_TAPS % BLOCK_TAPS == 0 && ECHO_TAPS >= BLOCK_TAPS && ECHO_TAPS <= ECHO_TAPS_FULL)
    else $fatal(1, "ECHO_TAPS must be a multiple of 16 from 16 to 192");
    assert (NEXT_TAPS % BLOCK_TAPS == 0 && NEXT_TAPS >= BLOCK_TAPS && NEXT_TAPS <= NEXT_TAPS_FULL)
    else $fatal(1, "NEXT_TAPS must be a multiple of 16 from 16 to 96");
  end

  a_strobe_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({sym_en, o_soft_valid}));

  a_valid_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> $past(run));

  a_no_valid_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !o_soft_valid);

endmodule
