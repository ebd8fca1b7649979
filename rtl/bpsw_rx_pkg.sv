// Baffin-PSW receive types

package bpsw_rx_pkg;
  import bpsw_pkg::*;

  localparam int LEN_W = 10;
  localparam int PAYLOAD_DW_W = LEN_W + 1;
  localparam int CHARGE_W = 9;
  localparam int FLOW_ID_W = 16;
  localparam int FLOW_TAG_W = 8;

  // Decoded header of the TLP on the first beat
  typedef struct packed {
    cls_e cls;
    logic charge;
    logic [CHARGE_W-1:0] data_credits;
    logic malformed;
    logic ivc;
    logic ep;
    logic ro;
    logic ido;
    logic pass_p;
    logic [CELL_CNT_W-1:0] cells;
    logic [DW_CNT_W-1:0] end_dw;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [FLOW_TAG_W-1:0] flow_tag;
    route_req_t route;
  } hdr_info_t;

  // TLP on its way from the write of its first cell to its enqueue
  typedef struct packed {
    logic stored;
    logic inj;
    logic malformed;
    logic no_class;
    logic len_fault;
    logic ep;
    cls_e cls;
    logic ivc;
    logic ro;
    logic ido;
    logic pass_p;
    logic [FLOW_IDX_W-1:0] flow_part;
    logic [CELL_CNT_W-1:0] cells;
    logic [PORT_W-1:0] inj_port;
    logic inj_vc;
    logic [LINK_GEN_W-1:0] link_gen;
    buf_ptr_t head;
    route_rsp_t rsp;
  } rx_ctx_t;

  // Message codes checked against their routing
  localparam logic [7:0] MSG_UNLOCK = 8'h00;
  localparam logic [7:0] MSG_LTR = 8'h10;
  localparam logic [7:0] MSG_OBFF = 8'h12;
  localparam logic [7:0] MSG_PM_NAK = 8'h14;
  localparam logic [7:0] MSG_PM_PME = 8'h18;
  localparam logic [7:0] MSG_PME_TURN_OFF = 8'h19;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;
  localparam logic [7:0] MSG_SLOT_POWER = 8'h50;
  localparam logic [7:0] MSG_VENDOR0 = 8'h7E;
  localparam logic [7:0] MSG_VENDOR1 = 8'h7F;
  localparam logic [4:0] MSG_INTX_HI = 5'b00100;

  // Credit class of a Fmt and Type pair, as the partner counted it. A prefix
  // and a reserved Fmt (every Fmt with bit 2 set) have no class of their own.
  function automatic logic [2:0] credit_class(logic fmt_hi, logic with_data, logic [4:0] typ);
    logic known;
    cls_e cls;
    known = 1'b1;
    cls   = CLS_NP;
    casez (typ)
      TYP_MEM: cls = with_data ? CLS_P : CLS_NP;
      TYP_MEM_LK, TYP_IO, TYP_CFG0, TYP_CFG1: cls = CLS_NP;
      TYP_CPL, TYP_CPL_LK: cls = CLS_CPL;
      TYP_FETCH_ADD, TYP_SWAP, TYP_CAS: cls = CLS_NP;
      5'b10???: cls = CLS_P;
      default: known = 1'b0;
    endcase
    if (fmt_hi) known = 1'b0;
    return {known, cls};
  endfunction

endpackage
