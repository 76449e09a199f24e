// Top-level testbench package

package pyr_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "pyr_tb_cfg.svh"
  `include "pyr_uop.svh"
  `include "pyr_exec_fn.svh"
  `include "pyr_write_log.svh"
  `include "pyr_ref_model.svh"
  `include "pyr_perf_model.svh"
  `include "pyr_rename.svh"
  `include "pyr_traffic.svh"
  `include "pyr_exec_unit.svh"
  `include "pyr_load_unit.svh"
  `include "pyr_tb_env.svh"
  `include "pyr_test_base.svh"
  `include "pyr_test_traffic.svh"
  `include "pyr_tests.svh"
  `include "pyr_test_select.svh"
endpackage
