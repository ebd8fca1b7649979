// Flow pinning harness for plane selection

module plsel_pin_harness
  import bpsw_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    // Acks come back no sooner than the path from choice to staging allows
    parameter int ACK_MIN_AGE = 12,
    parameter int IDLE_ACK_GAP = 8
) (
    input logic i_clk,
    input logic [1:0] i_req_valid,
    input ps_req_t [1:0] i_req,
    input logic [1:0] i_rsv_grant,
    input logic [1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] i_tx_crd_avail,
    input logic [1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] i_up_crd_avail,
    input logic [1:0] i_up_valid,
    input logic [1:0] i_up_dst,
    input logic [1:0] i_ack_fire,
    input logic [1:0][$clog2(NUM_SLOTS)-1:0] i_ack_slot
);
  localparam int PPL = 2;
  localparam int NPL = 2;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int AGE_W = 6;

  // Two remote destinations, one per tx that returns acks, and two flow entries
  localparam logic [PORT_W-1:0] DST0 = PORT_W'(4);
  localparam logic [PORT_W-1:0] DST1 = PORT_W'(6);
  localparam logic [FLOW_IDX_W-1:0] FLOW0 = FLOW_IDX_W'(3);
  localparam logic [FLOW_IDX_W-1:0] FLOW1 = FLOW_IDX_W'(77);

  logic [5:0] cycle = '0;
  logic rst_n;
  logic live;

  logic [1:0] rsp_valid;
  ps_rsp_t [1:0] rsp;
  logic [NUM_PORTS-1:0] ack_valid;
  ack_t [NUM_PORTS-1:0] ack;
  logic [1:0] rsv_valid;
  logic [1:0][LEAF_OUT_W-1:0] rsv_out;
  ivc_t [1:0] rsv_ivc;
  logic [1:0][1:0] rsv_cells;
  logic [1:0] rel_valid;
  logic [1:0][LEAF_OUT_W-1:0] rel_out;
  ivc_t [1:0] rel_ivc;
  logic [1:0][1:0] rel_cells;
  cell_t [1:0] up_cell;

  // Requests in the pipeline, as the responses will need them
  logic [1:0] req_valid_d1;
  logic [1:0] req_valid_d2;
  ps_req_t [1:0] req_d1;
  ps_req_t [1:0] req_d2;
  logic [1:0] probe_d1;
  logic [1:0] probe_d2;

  // Dispatches in flight that will be acked
  logic [NUM_SLOTS-1:0] slot_valid;
  logic [NUM_SLOTS-1:0] slot_src;
  logic [NUM_SLOTS-1:0][PORT_W-1:0] slot_dst;
  cls_e [NUM_SLOTS-1:0] slot_cls;
  logic [NUM_SLOTS-1:0][PLANE_W-1:0] slot_plane;
  ack_tag_t [NUM_SLOTS-1:0] slot_tag;
  logic [NUM_SLOTS-1:0][AGE_W-1:0] slot_age;
  logic [NUM_SLOTS-1:0] slot_before;
  logic [3:0] ack_gap;

  // One NP or Cpl without pass_p tracked per port from its first request. The P
  // granted before that request arrived ahead of it, the later ones may pass it.
  logic [1:0] np_track;
  ps_req_t [1:0] np_req;
  logic [1:0] np_start;
  logic [1:0] np_done;

  // Queued entries by descriptor: a denied entry keeps its fields until granted
  localparam int NUM_DESCS = 4;
  logic [1:0][NUM_DESCS-1:0] desc_busy;
  ps_req_t [1:0][NUM_DESCS-1:0] desc_req;

  assign rst_n = cycle != '0;

  always_ff @(posedge i_clk) begin
    if (cycle != '1) cycle <= cycle + 6'd1;
  end

  bpsw_plsel #(
      .LEAF_ID(0),
      .PORTS_PER_LEAF(PPL),
      .NUM_PLANES(NPL)
  ) dut (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .i_ack_valid(ack_valid),
      .i_ack(ack),
      .o_rsv_valid(rsv_valid),
      .o_rsv_out(rsv_out),
      .o_rsv_ivc(rsv_ivc),
      .o_rsv_cells(rsv_cells),
      .i_rsv_grant(i_rsv_grant),
      .o_rel_valid(rel_valid),
      .o_rel_out(rel_out),
      .o_rel_ivc(rel_ivc),
      .o_rel_cells(rel_cells),
      .i_tx_crd_avail(i_tx_crd_avail),
      .i_up_crd_avail(i_up_crd_avail),
      .i_up_valid(i_up_valid),
      .i_up_cell(up_cell)
  );

  // Uplink cells for the depth estimate
  always_comb begin
    up_cell = '0;
    for (int p = 0; p < NPL; p++) begin
      up_cell[p].sop = 1'b1;
      up_cell[p].eop = 1'b1;
      up_cell[p].sb.dst_port = i_up_dst[p] ? DST1 : DST0;
    end
  end

  // Free and pending slots
  logic [2:0] free_slots;
  logic [2:0] pending;
  logic [2:0] asking;
  always_comb begin
    free_slots = '0;
    for (int s = 0; s < NUM_SLOTS; s++) free_slots += {2'b0, !slot_valid[s]};
    pending = {2'b0, req_valid_d1[0]} + {2'b0, req_valid_d1[1]} + {2'b0, req_valid_d2[0]} +
              {2'b0, req_valid_d2[1]};
    asking = {2'b0, i_req_valid[0]} + {2'b0, i_req_valid[1]};
  end

  // Idle: nothing in flight, nothing in the pipeline, no ack for a while
  logic idle;
  logic [1:0] probe;
  always_comb begin
    idle = slot_valid == '0 && req_valid_d1 == '0 && req_valid_d2 == '0 && ack_gap >= 4'(IDLE_ACK_GAP);
    probe[0] = idle && i_req_valid[0] && !i_req_valid[1] && i_req[0].cls == CLS_NP && !i_req[0].pass_p;
    probe[1] = 1'b0;
  end

  // Legal requests from two ordering queues
  always_comb begin
    if (!rst_n) assume (i_req_valid == '0);
    for (int i = 0; i < PPL; i++) begin
      if (i_req_valid[i]) begin
        assume (i_req[i].dst_port == DST0 || i_req[i].dst_port == DST1);
        assume (i_req[i].dst_vc == 1'b0);
        assume (i_req[i].cls != 2'd3);
        assume (i_req[i].flow_idx == FLOW0 || i_req[i].flow_idx == FLOW1);
        assume (i_req[i].cells == CELL_CNT_W'(1) || i_req[i].cells == CELL_CNT_W'(2));
        assume (i_req[i].cls == CLS_P || !i_req[i].ido);
        assume (i_req[i].cls != CLS_P || !i_req[i].pass_p);
        assume (i_req[i].cls != CLS_CPL || i_req[i].pass_p == i_req[i].ro);
        assume (!i_req[i].pass_p || i_req[i].ro);
      end
    end
    assume (free_slots >= pending + asking);

    // One request at a time per entry, with the fields of its descriptor
    for (int i = 0; i < PPL; i++)
      if (i_req_valid[i]) begin
        assume (int'(i_req[i].desc) < NUM_DESCS);
        if (desc_busy[i][i_req[i].desc[1:0]]) assume (i_req[i] == desc_req[i][i_req[i].desc[1:0]]);
        if (req_valid_d1[i]) assume (i_req[i].desc != req_d1[i].desc);
        if (req_valid_d2[i]) assume (i_req[i].desc != req_d2[i].desc);
      end

    // A tracked entry keeps its fields, as its descriptor does
    for (int i = 0; i < PPL; i++)
      if (np_track[i] && i_req_valid[i] && i_req[i].desc == np_req[i].desc) assume (i_req[i] == np_req[i]);

    // Credit and reservations are plentiful while an idle probe is in the pipeline
    if (probe[0] || probe_d1[0] || probe_d2[0]) begin
      assume (i_rsv_grant == 2'b11);
      for (int p = 0; p < NPL; p++)
        for (int v = 0; v < NUM_IVCS; v++) assume (i_up_crd_avail[p][v] == FAB_CRD_W'(10));
      for (int p = 0; p < PPL; p++)
        for (int v = 0; v < NUM_IVCS; v++) assume (i_tx_crd_avail[p][v] == FAB_CRD_W'(10));
    end
  end

  // Acks, in order per plane and internal VC, no sooner than ACK_MIN_AGE
  logic [1:0] ack_ok;
  always_comb begin
    ack_valid = '0;
    ack = '0;
    for (int k = 0; k < 2; k++) begin
      logic [SLOT_W-1:0] s;
      logic [PORT_W-1:0] dst;
      s = i_ack_slot[k];
      dst = k ? DST1 : DST0;
      ack_ok[k] = i_ack_fire[k] && slot_valid[s] && slot_dst[s] == dst && slot_age[s] >= AGE_W'(ACK_MIN_AGE);
      for (int o = 0; o < NUM_SLOTS; o++)
        if (slot_valid[o] && o != int'(s) && slot_plane[o] == slot_plane[s] && slot_cls[o] == slot_cls[s] &&
            slot_dst[o] == slot_dst[s] && slot_age[o] > slot_age[s])
          ack_ok[k] = 1'b0;
      if (ack_ok[k]) begin
        ack_valid[dst] = 1'b1;
        ack[dst] = '{src_port: PORT_W'(slot_src[s]), dst_port: dst, vc: 1'b0, cls: slot_cls[s],
                     plane: slot_plane[s], tag: slot_tag[s]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_valid_d1 <= '0;
      req_valid_d2 <= '0;
      probe_d1 <= '0;
      probe_d2 <= '0;
      slot_valid <= '0;
      slot_before <= '0;
      np_track <= '0;
      desc_busy <= '0;
      ack_gap <= '0;
    end else begin
      req_valid_d1 <= i_req_valid;
      req_valid_d2 <= req_valid_d1;
      req_d1 <= i_req;
      req_d2 <= req_d1;
      probe_d1 <= probe;
      probe_d2 <= probe_d1;
      if (ack_valid != '0) ack_gap <= '0;
      else if (ack_gap != '1) ack_gap <= ack_gap + 4'd1;

      for (int s = 0; s < NUM_SLOTS; s++)
        if (slot_valid[s] && slot_age[s] != '1) slot_age[s] <= slot_age[s] + AGE_W'(1);
      for (int k = 0; k < 2; k++)
        if (ack_ok[k]) slot_valid[i_ack_slot[k]] <= 1'b0;

      for (int i = 0; i < PPL; i++) begin
        if (rsp_valid[i] && rsp[i].grant) desc_busy[i][rsp[i].desc[1:0]] <= 1'b0;
        if (i_req_valid[i] && !desc_busy[i][i_req[i].desc[1:0]]) begin
          desc_busy[i][i_req[i].desc[1:0]] <= 1'b1;
          desc_req[i][i_req[i].desc[1:0]] <= i_req[i];
        end
        if (np_start[i]) begin
          np_track[i] <= 1'b1;
          np_req[i] <= i_req[i];
        end
        if (np_done[i]) np_track[i] <= 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++)
          if (int'(slot_src[s]) == i && slot_valid[s] && slot_cls[s] == CLS_P) begin
            if (np_start[i]) slot_before[s] <= 1'b1;
            if (np_done[i]) slot_before[s] <= 1'b0;
          end
      end

      // Take a slot for each granted dispatch that will be acked
      begin
        logic [NUM_SLOTS-1:0] taken;
        taken = slot_valid;
        for (int i = 0; i < PPL; i++)
          if (rsp_valid[i] && rsp[i].grant && rsp[i].ack_req) begin
            logic found;
            found = 1'b0;
            for (int s = 0; s < NUM_SLOTS; s++)
              if (!found && !taken[s]) begin
                found = 1'b1;
                taken[s] = 1'b1;
                slot_valid[s] <= 1'b1;
                slot_src[s] <= 1'(i);
                slot_dst[s] <= req_d2[i].dst_port;
                slot_cls[s] <= req_d2[i].cls;
                slot_plane[s] <= rsp[i].plane;
                slot_tag[s] <= rsp[i].tag;
                slot_age[s] <= '0;
                slot_before[s] <= np_start[i] && req_d2[i].cls == CLS_P;
              end
          end
      end
    end
  end

  // Properties
  logic [1:0] grant;
  logic [1:0] flow_busy;
  logic [1:0][PLANE_W-1:0] flow_plane;
  logic [1:0] stream_busy;
  logic [1:0] plain_ok;
  always_comb begin
    live = rst_n && cycle > 6'd1;
    for (int i = 0; i < PPL; i++) begin
      np_start[i] = rst_n && i_req_valid[i] && i_req[i].cls != CLS_P && !i_req[i].pass_p && !np_track[i] &&
                    !desc_busy[i][i_req[i].desc[1:0]];
      np_done[i] = np_track[i] && rsp_valid[i] && rsp[i].grant && rsp[i].desc == np_req[i].desc;
      grant[i] = rsp_valid[i] && rsp[i].grant;
      flow_busy[i] = 1'b0;
      flow_plane[i] = '0;
      stream_busy[i] = 1'b0;
      plain_ok[i] = 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid[s] && slot_tag[s].flow_vld && slot_tag[s].flow_idx == rsp[i].tag.flow_idx) begin
          flow_busy[i] = 1'b1;
          flow_plane[i] = slot_plane[s];
        end
        if (slot_valid[s] && int'(slot_src[s]) == i && slot_dst[s] == req_d2[i].dst_port && slot_cls[s] == CLS_P)
        begin
          if (slot_before[s]) stream_busy[i] = 1'b1;
          if (slot_plane[s] != rsp[i].plane) plain_ok[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (live) begin
      for (int i = 0; i < PPL; i++) begin
        // Every response exactly PS_LAT cycles after its request
        assert (rsp_valid[i] == req_valid_d2[i]);
        if (rsp_valid[i]) assert (rsp[i].desc == req_d2[i].desc);

        if (grant[i]) begin
          assert (int'(rsp[i].plane) < NPL);

          // Completions and IDO writes are counted in their flow entry
          if (req_d2[i].cls == CLS_CPL || (req_d2[i].cls == CLS_P && req_d2[i].ido && !req_d2[i].ro))
            assert (rsp[i].tag.flow_vld && rsp[i].tag.flow_idx == req_d2[i].flow_idx);

          // A flow with dispatches in flight keeps its plane
          if (rsp[i].tag.flow_vld && flow_busy[i]) assert (rsp[i].plane == flow_plane[i]);

          // NP and Cpl without pass_p wait for every P of their stream that arrived before them
          if (np_done[i] && req_d2[i].cls != CLS_P && !req_d2[i].pass_p) assert (!stream_busy[i]);

          // A plain P follows every P of its stream still in flight
          if (req_d2[i].cls == CLS_P && !req_d2[i].ro && !req_d2[i].ido) assert (plain_ok[i]);
        end
      end

      // Two ports that share a flow entry in one cycle get one plane
      if (grant[0] && grant[1] && rsp[0].tag.flow_vld && rsp[1].tag.flow_vld &&
          rsp[0].tag.flow_idx == rsp[1].tag.flow_idx)
        assert (rsp[0].plane == rsp[1].plane);
    end
  end

  // With nothing in flight the counts are back at zero, so an NP goes at once
  always_comb begin
    if (live && probe_d2[0]) assert (grant[0]);
  end

  // Reachability of the cases above
  always_comb begin
    if (live) begin
      cover (grant[0] && rsp[0].tag.flow_vld && flow_busy[0]);
      cover (grant[1] && rsp[1].tag.flow_vld && flow_busy[1] && flow_plane[1] != '0);
      cover (rsp_valid == 2'b11 && (grant[0] || grant[1]) && req_d2[0].cls == CLS_CPL && req_d2[1].cls == CLS_CPL &&
             req_d2[0].flow_idx == req_d2[1].flow_idx);
      cover (ack_ok[0] && slot_tag[i_ack_slot[0]].flow_vld);
      cover (np_done[1] && req_d2[1].cls == CLS_NP && ack_gap == 4'd1);
      cover (grant[0] && req_d2[0].cls == CLS_P && rsp[0].tag.off_ro);
      cover (probe_d2[0] && grant[0]);
    end
  end

endmodule
