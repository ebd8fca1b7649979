// Baffin-PSW switch top level

module bpsw_top
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF,
    localparam int PPL = PORTS_PER_LEAF,
    localparam int LEAF_OUTS = PORTS_PER_LEAF + NUM_PLANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_PORTS-1:0]               i_rx_valid,
    input logic [NUM_PORTS-1:0]               i_rx_sop,
    input logic [NUM_PORTS-1:0]               i_rx_eop,
    input logic [NUM_PORTS-1:0][  CELL_W-1:0] i_rx_data,
    input logic [NUM_PORTS-1:0][DW_CNT_W-1:0] i_rx_dw_cnt,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] o_fc_hdr,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] o_fc_data,

    output logic [NUM_PORTS-1:0]               o_tx_valid,
    output logic [NUM_PORTS-1:0]               o_tx_sop,
    output logic [NUM_PORTS-1:0]               o_tx_eop,
    output logic [NUM_PORTS-1:0]               o_tx_nullify,
    output logic [NUM_PORTS-1:0][  CELL_W-1:0] o_tx_data,
    output logic [NUM_PORTS-1:0][DW_CNT_W-1:0] o_tx_dw_cnt,
    input  logic [NUM_PORTS-1:0]               i_tx_ready,

    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] i_pc_hdr,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] i_pc_data,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_hdr_inf,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_data_inf,

    input logic [NUM_PORTS-1:0] i_link_up
);

  // Configuration fields of every port
  port_cfg_t [MAX_PORTS-1:0] port_cfg;
  logic [MAX_PORTS-1:0][15:0] func_id;
  logic [MAX_PORTS-1:0] link_up_all;
  logic [MAX_PORTS-1:0] contained_all;
  logic [MAX_PORTS-1:0] irq_all;
  logic [NUM_PORTS-1:0] contained;
  logic [NUM_PORTS-1:0] irq_port;

  // Receive side of each port
  logic [NUM_PORTS-1:0] inj_valid;
  inj_t [NUM_PORTS-1:0] inj;
  logic [NUM_PORTS-1:0] inj_ready;
  logic [NUM_PORTS-1:0] route_req_valid;
  route_req_t [NUM_PORTS-1:0] route_req;
  logic [NUM_PORTS-1:0] route_rsp_valid;
  route_rsp_t [NUM_PORTS-1:0] route_rsp;
  logic [NUM_PORTS-1:0] wr_valid;
  logic [NUM_PORTS-1:0] wr_sop;
  logic [NUM_PORTS-1:0] wr_eop;
  logic [NUM_PORTS-1:0] wr_nullify;
  logic [NUM_PORTS-1:0][CELL_W-1:0] wr_data;
  logic [NUM_PORTS-1:0] wr_head_valid;
  buf_ptr_t [NUM_PORTS-1:0] wr_head;
  logic [NUM_PORTS-1:0] enq_valid;
  logic [NUM_PORTS-1:0] enq_vc;
  desc_t [NUM_PORTS-1:0] enq_desc;
  logic [NUM_PORTS-1:0] rel_valid;
  rel_t [NUM_PORTS-1:0] rel;

  // Error events and containment handshakes
  logic [NUM_PORTS-1:0] rx_err_valid;
  err_ev_t [NUM_PORTS-1:0] rx_err;
  logic [NUM_PORTS-1:0] tx_err_valid;
  err_ev_t [NUM_PORTS-1:0] tx_err;
  logic [NUM_PORTS-1:0] ur_done;
  logic [NUM_PORTS-1:0] drain_ready;

  // Buffer read ports
  logic [NUM_PORTS-1:0] rd_valid;
  buf_ptr_t [NUM_PORTS-1:0] rd_ptr;
  logic [NUM_PORTS-1:0] rd_skip;
  logic [NUM_PORTS-1:0] rd_ready;
  logic [NUM_PORTS-1:0][UNIT_W-1:0] rd_link;
  logic [NUM_PORTS-1:0] rd_rsp_valid;
  logic [NUM_PORTS-1:0][CELL_W-1:0] rd_data;
  logic [NUM_PORTS-1:0] rd_nullify;
  logic [NUM_PORTS-1:0] done_valid;
  buf_ptr_t [NUM_PORTS-1:0] done_ptr;

  // Read-port cells into the leaf and their answers
  logic [NUM_PORTS-1:0] rp_valid;
  cell_t [NUM_PORTS-1:0] rp_cell;
  logic [NUM_PORTS-1:0] rp_rsp_valid;
  logic [NUM_PORTS-1:0] rp_rsp_grant;
  logic [NUM_PORTS-1:0][NUM_IVCS-1:0] rp_open;
  logic [NUM_PORTS-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] rp_crd;

  // Plane selection and acks
  logic [NUM_PORTS-1:0] ps_req_valid;
  ps_req_t [NUM_PORTS-1:0] ps_req;
  logic [NUM_PORTS-1:0] ps_rsp_valid;
  ps_rsp_t [NUM_PORTS-1:0] ps_rsp;
  logic [NUM_PORTS-1:0] loc_ack_valid;
  ack_t [NUM_PORTS-1:0] loc_ack;
  logic [NUM_PORTS-1:0] ack_valid;
  ack_t [NUM_PORTS-1:0] ack;

  // Egress credit requests, indexed [source leaf][destination leaf], and grants by egress port
  logic [NUM_LEAVES-1:0][NUM_LEAVES-1:0] ecr_valid;
  ecr_req_t [NUM_LEAVES-1:0][NUM_LEAVES-1:0] ecr;
  logic [NUM_PORTS-1:0] ecg_valid;
  ecr_grant_t [NUM_PORTS-1:0] ecg;

  // Configuration requests, carried by port 0 only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] loc_valid;
  logic [NUM_PORTS-1:0][CELL_W-1:0] loc_data;
  logic [NUM_PORTS-1:0][LINK_GEN_W-1:0] loc_link_gen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] loc_ready;

  // Tx lanes
  logic [NUM_PORTS-1:0][TX_LANES-1:0] lane_valid;
  cell_t [NUM_PORTS-1:0][TX_LANES-1:0] lane_cell;
  logic [NUM_PORTS-1:0][TX_LANES-1:0] lane_crd;

  // Leaf and plane links, indexed [leaf][plane]
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0] up_valid;
  cell_t [NUM_LEAVES-1:0][NUM_PLANES-1:0] up_cell;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0][NUM_IVCS-1:0] up_crd;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0] dn_valid;
  cell_t [NUM_LEAVES-1:0][NUM_PLANES-1:0] dn_cell;
  logic [NUM_LEAVES-1:0][NUM_PLANES-1:0][NUM_IVCS-1:0] dn_crd;

  // Error register access from the configuration space
  logic reg_valid;
  bpsw_cfg_pkg::vsec_req_t reg_req;
  logic [NUM_LEAVES-1:0][31:0] reg_rdata;

  // Configuration completions, injected through leaf 0
  logic cfg_inj_valid;
  inj_t cfg_inj;
  logic cfg_inj_ready;

  // Message gather between the error units
  logic [NUM_LEAVES-1:0][bpsw_cfg_pkg::NUM_INTX-1:0] intx_lines;
  logic [NUM_LEAVES-1:0] pme_acked;
  logic [NUM_LEAVES-1:0] pme_done;
  logic pme_open;
  logic pme_clear;

  // Widen per-port status to the full port range
  always_comb begin
    link_up_all = '0;
    contained_all = '0;
    irq_all = '0;
    link_up_all[NUM_PORTS-1:0] = i_link_up;
    contained_all[NUM_PORTS-1:0] = contained;
    irq_all[NUM_PORTS-1:0] = irq_port;
  end

  // Configuration space
  bpsw_cfg #(
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (loc_valid[0]),
      .i_req_data    (loc_data[0]),
      .i_req_link_gen(loc_link_gen[0]),
      .o_req_ready   (loc_ready[0]),
      .o_inj_valid   (cfg_inj_valid),
      .o_inj         (cfg_inj),
      .i_inj_ready   (cfg_inj_ready),
      .o_cfg         (port_cfg),
      .i_link_up     (link_up_all),
      .i_contained   (contained_all),
      .o_func_id     (func_id),
      .o_reg_valid   (reg_valid),
      .o_reg_req     (reg_req),
      .i_reg_rdata   (reg_rdata)
  );

  // Hold the configuration input of every other port
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_loc_sink
    assign loc_ready[p] = 1'b0;
  end

  // Planes
  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane
    logic [NUM_LEAVES-1:0] in_valid;
    cell_t [NUM_LEAVES-1:0] in_cell;
    logic [NUM_LEAVES-1:0][NUM_IVCS-1:0] in_crd;
    logic [NUM_LEAVES-1:0] out_valid;
    cell_t [NUM_LEAVES-1:0] out_cell;
    logic [NUM_LEAVES-1:0][NUM_IVCS-1:0] out_crd;

    for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_link
      assign in_valid[l] = up_valid[l][k];
      assign in_cell[l] = up_cell[l][k];
      assign up_crd[l][k] = in_crd[l];
      assign dn_valid[l][k] = out_valid[l];
      assign dn_cell[l][k] = out_cell[l];
      assign out_crd[l] = dn_crd[l][k];
    end

    bpsw_spine #(
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_spine (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid),
        .i_cell (in_cell),
        .o_crd  (in_crd),
        .o_valid(out_valid),
        .o_cell (out_cell),
        .i_crd  (out_crd)
    );
  end

  // Leaves
  for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_leaf
    localparam int BASE = l * PPL;

    fab_start_t [LEAF_OUTS-1:0][NUM_IVCS-1:0] start_stat;
    logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
    logic [NUM_PLANES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
    logic leaf_cfg_inj_valid;
    // Configuration injection and the message gather state exist at leaf 0 only
    /* verilator lint_off UNUSEDSIGNAL */
    logic leaf_cfg_inj_ready;
    logic leaf_pme_open;
    logic leaf_pme_clear;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PPL-1:0][UNIT_W:0] units_used;
    logic [NUM_LEAVES-1:0] ecr_in_valid;
    ecr_req_t [NUM_LEAVES-1:0] ecr_in;

    // Take every leaf's request channel toward this leaf
    for (genvar s = 0; s < NUM_LEAVES; s++) begin : g_ecr_in
      assign ecr_in_valid[s] = ecr_valid[s][l];
      assign ecr_in[s] = ecr[s][l];
    end

    bpsw_route #(
        .LEAF_ID       (l),
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_route (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (port_cfg),
        .i_req_valid(route_req_valid[BASE+:PPL]),
        .i_req      (route_req[BASE+:PPL]),
        .o_rsp_valid(route_rsp_valid[BASE+:PPL]),
        .o_rsp      (route_rsp[BASE+:PPL])
    );

    bpsw_buf #(
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_buf (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wr_valid     (wr_valid[BASE+:PPL]),
        .i_wr_sop       (wr_sop[BASE+:PPL]),
        .i_wr_eop       (wr_eop[BASE+:PPL]),
        .i_wr_nullify   (wr_nullify[BASE+:PPL]),
        .i_wr_data      (wr_data[BASE+:PPL]),
        .o_wr_head_valid(wr_head_valid[BASE+:PPL]),
        .o_wr_head      (wr_head[BASE+:PPL]),
        .i_rd_valid     (rd_valid[BASE+:PPL]),
        .i_rd_ptr       (rd_ptr[BASE+:PPL]),
        .i_rd_skip      (rd_skip[BASE+:PPL]),
        .o_rd_ready     (rd_ready[BASE+:PPL]),
        .o_rd_link      (rd_link[BASE+:PPL]),
        .o_rd_rsp_valid (rd_rsp_valid[BASE+:PPL]),
        .o_rd_data      (rd_data[BASE+:PPL]),
        .o_rd_nullify   (rd_nullify[BASE+:PPL]),
        .i_done_valid   (done_valid[BASE+:PPL]),
        .i_done_ptr     (done_ptr[BASE+:PPL]),
        .o_units_used   (units_used)
    );

    bpsw_plsel #(
        .LEAF_ID       (l),
        .PORTS_PER_LEAF(PORTS_PER_LEAF),
        .NUM_PLANES    (NUM_PLANES)
    ) u_plsel (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_req_valid    (ps_req_valid[BASE+:PPL]),
        .i_req          (ps_req[BASE+:PPL]),
        .o_rsp_valid    (ps_rsp_valid[BASE+:PPL]),
        .o_rsp          (ps_rsp[BASE+:PPL]),
        .i_ack_valid    (ack_valid),
        .i_ack          (ack),
        .i_loc_ack_valid(loc_ack_valid[BASE+:PPL]),
        .i_loc_ack      (loc_ack[BASE+:PPL]),
        .o_ecr_valid    (ecr_valid[l]),
        .o_ecr          (ecr[l]),
        .i_ecg_valid    (ecg_valid),
        .i_ecg          (ecg),
        .i_tx_crd_avail (tx_crd_avail),
        .i_up_crd_avail (up_crd_avail),
        .i_up_valid     (up_valid[l]),
        .i_up_cell      (up_cell[l])
    );

    bpsw_leaf #(
        .LEAF_ID       (l),
        .PORTS_PER_LEAF(PORTS_PER_LEAF),
        .NUM_PLANES    (NUM_PLANES)
    ) u_leaf (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rp_valid     (rp_valid[BASE+:PPL]),
        .i_rp_cell      (rp_cell[BASE+:PPL]),
        .o_rp_rsp_valid (rp_rsp_valid[BASE+:PPL]),
        .o_rp_rsp_grant (rp_rsp_grant[BASE+:PPL]),
        .o_rp_open      (rp_open[BASE+:PPL]),
        .o_rp_crd       (rp_crd[BASE+:PPL]),
        .o_start        (start_stat),
        .o_loc_ack_valid(loc_ack_valid[BASE+:PPL]),
        .o_loc_ack      (loc_ack[BASE+:PPL]),
        .o_tx_crd_avail (tx_crd_avail),
        .o_up_crd_avail (up_crd_avail),
        .o_up_valid     (up_valid[l]),
        .o_up_cell      (up_cell[l]),
        .i_up_crd       (up_crd[l]),
        .i_dn_valid     (dn_valid[l]),
        .i_dn_cell      (dn_cell[l]),
        .o_dn_crd       (dn_crd[l]),
        .o_tx_valid     (lane_valid[BASE+:PPL]),
        .o_tx_cell      (lane_cell[BASE+:PPL]),
        .i_tx_crd       (lane_crd[BASE+:PPL])
    );

    // Pass configuration completions and MSI to leaf 0 only, and take the gather state from it
    assign leaf_cfg_inj_valid = (l == 0) ? cfg_inj_valid : 1'b0;
    if (l == 0) begin : g_leaf0
      assign cfg_inj_ready = leaf_cfg_inj_ready;
      assign pme_open = leaf_pme_open;
      assign pme_clear = leaf_pme_clear;
    end

    bpsw_err #(
        .LEAF_ID       (l),
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_err (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rx_err_valid (rx_err_valid[BASE+:PPL]),
        .i_rx_err       (rx_err[BASE+:PPL]),
        .i_tx_err_valid (tx_err_valid[BASE+:PPL]),
        .i_tx_err       (tx_err[BASE+:PPL]),
        .o_inj_valid    (inj_valid[BASE+:PPL]),
        .o_inj          (inj[BASE+:PPL]),
        .i_inj_ready    (inj_ready[BASE+:PPL]),
        .i_cfg_inj_valid(leaf_cfg_inj_valid),
        .i_cfg_inj      (cfg_inj),
        .o_cfg_inj_ready(leaf_cfg_inj_ready),
        .i_cfg          (port_cfg),
        .i_func_id      (func_id),
        .i_reg_valid    (reg_valid),
        .i_reg_req      (reg_req),
        .o_reg_rdata    (reg_rdata[l]),
        .o_irq_port     (irq_port[BASE+:PPL]),
        .i_irq_port     (irq_all),
        .o_contained    (contained[BASE+:PPL]),
        .o_ur_done      (ur_done[BASE+:PPL]),
        .o_drain_ready  (drain_ready[BASE+:PPL]),
        .o_intx_lines   (intx_lines[l]),
        .i_intx_lines   (intx_lines),
        .o_pme_acked    (pme_acked[l]),
        .o_pme_done     (pme_done[l]),
        .i_pme_acked    (pme_acked),
        .i_pme_done     (pme_done),
        .o_pme_open     (leaf_pme_open),
        .o_pme_clear    (leaf_pme_clear),
        .i_pme_open     (pme_open),
        .i_pme_clear    (pme_clear)
    );

    // Ports of this leaf
    for (genvar i = 0; i < PPL; i++) begin : g_port
      localparam int P = BASE + i;

      bpsw_rx #(
          .PORT_ID       (P),
          .PORTS_PER_LEAF(PORTS_PER_LEAF)
      ) u_rx (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_cfg          (port_cfg[P]),
          .i_rx_valid     (i_rx_valid[P]),
          .i_rx_sop       (i_rx_sop[P]),
          .i_rx_eop       (i_rx_eop[P]),
          .i_rx_data      (i_rx_data[P]),
          .i_rx_dw_cnt    (i_rx_dw_cnt[P]),
          .i_link_up      (i_link_up[P]),
          .o_fc_hdr       (o_fc_hdr[P]),
          .o_fc_data      (o_fc_data[P]),
          .i_inj_valid    (inj_valid[P]),
          .i_inj          (inj[P]),
          .o_inj_ready    (inj_ready[P]),
          .o_route_valid  (route_req_valid[P]),
          .o_route_req    (route_req[P]),
          .i_route_valid  (route_rsp_valid[P]),
          .i_route_rsp    (route_rsp[P]),
          .o_wr_valid     (wr_valid[P]),
          .o_wr_sop       (wr_sop[P]),
          .o_wr_eop       (wr_eop[P]),
          .o_wr_nullify   (wr_nullify[P]),
          .o_wr_data      (wr_data[P]),
          .i_wr_head_valid(wr_head_valid[P]),
          .i_wr_head      (wr_head[P]),
          .i_buf_units    (units_used[i]),
          .o_enq_valid    (enq_valid[P]),
          .o_enq_vc       (enq_vc[P]),
          .o_enq_desc     (enq_desc[P]),
          .i_rel_valid    (rel_valid[P]),
          .i_rel          (rel[P]),
          .i_ur_done      (ur_done[P]),
          .o_err_valid    (rx_err_valid[P]),
          .o_err          (rx_err[P])
      );

      bpsw_ordq #(
          .PORT_ID       (P),
          .PORTS_PER_LEAF(PORTS_PER_LEAF),
          .NUM_PLANES    (NUM_PLANES)
      ) u_ordq (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_cfg           (port_cfg),
          .i_route_valid   (route_req_valid[P]),
          .i_route_tc      (route_req[P].tc),
          .i_enq_valid     (enq_valid[P]),
          .i_enq_vc        (enq_vc[P]),
          .i_enq_desc      (enq_desc[P]),
          .o_rel_valid     (rel_valid[P]),
          .o_rel           (rel[P]),
          .o_rd_valid      (rd_valid[P]),
          .o_rd_ptr        (rd_ptr[P]),
          .o_rd_skip       (rd_skip[P]),
          .i_rd_ready      (rd_ready[P]),
          .i_rd_link       (rd_link[P]),
          .i_rd_rsp_valid  (rd_rsp_valid[P]),
          .i_rd_data       (rd_data[P]),
          .i_rd_nullify    (rd_nullify[P]),
          .o_done_valid    (done_valid[P]),
          .o_done_ptr      (done_ptr[P]),
          .o_cell_valid    (rp_valid[P]),
          .o_cell          (rp_cell[P]),
          .i_cell_rsp_valid(rp_rsp_valid[P]),
          .i_cell_rsp_grant(rp_rsp_grant[P]),
          .i_lane_open     (rp_open[P]),
          .i_lane_crd      (rp_crd[P]),
          .i_start_stat    (start_stat),
          .o_ps_req_valid  (ps_req_valid[P]),
          .o_ps_req        (ps_req[P]),
          .i_ps_rsp_valid  (ps_rsp_valid[P]),
          .i_ps_rsp        (ps_rsp[P]),
          .o_loc_valid     (loc_valid[P]),
          .o_loc_data      (loc_data[P]),
          .o_loc_link_gen  (loc_link_gen[P]),
          .i_loc_ready     (loc_ready[P])
      );

      bpsw_tx #(
          .PORT_ID       (P),
          .PORTS_PER_LEAF(PORTS_PER_LEAF)
      ) u_tx (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_cfg        (port_cfg[P]),
          .i_valid      (lane_valid[P]),
          .i_cell       (lane_cell[P]),
          .o_crd        (lane_crd[P]),
          .o_ack_valid  (ack_valid[P]),
          .o_ack        (ack[P]),
          .i_ecr_valid  (ecr_in_valid),
          .i_ecr        (ecr_in),
          .o_ecg_valid  (ecg_valid[P]),
          .o_ecg        (ecg[P]),
          .o_tx_valid   (o_tx_valid[P]),
          .o_tx_sop     (o_tx_sop[P]),
          .o_tx_eop     (o_tx_eop[P]),
          .o_tx_nullify (o_tx_nullify[P]),
          .o_tx_data    (o_tx_data[P]),
          .o_tx_dw_cnt  (o_tx_dw_cnt[P]),
          .i_tx_ready   (i_tx_ready[P]),
          .i_pc_hdr     (i_pc_hdr[P]),
          .i_pc_data    (i_pc_data[P]),
          .i_pc_hdr_inf (i_pc_hdr_inf[P]),
          .i_pc_data_inf(i_pc_data_inf[P]),
          .i_link_up    (i_link_up[P]),
          .i_drain_ready(drain_ready[P]),
          .o_err_valid  (tx_err_valid[P]),
          .o_err        (tx_err[P])
      );
    end
  end

endmodule
