// Ordering queue internal types

package bpsw_ordq_pkg;

  import bpsw_pkg::*;

  // Window of the oldest entries of one queue
  localparam int WIN_W = $clog2(SCHED_WINDOW);
  localparam int QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int QUEUE_W = $clog2(QUEUES);

  // Output cells a read port may hold or have in flight
  localparam int OUT_DEPTH = 4;

  // Granted packets queued behind the open packet of an internal VC, enough
  // for one request a cycle through the plsel round trip
  localparam int WAIT_DEPTH = PS_LAT + 1;
  localparam int WAIT_W = $clog2(WAIT_DEPTH + 1);
  localparam int WAIT_P_W = $clog2(WAIT_DEPTH);

  // Granted packets whose start cells have not been read
  localparam int START_ORDER_DEPTH = (WAIT_DEPTH + 1) * NUM_IVCS;

  // Descriptor fields the scheduler compares
  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    logic ro;
    logic ido;
    logic pass_p;
    logic [FLOW_IDX_W-1:0] flow_idx;
    disp_e disp;
  } oq_key_t;

  typedef struct packed {
    logic [DESC_IDX_W-1:0] idx;
    logic [SEQ_W-1:0] seq;
    oq_key_t key;
    logic retry;
    logic pending;
  } oq_slot_t;

  // Packet handed to the read port at a grant
  typedef struct packed {
    logic [CELL_ADDR_W-1:0] head;
    ivc_t ivc;
    logic [LEAF_OUT_W-1:0] out;
    logic [PORT_W-1:0] dst_port;
    logic [PLANE_W-1:0] plane;
    logic rsvd;
    logic cfg_t0;
    logic ack_req;
    ack_tag_t tag;
    logic free;
    rel_t rel;
  } oq_pkt_t;

  // The length, head and class stay in the descriptor store
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic oq_key_t key_of(desc_t desc);
    /* verilator lint_on UNUSEDSIGNAL */
    oq_key_t key;
    key.dst_port = desc.dst_port;
    key.dst_vc = desc.dst_vc;
    key.ro = desc.ro;
    key.ido = desc.ido;
    key.pass_p = desc.pass_p;
    key.flow_idx = desc.flow_idx;
    key.disp = desc.disp;
    return key;
  endfunction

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

endpackage
