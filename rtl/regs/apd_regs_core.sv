// =============================================================================
// apd_regs_core.sv : Apus-DSP control and status registers, read decode
// =============================================================================

module apd_regs_core
  import apd_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // bus side, decoded here
    input  logic       [  APB_ADDR_W-3:0]                 i_index,
    input  logic                                          i_aligned,
    input  logic                                          i_write,
    input  logic       [  APB_DATA_W-1:0]                 i_pwdata,
    input  logic       [APB_DATA_W/8-1:0]                 i_pstrb,
    output logic       [  APB_DATA_W-1:0]                 o_read_word,
    output logic                                          o_mapped,
    output logic                                          o_read_only,
    output logic                                          o_is_coef_data,
    // read words of the other register files, zero where not mapped
    input  logic       [  APB_DATA_W-1:0]                 i_sub_read_word,
    input  logic                                          i_sub_mapped,
    input  logic                                          i_sub_read_only,
    // W1C clears of the STATUS bits kept by the other register files
    output logic       [   NUM_PAIRS-1:0]                 o_ref_loss_clear,
    output logic                                          o_ready_timeout_clear,
    // configuration
    output logic                                          o_soft_rst,
    output logic                                          o_freeze,
    output logic       [             1:0]                 o_mode_req,
    output logic                                          o_master,
    output logic                                          o_cmd_go,
    output logic       [             2:0]                 o_cmd_target,
    output logic                                          o_sched_armed,
    output logic       [             2:0]                 o_sched_target,
    output logic       [            31:0]                 o_sched_symbol,
    output logic       [         ST_DATA:0][15:0]         o_dwell,
    output step_cfg_t  [ NUM_CLASSES-1:0]                 o_step_cfg,
    output gain_t                                         o_gain_init,
    output logic       [     SHIFT_W-1:0]                 o_agc_shift,
    output logic       [            15:0]                 o_agc_dwell,
    output logic       [AGC_RESTART_W-1:0]                o_agc_restart,
    output logic       [             3:0]                 o_offset_shift,
    output logic       [            15:0]                 o_clip_window,
    output logic       [             7:0]                 o_soft_scale,
    output logic       [        PI_W-1:0]                 o_pi_code,
    output logic                                          o_pi_code_load,
    output logic       [        PI_W-1:0]                 o_pi_code_next,
    output logic       [   NUM_PAIRS-1:0][DESKEW_W-1:0]   o_deskew,
    output logic       [   NUM_PAIRS-1:0][         1:0]   o_lane_map,
    output coef_addr_t                                    o_coef_addr,
    // sequencer handshake
    input  logic                                          i_cmd_taken,
    input  logic                                          i_sched_taken,
    // status
    input  train_state_e                                  i_state,
    input  logic       [             1:0]                 i_mode_active,
    input  logic                                          i_flush,
    input  logic       [            31:0]                 i_symbol_count,
    input  logic       [   NUM_PAIRS-1:0]                 i_clip_event,
    input  logic       [ NUM_CLASSES-1:0]                 i_sat_event,
    input  logic                                          i_cmd_err,
    input  gain_t      [   NUM_PAIRS-1:0]                 i_gain,
    input  offset_t    [   NUM_PAIRS-1:0]                 i_offset,
    input  logic       [   NUM_PAIRS-1:0][DFE_TAPS-1:0][DFE_COEF_W-1:0] i_dfe_taps,
    input  logic       [   NUM_PAIRS-1:0]                 i_ref_lock,
    input  logic                                          i_ready,
    input  logic                                          i_ready_timeout_status,
    // training reference registers
    input  logic       [            31:0]                 i_ref_ctrl_word,
    input  logic       [   NUM_PAIRS-1:0]                 i_ref_loss_status,
    output logic                                          o_ref_ctrl_write,
    // values found by the link monitor and restored by the save store
    input  logic                                          i_mon_apply,
    input  logic       [   NUM_PAIRS-1:0][DESKEW_W-1:0]   i_mon_apply_deskew,
    input  logic       [   NUM_PAIRS-1:0][         1:0]   i_mon_apply_lane_map,
    input  logic                                          i_hdr_apply,
    input  logic       [        PI_W-1:0]                 i_hdr_pi_code,
    input  logic       [   NUM_PAIRS-1:0][DESKEW_W-1:0]   i_hdr_deskew,
    input  logic       [   NUM_PAIRS-1:0][         1:0]   i_hdr_lane_map
);

  // ===========================================================================
  // Register map (word i_index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_ID           = INDEX_W'('h000 >> 2);
  localparam logic [INDEX_W-1:0] IDX_CTRL         = INDEX_W'('h004 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STATE        = INDEX_W'('h008 >> 2);
  localparam logic [INDEX_W-1:0] IDX_CMD          = INDEX_W'('h00C >> 2);
  localparam logic [INDEX_W-1:0] IDX_SCHED_CTRL   = INDEX_W'('h010 >> 2);
  localparam logic [INDEX_W-1:0] IDX_SCHED_SYMBOL = INDEX_W'('h014 >> 2);
  localparam logic [INDEX_W-1:0] IDX_SYMBOL_COUNT = INDEX_W'('h018 >> 2);
  localparam logic [INDEX_W-1:0] IDX_DWELL        = INDEX_W'('h020 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STEP         = INDEX_W'('h040 >> 2);
  localparam logic [INDEX_W-1:0] IDX_GAIN_INIT    = INDEX_W'('h060 >> 2);
  localparam logic [INDEX_W-1:0] IDX_AGC_CTRL     = INDEX_W'('h064 >> 2);
  localparam logic [INDEX_W-1:0] IDX_OFFSET_CTRL  = INDEX_W'('h068 >> 2);
  localparam logic [INDEX_W-1:0] IDX_CLIP_WINDOW  = INDEX_W'('h06C >> 2);
  localparam logic [INDEX_W-1:0] IDX_SOFT_SCALE   = INDEX_W'('h070 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PI_CODE      = INDEX_W'('h074 >> 2);
  localparam logic [INDEX_W-1:0] IDX_DESKEW       = INDEX_W'('h078 >> 2);
  localparam logic [INDEX_W-1:0] IDX_LANE_MAP     = INDEX_W'('h07C >> 2);
  localparam logic [INDEX_W-1:0] IDX_STATUS       = INDEX_W'('h080 >> 2);
  localparam logic [INDEX_W-1:0] IDX_CLIP_COUNT   = INDEX_W'('h084 >> 2);
  localparam logic [INDEX_W-1:0] IDX_GAIN         = INDEX_W'('h0A0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_OFFSET       = INDEX_W'('h0B0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_COEF_ADDR    = INDEX_W'('h0C0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_COEF_DATA    = INDEX_W'('h0C4 >> 2);
  localparam logic [INDEX_W-1:0] IDX_REF_CTRL     = INDEX_W'('h0D0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_DFE_TAP      = INDEX_W'('h100 >> 2);
  // verilog_format: on

  // verilog_format: off
  localparam int NUM_DWELL    = int'(ST_DATA) + 1;
  localparam int NUM_DFE_REGS = NUM_PAIRS * DFE_TAPS;
  localparam int CLIP_COUNT_W = 16;
  localparam int REF_LOCK_LSB = 16;
  localparam int REF_LOSS_LSB = 20;
  // verilog_format: on

  localparam logic [31:0] ID_VALUE = 32'h4150_0100;

  // verilog_format: off
  localparam int STATE_READY_BIT          = 12;
  localparam int STATUS_READY_TIMEOUT_BIT = 17;
  // verilog_format: on

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // verilog_format: off
  localparam logic [SHIFT_W-1:0]       MU_TRAIN_RESET     = 5'd8;
  localparam logic [SHIFT_W-1:0]       MU_TRACK_RESET     = 5'd12;
  localparam gain_t                    GAIN_INIT_RESET    = 14'h0800;
  localparam logic [SHIFT_W-1:0]       AGC_SHIFT_RESET    = 5'd8;
  localparam logic [15:0]              AGC_DWELL_RESET    = 16'd256;
  localparam logic [AGC_RESTART_W-1:0] AGC_RESTART_RESET  = 11'd768;
  localparam logic [3:0]               OFFSET_SHIFT_RESET = 4'd10;
  localparam logic [15:0]              CLIP_WINDOW_RESET  = 16'd64;
  localparam logic [7:0]               SOFT_SCALE_RESET   = 8'd64;
  localparam logic [7:0]               LANE_MAP_RESET     = 8'hE4;
  // verilog_format: on

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                                           soft_rst_r;
  logic                                           freeze_r;
  logic       [            1:0]                   mode_r;
  logic                                           master_r;
  logic       [            2:0]                   cmd_target_r;
  logic                                           cmd_go_r;
  logic       [            2:0]                   sched_target_r;
  logic                                           sched_armed_r;
  logic       [           31:0]                   sched_symbol_r;
  logic       [  NUM_DWELL-1:0][            15:0] dwell_r;
  step_cfg_t  [NUM_CLASSES-1:0]                   step_r;
  gain_t                                          gain_init_r;
  logic       [    SHIFT_W-1:0]                   agc_shift_r;
  logic       [           15:0]                   agc_dwell_r;
  logic       [AGC_RESTART_W-1:0]                 agc_restart_r;
  logic       [            3:0]                   offset_shift_r;
  logic       [           15:0]                   clip_window_r;
  logic       [            7:0]                   soft_scale_r;
  logic       [       PI_W-1:0]                   pi_code_r;
  logic       [  NUM_PAIRS-1:0][    DESKEW_W-1:0] deskew_r;
  logic       [  NUM_PAIRS-1:0][             1:0] lane_map_r;
  logic       [  NUM_PAIRS-1:0]                   clip_status_r;
  logic       [NUM_CLASSES-1:0]                   sat_status_r;
  logic                                           cmd_err_status_r;
  logic       [  NUM_PAIRS-1:0][CLIP_COUNT_W-1:0] clip_count_r;
  coef_addr_t                                     coef_addr_r;

  logic                                           soft_rst_nxt;
  logic                                           freeze_nxt;
  logic       [            1:0]                   mode_nxt;
  logic                                           master_nxt;
  logic       [            2:0]                   cmd_target_nxt;
  logic                                           cmd_go_nxt;
  logic       [            2:0]                   sched_target_nxt;
  logic                                           sched_armed_nxt;
  logic       [           31:0]                   sched_symbol_nxt;
  logic       [  NUM_DWELL-1:0][            15:0] dwell_nxt;
  step_cfg_t  [NUM_CLASSES-1:0]                   step_nxt;
  gain_t                                          gain_init_nxt;
  logic       [    SHIFT_W-1:0]                   agc_shift_nxt;
  logic       [           15:0]                   agc_dwell_nxt;
  logic       [AGC_RESTART_W-1:0]                 agc_restart_nxt;
  logic       [            3:0]                   offset_shift_nxt;
  logic       [           15:0]                   clip_window_nxt;
  logic       [            7:0]                   soft_scale_nxt;
  logic       [       PI_W-1:0]                   pi_code_nxt;
  logic       [  NUM_PAIRS-1:0][    DESKEW_W-1:0] deskew_nxt;
  logic       [  NUM_PAIRS-1:0][             1:0] lane_map_nxt;
  logic       [  NUM_PAIRS-1:0]                   clip_status_nxt;
  logic       [NUM_CLASSES-1:0]                   sat_status_nxt;
  logic                                           cmd_err_status_nxt;
  logic       [  NUM_PAIRS-1:0][CLIP_COUNT_W-1:0] clip_count_nxt;
  coef_addr_t                                     coef_addr_nxt;

  // ===========================================================================
  // Register words as seen on the bus
  // ===========================================================================
  logic       [           31:0]                   ctrl_word;
  logic       [           31:0]                   cmd_word;
  logic       [           31:0]                   sched_ctrl_word;
  logic       [NUM_CLASSES-1:0][            31:0] step_word;
  logic       [           31:0]                   agc_ctrl_word;
  logic       [           31:0]                   deskew_word;
  logic       [           31:0]                   status_word;
  logic       [           31:0]                   coef_addr_word;

  always_comb begin
    ctrl_word       = {27'd0, master_r, mode_r, freeze_r, soft_rst_r};
    cmd_word        = {cmd_go_r, 28'd0, cmd_target_r};
    sched_ctrl_word = {sched_armed_r, 28'd0, sched_target_r};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      step_word[c] = {11'd0, step_r[c].leak, 3'd0, step_r[c].mu_track, 3'd0, step_r[c].mu_train};
    end
    agc_ctrl_word = {agc_dwell_r, agc_restart_r, agc_shift_r};
    for (int p = 0; p < NUM_PAIRS; p++) begin
      deskew_word[8*p+:8] = {3'd0, deskew_r[p]};
    end
    status_word = {15'd0, cmd_err_status_r, 2'd0, sat_status_r, 4'd0, clip_status_r};
    coef_addr_word = {
      13'd0, coef_addr_r.cls, 2'd0, coef_addr_r.pair, coef_addr_r.path, coef_addr_r.tap
    };
    status_word[REF_LOSS_LSB+:NUM_PAIRS] = i_ref_loss_status;
  end

  // ===========================================================================
  // Flush status
  // ===========================================================================
  // The cadence raises its flush one clock after a hard reset ends, so STATE
  // would show a running silent block in the first clock out of reset.
  logic reset_exit_r;
  logic flush_status;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_exit_r <= 1'b1;
    else reset_exit_r <= 1'b0;
  end

  assign flush_status = i_flush || reset_exit_r;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [5:0]  dfe_index;
  logic [31:0] read_word;
  logic        mapped;
  logic        read_only;
  logic        is_coef_data;

  assign dfe_index = 6'(i_index - IDX_DFE_TAP);

  always_comb begin
    read_word    = '0;
    mapped       = i_aligned;
    read_only    = 1'b0;
    is_coef_data = 1'b0;
    case (i_index) inside
      IDX_ID: begin
        read_word = ID_VALUE;
        read_only = 1'b1;
      end
      IDX_CTRL:         read_word = ctrl_word;
      IDX_STATE: begin
        read_word = {23'd0, flush_status, 2'd0, i_mode_active, 1'b0, i_state};
        read_only = 1'b1;
        read_word[REF_LOCK_LSB+:NUM_PAIRS] = i_ref_lock;
      end
      IDX_CMD:          read_word = cmd_word;
      IDX_SCHED_CTRL:   read_word = sched_ctrl_word;
      IDX_SCHED_SYMBOL: read_word = sched_symbol_r;
      IDX_SYMBOL_COUNT: begin
        read_word = i_symbol_count;
        read_only = 1'b1;
      end
      [IDX_DWELL : IDX_DWELL + INDEX_W'(NUM_DWELL - 1)]: begin
        read_word = {16'd0, dwell_r[3'(i_index-IDX_DWELL)]};
      end
      [IDX_STEP : IDX_STEP + INDEX_W'(NUM_CLASSES - 1)]: begin
        read_word = step_word[3'(i_index-IDX_STEP)];
      end
      IDX_GAIN_INIT:    read_word = 32'(gain_init_r);
      IDX_AGC_CTRL:     read_word = agc_ctrl_word;
      IDX_OFFSET_CTRL:  read_word = 32'(offset_shift_r);
      IDX_CLIP_WINDOW:  read_word = 32'(clip_window_r);
      IDX_SOFT_SCALE:   read_word = 32'(soft_scale_r);
      IDX_PI_CODE:      read_word = 32'(pi_code_r);
      IDX_DESKEW:       read_word = deskew_word;
      IDX_LANE_MAP:     read_word = {24'd0, lane_map_r};
      IDX_STATUS:       read_word = status_word;
      [IDX_CLIP_COUNT : IDX_CLIP_COUNT + INDEX_W'(NUM_PAIRS - 1)]: begin
        read_word = 32'(clip_count_r[2'(i_index-IDX_CLIP_COUNT)]);
        read_only = 1'b1;
      end
      [IDX_GAIN : IDX_GAIN + INDEX_W'(NUM_PAIRS - 1)]: begin
        read_word = 32'(i_gain[2'(i_index-IDX_GAIN)]);
        read_only = 1'b1;
      end
      [IDX_OFFSET : IDX_OFFSET + INDEX_W'(NUM_PAIRS - 1)]: begin
        read_word = 32'(signed'(i_offset[2'(i_index-IDX_OFFSET)]));
        read_only = 1'b1;
      end
      IDX_COEF_ADDR:    read_word = coef_addr_word;
      IDX_COEF_DATA:    is_coef_data = 1'b1;
      IDX_REF_CTRL:     read_word = i_ref_ctrl_word;
      [IDX_DFE_TAP : IDX_DFE_TAP + INDEX_W'(NUM_DFE_REGS - 1)]: begin
        read_word = 32'(signed'(i_dfe_taps[dfe_index[5:4]][dfe_index[3:0]]));
        read_only = 1'b1;
      end
      default: begin
        read_word = i_sub_read_word;
        mapped    = i_aligned & i_sub_mapped;
        read_only = i_sub_read_only;
      end
    endcase

    // readiness bits of STATE and STATUS
    if (i_index == IDX_STATE) read_word[STATE_READY_BIT] = i_ready;
    if (i_index == IDX_STATUS) read_word[STATUS_READY_TIMEOUT_BIT] = i_ready_timeout_status;
  end

  assign o_read_word    = read_word;
  assign o_mapped       = mapped;
  assign o_read_only    = read_only;
  assign o_is_coef_data = is_coef_data;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [           31:0] byte_mask;
  // reserved STATUS bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [           31:0] clear_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  NUM_PAIRS-1:0] clear_clip;
  logic [NUM_CLASSES-1:0] clear_sat;
  logic                   clear_cmd_err;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                        input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  assign clear_word    = (i_write && (i_index == IDX_STATUS)) ? (i_pwdata & byte_mask) : '0;
  assign clear_clip    = clear_word[NUM_PAIRS-1:0];
  assign clear_sat     = clear_word[8+:NUM_CLASSES];
  assign clear_cmd_err = clear_word[16];

  always_comb begin
    logic [31:0] word;

    soft_rst_nxt     = soft_rst_r;
    freeze_nxt       = freeze_r;
    mode_nxt         = mode_r;
    master_nxt       = master_r;
    cmd_target_nxt   = cmd_target_r;
    cmd_go_nxt       = cmd_go_r & ~i_cmd_taken;
    sched_target_nxt = sched_target_r;
    sched_armed_nxt  = sched_armed_r & ~i_sched_taken;
    sched_symbol_nxt = sched_symbol_r;
    dwell_nxt        = dwell_r;
    step_nxt         = step_r;
    gain_init_nxt    = gain_init_r;
    agc_shift_nxt    = agc_shift_r;
    agc_dwell_nxt    = agc_dwell_r;
    agc_restart_nxt  = agc_restart_r;
    offset_shift_nxt = offset_shift_r;
    clip_window_nxt  = clip_window_r;
    soft_scale_nxt   = soft_scale_r;
    pi_code_nxt      = pi_code_r;
    deskew_nxt       = deskew_r;
    lane_map_nxt     = lane_map_r;
    coef_addr_nxt    = coef_addr_r;
    word             = '0;

    if (i_write) begin
      unique case (i_index) inside
        IDX_CTRL: begin
          word         = merge(ctrl_word, i_pwdata, byte_mask);
          soft_rst_nxt = word[0];
          freeze_nxt   = word[1];
          mode_nxt     = word[3:2];
          master_nxt   = word[4];
        end
        // GO and ARMED follow their own byte, so a write that leaves byte 3
        // alone does not bring back a command taken in the same cycle
        IDX_CMD: begin
          word           = merge(cmd_word, i_pwdata, byte_mask);
          cmd_target_nxt = word[2:0];
          if (i_pstrb[3]) cmd_go_nxt = i_pwdata[31];
        end
        IDX_SCHED_CTRL: begin
          word             = merge(sched_ctrl_word, i_pwdata, byte_mask);
          sched_target_nxt = word[2:0];
          if (i_pstrb[3]) sched_armed_nxt = i_pwdata[31];
        end
        IDX_SCHED_SYMBOL: sched_symbol_nxt = merge(sched_symbol_r, i_pwdata, byte_mask);
        [IDX_DWELL : IDX_DWELL + INDEX_W'(NUM_DWELL - 1)]: begin
          word = merge(32'(dwell_r[3'(i_index-IDX_DWELL)]), i_pwdata, byte_mask);
          dwell_nxt[3'(i_index-IDX_DWELL)] = word[15:0];
        end
        [IDX_STEP : IDX_STEP + INDEX_W'(NUM_CLASSES - 1)]: begin
          word = merge(step_word[3'(i_index-IDX_STEP)], i_pwdata, byte_mask);
          step_nxt[3'(i_index-IDX_STEP)].mu_train = word[4:0];
          step_nxt[3'(i_index-IDX_STEP)].mu_track = word[12:8];
          step_nxt[3'(i_index-IDX_STEP)].leak = word[20:16];
        end
        IDX_GAIN_INIT: begin
          word          = merge(32'(gain_init_r), i_pwdata, byte_mask);
          gain_init_nxt = word[GAIN_W-1:0];
        end
        IDX_AGC_CTRL: begin
          word            = merge(agc_ctrl_word, i_pwdata, byte_mask);
          agc_shift_nxt   = word[4:0];
          agc_restart_nxt = word[15:5];
          agc_dwell_nxt   = word[31:16];
        end
        IDX_OFFSET_CTRL: begin
          word             = merge(32'(offset_shift_r), i_pwdata, byte_mask);
          offset_shift_nxt = word[3:0];
        end
        IDX_CLIP_WINDOW: begin
          word            = merge(32'(clip_window_r), i_pwdata, byte_mask);
          clip_window_nxt = word[15:0];
        end
        IDX_SOFT_SCALE: begin
          word           = merge(32'(soft_scale_r), i_pwdata, byte_mask);
          soft_scale_nxt = word[7:0];
        end
        IDX_PI_CODE: begin
          word        = merge(32'(pi_code_r), i_pwdata, byte_mask);
          pi_code_nxt = word[PI_W-1:0];
        end
        IDX_DESKEW: begin
          word = merge(deskew_word, i_pwdata, byte_mask);
          for (int p = 0; p < NUM_PAIRS; p++) begin
            deskew_nxt[p] = word[8*p+:DESKEW_W];
          end
        end
        IDX_LANE_MAP: begin
          word         = merge({24'd0, lane_map_r}, i_pwdata, byte_mask);
          lane_map_nxt = word[7:0];
        end
        IDX_COEF_ADDR: begin
          word               = merge(coef_addr_word, i_pwdata, byte_mask);
          coef_addr_nxt.cls  = word[18:16];
          coef_addr_nxt.pair = word[13:12];
          coef_addr_nxt.path = word[11:10];
          coef_addr_nxt.tap  = word[9:0];
        end
        default:          ;
      endcase
    end

    // the monitor's found values replace a write in the same cycle, and a
    // restored header replaces both
    if (i_mon_apply) begin
      deskew_nxt   = i_mon_apply_deskew;
      lane_map_nxt = i_mon_apply_lane_map;
    end
    if (i_hdr_apply) begin
      pi_code_nxt  = i_hdr_pi_code;
      deskew_nxt   = i_hdr_deskew;
      lane_map_nxt = i_hdr_lane_map;
    end
  end

  assign o_ref_loss_clear      = clear_word[REF_LOSS_LSB+:NUM_PAIRS];
  assign o_ready_timeout_clear = clear_word[STATUS_READY_TIMEOUT_BIT];
  assign o_ref_ctrl_write      = i_write && (i_index == IDX_REF_CTRL);

  // ===========================================================================
  // Status and clip counters
  // ===========================================================================
  // a hardware set wins over a W1C clear in the same cycle, and the soft reset
  // clears both
  always_comb begin
    if (soft_rst_r) begin
      clip_status_nxt    = '0;
      sat_status_nxt     = '0;
      cmd_err_status_nxt = 1'b0;
      clip_count_nxt     = '0;
    end else begin
      clip_status_nxt    = (clip_status_r & ~clear_clip) | i_clip_event;
      sat_status_nxt     = (sat_status_r & ~clear_sat) | i_sat_event;
      cmd_err_status_nxt = (cmd_err_status_r & ~clear_cmd_err) | i_cmd_err;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        clip_count_nxt[p] = clip_count_r[p];
        if (i_clip_event[p] && (clip_count_r[p] != '1)) begin
          clip_count_nxt[p] = clip_count_r[p] + CLIP_COUNT_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_rst_r     <= 1'b0;
      freeze_r       <= 1'b0;
      mode_r         <= 2'd0;
      master_r       <= 1'b0;
      cmd_target_r   <= 3'd0;
      cmd_go_r       <= 1'b0;
      sched_target_r <= 3'd0;
      sched_armed_r  <= 1'b0;
      sched_symbol_r <= '0;
      dwell_r        <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        step_r[c].mu_train <= MU_TRAIN_RESET;
        step_r[c].mu_track <= MU_TRACK_RESET;
        step_r[c].leak     <= '0;
      end
      gain_init_r      <= GAIN_INIT_RESET;
      agc_shift_r      <= AGC_SHIFT_RESET;
      agc_dwell_r      <= AGC_DWELL_RESET;
      agc_restart_r    <= AGC_RESTART_RESET;
      offset_shift_r   <= OFFSET_SHIFT_RESET;
      clip_window_r    <= CLIP_WINDOW_RESET;
      soft_scale_r     <= SOFT_SCALE_RESET;
      pi_code_r        <= '0;
      deskew_r         <= '0;
      lane_map_r       <= LANE_MAP_RESET;
      clip_status_r    <= '0;
      sat_status_r     <= '0;
      cmd_err_status_r <= 1'b0;
      clip_count_r     <= '0;
      coef_addr_r      <= '0;
    end else begin
      soft_rst_r       <= soft_rst_nxt;
      freeze_r         <= freeze_nxt;
      mode_r           <= mode_nxt;
      master_r         <= master_nxt;
      cmd_target_r     <= cmd_target_nxt;
      cmd_go_r         <= cmd_go_nxt;
      sched_target_r   <= sched_target_nxt;
      sched_armed_r    <= sched_armed_nxt;
      sched_symbol_r   <= sched_symbol_nxt;
      dwell_r          <= dwell_nxt;
      step_r           <= step_nxt;
      gain_init_r      <= gain_init_nxt;
      agc_shift_r      <= agc_shift_nxt;
      agc_dwell_r      <= agc_dwell_nxt;
      agc_restart_r    <= agc_restart_nxt;
      offset_shift_r   <= offset_shift_nxt;
      clip_window_r    <= clip_window_nxt;
      soft_scale_r     <= soft_scale_nxt;
      pi_code_r        <= pi_code_nxt;
      deskew_r         <= deskew_nxt;
      lane_map_r       <= lane_map_nxt;
      clip_status_r    <= clip_status_nxt;
      sat_status_r     <= sat_status_nxt;
      cmd_err_status_r <= cmd_err_status_nxt;
      clip_count_r     <= clip_count_nxt;
      coef_addr_r      <= coef_addr_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_soft_rst     = soft_rst_r;
  assign o_freeze       = freeze_r;
  assign o_mode_req     = mode_r;
  assign o_master       = master_r;
  assign o_cmd_go       = cmd_go_r;
  assign o_cmd_target   = cmd_target_r;
  assign o_sched_armed  = sched_armed_r;
  assign o_sched_target = sched_target_r;
  assign o_sched_symbol = sched_symbol_r;
  assign o_dwell        = dwell_r;
  assign o_step_cfg     = step_r;
  assign o_gain_init    = gain_init_r;
  assign o_agc_shift    = agc_shift_r;
  assign o_agc_dwell    = agc_dwell_r;
  assign o_agc_restart  = agc_restart_r;
  assign o_offset_shift = offset_shift_r;
  assign o_clip_window  = clip_window_r;
  assign o_soft_scale   = soft_scale_r;
  assign o_pi_code      = pi_code_r;
  assign o_pi_code_load = i_write && (i_index == IDX_PI_CODE);
  assign o_pi_code_next = pi_code_nxt;
  assign o_deskew       = deskew_r;
  assign o_lane_map     = lane_map_r;
  assign o_coef_addr    = coef_addr_r;

endmodule
