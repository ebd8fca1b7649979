// Ordering queue testbench

`timescale 1ns / 1ps

module tb_ordq;
  import bpsw_pkg::*;

  parameter int PORT_ID = 5;
  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int LEAF = PORT_ID / PPL;
  localparam int MAX_CYCLES = 600_000;
  localparam int STALL_LIMIT = 20_000;
  // Congestion bits may take a few cycles to reach the scheduler
  localparam int HEADS = GROUP_UNITS * UNIT_CELLS;
  // Plane selection refuses a P asked within this many cycles after a refused P of its stream
  localparam int CHAIN_CYCLES = 3;
  // Cycles from a packet's last cell read to the leaf's answer, when the read port frees its place
  localparam int ANSWER_LAG = 4;

  // One stored TLP and what has happened to it
  class Tlp;
    int id;
    int dst;
    bit vc;
    int tc;
    cls_e cls;
    bit ro;
    bit ido;
    bit pass_p;
    bit with_data;
    int flow;
    int cells;
    disp_e disp;
    bit inj;
    bit cfg_t0;
    logic [LINK_GEN_W-1:0] link_gen;
    int head;
    longint arrival;
    int copies;
    bit started[int];
    longint sent_at[int];
    int done_copies;
    bit last_seen;
    bit released;
    bit delivered;
    int desc = -1;
  endclass

  // A request to the plsel model
  typedef struct {
    ps_req_t req;
    longint at;
  } grant_t;

  // A P decision of the plsel model, for the refusal chain
  typedef struct {
    longint at;
    int key;
    bit denied;
  } decision_t;

  // A packet held by the read-port model
  typedef struct {
    Tlp tlp;
    rdp_pkt_t pkt;
    int sent;
  } held_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enq_valid;
  logic enq_vc;
  desc_t enq_desc;
  logic ps_req_valid;
  ps_req_t ps_req;
  logic ps_rsp_valid;
  ps_rsp_t ps_rsp;
  logic start_valid;
  rdp_pkt_t start;
  logic [DESC_IDX_W-1:0] start_desc;
  logic [DESC_IDX_W-1:0] desc_idx;
  buf_ptr_t desc_head;
  logic [CELL_CNT_W-1:0] desc_cells;
  logic show_cfg_t0;
  logic show_inj;
  logic [LINK_GEN_W-1:0] show_link_gen;
  logic rsp_vc;
  logic rsp_inj;
  logic free_valid;
  logic [DESC_IDX_W-1:0] free_desc;
  logic bcast_free_valid;
  logic [DESC_IDX_W-1:0] bcast_free_desc;
  logic [NUM_IVCS-1:0][RDP_ROOM_W-1:0] ivc_room;
  logic walk_valid;
  buf_ptr_t walk_head;
  logic [CELL_CNT_W-1:0] walk_cells;
  logic walk_cfg;
  rel_t walk_rel;
  logic [LINK_GEN_W-1:0] walk_link_gen;
  logic walk_idle;
  logic walk_cfg_ok;
  logic bcast_idle;
  int bcast_hold;
  port_cfg_t [MAX_PORTS-1:0] port_cfg;
  logic [2:0] enq_tc;

  bpsw_ordq_sched #(
      .PORT_ID(PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(port_cfg),
      .i_enq_valid(enq_valid),
      .i_enq_vc(enq_vc),
      .i_enq_desc(enq_desc),
      .i_enq_tc(enq_tc),
      .o_ps_req_valid(ps_req_valid),
      .o_ps_req(ps_req),
      .i_ps_rsp_valid(ps_rsp_valid),
      .i_ps_rsp(ps_rsp),
      .o_start_valid(start_valid),
      .o_start(start),
      .o_start_desc(start_desc),
      .i_ivc_room(ivc_room),
      .i_ivc_full('0),
      .i_desc_idx(desc_idx),
      .o_desc_head(desc_head),
      .o_desc_cells(desc_cells),
      .i_show_desc(start_desc),
      .o_show_cfg_t0(show_cfg_t0),
      .o_show_inj(show_inj),
      .o_show_link_gen(show_link_gen),
      .i_rsp_desc(start_desc),
      .o_rsp_vc(rsp_vc),
      .o_rsp_inj(rsp_inj),
      .i_free_valid(free_valid),
      .i_free_desc(free_desc),
      .i_bcast_free_valid(bcast_free_valid),
      .i_bcast_free_desc(bcast_free_desc),
      .o_walk_valid(walk_valid),
      .o_walk_head(walk_head),
      .o_walk_cells(walk_cells),
      .o_walk_cfg(walk_cfg),
      .o_walk_rel(walk_rel),
      .o_walk_link_gen(walk_link_gen),
      .i_walk_idle(walk_idle),
      .i_walk_cfg_ok(walk_cfg_ok),
      .i_bcast_idle(bcast_idle)
  );


  // Read the descriptor of each granted packet as the read port would
  assign desc_idx = start_desc;

  always #5 clk = ~clk;

  longint unsigned passed = 0;
  longint unsigned failed = 0;
  int fail_count[string];
  longint now = 0;
  longint last_progress = 0;
  string test_name = "random";
  int seed = 1;
  int arrivals_target = 3000;
  int reset_at = -1;
  int next_id = 0;
  int in_reset = 0;
  bit running = 1'b0;
  int avoid_dst = -1;
  bit congest_on = 1'b1;

  // Traffic mix in percent
  int pct_arrive = 20;
  int pct_discard = 4;
  int pct_cfg = 0;
  int pct_bcast = 0;
  int pct_inj = 3;
  int pct_local = 35;
  int pct_grant = 70;
  int pct_send = 80;

  Tlp live[$];
  Tlp by_head[int];
  Tlp stream_wait[int][$];
  grant_t pending_req[$];
  grant_t pending_req_answer;
  decision_t decisions[$];
  Tlp cfg_pending[$];
  Tlp forced[$];
  // Granted TLPs whose descriptors the read-port model has yet to free, one a cycle per port
  Tlp free_q[$];
  Tlp bcast_free_q[$];
  // Requested TLPs by descriptor, until the descriptor is freed
  Tlp desc_owner[int];
  int free_heads[$];
  longint next_arrival_at = 0;

  // Read-port model, one open packet and a waiting queue per internal VC
  held_t rdp_wait[NUM_IVCS][$];
  held_t rdp_open[NUM_IVCS][$];
  longint rdp_answer_at[NUM_IVCS][$];
  longint ivc_stall_until[NUM_IVCS];
  int p_local_unsent[int];
  bit walk_busy = 1'b0;
  Tlp walk_tlp;
  int walk_left;
  int loc_hold = 0;

  // Plsel model
  bit deny_all = 1'b0;
  longint deny_until = 0;
  int hold_dst = -1;
  int hold_plain_dst = -1;
  bit local_wait_rule = 1'b0;
  longint last_request = 0;

  int descs_used = 0;
  int cells_used = 0;
  int inj_descs = 0;
  int n_arrivals = 0;
  int n_dispatched = 0;
  int n_pairs = 0;
  int n_bcast_copies = 0;
  int n_released = 0;
  int n_loc = 0;
  int n_passed_held = 0;
  int n_chain_denies = 0;
  int n_follow_requests = 0;
  int n_bcast_other_vc = 0;
  int n_bcast_back_to_back = 0;
  longint last_bcast_end = -1000;
  // A broadcast that starts this soon after the previous one's last copy was waiting behind it
  localparam int BACK_TO_BACK_CYCLES = 40;
  bit generate_on = 1'b1;

  function automatic void check(bit ok, string what, string rule = "other");
    if (ok) passed++;
    else begin
      failed++;
      if (!fail_count.exists(rule)) fail_count[rule] = 0;
      fail_count[rule]++;
      if (fail_count[rule] <= 10) $display("[%0d] FAIL %s", now, what);
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic bit is_local(int dst);
    return dst / PPL == LEAF;
  endfunction

  function automatic int ivc_of(bit vc, cls_e cls);
    return int'(vc) * NUM_CLASSES + int'(cls);
  endfunction

  function automatic string kind(Tlp t);
    string s;
    s = $sformatf("%s#%0d ->%0d vc%0d", t.cls.name(), t.id, t.dst, t.vc);
    if (t.disp == DISP_BCAST) s = $sformatf("bcast %s#%0d vc%0d tc%0d", t.cls.name(), t.id, t.vc, t.tc);
    if (t.ro) s = {s, " RO"};
    if (t.ido) s = {s, " IDO"};
    if (t.pass_p) s = {s, " pass_p"};
    if (t.cls != CLS_NP) s = {s, $sformatf(" flow%0d", t.flow)};
    return s;
  endfunction

  // Ordering table, later TLP x passing earlier TLP y of its stream
  function automatic string pass_entry(Tlp x, Tlp y, output bit allowed);
    allowed = 1'b1;
    case (x.cls)
      CLS_P:
      if (y.cls == CLS_P) begin
        allowed = (x.disp != DISP_BCAST && y.disp != DISP_BCAST) && (x.ro || (x.ido && x.flow != y.flow));
        return allowed ? "A2b" : "A2a";
      end else return (y.cls == CLS_NP) ? (y.with_data ? "A4" : "A3") : "A5a";
      CLS_NP:
      if (y.cls == CLS_P) begin
        allowed = x.pass_p;
        return x.with_data ? (allowed ? "C2b" : "C2a") : "B2a";
      end else if (y.cls == CLS_NP) return x.with_data ? (y.with_data ? "C4" : "C3") : (y.with_data ? "B4" : "B3");
      else return x.with_data ? "C5" : "B5";
      default:
      if (y.cls == CLS_P) begin
        allowed = x.pass_p;
        return allowed ? "D2b" : "D2a";
      end else if (y.cls == CLS_NP) return y.with_data ? "D4" : "D3";
      else begin
        allowed = x.flow != y.flow;
        return allowed ? "D5a" : "D5b";
      end
    endcase
  endfunction

  function automatic int stream_key(int dst, bit vc);
    return dst * 2 + int'(vc);
  endfunction

  // Egress VC of a TLP's copy to a port: its own for a forward, the port's TC map for a broadcast
  function automatic bit copy_vc(Tlp t, int dst);
    if (t.disp != DISP_BCAST) return t.vc;
    return port_cfg[dst].vc1_en && port_cfg[dst].vc1_tc_map[t.tc] && t.tc != 0;
  endfunction

  // Waiting copies per ingress VC and egress stream. TLPs of different ingress VCs differ in
  // TC, so the ordering table does not apply between them.
  function automatic int wait_key(int dst, bit out_vc, bit in_vc);
    return (dst * 2 + int'(out_vc)) * 2 + int'(in_vc);
  endfunction

  // Check a dispatched copy against every older copy of its stream not yet dispatched
  task automatic check_order(Tlp x, int dst);
    int key = wait_key(dst, copy_vc(x, dst), x.vc);
    int self = -1;
    foreach (stream_wait[key][k]) begin
      Tlp y = stream_wait[key][k];
      bit allowed;
      string entry;
      if (y == x) begin
        self = k;
        break;
      end
      entry = pass_entry(x, y, allowed);
      n_pairs++;
      check(allowed, $sformatf("%s: %s dispatched ahead of earlier %s", entry, kind(x), kind(y)), entry);
    end
    check(self >= 0, $sformatf("%s to port %0d dispatched twice or never queued", kind(x), dst));
    if (self >= 0) stream_wait[key].delete(self);
  endtask

  // Enqueue a new TLP with a head cell of its own
  task automatic enqueue(Tlp t);
    t.id = next_id++;
    t.arrival = now;
    t.head = free_heads.pop_front();
    by_head[t.head] = t;
    live.push_back(t);
    if (!t.inj) next_arrival_at = now + t.cells;
    if (t.inj) inj_descs++;
    else begin
      descs_used++;
      cells_used += t.cells;
    end
    if (t.disp == DISP_FWD) begin
      t.copies = 1;
      stream_wait[wait_key(t.dst, t.vc, t.vc)].push_back(t);
    end else if (t.disp == DISP_BCAST) begin
      t.copies = NUM_PORTS - 1;
      for (int d = 0; d < NUM_PORTS; d++)
        if (d != PORT_ID) stream_wait[wait_key(d, copy_vc(t, d), t.vc)].push_back(t);
    end else if (t.disp == DISP_CFG) cfg_pending.push_back(t);
    enq_valid = 1'b1;
    enq_vc = t.vc;
    enq_tc = 3'(t.tc);
    enq_desc = '{head: buf_ptr_t'(t.head), cells: CELL_CNT_W'(t.cells), dst_port: PORT_W'(t.dst),
                 dst_vc: t.vc && t.disp != DISP_BCAST, cls: t.cls, ro: t.ro, ido: t.ido, pass_p: t.pass_p,
                 flow_idx: FLOW_IDX_W'(t.flow), disp: t.disp, inj: t.inj, cfg_t0: t.cfg_t0,
                 link_gen: t.link_gen};
    n_arrivals++;
  endtask

  // Step the link-down count given to new TLPs without drawing from the random stream
  logic [LINK_GEN_W-1:0] next_link_gen = '0;

  function automatic Tlp new_tlp(int dst, bit vc, cls_e cls, bit ro, bit ido, bit with_data, int flow, int cells,
                                 disp_e disp);
    Tlp t = new();
    t.link_gen = next_link_gen;
    next_link_gen = next_link_gen + LINK_GEN_W'(3);
    t.dst = dst;
    t.vc = vc;
    t.cls = cls;
    t.ro = (cls == CLS_P) ? ro : 1'b0;
    t.ido = (cls == CLS_P) ? ido : 1'b0;
    t.with_data = (cls == CLS_NP) ? with_data : 1'b1;
    t.pass_p = (cls == CLS_NP) ? (ro && with_data) : (cls == CLS_CPL) ? ro : 1'b0;
    t.flow = (cls == CLS_NP) ? 0 : flow;
    t.cells = cells;
    t.disp = disp;
    t.cfg_t0 = (cls == CLS_NP) && chance(30);
    return t;
  endfunction

  function automatic int pick_dst(int avoid);
    int d;
    do begin
      if (chance(pct_local)) d = LEAF * PPL + urand(0, (PPL > 3) ? 3 : PPL - 1);
      else d = ((LEAF + urand(1, NUM_LEAVES - 1)) % NUM_LEAVES) * PPL + urand(0, 1);
    end while (d == PORT_ID || d == avoid);
    return d;
  endfunction

  function automatic Tlp random_tlp(int avoid);
    int r = urand(0, 99);
    cls_e cls = (r < 50) ? CLS_P : (r < 75) ? CLS_NP : CLS_CPL;
    bit with_data = chance(50);
    int cells = (cls == CLS_NP) ? (with_data ? urand(1, 2) : 1) : (chance(70) ? urand(1, 4) : urand(5, 17));
    Tlp t;
    t = new_tlp(pick_dst(avoid), chance(50), cls, chance(30), chance(30), with_data, urand(0, 3) * 37 + 1, cells,
                DISP_FWD);
    if (chance(pct_discard)) t.disp = DISP_DISCARD;
    else if (chance(pct_cfg)) begin
      t = new_tlp(0, 1'b0, CLS_NP, 1'b0, 1'b0, chance(50), 0, 1, DISP_CFG);
    end else if (chance(pct_bcast)) begin
      // Flow indexes of their own keep a copy's request apart from a forward P, and from the
      // broadcast of the other ingress VC, both of which can share the copy's egress stream
      t = new_tlp(0, chance(50), CLS_P, chance(20), 1'b0, 1'b1, 0, urand(1, 2), DISP_BCAST);
      t.flow = urand(0, 1) * 74 + (t.vc ? 41 : 4);
      t.tc = urand(0, 7);
    end
    return t;
  endfunction

  function automatic Tlp injected_tlp(int avoid);
    Tlp t = new_tlp(pick_dst(avoid), 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, urand(0, 3) * 37 + 2, 1, DISP_FWD);
    t.inj = 1'b1;
    t.cfg_t0 = 1'b0;
    return t;
  endfunction

  // Arrivals within the port's descriptor and cell reservation, one link cell a cycle
  task automatic arrivals(int avoid);
    enq_valid = 1'b0;
    if (free_heads.size() < 8) return;
    if (forced.size() > 0) begin
      if (now >= next_arrival_at && descs_used < PORT_RES_DESCS &&
          cells_used + forced[0].cells <= PORT_RES_CELLS)
        enqueue(forced.pop_front());
      return;
    end
    if (!generate_on) return;
    if (chance(pct_inj) && inj_descs < INJ_RES_DESCS) begin
      enqueue(injected_tlp(avoid));
      return;
    end
    if (!chance(pct_arrive) || descs_used >= PORT_RES_DESCS || now < next_arrival_at) return;
    begin
      Tlp t = random_tlp(avoid);
      if (cells_used + t.cells > PORT_RES_CELLS) return;
      enqueue(t);
    end
  endtask

  // A refused P refuses the P of its stream asked in the next CHAIN_CYCLES cycles
  function automatic bit chain_refused(int key);
    foreach (decisions[k])
      if (decisions[k].key == key && decisions[k].denied && now - decisions[k].at <= CHAIN_CYCLES) return 1'b1;
    return 1'b0;
  endfunction

  // Plsel model: answer every request PS_LAT cycles later
  task automatic plsel_model();
    ps_rsp_valid = 1'b0;
    ps_rsp = '0;
    while (decisions.size() > 0 && now - decisions[0].at > CHAIN_CYCLES) void'(decisions.pop_front());
    if (pending_req.size() > 0 && pending_req[0].at == now - PS_LAT) begin
      grant_t g = pending_req.pop_front();
      int dst = int'(g.req.dst_port);
      int key = stream_key(dst, g.req.dst_vc);
      bit remote = !is_local(dst);
      bit held = dst == hold_dst ||
                 (dst == hold_plain_dst && g.req.cls == CLS_P && !g.req.ro && !g.req.ido);
      bit chained = g.req.cls == CLS_P && chain_refused(key);
      bit local_wait = local_wait_rule && !remote && g.req.cls != CLS_P && !g.req.pass_p &&
                       p_local_unsent.exists(key) && p_local_unsent[key] > 0;
      bit grant = !deny_all && !held && !chained && !local_wait && chance(pct_grant);
      if (chained) n_chain_denies++;
      if (g.req.cls == CLS_P) decisions.push_back('{at: now, key: key, denied: !grant});
      ps_rsp_valid = 1'b1;
      ps_rsp.grant = grant;
      ps_rsp.desc = g.req.desc;
      if (grant) begin
        ps_rsp.plane = remote ? PLANE_W'(urand(0, NUM_PLANES - 1)) : '0;
        ps_rsp.ack_req = remote && g.req.cls != CLS_NP;
        ps_rsp.tag = ps_rsp.ack_req ? ack_tag_t'($urandom) : '0;
        if (!remote && g.req.cls == CLS_P) begin
          if (!p_local_unsent.exists(key)) p_local_unsent[key] = 0;
          p_local_unsent[key]++;
        end
      end
      pending_req_answer = g;
    end
  endtask


  // Only the oldest broadcast of an ingress VC with copies still to hand over can be asked for
  function automatic bit bcast_at_head(Tlp t);
    foreach (live[k])
      if (live[k].disp == DISP_BCAST && live[k].vc == t.vc && !live[k].last_seen) return live[k] == t;
    return 1'b0;
  endfunction

  // Does a request name a TLP that is still waiting for this copy
  task automatic check_request();
    Tlp match = null;
    int ivc;
    if (!ps_req_valid) return;
    ivc = ivc_of(ps_req.dst_vc, ps_req.cls);
    foreach (live[k]) begin
      Tlp t = live[k];
      int key = wait_key(int'(ps_req.dst_port), ps_req.dst_vc, t.vc);
      bit waits = 1'b0;
      if (t.disp != DISP_FWD && t.disp != DISP_BCAST) continue;
      if (copy_vc(t, int'(ps_req.dst_port)) != ps_req.dst_vc || t.cls != ps_req.cls || t.pass_p != ps_req.pass_p)
        continue;
      if (t.disp == DISP_BCAST && (ps_req.ro || ps_req.ido)) continue;
      if (t.disp != DISP_BCAST && (t.ro != ps_req.ro || t.ido != ps_req.ido)) continue;
      if (t.cls != CLS_NP && t.flow != int'(ps_req.flow_idx)) continue;
      if (t.disp == DISP_FWD && t.dst != int'(ps_req.dst_port)) continue;
      if (t.disp == DISP_BCAST && int'(ps_req.dst_port) == PORT_ID) continue;
      if (t.disp == DISP_BCAST && !bcast_at_head(t)) continue;
      foreach (stream_wait[key][n])
        if (stream_wait[key][n] == t) waits = 1'b1;
      if (!waits) continue;
      if (t.desc >= 0 && t.desc != int'(ps_req.desc)) continue;
      match = t;
      break;
    end
    check(match != null, $sformatf("request for port %0d %s vc%0d desc %0d ro %0b ido %0b pass_p %0b flow %0d matches no queued TLP",
                                   ps_req.dst_port, ps_req.cls.name(), ps_req.dst_vc, ps_req.desc,
                                   ps_req.ro, ps_req.ido, ps_req.pass_p, ps_req.flow_idx));
    if (match != null) begin
      check(!desc_owner.exists(int'(ps_req.desc)) || desc_owner[int'(ps_req.desc)] == match,
            $sformatf("%s: asked with descriptor %0d, which still holds %s", kind(match), ps_req.desc,
                      desc_owner.exists(int'(ps_req.desc)) ? kind(desc_owner[int'(ps_req.desc)]) : "?"));
      check(int'(ps_req.cells) == match.cells, $sformatf("%s: asked for %0d cells, holds %0d", kind(match),
                                                           ps_req.cells, match.cells));
      match.desc = int'(ps_req.desc);
      desc_owner[match.desc] = match;
    end
    foreach (pending_req[k])
      if (pending_req[k].req.cls == CLS_P && ps_req.cls == CLS_P &&
          pending_req[k].req.dst_port == ps_req.dst_port && pending_req[k].req.dst_vc == ps_req.dst_vc)
        n_follow_requests++;
    last_request = now;
    begin
      grant_t g;
      g.req = ps_req;
      g.at = now;
      pending_req.push_back(g);
    end
  endtask

  // A granted packet handed to the read port
  task automatic check_start();
    Tlp t;
    grant_t g = pending_req_answer;
    bit granted = ps_rsp_valid && ps_rsp.grant;
    int dst;
    int ivc;
    held_t h;
    check(start_valid == granted, $sformatf("start valid %0b with a grant %0b", start_valid, granted));
    if (!start_valid) return;
    dst = int'(start.dst_port);
    ivc = ivc_index(start.ivc);
    if (!by_head.exists(int'(start.head))) begin
      check(1'b0, $sformatf("start of head %0d, which holds no queued TLP", start.head));
      return;
    end
    t = by_head[int'(start.head)];
    n_dispatched++;
    last_progress = now;
    check(dst == int'(g.req.dst_port) && start.ivc.vc == copy_vc(t, dst) && start.ivc.cls == t.cls &&
          t.desc == int'(g.req.desc),
          $sformatf("%s: start to port %0d ivc %0d does not match the grant to port %0d desc %0d", kind(t), dst, ivc,
                    g.req.dst_port, g.req.desc));
    check(int'(start_desc) == t.desc, $sformatf("%s: start names descriptor %0d, requested as %0d", kind(t),
                                                start_desc, t.desc));
    check(int'(desc_head) == t.head && int'(desc_cells) == t.cells && show_cfg_t0 == t.cfg_t0 && rsp_vc == t.vc &&
          rsp_inj == t.inj,
          $sformatf("%s: descriptor %0d reads head %0d cells %0d cfg_t0 %0b vc %0b inj %0b", kind(t), desc_idx,
                    desc_head, desc_cells, show_cfg_t0, rsp_vc, rsp_inj));
    check(int'(start.cells) == t.cells && start.cfg_t0 == t.cfg_t0 && start.plane == ps_rsp.plane &&
          start.ack_req == ps_rsp.ack_req && start.tag == ps_rsp.tag,
          $sformatf("%s: start cells %0d cfg_t0 %0b plane %0d ack_req %0b", kind(t), start.cells, start.cfg_t0,
                    start.plane, start.ack_req));
    check(int'(start.out) == (is_local(dst) ? dst % PPL : PPL + int'(ps_rsp.plane)),
          $sformatf("%s: leaf output %0d for port %0d plane %0d", kind(t), start.out, dst, ps_rsp.plane));
    check(start.rel.vc == t.vc && start.rel.cls == t.cls && int'(start.rel.cells) == t.cells && start.rel.inj == t.inj,
          $sformatf("%s: release record %p", kind(t), start.rel));
    check(start.link_gen == t.link_gen, $sformatf("%s: start link_gen %0d, enqueued with %0d", kind(t),
                                                  start.link_gen, t.link_gen));
    check(show_inj == t.inj && show_link_gen == t.link_gen,
          $sformatf("%s: descriptor %0d shows inj %0b link_gen %0d, enqueued with %0b and %0d", kind(t),
                    start_desc, show_inj, show_link_gen, t.inj, t.link_gen));
    check(t.disp == DISP_BCAST ? dst != PORT_ID : dst == t.dst, $sformatf("%s: start to port %0d", kind(t), dst));
    check(!t.started.exists(dst), $sformatf("%s: second copy to port %0d", kind(t), dst));
    check(!t.last_seen, $sformatf("%s: copy to port %0d after the last copy", kind(t), dst), "broadcast");
    t.started[dst] = 1'b1;
    check(start.bcast == (t.disp == DISP_BCAST), $sformatf("%s: bcast %0b", kind(t), start.bcast), "broadcast");
    check(start.bcast_last == (t.disp == DISP_BCAST && t.started.num() == t.copies),
          $sformatf("%s: bcast_last %0b on copy %0d of %0d", kind(t), start.bcast_last, t.started.num(), t.copies),
          "broadcast");
    check(!(start.bcast && t.started.num() == 1) || bcast_hold == 0,
          $sformatf("%s: first copy handed over while the previous broadcast is being freed", kind(t)), "broadcast");

    if (start.bcast && start.ivc.vc != t.vc) n_bcast_other_vc++;
    if (start.bcast && t.started.num() == 1 && now - last_bcast_end <= BACK_TO_BACK_CYCLES) n_bcast_back_to_back++;

    // Hold the read port's broadcast tracker for a while after the last copy
    if (start.bcast_last) begin
      last_bcast_end = now;
      t.last_seen = 1'b1;
      bcast_hold = $urandom_range(1, 24);
    end
    if (t.disp == DISP_BCAST) n_bcast_copies++;
    check_order(t, dst);
    check(rdp_held(ivc) < RDP_WAIT_DEPTH + 1,
          $sformatf("%s: start on internal VC %0d with no room", kind(t), ivc));
    h.tlp = t;
    h.pkt = start;
    h.sent = 0;
    rdp_wait[ivc].push_back(h);
  endtask

  // Give back a TLP's descriptor and cells
  task automatic count_free(Tlp t);
    if (t.desc >= 0 && desc_owner.exists(t.desc) && desc_owner[t.desc] == t) desc_owner.delete(t.desc);
    if (t.inj) inj_descs--;
    else begin
      descs_used--;
      cells_used -= t.cells;
    end
  endtask

  // Let go of a stored TLP, as the read port's release does. A granted TLP's
  // descriptor is counted free only when the read port frees it.
  task automatic release_tlp(Tlp t, bit granted = 1'b0);
    foreach (live[k])
      if (live[k] == t) begin
        live.delete(k);
        break;
      end
    check(!t.released, $sformatf("%s released twice", kind(t)));
    t.released = 1'b1;
    by_head.delete(t.head);
    free_heads.push_back(t.head);
    n_released++;
    last_progress = now;
    if (!granted) count_free(t);
    else if (t.disp == DISP_BCAST) bcast_free_q.push_back(t);
    else free_q.push_back(t);
  endtask

  // Free the descriptors of read packets, one of each kind a cycle
  task automatic free_descs();
    free_valid = 1'b0;
    bcast_free_valid = 1'b0;
    if (free_q.size() > 0) begin
      Tlp t = free_q.pop_front();
      free_valid = 1'b1;
      free_desc = DESC_IDX_W'(t.desc);
      count_free(t);
    end
    if (bcast_free_q.size() > 0) begin
      Tlp t = bcast_free_q.pop_front();
      bcast_free_valid = 1'b1;
      bcast_free_desc = DESC_IDX_W'(t.desc);
      count_free(t);
    end
  endtask

  // Read-port model: one cell a cycle per internal VC, with stalls
  task automatic read_port();
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (rdp_open[v].size() > 0 && now >= ivc_stall_until[v] && chance(pct_send)) begin
        held_t h = rdp_open[v][0];
        if (h.sent == 0 && is_local(int'(h.pkt.dst_port)) && h.tlp.cls == CLS_P) begin
          int key = stream_key(int'(h.pkt.dst_port), h.pkt.ivc.vc);
          p_local_unsent[key]--;
        end
        if (h.sent == 0) h.tlp.sent_at[int'(h.pkt.dst_port)] = now;
        h.sent++;
        rdp_open[v][0] = h;
        if (h.sent == int'(h.pkt.cells)) begin
          Tlp t = h.tlp;
          void'(rdp_open[v].pop_front());
          rdp_answer_at[v].push_back(now + ANSWER_LAG);
          t.done_copies++;
          if (!h.pkt.bcast || (t.last_seen && t.done_copies == t.copies)) release_tlp(t, 1'b1);
        end
      end
      if (rdp_open[v].size() == 0 && rdp_wait[v].size() > 0) rdp_open[v].push_back(rdp_wait[v].pop_front());
    end
  endtask

  // Packets that hold a place at the read port: waiting, open, or read and not yet answered
  function automatic int rdp_held(int v);
    return rdp_wait[v].size() + rdp_open[v].size() + rdp_answer_at[v].size();
  endfunction

  // Room as a registered report, one cycle behind the starts. A place is free again once the
  // leaf has answered the packet's last cell.
  task automatic read_port_room();
    for (int v = 0; v < NUM_IVCS; v++) begin
      while (rdp_answer_at[v].size() > 0 && rdp_answer_at[v][0] <= now) void'(rdp_answer_at[v].pop_front());
      ivc_room[v] = RDP_ROOM_W'((rdp_held(v) == 0) ? RDP_WAIT_DEPTH : RDP_WAIT_DEPTH + 1 - rdp_held(v));
    end
  endtask

  // Walker model for discards and configuration requests
  task automatic walker_progress();
    if (walk_busy) begin
      walk_left--;
      if (walk_left == 0) begin
        walk_busy = 1'b0;
        if (walk_tlp.disp == DISP_CFG) begin
          foreach (cfg_pending[k])
            if (cfg_pending[k] == walk_tlp) begin
              cfg_pending.delete(k);
              break;
            end
          walk_tlp.delivered = 1'b1;
          n_loc++;
          loc_hold = urand(1, 40);
        end
        release_tlp(walk_tlp);
      end
    end
    walk_idle = !walk_busy && chance(80);
    if (loc_hold > 0) loc_hold--;
    walk_cfg_ok = loc_hold == 0;
    if (bcast_hold > 0) bcast_hold--;
    bcast_idle = bcast_hold == 0;
  endtask

  task automatic walker_take();
    if (walk_valid) begin
      Tlp t;
      check(!walk_busy, "walk handed over while the walker is busy");
      check(!walk_cfg || loc_hold == 0, "configuration walk handed over while a configuration cell waits");
      if (!by_head.exists(int'(walk_head))) begin
        check(1'b0, $sformatf("walk of head %0d, which holds no queued TLP", walk_head));
        return;
      end
      t = by_head[int'(walk_head)];
      check(t.disp == DISP_DISCARD || t.disp == DISP_CFG, $sformatf("%s: walked, disposition %s", kind(t),
                                                                     t.disp.name()));
      check(walk_cfg == (t.disp == DISP_CFG) && int'(walk_cells) == t.cells && walk_rel.vc == t.vc &&
            walk_rel.cls == t.cls && int'(walk_rel.cells) == t.cells && walk_rel.inj == t.inj,
            $sformatf("%s: walk cfg %0b cells %0d release %p", kind(t), walk_cfg, walk_cells, walk_rel));
      check(walk_link_gen == t.link_gen, $sformatf("%s: walk link_gen %0d, enqueued with %0d", kind(t),
                                                   walk_link_gen, t.link_gen));
      walk_busy = 1'b1;
      walk_tlp = t;
      walk_left = t.cells + urand(0, 3);
    end
  endtask

  // Stalls and denies
  task automatic environment(bit congest);
    if (now % 1000 == 0 && congest) begin
      if (chance(25)) ivc_stall_until[urand(0, NUM_IVCS - 1)] = now + urand(300, 2000);
      if (chance(20)) deny_until = now + urand(300, 1500);
      pct_send = chance(30) ? urand(5, 40) : urand(60, 100);
    end
    deny_all = now < deny_until;
  endtask

  function automatic void dump_state();
    $display("[%0d] stall: last request %0d, requests waiting %0d", now, last_request, pending_req.size());
    for (int v = 0; v < NUM_IVCS; v++)
      $display("  internal VC %0d: open %0d waiting %0d room %0d", v, rdp_open[v].size(), rdp_wait[v].size(),
               ivc_room[v]);
    foreach (live[k])
      if (k < 8)
        $display("  stored: %s %s cells %0d copies %0d/%0d", kind(live[k]), live[k].disp.name(), live[k].cells,
                 live[k].done_copies, live[k].copies);
    $display("  configuration requests waiting %0d", cfg_pending.size());
  endfunction

  // Per-cycle model, one process so that its tasks are elaborated once
  always @(negedge clk) begin
    now++;
    if (now > MAX_CYCLES) $fatal(1, "cycle watchdog: %0d cycles", now);
    if (!rst_n) begin
      #1;
      if (in_reset++ > 0)
        check(!start_valid && !walk_valid && !ps_req_valid, "an output is valid during reset");
    end else if (running) begin
      in_reset = 0;
      if (live.size() > 0 && now - last_progress > STALL_LIMIT) begin
        dump_state();
        $fatal(1, "no dispatch or release for %0d cycles with %0d TLPs stored", STALL_LIMIT, live.size());
      end
      if (live.size() == 0) last_progress = now;
      environment(congest_on);
      free_descs();
      arrivals(avoid_dst);
      plsel_model();
      walker_progress();
      read_port_room();
      #1;
      check_start();
      check_request();
      read_port();
      walker_take();
    end
  end

  task automatic step(int avoid = -1, bit congest = 1'b1);
    avoid_dst = avoid;
    congest_on = congest;
    @(posedge clk);
  endtask

  task automatic clear_model();
    bcast_hold = 0;
    live.delete();
    by_head.delete();
    stream_wait.delete();
    pending_req.delete();
    decisions.delete();
    cfg_pending.delete();
    p_local_unsent.delete();
    free_heads.delete();
    for (int a = 0; a < HEADS; a++) free_heads.push_back(a);
    free_heads.shuffle();
    for (int v = 0; v < NUM_IVCS; v++) begin
      rdp_wait[v].delete();
      rdp_open[v].delete();
      rdp_answer_at[v].delete();
      ivc_stall_until[v] = 0;
      ivc_room[v] = RDP_ROOM_W'(RDP_WAIT_DEPTH);
    end
    forced.delete();
    free_q.delete();
    bcast_free_q.delete();
    desc_owner.delete();
    free_valid = 1'b0;
    bcast_free_valid = 1'b0;
    walk_busy = 1'b0;
    loc_hold = 0;
    descs_used = 0;
    cells_used = 0;
    inj_descs = 0;
    next_arrival_at = 0;
    deny_until = 0;
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n = 1'b0;
    enq_valid = 1'b0;
    ps_rsp_valid = 1'b0;
    clear_model();
    repeat (length) @(posedge clk);
    // Enqueue in the first cycle after reset
    forced.push_back(new_tlp(pick_dst(-1), 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 9, 2, DISP_FWD));
    rst_n = 1'b1;
    last_progress = now;
  endtask

  // Random traffic until a number of arrivals
  task automatic random_traffic(int count);
    int target = n_arrivals + count;
    while (n_arrivals < target) begin
      if (reset_at > 0 && now == reset_at) begin
        $display("[%0d] reset in mid-traffic with %0d TLPs stored", now, live.size());
        apply_reset(6);
      end
      step();
      if (now % 5000 == 0)
        $display("[%0d] arrivals %0d dispatched %0d pairs %0d released %0d stored %0d", now, n_arrivals,
                 n_dispatched, n_pairs, n_released, live.size());
    end
  endtask

  function automatic int undelivered();
    int n = 0;
    foreach (stream_wait[key]) n += stream_wait[key].size();
    for (int v = 0; v < NUM_IVCS; v++) n += rdp_open[v].size() + rdp_wait[v].size();
    return n;
  endfunction

  task automatic drain();
    longint stop = now + 60000;
    generate_on = 1'b0;
    deny_until = 0;
    hold_dst = -1;
    hold_plain_dst = -1;
    for (int v = 0; v < NUM_IVCS; v++) ivc_stall_until[v] = 0;
    pct_send = 90;
    while ((live.size() > 0 || forced.size() > 0 || undelivered() > 0) && now < stop) step(-1, 1'b0);
    check(live.size() == 0, $sformatf("drain: %0d TLPs never released", live.size()));
    foreach (live[k]) if (k < 8) $display("  left: %s copies %0d/%0d", kind(live[k]), live[k].done_copies,
                                          live[k].copies);
    foreach (stream_wait[key])
      check(stream_wait[key].size() == 0, $sformatf("drain: %0d copies to port %0d vc%0d never dispatched",
                                                    stream_wait[key].size(), key / 4, (key / 2) % 2));
    check(cfg_pending.size() == 0, $sformatf("drain: %0d configuration requests never delivered", cfg_pending.size()));
  endtask

  // One entry held while over a thousand TLPs to other ports pass
  task automatic hold_step(int held);
    step(held, 1'b0);
  endtask

  task automatic seq_wrap(int count);
    int held = ((LEAF + 1) % NUM_LEAVES) * PPL + 1;
    int target;
    cls_e later[5] = '{CLS_NP, CLS_P, CLS_CPL, CLS_P, CLS_CPL};
    Tlp w;
    hold_dst = held;
    w = new_tlp(held, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 3, DISP_FWD);
    forced.push_back(w);
    $display("[%0d] seq_wrap: write to port %0d held by denies", now, held);
    target = n_arrivals + count;
    while (n_arrivals < target) hold_step(held);
    $display("[%0d] seq_wrap: %0d arrivals passed, now a read, writes and completions to port %0d", now, count,
             held);
    foreach (later[k]) forced.push_back(new_tlp(held, 1'b0, later[k], k >= 3, 1'b0, 1'b0, 5, 1, DISP_FWD));
    repeat (3000) hold_step(held);
    check(!w.started.exists(held), "seq_wrap: the held write left while it was held");
    check(forced.size() == 0, "seq_wrap: the later TLPs to the held port were never enqueued");
    hold_dst = -1;
  endtask

  // A write held while a read, RO and IDO writes of its stream and writes to other ports queue behind it
  task automatic ahead_any_p(int rounds);
    int held = ((LEAF + 2) % NUM_LEAVES) * PPL;
    int other = ((LEAF + 3) % NUM_LEAVES) * PPL + 1;
    generate_on = 1'b0;
    for (int r = 0; r < rounds; r++) begin
      Tlp w;
      Tlp ro_writes[$];
      Tlp read;
      hold_plain_dst = held;
      forced.push_back(new_tlp(other, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 3, 2, DISP_FWD));
      w = new_tlp(held, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 2, DISP_FWD);
      forced.push_back(w);
      forced.push_back(new_tlp(other, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 3, 1, DISP_FWD));
      read = new_tlp(held, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1, DISP_FWD);
      forced.push_back(read);
      for (int k = 0; k < 3; k++) begin
        Tlp x = new_tlp(held, 1'b0, CLS_P, k != 1, k == 1, 1'b1, k == 1 ? 44 : 5, 1, DISP_FWD);
        ro_writes.push_back(x);
        forced.push_back(x);
      end
      forced.push_back(new_tlp(held, 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, 7, 1, DISP_FWD));
      repeat (600) step(-1, 1'b0);
      foreach (ro_writes[k])
        if (ro_writes[k].started.exists(held)) n_passed_held++;
      check(!read.started.exists(held), "B2a: the read to the held port left while the write ahead of it was held");
      hold_plain_dst = -1;
      repeat (400) step(-1, 1'b0);
    end
    check(n_passed_held > 0, "ahead_any_p: no RO or IDO write passed the held write");
  endtask

  // Local writes whose start cells wait at the read port, then a read of the same stream
  task automatic local_path(int rounds);
    int dst = LEAF * PPL + ((PORT_ID % PPL) + 1) % PPL;
    int n_checked = 0;
    generate_on = 1'b0;
    local_wait_rule = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      Tlp writes[$];
      Tlp read;
      ivc_stall_until[ivc_of(1'b0, CLS_P)] = now + 600;
      for (int k = 0; k < 3; k++) begin
        Tlp w = new_tlp(dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, urand(1, 3), DISP_FWD);
        writes.push_back(w);
        forced.push_back(w);
      end
      read = new_tlp(dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1, DISP_FWD);
      forced.push_back(read);
      repeat (900) step(-1, 1'b0);
      check(read.sent_at.exists(dst), "local_path: the read never left");
      foreach (writes[k]) begin
        check(writes[k].sent_at.exists(dst) && read.sent_at.exists(dst) &&
              writes[k].sent_at[dst] < read.sent_at[dst],
              $sformatf("B2a: local read %s started before the start cell of write %s", kind(read), kind(writes[k])),
              "local path");
        n_checked++;
      end
    end
    local_wait_rule = 1'b0;
    check(n_checked > 0, "local_path: no write and read pair was checked");
  endtask

  // A local NP held by its internal VC while writes of its stream keep going
  task automatic np_stall(int rounds);
    int dst = LEAF * PPL + ((PORT_ID % PPL) + 2) % PPL;
    int n_behind = 0;
    generate_on = 1'b0;
    for (int r = 0; r < rounds; r++) begin
      Tlp read;
      Tlp writes[$];
      ivc_stall_until[ivc_of(1'b0, CLS_NP)] = now + 3000;
      read = new_tlp(dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1, DISP_FWD);
      forced.push_back(read);
      for (int k = 0; k < 4; k++) forced.push_back(new_tlp(dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1, DISP_FWD));
      for (int k = 0; k < 20; k++) begin
        Tlp w = new_tlp(dst, 1'b0, CLS_P, chance(20), 1'b0, 1'b1, 5, urand(1, 9), DISP_FWD);
        writes.push_back(w);
        forced.push_back(w);
      end
      repeat (2500) step(-1, 1'b0);
      check(!read.sent_at.exists(dst), "np_stall: the read left while its internal VC was held");
      foreach (writes[k])
        if (writes[k].sent_at.exists(dst)) n_behind++;
      check(n_behind >= 20 * (r + 1), $sformatf("np_stall: only %0d of %0d writes behind the held read left", n_behind,
                                                20 * (r + 1)), "P held by NP");
      repeat (1500) step(-1, 1'b0);
    end
  endtask

  // Back-to-back single-cell writes of one stream
  task automatic small_stream(int count);
    int dst = ((LEAF + 1) % NUM_LEAVES) * PPL;
    longint first = -1;
    longint last = -1;
    int n_first;
    int n_last;
    real rate;
    generate_on = 1'b0;
    pct_grant = 100;
    pct_send = 100;
    pct_inj = 0;
    for (int k = 0; k < count; k++) begin
      forced.push_back(new_tlp(dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 1, DISP_FWD));
      step(-1, 1'b0);
      if (k == count / 4) begin
        first = now;
        n_first = n_dispatched;
      end
      if (k == count - 1) begin
        last = now;
        n_last = n_dispatched;
      end
    end
    rate = real'(n_last - n_first) / real'(last - first);
    $display("small_stream: %0d single-cell writes of one stream dispatched in %0d cycles, %0.3f a cycle",
             n_last - n_first, last - first, rate);
    check(rate >= 0.95, $sformatf("small_stream: %0.3f dispatches a cycle, below one a cycle", rate), "stream rate");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("arrivals=%d", arrivals_target));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($urandom(seed));
    enq_valid = 1'b0;
    enq_vc = 1'b0;
    enq_desc = '0;
    enq_tc = '0;
    ps_rsp_valid = 1'b0;
    ps_rsp = '0;
    walk_idle = 1'b0;
    walk_cfg_ok = 1'b1;
    bcast_hold = 0;
    bcast_idle = 1'b1;
    clear_model();

    // Map the upper TCs of most ports to VC1, each port its own way
    port_cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].vc1_en = chance(75);
      port_cfg[p].vc1_tc_map = {7'($urandom), 1'b0};
    end
    if (PORT_ID == 0) begin
      pct_cfg = 5;
      pct_bcast = 4;
    end
    $display("tb_ordq: test %s seed %0d port %0d, %0d ports per leaf", test_name, seed, PORT_ID, PPL);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    case (test_name)
      "random": random_traffic(arrivals_target);
      "bcast": begin
        pct_bcast = 25;
        random_traffic(arrivals_target);
      end
      "bcast_burst": begin
        pct_bcast = 85;
        pct_discard = 1;
        pct_cfg = 1;
        random_traffic(arrivals_target);
      end
      "seq_wrap": seq_wrap(arrivals_target);
      "local_path": local_path(arrivals_target / 100);
      "np_stall": np_stall(arrivals_target / 1000);
      "ahead_any_p": ahead_any_p(arrivals_target / 100);
      "small_stream": small_stream(arrivals_target);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    $display("arrivals %0d dispatched %0d pairs checked %0d broadcast copies %0d configuration requests %0d", n_arrivals,
             n_dispatched, n_pairs, n_bcast_copies, n_loc);
    $display("P requests behind a P of their stream in flight %0d, refused by the chain rule %0d", n_follow_requests,
             n_chain_denies);
    $display("broadcast copies on a VC other than the ingress VC %0d, broadcasts started right behind another %0d",
             n_bcast_other_vc, n_bcast_back_to_back);
    if (test_name == "bcast" || test_name == "bcast_burst")
      check(n_bcast_other_vc > 0, "no broadcast copy left on a VC other than its ingress VC");
    if (test_name == "bcast_burst")
      check(n_bcast_back_to_back > 0, "no broadcast was queued behind another one");
    foreach (fail_count[rule]) $display("failed checks of %s: %0d", rule, fail_count[rule]);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
