// =============================================================================
// tb.sv : echo window pair unit testbench
// =============================================================================

module tb;

  timeunit 1ns; timeprecision 1ps;

  import apd_pkg::*;
  import win_model_pkg::*;

  // verilog_format: off
  localparam int ENG        = WIN_ENGINES;
  localparam int TAPS       = WIN_TAPS;
  localparam int SUBS       = WIN_TAPS / 2;
  localparam int SETTLE     = WIN_SETTLE_FRAMES * FRAME_CYCLES;
  localparam int FORCE      = FRAME_CYCLES;
  localparam int FLUSH      = FLUSH_CYCLES;
  localparam int DEPTH      = 64;
  localparam int STORED_MAX = 2 ** (WIN_COEF_W + COEF_XFRAC - 1) - 1;
  // a placed stream is exact from the second frame boundary after the one that takes the lag
  localparam int STREAM_SETTLE = 2 * FRAME_CYCLES;
  // verilog_format: on

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                                                            clk;
  logic                                                                            rst_n;
  logic                                                                            en;
  logic         [        PHASE_W-1:0]                                              phi;
  logic                                                                            run;
  train_state_e                                                                    state;
  dac_t         [            ENG-1:0][     LANES-1:0]                              stream;
  logic         [            ENG-1:0][ WIN_LAG_W-1:0]                              lag;
  logic         [          LANES-1:0][FFIR_OUT_W-1:0]                              y;
  logic         [SHADOW_FFE_TAPS-1:0][FFE_COEF_W-1:0]                              ffe_coef;
  gain_t                                                                           gain;
  logic signed  [   TIM_ORIGIN_W-1:0]                                              origin;
  interp_coef_t [    INTERP_TAPS-1:0]                                              icoef;
  logic signed  [   TIM_ORIGIN_W-1:0]                                              lms_origin;
  errq_t        [          LANES-1:0]                                              canc_err;
  errq_t        [          LANES-1:0]                                              shadow_err;
  logic         [        PHASE_W-1:0]                                              rd_phase;
  lms_coef_t    [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   rd_coef;
  logic         [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   slot;
  logic         [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0][     PHASE_W-1:0] rd_index;
  logic         [            ENG-1:0][     LANES-1:0]                              err_par;
  logic         [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0][PLACER_BIN_W-1:0] regr_block;
  logic         [            ENG-1:0]                                              upd_en;
  logic         [            ENG-1:0]                                              is_shadow;
  logic         [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   force_wr;
  lms_coef_t    [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   force_data;
  logic         [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   wr_en;
  lms_coef_t    [            ENG-1:0][WIN_BLOCKS-1:0][LANES-1:0]                   wr_coef;
  logic         [            ENG-1:0]                                              manual_req;
  logic         [            ENG-1:0][ WIN_LAG_W-1:0]                              manual_lag;
  logic         [            ENG-1:0]                                              manual_taken;
  logic                                                                            cmd_req;
  win_op_e                                                                         cmd_op;
  logic         [      WIN_IDX_W-1:0]                                              cmd_src;
  logic         [      WIN_IDX_W-1:0]                                              cmd_dst;
  logic                                                                            cmd_taken;
  logic                                                                            cmd_err;
  logic                                                                            acc_pending;
  logic         [                7:0]                                              shadow_dwell;
  logic         [            ENG-1:0]                                              place_req;
  logic         [            ENG-1:0][ WIN_LAG_W-1:0]                              place_lag;
  logic                                                                            place_taken;
  logic                                                                            move_req;
  logic         [      WIN_LAG_W-1:0]                                              move_lag;
  logic         [      WIN_IDX_W-1:0]                                              move_victim;
  logic                                                                            move_taken;
  logic                                                                            move_cancel;
  logic         [      WIN_IDX_W-1:0]                                              shadow;
  logic         [      WIN_IDX_W-1:0]                                              victim;
  logic         [            ENG-1:0]                                              settling;
  logic                                                                            move_busy;
  logic                                                                            move_done;
  logic                                                                            move_cancelled;

  apd_window_pair #(
      .ECHO_TAPS(ECHO_TAPS_FULL)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state),
      .i_stream        (stream),
      .o_lag           (lag),
      .o_y             (y),
      .i_ffe_coef      (ffe_coef),
      .i_gain          (gain),
      .i_origin        (origin),
      .i_coef          (icoef),
      .i_lms_origin    (lms_origin),
      .i_canc_err      (canc_err),
      .o_shadow_err    (shadow_err),
      .i_lms_rd_phase  (rd_phase),
      .o_lms_rd_coef   (rd_coef),
      .o_lms_slot      (slot),
      .o_lms_rd_index  (rd_index),
      .o_lms_err_par   (err_par),
      .o_lms_regr_block(regr_block),
      .o_lms_upd_en    (upd_en),
      .o_lms_shadow    (is_shadow),
      .o_lms_force     (force_wr),
      .o_lms_force_data(force_data),
      .i_lms_wr_en     (wr_en),
      .i_lms_wr_coef   (wr_coef),
      .i_manual_req    (manual_req),
      .i_manual_lag    (manual_lag),
      .o_manual_taken  (manual_taken),
      .i_cmd_req       (cmd_req),
      .i_cmd_op        (cmd_op),
      .i_cmd_src       (cmd_src),
      .i_cmd_dst       (cmd_dst),
      .o_cmd_taken     (cmd_taken),
      .o_cmd_err       (cmd_err),
      .i_acc_pending   (acc_pending),
      .i_shadow_dwell  (shadow_dwell),
      .i_place_req     (place_req),
      .i_place_lag     (place_lag),
      .o_place_taken   (place_taken),
      .i_move_req      (move_req),
      .i_move_lag      (move_lag),
      .i_move_victim   (move_victim),
      .o_move_taken    (move_taken),
      .i_move_cancel   (move_cancel),
      .o_shadow        (shadow),
      .o_victim        (victim),
      .o_settling      (settling),
      .o_move_busy     (move_busy),
      .o_move_done     (move_done),
      .o_move_cancelled(move_cancelled)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Model state
  // ===========================================================================
  win_rng rng;

  // control
  int     m_lag          [        ENG];
  int     m_shadow;
  int     m_victim;
  int     m_settle       [        ENG];
  bit     m_copy         [        ENG];
  int     m_copy_src;
  bit     m_busy;
  int     m_frames;
  longint m_stored       [        ENG] [       TAPS];

  // histories by enabled cycle
  longint e_count;
  longint h_coef         [      DEPTH] [        ENG] [ TAPS];
  longint h_stream       [      DEPTH] [        ENG] [LANES];
  bit     h_exact        [      DEPTH] [        ENG];
  longint h_fq           [      DEPTH] [          8];
  longint h_gq           [      DEPTH];
  longint h_origin       [      DEPTH];
  longint h_icoef        [      DEPTH] [INTERP_TAPS];
  longint cur_origin;
  longint cur_lms_origin;
  longint cur_icoef      [INTERP_TAPS];
  longint x_true         [longint];
  longint dq_sym         [longint];
  int     stream_lag     [        ENG];
  longint garbage_end    [        ENG];

  // pending lane writes
  typedef struct {
    longint due;
    int     w;
    int     b;
    int     tp;
    int     tap;
    longint value;
  } write_t;
  write_t writes_q           [$];

  // stimulus policy
  int     en_percent;
  int     wr_percent;
  int     small_percent;
  int     origin_percent;
  int     coef_percent;
  int     rate_manual;
  int     rate_cmd;
  int     rate_place;
  int     rate_move;
  int     rate_cancel;
  int     rate_acc;
  bit     checking;

  // events of the last clock, for the directed sequences
  bit     ev_cmd;
  bit     ev_swap;
  bit     ev_place;
  bit     ev_manual;
  bit     ev_move;
  bit     ev_boundary;

  // coverage
  longint cov_cycles;
  longint cov_y_checks;
  longint cov_engine_checks;
  longint cov_lane_checks;
  longint cov_es_checks;
  longint cov_manual;
  longint cov_copy;
  longint cov_clear;
  longint cov_cmd_err;
  longint cov_place;
  longint cov_move;
  longint cov_swap;
  longint cov_cancel;
  longint cov_acc_blocked;
  longint cov_multi_kind;
  longint cov_force;
  longint cov_garbage_settle;
  longint cov_parity         [2] [2];
  longint cov_no_slot;
  longint cov_d_on;
  longint cov_dq_sat;
  longint cov_w_sat;
  longint cov_es_sat;
  longint cov_clamp;
  longint cov_origin_nz;
  longint cov_lms_neg;
  longint cov_lms_pos;
  longint cov_cq_sat;
  longint cov_di_sat;
  longint cov_unit;
  longint cov_w_moved;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int ring(input longint index);
    return int'(((index % DEPTH) + DEPTH) % DEPTH);
  endfunction

  function automatic longint x_at(input longint m);
    if (m < 0) return 0;
    if (!x_true.exists(m))
      x_true[m] = rng.chance(10) ? (rng.chance(50) ? -512 : 511) : rng.range(-512, 511);
    return x_true[m];
  endfunction

  function automatic longint coef_at(input longint cycle, input int w, input int tap);
    return h_coef[ring(cycle)][w][tap];
  endfunction

  function automatic longint in_at(input longint cycle, input int w, input int lane);
    return h_stream[ring(cycle)][w][lane];
  endfunction

  // fast-FIR output held in enabled cycle c: three sub-filters of input cycle k = c - 3
  function automatic longint sub_a(input int w, input longint k);
    longint total = 0;
    for (int i = 0; i < SUBS; i++)
    total += tap_product(coef_at(k - i + 1, w, 2 * i), in_at(k - i, w, 0));
    return total;
  endfunction

  function automatic longint sub_b(input int w, input longint k);
    longint total = 0;
    for (int i = 0; i < SUBS; i++)
    total += tap_product(coef_at(k - i + 1, w, 2 * i + 1), in_at(k - i, w, 1));
    return total;
  endfunction

  function automatic longint sub_c(input int w, input longint k);
    longint total = 0;
    for (int i = 0; i < SUBS; i++)
    total += tap_product(
        coef_at(
            k - i, w, 2 * i
        ) + coef_at(
            k - i, w, 2 * i + 1
        ),
        in_at(
            k - i, w, 0
        ) + in_at(
            k - i, w, 1)
    );
    return total;
  endfunction

  function automatic longint engine_y(input int w, input longint c, input int lane);
    longint k = c - 3;
    if (lane == 0) return sub_a(w, k) + sub_b(w, k - 1);
    return sub_c(w, k) - sub_a(w, k) - sub_b(w, k);
  endfunction

  // every stream sample that reaches the output of cycle c is exact
  function automatic bit inputs_exact(input int w, input longint c);
    for (longint t = c - 3 - SUBS; t <= c - 3; t++) if (!h_exact[ring(t)][w]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint pick_coef();
    if (rng.chance(small_percent)) return rng.range(-256, 255);
    if (rng.chance(20)) return rng.chance(50) ? -STORED_MAX - 1 : STORED_MAX;
    return rng.range(-STORED_MAX - 1, STORED_MAX);
  endfunction

  function automatic int pick_lag();
    case (rng.below(
        5
    ))
      0: return rng.range(0, 40);
      1: return rng.range(980, 1023);
      2: return rng.range(192, 300);
      default: return rng.range(0, 1023);
    endcase
  endfunction

  function automatic int clamp_lag(input int value);
    return value > WIN_LAG_MAX ? WIN_LAG_MAX : value;
  endfunction

  // interpolator coefficients: the unit centre tap, table-like rows or any 16-bit word
  task automatic pick_icoef();
    int kind;
    kind = rng.below(4);
    for (int t = 0; t < INTERP_TAPS; t++) begin
      case (kind)
        0: cur_icoef[t] = (t == INTERP_PRE) ? 16384 : 0;
        1:
        cur_icoef[t] = (t == INTERP_PRE || t == INTERP_PRE + 1) ? rng.range(6000, 16384) :
            rng.range(-3000, 3000);
        2: cur_icoef[t] = rng.range(-32768, 32767);
        default: cur_icoef[t] = rng.range(-300, 300);
      endcase
    end
  endtask

  // Di of symbol m with the origin and coefficients of its replica
  function automatic longint di_of(input longint m);
    longint e;
    longint k;
    longint cq[8];
    longint dq[8];
    e = m >>> 1;
    k = h_origin[ring(e-2)];
    for (int t = 0; t < INTERP_TAPS; t++) begin
      cq[t] = interp_cq(h_icoef[ring(e-1)][t]);
      if (cq[t] == 255 || cq[t] == -256) cov_cq_sat++;
      if (!dq_sym.exists(m + k + t - INTERP_PRE))
        $fatal(1, "FAIL unit_win: model has no Dq for symbol %0d", m + k + t - INTERP_PRE);
      dq[t] = dq_sym[m+k+t-INTERP_PRE];
    end
    return shadow_di(cq, dq);
  endfunction

  function automatic bit eq_state(input train_state_e value);
    return value == ST_EQUALIZER || value == ST_DFE_EXPORT || value == ST_DATA;
  endfunction

  task automatic fail(input string text);
    $fatal(1, "FAIL unit_win: cycle %0d: %s", e_count, text);
  endtask

  // ===========================================================================
  // Model reset
  // ===========================================================================
  task automatic model_reset();
    for (int w = 0; w < ENG; w++) begin
      m_lag[w]       = int'(WIN_LAG_RESET[w]);
      m_settle[w]    = 0;
      m_copy[w]      = 1'b0;
      stream_lag[w]  = int'(WIN_LAG_RESET[w]);
      garbage_end[w] = -FLUSH + 19;
      for (int tap = 0; tap < TAPS; tap++) m_stored[w][tap] = 0;
    end
    m_shadow   = WIN_SHADOW_RESET;
    m_victim   = 0;
    m_copy_src = 0;
    m_busy     = 1'b0;
    m_frames   = 0;
    writes_q.delete();
  endtask

  // ===========================================================================
  // One clock: drive, compare, update the model
  // ===========================================================================
  task automatic clock(input bit in_flush);
    bit               frame_end;
    bit               take_ok;
    bit               manual_any;
    bit               place_any;
    bit               swap_due;
    bit               cmd_ok;
    bit               t_manual;
    bit               t_cmd;
    bit               t_swap;
    bit               t_place;
    bit               t_move;
    bit               place_vec  [ENG];
    int               new_lag    [ENG];
    bit               cancel;
    bit               added      [ENG];
    bit               diff_on;
    int               kinds;
    longint           ey         [ENG] [LANES];
    longint           want;
    longint           total;
    int               j;
    int               tap;
    longint           t_now;
    longint           fq         [  8];
    longint           dq         [  8];
    longint           w_val;
    longint           n;
    longint           p;
    logic   [ENG-1:0] want_taken;

    @(negedge clk);
    en  = rng.chance(en_percent);
    run = !in_flush;
    if (en) phi = PHASE_W'(((e_count % 8) + 8) % 8);
    rd_phase = phi - PHASE_W'(CANC_ERR_LAT);
    t_now = e_count;

    // lane writes due in this enabled cycle
    wr_en = '0;
    for (int q = 0; q < writes_q.size(); q++) begin
      if (en && writes_q[q].due == t_now) begin
        wr_en[writes_q[q].w][writes_q[q].b][writes_q[q].tp]   = 1'b1;
        wr_coef[writes_q[q].w][writes_q[q].b][writes_q[q].tp] = lms_coef_t'(writes_q[q].value);
      end
    end

    // streams, FFE copy, gain and canceller error of this cycle
    if (en) begin
      for (int w = 0; w < ENG; w++) begin
        h_exact[ring(t_now)][w] = (t_now > garbage_end[w]);
        for (int lane = 0; lane < LANES; lane++) begin
          if (in_flush && t_now < -FLUSH + 20) want = rng.range(-512, 511);
          else if (t_now <= garbage_end[w]) want = rng.range(-512, 511);
          else want = x_at(2 * (t_now - 2) - stream_lag[w] + lane);
          h_stream[ring(t_now)][w][lane] = want;
          stream[w][lane] = dac_t'(want);
        end
        for (int tap = 0; tap < TAPS; tap++) h_coef[ring(t_now)][w][tap] = m_stored[w][tap] >>> 4;
      end
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) begin
        want = rng.chance(small_percent) ? rng.range(-2048, 2047) : rng.range(-32768, 32767);
        ffe_coef[k] = FFE_COEF_W'(want);
        h_fq[ring(t_now)][k] = want >>> 8;
      end
      want = rng.chance(small_percent) ? rng.range(0, 1023) : rng.range(0, 16383);
      gain = gain_t'(want);
      h_gq[ring(t_now)] = want >>> 6;
      for (int lane = 0; lane < LANES; lane++) canc_err[lane] = errq_t'(rng.range(-128, 127));
      if (rng.chance(origin_percent)) cur_origin = rng.range(-4, 4);
      if (rng.chance(origin_percent)) cur_lms_origin = rng.range(-4, 4);
      if (rng.chance(coef_percent)) pick_icoef();
      origin = TIM_ORIGIN_W'(cur_origin);
      lms_origin = TIM_ORIGIN_W'(cur_lms_origin);
      h_origin[ring(t_now)] = cur_origin;
      for (int t = 0; t < INTERP_TAPS; t++) begin
        icoef[t] = interp_coef_t'(cur_icoef[t]);
        h_icoef[ring(t_now)][t] = cur_icoef[t];
      end
    end else begin
      for (int w = 0; w < ENG; w++)
      for (int lane = 0; lane < LANES; lane++) stream[w][lane] = dac_t'(rng.range(-512, 511));
      for (int k = 0; k < SHADOW_FFE_TAPS; k++) ffe_coef[k] = FFE_COEF_W'($urandom);
      gain       = gain_t'($urandom);
      canc_err   = 16'($urandom);
      origin     = TIM_ORIGIN_W'(rng.range(-4, 4));
      lms_origin = TIM_ORIGIN_W'(rng.range(-4, 4));
      for (int t = 0; t < INTERP_TAPS; t++) icoef[t] = interp_coef_t'($urandom);
    end

    #1;

    // -------------------------------------------------------------------------
    // control: boundary, kinds, precedence
    // -------------------------------------------------------------------------
    frame_end  = en && phi == 3'd7;
    take_ok    = frame_end && run && !acc_pending;
    manual_any = |manual_req;
    place_any  = |place_req;
    swap_due   = m_busy && !move_cancel && (m_frames + 1 >= WIN_SETTLE_FRAMES + int'(shadow_dwell));
    cmd_ok     = 1'b0;
    if (int'(cmd_dst) < ENG) begin
      if (cmd_op == WIN_OP_CLEAR) cmd_ok = 1'b1;
      if (cmd_op == WIN_OP_COPY) cmd_ok = int'(cmd_src) < ENG && int'(cmd_dst) == m_shadow;
    end
    t_manual = take_ok && manual_any;
    t_cmd = take_ok && !manual_any && cmd_req;
    t_swap = take_ok && !manual_any && !cmd_req && swap_due;
    t_place = take_ok && !manual_any && !cmd_req && !swap_due && place_any;
    t_move = take_ok && !manual_any && !cmd_req && !swap_due && !place_any && move_req && !m_busy;
    kinds = int'(manual_any) + int'(cmd_req) + int'(swap_due) + int'(place_any) +
        int'(move_req && !m_busy);
    if (frame_end && run && acc_pending && kinds > 0) cov_acc_blocked++;
    if (take_ok && kinds > 1) cov_multi_kind++;

    for (int w = 0; w < ENG; w++) begin
      place_vec[w] = 1'b0;
      new_lag[w]   = m_lag[w];
      if (t_manual && manual_req[w]) begin
        place_vec[w] = 1'b1;
        new_lag[w]   = clamp_lag(int'(manual_lag[w]));
        if (int'(manual_lag[w]) > WIN_LAG_MAX) cov_clamp++;
      end
      if (t_cmd && cmd_ok && int'(cmd_dst) == w) begin
        place_vec[w] = 1'b1;
        if (cmd_op == WIN_OP_COPY) new_lag[w] = m_lag[cmd_src];
      end
      if (t_place && place_req[w]) begin
        place_vec[w] = 1'b1;
        new_lag[w]   = clamp_lag(int'(place_lag[w]));
      end
      if (t_move && w == m_shadow) begin
        place_vec[w] = 1'b1;
        new_lag[w]   = clamp_lag(int'(move_lag));
      end
    end
    cancel = m_busy && (move_cancel || manual_any || place_vec[m_shadow] || place_vec[m_victim]);

    // -------------------------------------------------------------------------
    // control outputs
    // -------------------------------------------------------------------------
    for (int w = 0; w < ENG; w++) want_taken[w] = t_manual && manual_req[w];
    if (manual_taken !== want_taken)
      fail($sformatf("manual taken %b, model %b", manual_taken, want_taken));
    if (cmd_taken !== t_cmd || cmd_err !== (t_cmd && !cmd_ok))
      fail($sformatf(
           "command taken %b err %b, model %b %b", cmd_taken, cmd_err, t_cmd, t_cmd && !cmd_ok));
    if (place_taken !== t_place) fail($sformatf("place taken %b, model %b", place_taken, t_place));
    if (move_taken !== t_move) fail($sformatf("move taken %b, model %b", move_taken, t_move));
    if (move_done !== t_swap) fail($sformatf("move done %b, model %b", move_done, t_swap));
    // only the enable and a manual placement report the end of a move
    if (move_cancelled !== (m_busy && (move_cancel || manual_any)))
      fail($sformatf(
           "move cancelled %b, model %b", move_cancelled, m_busy && (move_cancel || manual_any)));
    if (int'(shadow) != m_shadow || int'(victim) != m_victim || move_busy !== m_busy)
      fail($sformatf(
           "shadow %0d victim %0d busy %b, model %0d %0d %b",
           shadow,
           victim,
           move_busy,
           m_shadow,
           m_victim,
           m_busy
           ));
    for (int w = 0; w < ENG; w++) begin
      if (int'(lag[w]) != (place_vec[w] ? new_lag[w] : m_lag[w]))
        fail($sformatf(
             "o_lag[%0d] %0d, model %0d (kinds %b%b%b%b%b, command %0d %0d to %0d, dut %b)",
             w,
             lag[w],
             place_vec[w] ? new_lag[w] : m_lag[w],
             t_manual,
             t_cmd,
             t_swap,
             t_place,
             t_move,
             cmd_op,
             cmd_src,
             cmd_dst,
             u_dut.place_vec
             ));
      if (settling[w] !== (m_settle[w] != 0))
        fail($sformatf("settling[%0d] %b, model count %0d", w, settling[w], m_settle[w]));
      added[w] = (m_settle[w] == 0) && (w != m_shadow);
    end
    diff_on = m_busy && m_settle[m_shadow] == 0;
    ev_cmd = t_cmd;
    ev_swap = t_swap;
    ev_place = t_place;
    ev_manual = t_manual;
    ev_move = t_move;
    ev_boundary = frame_end;

    // -------------------------------------------------------------------------
    // datapath of an enabled cycle
    // -------------------------------------------------------------------------
    if (en && checking) begin
      // engine outputs and the window replica
      for (int w = 0; w < ENG; w++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          ey[w][lane] = engine_y(w, t_now, lane);
          if (longint'($signed(u_dut.engine_y[w][lane])) != ey[w][lane])
            fail($sformatf(
                 "engine %0d lane %0d y %0d, model %0d",
                 w,
                 lane,
                 longint'($signed(
                     u_dut.engine_y[w][lane]
                 )),
                 ey[w][lane]
                 ));
          cov_engine_checks++;
        end
        if (!in_flush && added[w] && !inputs_exact(w, t_now))
          fail($sformatf("engine %0d added with an inexact stream in its span", w));
        if (!added[w] && !inputs_exact(w, t_now)) cov_garbage_settle++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        total = 0;
        for (int w = 0; w < ENG; w++) if (added[w]) total += ey[w][lane];
        if (longint'($signed(y[lane])) != total)
          fail($sformatf(
               "window replica lane %0d %0d, model %0d", lane, longint'($signed(y[lane])), total));
        cov_y_checks++;
      end

      // lanes
      p = (((t_now - CANC_ERR_LAT) % 8) + 8) % 8;
      for (int w = 0; w < ENG; w++) begin
        if (upd_en[w] !== ((m_settle[w] == 0) && (w != m_shadow || (m_busy && eq_state(state)))))
          fail($sformatf("upd_en[%0d] %b", w, upd_en[w]));
        if (is_shadow[w] !== (w == m_shadow))
          fail($sformatf("shadow flag[%0d] %b", w, is_shadow[w]));
        for (int tp = 0; tp < LANES; tp++) begin
          if (int'(err_par[w][tp]) != lane_parity(m_lag[w], tp))
            fail($sformatf("err_par[%0d][%0d] %b at lag %0d", w, tp, err_par[w][tp], m_lag[w]));
          for (int b = 0; b < WIN_BLOCKS; b++) begin
            j   = lane_index(m_lag[w], int'(p), tp);
            tap = 16 * b + 2 * j + tp;
            if (int'(rd_index[w][b][tp]) != j)
              fail($sformatf(
                   "index[%0d][%0d][%0d] %0d, model %0d (lag %0d p %0d)",
                   w,
                   b,
                   tp,
                   rd_index[w][b][tp],
                   j,
                   m_lag[w],
                   p
                   ));
            if (slot[w][b][tp] !== (tap < TAPS)) fail($sformatf("slot[%0d][%0d][%0d]", w, b, tp));
            if (tap >= TAPS) begin
              cov_no_slot++;
              if (rd_coef[w][b][tp] != '0 || force_wr[w][b][tp])
                fail($sformatf("lane %0d/%0d/%0d without a slot reads or forces", w, b, tp));
              continue;
            end
            cov_parity[m_lag[w]%2][tp]++;
            if (int'(regr_block[w][b][tp]) != (m_lag[w] + tap) / 16)
              fail($sformatf(
                   "regressor block[%0d][%0d][%0d] %0d, model %0d",
                   w,
                   b,
                   tp,
                   regr_block[w][b][tp],
                   (m_lag[w] + tap) / 16
                   ));
            if (longint'(rd_coef[w][b][tp]) != m_stored[w][tap])
              fail($sformatf(
                   "read[%0d] tap %0d %0d, model %0d",
                   w,
                   tap,
                   longint'(rd_coef[w][b][tp]),
                   m_stored[w][tap]
                   ));
            if (force_wr[w][b][tp] !== (m_settle[w] > SETTLE - FORCE))
              fail($sformatf(
                   "force[%0d][%0d][%0d] %b, settle %0d", w, b, tp, force_wr[w][b][tp], m_settle[w]
                   ));
            cov_lane_checks++;

            // the LMS engine: force writes, or updates of a lane that may update
            if (m_settle[w] > SETTLE - FORCE) begin
              want = m_copy[w] ? m_stored[m_copy_src][tap] : 0;
              if (longint'(force_data[w][b][tp]) != want)
                fail($sformatf(
                     "force data[%0d] tap %0d %0d, model %0d",
                     w,
                     tap,
                     longint'(force_data[w][b][tp]),
                     want
                     ));
              if (run) writes_q.push_back('{t_now + LMS_WR_LAT, w, b, tp, tap, want});
              cov_force++;
            end else if (run && upd_en[w] && rng.chance(wr_percent)) begin
              writes_q.push_back('{t_now + LMS_WR_LAT, w, b, tp, tap, pick_coef()});
            end
          end
        end
      end

      // shadow difference of the symbols whose outputs the replica adds now
      for (int lane = 0; lane < LANES; lane++) begin
        n = 2 * (t_now - (-7)) + lane;
        want = diff_on ? sat((ey[m_shadow][lane] - ey[m_victim][lane]) >>> 6, 8) : 0;
        if (diff_on) cov_d_on++;
        if (want == 127 || want == -128) cov_dq_sat++;
        dq_sym[n] = want;
      end

      // shadow error of the symbol whose canceller error is on the port now
      p = t_now - CANC_ERR_LAT;
      if (p - 24 > -FLUSH + 40) begin
        for (int lane = 0; lane < LANES; lane++) begin
          n = 2 * p + lane - (cur_lms_origin < 0 ? FRAME_SYMBOLS + cur_lms_origin : cur_lms_origin);
          for (int k = 0; k < 8; k++) begin
            fq[k] = h_fq[ring((n>>>1)+4)][k];
            dq[k] = di_of(n + 4 - k);
            if (dq[k] == 127 || dq[k] == -128) cov_di_sat++;
          end
          if (h_origin[ring((n>>>1)-2)] != 0) cov_origin_nz++;
          if (cur_lms_origin < 0) cov_lms_neg++;
          if (cur_lms_origin > 0) cov_lms_pos++;
          if (h_origin[ring(
                  (n>>>1)-2
              )] == 0 && h_icoef[ring(
                  (n>>>1)-1
              )][INTERP_PRE] == 16384 && h_icoef[ring(
                  (n>>>1)-1
              )][0] == 0 && h_icoef[ring(
                  (n>>>1)-1
              )][7] == 0)
            cov_unit++;
          w_val = shadow_w(fq, dq, h_gq[ring((n>>>1)+4)]);
          if (w_val != 0 && h_origin[ring((n>>>1)-2)] != 0 && cur_lms_origin != 0) cov_w_moved++;
          if (w_val == 127 || w_val == -128) cov_w_sat++;
          want = sat(longint'(canc_err[lane]) - w_val, 8);
          if (want == 127 || want == -128) cov_es_sat++;
          if (longint'(shadow_err[lane]) != want)
            fail($sformatf(
                 "shadow error lane %0d %0d, model %0d (e_q %0d w %0d)",
                 lane,
                 longint'(shadow_err[lane]),
                 want,
                 longint'(canc_err[lane]),
                 w_val
                 ));
          cov_es_checks++;
        end
      end
      cov_cycles++;
    end

    // -------------------------------------------------------------------------
    // model update at the clock edge
    // -------------------------------------------------------------------------
    // requests change only after the edge has sampled them
    @(posedge clk);
    #1;
    if (en) begin
      for (int q = writes_q.size() - 1; q >= 0; q--) begin
        if (writes_q[q].due == t_now) begin
          m_stored[writes_q[q].w][writes_q[q].tap] = writes_q[q].value;
          writes_q.delete(q);
        end
      end
      for (int w = 0; w < ENG; w++) begin
        if (place_vec[w]) begin
          m_lag[w]       = new_lag[w];
          m_settle[w]    = SETTLE;
          m_copy[w]      = t_cmd && cmd_op == WIN_OP_COPY;
          stream_lag[w]  = new_lag[w];
          garbage_end[w] = t_now + STREAM_SETTLE;
        end else if (m_settle[w] > 0) begin
          m_settle[w]--;
        end
      end
      if (t_cmd && cmd_ok && cmd_op == WIN_OP_COPY) m_copy_src = int'(cmd_src);
      if (t_swap) m_shadow = m_victim;
      if (t_move) m_victim = int'(move_victim);
      e_count++;
    end
    if (cancel || t_swap) m_busy = 1'b0;
    else if (t_move) begin
      m_busy   = 1'b1;
      m_frames = 0;
    end else if (m_busy && frame_end && m_frames < 511) m_frames++;

    // counters and request sources
    if (t_manual) cov_manual++;
    if (t_cmd && cmd_ok && cmd_op == WIN_OP_COPY) cov_copy++;
    if (t_cmd && cmd_ok && cmd_op == WIN_OP_CLEAR) cov_clear++;
    if (t_cmd && !cmd_ok) cov_cmd_err++;
    if (t_place) cov_place++;
    if (t_move) cov_move++;
    if (t_swap) cov_swap++;
    if (cancel) cov_cancel++;
    for (int w = 0; w < ENG; w++) if (want_taken[w]) manual_req[w] = 1'b0;
    if (t_cmd) cmd_req = 1'b0;
    if (t_place) place_req = '0;
    if (t_move) move_req = 1'b0;
    move_cancel = 1'b0;
  endtask

  // ===========================================================================
  // Random request sources, as the register file and the placer drive them
  // ===========================================================================
  task automatic random_requests();
    if (rng.below(10000) < rate_manual) begin
      for (int w = 0; w < ENG; w++) begin
        if (rng.chance(40)) begin
          manual_req[w] = 1'b1;
          manual_lag[w] = WIN_LAG_W'(pick_lag());
        end
      end
    end
    if (!cmd_req && rng.below(10000) < rate_cmd) begin
      cmd_req = 1'b1;
      cmd_op = rng.chance(90) ? win_op_e'(rng.chance(50) ? 1 : 2) :
          win_op_e'(rng.chance(50) ? 0 : 3);
      cmd_src = WIN_IDX_W'(rng.chance(90) ? rng.below(ENG) : rng.below(8));
      cmd_dst =
          WIN_IDX_W'(rng.chance(60) ? m_shadow : (rng.chance(90) ? rng.below(ENG) : rng.below(8)));
    end
    if (place_req == '0 && rng.below(10000) < rate_place) begin
      for (int w = 0; w < ENG; w++) begin
        if (rng.chance(35)) begin
          place_req[w] = 1'b1;
          place_lag[w] = WIN_LAG_W'(pick_lag());
        end
      end
    end
    if (!move_req && !m_busy && rng.below(10000) < rate_move) begin
      move_req    = 1'b1;
      move_lag    = WIN_LAG_W'(pick_lag());
      move_victim = WIN_IDX_W'((m_shadow + 1 + rng.below(ENG - 1)) % ENG);
    end
    if (rng.below(10000) < rate_cancel) move_cancel = 1'b1;
    if (rng.below(10000) < rate_acc) acc_pending = !acc_pending;
  endtask

  task automatic run_random(input int clocks);
    repeat (clocks) begin
      random_requests();
      clock(1'b0);
    end
  endtask

  task automatic clear_requests();
    manual_req  = '0;
    cmd_req     = 1'b0;
    place_req   = '0;
    move_req    = 1'b0;
    move_cancel = 1'b0;
    acc_pending = 1'b0;
  endtask

  // reset, then a flush with zero history
  task automatic reset_and_flush();
    checking = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    run   = 1'b0;
    wr_en = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    e_count = -FLUSH;
    x_true.delete();
    dq_sym.delete();
    cur_origin = 0;
    cur_lms_origin = 0;
    for (int t = 0; t < INTERP_TAPS; t++) cur_icoef[t] = (t == INTERP_PRE) ? 16384 : 0;
    for (int t = 0; t < DEPTH; t++) begin
      for (int w = 0; w < ENG; w++) begin
        h_exact[t][w] = 1'b1;
        for (int tap = 0; tap < TAPS; tap++) h_coef[t][w][tap] = 0;
        for (int lane = 0; lane < LANES; lane++) h_stream[t][w][lane] = 0;
      end
    end
    while (e_count < -FLUSH + 40) clock(1'b1);
    checking = 1'b1;
    while (e_count < 0) clock(1'b1);
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  // wait for the first clock of a given frame phase in an enabled cycle
  task automatic to_phase(input int phase);
    while (!(en && int'(phi) == (phase + 7) % 8)) clock(1'b0);
  endtask

  task automatic wait_boundary();
    do clock(1'b0); while (!ev_boundary);
  endtask

  // a move whose swap is blocked by an access, then command, swap and placer
  // placement pending together: they are taken one per boundary in that order
  task automatic precedence_sequence();
    int target;
    int other;
    clear_requests();
    shadow_dwell = 8'd1;
    state = ST_EQUALIZER;
    while (m_busy || m_settle[m_shadow] != 0) clock(1'b0);
    to_phase(0);
    move_req    = 1'b1;
    move_lag    = WIN_LAG_W'(400 + rng.below(200));
    move_victim = WIN_IDX_W'((m_shadow + 1) % ENG);
    wait_boundary();
    if (!ev_move) fail("directed move not taken");
    target = (m_victim + 1) % ENG;
    if (target == m_shadow) target = (target + 1) % ENG;
    other = (target + 1) % ENG;
    while (other == m_shadow || other == m_victim) other = (other + 1) % ENG;
    // the swap is due at the fifth boundary
    repeat (4) wait_boundary();
    acc_pending      = 1'b1;
    cmd_req          = 1'b1;
    cmd_op           = WIN_OP_CLEAR;
    cmd_dst          = WIN_IDX_W'(target);
    cmd_src          = '0;
    place_req        = '0;
    place_req[other] = 1'b1;
    place_lag[other] = WIN_LAG_W'(700);
    repeat (3) begin
      wait_boundary();
      if (ev_cmd || ev_swap || ev_place) fail("change taken while an access is pending");
    end
    acc_pending = 1'b0;
    wait_boundary();
    if (!ev_cmd || ev_swap || ev_place) fail("command not taken first");
    wait_boundary();
    if (!ev_swap || ev_place) fail("swap not taken second");
    wait_boundary();
    if (!ev_place) fail("placer placement not taken third");

    // a manual placement wins over a command at one boundary
    to_phase(1);
    manual_req[target] = 1'b1;
    manual_lag[target] = WIN_LAG_W'(1010);
    cmd_req = 1'b1;
    cmd_op = WIN_OP_COPY;
    cmd_src = WIN_IDX_W'(other);
    cmd_dst = WIN_IDX_W'(m_shadow);
    wait_boundary();
    if (!ev_manual || ev_cmd) fail("manual placement not taken before the command");
    if (m_lag[target] != WIN_LAG_MAX) fail("manual lag above the limit not clamped");
    wait_boundary();
    if (!ev_cmd) fail("copy not taken after the manual placement");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rng = new(64'($urandom()) ^ 64'h5EED_0F_5A1D);
    rst_n = 1'b0;
    en = 1'b0;
    phi = '0;
    run = 1'b0;
    state = ST_ECHO;
    stream = '0;
    ffe_coef = '0;
    gain = '0;
    canc_err = '0;
    origin = '0;
    icoef = '0;
    lms_origin = '0;
    wr_en = '0;
    wr_coef = '0;
    manual_lag = '0;
    cmd_op = WIN_OP_NONE;
    cmd_src = '0;
    cmd_dst = '0;
    place_lag = '0;
    move_lag = '0;
    move_victim = '0;
    shadow_dwell = 8'd2;
    clear_requests();
    en_percent = 100;
    wr_percent = 40;
    small_percent = 40;
    origin_percent = 2;
    coef_percent = 3;
    rate_manual = 0;
    rate_cmd = 0;
    rate_place = 0;
    rate_move = 0;
    rate_cancel = 0;
    rate_acc = 0;

    // a manual placement written during the flush waits for the run
    reset_and_flush();
    run_random(600);

    // echo-only: manual, command and direct placements
    rate_manual = 40;
    rate_cmd    = 40;
    rate_place  = 60;
    rate_acc    = 30;
    run_random(6000);
    en_percent = 70;
    run_random(3000);

    // equalizer and later: shadow moves with short dwells
    en_percent  = 100;
    state       = ST_EQUALIZER;
    rate_manual = 6;
    rate_cmd    = 10;
    rate_place  = 4;
    rate_move   = 300;
    rate_cancel = 3;
    for (int round = 0; round < 6; round++) begin
      shadow_dwell = 8'(rng.below(4));
      state = round % 3 == 2 ? ST_DATA : ST_EQUALIZER;
      run_random(2500);
    end
    en_percent = 60;
    state = ST_DFE_EXPORT;
    run_random(4000);

    // directed precedence and interlock
    en_percent = 100;
    rate_manual = 0;
    rate_cmd = 0;
    rate_place = 0;
    rate_move = 0;
    rate_cancel = 0;
    rate_acc = 0;
    precedence_sequence();

    // reset in mid-run, then moves again
    reset_and_flush();
    state = ST_DATA;
    rate_move = 400;
    rate_cancel = 2;
    rate_manual = 4;
    rate_acc = 20;
    shadow_dwell = 8'd0;
    run_random(4000);

    $display(
        "unit_win: %0d enabled cycles, %0d replica, %0d engine, %0d lane, %0d shadow error checks",
        cov_cycles, cov_y_checks, cov_engine_checks, cov_lane_checks, cov_es_checks);
    $display("unit_win: manual %0d, copy %0d, clear %0d, command errors %0d, placer %0d, moves %0d",
             cov_manual, cov_copy, cov_clear, cov_cmd_err, cov_place, cov_move);
    $display(
        "unit_win: swaps %0d, cancels %0d, boundaries held by an access %0d, several kinds due %0d",
        cov_swap, cov_cancel, cov_acc_blocked, cov_multi_kind);
    $display(
        "unit_win: force writes %0d, settle cycles with an inexact stream %0d, clamped lags %0d",
        cov_force, cov_garbage_settle, cov_clamp);
    $display("unit_win: lag parity x tap parity %0d %0d %0d %0d, lanes without a slot %0d",
             cov_parity[0][0], cov_parity[0][1], cov_parity[1][0], cov_parity[1][1], cov_no_slot);
    $display(
        "unit_win: shadow difference on %0d, Dq saturated %0d, w saturated %0d, e_s saturated %0d",
        cov_d_on, cov_dq_sat, cov_w_sat, cov_es_sat);
    $display("unit_win: shadow checks at replica origin not 0 %0d, error origin < 0 %0d, > 0 %0d",
             cov_origin_nz, cov_lms_neg, cov_lms_pos);
    $display("unit_win: unit tap at origin 0 %0d, Cq saturated %0d, Di saturated %0d", cov_unit,
             cov_cq_sat, cov_di_sat);
    $display("unit_win: w not 0 with both origins not 0 %0d", cov_w_moved);
    if (cov_manual == 0 || cov_copy == 0 || cov_clear == 0 || cov_cmd_err == 0 || cov_place == 0 ||
        cov_move == 0 || cov_swap == 0 || cov_cancel == 0 || cov_acc_blocked == 0 ||
        cov_multi_kind == 0 || cov_force == 0 || cov_garbage_settle == 0 || cov_clamp == 0 ||
        cov_parity[0][0] == 0 || cov_parity[0][1] == 0 || cov_parity[1][0] == 0 ||
        cov_parity[1][1] == 0 || cov_no_slot == 0 || cov_d_on == 0 || cov_dq_sat == 0 ||
        cov_w_sat == 0 || cov_es_sat == 0 || cov_origin_nz == 0 || cov_lms_neg == 0 ||
        cov_lms_pos == 0 || cov_unit == 0 || cov_cq_sat == 0 || cov_di_sat == 0 ||
        cov_w_moved == 0)
      $fatal(1, "FAIL unit_win: a case was not reached");
    $display("PASS unit_win: window engines, roles, moves and shadow error match the model");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "FAIL unit_win: timeout");
  end

endmodule
