// Plane selection internal types

package bpsw_plsel_pkg;

  import bpsw_pkg::*;

  // Ack-requesting TLPs of one leaf in flight to one egress port. Seven keeps
  // every per-stream count in three bits.
  localparam int ACK_DEPTH = 7;
  localparam int CNT_W = $clog2(ACK_DEPTH + 1);

  // Local P of one stream between grant and the leaf's grant of the start cell
  localparam int LOC_DEPTH = 7;

  // Flow entries are shared between streams, so their count has its own limit
  localparam int FLOW_CNT_W = 4;
  localparam logic [FLOW_CNT_W-1:0] FLOW_CNT_MAX = '1;

  // Depth estimate per plane and destination leaf, in TLPs
  localparam int DEPTH_W = 6;

  // Waits one ingress port holds at once
  localparam int WAIT_SLOTS = 4;
  localparam int WAIT_SLOT_W = $clog2(WAIT_SLOTS);

  // Cycles after a refused P in which a P of its stream is refused as well
  localparam int CHAIN_CYCLES = 3;

  // A plane stays held by a stream of plain P for one to two tick periods after
  // its last dispatch
  localparam int OCC_TICK_CYCLES = 32;
  localparam int OCC_TICK_W = $clog2(OCC_TICK_CYCLES);

  // Streams of one ingress port: remote egress ports, or local ones
  localparam int STREAM_IDX_W = $clog2((NUM_LEAVES - 1) * MAX_PORTS_PER_LEAF * NUM_VCS);

  typedef struct packed {
    logic is_local;
    logic [STREAM_IDX_W-1:0] idx;
  } stream_key_t;

  // Remote stream: bound plane, P in flight on it, and RO and IDO P off it
  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [CNT_W-1:0]   bound;
    logic [CNT_W-1:0]   off_ro;
    logic [CNT_W-1:0]   off_ido;
  } stream_t;

  // Waiting entry and the acks it still needs
  typedef struct packed {
    logic valid;
    stream_key_t key;
    logic [DESC_IDX_W-1:0] desc;
    logic [CNT_W-1:0] rem;
  } wait_t;

  // Table change made by one dispatch decision
  typedef struct packed {
    logic valid;
    logic inc_bound;
    logic inc_ro;
    logic inc_ido;
    logic inc_local;
    logic rebind;
    logic [PLANE_W-1:0] plane;
    logic set_wait;
    logic [WAIT_SLOT_W-1:0] set_slot;
    logic [DESC_IDX_W-1:0] wait_desc;
    logic [CNT_W-1:0] rem;
    logic clr_wait;
    logic [WAIT_SLOT_W-1:0] clr_slot;
    logic ordered_release;
  } stream_wr_t;

  typedef struct packed {
    logic valid;
    logic [PLANE_W-1:0] plane;
    logic [FLOW_IDX_W-1:0] idx;
  } flow_wr_t;

  // P decision kept for the refusal chain
  typedef struct packed {
    logic valid;
    stream_key_t key;
    logic [DESC_IDX_W-1:0] desc;
    logic denied;
  } p_decision_t;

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

  // Egress credit entry per egress port and internal VC. A grant is at most
  // ECR_ASK_MAX cells and ECR_ASK_MIN TLPs, and the balance and its count are
  // given back with every ask, so they never exceed that.
  localparam int ECR_IDX_W = $clog2(MAX_PORTS * NUM_IVCS);

  typedef enum logic [1:0] {
    ECR_IDLE = 2'd0,
    ECR_OUT  = 2'd1,
    ECR_HELD = 2'd2
  } ecr_state_e;

  typedef struct packed {
    logic [CELL_CNT_W-1:0] bal;
    logic [ECR_TLP_W-1:0] tlps;
    ecr_state_e state;
    logic [LOCAL_W-1:0] owner;
    logic used;
    logic stale;
  } ecr_entry_t;

endpackage
