// =============================================================================
// lms_env.sv : LMS engine, filter stand-ins, stimulus and checks
// =============================================================================

module lms_env #(
    parameter int ECHO_TAPS   = 192,
    parameter int NEXT_TAPS   = 96,
    parameter int EN_MODE     = 0,     // 0 every cycle, 1 every second, 2 every fourth, 3 random
    parameter int ENV_ID      = 0,
    parameter int SOAK_CYCLES = 20000,
    // gate-level vectors of the first VECTOR_CYCLES clocks, one line per clock
    parameter string VECTOR_FILE   = "",
    parameter int    VECTOR_CYCLES = 0
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  import apd_pkg::*;
  import lms_model_pkg::*;

  localparam int EB = ECHO_TAPS / 16;
  localparam int NB = NEXT_TAPS / 16;
  localparam int NUM_LANES = 4 * EB * 2 + 12 * NB * 2 + 4 * 2 * 2 + 4 * 2 + 4 * WIN_ENGINES * 4;
  localparam int NEXT_BASE = 4 * ECHO_TAPS;
  localparam int FFE_BASE = NEXT_BASE + 12 * NEXT_TAPS;
  localparam int DFE_BASE = FFE_BASE + 4 * 24;
  localparam int WIN_BASE = DFE_BASE + 4 * 16;
  localparam int MEM_SIZE = WIN_BASE + 4 * WIN_ENGINES * WIN_TAPS;

  // ===========================================================================
  // Random source
  // ===========================================================================
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'(rnd32() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return rnd(0, 99) < percent;
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                                  rst_n;
  logic                                                  en;
  logic         [    PHASE_W-1:0]                        phi;
  logic                                                  run;
  train_state_e                                          state;
  logic                                                  freeze;
  logic         [            3:0]                        clip;
  logic                                                  slave_loop;
  step_cfg_t    [NUM_CLASSES-1:0]                        step_cfg;
  logic         [            3:0][  19:0]                mse;
  logic         [           19:0]                        gate_mse;
  logic         [            3:0]                        gate_shift;
  errq_t        [            3:0][   1:0]                res_err;
  errq_t        [            3:0][   1:0]                canc_err;
  logic         [            3:0][   1:0]                canc_valid;
  errq_t        [            3:0][   1:0]                tent_err;
  logic         [            3:0][   1:0]                tent_valid;
  regq_t        [            3:0][  63:0]                hist_regr;
  logic         [            3:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_coef;
  regq_t        [            3:0][REGR_OUTPUTS-1:0]      chain_regr;
  logic                                                  origin_neg;
  regq_t        [            3:0][  63:0]                regr_view;
  regq_t        [            3:0][   1:0]                ffe_regr;
  regq_t        [            3:0][   1:0]                dfe_regr;
  logic         [    PHASE_W-1:0]                        canc_rd_phase;
  logic         [    PHASE_W-1:0]                        canc_wr_phase;
  logic         [    PHASE_W-1:0]                        tent_rd_phase;
  logic         [    PHASE_W-1:0]                        tent_wr_phase;
  lms_coef_t    [            3:0][EB-1:0][1:0]           echo_rd;
  logic         [            3:0][EB-1:0][1:0]           echo_wr_en;
  lms_coef_t    [            3:0][EB-1:0][1:0]           echo_wr;
  lms_coef_t    [           11:0][NB-1:0][1:0]           next_rd;
  logic         [           11:0][NB-1:0][1:0]           next_wr_en;
  lms_coef_t    [           11:0][NB-1:0][1:0]           next_wr;
  lms_coef_t    [            3:0][   1:0][1:0]           ffe_rd;
  logic         [            3:0][   1:0][1:0]           ffe_wr_en;
  lms_coef_t    [            3:0][   1:0][1:0]           ffe_wr;
  lms_coef_t    [            3:0][   1:0]                dfe_rd;
  logic         [            3:0][   1:0]                dfe_wr_en;
  lms_coef_t    [            3:0][   1:0]                dfe_wr;
  logic                                                  acc_req;
  coef_addr_t                                            acc_addr;
  logic                                                  acc_we;
  lms_coef_t                                             acc_wdata;
  logic                                                  acc_done;
  logic                                                  acc_err;
  lms_coef_t                                             acc_rdata;
  logic         [NUM_CLASSES-1:0]                        sat_event;
  lms_coef_t    [            3:0][   4:0][1:0][1:0]      win_rd;
  logic         [            3:0][   4:0][1:0][1:0]      win_slot_in;
  logic         [            3:0][   4:0][1:0][1:0][2:0] win_index;
  logic         [            3:0][   4:0][1:0]           win_par;
  logic         [            3:0][   4:0][1:0][1:0][5:0] win_block;
  logic         [            3:0][   4:0]                win_upd_in;
  logic         [            3:0][   4:0]                win_shadow_in;
  logic         [            3:0][   4:0][1:0][1:0]      win_force;
  lms_coef_t    [            3:0][   4:0][1:0][1:0]      win_force_data;
  errq_t        [            3:0][   1:0]                shadow_err;
  logic         [            3:0][   4:0][1:0][1:0]      win_wr_en;
  lms_coef_t    [            3:0][   4:0][1:0][1:0]      win_wr;
  errq_t        [            3:0][   1:0]                win_err;
  logic         [            3:0][   1:0]                win_err_ok;
  // FEXT lanes are checked by the FEXT unit test; here they see a zero error
  logic         [            3:0][   2:0][1:0]           fext_wr_en;
  lms_coef_t    [            3:0][   2:0][1:0]           fext_wr;

  apd_lms_engine #(
      .ECHO_TAPS  (ECHO_TAPS),
      .NEXT_TAPS  (NEXT_TAPS),
      .REGR_BLOCKS(64)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state),
      .i_freeze        (freeze),
      .i_clip_active   (clip),
      .i_slave_loop    (slave_loop),
      .i_step_cfg      (step_cfg),
      .i_mse           (mse),
      .i_gate_mse      (gate_mse),
      .i_gate_shift    (gate_shift),
      .i_res_err       (res_err),
      .i_canc_err      (canc_err),
      .i_canc_err_valid(canc_valid),
      .i_tent_err      (tent_err),
      .i_tent_err_valid(tent_valid),
      .i_ffe_coef      (ffe_coef),
      .i_hist_regr     (hist_regr),
      .i_chain_regr    (chain_regr),
      .i_origin_neg    (origin_neg),
      .o_regr          (regr_view),
      .i_ffe_regr      (ffe_regr),
      .i_dfe_regr      (dfe_regr),
      .o_canc_rd_phase (canc_rd_phase),
      .o_canc_wr_phase (canc_wr_phase),
      .o_tent_rd_phase (tent_rd_phase),
      .o_tent_wr_phase (tent_wr_phase),
      .i_echo_rd_coef  (echo_rd),
      .o_echo_wr_en    (echo_wr_en),
      .o_echo_wr_coef  (echo_wr),
      .i_next_rd_coef  (next_rd),
      .o_next_wr_en    (next_wr_en),
      .o_next_wr_coef  (next_wr),
      .i_ffe_rd_coef   (ffe_rd),
      .o_ffe_wr_en     (ffe_wr_en),
      .o_ffe_wr_coef   (ffe_wr),
      .i_dfe_rd_coef   (dfe_rd),
      .o_dfe_wr_en     (dfe_wr_en),
      .o_dfe_wr_coef   (dfe_wr),
      .i_win_rd_coef   (win_rd),
      .i_win_slot      (win_slot_in),
      .i_win_rd_index  (win_index),
      .i_win_err_par   (win_par),
      .i_win_regr_block(win_block),
      .i_win_upd_en    (win_upd_in),
      .i_win_shadow    (win_shadow_in),
      .i_win_force     (win_force),
      .i_win_force_data(win_force_data),
      .i_shadow_err    (shadow_err),
      .o_win_wr_en     (win_wr_en),
      .o_win_wr_coef   (win_wr),
      .o_win_err       (win_err),
      .o_win_err_ok    (win_err_ok),
      .i_fext_err      ('0),
      .i_fext_err_valid('0),
      .i_fext_regr     ('0),
      .i_fext_dwell    ('0),
      .i_state_entry   (1'b0),
      .i_fext_rd_coef  ('0),
      .o_fext_wr_en    (fext_wr_en),
      .o_fext_wr_coef  (fext_wr),
      .i_acc_req       (acc_req),
      .i_acc_addr      (acc_addr),
      .i_acc_we        (acc_we),
      .i_acc_wdata     (acc_wdata),
      .o_acc_done      (acc_done),
      .o_acc_err       (acc_err),
      .o_acc_rdata     (acc_rdata),
      .i_retrain       (1'b0),
      .i_store_busy    (1'b0),
      .i_store_freeze  (1'b0),
      .i_win_shadow_index('0),
      .i_save_capture  (1'b0),
      .i_save_group    ('0),
      .o_save_valid    (),
      .o_save_word     (),
      .i_restore_wr    (1'b0),
      .i_restore_group ('0),
      .i_restore_word  ('0),
      .o_sat_event     (sat_event)
  );

  // ===========================================================================
  // Filter stand-ins: stored coefficients and their phase selects
  // ===========================================================================
  lms_coef_t sim_mem[MEM_SIZE];
  lms_coef_t ref_mem[MEM_SIZE];
  int        visits [MEM_SIZE];
  lms_coef_t junk;

  function automatic int mem_index(int cls, int unit, int tap);
    case (cls)
      ECHO:    return unit * ECHO_TAPS + tap;
      NEXT:    return NEXT_BASE + unit * NEXT_TAPS + tap;
      FFE:     return FFE_BASE + unit * 24 + tap;
      WIN:     return WIN_BASE + unit * WIN_TAPS + tap;
      default: return DFE_BASE + unit * 16 + tap - 1;
    endcase
  endfunction

  always_comb begin
    for (int par = 0; par < 2; par++) begin
      for (int p = 0; p < 4; p++) begin
        for (int b = 0; b < EB; b++) begin
          echo_rd[p][b][par] =
              sim_mem[mem_index(ECHO, p, slot_tap(ECHO, b, int'(canc_rd_phase), par))];
        end
        for (int b = 0; b < 2; b++) begin
          if (slot_tap(FFE, b, int'(tent_rd_phase), par) < 0) ffe_rd[p][b][par] = junk;
          else
            ffe_rd[p][b][par] = sim_mem[mem_index(
              FFE, p, slot_tap(FFE, b, int'(tent_rd_phase), par)
            )];
        end
        dfe_rd[p][par] = sim_mem[mem_index(DFE, p, slot_tap(DFE, 0, int'(tent_rd_phase), par))];
      end
      for (int path = 0; path < 12; path++) begin
        for (int b = 0; b < NB; b++) begin
          next_rd[path][b][par] =
              sim_mem[mem_index(NEXT, path, slot_tap(NEXT, b, int'(canc_rd_phase), par))];
        end
      end
    end
  end

  // ===========================================================================
  // Window pair stand-in: lags, roles, settle flags and forced writes
  // ===========================================================================
  int win_lag[4][WIN_ENGINES];
  int win_shadow[4];
  bit win_upd[4][WIN_ENGINES];
  int burst_left[4];
  int burst_dst[4];
  int burst_src[4];  // -1 for a clear
  int rot_next[4];
  int p_win;  // percent per pair and frame boundary of a control change
  int p_win_force;  // percent per lane and cycle of a stray forced write

  // engine w of pair p is unit 5p + w
  function automatic int win_unit(int p, int w);
    return WIN_ENGINES * p + w;
  endfunction

  function automatic int win_tap_now(int p, int w, int b, int tp);
    return slot_tap(WIN, b, win_slot(win_lag[p][w], tp, read_phase(WIN, int'(phi))), tp);
  endfunction

  // inputs of the coming cycle, after its phase and the last writes are known
  function automatic void drive_windows();
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        win_upd_in[p][w] = win_upd[p][w];
        win_shadow_in[p][w] = win_shadow[p] == w;
        for (int tp = 0; tp < 2; tp++) win_par[p][w][tp] = 1'(win_err_par(win_lag[p][w], tp));
        for (int b = 0; b < 2; b++) begin
          for (int tp = 0; tp < 2; tp++) begin
            int tap;
            int j;
            j = win_slot(win_lag[p][w], tp, read_phase(WIN, int'(phi)));
            tap = slot_tap(WIN, b, j, tp);
            win_index[p][w][b][tp] = 3'(j);
            win_slot_in[p][w][b][tp] = tap >= 0;
            // a lane without a slot sees junk, which it must ignore
            if (tap >= 0) begin
              win_rd[p][w][b][tp] = sim_mem[mem_index(WIN, win_unit(p, w), tap)];
              win_block[p][w][b][tp] = 6'(win_regr_block(win_lag[p][w], tap));
            end else begin
              win_rd[p][w][b][tp] = lms_coef_t'(rnd32());
              win_block[p][w][b][tp] = 6'(rnd32());
            end
          end
        end
      end
    end
    // copy and clear bursts take every lane of the destination, stray forces one lane
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        for (int b = 0; b < 2; b++) begin
          for (int tp = 0; tp < 2; tp++) begin
            win_force[p][w][b][tp] = 1'b0;
            win_force_data[p][w][b][tp] = lms_coef_t'(rnd32());
            if (burst_left[p] > 0 && burst_dst[p] == w) begin
              win_force[p][w][b][tp] = 1'b1;
              if (burst_src[p] < 0) win_force_data[p][w][b][tp] = '0;
              else if (chance(90)) win_force_data[p][w][b][tp] = win_rd[p][burst_src[p]][b][tp];
            end else if (chance(p_win_force)) begin
              win_force[p][w][b][tp] = 1'b1;
              if (chance(50)) begin
                win_force_data[p][w][b][tp] =
                    lms_coef_t'(longint'(rnd(-3, 3)) +
                                (chance(50) ? 1 : -1) * (64'sd1 <<< (stored_width(WIN, b) - 1)));
              end
            end
          end
        end
      end
    end
  endfunction

  // control changes at a frame boundary
  function automatic void window_control();
    for (int p = 0; p < 4; p++) begin
      if (burst_left[p] > 0) burst_left[p]--;
      if (!chance(p_win)) continue;
      case (rnd(
          0, 9
      ))
        0, 1, 2, 3: begin
          int w;
          // half the changes step the rotation L mod 16 through every value
          w = chance(50) ? win_shadow[p] : rnd(0, WIN_ENGINES - 1);
          if (chance(50)) begin
            win_lag[p][w] = 16 * (chance(20) ? 62 : rnd(0, 61)) + rot_next[p] % 16;
            rot_next[p]++;
          end else win_lag[p][w] = rnd(0, 1000);
          if (win_lag[p][w] > 1000) win_lag[p][w] = 1000;
        end
        4, 5: win_shadow[p] = rnd(0, WIN_ENGINES - 1);
        6: begin
          int w;
          w = rnd(0, WIN_ENGINES - 1);
          win_upd[p][w] = !win_upd[p][w];
        end
        default: begin
          if (burst_left[p] == 0) begin
            burst_left[p] = 1;
            burst_dst[p]  = rnd(0, WIN_ENGINES - 1);
            burst_src[p]  = chance(30) ? -1 : rnd(0, WIN_ENGINES - 1);
            if (burst_src[p] >= 0) win_lag[p][burst_dst[p]] = win_lag[p][burst_src[p]];
          end
        end
      endcase
    end
  endfunction

  function automatic void quiet_windows();
    p_win = 0;
    p_win_force = 0;
    for (int p = 0; p < 4; p++) begin
      burst_left[p] = 0;
      for (int w = 0; w < WIN_ENGINES; w++) win_upd[p][w] = 1'b1;
    end
  endfunction

  // the rotation is the schedule of the canceller lanes at absolute lag L + k:
  // every tap once per frame, with the error of symbol phase (L + k) mod 16
  function automatic void check_rotation();
    for (int lag = 0; lag <= 1000; lag++) begin
      for (int b = 0; b < 2; b++) begin
        for (int tp = 0; tp < 2; tp++) begin
          int seen[WIN_TAPS];
          foreach (seen[k]) seen[k] = 0;
          for (int phase = 0; phase < 8; phase++) begin
            int tap;
            tap = slot_tap(WIN, b, win_slot(lag, tp, phase), tp);
            if (tap < 0) continue;
            seen[tap]++;
            if ((lag + tap) % 16 != 2 * phase + win_err_par(lag, tp))
              fail($sformatf("lag %0d tap %0d in phase %0d off the symbol phase", lag, tap, phase));
            if (win_regr_block(lag, tap) > 63) fail("regressor block beyond the chain");
          end
          for (int k = 0; k < WIN_TAPS; k++) begin
            if (k / 16 == b && k % 2 == tp && seen[k] != 1)
              fail($sformatf("lag %0d tap %0d read %0d times in a frame", lag, k, seen[k]));
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Lane table and model state
  // ===========================================================================
  typedef struct {
    bit     wr;
    bit     update;
    bit     sat;
    bit     sat_high;
    bit     acc_done;
    bit     forced;
    int     index;
    int     phase;
    longint value;
    longint old;
    longint raw;
    int     dither;
    bit     leak;
    int     err;
    int     regr;
    int     shift;
    longint read_cycle;
  } entry_t;

  lane_t                    lanes        [NUM_LANES];
  entry_t                   stage1       [NUM_LANES];
  entry_t                   stage2       [NUM_LANES];
  logic   [           31:0] lfsr         [        4];
  int                       win_tap_d1   [NUM_LANES];
  int                       win_tap_d2   [NUM_LANES];
  int                       cycle;
  int                       errors;
  // enabled cycle E, counted from the end of the flush
  longint                   lms_cycle;

  // expectations that are due in a later clock
  logic   [NUM_CLASSES-1:0] sat_expect;
  bit     [NUM_CLASSES-1:0] sticky_dut;
  bit     [NUM_CLASSES-1:0] sticky_ref;
  int                       done_cycle;
  bit                       done_error;
  bit                       rdata_check;
  longint                   rdata_expect;

  // register-file stand-in
  typedef enum int {
    RF_IDLE,
    RF_WAIT,
    RF_DROP
  } rf_state_e;
  rf_state_e                  rf_state;
  int                         rf_rise;
  int                         rf_lane;
  int                         rf_tap;
  bit                         rf_valid;
  bit                         rf_served;
  int                         rf_gap;
  bit                         rf_enable;
  int                         acc_count;
  int                         acc_errors_seen;
  int                         acc_writes_seen;
  int                         acc_reads_seen;
  int                         acc_replaced;
  int                         acc_clamped;
  int                         ffe_held;

  // saturation coverage per lane width and limit
  bit        [4:0][20:0][1:0] sat_cover;

  // window coverage: rotations per role, forced writes and class-4 accesses
  bit        [1:0][15:0]      rot_cover;
  int                         win_updates        [2];
  int                         win_forced;
  int                         win_force_clamped;
  int                         win_acc_over_force;
  int                         win_read_in_force;
  int                         win_acc_writes;
  int                         win_acc_reads;
  int                         win_acc_invalid;
  int                         win_err_checks;

  // rounding statistics of the update writes (in 1/256 LSB)
  longint                     round_sum;
  longint                     round_count;
  // the same per scenario, in the order of the main sequence
  localparam int SCENARIOS = 8;
  int                         scenario;
  longint                     part_sum           [SCENARIOS];
  longint                     part_count         [SCENARIOS];
  longint                     drift_sum          [5];
  longint                     exact_sum          [5];
  longint                     update_count       [5];
  real                        frac_var_sum       [5];

  // dither pairs: one tap in successive updates, neighbouring fields in one cycle
  typedef struct {
    real count;
    real sum_x;
    real sum_y;
    real sum_xx;
    real sum_yy;
    real sum_xy;
  } pair_stats_t;

  bit                         dither_stats_on;
  int                         last_dither     [MEM_SIZE];
  // distinct bytes of the 32-bit dither state (lane k uses byte k mod 4)
  localparam int DISTINCT_FIELDS = 4;
  pair_stats_t                tap_stats;
  pair_stats_t                field_stats;

  // leak schedule and mean leakage, per stored tap
  localparam int LEAK_VISIBLE = 4096;
  bit                         leak_stats_on;
  int                         leak_field;
  int                         leak_frames;
  int                         leak_period;
  int                         leak_hidden;
  int                         leak_visits     [MEM_SIZE];
  int                         leak_moves      [MEM_SIZE];
  int                         leak_due        [MEM_SIZE];
  longint                     leak_first      [MEM_SIZE];
  longint                     leak_last       [MEM_SIZE];
  real                        leak_expect     [MEM_SIZE];

  // pending stand-in writes, applied after the clock edge
  int                         pend_index      [$];
  lms_coef_t                  pend_value      [$];

  // back-filter reference: the port, its validity, the shadow error, the
  // rounded coefficients held and the origin sign, per enabled clock
  localparam int BF_HIST = 64;
  longint                     bf_count;
  int                         bf_g            [BF_HIST][4][2];
  int                         bf_h            [BF_HIST][4][2];
  bit                         bf_v            [BF_HIST][4][2];
  int                         bf_b            [BF_HIST][4][FFE_TAPS];
  bit                         bf_neg          [BF_HIST];
  int                         bf_coef_reg     [4][FFE_TAPS];
  int                         bf_checks;
  int                         bf_valid_seen;
  int                         bf_unsat_seen;

  // +stop_first (mutant runs) stops at the first mismatch instead of the 20th
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR env%0d cycle %0d: %s", ENV_ID, cycle, msg);
    if (errors == 20 || $test$plusargs("stop_first"))
      $fatal(1, "FAIL env%0d: stopped at %0d mismatches", ENV_ID, errors);
  endfunction

  function automatic void build_lanes();
    int n;
    n = 0;
    for (int p = 0; p < 4; p++) begin
      for (int par = 0; par < 2; par++) begin
        for (int b = 0; b < EB; b++) begin
          lanes[n] = '{ECHO, p, b, par, p, 2 * b + par, stored_width(ECHO, b)};
          n++;
        end
        for (int j = 0; j < 3; j++) begin
          for (int b = 0; b < NB; b++) begin
            lanes[n] = '{
                NEXT,
                3 * p + j,
                b,
                par,
                p,
                24 + 12 * j + 2 * b + par,
                stored_width(NEXT, b)
            };
            n++;
          end
        end
        for (int b = 0; b < 2; b++) begin
          lanes[n] = '{FFE, p, b, par, p, 60 + 2 * b + par, 20};
          n++;
        end
        lanes[n] = '{DFE, p, 0, par, p, 64 + par, 18};
        n++;
      end
      // window lane (w, b, tp) keeps its tap parity in par
      for (int w = 0; w < WIN_ENGINES; w++) begin
        for (int b = 0; b < 2; b++) begin
          for (int tp = 0; tp < 2; tp++) begin
            lanes[n] = '{
                WIN,
                win_unit(p, w),
                b,
                tp,
                p,
                66 + 4 * w + 2 * b + tp,
                stored_width(WIN, b)
            };
            n++;
          end
        end
      end
    end
    if (n != NUM_LANES) $fatal(1, "lane table size");
  endfunction

  // ===========================================================================
  // DUT port access per lane
  // ===========================================================================
  function automatic bit dut_wr_en(int n);
    lane_t l;
    l = lanes[n];
    case (l.cls)
      ECHO:    return echo_wr_en[l.unit][l.block][l.par];
      NEXT:    return next_wr_en[l.unit][l.block][l.par];
      FFE:     return ffe_wr_en[l.unit][l.block][l.par];
      WIN:     return win_wr_en[l.pair][l.unit%WIN_ENGINES][l.block][l.par];
      default: return dfe_wr_en[l.unit][l.par];
    endcase
  endfunction

  function automatic longint dut_wr_coef(int n);
    lane_t l;
    l = lanes[n];
    case (l.cls)
      ECHO:    return longint'(echo_wr[l.unit][l.block][l.par]);
      NEXT:    return longint'(next_wr[l.unit][l.block][l.par]);
      FFE:     return longint'(ffe_wr[l.unit][l.block][l.par]);
      WIN:     return longint'(win_wr[l.pair][l.unit%WIN_ENGINES][l.block][l.par]);
      default: return longint'(dfe_wr[l.unit][l.par]);
    endcase
  endfunction

  // back-filtered error of the current enabled cycle c: the port positions
  // 2(c - 16) + par - 4 to + 19 with the coefficients held in cycle c - 5
  function automatic void bf_expect(int p, int par, output int err, output int shadow,
                                    output bit valid);
    longint t;
    longint ts;
    longint base;
    base  = bf_count - BF_DELAY;
    t     = 0;
    ts    = 0;
    valid = 1'b1;
    for (int i = 0; i < FFE_TAPS; i++) begin
      int     offset;
      longint at;
      int     slot;
      int     b;
      offset = par + i - FFE_PRE;
      at = base + longint'(offset >>> 1);
      if (at < 0 || bf_count - at > BF_HIST - 1) begin
        valid = 1'b0;
        continue;
      end
      slot = int'(at % BF_HIST);
      b = bf_b[int'((bf_count - BF_COEF_CYCLE) % BF_HIST)][p][i];
      t += longint'(b) * longint'(bf_g[slot][p][offset&1]);
      ts += longint'(b) * longint'(bf_h[slot][p][offset&1]);
      valid &= bf_v[slot][p][offset&1];
    end
    err    = bf_round(t);
    shadow = bf_round(ts);
  endfunction

  // chain output presented for block b
  function automatic int view_regr(int p, int b);
    bit neg_old;
    if (!canc_back_filtered(int'(state))) return int'(hist_regr[p][b]);
    neg_old = (bf_count >= BF_DELAY) ? bf_neg[int'((bf_count - BF_DELAY) % BF_HIST)] : 1'b0;
    return int'(chain_regr[p][b+2+int'(neg_old)]);
  endfunction

  function automatic int lane_err(int n, output bit valid);
    lane_t l;
    l = lanes[n];
    if (l.cls == WIN) begin
      int w;
      int par;
      w   = l.unit % WIN_ENGINES;
      par = win_err_par(win_lag[l.pair][w], l.par);
      if (win_shadow[l.pair] == w) begin
        bit filtered_ok;
        int filtered;
        int shadow;
        bf_expect(l.pair, par, filtered, shadow, filtered_ok);
        valid = canc_uses_residual(int'(state)) || filtered_ok;
        return shadow;
      end
      if (canc_uses_residual(int'(state))) begin
        valid = 1'b1;
        return int'(res_err[l.pair][par]);
      end
      begin
        int filtered;
        int shadow;
        bf_expect(l.pair, par, filtered, shadow, valid);
        return filtered;
      end
    end
    if (l.cls == ECHO || l.cls == NEXT) begin
      int filtered;
      int shadow;
      if (canc_uses_residual(int'(state))) begin
        valid = 1'b1;
        return int'(res_err[l.pair][l.par]);
      end
      bf_expect(l.pair, l.par, filtered, shadow, valid);
      return filtered;
    end
    valid = tent_valid[l.pair][l.par];
    return int'(tent_err[l.pair][l.par]);
  endfunction

  function automatic int lane_regr(int n);
    lane_t l;
    l = lanes[n];
    case (l.cls)
      ECHO:    return view_regr(l.pair, l.block);
      NEXT:    return view_regr(disturber(l.pair, l.unit % 3), l.block);
      FFE:     return int'(ffe_regr[l.pair][l.block]);
      WIN: begin
        int lag;
        lag = win_lag[l.pair][l.unit%WIN_ENGINES];
        return view_regr(l.pair, win_regr_block(
            lag, win_tap_now(l.pair, l.unit % WIN_ENGINES, l.block, l.par)));
      end
      default: return int'(dfe_regr[l.pair][l.par]);
    endcase
  endfunction

  // ===========================================================================
  // One clock of the model, compared with the outputs of the same clock
  // ===========================================================================
  // ===========================================================================
  // Dither statistics
  // ===========================================================================
  // variance of the dithered rounding of one update, f (1 - f) for the
  // fractional part f of the exact increment raw / 256
  function automatic real frac_variance(longint raw);
    real f;
    f = real'(raw - floor_div_pow2(raw, 8) * 256) / 256.0;
    return f * (1.0 - f);
  endfunction

  function automatic void add_pair(ref pair_stats_t stats, input int x, input int y);
    stats.count  += 1.0;
    stats.sum_x  += real'(x);
    stats.sum_y  += real'(y);
    stats.sum_xx += real'(x) * real'(x);
    stats.sum_yy += real'(y) * real'(y);
    stats.sum_xy += real'(x) * real'(y);
  endfunction

  function automatic real correlation(pair_stats_t stats);
    real cov;
    real var_x;
    real var_y;
    cov   = stats.sum_xy - stats.sum_x * stats.sum_y / stats.count;
    var_x = stats.sum_xx - stats.sum_x * stats.sum_x / stats.count;
    var_y = stats.sum_yy - stats.sum_y * stats.sum_y / stats.count;
    if (var_x <= 0.0 || var_y <= 0.0) return 1.0;
    return cov / $sqrt(var_x * var_y);
  endfunction

  function automatic void clear_pair(ref pair_stats_t stats);
    stats = '{default: 0.0};
  endfunction

  // dither values of the model, paired per tap over time and per field in one
  // cycle. Lanes k and k + 4 take the same byte of the state, so only lanes 0
  // to 4 are paired; every other lane repeats one of those pairs, which would
  // count one sample many times and shrink the bound below its true width.
  function automatic void collect_dither(const ref entry_t decided[NUM_LANES]);
    int field_value[4][LANES_PER_PAIR];
    foreach (field_value[p, k]) field_value[p][k] = -1;
    for (int n = 0; n < NUM_LANES; n++) begin
      if (!decided[n].update) continue;
      if (lanes[n].lfsr_lane < DISTINCT_FIELDS && last_dither[decided[n].index] >= 0)
        add_pair(tap_stats, last_dither[decided[n].index], decided[n].dither);
      last_dither[decided[n].index] = decided[n].dither;
      field_value[lanes[n].pair][lanes[n].lfsr_lane] = decided[n].dither;
    end
    for (int p = 0; p < 4; p++)
      for (int k = 0; k < DISTINCT_FIELDS; k++)
        if (field_value[p][k] >= 0 && field_value[p][k+1] >= 0)
          add_pair(field_stats, field_value[p][k], field_value[p][k+1]);
  endfunction

  // Visit v of a tap, counted from the flush, must leak exactly when
  // v mod 2^n is zero. A zero error leaves a tap alone unless it leaks, and a
  // leak moves every tap of magnitude LEAK_VISIBLE or more.
  function automatic void collect_leak(int n, longint got);
    int  index;
    int  visit;
    bit  moved;
    bit  due;
    real mean_step;
    index = stage2[n].index;
    visit = leak_visits[index];
    if (visit >= leak_frames) return;
    if (visit == 0) leak_first[index] = stage2[n].old;
    moved = got != stage2[n].old;
    // The back-filtered canceller errors become valid a few frames after the
    // flush, so a tap's first visit need not fall in frame 0 and the rule is
    // taken from the read cycle.
    due   = leak_field != 0 && ((stage2[n].read_cycle >>> 3) % leak_period) == 0;
    if (stage2[n].old < LEAK_VISIBLE && stage2[n].old > -LEAK_VISIBLE) leak_hidden++;
    else if (moved != due) begin
      fail($sformatf(
           "LEAK %0d lane %0d class %0d tap index %0d visit %0d: %s, expected %s (%0d to %0d)",
           leak_field,
           n,
           lanes[n].cls,
           index,
           visit,
           moved ? "leaked" : "kept",
           due ? "a leak" : "none",
           stage2[n].old,
           got
           ));
    end
    if (stage2[n].leak != due)
      fail($sformatf("model leak flag at visit %0d of index %0d", visit, index));
    mean_step = 1.0 / real'(64'sd1 <<< ((leak_field > 12) ? leak_field : 12));
    leak_moves[index] += moved;
    leak_due[index] += due;
    if (leak_field != 0) leak_expect[index] += real'(stage2[n].old) * mean_step;
    leak_last[index] = got;
    leak_visits[index]++;
  endfunction

  function automatic void check_cycle();
    bit                       write_slot;
    logic   [NUM_CLASSES-1:0] sat_now;
    entry_t                   decided    [NUM_LANES];
    bit     [DISTINCT_FIELDS-1:0] byte_seen [4][5];
    int                       idx_list   [        $];
    longint                   val_list   [        $];

    write_slot = en && run && rst_n;
    sat_now = '0;
    byte_seen = '{default: '0};

    vector_clear();
    want_sat  = sat_expect;
    want_done = (cycle == done_cycle);
    want_err  = done_error;
    if (rdata_check) want_rdata = lms_coef_t'(rdata_expect);
    vector_status(1'b1, cycle == done_cycle, cycle == done_cycle && rdata_check);

    // saturation pulse and access completion registered in the last clock
    if (sat_event !== sat_expect) begin
      fail($sformatf("sat_event %b, expected %b", sat_event, sat_expect));
    end
    sticky_dut |= sat_event;
    if (acc_done !== (cycle == done_cycle)) begin
      fail($sformatf("acc_done %b, expected %b", acc_done, cycle == done_cycle));
    end else if (acc_done) begin
      if (acc_err !== done_error) fail("acc_err");
      if (rdata_check && longint'(acc_rdata) != rdata_expect) begin
        fail($sformatf("acc_rdata %0d, expected %0d", acc_rdata, rdata_expect));
      end
    end

    // writes of this clock
    for (int n = 0; n < NUM_LANES; n++) begin
      bit     exp_wr;
      bit     got_wr;
      longint got;
      int     wr_phase;
      int     tap;
      exp_wr = write_slot && stage2[n].wr;
      got_wr = dut_wr_en(n);
      vector_lane(n, exp_wr, stage2[n].value, stage2[n].phase);
      vector_mask_lane(n, exp_wr);
      if (got_wr !== exp_wr) begin
        fail($sformatf(
             "lane %0d (class %0d unit %0d block %0d par %0d) wr_en %b, expected %b",
             n,
             lanes[n].cls,
             lanes[n].unit,
             lanes[n].block,
             lanes[n].par,
             got_wr,
             exp_wr
             ));
        continue;
      end
      if (!got_wr) continue;
      got = dut_wr_coef(n);
      wr_phase = (lanes[n].cls <= NEXT || lanes[n].cls == WIN) ?
          int'(canc_wr_phase) : int'(tent_wr_phase);
      if (got != stage2[n].value) begin
        fail($sformatf(
             "lane %0d class %0d block %0d wr_coef %0d, expected %0d (old %0d%s)",
             n,
             lanes[n].cls,
             lanes[n].block,
             got,
             stage2[n].value,
             stage2[n].old,
             stage2[n].update ? $sformatf(
                 ", E %0d, e_q %0d, x_q %0d, m %0d, leak %0d, d %0d",
                 stage2[n].read_cycle,
                 stage2[n].err,
                 stage2[n].regr,
                 stage2[n].shift,
                 stage2[n].leak,
                 stage2[n].dither
             ) : ""
             ));
      end
      if (wr_phase != stage2[n].phase) begin
        fail($sformatf("lane %0d wr_phase %0d, expected %0d", n, wr_phase, stage2[n].phase));
      end
      if (got != clamp_width(got, lanes[n].width)) fail("write outside the stored width");
      // a window write goes to the tap its lane read two enabled cycles before
      if (lanes[n].cls == WIN) tap = win_tap_d2[n];
      else tap = slot_tap(lanes[n].cls, lanes[n].block, wr_phase, lanes[n].par);
      if (tap < 0) begin
        fail("write to a slot without a tap");
        continue;
      end
      pend_index.push_back(mem_index(lanes[n].cls, lanes[n].unit, tap));
      pend_value.push_back(lms_coef_t'(got));
      visits[mem_index(lanes[n].cls, lanes[n].unit, tap)]++;
      if (stage2[n].update && !stage2[n].sat) begin
        // one update per dither byte, class and pair in a slot, because lanes
        // k and k + 4 of a pair share their byte (see DISTINCT_FIELDS)
        if (!byte_seen[lanes[n].pair][lanes[n].cls][lanes[n].lfsr_lane % DISTINCT_FIELDS]) begin
          byte_seen[lanes[n].pair][lanes[n].cls][lanes[n].lfsr_lane % DISTINCT_FIELDS] = 1'b1;
          // The leak scenario restarts the LFSRs from their seeds for every
          // field, so its few dither values would bias this mean. It checks
          // its own mean instead.
          if (!leak_stats_on) begin
            round_sum += (got - stage2[n].old) * 256 - stage2[n].raw;
            round_count++;
          end
          part_sum[scenario] += (got - stage2[n].old) * 256 - stage2[n].raw;
          part_count[scenario]++;
          drift_sum[lanes[n].cls] += got - stage2[n].old;
          exact_sum[lanes[n].cls] += stage2[n].raw;
          update_count[lanes[n].cls]++;
          frac_var_sum[lanes[n].cls] += frac_variance(stage2[n].raw);
        end
      end
      if (leak_stats_on && stage2[n].update) collect_leak(n, got);
      if (stage2[n].sat) begin
        sat_now[lanes[n].cls] = 1'b1;
        sat_cover[lanes[n].cls][lanes[n].width][stage2[n].sat_high] = 1'b1;
      end
      if (stage2[n].acc_done) begin
        done_cycle = cycle + 1;
        done_error = 1'b0;
      end
      idx_list.push_back(stage2[n].index);
      val_list.push_back(stage2[n].value);
    end
    // an access whose slot had no update still completes
    if (write_slot) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        if (stage2[n].acc_done && !stage2[n].wr) begin
          done_cycle = cycle + 1;
          done_error = 1'b0;
        end
      end
    end
    sticky_ref |= sat_now;

    // decisions of an enabled read cycle
    if (en && rst_n) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        lane_t l;
        int    phase;
        int    tap;
        bit    valid;
        int    e;
        int    mode;
        int    mu;
        bit    sat;
        bit    adapt;
        longint raw;
        l = lanes[n];
        phase = read_phase(l.cls, int'(phi));
        if (l.cls == WIN) tap = win_tap_now(l.pair, l.unit % WIN_ENGINES, l.block, l.par);
        else tap = slot_tap(l.cls, l.block, phase, l.par);
        decided[n] = '{default: 0};
        decided[n].phase = phase;
        if (tap < 0) continue;
        decided[n].index = mem_index(l.cls, l.unit, tap);
        decided[n].old = longint'(ref_mem[decided[n].index]);
        e = lane_err(n, valid);
        if (l.cls == WIN) begin
          mode = win_upd[l.pair][l.unit%WIN_ENGINES] ?
              win_mode(win_shadow[l.pair] == l.unit % WIN_ENGINES, int'(state)) : 0;
        end else mode = class_mode(l.cls, int'(state));
        mu = (mode == 2) ? int'(step_cfg[l.cls].mu_track) : int'(step_cfg[l.cls].mu_train);
        if (gate_on(l.cls, l.pair)) mu = (mu + int'(gate_shift) > 31) ? 31 : mu + int'(gate_shift);
        adapt = run && !freeze && valid && mode != 0 && !clip[l.pair];
        if (adapt && ffe_pre_hold(l.cls, tap, int'(state), slave_loop)) begin
          ffe_held++;
        end else if (adapt) begin
          decided[n].wr = 1'b1;
          decided[n].update = 1'b1;
          decided[n].dither = dither(lfsr[l.pair], l.lfsr_lane);
          decided[n].leak = leak_flag(lms_cycle, int'(step_cfg[l.cls].leak));
          decided[n].err = e;
          decided[n].regr = lane_regr(n);
          decided[n].shift = mu;
          if (gate_on(l.cls, l.pair) && gate_shift != 0) gate_updates++;
          decided[n].read_cycle = lms_cycle;
          decided[n].value = lms_update(
              decided[n].old,
              e,
              decided[n].regr,
              mu,
              decided[n].leak,
              decided[n].dither,
              (l.cls == FFE) ? -1 : 1,
              l.width,
              sat,
              raw
          );
          decided[n].sat = sat;
          decided[n].sat_high = decided[n].value > 0;
          decided[n].raw = raw;
          if (l.cls == WIN) begin
            win_updates[win_shadow[l.pair]==l.unit%WIN_ENGINES]++;
            rot_cover[win_shadow[l.pair]==l.unit%WIN_ENGINES][win_lag[l.pair][l.unit%WIN_ENGINES]%16] = 1'b1;
          end
        end
        // a copy or clear write takes the slot in place of the update
        if (l.cls == WIN && win_force[l.pair][l.unit%WIN_ENGINES][l.block][l.par]) begin
          longint forced;
          forced = longint'(win_force_data[l.pair][l.unit%WIN_ENGINES][l.block][l.par]);
          decided[n].wr = 1'b1;
          decided[n].update = 1'b0;
          decided[n].sat = 1'b0;
          decided[n].forced = 1'b1;
          decided[n].value = clamp_width(forced, l.width);
          if (run) begin
            win_forced++;
            if (decided[n].value != forced) win_force_clamped++;
          end
        end
        // access channel slot
        if (rf_state == RF_WAIT && rf_valid && !rf_served && n == rf_lane &&
            cycle >= rf_rise + 2 && run && tap == rf_tap) begin
          rf_served = 1'b1;
          decided[n].acc_done = 1'b1;
          if (decided[n].forced) begin
            if (acc_we) win_acc_over_force++;
            else win_read_in_force++;
          end
          if (acc_we) begin
            if (decided[n].update) acc_replaced++;
            if (clamp_width(longint'(acc_wdata), l.width) != longint'(acc_wdata)) acc_clamped++;
            decided[n].wr = 1'b1;
            decided[n].update = 1'b0;
            decided[n].sat = 1'b0;
            decided[n].value = clamp_width(longint'(acc_wdata), l.width);
            rdata_check = 1'b0;
          end else begin
            rdata_check  = 1'b1;
            rdata_expect = decided[n].old;
          end
        end
      end
    end

    if (dither_stats_on && en && rst_n) collect_dither(decided);

    // window stand-in: the tap each lane read, for its write two enabled cycles later
    if (!rst_n) begin
      foreach (win_tap_d1[n]) begin
        win_tap_d1[n] = -1;
        win_tap_d2[n] = -1;
      end
    end else if (en) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        win_tap_d2[n] = win_tap_d1[n];
        win_tap_d1[n] = (lanes[n].cls == WIN) ? win_tap_now(
            lanes[n].pair, lanes[n].unit % WIN_ENGINES, lanes[n].block, lanes[n].par) : -1;
      end
    end

    // the active window error of cycle E, for the placer
    for (int p = 0; p < 4; p++) begin
      for (int par = 0; par < 2; par++) begin
        int exp_err;
        bit exp_ok;
        bit filtered_ok;
        int shadow;
        bf_expect(p, par, exp_err, shadow, filtered_ok);
        if (canc_uses_residual(int'(state))) exp_err = int'(res_err[p][par]);
        exp_ok = run && !freeze && !clip[p] && (canc_uses_residual(int'(state)) || filtered_ok);
        if (filtered_ok && !canc_uses_residual(int'(state))) begin
          bf_valid_seen++;
          if (exp_err > -128 && exp_err < 127 && exp_err != int'(canc_err[p][par])) bf_unsat_seen++;
        end
        // a filtered error that is not valid may hold lines from before the reset
        if (win_err_ok[p][par] !== exp_ok ||
            ((canc_uses_residual(int'(state)) || filtered_ok) &&
             int'(win_err[p][par]) != exp_err)) begin
          fail($sformatf(
               "pair %0d parity %0d window error %0d ok %b, expected %0d ok %b",
               p,
               par,
               win_err[p][par],
               win_err_ok[p][par],
               exp_err,
               exp_ok
               ));
        end
        win_err_checks++;
      end
    end

    // regressors presented to the placer
    for (int p = 0; p < 4; p++) begin
      for (int b = 0; b < 64; b++) begin
        if (int'(regr_view[p][b]) != view_regr(p, b)) begin
          fail($sformatf("pair %0d regressor block %0d is %0d, expected %0d", p, b,
                         regr_view[p][b], view_regr(p, b)));
        end
      end
    end
    bf_checks++;

    // model memory takes this clock's writes after the reads
    foreach (idx_list[i]) ref_mem[idx_list[i]] = lms_coef_t'(val_list[i]);

    // back-filter histories: the line and the coefficient register of this clock
    if (en) begin
      int slot;
      slot = int'(bf_count % BF_HIST);
      for (int p = 0; p < 4; p++) begin
        for (int par = 0; par < 2; par++) begin
          bf_g[slot][p][par] = int'(canc_err[p][par]);
          bf_h[slot][p][par] = int'(shadow_err[p][par]);
          bf_v[slot][p][par] = rst_n && run && canc_valid[p][par];
        end
        for (int i = 0; i < FFE_TAPS; i++) bf_b[slot][p][i] = bf_coef_reg[p][i];
      end
      bf_neg[slot] = rst_n && origin_neg;
      bf_count++;
    end
    if (!rst_n) begin
      bf_v = '{default: 0};
      bf_neg = '{default: 0};
      bf_coef_reg = '{default: 0};
    end else if (en) begin
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < FFE_TAPS; i++) begin
          bf_coef_reg[p][i] = bf_coef(int'($signed(ffe_coef[p][i])));
        end
      end
    end

    // register-file side: invalid addresses finish in the next clock
    if (rf_state == RF_WAIT && !rf_valid && cycle == rf_rise && rst_n && run) begin
      done_cycle  = cycle + 1;
      done_error  = 1'b1;
      rdata_check = 1'b0;
    end

    // pipeline advance, reset and flush
    if (!rst_n) begin
      foreach (stage1[n]) begin
        stage1[n] = '{default: 0};
        stage2[n] = '{default: 0};
      end
      sat_now = '0;
      done_cycle = -10;
    end else if (en) begin
      stage2 = stage1;
      stage1 = decided;
    end
    sat_expect = sat_now;
    for (int p = 0; p < 4; p++) begin
      if (!rst_n || !run) lfsr[p] = lfsr_seed(p);
      else if (en) lfsr[p] = lfsr_next(lfsr[p]);
    end
    if (!rst_n || !run) lms_cycle = 0;
    else if (en) lms_cycle++;
  endfunction

  // ===========================================================================
  // Gate-level vectors
  // ===========================================================================
  // Each line holds the time of the check in ns, the packed inputs, the
  // expected outputs of the check and the mask of the bits it compares.
  // Inputs change only after the falling edge, so the line's inputs are
  // those that the next rising edge samples.
  logic      [            3:0][EB-1:0][1:0] want_echo_en;
  lms_coef_t [            3:0][EB-1:0][1:0] want_echo;
  logic      [           11:0][NB-1:0][1:0] want_next_en;
  lms_coef_t [           11:0][NB-1:0][1:0] want_next;
  logic      [            3:0][   1:0][1:0] want_ffe_en;
  lms_coef_t [            3:0][   1:0][1:0] want_ffe;
  logic      [            3:0][   1:0]      want_dfe_en;
  lms_coef_t [            3:0][   1:0]      want_dfe;
  logic      [            3:0][   4:0][1:0][1:0] want_win_en;
  lms_coef_t [            3:0][   4:0][1:0][1:0] want_win;
  logic      [    PHASE_W-1:0]              want_canc_phase;
  logic      [    PHASE_W-1:0]              want_tent_phase;
  logic                                     want_done;
  logic                                     want_err;
  lms_coef_t                                want_rdata;
  logic      [NUM_CLASSES-1:0]              want_sat;

  localparam int VEC_OUT_BITS = $bits({want_echo_en, want_echo, want_next_en, want_next, want_ffe_en,
                                       want_ffe, want_dfe_en, want_dfe, want_win_en, want_win,
                                       want_canc_phase, want_tent_phase, want_done, want_err,
                                       want_rdata, want_sat});

  int                       vector_fd = 0;
  int                       vector_lines = 0;
  logic [VEC_OUT_BITS-1:0]  vector_want;
  logic [VEC_OUT_BITS-1:0]  vector_mask;

  function automatic void vector_clear();
    {want_echo_en, want_echo, want_next_en, want_next, want_ffe_en, want_ffe, want_dfe_en, want_dfe,
     want_win_en, want_win, want_canc_phase, want_tent_phase, want_done, want_err, want_rdata,
     want_sat} = '0;
    vector_mask = '0;
  endfunction

  // the expected write of lane n, and the mask of its fields
  function automatic void vector_lane(int n, bit wr, longint value, int phase);
    lane_t l;
    l = lanes[n];
    case (l.cls)
      ECHO: begin
        want_echo_en[l.unit][l.block][l.par] = wr;
        if (wr) want_echo[l.unit][l.block][l.par] = lms_coef_t'(value);
      end
      NEXT: begin
        want_next_en[l.unit][l.block][l.par] = wr;
        if (wr) want_next[l.unit][l.block][l.par] = lms_coef_t'(value);
      end
      FFE: begin
        want_ffe_en[l.unit][l.block][l.par] = wr;
        if (wr) want_ffe[l.unit][l.block][l.par] = lms_coef_t'(value);
      end
      WIN: begin
        want_win_en[l.pair][l.unit%WIN_ENGINES][l.block][l.par] = wr;
        if (wr) want_win[l.pair][l.unit%WIN_ENGINES][l.block][l.par] = lms_coef_t'(value);
      end
      default: begin
        want_dfe_en[l.unit][l.par] = wr;
        if (wr) want_dfe[l.unit][l.par] = lms_coef_t'(value);
      end
    endcase
    if (wr && (l.cls <= NEXT || l.cls == WIN)) want_canc_phase = PHASE_W'(phase);
    else if (wr) want_tent_phase = PHASE_W'(phase);
  endfunction

  // the mask repeats the packing of the expected outputs with all-ones fields
  function automatic void vector_mask_lane(int n, bit wr);
    logic      [            3:0][EB-1:0][1:0] echo_en;
    lms_coef_t [            3:0][EB-1:0][1:0] echo;
    logic      [           11:0][NB-1:0][1:0] next_en;
    lms_coef_t [           11:0][NB-1:0][1:0] next;
    logic      [            3:0][   1:0][1:0] ffe_en;
    lms_coef_t [            3:0][   1:0][1:0] ffe;
    logic      [            3:0][   1:0]      dfe_en;
    lms_coef_t [            3:0][   1:0]      dfe;
    logic      [            3:0][   4:0][1:0][1:0] win_en;
    lms_coef_t [            3:0][   4:0][1:0][1:0] win;
    logic      [    PHASE_W-1:0]              canc_phase;
    logic      [    PHASE_W-1:0]              tent_phase;
    logic                                     done;
    logic                                     err;
    lms_coef_t                                rdata;
    logic      [NUM_CLASSES-1:0]              sat;
    lane_t l;
    l = lanes[n];
    {echo_en, echo, next_en, next, ffe_en, ffe, dfe_en, dfe, win_en, win, canc_phase, tent_phase, done,
     err, rdata, sat} = vector_mask;
    case (l.cls)
      ECHO: begin
        echo_en[l.unit][l.block][l.par] = 1'b1;
        if (wr) echo[l.unit][l.block][l.par] = '1;
      end
      NEXT: begin
        next_en[l.unit][l.block][l.par] = 1'b1;
        if (wr) next[l.unit][l.block][l.par] = '1;
      end
      FFE: begin
        ffe_en[l.unit][l.block][l.par] = 1'b1;
        if (wr) ffe[l.unit][l.block][l.par] = '1;
      end
      WIN: begin
        win_en[l.pair][l.unit%WIN_ENGINES][l.block][l.par] = 1'b1;
        if (wr) win[l.pair][l.unit%WIN_ENGINES][l.block][l.par] = '1;
      end
      default: begin
        dfe_en[l.unit][l.par] = 1'b1;
        if (wr) dfe[l.unit][l.par] = '1;
      end
    endcase
    if (wr && (l.cls <= NEXT || l.cls == WIN)) canc_phase = '1;
    else if (wr) tent_phase = '1;
    vector_mask = {echo_en, echo, next_en, next, ffe_en, ffe, dfe_en, dfe, win_en, win, canc_phase,
                   tent_phase, done, err, rdata, sat};
  endfunction

  function automatic void vector_status(bit done_check, bit err_check, bit rdata_checked);
    logic [VEC_OUT_BITS-NUM_CLASSES-LMS_COEF_W-3:0] rest;
    logic done;
    logic err;
    lms_coef_t rdata;
    logic [NUM_CLASSES-1:0] sat;
    {rest, done, err, rdata, sat} = vector_mask;
    done  = done_check;
    err   = err_check;
    rdata = rdata_checked ? '1 : '0;
    sat   = '1;
    vector_mask = {rest, done, err, rdata, sat};
  endfunction

  function automatic void vector_write();
    if (vector_fd == 0) return;
    vector_want = {want_echo_en, want_echo, want_next_en, want_next, want_ffe_en, want_ffe, want_dfe_en,
                   want_dfe, want_win_en, want_win, want_canc_phase, want_tent_phase, want_done,
                   want_err, want_rdata, want_sat};
    $fdisplay(vector_fd, "C %0.3f %h %h %h", $realtime,
              {rst_n, en, phi, run, state, freeze, clip, slave_loop, step_cfg, res_err, canc_err,
               canc_valid, tent_err, tent_valid, ffe_coef, hist_regr, chain_regr, origin_neg, ffe_regr, dfe_regr,
               echo_rd, next_rd, ffe_rd, dfe_rd,
               win_rd, win_slot_in, win_index, win_par, win_block, win_upd_in, win_shadow_in,
               win_force, win_force_data, shadow_err, acc_req, acc_addr, acc_we, acc_wdata},
              vector_want, vector_mask);
    vector_lines++;
    if (vector_lines == VECTOR_CYCLES) begin
      $fclose(vector_fd);
      vector_fd = 0;
    end
  endfunction

  // ===========================================================================
  // Clock framing: inputs after the falling edge, checks just after
  // ===========================================================================
  int en_count;
  int reset_left;
  int flush_left;
  int init_how;

  function automatic void start_cycle();
    cycle++;
    while (pend_index.size() > 0) begin
      sim_mem[pend_index.pop_front()] = pend_value.pop_front();
    end
    if (cycle % 64 == 0) compare_memories();
    // phase counter of the enabled cycles
    if (en && phi == 3'd7) window_control();
    if (en) phi = phi + 1'b1;
    case (EN_MODE)
      0:       en = 1'b1;
      1:       en = (cycle % 2) == 0;
      2:       en = (cycle % 4) == 0;
      default: en = chance(50);
    endcase
    junk = lms_coef_t'(rnd32());
    // reset, then a flush in which the filters come out of reset
    if (reset_left > 0) begin
      if (rst_n) phi = 3'(rnd(0, 7));
      rst_n = 1'b0;
      run   = 1'b0;
      reset_left--;
    end else if (flush_left > 0) begin
      if (!rst_n) init_memories(init_how);
      rst_n = 1'b1;
      run   = 1'b0;
      flush_left--;
    end else begin
      // the frame phase restarts with E = 0 at the end of the flush
      if (!run) phi = '0;
      rst_n = 1'b1;
      run   = 1'b1;
    end
    register_file();
    randomize_inputs();
    drive_windows();
  endfunction

  function automatic void finish_cycle();
    if (en && rst_n) en_count++;
    check_cycle();
    vector_write();
    if (rf_state == RF_WAIT && acc_done) rf_state = RF_DROP;
  endfunction

  initial begin
    wait (rst_n === 1'b0);
    forever begin
      @(negedge i_clk);
      start_cycle();
      #1;
      finish_cycle();
    end
  end

  // ===========================================================================
  // Register-file stand-in: one COEF_DATA access at a time
  // ===========================================================================
  int     acc_mode;  // 0 random, 1 writes of extreme values, 2 invalid addresses
  bit     readback_req;
  longint last_wdata;

  function automatic void pick_address();
    int cls;
    int tap;
    int path;
    int roll;
    roll = rnd(0, 99);
    if (acc_mode == 2 || roll < 8) begin
      // invalid: class, tap range, path 3, DFE tap 0 or window tap and engine
      case (acc_mode == 3 ? rnd(
          6, 7
      ) : rnd(
          0, 7
      ))
        0: begin
          cls  = rnd(FEXT, 7);
          tap  = rnd(0, 15);
          path = rnd(0, 2);
          // a FEXT address is refused for a tap past 15 or path 3
          if (cls == FEXT) begin
            tap  = rnd(0, 1023);
            path = (tap < 16) ? 3 : rnd(0, 3);
          end
        end
        1: begin
          cls  = ECHO;
          tap  = rnd(ECHO_TAPS, 1023);
          path = rnd(0, 3);
        end
        2: begin
          cls  = NEXT;
          tap  = rnd(0, 1023);
          path = (tap < NEXT_TAPS) ? 3 : rnd(0, 3);
        end
        3: begin
          cls  = FFE;
          tap  = rnd(24, 1023);
          path = rnd(0, 3);
        end
        4: begin
          cls  = DFE;
          tap  = 0;
          path = rnd(0, 3);
        end
        6: begin
          cls  = WIN;
          tap  = 32 * rnd(0, 4) + rnd(24, 31);
          path = rnd(0, 3);
        end
        7: begin
          cls  = WIN;
          tap  = 32 * rnd(5, 31) + rnd(0, 31);
          path = rnd(0, 3);
        end
        default: begin
          cls  = DFE;
          tap  = rnd(17, 1023);
          path = rnd(0, 3);
        end
      endcase
    end else begin
      cls  = (acc_mode == 3) ? WIN : rnd(0, 4);
      path = rnd(0, 2);
      case (cls)
        ECHO:    tap = rnd(0, ECHO_TAPS - 1);
        NEXT:    tap = rnd(0, NEXT_TAPS - 1);
        FFE:     tap = rnd(0, 23);
        WIN:     tap = 32 * rnd(0, WIN_ENGINES - 1) + rnd(0, WIN_TAPS - 1);
        default: tap = rnd(1, 16);
      endcase
      // the path field means nothing outside NEXT
      if (cls != NEXT) path = rnd(0, 3);
    end
    acc_addr.cls = 3'(cls);
    acc_addr.pair = 2'(rnd(0, 3));
    acc_addr.path = 2'(path);
    acc_addr.tap = 10'(tap);
    acc_we = chance(50) || acc_mode == 1;
    case (rnd(
        0, 3
    ))
      0: acc_wdata = lms_coef_t'(rnd32());
      1: acc_wdata = chance(50) ? 20'sh7FFFF : 20'sh80000;
      2: acc_wdata = lms_coef_t'(rnd(-600, 600));
      default:
      acc_wdata =
          lms_coef_t'(longint'(rnd(-3, 3)) + (chance(50) ? 1 : -1) * (64'sd1 <<< (rnd(13, 19))));
    endcase
    last_wdata = longint'(acc_wdata);
  endfunction

  function automatic int find_lane(int cls, int unit, int tap);
    for (int n = 0; n < NUM_LANES; n++) begin
      if (lanes[n].cls != cls || lanes[n].unit != unit) continue;
      for (int phase = 0; phase < 8; phase++) begin
        if (slot_tap(cls, lanes[n].block, phase, lanes[n].par) == tap) return n;
      end
    end
    return -1;
  endfunction

  function automatic void register_file();
    case (rf_state)
      RF_IDLE: begin
        acc_req = 1'b0;
        if (readback_req && rst_n && run) begin
          // read the tap of the last write back
          readback_req = 1'b0;
          acc_req = 1'b1;
          acc_we = 1'b0;
          rf_rise = cycle;
          rf_served = 1'b0;
          rf_state = RF_WAIT;
          acc_count++;
          acc_reads_seen++;
        end else if (rf_gap > 0) rf_gap--;
        else if (rf_enable && rst_n && run) begin
          pick_address();
          acc_req = 1'b1;
          rf_rise = cycle;
          rf_served = 1'b0;
          rf_valid = address_valid(int'(acc_addr.cls), int'(acc_addr.path), int'(acc_addr.tap),
                                   ECHO_TAPS, NEXT_TAPS);
          if (rf_valid && acc_addr.cls == WIN) begin
            rf_tap = int'(acc_addr.tap) % 32;
            rf_lane =
                find_lane(WIN, win_unit(int'(acc_addr.pair), int'(acc_addr.tap) / 32), rf_tap);
            if (rf_lane < 0) $fatal(1, "no lane for a valid address");
          end else if (rf_valid) begin
            rf_tap = int'(acc_addr.tap);
            rf_lane = find_lane(
                int'(acc_addr.cls),
                (acc_addr.cls == NEXT) ? 3 * int'(acc_addr.pair) +
                                int'(acc_addr.path) : int'(acc_addr.pair),
                rf_tap
            );
            if (rf_lane < 0) $fatal(1, "no lane for a valid address");
          end
          if (acc_addr.cls == WIN) begin
            if (!rf_valid) win_acc_invalid++;
            else if (acc_we) win_acc_writes++;
            else win_acc_reads++;
          end
          rf_state = RF_WAIT;
          acc_count++;
          if (!rf_valid) acc_errors_seen++;
          else if (acc_we) acc_writes_seen++;
          else acc_reads_seen++;
        end
      end
      RF_WAIT: begin
        if (cycle - rf_rise > 200) fail("access never completed");
        // a pending access ends in error without the engine during reset and flush
        if (!rst_n || !run || cycle - rf_rise > 200) begin
          acc_req  = 1'b0;
          rf_state = RF_IDLE;
          rf_gap   = rnd(0, 3);
        end
      end
      default: begin
        acc_req  = 1'b0;
        rf_state = RF_IDLE;
        rf_gap   = rnd(0, 6);
      end
    endcase
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int p_valid;
  int p_state;
  int p_freeze;
  int p_clip;
  int p_cfg;
  bit random_data;

  // regq_code gives only the odd codes -7 to 7, and the DFE regressor is a sign
  function automatic regq_t random_regr();
    return regq_t'(2 * rnd(-4, 3) + 1);
  endfunction

  function automatic regq_t random_sign();
    return chance(50) ? 4'sd1 : -4'sd1;
  endfunction

  function automatic step_cfg_t random_cfg();
    step_cfg_t cfg;
    cfg.mu_train = 5'(chance(70) ? rnd(0, 12) : rnd(0, 31));
    cfg.mu_track = 5'(chance(70) ? rnd(0, 12) : rnd(0, 31));
    cfg.leak = chance(50) ? 5'd0 : 5'(chance(70) ? rnd(6, 31) : rnd(1, 31));
    return cfg;
  endfunction

  // FFE filter values: mostly a main tap near 1.0 with small side taps,
  // sometimes the reset FFE or any value
  function automatic void reset_ffe(int p);
    for (int i = 0; i < FFE_TAPS; i++) ffe_coef[p][i] = (i == FFE_PRE) ? 16'sd16384 : '0;
  endfunction

  function automatic void random_ffe(int p);
    int how;
    how = rnd(0, 9);
    if (how < 2) begin
      reset_ffe(p);
      return;
    end
    for (int i = 0; i < FFE_TAPS; i++) begin
      if (how < 8) begin
        ffe_coef[p][i] = FFE_COEF_W'((i == FFE_PRE) ? rnd(12288, 20480) : rnd(-1800, 1800));
      end else begin
        case (rnd(0, 3))
          0: ffe_coef[p][i] = 16'sh7FFF;
          1: ffe_coef[p][i] = 16'sh8000;
          default: ffe_coef[p][i] = FFE_COEF_W'(rnd32());
        endcase
      end
    end
  endfunction

  // canceller gate of Section 10.2 on the echo, NEXT and window lanes of a pair
  int p_gate;
  int gate_updates;

  function automatic bit gate_on(int cls, int pair);
    return (cls == ECHO || cls == NEXT || cls == WIN) &&
        (state == ST_EQUALIZER || state == ST_DFE_EXPORT) && mse[pair] > gate_mse;
  endfunction

  function automatic void randomize_inputs();
    if (random_data) begin
      for (int p = 0; p < 4; p++) begin
        for (int par = 0; par < 2; par++) begin
          res_err[p][par] = errq_t'(rnd32());
          canc_err[p][par] = errq_t'(rnd32());
          tent_err[p][par] = errq_t'(rnd32());
          shadow_err[p][par] = errq_t'(rnd32());
          // A back-filtered error needs 24 valid positions, so the canceller
          // port drops its validity about an eighth as often as the others.
          canc_valid[p][par] = !(chance(100 - p_valid) && chance(12));
          tent_valid[p][par] = chance(p_valid);
          ffe_regr[p][par] = random_regr();
          dfe_regr[p][par] = random_sign();
        end
        for (int b = 0; b < 64; b++) hist_regr[p][b] = random_regr();
        for (int b = 0; b < REGR_OUTPUTS; b++) chain_regr[p][b] = random_regr();
        if (chance(10)) random_ffe(p);
      end
      if (chance(5)) origin_neg = !origin_neg;
    end
    if (chance(p_state)) state = train_state_e'(rnd(0, 7));
    // The slave loop toggles on a count, so the random stream stays that of
    // the other inputs.
    if (p_state != 0) slave_loop = cycle[8];
    if (chance(p_freeze)) freeze = !freeze;
    for (int p = 0; p < 4; p++) if (chance(p_clip)) clip[p] = !clip[p];
    if (chance(p_cfg)) step_cfg[rnd(0, NUM_CLASSES-1)] = random_cfg();
    // drawn only while a scenario asks for it, so the other scenarios keep
    // their random streams
    if (p_gate != 0) begin
      for (int p = 0; p < 4; p++) if (chance(p_gate)) mse[p] = gate_mse + 20'(rnd(-2, 2));
      if (chance(p_gate)) gate_shift = 4'(rnd(0, 15));
      if (chance(1)) gate_mse = 20'(rnd32());
    end
  endfunction

  function automatic void init_memories(int how);
    for (int n = 0; n < NUM_LANES; n++) begin
      for (int phase = 0; phase < 8; phase++) begin
        int     tap;
        int     w;
        longint v;
        tap = slot_tap(lanes[n].cls, lanes[n].block, phase, lanes[n].par);
        if (tap < 0) continue;
        w = lanes[n].width;
        case (how)
          // anywhere in range, limits included
          0: begin
            case (rnd(
                0, 5
            ))
              0: v = (64'sd1 <<< (w - 1)) - 1 - rnd(0, 2);
              1: v = -(64'sd1 <<< (w - 1)) + rnd(0, 2);
              2: v = rnd(-100, 100);
              default: v = longint'(int'(rnd32())) % (64'sd1 <<< (w - 1));
            endcase
          end
          // middle of the range
          1: v = longint'(int'(rnd32())) % (64'sd1 <<< (w - 3));
          // large magnitude of either sign, which every leak moves
          4:
          v = (chance(50) ? 64'sd1 : -64'sd1) *
              ((64'sd1 <<< (w - 1)) - 1 - longint'(rnd(0, 1 << (w - 3))));
          // next to the upper limit, or the lower one for the FFE
          2:
          v = (lanes[n].cls == FFE) ?
              -(64'sd1 <<< (w - 1)) + rnd(0, 3) : (64'sd1 <<< (w - 1)) - 1 - rnd(0, 3);
          default:
          v = (lanes[n].cls != FFE) ?
              -(64'sd1 <<< (w - 1)) + rnd(0, 3) : (64'sd1 <<< (w - 1)) - 1 - rnd(0, 3);
        endcase
        sim_mem[mem_index(lanes[n].cls, lanes[n].unit, tap)] = lms_coef_t'(v);
        ref_mem[mem_index(lanes[n].cls, lanes[n].unit, tap)] = lms_coef_t'(v);
      end
    end
  endfunction

  function automatic void compare_memories();
    int count;
    count = 0;
    // writes of the last clock edge
    while (pend_index.size() > 0) begin
      sim_mem[pend_index.pop_front()] = pend_value.pop_front();
    end
    for (int i = 0; i < MEM_SIZE; i++) begin
      if (sim_mem[i] !== ref_mem[i]) begin
        count++;
        if (count <= 3)
          fail($sformatf("stored coefficient %0d is %0d, model %0d", i, sim_mem[i], ref_mem[i]));
      end
    end
  endfunction

  // directed changes land after the rising edge, so they belong to the next cycle
  task automatic wait_cycles(int count);
    repeat (count) begin
      @(posedge i_clk);
      #1;
    end
  endtask

  task automatic do_reset(int how);
    init_how   = how;
    // one reset in four ends with a flush of one clock, which the slow
    // cadences often leave without an enabled cycle
    flush_left = chance(25) ? 1 : rnd(1, 20);
    reset_left = rnd(1, 4);
    while (reset_left > 0 || flush_left > 0) wait_cycles(1);
    wait_cycles(1);
  endtask
  // constant error and regressor for the directed scenarios
  function automatic void hold_data(int e, int x_low, int x_high);
    random_data = 1'b0;
    for (int p = 0; p < 4; p++) begin
      for (int par = 0; par < 2; par++) begin
        res_err[p][par] = errq_t'(e);
        canc_err[p][par] = errq_t'(e);
        tent_err[p][par] = errq_t'(e);
        shadow_err[p][par] = errq_t'(e);
        canc_valid[p][par] = 1'b1;
        tent_valid[p][par] = 1'b1;
        ffe_regr[p][par] = regq_t'((p < 2) ? x_low : x_high);
        dfe_regr[p][par] = (((p < 2) ? x_low : x_high) < 0) ? -4'sd1 : 4'sd1;
      end
      for (int b = 0; b < 64; b++) hist_regr[p][b] = regq_t'((p < 2) ? x_low : x_high);
      for (int b = 0; b < REGR_OUTPUTS; b++) chain_regr[p][b] = regq_t'((p < 2) ? x_low : x_high);
      reset_ffe(p);
    end
    origin_neg = 1'b0;
  endfunction

  function automatic void quiet_control(train_state_e st);
    state = st;
    freeze = 1'b0;
    slave_loop = 1'b0;
    clip = '0;
    p_state = 0;
    p_freeze = 0;
    p_clip = 0;
    p_cfg = 0;
    quiet_windows();
  endfunction

  function automatic void set_steps(int mu, int leak);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      step_cfg[c].mu_train = 5'(mu);
      step_cfg[c].mu_track = 5'(mu);
      step_cfg[c].leak = 5'(leak);
    end
  endfunction

  // enabled cycles until the current access completes
  task automatic drain_access();
    rf_enable = 1'b0;
    while (rf_state != RF_IDLE) wait_cycles(1);
    wait_cycles(2);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic scenario_soak();
    random_data = 1'b1;
    p_win = 30;
    p_win_force = 1;
    p_valid = 85;
    p_state = 3;
    p_freeze = 1;
    p_clip = 2;
    p_cfg = 2;
    acc_mode = 0;
    rf_enable = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = random_cfg();
    for (int part = 0; part < 4; part++) begin
      wait_cycles(SOAK_CYCLES / 4);
      drain_access();
      do_reset(0);
      rf_enable = 1'b1;
    end
    drain_access();
    compare_memories();
  endtask

  // every tap once per frame while every class adapts
  task automatic scenario_visits();
    int frames;
    int start;
    int count_bad;
    frames = 40;
    quiet_control(ST_EQUALIZER);
    random_data = 1'b1;
    p_valid = 100;
    set_steps(20, 0);
    wait_cycles(24);
    // the back-filter needs two frames of valid errors after the soak
    start = en_count;
    while (en_count - start < 4 * 8) wait_cycles(1);
    foreach (visits[i]) visits[i] = 0;
    start = en_count;
    while (en_count - start < 8 * frames) wait_cycles(1);
    count_bad = 0;
    foreach (visits[i]) begin
      if (visits[i] != frames) begin
        count_bad++;
        if (count_bad <= 3)
          fail($sformatf("tap %0d written %0d times in %0d frames", i, visits[i], frames));
      end
    end
    $display("env%0d visits: %0d taps, %0d frames, %0d taps off count", ENV_ID, MEM_SIZE, frames,
             count_bad);
    compare_memories();
  endtask

  // both limits of every stored width, with the sticky events
  task automatic scenario_saturation();
    for (int dir = 0; dir < 2; dir++) begin
      quiet_control(ST_EQUALIZER);
      set_steps(0, 0);
      hold_data(dir == 0 ? 127 : -127, 7, 7);
      do_reset(2 + dir);
      wait_cycles(8 * 8 * (EN_MODE == 0 ? 1 : 4));
      compare_memories();
    end
    // the most negative error with the most negative code
    quiet_control(ST_DATA);
    set_steps(0, 0);
    hold_data(-128, -7, -7);
    wait_cycles(8 * 8 * (EN_MODE == 0 ? 1 : 4));
    compare_memories();
  endtask

  // A constant update of 1/16 LSB must drift by 1/16 LSB per update on average,
  // where truncation would give 0 (or -1 for -1/16). Each rounded increment is
  // floor plus a Bernoulli draw of mean f, so over N updates the mean stays
  // within DITHER_SIGMAS standard deviations sqrt(f (1 - f) / N) of f, and a
  // correlation coefficient of N dither pairs within DITHER_SIGMAS / sqrt(N)
  // of zero. The bounds hold for independent draws, which the fields of one
  // LFSR state only approximate.
  localparam real DITHER_SIGMAS = 5.0;
  localparam int  DITHER_FRAMES = 400;

  function automatic void check_correlation(string name, int sign, pair_stats_t stats);
    real rho;
    real bound;
    rho   = correlation(stats);
    bound = DITHER_SIGMAS / $sqrt(stats.count);
    $display("env%0d dither %s, error sign %0d: %0.0f pairs, correlation %0.4f, bound %0.4f",
             ENV_ID, name, sign, stats.count, rho, bound);
    if (stats.count < 1000.0) fail($sformatf("too few dither pairs for the %s correlation", name));
    else if (rho > bound || rho < -bound)
      fail($sformatf("dither %s correlation %0.4f beyond %0.4f", name, rho, bound));
  endfunction

  task automatic scenario_dither();
    for (int sign = 1; sign >= -1; sign -= 2) begin
      quiet_control(ST_EQUALIZER);
      set_steps(4, 0);
      hold_data(sign, 1, 1);
      do_reset(1);
      foreach (drift_sum[c]) begin
        drift_sum[c] = 0;
        exact_sum[c] = 0;
        update_count[c] = 0;
        frac_var_sum[c] = 0.0;
      end
      foreach (last_dither[i]) last_dither[i] = -1;
      clear_pair(tap_stats);
      clear_pair(field_stats);
      dither_stats_on = 1'b1;
      wait_cycles(8 * DITHER_FRAMES * (EN_MODE == 0 ? 1 : EN_MODE == 2 ? 4 : 2));
      dither_stats_on = 1'b0;
      compare_memories();
      for (int c = 0; c <= WIN; c++) begin
        real drift;
        real exact;
        real bound;
        drift = real'(drift_sum[c]);
        exact = real'(exact_sum[c]) / 256.0;
        bound = DITHER_SIGMAS * $sqrt(frac_var_sum[c]);
        $display(
            "env%0d dither class %0d, error sign %0d: %0d updates, mean %0.5f, exact %0.5f, bound %0.5f, %0.2f sigma",
            ENV_ID, c, sign, update_count[c], drift / real'(update_count[c]),
            exact / real'(update_count[c]), bound / real'(update_count[c]),
            (drift - exact) / $sqrt(frac_var_sum[c]));
        if (update_count[c] < 1000) fail("too few updates in the dither scenario");
        else if (drift - exact > bound || exact - drift > bound)
          fail($sformatf("dither mean of class %0d off by %0.2f sigma", c,
                         (drift - exact) / $sqrt(frac_var_sum[c])));
      end
      check_correlation("successive updates of one tap", sign, tap_stats);
      check_correlation("neighbouring fields in one cycle", sign, field_stats);
    end
  endtask

  // Each leak subtracts C 2^-12 rounded to a whole LSB by the dither, an error
  // of mean below 2^-9 LSB and standard deviation below 1/2 LSB. Spreading a
  // leak over the 2^n visits it stands for moves the expected sum by less than
  // 2^-4 LSB, because C moves by at most 129 LSB per leak. Over K = N 2^-n
  // leaks a tap's decay therefore lies within K/8 + 5 sqrt(K)/2 LSB of the sum
  // of C 2^-max(L,12) over its N visits.
  localparam int LEAK_CASES = 7;
  localparam int LEAK_FIELD_LIST[LEAK_CASES] = '{0, 5, 12, 13, 16, 20, 31};
  localparam int LEAK_FRAME_LIST[LEAK_CASES] = '{32, 64, 128, 128, 256, 256, 32};

  task automatic scenario_leak();
    for (int i = 0; i < LEAK_CASES; i++) begin
      int     start;
      int     leaks;
      int     short_taps;
      int     bad_count;
      int     bad_mean;
      real    worst;
      real    decay_sum;
      real    expect_sum;
      longint visit_sum;
      bit     mean_check;
      leak_field  = LEAK_FIELD_LIST[i];
      leak_frames = LEAK_FRAME_LIST[i];
      leak_period = 1 << ((leak_field > 12) ? leak_field - 12 : 0);
      mean_check  = leak_field != 0 && leak_frames % leak_period == 0;
      leaks       = (leak_field == 0) ? 0 : (leak_frames + leak_period - 1) / leak_period;

      quiet_control(ST_EQUALIZER);
      set_steps(rnd(0, 12), leak_field);
      hold_data(0, 7, -7);
      foreach (leak_visits[index]) begin
        leak_visits[index] = 0;
        leak_moves[index]  = 0;
        leak_due[index]    = 0;
        leak_expect[index] = 0.0;
      end
      leak_hidden   = 0;
      leak_stats_on = 1'b1;
      do_reset(4);
      start = en_count;
      while (en_count - start < 8 * (leak_frames + 4)) wait_cycles(1);
      leak_stats_on = 1'b0;
      compare_memories();

      short_taps = 0;
      bad_count  = 0;
      bad_mean   = 0;
      worst      = 0.0;
      decay_sum  = 0.0;
      expect_sum = 0.0;
      visit_sum  = 0;
      foreach (leak_visits[index]) begin
        if (leak_visits[index] != leak_frames) begin
          short_taps++;
          continue;
        end
        if (leak_moves[index] != leak_due[index]) bad_count++;
        if (mean_check) begin
          real decay;
          real bound;
          real k;
          k     = real'(leak_frames / leak_period);
          decay = real'(leak_first[index] - leak_last[index]);
          bound = k / 8.0 + 2.5 * $sqrt(k);
          if (decay - leak_expect[index] > bound || leak_expect[index] - decay > bound) begin
            bad_mean++;
            if (bad_mean <= 3)
              fail($sformatf(
                   "LEAK %0d index %0d: decay %0.2f LSB over %0d visits, expected %0.2f, bound %0.2f",
                   leak_field,
                   index,
                   decay,
                   leak_frames,
                   leak_expect[index],
                   bound
                   ));
          end
          if ((decay - leak_expect[index]) / bound > worst)
            worst = (decay - leak_expect[index]) / bound;
          if ((leak_expect[index] - decay) / bound > worst)
            worst = (leak_expect[index] - decay) / bound;
          decay_sum += decay / real'(leak_first[index]);
          expect_sum += leak_expect[index] / real'(leak_first[index]);
          visit_sum += leak_frames;
        end
      end
      if (short_taps > 0)
        fail($sformatf(
             "LEAK %0d: %0d taps short of %0d visits", leak_field, short_taps, leak_frames));
      if (bad_count > 0)
        fail($sformatf("LEAK %0d: %0d taps off their due leaks", leak_field, bad_count));
      if (leak_hidden > 0)
        fail($sformatf("LEAK %0d: %0d visits too small to show a leak", leak_field, leak_hidden));
      if (mean_check) begin
        $display(
            "env%0d leak L=%0d: %0d taps, %0d visits and %0d leaks each, mean decay %0.3e C per visit, expected %0.3e, worst %0.2f of bound, %0d off",
            ENV_ID, leak_field, MEM_SIZE - short_taps, leak_frames, leaks,
            decay_sum / real'(visit_sum), expect_sum / real'(visit_sum), worst, bad_mean);
      end else begin
        $display("env%0d leak L=%0d: %0d taps, %0d visits and %0d leaks each, %0d taps off",
                 ENV_ID, leak_field, MEM_SIZE - short_taps, leak_frames, leaks, bad_count);
      end
    end
  endtask

  // extreme writes, invalid addresses and read-back under freeze
  task automatic scenario_access();
    quiet_control(ST_DATA);
    random_data = 1'b1;
    p_valid = 90;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = random_cfg();
    rf_enable = 1'b1;
    acc_mode  = 2;
    wait_cycles(400);
    drain_access();
    acc_mode  = 1;
    rf_enable = 1'b1;
    wait_cycles(600);
    drain_access();
    // freeze: a write reads back saturated
    freeze = 1'b1;
    for (int i = 0; i < 40; i++) begin
      longint sat_value;
      int     w;
      acc_mode  = 1;
      rf_enable = 1'b1;
      while (rf_state == RF_IDLE) wait_cycles(1);
      rf_enable = 1'b0;
      while (rf_state != RF_IDLE) wait_cycles(1);
      if (!rf_valid) continue;
      w = lanes[rf_lane].width;
      sat_value = clamp_width(last_wdata, w);
      acc_mode = 0;
      readback_req = 1'b1;
      while (readback_req || rf_state != RF_IDLE) wait_cycles(1);
      if (longint'(acc_rdata) != sat_value) begin
        fail($sformatf(
             "read back %0d after writing %0d, expected %0d", acc_rdata, last_wdata, sat_value));
      end
    end
    freeze   = 1'b0;
    acc_mode = 0;
    drain_access();
  endtask

  // per-pair MSE around the gate level while the state moves through 3 and 4
  task automatic scenario_gate();
    random_data = 1'b1;
    p_valid = 85;
    p_state = 3;
    p_freeze = 1;
    p_clip = 2;
    p_cfg = 2;
    p_win = 30;
    p_win_force = 1;
    gate_mse = 20'(rnd32());
    p_gate = 20;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = random_cfg();
    wait_cycles(SOAK_CYCLES / 4);
    p_gate = 0;
    mse = '0;
    gate_mse = '1;
    gate_shift = '0;
    drain_access();
  endtask

  // window lanes under live control: lags in every rotation, role swaps,
  // settle flags, copy and clear bursts, stray forced writes, class-4 accesses
  task automatic scenario_window();
    random_data = 1'b1;
    p_valid = 85;
    p_state = 2;
    p_freeze = 1;
    p_clip = 1;
    p_cfg = 2;
    p_win = 80;
    p_win_force = 2;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = random_cfg();
    acc_mode  = 3;
    rf_enable = 1'b1;
    wait_cycles(SOAK_CYCLES / 2);
    drain_access();
    do_reset(0);
    rf_enable = 1'b1;
    wait_cycles(SOAK_CYCLES / 2);
    drain_access();
    acc_mode = 0;
    quiet_windows();
    compare_memories();
  endtask

  // ===========================================================================
  // Model arithmetic against hand-worked updates
  // ===========================================================================
  function automatic void check_model_value(string name, longint got, longint expected);
    if (got != expected) fail($sformatf("model %s: %0d, expected %0d", name, got, expected));
  endfunction

  function automatic void check_model();
    bit     sat;
    longint raw;
    // e_m = -592, t = -2960, k = 1000, 16 d + 8 = 3608: -352 >>> 12 = -1
    check_model_value("update with leak", lms_update(1000, -37, 5, 8, 1, 225, 1, 20, sat, raw),
                      999);
    check_model_value("raw of the update", raw, -247);
    // the FFE sign: 2960 - 1000 + 3608 = 5568
    check_model_value("update of the FFE", lms_update(1000, -37, 5, 8, 1, 225, -1, 20, sat, raw),
                      1001);
    // step shift past 12: e_m = floor(-9.25) = -10, t = -50
    check_model_value("shift 14, d 0", lms_update(300, -37, 5, 14, 0, 0, 1, 20, sat, raw), 299);
    check_model_value("shift 14, d 255", lms_update(300, -37, 5, 14, 0, 255, 1, 20, sat, raw), 300);
    // a negative tap leaks up: 5000 + 8 and 5000 + 4088
    check_model_value("leak of -5000, d 0", lms_update(-5000, 0, 3, 4, 1, 0, 1, 17, sat, raw),
                      -4999);
    check_model_value("leak of -5000, d 255", lms_update(-5000, 0, 3, 4, 1, 255, 1, 17, sat, raw),
                      -4998);
    // 524000 + 889 clamps at the 20-bit limit
    check_model_value("saturation", lms_update(524000, 127, 7, 0, 0, 0, 1, 20, sat, raw), 524287);
    check_model_value("saturation flag", longint'(sat), 1);
    // leak flags: L below 13 every frame, L = 13 every second, L = 16 every 16th
    check_model_value("LEAK 0", longint'(leak_flag(0, 0)), 0);
    check_model_value("LEAK 5 cycle 1234", longint'(leak_flag(1234, 5)), 1);
    check_model_value("LEAK 12 cycle 15", longint'(leak_flag(15, 12)), 1);
    check_model_value("LEAK 13 cycle 8", longint'(leak_flag(8, 13)), 0);
    check_model_value("LEAK 13 cycle 23", longint'(leak_flag(23, 13)), 1);
    check_model_value("LEAK 16 cycle 120", longint'(leak_flag(120, 16)), 0);
    check_model_value("LEAK 16 cycle 135", longint'(leak_flag(135, 16)), 1);
    check_model_value("LEAK 31 cycle 7", longint'(leak_flag(7, 31)), 1);
    check_model_value("LEAK 31 cycle 8", longint'(leak_flag(8, 31)), 0);
  endfunction

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'($urandom()) << 20) ^ longint'(ENV_ID + 1);
    if (VECTOR_FILE != "" && VECTOR_CYCLES > 0) vector_fd = $fopen(VECTOR_FILE, "w");
    build_lanes();
    cycle = 0;
    errors = 0;
    check_model();
    en_count = 0;
    done_cycle = -10;
    sat_expect = '0;
    sticky_dut = '0;
    sticky_ref = '0;
    sat_cover = '0;
    round_sum = 0;
    round_count = 0;
    scenario = 0;
    part_sum = '{default: 0};
    part_count = '{default: 0};
    dither_stats_on = 1'b0;
    leak_stats_on = 1'b0;
    reset_left = 0;
    flush_left = 0;
    init_how = 0;
    readback_req = 1'b0;
    acc_mode = 0;
    last_wdata = 0;
    rf_valid = 1'b0;
    rf_served = 1'b0;
    rf_rise = 0;
    rdata_check = 1'b0;
    rdata_expect = 0;
    done_error = 1'b0;
    rf_state = RF_IDLE;
    rf_gap = 0;
    rf_enable = 1'b0;
    rf_lane = 0;
    rf_tap = 0;
    acc_count = 0;
    acc_errors_seen = 0;
    acc_reads_seen = 0;
    acc_writes_seen = 0;
    acc_replaced = 0;
    acc_clamped = 0;
    ffe_held = 0;
    acc_req = 1'b0;
    acc_addr = '0;
    acc_we = 1'b0;
    acc_wdata = '0;
    rst_n = 1'b0;
    run = 1'b0;
    en = 1'b0;
    phi = '0;
    lms_cycle = 0;
    state = ST_SILENT;
    freeze = 1'b0;
    slave_loop = 1'b0;
    clip = '0;
    random_data = 1'b1;
    p_valid = 85;
    p_state = 3;
    p_freeze = 1;
    p_clip = 2;
    p_cfg = 2;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = random_cfg();
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        win_lag[p][w] = 192 + 24 * w;
        win_upd[p][w] = 1'b1;
      end
      win_shadow[p] = WIN_ENGINES - 1;
      burst_left[p] = 0;
      burst_dst[p]  = 0;
      burst_src[p]  = -1;
      rot_next[p]   = p;
    end
    p_win = 30;
    p_win_force = 1;
    rot_cover = '0;
    win_updates = '{0, 0};
    win_forced = 0;
    win_force_clamped = 0;
    win_acc_over_force = 0;
    win_read_in_force = 0;
    win_acc_writes = 0;
    win_acc_reads = 0;
    win_acc_invalid = 0;
    win_err_checks = 0;
    foreach (win_tap_d1[n]) begin
      win_tap_d1[n] = -1;
      win_tap_d2[n] = -1;
    end
    check_rotation();
    foreach (stage1[n]) begin
      stage1[n] = '{default: 0};
      stage2[n] = '{default: 0};
    end
    for (int i = 0; i < MEM_SIZE; i++) begin
      sim_mem[i] = '0;
      ref_mem[i] = '0;
      visits[i]  = 0;
    end
    bf_count = 0;
    bf_g = '{default: 0};
    bf_h = '{default: 0};
    bf_v = '{default: 0};
    bf_b = '{default: 0};
    bf_neg = '{default: 0};
    bf_coef_reg = '{default: 0};
    bf_checks = 0;
    bf_valid_seen = 0;
    bf_unsat_seen = 0;
    origin_neg = 1'b0;
    mse = '0;
    gate_mse = '1;
    gate_shift = '0;
    p_gate = 0;
    gate_updates = 0;
    for (int p = 0; p < 4; p++) reset_ffe(p);
    randomize_inputs();

    do_reset(0);
    scenario = 0;
    scenario_soak();
    scenario = 1;
    scenario_visits();
    scenario = 2;
    scenario_saturation();
    scenario = 3;
    scenario_dither();
    scenario = 4;
    scenario_leak();
    scenario = 5;
    scenario_access();
    scenario = 6;
    scenario_window();
    scenario = 7;
    scenario_gate();
    compare_memories();
    $display("env%0d gate: %0d updates at a gated step", ENV_ID, gate_updates);
    if (gate_updates < 1000) fail($sformatf("%0d updates at a gated step", gate_updates));

    // coverage of the saturation limits of every stored width
    for (int n = 0; n < NUM_LANES; n++) begin
      for (int high = 0; high < 2; high++) begin
        if (!sat_cover[lanes[n].cls][lanes[n].width][high]) begin
          fail($sformatf(
               "class %0d width %0d never saturated at the %s limit",
               lanes[n].cls,
               lanes[n].width,
               high ? "upper" : "lower"
               ));
        end
      end
    end
    if (sticky_dut !== sticky_ref || sticky_dut[4:0] !== 5'h1F || sticky_dut[5] !== 1'b0) begin
      fail($sformatf("sticky saturation %b, model %b", sticky_dut, sticky_ref));
    end
    if (round_count < 10000) fail("too few updates for the rounding statistics");
    else begin
      real mean;
      mean = real'(round_sum) / real'(round_count) / 256.0;
      $display("env%0d rounding: %0d updates, mean error %0.5f LSB", ENV_ID, round_count, mean);
      for (int part = 0; part < SCENARIOS; part++) begin
        if (part_count[part] > 0)
          $display("env%0d rounding in scenario %0d: %0d updates, mean error %0.5f LSB", ENV_ID,
                   part, part_count[part], real'(part_sum[part]) / real'(part_count[part]) / 256.0);
      end
      // each error lies in (-1, 1) LSB, so its spread is below 0.5 LSB
      if (mean > 2.5 / $sqrt(real'(round_count)) || mean < -2.5 / $sqrt(real'(round_count))) begin
        fail("mean rounding error is not close to zero");
      end
    end
    if (acc_errors_seen < 20 || acc_writes_seen < 20 || acc_reads_seen < 20) begin
      fail($sformatf(
           "too few accesses: %0d invalid, %0d writes, %0d reads",
           acc_errors_seen,
           acc_writes_seen,
           acc_reads_seen
           ));
    end
    if (ffe_held < 100) fail($sformatf("%0d FFE precursor updates held", ffe_held));
    if (acc_replaced < 5 || acc_clamped < 5) begin
      fail($sformatf(
           "access writes: %0d replaced an update, %0d were clamped", acc_replaced, acc_clamped));
    end
    // the back-filter must have shaped valid errors inside the code range
    $display("env%0d back-filter: %0d valid filtered errors, %0d unsaturated and unlike the port",
             ENV_ID, bf_valid_seen, bf_unsat_seen);
    if (bf_valid_seen < 1000 || bf_unsat_seen < 200) fail("too few back-filtered errors");
    // window coverage
    if (rot_cover !== '1) fail($sformatf("window rotations updated: %b", rot_cover));
    if (win_updates[0] < 1000 || win_updates[1] < 1000 || win_forced < 1000 ||
        win_force_clamped < 20) begin
      fail($sformatf(
           "window updates %0d active, %0d shadow, %0d forced, %0d forced clamped",
           win_updates[0],
           win_updates[1],
           win_forced,
           win_force_clamped
           ));
    end
    if (win_acc_writes < 20 || win_acc_reads < 20 || win_acc_invalid < 10 ||
        win_acc_over_force < 2 || win_read_in_force < 2) begin
      fail($sformatf(
           "class-4 accesses: %0d writes, %0d reads, %0d invalid, %0d writes and %0d reads in a forced slot",
           win_acc_writes,
           win_acc_reads,
           win_acc_invalid,
           win_acc_over_force,
           win_read_in_force
           ));
    end
    $display(
        "env%0d windows: %0d active and %0d shadow updates, %0d forced (%0d clamped), class-4 %0d writes, %0d reads, %0d invalid, %0d writes and %0d reads in a forced slot",
        ENV_ID, win_updates[0], win_updates[1], win_forced, win_force_clamped, win_acc_writes,
        win_acc_reads, win_acc_invalid, win_acc_over_force, win_read_in_force);
    $display(
        "env%0d (echo %0d, next %0d, enable mode %0d): %0d cycles, %0d accesses (%0d invalid, %0d writes, %0d reads, %0d writes over an update, %0d clamped), %0d errors",
        ENV_ID, ECHO_TAPS, NEXT_TAPS, EN_MODE, cycle, acc_count, acc_errors_seen, acc_writes_seen,
        acc_reads_seen, acc_replaced, acc_clamped, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
