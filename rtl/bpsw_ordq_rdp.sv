// Ordering queue read port

module bpsw_ordq_rdp
  import bpsw_pkg::*;
  import bpsw_ordq_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Granted packets
    input  logic                               i_start_valid,
    input  oq_pkt_t                            i_start,
    output logic    [NUM_IVCS-1:0][WAIT_W-1:0] o_ivc_room,

    // Discard and local delivery
    input  logic                   i_walk_valid,
    input  logic [CELL_ADDR_W-1:0] i_walk_head,
    input  logic                   i_walk_cfg,
    input  rel_t                   i_walk_rel,
    output logic                   o_walk_idle,

    // Buffer read port
    output logic                   o_rd_valid,
    output logic [CELL_ADDR_W-1:0] o_rd_addr,
    output logic                   o_rd_free,
    output logic                   o_rd_skip,
    input  logic                   i_rd_ready,
    input  logic                   i_rd_rsp_valid,
    input  logic [     CELL_W-1:0] i_rd_data,
    input  logic [CELL_ADDR_W-1:0] i_rd_next,
    input  logic                   i_rd_eop,
    input  logic                   i_rd_nullify,

    // Leaf input and cell reservation
    output logic                   o_cell_valid,
    output cell_t                  o_cell,
    input  logic                   i_cell_ready,
    output logic                   o_crsv_valid,
    output logic  [LEAF_OUT_W-1:0] o_crsv_out,
    output ivc_t                   o_crsv_ivc,
    input  logic                   i_crsv_grant,

    // Configuration requests
    output logic              o_loc_valid,
    output logic [CELL_W-1:0] o_loc_data,
    input  logic              i_loc_ready,

    output logic o_rel_valid,
    output rel_t o_rel
);

  localparam int SRC = NUM_IVCS + 1;
  localparam int SRC_W = $clog2(SRC);
  localparam int WALKER = NUM_IVCS;
  localparam int ORDER_W = $clog2(START_ORDER_DEPTH);
  localparam int OUT_W = $clog2(OUT_DEPTH + 1);

  // Contexts, one open packet and one granted packet per internal VC
  logic    [   NUM_IVCS-1:0]                  cur_valid_r;
  oq_pkt_t [   NUM_IVCS-1:0]                  cur_r;
  logic    [   NUM_IVCS-1:0][CELL_ADDR_W-1:0] cur_addr_r;
  logic    [   NUM_IVCS-1:0]                  cur_addr_ok_r;
  logic    [   NUM_IVCS-1:0]                  cur_sop_r;
  logic    [   NUM_IVCS-1:0]                  cur_rsv_r;
  logic    [   NUM_IVCS-1:0][   DW_CNT_W-1:0] cur_dw_r;
  oq_pkt_t                                    wait_q_r       [         NUM_IVCS] [WAIT_DEPTH];
  logic    [   NUM_IVCS-1:0][     WAIT_W-1:0] wait_cnt_r;
  logic    [   NUM_IVCS-1:0][   WAIT_P_W-1:0] wait_rd_r;
  logic    [   NUM_IVCS-1:0][   WAIT_P_W-1:0] wait_wr_r;

  // Walker
  logic                                       walk_valid_r;
  logic                                       walk_cfg_r;
  logic                                       walk_sop_r;
  logic    [CELL_ADDR_W-1:0]                  walk_addr_r;
  logic                                       walk_addr_ok_r;
  rel_t                                       walk_rel_r;
  logic                                       loc_valid_r;
  logic    [     CELL_W-1:0]                  loc_data_r;

  // Order of start cells
  logic    [      IVC_W-1:0]                  order_q_r      [START_ORDER_DEPTH];
  logic    [    ORDER_W-1:0]                  order_rd_r;
  logic    [    ORDER_W-1:0]                  order_wr_r;
  logic    [      ORDER_W:0]                  order_cnt_r;

  // Read in flight
  logic                                       rsp_due_r;
  logic    [      SRC_W-1:0]                  rsp_src_r;
  logic                                       rsp_sop_r;

  // Output cells
  cell_t                                      out_q_r        [        OUT_DEPTH];
  logic    [      OUT_W-1:0]                  out_cnt_r;
  logic    [      OUT_W-2:0]                  out_rd_r;
  logic    [      OUT_W-2:0]                  out_wr_r;

  logic    [      SRC_W-1:0]                  rr_r;
  logic    [        SRC-1:0]                  ready;
  logic    [        SRC-1:0][CELL_ADDR_W-1:0] addr;
  logic                                       pick_valid;
  logic    [      SRC_W-1:0]                  pick;
  logic                                       pick_rsv;
  logic                                       issue;
  logic                                       out_room;
  logic                                       out_push;
  logic                                       out_pop;
  cell_t                                      out_cell;
  logic                                       rsp_ctx;
  logic    [      IVC_W-1:0]                  rsp_ivc;
  logic    [      IVC_W-1:0]                  pick_ctx;
  logic    [   DW_CNT_W-1:0]                  rsp_dw;

  assign rsp_ctx  = i_rd_rsp_valid && rsp_src_r != SRC_W'(WALKER);
  assign rsp_ivc  = rsp_ctx ? IVC_W'(rsp_src_r) : '0;
  assign pick_ctx = (pick == SRC_W'(WALKER)) ? '0 : IVC_W'(pick);
  assign out_room = (OUT_W + 1)'(out_cnt_r) + (OUT_W + 1)'(rsp_due_r) < (OUT_W + 1)'(OUT_DEPTH);

  // Find the sources that can read a cell this cycle
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic addr_ok;
      logic order_ok;
      addr_ok  = cur_addr_ok_r[c] || (rsp_ctx && rsp_ivc == IVC_W'(c) && !i_rd_eop);
      addr[c]  = cur_addr_ok_r[c] ? cur_addr_r[c] : i_rd_next;
      order_ok = !cur_sop_r[c] || (order_cnt_r != '0 && order_q_r[order_rd_r] == IVC_W'(c));
      ready[c] = cur_valid_r[c] && addr_ok && order_ok && out_room;
    end
    addr[WALKER] = walk_addr_ok_r ? walk_addr_r : i_rd_next;
    ready[WALKER] = walk_valid_r && (walk_addr_ok_r
        || (i_rd_rsp_valid && rsp_src_r == SRC_W'(WALKER) && !i_rd_eop))
        && !(walk_cfg_r && walk_sop_r && loc_valid_r);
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

  // Reserve a P or Cpl cell
  always_comb begin
    pick_rsv   = 1'b0;
    o_crsv_out = '0;
    o_crsv_ivc = '0;
    if (pick != SRC_W'(WALKER)) begin
      o_crsv_out = cur_r[pick_ctx].out;
      o_crsv_ivc = cur_r[pick_ctx].ivc;
      pick_rsv   = !cur_r[pick_ctx].rsvd && !cur_rsv_r[pick_ctx];
    end
    o_crsv_valid = pick_valid && pick_rsv;
  end

  // Read the cell once it is reserved
  always_comb begin
    o_rd_valid = pick_valid && (!pick_rsv || i_crsv_grant);
    o_rd_addr = addr[pick];
    o_rd_skip = pick == SRC_W'(WALKER) && !(walk_cfg_r && walk_sop_r);
    o_rd_free = (pick == SRC_W'(WALKER)) || cur_r[pick_ctx].free;
    issue = o_rd_valid && i_rd_ready;
  end

  // Build the cell of a read answer
  always_comb begin
    // Only the sideband fields of the packet go on the cell
    /* verilator lint_off UNUSEDSIGNAL */
    oq_pkt_t pkt;
    /* verilator lint_on UNUSEDSIGNAL */
    pkt = cur_r[rsp_ivc];
    rsp_dw = rsp_sop_r ? end_dw_count(i_rd_data[31:0]) : cur_dw_r[rsp_ivc];
    out_cell.sop = rsp_sop_r;
    out_cell.eop = i_rd_eop;
    out_cell.ivc = pkt.ivc;
    out_cell.dw_cnt = i_rd_eop ? rsp_dw : DW_CNT_W'(CELL_DWS);
    out_cell.nullify = i_rd_nullify;
    out_cell.sb.dst_port = pkt.dst_port;
    out_cell.sb.src_port = PORT_W'(PORT_ID);
    out_cell.sb.plane = pkt.plane;
    out_cell.sb.rsvd = 1'b1;
    out_cell.sb.cfg_t0 = pkt.cfg_t0;
    out_cell.sb.ack_req = pkt.ack_req;
    out_cell.sb.tag = pkt.tag;
    out_cell.data = i_rd_data;
    out_push = rsp_ctx;
    out_pop = o_cell_valid && i_cell_ready;
  end

  // Contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= '0;
      cur_addr_ok_r <= '0;
      cur_sop_r <= '0;
      cur_rsv_r <= '0;
      wait_cnt_r <= '0;
      wait_rd_r <= '0;
      wait_wr_r <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        logic done;
        logic picked;
        done   = rsp_ctx && rsp_ivc == IVC_W'(c) && i_rd_eop;
        picked = pick_valid && pick == SRC_W'(c);

        // Follow the chain
        if (rsp_ctx && rsp_ivc == IVC_W'(c) && !i_rd_eop) begin
          cur_addr_r[c] <= i_rd_next;
          cur_addr_ok_r[c] <= 1'b1;
        end
        if (rsp_ctx && rsp_ivc == IVC_W'(c) && rsp_sop_r)
          cur_dw_r[c] <= end_dw_count(i_rd_data[31:0]);
        if (picked && pick_rsv && i_crsv_grant) cur_rsv_r[c] <= 1'b1;
        if (picked && issue) begin
          cur_addr_ok_r[c] <= 1'b0;
          cur_sop_r[c] <= 1'b0;
          cur_rsv_r[c] <= 1'b0;
        end

        // Open the next packet, or queue a granted one behind the open packet
        begin
          logic start;
          logic queued;
          logic pop;
          oq_pkt_t head;
          start = i_start_valid && ivc_index(i_start.ivc) == IVC_W'(c);
          queued = wait_cnt_r[c] != '0;
          head = wait_q_r[c][wait_rd_r[c]];
          pop = done && queued;
          if (done) begin
            cur_valid_r[c] <= queued;
            cur_r[c] <= head;
            cur_addr_r[c] <= head.head;
            cur_addr_ok_r[c] <= queued;
            cur_sop_r[c] <= 1'b1;
            cur_rsv_r[c] <= 1'b0;
          end
          if (start && ((cur_valid_r[c] && !done) || queued)) begin
            wait_q_r[c][wait_wr_r[c]] <= i_start;
            wait_wr_r[c] <= (wait_wr_r[c] == WAIT_P_W'(WAIT_DEPTH - 1)) ? '0
                : wait_wr_r[c] + WAIT_P_W'(1);
          end else if (start) begin
            cur_valid_r[c] <= 1'b1;
            cur_r[c] <= i_start;
            cur_addr_r[c] <= i_start.head;
            cur_addr_ok_r[c] <= 1'b1;
            cur_sop_r[c] <= 1'b1;
            cur_rsv_r[c] <= 1'b0;
          end
          if (pop) begin
            wait_rd_r[c] <= (wait_rd_r[c] == WAIT_P_W'(WAIT_DEPTH - 1)) ? '0
                : wait_rd_r[c] + WAIT_P_W'(1);
          end
          wait_cnt_r[c] <= wait_cnt_r[c]
              + WAIT_W'(start && ((cur_valid_r[c] && !done) || queued)) - WAIT_W'(pop);
        end
      end
    end
  end

  // Walker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_addr_ok_r <= 1'b0;
      walk_sop_r <= 1'b0;
      walk_cfg_r <= 1'b0;
      loc_valid_r <= 1'b0;
    end else begin
      if (i_rd_rsp_valid && rsp_src_r == SRC_W'(WALKER)) begin
        if (i_rd_eop) begin
          walk_valid_r <= 1'b0;
        end else begin
          walk_addr_r <= i_rd_next;
          walk_addr_ok_r <= 1'b1;
        end
        if (walk_cfg_r && rsp_sop_r) begin
          loc_valid_r <= 1'b1;
          loc_data_r  <= i_rd_data;
        end
      end
      if (issue && pick == SRC_W'(WALKER)) begin
        walk_addr_ok_r <= 1'b0;
        walk_sop_r <= 1'b0;
      end
      if (o_loc_valid && i_loc_ready) loc_valid_r <= 1'b0;
      if (i_walk_valid) begin
        walk_valid_r <= 1'b1;
        walk_addr_r <= i_walk_head;
        walk_addr_ok_r <= 1'b1;
        walk_sop_r <= 1'b1;
        walk_cfg_r <= i_walk_cfg;
        walk_rel_r <= i_walk_rel;
      end
    end
  end

  // Keep start cells in dispatch order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_rd_r  <= '0;
      order_wr_r  <= '0;
      order_cnt_r <= '0;
    end else begin
      logic push;
      logic pop;
      push = i_start_valid;
      pop  = issue && pick != SRC_W'(WALKER) && cur_sop_r[pick_ctx];
      if (push) begin
        order_q_r[order_wr_r] <= ivc_index(i_start.ivc);
        order_wr_r <= (order_wr_r == ORDER_W'(START_ORDER_DEPTH - 1)) ? '0 : order_wr_r + ORDER_W'(1);
      end
      if (pop) begin
        order_rd_r <= (order_rd_r == ORDER_W'(START_ORDER_DEPTH - 1)) ? '0 : order_rd_r + ORDER_W'(1);
      end
      order_cnt_r <= order_cnt_r + (ORDER_W + 1)'(push) - (ORDER_W + 1)'(pop);
    end
  end

  // Read bookkeeping and rotation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_due_r <= 1'b0;
      rsp_src_r <= '0;
      rsp_sop_r <= 1'b0;
      rr_r <= '0;
    end else begin
      rsp_due_r <= issue;
      if (issue) begin
        rsp_src_r <= pick;
        rsp_sop_r <= (pick == SRC_W'(WALKER)) ? walk_sop_r : cur_sop_r[pick_ctx];
      end
      if (pick_valid) rr_r <= (pick == SRC_W'(SRC - 1)) ? '0 : pick + SRC_W'(1);
    end
  end

  // Output cells
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cnt_r <= '0;
      out_rd_r  <= '0;
      out_wr_r  <= '0;
    end else begin
      if (out_push) begin
        out_q_r[out_wr_r] <= out_cell;
        out_wr_r <= out_wr_r + (OUT_W - 1)'(1);
      end
      if (out_pop) out_rd_r <= out_rd_r + (OUT_W - 1)'(1);
      out_cnt_r <= out_cnt_r + OUT_W'(out_push) - OUT_W'(out_pop);
    end
  end

  // Release a TLP when its last cell is freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid <= 1'b0;
    end else begin
      o_rel_valid <= 1'b0;
      if (i_rd_rsp_valid && i_rd_eop) begin
        if (rsp_src_r == SRC_W'(WALKER)) begin
          o_rel_valid <= 1'b1;
          o_rel <= walk_rel_r;
        end else if (cur_r[rsp_ivc].free) begin
          o_rel_valid <= 1'b1;
          o_rel <= cur_r[rsp_ivc].rel;
        end
      end
    end
  end

  assign o_cell_valid = out_cnt_r != '0;
  assign o_cell = out_q_r[out_rd_r];
  assign o_walk_idle = !walk_valid_r;
  assign o_loc_valid = loc_valid_r;
  assign o_loc_data = loc_data_r;
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_free
    assign o_ivc_room[c] = WAIT_W'(WAIT_DEPTH) - wait_cnt_r[c];
  end

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid == rsp_due_r);
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> wait_cnt_r[ivc_index(
      i_start.ivc
  )] != WAIT_W'(WAIT_DEPTH));
  a_walk_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid |-> !walk_valid_r);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_cnt_r <= (ORDER_W + 1)'(START_ORDER_DEPTH));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r <= OUT_W'(OUT_DEPTH));
  a_rsvd_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid |-> o_cell.sb.rsvd);
  a_read_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && pick != SRC_W'(WALKER)
      |-> cur_r[pick_ctx].rsvd || cur_rsv_r[pick_ctx] || i_crsv_grant);
  a_cell_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
      o_cell
  ));
  a_loc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_valid && !i_loc_ready |=> o_loc_valid && $stable(
      o_loc_data
  ));
`endif

endmodule
