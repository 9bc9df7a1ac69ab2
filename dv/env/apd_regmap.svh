// =============================================================================
// apd_regmap.svh : register table of the interface datasheet
// =============================================================================

// =============================================================================
// Window and placer registers
// =============================================================================
localparam int unsigned REG_PLACER_CTRL   = 32'h200;
localparam int unsigned REG_PLACER_THRESH = 32'h204;
localparam int unsigned REG_PLACER_KEEP   = 32'h208;
localparam int unsigned REG_PLACER_MISC   = 32'h20C;
localparam int unsigned REG_WIN_CMD       = 32'h210;
localparam int unsigned REG_WIN_PAIR      = 32'h240;
localparam int unsigned REG_WIN_STRIDE    = 32'h40;
localparam int unsigned REG_WIN_CTRL_OFS  = 32'h14;
localparam int unsigned REG_WIN_STATUS_OFS = 32'h18;
localparam int unsigned REG_PLACER_BIN_OFS = 32'h20;

localparam int unsigned PLACER_CTRL_RESET = 32'h4008_2000;
localparam int unsigned PLACER_ENABLE     = 32'h0000_0001;
localparam int unsigned WIN_CMD_GO        = 32'h8000_0000;
localparam int          WIN_CMD_PAIR_LSB  = 8;
localparam int          WIN_CMD_SRC_LSB   = 4;
localparam int          WIN_CMD_OP_LSB    = 12;
localparam int          WIN_SETTLING_LSB  = 16;
localparam int unsigned WIN_MOVE_BUSY     = 32'h0100_0000;
localparam int          WIN_VICTIM_LSB    = 28;
localparam int          WIN_SHADOW_LSB    = 8;
localparam int unsigned WIN_CMD_ERR       = 32'h0000_0001;
localparam int unsigned WIN_MOVE_CANCEL   = 32'h0000_0002;
localparam int          WIN_MOVE_COUNT_LSB = 16;
localparam int          WIN_TAP_STRIDE_ENV = 32;

// =============================================================================
// FEXT register
// =============================================================================
localparam int unsigned REG_FEXT_CTRL     = 32'h214;
localparam int unsigned FEXT_CTRL_RESET   = 32'h0000_0100;
localparam int unsigned FEXT_CTRL_MASK    = 32'h0000_FFFF;

// =============================================================================
// Link monitor registers
// =============================================================================
localparam int unsigned REG_MON_CTRL      = 32'h220;
localparam int unsigned REG_MON_REF       = 32'h224;
localparam int unsigned REG_MON_STATUS    = 32'h228;
localparam int unsigned REG_MON_LANES     = 32'h22C;
localparam int unsigned REG_MON_SKEW      = 32'h230;
localparam int unsigned REG_MON_MSE       = 32'h340;
localparam int unsigned REG_MON_MARGIN    = 32'h344;
localparam int unsigned REG_MON_STRIDE    = 32'h8;

localparam int unsigned MON_CTRL_RESET_ENV = 32'h0040_A20A;
localparam int unsigned MON_CTRL_MASK_ENV  = 32'hFFFF_F31F;
localparam int unsigned MON_REF_RESET_ENV  = 32'd11115;
localparam int unsigned MON_AUTO          = 32'h0000_0100;
localparam int unsigned MON_DETECT        = 32'h0000_0200;
localparam int          MON_DET_W_LSB_ENV = 12;
localparam int          MON_DET_START_LSB_ENV = 16;
localparam int unsigned MON_DONE          = 32'h01;
localparam int unsigned MON_SKEW_ERR      = 32'h02;
localparam int unsigned MON_LANE_ERR      = 32'h04;
localparam int unsigned MON_APPLIED       = 32'h08;
localparam int unsigned MON_BUSY          = 32'h10;

// =============================================================================
// Training reference, readiness and canceller gate registers
// =============================================================================
localparam int unsigned REG_REF_CTRL      = 32'h0D0;
localparam int unsigned REG_READY_CTRL    = 32'h0D4;
localparam int unsigned REG_READY_MSE     = 32'h0D8;
localparam int unsigned REG_READY_LIMIT   = 32'h0DC;
localparam int unsigned REG_GATE_CTRL     = 32'h0E0;
localparam int unsigned REG_GATE_MSE      = 32'h0E4;

