// =============================================================================
// apd_train_ref.sv : training reference generator and lock of one pair
// =============================================================================

module apd_train_ref (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_en,
    // settings and state of the symbols the tentative slicer decides
    input  logic                                       i_enable,
    input  logic                                       i_master,
    input  logic                                       i_on,
    input  logic                                       i_pam16,
    input  apd_pkg::train_state_e                      i_state,
    input  logic                  [               3:0] i_window,
    input  logic                  [               7:0] i_lock_level,
    input  logic                  [               7:0] i_loss_level,
    // tentative register
    input  logic                                       i_clip,
    input  logic                  [apd_pkg::LANES-1:0] i_dec,
    output logic                  [apd_pkg::LANES-1:0] o_train_dec,
    // lane 0 symbol decided in this cycle
    output logic                                       o_next_force,
    output logic                                       o_next_ref,
    output logic                                       o_lock,
    output logic                                       o_loss
);

  import apd_pkg::*;

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  localparam int GEN_W = 15;
  localparam int COUNT_W = 8;
  localparam int WINDOW_MIN = 4;

  // run of matched symbols, saturating at the generator length: a lock needs
  // every decision that it loads into the generator to have matched, so the
  // run clears in a clip window, whose decisions shift in unchecked
  localparam int RUN_W = 4;
  localparam int RUN_FULL = GEN_W;

  // window position in enabled cycles, two symbols each
  localparam int WPOS_W = 14;

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WPOS_W-1:0] wpos_t;
  typedef logic [RUN_W-1:0] run_t;

  // Recurrence of the partner's sequence for the symbol that follows the
  // history h, where h[k] is the symbol k + 1 places before it. Only the four
  // taps are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic predict(input gen_t history, input logic master);
    logic taps;
    taps = history[13] ^ history[14];
    if (master) taps = taps ^ history[4] ^ history[9];
    return taps;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Symbol state
  // ===========================================================================
  // The settings, the slicer mode and the state are taken with the symbols,
  // in the cycle in which the tentative slicer decides them.
  train_state_e sym_state_r;
  train_state_e prev_state_r;
  logic         sym_train_r;
  logic         sym_master_r;
  logic         next_train;

  assign next_train = i_enable && i_on && !i_pam16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_state_r  <= ST_SILENT;
      prev_state_r <= ST_SILENT;
      sym_train_r  <= 1'b0;
      sym_master_r <= 1'b0;
    end else if (i_en) begin
      sym_state_r  <= i_state;
      prev_state_r <= sym_state_r;
      sym_train_r  <= next_train;
      sym_master_r <= i_master;
    end
  end

  // ===========================================================================
  // Generator and training decisions
  // ===========================================================================
  // gen_r[k] is the training decision of symbol n - 1 - k for the lane 0
  // symbol n of the tentative register. Every prediction up to symbol n + 2
  // reaches back at least three symbols past n + 1, so all of them are XORs
  // of generator bits and stay off the decision loop.
  gen_t       gen_r;
  gen_t       gen_nxt;
  logic [1:0] pred;
  logic [1:0] mismatch;
  logic       lock_r;
  logic       force_ref;

  assign pred[0]   = predict(gen_r, sym_master_r);
  assign pred[1]   = predict({gen_r[GEN_W-2:0], 1'b0}, sym_master_r);
  assign force_ref = lock_r && sym_train_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_train_dec[lane] = force_ref ? pred[lane] : i_dec[lane];
      mismatch[lane]    = i_dec[lane] ^ pred[lane];
    end
  end

  assign gen_nxt = {gen_r[GEN_W-3:0], o_train_dec[0], o_train_dec[1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
    end else if (i_en) begin
      gen_r <= gen_nxt;
    end
  end

  // ===========================================================================
  // Mismatch count and window
  // ===========================================================================
  count_t count_r;
  count_t count_nxt;
  count_t count_sum;
  run_t run_r;
  run_t run_nxt;
  run_t run_step;
  logic lock_ok;
  wpos_t wpos_r;
  wpos_t wpos_nxt;
  wpos_t wpos_last;
  logic lock_nxt;
  logic loss_nxt;
  logic clear;
  logic window_end;
  logic [3:0] window_log;

  // a window of 2^W symbols is 2^(W - 1) enabled cycles
  assign window_log = (i_window < 4'(WINDOW_MIN)) ? 4'(WINDOW_MIN) : i_window;
  assign wpos_last = wpos_t'((1 << (window_log - 1)) - 1);

  assign clear = !sym_train_r || (sym_state_r != prev_state_r);

  // a window shortened while it runs ends at once
  assign window_end = wpos_r >= wpos_last;

  always_comb begin
    logic [COUNT_W:0] total;
    total     = (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(mismatch[0]) + (COUNT_W + 1)'(mismatch[1]);
    count_sum = total[COUNT_W] ? '1 : total[COUNT_W-1:0];
  end

  // Matched symbols in a row up to lane 1 of this cycle, in symbol order: a
  // lane 1 mismatch ends the run, a lane 0 mismatch leaves lane 1 alone in it.
  always_comb begin
    if (mismatch[1]) run_step = '0;
    else if (mismatch[0]) run_step = run_t'(1);
    else if (run_r >= run_t'(RUN_FULL - 2)) run_step = run_t'(RUN_FULL);
    else run_step = run_r + run_t'(2);
  end

  // the 15 decisions that the lock loads into G all matched their predictions
  assign lock_ok = count_sum < i_lock_level && run_step == run_t'(RUN_FULL);

  always_comb begin
    lock_nxt  = lock_r;
    count_nxt = count_r;
    wpos_nxt  = wpos_r;
    run_nxt   = run_r;
    loss_nxt  = 1'b0;
    if (clear) begin
      lock_nxt  = 1'b0;
      count_nxt = '0;
      wpos_nxt  = '0;
      run_nxt   = '0;
    end else if (i_clip) begin
      run_nxt = '0;
    end else begin
      // the run goes on across a window end
      run_nxt = run_step;
      if (window_end) begin
        if (!lock_r && lock_ok) lock_nxt = 1'b1;
        if (lock_r && count_sum > i_loss_level) begin
          lock_nxt = 1'b0;
          loss_nxt = 1'b1;
        end
        count_nxt = '0;
        wpos_nxt  = '0;
      end else begin
        count_nxt = count_sum;
        wpos_nxt  = wpos_r + wpos_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r  <= 1'b0;
      count_r <= '0;
      wpos_r  <= '0;
      run_r   <= '0;
    end else if (i_en) begin
      lock_r  <= lock_nxt;
      count_r <= count_nxt;
      wpos_r  <= wpos_nxt;
      run_r   <= run_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // the lane 1 speculation takes the training decision of the new lane 0 symbol
  assign o_next_force = lock_nxt && next_train;
  assign o_next_ref   = predict({gen_r[GEN_W-3:0], 2'b00}, i_master);
  assign o_lock       = lock_r;
  assign o_loss       = i_en && loss_nxt;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_lock_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && lock_nxt |-> sym_train_r);

  a_loss_from_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loss |-> lock_r && !lock_nxt);

  a_hold_without_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(
      lock_r
  ) && $stable(
      count_r
  ) && $stable(
      wpos_r
  ) && $stable(
      gen_r
  ) && $stable(
      run_r
  ));

  // The reference feeds the DFE only while locked: outside a locked training
  // cycle the training decisions of the tentative register are the decisions,
  // and the lane 1 speculation takes lane 0's decision unless the symbol will
  // meet a locked training cycle.
  a_feedback_is_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lock_r && sym_train_r) |-> o_train_dec == i_dec);

  a_next_is_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lock_nxt && next_train) |-> !o_next_force);

  // a lock is set only at a window end of a counting cycle, with COUNT below
  // LOCK_LEVEL and a full run of matched symbols
  a_lock_set_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !lock_r && lock_nxt |-> !clear && !i_clip && window_end &&
          count_sum < i_lock_level && run_step == run_t'(RUN_FULL));

  a_run_after_lock_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !lock_r && lock_nxt |=> run_r == run_t'(RUN_FULL));

  // a lock after a clip window needs 15 matched symbols decided after it
  a_run_clear_in_clip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_clip |=> run_r == '0);

endmodule
