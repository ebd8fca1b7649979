// Plane selection of one leaf

module bpsw_plsel
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
#(
    parameter int LEAF_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF,
    localparam int PPL = PORTS_PER_LEAF,
    localparam int NPL = NUM_PLANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the ordering queues
    input  logic    [PPL-1:0] i_req_valid,
    input  ps_req_t [PPL-1:0] i_req,
    output logic    [PPL-1:0] o_rsp_valid,
    output ps_rsp_t [PPL-1:0] o_rsp,

    // Acks from every tx
    input logic [NUM_PORTS-1:0] i_ack_valid,
    input ack_t [NUM_PORTS-1:0] i_ack,

    // Local acks, one per read port at the leaf's grant of a start cell
    input logic [PPL-1:0] i_loc_ack_valid,
    input ack_t [PPL-1:0] i_loc_ack,

    // Egress credit requests and releases, one channel per destination leaf
    output logic     [NUM_LEAVES-1:0] o_ecr_valid,
    output ecr_req_t [NUM_LEAVES-1:0] o_ecr,

    // Egress credit grants from every tx port
    input logic       [NUM_PORTS-1:0] i_ecg_valid,
    input ecr_grant_t [NUM_PORTS-1:0] i_ecg,

    // Leaf credit and uplink traffic
    // Local tx credit is the read port's concern
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] i_tx_crd_avail,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [NPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] i_up_crd_avail,
    // The depth estimate is counted from grants, so the uplink cells are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [NPL-1:0]                              i_up_valid,
    input cell_t [NPL-1:0]                              i_up_cell
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int LOCAL_BITS = $clog2(PPL);
  localparam int PLANE_BITS = $clog2(NPL);
  localparam int REMOTE = (NUM_LEAVES - 1) * PPL;
  localparam int REMOTE_W = $clog2(REMOTE);
  localparam int REMOTE_STREAMS = REMOTE * NUM_VCS;
  localparam int LOCAL_STREAMS = PPL * NUM_VCS;
  localparam int OWNER_W = 2 * LOCAL_BITS;

  // Uplink credit and depth estimate
  logic [NPL-1:0][NUM_IVCS-1:0] up_crd_r;
  logic [NPL-1:0][NUM_LEAVES-1:0][DEPTH_W-1:0] depth_r;

  // Planes of least score per destination leaf and internal VC
  logic [NUM_LEAVES-1:0][NUM_IVCS-1:0][NPL-1:0] least_r;

  // Stream of plain P that holds each plane per destination leaf and VC, and
  // whether it dispatched on it since the last tick
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_valid_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_used_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0][OWNER_W-1:0] occ_owner_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_valid_nxt;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_used_nxt;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0][OWNER_W-1:0] occ_owner_nxt;

  // Planes that any stream of P dispatched on in this or the last tick
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_busy_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_seen_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_busy_nxt;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] occ_seen_nxt;
  logic [OCC_TICK_W-1:0] occ_tick_r;
  logic [PPL-1:0] occ_wr_valid_r;
  logic [PPL-1:0][LEAF_W-1:0] occ_wr_leaf_r;
  logic [PPL-1:0] occ_wr_vc_r;
  logic [PPL-1:0][PLANE_W-1:0] occ_wr_plane_r;
  logic [PPL-1:0][OWNER_W-1:0] occ_wr_owner_r;

  // Planes of least score among those that no stream holds, for P of each VC
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0][NPL-1:0] least_open_r;
  logic [NUM_LEAVES-1:0][NUM_VCS-1:0] open_any_r;

  // Grants of the last two cycles that the ranking does not show yet
  logic [1:0][PPL-1:0] pick_valid_r;
  logic [1:0][PPL-1:0][LEAF_W-1:0] pick_leaf_r;
  logic [1:0][PPL-1:0][PLANE_W-1:0] pick_plane_r;
  logic [NUM_LEAVES-1:0][NPL-1:0] recent_new;
  logic [NUM_LEAVES-1:0][NPL-1:0] recent_old;

  // Ack application
  ack_app_t [ACK_SLOTS-1:0] app;
  logic [ACK_SLOTS-1:0][REMOTE_W-1:0] app_remote;
  logic [REMOTE-1:0][CNT_W-1:0] ack_cnt_r;

  // Flow table
  logic [PLANE_W-1:0] flow_plane_r[FLOW_ENTRIES];
  logic [FLOW_CNT_W-1:0] flow_cnt_r[FLOW_ENTRIES];

  // Choice stage
  logic [PPL-1:0] s1_valid;
  logic [PPL-1:0] s1_remote;
  logic [PPL-1:0][REMOTE_W-1:0] s1_dst;
  stream_key_t [PPL-1:0] s1_key;
  logic [PPL-1:0] s1_touch_flow;
  stream_t [PPL-1:0] s1_entry;
  logic [PPL-1:0][CNT_W-1:0] s1_local;
  logic [PPL-1:0][PLANE_W-1:0] s1_best;
  logic [PPL-1:0][NPL-1:0] s1_least;
  logic [PPL-1:0][NPL-1:0] s1_free;
  logic [PPL-1:0][ECR_IDX_W-1:0] s1_crd_idx;
  logic [PPL-1:0] s1_open_any;
  logic [LOCAL_BITS-1:0] rr_r;

  // Decision stage
  logic [PPL-1:0] s2_valid_r;
  ps_req_t [PPL-1:0] s2_req_r;
  logic [PPL-1:0] s2_remote_r;
  logic [PPL-1:0][REMOTE_W-1:0] s2_dst_r;
  stream_key_t [PPL-1:0] s2_key_r;
  logic [PPL-1:0] s2_touch_flow_r;
  logic [LOCAL_BITS-1:0] s2_rr_r;
  logic [PPL-1:0] s2_need_ack;
  logic [PPL-1:0] s2_lose;
  stream_t [PPL-1:0] s2_entry_r;
  logic [PPL-1:0][CNT_W-1:0] s2_local_r;
  logic [PPL-1:0][FLOW_CNT_W-1:0] s2_flow_cnt_r;
  logic [PPL-1:0][PLANE_W-1:0] s2_flow_plane_r;
  logic [PPL-1:0][PLANE_W-1:0] s2_best_r;
  logic [PPL-1:0][NPL-1:0] s2_least_r;
  logic [PPL-1:0][NPL-1:0] s2_free_r;
  logic [PPL-1:0] s2_open_any_r;
  logic [PPL-1:0][LEAF_W-1:0] s2_leaf;
  logic [PPL-1:0][LEAF_W+IVC_W-1:0] s2_row;
  logic [PPL-1:0] s2_chooser;
  logic [PPL-1:0][NPL-1:0] s2_free;
  logic [PPL-1:0] s2_found;
  logic [PPL-1:0][PLANE_W-1:0] s2_pick;
  logic [PPL-1:0] s2_better;
  logic [PPL-1:0][OWNER_W-1:0] s2_owner;
  logic [PPL-1:0] s2_own_clean;
  logic [PPL-1:0] s2_stay;
  logic [PPL-1:0] s2_shared;
  stream_t [PPL-1:0] s2_entry;
  logic [PPL-1:0][CNT_W-1:0] s2_local;
  logic [PPL-1:0][FLOW_CNT_W-1:0] s2_flow_cnt;
  logic [PPL-1:0][PLANE_W-1:0] s2_flow_plane;
  logic [PPL-1:0] s2_no_room;
  logic [PPL-1:0] s2_own_full;
  logic [PPL-1:0] s2_cand;
  logic [PPL-1:0] s2_chained;
  logic [PPL-1:0] grant;
  logic [PPL-1:0][PLANE_W-1:0] plane;
  logic [PPL-1:0] ack_req;
  ack_tag_t [PPL-1:0] tag;
  stream_wr_t [PPL-1:0] stream_wr;
  flow_wr_t [PPL-1:0] flow_wr;

  // Decisions and acks of the previous cycle, not yet visible in the values
  // read with them. Whether they hit the stream in the decision stage is
  // found at choice and registered, to keep the key compares off the decision.
  stream_wr_t [PPL-1:0] last_stream_wr_r;
  logic [PPL-1:0] last_hit_r;
  flow_wr_t [PPL-1:0] last_flow_wr_r;
  logic [PPL-1:0][ACK_SLOTS-1:0] last_ack_hit_r;
  ack_tag_t [PPL-1:0][ACK_SLOTS-1:0] last_ack_tag_r;
  logic [PPL-1:0] last_loc_ack_hit_r;

  // P decisions of the last cycles, for the refusal chain
  p_decision_t [PPL-1:0][CHAIN_CYCLES-1:0] chain_r;

  function automatic logic [REMOTE_W-1:0] remote_of(logic [PORT_W-1:0] port);
    logic [LEAF_W-1:0] rel;
    rel = LEAF_W'(port >> LOCAL_BITS) - LEAF_W'(LEAF_ID) - LEAF_W'(1);
    return REMOTE_W'({rel, port[LOCAL_BITS-1:0]});
  endfunction

  function automatic logic is_remote(logic [PORT_W-1:0] port);
    return (port >> LOCAL_BITS) != PORT_W'(LEAF_ID);
  endfunction

  // First plane set in a row, rotating from a local port
  function automatic logic [PLANE_W-1:0] first_from(logic [NPL-1:0] row, int port);
    logic [PLANE_W-1:0] found;
    found = '0;
    for (int n = NPL - 1; n >= 0; n--) begin
      if (row[(port+n)%NPL]) found = PLANE_W'((port + n) % NPL);
    end
    return found;
  endfunction

  // Register the credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_crd_r <= '0;
    end else begin
      for (int k = 0; k < NPL; k++) begin
        for (int v = 0; v < NUM_IVCS; v++) up_crd_r[k][v] <= i_up_crd_avail[k][v] != '0;
      end
    end
  end

  // Estimate depth per plane and destination leaf from grants and acks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_r <= '0;
    end else begin
      for (int k = 0; k < NPL; k++) begin
        for (int l = 0; l < NUM_LEAVES; l++) begin
          logic [DEPTH_W+LOCAL_BITS:0] level;
          logic [LOCAL_BITS:0] added;
          logic [1:0] back;
          added = '0;
          for (int p = 0; p < PPL; p++) begin
            if (pick_valid_r[0][p] && int'(pick_plane_r[0][p]) == k && int'(pick_leaf_r[0][p]) == l)
              added = added + (LOCAL_BITS + 1)'(1);
          end
          back = '0;
          for (int a = 0; a < ACK_SLOTS; a++) begin
            if (app[a].valid && int'(app[a].plane) == k
                && (app[a].dst_port >> LOCAL_BITS) == PORT_W'(l))
              back = back + 2'd1;
          end
          level = (DEPTH_W + LOCAL_BITS + 1)'(depth_r[k][l]) + (DEPTH_W + LOCAL_BITS + 1)'(added);
          level = (level > (DEPTH_W + LOCAL_BITS + 1)'(back))
              ? level - (DEPTH_W + LOCAL_BITS + 1)'(back) : '0;
          depth_r[k][l] <= (level > (DEPTH_W + LOCAL_BITS + 1)'({DEPTH_W{1'b1}}))
              ? '1 : DEPTH_W'(level);
        end
      end
    end
  end

  // Keep the remote grants that need an ack until the ranking shows them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        pick_valid_r[0][p] <= s2_valid_r[p] && grant[p] && ack_req[p] && s2_remote_r[p];
      end
      pick_valid_r[1] <= pick_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    pick_leaf_r[0]  <= s2_leaf;
    pick_plane_r[0] <= plane;
    pick_leaf_r[1]  <= pick_leaf_r[0];
    pick_plane_r[1] <= pick_plane_r[0];
  end

  // Mark the planes of those grants per destination leaf. The choice stage
  // masks the older pair and the decision stage the newest one, because the
  // ranking lags a grant by three cycles.
  always_comb begin
    recent_new = '0;
    recent_old = '0;
    for (int p = 0; p < PPL; p++) begin
      if (pick_valid_r[0][p]) recent_new[pick_leaf_r[0][p]][PLANE_BITS'(pick_plane_r[0][p])] = 1'b1;
      for (int h = 0; h < 2; h++) begin
        if (pick_valid_r[h][p])
          recent_old[pick_leaf_r[h][p]][PLANE_BITS'(pick_plane_r[h][p])] = 1'b1;
      end
    end
  end

  // Rank the planes a cycle ahead of the requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      least_r <= '1;
    end else begin
      for (int l = 0; l < NUM_LEAVES; l++) begin
        logic [NPL-1:0][NPL-1:0] shallower;

        // Compare depths once per leaf and share them among the internal VCs
        for (int k = 0; k < NPL; k++) begin
          for (int j = 0; j < NPL; j++) shallower[k][j] = depth_r[j][l] < depth_r[k][l];
        end

        // Let a plane with credit beat one without, then the shallower one
        for (int v = 0; v < NUM_IVCS; v++) begin
          for (int k = 0; k < NPL; k++) begin
            logic least;
            least = 1'b1;
            for (int j = 0; j < NPL; j++) begin
              if ((up_crd_r[j][v] && !up_crd_r[k][v])
                  || (up_crd_r[j][v] == up_crd_r[k][v] && shallower[k][j]))
                least = 1'b0;
            end
            least_r[l][v][k] <= least;
          end
        end

        // Rank the planes that no stream uses for the P of each VC
        for (int v = 0; v < NUM_VCS; v++) begin
          ivc_t ivc;
          ivc.vc  = 1'(v);
          ivc.cls = CLS_P;
          for (int k = 0; k < NPL; k++) begin
            logic least;
            least = !occ_busy_r[l][v][k];
            for (int j = 0; j < NPL; j++) begin
              if (!occ_busy_r[l][v][j] && ((up_crd_r[j][ivc_index(ivc)] && !up_crd_r[k][ivc_index(ivc)])
                  || (up_crd_r[j][ivc_index(ivc)] == up_crd_r[k][ivc_index(ivc)] && shallower[k][j])))
                least = 1'b0;
            end
            least_open_r[l][v][k] <= least;
          end
          open_any_r[l][v] <= !(&occ_busy_r[l][v]);
        end
      end
    end
  end

  // Record the plain P streams that dispatch on their bound plane, a cycle
  // after the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_wr_valid_r <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        occ_wr_valid_r[p] <= s2_valid_r[p] && grant[p] && s2_remote_r[p] && s2_req_r[p].cls == CLS_P
            && tag[p].on_bound;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      occ_wr_leaf_r[p]  <= s2_leaf[p];
      occ_wr_vc_r[p]    <= s2_req_r[p].dst_vc;
      occ_wr_plane_r[p] <= plane[p];
      occ_wr_owner_r[p] <= OWNER_W'({LOCAL_BITS'(p), s2_req_r[p].dst_port[LOCAL_BITS-1:0]});
    end
  end

  // Hold a plane for the first stream that dispatches on it, and free it when
  // that stream has not dispatched for a whole tick period. A plane that
  // another stream still uses stays closed to rebinds after its holder stops,
  // and that stream takes it at its next dispatch.
  always_comb begin
    occ_valid_nxt = occ_valid_r;
    occ_used_nxt  = occ_used_r;
    occ_owner_nxt = occ_owner_r;
    occ_busy_nxt  = occ_busy_r;
    occ_seen_nxt  = occ_seen_r;
    if (occ_tick_r == '1) begin
      occ_valid_nxt = occ_valid_r & occ_used_r;
      occ_used_nxt  = '0;
      occ_busy_nxt  = occ_seen_r;
      occ_seen_nxt  = '0;
    end
    for (int p = 0; p < PPL; p++) begin
      logic [LEAF_W-1:0] l;
      logic v;
      logic [PLANE_BITS-1:0] k;
      l = occ_wr_leaf_r[p];
      v = occ_wr_vc_r[p];
      k = PLANE_BITS'(occ_wr_plane_r[p]);
      if (occ_wr_valid_r[p]) begin
        occ_busy_nxt[l][v][k] = 1'b1;
        occ_seen_nxt[l][v][k] = 1'b1;
        if (!occ_valid_nxt[l][v][k]) begin
          occ_valid_nxt[l][v][k] = 1'b1;
          occ_owner_nxt[l][v][k] = occ_wr_owner_r[p];
          occ_used_nxt[l][v][k]  = 1'b1;
        end else if (occ_owner_nxt[l][v][k] == occ_wr_owner_r[p]) begin
          occ_used_nxt[l][v][k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_valid_r <= '0;
      occ_used_r  <= '0;
      occ_busy_r  <= '0;
      occ_seen_r  <= '0;
      occ_tick_r  <= '0;
    end else begin
      occ_valid_r <= occ_valid_nxt;
      occ_used_r  <= occ_used_nxt;
      occ_busy_r  <= occ_busy_nxt;
      occ_seen_r  <= occ_seen_nxt;
      occ_tick_r  <= occ_tick_r + OCC_TICK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    occ_owner_r <= occ_owner_nxt;
  end

  // Ack queues
  bpsw_plsel_ackq #(
      .LEAF_ID       (LEAF_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_ackq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ack_valid (i_ack_valid),
      .i_ack       (i_ack),
      .o_app       (app),
      .o_app_remote(app_remote)
  );

  // Read the tables and the ranking
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      ivc_t ivc;
      logic [LEAF_W-1:0] leaf;
      s1_valid[p] = i_req_valid[p];
      s1_remote[p] = is_remote(i_req[p].dst_port);
      s1_dst[p] = s1_remote[p] ? remote_of(i_req[p].dst_port) : '0;
      s1_key[p].is_local = !s1_remote[p];
      s1_key[p].idx = s1_remote[p] ? STREAM_IDX_W'({s1_dst[p], i_req[p].dst_vc})
          : STREAM_IDX_W'({i_req[p].dst_port[LOCAL_BITS-1:0], i_req[p].dst_vc});
      s1_touch_flow[p] = s1_valid[p] && s1_remote[p] && (i_req[p].cls == CLS_CPL
          || (i_req[p].cls == CLS_P && i_req[p].ido && !i_req[p].ro));
      ivc.vc = i_req[p].dst_vc;
      ivc.cls = i_req[p].cls;
      leaf = LEAF_W'(i_req[p].dst_port >> LOCAL_BITS);

      // Let a stream of plain P choose among the planes that no stream holds, when there are any
      s1_open_any[p] = i_req[p].cls == CLS_P && !i_req[p].ro && !i_req[p].ido
          && open_any_r[leaf][i_req[p].dst_vc];
      s1_least[p] = s1_open_any[p] ? least_open_r[leaf][i_req[p].dst_vc]
          : least_r[leaf][ivc_index(ivc)];
      s1_free[p] = s1_least[p] & ~recent_old[leaf];

      // Keep the first least loaded plane, rotating from the port, for a choice without a free plane
      s1_best[p] = first_from(s1_least[p], p);

      s1_crd_idx[p] = ECR_IDX_W'(int'(i_req[p].dst_port) * NUM_IVCS + int'(ivc_index(ivc)));
    end
  end

  // Requests the rule allows, before the room and conflict checks
  logic [PPL-1:0] ready;

  // Egress credit of the requests in the decision stage
  logic [PPL-1:0] crd_ok;
  logic [PPL-1:0] can_ask;
  logic [PPL-1:0][ECR_IDX_W-1:0] crd_idx;
  logic [PPL-1:0] same_entry_cand;
  logic [PPL-1:0] ask_want;
  // Only the credit module needs to know which asks went out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PPL-1:0] ask_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  // Settle conflicts: one dispatch per flow entry, per egress port and per
  // credit balance each cycle. Only a request that would be granted if alone
  // takes the entry or the port from a later one. A refused request would
  // otherwise hold off a request of another port that is asked in step with the
  // rotation, for as long as both keep asking.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      s2_need_ack[p] = s2_valid_r[p] && s2_remote_r[p] && s2_req_r[p].cls != CLS_NP;
      s2_cand[p] = ready[p] && !s2_own_full[p] && crd_ok[p];
    end
    for (int p = 0; p < PPL; p++) begin
      s2_lose[p] = 1'b0;
      for (int q = 0; q < PPL; q++) begin
        logic earlier;
        earlier = LOCAL_BITS'(q - int'(s2_rr_r)) < LOCAL_BITS'(p - int'(s2_rr_r));
        if (q != p && earlier && s2_cand[q] && s2_touch_flow_r[p] && s2_touch_flow_r[q]
            && s2_req_r[q].flow_idx == s2_req_r[p].flow_idx)
          s2_lose[p] = 1'b1;
        if (q != p && earlier && s2_cand[q] && s2_need_ack[p] && s2_need_ack[q]
            && s2_dst_r[q] == s2_dst_r[p])
          s2_lose[p] = 1'b1;
        if (q != p && earlier && s2_cand[q] && s2_valid_r[p] && crd_idx[q] == crd_idx[p])
          s2_lose[p] = 1'b1;
      end
    end
  end

  // Ask for egress credit when only the balance is short, and not while
  // another port may spend the same balance. A port that the balance covers
  // holds off the ask even when it loses a conflict, because waiting for the
  // grants would put the conflict settling in front of the ask choice.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      same_entry_cand[p] = 1'b0;
      for (int q = 0; q < PPL; q++) begin
        if (q != p && s2_cand[q] && crd_idx[q] == crd_idx[p]) same_entry_cand[p] = 1'b1;
      end
      ask_want[p] = ready[p] && !s2_own_full[p] && !crd_ok[p] && can_ask[p] && !same_entry_cand[p];
    end
  end

  bpsw_plsel_ecr #(
      .LEAF_ID       (LEAF_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_ecr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_chk_valid(s2_valid_r),
      .i_chk_req  (s2_req_r),
      .i_chk_idx  (crd_idx),
      .o_crd_ok   (crd_ok),
      .o_can_ask  (can_ask),
      .i_want     (s2_valid_r & ready),
      .i_short    (s2_valid_r & ready & ~s2_own_full & ~crd_ok),
      .i_cand     (s2_cand),
      .i_spend    (s2_valid_r & grant),
      .i_ask      (ask_want),
      .i_rr       (s2_rr_r),
      .o_ask_sent (ask_sent),
      .o_ecr_valid(o_ecr_valid),
      .o_ecr      (o_ecr),
      .i_ecg_valid(i_ecg_valid),
      .i_ecg      (i_ecg)
  );

  // Give the choosers of one row in one cycle distinct free planes. Every
  // chooser counts the earlier ones of its row in the rotating order and takes
  // the free plane of that rank, so no second find is needed.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      ivc_t ivc;
      logic plain_p;
      ivc.vc = s2_req_r[p].dst_vc;
      ivc.cls = s2_req_r[p].cls;
      s2_leaf[p] = LEAF_W'(s2_req_r[p].dst_port >> LOCAL_BITS);
      s2_row[p] = {s2_leaf[p], ivc_index(ivc)};
      plain_p = s2_req_r[p].cls == CLS_P && !s2_req_r[p].ro && !s2_req_r[p].ido;
      s2_owner[p] = OWNER_W'({LOCAL_BITS'(p), s2_req_r[p].dst_port[LOCAL_BITS-1:0]});

      // A stream alone on its plane keeps it. Another one leaves it for a free
      // plane, or without one for a plane of less score.
      s2_own_clean[p] = !occ_valid_r[s2_leaf[p]][s2_req_r[p].dst_vc][PLANE_BITS'(s2_entry[p].plane)]
          || occ_owner_r[s2_leaf[p]][s2_req_r[p].dst_vc][PLANE_BITS'(s2_entry[p].plane)]
          == s2_owner[p];
      s2_stay[p] = s2_own_clean[p]
          || (!s2_open_any_r[p] && s2_least_r[p][PLANE_BITS'(s2_entry[p].plane)]);
      s2_shared[p] = s2_open_any_r[p] && !s2_own_clean[p];
      s2_chooser[p] = s2_valid_r[p] && s2_remote_r[p] && !(plain_p && s2_stay[p]);
    end
    for (int p = 0; p < PPL; p++) begin
      logic [LOCAL_BITS:0] rank;
      logic [PLANE_BITS:0] seen;
      logic [NPL-1:0][PLANE_W-1:0] nth_free;
      rank = '0;
      for (int q = 0; q < PPL; q++) begin
        logic earlier;
        earlier = LOCAL_BITS'(q - int'(s2_rr_r)) < LOCAL_BITS'(p - int'(s2_rr_r));
        if (q != p && earlier && s2_chooser[q] && s2_row[q] == s2_row[p])
          rank = rank + (LOCAL_BITS + 1)'(1);
      end
      s2_free[p] = s2_free_r[p] & ~recent_new[s2_leaf[p]];

      // List the free planes in order first, so that the rank only selects
      seen = '0;
      for (int k = 0; k < NPL; k++) nth_free[k] = '0;
      for (int k = 0; k < NPL; k++) begin
        if (s2_free[p][k]) nth_free[PLANE_BITS'(seen)] = PLANE_W'(k);
        seen = seen + (PLANE_BITS + 1)'(s2_free[p][k]);
      end
      s2_found[p] = 32'(rank) < 32'(seen);
      s2_pick[p] = s2_found[p] ? nth_free[PLANE_BITS'(rank)] : s2_best_r[p];

      // A plain P leaves its bound plane only for a plane found above
      s2_better[p] = !s2_stay[p] && s2_found[p];
    end
  end

  // Stream tables, one per ingress port
  for (genvar p = 0; p < PPL; p++) begin : g_port
    logic [ACK_SLOTS-1:0] ack_valid;
    logic [ACK_SLOTS-1:0][STREAM_IDX_W-1:0] ack_idx;
    ack_tag_t [ACK_SLOTS-1:0] ack_tag;
    logic loc_ack_valid;
    logic [STREAM_IDX_W-1:0] loc_ack_idx;
    wait_t [WAIT_SLOTS-1:0] waits;
    logic wait_hit;
    wait_t wait_entry;
    logic [WAIT_SLOT_W-1:0] wait_slot;
    logic free_valid;
    logic [WAIT_SLOT_W-1:0] free_slot;

    for (genvar a = 0; a < ACK_SLOTS; a++) begin : g_ack
      assign ack_valid[a] = app[a].valid && int'(app[a].src_local) == p;
      assign ack_idx[a]   = STREAM_IDX_W'({app_remote[a], app[a].vc});
      assign ack_tag[a]   = app[a].tag;
    end

    assign loc_ack_valid = i_loc_ack_valid[p];
    assign loc_ack_idx   = STREAM_IDX_W'({i_loc_ack[p].dst_port[LOCAL_BITS-1:0], i_loc_ack[p].vc});

    bpsw_plsel_stream #(
        .REMOTE_STREAMS(REMOTE_STREAMS),
        .LOCAL_STREAMS (LOCAL_STREAMS),
        .INIT_PLANE    (p % NPL)
    ) u_stream (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rd_key       (s1_key[p]),
        .o_rd           (s1_entry[p]),
        .o_rd_local     (s1_local[p]),
        .o_wait         (waits),
        .i_wr           (stream_wr[p]),
        .i_wr_key       (s2_key_r[p]),
        .i_ack_valid    (ack_valid),
        .i_ack_idx      (ack_idx),
        .i_ack_tag      (ack_tag),
        .i_loc_ack_valid(loc_ack_valid),
        .i_loc_ack_idx  (loc_ack_idx)
    );

    // Bring the values read at choice up to date
    always_comb begin
      // Only the counts and the plane of the last decision are forwarded
      /* verilator lint_off UNUSEDSIGNAL */
      stream_wr_t last;
      /* verilator lint_on UNUSEDSIGNAL */
      last = last_stream_wr_r[p];
      s2_entry[p] = s2_entry_r[p];
      s2_local[p] = s2_local_r[p];

      // Take off the acks applied while the tables were read
      for (int a = 0; a < ACK_SLOTS; a++) begin
        if (last_ack_hit_r[p][a]) begin
          s2_entry[p].bound   = s2_entry[p].bound - CNT_W'(last_ack_tag_r[p][a].on_bound);
          s2_entry[p].off_ro  = s2_entry[p].off_ro - CNT_W'(last_ack_tag_r[p][a].off_ro);
          s2_entry[p].off_ido = s2_entry[p].off_ido - CNT_W'(last_ack_tag_r[p][a].off_ido);
        end
      end
      if (last_loc_ack_hit_r[p]) s2_local[p] = s2_local[p] - CNT_W'(1);

      // Add the last decision
      if (last.valid && last_hit_r[p]) begin
        s2_entry[p].bound = s2_entry[p].bound + CNT_W'(last.inc_bound);
        s2_entry[p].off_ro = s2_entry[p].off_ro + CNT_W'(last.inc_ro);
        s2_entry[p].off_ido = s2_entry[p].off_ido + CNT_W'(last.inc_ido);
        s2_local[p] = s2_local[p] + CNT_W'(last.inc_local);
        if (last.rebind) s2_entry[p].plane = last.plane;
      end

      s2_flow_cnt[p]   = s2_flow_cnt_r[p];
      s2_flow_plane[p] = s2_flow_plane_r[p];
      for (int q = 0; q < PPL; q++) begin
        if (last_flow_wr_r[q].valid && last_flow_wr_r[q].idx == s2_req_r[p].flow_idx) begin
          s2_flow_cnt[p]   = s2_flow_cnt_r[p] + FLOW_CNT_W'(1);
          s2_flow_plane[p] = last_flow_wr_r[q].plane;
        end
      end
    end

    // Find the wait of the stream and a free slot. With every slot taken, a
    // new wait takes over one whose count is at zero, because that entry may
    // be held for egress credit for thousands of cycles. It waits again from
    // its stream's count when it is next refused.
    always_comb begin
      logic done_valid;
      logic [WAIT_SLOT_W-1:0] done_slot;
      wait_hit   = 1'b0;
      wait_slot  = '0;
      free_valid = 1'b0;
      free_slot  = '0;
      done_valid = 1'b0;
      done_slot  = '0;
      for (int w = WAIT_SLOTS - 1; w >= 0; w--) begin
        if (waits[w].valid && waits[w].key == s2_key_r[p]) begin
          wait_hit  = 1'b1;
          wait_slot = WAIT_SLOT_W'(w);
        end
        if (!waits[w].valid) begin
          free_valid = 1'b1;
          free_slot  = WAIT_SLOT_W'(w);
        end
        if (waits[w].valid && waits[w].rem == '0) begin
          done_valid = 1'b1;
          done_slot  = WAIT_SLOT_W'(w);
        end
      end
      if (!free_valid) begin
        free_valid = done_valid;
        free_slot  = done_slot;
      end
      wait_entry = waits[wait_slot];
    end

    // Refuse a P of a stream whose P was refused in the last few cycles. The
    // ordering queue may ask for a P while an older one is still here. Its own
    // earlier refusal does not count, because a P refused for egress credit is
    // asked again within the window and would otherwise never pass.
    always_comb begin
      s2_chained[p] = 1'b0;
      for (int c = 0; c < CHAIN_CYCLES; c++) begin
        if (chain_r[p][c].valid && chain_r[p][c].denied && chain_r[p][c].key == s2_key_r[p]
            && chain_r[p][c].desc != s2_req_r[p].desc)
          s2_chained[p] = 1'b1;
      end
    end

    // Own limits first, then the conflicts and the egress credit
    assign s2_own_full[p] = (s2_remote_r[p] && s2_req_r[p].cls != CLS_NP
            && ack_cnt_r[s2_dst_r[p]] == CNT_W'(ACK_DEPTH))
        || (s2_touch_flow_r[p] && s2_flow_cnt[p] == FLOW_CNT_MAX)
        || (!s2_remote_r[p] && s2_req_r[p].cls == CLS_P && s2_local[p] == CNT_W'(LOC_DEPTH));
    assign s2_no_room[p] = s2_own_full[p] || s2_lose[p] || !crd_ok[p];

    bpsw_plsel_rule u_rule (
        .i_req        (s2_req_r[p]),
        .i_valid      (s2_valid_r[p]),
        .i_remote     (s2_remote_r[p]),
        .i_stream     (s2_entry[p]),
        .i_local_cnt  (s2_local[p]),
        .i_wait_hit   (wait_hit),
        .i_wait       (wait_entry),
        .i_wait_slot  (wait_slot),
        .i_free_valid (free_valid),
        .i_free_slot  (free_slot),
        .i_flow_cnt   (s2_flow_cnt[p]),
        .i_flow_plane (s2_flow_plane[p]),
        .i_best_plane (s2_pick[p]),
        .i_best_better(s2_better[p]),
        .i_free_any   (|s2_free[p]),
        .i_shared     (s2_shared[p]),
        .i_no_room    (s2_no_room[p]),
        .i_chained    (s2_chained[p]),
        .o_ready      (ready[p]),
        .o_grant      (grant[p]),
        .o_plane      (plane[p]),
        .o_ack_req    (ack_req[p]),
        .o_tag        (tag[p]),
        .o_stream_wr  (stream_wr[p]),
        .o_flow_wr    (flow_wr[p])
    );

    // Keep the acks of this cycle that hit the stream read, for the correction of the next
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_ack_hit_r[p] <= '0;
        last_loc_ack_hit_r[p] <= 1'b0;
      end else begin
        for (int a = 0; a < ACK_SLOTS; a++) begin
          last_ack_hit_r[p][a] <= ack_valid[a] && !s1_key[p].is_local && ack_idx[a] == s1_key[p].idx;
        end
        last_loc_ack_hit_r[p] <= loc_ack_valid && s1_key[p].is_local && loc_ack_idx == s1_key[p].idx;
      end
    end

    always_ff @(posedge i_clk) last_ack_tag_r[p] <= ack_tag;
  end

  // Pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= '0;
      rr_r <= '0;
      s2_rr_r <= '0;
      last_stream_wr_r <= '0;
      last_flow_wr_r <= '0;
      chain_r <= '0;
      o_rsp_valid <= '0;
    end else begin
      s2_valid_r <= s1_valid;
      rr_r <= rr_r + LOCAL_BITS'(1);
      s2_rr_r <= rr_r;
      for (int p = 0; p < PPL; p++) begin
        last_stream_wr_r[p] <= s2_valid_r[p] ? stream_wr[p] : '0;
        last_flow_wr_r[p] <= s2_valid_r[p] ? flow_wr[p] : '0;
        chain_r[p][0].valid <= s2_valid_r[p] && s2_req_r[p].cls == CLS_P;
        chain_r[p][0].key <= s2_key_r[p];
        chain_r[p][0].desc <= s2_req_r[p].desc;
        chain_r[p][0].denied <= !grant[p];
        for (int c = 1; c < CHAIN_CYCLES; c++) chain_r[p][c] <= chain_r[p][c-1];
      end
      o_rsp_valid <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      s2_req_r[p] <= i_req[p];
      s2_remote_r[p] <= s1_remote[p];
      s2_dst_r[p] <= s1_dst[p];
      s2_key_r[p] <= s1_key[p];
      s2_touch_flow_r[p] <= s1_touch_flow[p];
      s2_entry_r[p] <= s1_entry[p];
      s2_local_r[p] <= s1_local[p];
      s2_flow_cnt_r[p] <= flow_cnt_r[i_req[p].flow_idx];
      s2_flow_plane_r[p] <= flow_plane_r[i_req[p].flow_idx];
      s2_best_r[p] <= s1_best[p];
      s2_least_r[p] <= s1_least[p];
      s2_free_r[p] <= s1_free[p];
      s2_open_any_r[p] <= s1_open_any[p];
      last_hit_r[p] <= s1_key[p] == s2_key_r[p];
      crd_idx[p] <= s1_crd_idx[p];
      o_rsp[p].grant <= grant[p];
      o_rsp[p].plane <= plane[p];
      o_rsp[p].ack_req <= ack_req[p];
      o_rsp[p].tag <= tag[p];
      o_rsp[p].desc <= s2_req_r[p].desc;
    end
  end

  // Flow table: one dispatch per entry each cycle, and acks as deltas
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FLOW_ENTRIES; f++) begin
        flow_cnt_r[f]   <= '0;
        flow_plane_r[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FLOW_ENTRIES; f++) begin
        logic inc;
        logic [1:0] dec;
        logic [PLANE_W-1:0] plane_in;
        inc = 1'b0;
        dec = '0;
        plane_in = '0;

        // Merge the writers with an OR, because at most one port dispatches on an entry
        for (int p = 0; p < PPL; p++) begin
          if (s2_valid_r[p] && flow_wr[p].valid && int'(flow_wr[p].idx) == f) begin
            inc = 1'b1;
            plane_in = plane_in | flow_wr[p].plane;
          end
        end
        if (inc) flow_plane_r[f] <= plane_in;
        for (int a = 0; a < ACK_SLOTS; a++) begin
          if (app[a].valid && app[a].tag.flow_vld && int'(app[a].tag.flow_idx) == f)
            dec = dec + 2'd1;
        end
        flow_cnt_r[f] <= flow_cnt_r[f] + FLOW_CNT_W'(inc) - FLOW_CNT_W'(dec);
      end
    end
  end

  // Count acks due per egress port to bound the ack queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_cnt_r <= '0;
    end else begin
      for (int r = 0; r < REMOTE; r++) begin
        logic inc;
        logic [1:0] dec;
        inc = 1'b0;
        dec = '0;
        for (int p = 0; p < PPL; p++) begin
          if (s2_valid_r[p] && grant[p] && ack_req[p] && s2_remote_r[p] && int'(s2_dst_r[p]) == r)
            inc = 1'b1;
        end
        for (int a = 0; a < ACK_SLOTS; a++) begin
          if (app[a].valid && int'(app_remote[a]) == r) dec = dec + 2'd1;
        end
        ack_cnt_r[r] <= ack_cnt_r[r] + CNT_W'(inc) - CNT_W'(dec);
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_geometry : assert (PPL == 2 ** LOCAL_BITS && NPL == 2 ** PLANE_BITS && NPL <= MAX_PLANES);
  end

  for (genvar p = 0; p < PPL; p++) begin : g_check
    // A pinned flow is never dispatched on another plane
    a_flow_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && flow_wr[p].valid && flow_cnt_r[flow_wr[p].idx] != '0
        |-> flow_plane_r[flow_wr[p].idx] == flow_wr[p].plane);
    a_one_flow_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && flow_wr[p].valid |-> !(|(flow_touch_other(
        p
    ))));
    a_ack_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && grant[p] && ack_req[p] && s2_remote_r[p]
        |-> ack_cnt_r[s2_dst_r[p]] < CNT_W'(ACK_DEPTH));
    a_local_ack_own_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_loc_ack_valid[p] |-> i_loc_ack[p].cls == CLS_P
        && i_loc_ack[p].src_port == PORT_W'(LEAF_ID * PPL + p)
        && !is_remote(
        i_loc_ack[p].dst_port
    ));
    a_no_p_after_refusal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && grant[p] && s2_req_r[p].cls == CLS_P |-> !s2_chained[p]);
    a_plane_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_valid[p] && o_rsp[p].grant |-> int'(o_rsp[p].plane) < NPL);
    a_response_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] |-> ##PS_LAT o_rsp_valid[p]);
    a_response_only_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[p] |-> $past(
        i_req_valid[p], PS_LAT
    ));

    // A rebind takes a free plane that no other rebind of its row takes
    a_rebind_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && stream_wr[p].rebind |-> s2_free[p][PLANE_BITS'(plane[p])]);
    a_rebind_spread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r[p] && stream_wr[p].rebind |-> !(|(rebind_same_plane(
        p
    ))));
  end

  function automatic logic [PPL-1:0] rebind_same_plane(int p);
    logic [PPL-1:0] hit;
    for (int q = 0; q < PPL; q++) begin
      hit[q] = q != p && s2_valid_r[q] && stream_wr[q].rebind && s2_row[q] == s2_row[p]
          && plane[q] == plane[p];
    end
    return hit;
  endfunction

  function automatic logic [PPL-1:0] flow_touch_other(int p);
    logic [PPL-1:0] hit;
    for (int q = 0; q < PPL; q++) begin
      hit[q] = q != p && s2_valid_r[q] && flow_wr[q].valid && flow_wr[q].idx == flow_wr[p].idx;
    end
    return hit;
  endfunction

  for (genvar f = 0; f < FLOW_ENTRIES; f++) begin : g_flow_check
    logic [1:0] dec;
    always_comb begin
      dec = '0;
      for (int a = 0; a < ACK_SLOTS; a++) begin
        if (app[a].valid && app[a].tag.flow_vld && int'(app[a].tag.flow_idx) == f) dec = dec + 2'd1;
      end
    end
    a_flow_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) FLOW_CNT_W'(dec) <= flow_cnt_r[f]);
  end

  // A held plane is never offered to a rebind
  a_holder_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (occ_valid_r & ~occ_busy_r) == '0);

  for (genvar r = 0; r < REMOTE; r++) begin : g_ack_check
    a_ack_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(app[0].valid && int'(app_remote[0]) == r) || ack_cnt_r[r] != '0);
  end
`endif

endmodule
