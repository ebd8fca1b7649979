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

  // Sends and returns are registered before they are counted, so a grant reaches only a
  // flop here. The counts of this cycle are the registered counts stepped by them.
  logic [ NUM_IVCS-1:0]                send_r;
  logic                                send_sop_r;
  logic [ NUM_IVCS-1:0]                ret_r;

  // Cells held at the receiver per VC, and cells beyond each VC's reserved one
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] taken_r;
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] taken;
  logic [ NUM_IVCS-1:0]                shared_up;
  logic [ NUM_IVCS-1:0]                shared_down;
  logic [FAB_CRD_W-1:0]                shared_r;
  logic [FAB_CRD_W-1:0]                shared;

  // Returns still due per VC before its last start has left the receiver, which keeps
  // one sideband entry per VC. The receiver frees cells of a VC in order, so the count
  // falls with every return of that VC.
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] start_due_r;
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] start_due;

  // Readiness for the next cycle, judged before this cycle's send is known. A VC may
  // send again after its own send (send_ok), or after a send of another VC that did or
  // did not take a shared cell (stay_shared_ok, stay_ok). The allocator then sees only
  // a select among flops instead of the counter steps and compares.
  logic [ NUM_IVCS-1:0][FAB_CRD_W-1:0] base;
  logic [ NUM_IVCS-1:0]                ret_shared;
  logic [FAB_CRD_W-1:0]                shared_base;
  logic                                pool_one;
  logic                                pool_two;
  logic [ NUM_IVCS-1:0]                stay_ok_r;
  logic [ NUM_IVCS-1:0]                stay_shared_ok_r;
  logic [ NUM_IVCS-1:0]                send_ok_r;
  logic [ NUM_IVCS-1:0]                holding_r;
  logic [ NUM_IVCS-1:0]                due_clear_r;
  logic                                pool_taken;

  // Step the counts by the registered send and return
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      logic [FAB_CRD_W-1:0] kept;
      kept = taken_r[v] - FAB_CRD_W'(ret_r[v]);
      taken[v] = kept + FAB_CRD_W'(send_r[v]);
      start_due[v] = start_due_r[v];
      if (send_r[v] && send_sop_r) begin
        start_due[v] = kept + FAB_CRD_W'(1);
      end else if (ret_r[v] && (start_due_r[v] != '0)) begin
        start_due[v] = start_due_r[v] - FAB_CRD_W'(1);
      end
      shared_up[v]   = send_r[v] && !ret_r[v] && (taken_r[v] != '0);
      shared_down[v] = ret_r[v] && !send_r[v] && (taken_r[v] > FAB_CRD_W'(1));
    end

    // Count shared cells as they change rather than summing every VC
    case ({
      shared_up != '0, shared_down != '0
    })
      2'b10:   shared = shared_r + FAB_CRD_W'(1);
      2'b01:   shared = shared_r - FAB_CRD_W'(1);
      default: shared = shared_r;
    endcase
  end

  // Apply this cycle's returns, which arrive before the grant
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      base[v] = taken[v] - FAB_CRD_W'(i_ret[v]);
      ret_shared[v] = i_ret[v] && (taken[v] > FAB_CRD_W'(1));
    end
    shared_base = shared - FAB_CRD_W'(ret_shared != '0);
    pool_one = shared_base < FAB_CRD_W'(SHARED_CELLS);
    pool_two = shared_base < FAB_CRD_W'(SHARED_CELLS - 1);
  end

  // Register readiness under each outcome of the send
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_ok_r        <= '1;
      stay_shared_ok_r <= '1;
      send_ok_r        <= '1;
      holding_r        <= '0;
      due_clear_r      <= '1;
    end else begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        stay_ok_r[v] <= (base[v] < FAB_CRD_W'(FAB_VC_MAX)) && ((base[v] == '0) || pool_one);
        stay_shared_ok_r[v] <= (base[v] < FAB_CRD_W'(FAB_VC_MAX)) && ((base[v] == '0) || pool_two);
        send_ok_r[v] <= (base[v] < FAB_CRD_W'(FAB_VC_MAX - 1))
            && ((base[v] == '0) ? pool_one : pool_two);
        holding_r[v] <= base[v] != '0;
        due_clear_r[v] <= o_start_pub[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r      <= '0;
      send_sop_r  <= 1'b0;
      ret_r       <= '0;
      taken_r     <= '0;
      shared_r    <= '0;
      start_due_r <= '0;
    end else begin
      send_r      <= i_send;
      send_sop_r  <= i_send_sop;
      ret_r       <= i_ret;
      taken_r     <= taken;
      shared_r    <= shared;
      start_due_r <= start_due;
    end
  end

  // Offer credit by the registered send
  always_comb begin
    pool_taken = (send_r & holding_r) != '0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (send_r[v]) begin
        o_can_send[v]  = send_ok_r[v];
        o_can_start[v] = send_ok_r[v] && due_clear_r[v] && !send_sop_r;
      end else begin
        o_can_send[v]  = pool_taken ? stay_shared_ok_r[v] : stay_ok_r[v];
        o_can_start[v] = o_can_send[v] && due_clear_r[v];
      end
    end
  end

  // Publish credit from the counts of this cycle
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      logic [FAB_CRD_W-1:0] vc_room;
      logic [FAB_CRD_W-1:0] pool_room;
      vc_room = FAB_CRD_W'(FAB_VC_MAX) - taken[v];
      pool_room = FAB_CRD_W'(SHARED_CELLS) - shared + FAB_CRD_W'(taken[v] == '0);
      o_start_pub[v] = (start_due[v] == '0) || ((start_due[v] == FAB_CRD_W'(1)) && i_ret[v]);
      o_avail[v] = (vc_room < pool_room) ? vc_room : pool_room;
    end
  end

`ifndef SYNTHESIS
  int shared_sum;

  always_comb begin
    shared_sum = 0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (taken[v] != '0) shared_sum += int'(taken[v]) - 1;
    end
  end

  a_one_cell_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_send));
  a_one_return_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_ret));
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared <= FAB_CRD_W'(SHARED_CELLS));
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(shared) == shared_sum);
  for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc_check
    a_can_send_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_can_send[v] == ((taken[v] < FAB_CRD_W'(FAB_VC_MAX))
        && ((taken[v] == '0) || (shared < FAB_CRD_W'(SHARED_CELLS)))));
    a_can_start_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_can_start[v] == (o_can_send[v] && (start_due[v] == '0)));
    a_send_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send[v] |-> o_can_send[v]);
    a_start_has_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_send[v] && i_send_sop |-> o_can_start[v]);
    a_taken_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret[v] |-> taken[v] != '0);
    a_taken_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken[v] <= FAB_CRD_W'(FAB_VC_MAX));
    a_start_due_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_due[v] <= taken[v]);
  end
`endif

endmodule
