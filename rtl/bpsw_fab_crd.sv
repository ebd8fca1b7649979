// Fabric link credit counters

module bpsw_fab_crd
  import bpsw_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [NUM_IVCS-1:0]                i_send,
    input  logic                               i_send_sop,
    input  logic [NUM_IVCS-1:0]                i_ret,
    output logic [NUM_IVCS-1:0]                o_can_send,
    output logic [NUM_IVCS-1:0]                o_can_start,
    output logic [NUM_IVCS-1:0]                o_start_pub,
    output logic [NUM_IVCS-1:0][FAB_CRD_W-1:0] o_avail
);

  localparam int SHARED_CELLS = FAB_BUF_CELLS - NUM_IVCS;

  // Cells held at the receiver per VC, and cells beyond each VC's reserved one
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] taken_r;
  logic [ NUM_IVCS-1:0]                shared_up;
  logic [ NUM_IVCS-1:0]                shared_down;
  logic [FAB_CRD_W-1:0]                shared_r;
  logic [FAB_CRD_W-1:0]                shared_nxt;

  // Returns still due per VC before its last start has left the receiver, which keeps
  // one sideband entry per VC. The receiver frees cells of a VC in order, so the count
  // falls with every return of that VC.
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] start_due_r;

  // Count shared cells as they change rather than summing every VC
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      shared_up[v]   = i_send[v] && !i_ret[v] && (taken_r[v] != '0);
      shared_down[v] = i_ret[v] && !i_send[v] && (taken_r[v] > FAB_CRD_W'(1));
    end
  end

  // Step the pool by one at most. A link carries one cell and one return a cycle, so the
  // late send selects a precomputed count instead of entering an adder chain.
  always_comb begin
    case ({
      shared_up != '0, shared_down != '0
    })
      2'b10:   shared_nxt = shared_r + FAB_CRD_W'(1);
      2'b01:   shared_nxt = shared_r - FAB_CRD_W'(1);
      default: shared_nxt = shared_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r     <= '0;
      shared_r    <= '0;
      start_due_r <= '0;
    end else begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [FAB_CRD_W-1:0] kept;
        kept = taken_r[v] - FAB_CRD_W'(i_ret[v]);
        taken_r[v] <= kept + FAB_CRD_W'(i_send[v]);
        if (i_send[v] && i_send_sop) begin
          start_due_r[v] <= kept + FAB_CRD_W'(1);
        end else if (i_ret[v] && (start_due_r[v] != '0)) begin
          start_due_r[v] <= start_due_r[v] - FAB_CRD_W'(1);
        end
      end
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
      o_can_start[v] = o_can_send[v] && (start_due_r[v] == '0);
      o_start_pub[v] = (start_due_r[v] == '0) || ((start_due_r[v] == FAB_CRD_W'(1)) && i_ret[v]);
      o_avail[v] = (vc_room < pool_room) ? vc_room : pool_room;
    end
  end

`ifndef SYNTHESIS
  int shared_sum;

  always_comb begin
    shared_sum = 0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (taken_r[v] != '0) shared_sum += int'(taken_r[v]) - 1;
    end
  end

  a_one_cell_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_send));
  a_one_return_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_ret));
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= FAB_CRD_W'(SHARED_CELLS));
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(shared_r) == shared_sum);
  for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc_check
    a_send_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send[v] |-> o_can_send[v]);
    a_start_has_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_send[v] && i_send_sop |-> o_can_start[v]);
    a_taken_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret[v] |-> taken_r[v] != '0);
    a_taken_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r[v] <= FAB_CRD_W'(FAB_VC_MAX));
    a_start_due_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_due_r[v] <= taken_r[v]);
  end
`endif

endmodule
