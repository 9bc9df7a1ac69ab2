// =============================================================================
// placer_model_pkg.sv : reference model of the window placer
// =============================================================================

package placer_model_pkg;

  import apd_pkg::*;

  localparam int ENGINES = 5;
  localparam int KEPT = 4;
  localparam int BINS = 64;
  localparam int PAIRS = 32;

  // inputs of one clock cycle
  typedef struct {
    bit     en;
    bit     run;
    int     state;
    int     phase;
    bit     enable;
    int     dwell;
    int     sweep_dwell;
    longint thresh;
    longint keep;
    int     shift;
    int     hold;
    bit     lock[ENGINES];
    int     err[2];
    bit     err_ok[2];
    int     regr[BINS];
    longint coef[ENGINES][2][2];
    bit     slot[ENGINES][2][2];
    int     lag[ENGINES];
    int     shadow;
    bit     move_busy;
    bit     move_done;
    bit     place_taken;
    bit     move_taken;
  } placer_in_t;

  class placer_model;
    int          echo_taps;

    // outputs after the clock edge
    bit          place_req        [ENGINES];
    int          place_lag        [ENGINES];
    bit          move_req;
    int          move_lag;
    int          move_victim;
    bit          move_cancel;
    int          last_bin         [   KEPT];
    longint      last_energy      [   KEPT];

    // pass
    int          prev_state;
    bit          running;
    int          pair;
    int          number;
    bit          last;
    int          last_shift;
    longint      acc              [      2] [16];
    int          kept_bin         [   KEPT];
    longint      kept_energy      [   KEPT];
    bit          tail;
    int          tail_pair;
    longint      tail_energy      [      2];

    // magnitudes
    longint      mag_sum          [ENGINES];
    longint      mag_frame        [ENGINES];
    longint      mag_pass         [ENGINES];

    // end of pass
    int          hold_count       [ENGINES];
    bit          sampled;
    bit          s_cand           [ENGINES];
    bit          s_above          [   KEPT];
    bit          s_pending;
    bit          s_busy;
    bit          s_direct;
    bit          cancel_want_prev;

    // event counts
    int unsigned n_pass;
    int unsigned n_abandon;
    int unsigned n_place;
    int unsigned n_place_multi;
    int unsigned n_move;
    int unsigned n_pending;
    int unsigned n_busy;
    int unsigned n_hold_out;
    int unsigned n_lock_out;
    int unsigned n_tie;
    int unsigned n_covered;
    int unsigned n_energy_tie;
    int unsigned n_level_sat;
    int unsigned n_cancel;
    int unsigned n_no_cand;
    int unsigned n_thresh_equal;
    int unsigned n_keep_equal;
    longint      max_acc;

    function new(int taps);
      echo_taps = taps;
      reset();
    endfunction

    function void reset();
      foreach (place_req[w]) begin
        place_req[w]  = 0;
        place_lag[w]  = 0;
        hold_count[w] = 0;
        mag_sum[w]    = 0;
        mag_frame[w]  = 0;
        mag_pass[w]   = 0;
      end
      move_req    = 0;
      move_lag    = 0;
      move_victim = 0;
      move_cancel = 0;
      foreach (last_bin[k]) begin
        last_bin[k]    = 0;
        last_energy[k] = 0;
      end
      prev_state       = 0;
      running          = 0;
      pair             = 0;
      number           = 0;
      last             = 0;
      last_shift       = 0;
      tail             = 0;
      sampled          = 0;
      cancel_want_prev = 0;
      clear_kept();
    endfunction

    function void clear_kept();
      foreach (kept_bin[k]) begin
        kept_bin[k]    = 0;
        kept_energy[k] = 0;
      end
    endfunction

    static function bit placer_state(int state);
      return state >= 1 && state <= 5;
    endfunction

    static function bit direct_state(int state);
      return state == 1 || state == 2;
    endfunction

    function int position(int bin);
      int l;
      l = 16 * bin - 4;
      if (l < echo_taps) l = echo_taps;
      if (l > 1000) l = 1000;
      return l;
    endfunction

    static function longint sat8(longint v);
      if (v > 127) return 127;
      if (v < -128) return -128;
      return v;
    endfunction

    // one clock cycle; the outputs afterwards are those after the edge
    function void step(const ref placer_in_t x);
      bit want;
      bit abandon;

      // cancel of a move in flight
      want             = !x.enable && x.move_busy;
      move_cancel      = want && !cancel_want_prev;
      cancel_want_prev = want;
      if (move_cancel) n_cancel++;

      // taken requests and swaps
      if (x.place_taken) begin
        foreach (place_req[w]) begin
          if (place_req[w]) hold_count[w] = x.hold;
          place_req[w] = 0;
        end
      end
      if (x.move_done) begin
        hold_count[move_victim] = x.hold;
        hold_count[x.shadow]    = x.hold;
      end
      if (x.move_taken) move_req = 0;

      if (!x.en) return;

      magnitudes(x);

      abandon    = !x.run || !x.enable || !placer_state(x.state) || x.state != prev_state;
      prev_state = x.state;
      if (abandon) begin
        if (running || tail) n_abandon++;
        running = 0;
        tail    = 0;
        sampled = 0;
        clear_kept();
        foreach (place_req[w]) place_req[w] = 0;
        move_req = 0;
        return;
      end

      if (running) accumulate(x);

      if (tail) begin
        case (x.phase)
          4: enter(2 * tail_pair, tail_energy[0], x);
          5: enter(2 * tail_pair + 1, tail_energy[1], x);
          6: if (tail_pair == PAIRS - 1) sample (x);
          7: if (tail_pair == PAIRS - 1) end_pass();
          default: ;
        endcase
        if (x.phase == 7) tail = 0;
      end

      if (x.phase == 7) boundary(x);
    endfunction

    function void magnitudes(const ref placer_in_t x);
      for (int w = 0; w < ENGINES; w++) begin
        if (x.phase == 0) mag_sum[w] = 0;
        for (int b = 0; b < 2; b++) begin
          for (int t = 0; t < 2; t++) begin
            longint c;
            if (x.slot[w][b][t]) begin
              c = x.coef[w][b][t] >>> 4;
              mag_sum[w] += (c < 0) ? -c : c;
            end
          end
        end
        if (x.phase == 7) mag_frame[w] = (mag_sum[w] > 65535) ? 65535 : mag_sum[w];
      end
    endfunction

    function void accumulate(const ref placer_in_t x);
      for (int par = 0; par < 2; par++) begin
        if (x.err_ok[par]) begin
          for (int b = 0; b < 2; b++) begin
            acc[b][2*x.phase+par] += longint'(x.err[par]) * longint'(x.regr[2*pair+b]);
            if (acc[b][2*x.phase+par] > max_acc) max_acc = acc[b][2*x.phase+par];
            if (-acc[b][2*x.phase+par] > max_acc) max_acc = -acc[b][2*x.phase+par];
          end
        end
      end
    endfunction

    function void boundary(const ref placer_in_t x);
      int dwell;
      dwell = direct_state(x.state) ? x.sweep_dwell : x.dwell;
      if (dwell == 0) dwell = 1;
      if (running && last) begin
        for (int b = 0; b < 2; b++) begin
          tail_energy[b] = 0;
          for (int m = 0; m < 16; m++) begin
            longint level;
            level = acc[b][m] >>> last_shift;
            if (level > 127 || level < -128) n_level_sat++;
            level = sat8(level);
            tail_energy[b] += level * level;
          end
        end
        tail      = 1;
        tail_pair = pair;
        if (pair == PAIRS - 1) mag_pass = mag_frame;
        pair   = (pair + 1) % PAIRS;
        number = 1;
      end else if (running) begin
        number++;
      end else begin
        running = 1;
        pair    = 0;
        number  = 1;
      end
      if (number == 1) begin
        foreach (acc[b, m]) acc[b][m] = 0;
      end
      last = number >= dwell;
      if (last) last_shift = x.shift;
    endfunction

    function void enter(int bin, longint energy, const ref placer_in_t x);
      bit covered;
      covered = 16 * bin < echo_taps;
      for (int w = 0; w < ENGINES; w++) begin
        if ((w != x.shadow || x.move_busy) && x.lag[w] <= 16 * bin + 15 &&
            16 * bin <= x.lag[w] + 23) begin
          covered = 1;
        end
      end
      if (covered) begin
        if (16 * bin >= echo_taps) n_covered++;
        return;
      end
      for (int k = 0; k < KEPT; k++) begin
        if (energy == kept_energy[k] && energy != 0) n_energy_tie++;
        if (energy > kept_energy[k]) begin
          for (int j = KEPT - 1; j > k; j--) begin
            kept_bin[j]    = kept_bin[j-1];
            kept_energy[j] = kept_energy[j-1];
          end
          kept_bin[k]    = bin;
          kept_energy[k] = energy;
          return;
        end
      end
    endfunction

    function void sample (const ref placer_in_t x);
      sampled = 1;
      for (int w = 0; w < ENGINES; w++) begin
        s_cand[w] = w != x.shadow && !x.lock[w] && mag_pass[w] < x.keep && hold_count[w] == 0;
        if (w != x.shadow && !x.lock[w] && mag_pass[w] < x.keep && hold_count[w] != 0) n_hold_out++;
        if (w != x.shadow && x.lock[w] && mag_pass[w] < x.keep && hold_count[w] == 0) n_lock_out++;
      end
      for (int k = 0; k < KEPT; k++) begin
        s_above[k] = kept_energy[k] > x.thresh;
        if (kept_energy[k] == x.thresh && kept_energy[k] != 0) n_thresh_equal++;
      end
      for (int w = 0; w < ENGINES; w++) begin
        if (w != x.shadow && mag_pass[w] == x.keep) n_keep_equal++;
      end
      s_pending = move_req;
      foreach (place_req[w]) s_pending |= place_req[w];
      s_busy   = x.move_busy;
      s_direct = direct_state(x.state);
    endfunction

    function void end_pass();
      int order  [$];
      int chosen;
      if (!sampled) return;
      sampled = 0;
      n_pass++;
      for (int k = 0; k < KEPT; k++) begin
        last_bin[k]    = kept_bin[k];
        last_energy[k] = kept_energy[k];
      end

      // candidates, least M_w first, lower engine on a tie
      for (int w = 0; w < ENGINES; w++) begin
        int at;
        if (!s_cand[w]) continue;
        at = order.size();
        for (int i = 0; i < order.size(); i++) begin
          if (mag_pass[w] == mag_pass[order[i]]) n_tie++;
          if (mag_pass[w] < mag_pass[order[i]]) begin
            at = i;
            break;
          end
        end
        order.insert(at, w);
      end

      if (s_pending) begin
        n_pending++;
      end else if (s_direct) begin
        chosen = 0;
        for (int k = 0; k < KEPT && k < order.size(); k++) begin
          if (s_above[k]) begin
            place_req[order[k]] = 1;
            place_lag[order[k]] = position(kept_bin[k]);
            chosen++;
          end
        end
        if (chosen > 0) n_place++;
        if (chosen > 1) n_place_multi++;
        if (s_above[0] && order.size() == 0) n_no_cand++;
      end else begin
        if (s_busy && s_above[0] && order.size() > 0) n_busy++;
        if (!s_busy && s_above[0] && order.size() > 0) begin
          move_req    = 1;
          move_lag    = position(kept_bin[0]);
          move_victim = order[0];
          n_move++;
        end
      end

      for (int w = 0; w < ENGINES; w++) begin
        if (hold_count[w] > 0) hold_count[w]--;
      end
      clear_kept();
    endfunction

  endclass

endpackage
