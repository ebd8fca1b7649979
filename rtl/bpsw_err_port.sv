// Error state of one port

module bpsw_err_port
  import bpsw_pkg::*;
  import bpsw_cfg_pkg::*;
#(
    parameter int PORT_ID = 1,
    parameter int DRAIN_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error events
    input logic    i_rx_valid,
    input err_ev_t i_rx_ev,
    input logic    i_tx_valid,
    input err_ev_t i_tx_ev,

    // Register access addressed to this port
    input  logic                   i_reg_valid,
    input  logic                   i_reg_write,
    input  logic [VSEC_ADDR_W-1:0] i_reg_addr,
    input  logic [            3:0] i_reg_be,
    input  logic [           31:0] i_reg_wdata,
    output logic [           31:0] o_reg_rdata,

    // Completion fields
    input logic [15:0] i_func_id,
    input logic [MAX_PORTS-1:0][NUM_TCS-1:0] i_vc1_map,

    // UR completions for requests received here
    output logic o_ur_valid,
    output inj_t o_ur_inj,
    input  logic i_ur_ready,
    output logic o_ur_done,

    // UR completions for requests sent to this port while contained
    output logic o_drain_valid,
    output inj_t o_drain_inj,
    input  logic i_drain_ready,
    output logic o_drain_room,

    output logic o_contained,
    output logic o_irq,

    // INTx wires on the upstream port's lines, and PME_TO_Ack gather state
    input  logic                i_link_up,
    output logic [NUM_INTX-1:0] o_intx,
    input  logic                i_pme_open,
    input  logic                i_pme_clear,
    output logic                o_pme_acked,
    output logic                o_pme_member
);

  localparam bit UPSTREAM = (PORT_ID == 0);
  localparam int UR_COUNT_W = $clog2(UR_QUEUE_DEPTH + 1);
  localparam int DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);

  typedef struct packed {
    logic [PORT_W-1:0] src_port;
    logic [LINK_GEN_W-1:0] gen;
    cpl_info_t info;
  } drain_entry_t;

  typedef struct packed {
    logic [LINK_GEN_W-1:0] gen;
    cpl_info_t info;
  } ur_entry_t;

  // UR completion to a requester port, with the requester's link stamp
  function automatic inj_t stamped_ur(logic [PORT_W-1:0] dst_port, logic [LINK_GEN_W-1:0] gen,
                                      cpl_info_t info);
    inj_t inj;
    inj.dst_port = dst_port;
    inj.dst_vc = tc_vc(i_vc1_map[dst_port], info.tc);
    inj.cls = CLS_CPL;
    inj.dw_cnt = DW_CNT_NO_DATA;
    inj.data = {128'h0, cpl_hdr(info, i_func_id, CPL_UR, 1'b0)};
    inj.data[STAMP_VALID_BIT] = 1'b1;
    inj.data[STAMP_GEN_LSB+:LINK_GEN_W] = gen;
    return inj;
  endfunction

  localparam int UR_W = $bits(ur_entry_t);
  localparam int DRAIN_W = $bits(drain_entry_t);

  logic alive_r;
  logic [STATUS_W-1:0] status_r;
  logic [STATUS_W-1:0] mask_r;
  logic [TRIGGER_KINDS-1:0] trigger_en_r;
  logic contained_r;
  logic log_valid_r;
  logic [LOG_KIND_W-1:0] log_kind_r;
  logic [HDR_W-1:0] log_hdr_r;
  logic [COUNT_W-1:0] event_count_r;
  logic [COUNT_W-1:0] poisoned_count_r;

  logic reg_write;
  logic [STATUS_W-1:0] clear_bits;
  logic [STATUS_W-1:0] mask_merged;
  logic rx_error;
  logic rx_msg;
  logic rx_fatal;
  logic [STATUS_W-1:0] rx_bit;
  logic [STATUS_W-1:0] tx_bit;
  logic [STATUS_W-1:0] set_bits;
  logic any_event;
  logic log_clear;
  logic log_open;
  logic trigger_sw;
  logic trigger_event;
  logic [1:0] event_inc;
  logic [1:0] poisoned_inc;

  logic ur_push;
  logic ur_pop;
  logic ur_full;
  logic ur_queued;
  logic [UR_COUNT_W-1:0] ur_count;
  logic [UR_W-1:0] ur_head_bits;
  ur_entry_t ur_new;
  ur_entry_t ur_head;

  logic drain_push;
  logic drain_full;
  logic [DRAIN_COUNT_W-1:0] drain_count;
  logic [DRAIN_W-1:0] drain_head_bits;
  drain_entry_t drain_head;
  drain_entry_t drain_new;

  // Decode register writes
  assign reg_write = i_reg_valid && i_reg_write;
  assign clear_bits = {i_reg_be[1] ? i_reg_wdata[8] : 1'b0,
                       i_reg_be[0] ? i_reg_wdata[7:0] : 8'h00} & STATUS_BITS;

  // Decode events, where a terminated message is no error
  assign rx_msg = i_rx_valid && i_rx_ev.kind == EV_MSG;
  assign rx_error = i_rx_valid && !rx_msg;
  assign rx_fatal = i_rx_valid && i_rx_ev.kind == EV_FATAL;
  assign rx_bit = rx_error ? STATUS_W'(1) << i_rx_ev.kind : '0;
  assign tx_bit = i_tx_valid ? STATUS_W'(1) << i_tx_ev.kind : '0;
  assign set_bits = rx_bit | tx_bit;
  assign any_event = rx_error || i_tx_valid;

  // Update status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      if (reg_write && i_reg_addr == VA_ERR_STATUS) begin
        status_r <= (status_r & ~clear_bits) | set_bits;
      end else begin
        status_r <= status_r | set_bits;
      end
    end
  end

  // Update mask and trigger enables
  assign mask_merged = STATUS_W'(merge_bytes(32'(mask_r), i_reg_wdata, i_reg_be)) & STATUS_BITS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
      trigger_en_r <= '0;
    end else if (reg_write) begin
      if (i_reg_addr == VA_ERR_MASK) mask_r <= mask_merged;
      if (i_reg_addr == VA_CONTAIN_CTRL && !UPSTREAM && i_reg_be[0]) begin
        trigger_en_r <= i_reg_wdata[TRIGGER_KINDS-1:0];
      end
    end
  end

  // Contain on software request or on an enabled event
  assign trigger_sw = reg_write && i_reg_addr == VA_CONTAIN_CTRL && i_reg_be[3] && i_reg_wdata[31];
  assign trigger_event = |(set_bits[TRIGGER_KINDS-1:0] & trigger_en_r) || rx_fatal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      contained_r <= 1'b0;
    end else if (!UPSTREAM) begin
      if (trigger_sw || trigger_event) begin
        contained_r <= 1'b1;
      end else if (reg_write && i_reg_addr == VA_CONTAIN_STATUS && clear_bits[0]) begin
        contained_r <= 1'b0;
      end
    end
  end

  // Log the first header, including an event in the cycle of the clear
  assign log_clear = reg_write && i_reg_addr == VA_LOG_STATUS && clear_bits[0];
  assign log_open  = !log_valid_r || log_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_kind_r  <= '0;
      log_hdr_r   <= '0;
    end else if (log_open && any_event) begin
      log_valid_r <= 1'b1;
      log_kind_r  <= rx_error ? i_rx_ev.kind : i_tx_ev.kind;
      log_hdr_r   <= rx_error ? i_rx_ev.hdr : i_tx_ev.hdr;
    end else if (log_clear) begin
      log_valid_r <= 1'b0;
    end
  end

  // Count events, saturating
  assign event_inc = 2'(rx_error) + 2'(i_tx_valid);
  assign poisoned_inc = 2'(i_rx_valid && i_rx_ev.kind == EV_POISONED) +
      2'(i_tx_valid && i_tx_ev.kind == EV_POISONED);

  function automatic logic [COUNT_W-1:0] count_step(logic [COUNT_W-1:0] count, logic [1:0] inc,
                                                    logic clear);
    logic [COUNT_W:0] sum;
    sum = (clear ? '0 : {1'b0, count}) + (COUNT_W + 1)'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_count_r <= '0;
      poisoned_count_r <= '0;
    end else begin
      event_count_r <= count_step(
          event_count_r, event_inc, reg_write && i_reg_addr == VA_COUNTERS && (|i_reg_be[1:0])
      );
      poisoned_count_r <= count_step(
          poisoned_count_r, poisoned_inc, reg_write && i_reg_addr == VA_COUNTERS && (|i_reg_be[3:2])
      );
    end
  end

  // Read registers
  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_addr)
      VA_ERR_STATUS: o_reg_rdata[STATUS_W-1:0] = status_r;
      VA_ERR_MASK: o_reg_rdata[STATUS_W-1:0] = mask_r;
      VA_CONTAIN_CTRL: o_reg_rdata[TRIGGER_KINDS-1:0] = trigger_en_r;
      VA_CONTAIN_STATUS: o_reg_rdata[0] = contained_r;
      VA_LOG_STATUS: begin
        o_reg_rdata[0]   = log_valid_r;
        o_reg_rdata[7:4] = log_kind_r;
      end
      VA_LOG_DW0: o_reg_rdata = log_hdr_r[31:0];
      VA_LOG_DW0 + 5'd1: o_reg_rdata = log_hdr_r[63:32];
      VA_LOG_DW0 + 5'd2: o_reg_rdata = log_hdr_r[95:64];
      VA_LOG_DW3: o_reg_rdata = log_hdr_r[127:96];
      VA_COUNTERS: o_reg_rdata = {poisoned_count_r, event_count_r};
      default: o_reg_rdata = '0;
    endcase
  end

  // Write data bits that no field of this port holds
  logic unused_wdata;
  assign unused_wdata = ^i_reg_wdata[30:STATUS_W];

  assign o_contained = contained_r;
  assign o_irq = |(status_r & ~mask_r);

  // Count link-downs, as the port's rx and tx do, a cycle later than they do
  logic link_r;
  logic [LINK_GEN_W-1:0] link_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
      link_gen_r <= '0;
    end else begin
      link_r <= i_link_up;
      if (link_r && !i_link_up) link_gen_r <= link_gen_r + 1'b1;
    end
  end

  // Queue UR completions for requests received here
  assign ur_push = i_rx_valid && (i_rx_ev.kind == EV_UR_NP || (i_rx_ev.kind == EV_SRC_VALID &&
      hdr_is_np(
      i_rx_ev.hdr[30], i_rx_ev.hdr[28:24]
  )));
  assign ur_new.gen = i_rx_ev.link_gen;
  assign ur_new.info = cpl_info(
      i_rx_ev.hdr[23:19], i_rx_ev.hdr[13:12], i_rx_ev.hdr[63:48], i_rx_ev.hdr[47:40]
  );

  bpsw_cfg_fifo #(
      .WIDTH(UR_W),
      .DEPTH(UR_QUEUE_DEPTH)
  ) u_ur_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ur_push),
      .i_data (ur_new),
      .i_pop  (ur_pop),
      .o_valid(ur_queued),
      .o_data (ur_head_bits),
      .o_full (ur_full),
      .o_count(ur_count)
  );

  // Build the completion with its link stamp. A completion offered when the link
  // goes down is still injected, and its old stamp makes the port's tx drop it.
  always_comb begin
    ur_head  = ur_entry_t'(ur_head_bits);
    o_ur_inj = stamped_ur(PORT_W'(PORT_ID), ur_head.gen, ur_head.info);
  end

  // Drop UR completions whose requests came over a link that has since gone
  // down, one a cycle, so they never hold the port's NP credit past a
  // link-up. Every entry queued while the link is down counts as stale, and
  // stale entries leave ahead of later ones. An entry whose stamp is not the
  // current count is stale too, which catches a request that arrived just
  // before a short link-down and whose event comes after the link-up. The
  // event comes at least five cycles after the stamp, so the count here, a
  // cycle later than rx's, has always counted the link-downs before it. A
  // completion already offered to the arbiter stays offered until it is
  // taken, as the arbiter requires.
  logic ur_drop;
  logic ur_offered_r;
  logic [UR_COUNT_W-1:0] ur_stale_r;

  assign ur_drop = ur_queued && (!i_link_up || ur_stale_r != '0 || ur_head.gen != link_gen_r) &&
      !ur_offered_r;
  assign o_ur_valid = ur_queued && !ur_drop;
  assign ur_pop = ur_drop || (o_ur_valid && i_ur_ready);
  assign o_ur_done = ur_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ur_offered_r <= 1'b0;
      ur_stale_r   <= '0;
    end else begin
      ur_offered_r <= o_ur_valid && !i_ur_ready;
      if (!i_link_up) begin
        ur_stale_r <= ur_count + UR_COUNT_W'(ur_push) - UR_COUNT_W'(ur_pop);
      end else if (ur_pop && ur_stale_r != '0) begin
        ur_stale_r <= ur_stale_r - 1'b1;
      end
    end
  end

  // Queue UR completions for requests that reached this port while contained
  assign drain_push = i_tx_valid && i_tx_ev.kind == EV_CONTAIN_NP;
  assign drain_new.src_port = i_tx_ev.src_port;
  assign drain_new.gen = i_tx_ev.link_gen;
  assign drain_new.info = cpl_info(
      i_tx_ev.hdr[23:19], i_tx_ev.hdr[13:12], i_tx_ev.hdr[63:48], i_tx_ev.hdr[47:40]
  );

  bpsw_cfg_fifo #(
      .WIDTH(DRAIN_W),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (drain_push),
      .i_data (drain_new),
      .i_pop  (o_drain_valid && i_drain_ready),
      .o_valid(o_drain_valid),
      .o_data (drain_head_bits),
      .o_full (drain_full),
      .o_count(drain_count)
  );

  // Build the drain completion with the requester's link stamp. The requester's
  // tx drops it if that port's link has gone down since the request arrived.
  always_comb begin
    drain_head  = drain_entry_t'(drain_head_bits);
    o_drain_inj = stamped_ur(drain_head.src_port, drain_head.gen, drain_head.info);
  end

  // Take no drain event in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  assign o_drain_room = alive_r && !drain_full;

  // Track the port's INTx wires, cleared at link-down and while contained
  logic [NUM_INTX-1:0] intx_r;
  logic intx_msg;
  logic [1:0] intx_line;
  logic pme_msg;
  logic pme_acked_r;
  logic pme_member_r;

  assign intx_msg  = rx_msg && i_rx_ev.hdr[39:35] == MSG_CODE_INTX_HI;
  assign intx_line = i_rx_ev.hdr[33:32];
  assign pme_msg   = rx_msg && i_rx_ev.hdr[39:32] == MSG_CODE_PME_TO_ACK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up || contained_r) begin
      intx_r <= '0;
    end else if (intx_msg) begin
      intx_r[intx_line] <= !i_rx_ev.hdr[34];
    end
  end

  // Swizzle by the device number, as a PCI-to-PCI bridge maps its secondary pins
  for (genvar line = 0; line < NUM_INTX; line++) begin : g_swizzle
    if (UPSTREAM) begin : g_none
      logic unused_wire;
      assign unused_wire  = intx_r[line];
      assign o_intx[line] = 1'b0;
    end else begin : g_dev
      assign o_intx[(line+PORT_ID-1)%NUM_INTX] = intx_r[line];
    end
  end

  // Note this port's PME_TO_Ack until the gather closes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pme_clear) begin
      pme_acked_r <= 1'b0;
    end else if (pme_msg) begin
      pme_acked_r <= 1'b1;
    end
  end

  // Fix the ports that count when the gather opens, and drop those whose link goes down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || UPSTREAM) begin
      pme_member_r <= 1'b0;
    end else if (i_pme_open) begin
      pme_member_r <= pme_member_r && i_link_up;
    end else begin
      pme_member_r <= i_link_up;
    end
  end

  assign o_pme_acked  = pme_acked_r;
  assign o_pme_member = pme_member_r;

`ifndef SYNTHESIS
  // Count completions owed to check one per event
  int ur_owed;
  int drain_owed;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ur_owed <= 0;
      drain_owed <= 0;
    end else begin
      ur_owed <= ur_owed + int'(ur_push) - int'(ur_pop);
      drain_owed <= drain_owed + int'(drain_push) - int'(o_drain_valid && i_drain_ready);
    end
  end

  a_ur_one_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ur_owed == int'(ur_count))
  else $error("bpsw_err_port %0d: UR completions do not match events", PORT_ID);

  a_drain_one_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_owed == int'(drain_count))
  else $error("bpsw_err_port %0d: drain completions do not match events", PORT_ID);

  a_ur_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ur_push |-> !ur_full)
  else $error("bpsw_err_port %0d: UR queue overflow, NP credits not held", PORT_ID);

  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_push |-> !drain_full)
  else $error("bpsw_err_port %0d: containment NP reported without room", PORT_ID);

  a_rx_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_valid |-> i_rx_ev.kind != EV_EGRESS_MPS && i_rx_ev.kind != EV_CONTAIN_NP &&
      i_rx_ev.src_port == PORT_W'(PORT_ID))
  else $error("bpsw_err_port %0d: unexpected receive event", PORT_ID);

  a_rx_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> i_rx_ev.kind <= EV_FATAL)
  else $error("bpsw_err_port %0d: reserved event kind", PORT_ID);

  if (UPSTREAM) begin : g_up_msg_check
    a_no_msg_upstream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rx_msg)
    else $error("bpsw_err_port %0d: message event at the upstream port", PORT_ID);
  end else begin : g_dn_msg_check
    a_msg_terminated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_msg |-> intx_msg || pme_msg)
    else $error("bpsw_err_port %0d: message that the switch does not terminate", PORT_ID);
  end

  a_fatal_contains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_fatal && !UPSTREAM |=> contained_r)
  else $error("bpsw_err_port %0d: fatal event did not contain the port", PORT_ID);

  a_tx_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_valid |-> i_tx_ev.kind == EV_EGRESS_MPS || i_tx_ev.kind == EV_CONTAIN_NP)
  else $error("bpsw_err_port %0d: unexpected transmit event", PORT_ID);

  a_drain_np :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_push |-> hdr_is_np(
      i_tx_ev.hdr[30], i_tx_ev.hdr[28:24]
  ))
  else $error("bpsw_err_port %0d: containment event for a TLP that is not a request", PORT_ID);

  a_ur_stale_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ur_stale_r <= ur_count)
  else $error("bpsw_err_port %0d: more stale UR completions than queued", PORT_ID);

  a_ur_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(
      ur_head
  ))
  else $error("bpsw_err_port %0d: UR completion changed while stalled", PORT_ID);

  if (UPSTREAM) begin : g_up_check
    a_upstream_never_contained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !contained_r)
    else $error("bpsw_err_port %0d: upstream port contained", PORT_ID);
  end
`endif

endmodule
