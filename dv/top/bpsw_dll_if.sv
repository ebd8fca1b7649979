// Data link layer side of every port

interface bpsw_dll_if (
    input logic clk
);
  import bpsw_pkg::*;

  logic rst_n;

  // Receive beats into the switch
  logic [MAX_PORTS-1:0] rx_valid;
  logic [MAX_PORTS-1:0] rx_sop;
  logic [MAX_PORTS-1:0] rx_eop;
  logic [MAX_PORTS-1:0][CELL_W-1:0] rx_data;
  logic [MAX_PORTS-1:0][DW_CNT_W-1:0] rx_dw_cnt;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] fc_hdr;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] fc_data;

  // Transmit beats out of the switch
  logic [MAX_PORTS-1:0] tx_valid;
  logic [MAX_PORTS-1:0] tx_sop;
  logic [MAX_PORTS-1:0] tx_eop;
  logic [MAX_PORTS-1:0] tx_nullify;
  logic [MAX_PORTS-1:0][CELL_W-1:0] tx_data;
  logic [MAX_PORTS-1:0][DW_CNT_W-1:0] tx_dw_cnt;
  logic [MAX_PORTS-1:0] tx_ready;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] pc_hdr;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] pc_data;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] pc_hdr_inf;
  logic [MAX_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] pc_data_inf;
  logic [MAX_PORTS-1:0] link_up;
endinterface
