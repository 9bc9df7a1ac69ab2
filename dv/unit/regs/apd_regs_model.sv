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
  } model_out_t;

  localparam int FLUSH_LEN = 128;
  localparam int LAST_STATE = 5;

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
    bit     [ 3:0] offset_shift;
    bit     [15:0] clip_window;
    bit     [ 7:0] soft_scale;
    bit     [ 6:0] pi_code;
    bit     [ 4:0] deskew              [4];
    bit     [ 1:0] lane_map            [4];
    bit     [ 3:0] st_clip;
    bit     [ 5:0] st_sat;
    bit            st_cmd_err;
    bit     [15:0] clip_count          [4];
    bit     [ 2:0] coef_class;
    bit     [ 1:0] coef_pair;
    bit     [ 1:0] coef_path;
    bit     [ 9:0] coef_tap;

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

    function new();
      reset_registers();
      reset_cadence();
      state  = 0;
      frames = 0;
      cycle  = 0;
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
      offset_shift = 10;
      clip_window  = 64;
      soft_scale   = 64;
      pi_code      = 0;
      for (int p = 0; p < 4; p++) begin
        deskew[p]     = 0;
        lane_map[p]   = 2'(p);
        clip_count[p] = 0;
      end
      st_clip      = 0;
      st_sat       = 0;
      st_cmd_err   = 0;
      coef_class   = 0;
      coef_pair    = 0;
      coef_path    = 0;
      coef_tap     = 0;
      read_latched = 0;
      err_latched  = 0;
      acc_req      = 0;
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
      return {15'd0, st_cmd_err, 2'd0, st_sat, 4'd0, st_clip};
    endfunction

    function bit [31:0] word_coef_addr();
      return {13'd0, coef_class, 2'd0, coef_pair, coef_path, coef_tap};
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
        value     = {23'd0, flush, 2'd0, mode_active, 1'b0, 3'(state)};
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
        value = {agc_dwell, 11'd0, agc_shift};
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
      end else if (offset >= 12'h100 && offset <= 12'h1FC) begin
        n         = (offset - 12'h100) / 4;
        value     = sext(32'(in.dfe[n/16][n%16]), 14);
        read_only = 1;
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
      out.cmd_err     = (out.cmd_taken && cmd_target > LAST_STATE) ||
                        (out.sched_taken && sched_target > LAST_STATE);
      out.agc_active = (state == 3) && (frames < int'(agc_dwell));
      return out;
    endfunction

    // =========================================================================
    // One clock edge
    // =========================================================================
    function void step(input model_in_t in);
      model_out_t        out;
      int                next_state;
      int                next_frames;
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

      out = outputs(in);

      // APB, decoded from the values of this cycle
      decode(in.paddr, in, mapped, read_only, coef_data, value);
      next_acc_req = acc_req;
      next_read    = read_latched;
      next_err     = err_latched;
      if (in.psel && !in.penable) begin
        bit reject;
        reject       = soft_rst || !run_seen(in) || coef_class >= 4;
        next_read    = value;
        next_err     = !mapped || (in.pwrite && read_only) || (coef_data && reject);
        next_acc_req = mapped && coef_data && !reject;
      end else if (acc_req && (out.pready || !in.psel)) begin
        next_acc_req = 0;
      end
      write = in.psel && in.penable && in.pwrite && !acc_req && !err_latched && mapped &&
              !read_only && !coef_data;

      // sequencer, reset through the datapath reset
      next_state = state;
      next_frames = frames;
      if (!run) begin
        next_state  = 0;
        next_frames = 0;
      end else if (frame_end) begin
        if (out.cmd_taken || out.sched_taken) begin
          int target;
          target = out.cmd_taken ? int'(cmd_target) : int'(sched_target);
          if (target <= LAST_STATE) begin
            next_state  = target;
            next_frames = 0;
          end else if (frames < 65535) begin
            next_frames = frames + 1;
          end
        end else if (dwell[state] != 0 && frames + 1 >= int'(dwell[state]) &&
                     state != LAST_STATE) begin
          next_state  = state + 1;
          next_frames = 0;
        end else if (frames < 65535) begin
          next_frames = frames + 1;
        end
      end

      if (!in.rst_n) begin
        reset_registers();
        reset_cadence();
        state  = next_state;
        frames = next_frames;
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


      mask         = {{8{in.pstrb[3]}}, {8{in.pstrb[2]}}, {8{in.pstrb[1]}}, {8{in.pstrb[0]}}};
      clear        = 0;

      if (out.cmd_taken) cmd_go = 0;
      if (out.sched_taken) sched_armed = 0;

      // status, cleared while the soft reset bit is set
      if (write && in.paddr == 12'h080) clear = in.pwdata & mask;
      if (soft_rst) begin
        st_clip    = 0;
        st_sat     = 0;
        st_cmd_err = 0;
        for (int p = 0; p < 4; p++) clip_count[p] = 0;
      end else begin
        st_clip    = (st_clip & ~clear[3:0]) | in.clip_event;
        st_sat     = (st_sat & ~clear[13:8]) | in.sat_event;
        st_cmd_err = (st_cmd_err & ~clear[16]) | out.cmd_err;
        for (int p = 0; p < 4; p++) begin
          if (in.clip_event[p] && clip_count[p] != 16'hFFFF) clip_count[p]++;
        end
      end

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
            agc_shift = merged[4:0];
            agc_dwell = merged[31:16];
          end
          12'h068: offset_shift = merged[3:0];
          12'h06C: clip_window = merged[15:0];
          12'h070: soft_scale = merged[7:0];
          12'h074: pi_code = merged[6:0];
          12'h078: for (int p = 0; p < 4; p++) deskew[p] = merged[8*p+:5];
          12'h07C: for (int p = 0; p < 4; p++) lane_map[p] = merged[2*p+:2];
          12'h0C0: begin
            coef_class = merged[18:16];
            coef_pair  = merged[13:12];
            coef_path  = merged[11:10];
            coef_tap   = merged[9:0];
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
            end
          end
        endcase
      end
      acc_req      = next_acc_req;
      read_latched = next_read;
      err_latched  = next_err;
      cycle++;
    endfunction

  endclass

endpackage
