// =============================================================================
// apd_placer.sv : window placer energy search of one pair
// =============================================================================

module apd_placer
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL
) (
    input  logic                                                                i_clk,
    input  logic                                                                i_rst_n,
    input  logic                                                                i_en,
    input  logic                                                                i_run,
    input  train_state_e                                                        i_state,
    input  logic         [         PHASE_W-1:0]                                 i_lms_rd_phase,
    // configuration
    input  logic                                                                i_enable,
    input  logic         [                 7:0]                                 i_dwell,
    input  logic         [                 7:0]                                 i_sweep_dwell,
    input  logic         [ PLACER_ENERGY_W-1:0]                                 i_thresh,
    input  logic         [    PLACER_MAG_W-1:0]                                 i_keep,
    input  logic         [                 3:0]                                 i_shift,
    input  logic         [                 3:0]                                 i_hold,
    input  logic         [     WIN_ENGINES-1:0]                                 i_lock,
    // error and regressors of cycle E
    input  errq_t        [           LANES-1:0]                                 i_err,
    input  logic         [           LANES-1:0]                                 i_err_ok,
    input  regq_t        [REGR_BLOCKS_FULL-1:0]                                 i_regr,
    // window state
    // a window lane read holds WIN_COEF_W filter bits above COEF_XFRAC fraction bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  lms_coef_t    [     WIN_ENGINES-1:0][     WIN_BLOCKS-1:0][LANES-1:0] i_lane_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [     WIN_ENGINES-1:0][     WIN_BLOCKS-1:0][LANES-1:0] i_lane_slot,
    input  logic         [     WIN_ENGINES-1:0][      WIN_LAG_W-1:0]            i_lag,
    input  logic         [       WIN_IDX_W-1:0]                                 i_shadow,
    // settling engines still cover their taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [     WIN_ENGINES-1:0]                                 i_settling,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                                i_move_busy,
    input  logic                                                                i_move_done,
    // requests to the window engines
    output logic         [     WIN_ENGINES-1:0]                                 o_place_req,
    output logic         [     WIN_ENGINES-1:0][      WIN_LAG_W-1:0]            o_place_lag,
    input  logic                                                                i_place_taken,
    output logic                                                                o_move_req,
    output logic         [       WIN_LAG_W-1:0]                                 o_move_lag,
    output logic         [       WIN_IDX_W-1:0]                                 o_move_victim,
    input  logic                                                                i_move_taken,
    output logic                                                                o_move_cancel,
    // last pass
    output logic         [     PLACER_KEPT-1:0][   PLACER_BIN_W-1:0]            o_bin,
    output logic         [     PLACER_KEPT-1:0][PLACER_ENERGY_W-1:0]            o_energy
);

  // verilog_format: off
  // ===========================================================================
  // Geometry and widths
  // ===========================================================================
  localparam int BIN_PAIRS   = PLACER_BINS / 2;
  localparam int PAIR_W      = $clog2(BIN_PAIRS);
  localparam int HOLD_W      = 4;
  localparam int RANK_W      = $clog2(WIN_ENGINES + 1);
  localparam int ENERGY_W    = 19;

  localparam int WIN_SPAN    = WIN_TAPS - 1;
  localparam int BIN_SPAN    = BLOCK_TAPS - 1;
  localparam int POS_W       = WIN_LAG_W + 2;
  localparam int POS_BACK    = 4;

  localparam logic [PAIR_W-1:0]  LAST_PAIR  = PAIR_W'(BIN_PAIRS - 1);
  // verilog_format: on

  // ===========================================================================
  // Types and helpers
  // ===========================================================================
  typedef struct packed {
    logic [PLACER_BIN_W-1:0] bin;
    logic [ENERGY_W-1:0]     energy;
  } kept_t;

  function automatic logic direct_state(input train_state_e state);
    return state inside {ST_ECHO, ST_XTALK};
  endfunction

  // window position of a bin: 16b - 4, clamped to the window range
  function automatic logic [WIN_LAG_W-1:0] bin_position(input logic [PLACER_BIN_W-1:0] bin);
    logic signed [POS_W-1:0] position;
    position = $signed({2'b00, bin, 4'b0000}) - POS_W'(POS_BACK);
    if (position < POS_W'(ECHO_TAPS)) return WIN_LAG_W'(ECHO_TAPS);
    if (position > POS_W'(WIN_LAG_MAX)) return WIN_LAG_W'(WIN_LAG_MAX);
    return position[WIN_LAG_W-1:0];
  endfunction

  // ===========================================================================
  // Pass control and bin energies, cycles E to E+4
  // ===========================================================================
  logic                           restart;
  logic                           fin_valid;
  logic                           fin_end;
  logic [PAIR_W-1:0]              fin_pair;
  logic [       1:0][ENERGY_W-1:0] fin_energy;

  apd_placer_energy u_energy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (i_en),
      .i_run         (i_run),
      .i_state       (i_state),
      .i_lms_rd_phase(i_lms_rd_phase),
      .i_enable      (i_enable),
      .i_dwell       (i_dwell),
      .i_sweep_dwell (i_sweep_dwell),
      .i_shift       (i_shift),
      .i_err         (i_err),
      .i_err_ok      (i_err_ok),
      .i_regr        (i_regr),
      .o_restart     (restart),
      .o_fin         (fin_valid),
      .o_fin_end     (fin_end),
      .o_fin_pair    (fin_pair),
      .o_energy      (fin_energy)
  );

  // ===========================================================================
  // Coverage
  // ===========================================================================
  logic [PLACER_BIN_W-1:0] enter_bin;
  logic                    enter_covered;

  always_comb begin
    logic [POS_W-1:0] bin_low;
    logic [POS_W-1:0] lag;
    logic             meets;
    bin_low       = POS_W'({enter_bin, 4'b0000});
    enter_covered = bin_low < POS_W'(ECHO_TAPS);
    for (int w = 0; w < WIN_ENGINES; w++) begin
      lag   = POS_W'(i_lag[w]);
      meets = (lag <= bin_low + POS_W'(BIN_SPAN)) && (bin_low <= lag + POS_W'(WIN_SPAN));
      if (meets && (i_shadow != WIN_IDX_W'(w) || i_move_busy)) begin
        enter_covered = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Kept list, phases 4 and 5 of the next frame
  // ===========================================================================
  logic                    enter_a_r;
  logic                    enter_b_r;
  logic  [     PAIR_W-1:0] enter_pair_r;
  logic  [   ENERGY_W-1:0] odd_energy_r;
  logic                    enter_valid;
  logic  [   ENERGY_W-1:0] enter_energy;
  logic  [PLACER_KEPT-1:0] beats;
  kept_t [PLACER_KEPT-1:0] kept_r;
  kept_t [PLACER_KEPT-1:0] kept_nxt;
  logic                    sample_r;
  logic                    decide_r;

  assign enter_valid  = enter_a_r || enter_b_r;
  assign enter_bin    = {enter_pair_r, enter_b_r};
  assign enter_energy = enter_b_r ? odd_energy_r : fin_energy[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_a_r <= 1'b0;
      enter_b_r <= 1'b0;
      sample_r  <= 1'b0;
      decide_r  <= 1'b0;
    end else if (i_en) begin
      enter_a_r <= fin_valid && fin_end && !restart;
      enter_b_r <= enter_a_r && !restart;
      sample_r  <= enter_b_r && enter_pair_r == LAST_PAIR && !restart;
      decide_r  <= sample_r && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (fin_valid && fin_end) begin
        enter_pair_r <= fin_pair;
      end
      if (enter_a_r) begin
        odd_energy_r <= fin_energy[1];
      end
    end
  end

  // the list is sorted, so beats is a thermometer from the tail
  always_comb begin
    for (int k = 0; k < PLACER_KEPT; k++) begin
      beats[k] = enter_energy > kept_r[k].energy;
    end
    kept_nxt = kept_r;
    for (int k = 0; k < PLACER_KEPT; k++) begin
      if (beats[k]) begin
        if (k > 0 && beats[k-1]) kept_nxt[k] = kept_r[k-1];
        else kept_nxt[k] = '{bin: enter_bin, energy: enter_energy};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= '0;
    end else if (restart || (i_en && decide_r)) begin
      kept_r <= '0;
    end else if (i_en && enter_valid && !enter_covered) begin
      kept_r <= kept_nxt;
    end
  end

  // ===========================================================================
  // Magnitudes, cycles E+1 to E+4
  // ===========================================================================
  logic [WIN_ENGINES-1:0][PLACER_MAG_W-1:0] mag;

  apd_placer_mag u_mag (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (i_en),
      .i_lms_rd_phase(i_lms_rd_phase),
      .i_lane_coef   (i_lane_coef),
      .i_lane_slot   (i_lane_slot),
      .o_mag         (mag)
  );

  // ===========================================================================
  // End of pass: inputs in phase 6
  // ===========================================================================
  logic [WIN_ENGINES-1:0][     HOLD_W-1:0] hold_r;
  logic [WIN_ENGINES-1:0]                  cand_s;
  logic [WIN_ENGINES-1:0][WIN_ENGINES-1:0] before_s;
  logic [PLACER_KEPT-1:0]                  above_s;
  logic [  WIN_IDX_W-1:0]                  shadow_s;
  logic                                    direct_s;
  logic                                    busy_s;
  logic                                    pending_s;

  always_ff @(posedge i_clk) begin
    if (i_en && sample_r) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        cand_s[w] <= i_shadow != WIN_IDX_W'(w) && !i_lock[w] && mag[w] < i_keep &&
            hold_r[w] == '0;
        for (int v = 0; v < WIN_ENGINES; v++) begin
          before_s[v][w] <= (mag[v] < mag[w]) || (mag[v] == mag[w] && v < w);
        end
      end
      for (int k = 0; k < PLACER_KEPT; k++) begin
        above_s[k] <= PLACER_ENERGY_W'(kept_r[k].energy) > i_thresh;
      end
      shadow_s  <= i_shadow;
      direct_s  <= direct_state(i_state);
      busy_s    <= i_move_busy;
      pending_s <= (|o_place_req) || o_move_req;
    end
  end

  // ===========================================================================
  // End of pass: decision in phase 7
  // ===========================================================================
  // rank: position of an engine among the candidates, least M_w first
  logic [WIN_ENGINES-1:0][   RANK_W-1:0] rank;
  logic [     RANK_W-1:0]                bins_above;
  logic [WIN_ENGINES-1:0]                place_pick;
  logic [WIN_ENGINES-1:0][WIN_LAG_W-1:0] place_pick_lag;
  logic                                  move_pick;
  logic [  WIN_IDX_W-1:0]                move_pick_victim;
  logic                                  decide;

  always_comb begin
    bins_above = '0;
    for (int k = 0; k < PLACER_KEPT; k++) begin
      bins_above = bins_above + RANK_W'(above_s[k]);
    end
    move_pick_victim = '0;
    for (int w = 0; w < WIN_ENGINES; w++) begin
      rank[w] = '0;
      for (int v = 0; v < WIN_ENGINES; v++) begin
        if (v != w) rank[w] = rank[w] + RANK_W'(cand_s[v] && before_s[v][w]);
      end
      place_pick[w]     = !direct_s ? 1'b0 : cand_s[w] && rank[w] < bins_above;
      place_pick_lag[w] = bin_position(kept_r[rank[w][1:0]].bin);
      if (cand_s[w] && rank[w] == '0) move_pick_victim = WIN_IDX_W'(w);
    end
    move_pick = !direct_s && !busy_s && above_s[0] && (|cand_s);
  end

  assign decide = i_en && decide_r && !restart && !pending_s;

  // ===========================================================================
  // Last pass
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bin    <= '0;
      o_energy <= '0;
    end else if (i_en && decide_r && !restart) begin
      for (int k = 0; k < PLACER_KEPT; k++) begin
        o_bin[k]    <= kept_r[k].bin;
        o_energy[k] <= PLACER_ENERGY_W'(kept_r[k].energy);
      end
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic [WIN_IDX_W-1:0] move_shadow_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_place_req       <= '0;
      o_place_lag       <= '0;
      o_move_req        <= 1'b0;
      o_move_lag        <= '0;
      o_move_victim     <= '0;
      move_shadow_idx_r <= '0;
    end else if (restart) begin
      o_place_req <= '0;
      o_move_req  <= 1'b0;
    end else if (decide) begin
      o_place_req <= place_pick;
      for (int w = 0; w < WIN_ENGINES; w++) begin
        if (place_pick[w]) o_place_lag[w] <= place_pick_lag[w];
      end
      if (move_pick) begin
        o_move_req        <= 1'b1;
        o_move_lag        <= bin_position(kept_r[0].bin);
        o_move_victim     <= move_pick_victim;
        move_shadow_idx_r <= shadow_s;
      end
    end else begin
      if (i_place_taken) o_place_req <= '0;
      if (i_move_taken) o_move_req <= 1'b0;
    end
  end

  // ===========================================================================
  // Hold counts
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        if ((i_place_taken && o_place_req[w]) ||
            (i_move_done && (o_move_victim == WIN_IDX_W'(w) || move_shadow_idx_r == WIN_IDX_W'(w))))
        begin
          hold_r[w] <= i_hold;
        end else if (i_en && decide_r && !restart && hold_r[w] != '0) begin
          hold_r[w] <= hold_r[w] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Move cancel
  // ===========================================================================
  logic cancel_want;
  logic cancel_seen_r;

  assign cancel_want = !i_enable && i_move_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_seen_r <= 1'b0;
      o_move_cancel <= 1'b0;
    end else begin
      cancel_seen_r <= cancel_want;
      o_move_cancel <= cancel_want && !cancel_seen_r;
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (ECHO_TAPS % BLOCK_TAPS != 0 || ECHO_TAPS < BLOCK_TAPS || ECHO_TAPS > WIN_LAG_MAX) begin : g_bad_taps
    $error("apd_placer: ECHO_TAPS out of range");
  end

  // requests hold until taken or withdrawn
  a_place_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_place_req) && !i_place_taken && !restart |=> $stable(
      o_place_req
  ) && $stable(
      o_place_lag
  ));
  a_move_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move_req && !i_move_taken && !restart |=>
      o_move_req && $stable(
      o_move_lag
  ) && $stable(
      o_move_victim
  ));
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((|o_place_req) && o_move_req));
  a_withdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    restart |=> !(|o_place_req) && !o_move_req);

  // victims are active and unlocked when chosen
  a_victim_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && move_pick |-> move_pick_victim != shadow_s && cand_s[move_pick_victim]);
  a_victim_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move_req |-> o_move_victim != i_shadow);
  a_place_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> (place_pick & ~cand_s) == '0);
  a_place_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> $countones(
      place_pick
  ) <= int'(bins_above));
  a_no_move_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && move_pick |-> !busy_s && !pending_s);

  // lags inside the window range
  for (genvar w = 0; w < WIN_ENGINES; w++) begin : g_lag_check
    a_place_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_place_req[w] |-> o_place_lag[w] >= WIN_LAG_W'(ECHO_TAPS) &&
          o_place_lag[w] <= WIN_LAG_W'(WIN_LAG_MAX));
  end
  a_move_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move_req |-> o_move_lag >= WIN_LAG_W'(ECHO_TAPS) && o_move_lag <= WIN_LAG_W'(WIN_LAG_MAX));

  // kept lists sorted by falling energy
  for (genvar k = 1; k < PLACER_KEPT; k++) begin : g_sorted
    a_kept_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept_r[k-1].energy >= kept_r[k].energy);
    a_last_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_energy[k-1] >= o_energy[k]);
  end

  // one bin enters per cycle
  a_enter_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enter_a_r && enter_b_r));


  // the cancel is a single pulse
  a_cancel_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move_cancel |=> !o_move_cancel);
`endif

endmodule
