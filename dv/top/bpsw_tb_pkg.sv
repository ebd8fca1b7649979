// Baffin-PSW top-level testbench classes

package bpsw_tb_pkg;
  timeunit 1ns; timeprecision 1ps;
  import bpsw_pkg::*;

  `include "bpsw_tb_tlp.svh"
  `include "bpsw_tb_model.svh"
  `include "bpsw_tb_scoreboard.svh"
  `include "bpsw_tb_bfm.svh"
  `include "bpsw_tb_env.svh"
  `include "bpsw_tb_tests.svh"
endpackage
