// Configuration and error unit testbench

`timescale 1ns / 1ps

module bpsw_cfg_tb;
  import bpsw_pkg::*;
  import bpsw_cfg_pkg::*;

  parameter int PORTS_PER_LEAF = 2;
  localparam int PPL = PORTS_PER_LEAF;
  localparam int NUM_PORTS = NUM_LEAVES * PPL;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [15:0] HOST_ID = 16'h0010;

  logic clk;
  logic rst_n;

  // Configuration requests
  logic req_valid;
  logic [CELL_W-1:0] req_data;
  logic [LINK_GEN_W-1:0] req_link_gen;
  logic req_ready;

  // Unit interconnect
  logic cfg_inj_valid;
  inj_t cfg_inj;
  logic cfg_inj_ready;
  port_cfg_t [MAX_PORTS-1:0] cfg;
  logic [MAX_PORTS-1:0] link_up;
  logic [MAX_PORTS-1:0] contained;
  logic [MAX_PORTS-1:0][15:0] func_id;
  logic reg_valid;
  vsec_req_t reg_req;
  logic [NUM_LEAVES-1:0][31:0] reg_rdata;
  logic [MAX_PORTS-1:0] irq_port;

  // Leaf-side signals
  logic [NUM_LEAVES-1:0][PPL-1:0] rx_err_valid;
  err_ev_t [NUM_LEAVES-1:0][PPL-1:0] rx_err;
  logic [NUM_LEAVES-1:0][PPL-1:0] tx_err_valid;
  err_ev_t [NUM_LEAVES-1:0][PPL-1:0] tx_err;
  logic [NUM_LEAVES-1:0][PPL-1:0] inj_valid;
  inj_t [NUM_LEAVES-1:0][PPL-1:0] inj;
  logic [NUM_LEAVES-1:0][PPL-1:0] inj_ready;
  logic [NUM_LEAVES-1:0][PPL-1:0] leaf_contained;
  logic [NUM_LEAVES-1:0][PPL-1:0] leaf_irq;
  logic [NUM_LEAVES-1:0][PPL-1:0] ur_done;
  logic [NUM_LEAVES-1:0][PPL-1:0] drain_ready;
  logic [NUM_LEAVES-1:0][NUM_INTX-1:0] intx_lines;
  logic [NUM_LEAVES-1:0] pme_acked;
  logic [NUM_LEAVES-1:0] pme_done;
  logic [NUM_LEAVES-1:0] pme_open;
  logic [NUM_LEAVES-1:0] pme_clear;

  int passed;
  int failed;
  int cycle;
  int backpressure_pct;

  // Injected completions at each receive port, MSI writes and messages
  inj_t seen[NUM_PORTS][$];
  inj_t seen_msi[$];
  inj_t seen_msg[$];
  int ur_done_count[NUM_PORTS];
  int ur_done_before_reset;
  // Link-downs of each port since reset, the stamp that its UR completions must carry
  int link_downs[NUM_PORTS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  bpsw_cfg #(
      .PORTS_PER_LEAF(PPL)
  ) u_cfg (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .i_req_data (req_data),
      .i_req_link_gen(req_link_gen),
      .o_req_ready(req_ready),
      .o_inj_valid(cfg_inj_valid),
      .o_inj      (cfg_inj),
      .i_inj_ready(cfg_inj_ready),
      .o_cfg      (cfg),
      .i_link_up  (link_up),
      .i_contained(contained),
      .o_func_id  (func_id),
      .o_reg_valid(reg_valid),
      .o_reg_req  (reg_req),
      .i_reg_rdata(reg_rdata)
  );

  for (genvar l = 0; l < NUM_LEAVES; l++) begin : g_leaf
    logic cfg_ready;

    bpsw_err #(
        .LEAF_ID       (l),
        .PORTS_PER_LEAF(PPL)
    ) u_err (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_rx_err_valid (rx_err_valid[l]),
        .i_rx_err       (rx_err[l]),
        .i_tx_err_valid (tx_err_valid[l]),
        .i_tx_err       (tx_err[l]),
        .o_inj_valid    (inj_valid[l]),
        .o_inj          (inj[l]),
        .i_inj_ready    (inj_ready[l]),
        .i_cfg_inj_valid(l == 0 ? cfg_inj_valid : 1'b0),
        .i_cfg_inj      (cfg_inj),
        .o_cfg_inj_ready(cfg_ready),
        .i_cfg          (cfg),
        .i_func_id      (func_id),
        .i_reg_valid    (reg_valid),
        .i_reg_req      (reg_req),
        .o_reg_rdata    (reg_rdata[l]),
        .o_irq_port     (leaf_irq[l]),
        .i_irq_port     (irq_port),
        .o_contained    (leaf_contained[l]),
        .o_ur_done      (ur_done[l]),
        .o_drain_ready  (drain_ready[l]),
        .o_intx_lines   (intx_lines[l]),
        .i_intx_lines   (intx_lines),
        .o_pme_acked    (pme_acked[l]),
        .o_pme_done     (pme_done[l]),
        .i_pme_acked    (pme_acked),
        .i_pme_done     (pme_done),
        .o_pme_open     (pme_open[l]),
        .o_pme_clear    (pme_clear[l]),
        .i_pme_open     (pme_open[0]),
        .i_pme_clear    (pme_clear[0])
    );

    if (l == 0) begin : g_cfg_ready
      assign cfg_inj_ready = cfg_ready;
    end
  end

  always_comb begin
    contained = '0;
    irq_port  = '0;
    for (int l = 0; l < NUM_LEAVES; l++) begin
      contained[l*PPL+:PPL] = leaf_contained[l];
      irq_port[l*PPL+:PPL]  = leaf_irq[l];
    end
  end

  // Watchdog and random injection backpressure
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    for (int l = 0; l < NUM_LEAVES; l++) begin
      for (int i = 0; i < PPL; i++) begin
        inj_ready[l][i] <= ($urandom_range(99) >= backpressure_pct);
      end
    end
  end

  // Collect injected TLPs
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NUM_LEAVES; l++) begin
        for (int i = 0; i < PPL; i++) begin
          if (inj_valid[l][i] && inj_ready[l][i]) begin
            if (inj[l][i].cls == CLS_P && inj[l][i].data[28:27] == TYP_MSG_HI) begin
              seen_msg.push_back(inj[l][i]);
            end else if (inj[l][i].cls == CLS_P) begin
              seen_msi.push_back(inj[l][i]);
            end else begin
              seen[l*PPL+i].push_back(inj[l][i]);
            end
          end
          if (ur_done[l][i]) ur_done_count[l*PPL+i]++;
        end
      end
    end
  end

  // Checking
  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    if (got === exp) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h", what, got, exp);
    end
  endtask

  // Request building
  function automatic logic [CELL_W-1:0] cfg_request(
      bit write, bit type1, logic [7:0] bus, logic [4:0] dev, logic [2:0] fn, logic [11:0] offset,
      logic [3:0] be, logic [31:0] data, logic [9:0] tag);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    dw0 = {
      write ? 3'b010 : 3'b000, type1 ? 5'b00101 : 5'b00100, tag[9], 3'b000, tag[8], 9'h0, 10'd1
    };
    dw1 = {HOST_ID, tag[7:0], 4'h0, be};
    dw2 = {bus, dev, fn, 4'h0, offset[11:2], 2'b00};
    return {96'h0, data, 32'h0, dw2, dw1, dw0};
  endfunction

  function automatic logic [HDR_W-1:0] mrd_header(logic [15:0] requester, logic [9:0] tag,
                                                  logic [2:0] tc, logic [1:0] attr);
    logic [31:0] dw0;
    dw0 = {3'b000, 5'b00000, tag[9], tc, tag[8], 5'h0, attr, 2'b00, 10'd16};
    return {32'h0, 32'hC000_0000, requester, tag[7:0], 8'hFF, dw0};
  endfunction

  function automatic logic [HDR_W-1:0] mwr_header(logic [15:0] requester);
    logic [31:0] dw0;
    dw0 = {3'b010, 5'b00000, 14'h0, 10'd4};
    return {32'h0, 32'hD000_0000, requester, 8'h00, 8'hFF, dw0};
  endfunction

  // Wait for an injected TLP at a receive port
  task automatic wait_inj(int port, output inj_t tlp);
    int waited;
    waited = 0;
    while (seen[port].size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "no TLP injected at port %0d", port);
    end
    tlp = seen[port].pop_front();
  endtask

  // Link stamp bits that a configuration completion must carry: a UR completion
  // takes the link-down count sent with its request, any other completion none
  function automatic logic [LINK_GEN_W:0] exp_stamp(logic [2:0] status, logic [LINK_GEN_W-1:0] gen);
    return (status == CPL_UR) ? {1'b1, gen} : '0;
  endfunction

  // Send a configuration request and check its completion header
  task automatic cfg_access(bit write, bit type1, logic [7:0] bus, logic [4:0] dev, logic [2:0] fn,
                            logic [11:0] offset, logic [3:0] be, logic [31:0] wdata,
                            logic [15:0] exp_completer, logic [2:0] exp_status,
                            output logic [31:0] rdata);
    inj_t tlp;
    logic [9:0] tag;
    logic [LINK_GEN_W-1:0] gen;
    bit with_data;
    tag = 10'($urandom);
    gen = LINK_GEN_W'($urandom);
    @(posedge clk);
    req_valid <= 1'b1;
    req_data  <= cfg_request(write, type1, bus, dev, fn, offset, be, wdata, tag);
    req_link_gen <= gen;
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
    req_link_gen <= ~gen;
    wait_inj(0, tlp);
    check("cpl link stamp", 64'(tlp.data[STAMP_VALID_BIT:STAMP_GEN_LSB]),
          64'(exp_stamp(exp_status, gen)));
    check("cpl unused bits", 64'(tlp.data[STAMP_GEN_LSB-1:160]), 0);
    with_data = !write && exp_status == CPL_SC;
    check("cpl dst_port", 64'(tlp.dst_port), 0);
    check("cpl class", 64'(tlp.cls), 64'(CLS_CPL));
    check("cpl dw_cnt", 64'(tlp.dw_cnt), with_data ? 5 : 4);
    check("cpl DW0", 64'(tlp.data[31:0]), 64'({
          with_data ? 3'b010 : 3'b000,
          5'b01010,
          tag[9],
          3'b000,
          tag[8],
          9'h0,
          with_data ? 10'd1 : 10'd0
          }));
    check("cpl DW1", 64'(tlp.data[63:32]), 64'({exp_completer, exp_status, 1'b0, 12'd4}));
    check("cpl DW2", 64'(tlp.data[95:64]), 64'({HOST_ID, tag[7:0], 8'h00}));
    rdata = tlp.data[159:128];
  endtask

  // Function addressing: port 0 by Type 0, port p as device p - 1 on the secondary bus
  logic [7:0] up_bus;
  logic [4:0] up_dev;
  logic [7:0] sec_bus;

  function automatic logic [15:0] port_id(int port);
    return (port == 0) ? {up_bus, up_dev, 3'd0} : {sec_bus, 5'(port - 1), 3'd0};
  endfunction

  task automatic read_reg(int port, logic [11:0] offset, output logic [31:0] value);
    if (port == 0) begin
      cfg_access(0, 0, up_bus, up_dev, 0, offset, 4'hF, 0, port_id(0), CPL_SC, value);
    end else begin
      cfg_access(0, 1, sec_bus, 5'(port - 1), 0, offset, 4'hF, 0, port_id(port), CPL_SC, value);
    end
  endtask

  task automatic write_reg(int port, logic [11:0] offset, logic [3:0] be, logic [31:0] value);
    logic [31:0] unused;
    if (port == 0) begin
      cfg_access(1, 0, up_bus, up_dev, 0, offset, be, value, port_id(0), CPL_SC, unused);
    end else begin
      cfg_access(1, 1, sec_bus, 5'(port - 1), 0, offset, be, value, port_id(port), CPL_SC, unused);
    end
  endtask

  task automatic expect_reg(int port, logic [11:0] offset, logic [31:0] exp, string what);
    logic [31:0] value;
    read_reg(port, offset, value);
    check($sformatf("port %0d %s", port, what), 64'(value), 64'(exp));
  endtask

  // A stream of configuration requests, every third one to a missing function,
  // each sent with its own link-down count. Each UR completion must carry the
  // count of its own request, and the others no stamp.
  typedef struct {
    logic [9:0] tag;
    logic [2:0] status;
    logic [LINK_GEN_W-1:0] gen;
  } sent_t;

  task automatic cfg_stamp_stream();
    sent_t sent[$];
    sent_t exp;
    inj_t tlp;
    int accepted;
    $display("step: link stamps of a request stream");
    accepted = 0;
    @(posedge clk);
    while (accepted < 24) begin
      sent_t next;
      next.tag = 10'(10'h200 + accepted);
      next.status = (accepted % 3 == 1) ? CPL_UR : CPL_SC;
      next.gen = LINK_GEN_W'(accepted * 5 + accepted / 8);
      req_valid <= 1'b1;
      req_data <= cfg_request(0, 1, sec_bus, 5'd0, (next.status == CPL_UR) ? 3'd1 : 3'd0, 12'h000,
                              4'hF, 0, next.tag);
      req_link_gen <= next.gen;
      do @(posedge clk); while (!req_ready);
      sent.push_back(next);
      accepted++;
    end
    req_valid <= 1'b0;
    req_link_gen <= '0;
    while (sent.size() != 0) begin
      exp = sent.pop_front();
      wait_inj(0, tlp);
      check("stream tag", 64'({tlp.data[23], tlp.data[19], tlp.data[79:72]}), 64'(exp.tag));
      check("stream status", 64'(tlp.data[47:45]), 64'(exp.status));
      check("stream link stamp", 64'(tlp.data[STAMP_VALID_BIT:STAMP_GEN_LSB]),
            64'(exp_stamp(exp.status, exp.gen)));
    end
  endtask

  // Report an error event from a port's receive or transmit side. A transmit
  // event carries the link-down count of the request's ingress port (gen).
  task automatic error_event(bit from_tx, int port, err_ev_e kind, logic [HDR_W-1:0] hdr, int src,
                             int gen = 0);
    int leaf;
    int local_index;
    leaf = port / PPL;
    local_index = port % PPL;
    @(negedge clk);
    if (from_tx) begin
      while (!drain_ready[leaf][local_index] && kind == EV_CONTAIN_NP) @(negedge clk);
      tx_err_valid[leaf][local_index] = 1'b1;
      tx_err[leaf][local_index] = '{
          kind: kind,
          src_port: PORT_W'(src),
          link_gen: LINK_GEN_W'(gen),
          hdr: hdr
      };
    end else begin
      rx_err_valid[leaf][local_index] = 1'b1;
      rx_err[leaf][local_index] = '{
          kind: kind,
          src_port: PORT_W'(port),
          link_gen: LINK_GEN_W'(link_downs[port]),
          hdr: hdr
      };
    end
    @(negedge clk);
    tx_err_valid[leaf][local_index] = 1'b0;
    rx_err_valid[leaf][local_index] = 1'b0;
  endtask

  task automatic expect_ur_cpl(int inject_port, int dst, logic [15:0] requester, logic [9:0] tag,
                               logic [2:0] tc, logic [1:0] attr, logic [15:0] completer, bit vc,
                               int stamp = -1);
    inj_t tlp;
    wait_inj(inject_port, tlp);

    // Check the link stamp, by default the requester's link-down count now
    if (stamp < 0) stamp = link_downs[dst];
    check("ur stamp valid", 64'(tlp.data[STAMP_VALID_BIT]), 1);
    check("ur stamp", 64'(tlp.data[STAMP_GEN_LSB+:LINK_GEN_W]), 64'(stamp % (1 << LINK_GEN_W)));
    check("ur rest of the cell", 64'(tlp.data[STAMP_GEN_LSB-1:128]), 0);
    check("ur dst_port", 64'(tlp.dst_port), 64'(dst));
    check("ur dst_vc", 64'(tlp.dst_vc), 64'(vc));
    check("ur class", 64'(tlp.cls), 64'(CLS_CPL));
    check("ur dw_cnt", 64'(tlp.dw_cnt), 4);
    check("ur DW0", 64'(tlp.data[31:0]), 64'({
          3'b000, 5'b01010, tag[9], tc, tag[8], 5'h0, attr, 2'b00, 10'd0}));
    check("ur DW1", 64'(tlp.data[63:32]), 64'({completer, CPL_UR, 1'b0, 12'd4}));
    check("ur DW2", 64'(tlp.data[95:64]), 64'({requester, tag[7:0], 8'h00}));
    check("ur DW3", 64'(tlp.data[127:96]), 0);
  endtask

  task automatic wait_msi(output inj_t tlp);
    int waited;
    waited = 0;
    while (seen_msi.size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "no MSI sent");
    end
    tlp = seen_msi.pop_front();
  endtask

  task automatic expect_no_msi(int cycles, string what);
    repeat (cycles) @(posedge clk);
    check(what, 64'(seen_msi.size()), 0);
  endtask

  task automatic expect_no_inj(int port, int cycles, string what);
    repeat (cycles) @(posedge clk);
    check(what, 64'(seen[port].size()), 0);
  endtask

  // Message headers as a downstream device sends them
  function automatic logic [HDR_W-1:0] message(logic [2:0] route, logic [7:0] code,
                                               logic [15:0] requester);
    return {64'h0, requester, 8'h00, code, 3'b001, 2'b10, route, 24'h0};
  endfunction

  function automatic logic [15:0] device_id(int port);
    return {8'(8'h20 + port), 8'h00};
  endfunction

  task automatic send_msg(int port, logic [2:0] route, logic [7:0] code);
    error_event(0, port, EV_MSG, message(route, code, device_id(port)), port);
  endtask

  // Check the fixed fields of a message sent at port 0
  task automatic check_msg_format(inj_t tlp, logic [2:0] route, string what);
    check({what, " dst_port"}, 64'(tlp.dst_port), 0);
    check({what, " dst_vc"}, 64'(tlp.dst_vc), 0);
    check({what, " dw_cnt"}, 64'(tlp.dw_cnt), 4);
    check({what, " DW0"}, 64'(tlp.data[31:0]), 64'({3'b001, 2'b10, route, 24'h0}));
    check({what, " requester and tag"}, 64'(tlp.data[63:40]), 64'({port_id(0), 8'h00}));
    check({what, " DW2 and DW3"}, 64'(tlp.data[127:64]), 0);
    check({what, " no payload"}, 64'(tlp.data[255:128]), 0);
  endtask

  // INTx reference: wires per port, swizzled by device number and OR-ed
  logic [NUM_INTX-1:0] model_wires[NUM_PORTS];
  logic [NUM_INTX-1:0] upstream_view;

  function automatic logic [NUM_INTX-1:0] model_lines();
    logic [NUM_INTX-1:0] lines;
    lines = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int w = 0; w < NUM_INTX; w++) begin
        if (model_wires[p][w]) lines[(w+p-1)%NUM_INTX] = 1'b1;
      end
    end
    return lines;
  endfunction

  // A contained port ignores INTx messages and holds its wires deasserted
  bit model_contained[NUM_PORTS];

  task automatic intx_event(int port, int pin, bit assert_it);
    send_msg(port, MRT_LOCAL, (assert_it ? 8'h20 : 8'h24) + 8'(pin));
    if (!model_contained[port]) model_wires[port][pin] = assert_it;
  endtask

  task automatic set_link(int port, bit up);
    @(negedge clk);
    if (link_up[port] && !up) link_downs[port]++;
    link_up[port] = up;
    if (!up) model_wires[port] = '0;
  endtask

  // A request received d cycles before a link-down of n cycles. Its event
  // reaches the error unit RX_EVENT_LAT cycles after the beat, as from rx,
  // with the stamp of the link it arrived on, and its UR completion must
  // never be injected for the new link.
  localparam int RX_EVENT_LAT = 6;

  task automatic ur_short_link_down(int port, int d, int n, logic [9:0] tag);
    int stamp;
    int done_before;
    stamp = link_downs[port];
    done_before = ur_done_count[port];
    @(negedge clk);
    fork
      begin
        repeat (d) @(negedge clk);
        link_downs[port]++;
        link_up[port] = 1'b0;
        model_wires[port] = '0;
        repeat (n) @(negedge clk);
        link_up[port] = 1'b1;
      end
      begin
        repeat (RX_EVENT_LAT) @(negedge clk);
        rx_err_valid[port/PPL][port%PPL] = 1'b1;
        rx_err[port/PPL][port%PPL] = '{
            kind: EV_UR_NP,
            src_port: PORT_W'(port),
            link_gen: LINK_GEN_W'(stamp),
            hdr: mrd_header(16'h0D00, tag, 3'd0, 2'b00)
        };
        @(negedge clk);
        rx_err_valid[port/PPL][port%PPL] = 1'b0;
      end
    join
    expect_no_inj(port, 60, $sformatf("port %0d d/n %0d/%0d: no UR completion on the new link",
                                      port, d, n));
    check($sformatf("port %0d d/n %0d/%0d: NP header returned", port, d, n),
          64'(ur_done_count[port] - done_before), 1);
  endtask

  task automatic run_ur_stamp();
    int tag;
    tag = 0;
    $display("step: UR completions around a short link-down");
    for (int port = 2; port <= 3; port++) begin
      for (int d = 1; d <= 4; d++) begin
        for (int n = 1; d + n <= 5; n++) begin
          ur_short_link_down(port, d, n, 10'(tag));
          tag++;
        end
      end

      // A request of the new link is still answered, with the new stamp
      error_event(0, port, EV_UR_NP, mrd_header(16'h0D00, 10'h3F0, 3'd0, 2'b00), port);
      expect_ur_cpl(port, port, 16'h0D00, 10'h3F0, 3'd0, 2'b00, port_id(port), 1'b0);
    end
  endtask

  // Drain completions keep the stamp that the request arrived with. Two
  // requesters each lose their link after their requests arrive, and both
  // drain entries are queued at once, so each completion must carry its own
  // entry's count and not the requester's present one.
  task automatic drain_stamps();
    int stamp_a;
    int stamp_b;
    $display("step: drain completion stamps");
    set_link(7, 1'b0);
    set_link(7, 1'b1);
    stamp_a = link_downs[7];
    for (int n = 0; n < 3; n++) begin
      set_link(5, 1'b0);
      set_link(5, 1'b1);
    end
    stamp_b = link_downs[5];
    set_link(7, 1'b0);
    set_link(7, 1'b1);
    set_link(5, 1'b0);
    set_link(5, 1'b1);
    error_event(1, 2, EV_CONTAIN_NP, mrd_header(16'h0E00, 10'h3F1, 3'd0, 2'b00), 7, stamp_a);
    error_event(1, 2, EV_CONTAIN_NP, mrd_header(16'h0C00, 10'h3F2, 3'd0, 2'b00), 5, stamp_b);
    expect_ur_cpl(2, 7, 16'h0E00, 10'h3F1, 3'd0, 2'b00, port_id(2), 1'b0, stamp_a);
    expect_ur_cpl(2, 5, 16'h0C00, 10'h3F2, 3'd0, 2'b00, port_id(2), 1'b0, stamp_b);
    check("requester stamps differ from the present counts",
          64'(stamp_a % 8 != link_downs[7] % 8 && stamp_b % 8 != link_downs[5] % 8), 1);
  endtask

  task automatic set_contained(int port, bit on);
    if (on) write_reg(port, 12'h158, 4'h8, 32'h8000_0000);
    else write_reg(port, 12'h15C, 4'hF, 32'h1);
    model_contained[port] = on;
    if (on) model_wires[port] = '0;
  endtask

  // Apply the INTx messages sent upstream, each of which must change its line
  task automatic take_intx_messages(string what, output int count);
    inj_t tlp;
    logic [7:0] code;
    count = 0;
    while (seen_msg.size() > 0) begin
      tlp  = seen_msg.pop_front();
      code = tlp.data[39:32];
      check_msg_format(tlp, MRT_LOCAL, what);
      check({what, " INTx code"}, 64'(code[7:3]), 5'b00100);
      check({what, " message changes its line"}, 64'(upstream_view[code[1:0]] != !code[2]), 1);
      upstream_view[code[1:0]] = !code[2];
      count++;
    end
  endtask

  // Wait for the upstream lines to match the reference, then for stray messages
  task automatic expect_intx(string what, int exp_count);
    logic [NUM_INTX-1:0] exp;
    int count;
    int total;
    int waited;
    exp = model_lines();
    total = 0;
    waited = 0;
    while (upstream_view != exp && waited < 4000) begin
      @(posedge clk);
      waited++;
      take_intx_messages(what, count);
      total += count;
    end
    repeat (60) @(posedge clk);
    take_intx_messages(what, count);
    total += count;
    check({what, " upstream lines"}, 64'(upstream_view), 64'(exp));
    if (exp_count >= 0) check({what, " message count"}, 64'(total), 64'(exp_count));
  endtask

  // Gather reference: members fixed at the first ack, leaving on link-down
  bit model_open;
  bit model_member [NUM_PORTS];
  bit model_acked  [NUM_PORTS];
  int pme_expected;

  function automatic void model_pme_close();
    bit done;
    done = model_open;
    for (int p = 1; p < NUM_PORTS; p++) if (model_member[p] && !model_acked[p]) done = 0;
    if (done) begin
      model_open = 0;
      pme_expected++;
    end
  endfunction

  task automatic pme_ack(int port);
    send_msg(port, MRT_GATHER, 8'h1B);
    if (!model_open) begin
      model_open = 1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        model_member[p] = p > 0 && link_up[p];
        model_acked[p]  = 0;
      end
    end
    model_acked[port] = 1;
    model_pme_close();
  endtask

  task automatic pme_link(int port, bit up);
    set_link(port, up);
    if (!up) begin
      model_member[port] = 0;
      model_pme_close();
    end
  endtask

  task automatic expect_pme(string what);
    inj_t tlp;
    int   count;
    int   waited;
    count  = 0;
    waited = 0;
    while (count < pme_expected && waited < 4000) begin
      @(posedge clk);
      waited++;
      if (seen_msg.size() > 0) begin
        tlp = seen_msg.pop_front();
        check_msg_format(tlp, MRT_GATHER, what);
        check({what, " PME_TO_Ack code"}, 64'(tlp.data[39:32]), 8'h1B);
        count++;
      end
    end
    repeat (60) @(posedge clk);
    count += seen_msg.size();
    seen_msg.delete();
    check({what, " PME_TO_Ack count"}, 64'(count), 64'(pme_expected));
    pme_expected = 0;
  endtask

  // INTx and PME_TO_Ack from downstream ports
  task automatic run_messages();
    int port;
    int steps;
    logic [NUM_INTX-1:0] ending;

    for (int p = 0; p < NUM_PORTS; p++) model_wires[p] = '0;
    upstream_view = '0;

    $display("step: INTx directed");
    intx_event(1, 0, 1);
    expect_intx("port 1 asserts INTA", 1);
    intx_event(5, 0, 1);
    expect_intx("port 5 INTA shares upstream INTA", 0);
    intx_event(1, 0, 0);
    expect_intx("port 1 deasserts, port 5 holds INTA", 0);
    intx_event(5, 0, 0);
    expect_intx("last holder deasserts INTA", 1);
    intx_event(2, 0, 1);
    expect_intx("port 2 INTA swizzles to INTB", 1);
    intx_event(3, 3, 1);
    expect_intx("port 3 INTD swizzles to INTB", 0);
    intx_event(3, 3, 1);
    expect_intx("repeated assert", 0);
    set_link(2, 0);
    expect_intx("port 2 link-down, port 3 holds INTB", 0);
    set_link(3, 0);
    expect_intx("port 3 link-down deasserts INTB", 1);
    set_link(2, 1);
    set_link(3, 1);
    expect_intx("links back up", 0);

    $display("step: INTx containment");
    intx_event(3, 2, 1);
    intx_event(6, 1, 1);
    expect_intx("ports 3 and 6 assert upstream INTA and INTC", 2);
    set_contained(3, 1);
    expect_intx("port 3 containment deasserts INTA", 1);
    intx_event(3, 0, 1);
    expect_intx("a contained port ignores Assert_INTx", 0);
    set_contained(6, 1);
    expect_intx("port 6 containment deasserts INTC", 1);
    set_contained(3, 0);
    set_contained(6, 0);
    expect_intx("release asserts nothing", 0);
    intx_event(3, 2, 1);
    expect_intx("port 3 asserts again after release", 1);
    intx_event(3, 2, 0);
    expect_intx("port 3 deasserts", 1);

    $display("step: INTx random");
    steps = 0;
    while (steps < 300) begin
      port = $urandom_range(1, NUM_PORTS - 1);
      if (!link_up[port]) begin
        if ($urandom_range(3) == 0) set_link(port, 1);
        continue;
      end
      if ($urandom_range(29) == 0) begin
        set_link(port, 0);
      end else if ($urandom_range(29) == 0) begin
        set_contained(port, !model_contained[port]);
      end else begin
        intx_event(port, $urandom_range(NUM_INTX - 1), $urandom_range(1));
      end
      repeat ($urandom_range(3)) @(posedge clk);
      steps++;
      if (steps % 50 == 0) expect_intx($sformatf("random after %0d events", steps), -1);
    end
    expect_intx("random end", -1);
    ending = model_lines();
    check("random run ends with a line asserted", 64'(ending != '0), 1);
    for (int p = 1; p < NUM_PORTS; p++) if (model_contained[p]) set_contained(p, 0);
    for (int p = 1; p < NUM_PORTS; p++) begin
      set_link(p, p != 4);
      for (int w = 0; w < NUM_INTX; w++) begin
        if (model_wires[p][w]) intx_event(p, w, 0);
      end
    end
    expect_intx("all deasserted", -1);
    check("upstream lines end clear", 64'(upstream_view), 0);

    $display("step: PME_TO_Ack gather");
    model_open   = 0;
    pme_expected = 0;
    for (int p = 1; p < NUM_PORTS - 1; p++) if (link_up[p]) pme_ack(p);
    expect_pme("all but the last port");
    pme_ack(NUM_PORTS - 2);
    expect_pme("repeated ack");
    pme_ack(NUM_PORTS - 1);
    expect_pme("last port completes the gather");

    pme_ack(1);
    pme_ack(2);
    pme_ack(5);
    expect_pme("three acks leave the gather open");
    for (int p = 6; p < NUM_PORTS; p++) pme_ack(p);
    expect_pme("all but port 3");
    pme_link(3, 0);
    expect_pme("port 3 link-down completes the gather");
    pme_link(3, 1);

    pme_ack(1);
    repeat (10) @(posedge clk);
    pme_link(4, 1);
    for (int p = 2; p < NUM_PORTS; p++) if (p != 4) pme_ack(p);
    expect_pme("port 4 up after the gather opened does not count");
    for (int p = 1; p < NUM_PORTS; p++) if (p != 4) pme_ack(p);
    expect_pme("port 4 counts in the next gather");
    pme_ack(4);
    expect_pme("port 4 completes the gather");
    pme_link(4, 0);

    $display("step: INTx and gather together");
    intx_event(1, 1, 1);
    for (int p = 1; p < NUM_PORTS; p++) if (link_up[p]) pme_ack(p);
    intx_event(1, 1, 0);
    repeat (200) @(posedge clk);
    begin
      int intx_count;
      int pme_count;
      intx_count = 0;
      pme_count  = 0;
      while (seen_msg.size() > 0) begin
        inj_t tlp;
        tlp = seen_msg.pop_front();
        if (tlp.data[39:32] == 8'h1B) pme_count++;
        else intx_count++;
      end
      check("PME_TO_Ack among INTx", 64'(pme_count), 1);
      check("INTx around the gather", 64'(intx_count), 2);
    end
  endtask

  // Reset values of one port function
  task automatic test_reset_values(int port);
    logic [31:0] pcie_type;
    pcie_type = (port == 0) ? 32'h0052_0010 : 32'h0062_0010;
    expect_reg(port, 12'h000, 32'h0032_FFFE, "ID");
    expect_reg(port, 12'h004, 32'h0010_0000, "command/status");
    expect_reg(port, 12'h008, 32'h0604_0000, "class");
    expect_reg(port, 12'h00C, 32'h0001_0000, "header type");
    expect_reg(port, 12'h010, 32'h0, "BAR0");
    expect_reg(port, 12'h01C, 32'h0, "I/O base");
    expect_reg(port, 12'h020, 32'h0000_FFF0, "memory base/limit");
    expect_reg(port, 12'h024, 32'h0001_FFF1, "prefetchable base/limit");
    expect_reg(port, 12'h028, 32'hFFFF_FFFF, "prefetchable base upper");
    expect_reg(port, 12'h02C, 32'h0, "prefetchable limit upper");
    expect_reg(port, 12'h034, 32'h40, "capabilities pointer");
    expect_reg(port, 12'h03C, 32'h0, "bridge control");
    expect_reg(port, 12'h040, pcie_type, "PCIe capability");
    expect_reg(port, 12'h044, 32'h0000_8002, "device capabilities");
    expect_reg(port, 12'h048, 32'h0000_2810, "device control");
    expect_reg(port, 12'h04C, {8'(port), 24'h10_0045}, "link capabilities");
    expect_reg(port, 12'h050, 32'h2045_0000, "link status");
    expect_reg(port, 12'h064, 32'h0011_0000, "device capabilities 2");
    expect_reg(port, 12'h068, 32'h0, "device control 2");
    expect_reg(port, 12'h06C, 32'h0000_003E, "link capabilities 2");
    expect_reg(port, 12'h070, 32'h0000_0005, "link control 2");
    expect_reg(port, 12'h07C, 32'h0, "after PCIe capability");
    expect_reg(port, 12'h100, 32'h1401_0002, "VC header");
    expect_reg(port, 12'h104, 32'h0000_0011, "port VC capability 1");
    expect_reg(port, 12'h108, 32'h0000_0001, "port VC capability 2");
    expect_reg(port, 12'h114, 32'h8000_00FF, "VC0 control");
    expect_reg(port, 12'h120, 32'h0100_0000, "VC1 control");
    expect_reg(port, 12'h140, 32'h0001_000B, "VSEC header");
    expect_reg(port, 12'h144, 32'h04C1_0001, "VSEC vendor header");
    expect_reg(port, 12'h148, 32'h0, "port control");
    expect_reg(port, 12'h150, 32'h0, "error status");
    expect_reg(port, 12'h15C, 32'h0, "contained");
    expect_reg(port, 12'h174, 32'h0, "counters");
    expect_reg(port, 12'h18C, 32'h0, "after VSEC");
    expect_reg(port, 12'hFFC, 32'h0, "last dword");
  endtask

  initial begin
    logic [31:0] value;
    inj_t tlp;
    string name;
    string test_name;
    logic [31:0] status_before;
    logic [31:0] count_before;
    logic [7:0] line[NUM_PORTS];

    passed = 0;
    failed = 0;
    cycle = 0;
    backpressure_pct = 30;
    if ($value$plusargs("backpressure=%d", backpressure_pct)) begin
    end
    test_name = "registers";
    if ($value$plusargs("test=%s", test_name)) begin
    end
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_data = '0;
    req_link_gen = '0;
    rx_err_valid = '0;
    tx_err_valid = '0;
    rx_err = '0;
    tx_err = '0;
    link_up = '0;
    for (int p = 0; p < NUM_PORTS; p++) link_up[p] = (p != 4);
    up_bus  = 8'h00;
    up_dev  = 5'h00;
    sec_bus = 8'h00;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Capture bus and device at the upstream port
    $display("step: bus capture");
    up_bus = 8'h05;
    up_dev = 5'h03;
    write_reg(0, 12'h018, 4'hF, 32'h0009_0705);
    sec_bus = 8'h07;
    check("o_func_id[0]", 64'(func_id[0]), 64'(16'h0518));
    check("o_func_id[3]", 64'(func_id[3]), 64'(16'h0710));
    check("o_cfg[0].sec_bus", 64'(cfg[0].sec_bus), 8'h07);
    check("o_cfg[0].sub_bus", 64'(cfg[0].sub_bus), 8'h09);
    expect_reg(0, 12'h018, 32'h0009_0705, "bus numbers");

    if (test_name == "messages") begin
      run_messages();
      repeat (20) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        check($sformatf("no stray TLP at port %0d", p), 64'(seen[p].size()), 0);
      end
      check("no stray message", 64'(seen_msg.size()), 0);
      check("no MSI", 64'(seen_msi.size()), 0);
      $finish;
      wait (0);
    end
    if (test_name == "ur_stamp") begin
      run_ur_stamp();
      repeat (20) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        check($sformatf("no stray TLP at port %0d", p), 64'(seen[p].size()), 0);
      end
      $finish;
      wait (0);
    end
    if (test_name != "registers") $fatal(1, "unknown test %s", test_name);

    // Reset values at both ends of the port range
    $display("step: reset values");
    test_reset_values(0);
    test_reset_values(NUM_PORTS - 1);
    expect_reg(4, 12'h050, 32'h0045_0000, "link down status");

    // Unsupported requests
    $display("step: unsupported configuration requests");
    cfg_access(0, 0, up_bus, up_dev, 3'd1, 12'h000, 4'hF, 0, port_id(0), CPL_UR, value);
    cfg_access(0, 1, sec_bus, 5'(NUM_PORTS - 1), 0, 12'h000, 4'hF, 0, port_id(0), CPL_UR, value);
    cfg_access(1, 1, sec_bus, 5'd0, 3'd2, 12'h018, 4'hF, 32'h1234, port_id(0), CPL_UR, value);
    cfg_access(0, 1, 8'h08, 5'd0, 0, 12'h000, 4'hF, 0, port_id(0), CPL_UR, value);
    expect_reg(1, 12'h018, 32'h0, "bus numbers after UR write");
    cfg_stamp_stream();

    // Byte enables and read-only fields
    $display("step: byte enables");
    write_reg(2, 12'h018, 4'b0010, 32'hAABB_CCDD);
    expect_reg(2, 12'h018, 32'h0000_CC00, "byte enable 1");
    write_reg(2, 12'h000, 4'hF, 32'h1111_2222);
    expect_reg(2, 12'h000, 32'h0032_FFFE, "read-only ID");
    write_reg(2, 12'h020, 4'hF, 32'h2340_1230);
    expect_reg(2, 12'h020, 32'h2340_1230, "memory window");
    check("o_cfg[2].mem_base", 64'(cfg[2].mem_base), 12'h123);
    check("o_cfg[2].mem_limit", 64'(cfg[2].mem_limit), 12'h234);
    write_reg(2, 12'h024, 4'hF, 32'hFFFF_FFFF);
    write_reg(2, 12'h028, 4'hF, 32'h0000_0012);
    write_reg(2, 12'h02C, 4'b1100, 32'h0034_0000);
    expect_reg(2, 12'h024, 32'hFFF1_FFF1, "prefetchable window");
    expect_reg(2, 12'h02C, 32'h0034_0000, "prefetchable limit upper");
    check("o_cfg[2].pf_base", 64'(cfg[2].pf_base), 44'h000_0001_2FFF);
    check("o_cfg[2].pf_limit", 64'(cfg[2].pf_limit), 44'h003_4000_0FFF);

    // Command and device control fields
    $display("step: command and device control");
    write_reg(3, 12'h004, 4'hF, 32'hFFFF_FFFF);
    expect_reg(3, 12'h004, 32'h0010_0146, "command");
    check("o_cfg[3].mem_en", 64'(cfg[3].mem_en), 1);
    check("o_cfg[3].bus_master", 64'(cfg[3].bus_master), 1);
    write_reg(3, 12'h048, 4'b0001, 32'h0000_0040);
    check("o_cfg[3].mps 512", 64'(cfg[3].mps), 64'(MPS_512));
    check("o_cfg[3].ro_en cleared", 64'(cfg[3].ro_en), 0);
    write_reg(3, 12'h048, 4'b0001, 32'h0000_0070);
    check("o_cfg[3].mps unchanged", 64'(cfg[3].mps), 64'(MPS_512));
    expect_reg(3, 12'h048, 32'h0000_2850, "device control after bad MPS");
    write_reg(3, 12'h068, 4'hF, 32'hFFFF_FFFF);
    expect_reg(3, 12'h068, 32'h0000_0300, "device control 2");
    check("o_cfg[3].ido_req_en", 64'(cfg[3].ido_req_en), 1);
    check("o_cfg[3].ido_cpl_en", 64'(cfg[3].ido_cpl_en), 1);

    // Virtual channels and weights
    $display("step: VC map and weights");
    write_reg(3, 12'h120, 4'h1, 32'h0000_00F1);
    expect_reg(3, 12'h114, 32'h8000_000F, "VC0 map, TCs on disabled VC1");
    check("o_cfg[3].vc1_tc_map with VC1 disabled", 64'(cfg[3].vc1_tc_map), 8'hF0);
    check("o_cfg[3].vc1_en disabled", 64'(cfg[3].vc1_en), 0);
    write_reg(3, 12'h120, 4'h8, 32'h8000_0000);
    expect_reg(3, 12'h120, 32'h8100_00F0, "VC1 control");
    expect_reg(3, 12'h114, 32'h8000_000F, "VC0 map, VC1 enabled");
    check("o_cfg[3].vc1_tc_map", 64'(cfg[3].vc1_tc_map), 8'hF0);
    check("o_cfg[3].vc1_en", 64'(cfg[3].vc1_en), 1);
    write_reg(3, 12'h14C, 4'hF, 32'hFFFF_F7F5);
    expect_reg(3, 12'h14C, 32'h0000_0705, "VC weights");
    check("o_cfg[3].vc0_weight", 64'(cfg[3].vc0_weight), 5);
    check("o_cfg[3].vc1_weight", 64'(cfg[3].vc1_weight), 7);

    // Downstream-only controls
    $display("step: port control");
    write_reg(0, 12'h148, 4'hF, 32'h7);
    expect_reg(0, 12'h148, 32'h0, "port control at port 0");
    write_reg(3, 12'h148, 4'hF, 32'hF);
    expect_reg(3, 12'h148, 32'h7, "port control");
    check("o_cfg[3].p2p_req_redirect", 64'(cfg[3].p2p_req_redirect), 1);
    check("o_cfg[3].p2p_cpl_redirect", 64'(cfg[3].p2p_cpl_redirect), 1);
    check("o_cfg[3].src_valid_en", 64'(cfg[3].src_valid_en), 1);

    // UR completion for a request received at a downstream port
    $display("step: UR completion synthesis");
    error_event(0, 3, EV_UR_NP, mrd_header(16'h0900, 10'h2A5, 3'd6, 2'b01), 3);
    expect_ur_cpl(3, 3, 16'h0900, 10'h2A5, 3'd6, 2'b01, port_id(3), 1'b1);
    check("UR credit returned", 64'(ur_done_count[3]), 1);
    expect_reg(3, 12'h150, 32'h2, "status after UR");
    expect_reg(3, 12'h160, 32'h11, "log status");
    expect_reg(3, 12'h164, mrd_header(16'h0900, 10'h2A5, 3'd6, 2'b01) >> 0, "log DW0");
    expect_reg(3, 12'h168, 32'(mrd_header(16'h0900, 10'h2A5, 3'd6, 2'b01) >> 32), "log DW1");
    expect_reg(3, 12'h16C, 32'hC000_0000, "log DW2");

    // Source validation: a write sets status only, a read is also completed
    error_event(0, 5, EV_SRC_VALID, mwr_header(16'h0A00), 5);
    expect_no_inj(5, 20, "no completion for a posted source-validation failure");
    error_event(0, 5, EV_SRC_VALID, mrd_header(16'h0A00, 10'h011, 3'd0, 2'b00), 5);
    expect_ur_cpl(5, 5, 16'h0A00, 10'h011, 3'd0, 2'b00, port_id(5), 1'b0);
    expect_reg(5, 12'h150, 32'h20, "status after source validation");
    expect_reg(5, 12'h164, 32'(mwr_header(16'h0A00)), "first header kept");

    // Queue depth: a burst of UR events against a stalled injection port
    $display("step: UR burst");
    backpressure_pct = 100;
    @(negedge clk);
    for (int n = 0; n < UR_QUEUE_DEPTH; n++) begin
      rx_err_valid[6/PPL][6%PPL] = 1'b1;
      rx_err[6/PPL][6%PPL] = '{
          kind: EV_UR_NP,
          src_port: PORT_W'(6),
          link_gen: LINK_GEN_W'(link_downs[6]),
          hdr: mrd_header(16'h0B00, 10'(n), 3'd0, 2'b00)
      };
      @(negedge clk);
    end
    rx_err_valid[6/PPL][6%PPL] = 1'b0;
    repeat (20) @(posedge clk);
    backpressure_pct = 30;
    for (int n = 0; n < UR_QUEUE_DEPTH; n++) begin
      expect_ur_cpl(6, 6, 16'h0B00, 10'(n), 3'd0, 2'b00, port_id(6), 1'b0);
    end
    check("UR credits returned", 64'(ur_done_count[6]), UR_QUEUE_DEPTH);

    // UR completions queued at a link-down are dropped, one a cycle, behind
    // the one already offered for injection
    $display("step: UR completions at a link-down");
    begin
      int done_before;
      int drop_cycles;
      backpressure_pct = 100;
      @(negedge clk);
      for (int n = 0; n < UR_QUEUE_DEPTH; n++) begin
        rx_err_valid[6/PPL][6%PPL] = 1'b1;
        rx_err[6/PPL][6%PPL] = '{
            kind: EV_UR_NP,
            src_port: PORT_W'(6),
            link_gen: LINK_GEN_W'(link_downs[6]),
            hdr: mrd_header(16'h0B00, 10'(10'h40 + n), 3'd0, 2'b00)
        };
        @(negedge clk);
      end
      rx_err_valid[6/PPL][6%PPL] = 1'b0;
      repeat (5) @(posedge clk);
      done_before = ur_done_count[6];
      set_link(6, 0);
      set_link(6, 1);
      repeat (20) @(posedge clk);
      check("UR completions kept behind the offered one", 64'(ur_done_count[6] - done_before), 0);
      backpressure_pct = 0;
      expect_ur_cpl(6, 6, 16'h0B00, 10'h40, 3'd0, 2'b00, port_id(6), 1'b0, link_downs[6] - 1);
      drop_cycles = 0;
      while (ur_done_count[6] - done_before < UR_QUEUE_DEPTH && drop_cycles < 100) begin
        @(posedge clk);
        drop_cycles++;
      end
      check("stale UR completions dropped one a cycle after the offered one",
            64'(drop_cycles <= UR_QUEUE_DEPTH + 2), 1);
      expect_no_inj(6, 50, "no stale UR completion injected");
      check("every stale UR completion done", 64'(ur_done_count[6] - done_before),
            UR_QUEUE_DEPTH);

      // A request of the new link is answered with the new stamp
      error_event(0, 6, EV_UR_NP, mrd_header(16'h0B00, 10'h50, 3'd0, 2'b00), 6);
      expect_ur_cpl(6, 6, 16'h0B00, 10'h50, 3'd0, 2'b00, port_id(6), 1'b0);

      // Requests routed while the link is down are dropped at once
      backpressure_pct = 100;
      done_before = ur_done_count[6];
      set_link(6, 0);
      @(negedge clk);
      for (int n = 0; n < UR_QUEUE_DEPTH; n++) begin
        rx_err_valid[6/PPL][6%PPL] = 1'b1;
        rx_err[6/PPL][6%PPL] = '{
            kind: EV_UR_NP,
            src_port: PORT_W'(6),
            link_gen: LINK_GEN_W'(link_downs[6] - 1),
            hdr: mrd_header(16'h0B00, 10'(10'h60 + n), 3'd0, 2'b00)
        };
        @(negedge clk);
      end
      rx_err_valid[6/PPL][6%PPL] = 1'b0;
      repeat (3) @(posedge clk);
      check("UR completions of a down link dropped", 64'(ur_done_count[6] - done_before),
            UR_QUEUE_DEPTH);
      set_link(6, 1);
      backpressure_pct = 30;
      expect_no_inj(6, 50, "no UR completion of a down link injected");
    end

    // Counters and clear
    $display("step: counters");
    error_event(0, 1, EV_POISONED, mwr_header(16'h0C00), 1);
    error_event(0, 1, EV_POISONED, mwr_header(16'h0C00), 1);
    error_event(0, 1, EV_MALFORMED, mwr_header(16'h0C00), 1);
    expect_reg(1, 12'h174, 32'h0002_0003, "counters");
    write_reg(1, 12'h174, 4'b0011, 32'h0);
    expect_reg(1, 12'h174, 32'h0002_0000, "event count cleared");
    expect_reg(1, 12'h150, 32'h09, "status poisoned and malformed");
    write_reg(1, 12'h150, 4'hF, 32'h08);
    expect_reg(1, 12'h150, 32'h01, "status after RW1C");
    write_reg(1, 12'h160, 4'hF, 32'h1);
    expect_reg(1, 12'h160, 32'h30, "log rearmed, kind kept");
    error_event(1, 1, EV_EGRESS_MPS, mwr_header(16'h0D00), 1);
    expect_reg(1, 12'h160, 32'h41, "log of transmit event");
    expect_reg(1, 12'h168, 32'h0D00_00FF, "log DW1 of transmit event");

    // Containment by software, drain completions and release
    $display("step: containment");
    write_reg(2, 12'h158, 4'h8, 32'h8000_0000);
    expect_reg(2, 12'h15C, 32'h1, "contained");
    check("o_cfg[2].contained", 64'(cfg[2].contained), 1);
    error_event(1, 2, EV_CONTAIN_NP, mrd_header(16'h0E00, 10'h3FF, 3'd4, 2'b10), 7, link_downs[7]);
    expect_ur_cpl(2, 7, 16'h0E00, 10'h3FF, 3'd4, 2'b10, port_id(2), 1'b0);
    expect_reg(2, 12'h150, 32'h40, "status after drain");
    drain_stamps();
    write_reg(2, 12'h15C, 4'hF, 32'h1);
    expect_reg(2, 12'h15C, 32'h0, "released");
    check("o_cfg[2].contained released", 64'(cfg[2].contained), 0);

    // Containment by an enabled event kind, never at port 0
    write_reg(4, 12'h158, 4'hF, 32'h0000_0001);
    error_event(0, 4, EV_UNROUTED_P, mwr_header(16'h0F00), 4);
    expect_reg(4, 12'h15C, 32'h0, "not contained by a disabled kind");
    error_event(0, 4, EV_MALFORMED, mwr_header(16'h0F00), 4);
    expect_reg(4, 12'h15C, 32'h1, "contained by an enabled kind");
    write_reg(4, 12'h15C, 4'hF, 32'h1);
    write_reg(0, 12'h158, 4'hF, 32'h8000_003F);
    expect_reg(0, 12'h15C, 32'h0, "port 0 not contained");
    expect_reg(0, 12'h158, 32'h0, "port 0 trigger enables");

    // A malformed TLP without a credit class contains a downstream port
    $display("step: fatal event");
    write_reg(2, 12'h150, 4'hF, 32'h1FF);
    write_reg(2, 12'h160, 4'hF, 32'h1);
    write_reg(2, 12'h174, 4'hF, 32'h0);
    error_event(0, 2, EV_FATAL, mwr_header(16'h0E80), 2);
    expect_reg(2, 12'h15C, 32'h1, "contained by a fatal event");
    check("o_cfg[2].contained by a fatal event", 64'(cfg[2].contained), 1);
    expect_reg(2, 12'h150, 32'h100, "fatal status bit");
    expect_reg(2, 12'h160, 32'h81, "log status of fatal event");
    expect_reg(2, 12'h164, 32'(mwr_header(16'h0E80)), "log DW0 of fatal event");
    expect_reg(2, 12'h174, 32'h0000_0001, "fatal event counted");
    write_reg(2, 12'h150, 4'h1, 32'h1FF);
    expect_reg(2, 12'h150, 32'h100, "fatal bit needs byte 1");
    write_reg(2, 12'h150, 4'h2, 32'h100);
    expect_reg(2, 12'h150, 32'h0, "fatal bit cleared");
    write_reg(2, 12'h15C, 4'hF, 32'h1);
    write_reg(2, 12'h160, 4'hF, 32'h1);
    expect_reg(2, 12'h15C, 32'h0, "released after a fatal event");
    error_event(0, 0, EV_FATAL, mwr_header(16'h0E81), 0);
    expect_reg(0, 12'h15C, 32'h0, "port 0 not contained by a fatal event");
    expect_reg(0, 12'h150, 32'h100, "fatal status at port 0");
    write_reg(0, 12'h154, 4'hF, 32'hFFFF_FFFF);
    expect_reg(0, 12'h154, 32'h17F, "mask holds kinds 0 to 6 and 8");
    write_reg(0, 12'h154, 4'hF, 32'h0);
    write_reg(0, 12'h150, 4'hF, 32'h1FF);
    expect_reg(0, 12'h150, 32'h0, "port 0 status cleared");
    expect_reg(0, 12'h174, 32'h0000_0001, "port 0 fatal event counted");

    // Messages are not errors
    read_reg(1, 12'h150, status_before);
    read_reg(1, 12'h174, count_before);
    send_msg(1, MRT_LOCAL, 8'h20);
    send_msg(1, MRT_LOCAL, 8'h24);
    expect_reg(1, 12'h150, status_before, "messages set no status");
    expect_reg(1, 12'h174, count_before, "messages not counted");
    repeat (40) @(posedge clk);
    check("one INTx assert and deassert", 64'(seen_msg.size()), 2);
    seen_msg.delete();

    // A TC mapped to a disabled VC1, completed on VC0
    $display("step: TC mapped to a disabled VC");
    write_reg(5, 12'h120, 4'hF, 32'h0000_00C0);
    expect_reg(5, 12'h114, 32'h8000_003F, "VC0 map without TC6 and TC7");
    expect_reg(5, 12'h120, 32'h0100_00C0, "VC1 map with VC1 disabled");
    check("o_cfg[5].vc1_tc_map", 64'(cfg[5].vc1_tc_map), 8'hC0);
    check("o_cfg[5].vc1_en", 64'(cfg[5].vc1_en), 0);
    error_event(0, 5, EV_UR_NP, mrd_header(16'h0A10, 10'h0C7, 3'd7, 2'b00), 5);
    expect_ur_cpl(5, 5, 16'h0A10, 10'h0C7, 3'd7, 2'b00, port_id(5), 1'b0);
    write_reg(5, 12'h120, 4'h8, 32'h8000_0000);
    error_event(0, 5, EV_UR_NP, mrd_header(16'h0A10, 10'h0C8, 3'd7, 2'b00), 5);
    expect_ur_cpl(5, 5, 16'h0A10, 10'h0C8, 3'd7, 2'b00, port_id(5), 1'b1);
    write_reg(5, 12'h120, 4'hF, 32'h0);
    write_reg(5, 12'h150, 4'hF, 32'h1FF);

    // MSI on the rise of the interrupt condition
    $display("step: MSI");
    for (int p = 0; p < NUM_PORTS; p++) write_reg(p, 12'h150, 4'hF, 32'h7F);
    expect_reg(0, 12'h188, 32'h0, "interrupt status clear");
    write_reg(0, 12'h17C, 4'hF, 32'hFEE0_0003);
    write_reg(0, 12'h184, 4'hF, 32'h0000_4321);
    write_reg(0, 12'h178, 4'hF, 32'h1);
    expect_reg(0, 12'h17C, 32'hFEE0_0000, "MSI address low");
    expect_reg(3, 12'h178, 32'h0, "MSI control at port 3");
    error_event(0, 7, EV_MALFORMED, mwr_header(16'h1000), 7);
    expect_no_msi(20, "no MSI without bus master");
    write_reg(0, 12'h004, 4'h1, 32'h4);
    wait_msi(tlp);
    check("MSI class", 64'(tlp.cls), 64'(CLS_P));
    check("MSI dw_cnt", 64'(tlp.dw_cnt), 5);
    check("MSI DW0", 64'(tlp.data[31:0]), 64'(32'h4000_0001));
    check("MSI DW1", 64'(tlp.data[63:32]), 64'({port_id(0), 16'h000F}));
    check("MSI DW2", 64'(tlp.data[95:64]), 64'(32'hFEE0_0000));
    check("MSI data", 64'(tlp.data[159:128]), 64'(32'h0000_4321));
    expect_reg(0, 12'h188, 32'h80, "interrupt status port 7");
    error_event(0, 6, EV_MALFORMED, mwr_header(16'h1000), 6);
    expect_no_msi(20, "no MSI while the condition stays true");
    write_reg(0, 12'h154, 4'hF, 32'h7F);
    write_reg(6, 12'h150, 4'hF, 32'h7F);
    write_reg(7, 12'h150, 4'hF, 32'h7F);
    expect_reg(0, 12'h188, 32'h0, "interrupt status after clear");
    write_reg(0, 12'h180, 4'hF, 32'h0000_0001);
    error_event(1, 5, EV_EGRESS_MPS, mwr_header(16'h1000), 5);
    wait_msi(tlp);
    check("MSI 64-bit DW0", 64'(tlp.data[31:0]), 64'(32'h6000_0001));
    check("MSI 64-bit DW2", 64'(tlp.data[95:64]), 64'(32'h0000_0001));
    check("MSI 64-bit DW3", 64'(tlp.data[127:96]), 64'(32'hFEE0_0000));
    write_reg(5, 12'h150, 4'hF, 32'h7F);
    error_event(0, 0, EV_MALFORMED, mwr_header(16'h1000), 0);
    expect_no_msi(20, "no MSI for a masked status bit");
    expect_reg(0, 12'h188, 32'h0, "interrupt status with port 0 masked");
    write_reg(0, 12'h154, 4'hF, 32'h7E);
    wait_msi(tlp);
    check("MSI on unmask", 64'(tlp.data[159:128]), 64'(32'h0000_4321));
    expect_reg(0, 12'h188, 32'h1, "interrupt status port 0");

    // Back-to-back requests under heavy backpressure keep their order
    $display("step: request stream");
    backpressure_pct = 80;
    for (int p = 0; p < NUM_PORTS; p++) line[p] = '0;
    for (int n = 0; n < 16; n++) begin
      write_reg(1 + n % (NUM_PORTS - 1), 12'h03C, 4'h1, 32'(n));
      line[1+n%(NUM_PORTS-1)] = 8'(n);
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      name = $sformatf("interrupt line %0d", p);
      expect_reg(p, 12'h03C, 32'(line[p]), name);
    end
    backpressure_pct = 30;

    // One request a cycle while port 0 takes every completion
    $display("step: back-to-back requests");
    backpressure_pct = 0;
    repeat (4) @(posedge clk);
    begin
      int first_accept;
      int last_accept;
      int accepted;
      accepted = 0;
      first_accept = 0;
      last_accept = 0;
      @(posedge clk);
      req_valid <= 1'b1;
      req_data  <= cfg_request(0, 1, sec_bus, 5'd0, 0, 12'h000, 4'hF, 0, 10'h100);
      while (accepted < 16) begin
        @(posedge clk);
        if (req_ready) begin
          if (accepted == 0) first_accept = cycle;
          last_accept = cycle;
          accepted++;
          req_data <= cfg_request(
              0,
              1,
              sec_bus,
              5'(accepted % (NUM_PORTS - 1)),
              0,
              12'h000,
              4'hF,
              0,
              10'(10'h100 + accepted)
          );
        end
      end
      req_valid <= 1'b0;
      check("16 requests in 16 cycles", 64'(last_accept - first_accept + 1), 16);
      for (int n = 0; n < 16; n++) begin
        wait_inj(0, tlp);
        check("back-to-back completer", 64'(tlp.data[63:48]), 64'(port_id(1 + n % (NUM_PORTS - 1)
              )));
        check("back-to-back tag", 64'(tlp.data[79:72]), 64'(8'(n)));
        check("back-to-back data", 64'(tlp.data[159:128]), 64'(32'h0032_FFFE));
      end
    end
    backpressure_pct = 30;

    // Reset with completions queued and a request in flight
    $display("step: reset in traffic");
    repeat (20) @(posedge clk);
    ur_done_before_reset = ur_done_count[6];
    write_reg(5, 12'h158, 4'h8, 32'h8000_0000);
    write_reg(3, 12'h020, 4'hF, 32'h5550_4440);
    backpressure_pct = 100;
    @(negedge clk);
    rx_err_valid[6/PPL][6%PPL] = 1'b1;
    rx_err[6/PPL][6%PPL] = '{
        kind: EV_UR_NP,
        src_port: PORT_W'(6),
        link_gen: LINK_GEN_W'(link_downs[6]),
        hdr: mrd_header(16'h0B00, 10'h155, 3'd0, 2'b00)
    };
    @(negedge clk);
    rx_err_valid[6/PPL][6%PPL] = 1'b0;
    @(posedge clk);
    req_valid <= 1'b1;
    req_data  <= cfg_request(1, 1, sec_bus, 5'd2, 0, 12'h148, 4'hF, 32'h7, 10'h001);
    @(posedge clk);
    rst_n <= 1'b0;
    req_valid <= 1'b0;
    repeat (4) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) seen[p].delete();
    for (int p = 0; p < NUM_PORTS; p++) link_downs[p] = 0;
    seen_msi.delete();
    up_bus = 8'h00;
    up_dev = 5'h00;
    sec_bus = 8'h00;
    backpressure_pct = 30;

    // Present a request in the first cycle after reset
    rst_n <= 1'b1;
    req_valid <= 1'b1;
    req_data <= cfg_request(0, 0, 8'h00, 5'h00, 0, 12'h018, 4'hF, 32'h0, 10'h2C3);
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
    wait_inj(0, tlp);
    check("first request after reset DW1", 64'(tlp.data[63:32]), 64'({16'h0000, CPL_SC, 1'b0, 12'd4
          }));
    check("first request after reset data", 64'(tlp.data[159:128]), 0);
    check("o_cfg[5].contained after reset", 64'(cfg[5].contained), 0);
    check("o_cfg[3].mem_base after reset", 64'(cfg[3].mem_base), 12'hFFF);
    expect_reg(5, 12'h15C, 32'h0, "contained after reset");
    expect_reg(3, 12'h020, 32'h0000_FFF0, "memory window after reset");
    expect_reg(3, 12'h148, 32'h0, "port control after reset");
    expect_reg(3, 12'h14C, 32'h0, "weights after reset");
    expect_reg(6, 12'h150, 32'h0, "status after reset");
    expect_reg(1, 12'h174, 32'h0, "counters after reset");
    expect_reg(0, 12'h178, 32'h0, "MSI control after reset");
    expect_reg(0, 12'h004, 32'h0010_0000, "command after reset");
    expect_no_inj(6, 50, "queued UR completion dropped by reset");
    check("UR credit not returned after reset", 64'(ur_done_count[6]),
          64'(ur_done_before_reset));

    repeat (20) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check($sformatf("no stray TLP at port %0d", p), 64'(seen[p].size()), 0);
    end
    check("no stray MSI", 64'(seen_msi.size()), 0);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
