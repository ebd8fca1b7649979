// Fabric input buffer, ten cells shared by six VCs

module bpsw_fab_inbuf
  import bpsw_pkg::*;
#(
    localparam int SLOT_W = $clog2(FAB_BUF_CELLS),
    localparam int QPTR_W = $clog2(FAB_VC_MAX),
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
    input  logic                             i_pop_valid,
    input  logic  [   IVC_W-1:0]             i_pop_ivc,
    input  logic  [  SLOT_W-1:0]             i_rd_slot,
    output cell_t                            o_rd_cell,
    output logic  [NUM_IVCS-1:0]             o_crd
);

  localparam int SHARED_CELLS = FAB_BUF_CELLS - NUM_IVCS;

  cell_t                                                 slot_cell_r   [FAB_BUF_CELLS];
  logic  [FAB_BUF_CELLS-1:0]                             free_r;
  logic  [FAB_BUF_CELLS-1:0]                             free_nxt;
  logic  [     NUM_IVCS-1:0][FAB_VC_MAX-1:0][SLOT_W-1:0] queue_r;
  logic  [     NUM_IVCS-1:0][    QPTR_W-1:0]             head_ptr_r;
  logic  [     NUM_IVCS-1:0][    QPTR_W-1:0]             tail_ptr_r;
  logic  [     NUM_IVCS-1:0][    QCNT_W-1:0]             count_r;
  logic  [     NUM_IVCS-1:0]                             crd_r;
  logic  [        IVC_W-1:0]                             wr_ivc;
  logic                                                  wr_slot_found;
  logic  [       SLOT_W-1:0]                             wr_slot;
  logic  [       SLOT_W-1:0]                             pop_slot;

  function automatic logic [QPTR_W-1:0] ptr_inc(logic [QPTR_W-1:0] ptr);
    return (ptr == QPTR_W'(FAB_VC_MAX - 1)) ? '0 : ptr + QPTR_W'(1);
  endfunction

  assign wr_ivc = ivc_index(i_wr_cell.ivc);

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

  // Expose the head of every VC
  always_comb begin
    for (int v = 0; v < NUM_IVCS; v++) begin
      o_head_valid[v] = (count_r[v] != '0);
      o_head_slot[v]  = queue_r[v][head_ptr_r[v]];
      o_head_sop[v]   = slot_cell_r[o_head_slot[v]].sop;
      o_head_eop[v]   = slot_cell_r[o_head_slot[v]].eop;
      o_head_dst[v]   = slot_cell_r[o_head_slot[v]].sb.dst_port;
    end
  end

  assign pop_slot  = o_head_slot[i_pop_ivc];
  assign o_rd_cell = slot_cell_r[i_rd_slot];

  // Update the free map
  always_comb begin
    free_nxt = free_r;
    if (i_wr_valid) begin
      free_nxt[wr_slot] = 1'b0;
    end
    if (i_pop_valid) begin
      free_nxt[pop_slot] = 1'b1;
    end
  end

  // Write cells
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      slot_cell_r[wr_slot] <= i_wr_cell;
      queue_r[wr_ivc][tail_ptr_r[wr_ivc]] <= wr_slot;
    end
  end

  // Track the VC queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      head_ptr_r <= '0;
      tail_ptr_r <= '0;
      count_r <= '0;
      crd_r <= '0;
    end else begin
      free_r <= free_nxt;
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (i_wr_valid && (wr_ivc == IVC_W'(v))) begin
          tail_ptr_r[v] <= ptr_inc(tail_ptr_r[v]);
        end
        if (i_pop_valid && (i_pop_ivc == IVC_W'(v))) begin
          head_ptr_r[v] <= ptr_inc(head_ptr_r[v]);
        end
        count_r[v] <= count_r[v] + QCNT_W'(i_wr_valid && (wr_ivc == IVC_W'(v)))
            - QCNT_W'(i_pop_valid && (i_pop_ivc == IVC_W'(v)));
        crd_r[v] <= i_pop_valid && (i_pop_ivc == IVC_W'(v));
      end
    end
  end

  assign o_crd = crd_r;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_cells == FAB_BUF_CELLS - $countones(
      free_r
  ));
  for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc_check
    a_vc_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[v]) <= FAB_VC_MAX);
  end
`endif

endmodule
