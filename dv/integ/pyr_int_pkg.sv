// Integration testbench package

package pyr_int_pkg;
  timeunit 1ns; timeprecision 1ps;

  import pyr_tb_pkg::*;

  `include "pyr_int_cfg.svh"
  `include "pyr_int_uop.svh"
  `include "pyr_int_program.svh"
  `include "pyr_int_rob.svh"
  `include "pyr_int_tags.svh"
  `include "pyr_int_env.svh"
endpackage
