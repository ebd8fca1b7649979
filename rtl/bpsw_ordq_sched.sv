// Ordering queue scheduler

module bpsw_ordq_sched
  import bpsw_pkg::*;
  import bpsw_ordq_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF
) (
    input logic i_clk,
    input logic i_rst_n,

    // TC-to-VC maps of every port, for broadcast copies
    input port_cfg_t [MAX_PORTS-1:0] i_cfg,

    // Enqueue from rx, with the TLP's TC
    input logic             i_enq_valid,
    input logic             i_enq_vc,
    input desc_t            i_enq_desc,
    input logic  [TC_W-1:0] i_enq_tc,

    // Plane selection
    output logic    o_ps_req_valid,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    input  ps_rsp_t i_ps_rsp,

    // Read port
    output logic                                      o_start_valid,
    output rdp_pkt_t                                  o_start,
    output logic     [DESC_IDX_W-1:0]                 o_start_desc,
    input  logic     [  NUM_IVCS-1:0][RDP_ROOM_W-1:0] i_ivc_room,
    input  logic     [  NUM_IVCS-1:0]                 i_ivc_full,
    input  logic     [DESC_IDX_W-1:0]                 i_desc_idx,
    output buf_ptr_t                                  o_desc_head,
    output logic     [CELL_CNT_W-1:0]                 o_desc_cells,
    input  logic     [DESC_IDX_W-1:0]                 i_show_desc,
    output logic                                      o_show_cfg_t0,
    output logic                                      o_show_inj,
    output logic     [LINK_GEN_W-1:0]                 o_show_link_gen,
    input  logic     [DESC_IDX_W-1:0]                 i_rsp_desc,
    output logic                                      o_rsp_vc,
    output logic                                      o_rsp_inj,
    input  logic                                      i_free_valid,
    input  logic     [DESC_IDX_W-1:0]                 i_free_desc,
    input  logic                                      i_bcast_free_valid,
    input  logic     [DESC_IDX_W-1:0]                 i_bcast_free_desc,
    output logic                                      o_walk_valid,
    output buf_ptr_t                                  o_walk_head,
    output logic     [CELL_CNT_W-1:0]                 o_walk_cells,
    output logic                                      o_walk_cfg,
    output rel_t                                      o_walk_rel,
    output logic     [LINK_GEN_W-1:0]                 o_walk_link_gen,
    input  logic                                      i_walk_idle,
    input  logic                                      i_walk_cfg_ok,
    input  logic                                      i_bcast_idle
);

  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);
  localparam int PORT_BITS = $clog2(NUM_PORTS);
  localparam int BC_HOLD = 3;
  localparam int BC_HOLD_W = $clog2(BC_HOLD + 1);
  localparam logic [NUM_PORTS-1:0] OTHER_PORTS = ~(NUM_PORTS'(1) << PORT_ID);

  typedef struct packed {
    logic valid;
    logic [QUEUE_W-1:0] queue_id;
    logic [DESC_IDX_W-1:0] idx;
    logic vc;
    logic [IVC_W-1:0] ivc;
    logic [PORT_W-1:0] dst_port;
    logic bcast;
  } track_t;

  // Congestion hints and the VC1 maps that broadcast copies use
  logic [NUM_PORTS-1:0][NUM_TCS-1:0] bc_map_r;

  // Enqueue stage
  logic enq_valid_r;
  logic enq_vc_r;
  desc_t enq_desc_r;
  logic [TC_W-1:0] enq_tc_r;
  ord_entry_t enq_entry;
  logic enq_p;
  logic [SEQ_W-1:0] seq_r;

  // Descriptor store
  // Flop arrays: every entry's stream is compared at once
  ord_entry_t [PORT_DESCS-1:0] entry_r;
  logic [PORT_DESCS-1:0][DESC_IDX_W-1:0] next_r;
  logic [PORT_DESCS-1:0] used_r;
  logic [PORT_DESCS-1:0] behind_p_r;
  logic [PORT_DESCS-1:0] dvc_r;
  logic [PORT_DESCS-1:0][AHEAD_W-1:0] p_all_r;
  logic [PORT_DESCS-1:0][AHEAD_W-1:0] p_own_r;
  logic [PORT_DESCS-1:0] pown_zero;
  logic alloc_ok;
  logic [DESC_IDX_W-1:0] alloc_idx;

  // P counts per VC, per stream and for broadcasts
  logic [NUM_VCS-1:0][AHEAD_W-1:0] p_len_r;
  logic [NUM_VCS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0][AHEAD_W-1:0] p_stream_r;
  logic [NUM_VCS-1:0][AHEAD_W-1:0] p_bcast_r;

  // Queues
  logic [QUEUES-1:0] q_push;
  logic [QUEUES-1:0] q_link_we;
  logic [QUEUES-1:0][DESC_IDX_W-1:0] q_link_idx;
  logic [QUEUES-1:0][DESC_IDX_W-1:0] q_link_val;
  logic [QUEUES-1:0][DESC_IDX_W-1:0] q_head;
  ord_entry_t [QUEUES-1:0] q_head_entry;
  logic [QUEUES-1:0][DESC_IDX_W-1:0] q_head_next;
  logic [QUEUES-1:0] q_remove;
  logic [QUEUES-1:0][WIN_W-1:0] q_remove_pos;
  logic [QUEUES-1:0] q_cand_valid;
  oq_slot_t [QUEUES-1:0] q_cand;
  logic [QUEUES-1:0][CELL_CNT_W-1:0] cand_cells;
  logic [QUEUES-1:0] q_take_valid;
  oq_slot_t [QUEUES-1:0] q_take;
  logic [QUEUES-1:0][AHEAD_W-1:0] q_count;

  // Departure of one entry
  logic remove;
  logic [QUEUE_W-1:0] remove_queue;
  logic [DESC_IDX_W-1:0] remove_idx;
  logic p_leave;
  logic p_leave_vc;
  logic [WIN_W-1:0] p_leave_pos;
  logic p_leave_wild;
  logic p_leave_own;
  logic [PORT_W-1:0] p_leave_dst;
  logic p_leave_dvc;

  // Requests
  logic [NUM_IVCS-1:0][RDP_ROOM_W-1:0] ivc_asked;
  logic [NUM_IVCS-1:0] ivc_ok;
  logic pick_valid;
  logic [QUEUE_W-1:0] pick_queue;
  logic pick_retry;
  // Only some fields of the picked, answered, taken and departing entries are used
  /* verilator lint_off UNUSEDSIGNAL */
  oq_slot_t pick;
  logic [PORT_W-1:0] pick_dst;
  logic req_valid_r;
  ps_req_t req_r;
  track_t req_track_r;
  track_t [PS_LAT:1] track_r;
  track_t due;
  ord_entry_t gone;
  logic grant;
  logic deny;
  logic last_copy;
  logic hand_over;
  ord_entry_t due_entry;
  oq_slot_t take_slot;
  ord_entry_t take_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Broadcast in progress
  logic bc_active_r;
  logic [DESC_IDX_W-1:0] bc_idx_r;
  logic [NUM_PORTS-1:0] bc_mask_r;
  logic [NUM_PORTS-1:0][BC_HOLD_W-1:0] bc_hold_r;
  logic [NUM_PORTS-1:0] bc_mask_now;
  logic [NUM_VCS-1:0][NUM_PORTS-1:0] bc_vc;
  logic [NUM_VCS-1:0][NUM_PORTS-1:0] bc_ready;
  logic [NUM_VCS-1:0][PORT_W-1:0] bc_dst;
  logic [NUM_VCS-1:0] bc_dst_vc;
  logic pick_vc;

  // Walker hand-over
  logic take;
  logic took_r;
  logic [QUEUE_W-1:0] take_queue;

  function automatic logic [QUEUE_W-1:0] queue_of(logic vc, cls_e cls);
    return (vc ? QUEUE_W'(NUM_CLASSES) : '0) + QUEUE_W'(cls);
  endfunction

  function automatic logic vc_of(logic [QUEUE_W-1:0] queue);
    return queue >= QUEUE_W'(NUM_CLASSES);
  endfunction

  function automatic cls_e cls_of(logic [QUEUE_W-1:0] queue);
    return cls_e'(vc_of(queue) ? queue - QUEUE_W'(NUM_CLASSES) : queue);
  endfunction

  // A reduced build leaves the upper port bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PORT_BITS-1:0] port_bits(logic [PORT_W-1:0] port);
    return port[PORT_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_local(logic [PORT_W-1:0] port);
    return (port >> LOCAL_BITS) == PORT_W'(PORT_ID >> LOCAL_BITS);
  endfunction

  // Register the inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= i_enq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    enq_vc_r   <= i_enq_vc;
    enq_desc_r <= i_enq_desc;
    enq_tc_r   <= i_enq_tc;
  end

  // Sample the TC-to-VC1 maps every cycle. They change only on configuration
  // writes, and the register keeps the configuration fan-out off the copy pick.
  // Only port 0 receives broadcasts, so the other ports keep no copy.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < NUM_TCS; t++) begin
        bc_map_r[p][t] <= PORT_ID == 0 && t != 0 && i_cfg[p].vc1_en && i_cfg[p].vc1_tc_map[t];
      end
    end
  end

  // Build the entry. A broadcast has no destination port of its own, so its
  // entry keeps the TC in that field for the VC of each copy.
  always_comb begin
    enq_entry = entry_of(enq_desc_r, seq_r);
    if (enq_desc_r.disp == DISP_BCAST) enq_entry.dst_port = PORT_W'(enq_tc_r);
  end
  assign enq_p = enq_valid_r && alloc_ok && enq_desc_r.cls == CLS_P;

  // Allocate a descriptor slot
  always_comb begin
    alloc_ok  = 1'b0;
    alloc_idx = '0;
    for (int d = PORT_DESCS - 1; d >= 0; d--) begin
      if (!used_r[d]) begin
        alloc_ok  = 1'b1;
        alloc_idx = DESC_IDX_W'(d);
      end
    end
  end

  // Route the new entry to its queue
  always_comb begin
    q_push = '0;
    if (enq_valid_r) q_push[queue_of(enq_vc_r, enq_desc_r.cls)] = 1'b1;
  end

  // Describe the departing entry
  always_comb begin
    gone = entry_r[remove_idx];
    q_remove = '0;
    q_remove[remove_queue] = remove;
    p_leave = remove && cls_of(remove_queue) == CLS_P;
    p_leave_vc = vc_of(remove_queue);
    p_leave_pos = q_remove_pos[remove_queue];
    p_leave_wild = gone.disp == DISP_BCAST;
    p_leave_own = gone.disp == DISP_FWD;
    p_leave_dst = gone.dst_port;
    p_leave_dvc = gone.dst_vc;
  end

  // Count the P ahead of each NP and Cpl entry
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < PORT_DESCS; d++) begin
      if (p_leave && behind_p_r[d] && dvc_r[d] == p_leave_vc
          && p_all_r[d] > AHEAD_W'(p_leave_pos)) begin
        p_all_r[d] <= p_all_r[d] - AHEAD_W'(1);
        if (p_leave_wild || (p_leave_own && entry_r[d].dst_port == p_leave_dst
            && entry_r[d].dst_vc == p_leave_dvc))
          p_own_r[d] <= p_own_r[d] - AHEAD_W'(1);
      end
    end
    if (enq_valid_r && alloc_ok) begin
      logic own_gone;
      own_gone = p_leave && p_leave_vc == enq_vc_r && (p_leave_wild || (p_leave_own
          && p_leave_dst == enq_desc_r.dst_port && p_leave_dvc == enq_desc_r.dst_vc));
      p_all_r[alloc_idx] <= p_len_r[enq_vc_r] - AHEAD_W'(p_leave && p_leave_vc == enq_vc_r);
      p_own_r[alloc_idx] <= p_stream_r[enq_vc_r][port_bits(
          enq_desc_r.dst_port
      )][enq_desc_r.dst_vc] + p_bcast_r[enq_vc_r] - AHEAD_W'(own_gone);
    end
  end

  for (genvar d = 0; d < PORT_DESCS; d++) begin : g_pown
    assign pown_zero[d] = p_own_r[d] == '0;
  end

  // Keep the descriptor flags. A granted entry leaves its queue, but its
  // descriptor is held until the read port has read the packet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      behind_p_r <= '0;
      seq_r <= '0;
    end else begin
      if (remove) begin
        behind_p_r[remove_idx] <= 1'b0;
        if (!hand_over) used_r[remove_idx] <= 1'b0;
      end
      if (i_free_valid) used_r[i_free_desc] <= 1'b0;
      if (i_bcast_free_valid) used_r[i_bcast_free_desc] <= 1'b0;
      if (enq_valid_r && alloc_ok) begin
        used_r[alloc_idx] <= 1'b1;
        behind_p_r[alloc_idx] <= enq_desc_r.cls != CLS_P;
        seq_r <= seq_r + SEQ_W'(1);
      end
    end
  end

  // Write the descriptor store and the queue links
  always_ff @(posedge i_clk) begin
    if (enq_valid_r && alloc_ok) begin
      entry_r[alloc_idx] <= enq_entry;
      dvc_r[alloc_idx]   <= enq_vc_r;
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (q_link_we[q]) next_r[q_link_idx[q]] <= q_link_val[q];
    end
  end

  // Keep the P counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_len_r <= '0;
      p_stream_r <= '0;
      p_bcast_r <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic add;
        logic sub;
        add = enq_p && enq_vc_r == 1'(v);
        sub = p_leave && p_leave_vc == 1'(v);
        p_len_r[v] <= p_len_r[v] + AHEAD_W'(add) - AHEAD_W'(sub);
        p_bcast_r[v] <= p_bcast_r[v] + AHEAD_W'(add && enq_desc_r.disp == DISP_BCAST)
            - AHEAD_W'(sub && p_leave_wild);
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int w = 0; w < NUM_VCS; w++) begin
            logic hit_add;
            logic hit_sub;
            hit_add = add && enq_desc_r.disp == DISP_FWD &&
                port_bits(enq_desc_r.dst_port) == PORT_BITS'(p) && enq_desc_r.dst_vc == 1'(w);
            hit_sub = sub && p_leave_own && port_bits(p_leave_dst) == PORT_BITS'(p) &&
                p_leave_dvc == 1'(w);
            p_stream_r[v][p][w] <= p_stream_r[v][p][w] + AHEAD_W'(hit_add) - AHEAD_W'(hit_sub);
          end
        end
      end
    end
  end

  // Queues
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam cls_e CLS = cls_e'(q % NUM_CLASSES);

    assign q_head_entry[q] = entry_r[q_head[q]];
    assign q_head_next[q]  = next_r[q_head[q]];

    bpsw_ordq_queue #(
        .CLS(CLS)
    ) u_queue (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (q_push[q] && alloc_ok),
        .i_push_idx   (alloc_idx),
        .i_push_entry (enq_entry),
        .o_link_we    (q_link_we[q]),
        .o_link_idx   (q_link_idx[q]),
        .o_link_val   (q_link_val[q]),
        .o_list_head  (q_head[q]),
        .i_head_entry (q_head_entry[q]),
        .i_head_next  (q_head_next[q]),
        .i_remove     (q_remove[q]),
        .i_remove_idx (remove_idx),
        .o_remove_pos (q_remove_pos[q]),
        .i_pick       (pick_valid && pick_queue == QUEUE_W'(q)),
        .i_deny       (deny),
        .i_deny_idx   (due.idx),
        .i_grant      (grant),
        .i_grant_idx  (due.idx),
        .i_retry_clear(pick_valid && pick_retry),
        .i_pown_zero  (pown_zero),
        .i_ivc_free   (ivc_ok),
        .i_walk_cfg_ok(i_walk_cfg_ok),
        .o_cand_valid (q_cand_valid[q]),
        .o_cand       (q_cand[q]),
        .o_take_valid (q_take_valid[q]),
        .o_take       (q_take[q]),
        .o_count      (q_count[q])
    );
  end

  // Leave room at the read port for every request in flight
  always_comb begin
    ivc_asked = '0;
    if (req_valid_r) ivc_asked[req_track_r.ivc] = ivc_asked[req_track_r.ivc] + RDP_ROOM_W'(1);
    for (int k = 1; k <= PS_LAT; k++) begin
      if (track_r[k].valid) ivc_asked[track_r[k].ivc] = ivc_asked[track_r[k].ivc] + RDP_ROOM_W'(1);
    end
    for (int c = 0; c < NUM_IVCS; c++) ivc_ok[c] = ivc_asked[c] < i_ivc_room[c] && !i_ivc_full[c];
  end

  // Read each candidate's length beside the pick, so that the pick selects it
  // last. A queue without a candidate gives zero, because the descriptor that
  // its candidate field names may never have been written.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      cand_cells[q] = q_cand_valid[q] ? entry_r[q_cand[q].idx].cells : '0;
    end
  end

  // Pick the oldest candidate, fresh ones first
  always_comb begin
    logic [QUEUES-1:0] ok;
    logic [QUEUES-1:0] fresh;
    logic [QUEUES-1:0] pool;
    logic [QUEUES-1:0] oldest;
    for (int q = 0; q < QUEUES; q++) begin
      ivc_t ivc;
      ivc.vc  = q_cand[q].key.dst_vc;
      ivc.cls = cls_of(QUEUE_W'(q));
      ok[q]   = q_cand_valid[q] && !(req_valid_r && req_r.desc == q_cand[q].idx);
      if (cls_of(QUEUE_W'(q)) == CLS_P && q_cand[q].key.disp == DISP_BCAST) begin
        if ((bc_active_r && q_cand[q].idx != bc_idx_r) || (!bc_active_r && !i_bcast_idle)
            || bc_ready[vc_of(
                QUEUE_W'(q)
            )] == '0)
          ok[q] = 1'b0;
      end else if (!ivc_ok[ivc_index(ivc)]) begin
        ok[q] = 1'b0;
      end
      fresh[q] = ok[q] && !q_cand[q].retry;
    end
    pool = (fresh != '0) ? fresh : ok;
    for (int q = 0; q < QUEUES; q++) begin
      oldest[q] = pool[q];
      for (int r = 0; r < QUEUES; r++) begin
        logic [SEQ_W-1:0] age;
        age = q_cand[r].seq - q_cand[q].seq;
        if (r != q && pool[r] && (age[SEQ_W-1] || (age == '0 && r < q))) oldest[q] = 1'b0;
      end
    end
    if (oldest == '0) oldest = pool;
    pick_valid = 1'b0;
    pick_queue = '0;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (oldest[q]) begin
        pick_valid = 1'b1;
        pick_queue = QUEUE_W'(q);
      end
    end
    pick = q_cand[pick_queue];
    pick_retry = fresh == '0;
  end

  // Find the ports a broadcast copy may go to now, each on the VC its port maps
  // the TC to. Only the P queues hold broadcasts.
  always_comb begin
    bc_mask_now = bc_active_r ? bc_mask_r : OTHER_PORTS;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [TC_W-1:0] tc;
      tc = TC_W'(q_cand[queue_of(1'(v), CLS_P)].key.dst_port);
      for (int p = 0; p < NUM_PORTS; p++) begin
        ivc_t ivc;
        bc_vc[v][p] = bc_map_r[p][tc];
        ivc.vc = bc_vc[v][p];
        ivc.cls = CLS_P;
        bc_ready[v][p] = bc_mask_now[p] && (bc_hold_r[p] == '0) && ivc_ok[ivc_index(ivc)];
      end
    end
  end

  // Find the next copy of each P queue's candidate ahead of the pick
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      bc_dst[v] = '0;
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (bc_ready[v][p]) bc_dst[v] = PORT_W'(p);
      end
      bc_dst_vc[v] = bc_vc[v][port_bits(bc_dst[v])];
    end
  end

  // Choose the port and VC of the request
  always_comb begin
    pick_dst = pick.key.dst_port;
    pick_vc  = pick.key.dst_vc;
    if (pick.key.disp == DISP_BCAST) begin
      pick_dst = bc_dst[vc_of(pick_queue)];
      pick_vc  = bc_dst_vc[vc_of(pick_queue)];
    end
  end

  // Issue the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_track_r <= '0;
      track_r <= '0;
    end else begin
      ivc_t ivc;
      ivc.vc  = pick_vc;
      ivc.cls = cls_of(pick_queue);
      req_valid_r <= pick_valid;
      req_track_r.valid <= pick_valid;
      req_track_r.queue_id <= pick_queue;
      req_track_r.idx <= pick.idx;
      req_track_r.vc <= pick_vc;
      req_track_r.ivc <= ivc_index(ivc);
      req_track_r.dst_port <= pick_dst;
      req_track_r.bcast <= pick.key.disp == DISP_BCAST;
      track_r[1] <= req_track_r;
      for (int k = 2; k <= PS_LAT; k++) track_r[k] <= track_r[k-1];
    end
  end

  // A broadcast copy is sent as a plain P of its own stream
  always_ff @(posedge i_clk) begin
    req_r.dst_port <= pick_dst;
    req_r.dst_vc <= pick_vc;
    req_r.cls <= cls_of(pick_queue);
    req_r.ro <= code_ro(pick.key.code) && pick.key.disp != DISP_BCAST;
    req_r.ido <= code_ido(pick.key.code) && pick.key.disp != DISP_BCAST;
    req_r.pass_p <= code_pass_p(pick.key.code);
    req_r.flow_idx <= pick.key.flow_idx;
    req_r.cells <= cand_cells[pick_queue];
    req_r.desc <= pick.idx;
  end

  assign o_ps_req_valid = req_valid_r;
  assign o_ps_req = req_r;

  // Take the answer
  always_comb begin
    due = track_r[PS_LAT];
    due_entry = entry_r[due.idx];
    grant = due.valid && i_ps_rsp.grant;
    deny = due.valid && !i_ps_rsp.grant;
    last_copy = !due.bcast || bc_mask_r == '0;
  end

  // Track the broadcast in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bc_active_r <= 1'b0;
      bc_idx_r <= '0;
      bc_mask_r <= '0;
    end else begin
      logic [NUM_PORTS-1:0] mask;
      mask = bc_mask_r;
      if (deny && due.bcast) mask[port_bits(due.dst_port)] = 1'b1;
      if (grant && due.bcast && last_copy) bc_active_r <= 1'b0;
      if (pick_valid && pick.key.disp == DISP_BCAST) begin
        mask = bc_mask_now;
        mask[port_bits(pick_dst)] = 1'b0;
        bc_active_r <= 1'b1;
        bc_idx_r <= pick.idx;
      end
      bc_mask_r <= mask;
    end
  end

  // Hold a refused copy's port for three cycles. Plane selection refuses a P
  // asked within three cycles of a refusal of its stream and counts that as a
  // new refusal, so a last copy asked every three cycles would never be granted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bc_hold_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (deny && due.bcast && port_bits(due.dst_port) == PORT_BITS'(p)) begin
          bc_hold_r[p] <= BC_HOLD_W'(BC_HOLD);
        end else if (bc_hold_r[p] != '0) begin
          bc_hold_r[p] <= bc_hold_r[p] - BC_HOLD_W'(1);
        end
      end
    end
  end

  // Hand a granted packet to the read port
  always_comb begin
    logic [PORT_W-1:0] dst;
    dst = due.dst_port;
    o_start_valid = grant;
    o_start_desc = due.idx;
    o_start.head = due_entry.head;
    o_start.cells = due_entry.cells;
    o_start.ivc.vc = due.vc;
    o_start.ivc.cls = cls_of(due.queue_id);
    o_start.out = is_local(dst) ? LEAF_OUT_W'(dst[LOCAL_BITS-1:0]) :
        LEAF_OUT_W'(PORTS_PER_LEAF) + LEAF_OUT_W'(i_ps_rsp.plane);
    o_start.dst_port = dst;
    o_start.plane = i_ps_rsp.plane;
    o_start.cfg_t0 = due_entry.cfg_t0;
    o_start.ack_req = i_ps_rsp.ack_req;
    o_start.tag = i_ps_rsp.tag;
    o_start.bcast = due.bcast;
    o_start.bcast_last = due.bcast && last_copy;
    o_start.rel.vc = vc_of(due.queue_id);
    o_start.rel.cls = o_start.ivc.cls;
    o_start.rel.cells = due_entry.cells;
    o_start.rel.inj = due_entry.inj;
    o_start.link_gen = due_entry.link_gen;
  end

  // Read descriptors for the read port
  assign o_desc_head = entry_r[i_desc_idx].head;
  assign o_desc_cells = entry_r[i_desc_idx].cells;
  assign o_show_cfg_t0 = entry_r[i_show_desc].cfg_t0;
  assign o_show_inj = entry_r[i_show_desc].inj;
  assign o_show_link_gen = entry_r[i_show_desc].link_gen;
  assign o_rsp_vc = dvc_r[i_rsp_desc];
  assign o_rsp_inj = entry_r[i_rsp_desc].inj;

  // Hand a discard or a configuration request to the walker when no answer is due
  always_comb begin
    take = 1'b0;
    take_queue = '0;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (q_take_valid[q] && (q_take[q].key.disp != DISP_CFG || i_walk_cfg_ok)) begin
        take = 1'b1;
        take_queue = QUEUE_W'(q);
      end
    end
    take = take && i_walk_idle && !due.valid && !took_r;
    take_slot = q_take[take_queue];
    take_entry = entry_r[take_slot.idx];
    o_walk_valid = take;
    o_walk_head = take_entry.head;
    o_walk_cells = take_entry.cells;
    o_walk_cfg = PORT_ID == 0 && take_slot.key.disp == DISP_CFG;
    o_walk_rel.vc = vc_of(take_queue);
    o_walk_rel.cls = cls_of(take_queue);
    o_walk_rel.cells = take_entry.cells;
    o_walk_rel.inj = take_entry.inj;
    o_walk_link_gen = take_entry.link_gen;
  end

  // The walk choice of the cycle after a take still holds the entry taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) took_r <= 1'b0;
    else took_r <= take;
  end

  // Remove at most one entry a cycle
  assign hand_over = grant && last_copy;

  always_comb begin
    remove = 1'b0;
    remove_queue = due.queue_id;
    remove_idx = due.idx;
    if (hand_over) begin
      remove = 1'b1;
    end else if (take) begin
      remove = 1'b1;
      remove_queue = take_queue;
      remove_idx = take_slot.idx;
    end
  end

`ifndef SYNTHESIS
  // Track the descriptors whose entries are still queued
  logic [PORT_DESCS-1:0] queued_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      if (remove) queued_r[remove_idx] <= 1'b0;
      if (enq_valid_r && alloc_ok) queued_r[alloc_idx] <= 1'b1;
    end
  end

  logic [AHEAD_W+2:0] total_entries;
  always_comb begin
    total_entries = '0;
    for (int q = 0; q < QUEUES; q++) total_entries = total_entries + (AHEAD_W + 3)'(q_count[q]);
  end

  a_enqueue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_valid_r |-> alloc_ok);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total_entries <= (AHEAD_W + 3)'(PORT_DESCS) && total_entries == (AHEAD_W + 3)'($countones(
      queued_r
  )));
  a_queued_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_r & ~used_r) == '0);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> used_r[i_free_desc] && !queued_r[i_free_desc]);
  a_bcast_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bcast_free_valid |-> used_r[i_bcast_free_desc] && !queued_r[i_bcast_free_desc]);
  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid && i_bcast_free_valid |-> i_free_desc != i_bcast_free_desc);
  a_answer_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ps_rsp_valid == due.valid);
  a_answer_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due.valid |-> i_ps_rsp.desc == due.idx);
  a_answer_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due.valid |-> queued_r[due.idx]);
  a_room_for_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start_valid |-> i_ivc_room[ivc_index(
      o_start.ivc
  )] != '0);
  a_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> i_walk_idle);
  a_walk_cfg_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid && o_walk_cfg |-> i_walk_cfg_ok);
  a_one_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid && pick.key.disp == DISP_BCAST && bc_active_r |-> pick.idx == bc_idx_r);
  a_copy_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid && pick.key.disp == DISP_BCAST |-> bc_mask_now != '0);
  // Configuration requests and broadcasts arrive only on port 0
  if (PORT_ID == 0) begin : g_port0_check
    a_bcast_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enq_valid_r && enq_desc_r.disp == DISP_BCAST |-> enq_desc_r.cls == CLS_P);
  end else begin : g_other_check
    a_no_cfg_or_bcast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(enq_valid_r && (enq_desc_r.disp == DISP_CFG || enq_desc_r.disp == DISP_BCAST)));
  end

  // The P counts only fall while an entry waits
  for (genvar d = 0; d < PORT_DESCS; d++) begin : g_count_check
    a_own_within_all :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        used_r[d] && behind_p_r[d] |-> p_own_r[d] <= p_all_r[d]);
    a_all_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        used_r[d] && behind_p_r[d] && p_leave && dvc_r[d] == p_leave_vc
        && p_all_r[d] > AHEAD_W'(p_leave_pos) |-> p_all_r[d] != '0);
    a_own_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        used_r[d] && behind_p_r[d] && p_leave && dvc_r[d] == p_leave_vc
        && p_all_r[d] > AHEAD_W'(p_leave_pos) && (p_leave_wild || (p_leave_own
        && entry_r[d].dst_port == p_leave_dst && entry_r[d].dst_vc == p_leave_dvc))
        |-> p_own_r[d] != '0);
  end
`endif

endmodule
