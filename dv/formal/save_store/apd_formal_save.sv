// =============================================================================
// apd_formal_save.sv : formal harness of the save store and its registers
// =============================================================================

module apd_formal_save
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = 16,
    parameter int NEXT_TAPS = 16
) (
    input logic                                                          i_clk,
    input logic                                                          i_rst_n,
    input logic                                                          i_soft_rst,
    input logic                                                          i_flush_last,
    input logic                                                          i_en,
    input logic                                                          i_save_go_write,
    input logic                                                          i_save_go_value,
    input logic                                                          i_status_clear,
    input logic       [             1:0]                                 i_mode_active,
    input logic                                                          i_acc_pending,
    input logic                                                          i_restore_start,
    input logic       [             1:0]                                 i_restore_bank,
    input logic                                                          i_retrain_leave,
    input logic                                                          i_empty_err,
    input lms_coef_t  [STORE_FIELDS-1:0]                                 i_save_word,
    input logic       [   NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_win_lag,
    input logic       [   NUM_PAIRS-1:0][  WIN_IDX_W-1:0]                i_win_shadow,
    input gain_t      [   NUM_PAIRS-1:0]                                 i_gain,
    input offset_t    [   NUM_PAIRS-1:0]                                 i_offset,
    input logic       [   NUM_PAIRS-1:0][   DESKEW_W-1:0]                i_deskew,
    input logic       [   NUM_PAIRS-1:0][            1:0]                i_lane_map,
    input tim_state_t                                                    i_tim_state
);

  localparam int GROUPS = store_groups(ECHO_TAPS, NEXT_TAPS);
  localparam int WORDS = GROUPS * FRAME_CYCLES;
  localparam int INDEX_W = APB_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] IDX_STORE_CMD = INDEX_W'('h3C0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STORE_STATUS = INDEX_W'('h3C8 >> 2);
  localparam int SAVE_ABORT_BIT = 9;

  // ===========================================================================
  // Environment: resets, flush, cadence and the engine's save word
  // ===========================================================================
  logic               started_r = 1'b0;
  logic               dp_rst_n_r;
  logic               dp_rst_n;
  logic               run_r;
  logic [PHASE_W-1:0] phi_r;
  logic               save_cap_r;
  logic               save_valid_r;
  logic               save_capture;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_mode_active != 2'd3);
    assume (i_restore_bank != 2'd3);
  end

  // datapath reset and run as the cadence unit makes them
  assign dp_rst_n = i_rst_n && dp_rst_n_r;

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

  // the engine's save word follows its capture by two clocks
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      save_cap_r   <= 1'b0;
      save_valid_r <= 1'b0;
    end else begin
      save_cap_r   <= i_en && save_capture;
      save_valid_r <= save_cap_r;
    end
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic                      save_go;
  logic [   STORE_BANKS-1:0] bank_valid;
  logic                      save_start;
  logic [               1:0] save_bank;
  logic                      save_done;
  logic                      save_abort;
  logic                      save_busy;
  logic                      restore_done;
  logic                      restore_abort;
  logic                      restore_busy;
  logic [STORE_CYCLES_W-1:0] cycles;
  logic [ STORE_GROUP_W-1:0] save_group;
  logic                      restore_wr;
  logic [    APB_DATA_W-1:0] read_word;
  logic [       INDEX_W-1:0] index;
  logic                      write;
  logic [    APB_DATA_W-1:0] pwdata;

  // the bus writes SAVE_GO or clears the status bits
  assign index  = i_save_go_write ? IDX_STORE_CMD : IDX_STORE_STATUS;
  assign write  = i_save_go_write || i_status_clear;
  assign pwdata = i_save_go_write ? {i_save_go_value, 31'd0} : '1;

  apd_save_store u_store (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (i_en),
      .i_phi          (phi_r),
      .i_run          (run_r),
      .i_save_go      (save_go),
      .i_mode_active  (i_mode_active),
      .i_acc_pending  (i_acc_pending),
      .i_restore_start(i_restore_start),
      .i_restore_bank (i_restore_bank),
      .i_retrain_leave(i_retrain_leave),
      .i_win_lag      (i_win_lag),
      .i_win_shadow   (i_win_shadow),
      .i_gain         (i_gain),
      .i_offset       (i_offset),
      .i_deskew       (i_deskew),
      .i_lane_map     (i_lane_map),
      .i_tim_state    (i_tim_state),
      .o_save_capture (save_capture),
      .o_save_group   (save_group),
      .i_save_valid   (save_valid_r),
      .i_save_word    (i_save_word),
      .o_restore_wr   (restore_wr),
      .o_restore_group(),
      .o_restore_word (),
      .o_freeze       (),
      .o_hdr_apply    (),
      .o_hdr_role_lag (),
      .o_hdr_gain     (),
      .o_hdr_offset   (),
      .o_hdr_deskew   (),
      .o_hdr_lane_map (),
      .o_hdr_tim_state(),
      .o_save_start   (save_start),
      .o_save_bank    (save_bank),
      .o_save_done    (save_done),
      .o_save_abort   (save_abort),
      .o_save_busy    (save_busy),
      .o_restore_done (restore_done),
      .o_restore_abort(restore_abort),
      .o_restore_busy (restore_busy),
      .o_cycles       (cycles)
  );

  apd_regs_save u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_index        (index),
      .i_write        (write),
      .i_pwdata       (pwdata),
      .i_pstrb        (4'hF),
      .o_read_word    (read_word),
      .o_mapped       (),
      .o_read_only    (),
      .o_save_go      (save_go),
      .o_retrain_mode (),
      .o_retrain_dwell(),
      .o_bank_valid   (bank_valid),
      .i_save_start   (save_start),
      .i_save_bank    (save_bank),
      .i_save_done    (save_done),
      .i_save_abort   (save_abort),
      .i_save_busy    (save_busy),
      .i_restore_start(i_restore_start),
      .i_restore_done (restore_done),
      .i_restore_abort(restore_abort),
      .i_restore_busy (restore_busy),
      .i_empty_err    (i_empty_err),
      .i_cycles       (cycles)
  );

  // the sequencer starts a restore only at a frame boundary outside a save
  always_comb begin
    if (i_restore_start) begin
      assume (i_en && run_r && phi_r == PHASE_W'(FRAME_CYCLES - 1));
      assume (!save_busy);
    end
  end

  // ===========================================================================
  // Reference: words captured by the running save
  // ===========================================================================
  logic [            7:0] ref_count_r;
  logic [            1:0] ref_bank_r;
  logic                   ref_clean_r;
  logic [STORE_BANKS-1:0] valid_prev_r;
  logic                   start_prev_r;
  logic [            1:0] bank_prev_r;
  logic                   abort_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      ref_bank_r  <= '0;
      ref_clean_r <= 1'b0;
    end else if (save_start) begin
      ref_count_r <= '0;
      ref_bank_r  <= i_mode_active;
      ref_clean_r <= 1'b1;
    end else begin
      if (save_capture && ref_count_r != '1) ref_count_r <= ref_count_r + 8'd1;
      if (!dp_rst_n) ref_clean_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    valid_prev_r <= bank_valid;
    start_prev_r <= save_start && i_rst_n;
    bank_prev_r  <= i_mode_active;
    abort_due_r  <= i_rst_n && save_busy && !dp_rst_n;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef PROP_SAVE_VALID
      // words leave in order, one per enabled cycle, none skipped or repeated
      if (save_capture) begin
        assert (save_group == STORE_GROUP_W'(ref_count_r >> 3));
        assert (phi_r == ref_count_r[2:0]);
        assert (int'(ref_count_r) < WORDS);
      end
      // a bank becomes valid only after a full save into it ran undisturbed
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        if (bank_valid[bank] && !valid_prev_r[bank]) begin
          assert (ref_clean_r && int'(ref_count_r) == WORDS && int'(ref_bank_r) == bank);
        end
      end
      // the bank's valid bit clears as its save starts
      if (start_prev_r) assert (!bank_valid[bank_prev_r]);
      // a stopped save sets SAVE_ABORT
      if (abort_due_r) assert (read_word[SAVE_ABORT_BIT] || index != IDX_STORE_STATUS);
`endif
`ifdef PROP_SAVE_OWNER
      // a save starts only at a running boundary with the channel free
      if (save_start) begin
        assert (run_r && i_en && phi_r == PHASE_W'(FRAME_CYCLES - 1));
        assert (!i_acc_pending && !i_restore_start && !restore_busy && !save_busy);
      end
      // one transfer at a time, and no lane traffic outside its transfer
      assert (!(save_busy && restore_busy));
      if (save_capture) assert (save_busy && run_r);
      // nothing moves during a reset or the flush, and a restore word still
      // registered as the reset begins is gated by the engine's run
      if (!run_r) assert (!save_capture && !save_start);
      if (!run_r && dp_rst_n) assert (!restore_wr);
`endif
    end
  end
endmodule
