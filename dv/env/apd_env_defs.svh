// =============================================================================
// apd_env_defs.svh : testbench constants and register map
// =============================================================================

// =============================================================================
// Register map
// =============================================================================
localparam int unsigned REG_ID           = 32'h000;
localparam int unsigned REG_CTRL         = 32'h004;
localparam int unsigned REG_STATE        = 32'h008;
localparam int unsigned REG_CMD          = 32'h00C;
localparam int unsigned REG_SCHED_CTRL   = 32'h010;
localparam int unsigned REG_SCHED_SYMBOL = 32'h014;
localparam int unsigned REG_SYMBOL_COUNT = 32'h018;
localparam int unsigned REG_DWELL        = 32'h020;
localparam int unsigned REG_STEP         = 32'h040;
localparam int unsigned REG_GAIN_INIT    = 32'h060;
localparam int unsigned REG_AGC_CTRL     = 32'h064;
localparam int unsigned REG_OFFSET_CTRL  = 32'h068;
localparam int unsigned REG_CLIP_WINDOW  = 32'h06C;
localparam int unsigned REG_SOFT_SCALE   = 32'h070;
localparam int unsigned REG_PI_CODE      = 32'h074;
localparam int unsigned REG_DESKEW       = 32'h078;
localparam int unsigned REG_LANE_MAP     = 32'h07C;
localparam int unsigned REG_STATUS       = 32'h080;
localparam int unsigned REG_CLIP_COUNT   = 32'h084;
localparam int unsigned REG_GAIN         = 32'h0A0;
localparam int unsigned REG_OFFSET       = 32'h0B0;
localparam int unsigned REG_COEF_ADDR    = 32'h0C0;
localparam int unsigned REG_COEF_DATA    = 32'h0C4;
localparam int unsigned REG_DFE_TAP      = 32'h100;
localparam int unsigned REG_TIM_CTRL     = 32'h380;
localparam int unsigned REG_TIM_WALK     = 32'h384;
localparam int unsigned REG_TIM_STEP     = 32'h388;
localparam int unsigned REG_TIM_CODE     = 32'h38C;
localparam int unsigned REG_TIM_PHASE    = 32'h390;
localparam int unsigned REG_TIM_SPLIT    = 32'h394;
localparam int unsigned REG_TIM_INTEG    = 32'h398;
localparam int unsigned REG_TIM_STATUS   = 32'h39C;
localparam int unsigned REG_TIM_REF      = 32'h3A0;

localparam int unsigned ID_VALUE         = 32'h4150_0100;

localparam int unsigned CTRL_SOFT_RST    = 32'h0000_0001;
localparam int unsigned CTRL_FREEZE      = 32'h0000_0002;
localparam int          CTRL_MODE_LSB    = 2;
localparam int unsigned CMD_GO           = 32'h8000_0000;
localparam int unsigned SCHED_ARMED      = 32'h8000_0000;
localparam int          STATUS_SAT_LSB   = 8;
localparam int unsigned STATUS_CMD_ERR   = 32'h0001_0000;
localparam int unsigned STATE_FLUSH      = 32'h0000_0100;
localparam int unsigned CTRL_MASTER      = 32'h0000_0010;
localparam int unsigned TIM_ENABLE       = 32'h0000_0001;
localparam int unsigned TIM_FREEZE       = 32'h0000_0002;
localparam int unsigned TIM_INVERT       = 32'h0000_0004;
localparam int unsigned TIM_PAIRS_ALL    = 32'h0000_00F0;
localparam int          TIM_KP_LSB       = 8;
localparam int          TIM_KI_LSB       = 16;
localparam int unsigned TIM_CTRL_RESET_VALUE = 32'h000A_02F0;
localparam int          AGC_RESTART_LSB  = 5;
localparam int          AGC_DWELL_LSB    = 16;
localparam int          AGC_RESTART_RESET = 768;
localparam int unsigned AGC_CTRL_RESET_VALUE = 32'h0100_6008;
localparam int unsigned TIM_WALK_RESET_VALUE = 32'h0010_0001;
localparam int unsigned TIM_STEP_UP      = 32'h0000_0001;
localparam int unsigned TIM_STEP_DOWN    = 32'h0000_0002;
localparam int          TIM_SPLIT_FRACTION_LSB = 8;
localparam int          TIM_SPLIT_SUB_LSB      = 16;
localparam int          TIM_REF_BITS           = 20;
localparam int          TIM_SUB_PER_CODE       = 16;

// access kinds of the register table
typedef enum int {ACC_RO, ACC_RW, ACC_W1C, ACC_COEF, ACC_NONE} reg_access_e;

// one register of the map: address, access, writable mask, reset value
typedef struct {
  int unsigned addr;
  reg_access_e access;
  int unsigned mask;
  int unsigned reset;
  bit          reset_known;
} reg_desc_t;

// =============================================================================
// Stimulus scaling
// =============================================================================
// Training PAM2 of the local transmitter sits at +-320 DAC codes (8 units of
// 40 codes). The regressor quantizer has its bin centres at odd multiples of
// 64 codes, so +-320 lands exactly on the codes +-5 and the LMS regressor
// carries no bias.
localparam int    DAC_CODES_PER_UNIT = 40;
localparam int    PAM2_UNITS         = 8;
localparam int    DAC_DATA_PEAK      = 384;
localparam int    DAC_MAX            = 511;
localparam int    DAC_MIN            = -512;
localparam int    ADC_RAIL_HIGH      = 511;
localparam int    ADC_RAIL_LOW       = -512;

// far-end cursor at the ADC, in codes per unit, set by the AFE gain
localparam real   FAR_CURSOR_CODES   = 6.0;
// far-end pulse response: precursors ahead of the cursor and total length
localparam int    FAR_PRE            = 3;
localparam int    FAR_LEN            = 32;

// =============================================================================
// PRBS of the training pattern
// =============================================================================
// The master sends PRBS_M (x^15 + x^14 + 1) and the slave PRBS_S
// (x^15 + x^14 + x^10 + x^5 + 1). The four far-end lanes start 4096 symbols
// apart (six steps stay below the period, so the seven relative lane offsets
// that the link monitor tests are all distinct), the local lanes 2048 symbols
// further on, so every pair of lanes of one end differs by at least 2048
// symbols modulo the period. The two ends start at a relative time drawn by
// the channel.
localparam int    PRBS_ORDER         = 15;
localparam int    PRBS_PERIOD        = 32767;
localparam int    PRBS_LANE_STEP     = 4096;
localparam int    PRBS_NEAR_OFFSET   = 2048;

// =============================================================================
// THP and data symbols
// =============================================================================
localparam int    PAM16_MAX          = 15;
localparam real   THP_MODULO         = 32.0;
localparam real   DFE_TAP_SCALE      = 2048.0;

// data-mode symbols are compared after this many symbols of the new mode
localparam int    DATA_GUARD_SYMBOLS = 512;
