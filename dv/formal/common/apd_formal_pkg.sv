// =============================================================================
// apd_formal_pkg.sv : reference decodes shared by the formal harnesses
// =============================================================================

package apd_formal_pkg;
  import apd_pkg::*;

  // ===========================================================================
  // Coefficient address of COEF_ADDR
  // ===========================================================================
  function automatic logic coef_addr_legal(input coef_addr_t addr, input int echo_taps,
                                           input int next_taps);
    unique case (addr.cls)
      CLASS_ECHO:   return addr.tap < COEF_TAP_W'(echo_taps);
      CLASS_NEXT:   return addr.tap < COEF_TAP_W'(next_taps) && addr.path != 2'd3;
      CLASS_FFE:    return addr.tap < COEF_TAP_W'(FFE_TAPS);
      CLASS_DFE:    return addr.tap != '0 && addr.tap <= COEF_TAP_W'(DFE_TAPS);
      CLASS_WINDOW: return addr.tap[9:5] < 5'(WIN_ENGINES) && addr.tap[4:0] < 5'(WIN_TAPS);
      CLASS_FEXT:   return addr.tap < COEF_TAP_W'(FEXT_TAPS) && addr.path != 2'd3;
      default:      return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Register map of the interface datasheet
  // ===========================================================================
  localparam logic [11:0] OFFSET_COEF_DATA = 12'h0C4;

  typedef struct packed {
    logic mapped;
    logic read_only;
  } reg_kind_t;

  function automatic reg_kind_t reg_kind(input logic [11:0] offset);
    logic [5:0] pair_offset;
    pair_offset = offset[5:0];
    if (offset[1:0] != 2'd0) return '{mapped: 1'b0, read_only: 1'b0};
    // read-only registers
    if (offset == 12'h000 || offset == 12'h008 || offset == 12'h018 ||
        (offset >= 12'h084 && offset <= 12'h090) || (offset >= 12'h0A0 && offset <= 12'h0BC) ||
        (offset >= 12'h100 && offset <= 12'h1FC) || (offset >= 12'h228 && offset <= 12'h230) ||
        (offset >= 12'h340 && offset <= 12'h35C) || (offset >= 12'h38C && offset <= 12'h398) ||
        offset == 12'h3A0 || offset == 12'h3CC || offset == 12'h3D0) begin
      return '{mapped: 1'b1, read_only: 1'b1};
    end
    // placer bins of each pair
    if (offset >= 12'h240 && offset < 12'h340 && pair_offset >= 6'h20 && pair_offset <= 6'h2C) begin
      return '{mapped: 1'b1, read_only: 1'b1};
    end
    // writable registers, W1C included
    if ((offset >= 12'h004 && offset <= 12'h014 && offset != 12'h008) ||
        (offset >= 12'h020 && offset <= 12'h034) || (offset >= 12'h040 && offset <= 12'h054) ||
        (offset >= 12'h060 && offset <= 12'h080) || offset == 12'h0C0 ||
        (offset >= 12'h0D4 && offset <= 12'h0E4) ||
        offset == OFFSET_COEF_DATA || (offset >= 12'h200 && offset <= 12'h214) ||
        offset == 12'h220 || offset == 12'h224 || (offset >= 12'h380 && offset <= 12'h388) ||
        offset == 12'h39C || (offset >= 12'h3C0 && offset <= 12'h3C8) || offset == 12'h0D0) begin
      return '{mapped: 1'b1, read_only: 1'b0};
    end
    // window lags, control and status of each pair
    if (offset >= 12'h240 && offset < 12'h340 && pair_offset <= 6'h18) begin
      return '{mapped: 1'b1, read_only: 1'b0};
    end
    return '{mapped: 1'b0, read_only: 1'b0};
  endfunction
endpackage
