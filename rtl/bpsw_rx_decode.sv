// Baffin-PSW header decode and checks

module bpsw_rx_decode
  import bpsw_pkg::*;
  import bpsw_rx_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input  logic      [  HDR_W-1:0] i_hdr,
    input  logic      [        2:0] i_mps,
    input  logic                    i_vc1_en,
    input  logic      [NUM_TCS-1:0] i_vc1_tc_map,
    input  logic                    i_ro_en,
    input  logic                    i_ido_req_en,
    output hdr_info_t               o_info
);

  localparam bit UPSTREAM = PORT_ID == 0;
  localparam int PAGE_DWS = 1024;
  localparam int HDR_DWS = 4;
  localparam int TOTAL_DW_W = PAYLOAD_DW_W + 1;
  localparam int ADDR_DW_W = 10;
  localparam int BE_W = 4;

  // Some header fields are forwarded without a look, and the cell count is
  // only meaningful for TLPs small enough to pass the payload check
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t dw0;
  tlp_dw0_t inner_dw0;
  logic [31:0] dw1;
  logic [31:0] dw2;
  logic [31:0] dw3;
  logic [TOTAL_DW_W-1:0] cells_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dw0 = i_hdr[31:0];
  assign dw1 = i_hdr[63:32];
  assign dw2 = i_hdr[95:64];
  assign dw3 = i_hdr[127:96];
  assign inner_dw0 = dw1;

  logic is_4dw;
  logic has_data;
  logic is_prefix;
  logic fmt_reserved;

  // Only Fmt 100 is a TLP prefix, and the other Fmt values with bit 2 set are reserved
  assign is_4dw = dw0.fmt[0];
  assign has_data = dw0.fmt[1];
  assign is_prefix = dw0.fmt == FMT_PREFIX;
  assign fmt_reserved = dw0.fmt[2] && !is_prefix;

  // Decode the kind and the legal formats
  tlp_kind_e kind;
  logic fmt_ok;

  always_comb begin
    kind   = KIND_BAD;
    fmt_ok = 1'b0;
    casez (dw0.typ)
      TYP_MEM: begin
        kind   = has_data ? KIND_MWR : KIND_MRD;
        fmt_ok = 1'b1;
      end
      TYP_MEM_LK: begin
        kind   = KIND_MRD_LK;
        fmt_ok = !has_data;
      end
      TYP_IO: begin
        kind   = has_data ? KIND_IOWR : KIND_IORD;
        fmt_ok = !is_4dw;
      end
      TYP_CFG0: begin
        kind   = has_data ? KIND_CFGWR0 : KIND_CFGRD0;
        fmt_ok = !is_4dw;
      end
      TYP_CFG1: begin
        kind   = has_data ? KIND_CFGWR1 : KIND_CFGRD1;
        fmt_ok = !is_4dw;
      end
      TYP_CPL, TYP_CPL_LK: begin
        kind   = KIND_CPL;
        fmt_ok = !is_4dw;
      end
      TYP_FETCH_ADD, TYP_SWAP, TYP_CAS: begin
        kind   = KIND_ATOMIC;
        fmt_ok = has_data;
      end
      5'b10???: begin
        kind   = KIND_MSG;
        fmt_ok = is_4dw && dw0.typ[2:1] != 2'b11;
      end
      default: begin
        kind   = KIND_BAD;
        fmt_ok = 1'b0;
      end
    endcase
    if (is_prefix || fmt_reserved || !fmt_ok) kind = KIND_BAD;
  end

  // Classify for credits, looking past one prefix
  logic [2:0] own_class;
  logic [2:0] inner_class;
  logic charge;
  cls_e cls;
  logic charge_data;
  logic [LEN_W-1:0] charge_len;
  logic [2:0] charge_tc;

  assign own_class   = credit_class(dw0.fmt[2], dw0.fmt[1], dw0.typ);
  assign inner_class = credit_class(inner_dw0.fmt[2], inner_dw0.fmt[1], inner_dw0.typ);

  always_comb begin
    if (is_prefix) begin
      charge = inner_class[2];
      cls = cls_e'(inner_class[1:0]);
      charge_data = inner_dw0.fmt[1];
      charge_len = inner_dw0.length;
      charge_tc = inner_dw0.tc;
    end else begin
      charge = own_class[2];
      cls = cls_e'(own_class[1:0]);
      charge_data = has_data;
      charge_len = dw0.length;
      charge_tc = dw0.tc;
    end
  end

  // Size the payload and the cells
  logic [PAYLOAD_DW_W-1:0] req_dws;
  logic [PAYLOAD_DW_W-1:0] payload_dws;
  logic [PAYLOAD_DW_W-1:0] charge_dws;
  logic [  TOTAL_DW_W-1:0] total_dws;

  assign req_dws = {dw0.length == '0, dw0.length};
  assign payload_dws = has_data ? req_dws : '0;
  assign charge_dws = charge_data ? {charge_len == '0, charge_len} : '0;
  assign total_dws = TOTAL_DW_W'(HDR_DWS) + TOTAL_DW_W'(payload_dws) + TOTAL_DW_W'(dw0.td);
  assign cells_wide = (total_dws + TOTAL_DW_W'(CELL_DWS - 1)) >> $clog2(CELL_DWS);

  // Check the payload against Max Payload Size
  logic [PAYLOAD_DW_W-1:0] mps_dws;
  logic over_mps;

  always_comb begin
    unique case (i_mps)
      MPS_128: mps_dws = PAYLOAD_DW_W'(32);
      MPS_256: mps_dws = PAYLOAD_DW_W'(64);
      default: mps_dws = PAYLOAD_DW_W'(128);
    endcase
  end

  assign over_mps = has_data && payload_dws > mps_dws;

  // Check 4 KiB crossing of memory requests
  logic is_mem;
  logic [ADDR_DW_W-1:0] addr_dw;
  logic [PAYLOAD_DW_W:0] page_end;
  logic cross_4k;

  assign is_mem = kind == KIND_MRD || kind == KIND_MWR || kind == KIND_MRD_LK ||
      kind == KIND_ATOMIC;
  assign addr_dw = is_4dw ? dw3[11:2] : dw2[11:2];
  assign page_end = (PAYLOAD_DW_W + 1)'(addr_dw) + (PAYLOAD_DW_W + 1)'(req_dws);
  assign cross_4k = is_mem && page_end > (PAYLOAD_DW_W + 1)'(PAGE_DWS);

  // Check byte enables
  logic [BE_W-1:0] first_be;
  logic [BE_W-1:0] last_be;
  logic be_checked;
  logic first_contig;
  logic last_contig;
  logic bad_be;
  logic io_cfg;

  assign first_be = dw1[3:0];
  assign last_be = dw1[7:4];
  assign io_cfg = kind == KIND_IORD || kind == KIND_IOWR || kind == KIND_CFGRD0 ||
      kind == KIND_CFGWR0 || kind == KIND_CFGRD1 || kind == KIND_CFGWR1;
  assign first_contig = first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
  assign last_contig = last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};

  // A read with TPH carries its steering tag in the byte enable fields
  assign be_checked = io_cfg || kind == KIND_MWR ||
      ((kind == KIND_MRD || kind == KIND_MRD_LK) && !dw0.th);

  always_comb begin
    bad_be = 1'b0;
    if (be_checked) begin
      if (req_dws == PAYLOAD_DW_W'(1)) begin
        bad_be = last_be != '0;
      end else begin
        bad_be = first_be == '0 || last_be == '0;
        if (req_dws > PAYLOAD_DW_W'(2)) bad_be = bad_be || !first_contig || !last_contig;
      end
    end
    if (io_cfg && req_dws != PAYLOAD_DW_W'(1)) bad_be = 1'b1;
  end

  // Check AtomicOp operand sizes
  logic bad_atomic;

  always_comb begin
    bad_atomic = 1'b0;
    if (kind == KIND_ATOMIC) begin
      if (dw0.typ == TYP_CAS) bad_atomic = !(req_dws inside {11'd2, 11'd4, 11'd8});
      else bad_atomic = !(req_dws inside {11'd1, 11'd2});
    end
  end

  // Check message codes against their routing
  msg_route_e msg_route;
  logic [7:0] msg_code;
  logic bad_msg;

  assign msg_route = msg_route_e'(dw0.typ[2:0]);
  assign msg_code  = dw1[7:0];

  always_comb begin
    bad_msg = 1'b0;
    if (kind == KIND_MSG) begin
      if (msg_code[7:3] == MSG_INTX_HI) begin
        bad_msg = msg_route != MRT_LOCAL;
      end else begin
        unique case (msg_code)
          MSG_PM_NAK, MSG_SLOT_POWER, MSG_LTR, MSG_OBFF: bad_msg = msg_route != MRT_LOCAL;
          MSG_PM_PME, MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL:
          bad_msg = msg_route != MRT_TO_RC;
          MSG_PME_TURN_OFF, MSG_UNLOCK: bad_msg = msg_route != MRT_BCAST;
          MSG_PME_TO_ACK: bad_msg = msg_route != MRT_GATHER;
          MSG_VENDOR0, MSG_VENDOR1: bad_msg = msg_route == MRT_BY_ADDR || msg_route == MRT_GATHER;
          default: bad_msg = 1'b0;
        endcase
      end
      if (!UPSTREAM && msg_route == MRT_BCAST) bad_msg = 1'b1;
    end
  end

  // Check that the TC maps to an enabled VC
  logic bad_tc;

  assign bad_tc = i_vc1_tc_map[charge_tc] && charge_tc != '0 && !i_vc1_en;

  // Gather the decoded fields
  logic is_cpl;

  assign is_cpl = kind == KIND_CPL;

  always_comb begin
    o_info.cls = cls;
    o_info.charge = charge;
    o_info.data_credits = CHARGE_W'((charge_dws + PAYLOAD_DW_W'(3)) >> 2);
    o_info.malformed = kind == KIND_BAD || over_mps || cross_4k || bad_be || bad_atomic || bad_msg ||
        bad_tc;
    o_info.ivc = i_vc1_en && i_vc1_tc_map[charge_tc] && charge_tc != '0;
    o_info.ep = dw0.ep;
    o_info.ro = dw0.attr[ATTR_RO] && i_ro_en;
    o_info.ido = dw0.attr2 && i_ido_req_en && cls == CLS_P;
    o_info.pass_p = o_info.ro && ((cls == CLS_NP && has_data) || cls == CLS_CPL);
    o_info.cells = CELL_CNT_W'(cells_wide);
    o_info.end_dw = (total_dws[2:0] == '0) ? DW_CNT_W'(CELL_DWS) : DW_CNT_W'(total_dws[2:0]);
    o_info.flow_id = is_cpl ? dw2[31:16] : dw1[31:16];
    o_info.flow_tag = is_cpl ? dw2[15:8] : '0;
    o_info.route.kind = kind;
    o_info.route.cls = cls;
    o_info.route.tc = dw0.tc;
    o_info.route.addr64 = is_4dw;
    o_info.route.addr = is_4dw ? {dw2, dw3[31:2], 2'b00} : {32'b0, dw2[31:2], 2'b00};
    o_info.route.req_id = dw1[31:16];
    o_info.route.tgt_id = dw2[31:16];
    o_info.route.msg_route = msg_route;
    o_info.route.msg_code = msg_code;
  end

endmodule
