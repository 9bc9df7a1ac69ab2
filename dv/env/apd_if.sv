// =============================================================================
// apd_if.sv : pins of the block for the testbench classes
// =============================================================================

interface apd_if;
  import apd_pkg::*;

  logic                                        clk;
  logic                                        rst_n;
  logic [NUM_PAIRS-1:0][LANES-1:0][ADC_W-1:0]  adc;
  logic [NUM_PAIRS-1:0][LANES-1:0][DAC_W-1:0]  dac;
  logic                                        sym_strobe;
  logic [NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] soft_word;
  logic [NUM_PAIRS-1:0][LANES-1:0][HARD_W-1:0] hard;
  logic                                        soft_valid;
  logic [PI_W-1:0]                             pi_code;
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic [APB_ADDR_W-1:0]                       paddr;
  logic [APB_DATA_W-1:0]                       pwdata;
  logic [3:0]                                  pstrb;
  logic [2:0]                                  pprot;
  logic [APB_DATA_W-1:0]                       prdata;
  logic                                        pready;
  logic                                        pslverr;
endinterface
