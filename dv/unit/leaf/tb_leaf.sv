// Leaf switch testbench

module tb_leaf;
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
  import tb_fab_pkg::*;

  parameter int LEAF_ID = 1;
  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NPL = NUM_PLANES;
  localparam int NUM_LANES = PPL * TX_LANES;
  localparam int NUM_OUT = NUM_LANES + NPL;
  localparam int RING = 16;
  localparam int RATE_WARMUP = 300;
  localparam int RATE_WINDOW = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic [PPL-1:0] rp_valid;
  cell_t [PPL-1:0] rp_cell;
  logic [PPL-1:0] rp_rsp_valid;
  logic [PPL-1:0] rp_rsp_grant;
  logic [PPL-1:0][NUM_IVCS-1:0] rp_open;
  logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] rp_crd;
  fab_start_t [PPL+NPL-1:0][NUM_IVCS-1:0] start_stat;
  logic [PPL-1:0] loc_ack_valid;
  ack_t [PPL-1:0] loc_ack;
  logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
  logic [NPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
  logic [NPL-1:0] up_valid;
  cell_t [NPL-1:0] up_cell;
  logic [NPL-1:0][NUM_IVCS-1:0] up_crd;
  logic [NPL-1:0] dn_valid;
  cell_t [NPL-1:0] dn_cell;
  logic [NPL-1:0][NUM_IVCS-1:0] dn_crd;
  logic [PPL-1:0][TX_LANES-1:0] tx_valid;
  cell_t [PPL-1:0][TX_LANES-1:0] tx_cell;
  logic [PPL-1:0][TX_LANES-1:0] tx_crd;

  bpsw_leaf #(
      .LEAF_ID       (LEAF_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF),
      .NUM_PLANES    (NUM_PLANES)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rp_valid    (rp_valid),
      .i_rp_cell     (rp_cell),
      .o_rp_rsp_valid (rp_rsp_valid),
      .o_rp_rsp_grant (rp_rsp_grant),
      .o_rp_open     (rp_open),
      .o_rp_crd      (rp_crd),
      .o_start       (start_stat),
      .o_loc_ack_valid(loc_ack_valid),
      .o_loc_ack     (loc_ack),
      .o_tx_crd_avail(tx_crd_avail),
      .o_up_crd_avail(up_crd_avail),
      .o_up_valid    (up_valid),
      .o_up_cell     (up_cell),
      .i_up_crd      (up_crd),
      .i_dn_valid    (dn_valid),
      .i_dn_cell     (dn_cell),
      .o_dn_crd      (dn_crd),
      .o_tx_valid    (tx_valid),
      .o_tx_cell     (tx_cell),
      .i_tx_crd      (tx_crd)
  );

  // Options
  int seed = 1;
  bit rate_mode = 0;
  int short_len = 0;
  int rate_len = MAX_TLP_CELLS;
  bit race_mode = 0;
  bit race_downlink = 0;
  bit directed = 0;
  bit tx_frozen = 0;
  int gen_cycles = 20000;
  int up_min = 1;
  int tx_min = 0;
  int dn_delay = 3;
  int reset_at = -1;

  // Scoreboard
  int unsigned next_id = 1;
  pkt_t pkts[int unsigned];
  bit done[int unsigned];
  int generated = 0;
  int delivered = 0;
  int passed = 0;
  int errors = 0;
  int cycle = 0;
  bit gen_on = 1'b1;
  bit drain = 1'b0;
  int unsigned asm_id[NUM_OUT][NUM_IVCS];
  int asm_idx[NUM_OUT][NUM_IVCS];
  bit asm_open[NUM_OUT][NUM_IVCS];

  // Read-port sources
  int unsigned rp_id[PPL][NUM_IVCS];
  int rp_idx[PPL][NUM_IVCS];
  bit rp_off_valid[PPL];
  bit rp_offered[PPL];
  int rp_off_v[PPL];
  int rp_load[PPL];

  // Downlink sources acting as the spine
  int unsigned dn_id[NPL][NUM_IVCS];
  int dn_idx[NPL][NUM_IVCS];
  int dn_occ[NPL][NUM_IVCS];
  int dn_due[NPL][NUM_IVCS];
  int dn_ret[NPL][NUM_IVCS][RING];
  int dn_load[NPL];

  // Receivers acting as spine input buffers and tx ports
  typedef struct {
    int avail;
    int v;
    bit sop;
  } rx_ent_t;
  rx_ent_t rx_q[NUM_OUT][$];
  int rx_occ[NUM_OUT][NUM_IVCS];
  bit rx_start_held[NUM_OUT][NUM_IVCS];
  bit rx_pulse[NUM_OUT][NUM_IVCS][RING];

  // Tx model: one credit count per lane for every VC, returned as a cell leaves the write
  // pipeline, one a cycle. Random runs delay returns and sometimes hold them for a while.
  int tx_out[NUM_LANES];
  bit tx_pulse[NUM_LANES][RING];
  int rx_hold[NUM_OUT];
  int rx_rate[NUM_OUT];

  // Naming race
  int unsigned race_id = 0;
  bit race_seen = 1'b0;

  // Rate measurement
  int rate_cells[3];
  bit contend_mode = 0;
  int contend_cells[PPL];
  localparam int SHARE_HOLD = 100;
  bit share_mode = 0;
  int share_cells[2];
  bit fair_mode = 0;
  bit fair_both[3];
  int fair_both_cycles = 0;
  int fair_cells[2];

  // Turns of two VCs waiting on one downlink: the cycles in which each cell of downlink 0
  // was sent, per VC, and how often each VC was passed over since its last cell left
  localparam int TURN_PASS_MAX = 5;
  localparam int TURN_VCS[2] = '{1, 4};
  bit turn_mode = 0;
  int turn_sent[2][$];
  int turn_passed[2];
  int turn_passed_max[2];
  int turn_cells[2];

  // Named lanes: read ports and downlinks contend for VC 1 of tx port 0. A run counts the
  // cycles in which a named lane shows a lane free with credit while another read port
  // waits with a start for it, and no start is granted.
  localparam int NAMED_IDLE_MAX = 3;
  bit named_mode = 0;
  bit named_wait[3];
  int named_run = 0;
  int named_run_max = 0;
  int named_wait_cycles = 0;
  int named_starts = 0;

  // Downlink buffer fill
  localparam int FILL_HOLD = 600;
  bit fill_mode = 0;
  int dn_held[NPL];
  int dn_full_seen[NPL];
  logic [NPL-1:0] dn_slot_free;

  for (genvar d = 0; d < NPL; d++) begin : g_dn_flag
    assign dn_slot_free[d] = dut.g_dn[d].u_inbuf.wr_slot_found;
  end

  // Start cells that crossed a fabric input buffer, by injected flag and link-down count
  int stamp_seen[1<<(LINK_GEN_W+1)];

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endtask

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  // Create a packet record
  function automatic int unsigned new_packet(int len, int v, int dst, int src, int plane);
    pkt_t p;
    int unsigned id;
    id = next_id++;
    p.len = len;
    p.ivc = ivc_t'({1'(v / NUM_CLASSES), 2'(v % NUM_CLASSES)});
    p.sb = cell_sb_t'(mix32(id * 7 + 3));
    p.sb.dst_port = PORT_W'(dst);
    p.sb.src_port = PORT_W'(src);
    p.sb.plane = PLANE_W'(plane);
    p.dw_cnt = DW_CNT_W'(1 + $urandom_range(7));
    p.nullify = ($urandom_range(15) == 0);
    if (dst / PPL == LEAF_ID) begin
      p.out_kind  = 0;
      p.out_index = dst % PPL;
    end else begin
      p.out_kind  = 1;
      p.out_index = plane;
    end
    pkts[id] = p;
    generated++;
    return id;
  endfunction

  function automatic int random_len(int v);
    if (v % NUM_CLASSES == int'(CLS_NP)) return 1 + $urandom_range(1);
    if ($urandom_range(3) == 0) return MAX_TLP_CELLS;
    return 1 + $urandom_range(MAX_TLP_CELLS - 1);
  endfunction

  // Check one cell seen on an output
  task automatic receive(int o, cell_t c);
    int v;
    int unsigned id;
    int idx;
    pkt_t p;
    v   = int'(ivc_index(c.ivc));
    id  = c.data[31:0];
    idx = c.data[63:32];
    if (!pkts.exists(id)) begin
      fail($sformatf("output %0d: unknown packet %0d", o, id));
      return;
    end
    if (done.exists(id)) begin
      fail($sformatf("output %0d: packet %0d delivered twice", o, id));
      return;
    end
    p = pkts[id];
    if (contend_mode && o == NUM_LANES && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
      contend_cells[int'(p.sb.src_port) % PPL]++;
    end
    if (c.sop) begin
      if (asm_open[o][v])
        fail($sformatf("output %0d VC %0d: packet %0d starts inside %0d", o, v, id, asm_id[o][v]));
      if ((o < NUM_LANES) ? (p.out_kind != 0 || p.out_index != o / TX_LANES)
                          : (p.out_kind != 1 || p.out_index != o - NUM_LANES)) begin
        fail($sformatf("packet %0d on wrong output %0d", id, o));
      end
      asm_open[o][v] = 1'b1;
      asm_id[o][v]   = id;
      asm_idx[o][v]  = 0;
    end else if (!asm_open[o][v] || asm_id[o][v] != id) begin
      fail($sformatf(
           "output %0d VC %0d: cell of packet %0d interleaved into %0d", o, v, id, asm_id[o][v]));
      return;
    end
    if (idx != asm_idx[o][v]) fail($sformatf("packet %0d: cell %0d out of order", id, idx));
    // The sideband is meaningful on a start cell only, and buffers may drop it elsewhere
    begin
      cell_t e;
      e = make_cell(id, idx, p);
      if (!e.sop) e.sb = c.sb;
      if (c.sop && (c.sb.inj != e.sb.inj || c.sb.link_gen != e.sb.link_gen)) begin
        fail($sformatf("packet %0d: start cell inj %0d link_gen %0d, sent %0d and %0d", id,
                       c.sb.inj, c.sb.link_gen, e.sb.inj, e.sb.link_gen));
      end
      if (c.sop && int'(p.sb.src_port) / PPL != LEAF_ID) stamp_seen[{e.sb.inj, e.sb.link_gen}]++;
      if (c != e) fail($sformatf("packet %0d: cell %0d corrupted", id, idx));
    end
    asm_idx[o][v]++;
    if (c.eop) begin
      asm_open[o][v] = 1'b0;
      done[id] = 1'b1;
      delivered++;
      check(idx == p.len - 1, $sformatf("packet %0d ends after %0d cells", id, idx + 1));
    end
  endtask

  // Account for a cell arriving at a receiver
  task automatic rx_arrive(int o, cell_t c);
    int v;
    rx_ent_t e;
    v = int'(ivc_index(c.ivc));
    rx_occ[o][v]++;
    if (o < NUM_LANES) begin
      if (tx_out[o] == 0) fail($sformatf("tx lane %0d VC %0d cell without credit", o, v));
      tx_out[o]--;
    end else begin
      if (c.sop && rx_start_held[o][v]) begin
        fail($sformatf("uplink %0d VC %0d start before the last start left", o, v));
      end
      if (c.sop) rx_start_held[o][v] = 1'b1;
      if (rx_occ[o][v] > FAB_VC_MAX) fail($sformatf("uplink %0d VC %0d over five cells", o, v));
      if (shared_used(rx_occ[o]) > FAB_BUF_CELLS - NUM_IVCS) begin
        fail($sformatf("uplink %0d shared cells overrun", o));
      end
    end
    e.avail = cycle + ((o < NUM_LANES) ? tx_min : up_min);
    e.v = v;
    e.sop = c.sop;
    rx_q[o].push_back(e);
  endtask

  // Drain receivers and schedule credit pulses
  task automatic rx_drain();
    for (int o = 0; o < NUM_OUT; o++) begin
      int ready[$];
      if (!drain && !directed) begin
        if (rx_hold[o] > 0) rx_hold[o]--;
        else if ($urandom_range(1999) == 0) rx_hold[o] = 20 + $urandom_range(400);
      end else begin
        rx_hold[o] = 0;
      end
      if (rx_hold[o] > 0 || (tx_frozen && o < NUM_LANES)) continue;
      if (!drain && $urandom_range(99) >= rx_rate[o]) continue;
      // Take only the oldest cell of each VC, as the spine's input buffer does
      for (int k = 0; k < rx_q[o].size(); k++) begin
        bit oldest;
        oldest = 1'b1;
        for (int m = 0; m < k; m++) if (rx_q[o][m].v == rx_q[o][k].v) oldest = 1'b0;
        if (oldest && rx_q[o][k].avail <= cycle) ready.push_back(k);
      end
      if (ready.size() != 0) begin
        int pick;
        int v;
        pick = ready[$urandom_range(ready.size()-1)];
        v = rx_q[o][pick].v;
        if (rx_q[o][pick].sop) rx_start_held[o][v] = 1'b0;
        rx_q[o].delete(pick);
        rx_occ[o][v]--;
        if (o < NUM_LANES) tx_pulse[o][(cycle+1)%RING] = 1'b1;
        else rx_pulse[o][v][(cycle+1)%RING] = 1'b1;
      end
    end
  endtask

  // Start the tx model from the credit the leaf starts with
  task automatic tx_reset();
    for (int o = 0; o < NUM_LANES; o++) begin
      tx_out[o] = TX_LANE_CRD_INIT;
      for (int r = 0; r < RING; r++) tx_pulse[o][r] = 1'b0;
    end
  endtask

  // Drive downlinks
  task automatic drive_downlinks();
    for (int d = 0; d < NPL; d++) begin
      int cand[$];
      dn_valid[d] = 1'b0;
      dn_cell[d]  = cell_t'(0);

      // Take this cycle's returns of every VC before any VC checks the shared cells
      for (int v = 0; v < NUM_IVCS; v++) begin
        dn_occ[d][v] -= dn_ret[d][v][cycle%RING];
        dn_due[d][v] -= dn_ret[d][v][cycle%RING];
        if (dn_due[d][v] < 0) dn_due[d][v] = 0;
        dn_ret[d][v][cycle%RING] = 0;
      end

      for (int v = 0; v < NUM_IVCS; v++) begin
        if (dn_id[d][v] == 0 && gen_on && !directed && $urandom_range(99) < 20) begin
          int src_leaf;
          src_leaf = (LEAF_ID + 1 + $urandom_range(2)) % NUM_LEAVES;
          dn_id[d][v] = new_packet(
              random_len(
                  v
              ),
              v,
              LEAF_ID * PPL + $urandom_range(
                  PPL - 1
              ),
              src_leaf * PPL + $urandom_range(
                  PPL - 1
              ),
              d
          );
          dn_idx[d][v] = 0;
        end
        if (dn_id[d][v] != 0 && can_send(dn_occ[d], dn_due[d], v, dn_idx[d][v] == 0)) begin
          cand.push_back(v);
        end
      end
      if (cand.size() != 0 && $urandom_range(99) < dn_load[d]) begin
        int v;
        v = cand[$urandom_range(cand.size()-1)];
        dn_valid[d] = 1'b1;
        dn_cell[d] = make_cell(dn_id[d][v], dn_idx[d][v], pkts[dn_id[d][v]]);
        if (turn_mode && d == 0) begin
          for (int f = 0; f < 2; f++) if (v == TURN_VCS[f]) turn_sent[f].push_back(cycle);
        end
        dn_occ[d][v]++;
        if (dn_idx[d][v] == 0) dn_due[d][v] = dn_occ[d][v];
        dn_idx[d][v]++;
        if (dn_idx[d][v] == pkts[dn_id[d][v]].len) dn_id[d][v] = 0;
      end
    end
  endtask

  // Drive read ports: offer one cell a cycle, often the one refused last cycle
  task automatic drive_read_ports();
    for (int i = 0; i < PPL; i++) begin
      int cand[$];
      rp_valid[i] = 1'b0;
      rp_cell[i] = cell_t'(0);
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (rp_id[i][v] == 0 && gen_on && !directed && $urandom_range(99) < 10) begin
          rp_id[i][v] = new_packet(random_len(v), v, $urandom_range(4 * PPL - 1), LEAF_ID * PPL + i,
                                   $urandom_range(NPL - 1));
          rp_idx[i][v] = 0;
        end
        if (rp_id[i][v] != 0) cand.push_back(v);
      end
      if (cand.size() != 0) begin
        int v;
        v = -1;
        if (rp_off_valid[i] && (directed || $urandom_range(99) < 70)) begin
          foreach (cand[k]) if (cand[k] == rp_off_v[i]) v = rp_off_v[i];
        end
        if (v < 0 && $urandom_range(99) < rp_load[i]) v = cand[$urandom_range(cand.size()-1)];
        if (v >= 0) begin
          rp_valid[i] = 1'b1;
          rp_cell[i]  = make_cell(rp_id[i][v], rp_idx[i][v], pkts[rp_id[i][v]]);
          rp_off_v[i] = v;
        end
      end
    end
  endtask

  // Apply the leaf's answer to the cell offered last cycle
  task automatic read_port_results();
    for (int i = 0; i < PPL; i++) begin
      check(rp_rsp_valid[i] == rp_offered[i], $sformatf("read port %0d answer without a cell", i));
      if (rp_rsp_valid[i] && rp_rsp_grant[i]) begin
        int v;
        v = rp_off_v[i];
        if (rp_idx[i][v] == 0 && pkts[rp_id[i][v]].sb.ack_req
            && pkts[rp_id[i][v]].out_kind == 0) begin
          ack_t a;
          a.src_port = pkts[rp_id[i][v]].sb.src_port;
          a.dst_port = pkts[rp_id[i][v]].sb.dst_port;
          a.vc = pkts[rp_id[i][v]].ivc.vc;
          a.cls = pkts[rp_id[i][v]].ivc.cls;
          a.plane = '0;
          a.tag = pkts[rp_id[i][v]].sb.tag;
          check(loc_ack_valid[i] && loc_ack[i] == a, $sformatf("read port %0d: local ack missing", i));
        end else begin
          check(!loc_ack_valid[i], $sformatf("read port %0d: local ack not expected", i));
        end
        rp_idx[i][v]++;
        if (rp_idx[i][v] == pkts[rp_id[i][v]].len) rp_id[i][v] = 0;
        rp_off_valid[i] = 1'b0;
      end else begin
        check(!loc_ack_valid[i], $sformatf("read port %0d: local ack without a grant", i));
        rp_off_valid[i] = rp_rsp_valid[i];
      end
    end
  endtask

  // Set up the rate flows: one VC per hop, long packets, no throttling
  task automatic rate_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    if (rp_id[0][0] == 0) begin
      rp_id[0][0]  = new_packet(rate_len, 0, remote, LEAF_ID * PPL, 0);
      rp_idx[0][0] = 0;
    end
    if (rp_id[1][3] == 0) begin
      rp_id[1][3]  = new_packet(rate_len, 3, LEAF_ID * PPL + 1, LEAF_ID * PPL + 1, 0);
      rp_idx[1][3] = 0;
    end
    if (dn_id[0][2] == 0) begin
      dn_id[0][2]  = new_packet(rate_len, 2, LEAF_ID * PPL, remote, 0);
      dn_idx[0][2] = 0;
    end
  endtask

  // Contend: read ports 0 to 3 each send their own VC to uplink 0
  task automatic contend_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    for (int i = 0; i < PPL && i < 4; i++) begin
      if (rp_id[i][i] == 0) begin
        rp_id[i][i]  = new_packet(MAX_TLP_CELLS, i, remote, LEAF_ID * PPL + i, 0);
        rp_idx[i][i] = 0;
      end
    end
  endtask

  // Share: downlink 0 sends VC 1 to port 0 and VC 4 to port 1, both without pause. The
  // tx ports grant nothing at first, so the buffer fills with both VCs before the two
  // share the downlink.
  task automatic share_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    if (cycle == 0) tx_frozen = 1'b1;
    if (cycle == SHARE_HOLD) tx_frozen = 1'b0;
    if (dn_id[0][1] == 0) begin
      dn_id[0][1]  = new_packet(MAX_TLP_CELLS, 1, LEAF_ID * PPL, remote, 0);
      dn_idx[0][1] = 0;
    end
    if (dn_id[0][4] == 0) begin
      dn_id[0][4]  = new_packet(MAX_TLP_CELLS, 4, LEAF_ID * PPL + 1, remote, 0);
      dn_idx[0][4] = 0;
    end
  endtask

  // Fill: every downlink sends long packets on every VC while the tx ports grant no
  // credit, so each downlink buffer holds all ten cells before the tx ports resume
  task automatic fill_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    if (cycle == 0) tx_frozen = 1'b1;
    if (cycle == FILL_HOLD) tx_frozen = 1'b0;
    for (int d = 0; d < NPL; d++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (dn_id[d][v] == 0) begin
          dn_id[d][v]  = new_packet(MAX_TLP_CELLS, v, LEAF_ID * PPL + (d + v) % PPL, remote, d);
          dn_idx[d][v] = 0;
        end
      end
    end
  endtask

  // Count the cells each downlink buffer holds, and check its free-slot flag
  task automatic check_downlink_fill();
    for (int d = 0; d < NPL; d++) begin
      dn_held[d] += int'(dn_valid[d]) - $countones(dn_crd[d]);
      if (dn_held[d] == FAB_BUF_CELLS) dn_full_seen[d]++;
      check(dn_slot_free[d] == (dn_held[d] < FAB_BUF_CELLS), $sformatf(
            "downlink %0d free-slot flag %0b with %0d cells held", d, dn_slot_free[d], dn_held[d]));
    end
  endtask

  // Reset in traffic: nothing is taken or granted while in reset, then start over
  task automatic reset_in_traffic();
    int unsigned lost[$];
    pkt_t junk;
    junk.len = 4;
    junk.ivc = ivc_t'(0);
    junk.sb = cell_sb_t'(0);
    junk.dw_cnt = DW_CNT_W'(8);
    junk.nullify = 1'b0;
    $display("cycle %0d: reset in traffic", cycle);
    rst_n = 1'b0;
    dn_valid = '0;
    up_crd = '0;
    tx_crd = '0;
    repeat (3) begin
      for (int i = 0; i < PPL; i++) begin
        rp_valid[i]  = 1'b1;
        rp_cell[i]   = make_cell(0, $urandom_range(3), junk);
      end
      @(negedge clk);
      cycle++;
      check(rp_rsp_valid == '0 && loc_ack_valid == '0, "read port answered in reset");
      check(up_valid == '0 && tx_valid == '0, "cell sent in reset");
    end
    rp_valid = '0;
    rst_n = 1'b1;

    // Forget everything in flight
    foreach (pkts[id]) if (!done.exists(id)) lost.push_back(id);
    foreach (lost[k]) pkts.delete(lost[k]);
    $display("cycle %0d: %0d packets lost to reset", cycle, lost.size());
    generated = delivered;
    for (int i = 0; i < PPL; i++) begin
      rp_off_valid[i] = 1'b0;
      rp_offered[i] = 1'b0;
      for (int v = 0; v < NUM_IVCS; v++) rp_id[i][v] = 0;
    end
    for (int d = 0; d < NPL; d++) begin
      dn_held[d] = 0;
      for (int v = 0; v < NUM_IVCS; v++) begin
        dn_id[d][v]  = 0;
        dn_occ[d][v] = 0;
        dn_due[d][v] = 0;
        for (int r = 0; r < RING; r++) dn_ret[d][v][r] = 0;
      end
    end
    tx_reset();
    for (int o = 0; o < NUM_OUT; o++) begin
      rx_q[o].delete();
      for (int v = 0; v < NUM_IVCS; v++) begin
        rx_occ[o][v]   = 0;
        rx_start_held[o][v] = 1'b0;
        asm_open[o][v] = 1'b0;
        for (int r = 0; r < RING; r++) rx_pulse[o][v][r] = 1'b0;
      end
    end
  endtask

  // Hold both lanes of port 0 for VC 1 from two downlinks while tx returns no credit, then
  // offer a VC 1 start from read port 0 and later from read port 1. The refused read port 0
  // is named, so it must start first once a lane frees, although read port 1 asks every
  // cycle.
  task automatic race_script();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    if (race_downlink) begin
      race_downlink_script();
      return;
    end
    case (cycle)
      5: tx_frozen = 1'b1;
      10: begin
        dn_id[0][1]  = new_packet(8, 1, LEAF_ID * PPL, remote, 0);
        dn_idx[0][1] = 0;
        dn_id[1][1]  = new_packet(8, 1, LEAF_ID * PPL, remote, 1);
        dn_idx[1][1] = 0;
      end
      20: begin
        rp_id[0][1]  = new_packet(2, 1, LEAF_ID * PPL, LEAF_ID * PPL, 0);
        rp_idx[0][1] = 0;
        race_id = rp_id[0][1];
      end
      25: begin
        rp_id[1][1]  = new_packet(3, 1, LEAF_ID * PPL, LEAF_ID * PPL + 1, 0);
        rp_idx[1][1] = 0;
      end
      40: begin
        check(start_stat[0][1].named && int'(start_stat[0][1].next) == 0,
              "refused start did not name its read port");
        tx_frozen = 1'b0;
      end
      default: ;
    endcase
    // The first VC 1 start on port 0 after the name must be the read port's
    if (cycle > 40 && !race_seen) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[0][l] && tx_cell[0][l].sop && ivc_index(tx_cell[0][l].ivc) == 1) begin
          race_seen = 1'b1;
          check(tx_cell[0][l].data[31:0] == race_id, "other start taken before the named read port");
        end
      end
    end
  endtask

  // Hold both lanes of port 0 for VC 1 from read ports while tx returns no credit, then
  // offer a VC 1 start to port 0 from the last downlink and later from downlink 0. The
  // last downlink was refused first, so it must be named for port 0 alone and start first
  // once a lane frees. A downlink names the target of its refusal from its VC's routing
  // sideband, and this checks that the name goes to that target.
  task automatic race_downlink_script();
    int remote;
    int last;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    last = NPL - 1;
    case (cycle)
      5: tx_frozen = 1'b1;
      10: begin
        for (int i = 0; i < 2; i++) begin
          rp_id[i][1]  = new_packet(8, 1, LEAF_ID * PPL, LEAF_ID * PPL + i, 0);
          rp_idx[i][1] = 0;
        end
      end
      20: begin
        dn_id[last][1]  = new_packet(2, 1, LEAF_ID * PPL, remote, last);
        dn_idx[last][1] = 0;
        race_id = dn_id[last][1];
      end
      25: begin
        dn_id[0][1]  = new_packet(3, 1, LEAF_ID * PPL, remote + 1, 0);
        dn_idx[0][1] = 0;
      end
      40: begin
        check(start_stat[0][1].named && int'(start_stat[0][1].next) == PPL + last,
              "refused downlink start did not name its downlink for its target");
        for (int t = 1; t < PPL + NPL; t++) begin
          check(!start_stat[t][1].named, $sformatf("target %0d named without a refusal", t));
        end
        tx_frozen = 1'b0;
      end
      default: ;
    endcase
    if (cycle > 40 && !race_seen) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[0][l] && tx_cell[0][l].sop && ivc_index(tx_cell[0][l].ivc) == 1) begin
          race_seen = 1'b1;
          check(tx_cell[0][l].data[31:0] == race_id, "other start taken before the named downlink");
        end
      end
    end
    if (cycle == 299) check(race_seen, "named downlink start never seen");
  endtask

  // Follow the two VCs of downlink 0 at tx ports 0 and 1. A cell seen now was granted two
  // cycles ago, and the other VC was waiting then if a cell of it had been written by the
  // cycle before the grant and had not left.
  task automatic turn_observe();
    int grant_cycle;
    grant_cycle = cycle - 2;
    for (int f = 0; f < 2; f++) begin
      bit seen;
      seen = 1'b0;
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[f][l] && ivc_index(tx_cell[f][l].ivc) == IVC_W'(TURN_VCS[f])) seen = 1'b1;
      end
      if (!seen) continue;
      if (turn_sent[f].size() == 0) begin
        fail($sformatf("turn: VC %0d cell seen that downlink 0 never sent", TURN_VCS[f]));
        continue;
      end
      void'(turn_sent[f].pop_front());
      turn_passed[f] = 0;
      if (cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) turn_cells[f]++;
      if (turn_sent[1-f].size() != 0 && turn_sent[1-f][0] < grant_cycle) begin
        turn_passed[1-f]++;
        if (turn_passed[1-f] > turn_passed_max[1-f]) turn_passed_max[1-f] = turn_passed[1-f];
      end
    end
  endtask

  // Turn: downlink 0 keeps VC 1 to port 0 and VC 4 to port 1 waiting at once. Tx returns
  // no credit at first, so the buffer fills with both VCs, and then ample credit, so the
  // downlink must alternate between them.
  task automatic turn_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    if (cycle == 0) tx_frozen = 1'b1;
    if (cycle == SHARE_HOLD) tx_frozen = 1'b0;
    if (dn_id[0][1] == 0) begin
      dn_id[0][1]  = new_packet(MAX_TLP_CELLS, 1, LEAF_ID * PPL, remote, 0);
      dn_idx[0][1] = 0;
    end
    if (dn_id[0][4] == 0) begin
      dn_id[0][4]  = new_packet(MAX_TLP_CELLS, 4, LEAF_ID * PPL + 1, remote, 0);
      dn_idx[0][4] = 0;
    end
  endtask

  // Named: every read port and downlink sends VC 1 packets of random length to tx port 0
  task automatic named_flows();
    int remote;
    remote = ((LEAF_ID + 1) % NUM_LEAVES) * PPL;
    for (int i = 0; i < PPL; i++) begin
      if (rp_id[i][1] == 0) begin
        rp_id[i][1]  = new_packet(1 + $urandom_range(MAX_TLP_CELLS - 1), 1, LEAF_ID * PPL,
                                  LEAF_ID * PPL + i, 0);
        rp_idx[i][1] = 0;
      end
    end
    for (int d = 0; d < NPL; d++) begin
      if (dn_id[d][1] == 0) begin
        dn_id[d][1]  = new_packet(1 + $urandom_range(MAX_TLP_CELLS - 1), 1, LEAF_ID * PPL, remote, d);
        dn_idx[d][1] = 0;
      end
    end
  endtask

  // Judge the lane status of this cycle and the starts granted two cycles ago
  task automatic named_observe();
    bit wait_now;
    bit started;
    int owner;
    owner = int'(start_stat[0][1].next);
    wait_now = 1'b0;
    if (start_stat[0][1].named && start_stat[0][1].free && start_stat[0][1].crd != '0) begin
      for (int i = 0; i < PPL; i++) begin
        if (i != owner && rp_id[i][1] != 0 && rp_idx[i][1] == 0) wait_now = 1'b1;
      end
    end
    named_wait[2] = named_wait[1];
    named_wait[1] = named_wait[0];
    named_wait[0] = wait_now;
    started = 1'b0;
    for (int l = 0; l < TX_LANES; l++) begin
      if (tx_valid[0][l] && tx_cell[0][l].sop && ivc_index(tx_cell[0][l].ivc) == 1) started = 1'b1;
    end
    if (started) named_starts++;
    if (named_wait[2]) named_wait_cycles++;
    if (started) named_run = 0;
    else if (named_wait[2]) named_run++;
    if (named_run > named_run_max) named_run_max = named_run;
  endtask

  function automatic bit all_idle();
    if (delivered != generated) return 0;
    for (int i = 0; i < PPL; i++) for (int v = 0; v < NUM_IVCS; v++) if (rp_id[i][v] != 0) return 0;
    for (int d = 0; d < NPL; d++) for (int v = 0; v < NUM_IVCS; v++) if (dn_id[d][v] != 0) return 0;
    for (int o = 0; o < NUM_OUT; o++) if (rx_q[o].size() != 0) return 0;
    return 1;
  endfunction

  // One cycle of stimulus and checking, run at the falling edge
  task automatic step();
    check_downlink_fill();

    // Check outputs of this cycle
    for (int p = 0; p < PPL; p++) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[p][l]) begin
          receive(p * TX_LANES + l, tx_cell[p][l]);
          rx_arrive(p * TX_LANES + l, tx_cell[p][l]);
        end
      end
    end
    for (int k = 0; k < NPL; k++) begin
      if (up_valid[k]) begin
        receive(NUM_LANES + k, up_cell[k]);
        rx_arrive(NUM_LANES + k, up_cell[k]);
      end
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (dn_crd[k][v]) dn_ret[k][v][(cycle+dn_delay)%RING]++;
      end
    end

    // Count rate flow cells
    if (rate_mode && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
      if (up_valid[0] && up_cell[0].ivc == ivc_t'(0)) rate_cells[0]++;
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[1][l] && ivc_index(tx_cell[1][l].ivc) == 3) rate_cells[1]++;
        if (tx_valid[0][l] && ivc_index(tx_cell[0][l].ivc) == 2) rate_cells[2]++;
      end
    end

    // Count each shared VC's cells
    if (share_mode && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[0][l] && ivc_index(tx_cell[0][l].ivc) == 1) share_cells[0]++;
        if (tx_valid[1][l] && ivc_index(tx_cell[1][l].ivc) == 4) share_cells[1]++;
      end
    end

    // Count the grants of cycles in which both VCs ask with credit. A cell leaves two
    // cycles after its grant. The leaf's request is read only to find those cycles.
    if (fair_mode) begin
      fair_both[2] = fair_both[1];
      fair_both[1] = fair_both[0];
      fair_both[0] = cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW
          && dut.dn_req[0][1] && dut.dn_req[0][4];
      if (fair_both[0]) fair_both_cycles++;
      if (fair_both[2]) begin
        for (int l = 0; l < TX_LANES; l++) begin
          if (tx_valid[0][l] && ivc_index(tx_cell[0][l].ivc) == 1) fair_cells[0]++;
          if (tx_valid[1][l] && ivc_index(tx_cell[1][l].ivc) == 4) fair_cells[1]++;
        end
      end
    end

    if (turn_mode) turn_observe();
    if (named_mode && gen_on) named_observe();

    // Return credits
    rx_drain();
    for (int o = 0; o < NUM_LANES; o++) begin
      tx_crd[o/TX_LANES][o%TX_LANES] = tx_pulse[o][cycle%RING];
      if (tx_pulse[o][cycle%RING]) tx_out[o]++;
      tx_pulse[o][cycle%RING] = 1'b0;
    end
    for (int o = NUM_LANES; o < NUM_OUT; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        up_crd[o-NUM_LANES][v] = rx_pulse[o][v][cycle%RING];
        rx_pulse[o][v][cycle%RING] = 1'b0;
      end
    end

    // New stimulus
    read_port_results();
    if (rate_mode && gen_on) rate_flows();
    if (contend_mode && gen_on) contend_flows();
    if ((share_mode || fair_mode) && gen_on) share_flows();
    if (fill_mode && gen_on) fill_flows();
    if (turn_mode && gen_on) turn_flows();
    if (named_mode && gen_on) named_flows();
    if (race_mode) race_script();
    drive_downlinks();
    drive_read_ports();
    for (int i = 0; i < PPL; i++) rp_offered[i] = rp_valid[i];
  endtask

  initial begin
    int drain_start;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", gen_cycles));
    void'($value$plusargs("up_min=%d", up_min));
    void'($value$plusargs("tx_min=%d", tx_min));
    void'($value$plusargs("dn_delay=%d", dn_delay));
    void'($value$plusargs("reset_at=%d", reset_at));
    rate_mode = $test$plusargs("rate");

    // Short packets run the rate flows with packets of that many cells
    void'($value$plusargs("short_len=%d", short_len));
    if (short_len > 0) begin
      rate_mode = 1'b1;
      rate_len  = short_len;
    end
    contend_mode = $test$plusargs("contend");
    share_mode = $test$plusargs("share");
    fair_mode = $test$plusargs("fair");
    turn_mode = $test$plusargs("turn");
    named_mode = $test$plusargs("named");
    race_mode = $test$plusargs("race");
    race_downlink = $test$plusargs("race_downlink");
    fill_mode = $test$plusargs("fill");
    directed  = rate_mode || race_mode || contend_mode || fill_mode || share_mode || fair_mode
        || turn_mode || named_mode;
    if (rate_mode || contend_mode || share_mode || fair_mode || turn_mode || named_mode) begin
      gen_cycles = RATE_WARMUP + RATE_WINDOW;
    end
    // Return downlink credits fast enough that both VCs keep a cell waiting
    if (fair_mode) dn_delay = 1;
    if (fill_mode) gen_cycles = 2 * FILL_HOLD;
    if (race_mode) gen_cycles = 300;
    void'($urandom(seed));
    $display("tb_leaf: leaf %0d, %0d ports, %0d planes, seed %0d, %s, %0d cycles", LEAF_ID, PPL,
             NPL, seed, rate_mode ? "rate" : race_mode ? "race" : contend_mode ? "contend" :
             fill_mode ? "fill" : share_mode ? "share" : fair_mode ? "fair" : turn_mode ? "turn" :
             named_mode ? "named" : "random", gen_cycles);

    // Pick loads and drain rates
    for (int i = 0; i < PPL; i++) rp_load[i] = directed ? 100 : 40 + $urandom_range(60);
    for (int d = 0; d < NPL; d++) dn_load[d] = directed ? 100 : 30 + $urandom_range(70);
    for (int o = 0; o < NUM_OUT; o++) rx_rate[o] = directed ? 100 : 30 + $urandom_range(70);
    // Return tx credit late at times, so named lanes also wait for credit
    if (named_mode) for (int o = 0; o < TX_LANES; o++) rx_rate[o] = 70;
    tx_reset();

    rp_valid  = '0;
    rp_cell   = '0;
    up_crd    = '0;
    dn_valid  = '0;
    dn_cell   = '0;
    tx_crd    = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Traffic
    while (cycle < gen_cycles) begin
      @(negedge clk);
      if (cycle == reset_at) reset_in_traffic();
      step();
      cycle++;
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d packets generated, %0d delivered, %0d errors", cycle, generated,
                 delivered, errors);
      end
    end

    // Drain
    gen_on = 1'b0;
    drain = 1'b1;
    drain_start = cycle;
    $display("cycle %0d: draining", cycle);
    while (!all_idle()) begin
      @(negedge clk);
      step();
      cycle++;
      if (cycle - drain_start > 20000) begin
        errors++;
        $fatal(1, "watchdog: fabric did not drain");
      end
    end
    repeat (20) begin
      @(negedge clk);
      step();
      cycle++;
    end

    // Check credits are back
    $display("cycle %0d: %0d packets delivered, checking credits", cycle, delivered);
    for (int k = 0; k < NPL; k++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        check(up_crd_avail[k][v] == FAB_CRD_W'(FAB_VC_MAX), $sformatf(
              "uplink %0d VC %0d credit %0d", k, v, up_crd_avail[k][v]));
        check(dn_occ[k][v] == 0, $sformatf(
              "downlink %0d VC %0d holds %0d credits", k, v, dn_occ[k][v]));
      end
    end
    for (int o = 0; o < NUM_LANES; o++) begin
      check(tx_out[o] == TX_LANE_CRD_INIT, $sformatf(
            "tx lane %0d: %0d of %0d credits back", o, tx_out[o], TX_LANE_CRD_INIT));
    end
    for (int p = 0; p < PPL; p++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        int given;
        given = tx_out[p*TX_LANES] + tx_out[p*TX_LANES+1];
        check(tx_crd_avail[p][v] == FAB_CRD_W'(given), $sformatf(
              "tx port %0d VC %0d credit %0d, %0d given", p, v, tx_crd_avail[p][v], given));
      end
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        check(!asm_open[o][v], $sformatf("output %0d VC %0d left open", o, v));
      end
    end
    check(delivered == generated && generated > 0, $sformatf(
          "%0d of %0d packets delivered", delivered, generated));

    // Every injected flag and link-down count crossed a fabric input buffer
    if (!directed) begin
      foreach (stamp_seen[k]) begin
        check(stamp_seen[k] > 0, $sformatf("no start cell with inj %0d link_gen %0d crossed a buffer",
                                           k >> LINK_GEN_W, k % (1 << LINK_GEN_W)));
      end
    end

    // Every downlink buffer was full at least once
    if (fill_mode) begin
      for (int d = 0; d < NPL; d++) begin
        $display("fill: downlink %0d held all %0d cells for %0d cycles", d, FAB_BUF_CELLS,
                 dn_full_seen[d]);
        check(dn_full_seen[d] > 0, $sformatf("downlink %0d never filled", d));
      end
    end

    // Report the rate of one VC per hop
    // Each input's share of one contended uplink must be fair
    if (contend_mode) begin
      int total;
      int inputs;
      total  = 0;
      inputs = (PPL < 4) ? PPL : 4;
      for (int i = 0; i < inputs; i++) total += contend_cells[i];
      for (int i = 0; i < inputs; i++) begin
        $display("contend: read port %0d sent %0d of %0d cells on uplink 0", i, contend_cells[i], total);
        check(contend_cells[i] * inputs * 10 >= total * 6, $sformatf(
              "read port %0d got %0d of %0d cells on a contended uplink", i, contend_cells[i], total));
      end
      check(total >= RATE_WINDOW * 95 / 100, $sformatf("contended uplink carried only %0d cells", total));
    end

    // Each of two VCs must get at least 40 percent of a saturated downlink
    if (share_mode) begin
      int total;
      total = share_cells[0] + share_cells[1];
      $display("share: downlink 0 sent %0d cells on VC 1 and %0d on VC 4", share_cells[0],
               share_cells[1]);
      for (int f = 0; f < 2; f++) begin
        check(share_cells[f] * 10 >= total * 4, $sformatf(
              "VC %0d got %0d of %0d downlink cells", f == 0 ? 1 : 4, share_cells[f], total));
      end
      check(total >= RATE_WINDOW * 95 / 100, $sformatf("shared downlink carried only %0d cells", total));
    end

    // When both VCs ask, the downlink must grant each close to half the time
    if (fair_mode) begin
      int total;
      total = fair_cells[0] + fair_cells[1];
      $display("fair: both VCs asked in %0d of %0d cycles, granted %0d to VC 1 and %0d to VC 4",
               fair_both_cycles, RATE_WINDOW, fair_cells[0], fair_cells[1]);
      check(fair_both_cycles * 2 >= RATE_WINDOW, $sformatf(
            "both VCs asked in only %0d of %0d cycles", fair_both_cycles, RATE_WINDOW));
      check(total == fair_both_cycles, $sformatf(
            "%0d cells left after %0d cycles in which both VCs asked", total, fair_both_cycles));
      for (int f = 0; f < 2; f++) begin
        check(fair_cells[f] * 100 >= total * 45, $sformatf(
              "VC %0d got %0d of %0d grants while both asked", f == 0 ? 1 : 4, fair_cells[f], total));
      end
    end

    // A named lane may stay idle only while the name passes to its owner
    if (named_mode) begin
      $display("named: %0d starts, %0d cycles with a named lane free and another read port waiting, %0d idle in a row at most",
               named_starts, named_wait_cycles, named_run_max);
      check(named_wait_cycles > 0, "no named lane was ever free while another read port waited");
      check(named_run_max <= NAMED_IDLE_MAX, $sformatf(
            "named lane idle for %0d cycles while another read port waited", named_run_max));
    end

    // Neither VC may be passed over more often than the downlink has other VCs
    if (turn_mode) begin
      int total;
      total = turn_cells[0] + turn_cells[1];
      for (int f = 0; f < 2; f++) begin
        $display("turn: VC %0d sent %0d of %0d cells, passed over at most %0d times in a row",
                 TURN_VCS[f], turn_cells[f], total, turn_passed_max[f]);
        check(turn_passed_max[f] <= TURN_PASS_MAX, $sformatf(
              "VC %0d passed over %0d times while waiting", TURN_VCS[f], turn_passed_max[f]));
        check(turn_cells[f] * 100 >= total * 45, $sformatf(
              "VC %0d got %0d of %0d cells", TURN_VCS[f], turn_cells[f], total));
        check(turn_sent[f].size() == 0, $sformatf(
              "VC %0d: %0d cells of downlink 0 not seen", TURN_VCS[f], turn_sent[f].size()));
      end
      check(total >= RATE_WINDOW * 95 / 100, $sformatf("downlink 0 carried only %0d cells", total));
    end

    if (rate_mode && short_len == 0) begin
      string names[3] = '{"read port to uplink", "read port to tx lanes", "downlink to tx lanes"};
      for (int f = 0; f < 3; f++) begin
        real rate;
        rate = real'(rate_cells[f]) / real'(RATE_WINDOW);
        $display("rate %s: %0.3f cells a cycle", names[f], rate);
        check(rate >= 0.99, $sformatf("%s below one cell a cycle", names[f]));
      end
    end

    // A VC sends a start only once its last start has left the fabric input buffer, so with a
    // credit loop of five cycles a stream of L-cell packets keeps at least L/5 cells a cycle
    // through the uplink into the spine buffer and through the downlink buffer. The tx lanes
    // have no such buffer and are only reported.
    if (short_len > 0) begin
      string names[3] = '{"read port to uplink", "read port to tx lanes", "downlink to tx lanes"};
      real bound;
      bound = (short_len < 5) ? real'(short_len) / 5.0 : 1.0;
      for (int f = 0; f < 3; f++) begin
        real rate;
        rate = real'(rate_cells[f]) / real'(RATE_WINDOW);
        $display("rate %s, %0d-cell packets: %0.3f cells a cycle (bound %0.3f)", names[f],
                 short_len, rate, bound);
        if (f != 1) check(rate >= bound - 0.01, $sformatf("%s below %0.3f cells a cycle", names[f],
                                                          bound));
      end
    end

    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, errors);

  // Stop a hung run
  initial begin
    #(10 * 400000);
    errors++;
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
