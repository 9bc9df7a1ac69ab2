// =============================================================================
// apd_model_pkg.sv : reference models of the Apus-DSP receive block
// =============================================================================

package apd_model_pkg;
  // testbench code stays out of the coverage figures
  // verilator coverage_off

  import apd_pkg::*;

  `include "apd_model_util.svh"
  `include "apd_model_window.svh"
  `include "apd_model_placer.svh"
  `include "apd_model_fext.svh"
  `include "apd_model_mon.svh"
  `include "apd_model_save.svh"
  `include "apd_model_ctrl.svh"
  `include "apd_model_timing.svh"
  `include "apd_model_fixed.svh"
  `include "apd_model_real.svh"

endpackage
