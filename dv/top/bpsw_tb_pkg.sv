// Baffin-PSW top-level testbench classes

package bpsw_tb_pkg;
  timeunit 1ns; timeprecision 1ps;
  import bpsw_pkg::*;

  // Cover points of the test plan, counted by the classes and sampled by bpsw_tb_cover
  typedef enum int {
    CV_A2A_KEPT,
    CV_A2B_KEPT,
    CV_A2B_PASSED,
    CV_A3_KEPT,
    CV_A3_PASSED,
    CV_A4_KEPT,
    CV_A4_PASSED,
    CV_A5_KEPT,
    CV_A5_PASSED,
    CV_B2A_KEPT,
    CV_B3_KEPT,
    CV_B3_PASSED,
    CV_B4_KEPT,
    CV_B4_PASSED,
    CV_B5_KEPT,
    CV_B5_PASSED,
    CV_C2A_KEPT,
    CV_C2B_KEPT,
    CV_C2B_PASSED,
    CV_C3_KEPT,
    CV_C3_PASSED,
    CV_C4_KEPT,
    CV_C4_PASSED,
    CV_C5_KEPT,
    CV_C5_PASSED,
    CV_D2A_KEPT,
    CV_D2B_KEPT,
    CV_D2B_PASSED,
    CV_D3_KEPT,
    CV_D3_PASSED,
    CV_D4_KEPT,
    CV_D4_PASSED,
    CV_D5A_KEPT,
    CV_D5A_PASSED,
    CV_D5B_KEPT,
    CV_PATH_RO_P,
    CV_PATH_PLAIN_P,
    CV_PATH_IDO_P,
    CV_PATH_WAIT,
    CV_PATH_PASS_P,
    CV_PATH_LOCAL,
    CV_REBIND_IDLE_STREAM,
    CV_FLOW_COLLISION,
    CV_GAP_VC0_P,
    CV_GAP_VC0_NP,
    CV_GAP_VC0_CPL,
    CV_GAP_VC1_P,
    CV_GAP_VC1_NP,
    CV_GAP_VC1_CPL,
    CV_BACK_TO_BACK_P,
    CV_BACK_TO_BACK_NP,
    CV_BACK_TO_BACK_CPL,
    CV_NULLIFY_LENGTH,
    CV_NULLIFY_CONTAIN,
    CV_NULLIFY_LINK_DOWN,
    CV_RESTART_STORED,
    CV_GEN_CFG_READ,
    CV_GEN_CFG_WRITE,
    CV_GEN_CFG_UR,
    CV_GEN_UR,
    CV_GEN_MSI,
    CV_GEN_ASSERT_INTX,
    CV_GEN_DEASSERT_INTX,
    CV_GEN_PME_TO_ACK,
    CV_RESET_TLPS_INSIDE,
    CV_RESET_OPEN_TLP,
    CV_COUNT
  } cover_point_e;

  int unsigned cover_hits[CV_COUNT];

  // Pipeline hazards that the fabric probe counts from reset, for the tests that aim at them
  typedef enum int {
    HZ_SPEND_BACK_TO_BACK,
    HZ_SPEND_SAME_CYCLE,
    HZ_SPEND_AT_GRANT,
    HZ_GIVE_AFTER_SPEND,
    HZ_RELEASE_AT_REQUEST,
    HZ_RETURN_AT_GRANT,
    HZ_STREAM_BACK_TO_BACK,
    HZ_STREAM_PLANE_SWITCH,
    HZ_READ_AT_FULL,
    HZ_REFUSE_AT_FULL,
    HZ_POOL_CONTENDED,
    HZ_COUNT
  } hazard_e;

  longint unsigned hazard_hits[HZ_COUNT];

  function automatic void cover_hit(cover_point_e point);
    cover_hits[point]++;
  endfunction

  `include "bpsw_tb_tlp.svh"
  `include "bpsw_tb_model.svh"
  `include "bpsw_tb_scoreboard.svh"
  `include "bpsw_tb_bfm.svh"
  `include "bpsw_tb_env.svh"
  `include "bpsw_tb_tests.svh"
endpackage
