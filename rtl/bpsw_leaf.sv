// Leaf cell switch

module bpsw_leaf
  import bpsw_pkg::*;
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
    output logic  [PORTS_PER_LEAF-1:0] o_rp_ready,

    // NP reservations
    input  logic [PORTS_PER_LEAF-1:0]                 i_rsv_valid,
    input  logic [PORTS_PER_LEAF-1:0][LEAF_OUT_W-1:0] i_rsv_out,
    input  ivc_t [PORTS_PER_LEAF-1:0]                 i_rsv_ivc,
    input  logic [PORTS_PER_LEAF-1:0][           1:0] i_rsv_cells,
    output logic [PORTS_PER_LEAF-1:0]                 o_rsv_grant,
    input  logic [PORTS_PER_LEAF-1:0]                 i_rel_valid,
    input  logic [PORTS_PER_LEAF-1:0][LEAF_OUT_W-1:0] i_rel_out,
    input  ivc_t [PORTS_PER_LEAF-1:0]                 i_rel_ivc,
    input  logic [PORTS_PER_LEAF-1:0][           1:0] i_rel_cells,

    // Unreserved credit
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

  localparam int NUM_IN = PORTS_PER_LEAF + NUM_PLANES;
  localparam int NUM_LANES = PORTS_PER_LEAF * TX_LANES;
  localparam int NUM_OUT = NUM_LANES + NUM_PLANES;
  localparam int IN_W = $clog2(NUM_IN);
  localparam int OUT_W = $clog2(NUM_OUT);
  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);
  localparam int SLOT_W = $clog2(FAB_BUF_CELLS);
  localparam int REL_W = $clog2(2 * PORTS_PER_LEAF + 1);
  localparam int TX_CRD_W = $clog2(STG_CELLS + 1);

  // Head cells of every input and VC
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                head_valid;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                head_sop;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                head_eop;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0][   PORT_W-1:0] head_dst;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0][  PLANE_W-1:0] head_plane;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                head_rsvd;

  // Downlink buffers
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_valid;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_sop;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0]                dn_head_eop;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0][   PORT_W-1:0] dn_head_dst;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0][   SLOT_W-1:0] dn_head_slot;
  cell_t [               NUM_PLANES-1:0]                              dn_rd_cell;

  // Open packets per input and VC
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                open_r;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                open_nxt;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] lane_r;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] lane_nxt;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                rsvd_r;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                rsvd_nxt;

  // Outputs held by a packet per VC
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                held_r;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                held_nxt;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                held_rsvd_r;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                held_rsvd_nxt;

  // Credit state
  logic  [                NUM_LANES-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] lane_crd_r;
  logic  [                NUM_LANES-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] lane_crd_nxt;
  logic  [           PORTS_PER_LEAF-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] tx_rsv_r;
  logic  [           PORTS_PER_LEAF-1:0][NUM_IVCS-1:0][ TX_CRD_W-1:0] tx_rsv_nxt;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                out_can;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                out_can_two;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0]                up_can;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_avail;
  logic                                                               toggle_r;

  // Requests
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                req;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0][    OUT_W-1:0] req_out;
  logic  [                   NUM_IN-1:0][NUM_IVCS-1:0]                req_rsvd;

  // Allocation
  logic  [                   NUM_IN-1:0]                              in_gnt;
  logic  [                   NUM_IN-1:0][   IVC_W-1:0]                in_ivc;
  logic  [                  NUM_OUT-1:0]                              out_gnt;
  logic  [                  NUM_OUT-1:0][    IN_W-1:0]                out_in;
  logic  [                  NUM_OUT-1:0][   IVC_W-1:0]                out_ivc;
  logic  [                   NUM_IN-1:0]                              gnt_sop;
  logic  [                   NUM_IN-1:0]                              gnt_eop;
  logic  [                   NUM_IN-1:0]                              gnt_rsvd;
  logic  [                   NUM_IN-1:0][   OUT_W-1:0]                gnt_out;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                take;
  logic  [                  NUM_OUT-1:0][NUM_IVCS-1:0]                take_rsvd;

  // Reservations
  logic  [           PORTS_PER_LEAF-1:0]                              rsv_ok;
  logic  [           PORTS_PER_LEAF-1:0][NUM_IVCS-1:0]                tx_asked;
  logic  [               NUM_PLANES-1:0][NUM_IVCS-1:0]                up_asked;
  logic  [           PORTS_PER_LEAF-1:0][   IVC_W-1:0]                rsv_vc;
  logic  [           PORTS_PER_LEAF-1:0][   IVC_W-1:0]                rel_vc;
  logic  [               LOCAL_BITS-1:0]                              rsv_ptr_r;
  logic  [PORTS_PER_LEAF+NUM_PLANES-1:0][NUM_IVCS-1:0][          1:0] rsv_add;
  logic  [PORTS_PER_LEAF+NUM_PLANES-1:0][NUM_IVCS-1:0][    REL_W-1:0] rel_sum;

  // Data path
  cell_t [           PORTS_PER_LEAF-1:0]                              rp_cell_r;
  logic  [               NUM_PLANES-1:0][  SLOT_W-1:0]                dn_slot_r;
  cell_t [                   NUM_IN-1:0]                              in_cell;
  logic  [                  NUM_OUT-1:0]                              xbar_valid_r;
  logic  [                  NUM_OUT-1:0][    IN_W-1:0]                xbar_sel_r;
  logic  [                  NUM_OUT-1:0]                              out_valid_r;
  cell_t [                  NUM_OUT-1:0]                              out_cell_r;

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
        .i_pop_valid (in_gnt[PORTS_PER_LEAF+d]),
        .i_pop_ivc   (in_ivc[PORTS_PER_LEAF+d]),
        .i_rd_slot   (dn_slot_r[d]),
        .o_rd_cell   (dn_rd_cell[d]),
        .o_crd       (o_dn_crd[d])
    );
  end

  // Gather the head of every input and VC
  always_comb begin
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        head_valid[i][v] = i_rp_valid[i] && (ivc_index(i_rp_cell[i].ivc) == IVC_W'(v));
        head_sop[i][v]   = i_rp_cell[i].sop;
        head_eop[i][v]   = i_rp_cell[i].eop;
        head_dst[i][v]   = i_rp_cell[i].sb.dst_port;
        head_plane[i][v] = i_rp_cell[i].sb.plane;
        head_rsvd[i][v]  = i_rp_cell[i].sb.rsvd;
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      head_valid[PORTS_PER_LEAF+d] = dn_head_valid[d];
      head_sop[PORTS_PER_LEAF+d]   = dn_head_sop[d];
      head_eop[PORTS_PER_LEAF+d]   = dn_head_eop[d];
      head_dst[PORTS_PER_LEAF+d]   = dn_head_dst[d];
      head_plane[PORTS_PER_LEAF+d] = '0;
      head_rsvd[PORTS_PER_LEAF+d]  = '0;
    end
  end

  // Check unreserved credit per output
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (o % TX_LANES == 0) begin
          out_can[o][v] = lane_crd_r[o][v] > tx_rsv_r[o/TX_LANES][v];
          out_can_two[o][v] = lane_crd_r[o][v] > tx_rsv_r[o/TX_LANES][v] + TX_CRD_W'(1);
        end else begin
          out_can[o][v] = lane_crd_r[o][v] != '0;
          out_can_two[o][v] = lane_crd_r[o][v] > TX_CRD_W'(1);
        end
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      out_can[NUM_LANES+k] = up_can[k];
      for (int v = 0; v < NUM_IVCS; v++) begin
        out_can_two[NUM_LANES+k][v] = up_avail[k][v] > FAB_CRD_W'(1);
      end
    end
  end

  // Hold unreserved starts off an output that a reservation asks for in this cycle
  always_comb begin
    tx_asked = '0;
    up_asked = '0;
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      for (int p = 0; p < PORTS_PER_LEAF; p++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          if (i_rsv_valid[i] && (int'(i_rsv_out[i]) == p) && (ivc_index(
                  i_rsv_ivc[i]
              ) == IVC_W'(v))) begin
            tx_asked[p][v] = 1'b1;
          end
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          if (i_rsv_valid[i] && (int'(i_rsv_out[i]) == PORTS_PER_LEAF + k) && (ivc_index(
                  i_rsv_ivc[i]
              ) == IVC_W'(v))) begin
            up_asked[k][v] = 1'b1;
          end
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
        logic lane0_ok;
        logic lane1_ok;
        logic prefer1;
        logic start_ok;
        logic np_two;
        port = head_dst[i][v][LOCAL_BITS-1:0];
        lane0 = OUT_W'(port) * OUT_W'(TX_LANES);
        lane1 = lane0 + OUT_W'(1);
        uplink = OUT_W'(NUM_LANES) + OUT_W'(head_plane[i][v]);
        is_local = (i >= PORTS_PER_LEAF) || ((head_dst[i][v] >> LOCAL_BITS) == PORT_W'(LEAF_ID));
        prefer1 = ((i % 2) == 1) ^ toggle_r;

        // Start an unreserved two-cell NP only with credit for both cells. Reservations
        // always leave one credit spare, so a started NP can finish and free its lane.
        start_ok = 1'b0;
        np_two = (v % NUM_CLASSES == int'(CLS_NP)) && !head_eop[i][v];
        lane0_ok = 1'b0;
        lane1_ok = 1'b0;
        req[i][v] = 1'b0;
        req_out[i][v] = lane0;
        req_rsvd[i][v] = head_rsvd[i][v];

        if (open_r[i][v]) begin
          // Continue an open packet on its output
          req_out[i][v] = lane_r[i][v];
          req_rsvd[i][v] = rsvd_r[i][v];
          req[i][v] = head_valid[i][v] && !head_sop[i][v]
              && (rsvd_r[i][v] || out_can[lane_r[i][v]][v]);
        end else if (is_local) begin
          // Start on a free lane, reserved packets on lane 0 only
          lane0_ok = !held_r[lane0][v] && (head_rsvd[i][v] || (!tx_asked[port][v]
              && (np_two ? out_can_two[lane0][v] : out_can[lane0][v])));
          lane1_ok = !head_rsvd[i][v] && !held_r[lane1][v]
              && (np_two ? out_can_two[lane1][v] : out_can[lane1][v]);
          req_out[i][v] = (lane1_ok && (prefer1 || !lane0_ok)) ? lane1 : lane0;
          req[i][v] = head_valid[i][v] && head_sop[i][v] && (lane0_ok || lane1_ok);
        end else begin
          // Start on the uplink chosen upstream
          req_out[i][v] = uplink;
          start_ok = !up_asked[head_plane[i][v]][v]
              && (np_two ? out_can_two[uplink][v] : out_can[uplink][v]);
          req[i][v] = head_valid[i][v] && head_sop[i][v]
              && (int'(head_plane[i][v]) < NUM_PLANES) && !held_r[uplink][v]
              && (head_rsvd[i][v] || start_ok);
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

  // Ready answers the cell offered in the same cycle, so a refused read port may offer
  // another VC next cycle. Nothing is taken in reset.
  assign o_rp_ready = in_gnt[PORTS_PER_LEAF-1:0] & {PORTS_PER_LEAF{i_rst_n}};

  // Look up the granted cell per input
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      gnt_sop[i]  = head_sop[i][in_ivc[i]];
      gnt_eop[i]  = head_eop[i][in_ivc[i]];
      gnt_rsvd[i] = req_rsvd[i][in_ivc[i]];
      gnt_out[i]  = req_out[i][in_ivc[i]];
    end
  end

  // Open and close packets at inputs
  always_comb begin
    open_nxt = open_r;
    lane_nxt = lane_r;
    rsvd_nxt = rsvd_r;
    for (int i = 0; i < NUM_IN; i++) begin
      if (in_gnt[i]) begin
        if (gnt_sop[i] && !gnt_eop[i]) begin
          open_nxt[i][in_ivc[i]] = 1'b1;
          lane_nxt[i][in_ivc[i]] = gnt_out[i];
          rsvd_nxt[i][in_ivc[i]] = gnt_rsvd[i];
        end
        if (gnt_eop[i]) begin
          open_nxt[i][in_ivc[i]] = 1'b0;
        end
      end
    end
  end

  // Hold and release outputs
  always_comb begin
    held_nxt      = held_r;
    held_rsvd_nxt = held_rsvd_r;
    take          = '0;
    take_rsvd     = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      if (out_gnt[o]) begin
        take[o][out_ivc[o]] = 1'b1;
        take_rsvd[o][out_ivc[o]] = gnt_rsvd[out_in[o]];
        if (gnt_sop[out_in[o]] && !gnt_eop[out_in[o]]) begin
          held_nxt[o][out_ivc[o]] = 1'b1;
          held_rsvd_nxt[o][out_ivc[o]] = gnt_rsvd[out_in[o]];
        end
        if (gnt_eop[out_in[o]]) begin
          held_nxt[o][out_ivc[o]] = 1'b0;
        end
      end
    end
  end

  // Grant reservations, one per output a cycle
  always_comb begin
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      logic [TX_CRD_W-1:0] avail;
      logic [TX_CRD_W-1:0] need;
      rsv_vc[i] = ivc_index(i_rsv_ivc[i]);
      rel_vc[i] = ivc_index(i_rel_ivc[i]);
      if (int'(i_rsv_out[i]) < PORTS_PER_LEAF) begin
        // Leave the last cell of an unreserved NP that holds lane 0
        avail = lane_crd_r[int'(i_rsv_out[i])*TX_LANES][rsv_vc[i]]
            - tx_rsv_r[int'(i_rsv_out[i])][rsv_vc[i]];
        need = TX_CRD_W'(i_rsv_cells[i]) + TX_CRD_W'(
            held_r[int'(i_rsv_out[i])*TX_LANES][rsv_vc[i]]
            && !held_rsvd_r[int'(i_rsv_out[i])*TX_LANES][rsv_vc[i]]);
      end else begin
        // Leave one shared cell for another VC sent in the same cycle
        avail = TX_CRD_W'(up_avail[int'(i_rsv_out[i])-PORTS_PER_LEAF][rsv_vc[i]]);
        need  = TX_CRD_W'(i_rsv_cells[i]) + TX_CRD_W'(1);
      end
      rsv_ok[i] = i_rsv_valid[i] && (i_rsv_cells[i] != '0)
          && (int'(i_rsv_out[i]) < PORTS_PER_LEAF + NUM_PLANES) && (avail >= need);
    end
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      o_rsv_grant[i] = rsv_ok[i] && i_rst_n;
      for (int j = 0; j < PORTS_PER_LEAF; j++) begin
        if ((j != i) && rsv_ok[j] && (i_rsv_out[j] == i_rsv_out[i])
            && ((LOCAL_BITS'(j) - rsv_ptr_r) < (LOCAL_BITS'(i) - rsv_ptr_r))) begin
          o_rsv_grant[i] = 1'b0;
        end
      end
    end
  end

  // Sum reservations and releases per output and VC
  always_comb begin
    rsv_add = '0;
    rel_sum = '0;
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      if (o_rsv_grant[i]) begin
        rsv_add[i_rsv_out[i]][rsv_vc[i]] = i_rsv_cells[i];
      end
      if (i_rel_valid[i] && (int'(i_rel_out[i]) < PORTS_PER_LEAF + NUM_PLANES)) begin
        rel_sum[i_rel_out[i]][rel_vc[i]] = rel_sum[i_rel_out[i]][rel_vc[i]]
            + REL_W'(i_rel_cells[i]);
      end
    end
  end

  // Count tx lane credits
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        lane_crd_nxt[o][v] = lane_crd_r[o][v] - TX_CRD_W'(take[o][v])
            + TX_CRD_W'(i_tx_crd[o/TX_LANES][o%TX_LANES][v]);
      end
    end
    for (int p = 0; p < PORTS_PER_LEAF; p++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        tx_rsv_nxt[p][v] = tx_rsv_r[p][v] + TX_CRD_W'(rsv_add[p][v])
            - TX_CRD_W'(take_rsvd[p*TX_LANES][v]) - TX_CRD_W'(rel_sum[p][v]);
      end
    end
  end

  // Uplink credit counters
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_up
    bpsw_fab_crd #(
        .REL_W(REL_W)
    ) u_crd (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_send    (take[NUM_LANES+k] & ~take_rsvd[NUM_LANES+k]),
        .i_ret     (i_up_crd[k]),
        .i_rsv_add (rsv_add[PORTS_PER_LEAF+k]),
        .i_rsv_use (take_rsvd[NUM_LANES+k]),
        .i_rsv_rel (rel_sum[PORTS_PER_LEAF+k]),
        .o_can_send(up_can[k]),
        .o_avail   (up_avail[k])
    );
  end

  // Export unreserved credit, saturated to the port width
  always_comb begin
    for (int p = 0; p < PORTS_PER_LEAF; p++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [TX_CRD_W:0] sum;
        sum = (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES][v] - tx_rsv_r[p][v])
            + (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES+1][v]);
        o_tx_crd_avail[p][v] = (sum > (TX_CRD_W + 1)'(2 ** FAB_CRD_W - 1)) ? '1 : FAB_CRD_W'(sum);
      end
    end
  end

  assign o_up_crd_avail = up_avail;

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= '0;
      lane_r    <= '0;
      rsvd_r    <= '0;
      held_r    <= '0;
      held_rsvd_r <= '0;
      tx_rsv_r  <= '0;
      rsv_ptr_r <= '0;
      toggle_r  <= 1'b0;
      for (int o = 0; o < NUM_LANES; o++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          lane_crd_r[o][v] <= TX_CRD_W'((o % TX_LANES == 0) ? TX_LANE_CRD_INIT : TX_LANE1_CRD_INIT);
        end
      end
    end else begin
      open_r      <= open_nxt;
      lane_r      <= lane_nxt;
      rsvd_r      <= rsvd_nxt;
      held_r      <= held_nxt;
      held_rsvd_r <= held_rsvd_nxt;
      lane_crd_r  <= lane_crd_nxt;
      tx_rsv_r    <= tx_rsv_nxt;
      rsv_ptr_r   <= rsv_ptr_r + LOCAL_BITS'(1);
      toggle_r    <= !toggle_r;
    end
  end

  // Capture granted cells
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      if (in_gnt[i]) begin
        rp_cell_r[i] <= i_rp_cell[i];
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      if (in_gnt[PORTS_PER_LEAF+d]) begin
        dn_slot_r[d] <= dn_head_slot[d][in_ivc[PORTS_PER_LEAF+d]];
      end
    end
    xbar_sel_r <= out_in;
  end

  // Switch cells to outputs
  always_comb begin
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      in_cell[i] = rp_cell_r[i];
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      in_cell[PORTS_PER_LEAF+d] = dn_rd_cell[d];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUT; o++) begin
      if (xbar_valid_r[o]) begin
        out_cell_r[o] <= in_cell[xbar_sel_r[o]];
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
    for (int p = 0; p < PORTS_PER_LEAF; p++) begin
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
  logic [PORTS_PER_LEAF-1:0] rp_open;

  // Track which input holds each output
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_OUT; o++) begin
      if (out_gnt[o] && gnt_sop[out_in[o]]) begin
        owner_r[o][out_ivc[o]] <= out_in[o];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PORTS_PER_LEAF; i++) begin
      rp_open[i] = open_r[i][ivc_index(i_rp_cell[i].ivc)];
    end
  end

  initial begin
    assert (PORTS_PER_LEAF == 2 || PORTS_PER_LEAF == 8);
    assert (NUM_PLANES == 2 || NUM_PLANES == 8);
    assert (TX_LANES == 2);
  end

  for (genvar i = 0; i < PORTS_PER_LEAF; i++) begin : g_rp_check
    a_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rp_ready[i] |-> i_rp_valid[i]);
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
        i_rp_valid[i] && i_rp_cell[i].sop |-> int'(i_rp_cell[i].sb.dst_port) < 4 * PORTS_PER_LEAF);
    a_rp_plane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && i_rp_cell[i].sop
        && ((i_rp_cell[i].sb.dst_port >> LOCAL_BITS) != PORT_W'(LEAF_ID))
        |-> int'(i_rp_cell[i].sb.plane) < NUM_PLANES);
    a_rsv_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsv_valid[i] |-> int'(i_rsv_out[i]) < PORTS_PER_LEAF + NUM_PLANES);
    a_rsv_np_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsv_valid[i] |-> i_rsv_ivc[i].cls == CLS_NP && i_rsv_cells[i] <= 2'd2);
    a_rp_np_two_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rp_valid[i] && !i_rp_cell[i].sop && i_rp_cell[i].ivc.cls == CLS_NP
        |-> i_rp_cell[i].eop);
    a_rel_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rel_valid[i] |-> int'(i_rel_out[i]) < PORTS_PER_LEAF + NUM_PLANES
        && i_rel_cells[i] != '0 && i_rel_ivc[i].cls != 2'd3);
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
        out_gnt[NUM_LANES+k] |-> int'(out_in[NUM_LANES+k]) < PORTS_PER_LEAF);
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

  for (genvar o = 0; o < NUM_LANES; o++) begin : g_lane_check
    for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc
      a_lane_credit_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take[o][v] |-> lane_crd_r[o][v] != '0);
      // Tx grants lane credit as staging frees, never more than staging holds
      a_lane_credit_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_crd_r[o][v] <= TX_CRD_W'(STG_CELLS));
      if (o % TX_LANES == 0) begin : g_rsv
        a_reserved_within_credit :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            tx_rsv_r[o/TX_LANES][v] <= lane_crd_r[o][v]);
        a_reserved_no_underflow :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            int'(tx_rsv_r[o/TX_LANES][v]) + int'(rsv_add[o/TX_LANES][v])
            >= int'(take_rsvd[o][v]) + int'(rel_sum[o/TX_LANES][v]));
      end else begin : g_no_rsv
        a_no_reserved_on_lane1 :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_rsvd[o][v]);
      end
    end
  end

  for (genvar t = 0; t < PORTS_PER_LEAF + NUM_PLANES; t++) begin : g_rsv_check
    logic [PORTS_PER_LEAF-1:0] grant_here;
    for (genvar i = 0; i < PORTS_PER_LEAF; i++) begin : g_req
      assign grant_here[i] = o_rsv_grant[i] && (int'(i_rsv_out[i]) == t);
    end
    a_one_reservation_per_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_here));
  end
`endif

endmodule
