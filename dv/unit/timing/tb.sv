// =============================================================================
// tb.sv : timing recovery unit testbench against its own loop model
// =============================================================================

module tb;
  import apd_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTS = 20;
  localparam int RUN_CLOCKS = 120000;
  localparam int REGR_BLOCKS = 8;
  localparam longint ONE_CODE = 65536;
  localparam longint PROP_KNEE = 24576;

  // ===========================================================================
  // Clock and stimulus signals
  // ===========================================================================
  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                                                  rst_n;
  logic                                                  dp_rst_n;
  logic                                                  en;
  logic         [  PHASE_W-1:0]                          phi;
  logic                                                  run;
  logic                                                  restore_busy;
  train_state_e                                          state;
  logic                                                  master;
  logic                                                  freeze;
  errq_t        [NUM_PAIRS-1:0][LANES-1:0]               tent_err;
  logic         [NUM_PAIRS-1:0][LANES-1:0]               tent_valid;
  logic         [NUM_PAIRS-1:0][LANES-1:0][TIM_DEC_W-1:0] tent_level;
  logic         [NUM_PAIRS-1:0]                          tent_pam16;
  logic         [NUM_PAIRS-1:0]                          clip_active;
  logic                                                  enable;
  logic                                                  loop_freeze;
  logic                                                  invert;
  logic         [NUM_PAIRS-1:0]                          pairs;
  logic         [TIM_SHIFT_W-1:0]                        kp;
  logic         [TIM_SHIFT_W-1:0]                        ki;
  logic         [TIM_DWELL_W-1:0]                        walk_train;
  logic         [TIM_DWELL_W-1:0]                        walk_data;
  logic                                                  walk_hold;
  logic                                                  manual_up;
  logic                                                  manual_down;
  logic                                                  manual_taken;
  logic                                                  code_step;
  logic                                                  code_load;
  logic         [TIM_CODE_W-1:0]                         code_value;
  tim_state_t                                            dut_state;
  logic         [TIM_CODE_W-1:0]                         pi_code;
  logic signed  [TIM_FRAC_W-1:0]                         fraction;
  interp_coef_t [INTERP_TAPS-1:0]     coef;
  logic signed  [TIM_ORIGIN_W-1:0]                       lms_origin;
  logic                                                  range_event;
  logic                                                  restore;
  tim_state_t                                            restore_state;
  logic                                                  phase_sat_event;

  apd_timing u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_dp_rst_n       (dp_rst_n),
      .i_en             (en),
      .i_phi            (phi),
      .i_run            (run),
      .i_restore_busy   (restore_busy),
      .i_state          (state),
      .i_master         (master),
      .i_freeze         (freeze),
      .i_tent_err       (tent_err),
      .i_tent_valid     (tent_valid),
      .i_tent_level     (tent_level),
      .i_tent_pam16     (tent_pam16),
      .i_clip_active    (clip_active),
      .i_enable         (enable),
      .i_loop_freeze    (loop_freeze),
      .i_invert         (invert),
      .i_pairs          (pairs),
      .i_kp             (kp),
      .i_ki             (ki),
      .i_walk_train     (walk_train),
      .i_walk_data      (walk_data),
      .i_walk_hold      (walk_hold),
      .i_manual_up      (manual_up),
      .i_manual_down    (manual_down),
      .o_manual_taken   (manual_taken),
      .o_code_step      (code_step),
      .i_code_load      (code_load),
      .i_code_value     (code_value),
      .i_restore        (restore),
      .i_restore_state  (restore_state),
      .o_state          (dut_state),
      .o_pi_code        (pi_code),
      .o_fraction       (fraction),
      .o_coef           (coef),
      .o_lms_origin     (lms_origin),
      .o_range_event    (range_event),
      .o_phase_sat_event(phase_sat_event)
  );

  // interpolator and LMS origin blocks on their own stimulus
  res_t        [LANES-1:0]                     interp_sum;
  logic signed [TIM_ORIGIN_W-1:0]              interp_origin;
  interp_coef_t [INTERP_TAPS-1:0] interp_coef;
  res_t        [LANES-1:0]                     interp_out;

  apd_interp u_interp (
      .i_clk    (clk),
      .i_en     (en),
      .i_sum    (interp_sum),
      .i_origin (interp_origin),
      .i_coef   (interp_coef),
      .o_replica(interp_out)
  );

  errq_t [NUM_PAIRS-1:0][LANES-1:0]       origin_err;
  logic  [NUM_PAIRS-1:0][LANES-1:0]       origin_valid;
  errq_t [NUM_PAIRS-1:0][LANES-1:0]       origin_res;
  regq_t [NUM_PAIRS-1:0][REGR_BLOCKS-1:0] origin_regr;
  errq_t [NUM_PAIRS-1:0][LANES-1:0]       delayed_err;
  logic  [NUM_PAIRS-1:0][LANES-1:0]       delayed_valid;
  errq_t [NUM_PAIRS-1:0][LANES-1:0]       delayed_res;
  regq_t [NUM_PAIRS-1:0][REGR_BLOCKS-1:0] shifted_regr;

  apd_lms_origin #(
      .REGR_BLOCKS(REGR_BLOCKS)
  ) u_origin (
      .i_clk           (clk),
      .i_rst_n         (dp_rst_n),
      .i_en            (en),
      .i_origin        (interp_origin),
      .i_canc_err      (origin_err),
      .i_canc_err_valid(origin_valid),
      .i_res_err       (origin_res),
      .i_regr          (origin_regr),
      .o_canc_err      (delayed_err),
      .o_canc_err_valid(delayed_valid),
      .o_res_err       (delayed_res),
      .o_regr          (shifted_regr)
  );

  // ===========================================================================
  // Model helpers
  // ===========================================================================
  int errors = 0;
  int seed_value = 1;
  int checks = 0;

  function automatic longint sat(input longint value, input int width);
    longint hi = (longint'(1) <<< (width - 1)) - 1;
    longint lo = -(longint'(1) <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic longint clamp(input longint value, input longint lo, input longint hi);
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  // master's proportional sum, geared on the part beyond the knee, or with the
  // square of the gear on the whole sum for a lost frame
  function automatic longint geared_sum(input longint sum, input longint gear, input bit lost);
    longint limited = clamp(sum, -PROP_KNEE, PROP_KNEE);
    if (lost) return gear * gear * sum;
    return limited + gear * (sum - limited);
  endfunction

  // an error below one unit
  function automatic bit small_error(input longint value);
    return value >= -64 && value <= 63;
  endfunction

  function automatic longint wrap_signed(input longint value, input int width);
    longint span = longint'(1) <<< width;
    longint v = value % span;
    if (v < 0) v += span;
    if (v >= span / 2) v -= span;
    return v;
  endfunction

  // windowed sinc rows f = -64 to 64 of the interpolator, from the formulas
  // of the datasheet, row f at index f + 64
  longint table_row[129][8];

  function automatic real sinc(input real x);
    if (x == 0.0) return 1.0;
    return $sin(3.141592653589793 * x) / (3.141592653589793 * x);
  endfunction

  task automatic build_table();
    for (int f = -64; f <= 64; f++) begin
      real t = real'(f) / 128.0;
      real g[8];
      real total = 0.0;
      longint others = 0;
      for (int j = -3; j <= 4; j++) begin
        real x = t - real'(j);
        g[j+3] = sinc(x) * (0.5 + 0.5 * $cos(3.141592653589793 * x / 4.5));
        total += g[j+3];
      end
      for (int j = -3; j <= 4; j++) begin
        if (j != 0) begin
          table_row[f+64][j+3] = longint'($floor(16384.0 * g[j+3] / total + 0.5));
          others += table_row[f+64][j+3];
        end
      end
      table_row[f+64][3] = 16384 - others;
    end
  endtask

  task automatic check(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("FAIL timing seed %0d cycle %0t: %s expected %0d seen %0d", seed_value,
                 $time / (2 * HALF_PERIOD), what, expected, seen);
      end
    end
  endtask

  // activity counts, so that a quiet run cannot pass
  int loop_steps = 0;
  int manual_steps = 0;
  int wraps = 0;
  int origin_moves = 0;
  int walk_moves = 0;
  int range_hits = 0;
  int held_walks = 0;
  int weighted_rows = 0;
  int integrator_active = 0;
  int restores = 0;
  int slave_restores = 0;
  int held_frames = 0;
  int coast_frames = 0;
  int coast_steps = 0;
  int code_steps = 0;
  int master_train_above[2] = '{0, 0};
  int master_train_below[2] = '{0, 0};
  int master_train_inside[2] = '{0, 0};
  int master_lost_inside = 0;
  int master_lost_beyond = 0;
  int other_lost = 0;
  int master_data_beyond = 0;
  int slave_train_beyond = 0;
  bit reset_clocked = 0;
  longint previous_origin = 0;
  longint previous_ref = 0;
  longint previous_wrap = 0;

  // ===========================================================================
  // Loop model
  // ===========================================================================
  longint m_prev_err[NUM_PAIRS];
  longint m_prev_dec[NUM_PAIRS];
  bit     m_prev_valid[NUM_PAIRS];
  longint m_frame_acc;
  longint m_frame_sum;
  bit     m_counted_acc;
  bit     m_small_acc;
  bit     m_frame_lost;
  bit     m_run1;
  bit     m_coast1;
  bit     m_master1;
  longint m_prop;
  longint m_integ;
  longint m_total;
  longint m_acc;
  longint m_code;
  longint m_wrap;
  longint m_phase;
  longint m_ref;
  longint m_walk;
  longint m_origin;
  longint m_fraction;
  longint m_lower_row;
  longint m_upper_row;
  longint m_weight;
  longint m_coef[8];
  longint m_origin_line[$];
  bit     m_taken;
  bit     m_code_step;

  function automatic longint decision(input logic [TIM_DEC_W-1:0] level, input bit pam16);
    longint value = longint'($signed(level));
    if (pam16) return value;
    return (value < 0) ? -8 : 8;
  endfunction

  // coefficient register from the row register held in the cycle
  task automatic model_coef();
    for (int j = 0; j < 8; j++) begin
      longint lower = table_row[m_lower_row+64][j];
      longint upper = table_row[m_upper_row+64][j];
      m_coef[j] = lower + ((m_weight * (upper - lower) + 8) >>> 4);
    end
  endtask

  task automatic model_reset_datapath();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      m_prev_err[p]   = 0;
      m_prev_dec[p]   = 0;
      m_prev_valid[p] = 0;
    end
    m_frame_acc  = 0;
    m_frame_sum  = 0;
    m_counted_acc = 0;
    m_small_acc  = 0;
    m_frame_lost = 0;
    m_run1       = 0;
    m_coast1     = 0;
    m_master1    = 0;
    m_prop       = 0;
    m_integ      = 0;
    m_total      = 0;
    m_acc        = 0;
    m_phase      = 0;
    m_ref        = 0;
    m_walk       = 0;
    m_origin     = 0;
    m_fraction   = 0;
    m_lower_row  = 0;
    m_upper_row  = 1;
    m_weight     = 0;
    for (int t = 0; t < 8; t++) m_coef[t] = table_row[64][t];
    m_origin_line.delete();
    for (int i = 0; i < TIM_ORIGIN_LAG; i++) m_origin_line.push_back(0);
  endtask

  // one clock of the model, from the inputs sampled at this edge
  task automatic model_clock();
    longint cycle_sum;
    bit     cycle_counted;
    bit     cycle_small;
    bit     lost;
    longint scaled;
    longint gear;
    longint step;
    longint loop_step;
    longint residue;
    longint diff;
    longint whole;
    longint dwell;
    bit     cleared;
    bit     stage_filter;
    bit     stage_sum;
    bit     stage_step;
    bit     in_training;
    bit     loop_ok;
    longint phase_hold;
    longint ref_hold;

    m_taken     = 0;
    m_code_step = 0;
    if (!rst_n) begin
      m_code = 0;
      m_wrap = 0;
    end
    if (!dp_rst_n) begin
      model_reset_datapath();
      return;
    end

    stage_filter = en && phi == 2;
    stage_sum    = en && phi == 3;
    stage_step   = en && phi == 4;
    in_training  = state inside {ST_EQUALIZER, ST_DFE_EXPORT, ST_DATA};
    step         = 0;

    // loop stages run on the values held before this edge
    if (stage_step) begin
      loop_step = 0;
      residue   = m_total;
      if (m_total >= ONE_CODE) begin
        loop_step = 1;
        residue   = m_total - ONE_CODE;
      end else if (m_total < -ONE_CODE) begin
        loop_step = -1;
        residue   = m_total + ONE_CODE;
      end
      if (run && (manual_up ^ manual_down)) begin
        m_taken = 1;
        step    = manual_up ? 1 : -1;
        if (m_run1 || m_coast1) m_acc = clamp(m_total, -ONE_CODE, ONE_CODE - 1);
      end else if (m_run1 || m_coast1) begin
        step  = loop_step;
        if (step != 0) loop_steps++;
        if (step != 0 && m_coast1) coast_steps++;
        m_acc = clamp(residue, -ONE_CODE, ONE_CODE - 1);
      end
    end
    if (stage_sum) m_total = m_acc + m_prop + (m_master1 ? 0 : m_integ);
    if (stage_filter) begin
      scaled    = invert ? -m_frame_sum : m_frame_sum;
      // While a restore runs the master's loop holds. The slave's coasts on A
      // and I with no proportional term, because its partner drifts on.
      loop_ok   = run && enable && !(loop_freeze || freeze) && in_training;
      m_run1    = loop_ok && !restore_busy;
      m_coast1  = loop_ok && restore_busy && !master;
      if (loop_ok && restore_busy && master) held_frames++;
      if (m_coast1) coast_frames++;
      m_master1 = master;
      gear      = (state inside {ST_EQUALIZER, ST_DFE_EXPORT}) ? 8 : 1;
      lost      = master && gear == 8 && m_frame_lost;
      m_prop    = m_coast1 ? 0 : geared_sum(scaled, master ? gear : 1, lost) >>> kp;
      if (m_run1) count_knee(scaled, gear, m_frame_lost);
      if (m_run1 && !master) m_integ = sat(m_integ + ((scaled * gear) >>> ki), TIM_INTEG_W);
    end

    // A restore loads I in both roles. On the master it also loads the code
    // and the wrap count and clears A, winning over every other change. On the
    // slave it leaves the code, wrap count and A as they are (its saved code is
    // stale by the partner's drift since the save), so a PI_CODE write in its
    // clock loads the code as in any other clock. A restore comes in a phi = 7
    // cycle, where no step is due and I does not move.
    if (restore) m_integ = longint'(restore_state.integrator);
    if (restore && !master) slave_restores++;
    if (restore && master) begin
      m_code  = longint'(restore_state.pi_code);
      m_wrap  = longint'(restore_state.wrap_count);
      m_acc   = 0;
      step    = 0;
    end else if (code_load) begin
      m_code = code_value;
      step   = 0;
    end else if (step != 0) begin
      m_code_step = 1;
      if (step > 0 && m_code == 127) m_wrap = wrap_signed(m_wrap + 1, TIM_WRAP_W);
      if (step < 0 && m_code == 0) m_wrap = wrap_signed(m_wrap - 1, TIM_WRAP_W);
      m_code = (m_code + step + 128) % 128;
    end

    if (!en) return;

    // detector: terms of this tentative cycle
    cycle_sum     = 0;
    cycle_counted = 0;
    cycle_small   = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint e0 = longint'(tent_err[p][0]);
      longint e1 = longint'(tent_err[p][1]);
      longint d0 = decision(tent_level[p][0], tent_pam16[p]);
      longint d1 = decision(tent_level[p][1], tent_pam16[p]);
      bit ok = pairs[p] && !clip_active[p];
      if (ok && tent_valid[p][0] && m_prev_valid[p]) begin
        cycle_sum += e0 * m_prev_dec[p] - m_prev_err[p] * d0;
        cycle_counted = 1;
        if (small_error(e0)) cycle_small = 1;
      end
      if (ok && tent_valid[p][1] && tent_valid[p][0]) begin
        cycle_sum += e1 * d0 - e0 * d1;
        cycle_counted = 1;
        if (small_error(e1)) cycle_small = 1;
      end
      m_prev_err[p]   = e1;
      m_prev_dec[p]   = d1;
      m_prev_valid[p] = tent_valid[p][1];
    end
    m_frame_acc   = (phi == 0) ? cycle_sum : m_frame_acc + cycle_sum;
    m_counted_acc = (phi == 0) ? cycle_counted : m_counted_acc || cycle_counted;
    m_small_acc   = (phi == 0) ? cycle_small : m_small_acc || cycle_small;
    if (phi == 7) begin
      m_frame_sum  = m_frame_acc;
      m_frame_lost = m_counted_acc && !m_small_acc;
    end

    if (restore) begin
      m_origin_line.push_front(m_origin);
      void'(m_origin_line.pop_back());
      model_coef();
      m_phase       = longint'(restore_state.phase_count);
      m_ref         = longint'(restore_state.ref_phase);
      m_walk        = 0;
      m_origin      = longint'(restore_state.lag_origin);
      m_fraction    = 0;
      m_lower_row   = 0;
      m_upper_row   = 1;
      m_weight      = 0;
      restores++;
      return;
    end

    // phase count, walk and split on the values held in this cycle
    phase_hold = m_phase;
    ref_hold   = m_ref;
    m_origin_line.push_front(m_origin);
    void'(m_origin_line.pop_back());
    model_coef();

    diff  = 16 * phase_hold - ref_hold;
    whole = (diff + 1024) >>> 11;
    if (whole > 4) begin
      m_origin   = 4;
      m_fraction = 1023;
    end else if (whole < -4) begin
      m_origin   = -4;
      m_fraction = -1024;
    end else begin
      m_origin   = whole;
      m_fraction = diff - 2048 * whole;
    end
    m_lower_row = m_fraction >>> 4;
    m_upper_row = m_lower_row + 1;
    m_weight    = m_fraction & 15;

    cleared = !master || state inside {ST_SILENT, ST_ECHO, ST_XTALK};
    if (cleared) begin
      m_phase = 0;
      m_ref   = 0;
      m_walk  = 0;
    end else begin
      if (step != 0 && phase_hold + step <= 32767 && phase_hold + step >= -32768) begin
        m_phase = phase_hold + step;
      end
      if (phi == 4 && walk_hold) held_walks++;
      if (phi == 4 && !walk_hold) begin
        dwell = (state inside {ST_EQUALIZER, ST_DFE_EXPORT}) ? walk_train : walk_data;
        if (dwell == 0) m_walk = 0;
        else if (m_walk + 1 >= dwell) begin
          m_walk = 0;
          if (16 * phase_hold > ref_hold) m_ref = ref_hold + 1;
          if (16 * phase_hold < ref_hold) m_ref = ref_hold - 1;
        end else m_walk = m_walk + 1;
      end
    end
  endtask

  // running frames on either side of the knee, per role and gear
  task automatic count_knee(input longint scaled, input longint gear, input bit lost);
    int export_state = int'(state == ST_DFE_EXPORT);
    bit beyond = scaled > PROP_KNEE || scaled < -PROP_KNEE;
    if (lost && master && gear == 8) begin
      if (beyond) master_lost_beyond++;
      else if (scaled != 0) master_lost_inside++;
    end
    if (lost && !(master && gear == 8)) other_lost++;
    if (master && gear == 8) begin
      if (scaled > PROP_KNEE) master_train_above[export_state]++;
      else if (scaled < -PROP_KNEE) master_train_below[export_state]++;
      else master_train_inside[export_state]++;
    end
    if (master && gear == 1 && beyond) master_data_beyond++;
    if (!master && gear == 8 && beyond) slave_train_beyond++;
  endtask

  task automatic compare_loop();
    longint row[8];
    check("pi_code", longint'(pi_code), m_code);
    check("wrap_count", longint'(dut_state.wrap_count), m_wrap);
    check("integrator", longint'(dut_state.integrator), m_integ);
    check("phase_count", longint'(dut_state.phase_count), m_phase);
    check("ref_phase", longint'(dut_state.ref_phase), m_ref);
    check("lag_origin", longint'(dut_state.lag_origin), m_origin);
    check("fraction", longint'(fraction), m_fraction);
    check("lms_origin", longint'(lms_origin), m_origin_line[TIM_ORIGIN_LAG-1]);
    for (int t = 0; t < INTERP_TAPS; t++) begin
      check($sformatf("coef[%0d]", t), longint'(coef[t]), m_coef[t]);
    end
  endtask

  // ===========================================================================
  // Interpolator and origin models
  // ===========================================================================
  longint sum_history[$];
  longint origin_history[$];
  longint coef_history[$][8];
  longint expect_replica[$][2];
  longint err_history[NUM_PAIRS][$];
  longint valid_history[NUM_PAIRS][$];
  longint res_history[NUM_PAIRS][$];

  task automatic model_origin_line();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        err_history[p].push_front(longint'(origin_err[p][l]));
        valid_history[p].push_front(dp_rst_n ? longint'(origin_valid[p][l]) : 0);
        res_history[p].push_front(longint'(origin_res[p][l]));
      end
      if (err_history[p].size() > 40) begin
        void'(err_history[p].pop_back());
        void'(valid_history[p].pop_back());
        void'(res_history[p].pop_back());
      end
    end
  endtask

  // age 0 is lane 1 of the cycle on the port, ages 2 on come from the line
  task automatic compare_origin_line();
    longint k = longint'(interp_origin);
    longint delay = (k < 0) ? 16 + k : k;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int par = 0; par < LANES; par++) begin
        longint age = 1 - par + delay;
        longint err_value;
        longint valid_value;
        longint res_value;
        if (age < 2) begin
          err_value   = longint'(origin_err[p][1-age]);
          valid_value = longint'(origin_valid[p][1-age]);
          res_value   = longint'(origin_res[p][1-age]);
        end else begin
          err_value   = err_history[p][age-2];
          valid_value = valid_history[p][age-2];
          res_value   = res_history[p][age-2];
        end
        check("delayed err", longint'(delayed_err[p][par]), err_value);
        check("delayed valid", longint'(delayed_valid[p][par]), valid_value);
        check("delayed res", longint'(delayed_res[p][par]), res_value);
      end
      for (int b = 0; b < REGR_BLOCKS; b++) begin
        longint code_value_expected;
        if (k >= 0) code_value_expected = longint'(origin_regr[p][b]);
        else if (b == REGR_BLOCKS - 1) code_value_expected = 1;
        else code_value_expected = longint'(origin_regr[p][b+1]);
        check("shifted regr", longint'(shifted_regr[p][b]), code_value_expected);
      end
    end
  endtask

  task automatic model_interp();
    longint row[8];
    longint out[2];
    longint k;
    // sums pushed newest first, lane 1 ahead of lane 0
    sum_history.push_front(longint'(interp_sum[0]));
    sum_history.push_front(longint'(interp_sum[1]));
    origin_history.push_front(longint'(interp_origin));
    for (int t = 0; t < 8; t++) row[t] = longint'(interp_coef[t]);
    coef_history.push_front(row);
    if (sum_history.size() > 40) begin
      void'(sum_history.pop_back());
      void'(sum_history.pop_back());
      void'(origin_history.pop_back());
      void'(coef_history.pop_back());
    end
  endtask

  // replica leaving after this edge: select in the cycle three back, the
  // products one later; sum_history[0] is R[2e + 9] of that select cycle
  function automatic longint interp_expect(input int lane);
    longint k = origin_history[2];
    longint total = 8192;
    for (int j = -3; j <= 4; j++) begin
      // R[2e + lane + k + j] sits 9 - lane - k - j entries behind R[2e + 9]
      int index = 4 + 9 - lane - int'(k) - j;
      total += coef_history[1][j+3] * sum_history[index];
    end
    return sat(total >>> 14, RES_W);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int en_period;
  int en_count;
  int segment_left;
  int sweep;
  int error_bias;
  bit error_closed;
  logic [TIM_DEC_W-1:0] last_level[NUM_PAIRS];

  function automatic int pick(input int lo, input int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // closed eye: errors of a unit or more in either direction, rarely a small one
  function automatic errq_t closed_error();
    int value = pick(64, 128) * ((pick(0, 1) == 0) ? 1 : -1);
    if (pick(0, 299) == 0) value = pick(-64, 63);
    return errq_t'(clamp(longint'(value), -128, 127));
  endfunction

  // error that leans with the sign of the symbol before, so frame sums build up
  function automatic errq_t biased_error(input logic [TIM_DEC_W-1:0] previous_level);
    int value = (previous_level[TIM_DEC_W-1] ? -error_bias : error_bias) + pick(-16, 16);
    return errq_t'(clamp(longint'(value), -128, 127));
  endfunction

  task automatic new_segment();
    int choice = pick(0, 9);
    segment_left = pick(200, 3000);
    en_period    = (pick(0, 3) == 0) ? pick(2, 4) : 1;
    if (choice == 0) state = ST_ECHO;
    else if (choice < 4) state = ST_EQUALIZER;
    else if (choice < 5) state = ST_DFE_EXPORT;
    else state = ST_DATA;
    master      = pick(0, 3) != 0;
    restore_busy = pick(0, 5) == 0;
    freeze      = pick(0, 9) == 0;
    loop_freeze = pick(0, 9) == 0;
    enable      = pick(0, 7) != 0;
    invert      = pick(0, 1) == 1;
    pairs       = 4'($urandom);
    kp          = 5'(pick(0, 6));
    ki          = 5'(pick(2, 10));
    walk_train  = 16'(pick(0, 3));
    walk_data   = 16'(pick(0, 6));
    sweep       = 0;
    error_bias  = 0;
    error_closed = 1'b0;

    // a leaning error takes training frame sums to either side of the knee
    if (pick(0, 1) == 0) begin
      error_bias = pick(16, 127) * ((pick(0, 1) == 0) ? 1 : -1);
      pairs      = (pick(0, 3) == 0) ? 4'($urandom) : 4'hF;
    end

    // a running loop in training with leaning errors, mostly on the master
    if (pick(0, 1) == 0) begin
      state        = (pick(0, 1) == 0) ? ST_EQUALIZER : ST_DFE_EXPORT;
      master       = pick(0, 2) != 0;
      restore_busy = 1'b0;
      enable       = 1'b1;
      freeze       = 1'b0;
      loop_freeze  = 1'b0;
      pairs        = 4'hF;
      error_bias   = pick(16, 127) * ((pick(0, 1) == 0) ? 1 : -1);
    end

    // a closed eye in a running loop, so that frames are lost
    if (error_bias == 0 && pick(0, 1) == 0) begin
      error_closed = 1'b1;
      enable       = 1'b1;
      freeze       = 1'b0;
      loop_freeze  = 1'b0;
      pairs        = 4'hF;
      restore_busy = pick(0, 7) == 0;
      if (pick(0, 3) != 0) begin
        state  = (pick(0, 1) == 0) ? ST_EQUALIZER : ST_DFE_EXPORT;
        master = 1'b1;
      end
    end

    // a slave tracking through a running restore, so that its loop coasts
    if (pick(0, 7) == 0) begin
      state        = (pick(0, 1) == 0) ? ST_EQUALIZER : ST_DATA;
      master       = 1'b0;
      restore_busy = 1'b1;
      enable       = 1'b1;
      freeze       = 1'b0;
      loop_freeze  = 1'b0;
    end

    // a sweep steps one way every frame with the walk stopped, so the
    // origin reaches its limits
    if (pick(0, 4) == 0) begin
      sweep        = pick(0, 1) ? 1 : -1;
      segment_left = pick(2000, 9000);
      en_period    = 1;
      state        = ST_DATA;
      master       = 1'b1;
      walk_data    = '0;
    end
  endtask

  task automatic drive_clock();
    code_load = (pick(0, 3999) == 0);
    if (pick(0, 199) == 0) walk_hold = !walk_hold;
    code_value = 7'($urandom);
    if (m_taken) begin
      manual_up   = 1'b0;
      manual_down = 1'b0;
    end
    if (pick(0, 299) == 0) begin
      manual_up   = 1'($urandom);
      manual_down = 1'($urandom);
    end
    if (sweep != 0) begin
      manual_up   = (sweep > 0);
      manual_down = (sweep < 0);
    end

    // a leaning error changes its lean every few frames
    if (error_bias != 0 && pick(0, 63) == 0)
      error_bias = pick(16, 127) * ((pick(0, 1) == 0) ? 1 : -1);

    en_count = (en_count + 1) % en_period;
    en = (en_count == 0);
    if (segment_left > 0) segment_left--;
    else new_segment();

    for (int p = 0; p < NUM_PAIRS; p++) begin
      tent_pam16[p]  = (state == ST_DATA);
      clip_active[p] = (pick(0, 49) == 0);
      for (int l = 0; l < LANES; l++) begin
        tent_err[p][l]   = errq_t'($urandom);
        tent_valid[p][l] = run && state != ST_ECHO && pick(0, 19) != 0;
        tent_level[p][l] = {7'($urandom), 1'b1};
      end
      if (error_bias != 0) begin
        tent_err[p][0] = biased_error(last_level[p]);
        tent_err[p][1] = biased_error(tent_level[p][0]);
      end
      if (error_closed) begin
        tent_err[p][0] = closed_error();
        tent_err[p][1] = closed_error();
      end
      if (en) last_level[p] = tent_level[p][1];
    end

    origin_err   = 64'({$urandom, $urandom});
    origin_valid = 8'($urandom);
    origin_res   = 64'({$urandom, $urandom});
    origin_regr  = 128'({$urandom, $urandom, $urandom, $urandom});

    restore = en && phi == 3'd7 && dp_rst_n && pick(0, 99) == 0;
    restore_state.pi_code     = 7'($urandom);
    restore_state.wrap_count  = 8'($urandom);
    restore_state.phase_count = 16'(pick(-700, 700));
    restore_state.ref_phase   = 20'(pick(-11200, 11200));
    restore_state.lag_origin  = 4'(pick(-4, 4));
    restore_state.integrator  = 24'($urandom);

    interp_sum[0] = res_t'($urandom);
    interp_sum[1] = res_t'($urandom);
    if (pick(0, 3) == 0) interp_sum[0] = (pick(0, 1) == 0) ? 18'sh1FFFF : -18'sh20000;
    if (en && pick(0, 15) == 0) interp_origin = 4'(pick(-4, 4));
    if (en && pick(0, 7) == 0) begin
      int row = pick(0, 128);
      for (int t = 0; t < 8; t++) interp_coef[t] = 16'(table_row[row][t]);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  task automatic count_activity();
    if (m_taken) manual_steps++;
    if (m_origin != previous_origin) origin_moves++;
    if (m_ref != previous_ref) walk_moves++;
    if (m_wrap != previous_wrap) wraps++;
    if (m_integ != 0) integrator_active++;
    if (range_event) range_hits++;
    if (m_weight != 0) weighted_rows++;
    previous_origin = m_origin;
    previous_ref    = m_ref;
    previous_wrap   = m_wrap;
  endtask

  // o_code_step of the ending cycle against the step the model applies at
  // this edge, from the first clock of the hard reset on
  always @(posedge clk) begin
    logic step_seen;
    step_seen = code_step;
    model_clock();
    if (reset_clocked) check("code_step", longint'(step_seen), longint'(m_code_step));
    reset_clocked = 1'b1;
    if (m_code_step) code_steps++;
    if (en) model_interp();
    if (!dp_rst_n) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        foreach (valid_history[p][i]) valid_history[p][i] = 0;
      end
    end
    if (en) model_origin_line();
  end

  // phase counts in enabled cycles
  always @(posedge clk) begin
    if (!dp_rst_n) phi <= '0;
    else if (en) phi <= phi + 1'b1;
  end

  initial begin
    if ($value$plusargs("SEED=%d", seed_value)) void'($urandom(seed_value));
    build_table();
    for (int t = 0; t < 8; t++) interp_coef[t] = 16'(table_row[64][t]);
    interp_origin = '0;
    interp_sum    = '0;
    rst_n         = 1'b0;
    dp_rst_n      = 1'b0;
    run           = 1'b0;
    en            = 1'b1;
    en_count      = 0;
    manual_up     = 1'b0;
    manual_down   = 1'b0;
    code_load     = 1'b0;
    code_value    = '0;
    restore       = 1'b0;
    restore_state = '0;
    walk_hold     = 1'b0;
    error_bias    = 0;
    error_closed  = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) last_level[p] = '0;
    origin_err    = '0;
    origin_valid  = '0;
    origin_res    = '0;
    origin_regr   = '0;
    new_segment();
    en_period = 1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      tent_err[p]    = '0;
      tent_valid[p]  = '0;
      tent_level[p]  = {8'd1, 8'd1};
      tent_pam16[p]  = 1'b0;
      clip_active[p] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
    run      = 1'b1;

    // row 0 must be the unit centre tap for the identity replica
    for (int t = 0; t < 8; t++) check("unit row", table_row[64][t], (t == 3) ? 16384 : 0);

    for (int c = 0; c < RUN_CLOCKS; c++) begin
      @(negedge clk);
      compare_loop();
      count_activity();
      if (err_history[0].size() >= 40) compare_origin_line();
      if (en && sum_history.size() >= 40 && coef_history.size() > 3) begin
        check("interp lane 0", longint'(interp_out[0]), interp_expect(0));
        check("interp lane 1", longint'(interp_out[1]), interp_expect(1));
      end
      // a soft reset in the middle keeps the code
      if (c == RUN_CLOCKS / 2) begin
        dp_rst_n = 1'b0;
        run      = 1'b0;
      end
      if (c == RUN_CLOCKS / 2 + 3) begin
        dp_rst_n = 1'b1;
        run      = 1'b1;
      end
      drive_clock();
    end

    $display("activity: %0d loop steps, %0d manual steps, %0d wraps, %0d origin moves", loop_steps,
             manual_steps, wraps, origin_moves);
    $display("activity: %0d walk moves, %0d range cycles, %0d integrator cycles, %0d restores",
             walk_moves, range_hits, integrator_active, restores);
    $display("activity: %0d slave restores, %0d master frames held and %0d slave frames coasting on a running restore",
             slave_restores, held_frames, coast_frames);
    $display("activity: %0d loop steps while coasting, %0d code steps", coast_steps, code_steps);
    $display("activity: %0d held walk cycles, %0d cycles with a nonzero weight", held_walks,
             weighted_rows);
    $display("knee: master equalizer frames %0d above, %0d below, %0d inside",
             master_train_above[0], master_train_below[0], master_train_inside[0]);
    $display("knee: master DFE-export frames %0d above, %0d below, %0d inside",
             master_train_above[1], master_train_below[1], master_train_inside[1]);
    $display("knee: %0d master data frames and %0d slave training frames beyond",
             master_data_beyond, slave_train_beyond);
    $display("lost: master training frames %0d inside the knee, %0d beyond, %0d lost frames in data or on the slave",
             master_lost_inside, master_lost_beyond, other_lost);
    if (master_lost_inside < 50 || master_lost_beyond == 0 || other_lost == 0) begin
      errors++;
      $display("FAIL timing: the run did not reach every kind of lost frame");
    end
    if (master_train_above[0] == 0 || master_train_below[0] == 0 || master_train_inside[0] == 0 ||
        master_train_above[1] == 0 || master_train_below[1] == 0 || master_train_inside[1] == 0 ||
        master_data_beyond == 0 || slave_train_beyond == 0) begin
      errors++;
      $display("FAIL timing: the run did not reach every side of the knee");
    end
    if (loop_steps < 100 || manual_steps < 10 || wraps < 2 || origin_moves < 10 || walk_moves < 100 ||
        range_hits == 0 || integrator_active < 1000 || restores < 10 || held_walks < 100 ||
        slave_restores < 3 || held_frames < 50 || coast_frames < 50 || coast_steps < 10 || code_steps < 100 ||
        weighted_rows < 1000) begin
      errors++;
      $display("FAIL timing: the run did not reach every case above");
    end
    if (errors == 0) $display("PASS timing: %0d checks", checks);
    else $display("FAIL timing: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
