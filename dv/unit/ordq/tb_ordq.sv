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
  localparam int CONG_LAG = 4;
  localparam int CREDIT_INIT = 5;
  localparam int NUM_OUTS = PPL + NUM_PLANES;

  // One stored TLP and what has happened to it
  class Tlp;
    int id;
    int dst;
    bit vc;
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
    bit nullify;
    int addr[$];
    logic [CELL_W-1:0] data[$];
    longint arrival;
    int copies;
    bit started[int];
    int done_copies;
    int freed;
    bit released;
    bit delivered;
    int desc = -1;
  endclass

  // A grant of the plsel model, in dispatch order
  typedef struct {
    ps_req_t req;
    ps_rsp_t rsp;
    longint at;
    longint seq;
  } grant_t;

  // A packet open on one internal VC of the leaf input
  typedef struct {
    bit open;
    Tlp tlp;
    int dst;
    int out;
    int index;
  } open_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  port_cfg_t cfg;
  logic enq_valid;
  logic enq_vc;
  desc_t enq_desc;
  logic rel_valid;
  rel_t rel;
  logic rd_valid;
  logic [CELL_ADDR_W-1:0] rd_addr;
  logic rd_free;
  logic rd_skip;
  logic rd_ready;
  logic rd_rsp_valid;
  logic [CELL_W-1:0] rd_data;
  logic [CELL_ADDR_W-1:0] rd_next;
  logic rd_eop;
  logic rd_nullify;
  logic cell_valid;
  cell_t offer;
  logic cell_ready;
  logic crsv_valid;
  logic [LEAF_OUT_W-1:0] crsv_out;
  ivc_t crsv_ivc;
  logic crsv_grant;
  logic ps_req_valid;
  ps_req_t ps_req;
  logic ps_rsp_valid;
  ps_rsp_t ps_rsp;
  logic [NUM_PORTS-1:0][NUM_IVCS-1:0] cong;
  logic loc_valid;
  logic [CELL_W-1:0] loc_data;
  logic loc_ready;

  bpsw_ordq #(
      .PORT_ID(PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF),
      .NUM_PLANES(NUM_PLANES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cfg(cfg),
      .i_enq_valid(enq_valid),
      .i_enq_vc(enq_vc),
      .i_enq_desc(enq_desc),
      .o_rel_valid(rel_valid),
      .o_rel(rel),
      .o_rd_valid(rd_valid),
      .o_rd_addr(rd_addr),
      .o_rd_free(rd_free),
      .o_rd_skip(rd_skip),
      .i_rd_ready(rd_ready),
      .i_rd_rsp_valid(rd_rsp_valid),
      .i_rd_data(rd_data),
      .i_rd_next(rd_next),
      .i_rd_eop(rd_eop),
      .i_rd_nullify(rd_nullify),
      .o_cell_valid(cell_valid),
      .o_cell(offer),
      .i_cell_ready(cell_ready),
      .o_crsv_valid(crsv_valid),
      .o_crsv_out(crsv_out),
      .o_crsv_ivc(crsv_ivc),
      .i_crsv_grant(crsv_grant),
      .o_ps_req_valid(ps_req_valid),
      .o_ps_req(ps_req),
      .i_ps_rsp_valid(ps_rsp_valid),
      .i_ps_rsp(ps_rsp),
      .i_cong(cong),
      .o_loc_valid(loc_valid),
      .o_loc_data(loc_data),
      .i_loc_ready(loc_ready)
  );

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
  int pct_ready = 80;
  int pct_rd_ready = 85;

  Tlp live[$];
  Tlp by_id[int];
  Tlp stream_wait[int][$];
  grant_t pending_req[$];
  grant_t dispatched[$];
  open_t open_pkt[NUM_IVCS];
  Tlp cfg_pending[$];
  Tlp forced[$];

  // Buffer model
  int cell_owner[int];
  int cell_index[int];
  longint cell_ready_at[int];
  int cell_reads[int];
  bit cell_freed[int];
  int free_pool[$];
  int recycle[$];
  longint recycle_at[$];
  longint writer_free_at = 0;
  bit rsp_pending = 1'b0;
  int rsp_addr;
  bit rsp_skip;
  Tlp rsp_tlp;
  int rsp_index;

  // Leaf model
  int credit[NUM_OUTS][NUM_IVCS];
  int reserved[NUM_OUTS][NUM_IVCS];
  longint starved_until[NUM_OUTS];
  int credit_back_out[$];
  int credit_back_ivc[$];
  longint credit_back_at[$];

  // Plsel model
  bit deny_all = 1'b0;
  longint deny_until = 0;
  int hold_dst = -1;
  int hold_plain_dst = -1;
  longint cong_since[NUM_PORTS][NUM_IVCS];
  longint grant_seq = 0;
  longint last_request = 0;
  longint last_read = 0;
  longint last_offer = 0;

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
  int n_read_behind = 0;
  int n_start_reorder = 0;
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
    if (t.disp == DISP_BCAST) s = $sformatf("bcast %s#%0d vc%0d", t.cls.name(), t.id, t.vc);
    if (t.ro) s = {s, " RO"};
    if (t.ido) s = {s, " IDO"};
    if (t.pass_p) s = {s, " pass_p"};
    if (t.cls != CLS_NP) s = {s, $sformatf(" flow%0d", t.flow)};
    return s;
  endfunction

  // Cell contents name their TLP and index, so a wrong cell shows at once
  function automatic logic [CELL_W-1:0] cell_data(int id, int index);
    logic [CELL_W-1:0] d;
    for (int w = 0; w < CELL_W / 32; w++) d[w*32+:32] = $urandom;
    d[CELL_W-1-:32] = 32'(id);
    d[CELL_W-33-:32] = 32'(index);
    return d;
  endfunction

  function automatic int id_of(logic [CELL_W-1:0] d);
    return int'(d[CELL_W-1-:32]);
  endfunction

  // Ordering table, later TLP x passing earlier TLP y of its stream
  function automatic string pass_entry(Tlp x, Tlp y, output bit allowed);
    allowed = 1'b1;
    case (x.cls)
      CLS_P:
      if (y.cls == CLS_P) begin
        allowed = x.ro || (x.ido && x.flow != y.flow);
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

  // A grant still waiting for its start cell that can belong to TLP y
  function automatic bit granted_before(Tlp y, int dst, longint seq);
    foreach (dispatched[j]) begin
      ps_req_t r = dispatched[j].req;
      if (dispatched[j].seq < seq && int'(r.dst_port) == dst && r.cls == y.cls && r.dst_vc == y.vc &&
          (y.disp == DISP_BCAST || (r.ro == y.ro && r.ido == y.ido &&
                                    (y.cls == CLS_NP || int'(r.flow_idx) == y.flow))) &&
          int'(r.cells) == y.cells &&
          (y.desc < 0 || int'(r.desc) == y.desc))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check a dispatched copy against every older copy of its stream not dispatched before it
  task automatic check_order(Tlp x, int dst, longint seq);
    int key = stream_key(dst, x.vc);
    int self = -1;
    foreach (stream_wait[key][k]) begin
      Tlp y = stream_wait[key][k];
      bit allowed;
      string entry;
      if (y == x) begin
        self = k;
        break;
      end
      if (granted_before(y, dst, seq)) continue;
      entry = pass_entry(x, y, allowed);
      n_pairs++;
      check(allowed, $sformatf("%s: %s dispatched ahead of earlier %s", entry, kind(x), kind(y)), entry);
    end
    check(self >= 0, $sformatf("%s to port %0d dispatched twice or never queued", kind(x), dst));
    if (self >= 0) stream_wait[key].delete(self);
  endtask

  // Store a new TLP in the buffer model and enqueue it
  task automatic enqueue(Tlp t);
    longint start = t.inj ? now : now - ROUTE_LAT;
    t.id = next_id++;
    t.arrival = now;
    for (int k = 0; k < t.cells; k++) begin
      int a = free_pool.pop_front();
      t.addr.push_back(a);
      t.data.push_back(cell_data(t.id, k));
      cell_owner[a] = t.id;
      cell_index[a] = k;
      cell_ready_at[a] = start + k + (chance(10) ? urand(1, 6) : 0);
      if (k > 0 && cell_ready_at[a] <= cell_ready_at[t.addr[k-1]]) cell_ready_at[a] = cell_ready_at[t.addr[k-1]] + 1;
      cell_reads[a] = 0;
      cell_freed[a] = 1'b0;
    end
    if (!t.inj) writer_free_at = cell_ready_at[t.addr[t.cells-1]] + 1;
    by_id[t.id] = t;
    live.push_back(t);
    if (t.inj) inj_descs++;
    else begin
      descs_used++;
      cells_used += t.cells;
    end
    if (t.disp == DISP_FWD) begin
      t.copies = 1;
      stream_wait[stream_key(t.dst, t.vc)].push_back(t);
    end else if (t.disp == DISP_BCAST) begin
      t.copies = NUM_PORTS - 1;
      for (int d = 0; d < NUM_PORTS; d++)
        if (d != PORT_ID) stream_wait[stream_key(d, t.vc)].push_back(t);
    end else if (t.disp == DISP_CFG) cfg_pending.push_back(t);
    enq_valid = 1'b1;
    enq_vc = t.vc;
    enq_desc = '{head: CELL_ADDR_W'(t.addr[0]), cells: CELL_CNT_W'(t.cells), dst_port: PORT_W'(t.dst),
                 dst_vc: t.vc, cls: t.cls, ro: t.ro, ido: t.ido, pass_p: t.pass_p,
                 flow_idx: FLOW_IDX_W'(t.flow), disp: t.disp, inj: t.inj, cfg_t0: t.cfg_t0};
    n_arrivals++;
  endtask

  function automatic Tlp new_tlp(int dst, bit vc, cls_e cls, bit ro, bit ido, bit with_data, int flow, int cells,
                                 disp_e disp);
    Tlp t = new();
    t.dst = dst;
    t.vc = vc;
    t.cls = cls;
    t.ro = ro;
    t.ido = (cls == CLS_P) ? ido : 1'b0;
    t.with_data = (cls == CLS_NP) ? with_data : 1'b1;
    t.pass_p = (cls == CLS_NP) ? (ro && with_data) : (cls == CLS_CPL) ? ro : 1'b0;
    t.flow = (cls == CLS_NP) ? 0 : flow;
    t.cells = cells;
    t.disp = disp;
    t.cfg_t0 = (cls == CLS_NP) && chance(30);
    t.nullify = chance(5);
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
      t = new_tlp(0, chance(50), CLS_P, chance(20), 1'b0, 1'b1, urand(0, 3) * 37 + 1, urand(1, 2), DISP_BCAST);
    end
    return t;
  endfunction

  function automatic Tlp injected_tlp(int avoid);
    Tlp t = new_tlp(pick_dst(avoid), 1'b0, CLS_CPL, 1'b0, 1'b0, 1'b1, urand(0, 3) * 37 + 2, 1, DISP_FWD);
    t.inj = 1'b1;
    t.nullify = 1'b0;
    t.cfg_t0 = 1'b0;
    return t;
  endfunction

  // Arrivals within the port's descriptor and cell reservation
  task automatic arrivals(int avoid);
    enq_valid = 1'b0;
    if (free_pool.size() < 40) return;
    if (forced.size() > 0) begin
      if (now - ROUTE_LAT >= writer_free_at && descs_used < PORT_RES_DESCS &&
          cells_used + forced[0].cells <= PORT_RES_CELLS)
        enqueue(forced.pop_front());
      return;
    end
    if (!generate_on) return;
    if (chance(pct_inj) && inj_descs < INJ_RES_DESCS) begin
      enqueue(injected_tlp(avoid));
      return;
    end
    if (!chance(pct_arrive) || descs_used >= PORT_RES_DESCS || now - ROUTE_LAT < writer_free_at) return;
    begin
      Tlp t = random_tlp(avoid);
      if (cells_used + t.cells > PORT_RES_CELLS) return;
      enqueue(t);
    end
  endtask

  // Plsel model: answer every request PS_LAT cycles later
  task automatic plsel_model();
    ps_rsp_valid = 1'b0;
    ps_rsp = '0;
    if (pending_req.size() > 0 && pending_req[0].at == now - PS_LAT) begin
      grant_t g = pending_req.pop_front();
      bit remote = !is_local(int'(g.req.dst_port));
      bit held = int'(g.req.dst_port) == hold_dst ||
                 (int'(g.req.dst_port) == hold_plain_dst && g.req.cls == CLS_P && !g.req.ro && !g.req.ido);
      bit grant = !deny_all && !held && chance(pct_grant);
      ps_rsp_valid = 1'b1;
      ps_rsp.grant = grant;
      ps_rsp.desc = g.req.desc;
      if (grant) begin
        ps_rsp.plane = remote ? PLANE_W'(urand(0, NUM_PLANES - 1)) : '0;
        ps_rsp.rsvd = g.req.cls == CLS_NP;
        ps_rsp.ack_req = remote && g.req.cls != CLS_NP;
        ps_rsp.tag = ps_rsp.ack_req ? ack_tag_t'($urandom) : '0;
        g.rsp = ps_rsp;
        g.at = now;
        g.seq = grant_seq++;
        dispatched.push_back(g);
        n_dispatched++;
        if (g.req.cls == CLS_NP) begin
          int out = remote ? PPL + int'(ps_rsp.plane) : int'(g.req.dst_port) % PPL;
          reserved[out][ivc_of(g.req.dst_vc, CLS_NP)] += int'(g.req.cells);
        end
      end
    end
  endtask

  // Does a request name a TLP that is still waiting for this copy
  task automatic check_request();
    Tlp match = null;
    int ivc;
    if (!ps_req_valid) return;
    ivc = ivc_of(ps_req.dst_vc, ps_req.cls);
    foreach (live[k]) begin
      Tlp t = live[k];
      int key = stream_key(int'(ps_req.dst_port), ps_req.dst_vc);
      bit waits = 1'b0;
      if (t.disp != DISP_FWD && t.disp != DISP_BCAST) continue;
      if (t.vc != ps_req.dst_vc || t.cls != ps_req.cls || t.pass_p != ps_req.pass_p || t.cells != int'(ps_req.cells))
        continue;
      // A broadcast copy may drop its relaxations and take its own stream's flow
      if (t.disp == DISP_BCAST && ((ps_req.ro && !t.ro) || (ps_req.ido && !t.ido))) continue;
      if (t.disp != DISP_BCAST && (t.ro != ps_req.ro || t.ido != ps_req.ido)) continue;
      if (t.cls != CLS_NP && t.disp != DISP_BCAST && t.flow != int'(ps_req.flow_idx)) continue;
      if (t.disp == DISP_FWD && t.dst != int'(ps_req.dst_port)) continue;
      if (t.disp == DISP_BCAST && int'(ps_req.dst_port) == PORT_ID) continue;
      foreach (stream_wait[key][n])
        if (stream_wait[key][n] == t) waits = 1'b1;
      if (!waits) continue;
      if (t.desc >= 0 && t.desc != int'(ps_req.desc)) continue;
      match = t;
      break;
    end
    check(match != null, $sformatf("request for port %0d %s vc%0d cells %0d desc %0d ro %0b ido %0b pass_p %0b flow %0d matches no queued TLP",
                                   ps_req.dst_port, ps_req.cls.name(), ps_req.dst_vc, ps_req.cells, ps_req.desc,
                                   ps_req.ro, ps_req.ido, ps_req.pass_p, ps_req.flow_idx));
    check(now - cong_since[ps_req.dst_port][ivc] < CONG_LAG || !cong[ps_req.dst_port][ivc],
          $sformatf("request for %s to port %0d internal VC %0d while it has been congested for %0d cycles",
                    match != null ? kind(match) : "?", ps_req.dst_port, ivc, now - cong_since[ps_req.dst_port][ivc]),
          "congestion hold-back");
    last_request = now;
    begin
      grant_t g;
      g.req = ps_req;
      g.at = now;
      pending_req.push_back(g);
    end
  endtask

  // Buffer read port
  task automatic buffer_ready();
    rd_ready = 1'b0;
    if (!rd_valid) return;
    if (!cell_owner.exists(int'(rd_addr)) || cell_owner[int'(rd_addr)] < 0) return;
    rd_ready = cell_ready_at[int'(rd_addr)] <= now && chance(pct_rd_ready);
  endtask

  task automatic buffer_response();
    rd_rsp_valid = 1'b0;
    rd_data = {8{$urandom}};
    rd_next = CELL_ADDR_W'($urandom);
    rd_eop = 1'bx;
    rd_nullify = 1'bx;
    if (!rsp_pending) return;
    rsp_pending = 1'b0;
    begin
      int a = rsp_addr;
      Tlp t = rsp_tlp;
      int k = rsp_index;
      rd_rsp_valid = 1'b1;
      if (!rsp_skip) rd_data = t.data[k];
      rd_next = CELL_ADDR_W'((k + 1 < t.cells) ? t.addr[k+1] : a);
      rd_eop = k + 1 == t.cells;
      rd_nullify = (k + 1 == t.cells) && t.nullify;
    end
  endtask

  task automatic buffer_take();
    int a;
    Tlp t;
    if (!(rd_valid && rd_ready)) begin
      if (rd_valid && (!cell_owner.exists(int'(rd_addr)) || cell_owner[int'(rd_addr)] < 0))
        check(1'b0, $sformatf("read of cell %0d, which holds no stored TLP", rd_addr));
      return;
    end
    a = int'(rd_addr);
    t = by_id[cell_owner[a]];
    rsp_pending = 1'b1;
    rsp_addr = a;
    rsp_tlp = t;
    rsp_index = cell_index[a];
    rsp_skip = rd_skip;
    if (!rd_skip) cell_reads[a]++;
    if (t.disp == DISP_FWD || t.disp == DISP_BCAST)
      check(!rd_skip, $sformatf("%s: cell %0d read with skip", kind(t), cell_index[a]));
    if (rd_free) begin
      check(!cell_freed[a], $sformatf("%s: cell %0d freed twice", kind(t), cell_index[a]));
      if (t.disp == DISP_BCAST)
        check(cell_reads[a] == NUM_PORTS - 1,
              $sformatf("R4: %s cell %0d freed after %0d of %0d copies read", kind(t), cell_index[a],
                        cell_reads[a], NUM_PORTS - 1));
      else if (t.disp != DISP_DISCARD)
        check(cell_reads[a] == 1, $sformatf("%s: cell %0d freed after %0d reads", kind(t), cell_index[a],
                                            cell_reads[a]));
      cell_freed[a] = 1'b1;
      cell_owner[a] = -1;
      t.freed++;
      recycle.push_back(a);
      recycle_at.push_back(now + 30);
    end else if (t.disp == DISP_FWD || t.disp == DISP_CFG) begin
      check(1'b0, $sformatf("%s: cell %0d read without free", kind(t), cell_index[a]));
    end
  endtask

  // Leaf input and its cell reservations
  task automatic leaf_reserve();
    crsv_grant = 1'b0;
    if (!crsv_valid) return;
    if (int'(crsv_out) >= NUM_OUTS) return;
    crsv_grant = now >= starved_until[crsv_out] && credit[crsv_out][ivc_index(crsv_ivc)] > 0 && chance(70);
  endtask

  task automatic leaf_take_reservation();
    if (crsv_valid && crsv_grant) begin
      credit[crsv_out][ivc_index(crsv_ivc)]--;
      reserved[crsv_out][ivc_index(crsv_ivc)]++;
    end
  endtask

  function automatic int out_of(int dst, int plane);
    return is_local(dst) ? dst % PPL : PPL + plane;
  endfunction

  // Oldest grant that an offered start cell can belong to
  function automatic int find_grant();
    int id = id_of(offer.data);
    int dst = int'(offer.sb.dst_port);
    Tlp t;
    if (!by_id.exists(id)) return -1;
    t = by_id[id];
    foreach (dispatched[j]) begin
      ps_req_t r = dispatched[j].req;
      if (int'(r.dst_port) == dst && r.cls == t.cls && r.dst_vc == t.vc &&
          (t.disp == DISP_BCAST || (r.ro == t.ro && r.ido == t.ido)) &&
          int'(r.cells) == t.cells && (t.desc < 0 || int'(r.desc) == t.desc) &&
          (is_local(dst) || (dispatched[j].rsp.plane == offer.sb.plane && dispatched[j].rsp.tag == offer.sb.tag)))
        return j;
    end
    return -1;
  endfunction

  task automatic leaf_cell();
    int ivc;
    open_t o;
    if (!cell_valid) return;
    ivc = ivc_index(offer.ivc);
    o = open_pkt[ivc];
    if (offer.sop) begin
      int j = find_grant();
      if (j >= 0) begin
        int out = out_of(int'(offer.sb.dst_port), int'(dispatched[j].rsp.plane));
        check(reserved[out][ivc] > 0, $sformatf("start cell offered on output %0d internal VC %0d without a reservation",
                                               out, ivc));
      end
    end else if (o.open)
      check(reserved[o.out][ivc] > 0, $sformatf("%s: cell %0d offered on output %0d without a reservation",
                                                kind(o.tlp), o.index + 1, o.out));
    if (offer.sop) begin
      grant_t g;
      Tlp t;
      int id = id_of(offer.data);
      int dst = int'(offer.sb.dst_port);
      int j;
      if (!cell_ready) return;
      check(!o.open, $sformatf("start cell on internal VC %0d while %s is open there", ivc,
                               o.open ? kind(o.tlp) : ""));
      if (!by_id.exists(id)) begin
        check(1'b0, $sformatf("start cell carries data of no stored TLP (id %0d)", id));
        return;
      end
      t = by_id[id];
      j = find_grant();
      if (j < 0) begin
        // Keep the leaf accounting going, so one fault does not stop the run
        check(1'b0, $sformatf("start cell of %s to port %0d without a grant", kind(t), dst));
        g.req = '0;
        g.rsp = '0;
        g.rsp.plane = offer.sb.plane;
        g.rsp.ack_req = offer.sb.ack_req;
        g.rsp.tag = offer.sb.tag;
        g.req.dst_port = offer.sb.dst_port;
        g.req.cls = t.cls;
        g.req.dst_vc = t.vc;
        g.req.desc = DESC_IDX_W'(t.desc);
        g.seq = grant_seq;
      end else g = dispatched[j];
      if (j > 0) n_start_reorder++;
      if (j > 0 && n_start_reorder <= 5)
        $display("[%0d] start cell of %s (%s) passes the start cell of the earlier dispatch to port %0d %s vc%0d (%s)",
                 now, kind(t), is_local(dst) ? "local" : "remote", dispatched[0].req.dst_port,
                 dispatched[0].req.cls.name(), dispatched[0].req.dst_vc,
                 is_local(int'(dispatched[0].req.dst_port)) ? "local" : "remote");
      for (int k = 0; k < ((j < 0) ? 0 : j); k++) begin
        ps_req_t r = dispatched[k].req;
        bit same_ivc = r.dst_vc == t.vc && r.cls == t.cls;
        bit both_local = is_local(dst) && is_local(int'(r.dst_port));
        check(1'b0, $sformatf("%s: start cell of %s (%s) taken ahead of the earlier dispatch to port %0d %s vc%0d",
                              same_ivc ? "one internal VC" : both_local ? "local path rule" : "read port start order",
                              kind(t), is_local(dst) ? "local" : "remote", r.dst_port, r.cls.name(), r.dst_vc),
              same_ivc ? "start order in one internal VC" : both_local ? "start order of local TLPs" :
              "start order, other");
      end
      if (j == 0) passed++;
      if (j >= 0) dispatched.delete(j);
      check(offer.data == t.data[0], $sformatf("%s: start cell data corrupted", kind(t)));
      check(int'(g.req.dst_port) == dst && g.req.cls == t.cls && g.req.dst_vc == t.vc,
            $sformatf("start cell of %s to port %0d does not match its grant (port %0d %s vc%0d)", kind(t), dst,
                      g.req.dst_port, g.req.cls.name(), g.req.dst_vc));
      if (t.desc >= 0)
        check(t.desc == int'(g.req.desc), $sformatf("%s: copy granted with desc %0d, an earlier copy with desc %0d",
                                                    kind(t), g.req.desc, t.desc));
      t.desc = int'(g.req.desc);
      check(offer.ivc.vc == t.vc && offer.ivc.cls == t.cls, $sformatf("%s: start cell internal VC %0d", kind(t), ivc));
      check(offer.sb.src_port == PORT_W'(PORT_ID) && offer.sb.rsvd && offer.sb.cfg_t0 == t.cfg_t0 &&
            offer.sb.ack_req == g.rsp.ack_req && offer.sb.tag == g.rsp.tag &&
            (is_local(dst) || offer.sb.plane == g.rsp.plane),
            $sformatf("%s: start cell sideband src %0d plane %0d rsvd %0b cfg_t0 %0b ack_req %0b tag %h, granted plane %0d ack_req %0b tag %h",
                      kind(t), offer.sb.src_port, offer.sb.plane, offer.sb.rsvd, offer.sb.cfg_t0, offer.sb.ack_req,
                      offer.sb.tag, g.rsp.plane, g.rsp.ack_req, g.rsp.tag));
      check(t.disp == DISP_BCAST ? (dst != PORT_ID) : (dst == t.dst),
            $sformatf("%s: start cell to port %0d", kind(t), dst));
      check(!t.started.exists(dst), $sformatf("%s: second copy to port %0d", kind(t), dst));
      t.started[dst] = 1'b1;
      if (t.disp == DISP_BCAST) n_bcast_copies++;
      check_order(t, dst, g.seq);
      o.open = 1'b1;
      o.tlp = t;
      o.dst = dst;
      o.out = out_of(dst, int'(g.rsp.plane));
      o.index = 0;
    end else if (!o.open) begin
      check(1'b0, $sformatf("cell offered on internal VC %0d with no open packet", ivc));
      return;
    end else if (!cell_ready) return;
    else begin
      o.index++;
      check(o.index >= o.tlp.cells || offer.data == o.tlp.data[o.index],
            $sformatf("%s: cell %0d data corrupted or out of order", kind(o.tlp), o.index));
    end
    check(o.index < o.tlp.cells, $sformatf("%s: more cells than stored", kind(o.tlp)));
    check(reserved[o.out][ivc] > 0, $sformatf("%s: cell %0d taken on output %0d without a reservation",
                                              kind(o.tlp), o.index, o.out));
    reserved[o.out][ivc]--;
    if (o.tlp.cls != CLS_NP) begin
      credit_back_out.push_back(o.out);
      credit_back_ivc.push_back(ivc);
      credit_back_at.push_back(now + urand(4, 30));
    end
    check(offer.eop == (o.index + 1 == o.tlp.cells), $sformatf("%s: eop on cell %0d of %0d", kind(o.tlp), o.index,
                                                               o.tlp.cells));
    if (offer.eop) begin
      check(offer.nullify == o.tlp.nullify, $sformatf("%s: nullify %0b", kind(o.tlp), offer.nullify));
      o.open = 1'b0;
      o.tlp.done_copies++;
      last_progress = now;
    end
    open_pkt[ivc] = o;
  endtask

  // Releases and local configuration requests
  task automatic check_release();
    Tlp match = null;
    if (!rel_valid) return;
    foreach (live[k]) begin
      Tlp t = live[k];
      if (t.released || t.freed != t.cells || t.vc != rel.vc || t.cls != rel.cls || t.cells != int'(rel.cells) ||
          t.inj != rel.inj)
        continue;
      match = t;
      live.delete(k);
      break;
    end
    check(match != null, $sformatf("release %p matches no TLP whose cells are all freed", rel));
    if (match == null) return;
    match.released = 1'b1;
    n_released++;
    last_progress = now;
    if (match.inj) inj_descs--;
    else begin
      descs_used--;
      cells_used -= match.cells;
    end
  endtask

  task automatic check_local();
    Tlp match = null;
    if (!(loc_valid && loc_ready)) return;
    foreach (cfg_pending[k])
      if (cfg_pending[k].data[0] == loc_data) begin
        match = cfg_pending[k];
        cfg_pending.delete(k);
        break;
      end
    check(match != null, "configuration request data matches no queued configuration TLP");
    if (match != null) begin
      match.delivered = 1'b1;
      n_loc++;
      last_progress = now;
    end
  endtask

  // Congestion, credits and stalls
  task automatic environment(bit congest);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_IVCS; v++) begin
        bit c = cong[p][v];
        if (!congest) continue;
        if (congest && !c && chance(1) && chance(20)) c = 1'b1;
        else if (c && chance(1)) c = 1'b0;
        if (c && !cong[p][v]) cong_since[p][v] = now;
        cong[p][v] = c;
      end
    for (int k = credit_back_at.size() - 1; k >= 0; k--)
      if (credit_back_at[k] <= now) begin
        credit[credit_back_out[k]][credit_back_ivc[k]]++;
        credit_back_out.delete(k);
        credit_back_ivc.delete(k);
        credit_back_at.delete(k);
      end
    for (int k = recycle_at.size() - 1; k >= 0; k--)
      if (recycle_at[k] <= now) begin
        free_pool.push_back(recycle[k]);
        recycle.delete(k);
        recycle_at.delete(k);
      end
    if (now % 1000 == 0 && congest) begin
      if (chance(25)) starved_until[urand(0, NUM_OUTS - 1)] = now + urand(1000, 4000);
      if (chance(20)) deny_until = now + urand(300, 1500);
      pct_ready = chance(30) ? urand(5, 40) : urand(60, 100);
    end
    deny_all = now < deny_until;
    cell_ready = chance(pct_ready);
    loc_ready = chance(60);
  endtask

  // Where everything stands when traffic stops
  function automatic void dump_state();
    $display("[%0d] stall: last request %0d, last read %0d, last offer %0d, grants waiting for a start cell %0d",
             now, last_request, last_read, last_offer, dispatched.size());
    for (int i = 0; i < NUM_IVCS; i++)
      if (open_pkt[i].open)
        $display("  internal VC %0d open: %s cell %0d of %0d to output %0d, %0d reserved, credit %0d", i,
                 kind(open_pkt[i].tlp), open_pkt[i].index, open_pkt[i].tlp.cells, open_pkt[i].out,
                 reserved[open_pkt[i].out][i], credit[open_pkt[i].out][i]);
    foreach (dispatched[j])
      if (j < 6)
        $display("  granted at %0d: port %0d %s vc%0d cells %0d plane %0d", dispatched[j].at, dispatched[j].req.dst_port,
                 dispatched[j].req.cls.name(), dispatched[j].req.dst_vc, dispatched[j].req.cells, dispatched[j].rsp.plane);
    foreach (live[k])
      if (k < 8)
        $display("  stored: %s %s cells %0d freed %0d copies %0d/%0d", kind(live[k]), live[k].disp.name(),
                 live[k].cells, live[k].freed, live[k].done_copies, live[k].copies);
    $display("  configuration requests waiting %0d", cfg_pending.size());
  endfunction

  // Per-cycle model, one process so that its tasks are elaborated once
  always @(negedge clk) begin
    now++;
    if (now > MAX_CYCLES) $fatal(1, "cycle watchdog: %0d cycles", now);
    if (!rst_n) begin
      #1;
      if (in_reset++ > 0)
        check(!rel_valid && !rd_valid && !cell_valid && !crsv_valid && !ps_req_valid && !loc_valid,
              "an output is valid during reset");
    end else if (running) begin
      in_reset = 0;
      if (live.size() > 0 && now - last_progress > STALL_LIMIT) begin
        dump_state();
        $fatal(1, "no cell, release or configuration request for %0d cycles with %0d TLPs stored", STALL_LIMIT,
               live.size());
      end
      if (live.size() == 0) last_progress = now;
      if (rd_valid) last_read = now;
      if (cell_valid) last_offer = now;
      environment(congest_on);
      arrivals(avoid_dst);
      plsel_model();
      buffer_response();
      #1;
      buffer_ready();
      leaf_reserve();
      #1;
      buffer_take();
      leaf_take_reservation();
      leaf_cell();
      check_request();
      check_release();
      check_local();
    end
  end

  task automatic step(int avoid = -1, bit congest = 1'b1);
    avoid_dst = avoid;
    congest_on = congest;
    @(posedge clk);
  endtask

  task automatic clear_model();
    live.delete();
    by_id.delete();
    stream_wait.delete();
    pending_req.delete();
    dispatched.delete();
    cfg_pending.delete();
    cell_owner.delete();
    cell_index.delete();
    cell_ready_at.delete();
    cell_reads.delete();
    cell_freed.delete();
    free_pool.delete();
    recycle.delete();
    recycle_at.delete();
    credit_back_out.delete();
    credit_back_ivc.delete();
    credit_back_at.delete();
    for (int a = 0; a < LEAF_CELLS; a++) free_pool.push_back(a);
    free_pool.shuffle();
    for (int i = 0; i < NUM_IVCS; i++) open_pkt[i].open = 1'b0;
    for (int o = 0; o < NUM_OUTS; o++) begin
      starved_until[o] = 0;
      for (int v = 0; v < NUM_IVCS; v++) begin
        credit[o][v] = CREDIT_INIT;
        reserved[o][v] = 0;
      end
    end
    forced.delete();
    descs_used = 0;
    cells_used = 0;
    inj_descs = 0;
    writer_free_at = 0;
    rsp_pending = 1'b0;
    deny_until = 0;
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n = 1'b0;
    enq_valid = 1'b0;
    ps_rsp_valid = 1'b0;
    rd_rsp_valid = 1'b0;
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
    int n = dispatched.size();
    foreach (stream_wait[key]) n += stream_wait[key].size();
    for (int i = 0; i < NUM_IVCS; i++) n += open_pkt[i].open;
    return n;
  endfunction

  task automatic drain();
    longint stop = now + 60000;
    generate_on = 1'b0;
    deny_until = 0;
    hold_dst = -1;
    hold_plain_dst = -1;
    cong = '0;
    for (int o = 0; o < NUM_OUTS; o++) starved_until[o] = 0;
    pct_ready = 90;
    while ((live.size() > 0 || forced.size() > 0 || undelivered() > 0) && now < stop) step(-1, 1'b0);
    check(live.size() == 0, $sformatf("drain: %0d TLPs never released", live.size()));
    for (int i = 0; i < NUM_IVCS; i++)
      check(!open_pkt[i].open, $sformatf("drain: %s still open on internal VC %0d", open_pkt[i].open ?
                                         kind(open_pkt[i].tlp) : "", i));
    foreach (by_id[id])
      check(by_id[id].done_copies == by_id[id].copies || by_id[id].disp inside {DISP_DISCARD, DISP_CFG},
            $sformatf("drain: %s delivered %0d of %0d copies", kind(by_id[id]), by_id[id].done_copies,
                      by_id[id].copies));
    foreach (live[k]) if (k < 8) $display("  left: %s copies %0d/%0d freed %0d/%0d", kind(live[k]),
                                          live[k].done_copies, live[k].copies, live[k].freed, live[k].cells);
    foreach (stream_wait[key])
      check(stream_wait[key].size() == 0, $sformatf("drain: %0d copies to port %0d vc%0d never started",
                                                    stream_wait[key].size(), key / 2, key % 2));
    check(dispatched.size() == 0, $sformatf("drain: %0d dispatches without a start cell", dispatched.size()));
    check(cfg_pending.size() == 0, $sformatf("drain: %0d configuration requests never delivered", cfg_pending.size()));
    for (int o = 0; o < NUM_OUTS; o++)
      for (int v = 0; v < NUM_IVCS; v++)
        check(reserved[o][v] == 0, $sformatf("drain: %0d reserved cells unused on output %0d internal VC %0d",
                                             reserved[o][v], o, v));
  endtask

  // One entry held while over a thousand TLPs to other ports pass
  task automatic hold_step(int held, bit by_congestion);
    if (by_congestion) begin
      if (!cong[held][ivc_of(1'b0, CLS_P)]) cong_since[held][ivc_of(1'b0, CLS_P)] = now + 1;
      cong[held][ivc_of(1'b0, CLS_P)] = 1'b1;
    end
    step(held, 1'b0);
  endtask

  task automatic seq_wrap(bit by_congestion, int count);
    int held = ((LEAF + 1) % NUM_LEAVES) * PPL + 1;
    int target;
    cls_e later[5] = '{CLS_NP, CLS_P, CLS_CPL, CLS_P, CLS_CPL};
    Tlp w;
    if (by_congestion) hold_step(held, 1'b1);
    else hold_dst = held;
    w = new_tlp(held, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, 3, DISP_FWD);
    forced.push_back(w);
    $display("[%0d] seq_wrap: write to port %0d held by %s", now, held, by_congestion ? "congestion" : "denies");
    target = n_arrivals + count;
    while (n_arrivals < target) hold_step(held, by_congestion);
    $display("[%0d] seq_wrap: %0d arrivals passed, now a read, writes and completions to port %0d", now, count,
             held);
    foreach (later[k]) forced.push_back(new_tlp(held, 1'b0, later[k], k >= 3, 1'b0, 1'b0, 5, 1, DISP_FWD));
    repeat (3000) hold_step(held, by_congestion);
    check(!w.started.exists(held), "seq_wrap: the held write left while it was held");
    check(forced.size() == 0, "seq_wrap: the later TLPs to the held port were never enqueued");
    cong = '0;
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

  // Writes to a local port without credit, then a read that must follow them
  task automatic local_path(int rounds);
    int dst = LEAF * PPL + ((PORT_ID % PPL) + 1) % PPL;
    generate_on = 1'b0;
    for (int r = 0; r < rounds; r++) begin
      starved_until[dst % PPL] = now + 600;
      for (int k = 0; k < 3; k++) forced.push_back(new_tlp(dst, 1'b0, CLS_P, 1'b0, 1'b0, 1'b1, 5, urand(1, 3), DISP_FWD));
      forced.push_back(new_tlp(dst, 1'b0, CLS_NP, 1'b0, 1'b0, 1'b0, 0, 1, DISP_FWD));
      repeat (900) begin
        step(-1, 1'b0);
        if (dispatched.size() > 1 && dispatched[dispatched.size()-1].req.cls == CLS_NP) n_read_behind++;
      end
    end
    check(n_read_behind > 0, "local_path: no read was dispatched while an earlier write's start cell waited");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("arrivals=%d", arrivals_target));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($urandom(seed));
    cfg = '0;
    cfg.ro_en = 1'b1;
    cfg.ido_req_en = 1'b1;
    cfg.link_up = 1'b1;
    cfg.mps = MPS_512;
    enq_valid = 1'b0;
    enq_vc = 1'b0;
    enq_desc = '0;
    rd_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    cell_ready = 1'b0;
    crsv_grant = 1'b0;
    ps_rsp_valid = 1'b0;
    ps_rsp = '0;
    cong = '0;
    loc_ready = 1'b0;
    clear_model();
    if (PORT_ID == 0) begin
      pct_cfg = 5;
      pct_bcast = 4;
    end
    $display("tb_ordq: test %s seed %0d port %0d, %0d ports per leaf, %0d planes", test_name, seed, PORT_ID, PPL,
             NUM_PLANES);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    case (test_name)
      "random": random_traffic(arrivals_target);
      "bcast": begin
        pct_bcast = 25;
        random_traffic(arrivals_target);
      end
      "seq_wrap": seq_wrap(1'b0, arrivals_target);
      "seq_wrap_cong": seq_wrap(1'b1, arrivals_target);
      "local_path": local_path(arrivals_target / 100);
      "ahead_any_p": ahead_any_p(arrivals_target / 100);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    $display("arrivals %0d dispatched %0d pairs checked %0d broadcast copies %0d configuration requests %0d", n_arrivals,
             n_dispatched, n_pairs, n_bcast_copies, n_loc);
    $display("start cells out of dispatch order %0d", n_start_reorder);
    foreach (fail_count[rule]) $display("failed checks of %s: %0d", rule, fail_count[rule]);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
