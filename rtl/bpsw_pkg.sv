// Baffin-PSW shared types

package bpsw_pkg;

  // Geometry
  // Widths are sized for the full switch. Reduced builds (PORTS_PER_LEAF = 2,
  // NUM_PLANES = 2) keep the same field widths and leave the upper codes unused.
  localparam int NUM_LEAVES = 4;
  localparam int MAX_PORTS_PER_LEAF = 8;
  localparam int MAX_PORTS = NUM_LEAVES * MAX_PORTS_PER_LEAF;
  localparam int MAX_PLANES = 8;
  localparam int PORT_W = $clog2(MAX_PORTS);
  localparam int LEAF_W = $clog2(NUM_LEAVES);
  localparam int LOCAL_W = $clog2(MAX_PORTS_PER_LEAF);
  localparam int PLANE_W = $clog2(MAX_PLANES);

  // Virtual channels and classes
  localparam int NUM_VCS = 2;
  localparam int NUM_CLASSES = 3;
  localparam int NUM_IVCS = NUM_VCS * NUM_CLASSES;
  localparam int IVC_W = $clog2(NUM_IVCS);
  localparam int NUM_TCS = 8;

  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } cls_e;

  // Internal VC: egress VC times class, index = vc * NUM_CLASSES + cls
  typedef struct packed {
    logic vc;
    cls_e cls;
  } ivc_t;

  // Cells
  localparam int CELL_W = 256;
  localparam int CELL_BYTES = CELL_W / 8;
  localparam int CELL_DWS = CELL_W / 32;
  localparam int DW_CNT_W = 4;
  localparam int HDR_W = 128;
  localparam int MAX_TLP_CELLS = 17;
  localparam int CELL_CNT_W = $clog2(MAX_TLP_CELLS + 1);

  // Link-down count of a port, modulo 8
  localparam int LINK_GEN_W = 3;

  // Packet buffer
  localparam int NUM_BANKS = 64;
  localparam int BANK_ROWS = 64;
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int LEAF_CELLS = NUM_BANKS * BANK_ROWS;
  localparam int BUF_HEAD_LAT = 1;

  // Two-cell storage units, one row of an adjacent bank pair. A port uses 256
  // units of its group at every size, so unit numbers are 8 bits.
  localparam int UNIT_CELLS = 2;
  localparam int GROUP_UNITS = 256;
  localparam int UNIT_W = $clog2(GROUP_UNITS);

  // Cell of a port's group: unit and cell within the unit
  typedef struct packed {
    logic [UNIT_W-1:0] unit;
    logic cell_idx;
  } buf_ptr_t;

  // Cycles from an accepted read to its data, and to the link of the unit read
  localparam int BUF_RD_LAT = 2;
  localparam int BUF_LINK_LAT = 1;

  // Per-port reservation, in units
  localparam int PORT_RES_UNITS = 253;
  localparam int INJ_RES_UNITS = 2;
  localparam int PORT_RES_CELLS = PORT_RES_UNITS * UNIT_CELLS;
  localparam int PORT_RES_DESCS = 66;
  localparam int INJ_RES_DESCS = 2;
  localparam int PORT_DESCS = PORT_RES_DESCS + INJ_RES_DESCS;
  localparam int DESC_IDX_W = $clog2(PORT_DESCS);
  localparam int AHEAD_W = $clog2(PORT_DESCS + 1);
  localparam int SEQ_W = 8;
  localparam int SCHED_WINDOW = 8;

  // Flow table
  localparam int FLOW_ENTRIES = 128;
  localparam int FLOW_IDX_W = $clog2(FLOW_ENTRIES);

  // Fabric
  localparam int TX_LANES = 2;
  localparam int FAB_BUF_CELLS = 10;
  localparam int FAB_VC_MAX = 5;
  localparam int FAB_CRD_W = $clog2(FAB_BUF_CELLS + 1);
  // Credits of each tx lane, shared by all internal VCs: the lane credit loop, from the
  // leaf's allocation to the allocation that can reuse the returned credit
  localparam int TX_LANE_CRD_INIT = 4;
  localparam int LEAF_OUT_W = $clog2(MAX_PORTS_PER_LEAF + MAX_PLANES);

  // Egress staging
  localparam int STG_CELLS = 64;
  localparam int STG_ADDR_W = $clog2(STG_CELLS);
  localparam int STG_BANKS = 2;
  localparam int STG_BANK_CELLS = STG_CELLS / STG_BANKS;

  // Egress credit: staging cells that each tx lends to the leaves, per internal VC, and the
  // number of TLPs that the lent cells may start. A leaf that asks gives back its unspent
  // balance and asks for at least ECR_ASK_MIN cells (ECR_ASK_MIN_NP for NP), or for two TLPs of
  // up to ECR_ASK_MAX cells together, and for one TLP per cell beyond the TLPs it asks for. An
  // unspent balance goes back after ECR_IDLE_CYCLES without an eligible TLP, or at once when the
  // tx recalls it. NP lends only its own allotment.
  localparam int ECR_W = $clog2(STG_CELLS + 1);
  localparam int ECR_ASK_MIN = 9;
  localparam int ECR_ASK_MIN_NP = 2;
  localparam int ECR_ASK_MAX = 18;
  localparam int ECR_NP_CELLS = 8;
  localparam int ECR_IDLE_CYCLES = 256;
  localparam int ECR_TLP_W = $clog2(ECR_ASK_MIN + 1);

  // Egress credit request or release, from a leaf's plane selection to one tx port of one leaf.
  // The request network has one channel a cycle per leaf pair.
  typedef struct packed {
    logic [LOCAL_W-1:0] dst_local;
    logic [IVC_W-1:0] ivc;
    logic ask;
    logic [ECR_W-1:0] give;
    logic [ECR_TLP_W-1:0] give_tlps;
    logic [CELL_CNT_W-1:0] cells;
    logic [ECR_TLP_W-1:0] tlps;
  } ecr_req_t;

  // Egress credit grant, from a tx port to one leaf, beside the tx port's acks. A recall goes to
  // every leaf and asks each to give back the unspent balances it holds for the tx port.
  typedef struct packed {
    logic [LEAF_W-1:0] leaf;
    logic [IVC_W-1:0] ivc;
    logic recall;
    logic [CELL_CNT_W-1:0] cells;
    logic [ECR_TLP_W-1:0] tlps;
  } ecr_grant_t;

  // Link flow control, PCIe units: one header, 16 data bytes
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;

  // Max Payload Size encoding (Device Control bits 7:5)
  localparam logic [2:0] MPS_128 = 3'd0;
  localparam logic [2:0] MPS_256 = 3'd1;
  localparam logic [2:0] MPS_512 = 3'd2;

  // TLP header, DW0 (bit numbers as in the PCIe header diagrams)
  typedef enum logic [2:0] {
    FMT_3DW      = 3'b000,
    FMT_4DW      = 3'b001,
    FMT_3DW_DATA = 3'b010,
    FMT_4DW_DATA = 3'b011,
    FMT_PREFIX   = 3'b100
  } fmt_e;

  typedef struct packed {
    fmt_e fmt;
    logic [4:0] typ;
    logic t9;
    logic [2:0] tc;
    logic t8;
    logic attr2;
    logic ln;
    logic th;
    logic td;
    logic ep;
    logic [1:0] attr;
    logic [1:0] at;
    logic [9:0] length;
  } tlp_dw0_t;

  // Type field values
  localparam logic [4:0] TYP_MEM = 5'b00000;
  localparam logic [4:0] TYP_MEM_LK = 5'b00001;
  localparam logic [4:0] TYP_IO = 5'b00010;
  localparam logic [4:0] TYP_CFG0 = 5'b00100;
  localparam logic [4:0] TYP_CFG1 = 5'b00101;
  localparam logic [4:0] TYP_CPL = 5'b01010;
  localparam logic [4:0] TYP_CPL_LK = 5'b01011;
  localparam logic [4:0] TYP_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYP_SWAP = 5'b01101;
  localparam logic [4:0] TYP_CAS = 5'b01110;
  localparam logic [1:0] TYP_MSG_HI = 2'b10;

  // Message routing subfield (Type[2:0] of a Msg or MsgD)
  typedef enum logic [2:0] {
    MRT_TO_RC     = 3'b000,
    MRT_BY_ADDR   = 3'b001,
    MRT_BY_ID     = 3'b010,
    MRT_BCAST     = 3'b011,
    MRT_LOCAL     = 3'b100,
    MRT_GATHER    = 3'b101,
    MRT_RSVD6     = 3'b110,
    MRT_RSVD7     = 3'b111
  } msg_route_e;

  // Attribute bits in DW0
  localparam int ATTR_RO = 1;

  // Completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;

  // Decoded TLP kind
  typedef enum logic [3:0] {
    KIND_MRD     = 4'd0,
    KIND_MWR     = 4'd1,
    KIND_IORD    = 4'd2,
    KIND_IOWR    = 4'd3,
    KIND_CFGRD0  = 4'd4,
    KIND_CFGWR0  = 4'd5,
    KIND_CFGRD1  = 4'd6,
    KIND_CFGWR1  = 4'd7,
    KIND_MSG     = 4'd8,
    KIND_CPL     = 4'd9,
    KIND_ATOMIC  = 4'd10,
    KIND_MRD_LK  = 4'd11,
    KIND_BAD     = 4'd15
  } tlp_kind_e;

  // Routing request, one per received TLP, rx to route
  typedef struct packed {
    tlp_kind_e kind;
    cls_e cls;
    logic [2:0] tc;
    logic addr64;
    logic [63:0] addr;
    logic [15:0] req_id;
    logic [15:0] tgt_id;
    msg_route_e msg_route;
    logic [7:0] msg_code;
  } route_req_t;

  // Routing outcome
  typedef enum logic [2:0] {
    RDISP_FWD   = 3'd0,
    RDISP_BCAST = 3'd1,
    RDISP_CFG   = 3'd2,
    RDISP_LOCAL = 3'd3,
    RDISP_UR    = 3'd4,
    RDISP_DROP  = 3'd5,
    // Terminated at the switch: dropped with its credits returned, and
    // reported to bpsw_err as EV_MSG
    RDISP_MSG   = 3'd6
  } route_disp_e;

  typedef struct packed {
    route_disp_e disp;
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    logic cfg_t0;
    logic src_fail;
  } route_rsp_t;

  // Cycles from a route request to its response
  localparam int ROUTE_LAT = 3;

  // Disposition held in a descriptor
  typedef enum logic [1:0] {
    DISP_FWD     = 2'd0,
    DISP_DISCARD = 2'd1,
    DISP_BCAST   = 2'd2,
    DISP_CFG     = 2'd3
  } disp_e;

  // Ordering queue descriptor, as enqueued by rx
  typedef struct packed {
    buf_ptr_t head;
    logic [CELL_CNT_W-1:0] cells;
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    cls_e cls;
    logic ro;
    logic ido;
    logic pass_p;
    logic [FLOW_IDX_W-1:0] flow_idx;
    disp_e disp;
    logic inj;
    logic cfg_t0;
    logic [LINK_GEN_W-1:0] link_gen;
  } desc_t;

  // Acknowledge tag carried on a start cell and returned in the ack
  typedef struct packed {
    logic on_bound;
    logic off_ro;
    logic off_ido;
    logic flow_vld;
    logic [FLOW_IDX_W-1:0] flow_idx;
  } ack_tag_t;

  // Routing sideband, meaningful on a start cell
  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic [PORT_W-1:0] src_port;
    logic [PLANE_W-1:0] plane;
    logic cfg_t0;
    logic ack_req;
    ack_tag_t tag;
    // Injected by the switch, and the ingress port's link-down count at the first beat
    logic inj;
    logic [LINK_GEN_W-1:0] link_gen;
  } cell_sb_t;

  // Cell on every internal link
  typedef struct packed {
    logic sop;
    logic eop;
    ivc_t ivc;
    logic [DW_CNT_W-1:0] dw_cnt;
    logic nullify;
    cell_sb_t sb;
    logic [CELL_W-1:0] data;
  } cell_t;

  // Ack from a tx port to the source leaf
  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic [PORT_W-1:0] dst_port;
    logic vc;
    cls_e cls;
    logic [PLANE_W-1:0] plane;
    ack_tag_t tag;
  } ack_t;

  // Path request from an ordering queue to plane selection
  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    cls_e cls;
    logic ro;
    logic ido;
    logic pass_p;
    logic [FLOW_IDX_W-1:0] flow_idx;
    logic [CELL_CNT_W-1:0] cells;
    logic [DESC_IDX_W-1:0] desc;
  } ps_req_t;

  // Path answer, PS_LAT cycles after the request; a grant commits the dispatch.
  // Local streams take their acks from the leaf's grant of the start cell.
  typedef struct packed {
    logic grant;
    logic [PLANE_W-1:0] plane;
    logic ack_req;
    ack_tag_t tag;
    logic [DESC_IDX_W-1:0] desc;
  } ps_rsp_t;

  localparam int PS_LAT = 2;


  // Injected TLP, always a single cell
  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    cls_e cls;
    logic [DW_CNT_W-1:0] dw_cnt;
    logic [CELL_W-1:0] data;
  } inj_t;

  // Release of a stored TLP back to its ingress credit accounting
  typedef struct packed {
    logic vc;
    cls_e cls;
    logic [CELL_CNT_W-1:0] cells;
    logic inj;
  } rel_t;

  // Packet handed from the ordering queues to the read port at a grant. A
  // broadcast copy keeps the units until the copies-outstanding count of the
  // broadcast reaches zero after its last copy was handed over.
  typedef struct packed {
    buf_ptr_t head;
    logic [CELL_CNT_W-1:0] cells;
    ivc_t ivc;
    logic [LEAF_OUT_W-1:0] out;
    logic [PORT_W-1:0] dst_port;
    logic [PLANE_W-1:0] plane;
    logic cfg_t0;
    logic ack_req;
    ack_tag_t tag;
    logic bcast;
    logic bcast_last;
    rel_t rel;
    logic [LINK_GEN_W-1:0] link_gen;
  } rdp_pkt_t;

  // Granted packets a read port queues per internal VC behind its open
  // packet. A single-cell packet holds its place for PS_LAT + 5 cycles, from
  // the cycle after the ordq picks it until the leaf answers its cell, so
  // this many queued and one open keep one such packet a cycle going.
  localparam int RDP_WAIT_DEPTH = PS_LAT + 5;
  localparam int RDP_ROOM_W = $clog2(RDP_WAIT_DEPTH + 1);

  // Error and message events. EV_MSG carries a message that the switch
  // terminates (INTx, PME_TO_Ack); EV_FATAL is a malformed TLP whose credit
  // class is unknown (reserved Fmt/Type), which contains the port.
  typedef enum logic [3:0] {
    EV_MALFORMED  = 4'd0,
    EV_UR_NP      = 4'd1,
    EV_UNROUTED_P = 4'd2,
    EV_POISONED   = 4'd3,
    EV_EGRESS_MPS = 4'd4,
    EV_SRC_VALID  = 4'd5,
    EV_CONTAIN_NP = 4'd6,
    EV_MSG        = 4'd7,
    EV_FATAL      = 4'd8
  } err_ev_e;

  // Link stamp of a UR completion that the switch makes for a request, in
  // start-cell bits that a completion without data leaves unused. It is the
  // requester port's link-down count when the request's first beat arrived,
  // taken by rx and sent with the receive-side error event, or carried with the
  // request to its egress port and returned in tx's containment event. The
  // requester port's tx drops an injected completion whose stamp is older than
  // its link, and clears the stamp before the link sees the cell.
  localparam int STAMP_VALID_BIT = CELL_W - 1;
  localparam int STAMP_GEN_LSB = STAMP_VALID_BIT - LINK_GEN_W;

  // Events from tx carry the NP's link stamp in EV_CONTAIN_NP and zero in every other kind
  typedef struct packed {
    err_ev_e kind;
    logic [PORT_W-1:0] src_port;
    logic [LINK_GEN_W-1:0] link_gen;
    logic [HDR_W-1:0] hdr;
  } err_ev_t;

  // UR completions a port may have pending in bpsw_err, equal to the NP header
  // credits it may have outstanding on its link across both VCs
  localparam int UR_QUEUE_DEPTH = 8;

  // Routing and control fields of one port function
  typedef struct packed {
    logic [7:0] pri_bus;
    logic [7:0] sec_bus;
    logic [7:0] sub_bus;
    logic mem_en;
    logic bus_master;
    logic [11:0] mem_base;
    logic [11:0] mem_limit;
    logic [43:0] pf_base;
    logic [43:0] pf_limit;
    logic [2:0] mps;
    logic ro_en;
    logic ido_req_en;
    logic ido_cpl_en;
    logic [NUM_TCS-1:0] vc1_tc_map;
    logic vc1_en;
    logic [3:0] vc0_weight;
    logic [3:0] vc1_weight;
    logic p2p_req_redirect;
    logic p2p_cpl_redirect;
    logic src_valid_en;
    logic contained;
    logic link_up;
  } port_cfg_t;

  // Helpers

  // Valid DWs of the end cell from the header in a start cell
  function automatic logic [DW_CNT_W-1:0] end_dw_count(logic [31:0] data);
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [10:0] payload;
    logic [2:0] last;
    dw0 = tlp_dw0_t'(data[31:0]);
    payload = '0;
    if (dw0.fmt[1]) payload = (dw0.length == '0) ? 11'd1024 : {1'b0, dw0.length};
    last = 3'(payload + 11'(dw0.td) + 11'd3);
    return DW_CNT_W'(last) + DW_CNT_W'(1);
  endfunction
  // Cells of a TLP from its header's first DW, by the rule rx stores it with and
  // egress credit spends it by: four header DWs, the payload and the digest
  function automatic logic [CELL_CNT_W-1:0] tlp_cells(logic [31:0] data);
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    logic [11:0] cells;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [11:0] total;
    dw0 = tlp_dw0_t'(data[31:0]);
    total = 12'(HDR_W / 32) + 12'(dw0.td);
    if (dw0.fmt[1]) total = total + ((dw0.length == '0) ? 12'd1024 : 12'(dw0.length));
    cells = (total + 12'(CELL_DWS - 1)) >> $clog2(CELL_DWS);
    return CELL_CNT_W'(cells);
  endfunction

  function automatic logic [IVC_W-1:0] ivc_index(ivc_t ivc);
    return IVC_W'(ivc.vc) * IVC_W'(NUM_CLASSES) + IVC_W'(ivc.cls);
  endfunction

  // Flow table index: stream plus requester ID (IDO P) or plus transaction ID (Cpl)
  function automatic logic [FLOW_IDX_W-1:0] flow_hash(logic [PORT_W-1:0] src_port,
                                                      logic [PORT_W-1:0] dst_port, logic vc,
                                                      logic [15:0] id, logic [7:0] tag);
    logic [34:0] key;
    key = {src_port, dst_port, vc, id, tag};
    return key[6:0] ^ key[13:7] ^ key[20:14] ^ key[27:21] ^ key[34:28];
  endfunction

endpackage
