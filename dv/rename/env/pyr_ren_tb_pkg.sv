// Rename testbench package

package pyr_ren_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "pyr_ren_cfg.svh"
  `include "pyr_ren_uop.svh"
  `include "pyr_ren_ref_model.svh"
  `include "pyr_ren_front.svh"
  `include "pyr_ren_exec.svh"
  `include "pyr_ren_rob.svh"
  `include "pyr_ren_flush.svh"
  `include "pyr_ren_down.svh"
  `include "pyr_ren_env.svh"
  `include "pyr_ren_test_base.svh"
  `include "pyr_ren_test_directed.svh"
  `include "pyr_ren_tests.svh"
  `include "pyr_ren_test_select.svh"
endpackage
