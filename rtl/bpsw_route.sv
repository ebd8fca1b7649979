// Baffin-PSW routing

module bpsw_route
  import bpsw_pkg::*;
#(
    parameter int LEAF_ID = 0,
    parameter int PORTS_PER_LEAF = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  port_cfg_t  [     MAX_PORTS-1:0] i_cfg,
    input  logic       [PORTS_PER_LEAF-1:0] i_req_valid,
    input  route_req_t [PORTS_PER_LEAF-1:0] i_req,
    output logic       [PORTS_PER_LEAF-1:0] o_rsp_valid,
    output route_rsp_t [PORTS_PER_LEAF-1:0] o_rsp
);

  // One lane per local port
  for (genvar lane = 0; lane < PORTS_PER_LEAF; lane++) begin : g_lane
    bpsw_route_lane #(
        .PORT_ID       (LEAF_ID * PORTS_PER_LEAF + lane),
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg      (i_cfg),
        .i_req_valid(i_req_valid[lane]),
        .i_req      (i_req[lane]),
        .o_rsp_valid(o_rsp_valid[lane]),
        .o_rsp      (o_rsp[lane])
    );
  end

`ifndef SYNTHESIS
  // Response exactly ROUTE_LAT cycles after each request
  for (genvar lane = 0; lane < PORTS_PER_LEAF; lane++) begin : g_sva
    a_rsp_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[lane] |-> ##ROUTE_LAT o_rsp_valid[lane]);
    a_rsp_only_for_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[lane] |-> $past(
        i_req_valid[lane], ROUTE_LAT
    ));
  end
`endif

endmodule
