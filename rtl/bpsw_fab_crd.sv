// Fabric link credit counters

module bpsw_fab_crd
  import bpsw_pkg::*;
#(
    parameter int REL_W = 5
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [NUM_IVCS-1:0]                i_send,
    input  logic [NUM_IVCS-1:0]                i_ret,
    input  logic [NUM_IVCS-1:0][          1:0] i_rsv_add,
    input  logic [NUM_IVCS-1:0]                i_rsv_use,
    input  logic [NUM_IVCS-1:0][    REL_W-1:0] i_rsv_rel,
    output logic [NUM_IVCS-1:0]                o_can_send,
    output logic [NUM_IVCS-1:0][FAB_CRD_W-1:0] o_avail
);

  localparam int SHARED_CELLS = FAB_BUF_CELLS - NUM_IVCS;
  localparam int CALC_W = REL_W + 2;

  // Cells taken from the receiver per VC, in flight or reserved
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] taken_r;
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] taken_nxt;
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] rsv_r;
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] rsv_nxt;
  logic [ NUM_IVCS-1:0][   CALC_W-1:0] taken_add;
  logic [ NUM_IVCS-1:0][   CALC_W-1:0] taken_sub;
  logic [ NUM_IVCS-1:0][   CALC_W-1:0] rsv_add;
  logic [ NUM_IVCS-1:0][   CALC_W-1:0] rsv_sub;
  logic [FAB_CRD_W-1:0]                shared_r;
  logic [FAB_CRD_W-1:0]                shared_nxt;

  // Count cells in and out per VC
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      taken_add[v] = CALC_W'(taken_r[v]) + CALC_W'(i_send[v]) + CALC_W'(i_rsv_add[v]);
      taken_sub[v] = CALC_W'(i_ret[v]) + CALC_W'(i_rsv_rel[v]);
      rsv_add[v]   = CALC_W'(rsv_r[v]) + CALC_W'(i_rsv_add[v]);
      rsv_sub[v]   = CALC_W'(i_rsv_use[v]) + CALC_W'(i_rsv_rel[v]);
      taken_nxt[v] = FAB_CRD_W'(taken_add[v] - taken_sub[v]);
      rsv_nxt[v]   = FAB_CRD_W'(rsv_add[v] - rsv_sub[v]);
    end
  end

  // Count shared cells, every VC beyond its own reserved one
  always_comb begin
    shared_nxt = '0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (taken_nxt[v] != '0) begin
        shared_nxt = shared_nxt + taken_nxt[v] - FAB_CRD_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r  <= '0;
      rsv_r    <= '0;
      shared_r <= '0;
    end else begin
      taken_r  <= taken_nxt;
      rsv_r    <= rsv_nxt;
      shared_r <= shared_nxt;
    end
  end

  // Offer credit from registered state
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      logic [FAB_CRD_W-1:0] vc_room;
      logic [FAB_CRD_W-1:0] pool_room;
      vc_room = FAB_CRD_W'(FAB_VC_MAX) - taken_r[v];
      pool_room = FAB_CRD_W'(SHARED_CELLS) - shared_r + FAB_CRD_W'(taken_r[v] == '0);
      o_can_send[v] = (taken_r[v] < FAB_CRD_W'(FAB_VC_MAX))
          && ((taken_r[v] == '0) || (shared_r < FAB_CRD_W'(SHARED_CELLS)));
      o_avail[v] = (vc_room < pool_room) ? vc_room : pool_room;
    end
  end

`ifndef SYNTHESIS
  a_one_cell_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_send | i_rsv_use));
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= FAB_CRD_W'(SHARED_CELLS));
  for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc_check
    a_send_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send[v] |-> o_can_send[v]);
    a_taken_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_add[v] >= taken_sub[v]);
    a_reserved_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_add[v] >= rsv_sub[v]);
    a_taken_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r[v] <= FAB_CRD_W'(FAB_VC_MAX));
    a_reserved_within_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_r[v] <= taken_r[v]);
  end
`endif

endmodule
