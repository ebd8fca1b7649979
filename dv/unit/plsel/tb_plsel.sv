// Plane selection testbench

`timescale 1ns / 1ps

module tb_plsel;
  import bpsw_pkg::*;

  parameter int LEAF_ID = 1;
  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int MAX_CYCLES = 400_000;
  // Acks come back no sooner than the path from choice to staging allows
  localparam int ACK_MIN_DELAY = 14;
  localparam int WAIT_BOUND = 6000;
  // Cycles from an ask on the request network to the modelled tx's grant
  localparam int ECG_DELAY = 3;
  // Every port asks for two balances on one channel, which carries one ask a cycle
  localparam int IDLE_GRANT_LIMIT = 24 + 2 * PPL + ECG_DELAY + PS_LAT;
  // Modelled tx pools per egress port and internal VC
  localparam int POOL_PC = 24;
  localparam int POOL_NP = ECR_NP_CELLS;
  localparam int QUEUE_LIMIT = 24;
  // Width of the depth estimate per plane and destination leaf
  localparam int DEPTH_BITS = 6;
  // Ack-requesting TLPs in flight to one egress port
  localparam int ACK_DEPTH_MODEL = 7;
  // Wait slots of one ingress port
  localparam int WAIT_SLOTS_MODEL = 4;
  // A read that holds a wait slot needs at most ACK_DEPTH_MODEL acks, which
  // the bench returns within about 60 cycles, and one egress credit ask
  localparam int WAIT_SLOT_BOUND = 200;
  // A recalled or unspendable balance goes back within one release sweep of
  // its channel, which stops at most two cycles at each of its entries
  localparam int SWEEP_BOUND = 2 * PPL * NUM_IVCS + 16;

  // One TLP offered by a port
  class Tlp;
    int id;
    int port;
    int dst;
    bit vc;
    cls_e cls;
    bit ro;
    bit ido;
    bit pass_p;
    bit with_data;
    int flow;
    int cells;
    int desc;
    bit remote;
    longint arrival;
    longint first_req = -1;
    longint req_at;
    longint granted_at;
    longint acked_at = -1;
    bit requested;
    bit granted;
    bit acked;
    int plane;
    ack_tag_t tag;
    bit ack_req;
    longint ack_due;
    int denies;
    int expect_plane = -1;
    bit credit_seen;
    int row_peers;
  endclass

  // Cell waiting for its uplink
  typedef struct {
    int dst;
    bit start;
    bit ack_req;
  } up_cell_t;

  // A P decision, for the refusal chain
  typedef struct {
    longint req_at;
    int id;
    int dst;
    bit vc;
    bit denied;
  } p_decision_t;

  typedef struct {
    longint at;
    Tlp tlp;
  } pend_t;

  // Remote grant that needs an ack, by the cycle of its decision
  typedef struct {
    longint at;
    int leaf;
    int plane;
  } pick_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PPL-1:0] req_valid;
  ps_req_t [PPL-1:0] req;
  logic [PPL-1:0] rsp_valid;
  ps_rsp_t [PPL-1:0] rsp;
  logic [NUM_PORTS-1:0] ack_valid;
  ack_t [NUM_PORTS-1:0] ack;
  logic [PPL-1:0] loc_ack_valid;
  ack_t [PPL-1:0] loc_ack;
  logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
  logic [NUM_PLANES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
  logic [NUM_PLANES-1:0] up_valid;
  cell_t [NUM_PLANES-1:0] up_cell;
  logic [NUM_LEAVES-1:0] ecr_valid;
  ecr_req_t [NUM_LEAVES-1:0] ecr;
  logic [NUM_PORTS-1:0] ecg_valid;
  ecr_grant_t [NUM_PORTS-1:0] ecg;

  // Model state as of the cycle being checked, for the assertions below
  logic [PPL-1:0] sva_grant;
  logic [PPL-1:0] sva_flow_busy;
  logic [PPL-1:0][PLANE_W-1:0] sva_flow_plane;
  logic [PPL-1:0] sva_needs_p_acked;
  logic [PPL-1:0] sva_stream_busy;
  logic [PPL-1:0] sva_plain_p;
  logic [PPL-1:0] sva_plain_plane_ok;
  logic [PPL-1:0] sva_needs_flow;
  logic [PPL-1:0][FLOW_IDX_W-1:0] sva_flow_idx;
  logic sva_idle;
  logic [PPL-1:0] sva_idle_probe;

  bpsw_plsel #(
      .LEAF_ID(LEAF_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF),
      .NUM_PLANES(NUM_PLANES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .i_ack_valid(ack_valid),
      .i_ack(ack),
      .i_loc_ack_valid(loc_ack_valid),
      .i_loc_ack(loc_ack),
      .o_ecr_valid(ecr_valid),
      .o_ecr(ecr),
      .i_ecg_valid(ecg_valid),
      .i_ecg(ecg),
      .i_tx_crd_avail(tx_crd_avail),
      .i_up_crd_avail(up_crd_avail),
      .i_up_valid(up_valid),
      .i_up_cell(up_cell)
  );

  always #5 clk = ~clk;

  // Checks and counters
  longint unsigned passed = 0;
  longint unsigned failed = 0;
  longint now = 0;
  string test_name = "random";
  int seed = 1;
  int cycles = 40000;
  int reset_at = -1;
  int next_id = 0;
  int in_reset = 0;
  bit running = 1'b0;

  Tlp queue[PPL][$];
  pend_t pending[PPL][$];
  Tlp inflight[PPL][$];
  Tlp flow_inflight[$];
  Tlp fabric[NUM_PLANES][NUM_IVCS][$];
  up_cell_t up_queue[NUM_PLANES][$];
  // Modelled egress credit: tx pools and pending asks, credit returns, and this leaf's balances
  typedef struct {
    int leaf;
    int cells;
    int tlps;
    longint at;
  } ecr_pend_t;
  typedef struct {
    longint at;
    int port;
    int ivc;
    int cells;
  } ecr_ret_t;
  int pool[NUM_PORTS][NUM_IVCS];
  int pool_size[NUM_IVCS];
  ecr_pend_t txq[NUM_PORTS][NUM_IVCS][$];
  ecr_ret_t returns[$];
  int m_bal[NUM_PORTS][NUM_IVCS];
  int m_tlps[NUM_PORTS][NUM_IVCS];
  bit m_out[NUM_PORTS][NUM_IVCS];
  // Recall of a balance and whether its release is due, and when the balance became unspendable
  longint m_recall_at[NUM_PORTS][NUM_IVCS];
  bit m_recall_due[NUM_PORTS][NUM_IVCS];
  longint m_odd_at[NUM_PORTS][NUM_IVCS];
  bit m_owner[NUM_PORTS][NUM_IVCS][PPL];
  bit m_held[NUM_PORTS][NUM_IVCS];
  bit m_hold_short[NUM_PORTS][NUM_IVCS];
  bit m_pair[NUM_PORTS][NUM_IVCS];
  longint m_touch[NUM_PORTS][NUM_IVCS];
  // Last response to a request for a balance, and the last recall of each egress port. A recall
  // releases only a balance that was not used since the last recall or idle tick.
  longint m_used_at[NUM_PORTS][NUM_IVCS];
  longint m_port_recall_at[NUM_PORTS];
  longint m_grant_at[NUM_PORTS][NUM_IVCS];
  longint m_last_ask[NUM_PORTS][NUM_IVCS][PPL];
  int other_bal[NUM_PORTS][NUM_IVCS][NUM_LEAVES];
  bit other_out[NUM_PORTS][NUM_IVCS][NUM_LEAVES];
  bit np_stall[NUM_PORTS];
  int other_pct = 0;
  // Grants of fewer TLPs than asked, recalls, and a grant count or recall that a directed test sets
  int trim_pct = 0;
  int recall_pct = 0;
  int trim_to = -1;
  longint recall_cycle = -1;
  int recall_port = -1;
  int n_trims = 0;
  int n_recalls = 0;
  int n_recall_releases = 0;
  int n_recall_due_met = 0;
  int n_odd_releases = 0;
  // Idle ticks of the egress credit table, which clear its use marks as a recall does
  bit tick_seen;
  always @(posedge clk) if (dut.u_ecr.tick) tick_seen = 1'b1;
  bit ask_always = 1'b0;
  bit ask_all_next = 1'b0;
  Tlp refused_now[$];
  Tlp first_after_reset;
  longint first_cycle_after_reset;
  int n_asks = 0;
  int n_releases = 0;
  int n_ecr_grants = 0;
  int n_other_grants = 0;
  int n_held_spends = 0;
  int n_first_asks = 0;
  int n_double_asks = 0;
  longint last_release_gap = 0;
  Tlp loc_inflight[PPL][$];
  p_decision_t p_decisions[PPL][$];
  longint loc_hold_until[PPL];
  bit desc_used[PPL][PORT_DESCS];
  bit flows_asked[int];
  int plane_ack_pct[NUM_PLANES];
  bit plane_frozen[NUM_PLANES];
  bit generate_on = 1'b1;
  bit credits_full = 1'b0;
  bit credit_rotate = 1'b0;
  bit credits_held = 1'b0;
  int held_flow = -1;
  // TLP that each port offers alone, and the modelled tx pools held at zero
  Tlp offer_only[PPL];
  bit pool_frozen[NUM_PORTS][NUM_IVCS];

  // Conflict test: port 0 asks only in its phase, port 1 asks every cycle but not for its held TLP
  bit steady_on = 1'b0;
  int steady_period;
  int steady_phase;
  Tlp steady_held;

  // Coverage of the scenarios the directed tests must reach
  int n_grants = 0;
  int n_denies = 0;
  int n_off_ro = 0;
  int n_off_ido = 0;
  int n_ido_behind = 0;
  int n_waited_plain = 0;
  int n_same_cycle_flow = 0;
  int n_same_cycle_req = 0;
  int n_next_cycle_flow = 0;
  int n_local = 0;
  int n_local_acks = 0;
  int n_local_waited = 0;
  int n_follow = 0;
  int n_chained = 0;
  int n_choice_checked = 0;
  int n_rebinds = 0;

  // Last dispatch of each stream (port, egress port and VC) on its bound plane, by plane
  longint bound_last[PPL][NUM_PORTS*2][NUM_PLANES];
  int n_bind_checked = 0;
  int n_bind_open = 0;

  // First dispatch of each stream's current run on a plane, and whether the
  // stream surely took the plane then
  longint run_start[PPL][NUM_PORTS*2][NUM_PLANES];
  bit run_holds[PPL][NUM_PORTS*2][NUM_PLANES];
  int n_hold_refused = 0;
  int n_hold_ended = 0;

  // Bound plane per port and stream (egress port and VC), recent grants and rebinds
  int bound_plane[PPL][int];
  pick_t picks[$];
  pick_t rebinds[$];
  int last_flow_grant_cycle[FLOW_ENTRIES];
  int last_flow_grant_port[FLOW_ENTRIES];

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("[%0d] FAIL %s", now, what);
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic bit is_remote(int dst);
    return dst / PPL != LEAF_ID;
  endfunction

  function automatic int global_port(int local_index);
    return LEAF_ID * PPL + local_index;
  endfunction

  function automatic string kind(Tlp t);
    string s;
    s = $sformatf("%s#%0d p%0d->%0d vc%0d", t.cls.name(), t.id, global_port(t.port), t.dst, t.vc);
    if (t.ro) s = {s, " RO"};
    if (t.ido) s = {s, " IDO"};
    if (t.pass_p) s = {s, " pass_p"};
    if (t.cls != CLS_NP) s = {s, $sformatf(" flow%0d", t.flow)};
    return s;
  endfunction

  // In flight at cycle c: granted earlier and not acked by then
  function automatic bit in_flight_at(Tlp t, longint c);
    return !t.acked || t.acked_at > c;
  endfunction

  // Build one TLP
  function automatic Tlp make_tlp(int port, int dst, bit vc, cls_e cls, bit ro, bit ido, bit with_data,
                                  int flow, int cells);
    Tlp t = new();
    int d;
    t.id = next_id++;
    t.port = port;
    t.dst = dst;
    t.vc = vc;
    t.cls = cls;
    t.ro = ro;
    t.ido = (cls == CLS_P) ? ido : 1'b0;
    t.pass_p = (cls == CLS_NP) ? (ro && with_data) : (cls == CLS_CPL) ? ro : 1'b0;
    t.with_data = with_data;
    t.flow = (cls == CLS_NP) ? 0 : flow;
    t.cells = cells;
    t.remote = is_remote(dst);
    t.arrival = now;
    d = -1;
    for (int k = 0; k < PORT_DESCS; k++)
      if (!desc_used[port][k] && d < 0) d = k;
    desc_used[port][d] = 1'b1;
    t.desc = d;
    return t;
  endfunction

  // Random destination of a port, a few local and remote streams
  function automatic int pick_dst(int port);
    int d;
    if (chance(25)) begin
      d = LEAF_ID * PPL + urand(0, PPL - 1);
      if (d == global_port(port)) d = LEAF_ID * PPL + (port + 1) % PPL;
      return d;
    end
    d = ((LEAF_ID + 1 + urand(0, NUM_LEAVES - 2)) % NUM_LEAVES) * PPL + urand(0, (PPL > 2) ? 2 : 1);
    return d;
  endfunction

  function automatic Tlp random_tlp(int port);
    cls_e cls;
    int r = urand(0, 99);
    int flow;
    bit with_data = chance(50);
    cls = (r < 50) ? CLS_P : (r < 75) ? CLS_NP : CLS_CPL;
    // Small shared pool, so ports and streams meet in the flow table
    flow = urand(0, 5) * 19 + 3;
    return make_tlp(port, pick_dst(port), chance(50), cls, chance(30), chance(30), with_data, flow,
                    (cls == CLS_NP) ? (with_data ? urand(1, 2) : 1) : urand(1, 17));
  endfunction

  // Ordering queue rules, so requests come in an order the ordq allows. A P
  // may follow an older P of its stream that is still at plane selection, and
  // waits while a younger P of its stream is there.
  function automatic bit eligible(int port, int index);
    Tlp t = queue[port][index];
    if (t.requested) return 1'b0;
    foreach (queue[port][k]) begin
      Tlp e = queue[port][k];
      if (k == index || e.dst != t.dst || e.vc != t.vc) continue;
      if (k > index) begin
        if (t.cls == CLS_P && e.cls == CLS_P && e.requested) return 1'b0;
        continue;
      end
      if (t.cls == CLS_P && e.cls == CLS_P && !t.ro && !(t.ido && e.flow != t.flow) && !e.requested) return 1'b0;
      if (t.cls != CLS_P && e.cls == CLS_P && !t.pass_p) return 1'b0;
      if (t.cls == CLS_CPL && e.cls == CLS_CPL && e.flow == t.flow) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected ack tag shape of a granted remote TLP
  task automatic check_tag(Tlp t, ps_rsp_t r);
    int kinds = int'(r.tag.on_bound) + int'(r.tag.off_ro) + int'(r.tag.off_ido);
    string who = kind(t);
    if (t.cls == CLS_CPL) begin
      check(r.tag.flow_vld && int'(r.tag.flow_idx) == t.flow && kinds == 0,
            $sformatf("%s: Cpl tag must count in its flow entry only (tag %p)", who, r.tag));
    end else if (t.ro && !t.ido) begin
      check(kinds == 1 && !r.tag.off_ido && !r.tag.flow_vld,
            $sformatf("%s: RO P tag must be on_bound or off_ro (tag %p)", who, r.tag));
    end else if (t.ido && !t.ro) begin
      check(kinds == 1 && !r.tag.off_ro && r.tag.flow_vld && int'(r.tag.flow_idx) == t.flow,
            $sformatf("%s: IDO P tag must be on_bound or off_ido with its flow (tag %p)", who, r.tag));
    end else if (t.ro && t.ido) begin
      check(kinds == 1, $sformatf("%s: RO IDO P tag must name one count (tag %p)", who, r.tag));
    end else begin
      check(r.tag.on_bound && kinds == 1 && !r.tag.flow_vld,
            $sformatf("%s: plain P tag must be on_bound only (tag %p)", who, r.tag));
    end
  endtask

  // Ordering, pinning and tag checks of one grant
  task automatic check_grant(Tlp t, ps_rsp_t r, int slot);
    longint c = t.req_at;
    bit plain = t.cls == CLS_P && !t.ro && !t.ido;
    bit needs_acked = t.cls != CLS_P && !t.pass_p;
    bit busy = 1'b0;
    bit plain_ok = 1'b1;
    bit flow_busy = 1'b0;
    int flow_plane = 0;
    string entry = (t.cls == CLS_NP) ? (t.with_data ? "C2a" : "B2a") : "D2a";

    check(r.ack_req == (t.remote ? t.cls != CLS_NP : t.cls == CLS_P), $sformatf("%s: ack_req %0b", kind(t),
                                                                              r.ack_req));

    // P of one stream leave in order unless a relaxation lets them pass
    foreach (queue[t.port][k]) begin
      Tlp e = queue[t.port][k];
      if (e == t || e.id > t.id || e.dst != t.dst || e.vc != t.vc || e.cls != CLS_P || t.cls != CLS_P) continue;
      if (!t.ro && !(t.ido && e.flow != t.flow))
        check(1'b0, $sformatf("A2a: %s granted while earlier %s of its port is not", kind(t), kind(e)));
    end

    // A P asked for within CHAIN_CYCLES after a refused P of its stream is refused too
    if (t.cls == CLS_P)
      foreach (p_decisions[t.port][k]) begin
        p_decision_t d = p_decisions[t.port][k];
        if (d.denied && d.id != t.id && d.dst == t.dst && d.vc == t.vc && t.req_at > d.req_at
            && t.req_at - d.req_at <= 3)
          check(1'b0, $sformatf("%s granted %0d cycles after a refused P of its stream was asked for", kind(t),
                                t.req_at - d.req_at));
      end

    // Local streams: an NP or Cpl that may not pass P waits for the leaf to take every earlier P
    if (!t.remote) begin
      n_local++;
      foreach (loc_inflight[t.port][k]) begin
        Tlp e = loc_inflight[t.port][k];
        if (e.dst != t.dst || e.vc != t.vc || e.id > t.id || !in_flight_at(e, c)) continue;
        if (needs_acked) begin
          busy = 1'b1;
          check(1'b0, $sformatf("%s: local %s granted while earlier %s is not taken by the leaf", entry, kind(t),
                                kind(e)));
        end
      end
      if (needs_acked && !busy) passed++;
      if (needs_acked && t.denies > 0) n_local_waited++;
      check(r.tag.on_bound == (t.cls == CLS_P) && !r.tag.off_ro && !r.tag.off_ido && !r.tag.flow_vld,
            $sformatf("%s: local tag %p", kind(t), r.tag));
      sva_grant[slot] = 1'b1;
      sva_needs_p_acked[slot] = needs_acked;
      sva_stream_busy[slot] = busy;
      return;
    end
    check(int'(r.plane) < NUM_PLANES, $sformatf("%s: plane %0d out of range", kind(t), r.plane));
    if (t.expect_plane >= 0) begin
      check(int'(r.plane) == t.expect_plane, $sformatf("%s: plane %0d, expected plane %0d from credits and depths",
                                                       kind(t), r.plane, t.expect_plane));
      n_choice_checked++;
    end
    if (t.cls != CLS_NP) check_tag(t, r);

    foreach (inflight[t.port][k]) begin
      Tlp e = inflight[t.port][k];
      if (e.cls != CLS_P || e.dst != t.dst || e.vc != t.vc || !in_flight_at(e, c)) continue;
      // P that arrived after this TLP may be ahead of it in the fabric
      if (e.id < t.id) busy = 1'b1;
      if (plain && e.plane != int'(r.plane)) plain_ok = 1'b0;
      if (plain)
        check(e.plane == int'(r.plane),
              $sformatf("A2a: %s granted on plane %0d while earlier %s is unacked on plane %0d", kind(t),
                        r.plane, kind(e), e.plane));
      if (t.cls == CLS_P && t.ido && !t.ro && e.flow == t.flow && e.id < t.id) n_ido_behind++;
      if (t.cls == CLS_P && t.ido && !t.ro && e.flow == t.flow && e.id < t.id)
        check(e.plane == int'(r.plane),
              $sformatf("A2a: %s granted on plane %0d while earlier %s of its requester is on plane %0d",
                        kind(t), r.plane, kind(e), e.plane));
      if (needs_acked && e.id < t.id)
        check(1'b0, $sformatf("%s: %s granted while earlier %s is unacked", entry, kind(t), kind(e)));
      if (t.cls == CLS_P && r.tag.on_bound && e.tag.on_bound)
        check(e.plane == int'(r.plane),
              $sformatf("%s on_bound plane %0d while earlier on_bound %s is unacked on plane %0d", kind(t),
                        r.plane, kind(e), e.plane));
      if (t.cls == CLS_P && (r.tag.off_ro || r.tag.off_ido) && e.tag.on_bound)
        check(e.plane != int'(r.plane),
              $sformatf("%s counted off the bound plane but sent on plane %0d, the bound plane of %s",
                        kind(t), r.plane, kind(e)));
    end
    if (needs_acked && !busy) passed++;

    // Pinned flow entries, shared by every port of the leaf
    if (r.tag.flow_vld) begin
      foreach (flow_inflight[k]) begin
        Tlp e = flow_inflight[k];
        if (e.tag.flow_idx != r.tag.flow_idx || !in_flight_at(e, c)) continue;
        flow_busy = 1'b1;
        flow_plane = e.plane;
        check(e.plane == int'(r.plane),
              $sformatf("%s: flow entry %0d granted on plane %0d while %s is in flight on plane %0d (%s)",
                        (t.cls == CLS_CPL) ? "D5b" : "A2a", r.tag.flow_idx, r.plane, kind(e), e.plane,
                        kind(t)));
      end
      if (last_flow_grant_cycle[r.tag.flow_idx] == now && last_flow_grant_port[r.tag.flow_idx] != t.port)
        n_same_cycle_flow++;
      if (last_flow_grant_cycle[r.tag.flow_idx] == now - 1 && last_flow_grant_port[r.tag.flow_idx] != t.port)
        n_next_cycle_flow++;
      last_flow_grant_cycle[r.tag.flow_idx] = int'(now);
      last_flow_grant_port[r.tag.flow_idx] = t.port;
    end

    sva_grant[slot] = 1'b1;
    sva_needs_flow[slot] = t.cls == CLS_CPL || (t.cls == CLS_P && t.ido && !t.ro);
    sva_flow_idx[slot] = FLOW_IDX_W'(t.flow);
    sva_flow_busy[slot] = flow_busy;
    sva_flow_plane[slot] = PLANE_W'(flow_plane);
    sva_needs_p_acked[slot] = needs_acked;
    sva_stream_busy[slot] = busy;
    sva_plain_p[slot] = plain;
    sva_plain_plane_ok[slot] = plain_ok;
    if (r.tag.off_ro) n_off_ro++;
    if (r.tag.off_ido) n_off_ido++;
    if (plain && t.denies > 0) n_waited_plain++;
  endtask


  function automatic int ivc_of(bit vc, cls_e cls);
    return int'(vc) * NUM_CLASSES + int'(cls);
  endfunction

  function automatic int ask_of(Tlp t);
    int least = (t.cls == CLS_NP) ? ECR_ASK_MIN_NP : ECR_ASK_MIN;
    return (t.cells > least) ? t.cells : least;
  endfunction

  // TLP count of an ask of some cells for TLPs of some cells in all: one per
  // TLP, and one per cell above theirs
  function automatic int ask_tlps_of(int tlps, int tlp_cells, int ask_cells);
    return tlps + ask_cells - tlp_cells;
  endfunction

  // Forget the recall and the unspendable mark of a balance
  function automatic void clear_marks(int e, int v);
    m_recall_at[e][v] = -1;
    m_recall_due[e][v] = 1'b0;
    m_odd_at[e][v] = -1;
  endfunction

  // Fill the modelled tx pools and forget every balance and ask
  task automatic reset_credit();
    for (int e = 0; e < NUM_PORTS; e++) m_port_recall_at[e] = now;
    for (int e = 0; e < NUM_PORTS; e++)
      for (int v = 0; v < NUM_IVCS; v++) begin
        pool[e][v] = pool_size[v];
        txq[e][v].delete();
        m_bal[e][v] = 0;
        m_tlps[e][v] = 0;
        m_out[e][v] = 1'b0;
        m_recall_at[e][v] = -1;
        m_recall_due[e][v] = 1'b0;
        m_odd_at[e][v] = -1;
        m_held[e][v] = 1'b0;
        m_hold_short[e][v] = 1'b0;
        m_pair[e][v] = 1'b0;
        pool_frozen[e][v] = 1'b0;
        m_touch[e][v] = now;
        m_used_at[e][v] = now;
        m_grant_at[e][v] = 0;
        for (int i = 0; i < PPL; i++) begin
          m_owner[e][v][i] = 1'b0;
          m_last_ask[e][v][i] = -1;
        end
        for (int l = 0; l < NUM_LEAVES; l++) begin
          other_bal[e][v][l] = 0;
          other_out[e][v][l] = 1'b0;
        end
      end
    returns.delete();
  endtask

  // A grant spends the model's balance, and the grant of an ask serves the asking port first
  task automatic spend_credit(Tlp t);
    int v = ivc_of(t.vc, t.cls);
    check(!m_out[t.dst][v], $sformatf("%s granted while an ask for its egress credit is outstanding", kind(t)));
    check(m_bal[t.dst][v] >= t.cells, $sformatf("%s granted %0d cells against a balance of %0d", kind(t), t.cells,
                                                m_bal[t.dst][v]));
    check(m_tlps[t.dst][v] >= 1, $sformatf("%s granted against a balance of %0d cells for no TLP", kind(t),
                                           m_bal[t.dst][v]));
    if (m_held[t.dst][v] && !m_hold_short[t.dst][v]) begin
      check(m_owner[t.dst][v][t.port], $sformatf("%s spent a grant that another port asked for", kind(t)));
      n_held_spends++;
    end
    m_bal[t.dst][v] -= t.cells;
    m_tlps[t.dst][v] -= 1;
    // A grant for two TLPs stays with the asking port for its second spend
    m_held[t.dst][v] = m_held[t.dst][v] && !m_hold_short[t.dst][v] && m_pair[t.dst][v] && m_bal[t.dst][v] > 0
        && m_tlps[t.dst][v] > 0;
    // A spend decided after a recall puts the balance back in use, and an empty balance has nothing to release
    if (m_recall_at[t.dst][v] >= 0 && t.req_at >= m_recall_at[t.dst][v]) begin
      m_recall_at[t.dst][v] = -1;
      m_recall_due[t.dst][v] = 1'b0;
    end
    if (m_bal[t.dst][v] == 0 && m_tlps[t.dst][v] == 0) clear_marks(t.dst, v);
    if ((m_bal[t.dst][v] == 0) != (m_tlps[t.dst][v] == 0) && m_odd_at[t.dst][v] < 0) m_odd_at[t.dst][v] = now;
    m_hold_short[t.dst][v] = 1'b0;
    m_pair[t.dst][v] = 1'b0;
    m_touch[t.dst][v] = now;
    returns.push_back('{at: now + urand(10, 60), port: t.dst, ivc: v, cells: t.cells});
  endtask

  // Modelled tx ports: credit returns, asks of the other leaves, and grants in arrival order
  task automatic drive_ecr();
    ecg_valid = '0;
    ecg = '0;
    for (int k = returns.size() - 1; k >= 0; k--)
      if (returns[k].at <= now) begin
        pool[returns[k].port][returns[k].ivc] += returns[k].cells;
        returns.delete(k);
      end
    if (other_pct > 0 && chance(other_pct)) begin
      int e = ((LEAF_ID + 1 + urand(0, NUM_LEAVES - 2)) % NUM_LEAVES) * PPL + urand(0, PPL - 1);
      int v = urand(0, NUM_IVCS - 1);
      int l = (LEAF_ID + 1 + urand(0, NUM_LEAVES - 2)) % NUM_LEAVES;
      if (!other_out[e][v][l]) other_ask(e, v, l, (v % NUM_CLASSES == int'(CLS_NP)) ? 2 : (chance(50) ? 9 : 17));
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      int start = urand(0, NUM_IVCS - 1);
      for (int n = 0; n < NUM_IVCS; n++) begin
        int v = (start + n) % NUM_IVCS;
        ecr_pend_t h;
        if (txq[e][v].size() == 0) continue;
        h = txq[e][v][0];
        if (h.at + ECG_DELAY > now || pool[e][v] < h.cells || pool_frozen[e][v]) continue;
        if (np_stall[e] && v % NUM_CLASSES == int'(CLS_NP)) continue;
        void'(txq[e][v].pop_front());
        pool[e][v] -= h.cells;
        // Grant fewer TLPs than asked now and then, never none
        if (h.leaf == LEAF_ID && h.tlps > 1 && (trim_to > 0 || chance(trim_pct))) begin
          h.tlps = (trim_to > 0) ? ((trim_to < h.tlps) ? trim_to : h.tlps) : urand(1, h.tlps - 1);
          n_trims++;
        end
        ecg_valid[e] = 1'b1;
        ecg[e] = '{leaf: LEAF_W'(h.leaf), ivc: IVC_W'(v), recall: 1'b0, cells: CELL_CNT_W'(h.cells),
                   tlps: ECR_TLP_W'(h.tlps)};
        if (h.leaf == LEAF_ID) begin
          m_bal[e][v] += h.cells;
          m_tlps[e][v] += h.tlps;
          clear_marks(e, v);
          m_out[e][v] = 1'b0;
          m_held[e][v] = 1'b1;
          m_hold_short[e][v] = 1'b0;
          m_touch[e][v] = now;
          m_grant_at[e][v] = now;
          n_ecr_grants++;
        end else begin
          // Another leaf spends its grant whole
          other_out[e][v][h.leaf] = 1'b0;
          returns.push_back('{at: now + urand(20, 80), port: e, ivc: v, cells: h.cells});
          n_other_grants++;
        end
        break;
      end
    end

    // Recall what this leaf holds of one tx port, on a cycle without its grant
    if (recall_cycle == now || (recall_pct > 0 && chance(recall_pct))) begin
      int e = (recall_cycle == now) ? recall_port : urand(0, NUM_PORTS - 1);
      if (!ecg_valid[e]) begin
        ecg_valid[e] = 1'b1;
        ecg[e] = '{leaf: LEAF_W'(urand(0, NUM_LEAVES - 1)), ivc: IVC_W'(urand(0, NUM_IVCS - 1)), recall: 1'b1,
                   cells: '0, tlps: '0};
        n_recalls++;
        for (int v = 0; v < NUM_IVCS; v++)
          if ((m_bal[e][v] > 0 || m_tlps[e][v] > 0) && !m_out[e][v]) begin
            longint last_use;
            last_use = m_touch[e][v] > m_used_at[e][v] ? m_touch[e][v] : m_used_at[e][v];
            m_recall_at[e][v] = now;
            m_recall_due[e][v] = last_use < m_port_recall_at[e] || now - last_use > ECR_IDLE_CYCLES;
          end
        m_port_recall_at[e] = now;
      end else check(recall_cycle != now, $sformatf("recall of egress %0d meets a grant in cycle %0d", e, now));
    end
  endtask

  // Recalled balances not in use and unspendable ones go back within one sweep
  task automatic check_sweep();
    for (int e = 0; e < NUM_PORTS; e++)
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (m_recall_due[e][v] && now - m_recall_at[e][v] > SWEEP_BOUND) begin
          check(1'b0, $sformatf("egress %0d ivc %0d: recalled balance of %0d cells, %0d TLPs, kept %0d cycles", e, v,
                                m_bal[e][v], m_tlps[e][v], now - m_recall_at[e][v]));
          m_recall_due[e][v] = 1'b0;
        end
        if (m_odd_at[e][v] >= 0 && now - m_odd_at[e][v] == SWEEP_BOUND + 1)
          check(1'b0, $sformatf("egress %0d ivc %0d: unspendable balance of %0d cells, %0d TLPs, kept %0d cycles", e,
                                v, m_bal[e][v], m_tlps[e][v], now - m_odd_at[e][v]));
      end
  endtask

  // Ask of another leaf, giving back what it holds
  task automatic other_ask(int e, int v, int l, int cells);
    pool[e][v] += other_bal[e][v][l];
    other_bal[e][v][l] = 0;
    other_out[e][v][l] = 1'b1;
    txq[e][v].push_back('{leaf: l, cells: cells, tlps: 1, at: now});
  endtask

  // Requests and releases on the request network
  task automatic take_ecr();
    for (int d = 0; d < NUM_LEAVES; d++) begin
      int e;
      int v;
      if (!ecr_valid[d]) continue;
      e = d * PPL + int'(ecr[d].dst_local);
      v = int'(ecr[d].ivc);
      check(int'(ecr[d].dst_local) < PPL && v < NUM_IVCS, $sformatf("channel %0d: request to local port %0d, ivc %0d",
                                                                   d, ecr[d].dst_local, v));
      if (int'(ecr[d].dst_local) >= PPL || v >= NUM_IVCS) continue;
      check(!m_out[e][v], $sformatf("second ask outstanding for egress %0d ivc %0d", e, v));
      check(int'(ecr[d].give) == m_bal[e][v], $sformatf("egress %0d ivc %0d: gives back %0d, balance is %0d", e, v,
                                                         ecr[d].give, m_bal[e][v]));
      check(int'(ecr[d].give_tlps) == m_tlps[e][v], $sformatf("egress %0d ivc %0d: gives back %0d TLPs, count is %0d",
                                                               e, v, ecr[d].give_tlps, m_tlps[e][v]));
      pool[e][v] += int'(ecr[d].give);
      m_bal[e][v] = 0;
      m_tlps[e][v] = 0;
      m_held[e][v] = 1'b0;
      m_hold_short[e][v] = 1'b0;
      m_pair[e][v] = 1'b0;
      if (ecr[d].ask) begin
        bit found = 1'b0;
        bit single = 1'b0;
        bit paired = 1'b0;
        for (int i = 0; i < PPL; i++) m_owner[e][v][i] = 1'b0;
        foreach (refused_now[k]) begin
          Tlp t = refused_now[k];
          bit fits;
          if (t.dst != e || ivc_of(t.vc, t.cls) != v) continue;
          fits = ask_of(t) == int'(ecr[d].cells)
              && ask_tlps_of(1, t.cells, ask_of(t)) == int'(ecr[d].tlps);
          single |= fits;
          // The ask may also cover a second TLP of the port that asked for the entry since its last ask
          if (!fits && t.cls != CLS_NP) begin
            foreach (queue[t.port][j]) begin
              Tlp u = queue[t.port][j];
              if (u == t || u.dst != e || ivc_of(u.vc, u.cls) != v || u.first_req < 0) continue;
              // A request decided in the cycle after the ask, before the bench sees the ask, finds it outstanding
              if (u.req_at <= m_last_ask[e][v][t.port] - 2 || t.cells + u.cells > ECR_ASK_MAX) continue;
              if ((t.cells + u.cells > ECR_ASK_MIN ? t.cells + u.cells : ECR_ASK_MIN) == int'(ecr[d].cells)
                  && ask_tlps_of(2, t.cells + u.cells, int'(ecr[d].cells)) == int'(ecr[d].tlps)) begin
                fits = 1'b1;
                paired = 1'b1;
                n_double_asks++;
                if (u == first_after_reset) n_first_asks++;
              end
            end
          end
          if (!fits) continue;
          found = 1'b1;
          m_owner[e][v][t.port] = 1'b1;
          m_last_ask[e][v][t.port] = now;
          if (t == first_after_reset) n_first_asks++;
        end
        check(found, $sformatf("egress %0d ivc %0d: ask for %0d cells and %0d TLPs matches no TLP refused in this cycle",
                               e, v, ecr[d].cells, ecr[d].tlps));
        check(ecr[d].tlps >= 1 && int'(ecr[d].tlps) <= ECR_ASK_MIN, $sformatf(
              "egress %0d ivc %0d: ask for %0d TLPs", e, v, ecr[d].tlps));
        clear_marks(e, v);
        m_out[e][v] = 1'b1;
        m_pair[e][v] = paired && !single;
        m_touch[e][v] = now;
        txq[e][v].push_back('{leaf: LEAF_ID, cells: int'(ecr[d].cells), tlps: int'(ecr[d].tlps), at: now});
        n_asks++;
      end else begin
        check(ecr[d].give != '0 || ecr[d].give_tlps != '0, $sformatf("egress %0d ivc %0d: release of nothing", e, v));
        // A recalled or unspendable balance goes back at once, any other only after the idle time
        if (m_odd_at[e][v] >= 0) n_odd_releases++;
        else if (m_recall_at[e][v] >= 0) begin
          n_recall_releases++;
          n_recall_due_met += int'(m_recall_due[e][v]);
        end
        else
          check(now - m_touch[e][v] >= ECR_IDLE_CYCLES, $sformatf(
                "egress %0d ivc %0d: balance released %0d cycles after its last use", e, v, now - m_touch[e][v]));
        clear_marks(e, v);
        last_release_gap = now - m_touch[e][v];
        n_releases++;
      end
    end
  endtask

  // Responses of this cycle
  task automatic take_responses();
    refused_now.delete();
    sva_grant = '0;
    sva_needs_flow = '0;
    sva_flow_idx = '0;
    sva_flow_busy = '0;
    sva_flow_plane = '0;
    sva_needs_p_acked = '0;
    sva_stream_busy = '0;
    sva_plain_p = '0;
    sva_plain_plane_ok = '1;
    for (int i = 0; i < PPL; i++) begin
      bit due = pending[i].size() > 0 && pending[i][0].at == now - PS_LAT;
      check(rsp_valid[i] == due, $sformatf("port %0d: response valid %0b, expected %0b (PS_LAT %0d)",
                                           global_port(i), rsp_valid[i], due, PS_LAT));
      if (!due) continue;
      begin
        Tlp t = pending[i][0].tlp;
        pending[i].pop_front();
        t.requested = 1'b0;
        if (!rsp_valid[i]) continue;
        check(int'(rsp[i].desc) == t.desc, $sformatf("%s: response desc %0d, expected %0d", kind(t),
                                                     rsp[i].desc, t.desc));
        m_used_at[t.dst][ivc_of(t.vc, t.cls)] = now;
        // A request decided in or after the cycle of a recall may keep the balance in use
        if (m_recall_at[t.dst][ivc_of(t.vc, t.cls)] >= 0 && now >= m_recall_at[t.dst][ivc_of(t.vc, t.cls)])
          m_recall_due[t.dst][ivc_of(t.vc, t.cls)] = 1'b0;
        if (t.cls == CLS_P) begin
          p_decision_t d;
          d.req_at = t.req_at;
          d.id = t.id;
          d.dst = t.dst;
          d.vc = t.vc;
          d.denied = !rsp[i].grant;
          p_decisions[i].push_back(d);
          while (p_decisions[i].size() > 0 && p_decisions[i][0].req_at < now - 16) void'(p_decisions[i].pop_front());
        end
        if (!rsp[i].grant) begin
          t.denies++;
          n_denies++;
          refused_now.push_back(t);
          if (t.remote && hold_due(t, t.req_at + 1, 1'b0)) n_hold_refused++;
          begin
            int v = ivc_of(t.vc, t.cls);
            // Grants driven after the request's cycle reached the table after the decision
            t.credit_seen = !m_out[t.dst][v] && m_grant_at[t.dst][v] <= t.req_at && m_bal[t.dst][v] >= t.cells
                && m_tlps[t.dst][v] > 0
                && (!m_held[t.dst][v] || m_owner[t.dst][v][t.port]);
            // A request of the holding port that the held grant does not
            // cover ends the hold when only the balance refused it, which
            // the bench cannot tell from other refusals
            if (m_held[t.dst][v] && m_owner[t.dst][v][t.port] && !m_out[t.dst][v] && m_bal[t.dst][v] < t.cells)
              m_hold_short[t.dst][v] = 1'b1;
          end
          continue;
        end
        spend_credit(t);
        n_grants++;
        t.granted = 1'b1;
        t.granted_at = now;
        t.plane = int'(rsp[i].plane);
        t.tag = rsp[i].tag;
        t.ack_req = rsp[i].ack_req;
        check(now - t.first_req <= WAIT_BOUND, $sformatf("%s waited %0d cycles", kind(t), now - t.first_req));
        check_grant(t, rsp[i], i);
        if (t.remote) check_rebind(t, rsp[i]);
        foreach (queue[i][k])
          if (queue[i][k] == t) begin
            queue[i].delete(k);
            break;
          end
        if (!t.remote && t.cls == CLS_P) begin
          t.ack_due = now + urand(2, 12);
          loc_inflight[i].push_back(t);
        end
        if (t.remote && int'(rsp[i].plane) < NUM_PLANES) begin
          for (int k = 0; k < t.cells; k++)
            up_queue[t.plane].push_back('{dst: t.dst, start: k == 0, ack_req: k == 0 && rsp[i].ack_req});
          if (rsp[i].ack_req) begin
            t.ack_due = now + ACK_MIN_DELAY - PS_LAT + urand(0, 20);
            inflight[i].push_back(t);
            if (rsp[i].tag.flow_vld) flow_inflight.push_back(t);
            fabric[t.plane][t.vc*NUM_CLASSES+int'(t.cls)].push_back(t);
          end
        end
        desc_used[i][t.desc] = 1'b0;
      end
    end
  endtask

  // Acks leave the fabric in order per plane and internal VC
  task automatic drive_acks();
    bit used[NUM_PORTS];
    int order[$];
    ack_valid = '0;
    ack = '0;
    for (int p = 0; p < NUM_PLANES * NUM_IVCS; p++) order.push_back(p);
    order.shuffle();
    foreach (order[n]) begin
      int plane = order[n] / NUM_IVCS;
      int ivc = order[n] % NUM_IVCS;
      Tlp t;
      if (fabric[plane][ivc].size() == 0 || plane_frozen[plane]) continue;
      t = fabric[plane][ivc][0];
      if (t.ack_due > now || used[t.dst] || !chance(plane_ack_pct[plane])
          || (t.cls == CLS_CPL && t.flow == held_flow))
        continue;
      fabric[plane][ivc].pop_front();
      used[t.dst] = 1'b1;
      ack_valid[t.dst] = 1'b1;
      ack[t.dst] = '{src_port: PORT_W'(global_port(t.port)), dst_port: PORT_W'(t.dst), vc: t.vc, cls: t.cls,
                     plane: PLANE_W'(t.plane), tag: t.tag};
      t.acked = 1'b1;
      t.acked_at = now;
    end

    // Acks for other leaves, which must be ignored
    for (int d = 0; d < NUM_PORTS; d++)
      if (!used[d] && chance(5)) begin
        ack_valid[d] = 1'b1;
        ack[d] = '{src_port: PORT_W'(((LEAF_ID + 1 + urand(0, 2)) % NUM_LEAVES) * PPL + urand(0, PPL - 1)),
                   dst_port: PORT_W'(d), vc: 1'(urand(0, 1)), cls: CLS_P, plane: PLANE_W'(urand(0, NUM_PLANES - 1)),
                   tag: ack_tag_t'($urandom)};
      end

    // The leaf takes the local P of a port in grant order per VC, one a cycle
    loc_ack_valid = '0;
    loc_ack = '0;
    for (int i = 0; i < PPL; i++) begin
      int pick = -1;
      bit seen[2];
      if (now < loc_hold_until[i] || !chance(70)) continue;
      foreach (loc_inflight[i][k]) begin
        Tlp t = loc_inflight[i][k];
        if (t.acked) continue;
        if (!seen[t.vc] && pick < 0 && t.ack_due <= now) pick = k;
        seen[t.vc] = 1'b1;
      end
      if (pick < 0) continue;
      begin
        Tlp t = loc_inflight[i][pick];
        loc_ack_valid[i] = 1'b1;
        loc_ack[i] = '{src_port: PORT_W'(global_port(i)), dst_port: PORT_W'(t.dst), vc: t.vc, cls: CLS_P,
                       plane: '0, tag: t.tag};
        t.acked = 1'b1;
        t.acked_at = now;
        n_local_acks++;
      end
    end

    // Acks of local P from this leaf's own tx ports, which plane selection ignores
    for (int d = LEAF_ID * PPL; d < LEAF_ID * PPL + PPL; d++)
      if (!ack_valid[d] && chance(3)) begin
        ack_valid[d] = 1'b1;
        ack[d] = '{src_port: PORT_W'(global_port(urand(0, PPL - 1))), dst_port: PORT_W'(d), vc: 1'(urand(0, 1)),
                   cls: CLS_P, plane: '0, tag: ack_tag_t'($urandom)};
      end

    // Forget acked TLPs once no request can still be checked against them
    for (int i = 0; i < PPL; i++)
      for (int k = loc_inflight[i].size() - 1; k >= 0; k--)
        if (loc_inflight[i][k].acked && loc_inflight[i][k].acked_at < now - 8) loc_inflight[i].delete(k);
    for (int i = 0; i < PPL; i++)
      for (int k = inflight[i].size() - 1; k >= 0; k--)
        if (inflight[i][k].acked && inflight[i][k].acked_at < now - 8) inflight[i].delete(k);
    for (int k = flow_inflight.size() - 1; k >= 0; k--)
      if (flow_inflight[k].acked && flow_inflight[k].acked_at < now - 8) flow_inflight.delete(k);
  endtask

  // One request per port per cycle
  task automatic drive_requests();
    req_valid = '0;
    req = '0;
    sva_idle_probe = '0;
    flows_asked.delete();
    for (int i = 0; i < PPL; i++) begin
      int pick = -1;
      int choices[$];
      if (offer_only[i] != null) begin
        foreach (queue[i][k])
          if (queue[i][k] == offer_only[i] && eligible(i, k)) choices.push_back(k);
        if (choices.size() == 0) continue;
        pick = choices[0];
      end else if (steady_on) begin
        if (i > 1 || (i == 0 && now % steady_period != steady_phase)) continue;
        foreach (queue[i][k])
          if (eligible(i, k) && queue[i][k] != steady_held) choices.push_back(k);
        if (choices.size() == 0) continue;
        pick = choices[0];
      end else begin
        if (!ask_always && !ask_all_next && !chance(80)) continue;
        foreach (queue[i][k])
          if (eligible(i, k)) choices.push_back(k);
        if (choices.size() == 0) continue;
        pick = chance(50) ? choices[0] : choices[urand(0, choices.size() - 1)];
        if (ask_all_next) foreach (choices[k]) if (queue[i][choices[k]] == first_after_reset) pick = choices[k];
      end
      begin
        Tlp t = queue[i][pick];
        pend_t p;
        t.requested = 1'b1;
        t.req_at = now;
        if (t.first_req < 0) t.first_req = now;
        p.at = now;
        p.tlp = t;
        pending[i].push_back(p);
        req_valid[i] = 1'b1;
        if (ask_all_next && t == first_after_reset)
          $display("[%0d] %s asked in the first cycle after reset", now, kind(t));
        sva_idle_probe[i] = sva_idle;
        if (t.cls == CLS_CPL || t.ido) begin
          if (flows_asked.exists(t.flow)) n_same_cycle_req++;
          flows_asked[t.flow] = 1'b1;
        end
        req[i] = '{dst_port: PORT_W'(t.dst), dst_vc: t.vc, cls: t.cls, ro: t.ro, ido: t.ido, pass_p: t.pass_p,
                   flow_idx: FLOW_IDX_W'(t.flow), cells: CELL_CNT_W'(t.cells), desc: DESC_IDX_W'(t.desc)};
        foreach (pending[i][k])
          if (pending[i][k].tlp != t && pending[i][k].tlp.cls == CLS_P && t.cls == CLS_P &&
              pending[i][k].tlp.dst == t.dst && pending[i][k].tlp.vc == t.vc)
            n_follow++;
      end
    end

    // Count the other requests of this cycle for the same destination leaf and internal VC
    for (int i = 0; i < PPL; i++) begin
      Tlp t;
      if (!req_valid[i]) continue;
      t = pending[i][$].tlp;
      t.row_peers = 0;
      for (int j = 0; j < PPL; j++)
        if (j != i && req_valid[j] && int'(req[j].dst_port) / PPL == t.dst / PPL && req[j].dst_vc == t.vc
            && req[j].cls == t.cls)
          t.row_peers++;
    end
  endtask

  // Credits and uplink cells
  task automatic drive_credits();
    if (credits_full) begin
      tx_crd_avail = '1;
      up_crd_avail = '1;
    end else if (credit_rotate) begin
      for (int p = 0; p < NUM_PLANES; p++)
        for (int v = 0; v < NUM_IVCS; v++) up_crd_avail[p][v] = FAB_CRD_W'(((p + now / 2) % NUM_PLANES == 0) ? 10 : 0);
    end else if (!credits_held && now % 64 == 0) begin
      for (int i = 0; i < PPL; i++)
        for (int v = 0; v < NUM_IVCS; v++) tx_crd_avail[i][v] = FAB_CRD_W'(chance(15) ? 0 : urand(1, 10));
      for (int p = 0; p < NUM_PLANES; p++)
        for (int v = 0; v < NUM_IVCS; v++) up_crd_avail[p][v] = FAB_CRD_W'(chance(20) ? 0 : urand(1, 10));
    end
    up_valid = '0;
    up_cell = '0;
    for (int p = 0; p < NUM_PLANES; p++)
      if (up_queue[p].size() > 0 && chance(70)) begin
        up_cell_t c = up_queue[p].pop_front();
        up_valid[p] = 1'b1;
        up_cell[p].sop = c.start;
        up_cell[p].eop = 1'b1;
        up_cell[p].sb.dst_port = PORT_W'(c.dst);
        up_cell[p].sb.ack_req = c.ack_req;
      end
  endtask

  // A plane stays held for at least BIND_HOLD_MIN cycles after its stream's
  // last dispatch on it, and at most BIND_HOLD_MAX, counted to the decision
  // that reads it. A stream that rebinds must not take a plane that another
  // stream of its leaf, destination leaf and VC surely holds while some plane
  // is surely held by none. Its own earlier dispatches on that plane leave the
  // case open, since it may still hold the plane itself.
  localparam int BIND_HOLD_MIN = 30;
  localparam int BIND_HOLD_MAX = 72;
  localparam int BIND_SEEN = 4;

  function automatic bit plane_used_since(int leaf, bit vc, int plane, longint from, longint upto,
                                          int skip_port, int skip_dst);
    for (int q = 0; q < PPL; q++)
      for (int e = leaf * PPL; e < (leaf + 1) * PPL; e++) begin
        longint at;
        if (q == skip_port && e == skip_dst) continue;
        at = bound_last[q][e*2+int'(vc)][plane];
        if (at > 0 && at >= from && at <= upto) return 1'b1;
      end
    return 1'b0;
  endfunction

  task automatic check_bind(Tlp t, int plane, longint decided);
    int leaf = t.dst / PPL;
    bit taken;
    bit mine;
    bit open;
    taken = plane_used_since(leaf, t.vc, plane, decided - BIND_HOLD_MIN, decided - BIND_SEEN, t.port, t.dst);
    mine = bound_last[t.port][t.dst*2+int'(t.vc)][plane] > 0
        && bound_last[t.port][t.dst*2+int'(t.vc)][plane] >= decided - BIND_HOLD_MAX;
    open = 1'b0;
    for (int k = 0; k < NUM_PLANES; k++)
      if (!plane_used_since(leaf, t.vc, k, decided - BIND_HOLD_MAX, decided, -1, -1)) open = 1'b1;
    n_bind_checked++;
    if (open) n_bind_open++;
    if (taken && !mine && open)
      check(1'b0, $sformatf("%s rebinds to plane %0d, which another stream to leaf %0d holds, while a plane is free",
                            kind(t), plane, leaf));
  endtask

  // A stream that dispatches with gaps of at most HOLD_GAP cycles never lets
  // its plane go, because the plane is freed only after a whole tick without
  // a dispatch of its holder.
  localparam int HOLD_GAP = 30;

  // Acks wait in the ack queues, two applied a cycle, for up to 12 queues of
  // seven acks each, so a stream is surely idle only this long after its last ack
  localparam int ACK_APPLY_MAX = 96;

  // Some other stream surely holds the plane: it took the plane while no
  // stream had used it for BIND_HOLD_MAX cycles, early enough to be seen,
  // and has dispatched on it without a longer gap since
  function automatic bit held_by_other(int leaf, bit vc, int plane, longint decided, int skip_port, int skip_dst);
    for (int q = 0; q < PPL; q++)
      for (int e = leaf * PPL; e < (leaf + 1) * PPL; e++) begin
        int key = e * 2 + int'(vc);
        if (q == skip_port && e == skip_dst) continue;
        if (run_holds[q][key][plane] && run_start[q][key][plane] <= decided - BIND_SEEN
            && bound_last[q][key][plane] >= decided - HOLD_GAP)
          return 1'b1;
      end
    return 1'b0;
  endfunction

  // A plane that no stream has used for BIND_HOLD_MAX cycles is surely free.
  // The chooser surely finds one when no other request of its cycle chooses
  // in its row and no recent grant to its leaf took a plane that may be free.
  function automatic bit free_found(Tlp t, longint decided);
    int leaf = t.dst / PPL;
    bit any = 1'b0;
    if (t.row_peers != 0) return 1'b0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      if (!plane_used_since(leaf, t.vc, k, decided - BIND_HOLD_MAX, decided, -1, -1)) any = 1'b1;
      if (!plane_used_since(leaf, t.vc, k, decided - HOLD_GAP, decided - BIND_SEEN, -1, -1))
        foreach (picks[n])
          if (picks[n].leaf == leaf && picks[n].plane == k && picks[n].at >= decided - 3 && picks[n].at < decided)
            return 1'b0;
    end
    return any;
  endfunction

  // The hold of a plain P stream surely applies at a decision: another stream
  // holds its bound plane, a free plane would be found, and the stream still
  // has P in flight on its bound plane. With drained set, return instead
  // whether the hold surely ended because the stream is idle.
  function automatic bit hold_due(Tlp t, longint decided, bit drained);
    int key = t.dst * 2 + int'(t.vc);
    int plane;
    bit busy = 1'b0;
    bit quiet = 1'b1;
    if (t.cls != CLS_P || t.ro || t.ido || !bound_plane[t.port].exists(key)) return 1'b0;
    plane = bound_plane[t.port][key];
    if (!held_by_other(t.dst / PPL, t.vc, plane, decided, t.port, t.dst) || !free_found(t, decided)) return 1'b0;
    foreach (inflight[t.port][k]) begin
      Tlp e = inflight[t.port][k];
      if (e == t || e.cls != CLS_P || e.dst != t.dst || e.vc != t.vc) continue;
      if (e.tag.on_bound && e.req_at + 1 <= decided - BIND_SEEN && (!e.acked || e.acked_at > decided))
        busy = 1'b1;
      if (!e.acked || e.acked_at > decided - ACK_APPLY_MAX) quiet = 1'b0;
    end
    // A refused P of the stream that is still queued may hold a wait
    foreach (queue[t.port][k]) begin
      Tlp e = queue[t.port][k];
      if (e != t && e.cls == CLS_P && e.dst == t.dst && e.vc == t.vc && (e.denies > 0 || e.requested))
        quiet = 1'b0;
    end
    return drained ? quiet : busy;
  endfunction

  // A plain P leaves its bound plane only for a plane that no grant to its
  // leaf took in the three decisions before, and two rebinds of one decision
  // cycle to one leaf and VC never share a plane
  task automatic check_rebind(Tlp t, ps_rsp_t r);
    longint decided = t.req_at + 1;
    int key = t.dst * 2 + int'(t.vc);
    int leaf = t.dst / PPL;
    if (!bound_plane[t.port].exists(key)) bound_plane[t.port][key] = t.port % NUM_PLANES;

    // Check when the hold of a stream whose plane another stream holds applies and ends
    if (hold_due(t, decided, 1'b0))
      check(1'b0, $sformatf("%s dispatched on plane %0d, which another stream to leaf %0d holds, while a plane is free",
                            kind(t), r.plane, leaf));
    if (hold_due(t, decided, 1'b1)) begin
      n_hold_ended++;
      check(int'(r.plane) != bound_plane[t.port][key],
            $sformatf("%s stayed on plane %0d, which another stream to leaf %0d holds, after its stream drained",
                      kind(t), r.plane, leaf));
    end

    if (t.cls == CLS_P && !t.ro && !t.ido && int'(r.plane) != bound_plane[t.port][key]) begin
      n_rebinds++;
      check_bind(t, int'(r.plane), decided);
      foreach (picks[k]) begin
        if (picks[k].leaf != leaf || picks[k].plane != int'(r.plane)) continue;
        if (picks[k].at >= decided - 3 && picks[k].at < decided)
          check(1'b0, $sformatf("%s rebinds to plane %0d, which a grant to leaf %0d took %0d cycles before",
                                kind(t), r.plane, leaf, decided - picks[k].at));
      end
      foreach (rebinds[k])
        if (rebinds[k].at == decided && rebinds[k].leaf == leaf * 2 + int'(t.vc) && rebinds[k].plane == int'(r.plane))
          check(1'b0, $sformatf("%s rebinds to plane %0d, as another port did in the same cycle", kind(t), r.plane));
      rebinds.push_back('{at: decided, leaf: leaf * 2 + int'(t.vc), plane: int'(r.plane)});
      while (rebinds.size() > 0 && rebinds[0].at < decided - 8) void'(rebinds.pop_front());
    end
    if (t.cls == CLS_P && r.tag.on_bound) begin
      int k = int'(r.plane);
      longint prev = bound_last[t.port][key][k];

      // Start a run, which surely takes the plane if no other stream used it lately
      if (prev == 0 || decided - prev > HOLD_GAP) begin
        run_start[t.port][key][k] = decided;
        run_holds[t.port][key][k] = !plane_used_since(leaf, t.vc, k, decided - BIND_HOLD_MAX, decided, t.port,
                                                      t.dst);
      end

      // Two runs that start together on one plane leave its holder open
      for (int q = 0; q < PPL; q++)
        for (int e = leaf * PPL; e < (leaf + 1) * PPL; e++)
          if (!(q == t.port && e == t.dst) && run_start[q][e*2+int'(t.vc)][k] == decided)
            run_holds[q][e*2+int'(t.vc)][k] = 1'b0;

      bound_plane[t.port][key] = int'(r.plane);
      bound_last[t.port][key][k] = decided;
    end
    if (r.ack_req) picks.push_back('{at: decided, leaf: leaf, plane: int'(r.plane)});
    while (picks.size() > 0 && picks[0].at < decided - 8) void'(picks.pop_front());
  endtask

  // Per-cycle model, one process so that its tasks are elaborated once
  always @(negedge clk) begin
    now++;
    if (now > MAX_CYCLES) $fatal(1, "cycle watchdog: %0d cycles", now);
    if (!rst_n) begin
      if (in_reset++ > 0) check(rsp_valid == '0, "response valid during reset");
      sva_grant = '0;
      sva_needs_flow = '0;
      sva_idle_probe = '0;
    end else if (running) begin
      in_reset = 0;
      drive_requests();
      drive_acks();
      drive_credits();
      drive_ecr();
      #1;
      take_responses();
      take_ecr();
      check_sweep();
      ask_all_next = 1'b0;
    end
  end

  task automatic step();
    @(posedge clk);
  endtask

  // Waits must end while acks flow
  task automatic check_waits();
    for (int i = 0; i < PPL; i++)
      foreach (queue[i][k])
        if (queue[i][k].first_req >= 0 && now - queue[i][k].first_req == WAIT_BOUND + 1)
          check(1'b0, $sformatf("%s still waits after %0d cycles (%0d denies)", kind(queue[i][k]), WAIT_BOUND,
                                queue[i][k].denies));
  endtask

  task automatic clear_model();
    for (int i = 0; i < PPL; i++) begin
      queue[i].delete();
      pending[i].delete();
      inflight[i].delete();
      loc_inflight[i].delete();
      p_decisions[i].delete();
      bound_plane[i].delete();
      foreach (bound_last[i][e, k]) bound_last[i][e][k] = 0;
      foreach (run_start[i][e, k]) run_start[i][e][k] = 0;
      foreach (run_holds[i][e, k]) run_holds[i][e][k] = 1'b0;
      loc_hold_until[i] = 0;
      for (int d = 0; d < PORT_DESCS; d++) desc_used[i][d] = 1'b0;
    end
    flow_inflight.delete();
    reset_credit();
    picks.delete();
    rebinds.delete();
    for (int p = 0; p < NUM_PLANES; p++) begin
      up_queue[p].delete();
      for (int v = 0; v < NUM_IVCS; v++) fabric[p][v].delete();
    end
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n = 1'b0;
    req_valid = '0;
    ack_valid = '0;
    up_valid = '0;
    loc_ack_valid = '0;
    ecg_valid = '0;
    clear_model();
    repeat (length) @(posedge clk);

    // Ask for a cold egress port in the first cycle after reset
    first_after_reset = make_tlp(0, ((LEAF_ID + 1) % NUM_LEAVES) * PPL + 1, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 5);
    queue[0].push_back(first_after_reset);
    ask_all_next = 1'b1;
    rst_n = 1'b1;
    first_cycle_after_reset = now + 1;
  endtask

  function automatic int queued_total();
    int n = 0;
    for (int i = 0; i < PPL; i++) n += queue[i].size() + pending[i].size();
    return n;
  endfunction

  function automatic int local_total();
    int n = 0;
    for (int i = 0; i < PPL; i++)
      foreach (loc_inflight[i][k]) n += !loc_inflight[i][k].acked;
    return n;
  endfunction

  function automatic int up_total();
    int n = 0;
    for (int p = 0; p < NUM_PLANES; p++) n += up_queue[p].size();
    return n;
  endfunction

  function automatic int fabric_total();
    int n = 0;
    for (int p = 0; p < NUM_PLANES; p++)
      for (int v = 0; v < NUM_IVCS; v++) n += fabric[p][v].size();
    return n;
  endfunction

  function automatic int pending_asks();
    int n = 0;
    for (int e = 0; e < NUM_PORTS; e++)
      for (int v = 0; v < NUM_IVCS; v++) n += int'(m_out[e][v]);
    return n;
  endfunction

  function automatic int held_balances();
    int n = 0;
    for (int e = 0; e < NUM_PORTS; e++)
      for (int v = 0; v < NUM_IVCS; v++) n += int'(m_bal[e][v] > 0);
    return n;
  endfunction

  // Random traffic from every port
  task automatic random_traffic(int length);
    longint stop = now + length;
    other_pct = 3;
    trim_pct = 25;
    recall_pct = 2;
    while (now < stop) begin
      if (now % 500 == 0)
        for (int p = 0; p < NUM_PLANES; p++) begin
          plane_ack_pct[p] = urand(20, 100);
          plane_frozen[p] = chance(10);
        end
      if (reset_at > 0 && now == reset_at) begin
        $display("[%0d] reset in mid-traffic with %0d asks pending at the modelled tx and %0d balances held", now,
                 pending_asks(), held_balances());
        apply_reset(5);
      end
      for (int i = 0; i < PPL; i++)
        if (generate_on && queue[i].size() < QUEUE_LIMIT && chance(30)) queue[i].push_back(random_tlp(i));
      step();
      check_waits();
      if (now % 5000 == 0)
        $display("[%0d] grants %0d denies %0d off_ro %0d off_ido %0d local %0d queued %0d in fabric %0d", now,
                 n_grants, n_denies, n_off_ro, n_off_ido, n_local, queued_total(), fabric_total());
    end
    other_pct = 0;
    trim_pct = 0;
    recall_pct = 0;
    if (reset_at > 0) begin
      check(first_after_reset.first_req == first_cycle_after_reset, $sformatf(
            "reset: %s first asked in cycle %0d, not in the first cycle after reset (%0d)", kind(first_after_reset),
            first_after_reset.first_req, first_cycle_after_reset));
      check(n_first_asks >= 1 && first_after_reset.granted, $sformatf(
            "reset: the write asked for in the first cycle after reset made %0d asks, granted %0b", n_first_asks,
            first_after_reset.granted));
    end
  endtask

  // Let everything be granted and acked
  task automatic drain();
    longint stop = now + 20000;
    for (int p = 0; p < NUM_PLANES; p++) begin
      plane_frozen[p] = 1'b0;
      plane_ack_pct[p] = 100;
    end
    for (int i = 0; i < PPL; i++) loc_hold_until[i] = 0;
    while (now < stop && (queued_total() > 0 || fabric_total() > 0 || local_total() > 0)) begin
      step();
      check_waits();
    end
    check(queued_total() == 0 && fabric_total() == 0 && local_total() == 0,
          $sformatf("drain: %0d TLPs still queued, %0d remote and %0d local unacked", queued_total(), fabric_total(),
                    local_total()));
    repeat (20) step();
  endtask

  // With nothing in flight, an NP and a plain P of every port go at once
  task automatic idle_probe();
    longint start;
    credits_full = 1'b1;
    generate_on = 1'b0;
    repeat (10) step();
    for (int i = 0; i < PPL; i++) begin
      int dst = ((LEAF_ID + 1) % NUM_LEAVES) * PPL + i % PPL;
      queue[i].push_back(make_tlp(i, dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1));
      queue[i].push_back(make_tlp(i, dst, 1'b1, CLS_P, 1'b0, 1'b0, 1'b1, 7, 3));
    end
    start = now;
    sva_idle = 1'b1;
    while (now < start + IDLE_GRANT_LIMIT && queued_total() > 0) step();
    sva_idle = 1'b0;
    check(queued_total() == 0, $sformatf("idle: %0d requests not granted within %0d cycles with nothing in flight",
                                         queued_total(), IDLE_GRANT_LIMIT));
    for (int i = 0; i < PPL; i++)
      foreach (queue[i][k]) begin
        Tlp t = queue[i][k];
        int v = ivc_of(t.vc, t.cls);
        $display("[%0d] idle: %s waits, balance %0d, ask outstanding %0b, held %0b, %0d denies", now, kind(t),
                 m_bal[t.dst][v], m_out[t.dst][v], m_held[t.dst][v], t.denies);
      end
    credits_full = 1'b0;
    drain();
  endtask

  // Completions and IDO writes of every port on two shared flow entries
  task automatic flow_collision(int length);
    longint stop = now + length;
    int flows[2] = '{11, 90};
    generate_on = 1'b0;
    // Move the credit around, so each port's best plane changes every few cycles
    credit_rotate = 1'b1;
    while (now < stop) begin
      if (now % 200 == 0)
        for (int p = 0; p < NUM_PLANES; p++) plane_ack_pct[p] = urand(30, 100);
      for (int i = 0; i < PPL; i++)
        if (queue[i].size() < 6 && chance(60)) begin
          int dst = ((LEAF_ID + 1 + i % (NUM_LEAVES - 1)) % NUM_LEAVES) * PPL + (i / (NUM_LEAVES - 1)) % PPL;
          bit cpl = chance(70);
          queue[i].push_back(make_tlp(i, dst, 1'b0, cpl ? CLS_CPL : CLS_P, cpl && chance(20), !cpl, 1'b1,
                                      flows[urand(0, 1)], urand(1, 4)));
        end
      step();
      check_waits();
      if (now % 2000 == 0)
        $display("[%0d] grants %0d denies %0d same-cycle flow requests %0d grants %0d, next-cycle grants %0d", now,
                 n_grants, n_denies, n_same_cycle_req, n_same_cycle_flow, n_next_cycle_flow);
    end
    credit_rotate = 1'b0;
    check(n_same_cycle_req > 0, "flow_collision: no two ports asked for one flow entry in one cycle");
    check(n_next_cycle_flow > 0, "flow_collision: no two ports were granted one flow entry on consecutive cycles");
  endtask

  // RO writes onto a congested plane, then a non-RO write, a read and a completion
  task automatic ro_burst(int rounds);
    int dst = ((LEAF_ID + 2) % NUM_LEAVES) * PPL + 1;
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int order[$];
      longint start;
      for (int p = 0; p < NUM_PLANES; p++) begin
        plane_frozen[p] = 1'b1;
        plane_ack_pct[p] = 100;
        order.push_back(p);
      end
      // Spray the RO writes while the uplink credit moves from plane to plane
      credit_rotate = 1'b1;
      for (int k = 0; k < 3 * NUM_PLANES; k++)
        queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 5, urand(1, 4)));
      repeat (60) step();
      credit_rotate = 1'b0;
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 2));
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1));
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 33, 2));
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 5, 1));
      repeat (300) step();
      order.shuffle();
      foreach (order[n]) begin
        plane_frozen[order[n]] = 1'b0;
        repeat (80) step();
      end
      start = now;
      while (queued_total() > 0 && now < start + 4000) step();
      check_waits();
      $display("[%0d] ro_burst round %0d: off_ro %0d, plain writes that waited %0d", now, round, n_off_ro,
               n_waited_plain);
    end
    check(n_off_ro > 0, "ro_burst: no RO write went off the bound plane");
    check(n_waited_plain > 0, "ro_burst: no non-RO write had to wait");
  endtask

  // A write, then an IDO write of the same requester while the bound plane is slow
  task automatic ido_bound(int rounds);
    int dst = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int bound;
      longint start;
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 21, urand(1, 3)));
      start = now;
      while (queue[0].size() > 0 && now < start + 200) step();
      bound = inflight[0].size() > 0 ? inflight[0][inflight[0].size()-1].plane : 0;
      plane_frozen[bound] = 1'b1;
      credit_rotate = 1'b1;
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b0, 1'b1, 1'b1, 21, urand(1, 3)));
      queue[0].push_back(make_tlp(0, dst, 1'b0, CLS_P, 1'b0, 1'b1, 1'b1, 64, urand(1, 3)));
      repeat (300) step();
      credit_rotate = 1'b0;
      plane_frozen[bound] = 1'b0;
      start = now;
      while ((queued_total() > 0 || fabric_total() > 0) && now < start + 3000) step();
    end
    $display("[%0d] ido_bound: %0d rounds, off_ido %0d, IDO writes granted behind their requester's write %0d", now,
             rounds, n_off_ido, n_ido_behind);
    check(n_ido_behind > 0, "ido_bound: no IDO write was granted while its requester's earlier write was in flight");
  endtask

  // Two non-RO writes of an idle stream a few cycles apart while the credit moves
  task automatic rebind_pending(int rounds);
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int dst = ((LEAF_ID + 1 + round % (NUM_LEAVES - 1)) % NUM_LEAVES) * PPL + round % 2;
      int port = round % PPL;
      longint start;
      credit_rotate = 1'b1;
      queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_P, 1'b0, 1'b0, 1'b1, 9, 1));
      repeat (urand(1, 4)) step();
      queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_P, 1'b0, 1'b0, 1'b1, 9, 1));
      queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1));
      repeat (40) step();
      credit_rotate = 1'b0;
      start = now;
      while ((queued_total() > 0 || fabric_total() > 0) && now < start + 3000) step();
      repeat (urand(0, 5)) step();
    end
    $display("[%0d] rebind_pending: %0d rounds", now, rounds);
  endtask

  // Local writes whose start cells the leaf refuses for a while, then a read and a completion
  task automatic local_c1(int rounds);
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int port = round % PPL;
      int dst = LEAF_ID * PPL + (port + 1 + round % (PPL - 1)) % PPL;
      longint start;
      loc_hold_until[port] = now + urand(50, 400);
      for (int k = 0; k < urand(1, 4); k++)
        queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_P, chance(30), chance(30), 1'b1, 9, urand(1, 9)));
      queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_NP, 1'b0, 1'b0, chance(50), 0, 1));
      queue[port].push_back(make_tlp(port, dst, 1'(round % 2), CLS_CPL, 1'b0, 1'b0, 1'b1, 12, 1));
      start = now;
      while ((queued_total() > 0 || local_total() > 0) && now < start + 3000) step();
      check_waits();
    end
    $display("[%0d] local_c1: %0d rounds, local reads and completions that waited %0d", now, rounds, n_local_waited);
    check(n_local_waited > 0, "local_c1: no local read or completion had to wait for the leaf");
  endtask

  // A local read that the leaf holds for lack of NP credit, with writes of its stream behind it
  task automatic local_np_writes(int rounds);
    int n_behind = 0;
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int port = round % PPL;
      int dst = LEAF_ID * PPL + (port + 1) % PPL;
      Tlp writes[$];
      longint start;
      queue[port].push_back(make_tlp(port, dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1));
      for (int k = 0; k < 12; k++) begin
        Tlp w = make_tlp(port, dst, 1'b0, CLS_P, chance(20), 1'b0, 1'b1, 9, urand(1, 9));
        writes.push_back(w);
        queue[port].push_back(w);
      end
      start = now;
      while (queued_total() > 0 && now < start + 400) step();
      foreach (writes[k]) if (writes[k].granted) n_behind++;
      check(n_behind == 12 * (round + 1), $sformatf("local_np_writes: %0d of %0d writes behind a local read granted",
                                                    n_behind, 12 * (round + 1)));
      start = now;
      while (local_total() > 0 && now < start + 1000) step();
    end
    $display("[%0d] local_np_writes: %0d rounds, %0d writes granted behind a local read", now, rounds, n_behind);
  endtask

  // A completion that is free to go, asked in step with refused completions of
  // another port to the same egress port. Every phase of the arbitration's
  // rotation is tried, and the completion must be granted in each.
  task automatic steady_conflict(int rounds);
    int dst = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    int starved = 0;
    generate_on = 1'b0;
    steady_on = 1'b1;
    steady_period = (PPL >= 3) ? PPL : 2 * PPL;
    for (int round = 0; round < rounds; round++) begin
      Tlp write;
      Tlp waiter;
      Tlp free_cpl;
      longint start;
      steady_phase = round % steady_period;
      steady_held = null;

      // Leave a completion of port 1 waiting behind an unacked write
      for (int p = 0; p < NUM_PLANES; p++) plane_frozen[p] = 1'b1;
      write = make_tlp(1, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 4, 2);
      waiter = make_tlp(1, dst, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 50, 1);
      queue[1].push_back(write);
      queue[1].push_back(waiter);
      start = now;
      while (waiter.denies == 0 && now < start + 200) step();
      check(waiter.denies > 0, "steady_conflict: the completion behind the write was never refused");

      // Hold it back, and keep port 1 asking for completions its wait refuses
      steady_held = waiter;
      for (int k = 0; k < 3; k++) queue[1].push_back(make_tlp(1, dst, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 51 + k, 1));
      for (int p = 0; p < NUM_PLANES; p++) plane_frozen[p] = 1'b0;
      repeat (60) step();

      // A completion of port 0 has nothing ahead of it
      free_cpl = make_tlp(0, dst, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 60, 1);
      queue[0].push_back(free_cpl);
      start = now;
      while (!free_cpl.granted && now < start + 40 * steady_period) step();
      if (!free_cpl.granted) starved++;
      check(free_cpl.granted, $sformatf("steady_conflict: %s refused %0d times in phase %0d", kind(free_cpl),
                                        free_cpl.denies, steady_phase));

      // Let port 1 go and drain
      steady_held = null;
      start = now;
      while ((queued_total() > 0 || fabric_total() > 0) && now < start + 2000) step();
      $display("[%0d] steady_conflict round %0d phase %0d: port 0 completion %s after %0d refusals", now, round,
               steady_phase, free_cpl.granted ? "granted" : "starved", free_cpl.denies);
    end
    steady_on = 1'b0;
    check(starved == 0, $sformatf("steady_conflict: %0d of %0d rounds starved", starved, rounds));
  endtask



  // A completion whose flow entry is full is asked in the same cycles as a
  // completion of another port and flow entry to the same egress port, which
  // must not lose the port to it
  task automatic conflict_room(int length);
    int leaf1 = (LEAF_ID + 1) % NUM_LEAVES;
    int leaf2 = (LEAF_ID + 2) % NUM_LEAVES;
    int dst_e = leaf2 * PPL + 1;
    int dsts[3] = '{leaf1 * PPL, leaf1 * PPL + 1, leaf2 * PPL};
    int counts[3] = '{ACK_DEPTH_MODEL, ACK_DEPTH_MODEL, 15 - 2 * ACK_DEPTH_MODEL};
    int together = 0;
    int lost = 0;
    Tlp blocked;
    Tlp fill[$];
    longint start;
    longint stop;
    generate_on = 1'b0;
    credits_full = 1'b1;

    // Fill flow entry 70 to its limit with completions whose acks are held
    held_flow = 70;
    foreach (dsts[n])
      for (int k = 0; k < counts[n]; k++) begin
        Tlp t = make_tlp(k % PPL, dsts[n], 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 70, 1);
        fill.push_back(t);
        queue[k % PPL].push_back(t);
      end
    start = now;
    while (queued_total() > 0 && now < start + 2000) step();
    check(queued_total() == 0, $sformatf("conflict_room: %0d completions of the full flow entry not granted",
                                         queued_total()));

    // Port 0 keeps asking for a completion of the full entry, port 1 for completions of another entry
    blocked = make_tlp(0, dst_e, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 70, 1);
    queue[0].push_back(blocked);
    stop = now + length;
    while (now < stop) begin
      if (queue[1].size() == 0 && now % 12 == 0) queue[1].push_back(make_tlp(1, dst_e, 1'b1, CLS_CPL, 1'b0, 1'b0, 1'b1, 71, 1));
      step();
      foreach (refused_now[k]) begin
        Tlp t = refused_now[k];
        if (t.port != 1 || blocked.req_at != t.req_at || !t.credit_seen) continue;
        lost++;
        $display("[%0d] conflict_room: %s refused while free to go", now, kind(t));
      end
      if (pending[1].size() > 0 && pending[0].size() > 0 && pending[1][0].at == pending[0][0].at) together++;
    end
    $display("[%0d] conflict_room: port 1 asked together with the blocked completion %0d times, refused %0d times with credit",
             now, together, lost);
    check(together > length / 40, $sformatf("conflict_room: only %0d requests asked together", together));
    check(lost == 0, $sformatf("conflict_room: a completion free to go lost its egress port %0d times", lost));
    credits_full = 1'b0;
    held_flow = -1;
    drain();
  endtask


  // Four reads of port 0 hold its wait slots while their egress ports lend no
  // NP credit, and a read to a fifth stream with writes always in flight must
  // still be granted within a bound
  task automatic wait_slots(int length);
    int leaf1 = (LEAF_ID + 1) % NUM_LEAVES;
    int dst_y = ((LEAF_ID + 2) % NUM_LEAVES) * PPL;
    Tlp reads[$];
    Tlp fifth;
    longint start;
    longint stop;
    generate_on = 1'b0;
    for (int p = 0; p < NUM_PLANES; p++) plane_frozen[p] = 1'b1;

    // A write and then a read on each of four streams, so each read waits
    for (int k = 0; k < WAIT_SLOTS_MODEL; k++) begin
      int dst = leaf1 * PPL + k / 2;
      Tlp r;
      queue[0].push_back(make_tlp(0, dst, 1'(k % 2), CLS_P, 1'b0, 1'b0, 1'b1, 0, 1));
      r = make_tlp(0, dst, 1'(k % 2), CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1);
      reads.push_back(r);
      queue[0].push_back(r);
      np_stall[dst] = 1'b1;
    end
    start = now;
    while (now < start + 300 && (queue[0].size() > WAIT_SLOTS_MODEL || !all_denied(reads))) step();
    check(all_denied(reads), "wait_slots: the four reads were never refused");

    // Their writes are acked, and the reads then wait for NP credit only
    for (int p = 0; p < NUM_PLANES; p++) begin
      plane_frozen[p] = 1'b0;
      plane_ack_pct[p] = 30;
    end
    repeat (200) step();

    // Writes of a fifth stream stay in flight, and a read of that stream follows
    stop = now + length;
    fifth = null;
    while (now < stop) begin
      int writes = 0;
      foreach (queue[0][k]) writes += int'(queue[0][k].cls == CLS_P);
      if (writes < 3) queue[0].push_back(make_tlp(0, dst_y, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, urand(1, 3)));
      if (fifth == null && now >= stop - length + 200) begin
        fifth = make_tlp(0, dst_y, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1);
        queue[0].push_back(fifth);
      end
      step();
      if (fifth != null && (fifth.granted || (fifth.first_req >= 0 && now - fifth.first_req > WAIT_SLOT_BOUND))) break;
    end
    foreach (reads[k]) check(!reads[k].granted, $sformatf("wait_slots: %s granted without NP credit", kind(reads[k])));
    check(fifth != null && fifth.granted, $sformatf("wait_slots: %s not granted within %0d cycles with four slots held",
                                                    kind(fifth), WAIT_SLOT_BOUND));
    if (fifth != null && fifth.granted)
      $display("[%0d] wait_slots: %s granted %0d cycles after it was first asked, %0d refusals", now, kind(fifth),
               fifth.granted_at - fifth.first_req, fifth.denies);

    // Let the four reads go
    for (int k = 0; k < NUM_PORTS; k++) np_stall[k] = 1'b0;
    for (int p = 0; p < NUM_PLANES; p++) plane_ack_pct[p] = 80;
    drain();
  endtask

  function automatic bit all_denied(Tlp reads[$]);
    foreach (reads[k]) if (reads[k].denies == 0) return 1'b0;
    return 1'b1;
  endfunction

  // Remote egress port of the credit tests and its P internal VC of VC0
  function automatic int credit_dst();
    return ((LEAF_ID + 2) % NUM_LEAVES) * PPL + PPL - 1;
  endfunction

  // Every port of the leaf and three other leaves ask for 17 cells of a pool that holds one such grant
  task automatic ecr_pool(int length);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    int own_before = n_ecr_grants;
    int other_before = n_other_grants;
    int own;
    int other;
    longint stop = now + length;
    generate_on = 1'b0;
    pool[dst][v] = 17;
    while (now < stop) begin
      for (int i = 0; i < PPL; i++)
        if (queue[i].size() == 0) queue[i].push_back(make_tlp(i, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 17));
      for (int l = 0; l < NUM_LEAVES; l++)
        if (l != LEAF_ID && !other_out[dst][v][l] && chance(20)) other_ask(dst, v, l, 17);
      step();
      check_waits();
    end
    own = n_ecr_grants - own_before;
    other = n_other_grants - other_before;
    $display("[%0d] ecr_pool: %0d grants to this leaf, %0d to the other three leaves in %0d cycles", now, own, other,
             length);
    // Grants go in arrival order and every leaf keeps one ask pending, so each leaf gets about a quarter
    check(own * 100 >= (own + other) * 15, $sformatf("ecr_pool: this leaf got %0d of %0d grants", own, own + other));
    check(other * 100 >= (own + other) * 45, $sformatf("ecr_pool: the other leaves got %0d of %0d grants", other,
                                                       own + other));
    drain();
    pool[dst][v] = pool_size[v];
  endtask

  // A one-cell write leaves 8 cells unspent, which go back after the idle time and serve another leaf
  task automatic ecr_release(int rounds);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    int other = (LEAF_ID + 1) % NUM_LEAVES;
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      Tlp first;
      Tlp big;
      int releases = n_releases;
      int others = n_other_grants;
      longint used_at;
      longint start;
      drain_credit(dst, v);
      pool[dst][v] = 17;

      first = make_tlp(round % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 1);
      queue[round % PPL].push_back(first);
      start = now;
      while (!first.granted && now < start + 100) step();
      check(first.granted && m_bal[dst][v] == ECR_ASK_MIN - 1, $sformatf(
            "ecr_release: %s not granted or balance %0d after it", kind(first), m_bal[dst][v]));
      used_at = now;

      // Another leaf needs the whole pool, so only the release lets it go
      repeat (50) step();
      other_ask(dst, v, other, 17);
      while (n_releases == releases && now < used_at + 3 * ECR_IDLE_CYCLES) step();
      check(n_releases == releases + 1, "ecr_release: unspent balance never released");
      $display("[%0d] ecr_release round %0d: released %0d cycles after the last grant", now, round, now - used_at);
      check(now - used_at <= 2 * ECR_IDLE_CYCLES + PPL * NUM_IVCS + 8, $sformatf(
            "ecr_release: released %0d cycles after the last grant", now - used_at));
      start = now;
      while (n_other_grants == others && now < start + 200) step();
      check(n_other_grants == others + 1, "ecr_release: the other leaf's ask was not granted after the release");

      // A later ask of this leaf is granted from the returned credit
      big = make_tlp((round + 1) % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 17);
      queue[(round + 1) % PPL].push_back(big);
      start = now;
      while (!big.granted && now < start + 300) step();
      check(big.granted, $sformatf("ecr_release: %s not granted after the release", kind(big)));
      drain();
    end
    pool[dst][v] = pool_size[v];
  endtask

  // Wait until this leaf holds nothing of one balance
  task automatic drain_credit(int dst, int v);
    longint start = now;
    while ((m_bal[dst][v] > 0 || m_out[dst][v]) && now < start + 4 * ECR_IDLE_CYCLES) step();
    check(m_bal[dst][v] == 0 && !m_out[dst][v], "unspent balance not released while idle");
  endtask

  // NP asks at one egress port are not granted for 5,000 cycles while P and Cpl to it go on
  task automatic ecr_np_stall(int length);
    int dst = credit_dst();
    int offered = 0;
    int granted = 0;
    Tlp reads[$];
    Tlp others[$];
    longint stop;
    generate_on = 1'b0;
    np_stall[dst] = 1'b1;
    stop = now + length;
    while (now < stop) begin
      if (now % 40 == 0) begin
        Tlp r = make_tlp(0, dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1);
        if (reads.size() < 4) begin
          reads.push_back(r);
          queue[0].push_back(r);
        end else desc_used[0][r.desc] = 1'b0;
      end
      for (int i = 0; i < PPL; i++)
        // Offer about 0.7 cells a cycle to the egress port in all, within what its pools return
        if (queue[i].size() < 6 && chance(10 / PPL)) begin
          bit cpl = chance(50);
          Tlp t = make_tlp(i, dst, 1'b0, cpl ? CLS_CPL : CLS_P, 1'b0, 1'b0, 1'b1, 20 + i, urand(1, 17));
          others.push_back(t);
          queue[i].push_back(t);
          offered++;
        end
      step();
      // Only the held reads may wait long
      foreach (others[k])
        if (others[k].first_req >= 0 && !others[k].granted && now - others[k].first_req > 1000)
          check(1'b0, $sformatf("ecr_np_stall: %s waits %0d cycles", kind(others[k]), now - others[k].first_req));
    end
    foreach (others[k]) granted += int'(others[k].granted);
    foreach (reads[k]) check(!reads[k].granted, $sformatf("ecr_np_stall: %s granted while its NP credit is held", kind(reads[k])));
    $display("[%0d] ecr_np_stall: %0d of %0d writes and completions granted while %0d reads wait", now, granted,
             offered, reads.size());
    check(granted + 6 * PPL >= offered, $sformatf("ecr_np_stall: only %0d of %0d writes and completions granted",
                                                 granted, offered));
    np_stall[dst] = 1'b0;
    drain();
    foreach (reads[k]) check(reads[k].granted, $sformatf("ecr_np_stall: %s not granted after the stall", kind(reads[k])));
  endtask

  // Every leaf holds a small balance of one egress port, then asks for 9 and 17 cells
  task automatic ecr_e1(int rounds);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      Tlp one_cell;
      Tlp writes[$];
      longint start;
      int others = n_other_grants;
      drain_credit(dst, v);
      pool[dst][v] = 40;

      // The other leaves keep 8 cells each, and this leaf keeps 8 of a 9-cell grant
      for (int l = 0; l < NUM_LEAVES; l++)
        if (l != LEAF_ID) begin
          other_bal[dst][v][l] = 8;
          pool[dst][v] -= 8;
        end
      one_cell = make_tlp(0, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 1);
      queue[0].push_back(one_cell);
      start = now;
      while (!one_cell.granted && now < start + 100) step();
      check(one_cell.granted && m_bal[dst][v] == 8, $sformatf("ecr_e1: balance %0d after the one-cell write",
                                                           m_bal[dst][v]));

      // Then 9- and 17-cell writes from this leaf and from the others
      for (int i = 0; i < PPL; i++) begin
        Tlp w = make_tlp(i, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, (i % 2 == 0) ? 9 : 17);
        writes.push_back(w);
        queue[i].push_back(w);
      end
      for (int l = 0; l < NUM_LEAVES; l++)
        if (l != LEAF_ID) other_ask(dst, v, l, (l % 2 == 0) ? 9 : 17);
      start = now;
      while (queued_total() > 0 && now < start + 2000) step();
      foreach (writes[k]) check(writes[k].granted, $sformatf("ecr_e1: %s never granted", kind(writes[k])));
      check(n_other_grants >= others + NUM_LEAVES - 1, "ecr_e1: the other leaves' asks were not all granted");
      $display("[%0d] ecr_e1 round %0d: %0d writes granted in %0d cycles, %0d grants to other leaves", now, round,
               writes.size(), now - start, n_other_grants - others);
      drain();
      for (int l = 0; l < NUM_LEAVES; l++) other_bal[dst][v][l] = 0;
    end
    pool[dst][v] = pool_size[v];
  endtask

  // Offer one TLP of a port alone until it is granted or the time runs out
  task automatic offer_until(int port, Tlp t, int limit);
    longint start = now;
    offer_only[port] = t;
    while (!t.granted && now < start + limit) step();
  endtask

  // Wait until an ask of this leaf for the balance is outstanding
  task automatic wait_ask(int dst, int v, int limit);
    longint start = now;
    while (!m_out[dst][v] && now < start + limit) step();
  endtask

  // A port holds a grant smaller than its next TLP while another port of the
  // leaf waits for the same balance. The hold must end, so that the waiting
  // port asks and then the holding port asks again. The odd rounds reach the
  // held grant through an ask that covers two TLPs, whose grant stays held
  // after its first spend.
  task automatic ecr_hold_wait(int rounds);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    generate_on = 1'b0;
    credits_full = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int holder = round % PPL;
      int waiter = (round + 1) % PPL;
      bit paired = round % 2 == 1;
      int asks = n_asks;
      Tlp first;
      Tlp part;
      Tlp big;
      Tlp wait_big;
      longint start;
      drain_credit(dst, v);

      // The holding port asks, and its grant is kept back at the modelled tx
      pool_frozen[dst][v] = 1'b1;
      first = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, paired ? 9 : 5);
      queue[holder].push_back(first);
      offer_only[holder] = first;
      wait_ask(dst, v, 100);
      check(m_out[dst][v] && n_asks == asks + 1, $sformatf("ecr_hold_wait round %0d: %s did not ask", round,
                                                         kind(first)));

      // Pair a 4-cell write with a 10-cell one in the holding port's next ask
      if (paired) begin
        Tlp second;
        part = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 4);
        second = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 10);
        queue[holder].push_back(part);
        queue[holder].push_back(second);
        offer_only[holder] = part;
        repeat (12) step();
        pool_frozen[dst][v] = 1'b0;
        offer_until(holder, first, 100);
        check(first.granted, $sformatf("ecr_hold_wait round %0d: %s not granted", round, kind(first)));
        pool_frozen[dst][v] = 1'b1;
        asks = n_asks;
        offer_only[holder] = second;
        wait_ask(dst, v, 100);
        check(m_out[dst][v] && n_asks == asks + 1 && m_pair[dst][v], $sformatf(
              "ecr_hold_wait round %0d: %s did not ask for two TLPs", round, kind(second)));
      end

      // The other port waits while the ask is outstanding
      wait_big = make_tlp(waiter, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 12);
      queue[waiter].push_back(wait_big);
      offer_only[waiter] = wait_big;
      repeat (12) step();
      check(!wait_big.granted && wait_big.denies > 0, $sformatf(
            "ecr_hold_wait round %0d: %s not refused while the ask is outstanding", round, kind(wait_big)));

      // The grant arrives, and the holding port spends part of it when paired
      pool_frozen[dst][v] = 1'b0;
      if (paired) begin
        offer_until(holder, part, 100);
        check(part.granted && m_held[dst][v] && m_bal[dst][v] == 10, $sformatf(
              "ecr_hold_wait round %0d: %s granted %0b, then held %0b with %0d cells", round, kind(part),
              part.granted, m_held[dst][v], m_bal[dst][v]));
      end else begin
        Tlp nothing = new();
        start = now;
        offer_only[holder] = nothing;
        while (!m_held[dst][v] && now < start + 100) step();
        check(m_held[dst][v] && m_bal[dst][v] == ECR_ASK_MIN, $sformatf(
              "ecr_hold_wait round %0d: held %0b with %0d cells after the grant", round, m_held[dst][v],
              m_bal[dst][v]));
      end

      // Now the holding port offers only a TLP that the held grant does not cover
      big = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 12);
      queue[holder].push_back(big);
      offer_only[holder] = big;
      start = now;
      while (!(big.granted && wait_big.granted) && now < start + 2 * ECR_IDLE_CYCLES + 200) step();
      $display("[%0d] ecr_hold_wait round %0d (%s): waiting port granted %0b after %0d cycles, holding port %0b after %0d",
               now, round, paired ? "two-TLP ask" : "one-TLP ask", wait_big.granted,
               wait_big.granted ? wait_big.granted_at - start : now - start, big.granted,
               big.granted ? big.granted_at - start : now - start);
      // Each needs one ask, answered ECG_DELAY cycles after it arrives
      check(wait_big.granted && wait_big.granted_at - start <= 60, $sformatf(
            "ecr_hold_wait round %0d: %s waits behind a held grant that does not cover the holding port's next TLP",
            round, kind(wait_big)));
      check(big.granted && big.granted_at - start <= 120, $sformatf(
            "ecr_hold_wait round %0d: %s not granted after the waiting port's turn", round, kind(big)));
      check(!big.granted || !wait_big.granted || wait_big.granted_at < big.granted_at, $sformatf(
            "ecr_hold_wait round %0d: %s asked again before the waiting port", round, kind(big)));
      for (int i = 0; i < PPL; i++) offer_only[i] = null;
      drain();
    end
    credits_full = 1'b0;
  endtask

  // Zero-load grant latency with and without an ask round trip
  task automatic ecr_latency(int rounds);
    int cold_total = 0;
    int warm_total = 0;
    generate_on = 1'b0;
    ask_always = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int dst = ((LEAF_ID + 1 + round % (NUM_LEAVES - 1)) % NUM_LEAVES) * PPL + round % PPL;
      Tlp cold;
      Tlp warm;
      longint start;
      drain_credit(dst, ivc_of(1'b0, CLS_P));
      cold = make_tlp(round % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 1);
      queue[round % PPL].push_back(cold);
      start = now;
      while (!cold.granted && now < start + 100) step();
      repeat (40) step();
      warm = make_tlp(round % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 1);
      queue[round % PPL].push_back(warm);
      start = now;
      while (!warm.granted && now < start + 100) step();
      check(cold.granted && warm.granted, "ecr_latency: a write was not granted");
      cold_total += int'(cold.granted_at - cold.first_req);
      warm_total += int'(warm.granted_at - warm.first_req);
      drain();
    end
    ask_always = 1'b0;
    $display("ecr_latency: request to grant %0d cycles with an ask, %0d from a balance, over %0d rounds (modelled tx answers %0d cycles after the ask)",
             cold_total / rounds, warm_total / rounds, rounds, ECG_DELAY);
    // The across-leaf budget of 36 cycles leaves 10 over the last measured 26
    check((cold_total - warm_total) / rounds <= 10, $sformatf("ecr_latency: an ask adds %0d cycles",
                                                              (cold_total - warm_total) / rounds));
  endtask

  // Two ports of the leaf request one balance in consecutive decision cycles,
  // from 8 cells left of a 9-cell grant. The balance takes a spend or an ask a
  // cycle after its decision, so the second decision must see the first one
  // pending: 5 then 5 cells leave the second short, 3 then 3 cells spend 6 of
  // the 8 and a later ask gives back 2, and an ask for 17 cells leaves nothing
  // for a 2-cell write in the next cycle.
  task automatic ecr_back_to_back(int rounds);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int kind_of_round = round % 3;
      int first_port = round % PPL;
      int second_port = (round + 1) % PPL;
      int first_cells = (kind_of_round == 0) ? 5 : (kind_of_round == 1) ? 3 : 17;
      int second_cells = (kind_of_round == 0) ? 5 : (kind_of_round == 1) ? 3 : 2;
      Tlp one_cell;
      Tlp first;
      Tlp second;
      Tlp last;
      longint start;

      // Leave 8 cells of a 9-cell grant for every port
      drain_credit(dst, v);
      one_cell = make_tlp(second_port, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 1);
      queue[second_port].push_back(one_cell);
      start = now;
      while (!one_cell.granted && now < start + 100) step();
      repeat (4) step();
      check(one_cell.granted && m_bal[dst][v] == 8 && !m_held[dst][v] && !m_out[dst][v], $sformatf(
            "ecr_back_to_back round %0d: balance %0d, held %0b after the one-cell write", round, m_bal[dst][v],
            m_held[dst][v]));

      // Offer the two writes one cycle apart
      first = make_tlp(first_port, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, first_cells);
      second = make_tlp(second_port, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, second_cells);
      queue[first_port].push_back(first);
      offer_only[first_port] = first;
      step();
      queue[second_port].push_back(second);
      offer_only[second_port] = second;
      step();
      check(second.first_req == first.first_req + 1, $sformatf(
            "ecr_back_to_back round %0d: writes first offered %0d cycles apart", round,
            second.first_req - first.first_req));
      start = now;
      while (!(first.granted && second.granted) && now < start + 300) step();
      check(first.granted && second.granted, $sformatf("ecr_back_to_back round %0d: %s granted %0b, %s granted %0b",
                                                       round, kind(first), first.granted, kind(second),
                                                       second.granted));
      case (kind_of_round)
        0: check(first.granted_at == first.first_req + PS_LAT && second.granted_at > second.first_req + PS_LAT,
                 $sformatf("ecr_back_to_back round %0d: 5 then 5 cells of 8 granted after %0d and %0d cycles",
                           round, first.granted_at - first.first_req, second.granted_at - second.first_req));
        1: check(first.granted_at == first.first_req + PS_LAT && second.granted_at == second.first_req + PS_LAT,
                 $sformatf("ecr_back_to_back round %0d: 3 then 3 cells of 8 granted after %0d and %0d cycles",
                           round, first.granted_at - first.first_req, second.granted_at - second.first_req));
        default: check(second.denies > 0, $sformatf(
                       "ecr_back_to_back round %0d: %s granted in the cycle after the ask for 17 cells", round,
                       kind(second)));
      endcase
      for (int i = 0; i < PPL; i++) offer_only[i] = null;

      // Make the leaf ask, which gives back what the two writes left
      last = make_tlp(first_port, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 17);
      queue[first_port].push_back(last);
      start = now;
      while (!last.granted && now < start + 300) step();
      check(last.granted, $sformatf("ecr_back_to_back round %0d: %s never granted", round, kind(last)));
      $display("[%0d] ecr_back_to_back round %0d: %0d then %0d cells granted %0d and %0d cycles after the offer",
               now, round, first_cells, second_cells, first.granted_at - first.first_req,
               second.granted_at - second.first_req);
      drain();
    end
  endtask

  // A grant of fewer TLPs than asked is spent by that many TLPs only. The
  // cells left without a count go back at once, and the next TLP asks again.
  task automatic ecr_trim(int rounds);
    int dst = credit_dst();
    int v = ivc_of(1'b0, CLS_P);
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int count = 1 + round % 3;
      int cells = (round / 3 % 2 == 0) ? 1 : 2;
      int asks;
      int grants;
      int releases;
      Tlp first;
      Tlp last;
      longint start;
      drain_credit(dst, v);

      // Grant the first write, which asks for 9 cells, fewer TLPs than it asks for
      trim_to = count;
      first = make_tlp(round % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, cells);
      queue[round % PPL].push_back(first);
      offer_until(round % PPL, first, 100);
      offer_only[round % PPL] = null;
      trim_to = -1;
      check(first.granted && m_bal[dst][v] == ECR_ASK_MIN - cells && m_tlps[dst][v] == count - 1, $sformatf(
            "ecr_trim round %0d: %s granted %0b, balance %0d cells and %0d TLPs after a grant of %0d TLPs", round,
            kind(first), first.granted, m_bal[dst][v], m_tlps[dst][v], count));

      // Spend the rest of the count from the balance, one write per port
      asks = n_asks;
      grants = n_ecr_grants;
      releases = n_releases;
      for (int k = 1; k < count; k++) begin
        Tlp w = make_tlp((round + k) % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, cells);
        queue[(round + k) % PPL].push_back(w);
        offer_until((round + k) % PPL, w, 100);
        offer_only[(round + k) % PPL] = null;
        check(w.granted, $sformatf("ecr_trim round %0d: %s not granted from the balance", round, kind(w)));
      end
      check(n_asks == asks && m_tlps[dst][v] == 0, $sformatf(
            "ecr_trim round %0d: %0d asks while the count lasted, %0d TLPs left", round, n_asks - asks,
            m_tlps[dst][v]));

      // Wait for the cells without a count, which go back long before the idle time
      start = now;
      while (n_releases == releases && now < start + 2 * SWEEP_BOUND) step();
      check(n_releases == releases + 1 && n_asks == asks && m_bal[dst][v] == 0, $sformatf(
            "ecr_trim round %0d: %0d releases and %0d asks in %0d cycles after the count ran out", round,
            n_releases - releases, n_asks - asks, now - start));
      $display("[%0d] ecr_trim round %0d: grant of %0d TLPs for %0d-cell writes, %0d cells released %0d cycles after the last spend",
               now, round, count, cells, ECR_ASK_MIN - count * cells, now - start);

      // Offer the next write, which must ask again
      last = make_tlp(round % PPL, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, cells);
      queue[round % PPL].push_back(last);
      start = now;
      while (!last.granted && now < start + 100) step();
      check(last.granted && n_asks == asks + 1 && n_ecr_grants == grants + 1, $sformatf(
            "ecr_trim round %0d: %s granted %0b after %0d asks", round, kind(last), last.granted, n_asks - asks));
      drain();
    end
  endtask

  // Build a balance of 8 cells with a write or completion of one cell
  task automatic ecr_seed_balance(int port, int dst, bit vc, cls_e cls, int round);
    Tlp t = make_tlp(port, dst, vc, cls, 1'b0, 1'b0, 1'b1, 30 + port, 1);
    queue[port].push_back(t);
    offer_until(port, t, 100);
    offer_only[port] = null;
    check(t.granted && m_bal[dst][ivc_of(vc, cls)] == ECR_ASK_MIN - 1, $sformatf(
          "ecr_recall round %0d: %s granted %0b, balance %0d", round, kind(t), t.granted,
          m_bal[dst][ivc_of(vc, cls)]));
  endtask

  // A tx port recalls what the leaf holds of it: idle balances of three or
  // four internal VCs, one of them spent in the cycle of the recall or in the
  // cycle before it, or beside them a grant held for a two-TLP ask. Every one
  // goes back within one sweep, and the balance of another egress port stays.
  task automatic ecr_recall(int rounds);
    int dst = credit_dst();
    int other = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    int vp = ivc_of(1'b0, CLS_P);
    int vc = ivc_of(1'b0, CLS_CPL);
    int v1 = ivc_of(1'b1, CLS_P);
    generate_on = 1'b0;
    credits_full = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int variant = round % 4;
      int holder = round % PPL;
      int releases;
      int keep;
      string what;
      longint start;
      drain_credit(dst, vp);
      drain_credit(dst, vc);
      drain_credit(dst, v1);
      drain_credit(other, vp);

      // Leave balances at the recalled port and at another one
      ecr_seed_balance(holder, dst, 1'b0, CLS_CPL, round);
      ecr_seed_balance(holder, dst, 1'b1, CLS_P, round);
      ecr_seed_balance(holder, other, 1'b0, CLS_P, round);
      keep = m_bal[other][vp];
      if (variant < 3) ecr_seed_balance(holder, dst, 1'b0, CLS_P, round);
      releases = n_releases;

      // Recall once to clear the use marks that the grants left. The seeded balances are in use, so
      // they stay unless an idle tick falls in the wait.
      repeat (4) step();
      recall_port = dst;
      recall_cycle = now + 1;
      tick_seen = 1'b0;
      repeat (SWEEP_BOUND) step();
      recall_cycle = -1;
      if (!tick_seen)
        check(n_releases == releases, $sformatf(
              "ecr_recall round %0d: %0d balances in use released at a recall", round, n_releases - releases));
      releases = n_releases;

      if (variant == 0) begin
        // Recall idle balances
        repeat (20) step();
        recall_port = dst;
        recall_cycle = now + 1;
        step();
      end else if (variant < 3) begin
        // Spend from one balance in the cycle of the recall, or in the cycle before it
        Tlp t = make_tlp(holder, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 2);
        repeat (20) step();
        queue[holder].push_back(t);
        offer_only[holder] = t;
        start = now;
        while (t.first_req < 0 && now < start + 100) step();
        recall_port = dst;
        recall_cycle = t.first_req + ((variant == 1) ? 1 : 2);
        while (now <= recall_cycle) step();
        offer_until(holder, t, 20);
        offer_only[holder] = null;
        check(t.granted && t.req_at < recall_cycle, $sformatf(
              "ecr_recall round %0d: %s granted %0b, asked in cycle %0d, recall in cycle %0d", round, kind(t),
              t.granted, t.req_at, recall_cycle));
      end else begin
        // Hold a grant for two TLPs, as in ecr_hold_wait, and recall it before its first spend
        Tlp first = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 9);
        Tlp part = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 4);
        Tlp second = make_tlp(holder, dst, 1'b0, CLS_P, 1'b1, 1'b0, 1'b1, 0, 10);
        Tlp nothing = new();
        pool_frozen[dst][vp] = 1'b1;
        queue[holder].push_back(first);
        offer_only[holder] = first;
        wait_ask(dst, vp, 100);
        queue[holder].push_back(part);
        queue[holder].push_back(second);
        offer_only[holder] = part;
        repeat (12) step();
        pool_frozen[dst][vp] = 1'b0;
        offer_until(holder, first, 100);
        pool_frozen[dst][vp] = 1'b1;
        offer_only[holder] = second;
        wait_ask(dst, vp, 100);
        check(first.granted && m_out[dst][vp] && m_pair[dst][vp], $sformatf(
              "ecr_recall round %0d: %s granted %0b, no ask for two TLPs", round, kind(first), first.granted));
        offer_only[holder] = nothing;
        pool_frozen[dst][vp] = 1'b0;
        start = now;
        while (!m_held[dst][vp] && now < start + 100) step();
        check(m_held[dst][vp] && m_bal[dst][vp] == 14 && m_tlps[dst][vp] == 2, $sformatf(
              "ecr_recall round %0d: held %0b with %0d cells and %0d TLPs after the grant", round, m_held[dst][vp],
              m_bal[dst][vp], m_tlps[dst][vp]));
        repeat (4) step();
        recall_port = dst;
        recall_cycle = now + 1;
        step();
      end

      // Wait for the idle balances of the recalled port. A balance used in or just before the recall's
      // cycle stays, unless an idle tick follows, and goes at the next recall.
      start = now;
      tick_seen = 1'b0;
      while ((m_bal[dst][vc] > 0 || m_bal[dst][v1] > 0 || (variant == 0 && m_bal[dst][vp] > 0))
             && now < start + 2 * SWEEP_BOUND) step();
      recall_cycle = -1;
      if (variant != 0) begin
        repeat (SWEEP_BOUND) step();
        if (!tick_seen)
          check(m_bal[dst][vp] > 0, $sformatf("ecr_recall round %0d: a balance used at the recall was released",
                                              round));
        repeat (4) step();
        recall_port = dst;
        recall_cycle = now + 1;
        start = now;
        while (m_bal[dst][vp] > 0 && now < start + 2 * SWEEP_BOUND) step();
        recall_cycle = -1;
      end
      check(m_bal[dst][vp] == 0 && m_bal[dst][vc] == 0 && m_bal[dst][v1] == 0 && m_tlps[dst][vp] == 0
            && m_tlps[dst][vc] == 0 && m_tlps[dst][v1] == 0 && !m_held[dst][vp], $sformatf(
            "ecr_recall round %0d: balances %0d, %0d and %0d left %0d cycles after the recall", round, m_bal[dst][vp],
            m_bal[dst][vc], m_bal[dst][v1], now - start));
      check(n_releases == releases + 3, $sformatf("ecr_recall round %0d: %0d releases, expected 3", round,
                                                  n_releases - releases));
      check(m_bal[other][vp] == keep, $sformatf("ecr_recall round %0d: balance of egress %0d changed from %0d to %0d",
                                                round, other, keep, m_bal[other][vp]));
      case (variant)
        0: what = "idle";
        1: what = "spend in the recall's cycle";
        2: what = "spend in the cycle before";
        default: what = "held two-TLP grant";
      endcase
      $display("[%0d] ecr_recall round %0d (%s): %0d balances released within %0d cycles of the recall", now, round,
               what, n_releases - releases, now - start);

      // Let the holding port ask again for what it still offers
      for (int i = 0; i < PPL; i++) offer_only[i] = null;
      drain();
    end
    credits_full = 1'b0;
  endtask

  // Unacked remote grants that need an ack, per plane, to one leaf
  function automatic int depth_of(int plane, int leaf);
    int n = 0;
    for (int v = 0; v < NUM_IVCS; v++)
      foreach (fabric[plane][v][k]) n += int'(fabric[plane][v][k].dst / PPL == leaf);
    return (n > 2 ** DEPTH_BITS - 1) ? 2 ** DEPTH_BITS - 1 : n;
  endfunction

  // Plane of least score: no credit counts above any depth, and ties take the lowest plane
  function automatic int least_plane(int leaf, int ivc);
    int best = -1;
    int best_score = 0;
    for (int k = 0; k < NUM_PLANES; k++) begin
      int score = (up_crd_avail[k][ivc] == 0 ? 2 ** DEPTH_BITS : 0) + depth_of(k, leaf);
      if (best < 0 || score < best_score) begin
        best = k;
        best_score = score;
      end
    end
    return best;
  endfunction

  // Ask for one TLP that may take any plane, alone, and check its plane
  task automatic choose_one(int leaf, int dst, cls_e cls, int flow);
    int port = urand(0, PPL - 1);
    bit vc = 1'(urand(0, 1));
    longint start;
    Tlp t;
    for (int k = 0; k < NUM_PLANES; k++)
      for (int v = 0; v < NUM_IVCS; v++) up_crd_avail[k][v] = FAB_CRD_W'(chance(30) ? 0 : urand(1, 10));
    repeat (5) step();
    // RO lets the read and the completion pass the held writes of their stream
    t = make_tlp(port, dst, vc, cls, 1'b1, 1'b0, 1'b1, flow, 1);
    t.expect_plane = least_plane(leaf, int'(vc) * NUM_CLASSES + int'(cls));
    queue[port].push_back(t);
    start = now;
    while (queued_total() > 0 && now < start + 50) step();
    check(t.granted, $sformatf("plane_choice: %s not granted", kind(t)));
    repeat (5) step();
  endtask

  // Plane choice from credits and a depth estimate that the test builds with
  // held acks, some of which it then lets go
  // Ports send plain writes to egress ports of one leaf, one egress port each
  // as in the next-leaf permutation, while uplink credit comes and goes. Each
  // round takes a new random set of ports and a new egress port for each, so
  // a stream often starts on a plane that another stream holds while other
  // planes are free. After the first BIND_WARM cycles of a round the streams
  // must keep to different planes.
  localparam int BIND_WARM = 400;
  localparam int BIND_ACTIVE = 32;

  task automatic plane_bind(int rounds);
    longint measured = 0;
    longint shared = 0;
    generate_on = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      int leaf = (LEAF_ID + 1) % NUM_LEAVES;
      int target[PPL];
      bit active[PPL];
      longint start = now;
      for (int i = 0; i < PPL; i++) target[i] = i;
      target.shuffle();
      for (int i = 0; i < PPL; i++) active[i] = chance(60);
      while (now < start + 2000) begin
        for (int i = 0; i < PPL; i++) begin
          int dst = leaf * PPL + target[i];
          while (active[i] && queue[i].size() < 3 && chance(50))
            queue[i].push_back(make_tlp(i, dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 0, 9));
        end
        step();
        if (now >= start + BIND_WARM) begin
          bit clash = 1'b0;
          for (int i = 0; i < PPL; i++)
            for (int j = i + 1; j < PPL; j++) begin
              int di = (leaf * PPL + target[i]) * 2;
              int dj = (leaf * PPL + target[j]) * 2;
              for (int k = 0; k < NUM_PLANES; k++)
                if (bound_last[i][di][k] > now - BIND_ACTIVE && bound_last[j][dj][k] > now - BIND_ACTIVE
                    && bound_plane[i].exists(di) && bound_plane[j].exists(dj)
                    && bound_plane[i][di] == k && bound_plane[j][dj] == k)
                  clash = 1'b1;
            end
          measured++;
          shared += longint'(clash);
        end
      end
    end
    $display("[%0d] plane_bind: %0d rounds, two streams on one plane in %0d of %0d cycles, %0d rebinds checked (%0d with a free plane)",
             now, rounds, shared, measured, n_bind_checked, n_bind_open);
    check(n_bind_checked > 0 && n_bind_open > 0, "plane_bind: no rebind was checked against a free plane");
    check(shared * 100 <= measured, $sformatf("plane_bind: two streams share a plane in %0d of %0d cycles (limit 1%%)",
                                             shared, measured));
  endtask

  task automatic plane_choice(int rounds);
    generate_on = 1'b0;
    credits_held = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int leaf = (LEAF_ID + 1 + urand(0, NUM_LEAVES - 2)) % NUM_LEAVES;
      int fill = urand(0, (PPL > 2) ? 16 : 6);
      longint start;

      // Build the depths with RO writes whose acks are held
      for (int p = 0; p < NUM_PLANES; p++) plane_frozen[p] = 1'b1;
      for (int n = 0; n < fill; n++) choose_one(leaf, leaf * PPL + n % PPL, CLS_P, 0);

      // Let some acks of some planes go, then hold them again
      for (int p = 0; p < NUM_PLANES; p++) begin
        plane_frozen[p] = chance(50);
        plane_ack_pct[p] = urand(5, 40);
      end
      repeat (urand(10, 40)) step();
      for (int p = 0; p < NUM_PLANES; p++) plane_frozen[p] = 1'b1;
      repeat (20) step();

      // Ask for a write, a read and a completion
      choose_one(leaf, leaf * PPL + urand(0, PPL - 1), CLS_P, 0);
      choose_one(leaf, leaf * PPL + urand(0, PPL - 1), CLS_NP, 0);
      choose_one(leaf, leaf * PPL + urand(0, PPL - 1), CLS_CPL, 40 + round % 8);

      // Drain before the next round
      for (int p = 0; p < NUM_PLANES; p++) begin
        plane_frozen[p] = 1'b0;
        plane_ack_pct[p] = 100;
      end
      start = now;
      while (fabric_total() > 0 && now < start + 1000) step();
      repeat (10) step();
    end
    credits_held = 1'b0;
    $display("[%0d] plane_choice: %0d rounds, %0d planes checked", now, rounds, n_choice_checked);
    check(n_choice_checked >= 3 * rounds, "plane_choice: too few planes checked");
  endtask

  // Properties of the pinning proof, as run in simulation
  for (genvar i = 0; i < PPL; i++) begin : g_props
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[i] |-> ##PS_LAT rsp_valid[i])
    else $error("no response PS_LAT cycles after a request");
    assert property (@(posedge clk) disable iff (!rst_n) !req_valid[i] |-> ##PS_LAT !rsp_valid[i])
    else $error("response without a request");
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[i] |-> rsp[i].desc == $past(req[i].desc, PS_LAT))
    else $error("response desc differs from its request");
    assert property (@(posedge clk) disable iff (!rst_n) (sva_grant[i] && rsp[i].ack_req) |-> int'(rsp[i].plane) < NUM_PLANES)
    else $error("plane out of range");
    assert property (@(posedge clk) disable iff (!rst_n)
        (sva_grant[i] && sva_needs_flow[i]) |-> (rsp[i].tag.flow_vld && rsp[i].tag.flow_idx == sva_flow_idx[i]))
    else $error("Cpl or IDO P not counted in its flow entry");
    assert property (@(posedge clk) disable iff (!rst_n)
        (sva_grant[i] && rsp[i].tag.flow_vld && sva_flow_busy[i]) |-> (rsp[i].plane == sva_flow_plane[i]))
    else $error("flow pinned to plane %0d granted on plane %0d", sva_flow_plane[i], rsp[i].plane);
    assert property (@(posedge clk) disable iff (!rst_n)
        (sva_grant[i] && sva_needs_p_acked[i]) |-> !sva_stream_busy[i])
    else $error("NP or Cpl granted with a P of its stream unacked");
    assert property (@(posedge clk) disable iff (!rst_n)
        (sva_grant[i] && sva_plain_p[i]) |-> sva_plain_plane_ok[i])
    else $error("plain P granted off the plane of an earlier unacked P");
    assert property (@(posedge clk) disable iff (!rst_n)
        (sva_idle && sva_idle_probe[i]) |-> ##[0:IDLE_GRANT_LIMIT] (rsp_valid[i] && rsp[i].grant))
    else $error("idle port not granted");
    for (genvar j = i + 1; j < PPL; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          (sva_grant[i] && sva_grant[j] && rsp[i].tag.flow_vld && rsp[j].tag.flow_vld &&
           rsp[i].tag.flow_idx == rsp[j].tag.flow_idx) |-> (rsp[i].plane == rsp[j].plane))
      else $error("one flow entry granted on two planes in one cycle");
    end
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($urandom(seed));
    req_valid = '0;
    req = '0;
    ack_valid = '0;
    ack = '0;
    loc_ack_valid = '0;
    loc_ack = '0;
    tx_crd_avail = '1;
    up_crd_avail = '1;
    up_valid = '0;
    up_cell = '0;
    ecg_valid = '0;
    ecg = '0;
    for (int v = 0; v < NUM_IVCS; v++) pool_size[v] = (v % NUM_CLASSES == int'(CLS_NP)) ? POOL_NP : POOL_PC;
    reset_credit();
    sva_grant = '0;
    sva_idle = 1'b0;
    sva_idle_probe = '0;
    for (int f = 0; f < FLOW_ENTRIES; f++) last_flow_grant_cycle[f] = -10;
    for (int p = 0; p < NUM_PLANES; p++) plane_ack_pct[p] = 80;
    $display("tb_plsel: test %s seed %0d leaf %0d, %0d ports per leaf, %0d planes", test_name, seed, LEAF_ID, PPL,
             NUM_PLANES);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    case (test_name)
      "random": random_traffic(cycles);
      "flow_collision": flow_collision(cycles);
      "ro_burst": ro_burst(cycles / 2000);
      "ido_bound": ido_bound(cycles / 1000);
      "rebind_pending": rebind_pending(cycles / 200);
      "local_c1": local_c1(cycles / 500);
      "local_np_writes": local_np_writes(cycles / 500);
      "plane_choice": plane_choice(cycles / 500);
      "plane_bind": plane_bind(cycles / 2000);
      "steady_conflict": steady_conflict(cycles / 500);
      "conflict_room": conflict_room(cycles);
      "wait_slots": wait_slots(cycles);
      "ecr_pool": ecr_pool(cycles);
      "ecr_release": ecr_release(cycles / 1000);
      "ecr_np_stall": ecr_np_stall(cycles);
      "ecr_e1": ecr_e1(cycles / 500);
      "ecr_latency": ecr_latency(cycles / 200);
      "ecr_hold_wait": ecr_hold_wait(cycles / 2000);
      "ecr_back_to_back": ecr_back_to_back(cycles / 1000);
      "ecr_trim": ecr_trim(cycles / 500);
      "ecr_recall": ecr_recall(cycles / 500);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    idle_probe();
    $display("grants %0d denies %0d off_ro %0d off_ido %0d local %0d same-cycle flow %0d", n_grants, n_denies,
             n_off_ro, n_off_ido, n_local, n_same_cycle_flow);
    $display("local acks %0d, local reads that waited %0d, P asked behind a P in flight %0d", n_local_acks,
             n_local_waited, n_follow);
    $display("rebinds of plain P %0d, refusals while a shared plane's hold applied %0d, holds ended by draining %0d",
             n_rebinds, n_hold_refused, n_hold_ended);
    $display("egress credit: asks %0d, grants %0d (other leaves %0d), grants spent by the asking port %0d, releases %0d",
             n_asks, n_ecr_grants, n_other_grants, n_held_spends, n_releases);
    $display("egress credit: %0d grants of fewer TLPs than asked, %0d recalls, %0d releases after a recall (%0d due), %0d of unspendable balances",
             n_trims, n_recalls, n_recall_releases, n_recall_due_met, n_odd_releases);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
