// =============================================================================
// mon_model_pkg.sv : link monitor reference model from the datasheet
// =============================================================================

package mon_model_pkg;

  // ===========================================================================
  // Constants of the Link Monitor section
  // ===========================================================================
  localparam int NP = 4;
  localparam int PRBS_ORDER = 15;
  localparam int PRBS_PERIOD = 32767;
`ifdef MON_LANE_STEP
  localparam int LANE_STEP = `MON_LANE_STEP;
`else
  localparam int LANE_STEP = 4096;
`endif
  localparam int OFFSETS = 33;
  localparam int HIST = 64;
  localparam int ST_EQUALIZER = 3;

  // clock cycles from the enabled cycle of the last symbol of a block to the
  // MSEp load, from MSEp to MARGINp, and from the last dwell cycle to DONE
  localparam int MSE_LAT = 2;
  localparam int MARGIN_LAT = 3;
  localparam int DONE_LAT = 6;

  typedef struct {
    bit               rst_n;
    bit               en;
    int               phi;
    int               state;
    bit [NP-1:0][1:0] dec;
    int               err[NP][2];
    bit [NP-1:0][1:0] err_valid;
    int               mse_w;
    bit               auto_apply;
    bit               detect;
    bit               restart;
    int               det_w;
    int               det_start;
    int               ref_mse;
    bit               master;
  } mon_in_t;

  // ===========================================================================
  // Base-2 logarithm in 1/64 steps
  // ===========================================================================
  localparam int SPEC_TABLE[16] = '{3, 8, 13, 18, 23, 27, 31, 35, 39, 43, 47, 50, 53, 56, 60, 63};

  function automatic int frac_log(int f);
    real x;
    x = 1.0 + (2.0 * f + 1.0) / 32.0;
    return int'($floor(64.0 * $ln(x) / $ln(2.0) + 0.5));
  endfunction

  function automatic int lg(longint x);
    int     k;
    longint scaled;
    if (x == 0) return 0;
    k = 0;
    while ((64'sd1 <<< (k + 1)) <= x) k++;
    // the four bits below the leading one, zeros below bit 0
    scaled = (x * 16) >> k;
    return 64 * k + frac_log(int'(scaled % 16));
  endfunction

  // ===========================================================================
  // Reference masks by stepping the recurrence of each role's polynomial
  // ===========================================================================
  // PRBS_M: b[n + 15] = b[n] ^ b[n + 1]
  // PRBS_S: b[n + 15] = b[n] ^ b[n + 1] ^ b[n + 5] ^ b[n + 10]
  // v[t] is the set of b[m - 14 .. m] (bit a for b[m - a]) that sums to b[m - 14 + t]
  function automatic bit [PRBS_ORDER-1:0] mask_of(int r, bit slave_poly);
    bit [PRBS_ORDER-1:0] v[$];
    int shift;
    shift = (LANE_STEP * r) % PRBS_PERIOD;
    if (shift < 0) shift += PRBS_PERIOD;
    for (int t = 0; t < PRBS_ORDER; t++) v.push_back(PRBS_ORDER'(1) << (PRBS_ORDER - 1 - t));
    for (int t = PRBS_ORDER; t <= PRBS_ORDER - 1 + shift; t++) begin
      if (slave_poly) v.push_back(v[0] ^ v[1] ^ v[5] ^ v[10]);
      else v.push_back(v[0] ^ v[1]);
      void'(v.pop_front());
    end
    return v[PRBS_ORDER-1];
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================
  class mon_model;
    // pending MSE and margin loads
    typedef struct {
      longint due;
      int     pair;
      int     mse;
    } mse_event_t;

    typedef struct {
      longint due;
      longint ref_clock;
      int     pair;
      int     mse;
      int     ref_log;
    } margin_event_t;

    longint                         clock;
    bit            [PRBS_ORDER-1:0] masks           [ 2] [ 7];

    // MSE
    longint                         sum             [NP];
    int                             count           [NP];
    int                             block_w         [NP];
    int                             mse             [NP];
    int                             margin          [NP];
    mse_event_t                     mse_events      [ $];
    margin_event_t                  margin_events   [ $];
    int                             blocks_done;

    // decisions, newest at position head
    bit                             hist            [NP] [   HIST];
    int                             head;

    // detection control
    int                             state_prev;
    int                             frames;
    bit                             armed;
    bit                             running;
    int                             dwell;
    int                             cycle_in;
    int                             det_w;
    int                             counts          [NP] [OFFSETS];
    int                             times           [NP];
    int                             rel             [NP];
    int                             delta           [NP];
    longint                         done_due;
    bit                             res_skew_err;
    bit                             res_lane_err;
    int                             res_lanes       [NP];
    int                             res_skew        [NP];
    int                             res_map         [NP];

    // registers seen at the ports
    bit                             done;
    bit                             skew_err;
    bit                             lane_err;
    bit                             applied;
    bit                             busy;
    bit                             pending;
    int                             lanes           [NP];
    int                             skew            [NP];
    int                             lane_map        [NP];

    // statistics for the testbench
    int                             detections_done;
    int                             starts;
    int                             kills;
    int                             applies;

    function new();
      for (int k = 0; k < 7; k++) begin
        masks[0][k] = mask_of(k - 3, 1'b0);
        masks[1][k] = mask_of(k - 3, 1'b1);
      end
      clock = 0;
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < NP; p++) begin
        sum[p]      = 0;
        count[p]    = 0;
        block_w[p]  = 4;
        mse[p]      = 0;
        margin[p]   = 0;
        times[p]    = 0;
        rel[p]      = 0;
        delta[p]    = 0;
        lanes[p]    = 0;
        skew[p]     = 0;
        lane_map[p] = 0;
        for (int i = 0; i < HIST; i++) hist[p][i] = 0;
      end
      mse_events.delete();
      margin_events.delete();
      head       = 0;
      state_prev = 0;
      frames     = 0;
      armed      = 0;
      running    = 0;
      dwell      = 0;
      cycle_in   = 0;
      det_w      = 8;
      done_due   = -1;
      done       = 0;
      skew_err   = 0;
      lane_err   = 0;
      applied    = 0;
      busy       = 0;
      pending    = 0;
    endfunction

    // decision of pair p, age symbols before the newest
    function bit dec_at(int p, int age);
      return hist[p][(head-age+2*HIST)%HIST];
    endfunction

    function bit apply_now(input mon_in_t in);
      bit restart;
      restart = in.restart && in.state == ST_EQUALIZER;
      return in.rst_n && pending && in.en && in.phi == 7 && !restart;
    endfunction

    // =========================================================================
    // MSE blocks, lane 0 first
    // =========================================================================
    function void mse_cycle(input mon_in_t in);
      int w;
      w = in.mse_w < 4 ? 4 : (in.mse_w > 20 ? 20 : in.mse_w);
      for (int p = 0; p < NP; p++) begin
        if (w != block_w[p]) begin
          sum[p]   = 0;
          count[p] = 0;
        end
        block_w[p] = w;
        for (int l = 0; l < 2; l++) begin
          if (!in.err_valid[p][l]) begin
            sum[p]   = 0;
            count[p] = 0;
          end else begin
            sum[p] += longint'(in.err[p][l]) * longint'(in.err[p][l]);
            count[p]++;
            if (count[p] == (1 << w)) begin
              mse_event_t e;
              longint     value;
              value = sum[p] >> (w - 4);
              if (value > 1048575) value = 1048575;
              e.due  = clock + longint'(MSE_LAT);
              e.pair = p;
              e.mse  = int'(value);
              mse_events.push_back(e);
              sum[p]   = 0;
              count[p] = 0;
            end
          end
        end
      end
    endfunction

    function void mse_loads(input mon_in_t in);
      // margin events take MON_REF in the clock after the MSE load
      foreach (margin_events[i]) begin
        if (margin_events[i].ref_clock == clock)
          margin_events[i].ref_log = lg(longint'(in.ref_mse));
      end
      while (margin_events.size() > 0 && margin_events[0].due == clock) begin
        margin_event_t m;
        m = margin_events.pop_front();
        margin[m.pair] = margin_of_logs(m.ref_log, m.mse);
      end
      while (mse_events.size() > 0 && mse_events[0].due == clock) begin
        mse_event_t    e;
        margin_event_t m;
        e = mse_events.pop_front();
        mse[e.pair] = e.mse;
        blocks_done++;
        m.due       = clock + MARGIN_LAT;
        m.ref_clock = clock + 1;
        m.pair      = e.pair;
        m.mse       = e.mse;
        m.ref_log   = 0;
        margin_events.push_back(m);
      end
    endfunction

    function int margin_of_logs(int ref_log, int mse_value);
      longint product;
      product = longint'(ref_log - lg(longint'(mse_value))) * 385 + 512;
      if (product >= 0) return int'(product / 1024);
      return int'(-((-product + 1023) / 1024));
    endfunction

    // =========================================================================
    // Detection, one enabled cycle of a dwell
    // =========================================================================
    // the partner's polynomial: PRBS_S when the block is the master
    function void correlate(bit master);
      for (int l = 0; l < 2; l++) begin
        int age;
        age = 1 - l;
        for (int p = 1; p < NP; p++) begin
          for (int j = 0; j < OFFSETS; j++) begin
            bit rf;
            bit bp;
            rf = 0;
            for (int a = 0; a < PRBS_ORDER; a++) begin
              if (masks[master][dwell][a]) rf ^= dec_at(0, age + j + a);
            end
            bp = dec_at(p, age + 16);
            counts[p][j] += (bp == rf) ? 1 : -1;
          end
        end
      end
    endfunction

    function void end_of_dwell();
      for (int p = 1; p < NP; p++) begin
        int found_j;
        found_j = -1;
        for (int j = OFFSETS - 1; j >= 0; j--) begin
          if (counts[p][j] >= (1 << (det_w - 1))) found_j = j;
        end
        if (found_j >= 0) begin
          if (times[p] == 0) begin
            rel[p]   = dwell - 3;
            delta[p] = found_j - 16;
          end
          times[p]++;
        end
      end
    endfunction

    function void evaluate();
      int s0;
      int slot[NP];
      int hi;
      int lo;
      bit ok;
      s0 = 0;
      hi = 0;
      lo = 0;
      for (int p = 1; p < NP; p++) begin
        if (-rel[p] > s0) s0 = -rel[p];
        if (delta[p] > hi) hi = delta[p];
        if (delta[p] < lo) lo = delta[p];
      end
      slot[0] = s0;
      for (int p = 1; p < NP; p++) slot[p] = s0 + rel[p];
      ok = 1;
      for (int p = 1; p < NP; p++) if (times[p] != 1) ok = 0;
      for (int p = 0; p < NP; p++) begin
        if (slot[p] < 0 || slot[p] > 3) ok = 0;
        for (int q = p + 1; q < NP; q++) if (slot[p] == slot[q]) ok = 0;
      end
      res_lane_err = !ok;
      res_skew_err = (hi - lo) > 16;
      for (int p = 0; p < NP; p++) begin
        int d;
        d = hi - ((p == 0) ? 0 : delta[p]);
        res_skew[p] = (d > 31) ? 31 : d;
        res_lanes[p] = slot[p] & 3;
        res_map[p] = 0;
      end
      for (int p = 0; p < NP; p++) res_map[slot[p]&3] = p;
    endfunction

    // =========================================================================
    // One clock edge
    // =========================================================================
    function void step(input mon_in_t in);
      bit apply;
      bit in_eq;
      bit restart;
      bit entry;
      int frames_now;
      bit check;
      bit start;
      bit leave;

      if (!in.rst_n) begin
        reset();
        clock++;
        return;
      end

      apply = apply_now(in);
      in_eq = in.state == ST_EQUALIZER;
      restart = in.restart && in_eq;
      entry = in.en && in_eq && state_prev != ST_EQUALIZER;
      frames_now = entry ? 0 : frames;
      check = in.en && in_eq && in.phi == 0 && (armed || entry) && frames_now >= in.det_start &&
              !restart;
      start = check && in.detect;
      leave = in.en && !in_eq && running;

      mse_loads(in);
      if (in.en) mse_cycle(in);

      // decisions of the cycle enter the history first
      if (in.en) begin
        for (int l = 0; l < 2; l++) begin
          head = (head + 1) % HIST;
          for (int p = 0; p < NP; p++) hist[p][head] = in.dec[p][l];
        end
      end

      // a restart or an abandon drops the detection and its pending results
      if (restart || leave) begin
        if (running || done_due >= 0) kills++;
        running  = 0;
        done_due = -1;
        busy     = 0;
      end
      if (restart) begin
        done     = 0;
        skew_err = 0;
        lane_err = 0;
        applied  = 0;
        pending  = 0;
        armed    = 1;
      end else if (check || (in.en && !in_eq)) begin
        armed = 0;
      end else if (entry) begin
        armed = 1;
      end

      if (start) begin
        starts++;
        done     = 0;
        skew_err = 0;
        lane_err = 0;
        applied  = 0;
        pending  = 0;
        busy     = 1;
        running  = 1;
        dwell    = 0;
        cycle_in = 0;
        det_w    = in.det_w < 8 ? 8 : in.det_w;
        for (int p = 0; p < NP; p++) begin
          times[p] = 0;
          rel[p]   = 0;
          delta[p] = 0;
        end
      end

      if (in.en && in_eq && running && !restart) begin
        if (cycle_in == 0) begin
          for (int p = 0; p < NP; p++) for (int j = 0; j < OFFSETS; j++) counts[p][j] = 0;
        end
        correlate(in.master);
        if (cycle_in == (1 << (det_w - 1)) - 1) begin
          end_of_dwell();
          cycle_in = 0;
          if (dwell == 6) begin
            running = 0;
            evaluate();
            done_due = clock + DONE_LAT;
          end else begin
            dwell++;
          end
        end else begin
          cycle_in++;
        end
      end

      if (done_due == clock) begin
        done_due = -1;
        done     = 1;
        skew_err = res_skew_err;
        lane_err = res_lane_err;
        busy     = 0;
        pending  = in.auto_apply && !res_skew_err && !res_lane_err;
        for (int p = 0; p < NP; p++) begin
          lanes[p]    = res_lanes[p];
          skew[p]     = res_skew[p];
          lane_map[p] = res_map[p];
        end
        detections_done++;
      end else if (apply) begin
        applied = 1;
        pending = 0;
        applies++;
      end

      if (in.en) begin
        if (!in_eq) frames = 0;
        else if (in.phi == 7 && frames_now != 65535) frames = frames_now + 1;
        else frames = frames_now;
        state_prev = in.state;
      end
      clock++;
    endfunction
  endclass

endpackage
