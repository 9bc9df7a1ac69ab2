// =============================================================================
// apd_regs_model.sv : cycle model of the control units for the testbench
// =============================================================================

// offsets and counters are compared zero-extended on purpose
/* verilator lint_off WIDTHEXPAND */
package apd_regs_model_pkg;

  // ===========================================================================
  // Per-cycle stimulus and model outputs
  // ===========================================================================
  typedef struct {
    bit                   rst_n;
    bit                   psel;
    bit                   penable;
    bit                   pwrite;
    bit [11:0]            paddr;
    bit [31:0]            pwdata;
    bit [3:0]             pstrb;
    bit [3:0]             clip_event;
    bit [5:0]             sat_event;
    bit [3:0][13:0]       gain;
    bit [3:0][15:0]       offset;
    bit [3:0][15:0][13:0] dfe;
    bit                   acc_done;
    bit                   acc_err;
    bit [19:0]            acc_rdata;
    bit                   run_force;
    bit                   run_value;
    // window pairs and placers
    bit [3:0][4:0]        win_manual_taken;
    bit [3:0]             win_cmd_taken;
    bit [3:0]             win_cmd_err;
    bit [3:0][4:0][9:0]   win_lag;
    bit [3:0][2:0]        win_shadow;
    bit [3:0][2:0]        win_victim;
    bit [3:0][4:0]        win_settling;
    bit [3:0]             win_move_busy;
    bit [3:0]             win_move_done;
    bit [3:0]             win_move_cancelled;
    bit [3:0][3:0][5:0]   placer_bin;
    bit [3:0][3:0][23:0]  placer_energy;
    // link monitor
    bit [3:0][19:0]       mon_mse;
    bit [3:0]             mon_mse_load;
    bit [3:0][11:0]       mon_margin;
    bit [4:0]             mon_status;
    bit [3:0][1:0]        mon_lanes;
    bit [3:0][4:0]        mon_skew;
    bit                   mon_apply;
    bit [3:0][4:0]        mon_apply_deskew;
    bit [3:0][1:0]        mon_apply_lane_map;
    // restored header of the save store
    bit                   hdr_apply;
    bit [6:0]             hdr_pi_code;
    bit [3:0][4:0]        hdr_deskew;
    bit [3:0][1:0]        hdr_lane_map;
    // training reference
    bit [3:0]             ref_lock;
    bit [3:0]             ref_loss;
    // code step of the timing unit, only in enabled cycles
    bit                   code_step;
  } model_in_t;

  typedef struct {
    bit        pready;
    bit        pslverr;
    bit [31:0] prdata;
    bit        acc_req;
    bit [19:0] acc_wdata;
    bit        cmd_taken;
    bit        sched_taken;
    bit        cmd_err;
    bit        agc_active;
    bit        agc_fine;
    bit        ready_timeout;
  } model_out_t;

  localparam int FLUSH_LEN = 128;
  localparam int LAST_STATE = 5;
  localparam int RETRAIN_STATE = 6;
  localparam int LAG_MAX = 1000;
  localparam int LAST_CLASS = 5;
  // ENABLE, FREEZE, INVERT, PAIRS, KP and KI, reset KI 10, KP 2, all pairs
  localparam bit [31:0] TIM_CTRL_MASK = 32'h001F_1FF7;
  localparam bit [31:0] TIM_CTRL_RESET = 32'h000A_02F0;

  function automatic bit [31:0] sext(input bit [31:0] value, input int width);
    bit [31:0] result;
    result = value & ((32'd1 << width) - 1);
    if (value[width-1]) result |= ~((32'd1 << width) - 1);
    return result;
  endfunction

  function automatic bit [19:0] sat20(input bit [31:0] value);
    if ($signed(value) > 32'sd524287) return 20'h7FFFF;
    if ($signed(value) < -32'sd524288) return 20'h80000;
    return value[19:0];
  endfunction

  class apd_regs_model;

    // =========================================================================
    // Register map contents
    // =========================================================================
    bit            soft_rst;
    bit            freeze;
    bit     [ 1:0] mode;
    bit            master;
    bit     [ 2:0] cmd_target;
    bit            cmd_go;
    bit     [ 2:0] sched_target;
    bit            sched_armed;
    bit     [31:0] sched_symbol;
    bit     [15:0] dwell               [6];
    bit     [ 4:0] mu_train            [6];
    bit     [ 4:0] mu_track            [6];
    bit     [ 4:0] leak                [6];
    bit     [13:0] gain_init;
    bit     [ 4:0] agc_shift;
    bit     [15:0] agc_dwell;
    bit     [10:0] agc_restart;
    bit     [ 3:0] offset_shift;
    bit     [15:0] clip_window;
    bit     [ 7:0] soft_scale;
    bit     [ 6:0] pi_code;
    // TIM_CTRL is the only timing register held here, for the AGC window
    bit     [31:0] tim_ctrl;
    // save store: no save or restore runs in this testbench, so every bank stays empty
    bit            store_go;
    bit            store_empty_err;
    bit     [ 1:0] retrain_mode;
    bit     [15:0] retrain_dwell;
    bit     [ 4:0] deskew              [4];
    bit     [ 1:0] lane_map            [4];
    bit     [ 3:0] st_clip;
    bit     [ 5:0] st_sat;
    bit            st_cmd_err;
    bit     [ 3:0] st_ref_loss;
    bit            ref_enable;
    bit     [ 3:0] ref_window;
    bit     [ 7:0] ref_lock_level;
    bit     [ 7:0] ref_loss_level;
    bit     [15:0] clip_count          [4];
    bit     [ 2:0] coef_class;
    bit     [ 1:0] coef_pair;
    bit     [ 1:0] coef_path;
    bit     [ 9:0] coef_tap;

    // windows and placer
    bit            placer_enable;
    bit     [ 7:0] placer_dwell;
    bit     [ 7:0] placer_sweep_dwell;
    bit     [ 7:0] placer_shadow_dwell;
    bit     [23:0] placer_thresh;
    bit     [15:0] placer_keep;
    bit     [ 3:0] placer_shift;
    bit     [ 3:0] placer_hold;
    bit     [15:0] fext_dwell;
    bit            win_cmd_go;
    bit     [ 1:0] win_cmd_pair;
    bit     [ 1:0] win_cmd_op;
    bit     [ 2:0] win_cmd_src;
    bit     [ 2:0] win_cmd_dst;
    bit     [ 4:0] win_lock            [4];
    bit            manual_req          [4] [5];
    bit     [ 9:0] manual_lag          [4] [5];
    bit            win_st_cmd_err      [4];
    bit            win_st_move_cancel  [4];
    bit     [15:0] move_count          [4];

    // link monitor
    bit     [ 4:0] mon_mse_w;
    bit            mon_auto;
    bit            mon_detect;
    bit     [ 3:0] mon_det_w;
    bit     [15:0] mon_det_start;
    bit     [19:0] mon_ref;
    bit            mon_restart;

    // readiness and canceller gate
    bit            ready_enable;
    bit     [15:0] ready_frames;
    bit     [19:0] ready_mse;
    bit     [15:0] ready_limit;
    bit     [ 3:0] gate_shift;
    bit     [19:0] gate_mse;
    bit            st_ready_timeout;

    // APB response latched in the setup phase
    bit     [31:0] read_latched;
    bit            err_latched;
    bit            acc_req;

    // =========================================================================
    // Cadence: enabled cycles sit at anchor + j * period
    // =========================================================================
    longint        cycle;
    longint        anchor;
    int            period;
    longint        enabled_since_reset;
    bit            en;
    bit     [ 2:0] phi;
    bit            frame_end;
    bit            dp_rst_n;
    bit            flush;
    bit            run;
    bit     [ 1:0] mode_active;
    bit     [31:0] symbol_count;

    // sequencer
    int            state;
    int            frames;
    // frames since the later of the state's entry and the last code step
    int            step_frames;
    int            ready_count;
    bit     [ 3:0] mse_loaded;

    function new();
      reset_registers();
      reset_cadence();
      state       = 0;
      frames      = 0;
      step_frames = 0;
      ready_count = 0;
      mse_loaded  = 0;
      cycle       = 0;
    endfunction

    function void reset_registers();
      soft_rst     = 0;
      freeze       = 0;
      mode         = 0;
      master       = 0;
      cmd_target   = 0;
      cmd_go       = 0;
      sched_target = 0;
      sched_armed  = 0;
      sched_symbol = 0;
      for (int s = 0; s < 6; s++) begin
        dwell[s]    = 0;
        mu_train[s] = 8;
        mu_track[s] = 12;
        leak[s]     = 0;
      end
      gain_init    = 14'h800;
      agc_shift    = 8;
      agc_dwell    = 256;
      agc_restart  = 768;
      offset_shift = 10;
      clip_window  = 64;
      soft_scale   = 64;
      pi_code      = 0;
      tim_ctrl     = TIM_CTRL_RESET;
      store_go      = 0;
      store_empty_err = 0;
      retrain_mode  = 0;
      retrain_dwell = 64;
      for (int p = 0; p < 4; p++) begin
        deskew[p]     = 0;
        lane_map[p]   = 2'(p);
        clip_count[p] = 0;
      end
      st_clip             = 0;
      st_sat              = 0;
      st_cmd_err          = 0;
      st_ref_loss         = 0;
      ref_enable          = 0;
      ref_window          = 8;
      ref_lock_level      = 8;
      ref_loss_level      = 64;
      coef_class          = 0;
      coef_pair           = 0;
      coef_path           = 0;
      coef_tap            = 0;
      placer_enable       = 0;
      placer_dwell        = 32;
      placer_sweep_dwell  = 8;
      placer_shadow_dwell = 64;
      placer_thresh       = 4096;
      placer_keep         = 256;
      placer_shift        = 6;
      placer_hold         = 2;
      fext_dwell          = 256;
      win_cmd_go          = 0;
      win_cmd_pair        = 0;
      win_cmd_op          = 0;
      win_cmd_src         = 0;
      win_cmd_dst         = 0;
      for (int p = 0; p < 4; p++) begin
        win_lock[p]           = 0;
        win_st_cmd_err[p]     = 0;
        win_st_move_cancel[p] = 0;
        move_count[p]         = 0;
        for (int w = 0; w < 5; w++) begin
          manual_req[p][w] = 0;
          manual_lag[p][w] = 0;
        end
      end
      mon_mse_w     = 10;
      mon_auto      = 0;
      mon_detect    = 1;
      mon_det_w     = 10;
      mon_det_start = 64;
      mon_ref       = 11115;
      mon_restart   = 0;
      ready_enable     = 0;
      ready_frames     = 64;
      ready_mse        = 16384;
      ready_limit      = 0;
      gate_shift       = 0;
      gate_mse         = 20'hFFFFF;
      st_ready_timeout = 0;
      read_latched  = 0;
      err_latched   = 0;
      acc_req       = 0;
    endfunction

    function void reset_cadence();
      en                  = 0;
      phi                 = 0;
      frame_end           = 0;
      dp_rst_n            = 0;
      flush               = 0;
      run                 = 0;
      mode_active         = 0;
      symbol_count        = 0;
      enabled_since_reset = 0;
      period              = 1;
      anchor              = cycle + 1;
    endfunction

    // =========================================================================
    // Bus view of the registers
    // =========================================================================
    function bit [31:0] word_ctrl();
      return {27'd0, master, mode, freeze, soft_rst};
    endfunction

    function bit [31:0] word_step(int c);
      return {11'd0, leak[c], 3'd0, mu_track[c], 3'd0, mu_train[c]};
    endfunction

    function bit [31:0] word_deskew();
      return {3'd0, deskew[3], 3'd0, deskew[2], 3'd0, deskew[1], 3'd0, deskew[0]};
    endfunction

    function bit [31:0] word_lane_map();
      return {24'd0, lane_map[3], lane_map[2], lane_map[1], lane_map[0]};
    endfunction

    function bit [31:0] word_status();
      return {8'd0, st_ref_loss, 2'd0, st_ready_timeout, st_cmd_err, 2'd0, st_sat, 4'd0, st_clip};
    endfunction

    // readiness: R as held against FRAMES, shown in states 3, 4 and 6
    function bit ready();
      return ready_count >= int'(ready_frames);
    endfunction

    function bit ready_shown();
      return ready() && (state == 3 || state == 4 || state == RETRAIN_STATE);
    endfunction

    function bit [31:0] word_coef_addr();
      return {13'd0, coef_class, 2'd0, coef_pair, coef_path, coef_tap};
    endfunction

    function bit [31:0] word_placer_ctrl();
      return {placer_shadow_dwell, placer_sweep_dwell, placer_dwell, 7'd0, placer_enable};
    endfunction

    function bit [31:0] word_win_cmd();
      return {
        win_cmd_go, 17'd0, win_cmd_op, 2'd0, win_cmd_pair, 1'b0, win_cmd_src, 1'b0, win_cmd_dst
      };
    endfunction

    function bit [31:0] word_win_ctrl(int p, input model_in_t in);
      return {
        1'b0,
        in.win_victim[p],
        3'd0,
        in.win_move_busy[p],
        3'd0,
        in.win_settling[p],
        5'd0,
        in.win_shadow[p],
        3'd0,
        win_lock[p]
      };
    endfunction

    function bit [31:0] word_mon_ctrl();
      return {mon_det_start, mon_det_w, 2'd0, mon_detect, mon_auto, 3'd0, mon_mse_w};
    endfunction

    function bit [31:0] word_win_status(int p);
      return {move_count[p], 14'd0, win_st_move_cancel[p], win_st_cmd_err[p]};
    endfunction

    // mapped, read-only and COEF_DATA flags with the read value of one offset
    function void decode(input bit [11:0] offset, input model_in_t in, output bit mapped,
                         output bit read_only, output bit coef_data, output bit [31:0] value);
      int n;
      mapped    = 1;
      read_only = 0;
      coef_data = 0;
      value     = 0;
      if (offset[1:0] != 0) begin
        mapped = 0;
        return;
      end
      if (offset == 12'h000) begin
        value     = 32'h4150_0100;
        read_only = 1;
      end else if (offset == 12'h004) begin
        value = word_ctrl();
      end else if (offset == 12'h008) begin
        value     = {12'd0, in.ref_lock, 3'd0, ready_shown(), 3'd0, flush, 2'd0, mode_active, 1'b0, 3'(state)};
        read_only = 1;
      end else if (offset == 12'h00C) begin
        value = {cmd_go, 28'd0, cmd_target};
      end else if (offset == 12'h010) begin
        value = {sched_armed, 28'd0, sched_target};
      end else if (offset == 12'h014) begin
        value = sched_symbol;
      end else if (offset == 12'h018) begin
        value     = symbol_count;
        read_only = 1;
      end else if (offset >= 12'h020 && offset <= 12'h034) begin
        value = 32'(dwell[(offset-12'h020)/4]);
      end else if (offset >= 12'h040 && offset <= 12'h054) begin
        value = word_step((offset - 12'h040) / 4);
      end else if (offset == 12'h060) begin
        value = 32'(gain_init);
      end else if (offset == 12'h064) begin
        value = {agc_dwell, agc_restart, agc_shift};
      end else if (offset == 12'h068) begin
        value = 32'(offset_shift);
      end else if (offset == 12'h06C) begin
        value = 32'(clip_window);
      end else if (offset == 12'h070) begin
        value = 32'(soft_scale);
      end else if (offset == 12'h074) begin
        value = 32'(pi_code);
      end else if (offset == 12'h078) begin
        value = word_deskew();
      end else if (offset == 12'h07C) begin
        value = word_lane_map();
      end else if (offset == 12'h080) begin
        value = word_status();
      end else if (offset >= 12'h084 && offset <= 12'h090) begin
        value     = 32'(clip_count[(offset-12'h084)/4]);
        read_only = 1;
      end else if (offset >= 12'h0A0 && offset <= 12'h0AC) begin
        value     = 32'(in.gain[(offset-12'h0A0)/4]);
        read_only = 1;
      end else if (offset >= 12'h0B0 && offset <= 12'h0BC) begin
        value     = sext(32'(in.offset[(offset-12'h0B0)/4]), 16);
        read_only = 1;
      end else if (offset == 12'h0C0) begin
        value = word_coef_addr();
      end else if (offset == 12'h0C4) begin
        coef_data = 1;
      end else if (offset == 12'h0D0) begin
        value = {ref_loss_level, ref_lock_level, 4'd0, ref_window, 7'd0, ref_enable};
      end else if (offset == 12'h0D4) begin
        value = {ready_frames, 15'd0, ready_enable};
      end else if (offset == 12'h0D8) begin
        value = 32'(ready_mse);
      end else if (offset == 12'h0DC) begin
        value = 32'(ready_limit);
      end else if (offset == 12'h0E0) begin
        value = 32'(gate_shift);
      end else if (offset == 12'h0E4) begin
        value = 32'(gate_mse);
      end else if (offset >= 12'h100 && offset <= 12'h1FC) begin
        n         = (offset - 12'h100) / 4;
        value     = sext(32'(in.dfe[n/16][n%16]), 14);
        read_only = 1;
      end else if (offset == 12'h380) begin
        value = tim_ctrl;
      end else if (offset == 12'h200) begin
        value = word_placer_ctrl();
      end else if (offset == 12'h204) begin
        value = 32'(placer_thresh);
      end else if (offset == 12'h208) begin
        value = 32'(placer_keep);
      end else if (offset == 12'h20C) begin
        value = {20'd0, placer_hold, 4'd0, placer_shift};
      end else if (offset == 12'h210) begin
        value = word_win_cmd();
      end else if (offset == 12'h214) begin
        value = 32'(fext_dwell);
      end else if (offset == 12'h220) begin
        value = word_mon_ctrl();
      end else if (offset == 12'h224) begin
        value = 32'(mon_ref);
      end else if (offset == 12'h228) begin
        value     = 32'(in.mon_status);
        read_only = 1;
      end else if (offset == 12'h22C) begin
        value     = {24'd0, in.mon_lanes[3], in.mon_lanes[2], in.mon_lanes[1], in.mon_lanes[0]};
        read_only = 1;
      end else if (offset == 12'h230) begin
        for (int p = 0; p < 4; p++) value[8*p+:8] = 8'(in.mon_skew[p]);
        read_only = 1;
      end else if (offset == 12'h3C0) begin
        value = {store_go, 31'd0};
      end else if (offset == 12'h3C4) begin
        value = {retrain_dwell, 14'd0, retrain_mode};
      end else if (offset == 12'h3C8) begin
        value = {23'd0, store_empty_err, 8'd0};
      end else if (offset == 12'h3CC || offset == 12'h3D0) begin
        value     = 0;
        read_only = 1;
      end else if (offset >= 12'h340 && offset < 12'h360) begin
        int p;
        p = (offset - 12'h340) / 8;
        if (offset[2]) value = sext(32'(in.mon_margin[p]), 12);
        else value = 32'(in.mon_mse[p]);
        read_only = 1;
      end else if (offset >= 12'h240 && offset < 12'h340) begin
        int p;
        int r;
        p = (offset - 12'h240) / 12'h40;
        r = ((offset - 12'h240) % 12'h40) / 4;
        if (r < 5) begin
          value = 32'(in.win_lag[p][r]);
        end else if (r == 5) begin
          value = word_win_ctrl(p, in);
        end else if (r == 6) begin
          value = word_win_status(p);
        end else if (r >= 8 && r < 12) begin
          value     = {in.placer_energy[p][r-8], 2'd0, in.placer_bin[p][r-8]};
          read_only = 1;
        end else begin
          mapped = 0;
        end
      end else begin
        mapped = 0;
      end
    endfunction

    // =========================================================================
    // Outputs of the current cycle
    // =========================================================================
    function bit run_seen(input model_in_t in);
      return in.run_force ? in.run_value : run;
    endfunction

    function bit schedule_due();
      return sched_armed && (symbol_count >= sched_symbol);
    endfunction

    function model_out_t outputs(input model_in_t in);
      model_out_t out;
      bit         abort;
      abort = soft_rst || !run_seen(in);
      out.acc_req = acc_req;
      out.acc_wdata = sat20(in.pwdata);
      out.pready = !acc_req || in.acc_done || abort;
      out.pslverr = acc_req ? (abort || in.acc_err) : err_latched;
      out.prdata = acc_req ? sext(32'(in.acc_rdata), 20) : read_latched;
      out.cmd_taken = run && frame_end && cmd_go;
      out.sched_taken = run && frame_end && !cmd_go && schedule_due();
      out.cmd_err     = (out.cmd_taken && cmd_target > RETRAIN_STATE) ||
                        (out.sched_taken && sched_target > RETRAIN_STATE);
      if (master)
        out.agc_active = (state == 3) && step_frames < int'(agc_dwell);
      else
        out.agc_active = (state == 3) &&
                         (frames < int'(agc_dwell) ||
                          (tim_ctrl[0] && agc_restart != 0 &&
                           frames >= int'(agc_restart) && frames < int'(agc_restart) + int'(agc_dwell)));
      // fine AGC steps on the master past the first AGC_DWELL frames, in any state
      out.agc_fine = master && frames >= int'(agc_dwell);
      // the timeout counts frames from the entry, whatever the boundary takes
      out.ready_timeout = run && frame_end && state == 3 && ready_limit != 0 &&
                          frames + 1 == int'(ready_limit) && !ready();
      return out;
    endfunction

    // =========================================================================
    // One clock edge
    // =========================================================================
    function void step(input model_in_t in);
      model_out_t        out;
      int                next_state;
      int                next_frames;
      int                next_step_frames;
      int                next_ready_count;
      bit         [ 3:0] next_loaded;
      bit                mse_above;
      bit                next_en;
      bit                next_dp;
      bit                mapped;
      bit                read_only;
      bit                coef_data;
      bit         [31:0] value;
      bit         [31:0] mask;
      bit         [31:0] merged;
      bit         [31:0] clear;
      bit                write;
      bit                next_acc_req;
      bit         [31:0] next_read;
      bit                next_err;
      int                index;
      bit                master_held;

      out = outputs(in);

      // APB, decoded from the values of this cycle
      decode(in.paddr, in, mapped, read_only, coef_data, value);
      next_acc_req = acc_req;
      next_read    = read_latched;
      next_err     = err_latched;
      if (in.psel && !in.penable) begin
        bit reject;
        reject       = soft_rst || !run_seen(in) || coef_class > LAST_CLASS;
        next_read    = value;
        next_err     = !mapped || (in.pwrite && read_only) || (coef_data && reject);
        next_acc_req = mapped && coef_data && !reject;
      end else if (acc_req && (out.pready || !in.psel)) begin
        next_acc_req = 0;
      end
      write = in.psel && in.penable && in.pwrite && !acc_req && !err_latched && mapped &&
              !read_only && !coef_data;

      // sequencer, reset through the datapath reset
      // The step count is cleared with the frame count and rises with it,
      // also once the frame count has saturated.
      next_state       = state;
      next_frames      = frames;
      next_step_frames = step_frames;
      if (!run) begin
        next_state       = 0;
        next_frames      = 0;
        next_step_frames = 0;
      end else if (frame_end) begin
        if (out.cmd_taken || out.sched_taken) begin
          int target;
          target = out.cmd_taken ? int'(cmd_target) : int'(sched_target);
          if (target <= LAST_STATE) begin
            next_state       = target;
            next_frames      = 0;
            next_step_frames = 0;
          end else if (target == RETRAIN_STATE) begin
            // the retrain state names an empty bank here, so the state is silent
            next_state       = 0;
            next_frames      = 0;
            next_step_frames = 0;
          end else begin
            if (frames < 65535) next_frames = frames + 1;
            if (step_frames < 65535) next_step_frames = step_frames + 1;
          end
        end else if (dwell[state] != 0 && frames + 1 >= int'(dwell[state]) &&
                     state != LAST_STATE && !(ready_enable && state == 3 && !ready())) begin
          next_state       = state + 1;
          next_frames      = 0;
          next_step_frames = 0;
        end else begin
          if (frames < 65535) next_frames = frames + 1;
          if (step_frames < 65535) next_step_frames = step_frames + 1;
        end
      end
      // a code step clears the count, over a rise in the same cycle
      if (in.code_step) next_step_frames = 0;

      // readiness count R, cleared by a change of state and held at zero until
      // every MSEp has been loaded in the state
      mse_above = 0;
      for (int p = 0; p < 4; p++) if (in.mon_mse[p] > ready_mse) mse_above = 1;
      next_loaded = (!run || next_state != state) ? 4'd0 : (mse_loaded | in.mon_mse_load);
      next_ready_count = ready_count;
      if (!run || next_state != state) next_ready_count = 0;
      else if (frame_end && (mse_loaded != 4'hF || mse_above)) next_ready_count = 0;
      else if (frame_end && ready_count < 65535) next_ready_count = ready_count + 1;

      if (!in.rst_n) begin
        reset_registers();
        reset_cadence();
        state       = next_state;
        frames      = next_frames;
        step_frames = next_step_frames;
        ready_count = next_ready_count;
        mse_loaded  = next_loaded;
        cycle++;
        return;
      end

      // cadence
      if (frame_end && state == 0) begin
        mode_active = (mode == 3) ? 2'd2 : mode;
        period      = 1 << mode_active;
        anchor      = cycle;
      end
      next_en = (cycle + 1 > anchor) && ((cycle + 1 - anchor) % period == 0);
      next_dp = !soft_rst;
      if (!dp_rst_n) enabled_since_reset = 0;
      else if (en) enabled_since_reset++;
      flush        = next_dp && (enabled_since_reset < FLUSH_LEN);
      run          = next_dp && (enabled_since_reset >= FLUSH_LEN);
      symbol_count = run ? 32'(2 * (enabled_since_reset - FLUSH_LEN)) : 32'd0;
      phi          = 3'(enabled_since_reset % 8);
      en           = next_en;
      frame_end    = next_en && (phi == 7);
      dp_rst_n     = next_dp;

      state        = next_state;
      frames       = next_frames;
      step_frames  = next_step_frames;
      ready_count  = next_ready_count;
      mse_loaded   = next_loaded;


      mask         = {{8{in.pstrb[3]}}, {8{in.pstrb[2]}}, {8{in.pstrb[1]}}, {8{in.pstrb[0]}}};
      clear        = 0;

      if (out.cmd_taken) cmd_go = 0;
      if (out.sched_taken) sched_armed = 0;

      // the store status survives the soft reset, and a set wins over a clear
      begin
        bit empty_event;
        bit empty_clear;
        empty_event = (out.cmd_taken && cmd_target == RETRAIN_STATE) ||
                      (out.sched_taken && sched_target == RETRAIN_STATE);
        empty_clear = write && in.paddr == 12'h3C8 && in.pstrb[1] && in.pwdata[8];
        store_empty_err = (store_empty_err && !empty_clear) || empty_event;
      end

      // window handshakes: GO and pending placements clear when taken
      if (in.win_cmd_taken[win_cmd_pair]) win_cmd_go = 0;
      for (int p = 0; p < 4; p++) begin
        for (int w = 0; w < 5; w++) begin
          if (in.win_manual_taken[p][w]) manual_req[p][w] = 0;
        end
      end

      // status, cleared while the soft reset bit is set
      if (write && in.paddr == 12'h080) clear = in.pwdata & mask;
      if (soft_rst) begin
        st_clip    = 0;
        st_sat     = 0;
        st_cmd_err = 0;
        st_ref_loss = 0;
        st_ready_timeout = 0;
        for (int p = 0; p < 4; p++) clip_count[p] = 0;
      end else begin
        st_ready_timeout = (st_ready_timeout && !clear[17]) || out.ready_timeout;
        st_clip    = (st_clip & ~clear[3:0]) | in.clip_event;
        st_sat     = (st_sat & ~clear[13:8]) | in.sat_event;
        st_cmd_err = (st_cmd_err & ~clear[16]) | out.cmd_err;
        st_ref_loss = (st_ref_loss & ~clear[23:20]) | in.ref_loss;
        for (int p = 0; p < 4; p++) begin
          if (in.clip_event[p] && clip_count[p] != 16'hFFFF) clip_count[p]++;
        end
      end

      // window status, cleared while the soft reset bit is set
      for (int p = 0; p < 4; p++) begin
        bit [31:0] win_clear;
        win_clear = 0;
        if (write && in.paddr == 12'h258 + 12'(64 * p)) win_clear = in.pwdata & mask;
        if (soft_rst) begin
          win_st_cmd_err[p]     = 0;
          win_st_move_cancel[p] = 0;
          move_count[p]         = 0;
        end else begin
          win_st_cmd_err[p] = (win_st_cmd_err[p] && !win_clear[0]) || in.win_cmd_err[p];
          win_st_move_cancel[p] = (win_st_move_cancel[p] && !win_clear[1]) ||
              in.win_move_cancelled[p];
          if (in.win_move_done[p]) move_count[p]++;
        end
      end

      master_held = master;
      if (write) begin
        merged = (value & ~mask) | (in.pwdata & mask);
        case (in.paddr)
          12'h004: {master, mode, freeze, soft_rst} = merged[4:0];
          12'h00C: begin
            cmd_target = merged[2:0];
            if (in.pstrb[3]) cmd_go = in.pwdata[31];
          end
          12'h010: begin
            sched_target = merged[2:0];
            if (in.pstrb[3]) sched_armed = in.pwdata[31];
          end
          12'h014: sched_symbol = merged;
          12'h060: gain_init = merged[13:0];
          12'h064: begin
            agc_shift   = merged[4:0];
            agc_restart = merged[15:5];
            agc_dwell   = merged[31:16];
          end
          12'h068: offset_shift = merged[3:0];
          12'h06C: clip_window = merged[15:0];
          12'h070: soft_scale = merged[7:0];
          12'h074: pi_code = merged[6:0];
          12'h078: for (int p = 0; p < 4; p++) deskew[p] = merged[8*p+:5];
          12'h07C: for (int p = 0; p < 4; p++) lane_map[p] = merged[2*p+:2];
          12'h0D0: begin
            ref_enable     = merged[0];
            ref_window     = merged[11:8];
            ref_lock_level = merged[23:16];
            ref_loss_level = merged[31:24];
          end
          12'h0C0: begin
            coef_class = merged[18:16];
            coef_pair  = merged[13:12];
            coef_path  = merged[11:10];
            coef_tap   = merged[9:0];
          end
          12'h200: begin
            placer_enable       = merged[0];
            placer_dwell        = merged[15:8];
            placer_sweep_dwell  = merged[23:16];
            placer_shadow_dwell = merged[31:24];
          end
          12'h204: placer_thresh = merged[23:0];
          12'h208: placer_keep = merged[15:0];
          12'h20C: begin
            placer_shift = merged[3:0];
            placer_hold  = merged[11:8];
          end
          12'h210: begin
            win_cmd_dst  = merged[2:0];
            win_cmd_src  = merged[6:4];
            win_cmd_pair = merged[9:8];
            win_cmd_op   = merged[13:12];
            if (in.pstrb[3]) win_cmd_go = in.pwdata[31];
          end
          12'h214: fext_dwell = merged[15:0];
          12'h220: begin
            mon_mse_w     = merged[4:0];
            mon_auto      = merged[8];
            mon_detect    = merged[9];
            mon_det_w     = merged[15:12];
            mon_det_start = merged[31:16];
          end
          12'h224: mon_ref = merged[19:0];
          12'h380: tim_ctrl = merged & TIM_CTRL_MASK;
          12'h0D4: begin
            ready_enable = merged[0];
            ready_frames = merged[31:16];
          end
          12'h0D8: ready_mse = merged[19:0];
          12'h0DC: ready_limit = merged[15:0];
          12'h0E0: gate_shift = merged[3:0];
          12'h0E4: gate_mse = merged[19:0];
          12'h3C0: if (in.pstrb[3]) store_go = in.pwdata[31];
          12'h3C4: begin
            retrain_mode  = merged[1:0];
            retrain_dwell = merged[31:16];
          end
          default: begin
            if (in.paddr >= 12'h020 && in.paddr <= 12'h034) begin
              index        = (in.paddr - 12'h020) / 4;
              dwell[index] = merged[15:0];
            end else if (in.paddr >= 12'h040 && in.paddr <= 12'h054) begin
              index           = (in.paddr - 12'h040) / 4;
              mu_train[index] = merged[4:0];
              mu_track[index] = merged[12:8];
              leak[index]     = merged[20:16];
            end else if (in.paddr >= 12'h240 && in.paddr < 12'h340) begin
              int p;
              int r;
              p = (in.paddr - 12'h240) / 12'h40;
              r = ((in.paddr - 12'h240) % 12'h40) / 4;
              // a placement needs a strobe on a lag byte
              if (r < 5 && in.pstrb[1:0] != 0) begin
                manual_req[p][r] = 1;
                manual_lag[p][r] = (merged[9:0] > LAG_MAX) ? 10'(LAG_MAX) : merged[9:0];
              end else if (r == 5) begin
                win_lock[p] = merged[4:0];
              end
            end
          end
        endcase
      end
      // a detection restarts on a MON_CTRL write with byte 1 strobed and DETECT set
      mon_restart = write && in.paddr == 12'h220 && in.pstrb[1] && in.pwdata[9];

      // the monitor's found values replace a write in the same cycle
      if (in.mon_apply) begin
        for (int p = 0; p < 4; p++) begin
          deskew[p]   = in.mon_apply_deskew[p];
          lane_map[p] = in.mon_apply_lane_map[p];
        end
      end
      // A restored header replaces both. Its PI code is taken on the master
      // only (CTRL.MASTER as held in the cycle), because the slave's saved
      // code is stale by the partner's drift since the save.
      if (in.hdr_apply) begin
        if (master_held) pi_code = in.hdr_pi_code;
        for (int p = 0; p < 4; p++) begin
          deskew[p]   = in.hdr_deskew[p];
          lane_map[p] = in.hdr_lane_map[p];
        end
      end
      acc_req      = next_acc_req;
      read_latched = next_read;
      err_latched  = next_err;
      cycle++;
    endfunction

  endclass

endpackage
