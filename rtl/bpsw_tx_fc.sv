// Tx link flow-control gate

module bpsw_tx_fc
  import bpsw_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_link_up,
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
    output logic [ NUM_IVCS-1:0]                                 o_ok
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
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] avail_data_r;

  // Update consumed counters
  always_comb begin
    used_hdr_nxt  = used_hdr_r;
    used_data_nxt = used_data_r;
    if (i_consume_valid) begin
      used_hdr_nxt[i_consume_ivc]  = used_hdr_nxt[i_consume_ivc] + FC_HDR_W'(1);
      used_data_nxt[i_consume_ivc] = used_data_nxt[i_consume_ivc] + i_consume_data;
    end
    // A nullified TLP is discarded by the partner, which returns no credit for it
    if (i_refund_valid) begin
      used_hdr_nxt[i_refund_ivc]  = used_hdr_nxt[i_refund_ivc] - FC_HDR_W'(1);
      used_data_nxt[i_refund_ivc] = used_data_nxt[i_refund_ivc] - i_refund_data;
    end
    // The partner restarts its flow control at the next link-up
    if (!i_link_up) begin
      used_hdr_nxt  = '0;
      used_data_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_hdr_r  <= '0;
      limit_data_r <= '0;
      inf_hdr_r    <= '0;
      inf_data_r   <= '0;
      used_hdr_r   <= '0;
      used_data_r  <= '0;
      avail_hdr_r  <= '0;
      avail_data_r <= '0;
    end else begin
      limit_hdr_r  <= i_pc_hdr;
      limit_data_r <= i_pc_data;
      inf_hdr_r    <= i_pc_hdr_inf;
      inf_data_r   <= i_pc_data_inf;
      used_hdr_r   <= used_hdr_nxt;
      used_data_r  <= used_data_nxt;
      for (int c = 0; c < NUM_IVCS; c++) begin
        avail_hdr_r[c]  <= limit_hdr_r[c] - used_hdr_nxt[c];
        avail_data_r[c] <= limit_data_r[c] - used_data_nxt[c];
      end
    end
  end

  // Gate on the modulo check of the flow-control rules
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [ FC_HDR_W-1:0] left_hdr;
      logic [FC_DATA_W-1:0] left_data;
      left_hdr = avail_hdr_r[c] - FC_HDR_W'(1);
      left_data = avail_data_r[c] - i_need_data[c];
      o_ok[c] = (inf_hdr_r[c] || left_hdr <= FC_HDR_W'(1 << (FC_HDR_W - 1))) &&
          (inf_data_r[c] || left_data <= FC_DATA_W'(1 << (FC_DATA_W - 1)));
    end
  end

`ifndef SYNTHESIS
  a_consume_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume_valid |-> o_ok[i_consume_ivc]);
  a_down_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_up |=> used_hdr_r == '0 && used_data_r == '0);
`endif

endmodule