localparam int unsigned REF_CTRL_RESET    = 32'h4008_0800;
localparam int unsigned REF_CTRL_MASK     = 32'hFFFF_0F01;
localparam int unsigned REF_ENABLE        = 32'h0000_0001;
localparam int          REF_WINDOW_LSB    = 8;
localparam int          REF_LOCK_LEVEL_LSB = 16;
localparam int          REF_LOSS_LEVEL_LSB = 24;
localparam int unsigned READY_CTRL_RESET  = 32'h0040_0000;
localparam int unsigned READY_CTRL_MASK   = 32'hFFFF_0001;
localparam int unsigned READY_ENABLE      = 32'h0000_0001;
localparam int          READY_FRAMES_LSB  = 16;
localparam int unsigned READY_MSE_RESET   = 32'd16384;
localparam int unsigned MSE_LEVEL_MASK    = 32'h000F_FFFF;
localparam int unsigned READY_LIMIT_RESET = 32'h0000_0000;
localparam int unsigned GATE_CTRL_RESET   = 32'h0000_0000;
localparam int unsigned GATE_MSE_RESET    = 32'h000F_FFFF;

localparam int          STATE_READY_BIT   = 12;
localparam int          STATE_REF_LOCK_LSB = 16;
localparam int unsigned STATUS_READY_TIMEOUT = 32'h0002_0000;
localparam int          STATUS_REF_LOSS_LSB  = 20;

// =============================================================================
// Save store registers
// =============================================================================
localparam int unsigned REG_STORE_CMD     = 32'h3C0;
localparam int unsigned REG_RETRAIN_CTRL  = 32'h3C4;
localparam int unsigned REG_STORE_STATUS  = 32'h3C8;
localparam int unsigned REG_STORE_COUNT   = 32'h3CC;
localparam int unsigned REG_STORE_CYCLES  = 32'h3D0;

localparam int unsigned SAVE_GO           = 32'h8000_0000;
localparam int unsigned RETRAIN_CTRL_RESET = 32'h0040_0000;
localparam int          RETRAIN_DWELL_LSB = 16;
localparam int unsigned STORE_BUSY_SAVE   = 32'h0000_0010;
localparam int unsigned STORE_BUSY_RESTORE = 32'h0000_0020;
localparam int unsigned STORE_EMPTY_ERR   = 32'h0000_0100;
localparam int unsigned STORE_SAVE_ABORT  = 32'h0000_0200;
localparam int unsigned STORE_RESTORE_ABORT = 32'h0000_0400;

function automatic int unsigned mon_mse_reg(int pair);
  return REG_MON_MSE + REG_MON_STRIDE * pair;
endfunction

function automatic int unsigned mon_margin_reg(int pair);
  return REG_MON_MARGIN + REG_MON_STRIDE * pair;
endfunction

function automatic int unsigned win_lag_reg(int pair, int engine);
  return REG_WIN_PAIR + REG_WIN_STRIDE * pair + 4 * engine;
endfunction

function automatic int unsigned win_ctrl_reg(int pair);
  return REG_WIN_PAIR + REG_WIN_STRIDE * pair + REG_WIN_CTRL_OFS;
endfunction

function automatic int unsigned win_status_reg(int pair);
  return REG_WIN_PAIR + REG_WIN_STRIDE * pair + REG_WIN_STATUS_OFS;
endfunction

function automatic int unsigned placer_bin_reg(int pair, int index);
  return REG_WIN_PAIR + REG_WIN_STRIDE * pair + REG_PLACER_BIN_OFS + 4 * index;
endfunction

function automatic bit is_win_lag_reg(int unsigned addr);
  return addr >= REG_WIN_PAIR && addr < REG_WIN_PAIR + NUM_PAIRS * REG_WIN_STRIDE &&
         (addr - REG_WIN_PAIR) % REG_WIN_STRIDE < 4 * WIN_ENGINES;
endfunction

