// Fabric input buffer, ten cells shared by six VCs

module bpsw_fab_inbuf
  import bpsw_pkg::*;
#(
    localparam int SLOT_W = $clog2(FAB_BUF_CELLS),
    localparam int QCNT_W = $clog2(FAB_VC_MAX + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_wr_valid,
    input  cell_t                            i_wr_cell,
    output logic  [NUM_IVCS-1:0]             o_head_valid,
    output logic  [NUM_IVCS-1:0]             o_head_sop,
    output logic  [NUM_IVCS-1:0]             o_head_eop,
    output logic  [NUM_IVCS-1:0][PORT_W-1:0] o_head_dst,
    output logic  [NUM_IVCS-1:0][SLOT_W-1:0] o_head_slot,
    output logic  [NUM_IVCS-1:0]             o_next_valid,
    output logic  [NUM_IVCS-1:0]             o_next_sop,
    output logic  [NUM_IVCS-1:0][PORT_W-1:0] o_next_dst,
    input  logic                             i_pop_valid,
    input  logic  [   IVC_W-1:0]             i_pop_ivc,
    input  logic  [  SLOT_W-1:0]             i_rd_slot,
    output cell_t                            o_rd_cell,
    output logic  [NUM_IVCS-1:0]             o_crd
);

  localparam int SHARED_CELLS = FAB_BUF_CELLS - NUM_IVCS;

  // Per-cell control, and the routing sideband without the plane, which the receiving
  // leaf restores from the downlink index
  typedef struct packed {
    logic sop;
    logic eop;
    logic nullify;
    logic [DW_CNT_W-1:0] dw_cnt;
  } ctrl_t;

  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic [PORT_W-1:0] src_port;
    logic cfg_t0;
    logic ack_req;
    ack_tag_t tag;
  } route_t;

  // Head of a VC queue, kept in registers
  typedef struct packed {
    logic sop;
    logic eop;
    logic [PORT_W-1:0] dst;
  } head_t;

  logic   [       CELL_W-1:0]             data_r        [FAB_BUF_CELLS];
  ctrl_t                                  ctrl_r        [FAB_BUF_CELLS];
  route_t                                 route_r       [FAB_BUF_CELLS];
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
  logic   [     NUM_IVCS-1:0]             pend;
  logic   [     NUM_IVCS-1:0][SLOT_W-1:0] fourth_slot;
  head_t  [     NUM_IVCS-1:0]             fourth;
  logic   [        IVC_W-1:0]             wr_ivc;
  logic                                   wr_slot_found;
  logic   [       SLOT_W-1:0]             wr_slot;
  head_t                                  wr_head;

  assign wr_ivc  = ivc_index(i_wr_cell.ivc);
  assign wr_head = '{sop: i_wr_cell.sop, eop: i_wr_cell.eop, dst: i_wr_cell.sb.dst_port};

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
      fourth[v] = '{
          sop: ctrl_r[fourth_slot[v]].sop,
          eop: ctrl_r[fourth_slot[v]].eop,
          dst: route_r[fourth_slot[v]].dst_port
      };
    end
  end

  // Expose the head of every VC and the cell behind it, skipping a cell granted in the
  // last cycle
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      o_head_valid[v] = pend[v] ? (count_r[v] > QCNT_W'(1)) : (count_r[v] != '0);
      o_head_slot[v]  = pend[v] ? second_slot_r[v] : head_slot_r[v];
      o_head_sop[v]   = pend[v] ? second_r[v].sop : head_r[v].sop;
      o_head_eop[v]   = pend[v] ? second_r[v].eop : head_r[v].eop;
      o_head_dst[v]   = pend[v] ? second_r[v].dst : head_r[v].dst;
      o_next_valid[v] = pend[v] ? (count_r[v] > QCNT_W'(2)) : (count_r[v] > QCNT_W'(1));
      o_next_sop[v]   = pend[v] ? third_r[v].sop : second_r[v].sop;
      o_next_dst[v]   = pend[v] ? third_r[v].dst : second_r[v].dst;
    end
  end

  // Read a granted cell
  always_comb begin
    o_rd_cell.sop = ctrl_r[i_rd_slot].sop;
    o_rd_cell.eop = ctrl_r[i_rd_slot].eop;
    o_rd_cell.ivc = '0;
    o_rd_cell.dw_cnt = ctrl_r[i_rd_slot].dw_cnt;
    o_rd_cell.nullify = ctrl_r[i_rd_slot].nullify;
    o_rd_cell.sb.dst_port = route_r[i_rd_slot].dst_port;
    o_rd_cell.sb.src_port = route_r[i_rd_slot].src_port;
    o_rd_cell.sb.plane = '0;
    o_rd_cell.sb.cfg_t0 = route_r[i_rd_slot].cfg_t0;
    o_rd_cell.sb.ack_req = route_r[i_rd_slot].ack_req;
    o_rd_cell.sb.tag = route_r[i_rd_slot].tag;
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

  // Write cells
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      data_r[wr_slot] <= i_wr_cell.data;
      ctrl_r[wr_slot] <= '{
          sop: i_wr_cell.sop,
          eop: i_wr_cell.eop,
          nullify: i_wr_cell.nullify,
          dw_cnt: i_wr_cell.dw_cnt
      };
      route_r[wr_slot] <= '{
          dst_port: i_wr_cell.sb.dst_port,
          src_port: i_wr_cell.sb.src_port,
          cfg_t0: i_wr_cell.sb.cfg_t0,
          ack_req: i_wr_cell.sb.ack_req,
          tag: i_wr_cell.sb.tag
      };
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
    end else begin
      free_r <= free_nxt;
      pend_valid_r <= i_pop_valid;
      pend_ivc_r <= i_pop_ivc;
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

  a_write_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> wr_slot_found);
  a_write_valid_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> i_wr_cell.ivc.cls != 2'd3);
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
        count_r[v] != '0 |-> head_r[v].sop == ctrl_r[head_slot_r[v]].sop
        && head_r[v].eop == ctrl_r[head_slot_r[v]].eop
        && head_r[v].dst == route_r[head_slot_r[v]].dst_port);
    a_second_matches_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[v] > QCNT_W'(1) |-> second_slot_r[v] == link_r[head_slot_r[v]]
        && second_r[v].sop == ctrl_r[second_slot_r[v]].sop
        && second_r[v].eop == ctrl_r[second_slot_r[v]].eop
        && second_r[v].dst == route_r[second_slot_r[v]].dst_port);
    a_third_matches_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[v] > QCNT_W'(2) |-> third_slot_r[v] == link_r[second_slot_r[v]]
        && third_r[v].sop == ctrl_r[third_slot_r[v]].sop
        && third_r[v].eop == ctrl_r[third_slot_r[v]].eop
        && third_r[v].dst == route_r[third_slot_r[v]].dst_port);
  end
`endif

endmodule
