// Receive port and routing smoke testbench

`timescale 1ns / 1ps

module bpsw_rx_tb;
  import bpsw_pkg::*;

  localparam int PPL = 2;
  localparam int NPORTS = 4 * PPL;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int REL_DELAY = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  port_cfg_t [MAX_PORTS-1:0] cfg;

  // Two receive ports, the two lanes of leaf 0
  logic [PPL-1:0] rx_valid, rx_sop, rx_eop, link_up;
  logic [PPL-1:0][CELL_W-1:0] rx_data;
  logic [PPL-1:0][DW_CNT_W-1:0] rx_dw_cnt;
  logic [PPL-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] fc_hdr;
  logic [PPL-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] fc_data;
  logic [PPL-1:0] inj_valid, inj_ready;
  inj_t [PPL-1:0] inj;
  logic [PPL-1:0] route_valid, rsp_valid;
  route_req_t [PPL-1:0] route_req;
  route_rsp_t [PPL-1:0] rsp;
  logic [PPL-1:0] wr_valid, wr_sop, wr_eop, wr_nullify;
  logic [PPL-1:0][CELL_W-1:0] wr_data;
  logic [PPL-1:0] head_valid;
  buf_ptr_t [PPL-1:0] head;
  logic [PPL-1:0] enq_valid, enq_vc;
  desc_t [PPL-1:0] enq_desc;
  logic [PPL-1:0] rel_valid;
  rel_t [PPL-1:0] rel;
  logic [PPL-1:0] err_valid;
  err_ev_t [PPL-1:0] err;
  logic [PPL-1:0] ur_done;

  for (genvar p = 0; p < PPL; p++) begin : g_rx
    bpsw_rx #(
        .PORT_ID       (p),
        .PORTS_PER_LEAF(PPL)
    ) u_rx (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_cfg          (cfg[p]),
        .i_rx_valid     (rx_valid[p]),
        .i_rx_sop       (rx_sop[p]),
        .i_rx_eop       (rx_eop[p]),
        .i_rx_data      (rx_data[p]),
        .i_rx_dw_cnt    (rx_dw_cnt[p]),
        .i_link_up      (link_up[p]),
        .o_fc_hdr       (fc_hdr[p]),
        .o_fc_data      (fc_data[p]),
        .i_inj_valid    (inj_valid[p]),
        .i_inj          (inj[p]),
        .o_inj_ready    (inj_ready[p]),
        .o_route_valid  (route_valid[p]),
        .o_route_req    (route_req[p]),
        .i_route_valid  (rsp_valid[p]),
        .i_route_rsp    (rsp[p]),
        .o_wr_valid     (wr_valid[p]),
        .o_wr_sop       (wr_sop[p]),
        .o_wr_eop       (wr_eop[p]),
        .o_wr_nullify   (wr_nullify[p]),
        .o_wr_data      (wr_data[p]),
        .i_wr_head_valid(head_valid[p]),
        .i_wr_head      (head[p]),
        .i_buf_units    (buf_units[p]),
        .o_enq_valid    (enq_valid[p]),
        .o_enq_vc       (enq_vc[p]),
        .o_enq_desc     (enq_desc[p]),
        .i_rel_valid    (rel_valid[p]),
        .i_rel          (rel[p]),
        .i_ur_done      (ur_done[p]),
        .o_err_valid    (err_valid[p]),
        .o_err          (err[p])
    );
  end

  bpsw_route #(
      .LEAF_ID       (0),
      .PORTS_PER_LEAF(PPL)
  ) u_route (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_req_valid(route_valid),
      .i_req      (route_req),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (route_rsp)
  );

  // Turn the routing answer into a terminated message where a test asks for it
  route_rsp_t [PPL-1:0] route_rsp;
  logic [PPL-1:0] force_msg = '0;

  for (genvar p = 0; p < PPL; p++) begin : g_force
    always_comb begin
      rsp[p] = route_rsp[p];
      if (force_msg[p]) rsp[p].disp = RDISP_MSG;
    end
  end

  always #1 clk = !clk;

  int stored_cells_tb[PPL];
  int stored_descs_tb[PPL];
  int put_cells_tb[PPL];

  // Cells a header declares
  function automatic int hdr_cells(logic [127:0] hdr);
    tlp_dw0_t d0;
    int payload;
    d0 = hdr[31:0];
    payload = !d0.fmt[1] ? 0 : (d0.length == 0) ? 1024 : int'(d0.length);
    return (4 + payload + int'(d0.td) + 7) / 8;
  endfunction

  // Buffer model: a running head address per port, and units held as if TLPs
  // left in arrival order, plus units a test strands on purpose
  logic [PPL-1:0][UNIT_W:0] buf_units;
  int strand_units[PPL] = '{default: 0};

  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      buf_units[p] = (UNIT_W + 1)'((put_cells_tb[p] + 2) / 2 + strand_units[p]);
    end
  end

  logic [PPL-1:0][ BUF_HEAD_LAT:0] sop_pipe;
  buf_ptr_t [PPL-1:0] next_head;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      sop_pipe[p] <= {sop_pipe[p][BUF_HEAD_LAT-1:0], wr_valid[p] && wr_sop[p] && rst_n};
      if (sop_pipe[p][BUF_HEAD_LAT-1]) next_head[p] <= next_head[p] + 9'd37;
    end
  end

  for (genvar p = 0; p < PPL; p++) begin : g_head
    assign head_valid[p] = sop_pipe[p][BUF_HEAD_LAT-1];
    assign head[p] = next_head[p];
  end

  // Records of what the ports wrote, queued and reported
  typedef struct {
    int cells;
    bit nullify;
    bit eop;
    logic [CELL_W-1:0] first;
  } wr_rec_t;
  typedef struct {
    desc_t desc;
    logic vc;
    buf_ptr_t head;
  } enq_rec_t;

  wr_rec_t wr_q[PPL][$];
  enq_rec_t enq_q[PPL][$];
  err_ev_t err_q[PPL][$];
  int wr_cells[PPL];
  logic [CELL_W-1:0] wr_first[PPL];
  buf_ptr_t head_q[PPL][$];
  int rel_wait[PPL][$];
  rel_t rel_pending[PPL][$];
  bit hold_release = 0;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    for (int p = 0; p < PPL; p++) begin
      if (rst_n && head_valid[p]) head_q[p].push_back(head[p]);
      if (rst_n && wr_valid[p]) begin
        if (wr_sop[p]) begin
          wr_cells[p] = 0;
          wr_first[p] = wr_data[p];
        end
        wr_cells[p]++;
        // A TLP closes at its end cell, or earlier at a nullified cell without one
        if (wr_eop[p] || wr_nullify[p]) begin
          wr_q[p].push_back('{wr_cells[p], wr_nullify[p], wr_eop[p], wr_first[p]});
        end
        // Count the cell, and the cells the buffer pads after an early close
        put_cells_tb[p]++;
        if (wr_nullify[p] && !wr_eop[p]) put_cells_tb[p] += hdr_cells(wr_first[p][127:0]) - wr_cells[p];
      end
      if (rst_n && enq_valid[p]) begin
        enq_q[p].push_back('{enq_desc[p], enq_vc[p], head[p]});
        rel_wait[p].push_back(cycle + REL_DELAY);
        rel_pending[p].push_back('{vc: enq_vc[p], cls: enq_desc[p].cls, cells: enq_desc[p].cells,
                                 inj: enq_desc[p].inj});
      end
      if (rst_n && err_valid[p]) err_q[p].push_back(err[p]);
    end
  end

  // Release stored TLPs a while after their enqueue, skipping held classes
  bit [NUM_CLASSES-1:0] hold_cls = '0;

  always @(posedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      int k;
      k = -1;
      if (rel_wait[p].size() > 0 && rel_wait[p][0] <= cycle && !hold_release) begin
        for (int i = 0; i < rel_pending[p].size() && k < 0; i++) begin
          if (!hold_cls[rel_pending[p][i].cls]) k = i;
        end
      end
      if (k >= 0) begin
        void'(rel_wait[p].pop_front());
        rel_valid[p] <= 1'b1;
        rel[p] <= rel_pending[p][k];
        rel_pending[p].delete(k);
      end else begin
        rel_valid[p] <= 1'b0;
      end
    end
  end

  // Error unit model: one UR completion per NP answered with UR, in order.
  // Those queued while the link is down are dropped one a cycle, behind one
  // that is already offered for injection (due and held by hold_ur).
  localparam int UR_DELAY = 20;
  int ur_due[PPL][$];
  int ur_held[PPL];
  int ur_done_count[PPL];
  int ur_stale[PPL];
  bit ur_keep[PPL];
  bit ur_link_r[PPL];
  bit hold_ur = 0;
  int ur_allow = 0;

  function automatic bit hdr_np(logic [127:0] hdr);
    tlp_dw0_t d0;
    d0 = hdr[31:0];
    case (d0.typ)
      TYP_MEM, TYP_MEM_LK: return !d0.fmt[1];
      TYP_IO, TYP_CFG0, TYP_CFG1, TYP_FETCH_ADD, TYP_SWAP, TYP_CAS: return 1;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      ur_done[p] <= 1'b0;
      if (rst_n && err_valid[p] && (err[p].kind == EV_UR_NP ||
                                    (err[p].kind == EV_SRC_VALID && hdr_np(
              err[p].hdr
          )))) begin
        ur_due[p].push_back(cycle + UR_DELAY);
        ur_held[p]++;
      end
      if (!link_up[p] && ur_link_r[p]) begin
        ur_keep[p] = hold_ur && ur_due[p].size() > 0 && ur_due[p][0] <= cycle;
      end
      ur_link_r[p] = link_up[p];
      if (!link_up[p]) ur_stale[p] = ur_due[p].size();
      if (ur_due[p].size() > 0 && ur_due[p][0] <= cycle && (!hold_ur || ur_allow > 0)) begin
        if (hold_ur) ur_allow--;
        void'(ur_due[p].pop_front());
        ur_done[p] <= 1'b1;
        ur_held[p]--;
        ur_done_count[p]++;
        if (ur_stale[p] > 0) ur_stale[p]--;
        ur_keep[p] = 0;
      end else if (ur_due[p].size() > 0 && ur_stale[p] > 0 && !ur_keep[p]) begin
        void'(ur_due[p].pop_front());
        ur_done[p] <= 1'b1;
        ur_held[p]--;
        ur_done_count[p]++;
        ur_stale[p]--;
      end
    end
  end

  // Check helpers
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
      $display("cycle %0d: pass %s", cycle, what);
    end else begin
      failed++;
      $display("cycle %0d: FAIL %s", cycle, what);
    end
  endtask

  // Header builders
  function automatic logic [31:0] dw0(logic [2:0] fmt, logic [4:0] typ, int len, logic [2:0] tc = 0,
                                      logic ep = 0, logic td = 0, logic [1:0] attr = 0);
    tlp_dw0_t d;
    d = '0;
    d.fmt = fmt_e'(fmt);
    d.typ = typ;
    d.tc = tc;
    d.ep = ep;
    d.td = td;
    d.attr = attr;
    d.length = 10'(len);
    return d;
  endfunction

  function automatic logic [127:0] mem_hdr(bit write, longint addr, int len, logic [15:0] rid,
                                           logic [2:0] tc = 0, logic ep = 0, logic td = 0);
    logic [31:0] d0, d1;
    d0 = dw0(
        addr[63:32] != 0 ? (write ? 3'b011 : 3'b001) : (write ? 3'b010 : 3'b000),
        TYP_MEM,
        len,
        tc,
        ep,
        td
    );
    d1 = {rid, 8'h11, (len == 1) ? 4'h0 : 4'hF, 4'hF};
    if (addr[63:32] != 0) return {addr[31:0], addr[63:32], d1, d0};
    return {32'h0, addr[31:0], d1, d0};
  endfunction

  function automatic logic [127:0] cfg_hdr(bit type1, bit write, int bus, int dev,
                                           logic [15:0] rid);
    logic [31:0] d0, d1, d2;
    d0 = dw0(write ? 3'b010 : 3'b000, type1 ? TYP_CFG1 : TYP_CFG0, 1);
    d1 = {rid, 8'h22, 4'h0, 4'hF};
    d2 = {8'(bus), 5'(dev), 3'd0, 16'h0010};
    return {32'h0, d2, d1, d0};
  endfunction

  function automatic logic [127:0] cpl_hdr(int len, logic [15:0] cid, logic [15:0] rid, bit lk = 0);
    logic [31:0] d0, d1, d2;
    d0 = dw0(len > 0 ? 3'b010 : 3'b000, lk ? TYP_CPL_LK : TYP_CPL, len);
    d1 = {cid, 3'b000, 1'b0, 12'(4 * len)};
    d2 = {rid, 8'h33, 8'h00};
    return {32'h0, d2, d1, d0};
  endfunction

  function automatic logic [127:0] msg_hdr(logic [2:0] route, logic [7:0] code, logic [15:0] rid);
    logic [31:0] d0, d1;
    d0 = dw0(3'b001, {2'b10, route}, 0);
    d1 = {rid, 8'h00, code};
    return {64'h0, d1, d0};
  endfunction

  // Send one TLP; beats overrides the beat count and last_dw the end DW count
  // Two nonblocking writes to one bit with a variable index can land out of
  // order in this simulator, so a back-to-back TLP keeps the valid high
  task automatic idle(int p);
    rx_valid[p] <= 1'b0;
    rx_sop[p]   <= 1'b0;
    rx_eop[p]   <= 1'b0;
  endtask

  task automatic send(int p, logic [127:0] hdr, int payload_dws, int beats = -1, int last_dw = -1,
                      int down_at = -1, bit hold = 0);
    tlp_dw0_t d0;
    int total, n, end_dw;
    d0 = hdr[31:0];
    total = 4 + payload_dws + d0.td;
    n = (total + 7) / 8;
    end_dw = ((total - 1) % 8) + 1;
    if (beats >= 0) n = beats;
    if (last_dw >= 0) end_dw = last_dw;
    for (int b = 0; b < n; b++) begin
      if (b == down_at) link_up[p] <= 1'b0;
      rx_valid[p] <= 1'b1;
      rx_sop[p] <= b == 0;
      rx_eop[p] <= b == n - 1;
      rx_data[p] <= (b == 0) ? {{4{32'hA5A5_0000 + 32'(b)}}, hdr} : {8{32'h5A5A_0000 + 32'(b)}};
      rx_dw_cnt[p] <= (b == n - 1) ? 4'(end_dw) : 4'd8;
      @(posedge clk);
    end
    if (!hold) idle(p);
  endtask

  task automatic settle(int n = 30);
    repeat (n) @(posedge clk);
  endtask

  task automatic flush();
    for (int p = 0; p < PPL; p++) begin
      wr_q[p].delete();
      enq_q[p].delete();
      err_q[p].delete();
    end
  endtask

  // Expect one stored TLP with the given outcome
  task automatic expect_tlp(int p, string name, int cells, bit nullify, disp_e disp, int dst = -1,
                            int vc = -1, int ev = -1, bit t0 = 0);
    bit ok;
    ok = wr_q[p].size() == 1 && enq_q[p].size() == 1;
    if (ok) begin
      ok = wr_q[p][0].cells == cells && wr_q[p][0].nullify == nullify &&
          enq_q[p][0].desc.disp == disp && enq_q[p][0].desc.cfg_t0 == t0;
      // The buffer completes a TLP that closes before its declared count
      ok = ok && (wr_q[p][0].eop == (32'(enq_q[p][0].desc.cells) == cells)) &&
          32'(enq_q[p][0].desc.cells) >= cells;
      if (dst >= 0 && enq_q[p][0].desc.dst_port != PORT_W'(dst)) ok = 0;
      if (vc >= 0 && enq_q[p][0].desc.dst_vc != 1'(vc)) ok = 0;
    end
    if (ev < 0) ok = ok && err_q[p].size() == 0;
    else
      ok = ok && err_q[p].size() == 1 && err_q[p][0].kind == err_ev_e'(ev) &&
        err_q[p][0].src_port == PORT_W'(p);
    if (!ok) begin
      $display("  writes %0d enqueues %0d errors %0d", wr_q[p].size(), enq_q[p].size(),
               err_q[p].size());
      if (wr_q[p].size() > 0)
        $display("  cells %0d nullify %0d end %0d", wr_q[p][0].cells, wr_q[p][0].nullify,
                 wr_q[p][0].eop);
      if (enq_q[p].size() > 0) $display("  desc %p", enq_q[p][0].desc);
      if (err_q[p].size() > 0) $display("  event %s", err_q[p][0].kind.name());
    end
    check(ok, name);
    flush();
  endtask

  // Expect a TLP that was never stored
  task automatic expect_dropped(int p, string name, int ev);
    bit ok;
    ok = wr_q[p].size() == 0 && enq_q[p].size() == 0 && err_q[p].size() == 1 &&
        err_q[p][0].kind == err_ev_e'(ev);
    if (!ok)
      $display(
          "  writes %0d enqueues %0d errors %0d", wr_q[p].size(), enq_q[p].size(), err_q[p].size()
      );
    check(ok, name);
    flush();
  endtask

  // Consumed credits as the partner counts them
  int cons_hdr [PPL][NUM_VCS][NUM_CLASSES];
  int cons_data[PPL][NUM_VCS][NUM_CLASSES];

  // Count a TLP as sent once the advertisement covers it
  task automatic consume(int p, int vc, cls_e cls, int data_dws);
    int waited;
    waited = 0;
    while (!can_send(
        p, vc, cls, data_dws
    ) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) check(0, $sformatf("port %0d vc %0d class %0d has credit", p, vc, cls));
    cons_hdr[p][vc][cls] += 1;
    cons_data[p][vc][cls] += (data_dws + 3) / 4;
  endtask

  // Minimum and ceiling of each class, from the credit policy
  function automatic int min_hdr(int cls);
    return 1;
  endfunction

  function automatic int min_data(int cls);
    return (cls == CLS_NP) ? 2 : 32;
  endfunction

  function automatic int ceil_hdr(int cls);
    return (cls == CLS_NP) ? 7 : 48;
  endfunction

  // VC0 NP may hold all eight headers of the UR queue while VC1 is disabled
  localparam int NP_SOLE_HDR = 8;

  function automatic int ceil_hdr_vc(int vc, int cls, bit vc1);
    return (vc == 0 && cls == CLS_NP && !vc1) ? NP_SOLE_HDR : ceil_hdr(cls);
  endfunction

  function automatic int ceil_data(int cls);
    return (cls == CLS_NP) ? 16 : 752;
  endfunction

  function automatic int out_hdr(int p, int vc, int cls);
    return int'(8'(fc_hdr[p][vc][cls] - 8'(cons_hdr[p][vc][cls])));
  endfunction

  function automatic int out_data(int p, int vc, int cls);
    return int'(12'(fc_data[p][vc][cls] - 12'(cons_data[p][vc][cls])));
  endfunction

  // Outstanding credits of every class lie between its minimum and its ceiling
  // once all is released, or equal the minimum where exact is set
  task automatic expect_credits(int p, string name, bit vc1, bit exact = 0);
    bit ok;
    ok = 1;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        int lo_h, lo_d, hi_h, hi_d, got_h, got_d;
        bit on;
        on = vc == 0 || vc1;
        lo_h = on ? min_hdr(cls) : 0;
        lo_d = on ? min_data(cls) : 0;
        hi_h = !on ? 0 : exact ? lo_h : ceil_hdr_vc(vc, cls, vc1);
        hi_d = !on ? 0 : exact ? lo_d : ceil_data(cls);
        got_h = out_hdr(p, vc, cls);
        got_d = out_data(p, vc, cls);
        if (got_h < lo_h || got_h > hi_h || got_d < lo_d || got_d > hi_d) begin
          ok = 0;
          $display("  vc %0d cls %0d outstanding %0d/%0d, want %0d/%0d to %0d/%0d", vc, cls, got_h,
                   got_d, lo_h, lo_d, hi_h, hi_d);
        end
      end
    end
    check(ok, name);
  endtask

  // Reservation monitor: outstanding credits, stored TLPs and stranded units within 506 cells
  // and 66 descriptors, and NP headers with held URs within the UR queue
  int monitor_cycles = 0;
  int monitor_bad = 0;

  always @(posedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      if (rst_n && enq_valid[p] && !enq_desc[p].inj) begin
        stored_cells_tb[p] += int'(enq_desc[p].cells);
        stored_descs_tb[p]++;
      end
      if (rel_valid[p] && !rel[p].inj) begin
        stored_cells_tb[p] -= int'(rel[p].cells);
        stored_descs_tb[p]--;
      end
      if (rel_valid[p]) put_cells_tb[p] -= int'(rel[p].cells);
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      if (rst_n && link_up[p]) begin
        int halves, descs, np;
        bit bad;
        halves = 2 * stored_cells_tb[p] + 4 * strand_units[p];
        descs = stored_descs_tb[p];
        np = ur_held[p];
        bad = 0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            int h, d;
            h = out_hdr(p, vc, cls);
            d = out_data(p, vc, cls);
            halves += 3 * h + d;
            descs += h;
            if (cls == CLS_NP) np += h;
            if (h > ceil_hdr_vc(vc, cls, 0) || d > ceil_data(cls)) bad = 1;
          end
        end

        // Once VC1 has stepped, VC0 NP leaves it its minimum header
        if (fc_hdr[p][1][CLS_NP] != '0 && out_hdr(p, 0, CLS_NP) > ceil_hdr(CLS_NP)) bad = 1;
        if (halves > 2 * 506 || descs > 66 || np > 8) bad = 1;
        if (bad && monitor_bad < 5) begin
          $display("  cycle %0d port %0d: %0d half cells, %0d descriptors, %0d NP with UR held",
                   cycle, p, halves, descs, np);
        end
        monitor_bad += int'(bad);
        monitor_cycles++;
      end
    end
  end

  // Port map: downstream port d has memory window d*16..d*16+15 MiB and buses 4d..4d+3
  initial begin
    cfg = '0;
    for (int d = 0; d < MAX_PORTS; d++) begin
      cfg[d].mem_base  = 12'hFFF;
      cfg[d].mem_limit = 12'h000;
      cfg[d].pf_base   = '1;
      cfg[d].pf_limit  = '0;
      cfg[d].sec_bus   = 8'hFF;
      cfg[d].sub_bus   = 8'h00;
    end
    cfg[0].sec_bus   = 8'd1;
    cfg[0].sub_bus   = 8'd40;
    cfg[0].mem_base  = 12'h010;
    cfg[0].mem_limit = 12'h08F;
    for (int d = 0; d < NPORTS; d++) begin
      cfg[d].mem_en = 1'b1;
      cfg[d].bus_master = 1'b1;
      cfg[d].link_up = 1'b1;
      cfg[d].mps = MPS_512;
      if (d > 0) begin
        cfg[d].pri_bus   = 8'd1;
        cfg[d].sec_bus   = 8'(4 * d);
        cfg[d].sub_bus   = 8'(4 * d + 3);
        cfg[d].mem_base  = 12'(16 * d);
        cfg[d].mem_limit = 12'(16 * d + 15);
      end
    end
    cfg[5].pf_base = 44'h1000;
    cfg[5].pf_limit = 44'h100F;
    cfg[3].vc1_en = 1'b1;
    cfg[3].vc1_tc_map = 8'b0000_1000;
  end

  // Directed checks of decode, routing, faults and credits
  task automatic run_directed();
    // Initial advertisement
    expect_credits(0, "initial advertisement port 0", 0, 1);
    expect_credits(1, "initial advertisement port 1", 0, 1);

    // Peer write from port 1 to port 3, 256 bytes
    consume(1, 0, CLS_P, 64);
    send(1, mem_hdr(1, 64'h0300_0040, 64, 16'h0400), 64);
    settle();
    expect_tlp(1, "peer write to port 3", 9, 0, DISP_FWD, 3, 0);

    // TC3 maps to VC1 at port 3 only
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0040, 1, 16'h0400, 3), 1);
    settle();
    expect_tlp(1, "egress VC from the egress map", 1, 0, DISP_FWD, 3, 1);

    // Read outside port 0's window goes upstream
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h2000_0000, 1, 16'h0400), 0);
    settle();
    expect_tlp(1, "read outside port 0 window goes upstream", 1, 0, DISP_FWD, 0);

    // Read inside port 0's window but no downstream window
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0800_0000, 1, 16'h0400), 0);
    settle();
    expect_tlp(1, "read in port 0 window only is UR", 1, 0, DISP_DISCARD, -1, -1, EV_UR_NP);

    // Read into the own window
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0100_0000, 1, 16'h0400), 0);
    settle();
    expect_tlp(1, "read to own window is UR", 1, 0, DISP_DISCARD, -1, -1, EV_UR_NP);

    // 64-bit prefetchable window of port 5 from port 0
    consume(0, 0, CLS_P, 8);
    send(0, mem_hdr(1, 64'h1_0000_0000 + 64'h0040_0000, 8, 16'h0100), 8);
    settle();
    expect_tlp(0, "64-bit write to prefetchable window", 2, 0, DISP_FWD, 5);

    // Unroutable write and read from port 0
    consume(0, 0, CLS_P, 1);
    send(0, mem_hdr(1, 64'h7000_0000, 1, 16'h0100), 1);
    settle();
    expect_tlp(0, "unroutable write from port 0", 1, 0, DISP_DISCARD, -1, -1, EV_UNROUTED_P);
    consume(0, 0, CLS_NP, 0);
    send(0, mem_hdr(0, 64'h7000_0000, 1, 16'h0100), 0);
    settle();
    expect_tlp(0, "unroutable read from port 0", 1, 0, DISP_DISCARD, -1, -1, EV_UR_NP);

    // Poisoned write is forwarded and reported
    consume(0, 0, CLS_P, 4);
    send(0, mem_hdr(1, 64'h0200_0000, 4, 16'h0100, 0, 1), 4);
    settle();
    expect_tlp(0, "poisoned write forwarded", 1, 0, DISP_FWD, 2, 0, EV_POISONED);

    // Configuration requests
    consume(0, 0, CLS_NP, 0);
    send(0, cfg_hdr(1, 0, 8, 0, 16'h0100), 0);
    settle();
    expect_tlp(0, "type 1 to port 2 secondary bus", 1, 0, DISP_FWD, 2, 0, -1, 1);
    consume(0, 0, CLS_NP, 0);
    send(0, cfg_hdr(1, 0, 9, 3, 16'h0100), 0);
    settle();
    expect_tlp(0, "type 1 below port 2", 1, 0, DISP_FWD, 2, 0, -1, 0);
    consume(0, 0, CLS_NP, 1);
    send(0, cfg_hdr(1, 1, 8, 1, 16'h0100), 1);
    settle();
    expect_tlp(0, "type 1 to device 1 on a secondary bus is UR", 1, 0, DISP_DISCARD, -1, -1,
               EV_UR_NP);
    consume(0, 0, CLS_NP, 0);
    send(0, cfg_hdr(1, 0, 1, 2, 16'h0100), 0);
    settle();
    expect_tlp(0, "type 1 to the internal bus", 1, 0, DISP_CFG);
    consume(0, 0, CLS_NP, 0);
    send(0, cfg_hdr(0, 0, 0, 0, 16'h0100), 0);
    settle();
    expect_tlp(0, "type 0 at port 0", 1, 0, DISP_CFG);
    consume(1, 0, CLS_NP, 0);
    send(1, cfg_hdr(0, 0, 0, 0, 16'h0400), 0);
    settle();
    expect_tlp(1, "configuration at a downstream port is UR", 1, 0, DISP_DISCARD, -1, -1, EV_UR_NP);

    // Completions by requester bus
    consume(1, 0, CLS_CPL, 4);
    send(1, cpl_hdr(4, 16'h0400, 16'h1E00), 4);
    settle();
    expect_tlp(1, "completion to port 7", 1, 0, DISP_FWD, 7);
    consume(1, 0, CLS_CPL, 0);
    send(1, cpl_hdr(0, 16'h0400, 16'h6400), 0);
    settle();
    expect_tlp(1, "completion above port 0 range goes up", 1, 0, DISP_FWD, 0);
    consume(0, 0, CLS_CPL, 0);
    send(0, cpl_hdr(0, 16'h0100, 16'h6400), 0);
    settle();
    expect_tlp(0, "unroutable completion dropped silently", 1, 0, DISP_DISCARD);

    // Messages
    consume(1, 0, CLS_P, 0);
    send(1, msg_hdr(MRT_TO_RC, 8'h7F, 16'h0400), 0);
    settle();
    expect_tlp(1, "vendor message to the root goes upstream", 1, 0, DISP_FWD, 0);
    consume(0, 0, CLS_P, 0);
    send(0, msg_hdr(MRT_BCAST, 8'h19, 16'h0100), 0);
    settle();
    expect_tlp(0, "PME_Turn_Off broadcast", 1, 0, DISP_BCAST);
    consume(1, 0, CLS_P, 0);
    send(1, msg_hdr(MRT_BCAST, 8'h19, 16'h0400), 0);
    settle();
    expect_dropped(1, "broadcast at a downstream port is malformed", EV_MALFORMED);
    consume(1, 0, CLS_P, 0);
    send(1, msg_hdr(MRT_TO_RC, 8'h30, 16'h0400), 0);
    settle();
    expect_tlp(1, "ERR_COR to the root", 1, 0, DISP_FWD, 0);
    consume(1, 0, CLS_P, 0);
    send(1, msg_hdr(MRT_LOCAL, 8'h30, 16'h0400), 0);
    settle();
    expect_dropped(1, "ERR_COR with local routing is malformed", EV_MALFORMED);
    consume(1, 0, CLS_P, 0);
    send(1, msg_hdr(MRT_LOCAL, 8'h7F, 16'h0400), 0);
    settle();
    expect_tlp(1, "local vendor message terminated", 1, 0, DISP_DISCARD);

    // Header faults
    consume(1, 0, CLS_P, 256);
    send(1, mem_hdr(1, 64'h0300_0000, 256, 16'h0400), 256);
    settle();
    expect_dropped(1, "write above Max Payload Size", EV_MALFORMED);
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0300_0F00, 128, 16'h0400), 0);
    settle();
    expect_dropped(1, "read crossing 4 KiB", EV_MALFORMED);
    // The prefixed TLP is a read, and the partner counts it as one
    consume(1, 0, CLS_NP, 0);
    send(1, {96'h0, dw0(3'b100, 5'b00000, 1)}, 0);
    settle();
    expect_dropped(1, "TLP prefix", EV_MALFORMED);
    consume(1, 0, CLS_P, 1);
    send(1, {mem_hdr(1, 64'h0300_0000, 1, 16'h0400)} | 128'h0000_0000_0000_0000_0000_00F0_0000_0000,
         1);
    settle();
    expect_dropped(1, "one-DW write with last byte enables", EV_MALFORMED);

    // Length faults
    consume(1, 0, CLS_P, 16);
    send(1, mem_hdr(1, 64'h0300_0000, 16, 16'h0400), 16, 2);
    settle();
    expect_tlp(1, "early end beat", 2, 1, DISP_DISCARD, -1, -1, EV_MALFORMED);
    consume(1, 0, CLS_P, 4);
    send(1, mem_hdr(1, 64'h0300_0000, 4, 16'h0400), 4, 3);
    settle();
    expect_tlp(1, "missing end beat", 1, 0, DISP_DISCARD, -1, -1, EV_MALFORMED);
    consume(1, 0, CLS_P, 128);
    send(1, mem_hdr(1, 64'h0300_0000, 128, 16'h0400), 128, -1, 3);
    settle();
    expect_tlp(1, "late DW count fault after cut-through", 17, 1, DISP_FWD, 3, 0, EV_MALFORMED);
    consume(1, 0, CLS_P, 128);
    send(1, mem_hdr(1, 64'h0300_0000, 128, 16'h0400), 128, 20);
    settle();
    expect_tlp(1, "beats beyond the header", 17, 1, DISP_FWD, 3, 0, EV_MALFORMED);

    // A TLP that ends on its first beat is completed by the buffer
    consume(1, 0, CLS_P, 16);
    send(1, mem_hdr(1, 64'h0300_0000, 16, 16'h0400), 16, 1);
    settle();
    expect_tlp(1, "end on the first beat of a three-cell write", 1, 1, DISP_DISCARD, -1, -1,
               EV_MALFORMED);

    // A single-cell TLP with a length fault is discarded without nullify
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0400), 1, -1, 4);
    settle();
    expect_tlp(1, "single cell with a DW count fault", 1, 0, DISP_DISCARD, -1, -1, EV_MALFORMED);

    // A reserved Fmt and Type has no credit class and is fatal
    begin
      logic [127:0] bad_hdr;
      bad_hdr = {64'h0, 32'h0400_11FF, dw0(3'b000, 5'b00011, 1)};
      send(1, bad_hdr, 0);
      settle();
      check(err_q[1].size() == 1 && err_q[1][0].kind == EV_FATAL && err_q[1][0].hdr == bad_hdr &&
            err_q[1][0].src_port == PORT_W'(1), "reserved Fmt and Type reported as fatal with its header");
      expect_dropped(1, "reserved Fmt and Type is not stored", EV_FATAL);
    end

    // A message terminated at the switch is dropped, reported and its credits returned
    begin
      logic [127:0] msg;
      msg = msg_hdr(3'b100, 8'h20, 16'h0400);
      force_msg[1] = 1'b1;
      consume(1, 0, CLS_P, 0);
      send(1, msg, 0);
      settle();
      force_msg[1] = 1'b0;
      check(err_q[1].size() == 1 && err_q[1][0].hdr == msg, "terminated message reported with its header");
      expect_tlp(1, "terminated message dropped", 1, 0, DISP_DISCARD, -1, -1, EV_MSG);
      settle(60);
      expect_credits(1, "terminated message returns its credits", 0);
    end

    // A TC mapped to a disabled VC is malformed
    cfg[1].vc1_tc_map = 8'b0000_0100;
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0400, 2), 1);
    settle();
    expect_dropped(1, "TC mapped to the disabled VC1", EV_MALFORMED);
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0400, 1), 1);
    settle();
    expect_tlp(1, "unmapped TC goes to VC0", 1, 0, DISP_FWD, 3, 0);
    cfg[1].vc1_tc_map = 8'b0000_0000;

    // Source validation
    cfg[1].src_valid_en = 1'b1;
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h3200), 1);
    settle();
    expect_tlp(1, "source validation failure", 1, 0, DISP_DISCARD, -1, -1, EV_SRC_VALID);
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0500), 1);
    settle();
    expect_tlp(1, "source validation pass", 1, 0, DISP_FWD, 3);
    cfg[1].src_valid_en = 1'b0;

    // P2P redirect
    cfg[1].p2p_req_redirect = 1'b1;
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0400), 1);
    settle();
    expect_tlp(1, "P2P request redirect", 1, 0, DISP_FWD, 0);
    cfg[1].p2p_req_redirect = 1'b0;

    // Contained egress
    cfg[3].contained = 1'b1;
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0300_0000, 1, 16'h0400), 0);
    settle();
    expect_tlp(1, "read to a contained port is UR", 1, 0, DISP_DISCARD, -1, -1, EV_UR_NP);
    cfg[3].contained = 1'b0;

    // Relaxation flags follow the ingress enables
    cfg[1].ro_en = 1'b1;
    cfg[1].ido_req_en = 1'b1;
    consume(1, 0, CLS_P, 1);
    send(1, mem_hdr(1, 64'h0300_0000, 1, 16'h0400) | 128'h0000_0000_0000_0000_0000_0000_0004_2000,
         1);
    settle();
    check(
        enq_q[1].size() == 1 && enq_q[1][0].desc.ro && enq_q[1][0].desc.ido &&
          !enq_q[1][0].desc.pass_p && enq_q[1][0].desc.flow_idx ==
          flow_hash(
        5'd1, 5'd3, 1'b0, 16'h0400, 8'h00), "RO and IDO write flags");
    flush();
    consume(1, 0, CLS_CPL, 1);
    send(1, cpl_hdr(1, 16'h0400, 16'h1E00) | 128'h0000_0000_0000_0000_0000_0000_0004_2000, 1);
    settle();
    check(
        enq_q[1].size() == 1 && enq_q[1][0].desc.ro && !enq_q[1][0].desc.ido &&
          enq_q[1][0].desc.pass_p && enq_q[1][0].desc.flow_idx ==
          flow_hash(
        5'd1, 5'd7, 1'b0, 16'h1E00, 8'h33), "RO completion flags and flow");
    flush();
    cfg[1].ro_en = 1'b0;
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0300_0000, 1, 16'h0400) | 128'h0000_0000_0000_0000_0000_0000_0004_2000,
         0);
    settle();
    check(
        enq_q[1].size() == 1 && !enq_q[1][0].desc.ro && !enq_q[1][0].desc.ido &&
          !enq_q[1][0].desc.pass_p && enq_q[1][0].desc.flow_idx == '0,
        "read flags with RO disabled");
    flush();
    cfg[1].ido_req_en = 1'b0;

    // Injection at port 0
    @(posedge clk);
    inj_valid[0] <= 1'b1;
    inj[0] <= '{
        dst_port: 5'd0,
        dst_vc: 1'b0,
        cls: CLS_CPL,
        dw_cnt: 4'd3,
        data: {128'h0, cpl_hdr(0, 16'h0100, 16'h0000)}
    };
    do @(posedge clk); while (!inj_ready[0]);
    inj_valid[0] <= 1'b0;
    settle();
    expect_tlp(0, "injected completion", 1, 0, DISP_FWD, 0);

    // Credits return to the initial advertisement
    settle(60);
    expect_credits(0, "credits returned port 0", 0);
    expect_credits(1, "credits returned port 1", 0);

    // Containment in the middle of a 512-byte write closes it early
    consume(1, 0, CLS_P, 128);
    fork
      send(1, mem_hdr(1, 64'h0300_0000, 128, 16'h0400), 128);
      begin
        repeat (4) @(posedge clk);
        cfg[1].contained = 1'b1;
      end
    join
    settle();
    begin
      bit ok;
      ok = wr_q[1].size() == 1 && enq_q[1].size() == 1 && wr_q[1][0].nullify && !wr_q[1][0].eop &&
          wr_q[1][0].cells > 1 && wr_q[1][0].cells < 17 && enq_q[1][0].desc.cells == 17;
      if (!ok && wr_q[1].size() > 0) begin
        $display("  cells %0d nullify %0d end %0d", wr_q[1][0].cells, wr_q[1][0].nullify,
                 wr_q[1][0].eop);
      end
      check(ok, "containment closes the open write early with nullify and no end");
    end
    flush();
    cfg[1].contained = 1'b0;
    settle(60);
    expect_credits(1, "credits return after containment", 0);

    // Link down in the middle of a 512-byte write
    consume(1, 0, CLS_P, 128);
    send(1, mem_hdr(1, 64'h0300_0000, 128, 16'h0400), 128, -1, -1, 5);
    settle(5);
    check(fc_hdr[1][0][0] == '0 && fc_data[1][0][0] == '0, "limits at zero while down");
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cons_hdr[1][vc][cls]  = 0;
        cons_data[1][vc][cls] = 0;
      end
    end
    link_up[1] <= 1'b1;
    settle();
    expect_tlp(1, "link down closes the open TLP", 6, 1, DISP_FWD, 3);
    settle(60);

    // A link that goes down when only the end cell is due closes at the declared count
    consume(1, 0, CLS_P, 16);
    send(1, mem_hdr(1, 64'h0300_0000, 16, 16'h0400), 16, -1, -1, 2);
    settle(5);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cons_hdr[1][vc][cls]  = 0;
        cons_data[1][vc][cls] = 0;
      end
    end
    link_up[1] <= 1'b1;
    settle();
    expect_tlp(1, "link down with the end cell due closes at the declared count", 3, 1, DISP_FWD, 3);
    settle(60);
    expect_credits(1, "credits after link-up", 0, 1);




    // VC1 advertises only while enabled
    cfg[1].vc1_en = 1'b1;
    settle(20);
    expect_credits(1, "VC1 advertised once enabled", 1, 1);
    consume(1, 0, CLS_P, 32);
    send(1, mem_hdr(1, 64'h0300_0000, 32, 16'h0400, 0), 32);
    @(posedge clk);
    cfg[1].vc1_tc_map = 8'b0000_0100;
    consume(1, 1, CLS_P, 32);
    send(1, mem_hdr(1, 64'h0300_0000, 32, 16'h0400, 2), 32);
    settle(60);
    check(enq_q[1].size() == 2 && enq_q[1][0].vc == 1'b0 && enq_q[1][1].vc == 1'b1,
          "ingress VC from the ingress map");
    flush();
    expect_credits(1, "VC1 credits returned", 1);
    cfg[1].vc1_tc_map = '0;
    cfg[1].vc1_en = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cons_hdr[1][1][cls]  = 0;
      cons_data[1][1][cls] = 0;
    end
    settle(20);
    expect_credits(1, "VC1 limits read zero once disabled", 0);

  endtask


  // Reset the ports and every record of the testbench
  task automatic reset_dut();
    for (int p = 0; p < PPL; p++) idle(p);
    rst_n   <= 1'b0;
    link_up <= '1;
    repeat (4) @(posedge clk);
    flush();
    hold_release = 0;
    hold_cls = '0;
    hold_ur = 0;
    ur_allow = 0;
    for (int p = 0; p < PPL; p++) begin
      head_q[p].delete();
      rel_wait[p].delete();
      rel_pending[p].delete();
      ur_due[p].delete();
      ur_held[p] = 0;
      ur_stale[p] = 0;
      ur_keep[p] = 0;
      stored_cells_tb[p] = 0;
      stored_descs_tb[p] = 0;
      put_cells_tb[p] = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          cons_hdr[p][vc][cls]  = 0;
          cons_data[p][vc][cls] = 0;
        end
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Send copies of one TLP while the advertisement allows, until it has been
  // refused for idle_limit cycles or max_cycles have passed
  task automatic stream(int p, int vc, cls_e cls, logic [127:0] hdr, int data_dws, int idle_limit,
                        int max_cycles, output int sent);
    int waited, start;
    sent   = 0;
    waited = 0;
    start  = cycle;
    while (waited < idle_limit && cycle - start < max_cycles) begin
      if (can_send(p, vc, cls, data_dws)) begin
        consume(p, vc, cls, data_dws);
        send(p, hdr, data_dws, -1, -1, -1, 1);
        sent++;
        waited = 0;
      end else begin
        idle(p);
        @(posedge clk);
        waited++;
      end
    end
    idle(p);
  endtask

  task automatic restart_link(int p);
    link_up[p] <= 1'b0;
    settle(10);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cons_hdr[p][vc][cls]  = 0;
        cons_data[p][vc][cls] = 0;
      end
    end
    link_up[p] <= 1'b1;
  endtask

  // Directed checks of the credit policy: UR hold, top-up, minimums, restart
  // Half cells a stored TLP holds: three for its header and 2c - 3 for its
  // other cells, summed over the stored TLPs of one class of VC0
  function automatic int held_halves(int p, cls_e cls);
    int sum;
    sum = 0;
    foreach (rel_pending[p][i]) begin
      if (!rel_pending[p][i].inj && !rel_pending[p][i].vc && rel_pending[p][i].cls == cls) begin
        sum += 3 + ((rel_pending[p][i].cells > 1) ? 2 * int'(rel_pending[p][i].cells) - 3 : 0);
      end
    end
    return sum;
  endfunction

  task automatic run_credit();
    int sent, np_seen, held_free;
    bit frozen;

    // Minimum advertisement after reset
    expect_credits(0, "port 0 starts at the minimum", 0, 1);
    expect_credits(1, "port 1 starts at the minimum", 0, 1);

    // UR answers hold their NP header until the error unit is done
    hold_ur = 1;
    stream(1, 0, CLS_NP, mem_hdr(0, 64'h0100_0000, 1, 16'h0400), 0, 300, 5000, sent);
    check(sent == UR_QUEUE_DEPTH, $sformatf(
          "%0d UR reads accepted with no UR done, want %0d", sent, UR_QUEUE_DEPTH));
    check(ur_held[1] == UR_QUEUE_DEPTH, $sformatf("%0d UR events reported", ur_held[1]));
    frozen = 1;
    repeat (1000) begin
      @(posedge clk);
      if (out_hdr(1, 0, CLS_NP) != 0) frozen = 0;
    end
    check(frozen, "NP headers stay taken for 1000 cycles while eight URs are held");
    ur_allow = 1;
    settle(100);
    check(out_hdr(1, 0, CLS_NP) == 1, $sformatf(
          "one UR done returns exactly one NP header (%0d)", out_hdr(1, 0, CLS_NP)));
    hold_ur = 0;
    settle(300);
    check(ur_held[1] == 0 && out_hdr(1, 0, CLS_NP) == 1, $sformatf(
          "the idle NP class gets back its minimum header once all URs are done (%0d)",
          out_hdr(
              1, 0, CLS_NP
          )
          ));

    // Forwarded reads return their header without a UR done
    flush();
    hold_ur = 1;
    stream(1, 0, CLS_NP, mem_hdr(0, 64'h0300_0000, 1, 16'h0400), 0, 300, 400, sent);
    settle();
    np_seen = 0;
    foreach (enq_q[1][i]) if (enq_q[1][i].desc.cls == CLS_NP) np_seen++;
    check(sent > 2 * UR_QUEUE_DEPTH && np_seen == sent, $sformatf(
          "%0d forwarded reads flow while UR done is held", sent));
    settle(100);
    check(out_hdr(1, 0, CLS_NP) == NP_SOLE_HDR, $sformatf(
          "forwarded reads return their NP headers, and VC0 NP reaches %0d with VC1 disabled (%0d)",
          NP_SOLE_HDR, out_hdr(1, 0, CLS_NP)));
    hold_ur = 0;
    flush();

    // A posted stream tops up its class to the ceiling and leaves the others alone
    reset_dut();
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 64, 16'h0100), 64, 300, 3000, sent);
    check(sent >= 320, $sformatf("%0d of 333 back-to-back 256-byte writes sent in 3000 cycles", sent
          ));
    settle(100);
    check(out_hdr(0, 0, CLS_P) == ceil_hdr(CLS_P) && out_data(0, 0, CLS_P) == ceil_data(CLS_P),
          $sformatf(
          "%0d posted writes top up VC0 P to 48/752 (%0d/%0d)",
          sent,
          out_hdr(
              0, 0, CLS_P
          ),
          out_data(
              0, 0, CLS_P
          )
          ));
    check(out_hdr(0, 0, CLS_NP) == 1 && out_data(0, 0, CLS_NP) == 2 && out_hdr(0, 0, CLS_CPL
          ) == 1 && out_data(0, 0, CLS_CPL) == 32, "idle classes stay at their minimum");
    flush();

    // A completion stream does the same for Cpl
    stream(1, 0, CLS_CPL, cpl_hdr(64, 16'h0400, 16'h1E00), 64, 300, 3000, sent);
    settle(100);
    check(out_hdr(1, 0, CLS_CPL) == ceil_hdr(CLS_CPL) && out_data(1, 0, CLS_CPL) == ceil_data(
          CLS_CPL), $sformatf(
          "%0d completions top up VC0 Cpl to 48/752 (%0d/%0d)",
          sent,
          out_hdr(
              1, 0, CLS_CPL
          ),
          out_data(
              1, 0, CLS_CPL
          )
          ));

    // Posted writes still flow on their minimum beside a full Cpl class
    stream(1, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 128, 16'h0400), 128, 300, 1000, sent);
    check(sent > 10, $sformatf("%0d posted writes flow on the minimum", sent));
    settle(100);
    expect_credits(1, "port 1 classes within minimum and ceiling", 0);
    flush();

    // Posted writes held in the buffer fill the reservation
    reset_dut();
    hold_cls[CLS_P] = 1'b1;
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 128, 16'h0100), 128, 300, 5000, sent);
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 1, 16'h0100), 1, 300, 5000, np_seen);
    held_free = 2 * 506 - 115 - held_halves(0, CLS_P);
    check(held_free >= 0 && held_free < 35, $sformatf(
          "%0d + %0d held writes leave %0d half cells, less than the posted minimum",
          sent,
          np_seen,
          held_free
          ));

    // Other classes keep their minimum while the reservation is full
    consume(0, 0, CLS_CPL, 128);
    send(0, cpl_hdr(128, 16'h0100, 16'h1000), 128);
    consume(0, 0, CLS_NP, 0);
    send(0, mem_hdr(0, 64'h0300_0000, 1, 16'h0100), 0);
    settle(100);
    begin
      bit ok;
      ok = out_hdr(0, 0, CLS_CPL) >= 1 && out_data(0, 0, CLS_CPL) >= 32 &&
          out_hdr(0, 0, CLS_NP) >= 1 && out_data(0, 0, CLS_NP) >= 2;
      check(ok, $sformatf(
            "Cpl %0d/%0d and NP %0d/%0d keep their minimum beside the held writes",
            out_hdr(
                0, 0, CLS_CPL
            ),
            out_data(
                0, 0, CLS_CPL
            ),
            out_hdr(
                0, 0, CLS_NP
            ),
            out_data(
                0, 0, CLS_NP
            )
            ));
    end
    check(!can_send(0, 0, CLS_P, 1), "posted class stays blocked");

    // A restart waits until the minimum fits beside the held writes
    restart_link(0);
    settle(60);
    check(fc_hdr[0] == '0 && fc_data[0] == '0,
          "limits held at zero while the held writes fill the reservation");
    hold_cls = '0;
    begin
      int waited;
      waited = 0;
      while (fc_data[0][0][0] == '0 && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      check(out_hdr(0, 0, CLS_P) == 1 && out_data(0, 0, CLS_P) == 32 && out_hdr(0, 0, CLS_NP
            ) == 1 && out_data(0, 0, CLS_NP) == 2 && out_hdr(0, 0, CLS_CPL) == 1 && out_data(
            0, 0, CLS_CPL) == 32, "limits step to the minimum in one cycle once the writes leave");
    end
    flush();
    settle(100);
    expect_credits(0, "credits after the held restart", 0, 1);

    // With VC1 enabled and every other class at its minimum, posted writes still reach the ceiling
    reset_dut();
    cfg[0].vc1_en = 1'b1;
    settle(40);
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 64, 16'h0100), 64, 300, 3000, sent);
    settle(100);
    begin
      bit ok;
      ok = out_hdr(0, 0, CLS_P) == ceil_hdr(CLS_P) && out_data(0, 0, CLS_P) == ceil_data(CLS_P);
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if ((vc != 0 || cls != CLS_P) && (out_hdr(0, vc, cls) != min_hdr(cls) ||
                                             out_data(0, vc, cls) != min_data(cls))) ok = 0;
        end
      end
      check(ok, $sformatf("VC0 P reaches %0d/%0d with VC1 enabled and the other classes at their minimum",
                          out_hdr(0, 0, CLS_P), out_data(0, 0, CLS_P)));
    end
    cfg[0].vc1_en = 1'b0;
    flush();

    // Units stranded by TLPs that left out of order shrink the room
    reset_dut();
    strand_units[0] = 20;
    hold_cls[CLS_P] = 1'b1;
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 128, 16'h0100), 128, 300, 5000, sent);
    stream(0, 0, CLS_P, mem_hdr(1, 64'h0300_0000, 1, 16'h0100), 1, 300, 5000, np_seen);
    held_free = 2 * 506 - 115 - 4 * 20 - held_halves(0, CLS_P) - 3 * out_hdr(0, 0, CLS_P) -
        out_data(0, 0, CLS_P);
    check(held_free >= 0 && held_free < 35, $sformatf(
          "%0d + %0d held writes and %0d/%0d outstanding beside 20 stranded units leave %0d half cells",
          sent, np_seen, out_hdr(0, 0, CLS_P), out_data(0, 0, CLS_P), held_free));
    hold_cls = '0;
    strand_units[0] = 0;
    flush();
    settle(200);
    expect_credits(0, "credits after the stranded units are freed", 0);
  endtask


  // A Command enable counts for a TLP as it stands two cycles after the
  // TLP's first beat, when the header is looked up
  task automatic run_enable_lookup();
    for (int d = 0; d < 4; d++) begin
      bit late;
      late = d >= 2;

      // Clear port 0's Memory Space Enable d cycles after the first beat
      consume(0, 0, CLS_NP, 0);
      send(0, mem_hdr(0, 64'h0300_0000, 1, 16'h0100), 0);
      repeat (d) @(posedge clk);
      @(negedge clk);
      cfg[0].mem_en = 1'b0;
      settle();
      if (late) expect_tlp(0, $sformatf("MSE cleared %0d cycles after the first beat", d), 1, 0,
                           DISP_FWD, 3);
      else
        expect_tlp(0, $sformatf("MSE cleared %0d cycles after the first beat", d), 1, 0,
                   DISP_DISCARD, -1, -1, EV_UR_NP);
      cfg[0].mem_en = 1'b1;

      // Set port 1's Bus Master Enable d cycles after the first beat
      cfg[1].bus_master = 1'b0;
      settle();
      consume(1, 0, CLS_NP, 0);
      send(1, mem_hdr(0, 64'h0300_0000, 1, 16'h0400), 0);
      repeat (d) @(posedge clk);
      @(negedge clk);
      cfg[1].bus_master = 1'b1;
      settle();
      if (late)
        expect_tlp(1, $sformatf("BME set %0d cycles after the first beat", d), 1, 0, DISP_DISCARD,
                   -1, -1, EV_UR_NP);
      else
        expect_tlp(1, $sformatf("BME set %0d cycles after the first beat", d), 1, 0, DISP_FWD, 3);
    end
    settle(100);
    expect_credits(0, "port 0 credits after the enable changes", 0);
    expect_credits(1, "port 1 credits after the enable changes", 0);
  endtask

  // One VC's NP class must never hold the header that the other VC needs
  // for its minimum. UR answers fill the NP limit, and they are let go one
  // a round at one phase of the top-up rounds, so in half of the phases
  // every freed header comes up in VC1's turn.
  task automatic run_np_minimum();
    int sent, peak_np, base;
    for (int phase = 0; phase < 32; phase += 8) begin
      $display("cycle %0d: UR answers let go at phase %0d", cycle, phase);
      reset_dut();
      base = cycle;
      cfg[0].vc1_en = 1'b1;
      cfg[0].vc1_tc_map = 8'b1111_0000;
      settle(40);

      // Fill the NP limit with held UR answers of VC0
      hold_ur = 1;
      stream(0, 0, CLS_NP, mem_hdr(0, 64'h2000_0000, 1, 16'h0100), 0, 300, 3000, sent);
      check(sent == UR_QUEUE_DEPTH - min_hdr(CLS_NP), $sformatf(
            "%0d VC0 UR reads accepted beside the VC1 minimum, want %0d", sent,
            UR_QUEUE_DEPTH - min_hdr(CLS_NP)));

      // Use the VC1 header, then free one UR answer a round
      while (((cycle - base) % 32) != phase) @(posedge clk);
      consume(0, 1, CLS_NP, 0);
      send(0, mem_hdr(0, 64'h0300_0000, 1, 16'h0100, 3'd4), 0);
      peak_np = 0;
      for (int n = 0; n < 32 * (UR_QUEUE_DEPTH + 2); n++) begin
        if (n % 32 == 31) ur_allow++;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (out_hdr(0, vc, CLS_NP) > peak_np) peak_np = out_hdr(0, vc, CLS_NP);
        end
        @(posedge clk);
      end
      hold_ur = 0;

      // Let every class go idle and drain
      for (int n = 0; n < 1200; n++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (out_hdr(0, vc, CLS_NP) > peak_np) peak_np = out_hdr(0, vc, CLS_NP);
        end
        @(posedge clk);
      end
      check(peak_np <= UR_QUEUE_DEPTH - min_hdr(CLS_NP), $sformatf(
            "phase %0d: NP headers outstanding on one VC peaked at %0d, want at most %0d", phase,
            peak_np, UR_QUEUE_DEPTH - min_hdr(CLS_NP)));
      check(ur_held[0] == 0, $sformatf("phase %0d: every UR answer done (%0d held)", phase,
                                       ur_held[0]));
      expect_credits(0, $sformatf("phase %0d: both VCs back within minimum and ceiling", phase), 1);
      flush();
    end

    // Leave the port with VC1 off and its counters restarted
    cfg[0].vc1_en = 1'b0;
    cfg[0].vc1_tc_map = '0;
    reset_dut();
    settle();
  endtask

  // Data credits above a class's minimum are only granted with a header.
  // A held one-cell write keeps the buffer's cell count odd, and its idle
  // class holds a header outstanding beside it, so 213 stranded units leave
  // 9 half cells above the minimums of both VCs. A top-up of Cpl above its
  // minimum costs at least 11 (one header and eight data credits), so after
  // its only completion leaves the class gets back exactly 1/32.
  task automatic run_cpl_share();
    reset_dut();
    strand_units[0] = 215;
    hold_cls[CLS_P] = 1'b1;
    consume(0, 0, CLS_P, 1);
    send(0, mem_hdr(1, 64'h0300_0000, 1, 16'h0100), 1);
    settle(600);
    check(out_hdr(0, 0, CLS_P) == 1 && out_data(0, 0, CLS_P) == 32 &&
          out_hdr(0, 0, CLS_CPL) == 1 && out_data(0, 0, CLS_CPL) == 32, $sformatf(
          "P %0d/%0d beside its held write and Cpl %0d/%0d at their minimum",
          out_hdr(0, 0, CLS_P), out_data(0, 0, CLS_P), out_hdr(0, 0, CLS_CPL),
          out_data(0, 0, CLS_CPL)));

    // Free 9 half cells and send one completion
    strand_units[0] = 213;
    settle(100);
    consume(0, 0, CLS_CPL, 4);
    send(0, cpl_hdr(4, 16'h0100, 16'h1000), 4);
    settle(600);
    check(out_hdr(0, 0, CLS_CPL) == 1 && out_data(0, 0, CLS_CPL) == 32, $sformatf(
          "one completion in 9 free half cells leaves Cpl at %0d/%0d, want 1/32",
          out_hdr(0, 0, CLS_CPL), out_data(0, 0, CLS_CPL)));

    // Let the write go and check every class
    hold_cls = '0;
    strand_units[0] = 0;
    settle(600);
    flush();
    expect_credits(0, "port 0 classes within minimum and ceiling after the write leaves", 0);
  endtask

  // Every class of an enabled VC advertises at least its minimum. While VC1
  // is disabled VC0 NP may hold all eight NP headers, so VC1 then steps only
  // after one of them is used and its NP has been routed.
  localparam int VC1_STEP_CYCLES = 32;
  localparam int ROUND_CYCLES = 16;
  localparam int ROUTE_CYCLES = 16;

  function automatic bit vc1_at_minimum(int p);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (out_hdr(p, 1, cls) < min_hdr(cls) || out_data(p, 1, cls) < min_data(cls)) return 0;
    end
    return 1;
  endfunction

  task automatic wait_vc1_minimum(int p, int limit, output int waited);
    waited = 0;
    while (!vc1_at_minimum(p) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic enable_vc1(int p, int limit, output int waited);
    cfg[p].vc1_en = 1'b1;
    cfg[p].vc1_tc_map = 8'b1111_0000;
    wait_vc1_minimum(p, limit, waited);
  endtask

  task automatic run_vc1_enable_np_full();
    int sent, waited, used_at, step_at, np_at_step;
    bit stayed;

    // Top up VC0 NP to all eight headers with forwarded reads, then let it go idle
    reset_dut();
    stream(0, 0, CLS_NP, mem_hdr(0, 64'h0300_0000, 1, 16'h0100), 0, 300, 400, sent);
    settle(600);
    check(out_hdr(0, 0, CLS_NP) == NP_SOLE_HDR, $sformatf(
          "%0d forwarded reads leave VC0 NP at %0d headers with VC1 disabled, want %0d", sent,
          out_hdr(0, 0, CLS_NP), NP_SOLE_HDR));

    // Enable VC1, which must wait while VC0 holds every NP header
    cfg[0].vc1_en = 1'b1;
    cfg[0].vc1_tc_map = 8'b1111_0000;
    stayed = 1;
    repeat (500) begin
      @(posedge clk);
      for (int cls = 0; cls < NUM_CLASSES; cls++) if (fc_hdr[0][1][cls] != '0) stayed = 0;
    end
    check(stayed && out_hdr(0, 0, CLS_NP) == NP_SOLE_HDR, $sformatf(
          "VC1 limits stay at zero for 500 cycles while VC0 holds %0d NP headers",
          out_hdr(0, 0, CLS_NP)));

    // Use one VC0 NP header and watch VC1 step once that read is routed
    consume(0, 0, CLS_NP, 0);
    used_at = cycle;
    send(0, mem_hdr(0, 64'h0300_0000, 1, 16'h0100), 0);
    step_at = -1;
    np_at_step = 0;
    while (cycle - used_at < 1000 && step_at < 0) begin
      if (fc_hdr[0][1][CLS_NP] != '0) begin
        step_at = cycle;
        np_at_step = out_hdr(0, 0, CLS_NP) + out_hdr(0, 1, CLS_NP) + ur_held[0];
      end else begin
        @(posedge clk);
      end
    end
    check(step_at >= 0 && vc1_at_minimum(0), $sformatf(
          "VC1 at its minimum once a VC0 read has used a header (P %0d/%0d, NP %0d/%0d, Cpl %0d/%0d)",
          out_hdr(0, 1, CLS_P), out_data(0, 1, CLS_P), out_hdr(0, 1, CLS_NP),
          out_data(0, 1, CLS_NP), out_hdr(0, 1, CLS_CPL), out_data(0, 1, CLS_CPL)));
    check(step_at - used_at <= ROUTE_CYCLES + VC1_STEP_CYCLES, $sformatf(
          "VC1 stepped %0d cycles after the VC0 read was sent, want at most %0d", step_at - used_at,
          ROUTE_CYCLES + VC1_STEP_CYCLES));
    check(np_at_step <= UR_QUEUE_DEPTH && out_hdr(0, 0, CLS_NP) == ceil_hdr(CLS_NP), $sformatf(
          "at the step %0d NP headers are outstanding or held, want at most %0d, with VC0 at %0d",
          np_at_step, UR_QUEUE_DEPTH, out_hdr(0, 0, CLS_NP)));

    // Another VC0 read leaves VC0 below its new ceiling
    consume(0, 0, CLS_NP, 0);
    send(0, mem_hdr(0, 64'h0300_0000, 1, 16'h0100), 0);
    settle(200);
    expect_credits(0, "both VCs within minimum and ceiling once VC0 reads have gone", 1);
    check(out_hdr(0, 0, CLS_NP) <= ceil_hdr(CLS_NP), $sformatf(
          "VC0 NP at %0d headers beside VC1, want at most %0d", out_hdr(0, 0, CLS_NP),
          ceil_hdr(CLS_NP)));
    cfg[0].vc1_en = 1'b0;
    cfg[0].vc1_tc_map = '0;
    flush();

    // Fill the UR queue from VC0 with VC1 disabled
    reset_dut();
    hold_ur = 1;
    stream(0, 0, CLS_NP, mem_hdr(0, 64'h2000_0000, 1, 16'h0100), 0, 300, 3000, sent);
    check(sent == UR_QUEUE_DEPTH && ur_held[0] == UR_QUEUE_DEPTH, $sformatf(
          "%0d VC0 UR reads accepted and %0d held with VC1 disabled, want %0d", sent, ur_held[0],
          UR_QUEUE_DEPTH));

    // VC1 waits while every header of the UR queue is held
    enable_vc1(0, 500, waited);
    stayed = fc_hdr[0][1][CLS_NP] == '0;
    check(stayed, "VC1 NP header limit stays at zero for 500 cycles while eight UR answers are held");

    // Let the UR answers go and wait for the minimum of both VCs
    hold_ur = 0;
    wait_vc1_minimum(0, 1000, waited);
    check(vc1_at_minimum(0) && waited <= VC1_STEP_CYCLES + 1, $sformatf(
          "VC1 at its minimum %0d cycles after the UR answers are let go, want at most %0d", waited,
          VC1_STEP_CYCLES + 1));
    settle(300);
    check(ur_held[0] == 0, $sformatf("every UR answer done (%0d held)", ur_held[0]));
    expect_credits(0, "both VCs within minimum and ceiling once the UR answers are sent", 1);

    cfg[0].vc1_en = 1'b0;
    cfg[0].vc1_tc_map = '0;
    flush();
    reset_dut();
    settle();
  endtask

  // Link-up with seven or eight UR completions held from before a one-cycle
  // link-down. The one offered for injection is injected in the first cycle
  // after the link-up and the rest are dropped, so the limits step within
  // the drops and one round of the advertisement.
  task automatic run_linkup_ur();
    int sent, up_at, step_at;
    bit zero;
    for (int vc1 = 0; vc1 < NUM_VCS; vc1++) begin
      $display("cycle %0d: link-up with UR completions held, VC1 %s", cycle,
               vc1 ? "enabled" : "disabled");
      reset_dut();
      cfg[0].vc1_en = 1'(vc1);
      cfg[0].vc1_tc_map = vc1 ? 8'b1111_0000 : '0;
      settle(40);
      hold_ur = 1;
      stream(0, 0, CLS_NP, mem_hdr(0, 64'h2000_0000, 1, 16'h0100), 0, 300, 3000, sent);
      settle(40);
      check(sent == UR_QUEUE_DEPTH - vc1 && ur_held[0] == sent, $sformatf(
            "%0d UR reads accepted and %0d held before the link-down, want %0d", sent,
            ur_held[0], UR_QUEUE_DEPTH - vc1));

      // Take the link down for one cycle
      link_up[0] <= 1'b0;
      @(posedge clk);
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          cons_hdr[0][vc][cls]  = 0;
          cons_data[0][vc][cls] = 0;
        end
      end
      link_up[0] <= 1'b1;
      up_at = cycle + 1;

      // First cycles after the link-up: limits at zero, every UR completion held
      zero = 1;
      for (int n = 0; n < 4; n++) begin
        @(negedge clk);
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            if (fc_hdr[0][vc][cls] != '0 || fc_data[0][vc][cls] != '0) zero = 0;
          end
        end
        if (n == 0) begin
          check(ur_held[0] == sent, $sformatf(
                "first cycle after the link-up: %0d UR completions held", ur_held[0]));
        end
      end
      check(zero, "limits at zero in the first four cycles after the link-up");
      ur_allow = 1;

      // Wait for the step of every enabled VC
      step_at = -1;
      while (cycle - up_at < 1000 && step_at < 0) begin
        bit ok;
        ok = 1;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (out_hdr(0, 0, cls) < min_hdr(cls) || out_data(0, 0, cls) < min_data(cls)) ok = 0;
        end
        if (vc1 && !vc1_at_minimum(0)) ok = 0;
        if (ok) step_at = cycle;
        else @(posedge clk);
      end
      check(step_at >= 0 && step_at - up_at <= UR_QUEUE_DEPTH + VC1_STEP_CYCLES, $sformatf(
            "limits stepped %0d cycles after the link-up, want at most %0d", step_at - up_at,
            UR_QUEUE_DEPTH + VC1_STEP_CYCLES));
      check(ur_held[0] == 0, $sformatf("UR completions from before the link-down gone (%0d held)",
                                       ur_held[0]));
      hold_ur = 0;
      ur_allow = 0;
      settle(200);
      expect_credits(0, "credits after the link-up", 1'(vc1), 1);
      cfg[0].vc1_en = 1'b0;
      cfg[0].vc1_tc_map = '0;
    end
    reset_dut();
    settle();
  endtask

  // A UR event carries the count of link-downs before its request's beat,
  // also when the link goes down d cycles after the beat, for n cycles, and
  // comes back before the event leaves
  task automatic run_ur_stamp();
    int downs;
    int stamp;
    reset_dut();
    settle(40);
    downs = 0;
    for (int d = 1; d <= 4; d++) begin
      for (int n = 1; d + n <= 5; n++) begin
        flush();
        consume(1, 0, CLS_NP, 0);
        send(1, mem_hdr(0, 64'h0100_0000, 1, 16'h0400), 0);
        stamp = downs;
        repeat (d - 1) @(posedge clk);
        link_up[1] <= 1'b0;
        repeat (n) @(posedge clk);
        link_up[1] <= 1'b1;
        downs++;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            cons_hdr[1][vc][cls]  = 0;
            cons_data[1][vc][cls] = 0;
          end
        end
        settle(40);
        check(err_q[1].size() == 1 && err_q[1][0].kind == EV_UR_NP &&
              err_q[1][0].link_gen == LINK_GEN_W'(stamp), $sformatf(
              "d/n %0d/%0d: UR event stamped %0d, want %0d", d, n,
              err_q[1].size() > 0 ? int'(err_q[1][0].link_gen) : -1, stamp % (1 << LINK_GEN_W)));
        check(enq_q[1].size() == 1 && enq_q[1][0].desc.link_gen == LINK_GEN_W'(stamp), $sformatf(
              "d/n %0d/%0d: descriptor count %0d, want %0d", d, n,
              enq_q[1].size() > 0 ? int'(enq_q[1][0].desc.link_gen) : -1, stamp % (1 << LINK_GEN_W)));
      end
    end

    // A request of the new link carries the new count
    flush();
    consume(1, 0, CLS_NP, 0);
    send(1, mem_hdr(0, 64'h0100_0000, 1, 16'h0400), 0);
    settle(40);
    check(err_q[1].size() == 1 && err_q[1][0].link_gen == LINK_GEN_W'(downs), $sformatf(
          "request of the new link stamped %0d, want %0d",
          err_q[1].size() > 0 ? int'(err_q[1][0].link_gen) : -1, downs % (1 << LINK_GEN_W)));
    check(enq_q[1].size() == 1 && enq_q[1][0].desc.link_gen == LINK_GEN_W'(downs), $sformatf(
          "request of the new link has descriptor count %0d, want %0d",
          enq_q[1].size() > 0 ? int'(enq_q[1][0].desc.link_gen) : -1, downs % (1 << LINK_GEN_W)));
    flush();
    reset_dut();
    settle();
  endtask

  // Reserved Fmt values with bit 2 set are no prefix: such a TLP has no class,
  // so the partner counts nothing for it and no limit may move
  task automatic send_unclassed(int p, logic [127:0] hdr, int dws, string name);
    int hdr_before[NUM_VCS][NUM_CLASSES];
    int data_before[NUM_VCS][NUM_CLASSES];
    bit same;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_before[vc][cls]  = fc_hdr[p][vc][cls];
        data_before[vc][cls] = fc_data[p][vc][cls];
      end
    end
    flush();
    send(p, hdr, dws - 4);
    settle(100);
    same = 1;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (fc_hdr[p][vc][cls] != hdr_before[vc][cls] ||
            fc_data[p][vc][cls] != data_before[vc][cls]) begin
          same = 0;
          $display("  vc %0d cls %0d limits %0d/%0d, were %0d/%0d", vc, cls, fc_hdr[p][vc][cls],
                   fc_data[p][vc][cls], hdr_before[vc][cls], data_before[vc][cls]);
        end
      end
    end
    check(same, $sformatf("port %0d %s: no limit changes", p, name));
    check(err_q[p].size() == 1 && err_q[p][0].hdr == hdr, $sformatf(
          "port %0d %s: reported with its header", p, name));
    expect_dropped(p, $sformatf("port %0d %s: fatal event, not stored", p, name), EV_FATAL);
  endtask

  task automatic run_reserved_fmt();
    int sent;
    reset_dut();
    settle(40);

    // Bring VC0 NP of both ports to its ceiling with forwarded reads
    for (int p = 0; p < PPL; p++) begin
      logic [127:0] read;
      read = (p == 0) ? cfg_hdr(0, 0, 0, 0, 16'h0100) : mem_hdr(0, 64'h0300_0000, 4, 16'h0400);
      stream(p, 0, CLS_NP, read, 0, 300, 400, sent);
      settle(100);
      check(out_hdr(p, 0, CLS_NP) == NP_SOLE_HDR && out_data(p, 0, CLS_NP) == ceil_data(CLS_NP),
            $sformatf("port %0d VC0 NP at %0d/%0d outstanding (%0d/%0d)", p, NP_SOLE_HDR,
                      ceil_data(CLS_NP), out_hdr(p, 0, CLS_NP), out_data(p, 0, CLS_NP)));
      flush();
    end

    // Fmt 101, 110 and 111 ahead of a locked read header
    for (int p = 0; p < PPL; p++) begin
      send_unclassed(p, {64'h0, 32'h0100_0000, 32'hA000_0001}, 4, "Fmt 101");
      send_unclassed(p, {64'h0, 32'h0100_0000, 32'hC000_0001}, 5, "Fmt 110");
      send_unclassed(p, {64'h0, 32'h0100_0000, 32'hE000_0001}, 5, "Fmt 111");
      send_unclassed(p, {64'h0, 32'h0100_0000, 32'hE000_0001}, 4, "Fmt 111 without payload");
    end

    // A prefix ahead of a reserved Fmt, and two prefixes, have no class either
    send_unclassed(1, {64'h0, 32'hA000_0001, 32'h8000_0000}, 4, "prefix ahead of Fmt 101");
    send_unclassed(1, {64'h0, 32'h8000_0000, 32'h8000_0000}, 4, "two prefixes");

    // One prefix is charged to the header behind it and returns its credit
    consume(1, 0, CLS_NP, 0);
    send(1, {64'h0, 32'h0100_0000, 32'h8000_0000}, 0);
    settle(100);
    expect_dropped(1, "prefix ahead of a locked read is malformed", EV_MALFORMED);
    check(out_hdr(1, 0, CLS_NP) == NP_SOLE_HDR, $sformatf(
          "prefix ahead of a locked read returns its NP header (%0d outstanding)",
          out_hdr(1, 0, CLS_NP)));
    reset_dut();
    settle();
  endtask

  // 128-bit CAS forwarded to a held egress stay stored, and the NP class
  // that received them keeps being topped up from the free reservation
  task automatic run_np_topup_stored();
    int sent, waited, worst;
    logic [127:0] cas;
    reset_dut();
    hold_cls[CLS_NP] = 1'b1;
    cas = {32'h0, 32'h0300_0000, 16'h0100, 8'h22, 8'hFF, dw0(3'b010, TYP_CAS, 8, 0, 0, 0)};

    // Send twelve, each as soon as the advertisement covers it
    sent = 0;
    worst = 0;
    waited = 0;
    while (sent < 12 && waited < 1000) begin
      if (can_send(0, 0, CLS_NP, 8)) begin
        consume(0, 0, CLS_NP, 8);
        send(0, cas, 8, -1, -1, -1, 1);
        if (waited > worst) worst = waited;
        sent++;
        waited = 0;
      end else begin
        idle(0);
        @(posedge clk);
        waited++;
      end
    end
    idle(0);
    check(sent == 12 && worst <= 2 * ROUND_CYCLES, $sformatf(
          "%0d stored 128-bit CAS sent, the longest wait for NP credit %0d cycles, want 12 within %0d",
          sent, worst, 2 * ROUND_CYCLES));
    hold_cls = '0;
    flush();
    settle(600);
    expect_credits(0, "credits once the CAS have left", 0);
  endtask

  // Limits as the partner sees them, some cycles late
  localparam int HISTORY = 512;
  logic [FC_HDR_W-1:0] hist_hdr[HISTORY][PPL][NUM_VCS][NUM_CLASSES];
  logic [FC_DATA_W-1:0] hist_data[HISTORY][PPL][NUM_VCS][NUM_CLASSES];

  always @(posedge clk) begin
    for (int p = 0; p < PPL; p++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          hist_hdr[cycle%HISTORY][p][vc][cls]  <= fc_hdr[p][vc][cls];
          hist_data[cycle%HISTORY][p][vc][cls] <= fc_data[p][vc][cls];
        end
      end
    end
  end

  function automatic bit can_send_late(int p, int vc, cls_e cls, int data_dws, int late);
    int slot;
    logic [7:0] h;
    logic [11:0] d;
    slot = (cycle - late + HISTORY) % HISTORY;
    h = hist_hdr[slot][p][vc][cls] - 8'(cons_hdr[p][vc][cls] + 1);
    d = hist_data[slot][p][vc][cls] - 12'(cons_data[p][vc][cls] + (data_dws + 3) / 4);
    return h <= 8'd128 && d <= 12'd2048;
  endfunction

  // Ceiling of each of n active P and Cpl classes: the room above their
  // minimums, with NP at the UR limit, split evenly
  function automatic int share_hdr(int n);
    return (n < 2) ? ceil_hdr(CLS_P) : 1 + (66 - 8 - 4) / n;
  endfunction

  function automatic int share_data(int n);
    int room;
    room = 2 * 506 - (3 * 8 + 2 * 16) - 4 * (3 + 32);
    return (n < 2) ? ceil_data(CLS_P) : 32 + room / n - 3 * ((66 - 8 - 4) / n);
  endfunction

  // Send one completion on port 0 if the limits seen late cycles ago allow it, else idle a cycle
  task automatic offer_late_cpl(int late, int data_dws, inout int sent);
    if (can_send_late(0, 0, CLS_CPL, data_dws, late)) begin
      cons_hdr[0][0][CLS_CPL] += 1;
      cons_data[0][0][CLS_CPL] += (data_dws + 3) / 4;
      send(0, cpl_hdr(data_dws, 16'h0100, 16'h1000), data_dws, -1, -1, -1, 1);
      sent++;
    end else begin
      idle(0);
      @(posedge clk);
    end
  endtask

  // Credit given to a class stays with it when the class goes idle. While
  // Cpl is active, a P class that sends one small write every 200 cycles must
  // be topped up only toward twice what it received in the last two 256-cycle
  // blocks, at most three writes, or it parks the room that the completions
  // need once it goes quiet. The partner sends against limits 300 cycles old.
  // Beside P at 7/38 the 512-byte completions find room for more than ten a
  // credit loop. Beside P at its ceiling (48/752) they find room for two.
  task automatic run_idle_share();
    localparam int LATE = 300;
    localparam int CPL_DWS = 128;
    localparam int P_GAP = 200;
    int start, next_p, p_sent, cpl_sent, peak_hdr, peak_data, p_writes, want_hdr, want_data;
    reset_dut();
    settle(HISTORY);

    // Stream completions alone, then add a small write every 200 cycles
    start = cycle;
    next_p = cycle + 600;
    p_sent = 0;
    cpl_sent = 0;
    peak_hdr = 0;
    peak_data = 0;
    while (cycle - start < 4000) begin
      if (cycle >= next_p && can_send_late(0, 0, CLS_P, 1, LATE)) begin
        cons_hdr[0][0][CLS_P] += 1;
        cons_data[0][0][CLS_P] += 1;
        send(0, mem_hdr(1, 64'h0300_0000, 1, 16'h0100), 1, -1, -1, -1, 1);
        next_p = cycle + P_GAP;
        p_sent++;
      end else begin
        offer_late_cpl(LATE, CPL_DWS, cpl_sent);
      end
      if (out_hdr(0, 0, CLS_P) > peak_hdr) peak_hdr = out_hdr(0, 0, CLS_P);
      if (out_data(0, 0, CLS_P) > peak_data) peak_data = out_data(0, 0, CLS_P);
    end
    idle(0);
    p_writes = (2 * 256 + P_GAP - 1) / P_GAP;
    want_hdr = min_hdr(CLS_P) + 2 * p_writes;
    want_data = min_data(CLS_P) + 2 * p_writes;
    if (share_hdr(2) < want_hdr) want_hdr = share_hdr(2);
    if (share_data(2) < want_data) want_data = share_data(2);
    $display("cycle %0d: %0d writes and %0d completions sent, P outstanding peaked at %0d/%0d",
             cycle, p_sent, cpl_sent, peak_hdr, peak_data);
    check(p_sent >= 15, $sformatf("%0d writes kept P active beside the completions", p_sent));
    check(peak_hdr <= want_hdr && peak_data <= want_data, $sformatf(
          "P outstanding peaked at %0d/%0d beside active Cpl, want at most %0d/%0d", peak_hdr,
          peak_data, want_hdr, want_data));

    // Let P go idle with what it holds and count the completions
    start = cycle;
    cpl_sent = 0;
    while (cycle - start < 3000) offer_late_cpl(LATE, CPL_DWS, cpl_sent);
    idle(0);
    $display("cycle %0d: P idle at %0d/%0d, %0d completions sent in 3000 cycles", cycle,
             out_hdr(0, 0, CLS_P), out_data(0, 0, CLS_P), cpl_sent);
    check(cpl_sent >= 60, $sformatf(
          "%0d completions of 512 bytes in 3000 cycles beside the idle P class, want at least 60",
          cpl_sent));

    // Drain and check every class
    settle(1000);
    flush();
    expect_credits(0, "port 0 classes within minimum and ceiling after the completions", 0);
  endtask

  // Random traffic on both ports with faults, link-down, containment and injection
  typedef enum int {
    EXP_STORED,
    EXP_NULLIFIED,
    EXP_MALFORMED,
    EXP_DISCARDED,
    EXP_UNKNOWN
  } expect_e;

  typedef struct {
    logic [127:0] hdr;
    int cells;
    expect_e outcome;
  } sent_t;

  sent_t sent_q[PPL][$];
  int inj_sent[PPL];
  int serial = 0;
  bit random_done = 0;
  int random_cycles = 20000;

  function automatic bit can_send(int p, int vc, cls_e cls, int data_dws);
    int need_d;
    logic [7:0] h;
    logic [11:0] d;
    need_d = (data_dws + 3) / 4;
    h = fc_hdr[p][vc][cls] - 8'(cons_hdr[p][vc][cls] + 1);
    d = fc_data[p][vc][cls] - 12'(cons_data[p][vc][cls] + need_d);
    return h <= 8'd128 && d <= 12'd2048;
  endfunction

  // Build one random TLP for port p
  // Pick an address in one of the window categories of the port map
  function automatic longint random_addr();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50)
      return 64'(32'h0100_0000 * $urandom_range(
          1, NPORTS - 1
      ) + 32'h1000 * $urandom_range(
          0, 4095
      ));
    if (pick < 65) return 64'(32'h0800_0000 + 32'h1000 * $urandom_range(0, 4095));
    if (pick < 85) return 64'(32'h2000_0000 + 32'h1000 * $urandom_range(0, 4095));
    return 64'h1_0000_0000 + 64'(32'h1000 * $urandom_range(0, 4095));
  endfunction

  task automatic random_tlp(int p, output logic [127:0] hdr, output cls_e cls, output int data_dws);
    int kind, len;
    logic [15:0] id;
    logic [ 7:0] tag;
    serial++;
    tag  = 8'(serial);
    id   = (p == 0) ? 16'h0100 : 16'h0400 | 16'($urandom_range(0, 3) << 8);
    kind = $urandom_range(0, 9);
    len  = $urandom_range(0, 3) == 0 ? $urandom_range(1, 128) : $urandom_range(1, 16);
    if (kind <= 3) begin
      hdr = mem_hdr(1, random_addr(), len, id);
      hdr[47:40] = tag;
      cls = CLS_P;
      data_dws = len;
    end else if (kind <= 5) begin
      hdr = mem_hdr(0, random_addr(), len, id);
      hdr[47:40] = tag;
      cls = CLS_NP;
      data_dws = 0;
    end else if (kind <= 7) begin
      hdr = cpl_hdr(len, id, 16'($urandom_range(0, 63)) << 8);
      hdr[87:80] = tag;
      cls = CLS_CPL;
      data_dws = len;
    end else if (kind == 8) begin
      hdr = cfg_hdr($urandom_range(0, 3) != 0, 0, $urandom_range(0, 40), $urandom_range(0, 2), id);
      hdr[47:40] = tag;
      cls = CLS_NP;
      data_dws = 0;
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: hdr = msg_hdr(MRT_TO_RC, 8'h7F, id);
        1: hdr = msg_hdr(MRT_TO_RC, 8'h30, id);
        2: hdr = msg_hdr(MRT_LOCAL, 8'h7E, id);
        default: hdr = msg_hdr(p == 0 ? MRT_BCAST : MRT_TO_RC, p == 0 ? 8'h19 : 8'h31, id);
      endcase
      hdr[127:96] = 32'(serial);
      cls = CLS_P;
      data_dws = 0;
    end
    hdr[15] = $urandom_range(0, 7) == 0;
  endtask

  // Routing reference, from the routing table of the interface document
  function automatic bit window_hit(int d, longint addr);
    logic [63:0] a;
    a = addr;
    if (!cfg[d].mem_en) return 0;
    if (a[63:32] == '0 && a[31:20] >= cfg[d].mem_base && a[31:20] <= cfg[d].mem_limit) return 1;
    return a[63:20] >= cfg[d].pf_base && a[63:20] <= cfg[d].pf_limit;
  endfunction

  function automatic bit bus_hit(int d, int bus);
    return bus >= int'(cfg[d].sec_bus) && bus <= int'(cfg[d].sub_bus);
  endfunction

  // Returns the descriptor disposition and sets the egress port and Type 0 flag
  function automatic disp_e model_route(int p, logic [127:0] hdr, output int dst, output bit t0);
    tlp_dw0_t d0;
    bit np, cpl, routed, mem;
    int claim, bus;
    longint addr;
    d0 = hdr[31:0];
    dst = 0;
    t0 = 0;
    claim = -1;
    cpl = d0.typ == TYP_CPL;
    np = !cpl && !d0.fmt[1] && d0.typ[4:3] != 2'b10;
    routed = 0;
    mem = d0.typ == TYP_MEM;
    if (mem) begin
      addr = d0.fmt[0] ? {hdr[95:64], hdr[127:96]} : 64'(hdr[95:64]);
      for (int d = NPORTS - 1; d >= 1; d--) if (d != p && window_hit(d, addr)) claim = d;
      if (p == 0) begin
        routed = claim > 0;
        dst = claim;
      end else if (!window_hit(p, addr)) begin
        if (claim > 0) begin
          routed = 1;
          dst = cfg[p].p2p_req_redirect ? 0 : claim;
        end else if (!window_hit(0, addr)) begin
          routed = 1;
          dst = 0;
        end
      end
    end else if (cpl) begin
      bus = int'(hdr[95:88]);
      for (int d = NPORTS - 1; d >= 1; d--) if (d != p && bus_hit(d, bus)) claim = d;
      if (p == 0) begin
        routed = claim > 0;
        dst = claim;
      end else if (!bus_hit(p, bus)) begin
        if (claim > 0) begin
          routed = 1;
          dst = cfg[p].p2p_cpl_redirect ? 0 : claim;
        end else if (!bus_hit(0, bus)) begin
          routed = 1;
          dst = 0;
        end
      end
    end else if (d0.typ == TYP_CFG0 || d0.typ == TYP_CFG1) begin
      bus = int'(hdr[95:88]);
      if (p != 0) return DISP_DISCARD;
      if (d0.typ == TYP_CFG0 || bus == int'(cfg[0].sec_bus)) return DISP_CFG;
      for (int d = NPORTS - 1; d >= 1; d--) if (bus_hit(d, bus)) claim = d;
      if (claim < 0) return DISP_DISCARD;
      t0 = bus == int'(cfg[claim].sec_bus);
      if (t0 && hdr[87:83] != '0) begin
        t0 = 0;
        return DISP_DISCARD;
      end
      dst = claim;
      return DISP_FWD;
    end else begin
      case (msg_route_e'(d0.typ[2:0]))
        MRT_TO_RC: begin
          routed = p != 0;
          dst = 0;
        end
        MRT_BCAST: return (p == 0) ? DISP_BCAST : DISP_DISCARD;
        default: begin
          return DISP_DISCARD;
        end
      endcase
    end
    if (routed && cfg[dst].contained) routed = 0;
    if (!routed) dst = 0;
    return routed ? DISP_FWD : DISP_DISCARD;
  endfunction

  task automatic random_port(int p);
    logic [127:0] hdr;
    cls_e cls;
    int data_dws, total, cells, fault, beats, last_dw, down_at;
    expect_e  outcome;
    tlp_dw0_t d0;
    while (cycle < random_cycles) begin
      int gap;
      gap = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 4);
      if (gap > 0) begin
        idle(p);
        repeat (gap) @(posedge clk);
      end
      random_tlp(p, hdr, cls, data_dws);
      d0 = hdr[31:0];
      fault = $urandom_range(0, 39);
      if (fault == 0) begin
        hdr = mem_hdr(1, 64'h0300_0000, 256, 16'h0400);
        d0 = hdr[31:0];
        data_dws = 256;
        cls = CLS_P;
      end
      total   = 4 + data_dws + d0.td;
      cells   = (total + 7) / 8;
      beats   = cells;
      last_dw = ((total - 1) % 8) + 1;
      outcome = EXP_STORED;
      if (fault == 0) outcome = EXP_MALFORMED;
      if (fault == 1 && cells > 1) begin
        beats   = $urandom_range(1, cells - 1);
        last_dw = 8;
        outcome = EXP_NULLIFIED;
      end
      if (fault == 2) begin
        beats   = cells + $urandom_range(1, 3);
        outcome = EXP_NULLIFIED;
      end
      if (fault == 3 && last_dw != 8) begin
        last_dw = last_dw + 1;
        outcome = EXP_NULLIFIED;
      end
      down_at = -1;
      if (p == 1 && $urandom_range(0, 299) == 0 && beats > 2) begin
        down_at = $urandom_range(1, beats - 1);
        outcome = EXP_UNKNOWN;
      end
      // An oversized write fits only a class that has grown past its minimum
      if (fault == 0 && !can_send(p, 0, cls, data_dws)) continue;
      if (!can_send(p, 0, cls, data_dws)) begin
        idle(p);
        while (!can_send(p, 0, cls, data_dws)) @(posedge clk);
      end
      if (cfg[p].contained) outcome = EXP_DISCARDED;
      consume(p, 0, cls, data_dws);
      sent_q[p].push_back('{hdr, cells, outcome});
      send(p, hdr, data_dws, beats, last_dw, down_at, 1);
      if (down_at >= 0) begin
        idle(p);
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            cons_hdr[p][vc][c]  = 0;
            cons_data[p][vc][c] = 0;
          end
        end
        repeat ($urandom_range(5, 40)) @(posedge clk);
        link_up[p] <= 1'b1;
        @(posedge clk);
      end
    end
    idle(p);
  endtask

  // Contain port 0 now and then, only between its TLPs
  task automatic random_contain();
    while (cycle < random_cycles) begin
      repeat ($urandom_range(500, 2000)) @(posedge clk);
      wait (!rx_valid[0] || (rx_valid[0] && rx_eop[0]));
      @(negedge clk);
      // Leave port 0 released at the end, because the routing check reads its state then
      if (!rx_valid[0] && cycle < random_cycles) begin
        cfg[0].contained = 1'b1;
        repeat ($urandom_range(50, 300)) @(posedge clk);
        @(negedge clk);
        if (!rx_valid[0]) cfg[0].contained = 1'b0;
        else begin
          wait (!rx_valid[0]);
          @(negedge clk);
          cfg[0].contained = 1'b0;
        end
      end
    end
  endtask

  task automatic random_inject(int p);
    while (cycle < random_cycles) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      inj_valid[p] <= 1'b1;
      inj[p] <= '{
          dst_port: 5'(p),
          dst_vc: 1'b0,
          cls: CLS_CPL,
          dw_cnt: 4'd3,
          data: {128'h0, cpl_hdr(0, 16'hC0DE, 16'(inj_sent[p]))}
      };
      do @(posedge clk); while (!inj_ready[p]);
      inj_valid[p] <= 1'b0;
      inj_sent[p]++;
    end
  endtask

  // Release stored TLPs in random order
  task automatic random_release_order();
    while (!random_done) begin
      @(negedge clk);
      for (int p = 0; p < PPL; p++) begin
        if (rel_pending[p].size() > 1 && $urandom_range(0, 7) == 0) begin
          int   k;
          rel_t r;
          k = $urandom_range(1, rel_pending[p].size() - 1);
          r = rel_pending[p][k];
          rel_pending[p][k] = rel_pending[p][0];
          rel_pending[p][0] = r;
        end
      end
    end
  endtask

  // Compare what was written with what was sent
  task automatic check_random(int p);
    int w, bad, malformed_events, malformed_min, malformed_max, injected, unknown;
    int route_bad, routed_checked;
    int header_misses, header_checked, e;
    route_bad = 0;
    routed_checked = 0;
    w = 0;
    bad = 0;
    injected = 0;
    unknown = 0;
    malformed_min = 0;
    for (int i = 0; i < wr_q[p].size(); i++) begin
      if (wr_q[p][i].first[63:48] == 16'hC0DE) injected++;
    end
    for (int i = 0; i < sent_q[p].size(); i++) begin
      sent_t t;
      t = sent_q[p][i];
      while (w < wr_q[p].size() && wr_q[p][w].first[63:48] == 16'hC0DE) w++;
      case (t.outcome)
        EXP_STORED, EXP_NULLIFIED: begin
          if (t.outcome == EXP_NULLIFIED) malformed_min++;
          if (t.outcome == EXP_STORED && w < enq_q[p].size()) begin
            disp_e want;
            int dst;
            bit t0;
            desc_t got;
            want = model_route(p, t.hdr, dst, t0);
            got  = enq_q[p][w].desc;
            if (got.disp != want || (want == DISP_FWD && 32'(got.dst_port) != dst) ||
                got.cfg_t0 != t0) begin
              // Port 0 may be contained while the lookup runs
              if (!(p != 0 && want == DISP_FWD && dst == 0 && got.disp == DISP_DISCARD)) begin
                if (route_bad < 5) begin
                  $display("  port %0d TLP %0d routed %s to %0d, model %s to %0d", p, i,
                           got.disp.name(), got.dst_port, want.name(), dst);
                end
                route_bad++;
              end
            end
            routed_checked++;
          end
          if (w >= wr_q[p].size() || wr_q[p][w].first[127:0] != t.hdr ||
              wr_q[p][w].nullify != (t.outcome == EXP_NULLIFIED && t.cells > 1) ||
              wr_q[p][w].cells > t.cells || wr_q[p][w].eop != (wr_q[p][w].cells == t.cells) ||
              (t.outcome == EXP_STORED && wr_q[p][w].cells != t.cells)) begin
            if (bad < 5) $display("  port %0d TLP %0d (%s) mismatch", p, i, t.outcome.name());
            bad++;
          end
          w++;
        end
        EXP_MALFORMED: malformed_min++;
        EXP_UNKNOWN: begin
          unknown++;
          if (w < wr_q[p].size() && wr_q[p][w].first[127:0] == t.hdr) begin
            if (wr_q[p][w].cells > t.cells) bad++;
            w++;
          end
        end
        default: ;
      endcase
    end
    while (w < wr_q[p].size() && wr_q[p][w].first[63:48] == 16'hC0DE) w++;
    if (w != wr_q[p].size()) begin
      $display("  port %0d: %0d writes left over", p, wr_q[p].size() - w);
      bad++;
    end
    check(bad == 0, $sformatf("port %0d writes match %0d sent TLPs", p, sent_q[p].size()));
    check(route_bad == 0 && routed_checked > 0, $sformatf(
          "port %0d routing of %0d stored TLPs matches the reference", p, routed_checked));
    check(injected == inj_sent[p], $sformatf("port %0d all %0d injected cells written", p, injected
          ));
    check(enq_q[p].size() == wr_q[p].size(), $sformatf("port %0d one enqueue per stored TLP", p));
    malformed_events = 0;
    foreach (err_q[p][i]) if (err_q[p][i].kind == EV_MALFORMED) malformed_events++;
    malformed_max = malformed_min + unknown;

    // Match each malformed TLP, in order, to a malformed event with its own header
    header_misses = 0;
    header_checked = 0;
    e = 0;
    for (int i = 0; i < sent_q[p].size(); i++) begin
      if (sent_q[p][i].outcome != EXP_MALFORMED && sent_q[p][i].outcome != EXP_NULLIFIED) continue;
      while (e < err_q[p].size() &&
             !(err_q[p][e].kind == EV_MALFORMED && err_q[p][e].hdr == sent_q[p][i].hdr)) begin
        e++;
      end
      if (e < err_q[p].size()) begin
        header_checked++;
        e++;
      end else begin
        if (header_misses < 5) begin
          $display("  port %0d TLP %0d: no malformed event with its header %h", p, i,
                   sent_q[p][i].hdr);
        end
        header_misses++;
      end
    end
    check(header_misses == 0 && header_checked > 0, $sformatf(
          "port %0d %0d malformed TLPs reported in order with their headers", p, header_checked));
    check(malformed_events >= malformed_min && malformed_events <= malformed_max, $sformatf(
          "port %0d malformed events %0d within %0d..%0d",
          p,
          malformed_events,
          malformed_min,
          malformed_max
          ));
  endtask

  task automatic run_random();
    if ($value$plusargs("cycles=%d", random_cycles));
    if ($test$plusargs("redirect")) begin
      cfg[1].p2p_req_redirect = 1'b1;
      cfg[1].p2p_cpl_redirect = 1'b1;
    end
    fork
      random_port(0);
      random_port(1);
      random_contain();
      random_inject(0);
      random_inject(1);
      random_release_order();
    join_any
    wait (cycle >= random_cycles);
    settle(400);
    random_done = 1;
    settle(300);
    check_random(0);
    check_random(1);
    expect_credits(0, "port 0 credits returned after random traffic", 0);
    expect_credits(1, "port 1 credits returned after random traffic", 0);
  endtask

  initial begin
    string test;
    rx_valid = '0;
    rx_sop = '0;
    rx_eop = '0;
    rx_data = '0;
    rx_dw_cnt = '0;
    inj_valid = '0;
    inj = '0;
    link_up = '1;
    rel_valid = '0;
    sop_pipe = '0;
    next_head = '0;
    cons_hdr = '{default: '{default: '{default: 0}}};
    cons_data = '{default: '{default: '{default: 0}}};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("test=%s", test)) test = "directed";
    $display("running test %s", test);
    if (test == "directed") run_directed();
    else if (test == "random") run_random();
    else if (test == "credit") run_credit();
    else if (test == "np_minimum") run_np_minimum();
    else if (test == "enable_lookup") run_enable_lookup();
    else if (test == "cpl_share") run_cpl_share();
    else if (test == "vc1_enable_np_full") run_vc1_enable_np_full();
    else if (test == "linkup_ur") run_linkup_ur();
    else if (test == "np_topup_stored") run_np_topup_stored();
    else if (test == "idle_share") run_idle_share();
    else if (test == "reserved_fmt") run_reserved_fmt();
    else if (test == "ur_stamp") run_ur_stamp();
    else $fatal(1, "unknown test %s", test);

    settle();
    check(monitor_bad == 0 && monitor_cycles > 0, $sformatf(
          "reservation and UR limits held on %0d port cycles", monitor_cycles));
    $finish;
  end

  final $display("%0d passed, %0d failed", passed, failed);

endmodule
