// =============================================================================
// apd_formal_lock.sv : formal harness of the training reference lock
// =============================================================================

module apd_formal_lock
  import apd_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_en,
    input logic                  i_enable,
    input logic                  i_master,
    input logic                  i_on,
    input logic                  i_pam16,
    input train_state_e          i_state,
    input logic            [3:0] i_window,
    input logic            [7:0] i_lock_level,
    input logic            [7:0] i_loss_level,
    input logic                  i_clip,
    input logic            [1:0] i_dec
);

  localparam int GEN_W = 15;
  localparam int RUN_FULL = 15;
  localparam int COUNT_MAX = 255;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic [1:0] train_dec;
  logic       next_force;
  logic       next_ref;
  logic       lock;
  logic       loss;

  apd_train_ref u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_enable    (i_enable),
      .i_master    (i_master),
      .i_on        (i_on),
      .i_pam16     (i_pam16),
      .i_state     (i_state),
      .i_window    (i_window),
      .i_lock_level(i_lock_level),
      .i_loss_level(i_loss_level),
      .i_clip      (i_clip),
      .i_dec       (i_dec),
      .o_train_dec (train_dec),
      .o_next_force(next_force),
      .o_next_ref  (next_ref),
      .o_lock      (lock),
      .o_loss      (loss)
  );

  // ===========================================================================
  // Reference of one pair
  // ===========================================================================
  // Every input is free, and the reference counts RUN one symbol at a time,
  // apart from the design's two-symbol update.
  // recurrence of the partner's polynomial; h[k] is the symbol k + 1 places
  // before the predicted one
  function automatic logic recurrence(input logic [GEN_W-1:0] h, input logic master);
    return master ? h[4] ^ h[9] ^ h[13] ^ h[14] : h[13] ^ h[14];
  endfunction

  // taken with the symbols when the tentative slicer decides them
  logic               sym_train_r;
  logic               sym_master_r;
  train_state_e       sym_state_r;
  train_state_e       prev_state_r;
  // held with the tentative register
  logic [GEN_W-1:0]   gen_r;
  logic               lock_r;
  logic [7:0]         count_r;
  logic [3:0]         run_r;
  logic [15:0]        wpos_r;

  logic               next_train;
  logic [1:0]         pred;
  logic [1:0]         train;
  logic [1:0]         mism;
  logic [8:0]         count_total;
  logic [7:0]         count_sum;
  logic [4:0]         run_sum;
  logic [3:0]         run_sum_sat;
  logic [3:0]         run_step;
  logic [3:0]         window_log;
  logic               counting;
  logic               window_end;
  logic               lock_set;
  logic               lock_drop;
  logic               lock_nxt;
  logic [GEN_W-1:0]   gen_nxt;

  assign next_train = i_enable && i_on && !i_pam16;

  always_comb begin
    pred[0]  = recurrence(gen_r, sym_master_r);
    train[0] = (lock_r && sym_train_r) ? pred[0] : i_dec[0];
    pred[1]  = recurrence({gen_r[GEN_W-2:0], train[0]}, sym_master_r);
    train[1] = (lock_r && sym_train_r) ? pred[1] : i_dec[1];
    mism     = i_dec ^ pred;
    gen_nxt  = {gen_r[GEN_W-3:0], train[0], train[1]};

    count_total = {1'b0, count_r} + 9'(mism[0]) + 9'(mism[1]);
    count_sum   = (count_total > 9'(COUNT_MAX)) ? 8'(COUNT_MAX) : count_total[7:0];

    // RUN over the two symbols in symbol order, one symbol at a time
    run_step = run_r;
    for (int lane = 0; lane < 2; lane++) begin
      run_step = mism[lane] ? 4'd0 : ((run_step == 4'(RUN_FULL)) ? run_step : run_step + 4'd1);
    end
    run_sum     = {1'b0, run_r} + 5'd2;
    run_sum_sat = (run_sum > 5'(RUN_FULL)) ? 4'(RUN_FULL) : run_sum[3:0];

    window_log = (i_window < 4'd4) ? 4'd4 : i_window;
    counting   = sym_train_r && sym_state_r == prev_state_r && !i_clip;
    window_end = counting && ({1'b0, wpos_r} + 17'd2 >= (17'd1 << window_log));
    lock_set   = window_end && !lock_r && count_sum < i_lock_level && run_step == 4'(RUN_FULL);
    lock_drop  = window_end && lock_r && count_sum > i_loss_level;
    lock_nxt   = sym_train_r && sym_state_r == prev_state_r && (lock_set || (lock_r && !lock_drop));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_train_r  <= 1'b0;
      sym_master_r <= 1'b0;
      sym_state_r  <= ST_SILENT;
      prev_state_r <= ST_SILENT;
      gen_r        <= '0;
      lock_r       <= 1'b0;
      count_r      <= '0;
      run_r        <= '0;
      wpos_r       <= '0;
    end else if (i_en) begin
      sym_train_r  <= next_train;
      sym_master_r <= i_master;
      sym_state_r  <= i_state;
      prev_state_r <= sym_state_r;
      gen_r        <= gen_nxt;
      lock_r       <= lock_nxt;
      if (!sym_train_r || sym_state_r != prev_state_r) begin
        // rule 1
        count_r <= '0;
        run_r   <= '0;
        wpos_r  <= '0;
      end else if (i_clip) begin
        // rule 2: the clip window clears RUN and holds the rest
        run_r <= '0;
      end else begin
        // rule 3
        run_r <= run_step;
        if (window_end) begin
          count_r <= '0;
          wpos_r  <= '0;
        end else begin
          count_r <= count_sum;
          wpos_r  <= wpos_r + 16'd2;
        end
      end
    end
  end

  // Symbols of G that were decided in a counting cycle and matched their
  // predictions, kept apart from RUN. A clip window or a clearing cycle
  // shifts its decisions in unchecked.
  logic [GEN_W-1:0] checked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checked_r <= '0;
    else if (i_en) checked_r <= {checked_r[GEN_W-3:0], counting && !mism[0], counting && !mism[1]};
  end

  // the lock may rise only where the rule allows it: a window end of a
  // counting cycle with COUNT below LOCK_LEVEL and RUN at 15
  logic lock_prev_r;
  logic set_allowed_r;

  always_ff @(posedge i_clk) begin
    lock_prev_r   <= lock;
    set_allowed_r <= i_en && counting && window_end && count_sum < i_lock_level &&
                     run_step == 4'(RUN_FULL);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
      // the per-cycle RUN update of the specification is the per-symbol count
      assert (run_step == (mism[1] ? 4'd0 : mism[0] ? 4'd1 : run_sum_sat));

      // the reference feeds the DFE only while locked: outside a locked
      // training cycle the training decision is the decision
      if (!(lock && sym_train_r)) assert (train_dec == i_dec);
      assert (train_dec == train);
      assert (lock == lock_r);
      assert (loss == (i_en && lock_drop));

      // lane 1's feedback takes lane 0's new symbol as decided unless the
      // symbol meets a locked training cycle, and then its prediction
      if (i_en) begin
        if (!(lock_nxt && next_train)) assert (!next_force);
        assert (next_force == (lock_nxt && next_train));
        if (next_force) assert (next_ref == recurrence(gen_nxt, i_master));
      end else begin
        // without an enable nothing moves
        assert (!loss);
      end
    end

    if (started_r && i_rst_n && lock_prev_r == 1'b0 && lock) begin
      assert (set_allowed_r);
      assert (run_r == 4'(RUN_FULL));
      // every decision that the lock loads into G was checked
      assert (checked_r == '1);
    end
  end

endmodule
