// Tx link flow-control gate

module bpsw_tx_fc
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_link_up,
    input  logic                                                 i_vc1_en,
    input  logic [  NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] i_pc_hdr,
    input  logic [  NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] i_pc_data,
    input  logic [  NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_hdr_inf,
    input  logic [  NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_data_inf,
    input  logic                                                 i_consume_valid,
    input  logic [    IVC_W-1:0]                                 i_consume_ivc,
    input  logic [FC_DATA_W-1:0]                                 i_consume_data,
    input  logic                                                 i_refund_valid,
    input  logic [    IVC_W-1:0]                                 i_refund_ivc,
    input  logic [FC_DATA_W-1:0]                                 i_refund_data,
    input  logic [ NUM_IVCS-1:0][  FC_DATA_W-1:0]                i_need_data,
    output logic [ NUM_IVCS-1:0]                                 o_ok,
    output logic [ NUM_IVCS-1:0][   FC_HDR_W-1:0]                o_avail_hdr,
    output logic [ NUM_IVCS-1:0][  FC_DATA_W-1:0]                o_avail_data,
    output logic [ NUM_IVCS-1:0]                                 o_hdr_inf,
    output logic [ NUM_IVCS-1:0]                                 o_data_inf
);

  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] limit_hdr_r;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] limit_data_r;
  logic [NUM_IVCS-1:0] inf_hdr_r;
  logic [NUM_IVCS-1:0] inf_data_r;
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] used_hdr_r;
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] used_hdr_nxt;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] used_data_r;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] used_data_nxt;
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] avail_hdr_r;
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] avail_hdr_nxt;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] avail_data_r;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] avail_data_nxt;
  logic [NUM_VCS-1:0] vc_up;
  logic [NUM_VCS-1:0] vc_up_r;
  logic cons_valid_r;
  logic [IVC_W-1:0] cons_ivc_r;
  logic [FC_DATA_W-1:0] cons_data_r;
  logic refund_valid_r;
  logic [IVC_W-1:0] refund_ivc_r;
  logic [FC_DATA_W-1:0] refund_data_r;

  // The partner restarts the flow control of a VC at link-up and when the VC is enabled
  assign vc_up[0] = i_link_up;
  assign vc_up[1] = i_link_up && i_vc1_en;

  // Register consumption and refunds, so the counters update a cycle after the choice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_valid_r   <= 1'b0;
      cons_ivc_r     <= '0;
      cons_data_r    <= '0;
      refund_valid_r <= 1'b0;
      refund_ivc_r   <= '0;
      refund_data_r  <= '0;
    end else begin
      cons_valid_r   <= i_consume_valid;
      cons_ivc_r     <= i_consume_ivc;
      cons_data_r    <= i_consume_data;
      refund_valid_r <= i_refund_valid;
      refund_ivc_r   <= i_refund_ivc;
      refund_data_r  <= i_refund_data;
    end
  end

  // Update consumed counters
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      used_hdr_nxt[c]  = used_hdr_r[c];
      used_data_nxt[c] = used_data_r[c];
      if (cons_valid_r && cons_ivc_r == IVC_W'(c)) begin
        used_hdr_nxt[c]  = used_hdr_nxt[c] + FC_HDR_W'(1);
        used_data_nxt[c] = used_data_nxt[c] + cons_data_r;
      end
      // A nullified TLP is discarded by the partner, which returns no credit for it
      if (refund_valid_r && refund_ivc_r == IVC_W'(c)) begin
        used_hdr_nxt[c]  = used_hdr_nxt[c] - FC_HDR_W'(1);
        used_data_nxt[c] = used_data_nxt[c] - refund_data_r;
      end
      if (!vc_up_r[c/NUM_CLASSES]) begin
        used_hdr_nxt[c]  = '0;
        used_data_nxt[c] = '0;
      end
      avail_hdr_nxt[c]  = limit_hdr_r[c] - used_hdr_nxt[c];
      avail_data_nxt[c] = limit_data_r[c] - used_data_nxt[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc_up_r      <= '0;
      limit_hdr_r  <= '0;
      limit_data_r <= '0;
      inf_hdr_r    <= '0;
      inf_data_r   <= '0;
      used_hdr_r   <= '0;
      used_data_r  <= '0;
      avail_hdr_r  <= '0;
      avail_data_r <= '0;
    end else begin
      vc_up_r      <= vc_up;
      limit_hdr_r  <= i_pc_hdr;
      limit_data_r <= i_pc_data;
      inf_hdr_r    <= i_pc_hdr_inf;
      inf_data_r   <= i_pc_data_inf;
      used_hdr_r   <= used_hdr_nxt;
      used_data_r  <= used_data_nxt;
      avail_hdr_r  <= avail_hdr_nxt;
      avail_data_r <= avail_data_nxt;
    end
  end

  // Give the lender the partner's available credits, none while the VC is down or a count is
  // overdrawn. They count every TLP chosen two cycles ago or earlier.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      o_avail_hdr[c]  = avail_hdr_r[c];
      o_avail_data[c] = avail_data_r[c];
      if (!vc_up_r[c/NUM_CLASSES] || avail_hdr_r[c] > FC_HDR_W'(1 << (FC_HDR_W - 1)))
        o_avail_hdr[c] = '0;
      if (!vc_up_r[c/NUM_CLASSES] || avail_data_r[c] > FC_DATA_W'(1 << (FC_DATA_W - 1)))
        o_avail_data[c] = '0;
      o_hdr_inf[c]  = vc_up_r[c/NUM_CLASSES] && inf_hdr_r[c];
      o_data_inf[c] = vc_up_r[c/NUM_CLASSES] && inf_data_r[c];
    end
  end

  // Gate on the modulo check of the flow-control rules. A class whose consumption is still on its
  // way into the counters waits a cycle.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [ FC_HDR_W-1:0] left_hdr;
      logic [FC_DATA_W-1:0] left_data;
      left_hdr = avail_hdr_r[c] - FC_HDR_W'(1);
      left_data = avail_data_r[c] - i_need_data[c];
      o_ok[c] = vc_up_r[c/NUM_CLASSES] && !(cons_valid_r && cons_ivc_r == IVC_W'(c)) &&
          (inf_hdr_r[c] || left_hdr <= FC_HDR_W'(1 << (FC_HDR_W - 1))) &&
          (inf_data_r[c] || left_data <= FC_DATA_W'(1 << (FC_DATA_W - 1)));
    end
  end

`ifndef SYNTHESIS
  a_consume_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume_valid |-> o_ok[i_consume_ivc]);
  a_down_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_up |=> ##1 used_hdr_r == '0 && used_data_r == '0);
  a_vc1_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_vc1_en |=> ##1 used_hdr_r[NUM_IVCS-1:NUM_CLASSES] == '0 &&
      used_data_r[NUM_IVCS-1:NUM_CLASSES] == '0);
`endif

endmodule
