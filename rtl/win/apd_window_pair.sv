// =============================================================================
// apd_window_pair.sv : floating echo windows of one pair
// =============================================================================

module apd_window_pair
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic [PHASE_W-1:0] i_phi,
    input logic i_run,
    input train_state_e i_state,
    input dac_t [WIN_ENGINES-1:0][LANES-1:0] i_stream,
    output logic [WIN_ENGINES-1:0][WIN_LAG_W-1:0] o_lag,
    output logic [WIN_ENGINES-1:0][WIN_LAG_W-1:0] o_lag_held,
    output logic [LANES-1:0][FFIR_OUT_W-1:0] o_y,
    input logic [SHADOW_FFE_TAPS-1:0][FFE_COEF_W-1:0] i_ffe_coef,
    input gain_t i_gain,
    input logic signed [TIM_ORIGIN_W-1:0] i_origin,
    input interp_coef_t [INTERP_TAPS-1:0] i_coef,
    input logic signed [TIM_ORIGIN_W-1:0] i_lms_origin,
    input errq_t [LANES-1:0] i_canc_err,
    output errq_t [LANES-1:0] o_shadow_err,
    input logic [PHASE_W-1:0] i_lms_rd_phase,
    output lms_coef_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] o_lms_rd_coef,
    output logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] o_lms_slot,
    output logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PHASE_W-1:0] o_lms_rd_index,
    output logic [WIN_ENGINES-1:0][LANES-1:0] o_lms_err_par,
    output logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PLACER_BIN_W-1:0] o_lms_regr_block,
    output logic [WIN_ENGINES-1:0] o_lms_upd_en,
    output logic [WIN_ENGINES-1:0] o_lms_shadow,
    output logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] o_lms_force,
    output lms_coef_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] o_lms_force_data,
    input logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] i_lms_wr_en,
    input lms_coef_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] i_lms_wr_coef,
    input logic [WIN_ENGINES-1:0] i_manual_req,
    input logic [WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_manual_lag,
    output logic [WIN_ENGINES-1:0] o_manual_taken,
    input logic i_cmd_req,
    input win_op_e i_cmd_op,
    input logic [WIN_IDX_W-1:0] i_cmd_src,
    input logic [WIN_IDX_W-1:0] i_cmd_dst,
    output logic o_cmd_taken,
    output logic o_cmd_err,
    input logic i_acc_pending,
    input logic [7:0] i_shadow_dwell,
    input logic [WIN_ENGINES-1:0] i_place_req,
    input logic [WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_place_lag,
    output logic o_place_taken,
    input logic i_move_req,
    input logic [WIN_LAG_W-1:0] i_move_lag,
    input logic [WIN_IDX_W-1:0] i_move_victim,
    output logic o_move_taken,
    input logic i_move_cancel,
    output logic [WIN_IDX_W-1:0] o_shadow,
    output logic [WIN_IDX_W-1:0] o_victim,
    output logic [WIN_ENGINES-1:0] o_settling,
    output logic o_move_busy,
    output logic o_move_done,
    output logic o_move_cancelled
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int SETTLE_CYCLES = WIN_SETTLE_FRAMES * FRAME_CYCLES;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int FORCE_LAST = SETTLE_CYCLES - FRAME_CYCLES;
  localparam int FRAMES_W = 9;
  localparam int TAP_W = $clog2(WIN_TAPS);
  localparam int ABS_LAG_W = WIN_LAG_W + 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(FRAME_CYCLES - 1);
  localparam logic [WIN_LAG_W-1:0] LAG_MAX = WIN_LAG_W'(WIN_LAG_MAX);
  localparam logic [WIN_IDX_W-1:0] LAST_ENGINE = WIN_IDX_W'(WIN_ENGINES - 1);

  typedef logic [WIN_IDX_W-1:0] engine_t;
  typedef logic [WIN_LAG_W-1:0] lag_t;

  function automatic lag_t clamp_lag(input lag_t lag);
    return (lag > LAG_MAX) ? LAG_MAX : lag;
  endfunction

  // bound of one engine output, the sum of every sub-filter product bound
  function automatic longint engine_bound();
    longint total;
    total = 0;
    for (int tap = 0; tap < WIN_TAPS; tap++) begin
      total += canc_prod_bound(WIN_COEF_W, tap % 2);
      if (tap % 2 == 0) total += canc_prod_bound(WIN_COEF_W, 2);
    end
    return total;
  endfunction

  // ===========================================================================
  // Control state
  // ===========================================================================
  lag_t    [WIN_ENGINES-1:0]               lag_r;
  engine_t                                 shadow_r;
  engine_t                                 victim_r;
  logic    [WIN_ENGINES-1:0][SETTLE_W-1:0] settle_r;
  logic    [WIN_ENGINES-1:0]               copy_r;
  engine_t                                 copy_src_r;
  logic                                    busy_r;
  logic    [   FRAMES_W-1:0]               frames_r;

  logic                                    frame_end;
  logic                                    take_ok;
  logic                                    manual_any;
  logic                                    place_any;
  logic                                    swap_due;
  logic                                    cmd_ok;
  logic                                    take_manual;
  logic                                    take_cmd;
  logic                                    take_swap;
  logic                                    take_place;
  logic                                    take_move;
  logic    [WIN_ENGINES-1:0]               place_vec;
  lag_t    [WIN_ENGINES-1:0]               place_lag;
  logic                                    hit_move;
  logic                                    cancel;
  logic    [WIN_ENGINES-1:0]               settling;
  logic    [WIN_ENGINES-1:0]               forcing;
  logic    [WIN_ENGINES-1:0]               added;
  logic                                    shadow_adapt;
  logic                                    diff_on;

  assign frame_end = i_en && (i_phi == LAST_PHASE);
  assign take_ok = frame_end && i_run && !i_acc_pending;
  assign manual_any = |i_manual_req;
  assign place_any = |i_place_req;

  // the settle of the shadow takes the first WIN_SETTLE_FRAMES frames of a move
  assign swap_due = busy_r && !i_move_cancel &&
      ({1'b0, frames_r} + 1'b1 >= (FRAMES_W + 1)'(WIN_SETTLE_FRAMES) + (FRAMES_W + 1)'(i_shadow_dwell));

  always_comb begin
    cmd_ok = 1'b0;
    if (i_cmd_dst <= LAST_ENGINE) begin
      if (i_cmd_op == WIN_OP_CLEAR) cmd_ok = 1'b1;
      if (i_cmd_op == WIN_OP_COPY) cmd_ok = (i_cmd_src <= LAST_ENGINE) && (i_cmd_dst == shadow_r);
    end
  end

  // one kind of change per boundary: manual, command, swap, placer
  assign take_manual = take_ok && manual_any;
  assign take_cmd = take_ok && !manual_any && i_cmd_req;
  assign take_swap = take_ok && !manual_any && !i_cmd_req && swap_due;
  assign take_place = take_ok && !manual_any && !i_cmd_req && !swap_due && place_any;
  assign take_move   = take_ok && !manual_any && !i_cmd_req && !swap_due && !place_any &&
      i_move_req && !busy_r;

  always_comb begin
    for (int w = 0; w < WIN_ENGINES; w++) begin
      place_vec[w] = 1'b0;
      place_lag[w] = lag_r[w];
      if (take_manual) begin
        place_vec[w] = i_manual_req[w];
        place_lag[w] = clamp_lag(i_manual_lag[w]);
      end else if (take_cmd) begin
        place_vec[w] = cmd_ok && (i_cmd_dst == engine_t'(w));
        if (i_cmd_op == WIN_OP_COPY) place_lag[w] = lag_r[i_cmd_src];
      end else if (take_place) begin
        place_vec[w] = i_place_req[w];
        place_lag[w] = clamp_lag(i_place_lag[w]);
      end else if (take_move) begin
        place_vec[w] = (shadow_r == engine_t'(w));
        place_lag[w] = clamp_lag(i_move_lag);
      end
    end
  end

  // any other placement of the shadow or the victim ends the move
  assign hit_move = place_vec[shadow_r] || place_vec[victim_r];
  assign cancel   = busy_r && (i_move_cancel || manual_any || hit_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WIN_ENGINES; w++) lag_r[w] <= WIN_LAG_RESET[w];
      shadow_r   <= engine_t'(WIN_SHADOW_RESET);
      victim_r   <= '0;
      settle_r   <= '0;
      copy_r     <= '0;
      copy_src_r <= '0;
      busy_r     <= 1'b0;
      frames_r   <= '0;
    end else begin
      if (i_en) begin
        for (int w = 0; w < WIN_ENGINES; w++) begin
          if (place_vec[w]) begin
            lag_r[w]    <= place_lag[w];
            settle_r[w] <= SETTLE_W'(SETTLE_CYCLES);
            copy_r[w]   <= take_cmd && (i_cmd_op == WIN_OP_COPY);
          end else if (settling[w]) begin
            settle_r[w] <= settle_r[w] - 1'b1;
          end
        end
        if (take_cmd && cmd_ok && i_cmd_op == WIN_OP_COPY) copy_src_r <= i_cmd_src;
        if (take_swap) shadow_r <= victim_r;
        if (take_move) victim_r <= i_move_victim;
      end

      if (cancel || take_swap) begin
        busy_r <= 1'b0;
      end else if (take_move) begin
        busy_r   <= 1'b1;
        frames_r <= '0;
      end else if (busy_r && frame_end && frames_r != '1) begin
        frames_r <= frames_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WIN_ENGINES; w++) begin
      settling[w] = (settle_r[w] != '0);
      forcing[w]  = (settle_r[w] > SETTLE_W'(FORCE_LAST));
      added[w]    = !settling[w] && (shadow_r != engine_t'(w));
      o_lag[w]    = place_vec[w] ? place_lag[w] : lag_r[w];
    end
  end

  // The stream takes a placement in its boundary cycle, but the register file
  // reads the engine's lag, which changes only after the boundary.
  assign o_lag_held = lag_r;

  assign shadow_adapt = busy_r && (i_state == ST_EQUALIZER || i_state == ST_DFE_EXPORT ||
      i_state == ST_DATA);
  assign diff_on = busy_r && !settling[shadow_r];

  assign o_manual_taken = take_manual ? i_manual_req : '0;
  assign o_cmd_taken = take_cmd;
  assign o_cmd_err = take_cmd && !cmd_ok;
  assign o_place_taken = take_place;
  assign o_move_taken = take_move;
  assign o_move_done = take_swap;
  // a copy, clear or placer placement ends a move without the status bit
  assign o_move_cancelled = busy_r && (i_move_cancel || manual_any);
  assign o_shadow = shadow_r;
  assign o_victim = victim_r;
  assign o_settling = settling;
  assign o_move_busy = busy_r;

  // ===========================================================================
  // Lane rotation
  // ===========================================================================
  // With L = 2h + r, lane (b, tp) takes parity (tp + r) mod 2 and reads tap
  // j = (p - h - (tp AND r)) mod 8; block 1 has no tap for j > 3.
  logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PHASE_W-1:0] rd_index;
  logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0]              slot;

  always_comb begin
    logic [TAP_W-1:0] tap;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      for (int tp = 0; tp < LANES; tp++) begin
        o_lms_err_par[w][tp] = lag_r[w][0] ^ tp[0];
        for (int b = 0; b < WIN_BLOCKS; b++) begin
          rd_index[w][b][tp] = i_lms_rd_phase - lag_r[w][PHASE_W:1] - PHASE_W'(lag_r[w][0] & tp[0]);
          slot[w][b][tp] = (BLOCK_TAPS * b + 2 * int'(rd_index[w][b][tp]) + tp) < WIN_TAPS;
          tap = TAP_W'(BLOCK_TAPS * b + tp) + {rd_index[w][b][tp], 1'b0};
          o_lms_regr_block[w][b][tp] =
              PLACER_BIN_W'((ABS_LAG_W'(lag_r[w]) + ABS_LAG_W'(tap)) >> $clog2(BLOCK_TAPS));
        end
      end
    end
  end

  assign o_lms_rd_index = rd_index;
  assign o_lms_slot     = slot;

  // write index: the tap read two enabled cycles earlier
  logic [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PHASE_W-1:0] wr_index_r[LMS_WR_LAT];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      wr_index_r[0] <= rd_index;
      for (int stage = 1; stage < LMS_WR_LAT; stage++) wr_index_r[stage] <= wr_index_r[stage-1];
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================
  logic      [WIN_ENGINES-1:0][     LANES-1:0][FFIR_OUT_W-1:0] engine_y;
  lms_coef_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][     LANES-1:0] engine_rd_coef;

  for (genvar w = 0; w < WIN_ENGINES; w++) begin : g_engine
    apd_ffir #(
        .KIND    (KIND_WINDOW),
        .NUM_TAPS(WIN_TAPS)
    ) u_ffir (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_en          (i_en),
        .i_x           (i_stream[w]),
        .o_y           (engine_y[w]),
        .i_lms_rd_index(rd_index[w]),
        .i_lms_wr_index(wr_index_r[LMS_WR_LAT-1][w]),
        .o_lms_rd_coef (engine_rd_coef[w]),
        .i_lms_wr_en   (i_lms_wr_en[w]),
        .i_lms_wr_coef (i_lms_wr_coef[w])
    );
  end

  // ===========================================================================
  // LMS lane outputs
  // ===========================================================================
  always_comb begin
    for (int w = 0; w < WIN_ENGINES; w++) begin
      o_lms_upd_en[w] = !settling[w] && ((shadow_r != engine_t'(w)) || shadow_adapt);
      o_lms_shadow[w] = (shadow_r == engine_t'(w));
      for (int b = 0; b < WIN_BLOCKS; b++) begin
        for (int tp = 0; tp < LANES; tp++) begin
          o_lms_rd_coef[w][b][tp] = engine_rd_coef[w][b][tp];
          o_lms_force[w][b][tp] = forcing[w] && slot[w][b][tp];
          // a copy destination carries the source lag, so both lanes read the same tap
          o_lms_force_data[w][b][tp] = copy_r[w] ? engine_rd_coef[copy_src_r][b][tp] : '0;
        end
      end
    end
  end

  // ===========================================================================
  // Window replica
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_y[lane] = '0;
      for (int w = 0; w < WIN_ENGINES; w++) begin
        if (added[w]) o_y[lane] = o_y[lane] + engine_y[w][lane];
      end
    end
  end

  // ===========================================================================
  // Shadow error
  // ===========================================================================
  apd_shadow_err u_shadow_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (i_en),
      .i_diff_on   (diff_on),
      .i_y_shadow  (engine_y[shadow_r]),
      .i_y_victim  (engine_y[victim_r]),
      .i_origin    (i_origin),
      .i_coef      (i_coef),
      .i_lms_origin(i_lms_origin),
      .i_ffe_coef  (i_ffe_coef),
      .i_gain      (i_gain),
      .i_canc_err  (i_canc_err),
      .o_shadow_err(o_shadow_err)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (WIN_ACTIVE * engine_bound() < (64'sd1 <<< (FFIR_OUT_W - 1)))
    else $fatal(1, "window replica sum can overflow FFIR_OUT_W");
    assert ((WIN_LAG_MAX + WIN_TAPS - 1) / BLOCK_TAPS < REGR_BLOCKS_FULL)
    else $fatal(1, "regressor block of the last window tap outside the chain");
    assert (int'(WIN_LAG_RESET[0]) >= ECHO_TAPS)
    else $fatal(1, "reset windows overlap the dense echo span");
  end

  a_shadow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_r <= LAST_ENGINE)
  else $error("shadow index out of range");

  a_victim_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_r <= LAST_ENGINE)
  else $error("victim index out of range");

  a_move_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_move |-> i_move_victim <= LAST_ENGINE && i_move_victim != shadow_r)
  else $error("move victim is the shadow or out of range");

  a_lag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lag_r[0] <= LAG_MAX && lag_r[1] <= LAG_MAX
      && lag_r[2] <= LAG_MAX && lag_r[3] <= LAG_MAX && lag_r[4] <= LAG_MAX)
  else $error("window lag above WIN_LAG_MAX");

  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_manual, take_cmd, take_swap, take_place, take_move}
  ))
  else $error("more than one kind of window change at a boundary");

  a_change_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|place_vec || take_swap) |-> frame_end && !i_acc_pending)
  else $error("window change away from a free frame boundary");

  a_shadow_never_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !added[shadow_r])
  else $error("shadow engine added to the replica");

  a_force_settling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_lms_force |-> |settling)
  else $error("force write outside a settle");

  // a write to a settling engine is a force write or an access write
  for (genvar w = 0; w < WIN_ENGINES; w++) begin : g_write_check
    logic [LMS_WR_LAT-1:0] upd_dly_r;
    logic [LMS_WR_LAT-1:0] force_dly_r;
    logic [LMS_WR_LAT-1:0] acc_dly_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        upd_dly_r   <= {upd_dly_r[LMS_WR_LAT-2:0], o_lms_upd_en[w]};
        force_dly_r <= {force_dly_r[LMS_WR_LAT-2:0], forcing[w]};
        acc_dly_r   <= {acc_dly_r[LMS_WR_LAT-2:0], i_acc_pending};
      end
    end

    a_settle_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
        |i_lms_wr_en[w] |-> upd_dly_r[LMS_WR_LAT-1] || force_dly_r[LMS_WR_LAT-1] ||
        acc_dly_r[LMS_WR_LAT-1])
    else $error("write to a settling or idle engine");
  end

  // a boundary with an access, a save or a restore pending takes no change,
  // so no swap, copy, clear or placement starts from it
  a_hold_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_phi == PHASE_W'(FRAME_CYCLES - 1) && i_acc_pending |->
      !o_cmd_taken && o_manual_taken == '0 && !o_place_taken && !o_move_taken);

  a_no_start_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_phi == PHASE_W'(FRAME_CYCLES - 1) && i_acc_pending |=>
      $stable(o_shadow) && !o_move_done && (o_settling & ~$past(o_settling)) == '0);

endmodule
