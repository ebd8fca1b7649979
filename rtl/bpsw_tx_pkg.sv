// Egress port types

package bpsw_tx_pkg;

  import bpsw_pkg::*;

  // Staging geometry
  localparam int TX_CNT_W = $clog2(STG_CELLS + 1);
  localparam int BANK_ADDR_W = $clog2(STG_BANK_CELLS);
  localparam int BANK_CNT_W = $clog2(STG_BANK_CELLS + 1);

  // Link data credits of one TLP, with one code for a TLP over Max Payload Size
  localparam int NEED_W = $clog2(MAX_TLP_CELLS * CELL_BYTES / 16 + 1);
  localparam logic [NEED_W-1:0] NEED_BAD = '1;

  // NP cells a class may hold in staging, which also bounds its TLPs there
  localparam int NP_STG_CELLS = ECR_NP_CELLS;

  // Egress credit pool: NP allotments, a reserve per P and Cpl class, and the shared remainder
  localparam int ECR_RESERVE = 4;
  localparam int ECR_SHARED = STG_CELLS - NUM_VCS * ECR_NP_CELLS - NUM_VCS * 2 * ECR_RESERVE;

  // VC arbitration weight field: weight + 1 TLPs a turn
  localparam int VC_WEIGHT_W = 4;

  // Acks waiting for the ack network. Lane credits are withheld while ACKQ_HOLD or more wait,
  // which leaves room for every cell the lanes may still deliver.
  localparam int ACKQ_DEPTH = 8;
  localparam int ACKQ_HOLD = 3;

  // Ingress port of a staged NP, and that port's link-down count at its first beat
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [LINK_GEN_W-1:0] link_gen;
  } np_origin_t;

  // Ack fields kept per queued start cell
  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic vc;
    cls_e cls;
    logic [PLANE_W-1:0] plane;
    ack_tag_t tag;
  } tx_ack_t;

endpackage
