// Ordering queue read port

module bpsw_ordq_rdp
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Granted packets
    input  logic                                      i_start_valid,
    input  rdp_pkt_t                                  i_start,
    input  logic     [DESC_IDX_W-1:0]                 i_start_desc,
    output logic     [  NUM_IVCS-1:0][RDP_ROOM_W-1:0] o_ivc_room,
    output logic     [  NUM_IVCS-1:0]                 o_ivc_full,

    // Descriptors, held until the read port frees them
    output logic     [DESC_IDX_W-1:0] o_desc_idx,
    input  buf_ptr_t                  i_desc_head,
    input  logic     [CELL_CNT_W-1:0] i_desc_cells,
    output logic     [DESC_IDX_W-1:0] o_show_desc,
    input  logic                      i_show_cfg_t0,
    input  logic                      i_show_inj,
    input  logic     [LINK_GEN_W-1:0] i_show_link_gen,
    output logic     [DESC_IDX_W-1:0] o_rsp_desc,
    input  logic                      i_rsp_vc,
    input  logic                      i_rsp_inj,
    output logic                      o_free_valid,
    output logic     [DESC_IDX_W-1:0] o_free_desc,
    output logic                      o_bcast_free_valid,
    output logic     [DESC_IDX_W-1:0] o_bcast_free_desc,

    // Discard walks and configuration requests
    input  logic                      i_walk_valid,
    input  buf_ptr_t                  i_walk_head,
    input  logic     [CELL_CNT_W-1:0] i_walk_cells,
    input  logic                      i_walk_cfg,
    input  rel_t                      i_walk_rel,
    input  logic     [LINK_GEN_W-1:0] i_walk_link_gen,
    output logic                      o_walk_idle,
    output logic                      o_walk_cfg_ok,
    output logic                      o_bcast_idle,

    // Buffer read port
    output logic                  o_rd_valid,
    output buf_ptr_t              o_rd_ptr,
    output logic                  o_rd_skip,
    input  logic                  i_rd_ready,
    input  logic     [UNIT_W-1:0] i_rd_link,
    input  logic                  i_rd_rsp_valid,
    input  logic     [CELL_W-1:0] i_rd_data,
    input  logic                  i_rd_nullify,
    output logic                  o_done_valid,
    output buf_ptr_t              o_done_ptr,

    // Leaf input and lane status
    output logic                                                      o_cell_valid,
    output cell_t                                                     o_cell,
    input  logic                                                      i_cell_rsp_valid,
    input  logic                                                      i_cell_rsp_grant,
    input  logic       [                 NUM_IVCS-1:0]                i_lane_open,
    input  logic       [                 NUM_IVCS-1:0][FAB_CRD_W-1:0] i_lane_crd,
    input  fab_start_t [PORTS_PER_LEAF+NUM_PLANES-1:0][ NUM_IVCS-1:0] i_start_stat,

    // Configuration requests, with the requester's link-down count at the first beat
    output logic                  o_loc_valid,
    output logic [    CELL_W-1:0] o_loc_data,
    output logic [LINK_GEN_W-1:0] o_loc_link_gen,
    input  logic                  i_loc_ready,

    output logic o_rel_valid,
    output rel_t o_rel
);

  localparam int QD = RDP_WAIT_DEPTH + 1;
  localparam int QI_W = $clog2(QD);
  localparam int QP_W = QI_W + 1;
  localparam int RDP_HOLD_CELLS = 18;
  localparam int HELD_CELLS_W = $clog2(QD * MAX_TLP_CELLS + 1);
  localparam int SRC = NUM_IVCS + 1;
  localparam int SRC_W = $clog2(SRC);
  localparam int WALKER = NUM_IVCS;
  localparam int NUM_TGT = PORTS_PER_LEAF + NUM_PLANES;
  localparam int LOCAL_INDEX = PORT_ID % PORTS_PER_LEAF;
  localparam int BCAST_W = PORT_W + 1;
  localparam int CALC_W = FAB_CRD_W + 1;
  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);
  localparam int TGT_W = $clog2(NUM_TGT);
  localparam int SRC_POW = 1 << SRC_W;
  localparam int GNT_HIST = 3;
  localparam int REFUSE_WAIT = 3;
  localparam int REFUSE_WAIT_W = $clog2(REFUSE_WAIT + 1);

  // Read pipeline entry, one per issue slot
  typedef struct packed {
    logic valid;
    logic walker;
    logic [IVC_W-1:0] ctx;
    logic [QP_W-1:0] slot;
    buf_ptr_t ptr;
    logic [CELL_CNT_W-1:0] idx;
    logic [CELL_CNT_W-1:0] cells;
    logic sop;
    logic eop;
    logic epoch;
    logic link;
    logic read;
    logic deliver;
    logic last;
    logic shown;
    logic [LEAF_OUT_W-1:0] out;
    logic same;
  } stage_t;

  // Leaf start status of one target, as the read port keeps it
  typedef struct packed {
    logic free;
    logic turn;
    logic mine;
    logic [FAB_CRD_W-1:0] crd;
  } stat_t;

  // Buffer read request of one source
  typedef struct packed {
    logic skip;
    buf_ptr_t ptr;
  } rd_req_t;

  // Queued packet. What the descriptor holds is read from it, the internal VC
  // is the context, and the leaf output follows from the port and plane.
  typedef struct packed {
    logic [DESC_IDX_W-1:0] desc;
    logic [PORT_W-1:0] dst_port;
    logic [PLANE_W-1:0] plane;
    logic ack_req;
    ack_tag_t tag;
    logic bcast;
  } slot_t;

  // Packets per internal VC, oldest first; the issue slot may run ahead of the oldest
  slot_t    [  NUM_IVCS-1:0][        QD-1:0] q_slot_r;
  logic     [  NUM_IVCS-1:0][      QP_W-1:0] q_rd_r;
  logic     [  NUM_IVCS-1:0][      QP_W-1:0] q_wr_r;
  logic     [  NUM_IVCS-1:0][      QP_W-1:0] iss_slot_r;
  buf_ptr_t [  NUM_IVCS-1:0]                 iss_head_r;
  logic     [  NUM_IVCS-1:0]                 head_ok_r;
  buf_ptr_t [  NUM_IVCS-1:0]                 next_head_r;
  logic     [  NUM_IVCS-1:0][CELL_CNT_W-1:0] next_cells_r;
  logic     [  NUM_IVCS-1:0]                 next_ok_r;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] iss_out_r;
  logic     [  NUM_IVCS-1:0]                 iss_same_r;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] last_out_r;
  logic     [  NUM_IVCS-1:0][CELL_CNT_W-1:0] iss_cells_r;
  buf_ptr_t [  NUM_IVCS-1:0]                 iss_ptr_r;
  logic     [  NUM_IVCS-1:0]                 iss_ptr_ok_r;
  logic     [  NUM_IVCS-1:0][CELL_CNT_W-1:0] iss_idx_r;
  logic     [  NUM_IVCS-1:0]                 epoch_r;
  logic     [  NUM_IVCS-1:0][  DW_CNT_W-1:0] dw_r;

  // Leaf status, one cycle old: each context's lane, and the start status of
  // the target of its issue packet and of the packet after it
  logic     [  NUM_IVCS-1:0]                 lane_open_r;
  logic     [  NUM_IVCS-1:0][ FAB_CRD_W-1:0] lane_crd_r;
  stat_t    [  NUM_IVCS-1:0]                 stat_cur_r;
  stat_t    [  NUM_IVCS-1:0]                 stat_next_r;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] stat_cur_out_r;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] stat_next_out_r;

  // Start status of every queued packet's target, a cycle old, and the
  // cycles left after a refused start before its head may be passed
  logic     [  NUM_IVCS-1:0][        QD-1:0] slot_ready_r;
  logic     [  NUM_IVCS-1:0]                 moved_r;
  logic     [  NUM_IVCS-1:0][REFUSE_WAIT_W-1:0] refuse_wait_r;

  // Leaf grants of read-port cells in the last three cycles, newest first
  logic     [  GNT_HIST-1:0]                 gnt_valid_r;
  logic     [  GNT_HIST-1:0][     IVC_W-1:0] gnt_ctx_r;
  logic     [  GNT_HIST-1:0][LEAF_OUT_W-1:0] gnt_out_r;

  // Walker
  logic                                      walk_busy_r;
  logic                                      walk_cfg_r;
  logic                                      walk_first_r;
  buf_ptr_t                                  walk_ptr_r;
  logic                                      walk_ptr_ok_r;
  logic     [CELL_CNT_W-1:0]                 walk_left_r;
  rel_t                                      walk_rel_r;
  logic     [LINK_GEN_W-1:0]                 walk_link_gen_r;
  logic                                      loc_valid_r;
  logic     [    CELL_W-1:0]                 loc_data_r;
  logic     [LINK_GEN_W-1:0]                 loc_link_gen_r;

  // Broadcast in progress
  logic     [   BCAST_W-1:0]                 bcast_cnt_r;
  logic                                      bcast_last_r;
  logic                                      bcast_free_r;
  buf_ptr_t                                  bcast_head_r;
  logic     [CELL_CNT_W-1:0]                 bcast_cells_r;
  rel_t                                      bcast_rel_r;
  logic     [DESC_IDX_W-1:0]                 bcast_desc_r;
  logic                                      bcast_done;

  // Pipeline. The last stage keeps only what the answer needs.
  stage_t                                    s1_r;
  stage_t                                    s2_r;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                                    s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_t                                    s0;
  logic     [     SRC_W-1:0]                 rr_r;

  // Per-context view of this cycle
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] next_out;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] prev_out;
  logic     [  NUM_IVCS-1:0]                 swap;
  logic     [  NUM_IVCS-1:0]                 promote;
  logic     [  NUM_IVCS-1:0][      QI_W-1:0] promote_slot;
  logic     [  NUM_IVCS-1:0][QD-1:0][QI_W-1:0] slot_pos;
  logic     [  NUM_IVCS-1:0]                 pass_ok;
  logic     [  NUM_IVCS-1:0]                 start_held;
  stat_t    [  NUM_IVCS-1:0]                 head_stat;
  logic     [  NUM_IVCS-1:0]                 head_stat_ok;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] stat_cur_out;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] stat_next_out;
  logic     [  NUM_IVCS-1:0]                 iss_has;
  logic     [  NUM_IVCS-1:0]                 next_has;
  logic                                      desc_cur;
  logic                                      desc_next;
  logic     [     IVC_W-1:0]                 desc_ctx;
  logic     [  NUM_IVCS-1:0]                 load_cur;
  logic     [  NUM_IVCS-1:0]                 load_next;
  logic     [  NUM_IVCS-1:0]                 link_now;
  buf_ptr_t [  NUM_IVCS-1:0]                 iss_ptr;
  logic     [  NUM_IVCS-1:0][           1:0] inflight;
  logic     [  NUM_IVCS-1:0][           1:0] returning;
  logic     [       SRC-1:0]                 ready;
  logic     [       SRC-1:0]                 rr_mask;
  rd_req_t  [       SRC-1:0]                 src_req;
  rd_req_t                                   rd_req;
  logic     [       SRC-1:0]                 grant;
  logic     [       SRC-1:0]                 taken;
  logic     [  NUM_IVCS-1:0]                 iss_eop;
  logic                                      pick_valid;
  logic     [     SRC_W-1:0]                 pick;
  logic                                      pick_read;
  logic                                      issue;
  logic                                      walk_link_now;
  logic                                      walk_need_link;
  logic                                      walk_need_data;
  buf_ptr_t                                  walk_ptr;

  // Answers from the leaf
  logic                                      rsp_ctx;
  logic                                      rsp_grant;
  logic                                      rsp_refuse;
  // Only some fields of the packet go on the cell or into the reports
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                                     rsp_pkt;
  slot_t                                     show_pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      show;
  logic                                      done_valid;
  buf_ptr_t                                  done_ptr;
  logic                                      rel_valid;
  logic                                      free_valid;
  rel_t                                      rel;
  logic                                      bcast_end;
  logic                                      walk_idle;

  // Find the leaf output of a port and plane
  function automatic logic [LEAF_OUT_W-1:0] out_of(logic [PORT_W-1:0] port,
                                                   logic [PLANE_W-1:0] plane);
    if ((port >> LOCAL_BITS) == PORT_W'(PORT_ID >> LOCAL_BITS)) begin
      return LEAF_OUT_W'(port[LOCAL_BITS-1:0]);
    end
    return LEAF_OUT_W'(PORTS_PER_LEAF) + LEAF_OUT_W'(plane);
  endfunction

  // Reduce a leaf start status to what the read port judges
  function automatic stat_t stat_of(fab_start_t start);
    stat_t stat;
    stat.free = start.free;
    stat.turn = !start.named || (int'(start.next) == LOCAL_INDEX);
    stat.mine = start.named && (int'(start.next) == LOCAL_INDEX);
    stat.crd  = start.crd;
    return stat;
  endfunction

  // Keep the fields of a granted packet that cannot be rebuilt
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(rdp_pkt_t pkt, logic [DESC_IDX_W-1:0] desc);
    slot_t slot;
    slot.desc = desc;
    slot.dst_port = pkt.dst_port;
    slot.plane = pkt.plane;
    slot.ack_req = pkt.ack_req;
    slot.tag = pkt.tag;
    slot.bcast = pkt.bcast;
    return slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Step a queue pointer, toggling its wrap bit at the last slot
  function automatic logic [QP_W-1:0] ptr_inc(logic [QP_W-1:0] p);
    if (p[QI_W-1:0] == QI_W'(QD - 1)) return {!p[QI_W], QI_W'(0)};
    return {p[QI_W], p[QI_W-1:0] + QI_W'(1)};
  endfunction

  // Count the slots from one queue pointer up to another
  function automatic logic [QP_W-1:0] ptr_dist(logic [QP_W-1:0] from, logic [QP_W-1:0] to);
    logic [QP_W-1:0] span;
    span = QP_W'(to[QI_W-1:0]) - QP_W'(from[QI_W-1:0]);
    if (to[QI_W] != from[QI_W]) span = span + QP_W'(QD);
    return span;
  endfunction

  // Pick the first source whose bit is set, through a tree of two-way choices
  function automatic rd_req_t first_req(logic [SRC-1:0] sel, rd_req_t [SRC-1:0] req);
    logic [SRC_POW-1:0] found;
    rd_req_t [SRC_POW-1:0] best;
    found = '0;
    best  = '0;
    for (int s = 0; s < SRC; s++) begin
      found[s] = sel[s];
      best[s]  = req[s];
    end
    for (int span = 1; span < SRC_POW; span = span * 2) begin
      for (int s = 0; s < SRC_POW; s = s + 2 * span) begin
        if (!found[s]) best[s] = best[s+span];
        found[s] = found[s] || found[s+span];
      end
    end
    return best[0];
  endfunction

  // Look at each context
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [QI_W-1:0] next;
      logic [QI_W-1:0] prev;
      next = QI_W'(ptr_inc(iss_slot_r[c]));
      prev = (iss_slot_r[c][QI_W-1:0] == '0) ? QI_W'(QD - 1) : iss_slot_r[c][QI_W-1:0] - QI_W'(1);
      next_out[c] = out_of(q_slot_r[c][next].dst_port, q_slot_r[c][next].plane);
      prev_out[c] = out_of(q_slot_r[c][prev].dst_port, q_slot_r[c][prev].plane);
      iss_has[c] = iss_slot_r[c] != q_wr_r[c];
      iss_eop[c] = iss_idx_r[c] == iss_cells_r[c] - CELL_CNT_W'(1);
      next_has[c] = iss_has[c] && ptr_inc(iss_slot_r[c]) != q_wr_r[c];
      link_now[c] = s1_r.valid && !s1_r.walker && (s1_r.ctx == IVC_W'(c)) && s1_r.link
          && (s1_r.epoch == epoch_r[c]);
      if (iss_idx_r[c] == '0) iss_ptr[c] = iss_head_r[c];
      else if (iss_ptr_ok_r[c]) iss_ptr[c] = iss_ptr_r[c];
      else iss_ptr[c] = '{unit: i_rd_link, cell_idx: 1'b0};
      inflight[c] = 2'(s1_r.valid && !s1_r.walker && (s1_r.ctx == IVC_W'(c))
          && (s1_r.epoch == epoch_r[c])) + 2'(s2_r.valid && !s2_r.walker
          && (s2_r.ctx == IVC_W'(c)) && (s2_r.epoch == epoch_r[c]))
          + 2'(s3_r.valid && !s3_r.walker && s3_r.shown && (s3_r.ctx == IVC_W'(c)));
      returning[c] = '0;
      for (int k = 1; k < GNT_HIST; k++) begin
        returning[c] = returning[c] + 2'(gnt_valid_r[k] && (gnt_ctx_r[k] == IVC_W'(c))
            && (gnt_out_r[k] == iss_out_r[c]));
      end
    end
  end

  // Keep the leaf status a cycle, so that no leaf output reaches the read request.
  // The next packet's target is also kept, and so is the target of a packet that
  // arrives, so that a context that moves on finds its status at once. Without
  // an arrival the context's own target is kept, because the start fields are
  // not defined then and a kept status is used whenever its target matches.
  always_comb begin
    logic [LEAF_OUT_W-1:0] start_out;
    start_out = out_of(i_start.dst_port, i_start.plane);
    for (int c = 0; c < NUM_IVCS; c++) begin
      stat_cur_out[c]  = (iss_has[c] || !i_start_valid) ? iss_out_r[c] : start_out;
      stat_next_out[c] = next_has[c] ? next_out[c] : i_start_valid ? start_out : iss_out_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_open_r <= '0;
    end else begin
      lane_open_r <= i_lane_open;
    end
  end

  always_ff @(posedge i_clk) begin
    lane_crd_r <= i_lane_crd;
    stat_cur_out_r <= stat_cur_out;
    stat_next_out_r <= stat_next_out;
    for (int c = 0; c < NUM_IVCS; c++) begin
      stat_cur_r[c] <= stat_of(i_start_stat[TGT_W'(stat_cur_out[c])][c]);
      stat_next_r[c] <= stat_of(i_start_stat[TGT_W'(stat_next_out[c])][c]);
    end
  end

  // Keep the start status of every queued packet's target, for promotion. A
  // slot filled in this cycle shows not ready, because its status is judged
  // from the slot's contents before the fill.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic arrive;
      arrive = i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c));
      for (int k = 0; k < QD; k++) begin
        fab_start_t start;
        start = i_start_stat[TGT_W'(out_of(q_slot_r[c][k].dst_port, q_slot_r[c][k].plane))][c];
        slot_ready_r[c][k] <= start.free && (!start.named || int'(start.next) == LOCAL_INDEX)
            && (start.crd != '0) && !(arrive && q_wr_r[c][QI_W-1:0] == QI_W'(k));
      end
    end
  end

  // Select the kept status of each context's target
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      head_stat_ok[c] = (stat_cur_out_r[c] == iss_out_r[c])
          || (stat_next_out_r[c] == iss_out_r[c]);
      head_stat[c] = (stat_cur_out_r[c] == iss_out_r[c]) ? stat_cur_r[c] : stat_next_r[c];
    end
  end

  // Find the contexts whose next cell will find credit when it reaches the leaf.
  // The kept count is a cycle old, so the cell that the leaf answers in this cycle
  // counts as in flight. On an uplink the cells granted three and four cycles ago
  // count back, because the plane returns them before this read reaches the leaf.
  // A context whose target was not kept, after a rewind, waits a cycle.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic start;
      logic prev_same;
      logic uplink;
      logic crd_ok;
      logic lane_ok;
      logic credit;
      logic [CALC_W-1:0] floor;
      start = iss_idx_r[c] == '0;
      uplink = int'(iss_out_r[c]) >= PORTS_PER_LEAF;
      prev_same = (iss_slot_r[c] != q_rd_r[c]) && lane_open_r[c] && iss_same_r[c];
      floor = CALC_W'(inflight[c]) + CALC_W'(1);
      if (uplink) floor = (floor > CALC_W'(returning[c])) ? floor - CALC_W'(returning[c]) : '0;
      crd_ok = CALC_W'(head_stat[c].crd) >= floor;
      lane_ok = CALC_W'(lane_crd_r[c]) >= floor;
      if (!start) credit = lane_open_r[c] ? lane_ok : head_stat_ok[c] && crd_ok;
      else if (prev_same) credit = lane_ok && head_stat_ok[c] && head_stat[c].turn;
      else credit = head_stat_ok[c] && head_stat[c].free && head_stat[c].turn && crd_ok;
      start_held[c] = start && !prev_same && head_stat_ok[c]
          && !(head_stat[c].free && head_stat[c].turn && crd_ok);
      ready[c] = iss_has[c] && head_ok_r[c] && (start || iss_ptr_ok_r[c] || link_now[c]) && credit;
    end
  end

  // Pass a head packet whose lane is held or shows no credit with the packet
  // behind it, when that one goes to another egress port and can start now.
  // The two swap places in the queue. A head whose lane has named this input as
  // next owner is never passed, so a named lane does not wait for it.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [QI_W-1:0] cur;
      logic [QI_W-1:0] next;
      logic later_ok;
      cur = iss_slot_r[c][QI_W-1:0];
      next = QI_W'(ptr_inc(iss_slot_r[c]));
      later_ok = (stat_next_out_r[c] == next_out[c]) && stat_next_r[c].free && stat_next_r[c].turn
          && CALC_W'(stat_next_r[c].crd) > CALC_W'(inflight[c]);
      pass_ok[c] = iss_has[c] && head_ok_r[c] && start_held[c] && !head_stat[c].mine
          && next_has[c] && (refuse_wait_r[c] == '0) && !(rsp_refuse && (s3_r.ctx == IVC_W'(c)));
      swap[c] = pass_ok[c] && next_ok_r[c] && later_ok
          && (q_slot_r[c][cur].dst_port != q_slot_r[c][next].dst_port);
    end
  end

  // Bring a later packet forward to the slot behind a held head, when the
  // packet there cannot pass the head. It must be the first queued packet to
  // its egress port and its target must have shown a free lane, and the
  // packets it moves ahead of each step back one slot. The queue holds only
  // RDP_WAIT_DEPTH + 1 packets per context, all in flops.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [QI_W-1:0] cur;
      logic [QI_W-1:0] next;
      logic [QP_W-1:0] count;
      logic next_held;
      logic [QD-1:0] cand;
      logic [QD-1:0] upper;
      logic [QD-1:0] pool;
      logic found;
      cur = iss_slot_r[c][QI_W-1:0];
      next = QI_W'(ptr_inc(iss_slot_r[c]));
      count = ptr_dist(iss_slot_r[c], q_wr_r[c]);
      for (int k = 0; k < QD; k++) begin
        slot_pos[c][k] = (QI_W'(k) >= cur) ? QI_W'(k) - cur : QI_W'(QP_W'(k + QD) - QP_W'(cur));
      end
      for (int k = 0; k < QD; k++) begin
        cand[k] = slot_pos[c][k] >= QI_W'(2) && QP_W'(slot_pos[c][k]) < count && slot_ready_r[c][k];
        for (int j = 0; j < QD; j++) begin
          if (slot_pos[c][j] < slot_pos[c][k]
              && q_slot_r[c][j].dst_port == q_slot_r[c][k].dst_port)
            cand[k] = 1'b0;
        end
      end
      next_held = (q_slot_r[c][cur].dst_port == q_slot_r[c][next].dst_port)
          || ((stat_next_out_r[c] == next_out[c]) && !(stat_next_r[c].free && stat_next_r[c].turn
          && CALC_W'(stat_next_r[c].crd) > CALC_W'(inflight[c])));
      for (int k = 0; k < QD; k++) upper[k] = cand[k] && QI_W'(k) >= cur;
      pool = (upper != '0) ? upper : cand;
      found = 1'b0;
      promote_slot[c] = '0;
      for (int k = 0; k < QD; k++) begin
        if (pool[k] && !found) begin
          found = 1'b1;
          promote_slot[c] = QI_W'(k);
        end
      end
      promote[c] = pass_ok[c] && next_held && (cand != '0) && !moved_r[c];
    end
  end

  // Walker step: read for a link or for the configuration cell, else pass the cell
  always_comb begin
    walk_link_now = s1_r.valid && s1_r.walker && s1_r.link;
    walk_ptr = walk_ptr_ok_r ? walk_ptr_r : '{unit: i_rd_link, cell_idx: 1'b0};
    walk_need_link = walk_ptr.cell_idx && (walk_left_r > CELL_CNT_W'(1));
    walk_need_data = walk_cfg_r && walk_first_r;
    ready[WALKER] = walk_busy_r && (walk_ptr_ok_r || walk_link_now)
        && !(walk_need_data && loc_valid_r);
  end

  // Grant one source in rotation: the first ready one at or after the
  // rotation point, else the first ready one. The context registers take the
  // one-hot grant, which needs no decode.
  always_comb begin
    logic [SRC-1:0] upper;
    logic [SRC-1:0] pool;
    logic seen;
    for (int s = 0; s < SRC; s++) rr_mask[s] = SRC_W'(s) >= rr_r;
    upper = ready & rr_mask;
    pool = (upper != '0) ? upper : ready;
    seen = 1'b0;
    for (int s = 0; s < SRC; s++) begin
      grant[s] = pool[s] && !seen;
      seen = seen || pool[s];
    end
    pick_valid = ready != '0;
    pick = '0;
    for (int s = 0; s < SRC; s++) begin
      if (grant[s]) pick = pick | SRC_W'(s);
    end
  end

  // Issue the read
  always_comb begin
    logic [IVC_W-1:0] c;
    s0 = '0;
    c  = IVC_W'(pick);
    if (grant[WALKER]) begin
      pick_read = walk_need_link || walk_need_data;
      s0.walker = 1'b1;
      s0.ptr = walk_ptr;
      s0.link = walk_need_link;
      s0.read = walk_need_data;
      s0.deliver = walk_need_data;
      s0.last = walk_left_r == CELL_CNT_W'(1);
    end else begin
      pick_read = 1'b1;
      s0.ctx = c;
      s0.slot = iss_slot_r[c];
      s0.ptr = iss_ptr[c];
      s0.idx = iss_idx_r[c];
      s0.cells = iss_cells_r[c];
      s0.sop = iss_idx_r[c] == '0;
      s0.eop = iss_eop[c];
      s0.epoch = epoch_r[c];
      s0.link = iss_ptr[c].cell_idx && !s0.eop;
      s0.read = 1'b1;
      s0.out = iss_out_r[c];
      s0.same = iss_same_r[c];
    end
  end

  // Drive the buffer request from the ready sources themselves, in the same
  // rotation as the pick. Taken from the encoded pick, the request waited for
  // a select net that also loads every context register.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      src_req[c].skip = 1'b0;
      src_req[c].ptr  = iss_ptr[c];
    end
    src_req[WALKER].skip = !walk_need_data;
    src_req[WALKER].ptr = walk_ptr;
    rd_req = ((ready & rr_mask) != '0) ? first_req(ready & rr_mask, src_req) : first_req(ready, src_req);

    // The walker is the last source, so it goes first only when no context at
    // or after the rotation point is ready
    o_rd_valid = ready != '0 && !(ready[WALKER] && (ready[WALKER-1:0] & rr_mask[WALKER-1:0]) == '0
        && !walk_need_link && !walk_need_data);
    o_rd_ptr = rd_req.ptr;
    o_rd_skip = rd_req.skip;
  end

  // Read one descriptor a cycle, chosen from registers only. A context whose
  // issue packet still lacks its head goes first, else the first context whose
  // next packet has not been read yet. The pick then finds the next head in a
  // register, or on the read port when it is read in the same cycle.
  always_comb begin
    logic [QI_W-1:0] slot;
    desc_cur  = 1'b0;
    desc_next = 1'b0;
    desc_ctx  = '0;
    for (int c = NUM_IVCS - 1; c >= 0; c--) begin
      if (next_has[c] && !next_ok_r[c]) begin
        desc_next = 1'b1;
        desc_ctx  = IVC_W'(c);
      end
    end
    for (int c = NUM_IVCS - 1; c >= 0; c--) begin
      if (iss_has[c] && !head_ok_r[c]) begin
        desc_cur = 1'b1;
        desc_ctx = IVC_W'(c);
      end
    end
    if (desc_cur) desc_next = 1'b0;
    slot = desc_cur ? iss_slot_r[desc_ctx][QI_W-1:0] : QI_W'(ptr_inc(iss_slot_r[desc_ctx]));
    o_desc_idx = q_slot_r[desc_ctx][slot].desc;
    for (int c = 0; c < NUM_IVCS; c++) begin
      load_cur[c]  = desc_cur && desc_ctx == IVC_W'(c);
      load_next[c] = desc_next && desc_ctx == IVC_W'(c);
    end
  end

  // Keep the head and length of each context's issue packet and of the packet
  // after it. A rewind takes them from the refused cell, which is the head
  // when it is the start cell. The leaf output of the issue packet, and
  // whether the packet before it takes the same one, are kept beside them.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic arrive;
      logic [LEAF_OUT_W-1:0] start_out;
      arrive = i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c));
      start_out = out_of(i_start.dst_port, i_start.plane);
      if (arrive) last_out_r[c] <= start_out;
      else if (swap[c] && ptr_inc(ptr_inc(iss_slot_r[c])) == q_wr_r[c]) last_out_r[c] <= iss_out_r[c];
      else if (promote[c] && QP_W'(slot_pos[c][promote_slot[c]])
          == ptr_dist(iss_slot_r[c], q_wr_r[c]) - QP_W'(1)) begin
        logic [QI_W-1:0] previous;
        previous = (promote_slot[c] == '0) ? QI_W'(QD - 1) : promote_slot[c] - QI_W'(1);
        last_out_r[c] <= out_of(q_slot_r[c][previous].dst_port, q_slot_r[c][previous].plane);
      end
      if (load_next[c]) begin
        next_head_r[c]  <= i_desc_head;
        next_cells_r[c] <= i_desc_cells;
      end
      if (rsp_refuse && (s3_r.ctx == IVC_W'(c))) begin
        iss_head_r[c]  <= s3_r.ptr;
        iss_cells_r[c] <= s3_r.cells;
        iss_out_r[c]   <= s3_r.out;
        iss_same_r[c]  <= s3_r.same;
      end else if (swap[c]) begin
        iss_head_r[c]   <= next_head_r[c];
        iss_cells_r[c]  <= next_cells_r[c];
        iss_out_r[c]    <= next_out[c];
        iss_same_r[c]   <= next_out[c] == prev_out[c];
        next_head_r[c]  <= iss_head_r[c];
        next_cells_r[c] <= iss_cells_r[c];
      end else if (taken[c] && iss_eop[c]) begin
        if (next_has[c]) begin
          iss_head_r[c]  <= next_ok_r[c] ? next_head_r[c] : i_desc_head;
          iss_cells_r[c] <= next_ok_r[c] ? next_cells_r[c] : i_desc_cells;
          iss_out_r[c]   <= next_out[c];
          iss_same_r[c]  <= next_out[c] == iss_out_r[c];
        end else if (arrive) begin
          iss_head_r[c]  <= i_start.head;
          iss_cells_r[c] <= i_start.cells;
          iss_out_r[c]   <= start_out;
          iss_same_r[c]  <= start_out == iss_out_r[c];
        end
      end else if (arrive && (iss_slot_r[c] == q_wr_r[c])) begin
        iss_head_r[c]  <= i_start.head;
        iss_cells_r[c] <= i_start.cells;
        iss_out_r[c]   <= start_out;
        iss_same_r[c]  <= start_out == last_out_r[c];
      end else if (load_cur[c]) begin
        iss_head_r[c]  <= i_desc_head;
        iss_cells_r[c] <= i_desc_cells;
      end
    end
  end

  // Track which heads are known. A next packet read in the cycle that its
  // context moves to another slot is dropped and read again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ok_r <= '0;
      next_ok_r <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        logic arrive;
        arrive = i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c));
        if (rsp_refuse && (s3_r.ctx == IVC_W'(c))) begin
          head_ok_r[c] <= 1'b1;
          if (s3_r.slot != iss_slot_r[c]) next_ok_r[c] <= 1'b0;
          else if (load_next[c]) next_ok_r[c] <= 1'b1;
        end else if (taken[c] && iss_eop[c]) begin
          head_ok_r[c] <= next_has[c] ? (next_ok_r[c] || load_next[c]) : arrive;
          next_ok_r[c] <= 1'b0;
        end else begin
          if ((arrive && (iss_slot_r[c] == q_wr_r[c])) || load_cur[c]) head_ok_r[c] <= 1'b1;
          if (promote[c]) next_ok_r[c] <= 1'b0;
          else if (load_next[c]) next_ok_r[c] <= 1'b1;
        end
      end
    end
  end

  // Accept the pick
  // Kept out of the blocks that drive the read request, so that the buffer's
  // ready is not seen as feeding the pointer.
  assign issue = pick_valid && (!pick_read || i_rd_ready);
  assign taken = issue ? grant : '0;

  // Show the cell of a read answer to the leaf, unless its context was rewound
  always_comb begin
    rsp_ctx = s3_r.valid && !s3_r.walker && s3_r.shown;
    rsp_grant = rsp_ctx && i_cell_rsp_grant;
    rsp_refuse = rsp_ctx && !i_cell_rsp_grant;
    rsp_pkt = q_slot_r[s3_r.ctx][s3_r.slot[QI_W-1:0]];
    show_pkt = q_slot_r[s2_r.ctx][s2_r.slot[QI_W-1:0]];
    o_show_desc = show_pkt.desc;
    o_rsp_desc = rsp_pkt.desc;
    show = s2_r.valid && !s2_r.walker && (s2_r.epoch == epoch_r[s2_r.ctx])
        && !(rsp_refuse && (s3_r.ctx == s2_r.ctx));
    o_cell_valid = show;
    o_cell.sop = s2_r.sop;
    o_cell.eop = s2_r.eop;
    o_cell.ivc = ivc_of_index(s2_r.ctx);
    o_cell.dw_cnt = DW_CNT_W'(CELL_DWS);
    if (s2_r.eop) o_cell.dw_cnt = s2_r.sop ? end_dw_count(i_rd_data[31:0]) : dw_r[s2_r.ctx];
    // The unit's mark can belong to the TLP before a single-cell one, which never nullifies
    o_cell.nullify = s2_r.eop && !s2_r.sop && i_rd_nullify;
    o_cell.sb.dst_port = show_pkt.dst_port;
    o_cell.sb.src_port = PORT_W'(PORT_ID);
    o_cell.sb.plane = show_pkt.plane;
    o_cell.sb.cfg_t0 = i_show_cfg_t0;
    o_cell.sb.ack_req = show_pkt.ack_req;
    o_cell.sb.tag = show_pkt.tag;
    o_cell.sb.inj = i_show_inj;
    o_cell.sb.link_gen = i_show_link_gen;
    o_cell.data = i_rd_data;
  end

  // Report cells that will not be read again, and storage that is free
  always_comb begin
    done_valid = 1'b0;
    done_ptr = s3_r.ptr;
    rel_valid = 1'b0;
    rel.vc = i_rsp_vc;
    rel.cls = ivc_of_index(s3_r.ctx).cls;
    rel.cells = s3_r.cells;
    rel.inj = i_rsp_inj;
    free_valid = 1'b0;
    bcast_end = 1'b0;
    if (s3_r.valid && s3_r.walker) begin
      done_valid = 1'b1;
      rel_valid = s3_r.last;
      rel = walk_rel_r;
    end else if (rsp_grant) begin
      done_valid = !rsp_pkt.bcast;
      rel_valid  = s3_r.eop && !rsp_pkt.bcast;
      free_valid = s3_r.eop && !rsp_pkt.bcast;
      bcast_end  = s3_r.eop && rsp_pkt.bcast;
    end
  end

  // Contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_rd_r <= '0;
      q_wr_r <= '0;
      iss_slot_r <= '0;
      iss_ptr_ok_r <= '0;
      iss_idx_r <= '0;
      epoch_r <= '0;
      moved_r <= '0;
      refuse_wait_r <= '0;
      gnt_valid_r <= '0;
    end else begin
      gnt_valid_r <= {gnt_valid_r[GNT_HIST-2:0], rsp_grant};
      for (int c = 0; c < NUM_IVCS; c++) begin
        // Take granted packets
        if (i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c))) begin
          q_slot_r[c][q_wr_r[c][QI_W-1:0]] <= slot_of(i_start, i_start_desc);
          q_wr_r[c] <= ptr_inc(q_wr_r[c]);
        end

        // Pass no head for a few cycles after a refused start cell. The lane
        // names this input a cycle after the refusal, and the read port sees
        // the name two cycles later still, so the status alone would let the
        // head be passed in between.
        if (rsp_refuse && (s3_r.ctx == IVC_W'(c)) && s3_r.sop) begin
          refuse_wait_r[c] <= REFUSE_WAIT_W'(REFUSE_WAIT);
        end else if (refuse_wait_r[c] != '0) begin
          refuse_wait_r[c] <= refuse_wait_r[c] - REFUSE_WAIT_W'(1);
        end

        // Judge no promotion on the slot status of a queue that just moved
        moved_r[c] <= swap[c] || promote[c];

        // Swap a passed head with the packet behind it
        if (swap[c]) begin
          logic [QI_W-1:0] cur;
          logic [QI_W-1:0] next;
          cur = iss_slot_r[c][QI_W-1:0];
          next = QI_W'(ptr_inc(iss_slot_r[c]));
          q_slot_r[c][cur] <= q_slot_r[c][next];
          q_slot_r[c][next] <= q_slot_r[c][cur];
        end

        // Bring the promoted packet behind the head, and step back the ones it passes
        if (promote[c]) begin
          for (int k = 0; k < QD; k++) begin
            logic [QI_W-1:0] previous;
            previous = (k == 0) ? QI_W'(QD - 1) : QI_W'(k - 1);
            if (slot_pos[c][k] == QI_W'(1)) begin
              q_slot_r[c][k] <= q_slot_r[c][promote_slot[c]];
            end else if (slot_pos[c][k] >= QI_W'(2)
                && slot_pos[c][k] <= slot_pos[c][promote_slot[c]]) begin
              q_slot_r[c][k] <= q_slot_r[c][previous];
            end
          end
        end

        // Retire the oldest packet when its end cell is granted
        if (rsp_grant && (s3_r.ctx == IVC_W'(c)) && s3_r.eop) begin
          q_rd_r[c] <= ptr_inc(q_rd_r[c]);
        end

        // Keep the end DW count of the packet being shown
        if (show && (s2_r.ctx == IVC_W'(c)) && s2_r.sop) begin
          dw_r[c] <= end_dw_count(i_rd_data[31:0]);
        end

        // Rewind to a refused cell, else advance past an issued one, else follow the link
        if (rsp_refuse && (s3_r.ctx == IVC_W'(c))) begin
          iss_slot_r[c] <= s3_r.slot;
          iss_ptr_r[c] <= s3_r.ptr;
          iss_ptr_ok_r[c] <= 1'b1;
          iss_idx_r[c] <= s3_r.idx;
          epoch_r[c] <= !epoch_r[c];
        end else if (taken[c]) begin
          if (iss_eop[c]) begin
            iss_slot_r[c] <= ptr_inc(iss_slot_r[c]);
            iss_idx_r[c] <= '0;
            iss_ptr_ok_r[c] <= 1'b0;
          end else begin
            iss_idx_r[c] <= iss_idx_r[c] + CELL_CNT_W'(1);
            iss_ptr_r[c] <= '{unit: iss_ptr[c].unit, cell_idx: 1'b1};
            iss_ptr_ok_r[c] <= !iss_ptr[c].cell_idx;
          end
        end else if (link_now[c]) begin
          iss_ptr_r[c] <= '{unit: i_rd_link, cell_idx: 1'b0};
          iss_ptr_ok_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gnt_ctx_r <= {gnt_ctx_r[GNT_HIST-2:0], s3_r.ctx};
    gnt_out_r <= {gnt_out_r[GNT_HIST-2:0], s3_r.out};
  end

  // Walker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
      walk_cfg_r <= 1'b0;
      walk_first_r <= 1'b0;
      walk_ptr_ok_r <= 1'b0;
      walk_left_r <= '0;
      loc_valid_r <= 1'b0;
      bcast_free_r <= 1'b0;
    end else begin
      // Step through the cells
      if (taken[WALKER]) begin
        walk_first_r <= 1'b0;
        walk_left_r <= walk_left_r - CELL_CNT_W'(1);
        walk_ptr_r <= '{unit: walk_ptr.unit, cell_idx: 1'b1};
        walk_ptr_ok_r <= !walk_ptr.cell_idx;
        if (walk_left_r == CELL_CNT_W'(1)) walk_busy_r <= 1'b0;
      end else if (walk_link_now) begin
        walk_ptr_r <= '{unit: i_rd_link, cell_idx: 1'b0};
        walk_ptr_ok_r <= 1'b1;
      end

      // Start a walk from the ordering queue, else free a finished broadcast
      if (i_walk_valid) begin
        walk_busy_r <= 1'b1;
        walk_cfg_r <= i_walk_cfg;
        walk_first_r <= 1'b1;
        walk_ptr_r <= i_walk_head;
        walk_ptr_ok_r <= 1'b1;
        walk_left_r <= i_walk_cells;
        walk_rel_r <= i_walk_rel;
        walk_link_gen_r <= i_walk_link_gen;
      end else if (bcast_free_r && walk_idle) begin
        walk_busy_r <= 1'b1;
        walk_cfg_r <= 1'b0;
        walk_first_r <= 1'b1;
        walk_ptr_r <= bcast_head_r;
        walk_ptr_ok_r <= 1'b1;
        walk_left_r <= bcast_cells_r;
        walk_rel_r <= bcast_rel_r;
        bcast_free_r <= 1'b0;
      end

      // Hand the configuration cell over
      if (s2_r.valid && s2_r.walker && s2_r.deliver) begin
        loc_valid_r    <= 1'b1;
        loc_data_r     <= i_rd_data;
        loc_link_gen_r <= walk_link_gen_r;
      end else if (loc_valid_r && i_loc_ready) begin
        loc_valid_r <= 1'b0;
      end

      // Free a broadcast once its last copy is handed over and every copy's end is granted
      if (bcast_done) bcast_free_r <= 1'b1;
    end
  end

  // Count broadcast copies
  assign bcast_done = bcast_last_r && (bcast_cnt_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_cnt_r  <= '0;
      bcast_last_r <= 1'b0;
    end else begin
      bcast_cnt_r <= bcast_cnt_r + BCAST_W'(i_start_valid && i_start.bcast) - BCAST_W'(bcast_end);
      if (i_start_valid && i_start.bcast && i_start.bcast_last) begin
        bcast_last_r  <= 1'b1;
        bcast_head_r  <= i_start.head;
        bcast_desc_r  <= i_start_desc;
        bcast_cells_r <= i_start.cells;
        bcast_rel_r   <= i_start.rel;
      end else if (bcast_done) begin
        bcast_last_r <= 1'b0;
      end
    end
  end

  // Pipeline and rotation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
      s2_r <= '0;
      s3_r <= '0;
      rr_r <= '0;
    end else begin
      s1_r <= s0;
      s1_r.valid <= issue;
      s2_r <= s1_r;
      s3_r <= s2_r;
      s3_r.shown <= show;
      if (pick_valid) rr_r <= (pick == SRC_W'(SRC - 1)) ? '0 : pick + SRC_W'(1);
    end
  end

  // Register the reports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
      o_rel_valid <= 1'b0;
      o_free_valid <= 1'b0;
      o_bcast_free_valid <= 1'b0;
    end else begin
      o_done_valid <= done_valid;
      o_rel_valid <= rel_valid;
      o_free_valid <= free_valid;
      o_bcast_free_valid <= bcast_done;
    end
  end

  always_ff @(posedge i_clk) begin
    o_done_ptr <= done_ptr;
    o_rel <= rel;
    o_free_desc <= rsp_pkt.desc;
    o_bcast_free_desc <= bcast_desc_r;
  end

  // The walker is idle once its last cell has left the pipeline
  assign walk_idle = !walk_busy_r && !(s1_r.valid && s1_r.walker)
      && !(s2_r.valid && s2_r.walker) && !(s3_r.valid && s3_r.walker);
  assign o_walk_idle = walk_idle && !bcast_free_r;

  // Refuse a configuration walk while the last configuration cell waits
  // A walker stalled on its first cell cannot free a broadcast, and the
  // configuration unit may wait for completions queued behind that broadcast.
  assign o_walk_cfg_ok = !loc_valid_r;

  // Report when a new broadcast may be handed over
  // Only one broadcast's copies are counted at a time, so the next one waits
  // until the previous one's units have been walked free.
  assign o_bcast_idle = !bcast_last_r && !bcast_free_r;
  assign o_loc_valid = loc_valid_r;
  assign o_loc_data = loc_data_r;
  assign o_loc_link_gen = loc_link_gen_r;

  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_room
    logic [QP_W-1:0] used;
    logic [HELD_CELLS_W-1:0] held_r;

    // Count the cells of the packets held, until each end cell is granted
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) held_r <= '0;
      else
        held_r <= held_r
            + (i_start_valid && ivc_index(i_start.ivc) == IVC_W'(c) ? HELD_CELLS_W'(i_start.cells) : '0)
            - (rsp_grant && s3_r.ctx == IVC_W'(c) && s3_r.eop ? HELD_CELLS_W'(s3_r.cells) : '0);
    end

    // Ask for no new packet while long packets fill the queue. Each queued packet holds its
    // egress credit until it starts, so queueing more than the port can soon issue starves others.
    assign o_ivc_full[c] = held_r >= HELD_CELLS_W'(RDP_HOLD_CELLS);
    assign used = ptr_dist(q_rd_r[c], q_wr_r[c]);
    assign o_ivc_room[c] = (used == '0) ? RDP_ROOM_W'(RDP_WAIT_DEPTH) : RDP_ROOM_W'(QD - int'(used));
  end

`ifndef SYNTHESIS
  // Leaf outputs of the queued packets, under the names that the top-level probe reads
  /* verilator lint_off UNUSEDSIGNAL */
  rdp_pkt_t [NUM_IVCS-1:0][QD-1:0] q_pkt_r;
  rdp_pkt_t [NUM_IVCS-1:0] iss_pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    q_pkt_r = '0;
    iss_pkt = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      for (int k = 0; k < QD; k++) begin
        q_pkt_r[c][k].out = out_of(q_slot_r[c][k].dst_port, q_slot_r[c][k].plane);
      end
      iss_pkt[c].out = iss_out_r[c];
    end
  end

  // Cells of each queued packet, for the hold count check
  logic [NUM_IVCS-1:0][QD-1:0][CELL_CNT_W-1:0] q_cells_r;
  logic [NUM_IVCS-1:0][HELD_CELLS_W-1:0] queued_cells;
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c))) begin
        q_cells_r[c][q_wr_r[c][QI_W-1:0]] <= i_start.cells;
      end
      if (swap[c]) begin
        q_cells_r[c][iss_slot_r[c][QI_W-1:0]] <= q_cells_r[c][QI_W'(ptr_inc(iss_slot_r[c]))];
        q_cells_r[c][QI_W'(ptr_inc(iss_slot_r[c]))] <= q_cells_r[c][iss_slot_r[c][QI_W-1:0]];
      end
      if (promote[c]) begin
        for (int k = 0; k < QD; k++) begin
          if (slot_pos[c][k] == QI_W'(1)) begin
            q_cells_r[c][k] <= q_cells_r[c][promote_slot[c]];
          end else if (slot_pos[c][k] >= QI_W'(2)
              && slot_pos[c][k] <= slot_pos[c][promote_slot[c]]) begin
            q_cells_r[c][k] <= q_cells_r[c][(k == 0) ? QD - 1 : k - 1];
          end
        end
      end
    end
  end
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [QP_W-1:0] slot;
      logic more;
      slot = q_rd_r[c];
      more = 1'b1;
      queued_cells[c] = '0;
      for (int k = 0; k < QD; k++) begin
        more = more && slot != q_wr_r[c];
        if (more) queued_cells[c] = queued_cells[c] + HELD_CELLS_W'(q_cells_r[c][slot[QI_W-1:0]]);
        slot = ptr_inc(slot);
      end
    end
  end

  initial begin
    assert (FAB_RSP_LAT == 1);
    assert (BUF_RD_LAT == 2 && BUF_LINK_LAT == 1);
  end

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_rsp_valid == (s2_r.valid && s2_r.read));
  a_leaf_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell_rsp_valid == (s3_r.valid && !s3_r.walker && s3_r.shown));
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> ptr_dist(
      q_rd_r[ivc_index(i_start.ivc)], q_wr_r[ivc_index(i_start.ivc)]
  ) != QP_W'(QD));
  a_start_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> i_start.cells != '0 && i_start.cells <= CELL_CNT_W'(MAX_TLP_CELLS));
  a_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid |-> o_walk_idle);
  a_walk_cfg_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_valid && i_walk_cfg |-> o_walk_cfg_ok);
  a_walk_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid |-> i_walk_cells != '0);
  a_one_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && i_start.bcast |-> !bcast_last_r && !bcast_free_r);
  a_bcast_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_end |-> bcast_cnt_r != '0);
  a_loc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_valid && !i_loc_ready |=> o_loc_valid && $stable(
      o_loc_data
  ) && $stable(
      o_loc_link_gen
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(grant) && (grant != '0) == pick_valid);
  a_read_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid == (pick_valid && pick_read));
  a_read_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid |-> o_rd_ptr == ((pick == SRC_W'(WALKER)) ? walk_ptr : iss_ptr[IVC_W'(pick)])
      && o_rd_skip == ((pick == SRC_W'(WALKER)) && !walk_need_data));
  a_loc_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.walker && s2_r.deliver |-> !loc_valid_r);
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_ctx_check
    a_retire_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_grant && s3_r.ctx == IVC_W'(c) && s3_r.eop |-> s3_r.slot == q_rd_r[c]);
    a_head_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        iss_has[c] && iss_idx_r[c] != '0 |-> head_ok_r[c]);
    a_held_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_room[c].held_r == queued_cells[c]);
    a_end_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_grant && s3_r.ctx == IVC_W'(c) && s3_r.eop |-> s3_r.cells == q_cells_r[c][s3_r.slot[QI_W-1:0]]);
    a_issue_within_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ptr_dist(q_rd_r[c], iss_slot_r[c]) <= ptr_dist(q_rd_r[c], q_wr_r[c]));

    // The kept leaf outputs match the queued packets
    logic [QI_W-1:0] iss_index;
    logic [QI_W-1:0] prev_index;
    assign iss_index = iss_slot_r[c][QI_W-1:0];
    assign prev_index = (iss_index == '0) ? QI_W'(QD - 1) : iss_index - QI_W'(1);
    a_issue_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        iss_has[c] |-> iss_out_r[c] == out_of(
        q_slot_r[c][iss_index].dst_port, q_slot_r[c][iss_index].plane
    ));
    a_issue_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        iss_has[c] && iss_slot_r[c] != q_rd_r[c]
        |-> iss_same_r[c] == (out_of(
        q_slot_r[c][prev_index].dst_port, q_slot_r[c][prev_index].plane
    ) == iss_out_r[c]));
  end
`endif

endmodule
