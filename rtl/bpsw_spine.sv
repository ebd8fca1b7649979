// Spine plane switch

module bpsw_spine
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Inputs from leaf uplinks
    input  logic  [NUM_LEAVES-1:0]               i_valid,
    input  cell_t [NUM_LEAVES-1:0]               i_cell,
    output logic  [NUM_LEAVES-1:0][NUM_IVCS-1:0] o_crd,

    // Outputs to leaf downlinks
    output logic  [NUM_LEAVES-1:0]               o_valid,
    output cell_t [NUM_LEAVES-1:0]               o_cell,
    input  logic  [NUM_LEAVES-1:0][NUM_IVCS-1:0] i_crd
);

  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);
  localparam int SLOT_W = $clog2(FAB_BUF_CELLS);

  // Input buffers
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             head_valid;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             head_sop;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             head_eop;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0][PORT_W-1:0] head_dst;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0][SLOT_W-1:0] head_slot;
  cell_t [NUM_LEAVES-1:0]                             rd_cell;

  // Open packets per input and VC, held outputs per VC
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             open_r;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             open_nxt;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0][LEAF_W-1:0] lane_r;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0][LEAF_W-1:0] lane_nxt;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             held_r;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             held_nxt;

  // Allocation
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             out_can;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             out_can_start;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             req;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0][LEAF_W-1:0] req_out;
  logic  [NUM_LEAVES-1:0]                             in_valid;
  logic  [NUM_LEAVES-1:0]                             in_gnt;
  logic  [NUM_LEAVES-1:0][     IVC_W-1:0]             in_ivc;
  logic  [NUM_LEAVES-1:0]                             out_gnt;
  logic  [NUM_LEAVES-1:0][NUM_LEAVES-1:0]             out_sel;
  logic  [NUM_LEAVES-1:0][    LEAF_W-1:0]             out_in;
  logic  [NUM_LEAVES-1:0][     IVC_W-1:0]             out_ivc;
  logic  [NUM_LEAVES-1:0]                             out_sop;
  logic  [NUM_LEAVES-1:0]                             out_eop;
  logic  [NUM_LEAVES-1:0]                             gnt_sop;
  logic  [NUM_LEAVES-1:0]                             gnt_eop;
  logic  [NUM_LEAVES-1:0][    LEAF_W-1:0]             gnt_out;
  logic  [NUM_LEAVES-1:0][NUM_LEAVES-1:0]             out_req;
  logic  [NUM_LEAVES-1:0][  NUM_IVCS-1:0]             take;
  logic  [NUM_LEAVES-1:0][     IVC_W-1:0]             vc_ptr_r;
  logic  [NUM_LEAVES-1:0][     IVC_W-1:0]             vc_ptr_past;

  // Data path
  logic  [NUM_LEAVES-1:0][    SLOT_W-1:0]             slot_r;
  logic  [NUM_LEAVES-1:0][     IVC_W-1:0]             ivc_r;
  cell_t [NUM_LEAVES-1:0]                             in_cell;
  logic  [NUM_LEAVES-1:0]                             xbar_valid_r;
  logic  [NUM_LEAVES-1:0][    LEAF_W-1:0]             xbar_sel_r;

  // The spine chooses its VCs in the cycle of the grant and needs no look-ahead
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar j = 0; j < NUM_LEAVES; j++) begin : g_in
    bpsw_fab_inbuf #(
        .PORTS_PER_LEAF(PORTS_PER_LEAF),
        .IMPLIED_DST   (1'b0)
    ) u_inbuf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_leaf      (LEAF_W'(j)),
        .i_wr_valid  (i_valid[j]),
        .i_wr_cell   (i_cell[j]),
        .o_head_valid(head_valid[j]),
        .o_head_sop  (head_sop[j]),
        .o_head_eop  (head_eop[j]),
        .o_head_dst  (head_dst[j]),
        .o_head_slot (head_slot[j]),
        .o_next_valid(),
        .o_next_sop  (),
        .i_pop_valid (in_gnt[j]),
        .i_pop_ivc   (in_ivc[j]),
        .i_rd_slot   (slot_r[j]),
        .o_rd_cell   (rd_cell[j]),
        .o_crd       (o_crd[j])
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // Route every head by destination leaf
  always_comb begin
    for (int j = 0; j < NUM_LEAVES; j++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        logic [LEAF_W-1:0] dst_leaf;
        dst_leaf = LEAF_W'(head_dst[j][v] >> LOCAL_BITS);
        if (open_r[j][v]) begin
          req_out[j][v] = lane_r[j][v];
          req[j][v] = head_valid[j][v] && !head_sop[j][v] && out_can[lane_r[j][v]][v];
        end else begin
          req_out[j][v] = dst_leaf;
          req[j][v] = head_valid[j][v] && head_sop[j][v] && !held_r[dst_leaf][v]
              && out_can_start[dst_leaf][v];
        end
      end
    end
  end

  // Choose one VC per input
  for (genvar j = 0; j < NUM_LEAVES; j++) begin : g_vc
    bpsw_fab_rr #(
        .NUM_REQ(NUM_IVCS)
    ) u_vc_arb (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_req     (req[j]),
        .i_ptr     (vc_ptr_r[j]),
        .o_valid   (in_valid[j]),
        .o_idx     (in_ivc[j]),
        .o_ptr_next(vc_ptr_past[j])
    );

    assign gnt_sop[j] = head_sop[j][in_ivc[j]];
    assign gnt_eop[j] = head_eop[j][in_ivc[j]];
    assign gnt_out[j] = req_out[j][in_ivc[j]];
  end

  // Decode requests per output
  always_comb begin
    for (int o = 0; o < NUM_LEAVES; o++) begin
      for (int j = 0; j < NUM_LEAVES; j++) begin
        out_req[o][j] = in_valid[j] && (gnt_out[j] == LEAF_W'(o));
      end
    end
  end

  bpsw_fab_alloc #(
      .NUM_IN (NUM_LEAVES),
      .NUM_OUT(NUM_LEAVES)
  ) u_alloc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_out_req(out_req),
      .o_in_gnt (in_gnt),
      .o_out_gnt(out_gnt),
      .o_out_sel(out_sel),
      .o_out_in (out_in)
  );

  // Collect the winner's VC and cell kind per output
  always_comb begin
    out_ivc = '0;
    out_sop = '0;
    out_eop = '0;
    for (int o = 0; o < NUM_LEAVES; o++) begin
      for (int j = 0; j < NUM_LEAVES; j++) begin
        if (out_sel[o][j]) begin
          out_ivc[o] = out_ivc[o] | in_ivc[j];
          out_sop[o] = out_sop[o] | gnt_sop[j];
          out_eop[o] = out_eop[o] | gnt_eop[j];
        end
      end
    end
  end

  // Open and close packets
  always_comb begin
    open_nxt = open_r;
    lane_nxt = lane_r;
    held_nxt = held_r;
    take = '0;
    for (int j = 0; j < NUM_LEAVES; j++) begin
      if (in_gnt[j]) begin
        if (gnt_sop[j] && !gnt_eop[j]) begin
          open_nxt[j][in_ivc[j]] = 1'b1;
          lane_nxt[j][in_ivc[j]] = gnt_out[j];
        end
        if (gnt_eop[j]) begin
          open_nxt[j][in_ivc[j]] = 1'b0;
        end
      end
    end
    for (int o = 0; o < NUM_LEAVES; o++) begin
      if (out_gnt[o]) begin
        take[o][out_ivc[o]] = 1'b1;
        if (out_sop[o] && !out_eop[o]) begin
          held_nxt[o][out_ivc[o]] = 1'b1;
        end
        if (out_eop[o]) begin
          held_nxt[o][out_ivc[o]] = 1'b0;
        end
      end
    end
  end

  // Downlink credit counters
  // The spine publishes no credit, so the available count and start status stay
  // unconnected.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar o = 0; o < NUM_LEAVES; o++) begin : g_out
    bpsw_fab_crd u_crd (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_send     (take[o]),
        .i_send_sop (out_sop[o]),
        .i_ret      (i_crd[o]),
        .o_can_send (out_can[o]),
        .o_can_start(out_can_start[o]),
        .o_start_pub(),
        .o_avail    ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      lane_r       <= '0;
      held_r       <= '0;
      vc_ptr_r     <= '0;
      xbar_valid_r <= '0;
    end else begin
      open_r <= open_nxt;
      lane_r <= lane_nxt;
      held_r <= held_nxt;
      for (int j = 0; j < NUM_LEAVES; j++) begin
        if (in_gnt[j]) vc_ptr_r[j] <= vc_ptr_past[j];
      end
      xbar_valid_r <= out_gnt;
    end
  end

  // Input buffers keep no VC per cell. The plane field is left clear, and the receiving
  // leaf fills it in from its downlink index.
  always_comb begin
    for (int j = 0; j < NUM_LEAVES; j++) begin
      in_cell[j] = rd_cell[j];
      in_cell[j].ivc = ivc_of_index(ivc_r[j]);
    end
  end

  // Read granted cells in the next cycle
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_LEAVES; j++) begin
      if (in_gnt[j]) begin
        slot_r[j] <= head_slot[j][in_ivc[j]];
        ivc_r[j]  <= in_ivc[j];
      end
    end
    xbar_sel_r <= out_in;
  end

  // Switch cells to outputs. The receiving leaf writes them into its downlink buffers
  // without an output register here, which saves a cell of flops per output.
  always_comb begin
    for (int o = 0; o < NUM_LEAVES; o++) begin
      o_valid[o] = xbar_valid_r[o];
      o_cell[o]  = in_cell[xbar_sel_r[o]];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_LEAVES-1:0][NUM_IVCS-1:0][LEAF_W-1:0] owner_r;

  // Track which input holds each output
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_LEAVES; o++) begin
      if (out_gnt[o] && gnt_sop[out_in[o]]) begin
        owner_r[o][out_ivc[o]] <= out_in[o];
      end
    end
  end

  initial begin
    assert (PORTS_PER_LEAF == 2 || PORTS_PER_LEAF == 8);
  end

  for (genvar j = 0; j < NUM_LEAVES; j++) begin : g_in_check
    a_source_leaf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[j] && i_cell[j].sop |-> (i_cell[j].sb.src_port >> LOCAL_BITS) == PORT_W'(j));
    a_no_return_to_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[j] && i_cell[j].sop
        |-> (i_cell[j].sb.dst_port >> LOCAL_BITS) != (i_cell[j].sb.src_port >> LOCAL_BITS));
    a_destination_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[j] && i_cell[j].sop |-> int'(i_cell[j].sb.dst_port) < 4 * PORTS_PER_LEAF);
  end

  for (genvar o = 0; o < NUM_LEAVES; o++) begin : g_out_check
    a_start_on_free_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[o] && gnt_sop[out_in[o]] |-> !held_r[o][out_ivc[o]]);
    a_no_interleave_in_vc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[o] && !gnt_sop[out_in[o]]
        |-> held_r[o][out_ivc[o]] && owner_r[o][out_ivc[o]] == out_in[o]);
    a_never_back_to_input :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_gnt[o] |-> out_in[o] != LEAF_W'(o));
  end
`endif

endmodule
