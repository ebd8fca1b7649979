// Egress port

module bpsw_tx
  import bpsw_pkg::*;
#(
    parameter int PORT_ID = 0,
    // The egress port needs no leaf geometry, the parameter keeps the unit interface uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter int PORTS_PER_LEAF = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    // Only the egress fields of the port configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t                                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [TX_LANES-1:0]                                 i_valid,
    input  cell_t     [TX_LANES-1:0]                                 i_cell,
    output logic      [TX_LANES-1:0][   NUM_IVCS-1:0]                o_crd,
    output logic                                                     o_ack_valid,
    output ack_t                                                     o_ack,
    output logic      [NUM_IVCS-1:0]                                 o_cong,
    output logic                                                     o_tx_valid,
    output logic                                                     o_tx_sop,
    output logic                                                     o_tx_eop,
    output logic                                                     o_tx_nullify,
    output logic      [  CELL_W-1:0]                                 o_tx_data,
    output logic      [DW_CNT_W-1:0]                                 o_tx_dw_cnt,
    input  logic                                                     i_tx_ready,
    input  logic      [ NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] i_pc_hdr,
    input  logic      [ NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] i_pc_data,
    input  logic      [ NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_hdr_inf,
    input  logic      [ NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_data_inf,
    input  logic                                                     i_link_up,
    input  logic                                                     i_drain_ready,
    output logic                                                     o_err_valid,
    output err_ev_t                                                  o_err
);

  localparam int ADDR_W = STG_ADDR_W;
  localparam int CNT_W = $clog2(STG_CELLS + 1);
  localparam int GAP_W = STG_ADDR_W;
  localparam int CRED_W = $clog2(MAX_TLP_CELLS * CELL_BYTES / 16 + 1);
  localparam int LEN_W = 11;
  localparam int MAX_PAYLOAD_DW = 128;
  localparam int FRONT_W = $clog2(TX_FRONT_CELLS + 1);
  localparam int WEIGHT_W = 4;

  // Class queue above this many staged cells raises its congestion hint
  localparam int CONG_CELLS = 16;

  // Output beat: data, sop, eop, nullify, DW count, class, data credits, ingress port
  localparam int BEAT_W = CELL_W + 3 + DW_CNT_W + IVC_W + CRED_W + PORT_W;

  typedef enum logic [1:0] {
    EVENT_NONE = 2'd0,
    EVENT_MPS  = 2'd1,
    EVENT_NP   = 2'd2
  } event_e;

  // Port state
  logic link_up_r;
  logic contained_r;
  logic [2:0] mps_r;
  logic [WEIGHT_W-1:0] weight_r[NUM_VCS];
  logic drain;

  // Front buffer
  logic front_valid;
  // The egress port and reservation bits of the sideband were used upstream
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t front_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_lane;
  logic [FRONT_W-1:0] front_count;

  // Staging cells and links
  logic [CELL_W-1:0] ram_rdata;
  logic ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [STG_CELLS-1:0] free_r;
  logic [STG_CELLS-1:0] free_nxt;
  logic [ADDR_W-1:0] alloc_r;
  logic [ADDR_W-1:0] alloc_nxt;
  logic [ADDR_W-1:0] next_r[STG_CELLS];
  logic [STG_CELLS-1:0] link_r;
  logic [STG_CELLS-1:0] eop_r;
  logic [STG_CELLS-1:0] nul_r;
  logic [ADDR_W-1:0] chain_r[TX_LANES][NUM_IVCS];
  logic [ADDR_W-1:0] start_r[TX_LANES][NUM_IVCS];

  // Per-TLP fields, kept at the start cell
  logic [ADDR_W-1:0] qnext_r[STG_CELLS];
  logic [CRED_W-1:0] credit_r[STG_CELLS];
  logic [STG_CELLS-1:0] mps_bad_r;
  logic [STG_CELLS-1:0] whole_r;
  logic [GAP_W-1:0] gap_r[STG_CELLS];
  logic [PORT_W-1:0] src_r[STG_CELLS];

  // Class queues
  logic [ADDR_W-1:0] head_r[NUM_IVCS];
  logic [ADDR_W-1:0] tail_r[NUM_IVCS];
  logic [CNT_W-1:0] count_r[NUM_IVCS];
  logic [CNT_W-1:0] cells_r[NUM_IVCS];
  logic [NUM_IVCS-1:0] arrive;
  logic [NUM_IVCS-1:0] depart;
  logic [NUM_IVCS-1:0] clear;
  logic [GAP_W-1:0] arrive_gap;
  logic [CNT_W-1:0] class_gap[NUM_IVCS];

  // Write stage
  logic wr_valid;
  logic [IVC_W-1:0] wr_ivc;
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t wr_dw0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_W-1:0] wr_data;
  logic wr_start;
  logic [LEN_W-1:0] wr_payload;
  logic [LEN_W-1:0] mps_limit;
  logic [CRED_W-1:0] wr_credit;
  logic wr_mps_bad;

  // Arbitration
  logic [NUM_IVCS-1:0] head_valid;
  logic [NUM_IVCS-1:0] fc_ok;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] need_data;
  logic [NUM_IVCS-1:0] drop_ok;
  logic [NUM_IVCS-1:0] send_ok;
  logic [NUM_IVCS-1:0] send_whole;
  logic [NUM_IVCS-1:0] send_pick;
  logic [NUM_VCS-1:0] vc_ok;
  logic vc_r;
  logic vc_nxt;
  logic [WEIGHT_W-1:0] turn_r;
  logic [WEIGHT_W-1:0] turn_nxt;
  logic [1:0] cls_rr_r[NUM_VCS];
  logic [1:0] cls_rr_nxt[NUM_VCS];
  logic [IVC_W-1:0] drop_rr_r;
  logic [IVC_W-1:0] drop_rr_nxt;
  logic sel_valid;
  logic sel_drop;
  logic [IVC_W-1:0] sel_ivc;
  event_e sel_event;

  // Reader
  logic rd_busy_r;
  logic rd_busy_nxt;
  logic rd_drop_r;
  logic rd_drop_nxt;
  logic [IVC_W-1:0] rd_ivc_r;
  logic [IVC_W-1:0] rd_ivc_nxt;
  logic [CRED_W-1:0] rd_credit_r;
  logic [CRED_W-1:0] rd_credit_nxt;
  logic rd_known_r;
  logic rd_known_nxt;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ADDR_W-1:0] rd_addr_nxt;
  logic [ADDR_W-1:0] rd_last_r;
  logic [ADDR_W-1:0] rd_last_nxt;
  logic rd_cell;
  logic [ADDR_W-1:0] rd_cell_addr;
  logic rd_cell_drop;
  logic free_valid;
  logic [ADDR_W-1:0] free_addr;
  logic [IVC_W-1:0] free_ivc;

  // Read response
  logic rsp_push_r;
  logic rsp_sop_r;
  logic rsp_eop_r;
  logic rsp_nul_r;
  logic [IVC_W-1:0] rsp_ivc_r;
  logic [CRED_W-1:0] rsp_credit_r;
  logic [PORT_W-1:0] rsp_src_r;
  event_e rsp_event_r;
  logic [DW_CNT_W-1:0] end_dws_r;
  logic [DW_CNT_W-1:0] end_dws;
  logic [DW_CNT_W-1:0] rsp_dws;

  // Output
  logic [BEAT_W-1:0] beat_in;
  logic [BEAT_W-1:0] beat_out;
  logic beat_valid;
  logic [1:0] beat_count;
  logic beat_pop;
  logic beat_room;
  logic out_sop;
  logic out_eop;
  logic out_nul;
  logic [IVC_W-1:0] out_ivc;
  logic [CRED_W-1:0] out_credit;
  logic [CELL_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dws;
  logic [PORT_W-1:0] out_src;
  logic out_np;
  logic out_np_r;
  logic [HDR_W-1:0] out_hdr_r;
  logic [PORT_W-1:0] out_src_r;
  logic beat_np;
  logic lost_np;
  logic [HDR_W-1:0] lost_hdr;
  logic [PORT_W-1:0] lost_src;
  logic flush_r;
  logic purging;
  logic flushing;

  // Drain queue room
  logic np_room;
  logic lost_ok;

  // Register port state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= 1'b0;
      contained_r <= 1'b0;
      mps_r       <= MPS_128;
      weight_r[0] <= WEIGHT_W'(1);
      weight_r[1] <= WEIGHT_W'(1);
    end else begin
      link_up_r   <= i_link_up;
      contained_r <= i_cfg.contained;
      mps_r       <= i_cfg.mps;
      weight_r[0] <= i_cfg.vc0_weight == '0 ? WEIGHT_W'(1) : i_cfg.vc0_weight;
      weight_r[1] <= i_cfg.vc1_weight == '0 ? WEIGHT_W'(1) : i_cfg.vc1_weight;
    end
  end

  assign drain = contained_r || !link_up_r;

  // Front buffer
  bpsw_tx_front u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_cell (i_cell),
      .o_valid(front_valid),
      .o_cell (front_cell),
      .o_lane (front_lane),
      .o_count(front_count)
  );

  // Lane credits
  bpsw_tx_lcrd u_lcrd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_cell       (i_cell),
      .i_front_count(front_count),
      .i_free_valid (free_valid),
      .i_free_ivc   (free_ivc),
      .o_crd        (o_crd)
  );

  // Decode the start cell
  always_comb begin
    wr_valid = front_valid;
    wr_ivc = ivc_index(front_cell.ivc);
    wr_start = front_valid && front_cell.sop;
    wr_dw0 = tlp_dw0_t'(front_cell.data[31:0]);
    wr_payload = '0;
    if (wr_dw0.fmt[1]) wr_payload = wr_dw0.length == '0 ? LEN_W'(1024) : LEN_W'(wr_dw0.length);
    case (mps_r)
      MPS_128: mps_limit = LEN_W'(32);
      MPS_256: mps_limit = LEN_W'(64);
      default: mps_limit = LEN_W'(MAX_PAYLOAD_DW);
    endcase
    wr_mps_bad = wr_payload > mps_limit;
    wr_credit  = wr_mps_bad ? '0 : CRED_W'((wr_payload + LEN_W'(3)) >> 2);
  end

  // Rewrite Type 1 configuration requests to Type 0
  always_comb begin
    wr_data = front_cell.data;
    if (front_cell.sop && front_cell.sb.cfg_t0 && wr_dw0.typ == TYP_CFG1) wr_data[24] = 1'b0;
  end

  // Staging array
  bpsw_ram_1r1w #(
      .DEPTH(STG_CELLS),
      .WIDTH(CELL_W)
  ) u_stage (
      .i_clk  (i_clk),
      .i_we   (wr_valid),
      .i_waddr(alloc_r),
      .i_wdata(wr_data),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // Allocate the lowest free cell for the next write. Cells freed this cycle are left out, so the
  // search does not wait on the reader.
  always_comb begin
    logic [STG_CELLS-1:0] candidates;
    free_nxt = free_r;
    if (wr_valid) free_nxt[alloc_r] = 1'b0;
    if (free_valid) free_nxt[free_addr] = 1'b1;
    candidates = free_r;
    if (wr_valid) candidates[alloc_r] = 1'b0;
    alloc_nxt = '0;
    for (int i = STG_CELLS - 1; i >= 0; i--) begin
      if (candidates[i]) alloc_nxt = ADDR_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r  <= '1;
      alloc_r <= '0;
    end else begin
      free_r  <= free_nxt;
      alloc_r <= alloc_nxt;
    end
  end

  // Link cells of each lane's chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= '0;
    end else if (wr_valid) begin
      link_r[alloc_r] <= 1'b0;
      if (!front_cell.sop) link_r[chain_r[front_lane][wr_ivc]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_valid) begin
      eop_r[alloc_r] <= front_cell.eop;
      nul_r[alloc_r] <= front_cell.nullify;
      chain_r[front_lane][wr_ivc] <= alloc_r;
      if (!front_cell.sop) next_r[chain_r[front_lane][wr_ivc]] <= alloc_r;
    end
    if (wr_start) start_r[front_lane][wr_ivc] <= alloc_r;
    if (wr_start) whole_r[alloc_r] <= front_cell.eop;
    else if (wr_valid && front_cell.eop) whole_r[start_r[front_lane][wr_ivc]] <= 1'b1;
    if (wr_start) begin
      credit_r[alloc_r]  <= wr_credit;
      mps_bad_r[alloc_r] <= wr_mps_bad;
      gap_r[alloc_r]     <= arrive_gap;
      src_r[alloc_r]     <= front_cell.sb.src_port;
    end
  end

  // Append and remove class queue entries
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      arrive[c] = wr_start && wr_ivc == IVC_W'(c);
      depart[c] = sel_valid && sel_ivc == IVC_W'(c);
      head_valid[c] = count_r[c] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (arrive[c] && count_r[c] - CNT_W'(depart[c]) != '0) qnext_r[tail_r[c]] <= alloc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        head_r[c]  <= '0;
        tail_r[c]  <= '0;
        count_r[c] <= '0;
        cells_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        logic [CNT_W-1:0] remaining;
        remaining = count_r[c] - CNT_W'(depart[c]);
        if (depart[c]) head_r[c] <= qnext_r[head_r[c]];
        if (arrive[c]) begin
          if (remaining == '0) head_r[c] <= alloc_r;
          tail_r[c] <= alloc_r;
        end
        count_r[c] <= remaining + CNT_W'(arrive[c]);
        cells_r[c] <= cells_r[c] + CNT_W'(wr_valid && wr_ivc == IVC_W'(c)) -
            CNT_W'(free_valid && free_ivc == IVC_W'(c));
      end
    end
  end

  // Count P ahead of each NP and Cpl queue
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    localparam int P_IDX = v * NUM_CLASSES + int'(CLS_P);
    logic [CNT_W-1:0] p_count;

    assign p_count = count_r[P_IDX] - CNT_W'(depart[P_IDX]);
    assign clear[P_IDX] = 1'b1;
    assign class_gap[P_IDX] = '0;

    for (genvar k = 1; k < NUM_CLASSES; k++) begin : g_cls
      localparam int IDX = v * NUM_CLASSES + k;
      bpsw_tx_pahead u_pahead (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_p_depart   (depart[P_IDX]),
          .i_p_count    (p_count),
          .i_arrive     (arrive[IDX]),
          .i_depart     (depart[IDX]),
          .i_queue_count(count_r[IDX]),
          .i_next_gap   (CNT_W'(gap_r[qnext_r[head_r[IDX]]])),
          .o_gap        (class_gap[IDX]),
          .o_clear      (clear[IDX])
      );
    end
  end

  assign arrive_gap = GAP_W'(class_gap[wr_ivc]);

  // Link credits
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) need_data[c] = FC_DATA_W'(credit_r[head_r[c]]);
  end

  bpsw_tx_fc u_fc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (link_up_r),
      .i_pc_hdr       (i_pc_hdr),
      .i_pc_data      (i_pc_data),
      .i_pc_hdr_inf   (i_pc_hdr_inf),
      .i_pc_data_inf  (i_pc_data_inf),
      .i_consume_valid(sel_valid && !sel_drop),
      .i_consume_ivc  (sel_ivc),
      .i_consume_data (need_data[sel_ivc]),
      .i_refund_valid (beat_pop && !purging && out_eop && out_nul),
      .i_refund_ivc   (out_ivc),
      .i_refund_data  (FC_DATA_W'(out_credit)),
      .i_need_data    (need_data),
      .o_ok           (fc_ok)
  );

  // Find heads that may leave. NP and Cpl never pass an older P here, even with RO, because the
  // cell does not carry the ingress port's RO enable.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic bad;
      bad = mps_bad_r[head_r[c]];
      drop_ok[c] = head_valid[c] && (drain || bad);
      if (drain && c % NUM_CLASSES == int'(CLS_NP)) drop_ok[c] = drop_ok[c] && np_room;
      send_ok[c] = head_valid[c] && !drain && !bad && clear[c] && fc_ok[c];
      send_whole[c] = send_ok[c] && whole_r[head_r[c]];
    end
    // Prefer TLPs already whole in staging, so a TLP whose cells trickle in does not hold the link
    send_pick = |send_whole ? send_whole : send_ok;
    for (int v = 0; v < NUM_VCS; v++) vc_ok[v] = |send_pick[v*NUM_CLASSES+:NUM_CLASSES];
  end

  // Pick one TLP: drops first, then weighted round robin between VCs
  always_comb begin
    logic pick_vc;
    int   c;
    c = 0;
    sel_valid = 1'b0;
    sel_drop = 1'b0;
    sel_ivc = '0;
    sel_event = EVENT_NONE;
    vc_nxt = vc_r;
    turn_nxt = turn_r;
    cls_rr_nxt = cls_rr_r;
    drop_rr_nxt = drop_rr_r;
    pick_vc = vc_r;
    if (!rd_busy_r && |drop_ok && !flushing) begin
      for (int k = NUM_IVCS - 1; k >= 0; k--) begin
        c = int'(drop_rr_r) + k;
        if (c >= NUM_IVCS) c = c - NUM_IVCS;
        if (drop_ok[c]) begin
          sel_ivc = IVC_W'(c);
          drop_rr_nxt = c == NUM_IVCS - 1 ? '0 : IVC_W'(c + 1);
          if (!drain) sel_event = EVENT_MPS;
          else if (c % NUM_CLASSES == int'(CLS_NP)) sel_event = EVENT_NP;
          else sel_event = EVENT_NONE;
        end
      end
      sel_valid = 1'b1;
      sel_drop  = 1'b1;
    end else if (!rd_busy_r && beat_room && |vc_ok && !purging) begin
      if (!vc_ok[vc_r] || (turn_r >= weight_r[vc_r] && vc_ok[!vc_r])) pick_vc = !vc_r;
      for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
        c = int'(cls_rr_r[pick_vc]) + k;
        if (c >= NUM_CLASSES) c = c - NUM_CLASSES;
        if (send_pick[int'(pick_vc)*NUM_CLASSES+c]) begin
          sel_ivc = IVC_W'(int'(pick_vc) * NUM_CLASSES + c);
          cls_rr_nxt[pick_vc] = c == NUM_CLASSES - 1 ? '0 : 2'(c + 1);
        end
      end
      sel_valid = 1'b1;
      if (pick_vc != vc_r || turn_r >= weight_r[vc_r]) begin
        vc_nxt   = pick_vc;
        turn_nxt = WEIGHT_W'(1);
      end else begin
        turn_nxt = turn_r + WEIGHT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc_r      <= 1'b0;
      turn_r    <= '0;
      cls_rr_r  <= '{default: '0};
      drop_rr_r <= '0;
    end else begin
      vc_r      <= vc_nxt;
      turn_r    <= turn_nxt;
      cls_rr_r  <= cls_rr_nxt;
      drop_rr_r <= drop_rr_nxt;
    end
  end

  // Walk the chosen TLP one cell a cycle. A cell is freed once its link is known. A cell that waits
  // for its successor is kept, so its link slot cannot be reused.
  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rd_drop_nxt = rd_drop_r;
    rd_ivc_nxt = rd_ivc_r;
    rd_credit_nxt = rd_credit_r;
    rd_known_nxt = rd_known_r;
    rd_addr_nxt = rd_addr_r;
    rd_last_nxt = rd_last_r;
    rd_cell = 1'b0;
    rd_cell_addr = rd_addr_r;
    rd_cell_drop = rd_drop_r;
    free_valid = 1'b0;
    free_addr = rd_addr_r;
    free_ivc = rd_ivc_r;

    if (sel_valid) begin
      rd_cell = 1'b1;
      rd_cell_addr = head_r[sel_ivc];
      rd_cell_drop = sel_drop;
      rd_drop_nxt = sel_drop;
      rd_ivc_nxt = sel_ivc;
      rd_credit_nxt = credit_r[head_r[sel_ivc]];
      free_ivc = sel_ivc;
    end else if (rd_busy_r && rd_known_r && (rd_drop_r || beat_room)) begin
      rd_cell = 1'b1;
    end else if (rd_busy_r && !rd_known_r && link_r[rd_last_r]) begin
      rd_known_nxt = 1'b1;
      rd_addr_nxt = next_r[rd_last_r];
      free_valid = 1'b1;
      free_addr = rd_last_r;
    end

    if (rd_cell) begin
      if (eop_r[rd_cell_addr]) begin
        rd_busy_nxt = 1'b0;
        free_valid  = 1'b1;
        free_addr   = rd_cell_addr;
      end else if (link_r[rd_cell_addr]) begin
        rd_busy_nxt = 1'b1;
        rd_known_nxt = 1'b1;
        rd_addr_nxt = next_r[rd_cell_addr];
        free_valid = 1'b1;
        free_addr = rd_cell_addr;
      end else begin
        rd_busy_nxt  = 1'b1;
        rd_known_nxt = 1'b0;
        rd_last_nxt  = rd_cell_addr;
      end
    end
  end

  assign ram_re = rd_cell && (!rd_cell_drop || (sel_valid && sel_event != EVENT_NONE));
  assign ram_raddr = rd_cell_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r    <= 1'b0;
      rd_drop_r    <= 1'b0;
      rd_ivc_r     <= '0;
      rd_credit_r  <= '0;
      rd_known_r   <= 1'b0;
      rd_addr_r    <= '0;
      rd_last_r    <= '0;
      rsp_push_r   <= 1'b0;
      rsp_sop_r    <= 1'b0;
      rsp_eop_r    <= 1'b0;
      rsp_nul_r    <= 1'b0;
      rsp_ivc_r    <= '0;
      rsp_credit_r <= '0;
      rsp_src_r    <= '0;
      rsp_event_r  <= EVENT_NONE;
      end_dws_r    <= '0;
    end else begin
      rd_busy_r    <= rd_busy_nxt;
      rd_drop_r    <= rd_drop_nxt;
      rd_ivc_r     <= rd_ivc_nxt;
      rd_credit_r  <= rd_credit_nxt;
      rd_known_r   <= rd_known_nxt;
      rd_addr_r    <= rd_addr_nxt;
      rd_last_r    <= rd_last_nxt;
      rsp_push_r   <= rd_cell && !rd_cell_drop;
      rsp_sop_r    <= sel_valid;
      rsp_eop_r    <= eop_r[rd_cell_addr];
      rsp_nul_r    <= nul_r[rd_cell_addr];
      rsp_ivc_r    <= rd_ivc_nxt;
      rsp_credit_r <= rd_credit_nxt;
      rsp_src_r    <= src_r[rd_cell_addr];
      rsp_event_r  <= sel_valid && sel_drop ? sel_event : EVENT_NONE;
      if (rsp_push_r && rsp_sop_r) end_dws_r <= end_dws;
    end
  end

  // Count the DWs of the end beat from the header, padded to four DWs
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LEN_W:0] total;
    dw0   = tlp_dw0_t'(ram_rdata[31:0]);
    total = (LEN_W + 1)'(4) + (LEN_W + 1)'(dw0.td);
    if (dw0.fmt[1])
      total = total + (dw0.length == '0 ? (LEN_W + 1)'(1024) : (LEN_W + 1)'(dw0.length));
    end_dws = DW_CNT_W'(((total - (LEN_W + 1)'(1)) & (LEN_W + 1)'(CELL_DWS - 1)) + (LEN_W + 1)'(1));
    if (!rsp_eop_r) rsp_dws = DW_CNT_W'(CELL_DWS);
    else if (rsp_sop_r) rsp_dws = end_dws;
    else rsp_dws = end_dws_r;
  end

  // Queue beats for the link
  assign beat_in = {
    ram_rdata, rsp_sop_r, rsp_eop_r, rsp_nul_r, rsp_dws, rsp_ivc_r, rsp_credit_r, rsp_src_r
  };
  assign beat_pop = beat_valid && (purging ? !beat_np || lost_ok : i_tx_ready);
  assign beat_room = 2'(beat_count + 2'(rsp_push_r) - 2'(beat_pop)) < 2'd2;

  bpsw_tx_ofifo #(
      .WIDTH(BEAT_W)
  ) u_ofifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rsp_push_r),
      .i_data (beat_in),
      .i_pop  (beat_pop),
      .o_valid(beat_valid),
      .o_data (beat_out),
      .o_count(beat_count)
  );

  assign {out_data, out_sop, out_eop, out_nul, out_dws, out_ivc, out_credit, out_src} = beat_out;
  assign o_tx_valid = beat_valid && !purging;
  assign o_tx_sop = out_sop;
  assign o_tx_eop = out_eop;
  assign o_tx_nullify = out_eop && out_nul;
  assign o_tx_data = out_data;
  assign o_tx_dw_cnt = out_dws;

  // Keep flushing after the link comes back until the beats queued before the link-down are
  // gone. A flushed NP can wait for drain room, so the tail of an old TLP must not reach the new
  // link.
  assign purging = !link_up_r || flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= purging && (beat_valid || rsp_push_r || (rd_busy_r && !rd_drop_r));
    end
  end

  // Track the NP on the link, so an NP lost in the queue at link-down is answered
  assign out_np   = out_ivc == IVC_W'(CLS_NP) || out_ivc == IVC_W'(NUM_CLASSES + int'(CLS_NP));
  assign beat_np  = out_sop ? out_np : out_np_r;
  assign lost_np  = beat_pop && purging && beat_np;
  assign lost_hdr = out_sop ? out_data[HDR_W-1:0] : out_hdr_r;
  assign lost_src = out_sop ? out_src : out_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_np_r <= 1'b0;
    end else if (beat_pop) begin
      if (purging || out_eop) out_np_r <= 1'b0;
      else if (out_sop) out_np_r <= out_np;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop && out_sop) begin
      out_hdr_r <= out_data[HDR_W-1:0];
      out_src_r <= out_src;
    end
  end

  // Hold back drops while beats are flushed at link-down, so their reports cannot collide
  assign flushing = purging && (beat_valid || rsp_push_r);

  // Send one containment NP at a time towards the drain queue. Its room flag counts only entries
  // already pushed, so the next NP waits until the one in the report pipeline has been pushed.
  assign np_room = i_drain_ready && rsp_event_r != EVENT_NP &&
      !(o_err_valid && o_err.kind == EV_CONTAIN_NP);
  assign lost_ok = np_room && rsp_event_r == EVENT_NONE;

  // Report drops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_err <= '0;
    end else begin
      o_err_valid <= rsp_event_r != EVENT_NONE || lost_np;
      o_err.kind <= rsp_event_r == EVENT_MPS ? EV_EGRESS_MPS : EV_CONTAIN_NP;
      o_err.src_port <= lost_np ? lost_src : rsp_src_r;
      o_err.hdr <= lost_np ? lost_hdr : ram_rdata[HDR_W-1:0];
    end
  end

  // Acknowledge start cells as they are staged
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack_valid <= 1'b0;
      o_ack <= '0;
    end else begin
      o_ack_valid <= wr_start && front_cell.sb.ack_req;
      o_ack.src_port <= front_cell.sb.src_port;
      o_ack.dst_port <= PORT_W'(PORT_ID);
      o_ack.vc <= front_cell.ivc.vc;
      o_ack.cls <= front_cell.ivc.cls;
      o_ack.plane <= front_cell.sb.plane;
      o_ack.tag <= front_cell.sb.tag;
    end
  end

  // Raise congestion hints
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cong <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) o_cong[c] <= cells_r[c] > CNT_W'(CONG_CELLS);
    end
  end

