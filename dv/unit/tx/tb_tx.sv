// Egress port testbench

module tb_tx #(
    parameter int PORTS_PER_LEAF = 8
);
  import bpsw_pkg::*;

  localparam int PORT_ID = 5;
  localparam int MAX_CYCLES = 400_000;
  localparam int STALL_LIMIT = 20_000;
  localparam int DRAIN_DEPTH = 2;
  // Leaf pipeline from the lane allocation to the tx input, and the tx port's local index
  localparam int LEAF_DELAY = 2;
  localparam int LOCAL = PORT_ID % PORTS_PER_LEAF;
  // Egress credit pool of the specification: NP allotment, P and Cpl reserve, shared remainder
  localparam int POOL_NP = 8;
  localparam int POOL_RESERVE = 4;
  localparam int POOL_SHARED = 32;

  // One generated TLP
  class Tlp;
    int id;
    int vc;
    cls_e cls;
    bit has_data;
    bit ro;
    bit is_read;
    bit [15:0] req_id;
    bit [7:0] tag;
    int payload_dw;
    int data_credits;
    bit cfg_t0;
    bit ack_req;
    ack_tag_t ack_tag;
    bit [PLANE_W-1:0] plane;
    bit [PORT_W-1:0] src_port;
    bit inj;
    bit [LINK_GEN_W-1:0] link_gen;
    bit nullify;
    bit mps_bad;
    logic [CELL_W-1:0] cells[$];
    logic [CELL_W-1:0] expect_cells[$];
    int end_dws;
    longint arrival;
    longint sent;
    bit arrived;
    bit delivered;
    bit dropped;
    bit maybe_dropped;
    bit reset_lost;
    int leaf;
    int granted;
    bit left;
    longint in_first;
    longint in_last;
  endclass

  // Cell waiting in the leaf pipeline
  typedef struct {
    longint due;
    cell_t word;
    int id;
  } flight_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  port_cfg_t cfg;
  logic [TX_LANES-1:0] lane_valid;
  cell_t [TX_LANES-1:0] lane_cell;
  logic [TX_LANES-1:0] crd;
  logic [NUM_LEAVES-1:0] ecr_valid;
  ecr_req_t [NUM_LEAVES-1:0] ecr;
  logic ecg_valid;
  ecr_grant_t ecg;
  logic ack_valid;
  ack_t ack;
  logic tx_valid;
  logic tx_sop;
  logic tx_eop;
  logic tx_nullify;
  logic [CELL_W-1:0] tx_data;
  logic [DW_CNT_W-1:0] tx_dw_cnt;
  logic tx_ready;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] pc_hdr;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] pc_data;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] pc_hdr_inf;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] pc_data_inf;
  logic link_up;
  logic drain_ready;
  logic err_valid;
  err_ev_t err;

  bpsw_tx #(
      .PORT_ID       (PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_valid      (lane_valid),
      .i_cell       (lane_cell),
      .o_crd        (crd),
      .i_ecr_valid  (ecr_valid),
      .i_ecr        (ecr),
      .o_ecg_valid  (ecg_valid),
      .o_ecg        (ecg),
      .o_ack_valid  (ack_valid),
      .o_ack        (ack),
      .o_tx_valid   (tx_valid),
      .o_tx_sop     (tx_sop),
      .o_tx_eop     (tx_eop),
      .o_tx_nullify (tx_nullify),
      .o_tx_data    (tx_data),
      .o_tx_dw_cnt  (tx_dw_cnt),
      .i_tx_ready   (tx_ready),
      .i_pc_hdr     (pc_hdr),
      .i_pc_data    (pc_data),
      .i_pc_hdr_inf (pc_hdr_inf),
      .i_pc_data_inf(pc_data_inf),
      .i_link_up    (link_up),
      .i_drain_ready(drain_ready),
      .o_err_valid  (err_valid),
      .o_err        (err)
  );

  always #1 clk = ~clk;

  // Test state
  string test_name;
  int seed;
  int num_tlps;
  longint cycle;
  longint last_progress;
  int passed;
  int failed;
  Tlp tlps[$];
  int pending[NUM_IVCS][$];

  // Granted TLPs on their way through the read port and the fabric
  int fabric_delay;
  int fabric_id[NUM_IVCS][$];
  longint fabric_due[NUM_IVCS][$];
  int lane_tlp[TX_LANES][NUM_IVCS];
  int lane_pos[TX_LANES][NUM_IVCS];
  int lane_crd[TX_LANES];
  flight_t flight[TX_LANES][$];

  // Plane selection model of each source leaf: balance, outstanding request, idle time, and
  // the TLPs that wait for credit
  int waiting[NUM_LEAVES][NUM_IVCS][$];
  int balance[NUM_LEAVES][NUM_IVCS];
  int balance_tlps[NUM_LEAVES][NUM_IVCS];
  int asked[NUM_LEAVES][NUM_IVCS];
  int asked_tlps[NUM_LEAVES][NUM_IVCS];
  bit recalled[NUM_LEAVES][NUM_IVCS];
  int idle_for[NUM_LEAVES][NUM_IVCS];
  int grant_order[NUM_IVCS][$];
  longint asked_at[NUM_LEAVES][NUM_IVCS];
  // A remote leaf asks again only a round trip after its grant
  int ask_gap;
  bit pair_ask;
  int pair_ask_vc;
  longint ask_from[NUM_LEAVES][NUM_IVCS];
  longint fastest_grant;
  int leaf_mask;
  bit ecr_auto;
  longint grants_seen;
  longint recalls_seen;
  longint beyond_grants;
  longint grant_wait_most[NUM_IVCS];
  int grant_tlps_most[NUM_IVCS];
  // TLPs spent from balances that have not yet left staging, and the check of the lender's count
  int spent_tlps[NUM_IVCS];
  bit budget_check;
  longint budget_event;
  longint budget_checks;
  longint requests_sent;
  longint releases_sent;
  longint credit_wait[NUM_IVCS];
  ecr_req_t probe_req[$];
  int probe_leaf[$];
  int arrived_order[NUM_VCS][$];
  Tlp ack_expect[$];
  int idle_pct;
  int fixed_len;
  int driven_now;
  int both_lanes[NUM_IVCS];
  int pair_class;
  int pair_hold;
  int cut_pct;
  int cut_count;
  longint ready_cycles;
  longint beats;
  longint vc_dws[NUM_VCS];
  longint vc_tlps[NUM_VCS];

  // Partner model
  typedef enum {
    FC_NORMAL,
    FC_HOLD,
    FC_INF
  } fc_mode_e;
  fc_mode_e fc_mode[NUM_IVCS];
  int win_hdr[NUM_IVCS];
  int win_data[NUM_IVCS];
  int limit_hdr[NUM_IVCS];
  int limit_data[NUM_IVCS];
  int used_hdr[NUM_IVCS];
  int used_data[NUM_IVCS];
  int ret_ivc[$];
  int ret_data[$];
  longint ret_time[$];
  int ready_pct;
  int ready_force;
  longint ret_last[NUM_IVCS];

  // Credit stop of the cover check: the class, the stop cycle, the lent cells and the cover that
  // the design held at the stop, and what was granted and given back after it
  int stop_class;
  int stop_also;
  bit stop_armed;
  bit stop_done;
  longint stop_at;
  int give_log[NUM_IVCS][4];
  int stop_held;
  int stop_granted;
  int stop_given;
  int stop_left;

  // Receiver
  Tlp rx_tlp;
  int rx_pos;
  int delivered_count;
  int dropped_count;
  bit draining;
  bit contained;
  int staged[NUM_IVCS];
  longint drain_start;

  // Drain queue of the error block
  int drain_count;
  int drain_pop_pct;
  int drain_pop_base;
  longint drain_stall_until;
  longint drain_full_cycles;
  int np_reports;

  // Scenario counts, read from the design for coverage only
  int flushed_nps;
  int cut_nps;
  longint held_cycles;
  longint both_banks;
  longint crd_withheld;
  longint two_starts;
  longint two_starts_one_class;
  int ackq_peak;
  always @(posedge clk) begin
    if (u_dut.wr_start == 2'b11) two_starts++;
    if (u_dut.wr_start == 2'b11 && u_dut.wr_ivc[0] == u_dut.wr_ivc[1]) two_starts_one_class++;
    if (rst_n && int'(u_dut.u_ackq.count_r) > ackq_peak) ackq_peak = int'(u_dut.u_ackq.count_r);
    if (u_dut.lost_np) flushed_nps++;
    if (u_dut.lost_np && !u_dut.out_sop) cut_nps++;
    if (link_up && u_dut.flush_r) held_cycles++;
    if (u_dut.wr_valid == 2'b11) both_banks++;
    if (|(u_dut.owed_r)) crd_withheld++;
  end

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  function automatic int ivc_of(int vc, cls_e cls);
    return vc * NUM_CLASSES + int'(cls);
  endfunction

  // Build the cells of a TLP from its header and payload
  function automatic void pack_tlp(Tlp t, logic [31:0] hdr[4], int truncate_to);
    logic [31:0] stream[$];
    int total;
    int ncells;
    for (int i = 0; i < 4; i++) stream.push_back(hdr[i]);
    for (int i = 0; i < t.payload_dw; i++) stream.push_back($urandom);
    if (hdr[0][15]) stream.push_back($urandom);
    total = stream.size();
    ncells = (total + CELL_DWS - 1) / CELL_DWS;
    t.end_dws = total - (ncells - 1) * CELL_DWS;
    for (int c = 0; c < ncells; c++) begin
      logic [CELL_W-1:0] word;
      word = '0;
      for (int d = 0; d < CELL_DWS; d++) begin
        if (c * CELL_DWS + d < total) word[32*d+:32] = stream[c*CELL_DWS+d];
      end
      t.cells.push_back(word);
    end
    if (truncate_to > 0 && truncate_to < ncells) begin
      while (t.cells.size() > truncate_to) void'(t.cells.pop_back());
      t.nullify = 1'b1;
    end
    foreach (t.cells[i]) t.expect_cells.push_back(t.cells[i]);
    if (t.cfg_t0 && hdr[0][28:24] == TYP_CFG1) t.expect_cells[0][24] = 1'b0;
  endfunction

  // Choose the source leaf of a new TLP among those enabled
  function automatic int pick_leaf();
    int s;
    do s = int'($urandom % NUM_LEAVES); while (!leaf_mask[s]);
    return s;
  endfunction

  // Make one TLP of a class
  function automatic Tlp make_tlp(int vc, cls_e cls, int max_dw);
    Tlp t;
    logic [31:0] hdr[4];
    int kind;
    int len;
    bit td;
    t = new();
    t.id = tlps.size();
    t.leaf = pick_leaf();
    t.vc = vc;
    t.cls = cls;
    t.ro = ($urandom % 4) == 0;
    td = ($urandom % 8) == 0;
    t.req_id = 16'($urandom % 4);
    t.tag = 8'($urandom % 4);
    t.src_port = PORT_W'($urandom);
    // Vary the ingress link-down count without drawing from the random stream
    t.link_gen = LINK_GEN_W'(t.id * 3 + 1);
    t.plane = PLANE_W'($urandom);
    t.ack_req = ($urandom % 4) != 0;
    t.ack_tag = ack_tag_t'($urandom);
    hdr = '{default: '0};
    len = 0;
    case (cls)
      CLS_P: begin
        len = 1 + int'($urandom % max_dw);
        if ($urandom % 3 == 0) len = max_dw;
        if (fixed_len != 0) len = fixed_len;
        hdr[0] = {FMT_4DW_DATA, TYP_MEM, 24'h0};
        t.has_data = 1'b1;
      end
      CLS_NP: begin
        kind = int'($urandom % 4);
        if (kind == 0) begin
          hdr[0] = {FMT_3DW, TYP_CFG1, 24'h0};
          t.cfg_t0 = $urandom % 2;
          t.is_read = 1'b1;
          len = 1;
        end else if (kind == 1) begin
          hdr[0] = {FMT_3DW_DATA, TYP_CFG1, 24'h0};
          t.cfg_t0 = $urandom % 2;
          t.has_data = 1'b1;
          len = 1;
        end else if (kind == 2) begin
          hdr[0] = {FMT_4DW_DATA, TYP_FETCH_ADD, 24'h0};
          t.has_data = 1'b1;
          len = 1 + int'($urandom % 8);
        end else begin
          hdr[0] = {FMT_4DW, TYP_MEM, 24'h0};
          t.is_read = 1'b1;
          len = 1 + int'($urandom % 1024);
        end
      end
      default: begin
        if ($urandom % 3 == 0) begin
          hdr[0] = {FMT_3DW, TYP_CPL, 24'h0};
          len = 1;
        end else begin
          hdr[0] = {FMT_3DW_DATA, TYP_CPL, 24'h0};
          len = 1 + int'($urandom % max_dw);
          t.has_data = 1'b1;
        end
      end
    endcase
    hdr[0][9:0] = 10'(len);
    hdr[0][13] = t.ro;
    hdr[0][15] = td;
    hdr[1] = {t.req_id, t.tag, 8'hff};
    hdr[2] = $urandom;
    if (cls == CLS_CPL) hdr[2] = {t.req_id, t.tag, 8'h00};
    // The request address, or the unused fourth DW, carries the TLP number
    hdr[3] = {t.id[29:0], 2'b00};
    t.payload_dw = t.has_data ? len : 0;
    t.data_credits = (t.payload_dw + 3) / 4;
    if (cut_pct != 0 && $urandom % 100 < cut_pct && t.has_data && len > 8) begin
      int cells;
      cells = (4 + int'(td) + len + CELL_DWS - 1) / CELL_DWS;
      pack_tlp(t, hdr, 1 + int'($urandom % (cells - 1)));
      cut_count++;
    end else begin
      pack_tlp(t, hdr, ($urandom % 40 == 0 && fixed_len == 0) ? 1 + int'($urandom % 3) : 0);
    end
    if ($urandom % 40 == 0 && fixed_len == 0) t.nullify = 1'b1;
    t.mps_bad = t.payload_dw > (32 << (cfg.mps > 2 ? 2 : cfg.mps));
    tlps.push_back(t);
    return t;
  endfunction

  function automatic int mod_gap(int limit, int used, int need, int width);
    return (limit - used - need) & ((1 << width) - 1);
  endfunction

  // Cells of a TLP by its header, the rule the leaf spends egress credit by
  function automatic int header_cells(Tlp t);
    logic [31:0] dw0;
    int total;
    dw0   = t.cells[0][31:0];
    total = 4 + int'(dw0[15]);
    if (dw0[30]) total += dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
    return (total + CELL_DWS - 1) / CELL_DWS;
  endfunction

  function automatic int ask_min(int c);
    return c % NUM_CLASSES == int'(CLS_NP) ? ECR_ASK_MIN_NP : ECR_ASK_MIN;
  endfunction

  // Queue a TLP at its source leaf, where it waits for egress credit
  function automatic void queue_tlp(Tlp t);
    waiting[t.leaf][ivc_of(t.vc, t.cls)].push_back(t.id);
  endfunction

  function automatic int queued_count(int c);
    int n;
    n = pending[c].size() + fabric_id[c].size();
    for (int s = 0; s < NUM_LEAVES; s++) n += waiting[s][c].size();
    return n;
  endfunction

  // TLPs of a class that the leaves may still start from their balances or have started and that
  // have not left staging, by the bench's count
  function automatic int budget_tlps(int c);
    int n;
    n = spent_tlps[c];
    for (int s = 0; s < NUM_LEAVES; s++) n += balance_tlps[s][c];
    return n;
  endfunction

  // A P or Cpl class lent beyond its partner's credit, by the bench's counts: more TLPs than
  // headers, or more than two data credits a cell and 32 a TLP
  function automatic bit beyond_credit(int c);
    if (c % NUM_CLASSES == int'(CLS_NP) || fc_mode[c] == FC_INF) return 1'b0;
    return budget_tlps(c) > limit_hdr[c] - used_hdr[c] ||
        (2 * lent_cells(c) > limit_data[c] - used_data[c] &&
         32 * budget_tlps(c) > limit_data[c] - used_data[c]);
  endfunction

  // Cells of the remainder beyond their reserves that the classes that may stay keep, with a grant
  // of the given cells to class c lent beyond its credit. A Cpl class waits behind the P of its
  // VC, so it may stay while that P class may. The lent cells are the bench's count, or the
  // lender's where the bench does not follow every dropped TLP (lender_cells).
  function automatic int stay_cells(int c, int cells, bit lender_cells = 1'b0);
    int n;
    n = 0;
    for (int d = 0; d < NUM_IVCS; d++) begin
      int p;
      int lent;
      p = (d / NUM_CLASSES) * NUM_CLASSES + int'(CLS_P);
      if (d % NUM_CLASSES == int'(CLS_NP)) continue;
      if (!(d == c || beyond_credit(d) || (d % NUM_CLASSES == int'(CLS_CPL) &&
            (beyond_credit(p) || p == c))))
        continue;
      lent = (lender_cells ? int'(u_dut.u_ecr.held_r[d]) : lent_cells(d)) + (d == c ? cells : 0);
      if (lent > POOL_RESERVE) n += lent - POOL_RESERVE;
    end
    return n;
  endfunction

  // Mark a spent TLP as gone from staging, once
  function automatic void tlp_left(Tlp t);
    if (t.granted == 0 || t.left) return;
    t.left = 1'b1;
    spent_tlps[ivc_of(t.vc, t.cls)]--;
  endfunction

  // Ask for one TLP, or two that fit one ask, and one TLP more for each cell added to reach the
  // least ask, as plane selection does
  function automatic void ask_size(int s, int c, output int cells, output int count);
    cells = header_cells(tlps[waiting[s][c][0]]);
    count = 1;
    if (pair_ask && (pair_ask_vc < 0 || c / NUM_CLASSES == pair_ask_vc) &&
        c % NUM_CLASSES != int'(CLS_NP) && waiting[s][c].size() > 1 &&
        cells + header_cells(
            tlps[waiting[s][c][1]]
        ) <= ECR_ASK_MAX) begin
      cells += header_cells(tlps[waiting[s][c][1]]);
      count = 2;
    end
    if (cells < ask_min(c)) begin
      count += ask_min(c) - cells;
      cells = ask_min(c);
    end
  endfunction

  // Take a grant or a recall
  task automatic take_grant();
    int s;
    int c;
    if (ecg.recall) begin
      check(ecg.cells == '0 && ecg.tlps == '0, "a recall carries no cells and no TLPs");
      recalls_seen++;
      for (int l = 0; l < NUM_LEAVES; l++) begin
        for (int k = 0; k < NUM_IVCS; k++) if (balance[l][k] != 0) recalled[l][k] = 1'b1;
      end
      return;
    end
    s = int'(ecg.leaf);
    c = int'(ecg.ivc);
    grants_seen++;
    if (grant_order[c].size() == 0)
      check(1'b0, $sformatf("grant to leaf %0d class %0d unasked", s, c));
    else begin
      int first;
      first = grant_order[c].pop_front();
      check(first == s, $sformatf("class %0d granted to leaf %0d before leaf %0d", c, s, first));
    end
    check(int'(ecg.cells) == asked[s][c], $sformatf(
          "grant of %0d cells to leaf %0d class %0d, asked %0d", ecg.cells, s, c, asked[s][c]));
    check(ecg.tlps != '0 && int'(ecg.tlps) <= asked_tlps[s][c], $sformatf(
          "grant of %0d TLPs to leaf %0d class %0d, asked %0d", ecg.tlps, s, c, asked_tlps[s][c]));
    // Count the grants beyond the partner's headers, by the bench's count. The bound on what they
    // may keep is checked once the link is quiet (budget_compare), where the bench's count of lent
    // cells no longer lags the lender's.
    if (budget_check && c % NUM_CLASSES != int'(CLS_NP) && fc_mode[c] != FC_INF &&
        budget_tlps(c) + int'(ecg.tlps) > limit_hdr[c] - used_hdr[c])
      beyond_grants++;
    balance[s][c] += int'(ecg.cells);
    balance_tlps[s][c] += int'(ecg.tlps);
    if (stop_done && c == stop_class && cycle > stop_at) stop_granted += int'(ecg.cells);
    if (int'(ecg.tlps) > grant_tlps_most[c]) grant_tlps_most[c] = int'(ecg.tlps);
    asked[s][c] = 0;
    asked_tlps[s][c] = 0;
    ask_from[s][c] = cycle + longint'(ask_gap);
    // The grant was on o_ecg in the cycle before this one
    if (cycle - 1 - asked_at[s][c] < fastest_grant) fastest_grant = cycle - 1 - asked_at[s][c];
    if (cycle - 1 - asked_at[s][c] > grant_wait_most[c])
      grant_wait_most[c] = cycle - 1 - asked_at[s][c];
  endtask

  // Take grants, spend balances on waiting TLPs, and send one request or release a leaf a cycle
  task automatic ecr_model();
    for (int c = 0; c < NUM_IVCS; c++) give_log[c][cycle%4] = 0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      while (fabric_id[c].size() != 0 && fabric_due[c][0] <= cycle) begin
        pending[c].push_back(fabric_id[c].pop_front());
        void'(fabric_due[c].pop_front());
      end
    end
    if (ecg_valid) begin
      take_grant();
      budget_event = cycle;
    end
    for (int s = 0; s < NUM_LEAVES; s++) begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (waiting[s][c].size() != 0) begin
          Tlp t;
          idle_for[s][c] = 0;
          t = tlps[waiting[s][c][0]];
          // Spend one TLP of the balance's count and the cells of the TLP by its header
          if (balance[s][c] >= header_cells(t) && balance_tlps[s][c] != 0) begin
            balance[s][c] -= header_cells(t);
            balance_tlps[s][c]--;
            spent_tlps[c]++;
            if (balance[s][c] == 0) recalled[s][c] = 1'b0;
            t.granted = header_cells(t);
            if (fabric_delay == 0) begin
              pending[c].push_back(waiting[s][c].pop_front());
            end else begin
              fabric_id[c].push_back(waiting[s][c].pop_front());
              fabric_due[c].push_back(cycle + longint'(fabric_delay));
            end
          end else begin
            credit_wait[c]++;
          end
        end else if (balance[s][c] != 0) begin
          idle_for[s][c]++;
        end
      end
    end
    for (int s = 0; s < NUM_LEAVES; s++) begin
      ecr_req_t r;
      bit send;
      send = 1'b0;
      r = '0;
      r.dst_local = LOCAL_W'(LOCAL);
      if (probe_req.size() != 0 && probe_leaf[0] == s) begin
        r = probe_req.pop_front();
        void'(probe_leaf.pop_front());
        send = 1'b1;
      end else if (ecr_auto) begin
        for (int k = 0; k < NUM_IVCS && !send; k++) begin
          int c;
          c = (k + int'(cycle)) % NUM_IVCS;
          if (waiting[s][c].size() != 0 && asked[s][c] == 0 && cycle >= ask_from[s][c] &&
              (balance[s][c] < header_cells(
                  tlps[waiting[s][c][0]]
              ) || balance_tlps[s][c] == 0)) begin
            int want;
            int count;
            ask_size(s, c, want, count);
            r.ivc = IVC_W'(c);
            r.ask = 1'b1;
            r.give = ECR_W'(balance[s][c]);
            r.cells = CELL_CNT_W'(want);
            r.tlps = ECR_TLP_W'(count);
            send = 1'b1;
          end else if (waiting[s][c].size() == 0 && balance[s][c] != 0 &&
                       (idle_for[s][c] >= ECR_IDLE_CYCLES || recalled[s][c])) begin
            r.ivc  = IVC_W'(c);
            r.ask  = 1'b0;
            r.give = ECR_W'(balance[s][c]);
            send   = 1'b1;
          end
        end
      end
      if (send) begin
        int c;
        c = int'(r.ivc);
        // A leaf gives back its whole balance, cells and TLPs together
        check(int'(r.give) == balance[s][c], $sformatf(
              "leaf %0d gives back %0d cells of class %0d, its balance is %0d",
              s,
              r.give,
              c,
              balance[s][c]
              ));
        r.give_tlps = ECR_TLP_W'(balance_tlps[s][c]);
        give_log[c][cycle%4] += int'(r.give);
        if (stop_done && c == stop_class && cycle >= stop_at) stop_given += int'(r.give);
        if (r.ask) begin
          asked[s][c] = int'(r.cells);
          asked_tlps[s][c] = int'(r.tlps);
          asked_at[s][c] = cycle;
          grant_order[c].push_back(s);
          requests_sent++;
        end else begin
          releases_sent++;
        end
        balance[s][c] = 0;
        balance_tlps[s][c] = 0;
        recalled[s][c] = 1'b0;
        idle_for[s][c] = 0;
        budget_event = cycle;
      end
      ecr_valid[s] <= send;
      ecr[s] <= r;
    end
  endtask

  // Compare the lender's lent TLP count of every P and Cpl class with the bench's, once the
  // grants, releases and link beats have been quiet for eight cycles. A TLP leaves staging up to
  // a whole TLP ahead of its first beat, and once the link has had no beat to offer for eight
  // cycles every TLP that has left staging has started on the link.
  task automatic budget_compare();
    if (tx_valid) budget_event = cycle;
    if (!budget_check || cycle - budget_event != 8) return;
    budget_checks++;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (c % NUM_CLASSES == int'(CLS_NP)) continue;
      check(int'(u_dut.u_ecr.lent_tlps_r[c]) == budget_tlps(c), $sformatf(
            "lender counts %0d TLPs lent to class %0d, the bench %0d",
            u_dut.u_ecr.lent_tlps_r[c],
            c,
            budget_tlps(
                c
            )
            ));
    end
    // The random tests drop TLPs that the bench does not follow cell by cell, so the bound is
    // taken over the lender's lent cells, with the bench's own TLP and credit counts
    check(stay_cells(-1, 0, 1'b1) <= POOL_SHARED - 14, $sformatf(
          "classes lent beyond their partner's credit keep %0d cells of the remainder, at most 18",
          stay_cells(-1, 0, 1'b1)));
  endtask

  // Send a request or release from a leaf outside the automatic model. A request is for one TLP,
  // and a release gives back the whole balance.
  task automatic probe(int s, int c, bit ask_it, int give, int cells);
    ecr_req_t r;
    r = '0;
    r.dst_local = LOCAL_W'(LOCAL);
    r.ivc = IVC_W'(c);
    r.ask = ask_it;
    r.give = ECR_W'(give);
    r.cells = CELL_CNT_W'(cells);
    r.tlps = ECR_TLP_W'(ask_it);
    probe_req.push_back(r);
    probe_leaf.push_back(s);
  endtask

  // Drive both lanes as the leaf would: a cell goes out against a lane credit and reaches the tx
  // LEAF_DELAY cycles later
  task automatic drive_lanes();
    for (int l = 0; l < TX_LANES; l++) begin
      int choices[$];
      if ($urandom % 100 < idle_pct) continue;
      if (lane_crd[l] == 0) continue;
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (lane_tlp[l][c] >= 0) choices.push_back(c);
        else if (pending[c].size() != 0) choices.push_back(c);
      end
      if (choices.size() != 0) begin
        int c;
        Tlp t;
        cell_t lane_word;
        flight_t f;
        c = choices[$urandom%choices.size()];
        // Favour the class under test, so its TLPs meet on both lanes
        foreach (choices[i]) if (choices[i] == pair_class) c = pair_class;
        if (lane_tlp[l][c] < 0) begin
          lane_tlp[l][c] = pending[c].pop_front();
          lane_pos[l][c] = 0;
        end
        t = tlps[lane_tlp[l][c]];
        lane_word = '0;
        lane_word.sop = lane_pos[l][c] == 0;
        lane_word.eop = lane_pos[l][c] == t.cells.size() - 1;
        lane_word.ivc.vc = 1'(t.vc);
        lane_word.ivc.cls = t.cls;
        lane_word.dw_cnt = lane_word.eop ? DW_CNT_W'(t.end_dws) : DW_CNT_W'(CELL_DWS);
        lane_word.nullify = lane_word.eop && t.nullify;
        lane_word.data = t.cells[lane_pos[l][c]];
        if (lane_word.sop) begin
          lane_word.sb.dst_port = PORT_W'(PORT_ID);
          lane_word.sb.src_port = t.src_port;
          lane_word.sb.plane = t.plane;
          lane_word.sb.cfg_t0 = t.cfg_t0;
          lane_word.sb.ack_req = t.ack_req;
          lane_word.sb.tag = t.ack_tag;
          lane_word.sb.inj = t.inj;
          lane_word.sb.link_gen = t.link_gen;
        end
        f.due  = cycle + LEAF_DELAY;
        f.word = lane_word;
        f.id   = t.id;
        flight[l].push_back(f);
        staged[c]++;
        lane_crd[l]--;
        if (lane_tlp[1-l][c] >= 0) both_lanes[c]++;
        lane_pos[l][c]++;
        if (lane_word.eop) lane_tlp[l][c] = -1;
      end
    end
  endtask

  // Deliver the cells that leave the leaf pipeline
  task automatic drive_out();
    driven_now = 0;
    for (int l = 0; l < TX_LANES; l++) begin
      lane_valid[l] <= 1'b0;
      if (flight[l].size() != 0 && flight[l][0].due <= cycle) begin
        flight_t f;
        f = flight[l].pop_front();
        if (f.word.eop) tlps[f.id].in_last = cycle;
        if (f.word.sop) begin
          Tlp t;
          t = tlps[f.id];
          t.in_first = cycle;
          t.arrival = cycle * 2 + l;
          t.arrived = 1'b1;
          arrived_order[t.vc].push_back(t.id);
          if (t.ack_req) ack_expect.push_back(t);
          if (draining) t.maybe_dropped = 1'b1;
        end
        lane_valid[l] <= 1'b1;
        lane_cell[l]  <= f.word;
        driven_now++;
      end
    end
  endtask

  // Check every older TLP of the VC that the new one passes
  function automatic void check_order(Tlp t);
    string rule;
    rule = "";
    foreach (arrived_order[t.vc][i]) begin
      Tlp e;
      e = tlps[arrived_order[t.vc][i]];
      if (e.id == t.id) break;
      if (e.delivered || e.mps_bad || e.maybe_dropped || e.reset_lost) continue;
      if (e.cls == CLS_P && t.cls == CLS_P) rule = "A2a (P passed P)";
      else if (e.cls == CLS_P && t.cls == CLS_NP && !t.has_data) rule = "B2a (read passed P)";
      else if (e.cls == CLS_P && t.cls == CLS_NP && !t.ro) rule = "C2a (NP with data passed P)";
      else if (e.cls == CLS_P && t.cls == CLS_CPL && !t.ro) rule = "D2a (Cpl passed P)";
      else if (e.cls == CLS_CPL && t.cls == CLS_CPL && e.req_id == t.req_id && e.tag == t.tag)
        rule = "D5b (Cpl passed Cpl of its transaction)";
      if (rule != "") begin
        check(1'b0, $sformatf("TLP %0d passed TLP %0d: %s", t.id, e.id, rule));
        return;
      end
    end
    check(1'b1, "order");
  endfunction

  // Receive beats from the link
  task automatic receive();
    if (tx_ready) ready_cycles++;
    if (!(tx_valid && tx_ready)) return;
    beats++;
    last_progress = cycle;
    if (tx_sop) begin
      int id;
      check(rx_tlp == null, "start beat inside a TLP");
      id = int'(tx_data[127:98]);
      if (id >= tlps.size()) begin
        check(1'b0, $sformatf("unknown TLP number %0d", id));
        return;
      end
      rx_tlp = tlps[id];
      rx_tlp.sent = cycle;
      tlp_left(rx_tlp);
      budget_event = cycle;
      rx_pos = 0;
      check(rx_tlp.arrived && !rx_tlp.delivered && !rx_tlp.reset_lost, $sformatf(
            "TLP %0d sent once, after arrival and not before a reset", id));
      check(!rx_tlp.dropped, $sformatf("TLP %0d sent after its drop was reported", id));
      check(!rx_tlp.mps_bad, $sformatf("TLP %0d over MPS was sent", id));
      if (contained && cycle - drain_start > 16)
        check(1'b0, $sformatf("TLP %0d started while contained", id));
      check_order(rx_tlp);
      // Partner credit check
      if (fc_mode[ivc_of(rx_tlp.vc, rx_tlp.cls)] != FC_INF) begin
        int c;
        c = ivc_of(rx_tlp.vc, rx_tlp.cls);
        check(mod_gap(limit_hdr[c], used_hdr[c], 1, FC_HDR_W) <= 128 && mod_gap(
              limit_data[c], used_data[c], rx_tlp.data_credits, FC_DATA_W) <= 2048, $sformatf(
              "TLP %0d sent within partner credits", id));
      end
      used_hdr[ivc_of(rx_tlp.vc, rx_tlp.cls)] += 1;
      used_data[ivc_of(rx_tlp.vc, rx_tlp.cls)] += rx_tlp.data_credits;
    end
    if (rx_tlp == null) begin
      check(1'b0, "beat outside a TLP");
      return;
    end
    staged[ivc_of(rx_tlp.vc, rx_tlp.cls)]--;
    if (stop_done && ivc_of(rx_tlp.vc, rx_tlp.cls) == stop_class) stop_left++;
    vc_dws[rx_tlp.vc] += tx_eop ? int'(tx_dw_cnt) : CELL_DWS;
    if (tx_sop) vc_tlps[rx_tlp.vc]++;
    check(rx_pos < rx_tlp.expect_cells.size() && tx_data == rx_tlp.expect_cells[rx_pos], $sformatf(
          "TLP %0d beat %0d data", rx_tlp.id, rx_pos));
    check(tx_eop == (rx_pos == rx_tlp.expect_cells.size() - 1), $sformatf(
          "TLP %0d beat %0d end flag", rx_tlp.id, rx_pos));
    rx_pos++;
    if (tx_eop) begin
      int c;
      c = ivc_of(rx_tlp.vc, rx_tlp.cls);
      check(tx_nullify == rx_tlp.nullify, $sformatf("TLP %0d nullify", rx_tlp.id));
      if (!rx_tlp.nullify)
        check(int'(tx_dw_cnt) == rx_tlp.end_dws, $sformatf("TLP %0d end DW count", rx_tlp.id));
      rx_tlp.delivered = 1'b1;
      delivered_count++;
      if (tx_nullify) begin
        // The partner discards it and keeps its credits
        used_hdr[c] -= 1;
        used_data[c] -= rx_tlp.data_credits;
      end else begin
        ret_ivc.push_back(c);
        ret_data.push_back(rx_tlp.data_credits);
        ret_time.push_back(cycle + 5 + $urandom % 60);
      end
      rx_tlp = null;
    end else begin
      check(!tx_nullify, "nullify only with the end beat");
    end
  endtask

  // Return partner credits
  task automatic return_credits();
    for (int i = 0; i < ret_ivc.size(); i++) begin
      int c;
      c = ret_ivc[i];
      if (ret_time[i] <= cycle && fc_mode[c] != FC_HOLD) begin
        limit_hdr[c] += 1;
        limit_data[c] += ret_data[i];
        ret_last[c] = cycle;
        ret_ivc.delete(i);
        ret_data.delete(i);
        ret_time.delete(i);
        break;
      end
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      pc_hdr[c/NUM_CLASSES][c%NUM_CLASSES] <= FC_HDR_W'(limit_hdr[c]);
      pc_data[c/NUM_CLASSES][c%NUM_CLASSES] <= FC_DATA_W'(limit_data[c]);
      pc_hdr_inf[c/NUM_CLASSES][c%NUM_CLASSES] <= fc_mode[c] == FC_INF;
      pc_data_inf[c/NUM_CLASSES][c%NUM_CLASSES] <= fc_mode[c] == FC_INF;
    end
  endtask

  // Check acks and error events
  task automatic check_side();
    if (ack_valid) begin
      Tlp t;
      if (ack_expect.size() == 0) check(1'b0, "ack without a start cell");
      else begin
        t = ack_expect.pop_front();
        check(
            ack.src_port == t.src_port && ack.dst_port == PORT_W'(PORT_ID) &&
              ack.vc == 1'(t.vc) && ack.cls == t.cls && ack.plane == t.plane &&
              ack.tag == t.ack_tag,
            $sformatf("ack of TLP %0d", t.id));
      end
    end
    if (err_valid) begin
      int id;
      id = int'(err.hdr[127:98]);
      if (id >= tlps.size()) check(1'b0, "error event for an unknown TLP");
      else begin
        Tlp t;
        t = tlps[id];
        check(!t.dropped && !t.delivered, $sformatf("TLP %0d dropped once", id));
        check(err.hdr == t.expect_cells[0][127:0], $sformatf("TLP %0d event header", id));
        if (err.kind == EV_CONTAIN_NP) begin
          check(err.src_port == t.src_port, $sformatf(
                "TLP %0d event ingress port %0d, expected %0d", id, err.src_port, t.src_port));
          check(err.link_gen == t.link_gen, $sformatf(
                "TLP %0d event link-down count %0d, expected %0d", id, err.link_gen, t.link_gen));
        end else begin
          check(err.link_gen == '0, $sformatf(
                "TLP %0d event link-down count %0d, expected 0", id, err.link_gen));
        end
        if (err.kind == EV_EGRESS_MPS) check(t.mps_bad, $sformatf("TLP %0d MPS drop", id));
        else if (err.kind == EV_CONTAIN_NP)
          check(t.cls == CLS_NP && t.maybe_dropped, $sformatf("TLP %0d contained NP", id));
        else check(1'b0, "unexpected event kind");
        // An NP cut off by link-down is answered like any other
        if (rx_tlp == t) rx_tlp = null;
        t.dropped = 1'b1;
        tlp_left(t);
        budget_event = cycle;
        dropped_count++;
        last_progress = cycle;
      end
    end
  endtask

  // Model the drain queue, which takes one NP a cycle while it has room and empties at a
  // random rate
  task automatic drain_model();
    bit push;
    bit pop;
    push = err_valid && err.kind == EV_CONTAIN_NP;
    pop  = drain_count > 0 && cycle >= drain_stall_until && $urandom % 100 < drain_pop_pct;
    if (!drain_ready) drain_full_cycles++;
    if (push) begin
      check(drain_ready && drain_count < DRAIN_DEPTH, "containment NP reported with drain room");
      np_reports++;
    end
    if (push && drain_count < DRAIN_DEPTH) drain_count++;
    if (pop) drain_count--;
    drain_ready <= drain_count < DRAIN_DEPTH;
  endtask

  // Count lane credit returns. A lane never gets back more credits than it started with.
  function automatic void take_lane_credits();
    for (int l = 0; l < TX_LANES; l++) begin
      if (crd[l]) lane_crd[l]++;
      if (lane_crd[l] > TX_LANE_CRD_INIT)
        check(1'b0, $sformatf("lane %0d holds %0d credits", l, lane_crd[l]));
    end
  endfunction

  // Reset the partner at link-up
  task automatic partner_restart();
    for (int c = 0; c < NUM_IVCS; c++) begin
      limit_hdr[c]  = win_hdr[c];
      limit_data[c] = win_data[c];
      used_hdr[c]   = 0;
      used_data[c]  = 0;
    end
    ret_ivc.delete();
    ret_data.delete();
    ret_time.delete();
  endtask

  // Run every model once a clock while the scenario steps. Scenarios wait on the event, so the
  // models are built once however many places step.
  bit   models_on;
  event stepped;

  always @(posedge clk) begin
    if (models_on) begin
      model_cycle();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  // Stop returning the credits of the armed class once none has come back for six cycles, and
  // take the design's lent count at that cycle. It is the value of the cycle before, so the gives
  // of the two cycles before that are not yet in it.
  task automatic stop_credits();
    int c;
    c = stop_class;
    if (!stop_armed || cycle < stop_at || cycle - ret_last[c] < 6) return;
    fc_mode[c] = FC_HOLD;
    if (stop_also >= 0) fc_mode[stop_also] = FC_HOLD;
    stop_armed = 1'b0;
    stop_done = 1'b1;
    stop_at = cycle;
    stop_held = int'(u_dut.u_ecr.held_r[c]);
    stop_granted = 0;
    stop_left = 0;
    stop_given = give_log[c][(cycle-1)%4] + give_log[c][(cycle-2)%4];
  endtask

  // One clock of every model
  task automatic model_cycle();
    cycle++;
    stop_credits();
    take_lane_credits();
    receive();
    check_side();
    drain_model();
    ecr_model();
    budget_compare();
    drive_out();
    drive_lanes();
    return_credits();
    tx_ready <= ready_force >= 0 ? ready_force != 0 : ($urandom % 100) < ready_pct;
    if (cycle > MAX_CYCLES) $fatal(1, "cycle limit reached");
    if (cycle - last_progress > STALL_LIMIT && all_done()) last_progress = cycle;
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("stalled: %0d delivered, %0d dropped of %0d", delivered_count, dropped_count,
               tlps.size());
      foreach (tlps[i]) begin
        if (!tlps[i].delivered && !tlps[i].dropped && !tlps[i].reset_lost && tlps[i].arrived)
          $display(
              "  TLP %0d class %0d vc %0d cells %0d maybe_dropped %0d nullify %0d",
              i,
              tlps[i].cls,
              tlps[i].vc,
              tlps[i].cells.size(),
              tlps[i].maybe_dropped,
              tlps[i].nullify
          );
      end
      $display("  lane credits %0d %0d", lane_crd[0], lane_crd[1]);
      for (int c = 0; c < NUM_IVCS; c++)
      $display(
          "  class %0d: queued %0d ready %0d lent %0d lane TLPs %0d %0d limit %0d/%0d used %0d/%0d",
          c,
          queued_count(
              c
          ),
          pending[c].size(),
          u_dut.u_ecr.held_r[c],
          lane_tlp[0][c],
          lane_tlp[1][c],
          limit_hdr[c],
          limit_data[c],
          used_hdr[c],
          used_data[c]
      );
      $display("  reader busy %0d class %0d known %0d at %0d drop %0d, pick %0d class %0d",
               u_dut.rd_busy_r, u_dut.rd_ivc_r, u_dut.rd_known_r, u_dut.rd_addr_r, u_dut.rd_drop_r,
               u_dut.pick_valid_r, u_dut.pick_ivc_r);
      for (int c = 0; c < NUM_IVCS; c++)
      $display(
          "  class %0d: staged TLPs %0d head known %0d at %0d need %0d blocked %0d link ok %0d, lane open %0d %0d",
          c,
          u_dut.count_r[c],
          u_dut.head_known_r[c],
          u_dut.head_addr_r[c],
          u_dut.head_need_r[c],
          u_dut.blocked[c],
          u_dut.fc_ok[c],
          u_dut.open_r[0][c],
          u_dut.open_r[1][c]
      );
      $fatal(1, "watchdog: no progress for %0d cycles", STALL_LIMIT);
    end
  endtask

  function automatic bit all_done();
    foreach (tlps[i]) begin
      Tlp t;
      t = tlps[i];
      if (!t.delivered && !t.dropped && !t.reset_lost &&
          !(t.maybe_dropped && t.cls != CLS_NP && t.arrived))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Queue TLPs of random classes
  task automatic make_random(int count, int max_dw);
    for (int i = 0; i < count; i++) begin
      int   vc;
      cls_e cls;
      Tlp   t;
      vc  = int'($urandom % NUM_VCS);
      cls = cls_e'($urandom % NUM_CLASSES);
      t   = make_tlp(vc, cls, max_dw);
      queue_tlp(t);
    end
  endtask

  task automatic wait_done(int limit);
    int n;
    n = 0;
    while (!all_done() && n < limit) begin
      step();
      n++;
      if (n % 20000 == 0)
        $display(
            "[%0d] %0d delivered, %0d dropped of %0d",
            cycle,
            delivered_count,
            dropped_count,
            tlps.size()
        );
    end
  endtask

  // Final accounting
  task automatic finish_checks();
    int lost;
    lost = 0;
    foreach (tlps[i]) begin
      Tlp t;
      t = tlps[i];
      if (t.reset_lost) continue;
      else if (t.mps_bad) check(t.dropped, $sformatf("TLP %0d over MPS reported", t.id));
      else if (t.maybe_dropped && t.cls != CLS_NP) continue;
      else if (t.maybe_dropped) check(t.delivered || t.dropped, $sformatf("NP %0d answered", t.id));
      else if (!t.delivered) begin
        lost++;
        check(1'b0, $sformatf("TLP %0d lost (class %0d vc %0d)", t.id, t.cls, t.vc));
      end
    end
    check(ack_expect.size() == 0, "every ack returned");
    $display(
        "%0d credit requests, %0d releases, %0d grants; both banks written in %0d cycles, lane credits withheld in %0d",
        requests_sent, releases_sent, grants_seen, both_banks, crd_withheld);
    $display("two start cells in %0d cycles, of one class in %0d; ack queue peak %0d", two_starts,
             two_starts_one_class, ackq_peak);
    check(ackq_peak <= 7, "ack queue within seven entries");
    $display("%0d containment NP reports, %0d of them for NPs flushed from the link", np_reports,
             flushed_nps);
    $display("%0d TLPs: %0d delivered, %0d dropped, %0d lost, %0d cycles", tlps.size(),
             delivered_count, dropped_count, lost, cycle);
  endtask

  task automatic set_window(int c, fc_mode_e mode, int h, int d);
    fc_mode[c]  = mode;
    win_hdr[c]  = h;
    win_data[c] = d;
  endtask

  // Random classes with throttled, held and infinite partner credits
  task automatic run_random();
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++)
      set_window(c, FC_NORMAL, 1 + int'($urandom % 24), 32 + int'($urandom % 200));
    set_window(int'($urandom % NUM_IVCS), FC_INF, 0, 0);
    if ($test$plusargs("inf")) for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    make_random(num_tlps, 128);
    for (int phase = 0; phase < 6; phase++) begin
      int c;
      int hold;
      c = int'($urandom % NUM_IVCS);
      ready_cycles = 0;
      beats = 0;
      for (int n = 0; n < 3000; n++) step();
      $display("[%0d] %0d beats in %0d cycles with ready", cycle, beats, ready_cycles);
      if (fc_mode[c] == FC_NORMAL) begin
        $display("[%0d] partner holds class %0d at zero", cycle, c);
        fc_mode[c] = FC_HOLD;
        hold = 2000 + int'($urandom % 3000);
        for (int n = 0; n < hold; n++) step();
        fc_mode[c] = FC_NORMAL;
      end
      $display("[%0d] phase %0d: %0d delivered, %0d dropped", cycle, phase, delivered_count,
               dropped_count);
    end
    wait_done(MAX_CYCLES);
  endtask

  // Two 17-cell writes meet in staging while every other class is stalled on link credits
  task automatic run_case2();
    // The partner's window covers both writes with 14 cells to spare, so the lender may give VC0 P
    // the whole remainder
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_HOLD, 0, 0);
    set_window(ivc_of(0, CLS_P), FC_NORMAL, 32, 512);
    partner_restart();
    for (int round = 0; round < 20; round++) begin
      // Stalled classes stay within their reserves, so the writes can take the shared remainder
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (c == ivc_of(0, CLS_P)) continue;
        for (int k = undelivered(c); k < 4; k++) begin
          Tlp t;
          t = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), 1);
          queue_tlp(t);
        end
      end
      for (int n = 0; n < 200; n++) step();
      for (int k = 0; k < 2; k++) begin
        Tlp t;
        t = make_tlp(0, CLS_P, 128);
        // Keep both writes at 17 cells and clean
        while (t.cells.size() != MAX_TLP_CELLS || t.nullify || t.mps_bad) begin
          tlps.pop_back();
          t = make_tlp(0, CLS_P, 128);
        end
        queue_tlp(t);
      end
      while (queued_count(ivc_of(0, CLS_P)) != 0 || !p_done()) step();
      $display("[%0d] round %0d: both writes sent past stalled classes", cycle, round);
    end
    $display("VC0 P on both lanes at once in %0d cycles", both_lanes[ivc_of(0, CLS_P)]);
    check(both_lanes[ivc_of(0, CLS_P)] > 0, "two VC0 writes arrived at once");
    for (int c = 0; c < NUM_IVCS; c++) if (fc_mode[c] == FC_HOLD) fc_mode[c] = FC_NORMAL;
    for (int c = 0; c < NUM_IVCS; c++) begin
      limit_hdr[c] += 64;
      limit_data[c] += 2000;
    end
    wait_done(MAX_CYCLES);
  endtask

  function automatic bit p_done();
    foreach (tlps[i]) if (tlps[i].vc == 0 && tlps[i].cls == CLS_P && !tlps[i].delivered) return 0;
    return 1;
  endfunction

  // Make a clean TLP of a class with exactly the given number of cells
  function automatic Tlp make_sized(int vc, cls_e cls, int ncells);
    Tlp t;
    t = make_tlp(vc, cls, 128);
    while (t.cells.size() != ncells || t.nullify || t.mps_bad) begin
      tlps.pop_back();
      t = make_tlp(vc, cls, 128);
    end
    return t;
  endfunction

  // Make a 128-bit compare-and-swap, two operands in two cells
  function automatic Tlp make_cas128(int vc);
    Tlp t;
    logic [31:0] hdr[4];
    t = new();
    t.id = tlps.size();
    t.leaf = pick_leaf();
    t.vc = vc;
    t.cls = CLS_NP;
    t.has_data = 1'b1;
    t.req_id = 16'($urandom % 4);
    t.tag = 8'($urandom);
    t.src_port = PORT_W'($urandom);
    t.link_gen = LINK_GEN_W'(t.id * 3 + 1);
    t.plane = PLANE_W'($urandom);
    t.ack_req = 1'b1;
    t.ack_tag = ack_tag_t'($urandom);
    hdr = '{default: '0};
    hdr[0] = {FMT_4DW_DATA, TYP_CAS, 24'h0};
    hdr[0][9:0] = 10'd8;
    hdr[1] = {t.req_id, t.tag, 8'hff};
    hdr[2] = $urandom;
    hdr[3] = {t.id[29:0], 2'b00};
    t.payload_dw = 8;
    t.data_credits = 2;
    pack_tlp(t, hdr, 0);
    tlps.push_back(t);
    return t;
  endfunction

  // Two long TLPs of one class meet in staging on both lanes while the other classes are stalled
  // on link credits, for each of the six classes in turn (P: 17-cell writes, NP: 128-bit
  // compare-and-swaps, Cpl: 17-cell completions). P of the same VC keeps moving, because an NP or
  // Cpl may not pass it.
  task automatic run_partial();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_HOLD, 0, 0);
    partner_restart();
    for (int round = 0; round < 36; round++) begin
      int c;
      int p;
      Tlp pair[2];
      c = round % NUM_IVCS;
      p = ivc_of(c / NUM_CLASSES, CLS_P);
      for (int k = 0; k < NUM_IVCS; k++) fc_mode[k] = FC_HOLD;
      fc_mode[c] = FC_NORMAL;
      fc_mode[p] = FC_NORMAL;
      // Open a window above what was consumed, never more than half the counter range ahead. It
      // covers the pair with 14 cells to spare, so the lender may give the class the whole
      // remainder.
      foreach (pair[n]) begin
        int k;
        k = n == 0 ? c : p;
        if (limit_hdr[k] < used_hdr[k] + 32) limit_hdr[k] = used_hdr[k] + 32;
        if (limit_data[k] < used_data[k] + 512) limit_data[k] = used_data[k] + 512;
      end
      // Stalled classes stay within their reserves, so the pair can take the shared remainder
      for (int k = 0; k < NUM_IVCS; k++) begin
        if (k == c) continue;
        for (int n = undelivered(k); n < 4; n++) begin
          Tlp t;
          t = make_sized(k / NUM_CLASSES, cls_e'(k % NUM_CLASSES), 1);
          queue_tlp(t);
        end
      end
      for (int n = 0; n < 200; n++) step();
      // Two leaves hold a grant for one TLP of the pair each, so the pair enters together
      for (int n = 0; n < 2; n++) begin
        if (c % NUM_CLASSES == int'(CLS_NP)) pair[n] = make_cas128(c / NUM_CLASSES);
        else pair[n] = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), MAX_TLP_CELLS);
        pair[n].leaf = n;
        grant_ahead(n, c, header_cells(pair[n]));
      end
      for (int n = 0; n < 2; n++) queue_tlp(pair[n]);
      pair_class = c;
      pair_hold  = 0;
      while (!(pair[0].delivered && pair[1].delivered)) step();
      pair_class = -1;
      $display("[%0d] round %0d: class %0d pair sent past stalled classes", cycle, round, c);
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      $display("class %0d on both lanes at once in %0d cycles", c, both_lanes[c]);
      check(both_lanes[c] > 0, $sformatf("two TLPs of class %0d arrived at once", c));
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      fc_mode[c] = FC_NORMAL;
      if (limit_hdr[c] < used_hdr[c] + 64) limit_hdr[c] = used_hdr[c] + 64;
      if (limit_data[c] < used_data[c] + 1500) limit_data[c] = used_data[c] + 1500;
    end
    wait_done(MAX_CYCLES);
  endtask

  // Restart the partner's VC1 flow control around a disable and re-enable of VC1, with the
  // consumed counts of the old VC1 far above the new window
  task automatic run_vc1_restart();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 128);
    partner_restart();
    for (int phase = 0; phase < 4; phase++) begin
      make_random(num_tlps, 128);
      wait_done(MAX_CYCLES);
      for (int n = 0; n < 100; n++) step();
      $display("[%0d] phase %0d: %0d delivered, VC1 P used %0d data credits, VC1 disabled", cycle,
               phase, delivered_count, used_data[ivc_of(1, CLS_P)]);
      cfg.vc1_en <= 1'b0;
      for (int n = 0; n < 20; n++) step();
      for (int c = NUM_CLASSES; c < NUM_IVCS; c++) begin
        limit_hdr[c]  = win_hdr[c];
        limit_data[c] = win_data[c];
        used_hdr[c]   = 0;
        used_data[c]  = 0;
      end
      for (int i = ret_ivc.size() - 1; i >= 0; i--) begin
        if (ret_ivc[i] >= NUM_CLASSES) begin
          ret_ivc.delete(i);
          ret_data.delete(i);
          ret_time.delete(i);
        end
      end
      cfg.vc1_en <= 1'b1;
      $display("[%0d] VC1 enabled with a new window", cycle);
    end
    make_random(num_tlps, 128);
    wait_done(MAX_CYCLES);
  endtask

  // An NP whose start beat left just before a link-down loses its end beat and is answered
  task automatic run_np_cut();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    partner_restart();
    for (int round = 0; round < 8; round++) begin
      Tlp cut;
      make_random(100, 128);
      wait_done(MAX_CYCLES);
      ready_force = 0;
      for (int k = 0; k < 3; k++) begin
        Tlp t;
        t = make_cas128(k % NUM_VCS);
        queue_tlp(t);
      end
      while (!(tx_valid && tx_sop)) step();
      ready_force = 1;
      step();
      ready_force = 0;
      step();
      cut = rx_tlp;
      check(cut != null && cut.cls == CLS_NP, "NP start beat sent before the link-down");
      draining = 1'b1;
      drain_start = cycle;
      foreach (tlps[i]) if (tlps[i].arrived && !tlps[i].delivered) tlps[i].maybe_dropped = 1'b1;
      $display("[%0d] link down after the start beat of TLP %0d", cycle, cut == null ? -1 : cut.id);
      link_up <= 1'b0;
      step();
      rx_tlp = null;
      for (int n = 0; n < 300; n++) begin
        step();
        check(!tx_valid, "no beat while the link is down");
      end
      partner_restart();
      return_credits();
      link_up <= 1'b1;
      ready_force = -1;
      for (int n = 0; n < 4; n++) step();
      draining = 1'b0;
      wait_done(MAX_CYCLES);
      if (cut != null)
        check(cut.dropped && !cut.delivered, $sformatf("cut NP %0d answered", cut.id));
    end
    $display("%0d NPs cut after their start beat", cut_nps);
    check(cut_nps > 0, "NP cut after its start beat");
  endtask

  // A contained port takes a storm of NPs, Ps and Cpls. Ps and Cpls must be dropped as fast while
  // the drain queue stays full as while it empties every cycle, and every NP is answered once the
  // queue drains again.
  task automatic run_storm();
    int taken_free;
    int taken_full;
    int np_free;
    int mark;
    longint start;
    int np_total;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    partner_restart();
    draining = 1'b1;
    drain_start = cycle;
    cfg.contained <= 1'b1;
    contained = 1'b1;
    for (int n = 0; n < 4; n++) step();
    drain_pop_pct = 100;
    np_total = 0;
    for (int k = 0; k < num_tlps; k++) begin
      Tlp   t;
      int   vc;
      cls_e cls;
      vc = int'($urandom % NUM_VCS);
      cls = k % 2 == 0 ? CLS_NP : cls_e'(k % 4 == 1 ? CLS_P : CLS_CPL);
      t = make_tlp(vc, cls, 128);
      t.maybe_dropped = 1'b1;
      if (cls == CLS_NP) np_total++;
      queue_tlp(t);
    end
    for (int n = 0; n < 500; n++) step();
    mark = passed_lanes();
    np_free = np_reports;
    for (int n = 0; n < 2000; n++) step();
    taken_free = passed_lanes() - mark;
    np_free = np_reports - np_free;
    $display("[%0d] drain queue emptying: %0d P and Cpl taken and %0d NPs answered in 2000 cycles",
             cycle, taken_free, np_free);
    stall_drain(3000);
    for (int n = 0; n < 500; n++) step();
    mark = passed_lanes();
    for (int n = 0; n < 2000; n++) step();
    taken_full = passed_lanes() - mark;
    $display("[%0d] drain queue full: %0d P and Cpl taken in 2000 cycles", cycle, taken_full);
    check(taken_free > 0 && taken_full * 10 >= taken_free * 9,
          "P and Cpl move as fast while NPs wait for drain room");
    while (cycle < drain_stall_until) step();
    start = cycle;
    while (np_reports < np_total && cycle - start < 40000) step();
    $display("[%0d] %0d of %0d NPs answered, the last %0d cycles after the drain queue resumed",
             cycle, np_reports, np_total, cycle - start);
    check(np_reports == np_total, "every NP answered");
    cfg.contained <= 1'b0;
    contained = 1'b0;
    for (int n = 0; n < 4; n++) step();
    draining = 1'b0;
    wait_done(MAX_CYCLES);
  endtask

  // Count P and Cpl TLPs whose cells have all left the lanes
  function automatic int passed_lanes();
    int n;
    n = 0;
    foreach (tlps[i]) begin
      if (tlps[i].cls == CLS_NP || !tlps[i].arrived) continue;
      if (lane_tlp[0][ivc_of(tlps[i].vc, tlps[i].cls)] == i) continue;
      if (lane_tlp[1][ivc_of(tlps[i].vc, tlps[i].cls)] == i) continue;
      n++;
    end
    return n;
  endfunction

  // Containment and link down with traffic
  task automatic run_drain();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    partner_restart();
    for (int phase = 0; phase < 6; phase++) begin
      int ready_save;
      bit hold_flush;
      make_random(num_tlps / 6, 128);
      for (int n = 0; n < 1000; n++) step();
      pick_drain_rate();
      if ($urandom % 2 == 0) stall_drain(200 + int'($urandom % 600));
      $display("[%0d] port contained", cycle);
      draining = 1'b1;
      drain_start = cycle;
      foreach (tlps[i]) if (tlps[i].arrived && !tlps[i].delivered) tlps[i].maybe_dropped = 1'b1;
      cfg.contained <= 1'b1;
      contained = 1'b1;
      for (int n = 0; n < 600; n++) step();
      cfg.contained <= 1'b0;
      contained = 1'b0;
      for (int n = 0; n < 4; n++) step();
      draining = 1'b0;
      for (int n = 0; n < 500; n++) step();
      pick_drain_rate();
      // Let older writes leave, then queue a burst of NPs and stop taking beats, so NPs wait in
      // the output queue at the link-down
      wait_done(STALL_LIMIT);
      for (int k = 0; k < 12; k++) begin
        Tlp t;
        t = make_tlp(k % NUM_VCS, CLS_NP, 128);
        queue_tlp(t);
      end
      ready_save = ready_pct;
      ready_pct  = 0;
      for (int n = 0; n < 40; n++) step();
      draining = 1'b1;
      drain_start = cycle;
      foreach (tlps[i]) if (tlps[i].arrived && !tlps[i].delivered) tlps[i].maybe_dropped = 1'b1;
      // In every other phase the port is contained as well and the drain queue stalls past the
      // link-up, so staged NPs fill the queue and the flushed ones must wait with the link back up
      hold_flush = phase % 2 == 1;
      if (hold_flush) begin
        stall_drain(500 + int'($urandom % 300));
        $display("[%0d] port contained", cycle);
        cfg.contained <= 1'b1;
        contained = 1'b1;
        for (int n = 0; n < 30; n++) step();
      end
      ready_pct = ready_save;
      $display("[%0d] link down", cycle);
      link_up <= 1'b0;
      step();
      if (rx_tlp != null) rx_tlp = null;
      for (int n = 0; n < 400; n++) begin
        step();
        check(!tx_valid, "no beat while the link is down");
      end
      partner_restart();
      return_credits();
      link_up <= 1'b1;
      cfg.contained <= 1'b0;
      contained = 1'b0;
      for (int n = 0; n < 4; n++) step();
      draining = 1'b0;
      $display("[%0d] link up, %0d delivered, %0d dropped", cycle, delivered_count, dropped_count);
    end
    wait_done(MAX_CYCLES);
    $display("%0d containment NPs reported, drain queue full in %0d cycles", np_reports,
             drain_full_cycles);
    $display(
        "%0d NPs flushed at link-down (%0d cut after their start), flush held after link-up in %0d cycles",
        flushed_nps, cut_nps, held_cycles);
    check(np_reports > 0 && drain_full_cycles > 0, "drain queue filled under containment");
    check(flushed_nps > 0, "NP flushed from the output queue at link-down");
    check(held_cycles > 0, "flush held for drain room after the link-up");
  endtask

  // Choose how fast the drain queue empties for the next phase
  task automatic pick_drain_rate();
    case ($urandom % 3)
      0: drain_pop_pct = drain_pop_base;
      1: drain_pop_pct = 3;
      default: drain_pop_pct = 100;
    endcase
    $display("[%0d] drain queue empties at %0d percent a cycle", cycle, drain_pop_pct);
  endtask

  task automatic stall_drain(int len);
    drain_stall_until = cycle + len;
    $display("[%0d] drain queue stalls for %0d cycles", cycle, len);
  endtask

  // Sustained rate of 256-byte writes against a link that takes 82 beats in 100 cycles
  task automatic run_rate();
    real share;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    idle_pct  = 0;
    fixed_len = 64;
    for (int k = 0; k < 2000; k++) begin
      Tlp t;
      t = make_tlp(0, CLS_P, 64);
      queue_tlp(t);
    end
    for (int n = 0; n < 2000; n++) step();
    ready_cycles = 0;
    beats = 0;
    for (int n = 0; n < 10000; n++) step();
    share = real'(beats) / real'(ready_cycles);
    $display("%0d beats in %0d cycles with ready, %0.3f of the link", beats, ready_cycles, share);
    check(share >= 0.98, "tx keeps the link busy");
    wait_done(MAX_CYCLES);
  endtask

  function automatic int undelivered(int c);
    int n;
    n = 0;
    foreach (tlps[i]) begin
      if (ivc_of(tlps[i].vc, tlps[i].cls) == c && !tlps[i].delivered && !tlps[i].dropped) n++;
    end
    return n;
  endfunction

  function automatic bit requests_open();
    for (int s = 0; s < NUM_LEAVES; s++) begin
      for (int c = 0; c < NUM_IVCS; c++) if (asked[s][c] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Forget everything the leaves and the link model held at a reset
  task automatic clear_models();
    foreach (tlps[i]) if (!tlps[i].delivered && !tlps[i].dropped) tlps[i].reset_lost = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) begin
      pending[c].delete();
      fabric_id[c].delete();
      fabric_due[c].delete();
      grant_order[c].delete();
      staged[c] = 0;
      spent_tlps[c] = 0;
      lane_tlp[0][c] = -1;
      lane_tlp[1][c] = -1;
      for (int s = 0; s < NUM_LEAVES; s++) begin
        waiting[s][c].delete();
        balance[s][c] = 0;
        balance_tlps[s][c] = 0;
        asked[s][c] = 0;
        asked_tlps[s][c] = 0;
        recalled[s][c] = 1'b0;
        idle_for[s][c] = 0;
      end
    end
    for (int l = 0; l < TX_LANES; l++) begin
      flight[l].delete();
      lane_crd[l] = TX_LANE_CRD_INIT;
    end
    probe_req.delete();
    probe_leaf.delete();
    ack_expect.delete();
    rx_tlp = null;
    drain_count = 0;
  endtask

  // Reset in mid-traffic with requests and grants in flight, then a request in the first cycle
  // out of reset
  task automatic run_reset();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    partner_restart();
    for (int round = 0; round < 3; round++) begin
      int wait_n;
      int c;
      int s;
      make_random(num_tlps, 128);
      for (int n = 0; n < 1500 + int'($urandom % 500); n++) step();
      wait_n = 0;
      while (!(requests_open() && ecg_valid && flight[0].size() + flight[1].size() != 0) &&
             wait_n < 5000) begin
        step();
        wait_n++;
      end
      check(requests_open() && ecg_valid && flight[0].size() + flight[1].size() != 0,
            "reset with requests waiting, a grant and cells in flight");
      $display("[%0d] reset with %0d delivered, %0d grants seen", cycle, delivered_count,
               grants_seen);
      rst_n <= 1'b0;
      lane_valid <= '0;
      ecr_valid <= '0;
      drain_ready <= 1'b0;
      models_on = 1'b0;
      clear_models();
      repeat (3) @(posedge clk);
      @(negedge clk);
      cycle += 3;
      partner_restart();
      // A request in the first cycle out of reset
      c = int'($urandom % NUM_IVCS);
      s = int'($urandom % NUM_LEAVES);
      ecr_valid <= '0;
      ecr[s].dst_local <= LOCAL_W'(LOCAL);
      ecr[s].ivc <= IVC_W'(c);
      ecr[s].ask <= 1'b1;
      ecr[s].give <= '0;
      ecr[s].give_tlps <= '0;
      ecr[s].cells <= CELL_CNT_W'(ask_min(c));
      ecr[s].tlps <= ECR_TLP_W'(1);
      ecr_valid[s] <= 1'b1;
      asked[s][c] = ask_min(c);
      asked_tlps[s][c] = 1;
      asked_at[s][c] = cycle;
      grant_order[c].push_back(s);
      rst_n <= 1'b1;
      @(posedge clk);
      models_on = 1'b1;
      wait_n = 0;
      while (asked[s][c] != 0 && wait_n < 50) begin
        step();
        wait_n++;
      end
      check(asked[s][c] == 0 && balance[s][c] == ask_min(c) && balance_tlps[s][c] == 1, $sformatf(
            "request of leaf %0d class %0d in the first cycle out of reset granted", s, c));
      make_random(num_tlps, 128);
      idle_pct = 20;
      last_progress = cycle;
      wait_done(MAX_CYCLES);
      $display("[%0d] round %0d after reset: %0d delivered", cycle, round, delivered_count);
    end
  endtask

  // Lend the whole pool once staging is empty and the leaves have released their balances. The
  // requests add up to the pool of the specification: each NP allotment, every reserve, and the
  // shared remainder taken by VC0 P. One more request must then wait until credit comes back.
  task automatic check_pool_full();
    int n;
    int plan_leaf[$];
    int plan_ivc[$];
    int plan_cells[$];
    int extra;
    longint start;
    bit idle;
    for (n = 0; n < 4000; n++) begin
      idle = 1'b1;
      for (int s = 0; s < NUM_LEAVES; s++) begin
        for (int c = 0; c < NUM_IVCS; c++) begin
          if (balance[s][c] != 0 || asked[s][c] != 0 || waiting[s][c].size() != 0) idle = 1'b0;
        end
      end
      for (int c = 0; c < NUM_IVCS; c++)
      if (pending[c].size() + fabric_id[c].size() != 0) idle = 1'b0;
      for (int l = 0; l < TX_LANES; l++) if (flight[l].size() != 0) idle = 1'b0;
      if (idle && !tx_valid) break;
      step();
    end
    for (n = 0; n < 300; n++) step();
    check(idle, "leaves idle with no balance before the pool check");

    // A P or Cpl class is lent only what its partner's credit covers, so give every P and Cpl
    // class credit for its asks
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (c % NUM_CLASSES == int'(CLS_NP) || fc_mode[c] == FC_INF) continue;
      fc_mode[c] = FC_NORMAL;
      limit_hdr[c] = used_hdr[c] + 64;
      limit_data[c] = used_data[c] + 256;
    end
    for (n = 0; n < 10; n++) step();
    plan_leaf = '{0, 0, 0, 1, 2, 0, 0, 0};
    plan_ivc = '{
        ivc_of(0, CLS_NP),
        ivc_of(1, CLS_NP),
        ivc_of(0, CLS_P),
        ivc_of(0, CLS_P),
        ivc_of(0, CLS_P),
        ivc_of(1, CLS_P),
        ivc_of(0, CLS_CPL),
        ivc_of(1, CLS_CPL)
    };
    plan_cells = '{
        POOL_NP,
        POOL_NP,
        17,
        17,
        POOL_RESERVE + POOL_SHARED - 34,
        POOL_RESERVE,
        POOL_RESERVE,
        POOL_RESERVE
    };
    // Nothing is lent to P or Cpl of a VC that is not enabled, so leave its reserves out
    extra = ivc_of(1, CLS_CPL);
    if (!cfg.vc1_en) begin
      plan_leaf = '{0, 0, 0, 1, 2, 0};
      plan_ivc = '{
          ivc_of(0, CLS_NP),
          ivc_of(1, CLS_NP),
          ivc_of(0, CLS_P),
          ivc_of(0, CLS_P),
          ivc_of(0, CLS_P),
          ivc_of(0, CLS_CPL)
      };
      plan_cells = '{POOL_NP, POOL_NP, 17, 17, POOL_RESERVE + POOL_SHARED - 34, POOL_RESERVE};
      extra = ivc_of(0, CLS_CPL);
    end
    ecr_auto = 1'b0;
    foreach (plan_leaf[i]) probe(plan_leaf[i], plan_ivc[i], 1'b1, 0, plan_cells[i]);
    start = cycle;
    while (cycle - start < 100) step();
    foreach (plan_leaf[i]) begin
      check(asked[plan_leaf[i]][plan_ivc[i]] == 0, $sformatf(
            "pool full: leaf %0d class %0d granted %0d cells",
            plan_leaf[i],
            plan_ivc[i],
            plan_cells[i]
            ));
    end
    probe(1, extra, 1'b1, 0, ECR_ASK_MIN_NP);
    start = cycle;
    while (cycle - start < 300) step();
    check(asked[1][extra] != 0, "no grant beyond the pool");
    // Give everything back, which lets the last request through
    foreach (plan_leaf[i]) probe(plan_leaf[i], plan_ivc[i], 1'b0, plan_cells[i], 0);
    start = cycle;
    while (asked[1][extra] != 0 && cycle - start < 100) step();
    check(asked[1][extra] == 0, "request granted once the balances came back");
    probe(1, extra, 1'b0, ECR_ASK_MIN_NP, 0);
    for (n = 0; n < 20; n++) step();
    ecr_auto = 1'b1;
    $display("[%0d] pool of %0d cells lent in full and nothing beyond it", cycle,
             2 * POOL_NP + 4 * POOL_RESERVE + POOL_SHARED);
  endtask

  // Two lanes each carry back-to-back 17-cell writes of one class from two leaves. Each round
  // starts with staging empty, so the first write of each leaf runs on both lanes at once.
  task automatic run_lanes17();
    longint both;
    longint window;
    int full_rate;
    int measured;
    int rounds_overlapped;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    ready_force = 1;
    idle_pct = 0;
    pair_class = ivc_of(0, CLS_P);
    both = 0;
    window = 0;
    rounds_overlapped = 0;
    for (int round = 0; round < 40; round++) begin
      longint round_both;
      // Both leaves hold a grant for their first write, so the two writes enter together
      grant_ahead(0, ivc_of(0, CLS_P), MAX_TLP_CELLS);
      grant_ahead(1, ivc_of(0, CLS_P), MAX_TLP_CELLS);
      for (int k = 0; k < 4; k++) begin
        Tlp t;
        t = make_sized(0, CLS_P, MAX_TLP_CELLS);
        t.leaf = k % 2;
        queue_tlp(t);
      end
      round_both = 0;
      while (!all_done()) begin
        step();
        window++;
        if (driven_now == 2) round_both++;
      end
      both += round_both;
      if (round_both >= MAX_TLP_CELLS - 1) rounds_overlapped++;
      for (int n = 0; n < 40; n++) step();
    end
    full_rate = 0;
    measured  = 0;
    foreach (tlps[i]) begin
      if (!tlps[i].delivered) continue;
      measured++;
      if (tlps[i].in_last - tlps[i].in_first == MAX_TLP_CELLS - 1) full_rate++;
    end
    $display(
        "%0d of %0d 17-cell writes arrived at one cell a cycle; both lanes carried a cell in %0d of %0d cycles (%0.3f), for 16 or more cycles in %0d of 40 rounds",
        full_rate, measured, both, window, real'(both) / real'(window), rounds_overlapped);
    check(measured == 160 && full_rate == measured,
          "every 17-cell write arrives at one cell a cycle");
    check(rounds_overlapped == 40,
          "two writes overlap on both lanes for 16 cycles or more in every round");
  endtask

  // Have a leaf ask for credit ahead of its TLP and wait for the grant
  task automatic grant_ahead(int s, int c, int cells);
    int n;
    if (balance[s][c] >= cells) return;
    n = 0;
    while (asked[s][c] != 0 && n < 2000) begin
      step();
      n++;
    end
    probe(s, c, 1'b1, balance[s][c], cells);
    step();
    n = 0;
    while (asked[s][c] != 0 && n < 2000) begin
      step();
      n++;
    end
    check(balance[s][c] >= cells, $sformatf(
          "leaf %0d granted %0d cells of class %0d ahead", s, cells, c));
  endtask

  // Whole grants in arrival order, a later small request waiting behind an earlier large one
  task automatic run_grant_order();
    int p;
    longint mark;
    p = ivc_of(0, CLS_P);
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    ecr_auto = 1'b0;
    for (int round = 0; round < 4; round++) begin
      probe(0, p, 1'b1, 0, 17);
      probe(1, p, 1'b1, 0, 17);
      for (int n = 0; n < 20; n++) step();
      check(balance[0][p] == 17 && balance[1][p] == 17, "two 17-cell grants");
      // With 2 cells free, leaf 3 asks for 9 and then leaf 2 for 2
      mark = grants_seen;
      probe(3, p, 1'b1, 0, 9);
      for (int n = 0; n < 3; n++) step();
      probe(2, p, 1'b1, 0, 2);
      for (int n = 0; n < 100; n++) step();
      check(grants_seen == mark, "a 2-cell request waits behind an earlier 9-cell request");
      check(asked[3][p] == 9 && asked[2][p] == 2, "requests still pending");
      // Leaf 0's release frees 17 more: leaf 3 and then leaf 2 are granted
      $display("[%0d] round %0d: %0d requests pending, leaf 0 releases", cycle, round,
               grant_order[p].size());
      probe(0, p, 1'b0, 17, 0);
      for (int n = 0; n < 40; n++) step();
      check(asked[3][p] == 0 && asked[2][p] == 0, "both granted after the release");
      probe(1, p, 1'b0, balance[1][p], 0);
      probe(2, p, 1'b0, balance[2][p], 0);
      probe(3, p, 1'b0, balance[3][p], 0);
      for (int n = 0; n < 20; n++) step();
    end
    ecr_auto = 1'b1;
    make_random(num_tlps, 128);
    wait_done(MAX_CYCLES);
  endtask

  // Each of four leaves leaves a small balance, then asks for 9- and 17-cell writes while the pool
  // holds less than two 17-cell grants
  task automatic run_four();
    int p;
    p = ivc_of(0, CLS_P);
    // A window that covers 14 cells beyond the four balances, so they may take the remainder
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 64, 512);
    partner_restart();
    for (int round = 0; round < 20; round++) begin
      for (int s = 0; s < NUM_LEAVES; s++) begin
        Tlp t;
        t = make_sized(0, CLS_P, 1);
        t.leaf = s;
        queue_tlp(t);
      end
      for (int n = 0; n < 60; n++) step();
      for (int s = 0; s < NUM_LEAVES; s++) begin
        check(balance[s][p] == ECR_ASK_MIN - 1, $sformatf(
              "leaf %0d keeps a balance of %0d", s, balance[s][p]));
      end
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < NUM_LEAVES; s++) begin
          Tlp t;
          t = make_sized(0, CLS_P, (k + s) % 2 == 0 ? MAX_TLP_CELLS : 9);
          t.leaf = s;
          queue_tlp(t);
        end
      end
      wait_done(MAX_CYCLES);
      $display("[%0d] round %0d: %0d delivered", cycle, round, delivered_count);
    end
  endtask

  // A balance left idle is released, and a later request is granted from it
  task automatic run_release();
    int p;
    longint released;
    longint granted_at;
    p = ivc_of(0, CLS_P);
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    for (int round = 0; round < 3; round++) begin
      Tlp t;
      t = make_sized(0, CLS_P, 1);
      t.leaf = 0;
      queue_tlp(t);
      while (!t.delivered) step();
      for (int n = 0; n < 20; n++) step();
      check(balance[0][p] == ECR_ASK_MIN - 1, "leaf 0 keeps 8 cells");
      probe(1, p, 1'b1, 0, 17);
      for (int n = 0; n < 10; n++) step();
      probe(2, p, 1'b1, 0, 17);
      released   = 0;
      granted_at = 0;
      while (granted_at == 0 && cycle < MAX_CYCLES) begin
        step();
        if (released == 0 && ecr_valid[0] && !ecr[0].ask) released = cycle;
        if (asked[2][p] == 0) granted_at = cycle;
      end
      $display("[%0d] round %0d: leaf 0 released at %0d, leaf 2 granted at %0d", cycle, round,
               released, granted_at);
      check(released != 0 && granted_at > released, "request granted after the idle release");
      $display("fastest grant so far %0d cycles after its request", fastest_grant);
      check(fastest_grant == 4, "a request to an idle port is granted four cycles later");
      for (int n = 0; n < ECR_IDLE_CYCLES + 20; n++) step();
    end
  endtask

  // The partner holds NP credits at zero for 5,000 cycles while P and Cpl of both VCs keep the
  // link busy
  task automatic run_np_stall();
    longint base_beats;
    longint base_ready;
    real base_share;
    real hold_share;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    for (int v = 0; v < NUM_VCS; v++) set_window(ivc_of(v, CLS_NP), FC_NORMAL, 4, 8);
    partner_restart();
    fixed_len = 64;
    for (int phase = 0; phase < 2; phase++) begin
      ready_cycles = 0;
      beats = 0;
      if (phase == 1) begin
        for (int v = 0; v < NUM_VCS; v++) fc_mode[ivc_of(v, CLS_NP)] = FC_HOLD;
        $display("[%0d] partner holds NP credits at zero", cycle);
      end
      for (int n = 0; n < 5000; n++) begin
        for (int c = 0; c < NUM_IVCS; c++) begin
          if (queued_count(c) < 6) begin
            Tlp t;
            t = make_tlp(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), 64);
            queue_tlp(t);
          end
        end
        step();
      end
      if (phase == 0) begin
        base_beats = beats;
        base_ready = ready_cycles;
      end
      $display("[%0d] phase %0d: %0d beats in %0d cycles with ready", cycle, phase, beats,
               ready_cycles);
    end
    base_share = real'(base_beats) / real'(base_ready);
    hold_share = real'(beats) / real'(ready_cycles);
    $display(
        "link use %0.3f before, %0.3f while NP held, NP waited for credit in %0d and %0d cycles",
        base_share, hold_share, credit_wait[ivc_of(0, CLS_NP)], credit_wait[ivc_of(1, CLS_NP)]);
    check(hold_share >= 0.95 && hold_share >= base_share - 0.02,
          "P and Cpl keep their rate while NP is held");
    check(u_dut.u_ecr.held_r[ivc_of(0, CLS_NP)] <= POOL_NP && u_dut.u_ecr.held_r[ivc_of(1, CLS_NP
          )] <= POOL_NP, "NP holds only its allotment");
    fixed_len = 0;
    for (int v = 0; v < NUM_VCS; v++) fc_mode[ivc_of(v, CLS_NP)] = FC_NORMAL;
    wait_done(MAX_CYCLES);
  endtask

  // The partner holds VC0 P credits at zero while VC0 P asks for more than the pool holds, and
  // 17-cell VC1 writes must still be granted and sent
  task automatic run_vc_stall();
    int p0;
    longint start;
    bit data_only;
    p0 = ivc_of(0, CLS_P);
    data_only = $test$plusargs("data_only");
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);

    // Hold both credit types at zero, or only the data credits with headers to spare
    set_window(p0, FC_HOLD, data_only ? 64 : 0, 0);
    partner_restart();
    for (int k = 0; k < 24; k++) begin
      Tlp t;
      t = make_sized(0, CLS_P, 2);
      queue_tlp(t);
    end
    for (int n = 0; n < 1000; n++) step();
    $display("[%0d] VC0 P holds %0d cells with its partner %s at zero", cycle,
             u_dut.u_ecr.held_r[p0], data_only ? "data credits" : "credits");

    // Send VC1 writes past the stalled class
    start = cycle;
    for (int k = 0; k < 8; k++) begin
      Tlp t;
      t = make_sized(1, CLS_P, MAX_TLP_CELLS);
      queue_tlp(t);
    end
    while (!vc1_p_done() && cycle - start < 4000) step();
    $display("[%0d] VC1 writes %s %0d cycles after they were queued", cycle,
             vc1_p_done() ? "delivered" : "still waiting", cycle - start);
    check(vc1_p_done(), "VC1 writes sent while VC0 P is held at zero");

    // Release VC0 P
    fc_mode[p0] = FC_NORMAL;
    limit_hdr[p0] += 64;
    limit_data[p0] += 2000;
    wait_done(MAX_CYCLES);
  endtask

  // Moving TLPs of the stall and room tests, and what the bench saw while they waited
  Tlp movers[$];
  int moved;
  longint move_start;
  int kept_most;
  int lent_most;
  longint idle_most;

  // Queue TLPs of one size for a class at leaves 1 to 3 in turn
  task automatic queue_sized(int c, int cells, int count, output Tlp added[$]);
    added.delete();
    for (int k = 0; k < count; k++) begin
      Tlp t;
      t = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), cells);
      t.leaf = 1 + k % 3;
      queue_tlp(t);
      added.push_back(t);
    end
  endtask

  // Load a busy class with TLPs of one size and let it take what it may for 600 cycles
  task automatic load_busy(int busy, int cells, int count);
    Tlp added[$];
    queue_sized(busy, cells, count, added);
    for (int n = 0; n < 600; n++) step();
    $display("[%0d] class %0d: %0d TLPs sent, %0d cells lent", cycle, busy, used_hdr[busy],
             u_dut.u_ecr.held_r[busy]);
  endtask

  // Queue eight 17-cell TLPs of a class at leaves 1 to 3 and step until they are sent or 4,000
  // cycles have passed
  task automatic move_past(int move, int stalled[$]);
    int kept;
    longint idle_from;
    longint beats_seen;
    move_start = cycle;
    queue_sized(move, MAX_TLP_CELLS, 8, movers);
    moved = 0;
    kept_most = 0;
    lent_most = 0;
    idle_from = cycle;
    idle_most = 0;
    beats_seen = beats;
    while (moved < movers.size() && cycle - move_start < 4000) begin
      step();
      moved = 0;
      foreach (movers[i]) if (movers[i].delivered) moved++;

      // Track the stalled classes' lent cells and their part of the remainder by the bench's own
      // count
      kept = 0;
      foreach (stalled[i]) begin
        int lent;
        lent = lent_cells(stalled[i]);
        if (lent > POOL_RESERVE) kept += lent - POOL_RESERVE;
        if (lent > lent_most) lent_most = lent;
      end
      if (kept > kept_most) kept_most = kept;

      // Time the longest stretch without a beat on the link
      if (beats != beats_seen) idle_from = cycle;
      beats_seen = beats;
      if (cycle - idle_from > idle_most) idle_most = cycle - idle_from;
    end
  endtask

  // One or two classes take the shared remainder while they send and stall when their partner
  // credits run out. 17-cell TLPs of another class, on both lanes, must still be granted and sent
  // with the link never idle for the posted bound. A stalled class is lent only what its partner's
  // credit covers, so once that has left it holds no cells.
  task automatic run_class_stall();
    int stall;
    int stall2;
    int move;
    int move_hdr;
    int move_data;
    int guard;
    int busy;
    bit data_only;
    int on_lane[TX_LANES];
    int stalled[$];
    if (!$value$plusargs("stall=%d", stall)) stall = ivc_of(0, CLS_CPL);
    if (!$value$plusargs("stall2=%d", stall2)) stall2 = -1;
    if (!$value$plusargs("move=%d", move)) move = ivc_of(0, CLS_P);
    if (!$value$plusargs("move_hdr=%d", move_hdr)) move_hdr = 8;
    if (!$value$plusargs("move_data=%d", move_data)) move_data = 256;
    if (!$value$plusargs("guard=%d", guard)) guard = -1;
    // A class with a wide window may get TLPs queued behind the stalled ones
    if (!$value$plusargs("busy=%d", busy)) busy = -1;
    data_only = $test$plusargs("data_only");
    if ($test$plusargs("vc1_off")) cfg.vc1_en = 1'b0;
    stalled.push_back(stall);
    if (stall2 >= 0) stalled.push_back(stall2);
    budget_check = 1'b1;
    // Leave each lane idle often, so the moving TLPs start on either lane
    idle_pct = 50;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    set_window(move, FC_NORMAL, move_hdr, move_data);

    // Give an idle class a wide window
    if (guard >= 0) set_window(guard, FC_NORMAL, 32, 512);
    if (busy >= 0) set_window(busy, FC_NORMAL, 32, 512);

    // Give each stalled class room for eight 17-cell TLPs, in data credits only or in both kinds,
    // and return none
    foreach (stalled[i]) set_window(stalled[i], FC_HOLD, data_only ? 64 : 8, 256);
    partner_restart();
    $display("classes %p stall after 8 TLPs each (%s), class %0d must pass them, VC1 %s", stalled,
             data_only ? "data credits" : "header and data credits", move,
             cfg.vc1_en ? "enabled" : "disabled");
    if (guard >= 0) $display("class %0d idles with a window of 32 headers", guard);

    // Queue 12 TLPs of each stalled class at each of three leaves
    for (int k = 0; k < 36; k++) begin
      foreach (stalled[i]) begin
        Tlp t;
        t = make_sized(stalled[i] / NUM_CLASSES, cls_e'(stalled[i] % NUM_CLASSES), MAX_TLP_CELLS);
        t.leaf = 1 + k % 3;
        queue_tlp(t);
      end
    end
    for (int n = 0; n < 600 * stalled.size(); n++) step();
    foreach (stalled[i])
      $display(
          "[%0d] class %0d: %0d TLPs sent, %0d cells lent",
          cycle,
          stalled[i],
          used_hdr[stalled[i]],
          u_dut.u_ecr.held_r[stalled[i]]
      );

    // Queue twelve 17-cell TLPs of the busy class behind the stalled ones
    if (busy >= 0) load_busy(busy, MAX_TLP_CELLS, 12);

    // Queue eight 17-cell TLPs of the other class at the same leaves
    move_past(move, stalled);
    on_lane = '{default: 0};
    foreach (movers[i]) if (movers[i].arrived) on_lane[movers[i].arrival%2]++;
    $display(
        "[%0d] %0d of %0d TLPs of class %0d sent %0d cycles after they were queued, %0d and %0d started on lanes 0 and 1, link idle for at most %0d cycles",
        cycle, moved, movers.size(), move, cycle - move_start, on_lane[0], on_lane[1], idle_most);
    foreach (stalled[i]) begin
      int held;
      held = int'(u_dut.u_ecr.held_r[stalled[i]]);
      $display("[%0d] class %0d: %0d TLPs sent, %0d cells lent", cycle, stalled[i],
               used_hdr[stalled[i]], held);
      check(used_hdr[stalled[i]] == 8, $sformatf(
            "stalled class %0d sent what its partner allowed", stalled[i]));
      check(held == lent_cells(stalled[i]), $sformatf(
            "design lends %0d cells to class %0d, the bench counts %0d",
            held,
            stalled[i],
            lent_cells(
                stalled[i]
            )
            ));
    end
    check(moved == movers.size(), $sformatf(
          "class %0d sent while classes %p are stalled", move, stalled));
    check(idle_most < 2000, $sformatf(
          "link idle for %0d cycles while TLPs of class %0d wait, within the posted bound of 2000",
          idle_most,
          move
          ));
    check(on_lane[0] != 0 && on_lane[1] != 0, "TLPs of the moving class arrive on both lanes");
    $display("stalled classes held up to %0d cells each, %0d of the remainder together", lent_most,
             kept_most);
    check(kept_most <= POOL_SHARED - 14, $sformatf(
          "stalled classes keep up to %0d cells of the remainder, at most 18", kept_most));

    // Release the stalled classes
    foreach (stalled[i]) begin
      fc_mode[stalled[i]] = FC_NORMAL;
      limit_hdr[stalled[i]] += 32;
      limit_data[stalled[i]] += 1024;
    end
    wait_done(MAX_CYCLES);
  endtask

  // A class with a small window keeps asking for a few cells at a time while its partner returns
  // credit slowly, beside an idle class with a wide window. 17-cell TLPs of another class with a
  // small window must still be granted and sent while the busy class has TLPs waiting.
  task automatic run_room();
    int busy;
    int move;
    int none [$];
    busy = ivc_of(0, CLS_P);
    move = ivc_of(1, CLS_P);
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    set_window(ivc_of(0, CLS_CPL), FC_NORMAL, 32, 512);
    partner_restart();
    $display(
        "class %0d sends 5-cell TLPs from three leaves, class %0d must pass it, class %0d idles",
        busy, move, ivc_of(0, CLS_CPL));

    // Keep the busy class loaded for the whole test
    load_busy(busy, 5, 1000);

    // Queue eight 17-cell TLPs of the moving class at the same leaves
    move_past(move, none);
    $display(
        "[%0d] %0d of %0d TLPs of class %0d sent %0d cycles after they were queued, %0d TLPs of class %0d still queued",
        cycle, moved, movers.size(), move, cycle - move_start, queued_count(busy), busy);
    check(queued_count(busy) != 0, $sformatf(
          "class %0d still loaded while class %0d sends", busy, move));
    check(moved == movers.size(), $sformatf("class %0d sent beside the busy class %0d", move, busy
          ));
    wait_done(MAX_CYCLES);
  endtask

  // Two classes stall, one with a window of 16 headers and one of 8, while VC1 P (4 headers and 64
  // data credits) and VC0 P (8 headers) ask for 17-cell TLPs. Once the second stall ends, both
  // must be granted and sent within the posted bound while the first class still stalls.
  task automatic run_claim_room();
    int wide;
    int second;
    int room_class;
    int claim_class;
    int stalled[$];
    Tlp waiters[$];
    int sent;
    longint freed_at;
    wide = ivc_of(1, CLS_CPL);
    second = ivc_of(0, CLS_CPL);
    room_class = ivc_of(1, CLS_P);
    claim_class = ivc_of(0, CLS_P);
    stalled = '{wide, second};
    idle_pct = 50;
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    set_window(wide, FC_HOLD, 16, 256);
    set_window(second, FC_HOLD, 8, 256);
    set_window(room_class, FC_NORMAL, 4, 64);
    set_window(claim_class, FC_NORMAL, 8, 256);
    partner_restart();
    $display("classes %0d and %0d stall, classes %0d and %0d must be sent once class %0d resumes",
             wide, second, room_class, claim_class, second);

    // Stall both classes
    for (int k = 0; k < 24; k++) begin
      foreach (stalled[i]) begin
        Tlp t;
        if (k >= 9 && stalled[i] == second) continue;
        t = make_sized(stalled[i] / NUM_CLASSES, cls_e'(stalled[i] % NUM_CLASSES), MAX_TLP_CELLS);
        t.leaf = 1 + k % 3;
        queue_tlp(t);
      end
    end
    for (int n = 0; n < 1200; n++) step();
    foreach (stalled[i])
      $display(
          "[%0d] class %0d: %0d TLPs sent, %0d cells lent",
          cycle,
          stalled[i],
          used_hdr[stalled[i]],
          u_dut.u_ecr.held_r[stalled[i]]
      );

    // Queue four 17-cell TLPs of each waiting class and let both claims come up
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 2; i++) begin
        Tlp t;
        int c;
        c = i == 0 ? room_class : claim_class;
        t = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), MAX_TLP_CELLS);
        t.leaf = 1 + (k + i) % 3;
        queue_tlp(t);
        waiters.push_back(t);
      end
    end
    for (int n = 0; n < 400; n++) step();
    sent = 0;
    foreach (waiters[i]) if (waiters[i].delivered) sent++;
    $display("[%0d] %0d of %0d waiting TLPs sent while both classes stall", cycle, sent,
             waiters.size());

    // Resume the second class by returning its held credit, and time the waiting TLPs
    fc_mode[second] = FC_NORMAL;
    freed_at = cycle;
    sent = 0;
    while (sent < waiters.size() && cycle - freed_at < 4000) begin
      step();
      sent = 0;
      foreach (waiters[i]) if (waiters[i].delivered) sent++;
    end
    $display(
        "[%0d] %0d of %0d waiting TLPs sent %0d cycles after class %0d resumed, class %0d: %0d cells lent",
        cycle, sent, waiters.size(), cycle - freed_at, second, wide, u_dut.u_ecr.held_r[wide]);
    check(used_hdr[wide] == 8, $sformatf("first class %0d sent what its partner allowed", wide));
    check(sent == waiters.size() && cycle - freed_at < 2000, $sformatf(
          "classes %0d and %0d sent within the posted bound of 2000 cycles beside stalled class %0d",
          room_class,
          claim_class,
          wide
          ));

    // Release the first class
    fc_mode[wide] = FC_NORMAL;
    limit_hdr[wide] += 32;
    limit_data[wide] += 1024;
    wait_done(MAX_CYCLES);
  endtask

  // Cells of a class that the leaves hold or that granted TLPs still take, by the bench's count
  function automatic int lent_cells(int c);
    int n;
    n = stuck_cells(c);
    for (int s = 0; s < NUM_LEAVES; s++) n += balance[s][c];
    return n;
  endfunction

  function automatic int stuck_cells(int c);
    int n;
    n = 0;
    foreach (tlps[i]) begin
      Tlp t;
      t = tlps[i];
      if (ivc_of(t.vc, t.cls) == c && t.granted != 0 && !t.delivered && !t.dropped) begin
        n += t.granted;
        if (rx_tlp == t) n -= rx_pos;
      end
    end
    return n;
  endfunction

  // Keep 24 TLPs of a class queued at leaves 1 to 3, of one size or of random sizes
  function automatic void top_up(int c, int size);
    while (queued_count(
        c
    ) < 24) begin
      Tlp t;
      t = make_sized(
          c / NUM_CLASSES,
          cls_e'(c % NUM_CLASSES),
          size != 0 ? size : 1 + int'($urandom % MAX_TLP_CELLS)
      );
      t.leaf = 1 + int'($urandom % 3);
      queue_tlp(t);
    end
  endfunction

  // One class sends while its partner returns credit, and at random points the partner stops
  // returning it. Every TLP granted before or after the stop must then leave on the credit left at
  // the stop, so none stays in staging or in the fabric, and the lender's lent cells and TLPs must
  // match the bench's count of balances and TLPs not yet sent.
  task automatic run_cover();
    int c;
    int hdr;
    int data;
    int size;
    int rounds;
    int ahead;
    if (!$value$plusargs("class=%d", c)) c = ivc_of(0, CLS_P);
    // The P class of a completion class may send beside it and stop with it
    if (!$value$plusargs("ahead=%d", ahead)) ahead = -1;
    if (!$value$plusargs("hdr=%d", hdr)) hdr = 8;
    if (!$value$plusargs("data=%d", data)) data = 256;
    // Cells a TLP, or 0 for random sizes up to MAX_TLP_CELLS
    if (!$value$plusargs("size=%d", size)) size = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    for (int k = 0; k < NUM_IVCS; k++) set_window(k, FC_NORMAL, 8, 256);
    set_window(c, FC_NORMAL, hdr, data);
    if (ahead >= 0) set_window(ahead, FC_NORMAL, 4, 64);
    stop_also = ahead;
    budget_check = 1'b1;
    partner_restart();
    $display("class %0d with a window of %0d headers and %0d data credits, TLPs of %0s cells", c,
             hdr, data, size != 0 ? $sformatf("%0d", size) : "1 to 17");
    if (ahead >= 0)
      $display(
          "class %0d sends beside it with 4 headers and 64 data credits and stops with it", ahead
      );
    for (int round = 0; round < rounds; round++) begin
      int load;
      int avail_hdr;
      int avail_data;
      int stay;
      int kept;
      load = 300 + int'($urandom % 700);
      for (int n = 0; n < load; n++) begin
        top_up(c, size);
        if (ahead >= 0) top_up(ahead, 0);
        step();
      end

      // Stop the partner's returns
      stop_class = c;
      stop_at = cycle + 1;
      stop_armed = 1'b1;
      while (stop_armed) begin
        top_up(c, size);
        if (ahead >= 0) top_up(ahead, 0);
        step();
      end
      avail_hdr  = limit_hdr[c] - used_hdr[c];
      avail_data = limit_data[c] - used_data[c];

      // Let what the credit allows leave
      for (int n = 0; n < 1500; n++) begin
        top_up(c, size);
        if (ahead >= 0) top_up(ahead, 0);
        step();
      end
      stay = stuck_cells(c);
      kept = lent_cells(c);
      $display(
          "[%0d] round %0d: stop at cycle %0d with %0d cells lent, %0d headers and %0d data credits left; %0d cells left, %0d granted and %0d given back since, %0d stay and %0d are balance, %0d TLPs lent",
          cycle, round, stop_at, stop_held, avail_hdr, avail_data, stop_left, stop_granted,
          stop_given, stay, kept - stay, budget_tlps(c));
      // The stopped classes keep at most 18 cells of the remainder beyond their reserves
      stay = kept > POOL_RESERVE ? kept - POOL_RESERVE : 0;
      if (ahead >= 0 && lent_cells(ahead) > POOL_RESERVE) stay += lent_cells(ahead) - POOL_RESERVE;
      check(stay <= POOL_SHARED - 14, $sformatf(
            "round %0d: the stopped classes keep %0d cells of the remainder, at most 18", round, stay));
      check(int'(u_dut.u_ecr.held_r[c]) == kept, $sformatf(
            "round %0d: design lends %0d cells to class %0d, the bench counts %0d",
            round,
            u_dut.u_ecr.held_r[c],
            c,
            kept
            ));
      check(int'(u_dut.u_ecr.lent_tlps_r[c]) == budget_tlps(c), $sformatf(
            "round %0d: design lends %0d TLPs to class %0d, the bench counts %0d",
            round,
            u_dut.u_ecr.lent_tlps_r[c],
            c,
            budget_tlps(
                c
            )
            ));

      // Return the credits again
      stop_done  = 1'b0;
      fc_mode[c] = FC_NORMAL;
      if (ahead >= 0) fc_mode[ahead] = FC_NORMAL;
    end
    wait_done(MAX_CYCLES);
  endtask

  // VC1 P and VC1 Cpl send one 1-cell TLP from each leaf every 180 to 220 cycles, so each leaf
  // keeps a 9-cell balance of each that the idle release never returns. 17-cell writes of VC0 P,
  // covered by their partner, must still be granted within a few hundred cycles of their asks.
  task automatic run_recall();
    int p;
    int writes;
    int sent;
    longint next_at[NUM_LEAVES][2];
    longint start;
    Tlp movers_here[$];
    p = ivc_of(0, CLS_P);
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 32, 512);
    partner_restart();
    $display(
        "VC1 P and Cpl trickle one 1-cell TLP per leaf every 180 to 220 cycles, VC0 P writes must pass");
    for (int s = 0; s < NUM_LEAVES; s++) begin
      next_at[s][0] = cycle + longint'($urandom % 200);
      next_at[s][1] = cycle + longint'($urandom % 200);
    end
    writes = 0;
    start  = cycle;
    while (cycle - start < 6000) begin
      // Keep the trickle going
      for (int s = 0; s < NUM_LEAVES; s++) begin
        for (int k = 0; k < 2; k++) begin
          if (cycle >= next_at[s][k]) begin
            Tlp t;
            t = make_sized(1, k == 0 ? CLS_P : CLS_CPL, 1);
            t.leaf = s;
            queue_tlp(t);
            next_at[s][k] = cycle + 180 + longint'($urandom % 41);
          end
        end
      end

      // Queue a VC0 P write at leaves 1 to 3 every 60 cycles once the balances have built up
      if (cycle - start >= 1000 && cycle - start < 5000 && (cycle - start) % 60 == 0) begin
        Tlp t;
        t = make_sized(0, CLS_P, MAX_TLP_CELLS);
        t.leaf = 1 + writes % 3;
        queue_tlp(t);
        movers_here.push_back(t);
        writes++;
      end
      step();
    end
    sent = 0;
    foreach (movers_here[i]) if (movers_here[i].delivered) sent++;
    $display(
        "[%0d] %0d of %0d VC0 P writes sent, longest VC0 P wait for a grant %0d cycles, %0d recalls, VC1 P and Cpl lent %0d and %0d cells",
        cycle, sent, writes, grant_wait_most[p], recalls_seen, u_dut.u_ecr.held_r[ivc_of(1, CLS_P
        )], u_dut.u_ecr.held_r[ivc_of(1, CLS_CPL)]);
    check(recalls_seen != 0, "the lender recalls the idle balances");
    check(
        grant_wait_most[p] <= 400, $sformatf(
        "VC0 P asks granted within 400 cycles beside the trickle (longest %0d)", grant_wait_most[p]
        ));
    check(sent >= writes - 4, $sformatf(
          "VC0 P writes sent beside the trickle (%0d of %0d)", sent, writes));
    wait_done(MAX_CYCLES);
  endtask

  // A class with a window of one header and 32 data credits sends 1-cell TLPs, each of whose asks
  // is for 9 cells and 9 TLPs. Every grant must be trimmed to one TLP, and every TLP must leave.
  task automatic run_trim();
    int p;
    int count;
    p = ivc_of(0, CLS_P);
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    set_window(p, FC_NORMAL, 1, 32);
    partner_restart();
    $display("class %0d with a window of 1 header and 32 data credits sends 1-cell TLPs", p);
    count = 0;
    for (int round = 0; round < 20; round++) begin
      for (int s = 0; s < NUM_LEAVES; s++) begin
        Tlp t;
        t = make_sized(0, CLS_P, 1);
        t.leaf = s;
        queue_tlp(t);
        count++;
      end
      for (int n = 0; n < 100 + int'($urandom % 200); n++) step();
    end
    wait_done(MAX_CYCLES);
    $display("[%0d] %0d TLPs of class %0d, %0d delivered, at most %0d TLPs a grant", cycle, count,
             p, delivered_count, grant_tlps_most[p]);
    check(grant_tlps_most[p] == 1, $sformatf(
          "grants to class %0d trimmed to one TLP (up to %0d)", p, grant_tlps_most[p]));
    check(undelivered(p) == 0, $sformatf("every TLP of class %0d sent", p));
  endtask

  function automatic bit vc1_p_done();
    foreach (tlps[i]) if (tlps[i].vc == 1 && tlps[i].cls == CLS_P && !tlps[i].delivered) return 0;
    return 1;
  endfunction

  // TLPs cut short by a synthetic or early end cell, granted by their headers
  task automatic run_cut();
    budget_check = 1'b1;
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    partner_restart();
    cut_pct = 50;
    make_random(num_tlps, 128);
    wait_done(MAX_CYCLES);
    cut_pct = 0;
    $display("%0d TLPs cut short", cut_count);
    check(cut_count > num_tlps / 5, "TLPs cut short");
  endtask

  // Single-cell TLPs that all ask for acks arrive on both lanes at once, two start cells a cycle
  task automatic run_ack_burst();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    ready_force = 1;
    idle_pct = 0;
    for (int k = 0; k < num_tlps; k++) begin
      Tlp t;
      int c;
      c = k % NUM_IVCS;
      t = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), 1);
      if (!t.ack_req) begin
        t.ack_req = 1'b1;
        t.ack_tag = ack_tag_t'($urandom);
      end
      queue_tlp(t);
    end
    wait_done(MAX_CYCLES);
    check(two_starts > 100 && two_starts_one_class > 10,
          "two start cells in one cycle, also of one class");
  endtask

  // Share of the link each VC takes from a saturated egress, against the VC weights. Every TLP is
  // a 256-byte write, so the byte share equals the TLP share, which the weights fix at
  // (weight + 1) / (both weights + 2) while both VCs have TLPs ready.
  task automatic run_weights();
    int weight[NUM_VCS];
    int loaded[NUM_VCS];
    int window;
    int vc0_every;
    int offered;
    bit one_leaf;
    real expect_share;
    real share;
    real link_share;
    real tolerance;
    if (!$value$plusargs("w0=%d", weight[0])) weight[0] = 0;
    if (!$value$plusargs("w1=%d", weight[1])) weight[1] = 0;
    if (!$value$plusargs("window=%d", window)) window = 8000;
    // VC0 may instead get one TLP every vc0_every cycles, less than its weighted share
    if (!$value$plusargs("vc0_every=%d", vc0_every)) vc0_every = 0;
    loaded[0] = vc0_every == 0;
    loaded[1] = !$test$plusargs("vc1_idle");
    one_leaf = $test$plusargs("one_leaf");
    tolerance = 0.02;
    cfg.vc0_weight = 4'(weight[0]);
    cfg.vc1_weight = 4'(weight[1]);
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    if (!$test$plusargs("ready=")) ready_force = 1;
    idle_pct  = 0;
    fixed_len = 64;
    $display("VC weight fields %0d and %0d, VC1 %s, %s, leaves ask again %0d cycles after a grant",
             weight[0], weight[1], loaded[1] ? "loaded" : "idle",
             one_leaf ? "each VC from one leaf" : "both VCs from every leaf", ask_gap);

    // Queue both VCs deep enough to stay loaded through the window
    for (int k = 0; k < 1600; k++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (loaded[v]) begin
          Tlp t;
          t = make_tlp(v, CLS_P, 64);
          if (one_leaf) t.leaf = v;
          queue_tlp(t);
        end
      end
    end

    // Measure after the staging has filled
    for (int n = 0; n < 2000; n++) begin
      if (vc0_every != 0 && n % vc0_every == 0) queue_slow_vc0(one_leaf);
      step();
    end
    ready_cycles = 0;
    beats = 0;
    vc_dws = '{default: 0};
    vc_tlps = '{default: 0};
    for (int n = 0; n < window; n++) begin
      if (vc0_every != 0 && n % vc0_every == 0) queue_slow_vc0(one_leaf);
      step();
      if (n % 2000 == 1999)
        $display(
            "[%0d] window %0d cycles: VC0 %0d TLPs, VC1 %0d TLPs",
            cycle,
            n + 1,
            vc_tlps[0],
            vc_tlps[1]
        );
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (loaded[v])
        check(undelivered(ivc_of(v, CLS_P)) > 20, $sformatf("VC%0d still loaded at window end", v));
    end

    // A VC0 that asks for less than its share takes what it asks, and VC1 the rest of the link
    if (vc0_every != 0) begin
      $display("VC0 offered one TLP every %0d cycles: %0d TLPs sent, %0d waiting at the window end",
               vc0_every, vc_tlps[0], undelivered(ivc_of(0, CLS_P)));
      check(undelivered(ivc_of(0, CLS_P)) <= 4, "VC0 keeps up with what it is offered");
      offered = (window + vc0_every - 1) / vc0_every;
      check(vc_tlps[0] >= offered - 5 && vc_tlps[0] <= offered + 5, $sformatf(
            "VC0 sends the %0d TLPs offered in the window within 5, sent %0d", offered, vc_tlps[0]
            ));
    end else if (loaded[1]) expect_share = real'(weight[0] + 1) / real'(weight[0] + weight[1] + 2);
    else expect_share = 1.0;
    share = real'(vc_dws[0]) / real'(vc_dws[0] + vc_dws[1]);
    link_share = real'(beats) / real'(ready_cycles);
    $display("VC0 %0d DWs in %0d TLPs, VC1 %0d DWs in %0d TLPs: VC0 share %0.4f", vc_dws[0],
             vc_tlps[0], vc_dws[1], vc_tlps[1], share);
    $display("%0d beats in %0d cycles, %0.4f of the link", beats, ready_cycles, link_share);
    if (vc0_every == 0)
      check(share >= expect_share - tolerance && share <= expect_share + tolerance, $sformatf(
            "VC0 byte share %0.4f within %0.2f of %0.4f", share, tolerance, expect_share));
    if (!loaded[1]) check(vc_tlps[1] == 0, "idle VC1 sends nothing");
    check(link_share >= 0.98, "the VCs together keep the link busy");
    wait_done(MAX_CYCLES);
  endtask

  // Queue one VC0 write of the weights test
  function automatic void queue_slow_vc0(bit one_leaf);
    Tlp t;
    t = make_tlp(0, CLS_P, 64);
    if (one_leaf) t.leaf = 0;
    queue_tlp(t);
  endfunction

  // One leaf asks for 17 cells of VC0 P while 9-cell asks of three other classes from the other
  // leaves arrive faster than the link drains them. Each ask must be granted within a bound.
  task automatic run_shared_wait();
    int p;
    int big;
    int waits;
    int worst;
    longint asked_from;
    longint stop;
    p = ivc_of(0, CLS_P);
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    ready_force = 1;
    idle_pct = 0;
    big = 0;
    waits = 0;
    worst = 0;
    asked_from = -1;
    stop = cycle + 8000;
    while (cycle < stop) begin
      // Keep every small class busy at leaves 1 to 3
      for (int s = 1; s < NUM_LEAVES; s++) begin
        for (int c = 0; c < NUM_IVCS; c++) begin
          if (c % NUM_CLASSES == int'(CLS_NP) || c == p || waiting[s][c].size() >= 3) continue;
          begin
            Tlp t;
            t = make_sized(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), 9);
            t.leaf = s;
            queue_tlp(t);
          end
        end
      end
      if (waiting[0][p].size() < 2) begin
        Tlp t;
        t = make_sized(0, CLS_P, MAX_TLP_CELLS);
        t.leaf = 0;
        queue_tlp(t);
        big++;
      end
      step();

      // Time each ask of leaf 0 to its grant. The leaf may ask again in the cycle of a grant, so
      // a new ask also ends the wait of the one before.
      if (asked_from >= 0 && (asked[0][p] == 0 || asked_at[0][p] != asked_from)) begin
        waits++;
        if (int'(cycle - asked_from) > worst) worst = int'(cycle - asked_from);
        asked_from = -1;
      end
      if (asked[0][p] != 0 && asked_from < 0) asked_from = asked_at[0][p];
    end
    if (asked_from >= 0 && int'(cycle - asked_from) > worst) worst = int'(cycle - asked_from);
    $display("[%0d] %0d asks of 17 cells granted, longest wait %0d cycles, %0d writes queued",
             cycle, waits, worst, big);
    check(waits >= 20, $sformatf("17-cell asks keep being granted (%0d granted)", waits));
    check(worst <= 400, $sformatf("17-cell ask granted within 400 cycles (longest %0d)", worst));
    wait_done(MAX_CYCLES);
  endtask

  // Zero-load latency, lane input to the first beat on the link
  task automatic run_latency();
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_INF, 0, 0);
    partner_restart();
    ready_pct = 100;
    idle_pct  = 0;
    for (int n = 0; n < 50; n++) step();
    for (int k = 0; k < 24; k++) begin
      Tlp t;
      int c;
      c = k % NUM_IVCS;
      t = make_tlp(c / NUM_CLASSES, cls_e'(c % NUM_CLASSES), 8);
      queue_tlp(t);
      while (!t.delivered) step();
      for (int n = 0; n < 20; n++) step();
      // The lane cell is driven in the cycle after t.arrival / 2 was counted
      $display("TLP %0d class %0d: %0d cycles", t.id, c, t.sent - t.arrival / 2 - 1);
      check(t.sent - t.arrival / 2 - 1 <= 4, $sformatf("TLP %0d zero-load latency", t.id));
    end
  endtask

  // A UR completion that this port injected for its own request, with its link stamp
  function automatic Tlp make_own_ur(int stamp, bit remote);
    Tlp t;
    logic [31:0] hdr[4];
    t = new();
    t.id = tlps.size();
    t.leaf = pick_leaf();
    t.vc = 0;
    t.cls = CLS_CPL;
    t.req_id = 16'h0100;
    t.tag = 8'(t.id);
    t.src_port = PORT_W'(PORT_ID);
    t.inj = 1'b1;
    // A drain completion is injected at the egress port of its request
    if (remote) t.src_port = PORT_W'(PORT_ID + 1 + int'($urandom % (MAX_PORTS - 1)));
    t.plane = PLANE_W'($urandom);
    t.ack_req = ($urandom % 4) != 0;
    t.ack_tag = ack_tag_t'($urandom);
    hdr = '{default: '0};
    hdr[0] = {FMT_3DW, TYP_CPL, 24'h0};
    hdr[1] = {16'h0028, CPL_UR, 1'b0, 12'd4};
    hdr[2] = {t.req_id, t.tag, 8'h00};
    hdr[3] = {t.id[29:0], 2'b00};
    pack_tlp(t, hdr, 0);

    // The stamp is on the staged cell only, the link sees the cell without it
    t.cells[0][STAMP_VALID_BIT] = 1'b1;
    t.cells[0][STAMP_GEN_LSB+:LINK_GEN_W] = LINK_GEN_W'(stamp);
    tlps.push_back(t);
    return t;
  endfunction

  // UR completions for this port's requests held for lack of partner Cpl credit across a
  // one-cycle link-down, injected at this port or, with +remote, at another port. Those stamped
  // before it, staged or arriving after it, are dropped without a report; those stamped after it
  // are sent once the partner grants credit.
  task automatic run_own_ur();
    int cpl0;
    int downs;
    bit remote;
    Tlp old_ones[$];
    Tlp new_ones[$];
    cpl0   = int'(CLS_CPL);
    downs  = 0;
    remote = $test$plusargs("remote");
    $display("UR completions injected at %s", remote ? "other ports" : "this port");
    for (int c = 0; c < NUM_IVCS; c++) set_window(c, FC_NORMAL, 8, 256);
    set_window(cpl0, FC_HOLD, 0, 256);
    partner_restart();
    for (int round = 0; round < 9; round++) begin
      int staged_before;
      int sent_before;
      Tlp held[$];
      Tlp fresh[$];

      // Stage completions while the link takes no beat. The lender lends Cpl only what the
      // partner's credit covers, so the partner has headers for them until the link-down.
      limit_hdr[cpl0] = used_hdr[cpl0] + 8;
      ready_force = 0;
      for (int k = 0; k < 8; k++) begin
        Tlp t;
        t = make_own_ur(downs, remote);
        queue_tlp(t);
        old_ones.push_back(t);
        held.push_back(t);
      end
      staged_before = 0;
      for (int n = 0; n < 2000 && staged_before < 8; n++) begin
        step();
        staged_before = 0;
        foreach (held[i]) if (held[i].arrived && !held[i].delivered) staged_before++;
      end
      check(staged_before >= 8, $sformatf(
            "round %0d: %0d old completions staged", round, staged_before));

      // Take the link down for one cycle
      foreach (old_ones[i]) old_ones[i].maybe_dropped = 1'b1;
      link_up <= 1'b0;
      step();
      partner_restart();
      return_credits();
      link_up <= 1'b1;
      ready_force = -1;
      downs++;

      // Completions stamped before the link-down that arrive after it, mixed with new ones
      for (int k = 0; k < 6; k++) begin
        Tlp t;
        t = make_own_ur(k % 2 == 0 ? downs - 1 : downs, remote);
        if (k % 2 == 0) begin
          t.maybe_dropped = 1'b1;
          old_ones.push_back(t);
        end else begin
          fresh.push_back(t);
          new_ones.push_back(t);
        end
        queue_tlp(t);
      end
      for (int n = 0; n < 200; n++) step();

      // Grant credit for exactly the new completions
      sent_before = delivered_count;
      limit_hdr[cpl0] += fresh.size();
      for (int n = 0; n < 400; n++) step();
      foreach (fresh[i])
      check(fresh[i].delivered, $sformatf("round %0d: new completion %0d sent", round, fresh[i].id
            ));
      check(delivered_count - sent_before == fresh.size(), $sformatf(
            "round %0d: %0d completions sent for %0d new ones",
            round,
            delivered_count - sent_before,
            fresh.size()
            ));
    end

    // A completion from before a link-down is never sent, nor reported
    foreach (old_ones[i])
      check(!old_ones[i].delivered && !old_ones[i].dropped, $sformatf(
            "old completion %0d neither sent nor reported", old_ones[i].id));
    $display("%0d old completions dropped, %0d new ones sent over %0d link-downs", old_ones.size(),
             new_ones.size(), downs);
    set_window(cpl0, FC_NORMAL, 8, 256);
    limit_hdr[cpl0] += 8;
    limit_data[cpl0] += 256;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tlps=%d", num_tlps)) num_tlps = 2000;
    if (!$value$plusargs("fabric_delay=%d", fabric_delay)) fabric_delay = 0;
    if (!$value$plusargs("ask_gap=%d", ask_gap)) ask_gap = 0;
    pair_ask = $test$plusargs("pair_ask");
    // Only the leaves of one VC may ask for two TLPs at once
    if (!$value$plusargs("pair_ask_vc=%d", pair_ask_vc)) pair_ask_vc = -1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 82;
    if (!$value$plusargs("idle=%d", idle_pct)) idle_pct = 20;
    if (!$value$plusargs("drain_pop=%d", drain_pop_base)) drain_pop_base = 30;
    drain_pop_pct = drain_pop_base;
    drain_stall_until = 0;
    drain_count = 0;
    drain_ready = 1'b0;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    cycle = 0;
    last_progress = 0;
    cfg = '0;
    cfg.mps = MPS_512;
    if (test_name == "mps") cfg.mps = $urandom % 2 ? MPS_128 : MPS_256;
    cfg.vc0_weight = 4'($urandom % 4);
    cfg.vc1_weight = 4'($urandom % 4);
    cfg.link_up = 1'b1;
    cfg.vc1_en = 1'b1;
    ready_force = -1;
    pair_class = -1;
    link_up = 1'b1;
    lane_valid = '0;
    lane_cell = '0;
    tx_ready = 1'b0;
    pc_hdr = '0;
    pc_data = '0;
    pc_hdr_inf = '0;
    pc_data_inf = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      lane_tlp[0][c] = -1;
      lane_tlp[1][c] = -1;
    end
    for (int l = 0; l < TX_LANES; l++) lane_crd[l] = TX_LANE_CRD_INIT;
    leaf_mask = 'hf;
    ecr_auto = 1'b1;
    fastest_grant = 1000;
    ecr_valid = '0;
    ecr = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    models_on = 1'b1;
    if (test_name == "random" || test_name == "mps") run_random();
    else if (test_name == "case2") run_case2();
    else if (test_name == "drain") run_drain();
    else if (test_name == "latency") run_latency();
    else if (test_name == "rate") run_rate();
    else if (test_name == "reset") run_reset();
    else if (test_name == "partial") run_partial();
    else if (test_name == "vc1_restart") run_vc1_restart();
    else if (test_name == "np_cut") run_np_cut();
    else if (test_name == "storm") run_storm();
    else if (test_name == "lanes17") run_lanes17();
    else if (test_name == "grant_order") run_grant_order();
    else if (test_name == "four") run_four();
    else if (test_name == "release") run_release();
    else if (test_name == "np_stall") run_np_stall();
    else if (test_name == "vc_stall") run_vc_stall();
    else if (test_name == "class_stall") run_class_stall();
    else if (test_name == "room") run_room();
    else if (test_name == "claim_room") run_claim_room();
    else if (test_name == "cover") run_cover();
    else if (test_name == "recall") run_recall();
    else if (test_name == "trim") run_trim();
    else if (test_name == "cut") run_cut();
    else if (test_name == "ack_burst") run_ack_burst();
    else if (test_name == "weights") run_weights();
    else if (test_name == "shared_wait") run_shared_wait();
    else if (test_name == "own_ur") run_own_ur();
    else check(1'b0, $sformatf("unknown test %s", test_name));
    for (int n = 0; n < 200; n++) step();
    finish_checks();
    ready_force = 1;
    link_up <= 1'b1;
    check_pool_full();
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
