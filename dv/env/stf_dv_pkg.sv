// Top-level verification package of stf_top: frames, drivers, monitors, BFMs, the
// reference model, the scoreboard, the environment and the tests.

// Test-bench arithmetic mixes int, longint and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stf_dv_pkg;
  import stf_pkg::*;

  `include "stf_frame.svh"
  `include "stf_ig_driver.svh"
  `include "stf_monitors.svh"
  `include "stf_port_bfm.svh"
  `include "stf_wd_model.svh"
  `include "stf_ref_model.svh"
  `include "stf_eg_meter.svh"
  `include "stf_scoreboard.svh"
  `include "stf_env_checks.svh"
  `include "stf_env.svh"
  `include "stf_test_base.svh"
  `include "stf_tests_traffic.svh"
  `include "stf_tests_mc.svh"
  `include "stf_tests_sched.svh"
  `include "stf_tests_lossless.svh"
  `include "stf_tests_acct.svh"
  `include "stf_tests_errors.svh"
  `include "stf_tests_csr.svh"
  `include "stf_tests_env.svh"
  `include "stf_tests_wd_bringup.svh"
  `include "stf_tests_stats.svh"
  `include "stf_tests_linerate.svh"
  `include "stf_tests_soak.svh"
  `include "stf_tests_mcx.svh"
  `include "stf_tests_wd.svh"
  `include "stf_tests_shp.svh"
  `include "stf_tests_wred.svh"
  `include "stf_tests.svh"
endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
