// Top-level cover points

module bpsw_tb_cover
  import bpsw_tb_pkg::*;
(
    input logic clk
);

  int unsigned seen[CV_COUNT];
  logic [CV_COUNT-1:0] hit;

  // Flag the points counted since the last edge
  always @(posedge clk) seen <= cover_hits;

  always_comb begin
    for (int i = 0; i < CV_COUNT; i++) hit[i] = cover_hits[i] != seen[i];
  end

  // Ordering table cells, kept and passed
  c_a2a_kept: cover property (@(posedge clk) hit[CV_A2A_KEPT]);
  c_a2b_kept: cover property (@(posedge clk) hit[CV_A2B_KEPT]);
  c_a2b_passed: cover property (@(posedge clk) hit[CV_A2B_PASSED]);
  c_a3_kept: cover property (@(posedge clk) hit[CV_A3_KEPT]);
  c_a3_passed: cover property (@(posedge clk) hit[CV_A3_PASSED]);
  c_a4_kept: cover property (@(posedge clk) hit[CV_A4_KEPT]);
  c_a4_passed: cover property (@(posedge clk) hit[CV_A4_PASSED]);
  c_a5_kept: cover property (@(posedge clk) hit[CV_A5_KEPT]);
  c_a5_passed: cover property (@(posedge clk) hit[CV_A5_PASSED]);
  c_b2a_kept: cover property (@(posedge clk) hit[CV_B2A_KEPT]);
  c_b3_kept: cover property (@(posedge clk) hit[CV_B3_KEPT]);
  c_b3_passed: cover property (@(posedge clk) hit[CV_B3_PASSED]);
  c_b4_kept: cover property (@(posedge clk) hit[CV_B4_KEPT]);
  c_b4_passed: cover property (@(posedge clk) hit[CV_B4_PASSED]);
  c_b5_kept: cover property (@(posedge clk) hit[CV_B5_KEPT]);
  c_b5_passed: cover property (@(posedge clk) hit[CV_B5_PASSED]);
  c_c2a_kept: cover property (@(posedge clk) hit[CV_C2A_KEPT]);
  c_c2b_kept: cover property (@(posedge clk) hit[CV_C2B_KEPT]);
  c_c2b_passed: cover property (@(posedge clk) hit[CV_C2B_PASSED]);
  c_c3_kept: cover property (@(posedge clk) hit[CV_C3_KEPT]);
  c_c3_passed: cover property (@(posedge clk) hit[CV_C3_PASSED]);
  c_c4_kept: cover property (@(posedge clk) hit[CV_C4_KEPT]);
  c_c4_passed: cover property (@(posedge clk) hit[CV_C4_PASSED]);
  c_c5_kept: cover property (@(posedge clk) hit[CV_C5_KEPT]);
  c_c5_passed: cover property (@(posedge clk) hit[CV_C5_PASSED]);
  c_d2a_kept: cover property (@(posedge clk) hit[CV_D2A_KEPT]);
  c_d2b_kept: cover property (@(posedge clk) hit[CV_D2B_KEPT]);
  c_d2b_passed: cover property (@(posedge clk) hit[CV_D2B_PASSED]);
  c_d3_kept: cover property (@(posedge clk) hit[CV_D3_KEPT]);
  c_d3_passed: cover property (@(posedge clk) hit[CV_D3_PASSED]);
  c_d4_kept: cover property (@(posedge clk) hit[CV_D4_KEPT]);
  c_d4_passed: cover property (@(posedge clk) hit[CV_D4_PASSED]);
  c_d5a_kept: cover property (@(posedge clk) hit[CV_D5A_KEPT]);
  c_d5a_passed: cover property (@(posedge clk) hit[CV_D5A_PASSED]);
  c_d5b_kept: cover property (@(posedge clk) hit[CV_D5B_KEPT]);

  // Plane selection rules met behind P in flight
  c_path_ro_p: cover property (@(posedge clk) hit[CV_PATH_RO_P]);
  c_path_plain_p: cover property (@(posedge clk) hit[CV_PATH_PLAIN_P]);
  c_path_ido_p: cover property (@(posedge clk) hit[CV_PATH_IDO_P]);
  c_path_wait: cover property (@(posedge clk) hit[CV_PATH_WAIT]);
  c_path_pass_p: cover property (@(posedge clk) hit[CV_PATH_PASS_P]);
  c_path_local: cover property (@(posedge clk) hit[CV_PATH_LOCAL]);

  // Rebind occasions and shared flow entries
  c_rebind_idle_stream: cover property (@(posedge clk) hit[CV_REBIND_IDLE_STREAM]);
  c_flow_collision: cover property (@(posedge clk) hit[CV_FLOW_COLLISION]);

  // Egress TLPs stalled between beats
  c_gap_vc0_p: cover property (@(posedge clk) hit[CV_GAP_VC0_P]);
  c_gap_vc0_np: cover property (@(posedge clk) hit[CV_GAP_VC0_NP]);
  c_gap_vc0_cpl: cover property (@(posedge clk) hit[CV_GAP_VC0_CPL]);
  c_gap_vc1_p: cover property (@(posedge clk) hit[CV_GAP_VC1_P]);
  c_gap_vc1_np: cover property (@(posedge clk) hit[CV_GAP_VC1_NP]);
  c_gap_vc1_cpl: cover property (@(posedge clk) hit[CV_GAP_VC1_CPL]);

  // One class from two inputs back to back
  c_back_to_back_p: cover property (@(posedge clk) hit[CV_BACK_TO_BACK_P]);
  c_back_to_back_np: cover property (@(posedge clk) hit[CV_BACK_TO_BACK_NP]);
  c_back_to_back_cpl: cover property (@(posedge clk) hit[CV_BACK_TO_BACK_CPL]);

  // Nullified TLPs by cause
  c_nullify_length: cover property (@(posedge clk) hit[CV_NULLIFY_LENGTH]);
  c_nullify_contain: cover property (@(posedge clk) hit[CV_NULLIFY_CONTAIN]);
  c_nullify_link_down: cover property (@(posedge clk) hit[CV_NULLIFY_LINK_DOWN]);

  // Credit restart with TLPs stored
  c_restart_stored: cover property (@(posedge clk) hit[CV_RESTART_STORED]);

  // Switch-generated TLPs
  c_gen_cfg_read: cover property (@(posedge clk) hit[CV_GEN_CFG_READ]);
  c_gen_cfg_write: cover property (@(posedge clk) hit[CV_GEN_CFG_WRITE]);
  c_gen_cfg_ur: cover property (@(posedge clk) hit[CV_GEN_CFG_UR]);
  c_gen_ur: cover property (@(posedge clk) hit[CV_GEN_UR]);
  c_gen_msi: cover property (@(posedge clk) hit[CV_GEN_MSI]);
  c_gen_assert_intx: cover property (@(posedge clk) hit[CV_GEN_ASSERT_INTX]);
  c_gen_deassert_intx: cover property (@(posedge clk) hit[CV_GEN_DEASSERT_INTX]);
  c_gen_pme_to_ack: cover property (@(posedge clk) hit[CV_GEN_PME_TO_ACK]);

  // Reset in mid-traffic
  c_reset_tlps_inside: cover property (@(posedge clk) hit[CV_RESET_TLPS_INSIDE]);
  c_reset_open_tlp: cover property (@(posedge clk) hit[CV_RESET_OPEN_TLP]);
endmodule
