// Ordering queues of one ingress port

module bpsw_ordq
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
  import bpsw_ordq_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    parameter int NUM_PLANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    // Every port's fields; only the TC-to-VC maps are used, by broadcast copies
    /* verilator lint_off UNUSEDSIGNAL */
    input port_cfg_t [MAX_PORTS-1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Route requests of this port, for the TC of each enqueued TLP
    input logic            i_route_valid,
    input logic [TC_W-1:0] i_route_tc,

    // Enqueue from rx
    input logic  i_enq_valid,
    input logic  i_enq_vc,
    input desc_t i_enq_desc,

    // Release to rx
    output logic o_rel_valid,
    output rel_t o_rel,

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

    // Leaf input
    output logic                                                      o_cell_valid,
    output cell_t                                                     o_cell,
    input  logic                                                      i_cell_rsp_valid,
    input  logic                                                      i_cell_rsp_grant,
    input  logic       [                 NUM_IVCS-1:0]                i_lane_open,
    input  logic       [                 NUM_IVCS-1:0][FAB_CRD_W-1:0] i_lane_crd,
    input  fab_start_t [PORTS_PER_LEAF+NUM_PLANES-1:0][ NUM_IVCS-1:0] i_start_stat,

    // Plane selection
    output logic    o_ps_req_valid,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    input  ps_rsp_t i_ps_rsp,


    // Configuration requests
    output logic                  o_loc_valid,
    output logic [    CELL_W-1:0] o_loc_data,
    output logic [LINK_GEN_W-1:0] o_loc_link_gen,
    input  logic                  i_loc_ready
);

  logic start_valid;
  rdp_pkt_t start;
  logic [DESC_IDX_W-1:0] start_desc;
  logic [DESC_IDX_W-1:0] desc_idx;
  buf_ptr_t desc_head;
  logic [CELL_CNT_W-1:0] desc_cells;
  logic [DESC_IDX_W-1:0] show_desc;
  logic show_cfg_t0;
  logic show_inj;
  logic [LINK_GEN_W-1:0] show_link_gen;
  logic [DESC_IDX_W-1:0] rsp_desc;
  logic rsp_vc;
  logic rsp_inj;
  logic free_valid;
  logic [DESC_IDX_W-1:0] free_desc;
  logic bcast_free_valid;
  logic [DESC_IDX_W-1:0] bcast_free_desc;
  logic [NUM_IVCS-1:0][RDP_ROOM_W-1:0] ivc_room;
  logic [NUM_IVCS-1:0] ivc_full;
  logic walk_valid;
  buf_ptr_t walk_head;
  logic [CELL_CNT_W-1:0] walk_cells;
  logic walk_cfg;
  rel_t walk_rel;
  logic [LINK_GEN_W-1:0] walk_link_gen;
  logic walk_idle;
  logic walk_cfg_ok;
  logic bcast_idle;
  logic [ROUTE_LAT-1:0] route_valid_r;
  logic [ROUTE_LAT-1:0][TC_W-1:0] route_tc_r;

  // Delay each route request's TC to the enqueue, which rx makes in the
  // cycle that the route answer arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_valid_r <= '0;
    end else begin
      route_valid_r <= {route_valid_r[ROUTE_LAT-2:0], i_route_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    route_tc_r <= {route_tc_r[ROUTE_LAT-2:0], i_route_tc};
  end

  bpsw_ordq_sched #(
      .PORT_ID       (PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enq_valid       (i_enq_valid),
      .i_enq_vc          (i_enq_vc),
      .i_enq_desc        (i_enq_desc),
      .i_enq_tc          (route_tc_r[ROUTE_LAT-1]),
      .o_ps_req_valid    (o_ps_req_valid),
      .o_ps_req          (o_ps_req),
      .i_ps_rsp_valid    (i_ps_rsp_valid),
      .i_ps_rsp          (i_ps_rsp),
      .o_start_valid     (start_valid),
      .o_start           (start),
      .o_start_desc      (start_desc),
      .i_ivc_room        (ivc_room),
      .i_ivc_full        (ivc_full),
      .i_desc_idx        (desc_idx),
      .o_desc_head       (desc_head),
      .o_desc_cells      (desc_cells),
      .i_show_desc       (show_desc),
      .o_show_cfg_t0     (show_cfg_t0),
      .o_show_inj        (show_inj),
      .o_show_link_gen   (show_link_gen),
      .i_rsp_desc        (rsp_desc),
      .o_rsp_vc          (rsp_vc),
      .o_rsp_inj         (rsp_inj),
      .i_free_valid      (free_valid),
      .i_free_desc       (free_desc),
      .i_bcast_free_valid(bcast_free_valid),
      .i_bcast_free_desc (bcast_free_desc),
      .o_walk_valid      (walk_valid),
      .o_walk_head       (walk_head),
      .o_walk_cells      (walk_cells),
      .o_walk_cfg        (walk_cfg),
      .o_walk_rel        (walk_rel),
      .o_walk_link_gen   (walk_link_gen),
      .i_walk_idle       (walk_idle),
      .i_walk_cfg_ok     (walk_cfg_ok),
      .i_bcast_idle      (bcast_idle)
  );

  bpsw_ordq_rdp #(
      .PORT_ID       (PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF),
      .NUM_PLANES    (NUM_PLANES)
  ) u_rdp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start_valid     (start_valid),
      .i_start           (start),
      .i_start_desc      (start_desc),
      .o_ivc_room        (ivc_room),
      .o_ivc_full        (ivc_full),
      .o_desc_idx        (desc_idx),
      .i_desc_head       (desc_head),
      .i_desc_cells      (desc_cells),
      .o_show_desc       (show_desc),
      .i_show_cfg_t0     (show_cfg_t0),
      .i_show_inj        (show_inj),
      .i_show_link_gen   (show_link_gen),
      .o_rsp_desc        (rsp_desc),
      .i_rsp_vc          (rsp_vc),
      .i_rsp_inj         (rsp_inj),
      .o_free_valid      (free_valid),
      .o_free_desc       (free_desc),
      .o_bcast_free_valid(bcast_free_valid),
      .o_bcast_free_desc (bcast_free_desc),
      .i_walk_valid      (walk_valid),
      .i_walk_head       (walk_head),
      .i_walk_cells      (walk_cells),
      .i_walk_cfg        (walk_cfg),
      .i_walk_rel        (walk_rel),
      .i_walk_link_gen   (walk_link_gen),
      .o_walk_idle       (walk_idle),
      .o_walk_cfg_ok     (walk_cfg_ok),
      .o_bcast_idle      (bcast_idle),
      .o_rd_valid        (o_rd_valid),
      .o_rd_ptr          (o_rd_ptr),
      .o_rd_skip         (o_rd_skip),
      .i_rd_ready        (i_rd_ready),
      .i_rd_link         (i_rd_link),
      .i_rd_rsp_valid    (i_rd_rsp_valid),
      .i_rd_data         (i_rd_data),
      .i_rd_nullify      (i_rd_nullify),
      .o_done_valid      (o_done_valid),
      .o_done_ptr        (o_done_ptr),
      .o_cell_valid      (o_cell_valid),
      .o_cell            (o_cell),
      .i_cell_rsp_valid  (i_cell_rsp_valid),
      .i_cell_rsp_grant  (i_cell_rsp_grant),
      .i_lane_open       (i_lane_open),
      .i_lane_crd        (i_lane_crd),
      .i_start_stat      (i_start_stat),
      .o_loc_valid       (o_loc_valid),
      .o_loc_data        (o_loc_data),
      .o_loc_link_gen    (o_loc_link_gen),
      .i_loc_ready       (i_loc_ready),
      .o_rel_valid       (o_rel_valid),
      .o_rel             (o_rel)
  );

`ifndef SYNTHESIS
  // Every stored TLP is released once
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][AHEAD_W-1:0] stored_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          stored_r[v][c] <= stored_r[v][c]
              + AHEAD_W'(i_enq_valid && i_enq_vc == 1'(v) && int'(i_enq_desc.cls) == c)
              - AHEAD_W'(o_rel_valid && o_rel.vc == 1'(v) && int'(o_rel.cls) == c);
        end
      end
    end
  end
  a_route_before_enqueue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid && !i_enq_desc.inj |-> route_valid_r[ROUTE_LAT-1]);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid |-> stored_r[o_rel.vc][o_rel.cls] != '0);
`endif

endmodule
