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
    output logic  [PORTS_PER_LEAF-1:0][TX_LANES-1:0] o_tx_valid,
    output cell_t [PORTS_PER_LEAF-1:0][TX_LANES-1:0] o_tx_cell,
    input  logic  [PORTS_PER_LEAF-1:0][TX_LANES-1:0] i_tx_crd
);

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NUM_IN = PPL + NUM_PLANES;
  localparam int NUM_LANES = PPL * TX_LANES;
  localparam int NUM_OUT = NUM_LANES + NUM_PLANES;
  localparam int NUM_TGT = PPL + NUM_PLANES;
  localparam int IN_W = $clog2(NUM_IN);
  localparam int OUT_W = $clog2(NUM_OUT);
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LOCAL_BITS = $clog2(PPL);
  localparam int SLOT_W = $clog2(FAB_BUF_CELLS);
  localparam int TX_CRD_W = $clog2(TX_LANE_CRD_INIT + 1);
  localparam int CRD_MAX = 2 ** FAB_CRD_W - 1;
  localparam int VC_CODES_W = $bits(ivc_t);
  localparam int VC_CODES = 2 ** VC_CODES_W;
  localparam int TGT_W = $clog2(NUM_TGT);

  // Downlink buffers
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_head_valid;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_head_sop;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_head_eop;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0][    PORT_W-1:0] dn_head_dst;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0][    SLOT_W-1:0] dn_head_slot;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_next_valid;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_next_sop;
  cell_t [NUM_PLANES-1:0]                                 dn_rd_cell;

  // Open packets per input and VC
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 open_r;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 open_nxt;
  logic  [       PPL-1:0][  NUM_IVCS-1:0][     OUT_W-1:0] rp_lane_r;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0][    LANE_W-1:0] dn_lane_r;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0][     OUT_W-1:0] lane;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0][     OUT_W-1:0] lane_nxt;

  // Output lanes held by a packet, and the next owner named per target
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 held_r;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 held_nxt;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0]                 named_r;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0]                 named_nxt;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0][      IN_W-1:0] next_r;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0][      IN_W-1:0] next_nxt;

  // Credit state
  logic  [ NUM_LANES-1:0][  TX_CRD_W-1:0]                 lane_crd_r;
  logic  [ NUM_LANES-1:0][  TX_CRD_W-1:0]                 lane_crd_nxt;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 out_can;
  logic  [ NUM_LANES-1:0]                                 lane_can;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 out_ret;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0][ FAB_CRD_W-1:0] out_pub;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 up_can;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 up_can_start;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 up_start_pub;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 out_can_start;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0][ FAB_CRD_W-1:0] up_avail;
  logic                                                   toggle_r;

  // Start lanes per target
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0]                 tgt_free;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0][     OUT_W-1:0] tgt_lane;

  // Read-port requests, one internal VC each, and per output
  logic  [       PPL-1:0][     IVC_W-1:0]                 rp_ivc;
  logic  [       PPL-1:0]                                 rp_req;
  logic  [       PPL-1:0][     OUT_W-1:0]                 rp_out;
  logic  [       PPL-1:0][   NUM_OUT-1:0]                 rp_req_out;

  // Downlink requests per VC, and the VC chosen a cycle ahead
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_req;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0][     OUT_W-1:0] dn_req_out;
  logic  [NUM_PLANES-1:0]                                 dn_vc_valid_r;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_vc_r;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_ptr_r;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_past_r;

  // Requests expected in the next cycle, when the chosen VC is or is not served now
  logic  [   NUM_OUT-1:0]                                 lane_crd_one;
  logic  [   NUM_OUT-1:0]                                 lane_crd_two;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_ahead_kept;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_ahead_served;
  logic  [NUM_PLANES-1:0]                                 dn_pick_kept_valid;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_pick_kept;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_pick_kept_past;
  logic  [NUM_PLANES-1:0]                                 dn_pick_served_valid;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_pick_served;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_pick_served_past;

  // Readiness from registered state, per read port and VC code
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0]                 start_ok;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 cont_ok;
  logic  [       PPL-1:0][  VC_CODES-1:0]                 code_open;
  logic  [       PPL-1:0][  VC_CODES-1:0]                 code_cont;
  logic  [       PPL-1:0][  VC_CODES-1:0][     OUT_W-1:0] code_lane;
  logic  [       PPL-1:0][       PPL-1:0][  VC_CODES-1:0] local_ready;
  logic  [       PPL-1:0][MAX_PLANES-1:0][  VC_CODES-1:0] remote_ready;
  logic  [       PPL-1:0][  VC_CODES-1:0][     OUT_W-1:0] local_lane;
  logic  [MAX_PLANES-1:0][  VC_CODES-1:0][     OUT_W-1:0] remote_lane;
  logic  [       PPL-1:0][   NUM_OUT-1:0][  VC_CODES-1:0] start_hit;
  logic  [       PPL-1:0][   NUM_OUT-1:0][  VC_CODES-1:0] cont_hit;

  // Start refusals and next-owner candidates
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0]                 pick_found;
  logic  [   NUM_TGT-1:0][  NUM_IVCS-1:0][      IN_W-1:0] pick;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_start_ask;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_refused_r;
  logic  [NUM_PLANES-1:0][  NUM_IVCS-1:0]                 dn_started_r;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 was_refused;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 was_started;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0][     TGT_W-1:0] last_tgt;

  // Allocation
  logic  [    NUM_IN-1:0]                                 in_valid;
  logic  [    NUM_IN-1:0][     IVC_W-1:0]                 in_ivc;
  logic  [    NUM_IN-1:0][     OUT_W-1:0]                 in_out;
  logic  [   NUM_OUT-1:0][    NUM_IN-1:0]                 out_req;
  logic  [NUM_PLANES-1:0][       PPL-1:0]                 up_req;
  logic  [  NUM_IVCS-1:0][    NUM_IN-1:0]                 in_on_vc;
  logic  [    NUM_IN-1:0]                                 in_gnt;
  logic  [    NUM_IN-1:0]                                 lane_in_gnt;
  logic  [       PPL-1:0]                                 up_in_gnt;
  logic  [   NUM_OUT-1:0]                                 out_gnt;
  logic  [   NUM_OUT-1:0][    NUM_IN-1:0]                 out_sel;
  logic  [NUM_PLANES-1:0][       PPL-1:0]                 up_sel;
  logic  [   NUM_OUT-1:0][      IN_W-1:0]                 out_in;
  logic  [NUM_PLANES-1:0][LOCAL_BITS-1:0]                 up_in;
  logic  [   NUM_OUT-1:0][     IVC_W-1:0]                 out_ivc;
  logic  [   NUM_OUT-1:0]                                 out_sop;
  logic  [    NUM_IN-1:0]                                 gnt_sop;
  logic  [    NUM_IN-1:0]                                 gnt_eop;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 gnt_open;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 gnt_close;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 gnt_start;
  logic  [    NUM_IN-1:0][  NUM_IVCS-1:0]                 open_if_gnt;
  logic  [   NUM_OUT-1:0][  NUM_IVCS-1:0]                 take;

  // Data path
  cell_t [       PPL-1:0]                                 rp_cell_r;
  logic  [NUM_PLANES-1:0][    SLOT_W-1:0]                 dn_slot_r;
  logic  [NUM_PLANES-1:0][     IVC_W-1:0]                 dn_ivc_r;
  cell_t [    NUM_IN-1:0]                                 in_cell;
  cell_t [   NUM_OUT-1:0]                                 xbar_cell;
  logic  [   NUM_OUT-1:0]                                 xbar_valid_r;
  logic  [   NUM_OUT-1:0][      IN_W-1:0]                 xbar_sel_r;

  // Output lane of a target: lane 0 of a tx port, or an uplink
  function automatic logic [OUT_W-1:0] first_lane(int t);
    return (t < PPL) ? OUT_W'(t * TX_LANES) : OUT_W'(NUM_LANES + t - PPL);
  endfunction

  // Downlink input buffers
  for (genvar d = 0; d < NUM_PLANES; d++) begin : g_dn
    bpsw_fab_inbuf #(
        .PORTS_PER_LEAF(PORTS_PER_LEAF),
        .IMPLIED_DST   (1'b1)
    ) u_inbuf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_leaf      (LEAF_W'(LEAF_ID)),
        .i_wr_valid  (i_dn_valid[d]),
        .i_wr_cell   (i_dn_cell[d]),
        .o_head_valid(dn_head_valid[d]),
        .o_head_sop  (dn_head_sop[d]),
        .o_head_eop  (dn_head_eop[d]),
        .o_head_dst  (dn_head_dst[d]),
        .o_head_slot (dn_head_slot[d]),
        .o_next_valid(dn_next_valid[d]),
        .o_next_sop  (dn_next_sop[d]),
        .i_pop_valid (in_gnt[PPL+d]),
        .i_pop_ivc   (in_ivc[PPL+d]),
        .i_rd_slot   (dn_slot_r[d]),
        .o_rd_cell   (dn_rd_cell[d]),
        .o_crd       (o_dn_crd[d])
    );
  end

  // Uplink credit counters
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_up
    bpsw_fab_crd u_crd (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_send     (take[NUM_LANES+k]),
        .i_send_sop (out_sop[NUM_LANES+k]),
        .i_ret      (i_up_crd[k]),
        .o_can_send (up_can[k]),
        .o_can_start(up_can_start[k]),
        .o_start_pub(up_start_pub[k]),
        .o_avail    (up_avail[k])
    );
  end

  // Credit per output, and the count published with this cycle's returns. A tx lane has
  // one count that all internal VCs share.
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      lane_can[o] = lane_crd_r[o] != '0;
    end
    for (int o = 0; o < NUM_LANES; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [TX_CRD_W:0] sum;
        out_can[o][v] = lane_can[o];
        out_can_start[o][v] = out_can[o][v];
        out_ret[o][v] = i_tx_crd[o/TX_LANES][o%TX_LANES];
        sum = (TX_CRD_W + 1)'(lane_crd_r[o]) + (TX_CRD_W + 1)'(out_ret[o][v]);
        out_pub[o][v] = FAB_CRD_W'(sum);
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        out_can[NUM_LANES+k][v] = up_can[k][v];
        out_can_start[NUM_LANES+k][v] = up_can_start[k][v];
        out_ret[NUM_LANES+k][v] = i_up_crd[k][v];
        out_pub[NUM_LANES+k][v] = up_avail[k][v] + FAB_CRD_W'(i_up_crd[k][v]);
      end
    end
  end

  // Choose the lane a start takes: lane 0 when it is free with credit, else lane 1. The
  // readiness of a start is taken from the two lanes directly rather than through the
  // chosen lane number.
  always_comb begin
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] lane1;
        lane0 = first_lane(t);
        lane1 = lane0 + OUT_W'(1);
        if (t >= PPL) begin
          tgt_free[t][v] = !held_r[lane0][v] && up_start_pub[t-PPL][v];
          tgt_lane[t][v] = lane0;
          start_ok[t][v] = !held_r[lane0][v] && out_can_start[lane0][v];
        end else begin
          logic first;
          first = !held_r[lane0][v] && (out_can[lane0][v] || held_r[lane1][v]
              || !out_can[lane1][v]);
          tgt_free[t][v] = !held_r[lane0][v] || !held_r[lane1][v];
          tgt_lane[t][v] = first ? lane0 : lane1;
          start_ok[t][v] = first ? out_can_start[lane0][v]
              : !held_r[lane1][v] && out_can_start[lane1][v];
        end
      end
    end
  end

  // Show the open lane of every input. Downlink packets hold tx lanes only.
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      lane[i] = rp_lane_r[i];
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        lane[PPL+d][v] = OUT_W'(dn_lane_r[d][v]);
      end
    end
  end

  // Precompute what a start or a continuation finds, so the read-port cell only selects
  // among results. The tables are indexed by the raw VC code, which avoids the index
  // arithmetic on the cell's path.
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        cont_ok[i][v] = out_can[lane[i][v]][v];
      end
    end

    // A downlink packet continues on a tx lane only, so its lane selects among those
    for (int d = 0; d < NUM_PLANES; d++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        cont_ok[PPL+d][v] = lane_can[dn_lane_r[d][v]];
      end
    end

    code_open = '0;
    code_cont = '0;
    code_lane = '0;
    local_ready = '0;
    remote_ready = '0;
    local_lane = '0;
    remote_lane = '0;
    for (int c = 0; c < VC_CODES; c++) begin
      ivc_t code;
      int   v;
      code = ivc_t'(c);
      v = int'(ivc_index(code));
      if (code.cls != 2'd3) begin
        for (int i = 0; i < PPL; i++) begin
          code_open[i][c] = open_r[i][v];
          code_cont[i][c] = cont_ok[i][v];
          code_lane[i][c] = lane[i][v];
          for (int p = 0; p < PPL; p++) begin
            local_ready[i][p][c] = start_ok[p][v] && (!named_r[p][v] || (next_r[p][v] == IN_W'(i)));
          end
          for (int k = 0; k < NUM_PLANES; k++) begin
            remote_ready[i][k][c] = start_ok[PPL+k][v]
                && (!named_r[PPL+k][v] || (next_r[PPL+k][v] == IN_W'(i)));
          end
        end
        for (int p = 0; p < PPL; p++) begin
          local_lane[p][c] = tgt_lane[p][v];
        end
        for (int k = 0; k < NUM_PLANES; k++) begin
          remote_lane[k][c] = tgt_lane[PPL+k][v];
        end
      end
    end
  end

  // Tabulate per output whether a start or a continuation of each VC code would request
  // it, so a read-port cell meets only a code select and a target compare before the
  // allocator
  always_comb begin
    start_hit = '0;
    cont_hit  = '0;
    for (int i = 0; i < PPL; i++) begin
      for (int c = 0; c < VC_CODES; c++) begin
        for (int o = 0; o < NUM_OUT; o++) begin
          cont_hit[i][o][c] = code_open[i][c] && code_cont[i][c] && (code_lane[i][c] == OUT_W'(o));
        end
        for (int o = 0; o < NUM_LANES; o++) begin
          start_hit[i][o][c] = !code_open[i][c] && local_ready[i][o/TX_LANES][c]
              && (local_lane[o/TX_LANES][c] == OUT_W'(o));
        end
        for (int k = 0; k < NUM_PLANES; k++) begin
          start_hit[i][NUM_LANES+k][c] = !code_open[i][c] && remote_ready[i][k][c];
        end
      end
    end
  end

  // Route read-port cells: a start takes its target's published lane, an open packet
  // keeps its lane
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      logic [VC_CODES_W-1:0] code;
      logic [LOCAL_BITS-1:0] port;
      logic [PLANE_W-1:0] plane;
      logic is_local;
      logic start_ready;
      logic [OUT_W-1:0] start_lane;

      code = i_rp_cell[i].ivc;
      port = i_rp_cell[i].sb.dst_port[LOCAL_BITS-1:0];
      plane = i_rp_cell[i].sb.plane;
      is_local = (i_rp_cell[i].sb.dst_port >> LOCAL_BITS) == PORT_W'(LEAF_ID);
      start_ready = is_local ? local_ready[i][port][code] : remote_ready[i][plane][code];
      start_lane = is_local ? local_lane[port][code] : remote_lane[plane][code];

      rp_ivc[i] = ivc_index(i_rp_cell[i].ivc);
      if (code_open[i][code]) begin
        rp_out[i] = code_lane[i][code];
        rp_req[i] = i_rp_valid[i] && !i_rp_cell[i].sop && code_cont[i][code];
      end else begin
        rp_out[i] = start_lane;
        rp_req[i] = i_rp_valid[i] && i_rp_cell[i].sop && start_ready;
      end

      // Request each output from the tables
      for (int o = 0; o < NUM_OUT; o++) begin
        logic aimed;
        if (o < NUM_LANES) begin
          aimed = is_local && (int'(port) == o / TX_LANES);
        end else begin
          aimed = !is_local && (int'(plane) == o - NUM_LANES);
        end
        rp_req_out[i][o] = i_rp_valid[i]
            && (i_rp_cell[i].sop ? aimed && start_hit[i][o][code] : cont_hit[i][o][code]);
      end
    end

    // Route downlink heads to their tx port, alternating lanes to spread starts
    for (int d = 0; d < NUM_PLANES; d++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [LOCAL_BITS-1:0] port;
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] lane1;
        logic ok0;
        logic ok1;
        logic prefer1;
        logic turn;

        port = dn_head_dst[d][v][LOCAL_BITS-1:0];
        lane0 = OUT_W'(port) * OUT_W'(TX_LANES);
        lane1 = lane0 + OUT_W'(1);
        turn = !named_r[port][v] || (next_r[port][v] == IN_W'(PPL + d));
        ok0 = !held_r[lane0][v] && out_can[lane0][v];
        ok1 = !held_r[lane1][v] && out_can[lane1][v];
        prefer1 = (((PPL + d) % 2) == 1) ^ toggle_r;

        if (open_r[PPL+d][v]) begin
          dn_req_out[d][v] = lane[PPL+d][v];
          dn_req[d][v] = dn_head_valid[d][v] && !dn_head_sop[d][v] && cont_ok[PPL+d][v];
        end else begin
          dn_req_out[d][v] = (ok1 && (prefer1 || !ok0)) ? lane1 : lane0;
          dn_req[d][v] = dn_head_valid[d][v] && dn_head_sop[d][v] && turn && (ok0 || ok1);
        end

        dn_start_ask[d][v] = dn_head_valid[d][v] && dn_head_sop[d][v];
      end
    end
  end

  // Count a lane's credit for the next cycle, with or without a cell taken now
  always_comb begin
    lane_crd_one = '0;
    lane_crd_two = '0;
    for (int o = 0; o < NUM_LANES; o++) begin
      lane_crd_one[o] = (lane_crd_r[o] != '0) || i_tx_crd[o/TX_LANES][o%TX_LANES];
      lane_crd_two[o] = (lane_crd_r[o] > TX_CRD_W'(1))
          || ((lane_crd_r[o] != '0) && i_tx_crd[o/TX_LANES][o%TX_LANES]);
    end
  end

  // Judge each downlink VC for the next cycle from registered state and the cell being
  // written now. Grants of other inputs in this cycle are not seen, so a guess can fail
  // and cost the downlink one cycle, but the request itself is always exact.
  always_comb begin
    for (int d = 0; d < NUM_PLANES; d++) begin
      logic [IVC_W-1:0] chosen;
      logic write_now;
      logic [IVC_W-1:0] write_vc;

      chosen = dn_vc_r[d];
      write_now = i_dn_valid[d];
      write_vc = ivc_index(i_dn_cell[d].ivc);

      // Keep the head when the VC is not served now
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic valid;
        logic sop;
        logic [LOCAL_BITS-1:0] port;
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] open_lane;
        logic turn;

        valid = dn_head_valid[d][v] || (write_now && (write_vc == IVC_W'(v)));
        sop = dn_head_valid[d][v] ? dn_head_sop[d][v] : i_dn_cell[d].sop;
        port = dn_head_valid[d][v] ? dn_head_dst[d][v][LOCAL_BITS-1:0]
            : i_dn_cell[d].sb.dst_port[LOCAL_BITS-1:0];
        lane0 = OUT_W'(port) * OUT_W'(TX_LANES);
        turn = !named_r[port][v] || (next_r[port][v] == IN_W'(PPL + d));
        open_lane = OUT_W'(dn_lane_r[d][v]);
        if (open_r[PPL+d][v]) begin
          dn_ahead_kept[d][v] = valid && !sop && lane_crd_one[open_lane];
        end else begin
          dn_ahead_kept[d][v] = valid && sop && turn
              && ((!held_r[lane0][v] && lane_crd_one[lane0])
              || (!held_r[lane0+1][v] && lane_crd_one[lane0+1]));
        end
      end

      // Move to the cell behind the head when the chosen VC is served now
      begin
        logic valid;
        logic sop;
        logic [LOCAL_BITS-1:0] port;
        logic [OUT_W-1:0] lane0;
        logic [OUT_W-1:0] now_lane;
        logic turn;
        logic ok0;
        logic ok1;

        valid = dn_next_valid[d][chosen] || (write_now && (write_vc == chosen));
        sop = dn_next_valid[d][chosen] ? dn_next_sop[d][chosen] : i_dn_cell[d].sop;
        port = dn_next_valid[d][chosen] ? dn_head_dst[d][chosen][LOCAL_BITS-1:0]
            : i_dn_cell[d].sb.dst_port[LOCAL_BITS-1:0];
        lane0 = OUT_W'(port) * OUT_W'(TX_LANES);
        now_lane = dn_req_out[d][chosen];
        turn = !named_r[port][chosen] || (next_r[port][chosen] == IN_W'(PPL + d));
        ok0 = (lane0 == now_lane) ? lane_crd_two[lane0]
            : !held_r[lane0][chosen] && lane_crd_one[lane0];
        ok1 = (lane0 + OUT_W'(1) == now_lane) ? lane_crd_two[lane0+1]
            : !held_r[lane0+1][chosen] && lane_crd_one[lane0+1];
        if (!dn_head_eop[d][chosen]) begin
          dn_ahead_served[d] = dn_ahead_kept[d];
          dn_ahead_served[d][chosen] = valid && !sop && lane_crd_two[now_lane];
        end else begin
          dn_ahead_served[d] = dn_ahead_kept[d];
          dn_ahead_served[d][chosen] = valid && sop && turn && (ok0 || ok1);
        end
      end
    end
  end

  // Choose each downlink's VC for the next cycle under both outcomes of this cycle's
  // grant, which then only selects one of the two
  for (genvar d = 0; d < NUM_PLANES; d++) begin : g_dn_vc
    bpsw_fab_rr #(
        .NUM_REQ(NUM_IVCS)
    ) u_vc_kept (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (dn_ahead_kept[d]),
        .i_ptr     (dn_ptr_r[d]),
        .o_valid   (dn_pick_kept_valid[d]),
        .o_idx     (dn_pick_kept[d]),
        .o_ptr_next(dn_pick_kept_past[d])
    );

    bpsw_fab_rr #(
        .NUM_REQ(NUM_IVCS)
    ) u_vc_served (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (dn_ahead_served[d]),
        .i_ptr     (dn_past_r[d]),
        .o_valid   (dn_pick_served_valid[d]),
        .o_idx     (dn_pick_served[d]),
        .o_ptr_next(dn_pick_served_past[d])
    );

    assign in_valid[PPL+d] = dn_vc_valid_r[d] && dn_req[d][dn_vc_r[d]];
    assign in_ivc[PPL+d]   = dn_vc_r[d];
    assign in_out[PPL+d]   = dn_req_out[d][dn_vc_r[d]];
    assign gnt_sop[PPL+d]  = dn_head_sop[d][dn_vc_r[d]];
    assign gnt_eop[PPL+d]  = dn_head_eop[d][dn_vc_r[d]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_vc_valid_r <= '0;
      dn_vc_r <= '0;
      dn_ptr_r <= '0;
      dn_past_r <= '0;
    end else begin
      for (int d = 0; d < NUM_PLANES; d++) begin
        if (in_gnt[PPL+d]) begin
          dn_vc_valid_r[d] <= dn_pick_served_valid[d];
          dn_vc_r[d] <= dn_pick_served[d];
          dn_ptr_r[d] <= dn_past_r[d];
          dn_past_r[d] <= dn_pick_served_past[d];
        end else begin
          dn_vc_valid_r[d] <= dn_pick_kept_valid[d];
          dn_vc_r[d] <= dn_pick_kept[d];
          dn_past_r[d] <= dn_pick_kept_past[d];
        end
      end
    end
  end

  for (genvar i = 0; i < PPL; i++) begin : g_rp_in
    assign in_valid[i] = rp_req[i];
    assign in_ivc[i]   = rp_ivc[i];
    assign in_out[i]   = rp_out[i];
    assign gnt_sop[i]  = i_rp_cell[i].sop;
    assign gnt_eop[i]  = i_rp_cell[i].eop;
  end

  // Gather requests per output. Downlinks decode their registered choice, and read ports
  // take the requests from the tables.
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < PPL; i++) begin
        out_req[o][i] = rp_req_out[i][o];
      end
      for (int d = 0; d < NUM_PLANES; d++) begin
        out_req[o][PPL+d] = (o < NUM_LANES) && in_valid[PPL+d]
            && (in_out[PPL+d][LANE_W-1:0] == LANE_W'(o));
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      up_req[k] = out_req[NUM_LANES+k][PPL-1:0];
    end
  end

  // Allocate in the cycle a head is seen. A later stage here would stretch every credit
  // loop past five cycles and cap one VC below a cell a cycle. Uplinks take read-port
  // cells only, so their allocator has the read ports alone as inputs.
  bpsw_fab_alloc #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_LANES)
  ) u_alloc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_out_req(out_req[NUM_LANES-1:0]),
      .o_in_gnt (lane_in_gnt),
      .o_out_gnt(out_gnt[NUM_LANES-1:0]),
      .o_out_sel(out_sel[NUM_LANES-1:0]),
      .o_out_in (out_in[NUM_LANES-1:0])
  );

  bpsw_fab_alloc #(
      .NUM_IN (PPL),
      .NUM_OUT(NUM_PLANES)
  ) u_up_alloc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_out_req(up_req),
      .o_in_gnt (up_in_gnt),
      .o_out_gnt(out_gnt[NUM_OUT-1:NUM_LANES]),
      .o_out_sel(up_sel),
      .o_out_in (up_in)
  );

  // Merge the grants of both allocators
  always_comb begin
    in_gnt = lane_in_gnt | NUM_IN'(up_in_gnt);
    for (int k = 0; k < NUM_PLANES; k++) begin
      out_sel[NUM_LANES+k] = NUM_IN'(up_sel[k]);
      out_in[NUM_LANES+k]  = IN_W'(up_in[k]);
    end
  end

  // Collect the winner's VC and cell kind per output
  always_comb begin
    out_ivc = '0;
    out_sop = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        if (out_sel[o][i]) begin
          out_ivc[o] = out_ivc[o] | in_ivc[i];
          out_sop[o] = out_sop[o] | gnt_sop[i];
        end
      end
    end
  end

  // Decode each input's VC and cell kind beside the allocator, so the bookkeeping of a
  // grant is a select between values prepared before it
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        in_on_vc[v][i] = in_ivc[i] == IVC_W'(v);
        gnt_open[i][v] = in_on_vc[v][i] && gnt_sop[i] && !gnt_eop[i];
        gnt_close[i][v] = in_on_vc[v][i] && gnt_eop[i];
        gnt_start[i][v] = in_on_vc[v][i] && gnt_sop[i];
        open_if_gnt[i][v] = gnt_open[i][v] || (open_r[i][v] && !gnt_close[i][v]);
      end
    end
  end

  // Open and close packets at inputs
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        open_nxt[i][v] = in_gnt[i] ? open_if_gnt[i][v] : open_r[i][v];
        lane_nxt[i][v] = (in_gnt[i] && gnt_open[i][v]) ? in_out[i] : lane[i][v];
      end
    end
  end

  // Take credit, and hold and release lanes
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [NUM_IN-1:0] opens;
        logic [NUM_IN-1:0] closes;
        for (int i = 0; i < NUM_IN; i++) begin
          opens[i]  = gnt_open[i][v];
          closes[i] = gnt_close[i][v];
        end
        take[o][v] = (out_sel[o] & in_on_vc[v]) != '0;
        held_nxt[o][v] = ((out_sel[o] & opens) != '0)
            || (held_r[o][v] && ((out_sel[o] & closes) == '0));
      end
    end
  end

  // Name the next owner of a target among inputs whose start was not taken, in rotation
  // after the last one named, and clear the name when that input starts. Names look only
  // at the last cycle's refusals and starts, which keeps the search off the allocation path.
  //
  // A read port's last start is rebuilt from its answer registers and the captured cell,
  // which holds the cell of every answer. A downlink keeps its refusals and starts per VC,
  // and takes their target from the VC's routing sideband: the sideband stays in place for
  // at least three cycles after its start leaves, so it still names the target of a start
  // or refusal of the last cycle.
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      logic [LOCAL_BITS-1:0] port;
      logic [PLANE_W-1:0] plane;
      logic is_local;
      logic asked;
      int t;

      port = rp_cell_r[i].sb.dst_port[LOCAL_BITS-1:0];
      plane = rp_cell_r[i].sb.plane;
      is_local = (rp_cell_r[i].sb.dst_port >> LOCAL_BITS) == PORT_W'(LEAF_ID);
      asked = o_rp_rsp_valid[i] && rp_cell_r[i].sop && (is_local || (int'(plane) < NUM_PLANES));
      t = is_local ? int'(port) : PPL + int'(plane);
      if (t >= NUM_TGT) t = 0;
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic on_vc;
        on_vc = ivc_index(rp_cell_r[i].ivc) == IVC_W'(v);
        was_refused[i][v] = asked && on_vc && !o_rp_rsp_grant[i];
        was_started[i][v] = o_rp_rsp_valid[i] && rp_cell_r[i].sop && on_vc && o_rp_rsp_grant[i];
        last_tgt[i][v] = TGT_W'(t);
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        was_refused[PPL+d][v] = dn_refused_r[d][v];
        was_started[PPL+d][v] = dn_started_r[d][v];
        last_tgt[PPL+d][v] = TGT_W'(dn_head_dst[d][v][LOCAL_BITS-1:0]);
      end
    end
  end

  // Pick a candidate per target from the registered refusals only
  always_comb begin
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [NUM_IN-1:0] asked;
        logic found_after;
        logic [IN_W-1:0] pick_after;
        logic [IN_W-1:0] pick_any;

        // Pick the first refused input after the last one named, else the first one
        found_after = 1'b0;
        pick_found[t][v] = 1'b0;
        pick_after = '0;
        pick_any = '0;
        for (int i = NUM_IN - 1; i >= 0; i--) begin
          asked[i] = was_refused[i][v] && (last_tgt[i][v] == TGT_W'(t));
          if (asked[i]) begin
            pick_found[t][v] = 1'b1;
            pick_any = IN_W'(i);
          end
          if (asked[i] && (IN_W'(i) > next_r[t][v])) begin
            found_after = 1'b1;
            pick_after  = IN_W'(i);
          end
        end
        pick[t][v] = found_after ? pick_after : pick_any;
      end
    end
  end

  // Clear a name in the cycle after its input starts on that target, and name the
  // candidate. The starts are registered to keep the names off the grant path, so a name
  // can outlast its start by one cycle, which holds other starts to that target back for
  // that cycle only.
  always_comb begin
    named_nxt = named_r;
    next_nxt  = next_r;
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [NUM_IN-1:0] named_mask;
        logic [NUM_IN-1:0] started_vc;

        for (int i = 0; i < NUM_IN; i++) begin
          named_mask[i] = next_r[t][v] == IN_W'(i);
          started_vc[i] = was_started[i][v] && (last_tgt[i][v] == TGT_W'(t));
        end

        if (named_r[t][v] && ((started_vc & named_mask) != '0)) named_nxt[t][v] = 1'b0;
        if (!named_r[t][v] && pick_found[t][v]) begin
          named_nxt[t][v] = 1'b1;
          next_nxt[t][v]  = pick[t][v];
        end
      end
    end
  end

  // Count tx lane credits
  always_comb begin
    for (int o = 0; o < NUM_LANES; o++) begin
      logic [TX_CRD_W-1:0] kept;
      kept = lane_crd_r[o] + TX_CRD_W'(i_tx_crd[o/TX_LANES][o%TX_LANES]);
      lane_crd_nxt[o] = out_gnt[o] ? kept - TX_CRD_W'(1) : kept;
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      rp_lane_r <= '0;
      dn_lane_r <= '0;
      held_r <= '0;
      named_r <= '0;
      next_r <= '0;
      dn_refused_r <= '0;
      dn_started_r <= '0;
      toggle_r <= 1'b0;
      lane_crd_r <= {NUM_LANES{TX_CRD_W'(TX_LANE_CRD_INIT)}};
    end else begin
      open_r  <= open_nxt;
      held_r  <= held_nxt;
      named_r <= named_nxt;
      next_r  <= next_nxt;
      for (int i = 0; i < PPL; i++) begin
        rp_lane_r[i] <= lane_nxt[i];
      end
      for (int d = 0; d < NUM_PLANES; d++) begin
        for (int v = 0; v < NUM_IVCS; v++) begin
          dn_lane_r[d][v] <= LANE_W'(lane_nxt[PPL+d][v]);
          dn_refused_r[d][v] <= dn_start_ask[d][v] && !(in_gnt[PPL+d] && in_on_vc[v][PPL+d]);
          dn_started_r[d][v] <= in_gnt[PPL+d] && gnt_start[PPL+d][v];
        end
      end
      lane_crd_r <= lane_crd_nxt;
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

  // Take the ack from the captured cell, which holds every cell answered
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      o_loc_ack[i].src_port = rp_cell_r[i].sb.src_port;
      o_loc_ack[i].dst_port = rp_cell_r[i].sb.dst_port;
      o_loc_ack[i].vc       = rp_cell_r[i].ivc.vc;
      o_loc_ack[i].cls      = rp_cell_r[i].ivc.cls;
      o_loc_ack[i].plane    = '0;
      o_loc_ack[i].tag      = rp_cell_r[i].sb.tag;
    end
  end

  // Publish lane status to the read ports
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        o_rp_open[i][v] = open_r[i][v];
        o_rp_crd[i][v]  = out_pub[lane[i][v]][v];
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

  // Export the credit of both lanes for plane selection, the same for every VC. The
  // counts are small enough that the published fields never saturate.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      logic [TX_CRD_W:0] sum;
      sum = (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES]) + (TX_CRD_W + 1)'(lane_crd_r[p*TX_LANES+1]);
      for (int v = 0; v < NUM_IVCS; v++) begin
        o_tx_crd_avail[p][v] = FAB_CRD_W'(sum);
      end
    end
  end

  assign o_up_crd_avail = up_avail;

  // Capture every offered cell. The enables leave the grant out to keep it off these
  // wide registers, and the crossbar reads a captured cell only after its grant.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PPL; i++) begin
      if (i_rp_valid[i]) begin
        rp_cell_r[i] <= i_rp_cell[i];
      end
    end
    for (int d = 0; d < NUM_PLANES; d++) begin
      if (in_valid[PPL+d]) begin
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
    if (!i_rst_n) begin
      xbar_valid_r <= '0;
    end else begin
      xbar_valid_r <= out_gnt;
    end
  end

  // Drive outputs from the crossbar. Tx staging and the spine input buffers register
  // every cell they take, so an output register here would add only a cycle and a
  // cell of flops per output.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      for (int l = 0; l < TX_LANES; l++) begin
        o_tx_valid[p][l] = xbar_valid_r[p*TX_LANES+l];
        o_tx_cell[p][l]  = xbar_cell[p*TX_LANES+l];
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      o_up_valid[k] = xbar_valid_r[NUM_LANES+k];
      o_up_cell[k]  = xbar_cell[NUM_LANES+k];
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
    assert (TX_LANES * TX_LANE_CRD_INIT <= CRD_MAX);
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
    a_table_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rp_req_out[i] == (rp_req[i] ? NUM_OUT'(1) << rp_out[i] : '0));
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

  for (genvar d = 0; d < NUM_PLANES; d++) begin : g_dn_lane_check
    a_downlink_lane_is_tx :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_valid[PPL+d] |-> int'(in_out[PPL+d]) < NUM_LANES);
    for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc
      a_downlink_open_lane_is_tx :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          open_nxt[PPL+d][v] |-> int'(lane_nxt[PPL+d][v]) < NUM_LANES);
    end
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
    a_lane_credit_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_gnt[o] |-> lane_crd_r[o] != '0);
    // Tx returns a lane credit for each cell taken, never more than the lane started with
    a_lane_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_crd_r[o] <= TX_CRD_W'(TX_LANE_CRD_INIT));
  end
`endif

endmodule
