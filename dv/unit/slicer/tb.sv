// =============================================================================
// tb.sv : unit testbench of the four-pair slicer
// =============================================================================

// The reference works in int and compares ports after sign or zero extension.
/* verilator lint_off WIDTHEXPAND */
module tb;

  import apd_pkg::*;
  import slicer_model_pkg::*;

  // ===========================================================================
  // Test length
  // ===========================================================================
  localparam int NP = NUM_PAIRS;
  localparam int FLUSH = FLUSH_CYCLES;
  localparam int SWEEP_CYCLES = 65536 / (NP * LANES);
  localparam int RANDOM_CYCLES = 16000;
  localparam int MAX_CYCLES = FLUSH + RANDOM_CYCLES + 64;
  localparam int MAX_SYMBOLS = LANES * MAX_CYCLES;
  localparam int DESKEW_LIMIT = 16;
  localparam int STEADY_CYCLES = 12;
  localparam int FEXT_OUT_W = FEXT_COEF_W + FEXT_DEC_W + 2;

  // reference index of ADC symbol 0; the symbols decided in the flush come first
  localparam int SYMBOL_BASE = LANES * (FLUSH + 7);

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     en;
  logic         [PHASE_W-1:0]                               phi;
  logic                                                     run;
  train_state_e                                             state;
  eq_t          [        3:0][         1:0]                 y;
  logic         [        3:0][DESKEW_W-1:0]                 deskew;
  logic         [        3:0][         1:0]                 lane_map;
  logic         [        7:0]                               soft_scale;
  soft_t        [        3:0][         1:0]                 soft_sym;
  hard_t        [        3:0][         1:0]                 hard;
  logic                                                     soft_valid;
  errq_t        [        3:0][         1:0]                 tent_err;
  logic         [        3:0][         1:0]                 tent_err_valid;
  errq_t        [        3:0][         1:0]                 canc_err;
  logic         [        3:0][         1:0]                 canc_err_valid;
  regq_t        [        3:0][         1:0]                 dfe_regr;
  logic         [PHASE_W-1:0]                               lms_rd_phase;
  logic         [PHASE_W-1:0]                               lms_wr_phase;
  lms_coef_t    [        3:0][         1:0]                 lms_rd_coef;
  logic         [        3:0][         1:0]                 lms_wr_en;
  lms_coef_t    [        3:0][         1:0]                 lms_wr_coef;
  logic         [        3:0][        15:0][DFE_COEF_W-1:0] dfe_taps;
  logic         [        3:0][         1:0][FEXT_DEC_W-1:0] fext_dec;
  logic         [        3:0]                               fext_pam16;
  logic         [        3:0][DESKEW_W-1:0]                 dsk_held;
  logic         [        3:0][         1:0][FEXT_OUT_W-1:0] fext;
  errq_t        [        3:0][         1:0]                 fext_err;
  logic         [        3:0][         1:0]                 fext_err_valid;
  logic                                                     retrain;
  logic                                                     ref_enable;
  logic                                                     master;
  logic         [        3:0]                               ref_window;
  logic         [        7:0]                               lock_level;
  logic         [        7:0]                               loss_level;
  logic         [        3:0]                               clip;
  logic         [        3:0][         1:0]                 train_dec;
  logic         [        3:0]                               ref_lock;
  logic         [        3:0]                               ref_loss;

  apd_slicer u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state),
      .i_y             (y),
      .i_deskew        (deskew),
      .i_lane_map      (lane_map),
      .i_soft_scale    (soft_scale),
      .i_retrain       (retrain),
      .i_ref_enable    (ref_enable),
      .i_master        (master),
      .i_ref_window    (ref_window),
      .i_lock_level    (lock_level),
      .i_loss_level    (loss_level),
      .i_clip          (clip),
      .o_train_dec     (train_dec),
      .o_ref_lock      (ref_lock),
      .o_ref_loss      (ref_loss),
      .o_soft          (soft_sym),
      .o_hard          (hard),
      .o_soft_valid    (soft_valid),
      .o_tent_err      (tent_err),
      .o_tent_err_valid(tent_err_valid),
      .o_canc_err      (canc_err),
      .o_canc_err_valid(canc_err_valid),
      .o_fext_dec      (fext_dec),
      .o_fext_pam16    (fext_pam16),
      .o_deskew        (dsk_held),
      .i_fext          (fext),
      .o_fext_err      (fext_err),
      .o_fext_err_valid(fext_err_valid),
      .o_dfe_regr      (dfe_regr),
      .i_lms_rd_phase  (lms_rd_phase),
      .i_lms_wr_phase  (lms_wr_phase),
      .o_lms_rd_coef   (lms_rd_coef),
      .i_lms_wr_en     (lms_wr_en),
      .i_lms_wr_coef   (lms_wr_coef),
      .o_dfe_taps      (dfe_taps)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Segment settings
  // ===========================================================================
  typedef enum int {
    SEG_RANDOM,
    SEG_SWEEP,
    SEG_DESKEW,
    SEG_LARGE_TAPS,
    SEG_REFERENCE
  } segment_e;

  typedef struct {
    segment_e kind;
    int       enable_mode;
    int       cycles;
    int       write_percent;
  } segment_t;

  localparam int NUM_SEGMENTS = 8;
  localparam int DESKEW_STEP_CYCLES = 3 * FRAME_CYCLES;
  localparam int DESKEW_PATTERN = 20;
  function automatic segment_t segment_plan(input int index);
    case (index)
      0: return '{SEG_RANDOM, 0, RANDOM_CYCLES, 30};
      1: return '{SEG_DESKEW, 3, 4 * DESKEW_PATTERN * DESKEW_STEP_CYCLES, 20};
      2: return '{SEG_LARGE_TAPS, 3, RANDOM_CYCLES / 2, 40};
      3: return '{SEG_SWEEP, 1, SWEEP_CYCLES + 32, 0};
      4: return '{SEG_RANDOM, 2, RANDOM_CYCLES / 2, 30};
      5: return '{SEG_DESKEW, 0, DESKEW_PATTERN * DESKEW_STEP_CYCLES, 10};
      6: return '{SEG_REFERENCE, 0, RANDOM_CYCLES, 10};
      default: return '{SEG_REFERENCE, 3, RANDOM_CYCLES, 10};
    endcase
  endfunction

  segment_e seg_kind;
  int       enable_mode;
  int       clock_count;
  int       write_percent;
  int       scale_step;

  function automatic bit enable_now();
    clock_count++;
    case (enable_mode)
      0: return 1'b1;
      1: return (clock_count % 2) == 0;
      2: return (clock_count % 4) == 0;
      default: return $urandom_range(0, 99) < 60;
    endcase
  endfunction

  function automatic int y_word();
    int pick;
    int extreme;
    pick = $urandom_range(0, 7);
    extreme = $urandom_range(0, 5);
    case (pick)
      0, 1, 2: return ($urandom_range(0, 1) != 0 ? 2048 : -2048) + $urandom_range(0, 2048) - 1024;
      3: return $signed(16'($urandom()));
      4: return $urandom_range(0, 128) - 64;
      5: return ($urandom_range(0, 1) != 0 ? 1 : -1) * $urandom_range(3000, 5000);
      6: begin
        case (extreme)
          0: return -32768;
          1: return 32767;
          2: return 0;
          3: return -1;
          4: return 4095;
          default: return -4096;
        endcase
      end
      default: return $urandom_range(0, 8191) - 4096;
    endcase
  endfunction

  function automatic int coef_word();
    int pick;
    if (seg_kind == SEG_REFERENCE) return $urandom_range(0, 4095) - 2048;
    pick = $urandom_range(0, 3);
    if (seg_kind == SEG_LARGE_TAPS || $urandom_range(0, 3) == 0) begin
      case (pick)
        0: return 131071;
        1: return -131072;
        2: return $signed(20'($urandom()));
        default: return $signed(18'($urandom()));
      endcase
    end
    return $urandom_range(0, 16383) - 8192;
  endfunction

  function automatic logic [7:0] permutation();
    int order[NP];
    logic [7:0] map;
    for (int i = 0; i < NP; i++) order[i] = i;
    for (int i = NP - 1; i > 0; i--) begin
      int j;
      int t;
      j = $urandom_range(0, i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < NP; i++) map[2*i+:2] = 2'(order[i]);
    return map;
  endfunction

  function automatic train_state_e state_word();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0: return ST_SILENT;
      1: return ST_ECHO;
      2: return ST_XTALK;
      3, 4, 5: return ST_EQUALIZER;
      6, 7: return ST_DFE_EXPORT;
      8: return ST_DATA;
      default: return ST_RETRAIN;
    endcase
  endfunction

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // q counts enabled cycles from the first one of the flush, so the enabled
  // cycle number of the specification is E = q - FLUSH. Symbol arrays are
  // indexed by n + SYMBOL_BASE for ADC symbol n.
  int m_u                 [         NP] [   MAX_SYMBOLS];
  bit m_on                [MAX_SYMBOLS];
  bit m_pam16             [MAX_SYMBOLS];
  int m_deskew            [         NP] [    MAX_CYCLES];
  int m_fext              [         NP] [         LANES] [MAX_CYCLES];
  int deskew_now          [         NP];
  int tap_now             [         NP] [      DFE_TAPS];
  int tap_prev            [         NP] [      DFE_TAPS];
  int q;
  bit in_reset;
  bit seen_reset;
  int exp_soft            [         NP] [         LANES];
  int exp_hard            [         NP] [         LANES];
  bit exp_valid;
  bit exp_defined;

  // training reference: decisions as bits (1 for +1), the symbol's settings and
  // the lock state of each pair after the last enabled cycle
  bit m_train_dec         [         NP] [   MAX_SYMBOLS];
  bit m_train             [MAX_SYMBOLS];
  int m_state             [MAX_SYMBOLS];
  bit m_master            [MAX_SYMBOLS];
  int unsigned ref_gen    [         NP];
  bit ref_lock_now        [         NP];
  int ref_count           [         NP];
  int ref_wpos            [         NP];
  int ref_run             [         NP];
  // run as it would stand if a clip window held it instead of clearing it
  int ref_run_across_clip [         NP];
  bit got_loss            [         NP];
  bit [1:0] got_train_dec [         NP];

  // reference stimulus: partner bit history, error rate and clip bursts
  int unsigned prbs_hist  [         NP];
  int err_permille;
  int clip_left           [         NP];

  // Loop bounds held in a variable keep Verilator from unrolling the per-pair
  // checks, which would multiply the compile time.
  int pair_count;

  // coverage
  int errors;
  int checks;
  int cov_deskew          [         NP] [DESKEW_LIMIT+1];
  int cov_over_limit;
  int cov_sat_hi;
  int cov_sat_lo;
  int cov_round_tie;
  bit cov_scale           [        256];
  int cov_u_sat;
  int cov_u_zero;
  int cov_fold_lossless;
  bit cov_fold_value      [       8192];
  int cov_fold_wrapped;
  int cov_state_change;
  int cov_tap_writes;
  int cov_canc_steady;
  int cov_canc_moved;
  int cov_canc_dropped;
  int cov_regr            [          2] [             2];
  int cov_valid_pulses;
  int cov_fext_sat;
  int cov_fext_nonzero;
  int cov_fext_err_checks;
  int cov_ref_lock;
  int cov_ref_run_held;
  int cov_ref_clip_refused;
  int cov_ref_loss;
  int cov_ref_forced;
  int cov_ref_hold;
  int cov_ref_state_clear;

  function automatic int sym(input int n);
    return n + SYMBOL_BASE;
  endfunction

  function automatic int get_u(input int p, input int s);
    if (s < 0) return 0;
    return m_u[p][s];
  endfunction

  function automatic bit get_on(input int s);
    if (s < 0) return 1'b0;
    return m_on[s];
  endfunction

  function automatic bit get_pam16(input int s);
    if (s < 0) return 1'b0;
    return m_pam16[s];
  endfunction

  function automatic int decision(input int p, input int s);
    return get_u(p, s) >= 0 ? 1 : -1;
  endfunction

  // training decision, +1 or -1; before the first symbol it is the decision of u = 0
  function automatic int training_decision(input int p, input int s);
    if (s < 0) return 1;
    return m_train_dec[p][s] ? 1 : -1;
  endfunction

  function automatic bit get_train(input int s);
    if (s < 0) return 1'b0;
    return m_train[s];
  endfunction

  function automatic int get_state(input int s);
    if (s < 0) return int'(ST_SILENT);
    return m_state[s];
  endfunction

  function automatic bit get_master(input int s);
    if (s < 0) return 1'b0;
    return m_master[s];
  endfunction

  // F presented in enabled cycle q, subtracted from the symbol in the product register
  function automatic int fext_at(input int p, input int lane, input int cycle);
    if (cycle < 0) return 0;
    return m_fext[p][lane][cycle];
  endfunction

  function automatic int fext_word();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0, 1: return 0;
      2: return $urandom_range(0, 1) != 0 ? (1 << 21) - 1 : -(1 << 21);
      3: return $urandom_range(0, 131071) - 65536;
      4: return $signed(22'($urandom()));
      default: return $urandom_range(0, 4095) - 2048;
    endcase
  endfunction

  function automatic int deskew_at(input int p, input int cycle);
    if (cycle < 0) return 0;
    return m_deskew[p][cycle];
  endfunction

  function automatic void show_mismatch(input string what, input int index_a, input int index_b,
                                        input longint got, input longint want, input int cycle);
    /*verilator no_inline_task*/
    $display("FAIL %s [%0d][%0d]: got %0d, expected %0d (q %0d, time %0t)", what, index_a, index_b,
             got, want, cycle, $time);
  endfunction

  task automatic expect_eq(input string what, input int index_a, input int index_b,
                           input longint got, input longint want);
    checks++;
    if (got != want) begin
      errors++;
      show_mismatch(what, index_a, index_b, got, want, q);
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  endtask

  // ===========================================================================
  // Reference update at a clock edge
  // ===========================================================================
  task automatic model_edge();
    if (!rst_n) begin
      for (int p = 0; p < pair_count; p++) begin
        deskew_now[p] = 0;
        for (int r = 0; r < DFE_TAPS; r++) begin
          tap_now[p][r]  = 0;
          tap_prev[p][r] = 0;
        end
      end
      for (int p = 0; p < pair_count; p++) begin
        ref_gen[p]      = 0;
        ref_lock_now[p] = 1'b0;
        ref_count[p]    = 0;
        ref_wpos[p]     = 0;
        ref_run[p]      = 0;
        ref_run_across_clip[p] = 0;
      end
      q           = 0;
      exp_valid   = 1'b0;
      exp_defined = 1'b0;
      seen_reset  = 1'b1;
      return;
    end

    if (!en) begin
      exp_valid = 1'b0;
      return;
    end

    reference_step();

    // Tentative decisions, direct form with the taps of the previous cycle and
    // the training decisions of the earlier symbols. The training decision of
    // a new symbol follows from the lock after this cycle.
    for (int p = 0; p < pair_count; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int s;
        int acc;
        int unsigned history;
        bit predicted;
        bit dec_bit;
        s = sym(LANES * (q - FLUSH - 7) + lane);
        m_train[s]  = ref_enable && run && (state inside {ST_EQUALIZER, ST_DFE_EXPORT});
        m_state[s]  = retrain ? int'(ST_RETRAIN) : int'(state);
        m_master[s] = master;
        if (state == ST_DATA && run) begin
          m_u[p][s] = y[p][lane];
        end else begin
          acc = y[p][lane];
          for (int k = 1; k <= DFE_TAPS; k++) begin
            acc -= training_decision(p, s - k) * filter_tap(tap_prev[p][k%DFE_TAPS]);
          end
          if (acc != sat16(acc)) cov_u_sat++;
          if (acc == 0 && acc != y[p][lane]) cov_u_zero++;
          m_u[p][s] = sat16(acc);
        end
        m_on[s]    = run && (state inside {ST_EQUALIZER, ST_DFE_EXPORT, ST_DATA});
        m_pam16[s] = run && state == ST_DATA;
        history = (lane == 0) ? ref_gen[p] :
            (((ref_gen[p] << 1) | 32'(m_train_dec[p][s-1])) & 32'h7FFF);
        predicted = prbs_next(history, m_master[s]);
        dec_bit = m_u[p][s] >= 0;
        m_train_dec[p][s] = (ref_lock_now[p] && m_train[s]) ? predicted : dec_bit;
        if (ref_lock_now[p] && m_train[s] && predicted != dec_bit) cov_ref_forced++;
      end
    end

    // Output register, loaded through the crossbar. In cycle E = q + 1 - FLUSH
    // it holds ADC symbol n = 2(E - 12) + lane - d, where d is the deskew of
    // the deskew stage four cycles earlier.
    exp_valid = 1'b0;
    for (int slot = 0; slot < pair_count; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int     p;
        int     d;
        int     s;
        final_t fin;
        p = lane_map[slot];
        d = deskew_at(p, q - 3);
        s = sym(LANES * (q + 1 - FLUSH - 12) + lane - d);
        fin = final_slice(get_u(p, s), fext_at(p, lane, q - 1), get_pam16(s), soft_scale,
                          training_decision(p, s));
        exp_soft[slot][lane] = fin.soft_value;
        exp_hard[slot][lane] = fin.hard;
        exp_valid |= get_on(s);
        if (q >= FLUSH) begin
          if (fin.soft_value == 127 && get_on(s)) cov_sat_hi++;
          if (fin.soft_value == -128 && get_on(s)) cov_sat_lo++;
          if (get_on(s)) cov_scale[soft_scale] = 1'b1;
          if (get_on(s) && fext_at(p, lane, q - 1) != 0) begin
            cov_fext_nonzero++;
            if (sat16_long(
                    longint'(get_u(p, s)) - fext_at(p, lane, q - 1)
                ) != longint'(get_u(
                    p, s
                )) - fext_at(
                    p, lane, q - 1
                )) begin
              cov_fext_sat++;
            end
          end
          if (get_pam16(s) && fext_at(p, lane, q - 1) == 0) begin
            int v;
            v = fold(get_u(p, s));
            if (((v * soft_scale) % 4096 + 4096) % 4096 == 2048) cov_round_tie++;
            if (get_u(p, s) >= -4096 && get_u(p, s) < 4096) begin
              cov_fold_lossless++;
              cov_fold_value[get_u(p, s)+4096] = 1'b1;
            end else cov_fold_wrapped++;
          end
        end
      end
    end
    exp_defined = (q >= FLUSH);

    for (int p = 0; p < pair_count; p++) begin
      for (int lane = 0; lane < LANES; lane++) m_fext[p][lane][q] = $signed(fext[p][lane]);
    end

    // deskew register
    for (int p = 0; p < pair_count; p++) begin
      m_deskew[p][q] = deskew_now[p];
      if (phi == PHASE_W'(FRAME_CYCLES - 1)) begin
        if (deskew[p] > DESKEW_LIMIT) cov_over_limit++;
        deskew_now[p] = (deskew[p] > DESKEW_LIMIT) ? DESKEW_LIMIT : int'(deskew[p]);
      end
    end

    // coefficients: the taps held in this cycle, then this cycle's writes
    for (int p = 0; p < pair_count; p++) begin
      for (int r = 0; r < DFE_TAPS; r++) tap_prev[p][r] = tap_now[p][r];
      for (int par = 0; par < LANES; par++) begin
        if (lms_wr_en[p][par]) begin
          tap_now[p][2*lms_wr_phase+par] = $signed(lms_wr_coef[p][par][17:0]);
          cov_tap_writes++;
        end
      end
    end

    q++;
  endtask

  // ===========================================================================
  // Training reference at the end of enabled cycle q
  // ===========================================================================
  // The tentative register holds symbols 2(q - 1) and 2(q - 1) + 1.
  task automatic reference_step();
    int s0;
    int window_symbols;
    s0 = sym(LANES * (q - 1 - FLUSH - 7));
    window_symbols = 1 << ((ref_window < 4) ? 4 : int'(ref_window));
    for (int p = 0; p < pair_count; p++) begin
      bit [1:0] dec_bit;
      bit [1:0] predicted;
      bit [1:0] train;
      int mismatches;
      bit loss;
      for (int lane = 0; lane < LANES; lane++) dec_bit[lane] = get_u(p, s0 + lane) >= 0;
      predicted[0] = prbs_next(ref_gen[p], get_master(s0));
      predicted[1] = prbs_next((ref_gen[p] << 1) & 32'h7FFF, get_master(s0));
      for (int lane = 0; lane < LANES; lane++) begin
        train[lane] = (ref_lock_now[p] && get_train(s0)) ? predicted[lane] : dec_bit[lane];
        if (s0 + lane >= 0 && train[lane] != m_train_dec[p][s0+lane]) begin
          $fatal(1, "reference model: training decision of symbol %0d moved", s0 + lane);
        end
      end
      mismatches = int'(dec_bit[0] ^ predicted[0]) + int'(dec_bit[1] ^ predicted[1]);
      ref_gen[p] = ((ref_gen[p] << 2) | (32'(train[0]) << 1) | 32'(train[1])) & 32'h7FFF;

      loss = 1'b0;
      if (!get_train(s0) || get_state(s0) != get_state(s0 - LANES)) begin
        if (get_train(s0) || ref_lock_now[p]) cov_ref_state_clear++;
        ref_lock_now[p] = 1'b0;
        ref_count[p]    = 0;
        ref_wpos[p]     = 0;
        ref_run[p]      = 0;
        ref_run_across_clip[p] = 0;
      end else if (clip[p]) begin
        // the decisions of a clip window shift into G unchecked
        ref_run[p] = 0;
        cov_ref_hold++;
      end else begin
        ref_count[p] = (ref_count[p] + mismatches > 255) ? 255 : ref_count[p] + mismatches;
        ref_wpos[p] += LANES;
        // matched symbols in a row, in symbol order, across window ends
        for (int lane = 0; lane < LANES; lane++) begin
          ref_run[p] = (dec_bit[lane] != predicted[lane]) ? 0 : (ref_run[p] == 15 ? 15 : ref_run[p] + 1);
          ref_run_across_clip[p] = (dec_bit[lane] != predicted[lane]) ? 0 :
              (ref_run_across_clip[p] == 15 ? 15 : ref_run_across_clip[p] + 1);
        end
        if (ref_wpos[p] >= window_symbols) begin
          if (!ref_lock_now[p] && ref_count[p] < lock_level && ref_run[p] != 15) cov_ref_run_held++;
          // a lock refused only because a clip window cut the run
          if (!ref_lock_now[p] && ref_count[p] < lock_level && ref_run[p] != 15 &&
              ref_run_across_clip[p] == 15) begin
            cov_ref_clip_refused++;
          end
          if (!ref_lock_now[p] && ref_count[p] < lock_level && ref_run[p] == 15) begin
            ref_lock_now[p] = 1'b1;
            cov_ref_lock++;
          end else if (ref_lock_now[p] && ref_count[p] > loss_level) begin
            ref_lock_now[p] = 1'b0;
            loss = 1'b1;
            cov_ref_loss++;
          end
          ref_count[p] = 0;
          ref_wpos[p]  = 0;
        end
      end

      // outputs sampled in this cycle, before the edge
      expect_eq("ref_loss", p, 0, got_loss[p], loss);
      if (q >= FLUSH) begin
        for (int lane = 0; lane < LANES; lane++) begin
          expect_eq("train_dec", p, lane, got_train_dec[p][lane], train[lane]);
        end
      end
    end
  endtask

  // ===========================================================================
  // Output checks, after the inputs of the clock settle
  // ===========================================================================
  task automatic check_clock();
    if (!seen_reset) return;

    for (int p = 0; p < pair_count; p++) begin
      got_loss[p]      = ref_loss[p];
      got_train_dec[p] = train_dec[p];
      if (!in_reset) expect_eq("ref_lock", p, 0, ref_lock[p], ref_lock_now[p]);
    end

    // coefficient storage
    for (int p = 0; p < pair_count; p++) begin
      for (int k = 1; k <= DFE_TAPS; k++) begin
        int want;
        want = filter_tap(tap_now[p][k%DFE_TAPS]);
        expect_eq("dfe_taps", p, k - 1, $signed(dfe_taps[p][k-1]), want);
      end
      for (int par = 0; par < LANES; par++) begin
        expect_eq("lms_rd_coef", p, par, lms_rd_coef[p][par], tap_now[p][2*lms_rd_phase+par]);
      end
    end

    expect_eq("soft_valid", 0, 0, soft_valid, exp_valid);
    if (soft_valid) cov_valid_pulses++;

    if (exp_defined) begin
      for (int slot = 0; slot < pair_count; slot++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          expect_eq("soft", slot, lane, soft_sym[slot][lane], exp_soft[slot][lane]);
          expect_eq("hard", slot, lane, hard[slot][lane], exp_hard[slot][lane]);
        end
      end
    end

    if (in_reset) return;
    if (q < FLUSH) begin
      for (int p = 0; p < pair_count; p++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          expect_eq("tent_err_valid in flush", p, lane, tent_err_valid[p][lane], 0);
          expect_eq("canc_err_valid in flush", p, lane, canc_err_valid[p][lane], 0);
        end
      end
      return;
    end

    if (!en) return;
    check_enabled();
  endtask

  task automatic check_enabled();
    int cycle;
    int phase;
    cycle = q - FLUSH;
    phase = q % FRAME_CYCLES;
    for (int p = 0; p < pair_count; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int s;
        int want;
        int aligned;
        int frame_start;
        int back;
        bit found;
        int read_lane;
        bit steady;
        final_t fin;

        // tentative error of ADC symbol 2(E - 8) + lane
        s = sym(LANES * (cycle - 8) + lane);
        want = err_code(tent_error(get_u(p, s), get_pam16(s), training_decision(p, s)));
        expect_eq("tent_err", p, lane, tent_err[p][lane], want);
        expect_eq("tent_err_valid", p, lane, tent_err_valid[p][lane], get_on(s));

        // Canceller error of ADC symbol n = 2(E - 20) + lane. The reference
        // looks for the first aligned symbol a = n + d that the deskew stage
        // formed with deskew d. A symbol skipped by a decrease has none and
        // its error is not valid, read at the deskew of the frame boundary
        // before the canceller frame.
        steady = 1'b1;
        for (int c = q - 4 - STEADY_CYCLES; c <= q - 4; c++) begin
          if (deskew_at(p, c) != deskew_at(p, q - 4)) steady = 1'b0;
        end
        found = 1'b0;
        for (int d = 0; d <= DESKEW_LIMIT && !found; d++) begin
          aligned = LANES * (cycle - 20) + lane + d;
          back = cycle - 12 - (aligned >>> 1);
          if (deskew_at(p, q - 4 - back) == d) found = 1'b1;
        end
        if (!found) begin
          frame_start = q - ((cycle - 20) & (FRAME_CYCLES - 1));
          aligned = LANES * (cycle - 20) + lane + deskew_at(p, frame_start - 4);
          back = cycle - 12 - (aligned >>> 1);
          cov_canc_dropped++;
        end
        read_lane = aligned & 1;
        s = sym(aligned - deskew_at(p, q - 4 - back));
        if (found && s != sym(LANES * (cycle - 20) + lane)) begin
          $fatal(1, "reference canceller search found another symbol");
        end
        if (steady) cov_canc_steady++;
        else if (found) cov_canc_moved++;
        fin = final_slice(get_u(p, s), fext_at(p, read_lane, q - 2 - back), get_pam16(s), 0,
                          training_decision(p, s));
        expect_eq("canc_err", p, lane, canc_err[p][lane], err_code(fin.error));
        expect_eq("canc_err_valid", p, lane, canc_err_valid[p][lane], found && get_on(s));

        // FEXT exports: tentative level and mode, held deskew, final register error
        s = sym(LANES * (cycle - 8) + lane);
        expect_eq("fext_dec", p, lane, $signed(fext_dec[p][lane]), pam16_level(get_u(p, s)));
        if (lane == 1) expect_eq("fext_pam16", p, 0, fext_pam16[p], get_pam16(s));
        if (lane == 1) expect_eq("deskew held", p, 0, dsk_held[p], deskew_now[p]);
        s   = sym(LANES * (cycle - 12) + lane - deskew_at(p, q - 4));
        fin = final_slice(get_u(p, s), fext_at(p, lane, q - 2), get_pam16(s), 0, training_decision(p, s));
        expect_eq("fext_err", p, lane, fext_err[p][lane], err_code(fin.error));
        expect_eq("fext_err_valid", p, lane, fext_err_valid[p][lane], get_on(s));
        cov_fext_err_checks++;
      end

      // regressors: d[16F] of tentative LMS frame F, and d[16F - 16] for tap 16
      begin
        int base_s;
        int want;
        base_s = sym(LANES * (cycle - phase - 8));
        want   = training_decision(p, phase == 0 ? base_s - 16 : base_s);
        expect_eq("dfe_regr lane 0 (pair, phase)", p, phase, dfe_regr[p][0], want);
        want = training_decision(p, base_s);
        expect_eq("dfe_regr lane 1 (pair, phase)", p, phase, dfe_regr[p][1], want);
        cov_regr[phase==0][want>0]++;
      end
    end

    // deskew coverage of the soft output register with a settled deskew
    for (int p = 0; p < pair_count; p++) begin
      bit settled;
      settled = 1'b1;
      for (int c = q - 4 - STEADY_CYCLES; c <= q - 4; c++) begin
        if (deskew_at(p, c) != deskew_at(p, q - 4)) settled = 1'b0;
      end
      if (settled && soft_valid) cov_deskew[p][deskew_at(p, q-4)]++;
    end
  endtask

  // ===========================================================================
  // Reference stimulus
  // ===========================================================================
  // A partner PAM2 symbol of the pair's sequence at +-8 units with noise, and
  // with its sign flipped at the current error rate.
  function automatic int training_word(input int p);
    bit b;
    int value;
    b = prbs_next(prbs_hist[p], master);
    prbs_hist[p] = ((prbs_hist[p] << 1) | 32'(b)) & 32'h7FFF;
    value = b ? 2048 : -2048;
    if ($urandom_range(0, 999) < err_permille) value = -value;
    return value + $urandom_range(0, 1200) - 600;
  endfunction

  // Frame-boundary changes of the reference segment: state, retrain flag,
  // ENABLE, MASTER and the error rate.
  task automatic reference_settings();
    int pick;
    if ($urandom_range(0, 15) == 0) begin
      pick = $urandom_range(0, 7);
      retrain = 1'b0;
      case (pick)
        0, 1, 2: state = ST_EQUALIZER;
        3: state = ST_DFE_EXPORT;
        4: begin
          state   = ST_DFE_EXPORT;
          retrain = 1'b1;
        end
        5: state = ST_DATA;
        6: state = ST_SILENT;
        default: state = ST_ECHO;
      endcase
      cov_state_change++;
    end
    if ($urandom_range(0, 63) == 0) ref_enable = !ref_enable;
    if ($urandom_range(0, 127) == 0) master = !master;
    if ($urandom_range(0, 7) == 0) begin
      pick = $urandom_range(0, 6);
      case (pick)
        0, 1, 2: err_permille = 0;
        3: err_permille = 5;
        4: err_permille = 20;
        5: err_permille = 100;
        default: err_permille = 500;
      endcase
    end
  endtask

  // ===========================================================================
  // Clock loop
  // ===========================================================================
  train_state_e run_state;

  task automatic drive_clock(input bit reset_now, input bit flush_now);
    bit enabled;
    int scale_pick;
    enabled  = enable_now();
    in_reset = reset_now;
    rst_n    = !reset_now;
    en       = enabled;
    run      = !reset_now && !flush_now;

    if (enabled && !reset_now) phi = PHASE_W'(q % FRAME_CYCLES);
    else phi = PHASE_W'($urandom());

    // state moves only at frame boundaries
    if (reset_now || flush_now) begin
      state = reset_now ? state_word() : ST_SILENT;
    end else if (enabled && phi == '0 && seg_kind == SEG_REFERENCE) begin
      reference_settings();
    end else if (enabled && phi == '0) begin
      if (seg_kind == SEG_SWEEP) state = ST_DATA;
      else if ($urandom_range(0, 3) == 0) begin
        run_state = state_word();
        if (run_state != state) cov_state_change++;
        state = run_state;
      end
    end

    for (int p = 0; p < pair_count; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (reset_now || !enabled) y[p][lane] = eq_t'($urandom());
        else if (flush_now || q < FLUSH + 7) y[p][lane] = '0;
        else if (seg_kind == SEG_SWEEP) begin
          y[p][lane] = eq_t'((q - FLUSH - 7) * NP * LANES + p * LANES + lane);
        end else if (seg_kind == SEG_REFERENCE) y[p][lane] = eq_t'(training_word(p));
        else y[p][lane] = eq_t'(y_word());
      end
    end

    // deskew input, sampled by the design at frame boundaries only
    if (seg_kind == SEG_DESKEW) begin
      for (int p = 0; p < pair_count; p++) begin
        deskew[p] = DESKEW_W'(((q / DESKEW_STEP_CYCLES) + 5 * p) % DESKEW_PATTERN);
      end
    end else if (seg_kind != SEG_SWEEP && $urandom_range(0, 59) == 0) begin
      deskew[$urandom_range(0, NP-1)] = ($urandom_range(0, 4) == 0) ? DESKEW_W'($urandom()) :
          DESKEW_W'($urandom_range(0, DESKEW_LIMIT));
    end

    if ($urandom_range(0, 199) == 0) begin
      if (seg_kind == SEG_SWEEP) lane_map = permutation();
      else lane_map = 8'($urandom());
    end
    scale_pick = $urandom_range(0, 59);
    if (scale_pick < 6) begin
      case (scale_pick)
        0: soft_scale = 8'd255;
        1: soft_scale = 8'd0;
        2: soft_scale = 8'd64;
        3, 4: begin
          soft_scale = 8'(scale_step);
          scale_step++;
        end
        default: soft_scale = 8'($urandom());
      endcase
    end

    for (int p = 0; p < pair_count; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fext[p][lane] = (seg_kind == SEG_SWEEP) ? '0 : FEXT_OUT_W'(fext_word());
      end
    end

    if (seg_kind == SEG_REFERENCE) begin
      for (int p = 0; p < pair_count; p++) begin
        if (clip_left[p] > 0) begin
          clip[p] = 1'b1;
          if (enabled) clip_left[p]--;
        end else begin
          clip[p] = 1'b0;
          if (enabled && $urandom_range(0, 299) == 0) clip_left[p] = $urandom_range(1, 12);
        end
      end
    end

    lms_rd_phase = PHASE_W'($urandom());
    lms_wr_phase = PHASE_W'($urandom());
    for (int p = 0; p < pair_count; p++) begin
      for (int par = 0; par < LANES; par++) begin
        lms_wr_en[p][par] = enabled && !reset_now && !flush_now &&
            $urandom_range(0, 99) < write_percent;
        lms_wr_coef[p][par] = lms_coef_t'(coef_word());
      end
    end

    #2;
    check_clock();
    @(posedge clk);
    model_edge();
    #1;
  endtask

  // one call site per task keeps the compiled model small
  task automatic run_segment(input segment_e kind, input int mode, input int cycles,
                             input int writes);
    int reset_clocks;
    seg_kind      = kind;
    enable_mode   = mode;
    write_percent = writes;
    reset_clocks  = 6 + $urandom_range(0, 10);
    if (kind == SEG_SWEEP) lane_map = permutation();
    if (kind == SEG_REFERENCE) begin
      ref_enable   = 1'b1;
      master       = 1'($urandom_range(0, 1));
      ref_window   = 4'($urandom_range(0, 6));
      lock_level   = 8'($urandom_range(1, 4));
      loss_level   = 8'($urandom_range(3, 10));
      err_permille = 0;
      for (int p = 0; p < NP; p++) begin
        prbs_hist[p] = $urandom_range(1, 32767);
        clip_left[p] = 0;
      end
    end
    while (reset_clocks > 0 || q < FLUSH + cycles) begin
      if (reset_clocks == 0 && q == FLUSH) state = ST_SILENT;
      drive_clock(reset_clocks > 0, reset_clocks == 0 && q < FLUSH);
      if (reset_clocks > 0) reset_clocks--;
    end
    retrain    = 1'b0;
    ref_enable = 1'b0;
    clip       = '0;
    $display("segment %s done: enable mode %0d, %0d enabled cycles", kind.name(), mode, cycles);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));

    pair_count = NP;
    errors     = 0;
    checks     = 0;
    seen_reset = 1'b0;
    q          = 0;
    deskew     = '0;
    lane_map   = 8'hE4;
    soft_scale = 8'd64;
    state      = ST_SILENT;
    fext       = '0;
    retrain    = 1'b0;
    ref_enable = 1'b0;
    master     = 1'b0;
    ref_window = 4'd8;
    lock_level = 8'd8;
    loss_level = 8'd64;
    clip       = '0;
    #1;

    // reference self-check: the fold keeps every in-range value and the
    // decision levels are symmetric about zero
    for (int v = -20000; v < 20000; v++) begin
      if (v >= -4096 && v < 4096 && fold(v) != v) $fatal(1, "reference fold alters %0d", v);
      if ((fold(v) - v) % 8192 != 0 || fold(v) < -4096 || fold(v) >= 4096) begin
        $fatal(1, "reference fold of %0d out of range", v);
      end
      if (pam16_level(fold(v)) != -pam16_level(fold(-1 - v))) begin
        $fatal(1, "reference levels not symmetric at %0d", v);
      end
    end

    for (int seg = 0; seg < NUM_SEGMENTS; seg++) begin
      segment_t plan;
      plan = segment_plan(seg);
      run_segment(plan.kind, plan.enable_mode, plan.cycles, plan.write_percent);
    end

    // coverage
    for (int p = 0; p < NP; p++) begin
      for (int d = 0; d <= DESKEW_LIMIT; d++) begin
        if (cov_deskew[p][d] == 0) begin
          errors++;
          $display("FAIL coverage: pair %0d never ran settled at deskew %0d", p, d);
        end
      end
    end
    for (int v = 0; v < 8192; v++) begin
      if (!cov_fold_value[v]) begin
        errors++;
        $display("FAIL coverage: in-range value %0d never folded", v - 4096);
        break;
      end
    end
    for (int v = 0; v < 256; v++) begin
      if (!cov_scale[v]) begin
        errors++;
        $display("FAIL coverage: soft scale %0d never loaded", v);
      end
    end
    if (cov_sat_hi == 0 || cov_sat_lo == 0 || cov_round_tie == 0 || cov_u_sat == 0 ||
        cov_fold_lossless < 8192 || cov_u_zero == 0 || cov_fold_wrapped == 0 || cov_over_limit == 0 ||
        cov_state_change == 0 || cov_canc_steady == 0 || cov_canc_moved == 0 ||
        cov_canc_dropped == 0 || cov_regr[1][0] == 0 ||
        cov_regr[1][1] == 0 || cov_regr[0][0] == 0 || cov_regr[0][1] == 0 ||
        cov_fext_sat == 0 || cov_fext_nonzero == 0 || cov_fext_err_checks == 0 ||
        cov_ref_lock == 0 || cov_ref_loss == 0 || cov_ref_forced == 0 || cov_ref_hold == 0 ||
        cov_ref_state_clear == 0 || cov_ref_run_held == 0 || cov_ref_clip_refused == 0) begin
      errors++;
      $display("FAIL coverage: sat %0d/%0d tie %0d u_sat %0d fold %0d/%0d over %0d", cov_sat_hi,
               cov_sat_lo, cov_round_tie, cov_u_sat, cov_fold_lossless, cov_fold_wrapped,
               cov_over_limit);
      $display("FAIL coverage: states %0d canc %0d/%0d/%0d regr %0d %0d %0d %0d", cov_state_change,
               cov_canc_steady, cov_canc_moved, cov_canc_dropped, cov_regr[0][0], cov_regr[0][1],
               cov_regr[1][0], cov_regr[1][1]);
      $display("FAIL coverage: FEXT nonzero %0d saturated %0d error checks %0d", cov_fext_nonzero,
               cov_fext_sat, cov_fext_err_checks);
      $display("FAIL coverage: reference locks %0d losses %0d forced %0d holds %0d clears %0d runs short %0d",
               cov_ref_lock, cov_ref_loss, cov_ref_forced, cov_ref_hold, cov_ref_state_clear,
               cov_ref_run_held);
      $display("FAIL coverage: reference locks refused after a clip window %0d", cov_ref_clip_refused);
    end

    $display("coverage: soft sat +%0d -%0d, ties %0d, u saturated %0d, fold in/out %0d/%0d",
             cov_sat_hi, cov_sat_lo, cov_round_tie, cov_u_sat, cov_fold_lossless, cov_fold_wrapped);
    $display("coverage: deskew over 16 taken %0d, state changes %0d, tap writes %0d",
             cov_over_limit, cov_state_change, cov_tap_writes);
    $display("coverage: settled canceller errors %0d, valid pulses %0d, DFE ties %0d",
             cov_canc_steady, cov_valid_pulses, cov_u_zero);
    $display("coverage: canceller errors across a deskew change %0d, dropped %0d",
             cov_canc_moved, cov_canc_dropped);
    $display("coverage: FEXT subtractions %0d, of which saturated %0d", cov_fext_nonzero,
             cov_fext_sat);
    $display("coverage: reference locks %0d, losses %0d, forced decisions %0d, clip holds %0d",
             cov_ref_lock, cov_ref_loss, cov_ref_forced, cov_ref_hold);
    $display("coverage: window ends below LOCK_LEVEL without a full run %0d", cov_ref_run_held);
    $display("coverage: of which after a clip window cut the run %0d", cov_ref_clip_refused);

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches in %0d checks", errors, checks);
    $display("PASS slicer: %0d checks, seed %0d", checks, seed);
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
