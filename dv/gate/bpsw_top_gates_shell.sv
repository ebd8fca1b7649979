// Top-level shell around the synthesized netlist

module bpsw_top
  import bpsw_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 2,
    parameter int NUM_PLANES = 2,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF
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

  // Stop on a size other than the synthesized one
  if (PORTS_PER_LEAF != 2 || NUM_PLANES != 2) begin : g_bad_size
    $error("bpsw_top: the netlist is synthesized at 2 ports per leaf and 2 planes");
  end

  bpsw_top_gates u_gates (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rx_valid   (i_rx_valid),
      .i_rx_sop     (i_rx_sop),
      .i_rx_eop     (i_rx_eop),
      .i_rx_data    (i_rx_data),
      .i_rx_dw_cnt  (i_rx_dw_cnt),
      .o_fc_hdr     (o_fc_hdr),
      .o_fc_data    (o_fc_data),
      .o_tx_valid   (o_tx_valid),
      .o_tx_sop     (o_tx_sop),
      .o_tx_eop     (o_tx_eop),
      .o_tx_nullify (o_tx_nullify),
      .o_tx_data    (o_tx_data),
      .o_tx_dw_cnt  (o_tx_dw_cnt),
      .i_tx_ready   (i_tx_ready),
      .i_pc_hdr     (i_pc_hdr),
      .i_pc_data    (i_pc_data),
      .i_pc_hdr_inf (i_pc_hdr_inf),
      .i_pc_data_inf(i_pc_data_inf),
      .i_link_up    (i_link_up)
  );

endmodule
