// Egress port

module bpsw_tx
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int PORTS_PER_LEAF = 8
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    // Only the egress fields of the port configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t                                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  TX_LANES-1:0]                                 i_valid,
    input  cell_t      [  TX_LANES-1:0]                                 i_cell,
    output logic       [  TX_LANES-1:0]                                 o_crd,
    input  logic       [NUM_LEAVES-1:0]                                 i_ecr_valid,
    input  ecr_req_t   [NUM_LEAVES-1:0]                                 i_ecr,
    output logic                                                        o_ecg_valid,
    output ecr_grant_t                                                  o_ecg,
    output logic                                                        o_ack_valid,
    output ack_t                                                        o_ack,
    output logic                                                        o_tx_valid,
    output logic                                                        o_tx_sop,
    output logic                                                        o_tx_eop,
    output logic                                                        o_tx_nullify,
    output logic       [    CELL_W-1:0]                                 o_tx_data,
    output logic       [  DW_CNT_W-1:0]                                 o_tx_dw_cnt,
    input  logic                                                        i_tx_ready,
    input  logic       [   NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] i_pc_hdr,
    input  logic       [   NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] i_pc_data,
    input  logic       [   NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_hdr_inf,
    input  logic       [   NUM_VCS-1:0][NUM_CLASSES-1:0]                i_pc_data_inf,
    input  logic                                                        i_link_up,
    input  logic                                                        i_drain_ready,
    output logic                                                        o_err_valid,
    output err_ev_t                                                     o_err
);

  localparam int ADDR_W = STG_ADDR_W;
  localparam int CNT_W = TX_CNT_W;
  localparam int LEN_W = 11;
  localparam int MAX_PAYLOAD_DW = 128;
  localparam int WEIGHT_W = 4;
  localparam int OWED_W = $clog2(TX_LANE_CRD_INIT + 1);
  localparam int ACKQ_CNT_W = $clog2(ACKQ_DEPTH + 1);

  // Output beat: data, sop, eop, nullify, DW count, class, data credits, NP origin
  localparam int BEAT_W = CELL_W + 3 + DW_CNT_W + IVC_W + NEED_W + $bits(np_origin_t);

  typedef enum logic [1:0] {
    EVENT_NONE = 2'd0,
    EVENT_MPS  = 2'd1,
    EVENT_NP   = 2'd2
  } event_e;

  // Port state
  logic link_up_r;
  logic contained_r;
  logic vc1_en_r;
  logic [2:0] mps_r;
  logic [WEIGHT_W-1:0] weight_r[NUM_VCS];
  logic drain;

  // Staging banks, cells and links. A cell address is the bank and the row within it.
  logic [STG_BANKS-1:0][CELL_W-1:0] bank_rdata;
  logic [STG_BANKS-1:0] bank_re;
  logic [STG_BANKS-1:0] bank_we;
  logic [STG_BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic [STG_BANKS-1:0][CELL_W-1:0] bank_wdata;
  logic rd_bank_r;
  logic [CELL_W-1:0] ram_rdata;
  logic ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [STG_CELLS-1:0] free_r;
  logic [STG_CELLS-1:0] free_nxt;
  logic [STG_BANKS-1:0][BANK_ADDR_W-1:0] alloc_r;
  logic [STG_BANKS-1:0][BANK_ADDR_W-1:0] alloc_nxt;
  logic [STG_BANKS-1:0][BANK_CNT_W-1:0] used_r;
  logic [STG_BANKS-1:0][BANK_CNT_W-1:0] used_nxt;
  logic [ADDR_W-1:0] next_r[STG_CELLS];
  logic [STG_CELLS-1:0] link_r;
  logic [STG_CELLS-1:0] eop_r;
  logic [STG_CELLS-1:0] nul_r;
  logic [NEED_W-1:0] need_r[STG_CELLS];
  logic [ADDR_W-1:0] chain_r[TX_LANES][NUM_IVCS];
  logic [TX_LANES-1:0][NUM_IVCS-1:0] open_r;
  logic [TX_LANES-1:0] last_bank_r;

  // Class queues. A TLP's end cell links to the next TLP of its class.
  logic [CNT_W-1:0] count_r[NUM_IVCS];
  logic [CNT_W-1:0] cells_r[NUM_IVCS];
  logic [NUM_IVCS-1:0] head_known_r;
  logic [ADDR_W-1:0] head_addr_r[NUM_IVCS];
  logic [NUM_IVCS-1:0][NEED_W-1:0] head_need_r;
  logic [NUM_IVCS-1:0] tail_lane_r;
  logic [NUM_IVCS-1:0] tail_whole_r;
  logic [ADDR_W-1:0] tail_end_r[NUM_IVCS];
  logic [NUM_VCS-1:0][ADDR_W-1:0] p_tail_r;
  logic [NUM_IVCS-1:0] succ_valid_r;
  logic [NUM_IVCS-1:0] succ_lane_r;
  logic [ADDR_W-1:0] succ_addr_r[NUM_IVCS];
  logic [NEED_W-1:0] succ_need_r[NUM_IVCS];
  logic [NUM_IVCS-1:0] depart;
  logic [NUM_IVCS-1:0] remaining;
  logic [NUM_IVCS-1:0] load_arrive;
  logic [NUM_IVCS-1:0] load_lane;
  logic [NUM_IVCS-1:0] load_link;
  logic [NUM_IVCS-1:0] load;
  logic [NUM_IVCS-1:0][ADDR_W-1:0] load_addr;
  logic [NUM_IVCS-1:0][NEED_W-1:0] load_need;
  logic [NUM_IVCS-1:0] blocked;
  logic [NUM_VCS-1:0] p_left;
  logic [NUM_VCS-1:0][ADDR_W-1:0] p_head;
  np_origin_t [NUM_VCS-1:0] np_src;

  // Write stage, one cell per lane
  logic [TX_LANES-1:0] wr_valid;
  logic [TX_LANES-1:0] wr_start;
  logic [TX_LANES-1:0] wr_end;
  logic [TX_LANES-1:0][IVC_W-1:0] wr_ivc;
  logic [TX_LANES-1:0][CELL_W-1:0] wr_data;
  logic [TX_LANES-1:0] wr_bank;
  logic [TX_LANES-1:0][ADDR_W-1:0] wr_addr;
  logic [TX_LANES-1:0][NEED_W-1:0] wr_need;
  logic [TX_LANES-1:0] wr_succ;
  logic [LEN_W-1:0] mps_limit;

  // Link writes of each lane: the cell itself, the cell before it in its lane's chain, and the
  // end of the TLP before it in its class
  logic [TX_LANES-1:0] own_link;
  logic [TX_LANES-1:0][ADDR_W-1:0] own_next;
  logic [TX_LANES-1:0][NEED_W-1:0] own_need;
  logic [TX_LANES-1:0] prev_we;
  logic [TX_LANES-1:0][ADDR_W-1:0] prev_addr;
  logic [TX_LANES-1:0] tail_we;
  logic [TX_LANES-1:0][ADDR_W-1:0] tail_addr;

  // Link writes of the cycle before
  logic [TX_LANES-1:0] wr_valid_r;
  logic [TX_LANES-1:0][ADDR_W-1:0] wr_addr_r;
  logic [TX_LANES-1:0][NEED_W-1:0] wr_need_r;
  logic [TX_LANES-1:0] own_end_r;
  logic [TX_LANES-1:0] own_link_r;
  logic [TX_LANES-1:0][ADDR_W-1:0] own_next_r;
  logic [TX_LANES-1:0][NEED_W-1:0] own_need_r;
  logic [TX_LANES-1:0] prev_we_r;
  logic [TX_LANES-1:0][ADDR_W-1:0] prev_addr_r;
  logic [TX_LANES-1:0] tail_we_r;
  logic [TX_LANES-1:0][ADDR_W-1:0] tail_addr_r;

  // Class tail state after this cycle's cells
  logic [NUM_IVCS-1:0] tail_lane_nxt;
  logic [NUM_IVCS-1:0] tail_whole_nxt;
  logic [NUM_IVCS-1:0][ADDR_W-1:0] tail_end_nxt;
  logic [NUM_IVCS-1:0] succ_valid_nxt;
  logic [NUM_IVCS-1:0] succ_lane_nxt;
  logic [NUM_IVCS-1:0][ADDR_W-1:0] succ_addr_nxt;
  logic [NUM_IVCS-1:0][NEED_W-1:0] succ_need_nxt;
  logic [NUM_VCS-1:0][ADDR_W-1:0] p_tail_nxt;
  logic [NUM_IVCS-1:0][1:0] arrivals;

  // Granted cells still expected per lane and class, and the rest returned at a short end
  logic [TX_LANES-1:0][NUM_IVCS-1:0][CELL_CNT_W-1:0] expect_r;
  logic [TX_LANES-1:0] cut_valid;
  logic [TX_LANES-1:0][IVC_W-1:0] cut_ivc;
  logic [TX_LANES-1:0][CELL_CNT_W-1:0] cut_cells;
  logic [TX_LANES-1:0] cut_valid_r;
  logic [TX_LANES-1:0][IVC_W-1:0] cut_ivc_r;
  logic [TX_LANES-1:0][CELL_CNT_W-1:0] cut_cells_r;

  // Lane credit returns and acks
  logic [TX_LANES-1:0][OWED_W-1:0] owed_r;
  logic [TX_LANES-1:0] crd_ret;
  logic [TX_LANES-1:0] ack_push;
  tx_ack_t [TX_LANES-1:0] ack_entry;
  logic [ACKQ_CNT_W-1:0] ack_count;
  logic free_valid_r;
  logic free_bank_r;

  // Arbitration
  logic [NUM_IVCS-1:0] head_valid;
  logic [NUM_IVCS-1:0] head_next;
  logic [NUM_IVCS-1:0] head_ready;
  logic [ADDR_W-1:0] head_addr[NUM_IVCS];
  logic [NUM_IVCS-1:0][NEED_W-1:0] head_need;
  logic next_group;
  logic next_link_r;
  logic [NEED_W-1:0] next_need_r;
  logic [NUM_IVCS-1:0] head_bad;
  logic [NUM_IVCS-1:0] fc_ok;
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] fc_avail_hdr;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] fc_avail_data;
  logic [NUM_IVCS-1:0] fc_hdr_inf;
  logic [NUM_IVCS-1:0] fc_data_inf;
  logic [NUM_IVCS-1:0] lend_hdr_inf;
  logic [NUM_IVCS-1:0] lend_data_inf;
  logic [NUM_IVCS-1:0][CNT_W-1:0] staged_tlps;
  logic [NUM_IVCS-1:0][CNT_W-1:0] staged_cells;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] need_data;
  logic [NUM_IVCS-1:0] drop_ok;
  logic [NUM_IVCS-1:0] drop_whole;
  logic [NUM_IVCS-1:0] send_ok;
  logic [NUM_IVCS-1:0] send_whole;
  logic [NUM_IVCS-1:0] send_pick;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] vc_whole;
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
  logic [NUM_IVCS-1:0] drop_first;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] send_first;
  logic pick_vc;
  logic [ADDR_W-1:0] sel_addr;
  event_e sel_event;
  logic sel_free;

  // Chosen TLP, started by the reader in the next cycle
  logic pick_valid_r;
  logic pick_drop_r;
  logic [IVC_W-1:0] pick_ivc_r;
  logic [ADDR_W-1:0] pick_addr_r;
  logic [NEED_W-1:0] pick_need_r;
  np_origin_t pick_src_r;
  event_e pick_event_r;
  logic pick_take;

  // Reader
  logic rd_busy_r;
  logic rd_busy_nxt;
  logic rd_drop_r;
  logic rd_drop_nxt;
  logic [IVC_W-1:0] rd_ivc_r;
  logic [IVC_W-1:0] rd_ivc_nxt;
  logic [NEED_W-1:0] rd_credit_r;
  logic [NEED_W-1:0] rd_credit_nxt;
  np_origin_t rd_src_r;
  np_origin_t rd_src_nxt;
  logic rd_known_r;
  logic rd_known_nxt;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ADDR_W-1:0] rd_addr_nxt;
  logic [ADDR_W-1:0] rd_last_r;
  logic [ADDR_W-1:0] rd_last_nxt;
  logic rd_cell;
  logic rd_end;
  logic [ADDR_W-1:0] rd_cell_addr;
  logic pick_eop;
  logic pick_link;
  logic [ADDR_W-1:0] pick_next;
  logic [NEED_W-1:0] pick_next_need;
  logic cur_eop;
  logic cur_link;
  logic [ADDR_W-1:0] cur_next;
  logic [NEED_W-1:0] cur_next_need;
  logic cell_eop;
  logic cell_link;
  logic [ADDR_W-1:0] cell_next;
  logic [NEED_W-1:0] cell_next_need;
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
  logic [NEED_W-1:0] rsp_credit_r;
  np_origin_t rsp_src_r;
  event_e rsp_event_r;
  logic [DW_CNT_W-1:0] end_dws_r;
  logic [DW_CNT_W-1:0] end_dws;
  logic [DW_CNT_W-1:0] rsp_dws;

  // Output
  logic [BEAT_W-1:0] beat_in;
  logic [BEAT_W-1:0] beat_out;
  logic beat_valid;
  logic beat_take;
  logic beat_room;
  logic beat_room_r;
  logic queue_valid;
  logic [BEAT_W-1:0] queue_data;
  logic [1:0] queue_count;
  logic queue_push;
  logic queue_pop;
  logic out_sop;
  logic out_eop;
  logic out_nul;
  logic [IVC_W-1:0] out_ivc;
  logic [NEED_W-1:0] out_credit;
  logic [CELL_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dws;
  np_origin_t out_src;
  logic out_np;
  logic out_np_r;
  logic [HDR_W-1:0] out_hdr_r;
  np_origin_t out_src_r;
  logic beat_np;
  logic lost_np;
  logic [HDR_W-1:0] lost_hdr;
  np_origin_t lost_src;
  logic flush_r;
  logic purging;
  logic flushing;

  // Stamped UR completions for this port's requests, and those from before the last link-down
  logic link_fall;
  logic [LINK_GEN_W-1:0] link_gen_r;
  logic [TX_LANES-1:0] wr_stamped;
  logic [TX_LANES-1:0] wr_stale;
  logic [STG_CELLS-1:0] stamped_r;
  logic [STG_CELLS-1:0] stale_r;
  logic stale_any_r;
  logic [NUM_IVCS-1:0] head_stale;

  // Drain queue room
  logic drain_ready_r;
  logic np_report_r;
  logic np_room;
  logic lost_ok;

  // Register port state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= 1'b0;
      contained_r <= 1'b0;
      vc1_en_r    <= 1'b0;
      mps_r       <= MPS_128;
      weight_r[0] <= '0;
      weight_r[1] <= '0;
    end else begin
      link_up_r   <= i_link_up;
      contained_r <= i_cfg.contained;
      vc1_en_r    <= i_cfg.vc1_en;
      mps_r       <= i_cfg.mps;
      weight_r[0] <= i_cfg.vc0_weight;
      weight_r[1] <= i_cfg.vc1_weight;
    end
  end

  assign drain = contained_r || !link_up_r;

  // Lend without the partner's credit while the port drains. Every staged TLP is then dropped
  // without taking credit, and ingress queues behind the port would otherwise wait for good.
  assign lend_hdr_inf = fc_hdr_inf | {NUM_IVCS{drain}};
  assign lend_data_inf = fc_data_inf | {NUM_IVCS{drain}};

  // Decode each lane's cell. Type 1 configuration requests become Type 0 on entry.
  always_comb begin
    case (mps_r)
      MPS_128: mps_limit = LEN_W'(32);
      MPS_256: mps_limit = LEN_W'(64);
      default: mps_limit = LEN_W'(MAX_PAYLOAD_DW);
    endcase
    for (int l = 0; l < TX_LANES; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      tlp_dw0_t dw0;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [LEN_W-1:0] payload;
      wr_valid[l] = i_valid[l];
      wr_start[l] = i_valid[l] && i_cell[l].sop;
      wr_end[l]   = i_valid[l] && i_cell[l].eop;
      wr_ivc[l]   = ivc_index(i_cell[l].ivc);
      wr_data[l]  = i_cell[l].data;
      if (i_cell[l].sop && i_cell[l].sb.cfg_t0 && i_cell[l].data[28:24] == TYP_CFG1)
        wr_data[l][24] = 1'b0;
      dw0 = tlp_dw0_t'(i_cell[l].data[31:0]);
      payload = '0;
      if (dw0.fmt[1]) payload = dw0.length == '0 ? LEN_W'(1024) : LEN_W'(dw0.length);
      wr_need[l] = payload > mps_limit ? NEED_BAD : NEED_W'((payload + LEN_W'(3)) >> 2);

      // Take the link stamp off a UR completion that the switch injected, at this port or at the
      // egress port of its request
      wr_stamped[l] = wr_start[l] && i_cell[l].ivc.cls == CLS_CPL && !dw0.fmt[1] &&
          i_cell[l].sb.inj && i_cell[l].data[STAMP_VALID_BIT];
      wr_stale[l] = wr_stamped[l] &&
          (i_cell[l].data[STAMP_GEN_LSB+:LINK_GEN_W] != link_gen_r || link_fall);
      if (wr_stamped[l]) wr_data[l][STAMP_VALID_BIT:STAMP_GEN_LSB] = '0;
    end
  end

  // Mark the staged UR completions of this port stale at a link-down, and clear a cell's marks
  // when it is freed
  assign link_fall = link_up_r && !i_link_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_gen_r  <= '0;
      stamped_r   <= '0;
      stale_r     <= '0;
      stale_any_r <= 1'b0;
    end else begin
      if (link_fall) begin
        link_gen_r <= link_gen_r + 1'b1;
        stale_r    <= stale_r | stamped_r;
      end
      if (free_valid) begin
        stamped_r[free_addr] <= 1'b0;
        stale_r[free_addr]   <= 1'b0;
      end
      for (int l = 0; l < TX_LANES; l++) begin
        if (wr_valid[l]) begin
          stamped_r[wr_addr[l]] <= wr_stamped[l];
          stale_r[wr_addr[l]]   <= wr_stale[l];
        end
      end
      stale_any_r <= |stale_r;
    end
  end

  // Choose banks. Two cells split over the banks; one cell goes to the emptier bank. Egress
  // credit is lent so that a bank with no room never meets two cells.
  always_comb begin
    if (wr_valid[0] && wr_valid[1]) begin
      wr_bank[0] = !last_bank_r[0];
      wr_bank[1] = last_bank_r[0];
    end else begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (used_r[0] != used_r[1]) wr_bank[l] = used_r[1] < used_r[0];
        else wr_bank[l] = !last_bank_r[l];
      end
    end
    for (int l = 0; l < TX_LANES; l++) wr_addr[l] = {wr_bank[l], alloc_r[wr_bank[l]]};
  end

  // Write the banks
  always_comb begin
    bank_we = '0;
    bank_waddr = alloc_r;
    bank_wdata = wr_data;
    for (int l = 0; l < TX_LANES; l++) begin
      if (wr_valid[l]) begin
        bank_we[wr_bank[l]] = 1'b1;
        bank_wdata[wr_bank[l]] = wr_data[l];
      end
    end
    for (int b = 0; b < STG_BANKS; b++) bank_re[b] = ram_re && ram_raddr[ADDR_W-1] == 1'(b);
  end

  for (genvar b = 0; b < STG_BANKS; b++) begin : g_bank
    bpsw_ram_1r1w #(
        .DEPTH(STG_BANK_CELLS),
        .WIDTH(CELL_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b]),
        .i_re   (bank_re[b]),
        .i_raddr(ram_raddr[BANK_ADDR_W-1:0]),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (ram_re) rd_bank_r <= ram_raddr[ADDR_W-1];
  end

  assign ram_rdata = bank_rdata[rd_bank_r];

  // Allocate the lowest free cell of each bank for the next write. Cells freed this cycle are left
  // out, so the search does not wait on the reader. The bank counts and the lender see a freed
  // cell a cycle later, when it can be allocated. Only the allocated cell of a bank can be written,
  // so both outcomes are searched from the registers and the lane valids only choose between them.
  always_comb begin
    free_nxt = free_r;
    for (int l = 0; l < TX_LANES; l++) begin
      if (wr_valid[l]) free_nxt[wr_addr[l]] = 1'b0;
    end
    if (free_valid) free_nxt[free_addr] = 1'b1;
    for (int b = 0; b < STG_BANKS; b++) begin
      logic [STG_BANK_CELLS-1:0] bank_free;
      logic [STG_BANK_CELLS-1:0] bank_rest;
      logic [BANK_ADDR_W-1:0] keep_addr;
      logic [BANK_ADDR_W-1:0] rest_addr;
      bank_free = free_r[b*STG_BANK_CELLS+:STG_BANK_CELLS];
      bank_rest = bank_free & ~(STG_BANK_CELLS'(1) << alloc_r[b]);
      keep_addr = '0;
      rest_addr = '0;
      for (int i = STG_BANK_CELLS - 1; i >= 0; i--) begin
        if (bank_free[i]) keep_addr = BANK_ADDR_W'(i);
        if (bank_rest[i]) rest_addr = BANK_ADDR_W'(i);
      end
      alloc_nxt[b] = bank_we[b] ? rest_addr : keep_addr;
      used_nxt[b]  = used_r[b];
      for (int l = 0; l < TX_LANES; l++) begin
        if (wr_valid[l] && wr_bank[l] == 1'(b)) used_nxt[b] = used_nxt[b] + BANK_CNT_W'(1);
      end
      if (free_valid_r && free_bank_r == 1'(b)) used_nxt[b] = used_nxt[b] - BANK_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      alloc_r      <= '0;
      used_r       <= '0;
      last_bank_r  <= '0;
      free_valid_r <= 1'b0;
      free_bank_r  <= 1'b0;
    end else begin
      free_r       <= free_nxt;
      alloc_r      <= alloc_nxt;
      used_r       <= used_nxt;
      free_valid_r <= free_valid;
      free_bank_r  <= free_addr[ADDR_W-1];
      for (int l = 0; l < TX_LANES; l++) if (wr_valid[l]) last_bank_r[l] <= wr_bank[l];
    end
  end

  // Find heads ready to leave
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) head_valid[c] = count_r[c] != '0 && head_known_r[c];
  end

  // Offer the next TLP of the class the reader is ending, ahead of its head load, so that a class
  // can send back to back without a gap that would hand the round to the other VC. An NP or Cpl
  // that starts an ordering group keeps the gap, because its blocked flag is known only once
  // loaded.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      head_next[c] = count_r[c] != '0 && !head_known_r[c] && !pick_valid_r && rd_busy_r &&
          rd_known_r && !rd_drop_r && cur_eop && next_link_r && rd_ivc_r == IVC_W'(c) &&
          (c % NUM_CLASSES == int'(CLS_P) || !next_group) &&
          (c % NUM_CLASSES != int'(CLS_CPL) || !stale_any_r);
      head_ready[c] = head_valid[c] || head_next[c];
      head_addr[c] = head_known_r[c] ? head_addr_r[c] : cur_next;
      head_need[c] = head_known_r[c] ? head_need_r[c] : next_need_r;
      head_stale[c] = c % NUM_CLASSES == int'(CLS_CPL) && head_valid[c] && stale_r[head_addr_r[c]];
    end
  end

  // Copy the link and its data credits of the cell the reader points to next, so the link
  // credit check of an early offer starts from flops. A link written in the same cycle is seen a
  // cycle later, which only delays the offer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_link_r <= 1'b0;
    else next_link_r <= link_r[rd_addr_nxt];
  end

  always_ff @(posedge i_clk) begin
    next_need_r <= need_r[rd_addr_nxt];
  end

  // Find departures and the classes left with queued TLPs
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      depart[c] = sel_valid && (sel_drop ? drop_first[c] :
          pick_vc == 1'(c / NUM_CLASSES) && send_first[c/NUM_CLASSES][c%NUM_CLASSES]);
      remaining[c] = count_r[c] > CNT_W'(1) || (count_r[c] == CNT_W'(1) && !depart[c]);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      p_left[v] = remaining[v*NUM_CLASSES];
      p_head[v] = head_addr[v*NUM_CLASSES];
    end
  end

  // Append the cells of both lanes, lane 0 first. A start cell whose class is not empty follows
  // the class tail; when that tail is still arriving on the other lane, the link waits for its
  // end cell. Lane 1 sees what lane 0 changed in the same cycle.
  always_comb begin
    logic [NUM_IVCS-1:0] queued;
    logic [  ADDR_W-1:0] chain  [TX_LANES][NUM_IVCS];
    tail_lane_nxt  = tail_lane_r;
    tail_whole_nxt = tail_whole_r;
    succ_valid_nxt = succ_valid_r;
    succ_lane_nxt  = succ_lane_r;
    p_tail_nxt     = p_tail_r;
    for (int c = 0; c < NUM_IVCS; c++) begin
      tail_end_nxt[c]  = tail_end_r[c];
      succ_addr_nxt[c] = succ_addr_r[c];
      succ_need_nxt[c] = succ_need_r[c];
    end
    chain = chain_r;
    queued = remaining;
    arrivals = '0;
    load_arrive = '0;
    load_lane = '0;
    own_link = '0;
    own_next = '0;
    own_need = '0;
    prev_we = '0;
    prev_addr = '0;
    tail_we = '0;
    tail_addr = '0;
    wr_succ = '0;
    for (int l = 0; l < TX_LANES; l++) begin
      logic [IVC_W-1:0] c;
      c = wr_ivc[l];
      if (wr_valid[l]) begin
        if (wr_start[l]) begin
          wr_succ[l] = queued[c];
          if (!queued[c]) begin
            load_arrive[c] = 1'b1;
            load_lane[c]   = 1'(l);
          end
          queued[c]   = 1'b1;
          arrivals[c] = arrivals[c] + 2'd1;
          if (wr_succ[l] && tail_whole_nxt[c]) begin
            tail_we[l]   = 1'b1;
            tail_addr[l] = tail_end_nxt[c];
          end
          if (wr_succ[l] && !tail_whole_nxt[c]) begin
            succ_valid_nxt[c] = 1'b1;
            succ_lane_nxt[c]  = tail_lane_nxt[c];
            succ_addr_nxt[c]  = wr_addr[l];
            succ_need_nxt[c]  = wr_need[l];
          end
          tail_lane_nxt[c]  = 1'(l);
          tail_whole_nxt[c] = wr_end[l];
          tail_end_nxt[c]   = wr_addr[l];
          if (c == IVC_W'(CLS_P)) p_tail_nxt[0] = wr_addr[l];
          if (c == IVC_W'(NUM_CLASSES + int'(CLS_P))) p_tail_nxt[1] = wr_addr[l];
        end else begin
          prev_we[l]   = 1'b1;
          prev_addr[l] = chain[l][c];
          if (wr_end[l]) begin
            own_link[l] = succ_valid_nxt[c] && succ_lane_nxt[c] == 1'(l);
            own_next[l] = succ_addr_nxt[c];
            own_need[l] = succ_need_nxt[c];
            if (tail_lane_nxt[c] == 1'(l)) begin
              tail_whole_nxt[c] = 1'b1;
              tail_end_nxt[c]   = wr_addr[l];
            end
            if (succ_lane_nxt[c] == 1'(l)) succ_valid_nxt[c] = 1'b0;
          end
        end
        chain[l][c] = wr_addr[l];
      end
    end
  end

  // Register the link writes. The class of a lane's cell arrives late, and its tail choice cannot
  // also decode a link entry in the same cycle. A link is then seen two cycles after its cell
  // arrives, which is still before the reader can reach the cell.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
      prev_we_r  <= '0;
      tail_we_r  <= '0;
    end else begin
      wr_valid_r <= wr_valid;
      prev_we_r  <= prev_we;
      tail_we_r  <= tail_we;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r   <= wr_addr;
    wr_need_r   <= wr_need;
    own_end_r   <= wr_end & ~wr_start;
    own_link_r  <= own_link;
    own_next_r  <= own_next;
    own_need_r  <= own_need;
    prev_addr_r <= prev_addr;
    tail_addr_r <= tail_addr;
  end

  // Write the links, lane 0 first, so that a link written by lane 1 in the same cycle wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= '0;
    end else begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (wr_valid_r[l]) link_r[wr_addr_r[l]] <= own_link_r[l];
        if (prev_we_r[l]) link_r[prev_addr_r[l]] <= 1'b1;
        if (tail_we_r[l]) link_r[tail_addr_r[l]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < TX_LANES; l++) begin
      if (wr_valid_r[l] && own_end_r[l]) begin
        next_r[wr_addr_r[l]] <= own_next_r[l];
        need_r[wr_addr_r[l]] <= own_need_r[l];
      end
      if (prev_we_r[l]) next_r[prev_addr_r[l]] <= wr_addr_r[l];
      if (tail_we_r[l]) begin
        next_r[tail_addr_r[l]] <= wr_addr_r[l];
        need_r[tail_addr_r[l]] <= wr_need_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < TX_LANES; l++) begin
      if (wr_valid[l]) begin
        eop_r[wr_addr[l]] <= i_cell[l].eop;
        nul_r[wr_addr[l]] <= i_cell[l].nullify;
        chain_r[l][wr_ivc[l]] <= wr_addr[l];
      end
    end
  end

  // Track class tails and open TLPs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_lane_r  <= '0;
      tail_whole_r <= '0;
      succ_valid_r <= '0;
      succ_lane_r  <= '0;
      open_r       <= '0;
    end else begin
      tail_lane_r  <= tail_lane_nxt;
      tail_whole_r <= tail_whole_nxt;
      succ_valid_r <= succ_valid_nxt;
      succ_lane_r  <= succ_lane_nxt;
      for (int l = 0; l < TX_LANES; l++) begin
        if (wr_valid[l]) open_r[l][wr_ivc[l]] <= !wr_end[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      tail_end_r[c]  <= tail_end_nxt[c];
      succ_addr_r[c] <= succ_addr_nxt[c];
      succ_need_r[c] <= succ_need_nxt[c];
    end
    p_tail_r <= p_tail_nxt;
  end

  // Find new heads. A TLP offered before its load and sent at once is not loaded.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      load_link[c] = rd_end && rd_ivc_nxt == IVC_W'(c) && cell_link && !(depart[c] && head_next[c]);
      load[c] = load_arrive[c] || load_link[c];
      load_addr[c] = load_link[c] ? cell_next : wr_addr[load_lane[c]];
      load_need[c] = load_link[c] ? cell_next_need : wr_need[load_lane[c]];
    end
  end

  // Load class heads as they arrive into an empty class or as the reader passes the end of the
  // TLP before them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_known_r <= '0;
      for (int c = 0; c < NUM_IVCS; c++) begin
        count_r[c] <= '0;
        cells_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        logic [CNT_W-1:0] written;
        written = '0;
        for (int l = 0; l < TX_LANES; l++) begin
          if (wr_valid[l] && wr_ivc[l] == IVC_W'(c)) written = written + CNT_W'(1);
        end
        if (load[c]) head_known_r[c] <= 1'b1;
        else if (depart[c]) head_known_r[c] <= 1'b0;
        count_r[c] <= count_r[c] - CNT_W'(depart[c]) + CNT_W'(arrivals[c]);
        cells_r[c] <= cells_r[c] + written - CNT_W'(free_valid && free_ivc == IVC_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (load[c]) begin
        head_addr_r[c] <= load_addr[c];
        head_need_r[c] <= load_need[c];
      end
    end
  end

  // Keep NP and Cpl behind older P of their VC
  bpsw_tx_order u_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arrive     (wr_start),
      .i_arrive_ivc (wr_ivc),
      .i_arrive_addr(wr_addr),
      .i_depart     (depart),
      .i_p_head     (p_head),
      .i_p_tail     (p_tail_r),
      .i_p_left     (p_left),
      .i_load       (load),
      .i_load_arrive(load_arrive),
      .i_load_lane  (load_lane),
      .i_load_pick  (pick_take),
      .i_pick_next  (pick_next),
      .i_cur_next   (cur_next),
      .i_head_next  (head_next),
      .o_next_group (next_group),
      .o_blocked    (blocked)
  );

  // Keep the ingress port and its link-down count of each queued NP for its containment report
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_srcq
    localparam int NP = v * NUM_CLASSES + int'(CLS_NP);
    logic [TX_LANES-1:0] push;
    np_origin_t [TX_LANES-1:0] src;
    always_comb begin
      for (int l = 0; l < TX_LANES; l++) begin
        push[l] = wr_start[l] && wr_ivc[l] == IVC_W'(NP);
        src[l].port = i_cell[l].sb.src_port;
        src[l].link_gen = i_cell[l].sb.link_gen;
      end
    end
    bpsw_tx_srcq u_srcq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push),
        .i_src  (src),
        .i_pop  (depart[NP]),
        .o_src  (np_src[v])
    );
  end

  // Track the granted cells of each arriving TLP, counted from its header by the rule the leaf
  // spent them by, and return what a TLP cut short did not use at its end cell
  always_comb begin
    for (int l = 0; l < TX_LANES; l++) begin
      logic [CELL_CNT_W-1:0] left;
      left = wr_start[l] ? tlp_cells(i_cell[l].data[31:0]) : expect_r[l][wr_ivc[l]];
      left = left - CELL_CNT_W'(1);
      cut_valid[l] = wr_end[l] && left != '0;
      cut_ivc[l] = wr_ivc[l];
      cut_cells[l] = left;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < TX_LANES; l++) begin
      if (wr_valid[l]) begin
        expect_r[l][wr_ivc[l]] <= (wr_start[l] ? tlp_cells(i_cell[l].data[31:0]) :
                                   expect_r[l][wr_ivc[l]]) - CELL_CNT_W'(1);
      end
    end
  end

  // Register the cells a short TLP returns. The count comes from the lane input through the
  // header decode, too late to add into the lender's balance in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cut_valid_r <= '0;
    else cut_valid_r <= cut_valid;
  end

  always_ff @(posedge i_clk) begin
    cut_ivc_r   <= cut_ivc;
    cut_cells_r <= cut_cells;
  end

  // Pass the staged TLPs and cells of each class
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      staged_tlps[c]  = count_r[c];
      staged_cells[c] = cells_r[c];
    end
  end

  // Lend staging cells to the leaves
  bpsw_tx_ecr #(
      .PORT_ID       (PORT_ID),
      .PORTS_PER_LEAF(PORTS_PER_LEAF)
  ) u_ecr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ecr_valid   (i_ecr_valid),
      .i_ecr         (i_ecr),
      .i_free_valid  (free_valid),
      .i_free_ivc    (free_ivc),
      .i_cut_valid   (cut_valid_r),
      .i_cut_ivc     (cut_ivc_r),
      .i_cut_cells   (cut_cells_r),
      .i_depart_valid(sel_valid),
      .i_depart_ivc  (sel_ivc),
      .i_staged_tlps (staged_tlps),
      .i_staged_cells(staged_cells),
      .i_bank_used   (used_r),
      .i_avail_hdr   (fc_avail_hdr),
      .i_avail_data  (fc_avail_data),
      .i_hdr_inf     (lend_hdr_inf),
      .i_data_inf    (lend_data_inf),
      .i_weight      ({weight_r[1], weight_r[0]}),
      .o_ecg_valid   (o_ecg_valid),
      .o_ecg         (o_ecg)
  );

  // Queue acks of start cells, lane 0 first
  always_comb begin
    for (int l = 0; l < TX_LANES; l++) begin
      ack_push[l] = wr_start[l] && i_cell[l].sb.ack_req;
      ack_entry[l].src_port = i_cell[l].sb.src_port;
      ack_entry[l].vc = i_cell[l].ivc.vc;
      ack_entry[l].cls = i_cell[l].ivc.cls;
      ack_entry[l].plane = i_cell[l].sb.plane;
      ack_entry[l].tag = i_cell[l].sb.tag;
    end
  end

  bpsw_tx_ackq #(
      .PORT_ID(PORT_ID)
  ) u_ackq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ack_push),
      .i_ack      (ack_entry),
      .o_ack_valid(o_ack_valid),
      .o_ack      (o_ack),
      .o_count    (ack_count)
  );

  // Return a lane credit for every cell written, one a lane a cycle. Returns wait while acks
  // queue up, because two start cells a cycle can arrive and the ack network takes one.
  always_comb begin
    for (int l = 0; l < TX_LANES; l++) begin
      crd_ret[l] = (owed_r[l] != '0 || wr_valid[l]) && ack_count < ACKQ_CNT_W'(ACKQ_HOLD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      o_crd  <= '0;
    end else begin
      for (int l = 0; l < TX_LANES; l++) begin
        owed_r[l] <= owed_r[l] + OWED_W'(wr_valid[l]) - OWED_W'(crd_ret[l]);
      end
      o_crd <= crd_ret;
    end
  end

  // Link credits
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) need_data[c] = FC_DATA_W'(head_need[c]);
  end

  bpsw_tx_fc u_fc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (link_up_r),
      .i_vc1_en       (vc1_en_r),
      .i_pc_hdr       (i_pc_hdr),
      .i_pc_data      (i_pc_data),
      .i_pc_hdr_inf   (i_pc_hdr_inf),
      .i_pc_data_inf  (i_pc_data_inf),
      .i_consume_valid(sel_valid && !sel_drop),
      .i_consume_ivc  (sel_ivc),
      .i_consume_data (need_data[sel_ivc]),
      .i_refund_valid (beat_take && !purging && out_eop && out_nul),
      .i_refund_ivc   (out_ivc),
      .i_refund_data  (FC_DATA_W'(out_credit)),
      .i_need_data    (need_data),
      .o_ok           (fc_ok),
      .o_avail_hdr    (fc_avail_hdr),
      .o_avail_data   (fc_avail_data),
      .o_hdr_inf      (fc_hdr_inf),
      .o_data_inf     (fc_data_inf)
  );

  // Find heads that may leave. NP and Cpl never pass an older P here, even with RO, because the
  // cell does not carry the ingress port's RO enable.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      head_bad[c] = head_need[c] == NEED_BAD;
      drop_ok[c]  = head_valid[c] && !blocked[c] && (drain || head_bad[c] || head_stale[c]);
      if (drain && c % NUM_CLASSES == int'(CLS_NP)) drop_ok[c] = drop_ok[c] && np_room;
      send_ok[c] = head_ready[c] && !drain && !head_bad[c] && !head_stale[c] &&
          (head_next[c] || !blocked[c]) && fc_ok[c];
      send_whole[c] = send_ok[c] && open_r[0][c] == 1'b0 && open_r[1][c] == 1'b0;
      drop_whole[c] = drop_ok[c] && open_r[0][c] == 1'b0 && open_r[1][c] == 1'b0;
    end
    // Prefer classes with nothing still arriving, so a TLP whose cells trickle in does not hold
    // the link or the reader. The preference stays inside a VC to keep it from overriding the
    // VC weights.
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_whole[v] = send_whole[v*NUM_CLASSES+:NUM_CLASSES];
      send_pick[v*NUM_CLASSES+:NUM_CLASSES] = |vc_whole[v] ? vc_whole[v] :
          send_ok[v*NUM_CLASSES+:NUM_CLASSES];
      vc_ok[v] = |send_ok[v*NUM_CLASSES+:NUM_CLASSES];
    end
  end

  // Pick the first wanted entry at or after the pointer, wrapping round, as a one-hot vector
  function automatic logic [NUM_IVCS-1:0] first_from(logic [NUM_IVCS-1:0] want,
                                                     logic [IVC_W-1:0] ptr);
    logic [NUM_IVCS-1:0] upper;
    upper = want & ~((NUM_IVCS'(1) << ptr) - NUM_IVCS'(1));
    first_from = upper != '0 ? upper & (~upper + NUM_IVCS'(1)) : want & (~want + NUM_IVCS'(1));
  endfunction

  // Pick the first wanted class of a VC at or after the pointer, as a one-hot vector
  function automatic logic [NUM_CLASSES-1:0] first_class(logic [NUM_CLASSES-1:0] want,
                                                         logic [1:0] ptr);
    logic [NUM_CLASSES-1:0] upper;
    upper = want & ~((NUM_CLASSES'(1) << ptr) - NUM_CLASSES'(1));
    first_class = upper != '0 ? upper & (~upper + NUM_CLASSES'(1)) :
        want & (~want + NUM_CLASSES'(1));
  endfunction

  // Encode a one-hot vector
  function automatic logic [IVC_W-1:0] index_of(logic [NUM_IVCS-1:0] onehot);
    index_of = '0;
    for (int i = 0; i < NUM_IVCS; i++) if (onehot[i]) index_of = IVC_W'(i);
  endfunction

  // Find the first drop and the first send of each VC
  always_comb begin
    drop_first = first_from(|drop_whole ? drop_whole : drop_ok, drop_rr_r);
    for (int v = 0; v < NUM_VCS; v++) begin
      send_first[v] = first_class(send_pick[v*NUM_CLASSES+:NUM_CLASSES], cls_rr_r[v]);
    end
    pick_vc = !vc_ok[vc_r] || (turn_r >= weight_r[vc_r] && vc_ok[!vc_r]) ? !vc_r : vc_r;
  end

  // Pick one TLP: drops first, then weighted round robin between VCs
  always_comb begin
    logic [1:0] cls;
    logic [IVC_W-1:0] drop_pick;
    drop_pick = index_of(drop_first);
    cls = 2'(index_of(NUM_IVCS'(send_first[pick_vc])));
    sel_valid = 1'b0;
    sel_drop = 1'b0;
    sel_ivc = '0;
    sel_event = EVENT_NONE;
    vc_nxt = vc_r;
    turn_nxt = turn_r;
    cls_rr_nxt = cls_rr_r;
    drop_rr_nxt = drop_rr_r;
    if (sel_free && |drop_ok && !flushing) begin
      sel_valid = 1'b1;
      sel_drop = 1'b1;
      sel_ivc = drop_pick;
      drop_rr_nxt = drop_pick == IVC_W'(NUM_IVCS - 1) ? '0 : drop_pick + IVC_W'(1);
      if (!drain && head_bad[drop_pick]) sel_event = EVENT_MPS;
      else if (drop_pick == IVC_W'(CLS_NP) || drop_pick == IVC_W'(NUM_CLASSES + int'(CLS_NP)))
        sel_event = EVENT_NP;
    end else if (sel_free && |vc_ok && !purging) begin
      sel_valid = 1'b1;
      sel_ivc = IVC_W'(int'(pick_vc) * NUM_CLASSES) + IVC_W'(cls);
      cls_rr_nxt[pick_vc] = cls == 2'(NUM_CLASSES - 1) ? '0 : cls + 2'd1;
      if (pick_vc != vc_r || turn_r >= weight_r[vc_r]) begin
        vc_nxt   = pick_vc;
        turn_nxt = '0;
      end else begin
        turn_nxt = turn_r + WEIGHT_W'(1);
      end
    end
  end

  assign sel_addr  = head_addr[sel_ivc];

  // Register the choice. The reader starts the TLP in the next cycle, once the output has room for
  // a send.
  assign pick_take = pick_valid_r && (pick_drop_r || beat_room);

  // Look up both cells the reader can take, so the late start decision only selects between them
  always_comb begin
    pick_eop = eop_r[pick_addr_r];
    pick_link = link_r[pick_addr_r];
    pick_next = next_r[pick_addr_r];
    pick_next_need = need_r[pick_addr_r];
    cur_eop = eop_r[rd_addr_r];
    cur_link = link_r[rd_addr_r];
    cur_next = next_r[rd_addr_r];
    cur_next_need = need_r[rd_addr_r];
    cell_eop = pick_take ? pick_eop : cur_eop;
    cell_link = pick_take ? pick_link : cur_link;
    cell_next = pick_take ? pick_next : cur_next;
    cell_next_need = pick_take ? pick_next_need : cur_next_need;
  end

  // Choose again only when the reader is sure to be free next cycle
  assign sel_free = !pick_valid_r && !rd_busy_r ||
      pick_valid_r && (pick_drop_r || beat_room) && pick_eop ||
      !pick_valid_r && rd_busy_r && rd_known_r && cur_eop && (rd_drop_r || beat_room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_drop_r  <= 1'b0;
      pick_ivc_r   <= '0;
      pick_addr_r  <= '0;
      pick_need_r  <= '0;
      pick_src_r   <= '0;
      pick_event_r <= EVENT_NONE;
    end else if (sel_valid) begin
      pick_valid_r <= 1'b1;
      pick_drop_r  <= sel_drop;
      pick_ivc_r   <= sel_ivc;
      pick_addr_r  <= sel_addr;
      pick_need_r  <= head_need[sel_ivc];
      pick_src_r   <= sel_ivc >= IVC_W'(NUM_CLASSES) ? np_src[1] : np_src[0];
      pick_event_r <= sel_event;
    end else if (pick_take) begin
      pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vc_r      <= 1'b1;
      turn_r    <= '1;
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
  // for its successor is kept, so its link slot cannot be reused. The end cell is freed when read,
  // after its link to the next TLP of the class has loaded that TLP as the head.
  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rd_drop_nxt = rd_drop_r;
    rd_ivc_nxt = rd_ivc_r;
    rd_credit_nxt = rd_credit_r;
    rd_src_nxt = rd_src_r;
    rd_known_nxt = rd_known_r;
    rd_addr_nxt = rd_addr_r;
    rd_last_nxt = rd_last_r;
    rd_cell = 1'b0;
    rd_cell_addr = rd_addr_r;
    rd_cell_drop = rd_drop_r;
    free_valid = 1'b0;
    free_addr = rd_addr_r;
    free_ivc = rd_ivc_r;

    if (pick_take) begin
      rd_cell = 1'b1;
      rd_cell_addr = pick_addr_r;
      rd_cell_drop = pick_drop_r;
      rd_drop_nxt = pick_drop_r;
      rd_ivc_nxt = pick_ivc_r;
      rd_credit_nxt = pick_need_r;
      rd_src_nxt = pick_src_r;
      free_ivc = pick_ivc_r;
    end else if (rd_busy_r && rd_known_r && (rd_drop_r || beat_room)) begin
      rd_cell = 1'b1;
    end else if (rd_busy_r && !rd_known_r && link_r[rd_last_r]) begin
      rd_known_nxt = 1'b1;
      rd_addr_nxt = next_r[rd_last_r];
      free_valid = 1'b1;
      free_addr = rd_last_r;
    end

    rd_end = rd_cell && cell_eop;
    if (rd_cell) begin
      if (cell_eop) begin
        rd_busy_nxt = 1'b0;
        free_valid  = 1'b1;
        free_addr   = rd_cell_addr;
      end else if (cell_link) begin
        rd_busy_nxt = 1'b1;
        rd_known_nxt = 1'b1;
        rd_addr_nxt = cell_next;
        free_valid = 1'b1;
        free_addr = rd_cell_addr;
      end else begin
        rd_busy_nxt  = 1'b1;
        rd_known_nxt = 1'b0;
        rd_last_nxt  = rd_cell_addr;
      end
    end
  end

  assign ram_re = rd_cell && (!rd_cell_drop || (pick_take && pick_event_r != EVENT_NONE));
  assign ram_raddr = rd_cell_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r    <= 1'b0;
      rd_drop_r    <= 1'b0;
      rd_ivc_r     <= '0;
      rd_credit_r  <= '0;
      rd_src_r     <= '0;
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
      rd_src_r     <= rd_src_nxt;
      rd_known_r   <= rd_known_nxt;
      rd_addr_r    <= rd_addr_nxt;
      rd_last_r    <= rd_last_nxt;
      rsp_push_r   <= rd_cell && !rd_cell_drop;
      rsp_sop_r    <= pick_take;
      rsp_eop_r    <= cell_eop;
      rsp_nul_r    <= nul_r[rd_cell_addr];
      rsp_ivc_r    <= rd_ivc_nxt;
      rsp_credit_r <= rd_credit_nxt;
      rsp_src_r    <= rd_src_nxt;
      rsp_event_r  <= pick_take && pick_drop_r ? pick_event_r : EVENT_NONE;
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

  // Queue beats for the link. A beat read into an empty queue goes straight to the link and is
  // queued only if the link does not take it.
  assign beat_in = {
    ram_rdata, rsp_sop_r, rsp_eop_r, rsp_nul_r, rsp_dws, rsp_ivc_r, rsp_credit_r, rsp_src_r
  };
  assign beat_valid = queue_valid || rsp_push_r;
  assign beat_out = queue_valid ? queue_data : beat_in;
  assign beat_take = beat_valid && (purging ? !beat_np || lost_ok : i_tx_ready);
  assign queue_pop = queue_valid && beat_take;
  assign queue_push = rsp_push_r && (queue_valid || !beat_take);

  // Judge the output room as if no beat left this cycle, so the reader does not wait on the link's
  // ready. The third queue entry covers the beat this can cost. The flag is registered from the
  // next queue count to keep the count add off the choice path.
  assign beat_room = beat_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_room_r <= 1'b1;
    end else begin
      beat_room_r <= 3'(queue_count) + 3'(queue_push) - 3'(queue_pop) +
          3'(rd_cell && !rd_cell_drop) < 3'd3;
    end
  end

  bpsw_tx_ofifo #(
      .WIDTH(BEAT_W)
  ) u_ofifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (beat_in),
      .i_pop  (queue_pop),
      .o_valid(queue_valid),
      .o_data (queue_data),
      .o_count(queue_count)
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
      flush_r <= purging && (beat_valid || (pick_valid_r && !pick_drop_r) ||
          (rd_busy_r && !rd_drop_r));
    end
  end

  // Track the NP on the link, so an NP lost in the queue at link-down is answered
  assign out_np   = out_ivc == IVC_W'(CLS_NP) || out_ivc == IVC_W'(NUM_CLASSES + int'(CLS_NP));
  assign beat_np  = out_sop ? out_np : out_np_r;
  assign lost_np  = beat_take && purging && beat_np;
  assign lost_hdr = out_sop ? out_data[HDR_W-1:0] : out_hdr_r;
  assign lost_src = out_sop ? out_src : out_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_np_r <= 1'b0;
    end else if (beat_take) begin
      if (purging || out_eop) out_np_r <= 1'b0;
      else if (out_sop) out_np_r <= out_np;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && out_sop) begin
      out_hdr_r <= out_data[HDR_W-1:0];
      out_src_r <= out_src;
    end
  end

  // Hold back drops while beats are flushed at link-down, so their reports cannot collide
  assign flushing = purging && beat_valid;

  // Send one containment NP at a time towards the drain queue. Its room flag is registered here and
  // counts only entries already pushed, so the next NP waits until the one in the report pipeline
  // has been pushed and seen by the flag.
  assign np_room = drain_ready_r && !(pick_valid_r && pick_event_r == EVENT_NP) &&
      rsp_event_r != EVENT_NP && !(o_err_valid && o_err.kind == EV_CONTAIN_NP) && !np_report_r;
  assign lost_ok = np_room && rsp_event_r == EVENT_NONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_ready_r <= 1'b0;
      np_report_r   <= 1'b0;
    end else begin
      drain_ready_r <= i_drain_ready;
      np_report_r   <= o_err_valid && o_err.kind == EV_CONTAIN_NP;
    end
  end

  // Report drops. The ingress port and its link-down count are kept for NPs only, the drain
  // queue needs them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_err <= '0;
    end else begin
      o_err_valid <= rsp_event_r != EVENT_NONE || lost_np;
      o_err.kind <= rsp_event_r == EVENT_MPS ? EV_EGRESS_MPS : EV_CONTAIN_NP;
      o_err.src_port <= lost_np ? lost_src.port : rsp_event_r == EVENT_NP ? rsp_src_r.port : '0;
      o_err.link_gen <= lost_np ? lost_src.link_gen :
          rsp_event_r == EVENT_NP ? rsp_src_r.link_gen : '0;
      o_err.hdr <= lost_np ? lost_hdr : ram_rdata[HDR_W-1:0];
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

  // Staging occupancy. A written cell is free, and the two cells of a cycle use both banks.
  for (genvar l = 0; l < TX_LANES; l++) begin : g_lane_chk
    a_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_valid[l] |-> free_r[wr_addr[l]] && used_r[wr_bank[l]] < BANK_CNT_W'(STG_BANK_CELLS));
    a_free_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(free_valid && wr_valid[l] && free_addr == wr_addr[l]));
    // Granted cells cover every cell that arrives
    a_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_valid[l] && !wr_start[l] |-> expect_r[l][wr_ivc[l]] != '0);
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owed_r[l] <= OWED_W'(TX_LANE_CRD_INIT));
  end
  a_two_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid[0] && wr_valid[1] |-> wr_bank[0] != wr_bank[1]);
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> !free_r[free_addr]);
  a_bank_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CNT_W + 1)'(used_r[0]) + (CNT_W + 1)'(used_r[1]) ==
      (CNT_W + 1)'(STG_CELLS - $countones(
      free_r
  )) + (CNT_W + 1)'(free_valid_r));
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W + 3)'(used_cells) == class_cells);

  // The copied link of the reader's cell matches the link itself
  a_next_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_busy_r && rd_known_r && next_link_r |-> cur_link && next_need_r == cur_next_need);

  // Queue links
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_queue_chk
    a_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_valid[c] |-> !free_r[head_addr_r[c]]);
    a_count_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[c] <= cells_r[c]);
    // A head is loaded once, from its arrival or from the link of the TLP before it
    a_one_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_arrive[c] && load_link[c]));
    // An unknown head of a class with queued TLPs waits for the reader to pass the TLP before it
    a_head_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[c] != '0 && !head_known_r[c] |->
        (pick_valid_r && pick_ivc_r == IVC_W'(c)) || (rd_busy_r && rd_ivc_r == IVC_W'(c)));
  end

  // Reports
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lost_np && rsp_event_r != EVENT_NONE));

  // Containment NPs enter the drain queue only with room, and one at a time
  a_np_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid && sel_event == EVENT_NP |-> np_room);
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r && !pick_take |=> pick_valid_r && $stable(
      pick_addr_r
  ) && $stable(
      pick_ivc_r
  ));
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_take |-> !rd_busy_r);
  a_free_sure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_free |-> !rd_busy_nxt && (!pick_valid_r || pick_take));
  // The one-hot departures match the encoded choice
  a_depart_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      depart == (sel_valid ? NUM_IVCS'(1) << sel_ivc : NUM_IVCS'(0)));
  a_send_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid && !sel_drop |-> send_ok[sel_ivc]);

  // A UR completion from before a link-down is never sent
  a_stale_stamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stale_r & ~stamped_r) == '0);
  a_stale_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid && !sel_drop |-> !stale_r[head_addr[sel_ivc]]);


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
