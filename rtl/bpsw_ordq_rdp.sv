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

    // Descriptors, held until the read port frees them
    output logic     [DESC_IDX_W-1:0] o_desc_idx,
    input  buf_ptr_t                  i_desc_head,
    input  logic     [CELL_CNT_W-1:0] i_desc_cells,
    output logic     [DESC_IDX_W-1:0] o_show_desc,
    input  logic                      i_show_cfg_t0,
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
    output logic                      o_walk_idle,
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

    // Configuration requests
    output logic              o_loc_valid,
    output logic [CELL_W-1:0] o_loc_data,
    input  logic              i_loc_ready,

    output logic o_rel_valid,
    output rel_t o_rel
);

  localparam int QD = RDP_WAIT_DEPTH + 1;
  localparam int QI_W = $clog2(QD);
  localparam int QP_W = QI_W + 1;
  localparam int SRC = NUM_IVCS + 1;
  localparam int SRC_W = $clog2(SRC);
  localparam int WALKER = NUM_IVCS;
  localparam int NUM_TGT = PORTS_PER_LEAF + NUM_PLANES;
  localparam int LOCAL_INDEX = PORT_ID % PORTS_PER_LEAF;
  localparam int BCAST_W = PORT_W + 1;
  localparam int CALC_W = FAB_CRD_W + 1;
  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);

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
  } stage_t;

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
  logic     [  NUM_IVCS-1:0][CELL_CNT_W-1:0] iss_cells_r;
  buf_ptr_t [  NUM_IVCS-1:0]                 iss_ptr_r;
  logic     [  NUM_IVCS-1:0]                 iss_ptr_ok_r;
  logic     [  NUM_IVCS-1:0][CELL_CNT_W-1:0] iss_idx_r;
  logic     [  NUM_IVCS-1:0]                 epoch_r;
  logic     [  NUM_IVCS-1:0][  DW_CNT_W-1:0] dw_r;
  logic     [  NUM_IVCS-1:0]                 gnt_d1_r;
  logic     [  NUM_IVCS-1:0]                 gnt_d2_r;

  // Walker
  logic                                      walk_busy_r;
  logic                                      walk_cfg_r;
  logic                                      walk_first_r;
  buf_ptr_t                                  walk_ptr_r;
  logic                                      walk_ptr_ok_r;
  logic     [CELL_CNT_W-1:0]                 walk_left_r;
  rel_t                                      walk_rel_r;
  logic                                      loc_valid_r;
  logic     [    CELL_W-1:0]                 loc_data_r;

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
  slot_t    [  NUM_IVCS-1:0]                 iss_entry;
  logic     [  NUM_IVCS-1:0][LEAF_OUT_W-1:0] iss_out;
  logic     [  NUM_IVCS-1:0]                 iss_has;
  logic     [  NUM_IVCS-1:0]                 link_now;
  buf_ptr_t [  NUM_IVCS-1:0]                 iss_ptr;
  logic     [  NUM_IVCS-1:0][           1:0] inflight;
  logic     [       SRC-1:0]                 ready;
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

  // Look at each context
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      iss_entry[c] = q_slot_r[c][iss_slot_r[c][QI_W-1:0]];
      iss_out[c] = out_of(iss_entry[c].dst_port, iss_entry[c].plane);
      iss_has[c] = iss_slot_r[c] != q_wr_r[c];
      link_now[c] = s1_r.valid && !s1_r.walker && (s1_r.ctx == IVC_W'(c)) && s1_r.link
          && (s1_r.epoch == epoch_r[c]);
      if (iss_idx_r[c] == '0) iss_ptr[c] = iss_head_r[c];
      else if (iss_ptr_ok_r[c]) iss_ptr[c] = iss_ptr_r[c];
      else iss_ptr[c] = '{unit: i_rd_link, cell_idx: 1'b0};
      inflight[c] = 2'(s1_r.valid && !s1_r.walker && (s1_r.ctx == IVC_W'(c))
          && (s1_r.epoch == epoch_r[c])) + 2'(s2_r.valid && !s2_r.walker
          && (s2_r.ctx == IVC_W'(c)) && (s2_r.epoch == epoch_r[c]));
    end
  end

  // Find the contexts whose next cell will find credit when it reaches the leaf. The leaf
  // count includes this cycle's returns; on an uplink a cell granted three cycles ago is
  // also counted back, because the plane returns it before this read reaches the leaf.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [$clog2(NUM_TGT)-1:0] tgt;
      fab_start_t stat;
      logic start;
      logic prev_same;
      logic turn;
      logic [QI_W-1:0] prev_index;
      logic [FAB_CRD_W-1:0] crd;
      logic [CALC_W-1:0] have;
      tgt = $clog2(NUM_TGT)'(iss_out[c]);
      stat = i_start_stat[tgt][c];
      start = iss_idx_r[c] == '0;
      prev_index = (iss_slot_r[c][QI_W-1:0] == '0) ? QI_W'(QD - 1) : iss_slot_r[c][QI_W-1:0] - QI_W'(1);
      prev_same = (iss_slot_r[c] != q_rd_r[c]) && i_lane_open[c] &&
          (out_of(q_slot_r[c][prev_index].dst_port, q_slot_r[c][prev_index].plane) == iss_out[c]);
      turn = !stat.named || (int'(stat.next) == LOCAL_INDEX);
      crd = (start ? prev_same : i_lane_open[c]) ? i_lane_crd[c] : stat.crd;
      have = CALC_W'(crd) + CALC_W'(gnt_d2_r[c] && (int'(iss_out[c]) >= PORTS_PER_LEAF));
      ready[c] = iss_has[c] && (iss_idx_r[c] == '0 || iss_ptr_ok_r[c] || link_now[c])
          && (have > CALC_W'(inflight[c]))
          && (!start || (turn && (prev_same || stat.free)));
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

  // Pick one source in rotation
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int n = SRC - 1; n >= 0; n--) begin
      int s;
      s = int'(rr_r) + n;
      if (s >= SRC) s = s - SRC;
      if (ready[s]) begin
        pick_valid = 1'b1;
        pick = SRC_W'(s);
      end
    end
  end

  // Issue the read
  always_comb begin
    logic [IVC_W-1:0] c;
    s0 = '0;
    c  = IVC_W'(pick);
    if (pick == SRC_W'(WALKER)) begin
      pick_read = walk_need_link || walk_need_data;
      o_rd_ptr = walk_ptr;
      o_rd_skip = !walk_need_data;
      s0.walker = 1'b1;
      s0.ptr = walk_ptr;
      s0.link = walk_need_link;
      s0.read = walk_need_data;
      s0.deliver = walk_need_data;
      s0.last = walk_left_r == CELL_CNT_W'(1);
    end else begin
      pick_read = 1'b1;
      o_rd_ptr = iss_ptr[c];
      o_rd_skip = 1'b0;
      s0.ctx = c;
      s0.slot = iss_slot_r[c];
      s0.ptr = iss_ptr[c];
      s0.idx = iss_idx_r[c];
      s0.cells = iss_cells_r[c];
      s0.sop = iss_idx_r[c] == '0;
      s0.eop = iss_idx_r[c] == iss_cells_r[c] - CELL_CNT_W'(1);
      s0.epoch = epoch_r[c];
      s0.link = iss_ptr[c].cell_idx && !s0.eop;
      s0.read = 1'b1;
    end
    o_rd_valid = pick_valid && pick_read;
  end

  // Read the descriptor of the packet after the picked one, for when its end cell issues
  always_comb begin
    logic [IVC_W-1:0] c;
    logic [ QI_W-1:0] next;
    c = (pick == SRC_W'(WALKER)) ? '0 : IVC_W'(pick);
    next = QI_W'(ptr_inc(iss_slot_r[c]));
    o_desc_idx = q_slot_r[c][next].desc;
  end

  // Keep the head and length of each context's issue packet. A rewind takes
  // them from the refused cell, which is the head when it is the start cell.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic arrive;
      arrive = i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c));
      if (rsp_refuse && (s3_r.ctx == IVC_W'(c))) begin
        iss_head_r[c]  <= s3_r.ptr;
        iss_cells_r[c] <= s3_r.cells;
      end else if (issue && (pick == SRC_W'(c)) && s0.eop) begin
        if (ptr_inc(iss_slot_r[c]) != q_wr_r[c]) begin
          iss_head_r[c]  <= i_desc_head;
          iss_cells_r[c] <= i_desc_cells;
        end else if (arrive) begin
          iss_head_r[c]  <= i_start.head;
          iss_cells_r[c] <= i_start.cells;
        end
      end else if (arrive && (iss_slot_r[c] == q_wr_r[c])) begin
        iss_head_r[c]  <= i_start.head;
        iss_cells_r[c] <= i_start.cells;
      end
    end
  end

  // Accept the pick
  // Kept out of the block above, which drives the read pointer, so that the
  // buffer's ready is not seen as feeding the pointer.
  assign issue = pick_valid && (!pick_read || i_rd_ready);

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
      gnt_d1_r <= '0;
      gnt_d2_r <= '0;
    end else begin
      gnt_d2_r <= gnt_d1_r;
      for (int c = 0; c < NUM_IVCS; c++) begin
        gnt_d1_r[c] <= rsp_grant && (s3_r.ctx == IVC_W'(c));

        // Take granted packets
        if (i_start_valid && (ivc_index(i_start.ivc) == IVC_W'(c))) begin
          q_slot_r[c][q_wr_r[c][QI_W-1:0]] <= slot_of(i_start, i_start_desc);
          q_wr_r[c] <= ptr_inc(q_wr_r[c]);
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
        end else if (issue && (pick == SRC_W'(c))) begin
          if (s0.eop) begin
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
      if (issue && (pick == SRC_W'(WALKER))) begin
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
        loc_valid_r <= 1'b1;
        loc_data_r  <= i_rd_data;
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

  // Report when a new broadcast may be handed over
  // Only one broadcast's copies are counted at a time, so the next one waits
  // until the previous one's units have been walked free.
  assign o_bcast_idle = !bcast_last_r && !bcast_free_r;
  assign o_loc_valid = loc_valid_r;
  assign o_loc_data = loc_data_r;

  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_room
    logic [QP_W-1:0] used;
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
      iss_pkt[c].out = iss_out[c];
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
  ));
  a_loc_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && s2_r.walker && s2_r.deliver |-> !loc_valid_r);
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_ctx_check
    a_retire_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_grant && s3_r.ctx == IVC_W'(c) && s3_r.eop |-> s3_r.slot == q_rd_r[c]);
    a_issue_within_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ptr_dist(q_rd_r[c], iss_slot_r[c]) <= ptr_dist(q_rd_r[c], q_wr_r[c]));
  end
`endif

endmodule
