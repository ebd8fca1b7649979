// Plane selection pinning harness

module plsel_pin_harness
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::ACK_DEPTH;
#(
    parameter int NUM_SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request fields per port
    input logic [1:0] i_req_valid,
    input logic [1:0][1:0] i_req_cls,
    input logic [1:0] i_req_ro,
    input logic [1:0] i_req_ido,
    input logic [1:0] i_req_pass_p,
    input logic [1:0] i_req_flow,
    input logic [1:0] i_req_desc,

    // Uplink credit per plane for the three classes of VC0
    input logic [1:0][2:0] i_up_crd,

    // Ack return
    input logic i_ack_fire,
    input logic [$clog2(NUM_SLOTS)-1:0] i_ack_slot
);
  localparam int PPL = 2;
  localparam int NPL = 2;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int CNT_W = $clog2(NUM_SLOTS + 1);

  // Cycles without an ack after which every queued ack has been applied
  localparam int IDLE_GAP = NUM_SLOTS + 4;
  localparam int GAP_W = $clog2(IDLE_GAP + 1);

  // One remote egress port and two flow entries
  localparam logic [PORT_W-1:0] DST = PORT_W'(4);
  localparam int DST_LEAF = 4 / PPL;
  localparam logic [FLOW_IDX_W-1:0] FLOW0 = FLOW_IDX_W'(3);
  localparam logic [FLOW_IDX_W-1:0] FLOW1 = FLOW_IDX_W'(77);

  // Descriptor fields that the harness controls
  typedef struct packed {
    logic [1:0] cls;
    logic ro;
    logic ido;
    logic pass_p;
    logic flow;
  } fields_t;

  // Build requests from the free fields
  logic [1:0] req_valid;
  fields_t [1:0] req_fields;
  ps_req_t [1:0] req;
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      req_valid[i] = i_rst_n && i_req_valid[i];
      req_fields[i] = '{cls: i_req_cls[i], ro: i_req_ro[i], ido: i_req_ido[i], pass_p: i_req_pass_p[i],
                        flow: i_req_flow[i]};
      // Requests of one cell, so that every grant of egress credit covers one TLP a cell
      req[i] = '0;
      req[i].cells = CELL_CNT_W'(1);
      req[i].dst_port = DST;
      req[i].cls = cls_e'(i_req_cls[i]);
      req[i].ro = i_req_ro[i];
      req[i].ido = i_req_ido[i];
      req[i].pass_p = i_req_pass_p[i];
      req[i].flow_idx = i_req_flow[i] ? FLOW1 : FLOW0;
      req[i].desc = DESC_IDX_W'(i_req_desc[i]);
    end
  end

  // Map the credit bits onto the uplink credit counts
  logic [1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
  always_comb begin
    up_crd_avail = '0;
    for (int k = 0; k < NPL; k++)
      for (int c = 0; c < NUM_CLASSES; c++) up_crd_avail[k][c] = FAB_CRD_W'(i_up_crd[k][c]);
  end

  logic [NUM_PORTS-1:0] ack_valid;
  ack_t [NUM_PORTS-1:0] ack;
  logic [1:0] rsp_valid;
  ps_rsp_t [1:0] rsp;
  logic [NUM_LEAVES-1:0] ecr_valid;
  ecr_req_t [NUM_LEAVES-1:0] ecr;
  logic [NUM_PORTS-1:0] ecg_valid;
  ecr_grant_t [NUM_PORTS-1:0] ecg;

  // Answer every ask of the egress port in the next cycle, with the cells and TLPs asked for
  logic ecg_valid_r;
  ecr_grant_t ecg_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecg_valid_r <= 1'b0;
    end else begin
      ecg_valid_r <= ecr_valid[DST_LEAF] && ecr[DST_LEAF].ask;
    end
  end

  always_ff @(posedge i_clk) begin
    ecg_r <= '{
        leaf: '0,
        ivc: ecr[DST_LEAF].ivc,
        recall: 1'b0,
        cells: ecr[DST_LEAF].cells,
        tlps: ecr[DST_LEAF].tlps
    };
  end

  always_comb begin
    ecg_valid = '0;
    ecg = '0;
    ecg_valid[DST] = ecg_valid_r;
    ecg[DST] = ecg_r;
  end

  bpsw_plsel #(
      .LEAF_ID(0),
      .PORTS_PER_LEAF(PPL),
      .NUM_PLANES(NPL)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .i_ack_valid(ack_valid),
      .i_ack(ack),
      .i_loc_ack_valid('0),
      .i_loc_ack('0),
      .o_ecr_valid(ecr_valid),
      .o_ecr(ecr),
      .i_ecg_valid(ecg_valid),
      .i_ecg(ecg),
      .i_tx_crd_avail('0),
      .i_up_crd_avail(up_crd_avail),
      .i_up_valid('0),
      .i_up_cell('0)
  );

  // Requests in the two pipeline stages
  logic [1:0] req_valid_d1;
  logic [1:0] req_valid_d2;
  fields_t [1:0] fields_d1;
  fields_t [1:0] fields_d2;
  logic [1:0] desc_d1;
  logic [1:0] desc_d2;

  // Descriptors asked and not yet granted
  logic [1:0][1:0] desc_busy;
  logic [1:0][1:0] desc_denied;
  fields_t [1:0][1:0] desc_fields;

  // Granted dispatches awaiting their ack
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_src;
  cls_e [NUM_SLOTS-1:0] slot_cls;
  logic [NUM_SLOTS-1:0] slot_plane;
  logic [NUM_SLOTS-1:0] slot_on_bound;
  logic [NUM_SLOTS-1:0] slot_off_ro;
  logic [NUM_SLOTS-1:0] slot_off_ido;
  logic [NUM_SLOTS-1:0] slot_flow_vld;
  logic [NUM_SLOTS-1:0] slot_flow;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] slot_older;
  logic [NUM_SLOTS-1:0][1:0] slot_before;

  // Flows as seen from outside
  logic [1:0][CNT_W-1:0] flow_cnt;
  logic [1:0] flow_plane;
  logic [1:0] flow_src;
  logic traffic_seen;
  logic [GAP_W-1:0] ack_gap;
  logic [1:0][2:0] crd_d1;
  logic [1:0][2:0] crd_d2;

  // Single requests after everything has drained
  logic idle;
  logic probe;
  logic [2:0] probe_pipe;
  logic [1:0] probe_cls;
  logic probe_plane;
  logic [1:0][1:0] probe_cls_pipe;
  logic [1:0] probe_plane_pipe;

  // Count free slots against the requests that may take one
  logic [CNT_W:0] free_slots;
  logic [CNT_W:0] claimed;
  logic [CNT_W:0] in_flight;
  always_comb begin
    free_slots = '0;
    for (int s = 0; s < NUM_SLOTS; s++) free_slots += (CNT_W + 1)'(!slot_valid[s]);
    in_flight = (CNT_W + 1)'(NUM_SLOTS) - free_slots;
    claimed = '0;
    for (int i = 0; i < PPL; i++)
      claimed += (CNT_W + 1)'(req_valid_d1[i] && cls_e'(fields_d1[i].cls) != CLS_NP) +
                 (CNT_W + 1)'(req_valid_d2[i] && cls_e'(fields_d2[i].cls) != CLS_NP) +
                 (CNT_W + 1)'(req_valid[i] && req[i].cls != CLS_NP);
  end

  // Legal requests, as an ordering queue asks them
  logic legal;
  always_comb begin
    legal = claimed <= free_slots;
    for (int i = 0; i < PPL; i++) begin
      if (i_req_cls[i] == 2'd3) legal = 1'b0;
      if (req_valid[i]) begin
        if (req[i].cls != CLS_P && i_req_ido[i]) legal = 1'b0;
        if (req[i].cls == CLS_P && i_req_pass_p[i]) legal = 1'b0;
        if (req[i].cls == CLS_CPL && i_req_pass_p[i] != i_req_ro[i]) legal = 1'b0;
        if (i_req_pass_p[i] && !i_req_ro[i]) legal = 1'b0;
        if (desc_busy[i][i_req_desc[i]] && req_fields[i] != desc_fields[i][i_req_desc[i]]) legal = 1'b0;
        if (req_valid_d1[i] && i_req_desc[i] == desc_d1[i]) legal = 1'b0;
        if (req_valid_d2[i] && i_req_desc[i] == desc_d2[i]) legal = 1'b0;
      end
    end
  end

  // Return P acks in dispatch order per plane and Cpl acks in any order
  logic ack_ok;
  always_comb begin
    ack_ok = i_ack_fire && slot_valid[i_ack_slot];
    for (int o = 0; o < NUM_SLOTS; o++)
      if (slot_valid[o] && slot_older[i_ack_slot][o] && slot_cls[o] == CLS_P &&
          slot_cls[i_ack_slot] == CLS_P && slot_plane[o] == slot_plane[i_ack_slot])
        ack_ok = 1'b0;
    ack_valid = '0;
    ack = '0;
    ack_valid[DST] = ack_ok;
    ack[DST].src_port = PORT_W'(slot_src[i_ack_slot]);
    ack[DST].dst_port = DST;
    ack[DST].cls = slot_cls[i_ack_slot];
    ack[DST].plane = PLANE_W'(slot_plane[i_ack_slot]);
    ack[DST].tag.on_bound = slot_on_bound[i_ack_slot];
    ack[DST].tag.off_ro = slot_off_ro[i_ack_slot];
    ack[DST].tag.off_ido = slot_off_ido[i_ack_slot];
    ack[DST].tag.flow_vld = slot_flow_vld[i_ack_slot];
    ack[DST].tag.flow_idx = slot_flow[i_ack_slot] ? FLOW1 : FLOW0;
  end

  // Classify the responses
  logic [1:0] grant;
  logic [1:0] ordered;
  logic [1:0] plain_p;
  logic [1:0] flow_tagged;
  logic [1:0] rsp_flow;
  logic [1:0] rsp_desc;
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      grant[i] = rsp_valid[i] && rsp[i].grant;
      ordered[i] = cls_e'(fields_d2[i].cls) != CLS_P && !fields_d2[i].pass_p;
      plain_p[i] = cls_e'(fields_d2[i].cls) == CLS_P && !fields_d2[i].ro && !fields_d2[i].ido;
      flow_tagged[i] = cls_e'(fields_d2[i].cls) == CLS_CPL ||
                       (cls_e'(fields_d2[i].cls) == CLS_P && fields_d2[i].ido && !fields_d2[i].ro);
      rsp_flow[i] = rsp[i].tag.flow_idx == FLOW1;
      rsp_desc[i] = rsp[i].desc[0];
    end
  end

  // Track the pipeline, descriptors, slots and flows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_d1 <= '0;
      req_valid_d2 <= '0;
      desc_busy <= '0;
      desc_denied <= '0;
      slot_valid <= '0;
      slot_before <= '0;
      flow_cnt <= '0;
      flow_plane <= '0;
      flow_src <= '0;
      traffic_seen <= 1'b0;
      ack_gap <= '0;
      crd_d1 <= '0;
      crd_d2 <= '0;
    end else begin
      logic [NUM_SLOTS-1:0] taken;
      logic [1:0][CNT_W-1:0] cnt;
      req_valid_d1 <= req_valid;
      req_valid_d2 <= req_valid_d1;
      crd_d1 <= i_up_crd;
      crd_d2 <= crd_d1;
      if (ack_ok) ack_gap <= '0;
      else if (ack_gap != GAP_W'(IDLE_GAP)) ack_gap <= ack_gap + GAP_W'(1);

      // Hold descriptor fields until the grant
      for (int i = 0; i < PPL; i++) begin
        if (req_valid[i] && !desc_busy[i][i_req_desc[i]]) begin
          desc_busy[i][i_req_desc[i]] <= 1'b1;
          desc_fields[i][i_req_desc[i]] <= req_fields[i];
        end
        if (rsp_valid[i] && rsp[i].grant) begin
          desc_busy[i][rsp_desc[i]] <= 1'b0;
          desc_denied[i][rsp_desc[i]] <= 1'b0;
          for (int s = 0; s < NUM_SLOTS; s++) if (int'(slot_src[s]) == i) slot_before[s][rsp_desc[i]] <= 1'b0;
        end
        if (rsp_valid[i] && !rsp[i].grant) desc_denied[i][rsp_desc[i]] <= 1'b1;
      end

      // Free the acked slot
      cnt = flow_cnt;
      if (ack_ok) begin
        slot_valid[i_ack_slot] <= 1'b0;
        slot_before[i_ack_slot] <= '0;
        if (slot_flow_vld[i_ack_slot]) cnt[slot_flow[i_ack_slot]] = cnt[slot_flow[i_ack_slot]] - CNT_W'(1);
      end

      // Mark the P ahead of an ordered entry at its first denial
      for (int i = 0; i < PPL; i++)
        if (rsp_valid[i] && !rsp[i].grant && ordered[i] && !desc_denied[i][rsp_desc[i]])
          for (int s = 0; s < NUM_SLOTS; s++)
            if (slot_valid[s] && int'(slot_src[s]) == i && slot_cls[s] == CLS_P) slot_before[s][rsp_desc[i]] <= 1'b1;

      // Take a slot for each granted dispatch that will be acked
      taken = slot_valid;
      for (int i = 0; i < PPL; i++) begin
        if (grant[i] && rsp[i].tag.flow_vld) begin
          cnt[rsp_flow[i]] = cnt[rsp_flow[i]] + CNT_W'(1);
          flow_plane[rsp_flow[i]] <= rsp[i].plane[0];
          flow_src[rsp_flow[i]] <= 1'(i);
        end
        if (grant[i] && rsp[i].ack_req) traffic_seen <= 1'b1;
        if (grant[i] && rsp[i].ack_req) begin
          logic found;
          found = 1'b0;
          for (int s = 0; s < NUM_SLOTS; s++)
            if (!found && !taken[s]) begin
              found = 1'b1;
              taken[s] = 1'b1;
              slot_valid[s] <= 1'b1;
              slot_src[s] <= 1'(i);
              slot_cls[s] <= cls_e'(fields_d2[i].cls);
              slot_plane[s] <= rsp[i].plane[0];
              slot_on_bound[s] <= rsp[i].tag.on_bound;
              slot_off_ro[s] <= rsp[i].tag.off_ro;
              slot_off_ido[s] <= rsp[i].tag.off_ido;
              slot_flow_vld[s] <= rsp[i].tag.flow_vld;
              slot_flow[s] <= rsp_flow[i];
              slot_before[s] <= '0;
              for (int o = 0; o < NUM_SLOTS; o++) slot_older[o][s] <= 1'b0;
              for (int o = 0; o < NUM_SLOTS; o++) slot_older[s][o] <= taken[o] && o != s;
            end
        end
      end
      flow_cnt <= cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    fields_d1 <= req_fields;
    fields_d2 <= fields_d1;
    desc_d1 <= i_req_desc;
    desc_d2 <= desc_d1;
  end

  // Look at the P in flight of each port's stream
  logic [1:0] p_in_flight;
  logic [1:0] before_in_flight;
  logic [1:0] plane_mixed;
  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      p_in_flight[i] = 1'b0;
      before_in_flight[i] = 1'b0;
      plane_mixed[i] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++)
        if (slot_valid[s] && int'(slot_src[s]) == i && slot_cls[s] == CLS_P) begin
          p_in_flight[i] = 1'b1;
          if (slot_before[s][rsp_desc[i]]) before_in_flight[i] = 1'b1;
          if (slot_plane[s] != rsp[i].plane[0]) plane_mixed[i] = 1'b1;
        end
    end
  end

  // Egress credit of each class of VC0, as the grants, spends, asks and
  // releases leave it. Every TLP is one cell, so cells and TLPs stay equal.
  logic [NUM_CLASSES-1:0][ECR_TLP_W-1:0] credit_left;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_left <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [ECR_TLP_W-1:0] left;
        left = credit_left[c];
        for (int i = 0; i < PPL; i++) if (grant[i] && int'(fields_d2[i].cls) == c) left = left - ECR_TLP_W'(1);
        if (ecr_valid[DST_LEAF] && int'(ecr[DST_LEAF].ivc) == c) left = '0;
        if (ecg_valid_r && int'(ecg_r.ivc) == c) left = ecg_r.tlps;
        credit_left[c] <= left;
      end
    end
  end

  // Pick a probe: one request with credit on exactly one plane after a drain,
  // with egress credit for it and no release on the way
  logic probe_credit;
  always_comb begin
    idle = slot_valid == '0 && req_valid_d1 == '0 && req_valid_d2 == '0 && desc_busy == '0 &&
           ack_gap == GAP_W'(IDLE_GAP);
    probe_credit = i_req_cls[0] != 2'd3 && credit_left[2'(i_req_cls[0])] != '0 && !ecr_valid[DST_LEAF] &&
                   !ecg_valid_r;
    probe_cls = i_req_cls[0];
    probe_plane = crd_d2[1][probe_cls];
    probe = idle && probe_credit && req_valid == 2'b01 && !i_req_ro[0] && !i_req_ido[0] && i_req_cls[0] != 2'd3 &&
            crd_d2[0][probe_cls] != crd_d2[1][probe_cls];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_pipe <= '0;
    end else begin
      // Drop a probe whose credit the next release takes before its decision
      probe_pipe <= {probe_pipe[1], probe_pipe[0] && !ecr_valid[DST_LEAF], probe};
      probe_cls_pipe <= {probe_cls_pipe[0], probe_cls};
      probe_plane_pipe <= {probe_plane_pipe[0], probe_plane};
    end
  end

  logic probe_done;
  logic [1:0] probe_cls_done;
  logic probe_plane_done;
  assign probe_done = probe_pipe[1];
  assign probe_cls_done = probe_cls_pipe[1];
  assign probe_plane_done = probe_plane_pipe[1];

`ifdef FORMAL
  // Start from reset
  logic started = 1'b0;
  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    assume (i_rst_n == started);
    if (i_rst_n) assume (legal);
  end

  for (genvar i = 0; i < PPL; i++) begin : g_check
    always_comb begin
      if (i_rst_n) begin
        // Every response exactly PS_LAT cycles after its request
        a_latency : assert (rsp_valid[i] == req_valid_d2[i]);
        if (rsp_valid[i]) a_desc : assert (rsp_desc[i] == desc_d2[i]);

        if (grant[i]) begin
          a_plane_range : assert (int'(rsp[i].plane) < NPL);
          a_ack_req : assert (rsp[i].ack_req == (cls_e'(fields_d2[i].cls) != CLS_NP));
          a_flow_tag : assert (rsp[i].tag.flow_vld == flow_tagged[i]);
          if (rsp[i].tag.flow_vld) a_flow_idx : assert (rsp_flow[i] == fields_d2[i].flow);

          // A flow with dispatches in flight keeps its plane
          if (rsp[i].tag.flow_vld && flow_cnt[rsp_flow[i]] != '0)
            a_pinned : assert (rsp[i].plane[0] == flow_plane[rsp_flow[i]]);

          // An ordered NP or Cpl leaves only after the P ahead of it were acked
          if (ordered[i] && !desc_denied[i][rsp_desc[i]]) a_release_first : assert (!p_in_flight[i]);
          if (ordered[i] && desc_denied[i][rsp_desc[i]]) a_release_snapshot : assert (!before_in_flight[i]);

          // A plain P follows every P of its stream in flight
          if (plain_p[i]) a_plain_follows : assert (!plane_mixed[i]);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // One dispatch per flow entry each cycle
      a_one_bind : assert (!(grant == 2'b11 && rsp[0].tag.flow_vld && rsp[1].tag.flow_vld && rsp_flow[0] == rsp_flow[1]));

      // After a drain every count is back at zero
      if (probe_done) begin
        a_idle_grant : assert (grant[0]);
        // A plain P keeps a plane that it holds or that nobody holds, whatever
        // the credit, so only a completion must take the plane with credit
        if (cls_e'(probe_cls_done) == CLS_CPL) a_idle_plane : assert (rsp[0].plane[0] == probe_plane_done);
      end
    end
  end

  // Reach the cases above
  always_comb begin
    if (i_rst_n) begin
      c_pinned : cover (grant[1] && rsp[1].tag.flow_vld && flow_cnt[rsp_flow[1]] != '0 && flow_plane[rsp_flow[1]] &&
                        flow_src[rsp_flow[1]] == 1'b0);
      c_shared_entry : cover (rsp_valid == 2'b11 && grant != 2'b00 && flow_tagged == 2'b11 &&
                              fields_d2[0].flow == fields_d2[1].flow);
      c_wait_marked : cover (slot_before != '0);
      c_release_snapshot : cover (grant[0] && ordered[0] && desc_denied[0][rsp_desc[0]] && !p_in_flight[0]);
      c_plain_keeps : cover (grant[1] && plain_p[1] && rsp[1].plane[0] && crd_d2[0][int'(CLS_P)] &&
                             !crd_d2[1][int'(CLS_P)]);
      c_ro_off_bound : cover (grant[0] && rsp[0].tag.off_ro);
      c_idle_probe : cover (probe_done && grant[0] && cls_e'(probe_cls_done) == CLS_CPL && traffic_seen);
    end
  end
`else
  for (genvar i = 0; i < PPL; i++) begin : g_sva
    a_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid[i] |-> ##2 rsp_valid[i] && rsp_desc[i] == desc_d2[i]);
    a_no_stray :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid[i] |-> req_valid_d2[i]);
    a_plane_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[i] |-> int'(rsp[i].plane) < NPL);
    a_ack_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[i] |-> rsp[i].ack_req == (cls_e'(fields_d2[i].cls) != CLS_NP));
    a_flow_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[i] |-> rsp[i].tag.flow_vld == flow_tagged[i] && (!flow_tagged[i] || rsp_flow[i] == fields_d2[i].flow));
    a_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[i] && rsp[i].tag.flow_vld && flow_cnt[rsp_flow[i]] != '0 |-> rsp[i].plane[0] == flow_plane[rsp_flow[i]]);
    a_release_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[i] && ordered[i] && !desc_denied[i][rsp_desc[i]] |-> !p_in_flight[i]);
    a_release_snapshot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[i] && ordered[i] && desc_denied[i][rsp_desc[i]] |-> !before_in_flight[i]);
    a_plain_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[i] && plain_p[i] |-> !plane_mixed[i]);
  end

  a_one_bind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant == 2'b11 && rsp[0].tag.flow_vld && rsp[1].tag.flow_vld |-> rsp_flow[0] != rsp_flow[1]);
  // Checked in simulation only, where the harness holds more slots than ACK_DEPTH
  a_ack_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(in_flight) <= ACK_DEPTH);
  a_idle_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe ##1 !ecr_valid[DST_LEAF] |-> ##1 grant[0]);
  a_idle_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      probe && cls_e'(probe_cls) == CLS_CPL ##1 !ecr_valid[DST_LEAF] |-> ##1 rsp[0].plane[0] == $past(probe_plane, 2));
  a_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) legal);
`endif

endmodule
