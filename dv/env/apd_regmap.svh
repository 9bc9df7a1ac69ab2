// =============================================================================
// apd_regmap.svh : register table of the interface datasheet
// =============================================================================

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
    add(REG_AGC_CTRL,     ACC_RW,   32'hFFFF_001F, 32'h0100_0008, 1);
    add(REG_OFFSET_CTRL,  ACC_RW,   32'h0000_000F, 32'h0000_000A, 1);
    add(REG_CLIP_WINDOW,  ACC_RW,   32'h0000_FFFF, 32'h0000_0040, 1);
    add(REG_SOFT_SCALE,   ACC_RW,   32'h0000_00FF, 32'h0000_0040, 1);
    add(REG_PI_CODE,      ACC_RW,   32'h0000_007F, 32'h0,        1);
    add(REG_DESKEW,       ACC_RW,   32'h1F1F_1F1F, 32'h0,        1);
    add(REG_LANE_MAP,     ACC_RW,   32'h0000_00FF, 32'h0000_00E4, 1);
    add(REG_STATUS,       ACC_W1C,  32'h0001_3F0F, 32'h0,        1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      add(REG_CLIP_COUNT + 4 * p, ACC_RO, 32'h0, 32'h0,          1);
      add(REG_GAIN + 4 * p,       ACC_RO, 32'h0, 32'h0000_0800,  1);
      add(REG_OFFSET + 4 * p,     ACC_RO, 32'h0, 32'h0,          0);
    end
    add(REG_COEF_ADDR,    ACC_RW,   32'h0007_3FFF, 32'h0,        1);
    add(REG_COEF_DATA,    ACC_COEF, 32'h0,         32'h0,        0);
    for (int i = 0; i < NUM_PAIRS * DFE_TAPS; i++)
      add(REG_DFE_TAP + 4 * i, ACC_RO, 32'h0,     32'h0,        1);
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
