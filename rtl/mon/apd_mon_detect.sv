// =============================================================================
// apd_mon_detect.sv : skew and pair-swap detection from the partner PRBS
// =============================================================================

module apd_mon_detect
  import apd_pkg::*;
#(
    parameter int PRBS_LANE_STEP = 4096
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_en,
    input  logic                                       i_master,
    input  logic         [  PHASE_W-1:0]               i_phi,
    input  train_state_e                               i_state,
    input  logic         [NUM_PAIRS-1:0][   LANES-1:0] i_dec_bit,
    input  logic                                       i_auto,
    input  logic                                       i_detect,
    input  logic                                       i_detect_restart,
    input  logic         [          3:0]               i_det_w,
    input  logic         [         15:0]               i_det_start,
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

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int PRBS_ORDER = 15;
  localparam int PRBS_PERIOD = 2 ** PRBS_ORDER - 1;
  localparam int LANE_RANGE = 3;
  localparam int DWELLS = 2 * LANE_RANGE + 1;
  localparam int DWELL_IDX_W = 3;
  localparam int DELTA_MAX = 16;
  localparam int SPREAD_MAX = 16;
  localparam int OFFSETS = 2 * DELTA_MAX + 1;
  localparam int OFFSET_IDX_W = 6;
  localparam int DET_W_MIN = 8;
  localparam int DET_W_MAX = 15;
  localparam int CYCLE_W = DET_W_MAX - 1;
  localparam int COUNT_W = DET_W_MAX + 1;
  localparam int FRAMES_W = 16;
  localparam int LANE_W = 2;
  localparam int REL_W = 3;
  localparam int SLOT_W = 4;
  localparam int DELTA_W = 6;
  localparam int OTHERS = NUM_PAIRS - 1;

  // decisions kept: pair 0 back to the oldest reference tap, the others back
  // to the 16-symbol delay, both counted from lane 1 of the current cycle
  localparam int SEQ0_LEN = (LANES - 1) + (OFFSETS - 1) + PRBS_ORDER;
  localparam int SEQP_LEN = (LANES - 1) + DELTA_MAX + 1;
  localparam int HIST0_LEN = SEQ0_LEN - LANES;
  localparam int HISTP_LEN = SEQP_LEN - LANES;

  typedef logic [PRBS_ORDER-1:0] poly_t;
  typedef logic [2*PRBS_ORDER-2:0] poly_wide_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [SLOT_W-1:0] slot_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [DELTA_W:0] amount_t;
  typedef logic [1:0] times_t;

  // ===========================================================================
  // Reference masks
  // ===========================================================================
  // A training PRBS with characteristic polynomial C(x) obeys the recurrence
  // of C. If x^e mod C(x) has bit k set, b[m - 14 + k] is a term of
  // b[m - 14 + e]. With e = 14 + (4096 r mod 32767), bit 14 - a of the
  // remainder weighs the decision of age a in ref[m] = b0[m + 4096 r]. The
  // powers are formed by squaring at elaboration.
  //
  // PRBS_M (x^15 + x^14 + 1): b[n + 15] = b[n + 1] ^ b[n], C(x) = x^15 + x + 1
  // PRBS_S (x^15 + x^14 + x^10 + x^5 + 1): b[n + 15] = b[n + 10] ^ b[n + 5]
  //   ^ b[n + 1] ^ b[n], C(x) = x^15 + x^10 + x^5 + x + 1
  localparam poly_wide_t CHAR_MASTER = poly_wide_t'((1 << PRBS_ORDER) | 3);
  localparam poly_wide_t CHAR_SLAVE = poly_wide_t'((1 << PRBS_ORDER) | (1 << 10) | (1 << 5) | 3);

  function automatic poly_t poly_mulmod(input poly_t a, input poly_t b, input poly_wide_t char_poly);
    poly_wide_t prod;
    prod = '0;
    for (int i = 0; i < PRBS_ORDER; i++) begin
      if (b[i]) prod = prod ^ (poly_wide_t'(a) << i);
    end
    for (int i = 2 * PRBS_ORDER - 2; i >= PRBS_ORDER; i--) begin
      if (prod[i]) prod = prod ^ (char_poly << (i - PRBS_ORDER));
    end
    return prod[PRBS_ORDER-1:0];
  endfunction

  function automatic poly_t poly_power(input int exponent, input poly_wide_t char_poly);
    poly_t result;
    poly_t base;
    result = poly_t'(1);
    base   = poly_t'(2);
    for (int i = 0; i < 16; i++) begin
      if (exponent[i]) result = poly_mulmod(result, base, char_poly);
      base = poly_mulmod(base, base, char_poly);
    end
    return result;
  endfunction

  // bit a of mask k selects the decision of age a for r = k - 3
  function automatic poly_t ref_mask(input int dwell, input poly_wide_t char_poly);
    int    shift;
    poly_t remainder;
    poly_t mask;
    shift = (PRBS_LANE_STEP * (dwell - LANE_RANGE)) % PRBS_PERIOD;
    if (shift < 0) shift = shift + PRBS_PERIOD;
    remainder = poly_power(PRBS_ORDER - 1 + shift, char_poly);
    for (int a = 0; a < PRBS_ORDER; a++) begin
      mask[a] = remainder[PRBS_ORDER-1-a];
    end
    return mask;
  endfunction

  // the partner of a slave is the master, and the other way round
  localparam poly_t MASK_OF_MASTER[DWELLS] = '{
      ref_mask(0, CHAR_MASTER),
      ref_mask(1, CHAR_MASTER),
      ref_mask(2, CHAR_MASTER),
      ref_mask(3, CHAR_MASTER),
      ref_mask(4, CHAR_MASTER),
      ref_mask(5, CHAR_MASTER),
      ref_mask(6, CHAR_MASTER)
  };

  localparam poly_t MASK_OF_SLAVE[DWELLS] = '{
      ref_mask(0, CHAR_SLAVE),
      ref_mask(1, CHAR_SLAVE),
      ref_mask(2, CHAR_SLAVE),
      ref_mask(3, CHAR_SLAVE),
      ref_mask(4, CHAR_SLAVE),
      ref_mask(5, CHAR_SLAVE),
      ref_mask(6, CHAR_SLAVE)
  };

  // ===========================================================================
  // Decision history
  // ===========================================================================
  logic [HIST0_LEN-1:0] hist0_r;
  logic [OTHERS-1:0][HISTP_LEN-1:0] histp_r;
  logic [SEQ0_LEN-1:0] seq0;
  logic [OTHERS-1:0][SEQP_LEN-1:0] seqp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist0_r <= '0;
      histp_r <= '0;
    end else if (i_en) begin
      hist0_r <= {hist0_r[HIST0_LEN-LANES-1:0], i_dec_bit[0][0], i_dec_bit[0][1]};
      for (int p = 0; p < OTHERS; p++) begin
        histp_r[p] <= {histp_r[p][HISTP_LEN-LANES-1:0], i_dec_bit[p+1][0], i_dec_bit[p+1][1]};
      end
    end
  end

  // newest first: lane 1 has age 0 and lane 0 age 1
  assign seq0 = {hist0_r, i_dec_bit[0][0], i_dec_bit[0][1]};

  always_comb begin
    for (int p = 0; p < OTHERS; p++) begin
      seqp[p] = {histp_r[p], i_dec_bit[p+1][0], i_dec_bit[p+1][1]};
    end
  end

  // ===========================================================================
  // Start, dwells and abandon
  // ===========================================================================
  train_state_e                   state_prev_r;
  logic         [   FRAMES_W-1:0] frames_r;
  logic                           armed_r;
  logic                           running_r;
  logic         [DWELL_IDX_W-1:0] dwell_r;
  cycle_t                         cycle_r;
  logic         [            3:0] det_w_r;

  logic                           in_eq;
  logic                           entry;
  logic         [   FRAMES_W-1:0] frames_now;
  logic                           restart;
  logic                           check;
  logic                           start;
  logic                           leave;
  logic                           kill;
  logic                           dwell_cycle;
  logic         [            3:0] det_w_limited;
  logic         [            3:0] det_w_now;
  logic         [DWELL_IDX_W-1:0] dwell_now;
  cycle_t                         cycle_now;
  cycle_t                         cycle_last;
  logic                           last_cycle;
  logic                           final_cycle;

  always_comb begin
    if (i_det_w < 4'(DET_W_MIN)) begin
      det_w_limited = 4'(DET_W_MIN);
    end else begin
      det_w_limited = i_det_w;
    end
  end

  assign in_eq = i_state == ST_EQUALIZER;
  assign entry = i_en && in_eq && (state_prev_r != ST_EQUALIZER);
  assign frames_now = entry ? '0 : frames_r;
  assign restart = i_detect_restart && in_eq;
  assign check       = i_en && in_eq && (i_phi == '0) && (armed_r || entry) &&
      (frames_now >= i_det_start) && !restart;
  assign start = check && i_detect;
  assign leave = i_en && !in_eq && running_r;
  assign kill = restart || leave;
  assign dwell_cycle = i_en && in_eq && (running_r || start) && !restart;

  assign det_w_now = start ? det_w_limited : det_w_r;
  assign dwell_now = start ? '0 : dwell_r;
  assign cycle_now = start ? '0 : cycle_r;
  assign cycle_last = (cycle_t'(1) << (det_w_now - 4'd1)) - cycle_t'(1);
  assign last_cycle = cycle_now == cycle_last;
  assign final_cycle = last_cycle && (dwell_now == DWELL_IDX_W'(DWELLS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r <= ST_SILENT;
      frames_r     <= '0;
      armed_r      <= 1'b0;
      running_r    <= 1'b0;
      dwell_r      <= '0;
      cycle_r      <= '0;
      det_w_r      <= 4'(DET_W_MIN);
    end else begin
      if (i_en) begin
        state_prev_r <= i_state;
        if (!in_eq) begin
          frames_r <= '0;
        end else if (i_phi == PHASE_W'(FRAME_CYCLES - 1) && frames_now != '1) begin
          frames_r <= frames_now + FRAMES_W'(1);
        end else begin
          frames_r <= frames_now;
        end
      end

      if (restart) begin
        armed_r <= 1'b1;
      end else if (check || (i_en && !in_eq)) begin
        armed_r <= 1'b0;
      end else if (entry) begin
        armed_r <= 1'b1;
      end

      if (start) begin
        det_w_r <= det_w_limited;
      end

      if (kill) begin
        running_r <= 1'b0;
      end else if (dwell_cycle) begin
        running_r <= !final_cycle;
        dwell_r   <= last_cycle ? dwell_now + DWELL_IDX_W'(1) : dwell_now;
        cycle_r   <= last_cycle ? '0 : cycle_now + cycle_t'(1);
      end
    end
  end

  // ===========================================================================
  // Reference and delayed decisions of the cycle
  // ===========================================================================
  // ref[n - j] for j = 0 to 32 on both lanes, and b_p[n - 16]
  poly_t                           mask;
  logic  [ LANES-1:0][OFFSETS-1:0] ref_bits;
  logic  [OTHERS-1:0][  LANES-1:0] delayed_bits;
  logic  [ LANES-1:0][OFFSETS-1:0] ref_r;
  logic  [OTHERS-1:0][  LANES-1:0] bit_r;
  logic                            first_r;
  logic                            last_r;

  assign mask = i_master ? MASK_OF_SLAVE[dwell_now] : MASK_OF_MASTER[dwell_now];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j < OFFSETS; j++) begin
        ref_bits[lane][j] = ^(mask & seq0[(1-lane)+j+:PRBS_ORDER]);
      end
      for (int p = 0; p < OTHERS; p++) begin
        delayed_bits[p][lane] = seqp[p][(1-lane)+DELTA_MAX];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      ref_r   <= ref_bits;
      bit_r   <= delayed_bits;
      first_r <= cycle_now == '0;
      last_r  <= last_cycle;
    end
  end

  // ===========================================================================
  // Correlators, one clock behind the cycle
  // ===========================================================================
  logic                                 step_r;
  logic                                 capture_r;
  logic                                 find_r;
  logic                                 record_r;
  logic [COUNT_W-1:0]                   thresh;
  logic [ OTHERS-1:0]                   corr_found;
  logic [ OTHERS-1:0][OFFSET_IDX_W-1:0] corr_index;

  // 2^DET_W decisions per dwell, found at 3/4 of them in agreement
  assign thresh = COUNT_W'(3) << (det_w_r - 4'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r    <= 1'b0;
      capture_r <= 1'b0;
      find_r    <= 1'b0;
      record_r  <= 1'b0;
    end else begin
      step_r    <= dwell_cycle && !kill;
      capture_r <= step_r && last_r && !kill;
      find_r    <= capture_r && !kill;
      record_r  <= find_r && !kill;
    end
  end

  for (genvar p = 0; p < OTHERS; p++) begin : g_corr
    apd_mon_corr #(
        .OFFSETS(OFFSETS),
        .COUNT_W(COUNT_W),
        .INDEX_W(OFFSET_IDX_W)
    ) u_corr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_step   (step_r),
        .i_first  (first_r),
        .i_bit    (bit_r[p]),
        .i_ref    (ref_r),
        .i_capture(capture_r),
        .i_find   (find_r),
        .i_thresh (thresh),
        .o_found  (corr_found[p]),
        .o_index  (corr_index[p])
    );
  end

  // ===========================================================================
  // Findings per dwell
  // ===========================================================================
  // A pair keeps its first finding, and a pair never found counts as r = 0
  // and Delta = 0.
  logic   [DWELL_IDX_W-1:0] record_count_r;
  times_t [     OTHERS-1:0] times_r;
  rel_t   [     OTHERS-1:0] rel_r;
  delta_t [     OTHERS-1:0] delta_r;
  logic                     eval_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_count_r <= '0;
      times_r        <= '0;
      rel_r          <= '0;
      delta_r        <= '0;
      eval_a_r       <= 1'b0;
    end else begin
      eval_a_r <= record_r && !kill && (record_count_r == DWELL_IDX_W'(DWELLS - 1));
      if (start) begin
        record_count_r <= '0;
        times_r        <= '0;
        rel_r          <= '0;
        delta_r        <= '0;
      end else if (record_r) begin
        record_count_r <= record_count_r + DWELL_IDX_W'(1);
        for (int p = 0; p < OTHERS; p++) begin
          if (corr_found[p]) begin
            if (times_r[p] == '0) begin
              rel_r[p]   <= rel_t'(record_count_r) - rel_t'(LANE_RANGE);
              delta_r[p] <= delta_t'(corr_index[p]) - delta_t'(DELTA_MAX);
            end
            if (times_r[p] != 2'd2) times_r[p] <= times_r[p] + 2'd1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Evaluation, first step: lanes and skew range
  // ===========================================================================
  rel_t                   rel_min;
  slot_t  [NUM_PAIRS-1:0] slot;
  delta_t                 delta_hi;
  delta_t                 delta_lo;
  slot_t  [NUM_PAIRS-1:0] slot_r;
  delta_t                 delta_hi_r;
  delta_t                 delta_lo_r;
  logic                   once_r;
  logic                   eval_b_r;

  always_comb begin
    rel_min  = '0;
    delta_hi = '0;
    delta_lo = '0;
    for (int p = 0; p < OTHERS; p++) begin
      if (rel_r[p] < rel_min) rel_min = rel_r[p];
      if (delta_r[p] > delta_hi) delta_hi = delta_r[p];
      if (delta_r[p] < delta_lo) delta_lo = delta_r[p];
    end
    slot[0] = -slot_t'(rel_min);
    for (int p = 0; p < OTHERS; p++) begin
      slot[p+1] = slot[0] + slot_t'(rel_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r     <= '0;
      delta_hi_r <= '0;
      delta_lo_r <= '0;
      once_r     <= 1'b0;
      eval_b_r   <= 1'b0;
    end else begin
      eval_b_r <= eval_a_r && !kill;
      if (eval_a_r) begin
        slot_r     <= slot;
        delta_hi_r <= delta_hi;
        delta_lo_r <= delta_lo;
        once_r     <= times_r == {OTHERS{2'd1}};
      end
    end
  end

  // ===========================================================================
  // Evaluation, second step: checks, deskew and lane map
  // ===========================================================================
  logic                                  slots_ok;
  logic                                  lane_err;
  logic                                  skew_err;
  logic    [NUM_PAIRS-1:0][DESKEW_W-1:0] deskew;
  logic    [NUM_PAIRS-1:0][  LANE_W-1:0] lanes;
  logic    [NUM_PAIRS-1:0][  LANE_W-1:0] lane_map;
  delta_t  [NUM_PAIRS-1:0]               delta_all;
  amount_t [NUM_PAIRS-1:0]               amount;

  always_comb begin
    slots_ok = 1'b1;
    lane_map = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (slot_r[p] < slot_t'(0) || slot_r[p] >= slot_t'(NUM_PAIRS)) slots_ok = 1'b0;
      for (int q = p + 1; q < NUM_PAIRS; q++) begin
        if (slot_r[p] == slot_r[q]) slots_ok = 1'b0;
      end
      lanes[p] = slot_r[p][LANE_W-1:0];
      lane_map[slot_r[p][LANE_W-1:0]] = LANE_W'(p);
    end
    lane_err = !once_r || !slots_ok;
    skew_err = (amount_t'(delta_hi_r) - amount_t'(delta_lo_r)) > amount_t'(SPREAD_MAX);

    // Delta_0 = 0; a deskew past 31 only occurs with SKEW_ERR and reads as 31
    delta_all[0] = '0;
    for (int p = 0; p < OTHERS; p++) begin
      delta_all[p+1] = delta_r[p];
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      amount[p] = amount_t'(delta_hi_r) - amount_t'(delta_all[p]);
      deskew[p] = (amount[p] > amount_t'(2 ** DESKEW_W - 1)) ? '1 : amount[p][DESKEW_W-1:0];
    end
  end

  // ===========================================================================
  // Status, results and auto-apply
  // ===========================================================================
  logic                               done_r;
  logic                               skew_err_r;
  logic                               lane_err_r;
  logic                               applied_r;
  logic                               busy_r;
  logic                               pending_r;
  logic [NUM_PAIRS-1:0][  LANE_W-1:0] lanes_r;
  logic [NUM_PAIRS-1:0][DESKEW_W-1:0] skew_r;
  logic [NUM_PAIRS-1:0][  LANE_W-1:0] lane_map_r;
  logic                               apply;

  assign apply = pending_r && i_en && (i_phi == PHASE_W'(FRAME_CYCLES - 1)) && !restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= 1'b0;
      skew_err_r <= 1'b0;
      lane_err_r <= 1'b0;
      applied_r  <= 1'b0;
      busy_r     <= 1'b0;
      pending_r  <= 1'b0;
      lanes_r    <= '0;
      skew_r     <= '0;
      lane_map_r <= '0;
    end else begin
      if (restart || start) begin
        done_r     <= 1'b0;
        skew_err_r <= 1'b0;
        lane_err_r <= 1'b0;
        applied_r  <= 1'b0;
        busy_r     <= start;
        pending_r  <= 1'b0;
      end else if (leave) begin
        busy_r <= 1'b0;
      end else if (eval_b_r) begin
        done_r     <= 1'b1;
        skew_err_r <= skew_err;
        lane_err_r <= lane_err;
        busy_r     <= 1'b0;
        pending_r  <= i_auto && !skew_err && !lane_err;
        lanes_r    <= lanes;
        skew_r     <= deskew;
        lane_map_r <= lane_map;
      end else if (apply) begin
        applied_r <= 1'b1;
        pending_r <= 1'b0;
      end
    end
  end

  assign o_done           = done_r;
  assign o_skew_err       = skew_err_r;
  assign o_lane_err       = lane_err_r;
  assign o_applied        = applied_r;
  assign o_busy           = busy_r;
  assign o_lanes          = lanes_r;
  assign o_skew           = skew_r;
  assign o_apply          = apply;
  assign o_apply_deskew   = skew_r;
  assign o_apply_lane_map = lane_map_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_at_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_phi == '0);

  a_dwell_ends_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dwell_cycle && last_cycle |-> i_phi == PHASE_W'(FRAME_CYCLES - 1));

  a_done_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_busy));

  a_apply_after_clean_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply |-> o_done && !o_skew_err && !o_lane_err && !o_applied);

  a_apply_deskew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply |-> o_apply_deskew[0] <= DESKEW_W'(SPREAD_MAX) &&
      o_apply_deskew[1] <= DESKEW_W'(SPREAD_MAX) && o_apply_deskew[2] <= DESKEW_W'(SPREAD_MAX) &&
      o_apply_deskew[3] <= DESKEW_W'(SPREAD_MAX));

  a_apply_map_permutes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply |-> (o_apply_lane_map[0] ^ o_apply_lane_map[1] ^ o_apply_lane_map[2] ^
      o_apply_lane_map[3]) == 2'd0 && o_apply_lane_map[0] != o_apply_lane_map[1] &&
      o_apply_lane_map[0] != o_apply_lane_map[2] && o_apply_lane_map[0] != o_apply_lane_map[3] &&
      o_apply_lane_map[1] != o_apply_lane_map[2] && o_apply_lane_map[1] != o_apply_lane_map[3] &&
      o_apply_lane_map[2] != o_apply_lane_map[3]);

  a_records_in_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_r |-> busy_r);

  a_busy_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> busy_r);
`endif

endmodule
