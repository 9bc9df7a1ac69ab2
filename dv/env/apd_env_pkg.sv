// =============================================================================
// apd_env_pkg.sv : top-level testbench classes
// =============================================================================

package apd_env_pkg;
  // testbench code stays out of the coverage figures
  // verilator coverage_off
  import apd_pkg::*;

  `include "apd_env_defs.svh"
  `include "apd_rng.svh"
  `include "apd_prbs.svh"
  `include "apd_channel.svh"
  `include "apd_afe.svh"
  `include "apd_partner.svh"
  `include "apd_apb_driver.svh"
  `include "apd_regmap.svh"
  `include "apd_scoreboard.svh"
  `include "apd_measure.svh"
  `include "apd_env.svh"
  `include "apd_test.svh"
  `include "apd_test_random.svh"
endpackage
