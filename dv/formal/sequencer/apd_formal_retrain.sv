// =============================================================================
// apd_formal_retrain.sv : formal harness of the state-6 entry and its bank check
// =============================================================================

module apd_formal_retrain
  import apd_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_soft_rst,
    input logic                            i_flush_last,
    input logic                            i_en,
    input logic        [             31:0] i_symbol_count,
    input logic        [     ST_DATA:0][15:0] i_dwell,
    input logic        [             15:0] i_agc_dwell,
    input logic        [AGC_RESTART_W-1:0] i_agc_restart,
    input logic                            i_master,
    input logic                            i_tim_enable,
    input logic                            i_code_step,
    input logic                            i_cmd_go,
    input logic        [              2:0] i_cmd_target,
    input logic                            i_sched_armed,
    input logic        [              2:0] i_sched_target,
    input logic        [             31:0] i_sched_symbol,
    input logic                            i_save_busy,
    input logic                            i_restore_busy,
    // bus and store events of the register block
    input logic        [              1:0] i_reg_select,
    input logic                            i_write,
    input logic        [   APB_DATA_W-1:0] i_pwdata,
    input logic        [ APB_DATA_W/8-1:0] i_pstrb,
    input logic                            i_save_start,
    input logic        [              1:0] i_save_bank,
    input logic                            i_save_done,
    input logic                            i_save_abort,
    input logic                            i_restore_done,
    input logic                            i_restore_abort,
    input logic        [STORE_CYCLES_W-1:0] i_cycles
);

  localparam int INDEX_W = APB_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] IDX_STORE_CMD = INDEX_W'('h3C0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_RETRAIN_CTRL = INDEX_W'('h3C4 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STORE_STATUS = INDEX_W'('h3C8 >> 2);
  localparam int EMPTY_ERR_BIT = 8;

  // ===========================================================================
  // Environment: resets, flush and cadence as the cadence unit makes them
  // ===========================================================================
  logic               started_r = 1'b0;
  logic               dp_rst_n_r;
  logic               run_r;
  logic [PHASE_W-1:0] phi_r;
  logic               frame_end;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
      run_r      <= 1'b0;
      phi_r      <= '0;
    end else begin
      dp_rst_n_r <= !i_soft_rst;
      run_r      <= !i_soft_rst && dp_rst_n_r && (run_r || i_flush_last);
      if (!dp_rst_n_r) phi_r <= '0;
      else if (i_en) phi_r <= phi_r + PHASE_W'(1);
    end
  end

  assign frame_end = i_en && phi_r == PHASE_W'(FRAME_CYCLES - 1);

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (!(i_save_busy && i_restore_busy));
    assume (i_save_bank != 2'd3);
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic [INDEX_W-1:0]     index;
  logic [APB_DATA_W-1:0]  read_word;
  logic [1:0]             retrain_mode;
  logic [15:0]            retrain_dwell;
  logic [STORE_BANKS-1:0] bank_valid;
  logic                   restore_start;
  logic [1:0]             restore_bank;
  logic                   empty_err;
  logic [2:0]             state;
  logic                   cmd_taken;
  logic                   sched_taken;

  always_comb begin
    unique case (i_reg_select)
      2'd0:    index = IDX_STORE_CMD;
      2'd1:    index = IDX_RETRAIN_CTRL;
      default: index = IDX_STORE_STATUS;
    endcase
  end

  apd_sequencer u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_run          (run_r),
      .i_frame_end    (frame_end),
      .i_symbol_count (i_symbol_count),
      .i_dwell        (i_dwell),
      .i_agc_dwell    (i_agc_dwell),
      .i_agc_restart  (i_agc_restart),
      .i_master       (i_master),
      .i_tim_enable   (i_tim_enable),
      .i_code_step    (i_code_step),
      .i_cmd_go       (i_cmd_go),
      .i_cmd_target   (i_cmd_target),
      .i_sched_armed  (i_sched_armed),
      .i_sched_target (i_sched_target),
      .i_sched_symbol (i_sched_symbol),
      .i_retrain_mode (retrain_mode),
      .i_retrain_dwell(retrain_dwell),
      .i_bank_valid   (bank_valid),
      .i_save_busy    (i_save_busy),
      .i_restore_busy (i_restore_busy),
      .o_restore_start(restore_start),
      .o_restore_bank (restore_bank),
      .o_empty_err    (empty_err),
      .o_retrain_leave(),
      .o_state        (state),
      .o_agc_active   (),
      .o_cmd_taken    (cmd_taken),
      .o_sched_taken  (sched_taken),
      .o_cmd_err      (),
      .i_ready_enable (1'b0),
      .i_ready_frames ('0),
      .i_ready_mse    ('0),
      .i_ready_limit  ('0),
      .i_mse          ('0),
      .i_mse_load     ('0),
      .o_ready        (),
      .o_ready_timeout()
  );

  apd_regs_save u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_index        (index),
      .i_write        (i_write),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_read_word    (read_word),
      .o_mapped       (),
      .o_read_only    (),
      .o_save_go      (),
      .o_retrain_mode (retrain_mode),
      .o_retrain_dwell(retrain_dwell),
      .o_bank_valid   (bank_valid),
      .i_save_start   (i_save_start),
      .i_save_bank    (i_save_bank),
      .i_save_done    (i_save_done),
      .i_save_abort   (i_save_abort),
      .i_save_busy    (i_save_busy),
      .i_restore_start(restore_start),
      .i_restore_done (i_restore_done),
      .i_restore_abort(i_restore_abort),
      .i_restore_busy (i_restore_busy),
      .i_empty_err    (empty_err),
      .i_cycles       (i_cycles)
  );

  // ===========================================================================
  // Reference: a state-6 request taken at a running boundary
  // ===========================================================================
  // A command always wins. A schedule is taken as the sequencer reports it,
  // and only where no command is pending, because a dropped state-7 command
  // and a due schedule at one boundary are left out.
  logic       boundary;
  logic       take_retrain;
  logic [1:0] bank;
  logic       bank_empty;
  logic       empty_case;
  logic       empty_prev_r;
  logic       full_prev_r;
  logic       empty_bit_due_r;

  assign boundary     = i_rst_n && run_r && frame_end && !i_save_busy;
  assign take_retrain = boundary && ((i_cmd_go && i_cmd_target == 3'(ST_RETRAIN)) ||
                                     (!i_cmd_go && sched_taken && i_sched_target == 3'(ST_RETRAIN)));
  assign bank         = (retrain_mode == 2'd3) ? 2'd2 : retrain_mode;
  assign bank_empty   = !bank_valid[bank];
  assign empty_case   = take_retrain && bank_empty;

  always_ff @(posedge i_clk) begin
    empty_prev_r <= empty_case;
    full_prev_r  <= take_retrain && !bank_empty;
    if (!i_rst_n) begin
      empty_bit_due_r <= 1'b0;
    end else if (empty_case && !(i_write && index == IDX_STORE_STATUS)) begin
      empty_bit_due_r <= 1'b1;
    end else if (i_write && index == IDX_STORE_STATUS && i_pstrb[EMPTY_ERR_BIT/8] &&
                 i_pwdata[EMPTY_ERR_BIT]) begin
      empty_bit_due_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r) begin
      if (i_rst_n) begin
        // a state-6 command at a running boundary outside a save is taken
        if (boundary && i_cmd_go && i_cmd_target == 3'(ST_RETRAIN)) assert (cmd_taken);
        // the empty bank raises the error and starts nothing
        if (empty_case) assert (empty_err && !restore_start);
        if (empty_err) assert (empty_case);
        // a valid bank starts its restore
        if (take_retrain && !bank_empty) assert (restore_start && restore_bank == bank);
        if (restore_start) assert (take_retrain && !bank_empty);
        // EMPTY_ERR reads as set until it is cleared
        if (empty_bit_due_r && index == IDX_STORE_STATUS) assert (read_word[EMPTY_ERR_BIT]);
      end
      // silent after the empty bank, state 6 after a valid one
      if (empty_prev_r) assert (state == 3'(ST_SILENT));
      if (full_prev_r) assert (state == 3'(ST_RETRAIN));
    end
  end

endmodule
