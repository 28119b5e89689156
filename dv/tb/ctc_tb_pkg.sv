// ===========================================================================
// ctc_tb_pkg.sv : class-based top-level testbench
// ===========================================================================
package ctc_tb_pkg;
  import ctc_model_pkg::*;

  `include "ctc_coverage.svh"
  `include "ctc_hit_gen.svh"
  `include "ctc_i2c_master.svh"
  `include "ctc_env.svh"
  `include "ctc_tests.svh"
  `include "ctc_tests_drift.svh"
  `include "ctc_tests_target.svh"
  `include "ctc_tests_failover.svh"
  `include "ctc_tests_noise.svh"
  `include "ctc_tests_noise_corner.svh"
  `include "ctc_tests_readout_i2c.svh"
endpackage
