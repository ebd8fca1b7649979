// Baffin-PSW receive port

module bpsw_rx
  import bpsw_pkg::*;
  import bpsw_rx_pkg::*;
#(
    parameter int PORT_ID = 0,
    // Kept for the common per-port parameter set, unused in rx
    /* verilator lint_off UNUSEDPARAM */
    parameter int PORTS_PER_LEAF = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    // The whole port configuration comes in, and rx reads only its receive fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t                                                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                         i_rx_valid,
    input  logic                                                         i_rx_sop,
    input  logic                                                         i_rx_eop,
    input  logic       [     CELL_W-1:0]                                 i_rx_data,
    input  logic       [   DW_CNT_W-1:0]                                 i_rx_dw_cnt,
    input  logic                                                         i_link_up,
    output logic       [    NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] o_fc_hdr,
    output logic       [    NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] o_fc_data,
    input  logic                                                         i_inj_valid,
    input  inj_t                                                         i_inj,
    output logic                                                         o_inj_ready,
    output logic                                                         o_route_valid,
    output route_req_t                                                   o_route_req,
    input  logic                                                         i_route_valid,
    input  route_rsp_t                                                   i_route_rsp,
    output logic                                                         o_wr_valid,
    output logic                                                         o_wr_sop,
    output logic                                                         o_wr_eop,
    output logic                                                         o_wr_nullify,
    output logic       [     CELL_W-1:0]                                 o_wr_data,
    input  logic                                                         i_wr_head_valid,
    input  buf_ptr_t                                                     i_wr_head,
    input  logic       [     UNIT_W:0]                                   i_buf_units,
    output logic                                                         o_enq_valid,
    output logic                                                         o_enq_vc,
    output desc_t                                                        o_enq_desc,
    input  logic                                                         i_rel_valid,
    input  rel_t                                                         i_rel,
    input  logic                                                         i_ur_done,
    output logic                                                         o_err_valid,
    output err_ev_t                                                      o_err
);

  localparam int ENQ_LAT = (ROUTE_LAT > BUF_HEAD_LAT) ? ROUTE_LAT : BUF_HEAD_LAT;
  localparam int AGE_W = $clog2(ENQ_LAT + 2);
  localparam int INJ_CNT_W = $clog2(INJ_RES_DESCS + 1);

  // Track the TLP open at the input
  logic in_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      in_open_r <= 1'b0;
    end else if (i_rx_valid) begin
      in_open_r <= !i_rx_eop;
    end
  end

  // Hold one injected cell
  logic inj_buf_valid_r;
  inj_t inj_buf_r;
  logic [INJ_CNT_W-1:0] inj_used_r;
  logic inj_accept;
  logic inj_take;
  logic inj_release;
  logic s1_valid_r;
  logic s1_sop_r;
  logic s1_eop_r;
  logic s1_inj_r;
  logic cur_open_r;

  assign o_inj_ready = i_rst_n && !inj_buf_valid_r && !in_open_r &&
      inj_used_r < INJ_CNT_W'(INJ_RES_DESCS);
  assign inj_accept = i_inj_valid && o_inj_ready;
  assign inj_release = i_rel_valid && i_rel.inj;

  // Enter only when nothing of a link TLP can reach the write port with it
  assign inj_take = inj_buf_valid_r && !i_rx_valid && !in_open_r && !cur_open_r &&
      !(s1_valid_r && !s1_inj_r && s1_sop_r && !s1_eop_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_buf_valid_r <= 1'b0;
      inj_used_r <= '0;
    end else begin
      inj_buf_valid_r <= inj_accept || (inj_buf_valid_r && !inj_take);
      inj_used_r <= inj_used_r + INJ_CNT_W'(inj_accept) - INJ_CNT_W'(inj_release);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inj_accept) inj_buf_r <= i_inj;
  end

  // Register the input beat
  logic [CELL_W-1:0] s1_data_r;
  logic [DW_CNT_W-1:0] s1_dw_cnt_r;
  logic s1_link_up_r;
  logic s1_contained_r;
  logic [PORT_W-1:0] s1_inj_port_r;
  logic s1_inj_vc_r;
  cls_e s1_inj_cls_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_link_up_r <= 1'b0;
      s1_contained_r <= 1'b0;
    end else begin
      s1_valid_r <= i_rx_valid || inj_take;
      s1_link_up_r <= i_link_up;
      s1_contained_r <= i_cfg.contained;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_inj_r <= !i_rx_valid;
    s1_sop_r <= i_rx_valid ? i_rx_sop : 1'b1;
    s1_eop_r <= i_rx_valid ? i_rx_eop : 1'b1;
    s1_data_r <= i_rx_valid ? i_rx_data : inj_buf_r.data;
    s1_dw_cnt_r <= i_rx_valid ? i_rx_dw_cnt : inj_buf_r.dw_cnt;
    s1_inj_port_r <= inj_buf_r.dst_port;
    s1_inj_vc_r <= inj_buf_r.dst_vc;
    s1_inj_cls_r <= inj_buf_r.cls;
  end

  // Count link-downs as the port's tx does, to stamp each TLP with the link it arrived on
  logic [LINK_GEN_W-1:0] link_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_gen_r <= '0;
    end else if (s1_link_up_r && !i_link_up) begin
      link_gen_r <= link_gen_r + 1'b1;
    end
  end

  // Decode the header
  hdr_info_t info;

  bpsw_rx_decode #(
      .PORT_ID(PORT_ID)
  ) u_decode (
      .i_hdr       (s1_data_r[HDR_W-1:0]),
      .i_mps       (i_cfg.mps),
      .i_vc1_en    (i_cfg.vc1_en),
      .i_vc1_tc_map(i_cfg.vc1_tc_map),
      .i_ro_en     (i_cfg.ro_en),
      .i_ido_req_en(i_cfg.ido_req_en),
      .o_info      (info)
  );

  // Frame the cells of the open TLP
  logic cur_drop_r;
  logic [CELL_CNT_W-1:0] cur_count_r;
  logic [CELL_CNT_W-1:0] cur_last_r;
  logic [DW_CNT_W-1:0] cur_end_dw_r;
  logic [AGE_W-1:0] cur_age_r;
  logic [HDR_W-1:0] cur_hdr_r;

  logic cur_open_nxt;
  logic cur_drop_nxt;
  logic [CELL_CNT_W-1:0] cur_count_nxt;
  logic [AGE_W-1:0] cur_age_nxt;
  logic link_beat;
  logic down;
  logic wr_valid;
  logic wr_sop;
  logic wr_eop;
  logic wr_nullify;
  logic synthetic;
  logic start;
  logic start_stored;
  logic charge;
  logic len_fault;
  logic last_due;
  logic [CELL_CNT_W-1:0] wr_pad;

  assign link_beat = s1_valid_r && !s1_inj_r;
  assign down = !s1_link_up_r || s1_contained_r;
  assign last_due = cur_count_r == cur_last_r;

  always_comb begin
    wr_valid = 1'b0;
    wr_sop = 1'b0;
    wr_eop = 1'b0;
    wr_nullify = 1'b0;
    synthetic = 1'b0;
    start = 1'b0;
    start_stored = 1'b0;
    charge = 1'b0;
    len_fault = 1'b0;
    wr_pad = '0;
    cur_open_nxt = cur_open_r;
    cur_drop_nxt = cur_drop_r;
    cur_count_nxt = cur_count_r;
    cur_age_nxt = (cur_age_r > AGE_W'(ENQ_LAT)) ? cur_age_r : cur_age_r + 1'b1;

    if (down) begin
      // Close an open TLP at once and return the credits of what is discarded
      // The closing cell is the declared end only if it is due; otherwise the
      // buffer completes the TLP from its pad unit.
      if (cur_open_r) begin
        wr_valid = 1'b1;
        wr_eop = last_due;
        wr_nullify = 1'b1;
        wr_pad = cur_last_r - cur_count_r;
        synthetic = 1'b1;
        cur_open_nxt = 1'b0;
      end
      cur_drop_nxt = 1'b0;
      charge = link_beat && s1_sop_r && s1_link_up_r && info.charge;
    end else if (link_beat && s1_sop_r) begin
      charge = info.charge;
      start = 1'b1;
      cur_open_nxt = 1'b0;
      cur_drop_nxt = 1'b0;
      cur_age_nxt = '0;
      if (info.malformed) begin
        cur_drop_nxt = !s1_eop_r;
      end else begin
        start_stored = 1'b1;
        wr_valid = 1'b1;
        wr_sop = 1'b1;
        if (info.cells == CELL_CNT_W'(1)) begin
          // A single cell with a length fault is discarded, never nullified
          wr_eop = 1'b1;
          len_fault = !(s1_eop_r && s1_dw_cnt_r == info.end_dw);
          cur_drop_nxt = !s1_eop_r;
        end else if (s1_eop_r) begin
          len_fault = 1'b1;
          wr_nullify = 1'b1;
          wr_pad = info.cells - 1'b1;
        end else begin
          cur_open_nxt  = 1'b1;
          cur_count_nxt = CELL_CNT_W'(1);
        end
      end
    end else if (link_beat && cur_open_r) begin
      wr_valid = 1'b1;
      if (s1_eop_r || last_due) begin
        // Beats past the declared end are dropped, and a TLP that ends early
        // is completed by the buffer, so the reader always finds its cells
        wr_eop = last_due;
        len_fault = !(s1_eop_r && last_due && s1_dw_cnt_r == cur_end_dw_r);
        wr_nullify = len_fault;
        wr_pad = cur_last_r - cur_count_r;
        cur_open_nxt = 1'b0;
        cur_drop_nxt = !s1_eop_r;
      end else begin
        cur_count_nxt = cur_count_r + 1'b1;
      end
    end else if (link_beat && cur_drop_r) begin
      cur_drop_nxt = !s1_eop_r;
    end

    // Write an injected cell in its own slot
    if (s1_valid_r && s1_inj_r) begin
      wr_valid = 1'b1;
      wr_sop = 1'b1;
      wr_eop = 1'b1;
      start = 1'b1;
      start_stored = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_open_r <= 1'b0;
      cur_drop_r <= 1'b0;
      cur_count_r <= '0;
      cur_last_r <= '0;
      cur_end_dw_r <= '0;
      cur_age_r <= '0;
    end else begin
      cur_open_r  <= cur_open_nxt;
      cur_drop_r  <= cur_drop_nxt;
      cur_count_r <= cur_count_nxt;
      cur_age_r   <= cur_age_nxt;
      if (start_stored && !s1_inj_r) begin
        cur_last_r   <= info.cells - 1'b1;
        cur_end_dw_r <= info.end_dw;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start && !s1_inj_r) cur_hdr_r <= s1_data_r[HDR_W-1:0];
  end

  // Register the write, route request and credit charge
  logic [CELL_CNT_W-1:0] put_cells;
  logic [CELL_CNT_W-1:0] out_cells;
  logic [CELL_CNT_W-1:0] wr_pad_r;
  logic late_fault_r;
  logic chg_valid_r;
  ivc_t chg_ivc_r;
  logic [CHARGE_W-1:0] chg_data_r;
  logic chg_store_r;
  logic [CELL_CNT_W-1:0] chg_cells_r;
  logic s2_link_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
      o_route_valid <= 1'b0;
      late_fault_r <= 1'b0;
      chg_valid_r <= 1'b0;
      s2_link_up_r <= 1'b0;
    end else begin
      o_wr_valid <= wr_valid;
      o_route_valid <= start_stored && !s1_inj_r;
      late_fault_r <= len_fault && !start && cur_age_r >= AGE_W'(ENQ_LAT);
      chg_valid_r <= charge;
      s2_link_up_r <= s1_link_up_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_sop <= wr_sop;
    o_wr_eop <= wr_eop;
    o_wr_nullify <= wr_nullify;
    wr_pad_r <= wr_pad;
    o_wr_data <= synthetic ? '0 : s1_data_r;
    o_route_req <= info.route;
    chg_ivc_r <= '{vc: info.ivc, cls: info.cls};
    chg_data_r <= info.data_credits;
    chg_store_r <= start_stored;
    chg_cells_r <= info.cells;
  end

  // Carry each TLP to its enqueue
  rx_ctx_t new_ctx;
  rx_ctx_t [ENQ_LAT:0] ctx_r;
  rx_ctx_t [ENQ_LAT:0] ctx;
  logic [ENQ_LAT:0] ctx_valid_r;
  logic [ENQ_LAT:1][HDR_W-1:0] hdr_r;
  logic in_line_fault;

  // A length fault found before the enqueue turns the TLP into a discard
  assign in_line_fault = len_fault && !start && cur_age_r < AGE_W'(ENQ_LAT);

  always_comb begin
    new_ctx = '0;
    new_ctx.stored = start_stored;
    new_ctx.inj = s1_inj_r;
    new_ctx.malformed = info.malformed && !s1_inj_r;
    new_ctx.no_class = !info.charge && !s1_inj_r;
    new_ctx.len_fault = len_fault;
    new_ctx.ep = info.ep;
    new_ctx.cells = s1_inj_r ? CELL_CNT_W'(1) : info.cells;
    new_ctx.inj_port = s1_inj_port_r;
    new_ctx.inj_vc = s1_inj_vc_r;
    new_ctx.link_gen = link_gen_r;
    new_ctx.flow_part = flow_hash(PORT_W'(PORT_ID), '0, 1'b0, info.flow_id, info.flow_tag);
    if (s1_inj_r) begin
      new_ctx.cls = s1_inj_cls_r;
      new_ctx.ivc = s1_inj_vc_r;
    end else begin
      new_ctx.cls = info.cls;
      new_ctx.ivc = info.ivc;
      new_ctx.ro = info.ro;
      new_ctx.ido = info.ido;
      new_ctx.pass_p = info.pass_p;
    end
  end

  always_comb begin
    for (int age = 0; age <= ENQ_LAT; age++) begin
      ctx[age] = ctx_r[age];
      if (age == ROUTE_LAT) ctx[age].rsp = i_route_rsp;
      if (age == BUF_HEAD_LAT) ctx[age].head = i_wr_head;
      if (age < ENQ_LAT && in_line_fault && AGE_W'(age) == cur_age_r) begin
        ctx[age].len_fault = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else begin
      ctx_valid_r <= {ctx_valid_r[ENQ_LAT-1:0], start};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r[0] <= new_ctx;
    for (int age = 1; age <= ENQ_LAT; age++) ctx_r[age] <= ctx[age-1];
  end

  // Keep the header of each TLP for its error event. At age 0 the header is
  // still in the write register, because no closing cell, which is written
  // as zeros, leaves in the cycle of a start.
  always_ff @(posedge i_clk) begin
    hdr_r[1] <= o_wr_data[HDR_W-1:0];
    for (int age = 2; age <= ENQ_LAT; age++) hdr_r[age] <= hdr_r[age-1];
  end

  // Build the descriptor
  rx_ctx_t enq;
  logic enq_live;
  disp_e disp;
  logic [PORT_W-1:0] dst_port;
  logic dst_vc;

  assign enq = ctx[ENQ_LAT];
  assign enq_live = ctx_valid_r[ENQ_LAT];

  always_comb begin
    if (enq.inj) begin
      dst_port = enq.inj_port;
      dst_vc = enq.inj_vc;
      disp = DISP_FWD;
    end else begin
      dst_port = enq.rsp.dst_port;
      dst_vc   = enq.rsp.dst_vc;
      unique case (enq.rsp.disp)
        RDISP_FWD: disp = DISP_FWD;
        RDISP_BCAST: disp = DISP_BCAST;
        RDISP_CFG: disp = DISP_CFG;
        default: disp = DISP_DISCARD;
      endcase
      if (enq.len_fault) disp = DISP_DISCARD;
    end
  end

  assign o_enq_valid = enq_live && enq.stored;
  assign o_enq_vc = enq.ivc;

  always_comb begin
    o_enq_desc.head = enq.head;
    o_enq_desc.cells = enq.cells;
    o_enq_desc.dst_port = dst_port;
    o_enq_desc.dst_vc = dst_vc;
    o_enq_desc.cls = enq.cls;
    o_enq_desc.ro = enq.ro;
    o_enq_desc.ido = enq.ido;
    o_enq_desc.pass_p = enq.pass_p;
    o_enq_desc.flow_idx = (enq.cls == CLS_NP) ? '0 :
        enq.flow_part ^ flow_hash('0, dst_port, dst_vc, '0, '0);
    o_enq_desc.disp = disp;
    o_enq_desc.inj = enq.inj;
    o_enq_desc.cfg_t0 = !enq.inj && disp == DISP_FWD && enq.rsp.cfg_t0;
    o_enq_desc.link_gen = enq.link_gen;
  end

  // Report one error event per TLP
  logic enq_event;
  err_ev_e enq_kind;

  always_comb begin
    enq_event = enq_live && !enq.inj;
    enq_kind  = EV_POISONED;
    if (enq.no_class) begin
      enq_kind = EV_FATAL;
    end else if (enq.malformed || enq.len_fault) begin
      enq_kind = EV_MALFORMED;
    end else if (enq.rsp.src_fail) begin
      enq_kind = EV_SRC_VALID;
    end else if (enq.rsp.disp == RDISP_UR) begin
      enq_kind = EV_UR_NP;
    end else if (enq.rsp.disp == RDISP_DROP && enq.cls != CLS_CPL) begin
      enq_kind = EV_UNROUTED_P;
    end else if (enq.rsp.disp == RDISP_MSG) begin
      enq_kind = EV_MSG;
    end else if (!(enq.ep && disp != DISP_DISCARD)) begin
      enq_event = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= enq_event || late_fault_r;
    end
  end

  // A late length fault never meets an enqueue, because no TLP starts while one is open
  always_ff @(posedge i_clk) begin
    o_err.kind <= enq_event ? enq_kind : EV_MALFORMED;
    o_err.src_port <= PORT_W'(PORT_ID);
    o_err.link_gen <= enq_event ? enq.link_gen : link_gen_r;
    o_err.hdr <= enq_event ? hdr_r[ENQ_LAT] : cur_hdr_r;
  end

  // Count cells into and out of the buffer, with the cells the buffer pads
  assign put_cells = o_wr_valid ? wr_pad_r + 1'b1 : '0;
  assign out_cells = i_rel_valid ? i_rel.cells : '0;

  // Hold the header credit of an NP answered with UR
  logic np_enq;
  logic ur_hold;

  assign np_enq = o_enq_valid && !enq.inj && enq.cls == CLS_NP;
  assign ur_hold = enq_event &&
      (enq_kind == EV_UR_NP || (enq_kind == EV_SRC_VALID && enq.cls == CLS_NP));

  // Advertise credits
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] fc_hdr;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] fc_data;

  bpsw_rx_credit u_credit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_link_up  (s2_link_up_r),
      .i_vc1_en   (i_cfg.vc1_en),
      .i_chg_valid(chg_valid_r),
      .i_chg_ivc  (chg_ivc_r),
      .i_chg_data (chg_data_r),
      .i_chg_store(chg_store_r),
      .i_chg_cells(chg_cells_r),
      .i_rel_valid(i_rel_valid && !i_rel.inj),
      .i_rel_ivc  ('{vc: i_rel.vc, cls: i_rel.cls}),
      .i_rel_cells(i_rel.cells),
      .i_np_enq   (np_enq),
      .i_ur_hold  (ur_hold),
      .i_ur_done  (i_ur_done),
      .i_units    (i_buf_units),
      .i_put_cells(put_cells),
      .i_out_cells(out_cells),
      .o_fc_hdr   (fc_hdr),
      .o_fc_data  (fc_data)
  );

  // Show zero limits for the two cycles after a link-down. The credit state
  // sees the link two cycles late, so after a one-cycle link-down it would
  // otherwise show the old link's limits in the first cycles of the new one.
  logic [1:0] link_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_seen_r <= 2'b11;
    end else begin
      link_seen_r <= {link_seen_r[0], i_link_up};
    end
  end

  assign o_fc_hdr  = (&link_seen_r) ? fc_hdr : '0;
  assign o_fc_data = (&link_seen_r) ? fc_data : '0;

`ifndef SYNTHESIS
  // Beats of one TLP come on consecutive cycles
  a_consecutive_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      in_open_r |-> i_rx_valid && !i_rx_sop);
  a_sop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      !in_open_r && i_rx_valid |-> i_rx_sop);

  // Every stored TLP is enqueued exactly once
  a_enq_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_sop |-> ##ENQ_LAT o_enq_valid);
  a_enq_only_for_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_valid |-> $past(
      o_wr_valid && o_wr_sop, ENQ_LAT
  ));

  // Route and buffer answer on time
  a_route_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_route_valid |-> ##ROUTE_LAT i_route_valid);
  a_route_only_for_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_route_valid |-> $past(
      o_route_valid, ROUTE_LAT
  ));
  a_head_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_sop |-> ##BUF_HEAD_LAT i_wr_head_valid);
  a_head_only_for_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_head_valid |-> $past(
      o_wr_valid && o_wr_sop, BUF_HEAD_LAT
  ));

  // Close every TLP at its declared count, or earlier with nullify and no end
  logic [CELL_CNT_W-1:0] sv_count_r;
  logic [CELL_CNT_W-1:0] sv_declared_r;
  logic [CELL_CNT_W-1:0] sv_count;
  logic [CELL_CNT_W-1:0] sv_declared;

  assign sv_count = o_wr_sop ? CELL_CNT_W'(1) : sv_count_r + CELL_CNT_W'(1);
  assign sv_declared = o_wr_sop ? chg_cells_r : sv_declared_r;

  always_ff @(posedge i_clk) begin
    if (o_wr_valid) begin
      sv_count_r <= sv_count;
      sv_declared_r <= sv_declared;
    end
  end

  a_close_at_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_eop && !o_wr_sop |-> sv_count == sv_declared);
  a_close_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_eop && o_wr_nullify |-> sv_count < sv_declared);
  a_open_below_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_eop && !o_wr_nullify |-> sv_count < sv_declared);

  // Nullify no single cell and write no cell beyond the header's count
  a_start_not_nullified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_nullify && o_wr_valid && o_wr_sop |-> !o_wr_eop);
  a_cells_within_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_open_r |-> cur_count_r <= cur_last_r && cur_count_r != '0);
  a_link_sop_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_beat && s1_sop_r && !down |-> !cur_open_r);

  // A header that passes the checks fits the cell limit
  a_header_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_stored && !s1_inj_r |-> info.cells != '0 && 32'(info.cells) <= MAX_TLP_CELLS);

  // Injection handshake and reserve
  a_inj_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inj_valid && !o_inj_ready |=> i_inj_valid && $stable(
      i_inj
  ));
  a_inj_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inj_used_r <= INJ_CNT_W'(INJ_RES_DESCS) && !(inj_release && inj_used_r == '0));
  a_inj_single_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_valid_r && s1_inj_r && (cur_open_r || synthetic)));

  // Every stored link TLP was charged, and only an NP is answered with UR
  a_stored_charged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_stored && !s1_inj_r |-> charge);
  a_ur_only_np :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enq_event && enq_kind == EV_UR_NP |-> np_enq);

  // Error events never collide
  a_event_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enq_event && late_fault_r));

  // A start leaves its header in the write register
  a_start_header_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !synthetic);
`endif

endmodule
