// Fabric input buffer, ten cells shared by six VCs

module bpsw_fab_inbuf
  import bpsw_pkg::*;
#(
    parameter  int PORTS_PER_LEAF = 8,
    // The buffer's position fixes one leaf of every packet it holds: the destination leaf
    // on a leaf downlink, the source leaf on a spine input
    parameter  bit IMPLIED_DST    = 1'b1,
    localparam int SLOT_W         = $clog2(FAB_BUF_CELLS),
    localparam int QCNT_W         = $clog2(FAB_VC_MAX + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic  [  LEAF_W-1:0]             i_leaf,
    input  logic                             i_wr_valid,
    input  cell_t                            i_wr_cell,
    output logic  [NUM_IVCS-1:0]             o_head_valid,
    output logic  [NUM_IVCS-1:0]             o_head_sop,
    output logic  [NUM_IVCS-1:0]             o_head_eop,
    output logic  [NUM_IVCS-1:0][PORT_W-1:0] o_head_dst,
    output logic  [NUM_IVCS-1:0][SLOT_W-1:0] o_head_slot,
    output logic  [NUM_IVCS-1:0]             o_next_valid,
    output logic  [NUM_IVCS-1:0]             o_next_sop,
    input  logic                             i_pop_valid,
    input  logic  [   IVC_W-1:0]             i_pop_ivc,
    input  logic  [  SLOT_W-1:0]             i_rd_slot,
    output cell_t                            o_rd_cell,
    output logic  [NUM_IVCS-1:0]             o_crd
);

  localparam int SHARED_CELLS = FAB_BUF_CELLS - NUM_IVCS;
  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);

  // Per-cell control. A cell starts a packet exactly when the cell before it in its VC
  // ended one, so the start flag is kept only in the head registers.
  typedef struct packed {
    logic eop;
    logic nullify;
    logic [DW_CNT_W-1:0] dw_cnt;
  } ctrl_t;

  // Routing sideband of the one start cell that a VC may hold, without the plane and
  // without the leaf that the buffer's position fixes
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_idx;
    logic cfg_t0;
    logic ack_req;
    ack_tag_t tag;
    logic inj;
    logic [LINK_GEN_W-1:0] link_gen;
  } route_t;

  // Head of a VC queue, kept in registers
  typedef struct packed {
    logic sop;
    logic eop;
  } head_t;

  logic   [       CELL_W-1:0]             data_r        [FAB_BUF_CELLS];
  ctrl_t                                  ctrl_r        [FAB_BUF_CELLS];
  route_t [     NUM_IVCS-1:0]             route_r;
  logic   [     NUM_IVCS-1:0][PORT_W-1:0] route_dst;
  logic   [FAB_BUF_CELLS-1:0][SLOT_W-1:0] link_r;
  logic   [FAB_BUF_CELLS-1:0]             free_r;
  logic   [FAB_BUF_CELLS-1:0]             free_nxt;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] head_slot_r;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] second_slot_r;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] third_slot_r;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] tail_slot_r;
  logic   [     NUM_IVCS-1:0][QCNT_W-1:0] count_r;
  head_t  [     NUM_IVCS-1:0]             head_r;
  head_t  [     NUM_IVCS-1:0]             second_r;
  head_t  [     NUM_IVCS-1:0]             third_r;
  logic                                   pend_valid_r;
  logic   [        IVC_W-1:0]             pend_ivc_r;
  logic                                   pend_sop_r;
  logic   [     NUM_IVCS-1:0]             pend;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] fourth_slot;
  head_t  [     NUM_IVCS-1:0]             fourth;
  logic   [        IVC_W-1:0]             wr_ivc;
  logic                                   wr_slot_found;
  logic   [       SLOT_W-1:0]             wr_slot;
  head_t                                  wr_head;
  route_t                                 wr_route;

  assign wr_ivc  = ivc_index(i_wr_cell.ivc);
  assign wr_head = '{sop: i_wr_cell.sop, eop: i_wr_cell.eop};

  // Keep the port whose leaf is not fixed, and the local index of the other
  always_comb begin
    wr_route.port = IMPLIED_DST ? i_wr_cell.sb.src_port : i_wr_cell.sb.dst_port;
    wr_route.local_idx = LOCAL_W'(IMPLIED_DST ? i_wr_cell.sb.dst_port : i_wr_cell.sb.src_port)
        & LOCAL_W'((1 << LOCAL_BITS) - 1);
    wr_route.cfg_t0 = i_wr_cell.sb.cfg_t0;
    wr_route.ack_req = i_wr_cell.sb.ack_req;
    wr_route.tag = i_wr_cell.sb.tag;
    wr_route.inj = i_wr_cell.sb.inj;
    wr_route.link_gen = i_wr_cell.sb.link_gen;
  end

  // Rebuild the fixed port of every VC's start from the buffer's leaf
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      logic [PORT_W-1:0] fixed;
      fixed = (PORT_W'(i_leaf) << LOCAL_BITS) | PORT_W'(route_r[v].local_idx);
      route_dst[v] = IMPLIED_DST ? fixed : route_r[v].port;
    end
  end

  // Find the lowest free slot
  always_comb begin
    wr_slot_found = 1'b0;
    wr_slot = '0;
    for (int s = FAB_BUF_CELLS - 1; s >= 0; s--) begin
      if (free_r[s]) begin
        wr_slot_found = 1'b1;
        wr_slot = SLOT_W'(s);
      end
    end
  end

  // Look up the cell behind the third of every queue. Only the registered shift reads
  // it, so the slot look-up stays off the grant path.
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      pend[v] = pend_valid_r && (pend_ivc_r == IVC_W'(v));
      fourth_slot[v] = link_r[third_slot_r[v]];
      fourth[v] = '{sop: third_r[v].eop, eop: ctrl_r[fourth_slot[v]].eop};
    end
  end

  // Expose the head of every VC and whether the cell behind it starts a packet, skipping
  // a cell granted in the last cycle. A VC holds at most one start cell, so a start at
  // either place takes the VC's one sideband entry.
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      o_head_valid[v] = pend[v] ? (count_r[v] > QCNT_W'(1)) : (count_r[v] != '0);
      o_head_slot[v]  = pend[v] ? second_slot_r[v] : head_slot_r[v];
      o_head_sop[v]   = pend[v] ? second_r[v].sop : head_r[v].sop;
      o_head_eop[v]   = pend[v] ? second_r[v].eop : head_r[v].eop;
      o_head_dst[v]   = route_dst[v];
      o_next_valid[v] = pend[v] ? (count_r[v] > QCNT_W'(2)) : (count_r[v] > QCNT_W'(1));
      o_next_sop[v]   = pend[v] ? third_r[v].sop : second_r[v].sop;
    end
  end

  // Read a granted cell in the cycle after its grant. The sideband entry of a start that
  // left is written again at the earliest three cycles later, after its credit returns.
  always_comb begin
    o_rd_cell.sop = pend_sop_r;
    o_rd_cell.eop = ctrl_r[i_rd_slot].eop;
    o_rd_cell.ivc = '0;
    o_rd_cell.dw_cnt = ctrl_r[i_rd_slot].dw_cnt;
    o_rd_cell.nullify = ctrl_r[i_rd_slot].nullify;
    o_rd_cell.sb.dst_port = route_dst[pend_ivc_r];
    o_rd_cell.sb.src_port = IMPLIED_DST ? route_r[pend_ivc_r].port
        : (PORT_W'(i_leaf) << LOCAL_BITS) | PORT_W'(route_r[pend_ivc_r].local_idx);
    o_rd_cell.sb.plane = '0;
    o_rd_cell.sb.cfg_t0 = route_r[pend_ivc_r].cfg_t0;
    o_rd_cell.sb.ack_req = route_r[pend_ivc_r].ack_req;
    o_rd_cell.sb.tag = route_r[pend_ivc_r].tag;
    o_rd_cell.sb.inj = route_r[pend_ivc_r].inj;
    o_rd_cell.sb.link_gen = route_r[pend_ivc_r].link_gen;
    o_rd_cell.data = data_r[i_rd_slot];
  end

  // Update the free map
  always_comb begin
    free_nxt = free_r;
    if (i_wr_valid) begin
      free_nxt[wr_slot] = 1'b0;
    end
    if (i_pop_valid) begin
      free_nxt[o_head_slot[i_pop_ivc]] = 1'b1;
    end
  end

  // Write cells, and the sideband of a start
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      data_r[wr_slot] <= i_wr_cell.data;
      ctrl_r[wr_slot] <= '{
          eop: i_wr_cell.eop,
          nullify: i_wr_cell.nullify,
          dw_cnt: i_wr_cell.dw_cnt
      };
    end
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (i_wr_valid && i_wr_cell.sop && (wr_ivc == IVC_W'(v))) begin
        route_r[v] <= wr_route;
      end
    end
  end

  // Track the VC queues as lists threaded through the slots. A grant frees its slot at
  // once but leaves the queue at the next edge, to keep the grant off the head registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      link_r <= '0;
      head_slot_r <= '0;
      second_slot_r <= '0;
      third_slot_r <= '0;
      tail_slot_r <= '0;
      count_r <= '0;
      head_r <= '0;
      second_r <= '0;
      third_r <= '0;
      pend_valid_r <= 1'b0;
      pend_ivc_r <= '0;
      pend_sop_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      pend_valid_r <= i_pop_valid;
      pend_ivc_r <= i_pop_ivc;
      pend_sop_r <= o_head_sop[i_pop_ivc];
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic push;
        logic [QCNT_W-1:0] shown;
        push  = i_wr_valid && (wr_ivc == IVC_W'(v));
        shown = count_r[v] - QCNT_W'(pend[v]);
        count_r[v] <= shown + QCNT_W'(push);
        if (push) begin
          tail_slot_r[v] <= wr_slot;
          if (count_r[v] != '0) link_r[tail_slot_r[v]] <= wr_slot;
        end

        // Drop the granted head, then place the written cell among the first three
        if (pend[v]) begin
          head_slot_r[v] <= second_slot_r[v];
          second_slot_r[v] <= third_slot_r[v];
          third_slot_r[v] <= fourth_slot[v];
          head_r[v] <= second_r[v];
          second_r[v] <= third_r[v];
          third_r[v] <= fourth[v];
        end
        if (push && (shown == '0)) begin
          head_slot_r[v] <= wr_slot;
          head_r[v] <= wr_head;
        end
        if (push && (shown == QCNT_W'(1))) begin
          second_slot_r[v] <= wr_slot;
          second_r[v] <= wr_head;
        end
        if (push && (shown == QCNT_W'(2))) begin
          third_slot_r[v] <= wr_slot;
          third_r[v] <= wr_head;
        end
      end
    end
  end

  // Return a credit for every cell that leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_crd <= '0;
    end else begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        o_crd[v] <= i_pop_valid && (i_pop_ivc == IVC_W'(v));
      end
    end
  end

`ifndef SYNTHESIS
  int shared_used;
  int held_cells;
  logic [FAB_BUF_CELLS-1:0] sop_r;
  logic [NUM_IVCS-1:0] ended_r;
  logic [NUM_IVCS-1:0] start_held_r;

  always_comb begin
    shared_used = 0;
    held_cells  = 0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      held_cells += int'(count_r[v]);
      if (count_r[v] > 1) begin
        shared_used += int'(count_r[v]) - 1;
      end
    end
  end

  // Shadow the start flag of every slot, the end of every VC's last written cell, and
  // whether a start holds the VC's sideband entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '1;
      start_held_r <= '0;
    end else begin
      if (i_wr_valid) begin
        sop_r[wr_slot]  <= i_wr_cell.sop;
        ended_r[wr_ivc] <= i_wr_cell.eop;
      end
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (i_pop_valid && (i_pop_ivc == IVC_W'(v)) && o_head_sop[v]) start_held_r[v] <= 1'b0;
        if (i_wr_valid && i_wr_cell.sop && (wr_ivc == IVC_W'(v))) start_held_r[v] <= 1'b1;
      end
    end
  end

  a_write_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> wr_slot_found);
  a_write_valid_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> i_wr_cell.ivc.cls != 2'd3);
  a_start_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> i_wr_cell.sop == ended_r[wr_ivc]);
  a_one_start_per_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_wr_cell.sop |-> !start_held_r[wr_ivc] && !(pend_valid_r && pend_sop_r
      && pend_ivc_r == wr_ivc));
  a_fixed_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_wr_cell.sop |-> ((IMPLIED_DST ? i_wr_cell.sb.dst_port
      : i_wr_cell.sb.src_port) >> LOCAL_BITS) == PORT_W'(i_leaf));
  a_pop_has_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> o_head_valid[i_pop_ivc]);
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_used <= SHARED_CELLS);
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_cells - int'(pend_valid_r) == FAB_BUF_CELLS - $countones(
      free_r
  ));
  for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc_check
    a_vc_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[v]) <= FAB_VC_MAX);
    a_head_matches_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[v] != '0 |-> head_r[v].sop == sop_r[head_slot_r[v]]
        && head_r[v].eop == ctrl_r[head_slot_r[v]].eop);
    a_second_matches_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[v] > QCNT_W'(1) |-> second_slot_r[v] == link_r[head_slot_r[v]]
        && second_r[v].sop == sop_r[second_slot_r[v]]
        && second_r[v].eop == ctrl_r[second_slot_r[v]].eop);
    a_third_matches_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[v] > QCNT_W'(2) |-> third_slot_r[v] == link_r[second_slot_r[v]]
        && third_r[v].sop == sop_r[third_slot_r[v]]
        && third_r[v].eop == ctrl_r[third_slot_r[v]].eop);
  end
`endif

endmodule
