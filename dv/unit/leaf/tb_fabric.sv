// Leaf, spine and leaf fabric testbench

module tb_fabric;
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
  import tb_fab_pkg::*;

  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NPL = NUM_PLANES;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int NUM_OUT = NUM_PORTS * TX_LANES;
  localparam int RING = 16;
  localparam int RATE_WARMUP = 300;
  localparam int RATE_WINDOW = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Leaf ports, indexed by leaf
  logic [NUM_LEAVES-1:0][PPL-1:0] rp_valid;
  cell_t [NUM_LEAVES-1:0][PPL-1:0] rp_cell;
  logic [NUM_LEAVES-1:0][PPL-1:0] rp_rsp_valid;
  logic [NUM_LEAVES-1:0][PPL-1:0] rp_rsp_grant;
  // Status, crediting and acks that the read ports would use stay unread here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LEAVES-1:0][PPL-1:0][NUM_IVCS-1:0] rp_open;
  logic [NUM_LEAVES-1:0][PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] rp_crd;
  fab_start_t [NUM_LEAVES-1:0][PPL+NPL-1:0][NUM_IVCS-1:0] start_stat;
  logic [NUM_LEAVES-1:0][PPL-1:0] loc_ack_valid;
  ack_t [NUM_LEAVES-1:0][PPL-1:0] loc_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  bit rp_offered[NUM_LEAVES*PPL];
  logic [NUM_LEAVES-1:0][PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
  logic [NUM_LEAVES-1:0][NPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
  logic [NUM_LEAVES-1:0][NPL-1:0] up_valid;
  cell_t [NUM_LEAVES-1:0][NPL-1:0] up_cell;
  logic [NUM_LEAVES-1:0][NPL-1:0][NUM_IVCS-1:0] up_crd;
  logic [NUM_LEAVES-1:0][NPL-1:0] dn_valid;
  cell_t [NUM_LEAVES-1:0][NPL-1:0] dn_cell;
  logic [NUM_LEAVES-1:0][NPL-1:0][NUM_IVCS-1:0] dn_crd;
  logic [NUM_LEAVES-1:0][PPL-1:0][TX_LANES-1:0] tx_valid;
  cell_t [NUM_LEAVES-1:0][PPL-1:0][TX_LANES-1:0] tx_cell;
  logic [NUM_LEAVES-1:0][PPL-1:0][TX_LANES-1:0] tx_crd;

  // Spine ports, indexed by plane
  logic [NPL-1:0][NUM_LEAVES-1:0] sp_in_valid;
  cell_t [NPL-1:0][NUM_LEAVES-1:0] sp_in_cell;
  logic [NPL-1:0][NUM_LEAVES-1:0][NUM_IVCS-1:0] sp_in_crd;
  logic [NPL-1:0][NUM_LEAVES-1:0] sp_out_valid;
  cell_t [NPL-1:0][NUM_LEAVES-1:0] sp_out_cell;
  logic [NPL-1:0][NUM_LEAVES-1:0][NUM_IVCS-1:0] sp_out_crd;
  logic [NPL-1:0][NUM_LEAVES-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] sp_taken;

  for (genvar j = 0; j < NUM_LEAVES; j++) begin : g_leaf
    bpsw_leaf #(
        .LEAF_ID       (j),
        .PORTS_PER_LEAF(PORTS_PER_LEAF),
        .NUM_PLANES    (NUM_PLANES)
    ) u_leaf (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_rp_valid    (rp_valid[j]),
        .i_rp_cell     (rp_cell[j]),
        .o_rp_rsp_valid(rp_rsp_valid[j]),
        .o_rp_rsp_grant(rp_rsp_grant[j]),
        .o_rp_open     (rp_open[j]),
        .o_rp_crd      (rp_crd[j]),
        .o_start       (start_stat[j]),
        .o_loc_ack_valid(loc_ack_valid[j]),
        .o_loc_ack     (loc_ack[j]),
        .o_tx_crd_avail(tx_crd_avail[j]),
        .o_up_crd_avail(up_crd_avail[j]),
        .o_up_valid    (up_valid[j]),
        .o_up_cell     (up_cell[j]),
        .i_up_crd      (up_crd[j]),
        .i_dn_valid    (dn_valid[j]),
        .i_dn_cell     (dn_cell[j]),
        .o_dn_crd      (dn_crd[j]),
        .o_tx_valid    (tx_valid[j]),
        .o_tx_cell     (tx_cell[j]),
        .i_tx_crd      (tx_crd[j])
    );
  end

  for (genvar k = 0; k < NPL; k++) begin : g_spine
    bpsw_spine #(
        .PORTS_PER_LEAF(PORTS_PER_LEAF)
    ) u_spine (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(sp_in_valid[k]),
        .i_cell (sp_in_cell[k]),
        .o_crd  (sp_in_crd[k]),
        .o_valid(sp_out_valid[k]),
        .o_cell (sp_out_cell[k]),
        .i_crd  (sp_out_crd[k])
    );

    // Connect plane k of every leaf
    for (genvar j = 0; j < NUM_LEAVES; j++) begin : g_link
      assign sp_in_valid[k][j] = up_valid[j][k];
      assign sp_in_cell[k][j] = up_cell[j][k];
      assign up_crd[j][k] = sp_in_crd[k][j];
      assign dn_valid[j][k] = sp_out_valid[k][j];
      assign dn_cell[j][k] = sp_out_cell[k][j];
      assign sp_out_crd[k][j] = dn_crd[j][k];
      assign sp_taken[k][j] = u_spine.g_out[j].u_crd.taken_r;
    end
  end

  // Options
  int seed = 1;
  bit rate_mode = 0;
  bit share_mode = 0;
  bit directed = 0;
  bit tx_frozen = 0;
  int gen_cycles = 10000;
  int tx_min = 0;
  int short_len = 0;
  int rate_len = MAX_TLP_CELLS;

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

  // Read-port sources, indexed by global port
  int unsigned rp_id[NUM_PORTS][NUM_IVCS];
  int rp_idx[NUM_PORTS][NUM_IVCS];
  bit rp_off_valid[NUM_PORTS];
  int rp_off_v[NUM_PORTS];
  int rp_load[NUM_PORTS];

  // Tx lane receivers, indexed by global port and lane
  typedef struct {
    int avail;
    int v;
  } rx_ent_t;
  rx_ent_t rx_q[NUM_OUT][$];
  int rx_occ[NUM_OUT][NUM_IVCS];

  // Tx model: one credit count per lane for every VC, returned one a cycle as a cell leaves
  // the write pipeline. Random runs delay returns and sometimes hold them for a while.
  int tx_out[NUM_OUT];
  bit tx_pulse[NUM_OUT][RING];
  int rx_hold[NUM_OUT];
  int rx_rate[NUM_OUT];

  int rate_cells[2];
  int spine_in_cells[2];
  int spine_out_cells[2];
  localparam int SHARE_HOLD = 100;
  int share_cells[2];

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
    p.out_kind = 0;
    p.out_index = dst;
    pkts[id] = p;
    generated++;
    return id;
  endfunction

  function automatic int random_len(int v);
    if (v % NUM_CLASSES == int'(CLS_NP)) return 1 + $urandom_range(1);
    if ($urandom_range(3) == 0) return MAX_TLP_CELLS;
    return 1 + $urandom_range(MAX_TLP_CELLS - 1);
  endfunction

  // Check one cell seen on a tx lane
  task automatic receive(int o, cell_t c);
    int v;
    int unsigned id;
    int idx;
    pkt_t p;
    v   = int'(ivc_index(c.ivc));
    id  = c.data[31:0];
    idx = c.data[63:32];
    if (!pkts.exists(id)) begin
      fail($sformatf("lane %0d: unknown packet %0d", o, id));
      return;
    end
    if (done.exists(id)) begin
      fail($sformatf("lane %0d: packet %0d delivered twice", o, id));
      return;
    end
    p = pkts[id];
    if (c.sop) begin
      if (asm_open[o][v])
        fail($sformatf("lane %0d VC %0d: packet %0d starts inside %0d", o, v, id, asm_id[o][v]));
      if (p.out_index != o / TX_LANES)
        fail($sformatf("packet %0d for port %0d at lane %0d", id, p.out_index, o));
      asm_open[o][v] = 1'b1;
      asm_id[o][v]   = id;
      asm_idx[o][v]  = 0;
    end else if (!asm_open[o][v] || asm_id[o][v] != id) begin
      fail($sformatf(
           "lane %0d VC %0d: cell of packet %0d interleaved into %0d", o, v, id, asm_id[o][v]));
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
      if (c.sop && int'(p.sb.src_port) / PPL != int'(p.sb.dst_port) / PPL)
        stamp_seen[{e.sb.inj, e.sb.link_gen}]++;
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

  task automatic rx_arrive(int o, cell_t c);
    int v;
    rx_ent_t e;
    v = int'(ivc_index(c.ivc));
    rx_occ[o][v]++;
    if (tx_out[o] == 0) fail($sformatf("tx lane %0d VC %0d cell without credit", o, v));
    tx_out[o]--;
    e.avail = cycle + tx_min;
    e.v = v;
    rx_q[o].push_back(e);
  endtask

  task automatic rx_drain();
    for (int o = 0; o < NUM_OUT; o++) begin
      int ready[$];
      if (!drain && !directed) begin
        if (rx_hold[o] > 0) rx_hold[o]--;
        else if ($urandom_range(1999) == 0) rx_hold[o] = 20 + $urandom_range(400);
      end else begin
        rx_hold[o] = 0;
      end
      if (rx_hold[o] > 0 || tx_frozen) continue;
      if (!drain && $urandom_range(99) >= rx_rate[o]) continue;
      for (int k = 0; k < rx_q[o].size(); k++) begin
        if (rx_q[o][k].avail <= cycle) ready.push_back(k);
      end
      if (ready.size() != 0) begin
        int pick;
        int v;
        pick = ready[$urandom_range(ready.size()-1)];
        v = rx_q[o][pick].v;
        rx_q[o].delete(pick);
        rx_occ[o][v]--;
        tx_pulse[o][(cycle+1)%RING] = 1'b1;
      end
    end
  endtask

  task automatic tx_reset();
    for (int o = 0; o < NUM_OUT; o++) begin
      tx_out[o] = TX_LANE_CRD_INIT;
      for (int r = 0; r < RING; r++) tx_pulse[o][r] = 1'b0;
    end
  endtask

  function automatic int out_code(pkt_t p, int leaf);
    if (p.sb.dst_port / PPL == leaf) return p.sb.dst_port % PPL;
    return PPL + p.sb.plane;
  endfunction

  // Drive read ports of every leaf
  task automatic drive_read_ports();
    for (int g = 0; g < NUM_PORTS; g++) begin
      int cand[$];
      int j;
      int i;
      j = g / PPL;
      i = g % PPL;
      rp_valid[j][i] = 1'b0;
      rp_cell[j][i] = cell_t'(0);
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (rp_id[g][v] == 0 && gen_on && !directed && $urandom_range(99) < 8) begin
          rp_id[g][v] = new_packet(random_len(v), v, $urandom_range(NUM_PORTS - 1), g,
                                   $urandom_range(NPL - 1));
          rp_idx[g][v] = 0;
        end
        if (rp_id[g][v] != 0) cand.push_back(v);
      end

      // Offer a cell
      if (cand.size() != 0) begin
        int v;
        v = -1;
        if (rp_off_valid[g] && (directed || $urandom_range(99) < 70)) begin
          foreach (cand[k]) if (cand[k] == rp_off_v[g]) v = rp_off_v[g];
        end
        if (v < 0 && $urandom_range(99) < rp_load[g]) v = cand[$urandom_range(cand.size()-1)];
        if (v >= 0) begin
          rp_valid[j][i] = 1'b1;
          rp_cell[j][i] = make_cell(rp_id[g][v], rp_idx[g][v], pkts[rp_id[g][v]]);
          rp_off_v[g] = v;
        end
      end
      rp_offered[g] = rp_valid[j][i];
    end
  endtask

  // Apply the leaf's answer to the cell offered last cycle
  task automatic read_port_results();
    for (int g = 0; g < NUM_PORTS; g++) begin
      int j;
      int i;
      j = g / PPL;
      i = g % PPL;
      check(rp_rsp_valid[j][i] == rp_offered[g], $sformatf("read port %0d answer without a cell", g));
      if (rp_rsp_valid[j][i] && rp_rsp_grant[j][i]) begin
        int v;
        v = rp_off_v[g];
        rp_idx[g][v]++;
        if (rp_idx[g][v] == pkts[rp_id[g][v]].len) rp_id[g][v] = 0;
        rp_off_valid[g] = 1'b0;
      end else begin
        rp_off_valid[g] = rp_rsp_valid[j][i];
      end
    end
  endtask

  // Two single-VC flows across the planes
  task automatic rate_flows();
    if (rp_id[0][0] == 0) begin
      rp_id[0][0]  = new_packet(rate_len, 0, PPL, 0, 0);
      rp_idx[0][0] = 0;
    end
    if (rp_id[2*PPL+1][5] == 0) begin
      rp_id[2*PPL+1][5]  = new_packet(rate_len, 5, 3 * PPL + 1, 2 * PPL + 1, NPL - 1);
      rp_idx[2*PPL+1][5] = 0;
    end
  endtask

  // Share: read ports 0 and 1 of leaf 0 send VC 1 and VC 4 to ports 0 and 1 of leaf 1
  // over plane 0, without pause. The tx ports grant nothing at first, so every buffer on
  // the way fills with both VCs before the two share the plane.
  task automatic share_flows();
    if (cycle == 0) tx_frozen = 1'b1;
    if (cycle == SHARE_HOLD) tx_frozen = 1'b0;
    if (rp_id[0][1] == 0) begin
      rp_id[0][1]  = new_packet(MAX_TLP_CELLS, 1, PPL, 0, 0);
      rp_idx[0][1] = 0;
    end
    if (rp_id[1][4] == 0) begin
      rp_id[1][4]  = new_packet(MAX_TLP_CELLS, 4, PPL + 1, 1, 0);
      rp_idx[1][4] = 0;
    end
  endtask

  // Show what is left when the drain hangs
  task automatic dump_stuck();
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        if (rp_id[g][v] != 0) begin
          pkt_t p;
          p = pkts[rp_id[g][v]];
          $display(
              "stuck: port %0d VC %0d packet %0d cell %0d of %0d to port %0d plane %0d",
              g, v, rp_id[g][v], rp_idx[g][v], p.len, p.sb.dst_port, p.sb.plane);
        end
      end
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      if (rx_q[o].size() != 0) $display("stuck: lane %0d holds %0d cells", o, rx_q[o].size());
    end
    for (int j = 0; j < NUM_LEAVES; j++)
      for (int v = 1; v < NUM_IVCS; v += 3) begin
        for (int k = 0; k < NPL; k++)
        $display(
            "stuck: leaf %0d uplink %0d VC %0d avail %0d, spine taken %0d",
            j,
            k,
            v,
            up_crd_avail[j][k][v],
            sp_taken[k][j][v]
        );
        for (int p = 0; p < PPL; p++)
        $display(
            "stuck: leaf %0d tx %0d VC %0d avail %0d out %0d %0d",
            j,
            p,
            v,
            tx_crd_avail[j][p][v],
            tx_out[(j*PPL+p)*2],
            tx_out[(j*PPL+p)*2+1]
        );
      end
    $display("stuck: leaf0 held %b open %b", g_leaf[0].u_leaf.held_r, g_leaf[0].u_leaf.open_r);
    $display("stuck: leaf1 held %b open %b", g_leaf[1].u_leaf.held_r, g_leaf[1].u_leaf.open_r);
    $display("stuck: leaf2 held %b open %b", g_leaf[2].u_leaf.held_r, g_leaf[2].u_leaf.open_r);
    $display("stuck: leaf3 held %b open %b", g_leaf[3].u_leaf.held_r, g_leaf[3].u_leaf.open_r);
    for (int k = 0; k < NPL; k++) $display("stuck: spine %0d", k);
    $display("stuck: spine0 held %b open %b", g_spine[0].u_spine.held_r, g_spine[0].u_spine.open_r);
    $display("stuck: spine1 held %b open %b", g_spine[1].u_spine.held_r, g_spine[1].u_spine.open_r);
  endtask

  function automatic bit all_idle();
    if (delivered != generated) return 0;
    for (int g = 0; g < NUM_PORTS; g++)
    for (int v = 0; v < NUM_IVCS; v++) if (rp_id[g][v] != 0) return 0;
    for (int o = 0; o < NUM_OUT; o++) if (rx_q[o].size() != 0) return 0;
    return 1;
  endfunction

  task automatic step();
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[g/PPL][g%PPL][l]) begin
          receive(g * TX_LANES + l, tx_cell[g/PPL][g%PPL][l]);
          rx_arrive(g * TX_LANES + l, tx_cell[g/PPL][g%PPL][l]);
          if (rate_mode && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
            if (g == PPL && ivc_index(tx_cell[g/PPL][g%PPL][l].ivc) == 0) rate_cells[0]++;
            if (g == 3 * PPL + 1 && ivc_index(tx_cell[g/PPL][g%PPL][l].ivc) == 5) rate_cells[1]++;
          end
          if (share_mode && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
            if (g == PPL && ivc_index(tx_cell[g/PPL][g%PPL][l].ivc) == 1) share_cells[0]++;
            if (g == PPL + 1 && ivc_index(tx_cell[g/PPL][g%PPL][l].ivc) == 4) share_cells[1]++;
          end
        end
      end
    end

    // Count the rate flows into and out of their spines
    if (rate_mode && cycle >= RATE_WARMUP && cycle < RATE_WARMUP + RATE_WINDOW) begin
      if (sp_in_valid[0][0] && ivc_index(sp_in_cell[0][0].ivc) == 0) spine_in_cells[0]++;
      if (sp_out_valid[0][1] && ivc_index(sp_out_cell[0][1].ivc) == 0) spine_out_cells[0]++;
      if (sp_in_valid[NPL-1][2] && ivc_index(sp_in_cell[NPL-1][2].ivc) == 5) spine_in_cells[1]++;
      if (sp_out_valid[NPL-1][3] && ivc_index(sp_out_cell[NPL-1][3].ivc) == 5) spine_out_cells[1]++;
    end

    rx_drain();
    for (int o = 0; o < NUM_OUT; o++) begin
      tx_crd[o/(PPL*TX_LANES)][(o/TX_LANES)%PPL][o%TX_LANES] = tx_pulse[o][cycle%RING];
      if (tx_pulse[o][cycle%RING]) tx_out[o]++;
      tx_pulse[o][cycle%RING] = 1'b0;
    end

    read_port_results();
    if (rate_mode && gen_on) rate_flows();
    if (share_mode && gen_on) share_flows();
    drive_read_ports();
  endtask

  initial begin
    int drain_start;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", gen_cycles));
    void'($value$plusargs("tx_min=%d", tx_min));
    rate_mode = $test$plusargs("rate");

    // Short packets run the rate flows with packets of that many cells
    void'($value$plusargs("short_len=%d", short_len));
    if (short_len > 0) begin
      rate_mode = 1'b1;
      rate_len  = short_len;
    end
    share_mode = $test$plusargs("share");
    directed = rate_mode || share_mode;
    if (directed) gen_cycles = RATE_WARMUP + RATE_WINDOW;
    void'($urandom(seed));
    $display("tb_fabric: %0d ports a leaf, %0d planes, seed %0d, %s, %0d cycles", PPL, NPL, seed,
             rate_mode ? "rate" : share_mode ? "share" : "random", gen_cycles);

    for (int g = 0; g < NUM_PORTS; g++) rp_load[g] = directed ? 100 : 40 + $urandom_range(60);
    for (int o = 0; o < NUM_OUT; o++) rx_rate[o] = directed ? 100 : 40 + $urandom_range(60);
    tx_reset();

    rp_valid  = '0;
    rp_cell   = '0;
    tx_crd    = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (cycle < gen_cycles) begin
      @(negedge clk);
      step();
      cycle++;
      if (cycle % 2000 == 0) begin
        $display("cycle %0d: %0d packets generated, %0d delivered, %0d errors", cycle, generated,
                 delivered, errors);
      end
    end

    gen_on = 1'b0;
    drain = 1'b1;
    drain_start = cycle;
    $display("cycle %0d: draining", cycle);
    while (!all_idle()) begin
      @(negedge clk);
      step();
      cycle++;
      if (cycle - drain_start > 20000) begin
        dump_stuck();
        errors++;
        $fatal(1, "watchdog: fabric did not drain");
      end
    end
    repeat (20) begin
      @(negedge clk);
      step();
      cycle++;
    end

    // Check credits are back on every hop
    $display("cycle %0d: %0d packets delivered, checking credits", cycle, delivered);
    for (int j = 0; j < NUM_LEAVES; j++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        for (int k = 0; k < NPL; k++) begin
          check(up_crd_avail[j][k][v] == FAB_CRD_W'(FAB_VC_MAX), $sformatf(
                "leaf %0d uplink %0d VC %0d credit %0d", j, k, v, up_crd_avail[j][k][v]));
          check(sp_taken[k][j][v] == '0, $sformatf(
                "spine %0d output %0d VC %0d holds %0d", k, j, v, sp_taken[k][j][v]));
        end
        for (int p = 0; p < PPL; p++) begin
          int given;
          given = tx_out[(j*PPL+p)*TX_LANES] + tx_out[(j*PPL+p)*TX_LANES+1];
          check(tx_crd_avail[j][p][v] == FAB_CRD_W'(given), $sformatf(
                "leaf %0d tx port %0d VC %0d credit %0d, %0d given",
                j,
                p,
                v,
                tx_crd_avail[j][p][v],
                given
                ));
        end
      end
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      check(tx_out[o] == TX_LANE_CRD_INIT, $sformatf(
            "tx lane %0d: %0d of %0d credits back", o, tx_out[o], TX_LANE_CRD_INIT));
      for (int v = 0; v < NUM_IVCS; v++) begin
        check(!asm_open[o][v], $sformatf("lane %0d VC %0d left open", o, v));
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

    // Each of two VCs must get at least 40 percent of the shared plane
    if (share_mode) begin
      int total;
      total = share_cells[0] + share_cells[1];
      $display("share: plane 0 delivered %0d cells on VC 1 and %0d on VC 4", share_cells[0],
               share_cells[1]);
      for (int f = 0; f < 2; f++) begin
        check(share_cells[f] * 10 >= total * 4, $sformatf(
              "VC %0d got %0d of %0d cells", f == 0 ? 1 : 4, share_cells[f], total));
      end
      check(total >= RATE_WINDOW * 95 / 100, $sformatf("shared plane carried only %0d cells", total));
    end

    if (rate_mode && short_len == 0) begin
      for (int f = 0; f < 2; f++) begin
        real rate;
        rate = real'(rate_cells[f]) / real'(RATE_WINDOW);
        $display("rate leaf to spine to leaf, flow %0d: %0.3f cells a cycle", f, rate);
        check(rate >= 0.99, $sformatf("flow %0d below one cell a cycle", f));
      end
    end

    // Every hop has a credit loop of at most five cycles and a buffer that holds one start
    // cell per VC, so a stream of L-cell packets of one VC keeps at least L/5 cells a cycle
    // into the spine input buffer, out of it into the downlink, and on to the tx lanes.
    if (short_len > 0) begin
      real bound;
      bound = (short_len < 5) ? real'(short_len) / 5.0 : 1.0;
      for (int f = 0; f < 2; f++) begin
        real   rate [3];
        string names[3] = '{"into spine", "out of spine", "to tx lanes"};
        rate[0] = real'(spine_in_cells[f]) / real'(RATE_WINDOW);
        rate[1] = real'(spine_out_cells[f]) / real'(RATE_WINDOW);
        rate[2] = real'(rate_cells[f]) / real'(RATE_WINDOW);
        for (int h = 0; h < 3; h++) begin
          $display("rate flow %0d %s, %0d-cell packets: %0.3f cells a cycle (bound %0.3f)", f,
                   names[h], short_len, rate[h], bound);
          check(rate[h] >= bound - 0.01, $sformatf(
                "flow %0d %s below %0.3f cells a cycle", f, names[h], bound));
        end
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
