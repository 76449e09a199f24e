// Top-level testbench package

package pyr_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "pyr_tb_cfg.svh"
  `include "pyr_uop.svh"
endpackage
