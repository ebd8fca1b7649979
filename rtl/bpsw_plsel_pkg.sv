// Plane selection internal types

package bpsw_plsel_pkg;

  import bpsw_pkg::*;

  // Ack-requesting TLPs of one leaf in flight to one egress port
  localparam int ACK_DEPTH = 8;
  localparam int ACK_CNT_W = $clog2(ACK_DEPTH + 1);

  // Free-running bound-plane counters. The in-flight limit above keeps the
  // P of one stream between choice and ack below 2**(BOUND_W-1).
  localparam int BOUND_W = $clog2(ACK_DEPTH) + 2;
  localparam int OFF_W = ACK_CNT_W;

  // Flow entries are shared between streams, so their count has its own limit
  localparam int FLOW_CNT_W = 5;
  localparam logic [FLOW_CNT_W-1:0] FLOW_CNT_MAX = '1;

  // Depth estimate per plane and destination leaf, in TLPs
  localparam int DEPTH_W = 6;
  localparam int SCORE_W = DEPTH_W + 1;

  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [BOUND_W-1:0] sent;
    logic [BOUND_W-1:0] acked;
    logic [OFF_W-1:0] off_ro;
    logic [OFF_W-1:0] off_ido;
    logic wait_valid;
    logic [DESC_IDX_W-1:0] wait_desc;
    logic [BOUND_W-1:0] snap;
    logic reached;
  } stream_t;

  // Table change made by one dispatch decision
  typedef struct packed {
    logic valid;
    logic inc_bound;
    logic inc_ro;
    logic inc_ido;
    logic set_wait;
    logic [DESC_IDX_W-1:0] wait_desc;
    logic [BOUND_W-1:0] snap;
    logic clr_wait;
    logic rebind;
    logic [PLANE_W-1:0] plane;
    logic ordered_release;
  } stream_wr_t;

  typedef struct packed {
    logic valid;
    logic [PLANE_W-1:0] plane;
    logic [FLOW_IDX_W-1:0] idx;
  } flow_wr_t;

  // Ack held in a source queue; the egress port is the queue's own
  typedef struct packed {
    logic [LOCAL_W-1:0] src_local;
    logic vc;
    logic [PLANE_W-1:0] plane;
    ack_tag_t tag;
  } ack_rec_t;

  // Ack applied this cycle
  typedef struct packed {
    logic valid;
    logic [LOCAL_W-1:0] src_local;
    logic [PORT_W-1:0] dst_port;
    logic vc;
    logic [PLANE_W-1:0] plane;
    ack_tag_t tag;
  } ack_app_t;

  localparam int ACK_SLOTS = 2;

endpackage
