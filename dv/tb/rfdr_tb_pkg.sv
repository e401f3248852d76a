package rfdr_tb_pkg;
  import rfdr_pkg::*;
  import rfdr_regs_pkg::*;
  import rfdr_ref_pkg::*;
  import rfdr_tb_cfg_pkg::*;

  `include "rfdr_tb_base.svh"
  `include "rfdr_coverage.svh"
  `include "rfdr_host_mem.svh"
  `include "rfdr_flash_lane.svh"
  `include "rfdr_apb_driver.svh"
  `include "rfdr_scoreboard.svh"
  `include "rfdr_monitors.svh"
  `include "rfdr_ring_driver.svh"
  `include "rfdr_ref_checker.svh"
  `include "rfdr_env.svh"
  `include "rfdr_tests.svh"
  `include "rfdr_ref_tests.svh"
  `include "rfdr_tests_faults.svh"
  `include "rfdr_tests_corners.svh"
  `include "rfdr_tests_load.svh"
  `include "rfdr_tests_gaps.svh"
  `include "rfdr_tests_pipeline.svh"
  `include "rfdr_tests_rules.svh"
  `include "rfdr_tests_series.svh"
  `include "rfdr_tests_checks.svh"
  `include "rfdr_tests_recovery.svh"
endpackage