`ifndef SYNTHESIS
  logic [CNT_W-1:0] used_cells;
  logic [CNT_W+2:0] class_cells;
  always_comb begin
    used_cells  = CNT_W'(STG_CELLS) - CNT_W'($countones(free_r));
    class_cells = '0;
    for (int c = 0; c < NUM_IVCS; c++) class_cells = class_cells + (CNT_W + 3)'(cells_r[c]);
  end

  // Staging occupancy
  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid |-> free_r[alloc_r]);
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> !free_r[free_addr]);
  a_free_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(free_valid && wr_valid && free_addr == alloc_r));
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W + 3)'(used_cells) == class_cells);

  // Queue links
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_queue_chk
    a_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[c] != '0 |-> !free_r[head_r[c]]);
    a_tail_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[c] != '0 |-> !free_r[tail_r[c]]);
    a_single_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[c] == CNT_W'(1) |-> head_r[c] == tail_r[c]);
    a_count_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= cells_r[c]);
  end

  // Reports
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lost_np && rsp_event_r != EVENT_NONE));

  // Containment NPs enter the drain queue only with room, and one at a time
  a_np_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid && sel_event == EVENT_NP |-> np_room);
  a_np_lost_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_np |-> lost_ok);
  a_np_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && o_err.kind == EV_CONTAIN_NP |-> i_drain_ready);
  a_np_report_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && o_err.kind == EV_CONTAIN_NP |=> !(o_err_valid && o_err.kind == EV_CONTAIN_NP));

  // Nothing new starts on the link before the old beats are flushed
  a_flush_no_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid && !sel_drop |-> !purging);

  // Reader
  a_one_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid |-> !rd_busy_r);
  a_send_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid && !sel_drop |-> send_ok[sel_ivc]);

  // Acks, once per acknowledged start cell
  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_valid == $past(
      wr_start && front_cell.sb.ack_req
  ));

  // Link handshake
  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up || !link_up_r)
      o_tx_valid && !i_tx_ready |=> o_tx_valid && $stable(
      o_tx_data
  ) && $stable(
      o_tx_sop
  ) && $stable(
      o_tx_eop
  ) && $stable(
      o_tx_nullify
  ) && $stable(
      o_tx_dw_cnt
  ));
  a_dws_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_valid |-> o_tx_dw_cnt != '0 && o_tx_dw_cnt <= DW_CNT_W'(CELL_DWS));
  a_nullify_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_nullify |-> o_tx_eop);
`endif

endmodule
