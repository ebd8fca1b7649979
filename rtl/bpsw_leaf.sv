// Leaf cell switch

module bpsw_leaf
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
#(
    parameter int LEAF_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read ports
    input  logic  [PORTS_PER_LEAF-1:0] i_rp_valid,
    input  cell_t [PORTS_PER_LEAF-1:0] i_rp_cell,
    output logic  [PORTS_PER_LEAF-1:0] o_rp_rsp_valid,
    output logic  [PORTS_PER_LEAF-1:0] o_rp_rsp_grant,

    // Read-port status
    output logic       [           PORTS_PER_LEAF-1:0][NUM_IVCS-1:0]                o_rp_open,
    output logic       [           PORTS_PER_LEAF-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] o_rp_crd,
    output fab_start_t [PORTS_PER_LEAF+NUM_PLANES-1:0][NUM_IVCS-1:0]                o_start,

    // Acks of local start cells
    output logic [PORTS_PER_LEAF-1:0] o_loc_ack_valid,
    output ack_t [PORTS_PER_LEAF-1:0] o_loc_ack,

    // Credit for plane selection
    output logic [PORTS_PER_LEAF-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] o_tx_crd_avail,
    output logic [    NUM_PLANES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] o_up_crd_avail,

    // Uplinks
    output logic  [NUM_PLANES-1:0]               o_up_valid,
    output cell_t [NUM_PLANES-1:0]               o_up_cell,
    input  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0] i_up_crd,

    // Downlinks
    input  logic  [NUM_PLANES-1:0]               i_dn_valid,
    input  cell_t [NUM_PLANES-1:0]               i_dn_cell,
    output logic  [NUM_PLANES-1:0][NUM_IVCS-1:0] o_dn_crd,

    // Tx lanes
    output logic  [PORTS_PER_LEAF-1:0][TX_LANES-1:0]               o_tx_valid,
    output cell_t [PORTS_PER_LEAF-1:0][TX_LANES-1:0]               o_tx_cell,
    input  logic  [PORTS_PER_LEAF-1:0][TX_LANES-1:0][NUM_IVCS-1:0] i_tx_crd
);

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NUM_IN = PPL + NUM_PLANES;
  localparam int NUM_LANES = PPL * TX_LANES;
  localparam int NUM_OUT = NUM_LANES + NUM_PLANES;
  localparam int NUM_TGT = PPL + NUM_PLANES;
  localparam int IN_W = $clog2(NUM_IN);
  localparam int OUT_W = $clog2(NUM_OUT);
  localparam int LOCAL_BITS = $clog2(PPL);
  localparam int SLOT_W = $clog2(FAB_BUF_CELLS);
  localparam int TX_CRD_W = $clog2(STG_CELLS + 1);
  localparam int CRD_MAX = 2 ** FAB_CRD_W - 1;

  // Head cells of every input and VC
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                head_valid;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                head_sop;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                head_eop;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][   PORT_W-1:0] head_dst;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][  PLANE_W-1:0] head_plane;

  // Downlink buffers
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_valid;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_sop;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_eop;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0][   PORT_W-1:0] dn_head_dst;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0][   SLOT_W-1:0] dn_head_slot;
  cell_t [NUM_PLANES-1:0]                              dn_rd_cell;

  // Open packets per input and VC
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                open_r;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                open_nxt;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] lane_r;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] lane_nxt;

  // Output lanes held by a packet, and the next owner named per target
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0]                held_r;
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0]                held_nxt;
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0]                named_r;
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0]                named_nxt;
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0][     IN_W-1:0] next_r;
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0][     IN_W-1:0] next_nxt;

  // Credit state
  logic  [ NUM_LANES-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] lane_crd_r;
  logic  [ NUM_LANES-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] lane_crd_nxt;
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0]                out_can;
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0]                out_ret;
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] out_pub;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0]                up_can;
  logic  [NUM_PLANES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_avail;
  logic                                                toggle_r;

  // Start lanes per target
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0]                tgt_free;
  logic  [   NUM_TGT-1:0][NUM_IVCS-1:0][    OUT_W-1:0] tgt_lane;

  // Requests
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                req;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] req_out;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                start_ask;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] start_tgt;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                refused_r;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] refused_tgt_r;

  // Allocation
  logic  [    NUM_IN-1:0]                              in_gnt;
  logic  [    NUM_IN-1:0][   IVC_W-1:0]                in_ivc;
  logic  [   NUM_OUT-1:0]                              out_gnt;
  logic  [   NUM_OUT-1:0][    IN_W-1:0]                out_in;
  logic  [   NUM_OUT-1:0][   IVC_W-1:0]                out_ivc;
  logic  [    NUM_IN-1:0]                              gnt_sop;
  logic  [    NUM_IN-1:0]                              gnt_eop;
  logic  [    NUM_IN-1:0][   OUT_W-1:0]                gnt_out;
  logic  [   NUM_OUT-1:0][NUM_IVCS-1:0]                take;
  logic  [    NUM_IN-1:0][NUM_IVCS-1:0]                started;

  // Data path
  cell_t [       PPL-1:0]                              rp_cell_r;
  logic  [NUM_PLANES-1:0][  SLOT_W-1:0]                dn_slot_r;
  logic  [NUM_PLANES-1:0][   IVC_W-1:0]                dn_ivc_r;
  cell_t [    NUM_IN-1:0]                              in_cell;
  cell_t [   NUM_OUT-1:0]                              xbar_cell;
  logic  [   NUM_OUT-1:0]                              xbar_valid_r;
  logic  [   NUM_OUT-1:0][    IN_W-1:0]                xbar_sel_r;
  logic  [   NUM_OUT-1:0]                              out_valid_r;
  cell_t [   NUM_OUT-1:0]                              out_cell_r;

  // Output lane of a target: lane 0 of a tx port, or an uplink
  function automatic logic [OUT_W-1:0] first_lane(int t);
    return (t < PPL) ? OUT_W'(t * TX_LANES) : OUT_W'(NUM_LANES + t - PPL);
  endfunction

  // Downlink input buffers
  for (genvar d = 0; d < NUM_PLANES; d++) begin : g_dn
    bpsw_fab_inbuf u_inbuf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_wr_valid  (i_dn_valid[d]),
        .i_wr_cell   (i_dn_cell[d]),
        .o_head_valid(dn_head_valid[d]),
        .o_head_sop  (dn_head_sop[d]),
        .o_head_eop  (dn_head_eop[d]),
        .o_head_dst  (dn_head_dst[d]),
        .o_head_slot (dn_head_slot[d]),
        .i_pop_valid (in_gnt[PPL+d]),
        .i_pop_ivc   (in_ivc[PPL+d]),
        .i_rd_slot   (dn_slot_r[d]),
        .o_rd_cell   (dn_rd_cell[d]),
        .o_crd       (o_dn_crd[d])
    );
  end

  // Gather the head of every input and VC
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        head_valid[i][v] = i_rp_valid[i] && (ivc_index(i_rp_cell[i].ivc) == IVC_W'(v));
        head_sop[i][v]   = i_rp_cell[i].sop;
        head_eop[i][v]   = i_rp_cell[i].eop;
        head_dst[i][v]   = i_rp_cell[i].sb.dst_port;
        head_plane[i][v] = i_rp_cell[i].sb.plane;
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      head_valid[PPL+d] = dn_head_valid[d];
      head_sop[PPL+d]   = dn_head_sop[d];
      head_eop[PPL+d]   = dn_head_eop[d];
      head_dst[PPL+d]   = dn_head_dst[d];
      head_plane[PPL+d] = '0;
    end
  end

  // Uplink credit counters
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_up
    bpsw_fab_crd u_crd (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_send    (take[NUM_LANES+k]),
        .i_ret     (i_up_crd[k]),
        .o_can_send(up_can[k]),
        .o_avail   (up_avail[k])
    );
  end

  // Credit per output, and the count published with this cycle's returns
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [TX_CRD_W:0] sum;
        out_can[o][v] = lane_crd_r[o][v] != '0;
        out_ret[o][v] = i_tx_crd[o/TX_LANES][o%TX_LANES][v];
        sum = (TX_CRD_W + 1)'(lane_crd_r[o][v]) + (TX_CRD_W + 1)'(out_ret[o][v]);
        out_pub[o][v] = (sum > (TX_CRD_W + 1)'(CRD_MAX)) ? FAB_CRD_W'(CRD_MAX) : FAB_CRD_W'(sum);
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        out_can[NUM_LANES+k][v] = up_can[k][v];
        out_ret[NUM_LANES+k][v] = i_up_crd[k][v];
        out_pub[NUM_LANES+k][v] = up_avail[k][v] + FAB_CRD_W'(i_up_crd[k][v]);
      end
    end
  end

  // Choose the lane a start takes: lane 0 when it is free with credit, else lane 1
  always_comb begin
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] lane1;
        lane0 = first_lane(t);
        lane1 = lane0 + OUT_W'(1);
        if (t >= PPL) begin
          tgt_free[t][v] = !held_r[lane0][v];
          tgt_lane[t][v] = lane0;
        end else begin
          tgt_free[t][v] = !held_r[lane0][v] || !held_r[lane1][v];
          tgt_lane[t][v] = (!held_r[lane0][v] && (out_can[lane0][v] || held_r[lane1][v]
              || !out_can[lane1][v])) ? lane0 : lane1;
        end
      end
    end
  end

  // Route every head to one output
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [LOCAL_BITS-1:0] port;
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] lane1;
        logic [OUT_W-1:0] uplink;
        logic is_local;
        logic ok0;
        logic ok1;
        logic prefer1;
        logic turn;
        int t;
        port = head_dst[i][v][LOCAL_BITS-1:0];
        is_local = (i >= PPL) || ((head_dst[i][v] >> LOCAL_BITS) == PORT_W'(LEAF_ID));
        t = is_local ? int'(port) : PPL + int'(head_plane[i][v]);
        if (t >= NUM_TGT) t = 0;
        lane0 = OUT_W'(port) * OUT_W'(TX_LANES);
        lane1 = lane0 + OUT_W'(1);
        uplink = OUT_W'(NUM_LANES) + OUT_W'(head_plane[i][v]);
        turn = !named_r[t][v] || (next_r[t][v] == IN_W'(i));
        ok0 = !held_r[lane0][v] && out_can[lane0][v];
        ok1 = !held_r[lane1][v] && out_can[lane1][v];
        prefer1 = ((i % 2) == 1) ^ toggle_r;
        start_tgt[i][v] = OUT_W'(t);
        start_ask[i][v] = 1'b0;
        req[i][v] = 1'b0;
        req_out[i][v] = lane0;

        if (open_r[i][v]) begin
          // Continue an open packet on its lane
          req_out[i][v] = lane_r[i][v];
          req[i][v] = head_valid[i][v] && !head_sop[i][v] && out_can[lane_r[i][v]][v];
        end else if (is_local) begin
          // Read ports take the published lane, downlinks alternate to spread starts
          if (i < PPL) begin
            req_out[i][v] = tgt_lane[t][v];
            req[i][v] = head_valid[i][v] && head_sop[i][v] && turn
                && !held_r[tgt_lane[t][v]][v] && out_can[tgt_lane[t][v]][v];
          end else begin
            req_out[i][v] = (ok1 && (prefer1 || !ok0)) ? lane1 : lane0;
            req[i][v] = head_valid[i][v] && head_sop[i][v] && turn && (ok0 || ok1);
          end
          start_ask[i][v] = head_valid[i][v] && head_sop[i][v];
        end else begin
          // Start on the uplink chosen upstream
          req_out[i][v] = uplink;
          req[i][v] = head_valid[i][v] && head_sop[i][v] && turn
              && (int'(head_plane[i][v]) < NUM_PLANES) && !held_r[uplink][v] && out_can[uplink][v];
          start_ask[i][v] = head_valid[i][v] && head_sop[i][v] && (int'(head_plane[i][v]) < NUM_PLANES);
        end
      end
    end
  end

  // Allocate in the cycle a head is seen. A later stage here would stretch every credit
  // loop past five cycles and cap one VC below a cell a cycle.
  bpsw_fab_alloc #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_OUT)
  ) u_alloc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_req_out(req_out),
      .o_in_gnt (in_gnt),
      .o_in_ivc (in_ivc),
      .o_out_gnt(out_gnt),
      .o_out_in (out_in),
      .o_out_ivc(out_ivc)
  );

  // Look up the granted cell per input
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      gnt_sop[i] = head_sop[i][in_ivc[i]];
      gnt_eop[i] = head_eop[i][in_ivc[i]];
      gnt_out[i] = req_out[i][in_ivc[i]];
    end
  end

  // Open and close packets at inputs
  always_comb begin
    open_nxt = open_r;
    lane_nxt = lane_r;
    for (int i = 0; i < NUM_IN; i++) begin
      if (in_gnt[i]) begin
        if (gnt_sop[i] && !gnt_eop[i]) begin
          open_nxt[i][in_ivc[i]] = 1'b1;
          lane_nxt[i][in_ivc[i]] = gnt_out[i];
        end
        if (gnt_eop[i]) begin
          open_nxt[i][in_ivc[i]] = 1'b0;
        end
      end
    end
  end

  // Hold and release lanes
  always_comb begin
    held_nxt = held_r;
    take     = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      if (out_gnt[o]) begin
        take[o][out_ivc[o]] = 1'b1;
        if (gnt_sop[out_in[o]] && !gnt_eop[out_in[o]]) begin
          held_nxt[o][out_ivc[o]] = 1'b1;
        end
        if (gnt_eop[out_in[o]]) begin
          held_nxt[o][out_ivc[o]] = 1'b0;
        end
      end
    end
  end

  // Name the next owner of a target among inputs whose start was not taken, in rotation
  // after the last one named, and clear the name when that input starts. Refusals are
  // registered first to keep the search off the allocation path.
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        started[i][v] = in_gnt[i] && (in_ivc[i] == IVC_W'(v)) && gnt_sop[i];
      end
    end
  end

  always_comb begin
    named_nxt = named_r;
    next_nxt  = next_r;
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [NUM_IN-1:0] asked;
        logic found_after;
        logic found_any;
        logic [IN_W-1:0] pick_after;
        logic [IN_W-1:0] pick_any;
        logic [IN_W-1:0] pick;

        if (named_r[t][v] && started[next_r[t][v]][v]) named_nxt[t][v] = 1'b0;

        // Pick the first refused input after the last one named, else the first one
        found_after = 1'b0;
        found_any = 1'b0;
        pick_after = '0;
        pick_any = '0;
        for (int i = NUM_IN - 1; i >= 0; i--) begin
          asked[i] = refused_r[i][v] && (refused_tgt_r[i][v] == OUT_W'(t));
          if (asked[i]) begin
            found_any = 1'b1;
            pick_any  = IN_W'(i);
          end
          if (asked[i] && (IN_W'(i) > next_r[t][v])) begin
            found_after = 1'b1;
            pick_after  = IN_W'(i);
          end
        end
        pick = found_after ? pick_after : pick_any;

        if (!named_r[t][v] && found_any && !started[pick][v]) begin
          named_nxt[t][v] = 1'b1;
          next_nxt[t][v]  = pick;
        end
      end
    end
  end

  // Count tx lane credits
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        lane_crd_nxt[o][v] = lane_crd_r[o][v] - TX_CRD_W'(take[o][v]) + TX_CRD_W'(out_ret[o][v]);
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      lane_r <= '0;
      held_r <= '0;
      refused_tgt_r <= '0;
      named_r <= '0;
      next_r <= '0;
      refused_r <= '0;
      toggle_r <= 1'b0;
      for (int o = 0; o < NUM_LANES; o++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          lane_crd_r[o][v] <= TX_CRD_W'((o % TX_LANES == 0) ? TX_LANE_CRD_INIT : TX_LANE1_CRD_INIT);
        end
      end
    end else begin
      open_r  <= open_nxt;
      lane_r  <= lane_nxt;
      held_r  <= held_nxt;
      named_r <= named_nxt;
      next_r  <= next_nxt;
      for (int i = 0; i < NUM_IN; i++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          refused_r[i][v] <= start_ask[i][v] && !(in_gnt[i] && (in_ivc[i] == IVC_W'(v)));
        end
      end
      lane_crd_r <= lane_crd_nxt;
      refused_tgt_r <= start_tgt;
      toggle_r <= !toggle_r;
    end
  end

  // Answer every read-port cell and ack local starts that ask for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rp_rsp_valid  <= '0;
      o_rp_rsp_grant  <= '0;
      o_loc_ack_valid <= '0;
    end else begin
      for (int i = 0; i < PPL; i++) begin
        o_rp_rsp_valid[i] <= i_rp_valid[i];
        o_rp_rsp_grant[i] <= in_gnt[i];
        o_loc_ack_valid[i] <= in_gnt[i] && i_rp_cell[i].sop && i_rp_cell[i].sb.ack_req
            && ((i_rp_cell[i].sb.dst_port >> LOCAL_BITS) == PORT_W'(LEAF_ID));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PPL; i++) begin
      o_loc_ack[i].src_port <= i_rp_cell[i].sb.src_port;
      o_loc_ack[i].dst_port <= i_rp_cell[i].sb.dst_port;
      o_loc_ack[i].vc       <= i_rp_cell[i].ivc.vc;
      o_loc_ack[i].cls      <= i_rp_cell[i].ivc.cls;
      o_loc_ack[i].plane    <= '0;
      o_loc_ack[i].tag      <= i_rp_cell[i].sb.tag;
    end
  end

  // Publish lane status to the read ports
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        o_rp_open[i][v] = open_r[i][v];
        o_rp_crd[i][v]  = out_pub[lane_r[i][v]][v];
      end
    end
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        o_start[t][v].free  = tgt_free[t][v];
        o_start[t][v].named = named_r[t][v];
        o_start[t][v].next  = FAB_IN_W'(next_r[t][v]);
        o_start[t][v].crd   = out_pub[tgt_lane[t][v]][v];
      end
    end
  end

  // Export credit for plane selection, saturated to the port width
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [TX_CRD_W:0] sum;
        sum = (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES][v])
            + (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES+1][v]);
        o_tx_crd_avail[p][v] = (sum > (TX_CRD_W + 1)'(CRD_MAX)) ? FAB_CRD_W'(CRD_MAX) : FAB_CRD_W'(sum);
      end
    end
  end

  assign o_up_crd_avail = up_avail;

  // Capture granted cells
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PPL; i++) begin
      if (in_gnt[i]) begin
        rp_cell_r[i] <= i_rp_cell[i];
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      if (in_gnt[PPL+d]) begin
        dn_slot_r[d] <= dn_head_slot[d][in_ivc[PPL+d]];
        dn_ivc_r[d]  <= in_ivc[PPL+d];
      end
    end
    xbar_sel_r <= out_in;
  end

  // Switch cells to outputs
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      in_cell[i] = rp_cell_r[i];
    end
    // Downlink buffers keep neither the VC nor the plane of a cell
    for (int d = 0; d < NUM_PLANES; d++) begin
      in_cell[PPL+d] = dn_rd_cell[d];
      in_cell[PPL+d].ivc = ivc_of_index(dn_ivc_r[d]);
      in_cell[PPL+d].sb.plane = PLANE_W'(d);
    end
  end

  // Keep one multiplexer per output, so synthesis maps the crossbar in small pieces.
  // Uplinks take read-port cells only.
  for (genvar o = 0; o < NUM_LANES; o++) begin : g_lane_mux
    bpsw_fab_mux #(
        .NUM_IN(NUM_IN)
    ) u_mux (
        .i_cells(in_cell),
        .i_sel  (xbar_sel_r[o]),
        .o_cell (xbar_cell[o])
    );
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_up_mux
    bpsw_fab_mux #(
        .NUM_IN(PPL)
    ) u_mux (
        .i_cells(in_cell[PPL-1:0]),
        .i_sel  (xbar_sel_r[NUM_LANES+k][LOCAL_BITS-1:0]),
        .o_cell (xbar_cell[NUM_LANES+k])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUT; o++) begin
      if (xbar_valid_r[o]) begin
        out_cell_r[o] <= xbar_cell[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xbar_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      xbar_valid_r <= out_gnt;
      out_valid_r  <= xbar_valid_r;
    end
  end

  // Drive outputs
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      for (int l = 0; l < TX_LANES; l++) begin
        o_tx_valid[p][l] = out_valid_r[p*TX_LANES+l];
        o_tx_cell[p][l]  = out_cell_r[p*TX_LANES+l];
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_up_valid[k] = out_valid_r[NUM_LANES+k];
      o_up_cell[k]  = out_cell_r[NUM_LANES+k];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0][NUM_IVCS-1:0][IN_W-1:0] owner_r;
  logic [PPL-1:0] rp_open;

  // Track which input holds each output
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUT; o++) begin
      if (out_gnt[o] && gnt_sop[out_in[o]]) begin
        owner_r[o][out_ivc[o]] <= out_in[o];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      rp_open[i] = open_r[i][ivc_index(i_rp_cell[i].ivc)];
    end
  end

  initial begin
    assert (PPL == 2 || PPL == 8);
    assert (NUM_PLANES == 2 || NUM_PLANES == 8);
    assert (TX_LANES == 2);
    assert (FAB_RSP_LAT == 1 && FAB_ACK_LAT == 1);
  end

  for (genvar i = 0; i < PPL; i++) begin : g_rp_check
    a_rp_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] |-> i_rp_cell[i].ivc.cls != 2'd3);
    a_rp_start_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && i_rp_cell[i].sop |-> !rp_open[i]);
    a_rp_middle_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && !i_rp_cell[i].sop |-> rp_open[i]);
    a_rp_destination :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && i_rp_cell[i].sop |-> int'(i_rp_cell[i].sb.dst_port) < 4 * PPL);
    a_rp_plane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && i_rp_cell[i].sop
        && ((i_rp_cell[i].sb.dst_port >> LOCAL_BITS) != PORT_W'(LEAF_ID))
        |-> int'(i_rp_cell[i].sb.plane) < NUM_PLANES);
    a_rp_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] |=> o_rp_rsp_valid[i] && (o_rp_rsp_grant[i] == $past(
        in_gnt[i]
    )));
    a_grant_needs_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_gnt[i] |-> i_rp_valid[i]);
  end

  for (genvar d = 0; d < NUM_PLANES; d++) begin : g_dn_check
    a_downlink_to_own_leaf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dn_valid[d] && i_dn_cell[d].sop |-> (i_dn_cell[d].sb.dst_port >> LOCAL_BITS)
        == PORT_W'(LEAF_ID));
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_up_check
    a_no_downlink_to_uplink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[NUM_LANES+k] |-> int'(out_in[NUM_LANES+k]) < PPL);
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    a_start_on_free_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[o] && gnt_sop[out_in[o]] |-> !held_r[o][out_ivc[o]]);
    a_no_interleave_in_vc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[o] && !gnt_sop[out_in[o]]
        |-> held_r[o][out_ivc[o]] && owner_r[o][out_ivc[o]] == out_in[o]);
  end

  for (genvar t = 0; t < NUM_TGT; t++) begin : g_tgt_check
    for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc
      a_named_starts_first :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) named_r[t][v] && out_gnt[first_lane(
          t
      )] && out_ivc[first_lane(
          t
      )] == IVC_W'(v) && gnt_sop[out_in[first_lane(
          t
      )]] |-> out_in[first_lane(
          t
      )] == next_r[t][v]);
    end
  end

  for (genvar o = 0; o < NUM_LANES; o++) begin : g_lane_check
    for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc
      a_lane_credit_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take[o][v] |-> lane_crd_r[o][v] != '0);
      // Tx grants lane credit as staging frees, never more than staging holds
      a_lane_credit_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_crd_r[o][v] <= TX_CRD_W'(STG_CELLS));
    end
  end
`endif

endmodule
