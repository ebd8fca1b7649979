// Fabric performance probe

module bpsw_top_probe
  import bpsw_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8
) (
    input logic i_clk
);
  localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF;
  localparam int PPL = PORTS_PER_LEAF;
  localparam int QI_W = $clog2(RDP_WAIT_DEPTH + 1);

  bit enabled;
  longint unsigned cycle;
  longint unsigned window_start;
  longint unsigned window_stop;

  // Event taps, one bit per port, link or lane
  logic [NUM_PORTS-1:0] issue_tap;
  logic [NUM_PORTS-1:0] retry_tap;
  logic [NUM_PORTS-1:0] refuse_tap;
  logic [NUM_PORTS-1:0] lane_wait_tap;
  logic [NUM_PORTS-1:0][NUM_IVCS-1:0] ctx_lane_wait;
  logic [NUM_PORTS-1:0][TX_LANES-1:0] tx_in_tap;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0] up_tap;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0] dn_tap;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0] dn_hol_tap;
  logic [NUM_PORTS-1:0] rebind_tap;
  logic [NUM_PORTS-1:0] bind_tap;
  logic [NUM_PORTS-1:0][PLANE_W-1:0] bind_plane;
  logic [NUM_PORTS-1:0] no_credit_tap;
  logic [NUM_PORTS-1:0] chooser_tap;
  logic [NUM_PORTS-1:0][PLANE_W-1:0] first_plane;
  logic [NUM_PORTS-1:0][LEAF_W+IVC_W-1:0] row_tap;
  logic [NUM_PORTS-1:0] first_recent_tap;
  logic [NUM_PORTS-1:0] empty_tap;
  logic [NUM_PORTS-1:0][bpsw_tx_pkg::BANK_CNT_W:0] stage_tap;
  logic [NUM_LEAVES-1:0][NUM_PORTS-1:0] ecr_out_tap;
  logic [NUM_LEAVES-1:0][PPL-1:0] ecr_short_tap;
  logic [NUM_LEAVES-1:0][PPL-1:0][PORT_W-1:0] ecr_short_port;
  logic [NUM_LEAVES-1:0][PPL-1:0] spend_tap;
  logic [NUM_LEAVES-1:0][PPL-1:0][CELL_CNT_W-1:0] spend_cells;
  logic [NUM_LEAVES-1:0][PPL-1:0][IVC_W-1:0] spend_ivc;

  // Egress credit taps by egress port: lent, balances, asks waiting, returns
  localparam int SUM_W = ECR_W + 4;
  logic [NUM_PORTS-1:0][SUM_W-1:0] lent_tap;
  logic [NUM_LEAVES-1:0][NUM_PORTS-1:0][SUM_W-1:0] bal_tap;
  logic [NUM_PORTS-1:0][SUM_W-1:0] tx_give_tap;
  logic [NUM_PORTS-1:0][SUM_W-1:0] wait_ask_tap;
  logic [NUM_PORTS-1:0][SUM_W-1:0] wait_cells_tap;
  logic [NUM_PORTS-1:0][SUM_W-1:0] cut_tap;
  logic [NUM_PORTS-1:0] leave_tap;
  logic [NUM_PORTS-1:0][IVC_W-1:0] leave_ivc;

  // Hazard taps: full read-port queues, link beats, the stream of each remote grant, and the
  // lender's count of each internal VC
  logic [NUM_PORTS-1:0] rdp_full_tap;
  logic [NUM_PORTS-1:0] beat_tap;
  int grant_vc_tap[NUM_PORTS];
  logic [NUM_PORTS-1:0][NUM_IVCS-1:0][SUM_W-1:0] held_tap;

  // Start cells that the leaf took from each read port, seen one cycle later with the answer
  logic [NUM_PORTS-1:0] rp_start_r;
  logic [NUM_PORTS-1:0][PORT_W-1:0] rp_dst_r;
  logic [NUM_PORTS-1:0][IVC_W-1:0] rp_ivc_r;

  // Counts over the window
  longint unsigned issued[NUM_PORTS];
  longint unsigned retries[NUM_PORTS];
  longint unsigned refusals[NUM_PORTS];
  longint unsigned lane_waits[NUM_PORTS];
  longint unsigned tx_in[NUM_PORTS];
  longint unsigned up_cells[NUM_LEAVES][NUM_PLANES];
  longint unsigned dn_cells[NUM_LEAVES][NUM_PLANES];
  longint unsigned dn_hol[NUM_LEAVES][NUM_PLANES];
  longint unsigned empty[NUM_PORTS];

  // Egress credit counts over the window, by egress port
  longint unsigned stage_sum[NUM_PORTS];
  longint unsigned ecr_wait[NUM_PORTS];
  longint unsigned ecr_short[NUM_PORTS];
  longint unsigned asks[NUM_PORTS];
  longint unsigned ask_cells[NUM_PORTS];
  longint unsigned ecr_grants[NUM_PORTS];
  longint unsigned grant_delay[NUM_PORTS];
  longint unsigned ask_cycle[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  longint unsigned tlp_grants[NUM_PORTS];
  longint unsigned tlp_cells[NUM_PORTS];

  // Where the egress credit of each egress port sits, summed over the window
  longint unsigned lent_sum[NUM_PORTS];
  longint unsigned bal_sum[NUM_LEAVES][NUM_PORTS];
  longint unsigned wire_sum[NUM_PORTS];
  longint unsigned unstarted_sum[NUM_PORTS];
  longint unsigned fabric_sum[NUM_PORTS];
  longint unsigned wait_ask_sum[NUM_PORTS];
  longint unsigned wait_cells_sum[NUM_PORTS];

  // Cells spent, started, written and cut short since reset, by egress port
  longint total_spent[NUM_PORTS];
  longint total_started[NUM_PORTS];
  longint total_written[NUM_PORTS];
  longint total_cut[NUM_PORTS];
  longint unsigned credit_mismatches;
  longint unsigned unmatched;
  string first_mismatch;

  // Grant cycles of TLPs, matched in order per stream and internal VC, and the delays of the window
  longint unsigned grant_q[NUM_PORTS*NUM_PORTS*NUM_IVCS][$];
  int grant_cells_q[NUM_PORTS*NUM_PORTS*NUM_IVCS][$];
  longint unsigned started_q[NUM_PORTS*NUM_PORTS*NUM_IVCS][$];
  longint unsigned staged_q[NUM_PORTS*NUM_IVCS][$];
  longint unsigned to_start_sum[NUM_PORTS];
  longint unsigned to_start_count[NUM_PORTS];
  longint unsigned to_stage_sum[NUM_PORTS];
  longint unsigned to_stage_count[NUM_PORTS];
  longint unsigned to_leave_sum[NUM_PORTS];
  longint unsigned to_leave_count[NUM_PORTS];

  // Cycles in which two active ports of a leaf hold one plane
  longint unsigned leaf_shared[NUM_LEAVES];

  // Plane selection counts over the window
  longint unsigned rebinds[NUM_PORTS];
  longint unsigned same_cycle[NUM_PORTS];
  longint unsigned onto_busy[NUM_PORTS];
  longint unsigned no_credit[NUM_PORTS];
  longint unsigned choices[NUM_PORTS];
  longint unsigned first_shared[NUM_PORTS];
  longint unsigned first_recent[NUM_PORTS];
  longint unsigned shared_cycles[NUM_PORTS];
  longint unsigned active_cycles[NUM_PORTS];
  longint unsigned plane_grants[NUM_PORTS][NUM_PLANES];
  longint unsigned last_grant[NUM_PORTS];
  int last_plane[NUM_PORTS];

  // Tap the read-port queues, links and lenders for the hazard counts
  for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_hazard_leaf
    for (genvar i = 0; i < PPL; i++) begin : g_hazard_port
      localparam int P = l * PPL + i;
      always_comb begin
        rdp_full_tap[P] = 1'b0;
        for (int c = 0; c < NUM_IVCS; c++)
          if (bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.o_ivc_room[c] == '0) rdp_full_tap[P] = 1'b1;
        for (int c = 0; c < NUM_IVCS; c++)
          held_tap[P][c] = SUM_W'(bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.held_r[c]);
      end
      assign beat_tap[P] = bpsw_top.o_tx_valid[P] && bpsw_top.i_tx_ready[P];
      assign grant_vc_tap[P] = int'(bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].dst_vc);
    end
  end

  // Tap the read ports, leaf inputs and tx lanes
  for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_leaf_tap
    for (genvar i = 0; i < PPL; i++) begin : g_port_tap
      localparam int P = l * PPL + i;
      assign issue_tap[P] = bpsw_top.rd_valid[P] && bpsw_top.rd_ready[P] && !bpsw_top.rd_skip[P];
      assign retry_tap[P] = bpsw_top.rd_valid[P] && !bpsw_top.rd_ready[P];
      assign refuse_tap[P] = bpsw_top.rp_rsp_valid[P] && !bpsw_top.rp_rsp_grant[P];
      assign lane_wait_tap[P] = |ctx_lane_wait[P];

      // Find start cells held back because their output lane is not free for this input
      for (genvar c = 0; c < NUM_IVCS; c++) begin : g_ctx_tap
        rdp_pkt_t packet;
        rdp_pkt_t previous;
        bpsw_fab_pkg::fab_start_t status;
        logic [QI_W-1:0] previous_index;
        logic previous_same;
        logic turn;
        assign packet = bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_pkt[c];
        assign previous_index = bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_slot_r[c][QI_W-1:0]
            - QI_W'(1);
        assign previous = bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.q_pkt_r[c][previous_index];
        assign status = bpsw_top.g_leaf[l].start_stat[packet.out][c];
        assign previous_same = (bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_slot_r[c]
            != bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.q_rd_r[c])
            && bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.i_lane_open[c]
            && (previous.out == packet.out);
        assign turn = !status.named || (int'(status.next) == i);
        assign ctx_lane_wait[P][c] = bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_has[c]
            && (bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_idx_r[c] == '0)
            && !(turn && (previous_same || status.free));
      end
      assign tx_in_tap[P] = bpsw_top.lane_valid[P];
      assign empty_tap[P] = bpsw_top.g_leaf[l].g_port[i].u_ordq.u_rdp.iss_has == '0;
      assign stage_tap[P] = {1'b0, bpsw_top.g_leaf[l].g_port[i].u_tx.used_r[0]}
          + {1'b0, bpsw_top.g_leaf[l].g_port[i].u_tx.used_r[1]};

      // Requests that only egress credit holds back, and egress ports with an ask outstanding
      assign ecr_short_tap[l][i] = bpsw_top.g_leaf[l].u_plsel.s2_valid_r[i]
          && bpsw_top.g_leaf[l].u_plsel.ready[i] && !bpsw_top.g_leaf[l].u_plsel.s2_own_full[i]
          && !bpsw_top.g_leaf[l].u_plsel.crd_ok[i];
      assign ecr_short_port[l][i] = bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].dst_port;
      assign spend_tap[l][i] = bpsw_top.g_leaf[l].u_plsel.s2_valid_r[i]
          && bpsw_top.g_leaf[l].u_plsel.grant[i];
      assign spend_cells[l][i] = bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].cells;
      assign spend_ivc[l][i] = ivc_index('{vc: bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].dst_vc,
                                           cls: bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].cls});

      // Sum the lender's state of the egress port over its internal VCs
      always_comb begin
        lent_tap[P] = '0;
        tx_give_tap[P] = '0;
        wait_ask_tap[P] = '0;
        wait_cells_tap[P] = '0;
        cut_tap[P] = '0;
        for (int c = 0; c < NUM_IVCS; c++) begin
          lent_tap[P] += SUM_W'(bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.held_r[c]);
          for (int s = 0; s < NUM_LEAVES; s++) begin
            if (bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.pending_r[c][s]) begin
              wait_ask_tap[P] += SUM_W'(1);
              wait_cells_tap[P] += SUM_W'(bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.ask_r[c][s]);
            end
          end
        end
        for (int s = 0; s < NUM_LEAVES; s++) begin
          if (bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.req_valid_r[s])
            tx_give_tap[P] += SUM_W'(bpsw_top.g_leaf[l].g_port[i].u_tx.u_ecr.req_r[s].give);
        end
        for (int k = 0; k < TX_LANES; k++) begin
          if (bpsw_top.g_leaf[l].g_port[i].u_tx.cut_valid_r[k])
            cut_tap[P] += SUM_W'(bpsw_top.g_leaf[l].g_port[i].u_tx.cut_cells_r[k]);
        end
      end
      assign leave_tap[P] = bpsw_top.g_leaf[l].g_port[i].u_tx.rd_end;
      assign leave_ivc[P] = bpsw_top.g_leaf[l].g_port[i].u_tx.free_ivc;

      always @(posedge i_clk) begin
        rp_start_r[P] <= bpsw_top.rp_valid[P] && bpsw_top.rp_cell[P].sop;
        rp_dst_r[P] <= bpsw_top.rp_cell[P].sb.dst_port;
        rp_ivc_r[P] <= ivc_index(bpsw_top.rp_cell[P].ivc);
      end

      // Tap the remote grants and rebinds of plane selection
      assign bind_tap[P] = bpsw_top.g_leaf[l].u_plsel.s2_valid_r[i]
          && bpsw_top.g_leaf[l].u_plsel.grant[i] && bpsw_top.g_leaf[l].u_plsel.s2_remote_r[i];
      assign rebind_tap[P] = bpsw_top.g_leaf[l].u_plsel.s2_valid_r[i]
          && bpsw_top.g_leaf[l].u_plsel.stream_wr[i].rebind;
      assign bind_plane[P] = bpsw_top.g_leaf[l].u_plsel.plane[i];

      // Plane that the first least-score pick of the port would take
      assign chooser_tap[P] = bpsw_top.g_leaf[l].u_plsel.s2_chooser[i];
      assign first_plane[P] = bpsw_top.g_leaf[l].u_plsel.s2_best_r[i];
      assign row_tap[P] = bpsw_top.g_leaf[l].u_plsel.s2_row[i];
      assign first_recent_tap[P] = !bpsw_top.g_leaf[l].u_plsel.s2_free[i][
          bpsw_top.g_leaf[l].u_plsel.s2_best_r[i]];
      assign no_credit_tap[P] = !bpsw_top.g_leaf[l].u_plsel.up_crd_r[
          bpsw_top.g_leaf[l].u_plsel.s2_entry_r[i].plane][ivc_index(
          '{vc: bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].dst_vc,
            cls: bpsw_top.g_leaf[l].u_plsel.s2_req_r[i].cls})];
    end
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_ecr_tap
      logic [NUM_IVCS-1:0] out;
      for (genvar c = 0; c < NUM_IVCS; c++) begin : g_ivc
        assign out[c] = bpsw_top.g_leaf[l].u_plsel.u_ecr.tbl_now[e*NUM_IVCS+c].state
            == bpsw_plsel_pkg::ECR_OUT;
      end
      assign ecr_out_tap[l][e] = |out;

      // Sum the leaf's balances for the egress port
      always_comb begin
        bal_tap[l][e] = '0;
        for (int c = 0; c < NUM_IVCS; c++)
          bal_tap[l][e] += SUM_W'(bpsw_top.g_leaf[l].u_plsel.u_ecr.tbl_now[e*NUM_IVCS+c].bal);
      end
    end
    for (genvar k = 0; k < NUM_PLANES; k++) begin : g_link_tap
      assign up_tap[l][k] = bpsw_top.up_valid[l][k];
      assign dn_tap[l][k] = bpsw_top.dn_valid[l][k];
      assign dn_hol_tap[l][k] = |bpsw_top.g_leaf[l].u_leaf.g_dn[k].u_inbuf.o_head_valid
          && !bpsw_top.g_leaf[l].u_leaf.g_dn[k].u_inbuf.i_pop_valid;
    end
  end

  initial begin
    enabled = $test$plusargs("perf_probe");
    if (!$value$plusargs("perf_start=%d", window_start)) window_start = 0;
    if (!$value$plusargs("perf_stop=%d", window_stop)) window_stop = 0;
    cycle = 0;
    foreach (issued[p]) begin
      issued[p] = 0;
      retries[p] = 0;
      refusals[p] = 0;
      lane_waits[p] = 0;
      tx_in[p] = 0;
      empty[p] = 0;
      stage_sum[p] = 0;
      ecr_wait[p] = 0;
      ecr_short[p] = 0;
      asks[p] = 0;
      ask_cells[p] = 0;
      ecr_grants[p] = 0;
      grant_delay[p] = 0;
      tlp_grants[p] = 0;
      tlp_cells[p] = 0;
    end
    foreach (ask_cycle[l, p, c]) ask_cycle[l][p][c] = 0;
    foreach (lent_sum[p]) begin
      lent_sum[p] = 0;
      wire_sum[p] = 0;
      unstarted_sum[p] = 0;
      fabric_sum[p] = 0;
      wait_ask_sum[p] = 0;
      wait_cells_sum[p] = 0;
      to_start_sum[p] = 0;
      to_start_count[p] = 0;
      to_stage_sum[p] = 0;
      to_stage_count[p] = 0;
      to_leave_sum[p] = 0;
      to_leave_count[p] = 0;
    end
    foreach (bal_sum[l, p]) bal_sum[l][p] = 0;
    credit_mismatches = 0;
    unmatched = 0;
    first_mismatch = "";
    clear_totals();
    foreach (leaf_shared[l]) leaf_shared[l] = 0;
    foreach (rebinds[p]) begin
      rebinds[p] = 0;
      same_cycle[p] = 0;
      onto_busy[p] = 0;
      no_credit[p] = 0;
      choices[p] = 0;
      first_shared[p] = 0;
      first_recent[p] = 0;
      shared_cycles[p] = 0;
      active_cycles[p] = 0;
      last_grant[p] = 0;
      last_plane[p] = -1;
      foreach (plane_grants[p][k]) plane_grants[p][k] = 0;
    end
    foreach (up_cells[l, k]) begin
      up_cells[l][k] = 0;
      dn_cells[l][k] = 0;
      dn_hol[l][k]   = 0;
    end
    if (enabled && window_stop <= window_start)
      $display("perf: no window end after cycle %0d (+perf_stop), so no per-hop rates are printed",
               window_start);
  end

  // Hazard state: spends of the last cycle, cycles since the last spend, grant and link beat,
  // and the last remote grant of each port
  bit spent_before[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  int unsigned since_spend[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  int unsigned since_grant[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  int unsigned since_release[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  int unsigned since_request[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
  int unsigned since_beat[NUM_PORTS];
  bit remote_before[NUM_PORTS];
  int remote_dst[NUM_PORTS];
  int remote_vc[NUM_PORTS];
  int remote_plane[NUM_PORTS];
  longint unsigned lend_violations;

  initial begin
    foreach (spent_before[l, e, c]) begin
      spent_before[l][e][c] = 0;
      since_spend[l][e][c] = 1000;
      since_grant[l][e][c] = 1000;
      since_release[l][e][c] = 1000;
      since_request[l][e][c] = 1000;
    end
    foreach (since_beat[e]) begin
      since_beat[e] = 1000;
      remote_before[e] = 0;
    end
    lend_violations = 0;
  end

  // Count this cycle's hazards: spends of one egress credit entry in consecutive cycles or in
  // the cycles of a grant to it, a balance given back within three cycles of a spend, a release
  // of an entry and a request for it (spent or short) within three cycles of each other, a link
  // beat at a grant of its lender, remote grants of one stream in consecutive cycles, buffer
  // reads and refusals while a read-port queue is full, and lenders nearly lent out with asks
  // of two or more leaves waiting
  function automatic void count_hazards();
    bit spent_now[NUM_LEAVES][NUM_PORTS][NUM_IVCS];
    foreach (spent_now[l, e, c]) begin
      spent_now[l][e][c] = 0;
      if (since_spend[l][e][c] < 1000) since_spend[l][e][c]++;
      if (since_grant[l][e][c] < 1000) since_grant[l][e][c]++;
      if (since_release[l][e][c] < 1000) since_release[l][e][c]++;
      if (since_request[l][e][c] < 1000) since_request[l][e][c]++;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (since_beat[e] < 1000) since_beat[e]++;
      if (beat_tap[e]) since_beat[e] = 0;
      if (bpsw_top.ecg_valid[e]) begin
        since_grant[bpsw_top.ecg[e].leaf][e][bpsw_top.ecg[e].ivc] = 0;
        if (since_beat[e] <= 1) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_RETURN_AT_GRANT]++;
      end
      if (lent_tap[e] >= SUM_W'(48) && wait_ask_tap[e] >= SUM_W'(2))
        bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_POOL_CONTENDED]++;
    end
    for (int l = 0; l < NUM_LEAVES; l++) begin
      for (int i = 0; i < PPL; i++) begin
        if (spend_tap[l][i]) begin
          int e;
          int c;
          e = int'(ecr_short_port[l][i]);
          c = int'(spend_ivc[l][i]);
          if (spent_now[l][e][c]) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_SPEND_SAME_CYCLE]++;
          if (spent_before[l][e][c]) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_SPEND_BACK_TO_BACK]++;
          if (since_grant[l][e][c] <= 2) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_SPEND_AT_GRANT]++;
          spent_now[l][e][c] = 1;
          since_spend[l][e][c] = 0;
        end
        if (spend_tap[l][i] || ecr_short_tap[l][i]) begin
          int e;
          int c;
          e = int'(ecr_short_port[l][i]);
          c = int'(spend_ivc[l][i]);
          if (since_release[l][e][c] <= 3)
            bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_RELEASE_AT_REQUEST]++;
          since_request[l][e][c] = 0;
        end
      end
      for (int d = 0; d < NUM_LEAVES; d++) begin
        if (bpsw_top.ecr_valid[l][d] && bpsw_top.ecr[l][d].give != '0) begin
          int e;
          e = d * PPL + int'(bpsw_top.ecr[l][d].dst_local);
          if (since_spend[l][e][bpsw_top.ecr[l][d].ivc] <= 3)
            bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_GIVE_AFTER_SPEND]++;
          if (!bpsw_top.ecr[l][d].ask) begin
            if (since_request[l][e][bpsw_top.ecr[l][d].ivc] <= 3)
              bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_RELEASE_AT_REQUEST]++;
            since_release[l][e][bpsw_top.ecr[l][d].ivc] = 0;
          end
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bind_tap[p]) begin
        int dst;
        int vc;
        dst = int'(ecr_short_port[p/PPL][p%PPL]);
        vc = int'(grant_vc_tap[p]);
        if (remote_before[p] && remote_dst[p] == dst && remote_vc[p] == vc) begin
          bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_STREAM_BACK_TO_BACK]++;
          if (remote_plane[p] != int'(bind_plane[p])) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_STREAM_PLANE_SWITCH]++;
        end
        remote_before[p] = 1;
        remote_dst[p] = dst;
        remote_vc[p] = vc;
        remote_plane[p] = int'(bind_plane[p]);
      end else begin
        remote_before[p] = 0;
      end
      if (rdp_full_tap[p] && issue_tap[p]) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_READ_AT_FULL]++;
      if (rdp_full_tap[p] && refuse_tap[p]) bpsw_tb_pkg::hazard_hits[bpsw_tb_pkg::HZ_REFUSE_AT_FULL]++;
    end
    spent_before = spent_now;
  endfunction

  // Check the lending limits of the Architecture document (Egress): 64 staging cells, an
  // allotment of 8 per NP class, a reserve of 4 per P and Cpl class and a shared remainder of 32
  function automatic void check_lending();
    for (int e = 0; e < NUM_PORTS; e++) begin
      int total;
      int shared;
      string what;
      total = 0;
      shared = 0;
      what = "";
      for (int c = 0; c < NUM_IVCS; c++) begin
        int held;
        held = int'(held_tap[e][c]);
        total += held;
        if (c % 3 == 1) begin
          if (held > 8) what = $sformatf("NP class of internal VC %0d holds %0d cells, allotment 8", c, held);
        end else begin
          shared += held > 4 ? held - 4 : 0;
          if (held > 36) what = $sformatf("internal VC %0d holds %0d cells, reserve and remainder 36", c, held);
        end
      end
      if (shared > 32) what = $sformatf("P and Cpl classes hold %0d cells of the 32-cell remainder", shared);
      if (total > 64) what = $sformatf("%0d cells lent out of 64", total);
      if (what != "") begin
        if (lend_violations == 0 && tb_bpsw_top.env != null)
          tb_bpsw_top.env.fail($sformatf("egress credit over-lent at cycle %0d port %0d: %s", cycle, e, what));
        lend_violations++;
      end
    end
  endfunction

  // Count events inside the window, and print the rates where it ends
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (enabled && bpsw_top.i_rst_n) begin
      count_hazards();
      check_lending();
    end
    if (enabled && cycle >= window_start && cycle < window_stop) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        issued[p] += longint'(issue_tap[p]);
        retries[p] += longint'(retry_tap[p]);
        refusals[p] += longint'(refuse_tap[p]);
        lane_waits[p] += longint'(lane_wait_tap[p]);
        tx_in[p] += longint'(tx_in_tap[p][0]) + longint'(tx_in_tap[p][1]);
        empty[p] += longint'(empty_tap[p]);
        stage_sum[p] += longint'(stage_tap[p]);
      end
      count_credit();
      for (int l = 0; l < NUM_LEAVES; l++) begin
        for (int k = 0; k < NUM_PLANES; k++) begin
          up_cells[l][k] += longint'(up_tap[l][k]);
          dn_cells[l][k] += longint'(dn_tap[l][k]);
          dn_hol[l][k] += longint'(dn_hol_tap[l][k]);
        end
      end
    end
    if (enabled && cycle >= window_start && cycle < window_stop) count_planes();
    if (enabled && !bpsw_top.i_rst_n) clear_totals();
    else if (enabled) follow_credit(cycle >= window_start && cycle < window_stop);
    if (enabled && window_stop > window_start && cycle == window_stop) report();
  end

  // Count the egress credit waits, asks and grants of the window. An ask's
  // delay runs from the cycle it leaves plane selection to the cycle its
  // grant is applied to the balance, one cycle after the grant arrives.
  function automatic void count_credit();
    bit [NUM_PORTS-1:0] waiting;
    bit [NUM_PORTS-1:0] short;
    waiting = '0;
    short = '0;
    for (int l = 0; l < NUM_LEAVES; l++) begin
      for (int e = 0; e < NUM_PORTS; e++) waiting[e] |= ecr_out_tap[l][e];
      for (int i = 0; i < PPL; i++) begin
        if (ecr_short_tap[l][i]) short[ecr_short_port[l][i]] = 1'b1;
        if (spend_tap[l][i]) begin
          tlp_grants[ecr_short_port[l][i]]++;
          tlp_cells[ecr_short_port[l][i]] += longint'(spend_cells[l][i]);
        end
      end
      for (int d = 0; d < NUM_LEAVES; d++) begin
        if (bpsw_top.ecr_valid[l][d] && bpsw_top.ecr[l][d].ask) begin
          int e;
          e = d * PPL + int'(bpsw_top.ecr[l][d].dst_local);
          asks[e]++;
          ask_cells[e] += longint'(bpsw_top.ecr[l][d].cells);
          ask_cycle[l][e][bpsw_top.ecr[l][d].ivc] = cycle;
        end
      end
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      ecr_wait[e] += longint'(waiting[e]);
      ecr_short[e] += longint'(short[e]);
      if (bpsw_top.ecg_valid[e]) begin
        ecr_grants[e]++;
        grant_delay[e] += cycle + 1 - ask_cycle[bpsw_top.ecg[e].leaf][e][bpsw_top.ecg[e].ivc];
      end
    end
  endfunction


  function automatic int stream_key(int src, int dst, int ivc);
    return (src * NUM_PORTS + dst) * NUM_IVCS + ivc;
  endfunction

  function automatic void clear_totals();
    foreach (total_spent[p]) begin
      total_spent[p] = 0;
      total_started[p] = 0;
      total_written[p] = 0;
      total_cut[p] = 0;
    end
    foreach (grant_q[k]) grant_q[k].delete();
    foreach (grant_cells_q[k]) grant_cells_q[k].delete();
    foreach (started_q[k]) started_q[k].delete();
    foreach (staged_q[k]) staged_q[k].delete();
  endfunction

  // Credit on the request and grant networks: a grant leaving the lender,
  // and a balance given back on its way to the lender or in its input register
  function automatic longint wire_cells(int e);
    longint cells;
    cells = bpsw_top.ecg_valid[e] ? longint'(bpsw_top.ecg[e].cells) : 0;
    cells += longint'(tx_give_tap[e]);
    for (int l = 0; l < NUM_LEAVES; l++) begin
      if (bpsw_top.ecr_valid[l][e/PPL] && int'(bpsw_top.ecr[l][e/PPL].dst_local) == e % PPL)
        cells += longint'(bpsw_top.ecr[l][e/PPL].give);
    end
    return cells;
  endfunction

  // Split the credit that each egress port has lent and check that the parts
  // add up. Balances, the networks and staging are read from the design; the
  // credit of granted TLPs is what plane selection spent less what reached
  // staging or came back cut short. Registers here hold the state that the
  // events of earlier cycles made, so the check runs before this cycle's
  // events are added.
  function automatic void follow_credit(bit in_window);
    for (int e = 0; e < NUM_PORTS; e++) begin
      longint balances;
      longint granted;
      longint staged;
      longint parts;
      balances = 0;
      for (int l = 0; l < NUM_LEAVES; l++) balances += longint'(bal_tap[l][e]);
      granted = total_spent[e] - total_written[e] - total_cut[e];
      staged = longint'(stage_tap[e]);
      parts = balances + wire_cells(e) + granted + staged;
      if (parts != longint'(lent_tap[e]) || total_spent[e] < total_started[e]
          || total_started[e] - total_written[e] - total_cut[e] < 0) begin
        if (credit_mismatches == 0)
          first_mismatch = $sformatf(
              "cycle %0d port %0d: lent %0d, balances %0d, networks %0d, granted %0d (started %0d), staged %0d",
              cycle, e, lent_tap[e], balances, wire_cells(e), granted,
              total_started[e] - total_written[e] - total_cut[e], staged);
        if (credit_mismatches == 0 && tb_bpsw_top.env != null)
          tb_bpsw_top.env.fail({"egress credit does not add up at ", first_mismatch});
        credit_mismatches++;
      end
      if (in_window) begin
        lent_sum[e] += longint'(lent_tap[e]);
        for (int l = 0; l < NUM_LEAVES; l++) bal_sum[l][e] += longint'(bal_tap[l][e]);
        wire_sum[e] += longint'(wire_cells(e));
        unstarted_sum[e] += longint'(total_spent[e] - total_started[e]);
        fabric_sum[e] += longint'(total_started[e] - total_written[e] - total_cut[e]);
        wait_ask_sum[e] += longint'(wait_ask_tap[e]);
        wait_cells_sum[e] += longint'(wait_cells_tap[e]);
      end
    end

    // Grants at plane selection
    for (int l = 0; l < NUM_LEAVES; l++) begin
      for (int i = 0; i < PPL; i++) begin
        if (spend_tap[l][i]) begin
          int e;
          e = int'(ecr_short_port[l][i]);
          total_spent[e] += longint'(spend_cells[l][i]);
          grant_q[stream_key(l * PPL + i, e, int'(spend_ivc[l][i]))].push_back(cycle);
          grant_cells_q[stream_key(l * PPL + i, e, int'(spend_ivc[l][i]))].push_back(
              int'(spend_cells[l][i]));
        end
      end
    end

    // Start cells taken from the read ports, a cycle before their answer
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rp_start_r[p] && bpsw_top.rp_rsp_valid[p] && bpsw_top.rp_rsp_grant[p]) begin
        int key;
        int e;
        e = int'(rp_dst_r[p]);
        key = stream_key(p, e, int'(rp_ivc_r[p]));
        if (grant_q[key].size() == 0) begin
          unmatched++;
        end else begin
          longint unsigned granted_at;
          granted_at = grant_q[key].pop_front();
          started_q[key].push_back(granted_at);
          // The grant's cells move from the unstarted part to the fabric part
          total_started[e] += longint'(grant_cells_q[key].pop_front());
          if (in_window) begin
            to_start_sum[e] += cycle - 1 - granted_at;
            to_start_count[e]++;
          end
        end
      end
    end

    // Cells written into staging, start cells matched to their grant, and
    // end cells leaving staging
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int k = 0; k < TX_LANES; k++) begin
        if (tx_in_tap[e][k]) begin
          total_written[e]++;
          if (bpsw_top.lane_cell[e][k].sop) begin
            int key;
            key = stream_key(int'(bpsw_top.lane_cell[e][k].sb.src_port), e,
                             int'(ivc_index(bpsw_top.lane_cell[e][k].ivc)));
            if (started_q[key].size() == 0) begin
              unmatched++;
            end else begin
              longint unsigned granted_at;
              granted_at = started_q[key].pop_front();
              staged_q[e*NUM_IVCS+int'(ivc_index(bpsw_top.lane_cell[e][k].ivc))].push_back(
                  granted_at);
              if (in_window) begin
                to_stage_sum[e] += cycle - granted_at;
                to_stage_count[e]++;
              end
            end
          end
        end
      end
      total_cut[e] += longint'(cut_tap[e]);
      if (leave_tap[e]) begin
        int slot;
        slot = e * NUM_IVCS + int'(leave_ivc[e]);
        if (staged_q[slot].size() == 0) begin
          unmatched++;
        end else begin
          longint unsigned granted_at;
          granted_at = staged_q[slot].pop_front();
          if (in_window) begin
            to_leave_sum[e] += cycle - granted_at;
            to_leave_count[e]++;
          end
        end
      end
    end
  endfunction

  // Count rebinds that meet another port of the leaf on their new plane, and
  // the cycles in which an active port shares its plane. A port is active for
  // 32 cycles after a remote grant.
  function automatic void count_planes();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int leaf_base;
      leaf_base = (p / PPL) * PPL;
      if (chooser_tap[p]) begin
        choices[p]++;
        first_recent[p] += longint'(first_recent_tap[p]);
        for (int q = leaf_base; q < leaf_base + PPL; q++) begin
          if (q != p && chooser_tap[q] && row_tap[q] == row_tap[p] && first_plane[q] == first_plane[p]) begin
            first_shared[p]++;
            break;
          end
        end
      end
      if (rebind_tap[p]) begin
        rebinds[p]++;
        no_credit[p] += longint'(no_credit_tap[p]);
        for (int q = leaf_base; q < leaf_base + PPL; q++) begin
          if (q != p && rebind_tap[q] && bind_plane[q] == bind_plane[p]) begin
            same_cycle[p]++;
            break;
          end
        end
        for (int q = leaf_base; q < leaf_base + PPL; q++) begin
          if (q != p && last_plane[q] == int'(bind_plane[p]) && cycle - last_grant[q] < 32) begin
            onto_busy[p]++;
            break;
          end
        end
      end
      if (last_plane[p] >= 0 && cycle - last_grant[p] < 32) begin
        active_cycles[p]++;
        for (int q = leaf_base; q < leaf_base + PPL; q++) begin
          if (q != p && last_plane[q] == last_plane[p] && cycle - last_grant[q] < 32) begin
            shared_cycles[p]++;
            break;
          end
        end
      end
    end
    for (int l = 0; l < NUM_LEAVES; l++) begin
      bit shared;
      shared = 0;
      for (int p = l * PPL; p < (l + 1) * PPL; p++) begin
        for (int q = p + 1; q < (l + 1) * PPL; q++) begin
          if (last_plane[p] >= 0 && cycle - last_grant[p] < 32 && last_plane[q] == last_plane[p]
              && cycle - last_grant[q] < 32)
            shared = 1;
        end
      end
      leaf_shared[l] += longint'(shared);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bind_tap[p]) begin
        plane_grants[p][bind_plane[p]]++;
        last_plane[p] = int'(bind_plane[p]);
        last_grant[p] = cycle;
      end
    end
  endfunction

  function automatic real rate(longint unsigned count, longint unsigned span);
    return span == 0 ? 0.0 : real'(count) / real'(span);
  endfunction

  function automatic void show_port(string name, longint unsigned issue, longint unsigned refuse,
                                    longint unsigned wait_count, longint unsigned retry,
                                    longint unsigned tx_count, longint unsigned span);
    real issue_rate;
    real refuse_rate;
    real wait_rate;
    real retry_rate;
    real tx_rate;
    issue_rate = rate(issue, span);
    refuse_rate = rate(refuse, span);
    wait_rate = rate(wait_count, span);
    retry_rate = rate(retry, span);
    tx_rate = rate(tx_count, span);
    $display("perf: %4s  %5.3f  %7.3f  %9.3f  %10.3f  %5.3f", name, issue_rate, refuse_rate,
             wait_rate, retry_rate, tx_rate);
  endfunction

  function automatic void show_link(int leaf, int plane, longint unsigned up_count,
                                    longint unsigned down_count, longint unsigned hol_count,
                                    longint unsigned span);
    real up_rate;
    real down_rate;
    real hol_rate;
    up_rate   = rate(up_count, span);
    down_rate = rate(down_count, span);
    hol_rate  = rate(hol_count, span);
    $display("perf: %4d %5d  %6.3f  %8.3f  %17.3f", leaf, plane, up_rate, down_rate, hol_rate);
  endfunction

  // Print the egress credit places of the ports first to last - 1, averaged over them
  function automatic void show_place(string name, int first, int last);
    longint unsigned span;
    longint unsigned lent;
    longint unsigned leaf_bal[NUM_LEAVES];
    longint unsigned network;
    longint unsigned unstarted;
    longint unsigned fabric;
    longint unsigned staged;
    longint unsigned asks;
    longint unsigned asked;
    longint unsigned start_total;
    longint unsigned start_n;
    longint unsigned stage_total;
    longint unsigned stage_n;
    longint unsigned leave_total;
    longint unsigned leave_n;
    span = (window_stop - window_start) * longint'(last - first);
    lent = 0;
    foreach (leaf_bal[l]) leaf_bal[l] = 0;
    network = 0;
    unstarted = 0;
    fabric = 0;
    staged = 0;
    asks = 0;
    asked = 0;
    start_total = 0;
    start_n = 0;
    stage_total = 0;
    stage_n = 0;
    leave_total = 0;
    leave_n = 0;
    for (int p = first; p < last; p++) begin
      lent += lent_sum[p];
      for (int l = 0; l < NUM_LEAVES; l++) leaf_bal[l] += bal_sum[l][p];
      network += wire_sum[p];
      unstarted += unstarted_sum[p];
      fabric += fabric_sum[p];
      staged += stage_sum[p];
      asks += wait_ask_sum[p];
      asked += wait_cells_sum[p];
      start_total += to_start_sum[p];
      start_n += to_start_count[p];
      stage_total += to_stage_sum[p];
      stage_n += to_stage_count[p];
      leave_total += to_leave_sum[p];
      leave_n += to_leave_count[p];
    end
    $display(
        "perf: %4s  %5.2f  %5.2f  %5.2f  %5.2f  %5.2f  %5.2f  %7.2f  %9.2f  %6.2f  %6.2f  %12.2f  %11.2f  %8.1f  %8.1f  %8.1f",
        name, real'(STG_CELLS) - rate(lent, span), rate(lent, span), rate(leaf_bal[0], span),
        rate(leaf_bal[1], span), rate(leaf_bal[2], span), rate(leaf_bal[3], span), rate(network, span),
        rate(unstarted, span), rate(fabric, span), rate(staged, span), rate(asks, span),
        rate(asked, span), rate(start_total, start_n), rate(stage_total, stage_n),
        rate(leave_total, leave_n));
  endfunction

  // Print the per-hop rates of the window
  task automatic report();
    longint unsigned span;
    longint unsigned sum_issue;
    longint unsigned sum_retry;
    longint unsigned sum_refuse;
    longint unsigned sum_wait;
    longint unsigned sum_tx;
    longint unsigned sum_empty;
    longint unsigned sum_stage;
    longint unsigned sum_ecr_wait;
    longint unsigned sum_ecr_short;
    span = window_stop - window_start;
    $display("perf: window from cycle %0d, %0d cycles, rates in events a cycle", window_start,
             span);

    // Read ports and tx inputs
    $display("perf: port  issue  refused  lane_wait  bank_retry  tx_in");
    sum_issue = 0;
    sum_retry = 0;
    sum_refuse = 0;
    sum_wait = 0;
    sum_tx = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      show_port($sformatf("%4d", p), issued[p], refusals[p], lane_waits[p], retries[p], tx_in[p],
                span);
      sum_issue += issued[p];
      sum_retry += retries[p];
      sum_refuse += refusals[p];
      sum_wait += lane_waits[p];
      sum_tx += tx_in[p];
    end
    show_port("mean", sum_issue, sum_refuse, sum_wait, sum_retry, sum_tx, span * NUM_PORTS);

    // Egress credit and staging per egress port
    $display("perf: port  empty  staged  ecr_wait  ecr_short  asks  cells_ask  ask_delay  tlps  cells_tlp");
    sum_empty = 0;
    sum_stage = 0;
    sum_ecr_wait = 0;
    sum_ecr_short = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("perf: %4d  %5.3f  %6.2f  %8.3f  %9.3f  %4d  %9.2f  %9.2f  %4d  %9.2f", p,
               rate(empty[p], span), rate(stage_sum[p], span), rate(ecr_wait[p], span),
               rate(ecr_short[p], span), asks[p], rate(ask_cells[p], asks[p]),
               rate(grant_delay[p], ecr_grants[p]), tlp_grants[p], rate(tlp_cells[p], tlp_grants[p]));
      sum_empty += empty[p];
      sum_stage += stage_sum[p];
      sum_ecr_wait += ecr_wait[p];
      sum_ecr_short += ecr_short[p];
    end
    $display("perf: mean  %5.3f  %6.2f  %8.3f  %9.3f", rate(sum_empty, span * NUM_PORTS),
             rate(sum_stage, span * NUM_PORTS), rate(sum_ecr_wait, span * NUM_PORTS),
             rate(sum_ecr_short, span * NUM_PORTS));

    // Where the lent egress credit sits, and the cycles from a grant at plane selection
    $display("perf: egress credit by place, mean cells of the %0d-cell pool, and mean cycles from a grant",
             STG_CELLS);
    $display(
        "perf: port  free   lent  leaf0  leaf1  leaf2  leaf3  network  unstarted  fabric  staged  asks_waiting  cells_asked  to_start  to_stage  to_leave");
    for (int p = 0; p < NUM_PORTS; p++) begin
      show_place($sformatf("%4d", p), p, p + 1);
    end
    show_place("mean", 0, NUM_PORTS);
    if (credit_mismatches != 0)
      $display("perf: egress credit does not add up in %0d port cycles, first at %s",
               credit_mismatches, first_mismatch);
    else
      $display("perf: egress credit adds up in every cycle and port since reset");
    if (unmatched != 0) begin
      $display("perf: %0d start or end events found no earlier grant of their stream", unmatched);
      if (tb_bpsw_top.env != null)
        tb_bpsw_top.env.fail($sformatf("%0d probe events found no grant of their stream", unmatched));
    end

    // Uplinks and downlinks
    $display("perf: leaf plane  uplink  downlink  downlink_hol_wait");
    for (int l = 0; l < NUM_LEAVES; l++) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        show_link(l, k, up_cells[l][k], dn_cells[l][k], dn_hol[l][k], span);
      end
    end

    // Plane selection per ingress port
    $display("perf: port  choices  first_shared  first_recent");
    for (int p = 0; p < NUM_PORTS; p++)
      $display("perf: %4d  %7d  %12d  %12d", p, choices[p], first_shared[p], first_recent[p]);
    $display("perf: port  rebinds  same_cycle  onto_busy  no_credit  shared  grants by plane");
    for (int p = 0; p < NUM_PORTS; p++) begin
      string grants;
      grants = "";
      for (int k = 0; k < NUM_PLANES; k++) grants = {grants, $sformatf(" %0d", plane_grants[p][k])};
      $display("perf: %4d  %7d  %10d  %9d  %9d  %6.3f %s", p, rebinds[p], same_cycle[p], onto_busy[p],
               no_credit[p], rate(shared_cycles[p], active_cycles[p]), grants);
    end
    for (int l = 0; l < NUM_LEAVES; l++)
      $display("perf: leaf %0d: two active ports share a plane in %5.3f of cycles", l,
               rate(leaf_shared[l], span));
  endtask

endmodule

bind bpsw_top bpsw_top_probe #(
    .PORTS_PER_LEAF(PORTS_PER_LEAF),
    .NUM_PLANES(NUM_PLANES)
) u_perf_probe (.i_clk(i_clk));