class apd_regmap;
  reg_desc_t regs [$];

  function new();
    add(REG_ID,           ACC_RO,   32'h0000_0000, ID_VALUE,     1);
    add(REG_CTRL,         ACC_RW,   32'h0000_001F, 32'h0,        1);
    add(REG_STATE,        ACC_RO,   32'h0000_0000, 32'h0,        0);
    add(REG_CMD,          ACC_RW,   32'h8000_0007, 32'h0,        1);
    add(REG_SCHED_CTRL,   ACC_RW,   32'h8000_0007, 32'h0,        1);
    add(REG_SCHED_SYMBOL, ACC_RW,   32'hFFFF_FFFF, 32'h0,        1);
    add(REG_SYMBOL_COUNT, ACC_RO,   32'h0000_0000, 32'h0,        0);
    for (int s = 0; s < 6; s++)
      add(REG_DWELL + 4 * s, ACC_RW, 32'h0000_FFFF, 32'h0,       1);
    for (int c = 0; c < NUM_CLASSES; c++)
      add(REG_STEP + 4 * c,  ACC_RW, 32'h001F_1F1F, 32'h0000_0C08, 1);
    add(REG_GAIN_INIT,    ACC_RW,   32'h0000_3FFF, 32'h0000_0800, 1);
    add(REG_AGC_CTRL,     ACC_RW,   32'hFFFF_FFFF, AGC_CTRL_RESET_VALUE, 1);
    add(REG_OFFSET_CTRL,  ACC_RW,   32'h0000_000F, 32'h0000_000A, 1);
    add(REG_CLIP_WINDOW,  ACC_RW,   32'h0000_FFFF, 32'h0000_0040, 1);
    add(REG_SOFT_SCALE,   ACC_RW,   32'h0000_00FF, 32'h0000_0040, 1);
    add(REG_PI_CODE,      ACC_RW,   32'h0000_007F, 32'h0,        1);
    add(REG_DESKEW,       ACC_RW,   32'h1F1F_1F1F, 32'h0,        1);
    add(REG_LANE_MAP,     ACC_RW,   32'h0000_00FF, 32'h0000_00E4, 1);
    add(REG_STATUS,       ACC_W1C,  32'h00F3_3F0F, 32'h0,        1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      add(REG_CLIP_COUNT + 4 * p, ACC_RO, 32'h0, 32'h0,          1);
      add(REG_GAIN + 4 * p,       ACC_RO, 32'h0, 32'h0000_0800,  1);
      add(REG_OFFSET + 4 * p,     ACC_RO, 32'h0, 32'h0,          0);
    end
    add(REG_COEF_ADDR,    ACC_RW,   32'h0007_3FFF, 32'h0,        1);
    add(REG_COEF_DATA,    ACC_COEF, 32'h0,         32'h0,        0);
    add(REG_REF_CTRL,     ACC_RW,   REF_CTRL_MASK, REF_CTRL_RESET, 1);
    add(REG_READY_CTRL,   ACC_RW,   READY_CTRL_MASK, READY_CTRL_RESET, 1);
    add(REG_READY_MSE,    ACC_RW,   MSE_LEVEL_MASK, READY_MSE_RESET, 1);
    add(REG_READY_LIMIT,  ACC_RW,   32'h0000_FFFF, READY_LIMIT_RESET, 1);
    add(REG_GATE_CTRL,    ACC_RW,   32'h0000_000F, GATE_CTRL_RESET, 1);
    add(REG_GATE_MSE,     ACC_RW,   MSE_LEVEL_MASK, GATE_MSE_RESET, 1);
    for (int i = 0; i < NUM_PAIRS * DFE_TAPS; i++)
      add(REG_DFE_TAP + 4 * i, ACC_RO, 32'h0,     32'h0,        1);
    add(REG_PLACER_CTRL,  ACC_RW,   32'hFFFF_FF01, PLACER_CTRL_RESET, 1);
    add(REG_PLACER_THRESH, ACC_RW,  32'h00FF_FFFF, 32'h0000_1000, 1);
    add(REG_PLACER_KEEP,  ACC_RW,   32'h0000_FFFF, 32'h0000_0100, 1);
    add(REG_PLACER_MISC,  ACC_RW,   32'h0000_0F0F, 32'h0000_0206, 1);
    add(REG_WIN_CMD,      ACC_RW,   32'h8000_3377, 32'h0,        1);
    add(REG_FEXT_CTRL,    ACC_RW,   FEXT_CTRL_MASK, FEXT_CTRL_RESET, 1);
    add(REG_STORE_CMD,    ACC_RW,   32'h8000_0000, 32'h0,        1);
    add(REG_RETRAIN_CTRL, ACC_RW,   32'hFFFF_0003, RETRAIN_CTRL_RESET, 1);
    add(REG_STORE_STATUS, ACC_W1C,  32'h0000_0700, 32'h0,        1);
    add(REG_STORE_COUNT,  ACC_RO,   32'h0,         32'h0,        1);
    add(REG_STORE_CYCLES, ACC_RO,   32'h0,         32'h0,        1);
    add(REG_MON_CTRL,     ACC_RW,   MON_CTRL_MASK_ENV, MON_CTRL_RESET_ENV, 1);
    add(REG_MON_REF,      ACC_RW,   32'h000F_FFFF, MON_REF_RESET_ENV, 1);
    add(REG_MON_STATUS,   ACC_RO,   32'h0,         32'h0,        1);
    add(REG_MON_LANES,    ACC_RO,   32'h0,         32'h0,        1);
    add(REG_MON_SKEW,     ACC_RO,   32'h0,         32'h0,        1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      add(mon_mse_reg(p),    ACC_RO, 32'h0,       32'h0,        1);
      add(mon_margin_reg(p), ACC_RO, 32'h0,       32'h0,        1);
    end
    add(REG_TIM_CTRL,     ACC_RW,   32'h001F_1FF7, TIM_CTRL_RESET_VALUE, 1);
    add(REG_TIM_WALK,     ACC_RW,   32'hFFFF_FFFF, TIM_WALK_RESET_VALUE, 1);
    add(REG_TIM_STEP,     ACC_RW,   32'h0000_0003, 32'h0,        1);
    add(REG_TIM_CODE,     ACC_RO,   32'h0,         32'h0,        1);
    add(REG_TIM_PHASE,    ACC_RO,   32'h0,         32'h0,        1);
    add(REG_TIM_SPLIT,    ACC_RO,   32'h0,         32'h0,        1);
    add(REG_TIM_INTEG,    ACC_RO,   32'h0,         32'h0,        1);
    add(REG_TIM_STATUS,   ACC_W1C,  32'h0000_0003, 32'h0,        1);
    add(REG_TIM_REF,      ACC_RO,   32'h0,         32'h0,        1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++)
        add(win_lag_reg(p, w), ACC_RW, 32'h0000_03FF, 32'(WIN_LAG_RESET[w]), 1);
      add(win_ctrl_reg(p),   ACC_RW,  32'h0000_001F, WIN_SHADOW_RESET << WIN_SHADOW_LSB, 1);
      add(win_status_reg(p), ACC_W1C, 32'h0000_0003, 32'h0,      1);
      for (int i = 0; i < PLACER_KEPT; i++)
        add(placer_bin_reg(p, i), ACC_RO, 32'h0,   32'h0,        1);
    end
  endfunction

  function void add(int unsigned addr, reg_access_e access, int unsigned mask,
                    int unsigned reset, bit reset_known);
    reg_desc_t desc;
    desc.addr        = addr;
    desc.access      = access;
    desc.mask        = mask;
    desc.reset       = reset;
    desc.reset_known = reset_known;
    regs.push_back(desc);
  endfunction

  function reg_access_e access_of(int unsigned addr);
    foreach (regs[i]) if (regs[i].addr == addr) return regs[i].access;
    return ACC_NONE;
  endfunction

  // PSLVERR of an ordinary access, COEF_DATA excluded
  function bit error_of(int unsigned addr, bit write);
    reg_access_e access;
    access = access_of(addr);
    if (access == ACC_NONE) return 1'b1;
    if (write && access == ACC_RO) return 1'b1;
    return 1'b0;
  endfunction
endclass
