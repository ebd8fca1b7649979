// Tx egress credit lender

module bpsw_tx_ecr
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int PORTS_PER_LEAF = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic       [NUM_LEAVES-1:0]                  i_ecr_valid,
    input  ecr_req_t   [NUM_LEAVES-1:0]                  i_ecr,
    input  logic                                         i_free_valid,
    input  logic       [     IVC_W-1:0]                  i_free_ivc,
    input  logic       [  TX_LANES-1:0]                  i_cut_valid,
    input  logic       [  TX_LANES-1:0][      IVC_W-1:0] i_cut_ivc,
    input  logic       [  TX_LANES-1:0][ CELL_CNT_W-1:0] i_cut_cells,
    input  logic                                         i_depart_valid,
    input  logic       [     IVC_W-1:0]                  i_depart_ivc,
    input  logic       [  NUM_IVCS-1:0][   TX_CNT_W-1:0] i_staged_tlps,
    input  logic       [  NUM_IVCS-1:0][   TX_CNT_W-1:0] i_staged_cells,
    input  logic       [ STG_BANKS-1:0][ BANK_CNT_W-1:0] i_bank_used,
    input  logic       [  NUM_IVCS-1:0][   FC_HDR_W-1:0] i_avail_hdr,
    input  logic       [  NUM_IVCS-1:0][  FC_DATA_W-1:0] i_avail_data,
    input  logic       [  NUM_IVCS-1:0]                  i_hdr_inf,
    input  logic       [  NUM_IVCS-1:0]                  i_data_inf,
    input  logic       [   NUM_VCS-1:0][VC_WEIGHT_W-1:0] i_weight,
    output logic                                         o_ecg_valid,
    output ecr_grant_t                                   o_ecg
);

  localparam int LOCAL = PORT_ID % PORTS_PER_LEAF;
  localparam int HELD_W = ECR_W;
  localparam int SUM_W = HELD_W + 3;
  localparam int SPAN_W = HELD_W + 2;
  localparam int ROOM_W = $clog2(ECR_SHARED + 1);
  localparam int QCNT_W = $clog2(NUM_LEAVES + 1);
  localparam int CLAIM_WAIT = 32;
  localparam int WAIT_W = $clog2(CLAIM_WAIT + 1);
  localparam int RECALL_WAIT = 32;
  localparam int STALL_SHARED = ECR_SHARED - (ECR_ASK_MAX - ECR_RESERVE);
  localparam int RECALL_W = $clog2(RECALL_WAIT + 1);
  localparam int TURN_IDLE = 48;
  localparam int TURN_HOLD = 16;
  localparam int TURN_WAIT = 128;
  localparam int TURN_WAIT_W = $clog2(TURN_WAIT + 1);
  localparam int TURN_CNT_W = VC_WEIGHT_W + 1;
  localparam int DEBT_MAX = 3;
  localparam int DEBT_W = $clog2(DEBT_MAX + 1);

  // Link data credits that bound a lent TLP: two a cell, and at most those of a 512-byte payload,
  // because a TLP over the port's Max Payload Size is dropped without taking credit
  localparam int CELL_DATA_MAX = 2;
  localparam int TLP_DATA_MAX = 32;
  localparam int TLP_DATA_SHIFT = $clog2(TLP_DATA_MAX);
  localparam int SLACK_W = FC_DATA_W + 2;
  localparam logic [ECR_TLP_W-1:0] TLPS_ANY = '1;

  // Part of a count past a threshold, at most a limit: max(0, min(span, limit))
  function automatic logic [HELD_W-1:0] clip(logic signed [SPAN_W-1:0] span,
                                             logic [HELD_W-1:0] limit);
    if (span < 0) return '0;
    if (span > $signed({2'b00, limit})) return limit;
    return HELD_W'(span);
  endfunction

  // Credit left over a lent TLP count, as a TLP count: max(0, min(credit - lent, TLPS_ANY))
  function automatic logic [ECR_TLP_W-1:0] tlp_room(logic [SLACK_W-1:0] credit,
                                                    logic [HELD_W-1:0] lent);
    logic signed [SLACK_W:0] span;
    span = $signed({1'b0, credit}) - $signed((SLACK_W + 1)'(lent));
    if (span < 0) return '0;
    if (span > $signed((SLACK_W + 1)'(TLPS_ANY))) return TLPS_ANY;
    return ECR_TLP_W'(span);
  endfunction

  function automatic logic [ECR_TLP_W-1:0] tlp_min(logic [ECR_TLP_W-1:0] a,
                                                   logic [ECR_TLP_W-1:0] b);
    return a < b ? a : b;
  endfunction

  // TLPs that a grant counts for in the lending turn
  function automatic logic [1:0] turn_share(logic [CELL_CNT_W-1:0] cells,
                                            logic [ECR_TLP_W-1:0] tlps);
    return cells > CELL_CNT_W'(MAX_TLP_CELLS) && tlps > ECR_TLP_W'(1) ? 2'd2 : 2'd1;
  endfunction

  // Debt kept for a VC's next turns
  function automatic logic [DEBT_W-1:0] debt_cap(logic [TURN_CNT_W-1:0] tlps);
    return tlps > TURN_CNT_W'(DEBT_MAX) ? DEBT_W'(DEBT_MAX) : DEBT_W'(tlps);
  endfunction

  // Requests of this cycle, registered, and the cells and TLPs that they and the reader gave back
  logic [NUM_LEAVES-1:0] req_valid_r;
  ecr_req_t [NUM_LEAVES-1:0] req_r;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned_r;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned_tlps;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned_tlps_r;

  // Cells of each internal VC lent and not yet back: held by a leaf, in flight or staged
  logic [NUM_IVCS-1:0][HELD_W-1:0] held_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] held_nxt;
  logic [NUM_IVCS-1:0][SUM_W-1:0] back;

  // TLPs that the lent P and Cpl cells may still start, and departures from staging, delayed to
  // the cycle in which the link credit counts take them
  logic [NUM_IVCS-1:0][HELD_W-1:0] lent_tlps_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] lent_tlps_nxt;
  logic [NUM_IVCS-1:0][SUM_W-1:0] back_tlps;
  logic depart_valid_r;
  logic [IVC_W-1:0] depart_ivc_r;
  logic depart_late_r;
  logic [IVC_W-1:0] depart_late_ivc_r;

  // Pending requests per internal VC: source leaves in arrival order, and the cells and TLPs each
  // asks
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] order_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] order_nxt;
  logic [NUM_IVCS-1:0][QCNT_W-1:0] queued_r;
  logic [NUM_IVCS-1:0][QCNT_W-1:0] queued_nxt;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][CELL_CNT_W-1:0] ask_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][CELL_CNT_W-1:0] ask_nxt;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][ECR_TLP_W-1:0] ask_tlps_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][ECR_TLP_W-1:0] ask_tlps_nxt;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] head_ask_r;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] head_ask_nxt;
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] head_tlps_r;
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] head_tlps_nxt;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0] pending_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0] pending_nxt;

  // Registered class state: TLPs offered to the head (its covered count, or one beyond credit),
  // whether it would be covered by the staged TLPs alone, the head's use of the shared remainder,
  // and what the pool holds with the head granted
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] offer_tlps_r;
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] cover_tlps_nxt;
  logic [NUM_IVCS-1:0] covered_r;
  logic [NUM_IVCS-1:0] staged_ok_r;
  logic [NUM_IVCS-1:0] staged_ok_nxt;
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] offer_tlps_nxt;

  // Classes lent beyond the partner's credit, whose cells may stay as long as the partner holds
  // it, and the heads that may still be lent so within STALL_SHARED cells of the remainder
  logic [NUM_IVCS-1:0] beyond_nxt;
  logic [NUM_IVCS-1:0] stays_nxt;
  logic [NUM_IVCS-1:0] stays_r;
  logic [NUM_IVCS-1:0] safe_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] over_r;
  logic [SUM_W-1:0] stay_total_nxt;
  logic [SUM_W-1:0] stay_total_r;
  logic [NUM_IVCS-1:0] spare_ok;
  logic [NUM_IVCS-1:0][HELD_W-1:0] over_nxt;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] extra_r;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] extra_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] pool_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] pool_nxt;
  logic [NUM_IVCS-1:0] np_fit_r;
  logic [NUM_IVCS-1:0] np_fit_nxt;
  logic [ROOM_W-1:0] room_r;
  logic [ROOM_W-1:0] room_nxt;

  // Claim on the shared remainder, held by a class whose head does not fit
  logic claim_valid_r;
  logic claim_valid_nxt;
  logic [IVC_W-1:0] claim_ivc_r;
  logic [IVC_W-1:0] claim_ivc_nxt;
  logic [IVC_W-1:0] claim_rr_r;
  logic [IVC_W-1:0] claim_rr_nxt;
  logic [NUM_IVCS-1:0] short_head;
  logic [NUM_IVCS-1:0][WAIT_W-1:0] short_wait_r;
  logic [NUM_IVCS-1:0] long_short;
  logic [NUM_IVCS-1:0] allowed;
  logic [NUM_IVCS-1:0] crowds;
  logic [NUM_IVCS-1:0] claim_holds;

  // Recall of the balances that the leaves keep for this port
  logic [NUM_IVCS-1:0][RECALL_W-1:0] head_wait_r;
  logic [NUM_IVCS-1:0] recall_due;
  logic [RECALL_W-1:0] recall_gap_r;
  logic recall;

  // Lending turn between the VCs
  logic turn_vc_r;
  logic [VC_WEIGHT_W-1:0] turn_count_r;
  logic turn_done_r;
  logic [NUM_VCS-1:0][DEBT_W-1:0] turn_debt_r;
  logic [1:0] turn_tlps;
  logic [1:0] other_tlps;
  logic [TURN_CNT_W-1:0] owed;
  logic [TURN_CNT_W-1:0] owed_rest;
  logic [TURN_CNT_W-1:0] late;
  logic [TURN_CNT_W-1:0] turn_after;
  logic turn_last;
  logic turn_over;
  logic [TURN_WAIT_W-1:0] turn_wait_r;
  logic turn_grant;
  logic turn_pass;
  logic turn_active;
  logic [NUM_VCS-1:0] vc_asks;
  logic [NUM_VCS-1:0][CELL_CNT_W-1:0] last_cells_r;
  logic [NUM_VCS-1:0][CELL_CNT_W-1:0] last_cells_nxt;
  logic [NUM_VCS-1:0][IVC_W-1:0] last_ivc_r;
  logic [NUM_VCS-1:0][IVC_W-1:0] last_ivc_nxt;
  logic [NUM_VCS-1:0][CELL_CNT_W-1:0] hold_need_r;
  logic [NUM_VCS-1:0][CELL_CNT_W-1:0] hold_need_nxt;
  logic hold_on;
  logic turn_keep;

  // Grant choice
  logic [NUM_IVCS-1:0] fits;
  logic [NUM_IVCS-1:0][NUM_IVCS-1:0] pair_over;
  logic [NUM_IVCS-1:0] hold_over;
  logic [NUM_IVCS-1:0] least_r;
  logic [NUM_IVCS-1:0] least;
  logic [NUM_IVCS-1:0][ECR_TLP_W-1:0] grant_tlps_r;
  logic granted_r;
  logic [NUM_IVCS-1:0][LEAF_W-1:0] head_leaf;
  logic [NUM_IVCS-1:0] grant;
  logic [IVC_W-1:0] rr_r;
  logic [IVC_W-1:0] rr_nxt;
  logic [SUM_W-1:0] bank_gap;

  // Take the requests addressed to this port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_LEAVES; s++) begin
        req_valid_r[s] <= i_ecr_valid[s] && i_ecr[s].dst_local == LOCAL_W'(LOCAL);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_r <= i_ecr;
  end

  // Add up the cells and TLPs given back by the leaves and the cells freed from staging, a cycle
  // ahead of the lent counts that take them
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      returned[c] = SUM_W'(i_free_valid && i_free_ivc == IVC_W'(c));
      returned_tlps[c] = '0;
      for (int s = 0; s < NUM_LEAVES; s++) begin
        if (i_ecr_valid[s] && i_ecr[s].dst_local == LOCAL_W'(LOCAL) && i_ecr[s].ivc == IVC_W'(c))
        begin
          returned[c] = returned[c] + SUM_W'(i_ecr[s].give);
          returned_tlps[c] = returned_tlps[c] + SUM_W'(i_ecr[s].give_tlps);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= '0;
      returned_tlps_r <= '0;
    end else begin
      returned_r <= returned;
      returned_tlps_r <= returned_tlps;
    end
  end

  // Delay each departure by the two cycles that the link credit counts take for its TLP, so the
  // lent TLP count never drops ahead of the partner's available headers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depart_valid_r <= 1'b0;
      depart_late_r  <= 1'b0;
    end else begin
      depart_valid_r <= i_depart_valid;
      depart_late_r  <= depart_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    depart_ivc_r <= i_depart_ivc;
    depart_late_ivc_r <= depart_ivc_r;
  end

  // Update the cells and TLPs lent. NP lends only its allotment and keeps no TLP count.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      back[c] = returned_r[c];
      for (int l = 0; l < TX_LANES; l++) begin
        if (i_cut_valid[l] && i_cut_ivc[l] == IVC_W'(c)) back[c] = back[c] + SUM_W'(i_cut_cells[l]);
      end
      held_nxt[c] = HELD_W'(SUM_W'(held_r[c]) + (grant[c] ? SUM_W'(head_ask_r[c]) : '0) - back[c]);

      back_tlps[c] = returned_tlps_r[c] + SUM_W'(depart_late_r && depart_late_ivc_r == IVC_W'(c));
      lent_tlps_nxt[c] = HELD_W'(SUM_W'(lent_tlps_r[c]) +
          (grant[c] ? SUM_W'(grant_tlps_r[c]) : '0) - back_tlps[c]);
      if (c % NUM_CLASSES == int'(CLS_NP)) lent_tlps_nxt[c] = '0;
    end
  end

  // Queue new requests in leaf order behind those pending, and remove a granted head
  always_comb begin
    order_nxt    = order_r;
    queued_nxt   = queued_r;
    pending_nxt  = pending_r;
    ask_nxt      = ask_r;
    ask_tlps_nxt = ask_tlps_r;
    for (int c = 0; c < NUM_IVCS; c++) begin
      head_leaf[c] = order_r[c][0];
      if (grant[c]) begin
        for (int i = 0; i < NUM_LEAVES - 1; i++) order_nxt[c][i] = order_r[c][i+1];
        queued_nxt[c] = queued_r[c] - QCNT_W'(1);
        pending_nxt[c][head_leaf[c]] = 1'b0;
      end
      for (int s = 0; s < NUM_LEAVES; s++) begin
        if (req_valid_r[s] && req_r[s].ask && req_r[s].ivc == IVC_W'(c)) begin
          order_nxt[c][queued_nxt[c][LEAF_W-1:0]] = LEAF_W'(s);
          queued_nxt[c] = queued_nxt[c] + QCNT_W'(1);
          pending_nxt[c][s] = 1'b1;
          ask_nxt[c][s] = req_r[s].cells;
          ask_tlps_nxt[c][s] = req_r[s].tlps;
        end
      end
      head_ask_nxt[c]  = ask_nxt[c][order_nxt[c][0]];
      head_tlps_nxt[c] = ask_tlps_nxt[c][order_nxt[c][0]];
    end
  end

  always_ff @(posedge i_clk) begin
    ask_r       <= ask_nxt;
    ask_tlps_r  <= ask_tlps_nxt;
    head_ask_r  <= head_ask_nxt;
    head_tlps_r <= head_tlps_nxt;
  end

  // Work out the class state of the next cycle from the next lent counts and heads and the
  // partner's credit of this cycle, so that the choice below starts from flops. A TLP's
  // departure reaches the lent TLP count in the cycle in which its consumption reaches the
  // available counts, and its cells come back no earlier, so the state never overstates the
  // credit left.
  //
  // A P or Cpl head of a cells and k TLPs is covered when the lent TLPs and k more fit in the
  // available headers, and the data of the lent cells and a more, or of the lent TLPs and k more
  // at TLP_DATA_MAX each, fits in the available data. The head is offered the most TLPs, up to
  // its ask, that are covered, or one TLP when none is. A head covered by the staged TLPs alone
  // would gain from a recall.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic signed [SPAN_W-1:0] held;
      logic signed [SPAN_W-1:0] ask;
      logic [SLACK_W-1:0] data_cells;
      logic [SLACK_W-1:0] staged_data;
      logic [SLACK_W-1:0] staged_tlp_data;
      logic [ECR_TLP_W-1:0] hdr_room;
      logic [ECR_TLP_W-1:0] data_room;
      logic staged_hdr;
      logic staged_data_ok;
      held = $signed(SPAN_W'(held_nxt[c]));
      ask = $signed(SPAN_W'(head_ask_nxt[c]));

      // Shared remainder, pool and NP allotment
      over_nxt[c] = clip(held - SPAN_W'(ECR_RESERVE), '1);
      extra_nxt[c] = CELL_CNT_W'(clip(held + ask - SPAN_W'(ECR_RESERVE), HELD_W'(head_ask_nxt[c])));
      np_fit_nxt[c] = held + ask <= SPAN_W'(ECR_NP_CELLS);

      // Partner's credit for the lent TLPs and the head
      data_cells = SLACK_W'(CELL_DATA_MAX) * (SLACK_W'(held_nxt[c]) + SLACK_W'(head_ask_nxt[c]));
      hdr_room = i_hdr_inf[c] ? TLPS_ANY : tlp_room(SLACK_W'(i_avail_hdr[c]), lent_tlps_nxt[c]);
      data_room = TLPS_ANY;
      if (!i_data_inf[c] && data_cells > SLACK_W'(i_avail_data[c]))
        data_room = tlp_room(SLACK_W'(i_avail_data[c] >> TLP_DATA_SHIFT), lent_tlps_nxt[c]);
      cover_tlps_nxt[c] = tlp_min(head_tlps_nxt[c], tlp_min(hdr_room, data_room));
      if (c % NUM_CLASSES == int'(CLS_NP)) cover_tlps_nxt[c] = head_tlps_nxt[c];
      offer_tlps_nxt[c] = cover_tlps_nxt[c] != '0 ? cover_tlps_nxt[c] : ECR_TLP_W'(1);

      // Partner's credit for the lent TLPs alone
      beyond_nxt[c] = c % NUM_CLASSES != int'(CLS_NP) && !(
          (i_hdr_inf[c] || SLACK_W'(lent_tlps_nxt[c]) <= SLACK_W'(i_avail_hdr[c])) &&
          (i_data_inf[c] || SLACK_W'(CELL_DATA_MAX) * SLACK_W'(held_nxt[c]) <= SLACK_W'(i_avail_data[c]) ||
           SLACK_W'(TLP_DATA_MAX) * SLACK_W'(lent_tlps_nxt[c]) <= SLACK_W'(i_avail_data[c])));

      // Partner's credit for the staged TLPs and one TLP of the head
      staged_data = SLACK_W'(CELL_DATA_MAX) *
          (SLACK_W'(i_staged_cells[c]) + SLACK_W'(head_ask_nxt[c]));
      staged_tlp_data = SLACK_W'(TLP_DATA_MAX) * (SLACK_W'(i_staged_tlps[c]) + SLACK_W'(1));
      staged_hdr = i_hdr_inf[c] || SLACK_W'(i_staged_tlps[c]) < SLACK_W'(i_avail_hdr[c]);
      staged_data_ok = i_data_inf[c] || staged_data <= SLACK_W'(i_avail_data[c]) ||
          staged_tlp_data <= SLACK_W'(i_avail_data[c]);
      staged_ok_nxt[c] = c % NUM_CLASSES != int'(CLS_NP) && staged_hdr && staged_data_ok;
    end
  end

  // Bound the cells that may stay. A completion waits behind every P of its VC staged ahead of
  // it, so the Cpl class of a VC whose P class is lent beyond its credit may stay too. A head that
  // its partner's credit does not cover, or a Cpl head behind such a P class, is lent only while
  // the classes that may stay then keep at most STALL_SHARED cells of the remainder, which
  // leaves every other class room for an ECR_ASK_MAX ask from its reserve. Lending a stalled class
  // that much keeps a broadcast copy or a write for a port whose partner holds its credits from
  // holding the TLPs behind it at ingress.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      stays_nxt[v*NUM_CLASSES+int'(CLS_P)] = beyond_nxt[v*NUM_CLASSES+int'(CLS_P)];
      stays_nxt[v*NUM_CLASSES+int'(CLS_CPL)] = beyond_nxt[v*NUM_CLASSES+int'(CLS_CPL)] ||
          beyond_nxt[v*NUM_CLASSES+int'(CLS_P)];
      stays_nxt[v*NUM_CLASSES+int'(CLS_NP)] = 1'b0;
    end
    stay_total_nxt = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (stays_nxt[c]) stay_total_nxt = stay_total_nxt + SUM_W'(over_nxt[c]);
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      safe_nxt[c] = c % NUM_CLASSES == int'(CLS_NP) || (cover_tlps_nxt[c] != '0 &&
          !(c % NUM_CLASSES == int'(CLS_CPL) && stays_nxt[c]));
    end
  end

  // Check the bound on what may stay for a head granted beyond its credit, from the registered
  // class state of the same cycle as its fit
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [SUM_W-1:0] after;
      int q;
      q = (c / NUM_CLASSES) * NUM_CLASSES + int'(CLS_CPL);
      after = stay_total_r + SUM_W'(extra_r[c]) + (stays_r[c] ? '0 : SUM_W'(over_r[c]));
      if (c % NUM_CLASSES == int'(CLS_P) && !stays_r[q]) after = after + SUM_W'(over_r[q]);
      spare_ok[c] = !covered_r[c] && after <= SUM_W'(STALL_SHARED);
    end
  end

  // Sum the use of the shared remainder, and the pool with each head granted
  always_comb begin
    logic [SUM_W-1:0] shared;
    logic [SUM_W-1:0] held_total;
    shared = '0;
    held_total = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      held_total = held_total + SUM_W'(held_nxt[c]);
      if (c % NUM_CLASSES != int'(CLS_NP)) shared = shared + SUM_W'(over_nxt[c]);
    end
    room_nxt = ROOM_W'(SUM_W'(ECR_SHARED) - shared);
    for (int c = 0; c < NUM_IVCS; c++) pool_nxt[c] = HELD_W'(held_total + SUM_W'(head_ask_nxt[c]));
  end

  // Record the last P or Cpl grant of each VC and the part of the remainder it would need again
  always_comb begin
    last_cells_nxt = last_cells_r;
    last_ivc_nxt   = last_ivc_r;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (grant[c] && c % NUM_CLASSES != int'(CLS_NP)) begin
        last_cells_nxt[c/NUM_CLASSES] = head_ask_r[c];
        last_ivc_nxt[c/NUM_CLASSES]   = IVC_W'(c);
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      hold_need_nxt[v] = CELL_CNT_W'(clip(
        $signed(
            SPAN_W'(held_nxt[last_ivc_nxt[v]])
        ) + $signed(
            SPAN_W'(last_cells_nxt[v])
        ) - SPAN_W'(ECR_RESERVE),
        HELD_W'(last_cells_nxt[v])
      ));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_tlps_r <= '0;
      covered_r    <= '0;
      stays_r      <= '0;
      over_r       <= '0;
      stay_total_r <= '0;
      staged_ok_r  <= '0;
      extra_r      <= '0;
      pool_r       <= '0;
      np_fit_r     <= '0;
      room_r       <= ROOM_W'(ECR_SHARED);
      last_cells_r <= '0;
      last_ivc_r   <= '0;
      hold_need_r  <= '0;
    end else begin
      offer_tlps_r <= offer_tlps_nxt;
      covered_r    <= safe_nxt;
      stays_r      <= stays_nxt;
      over_r       <= over_nxt;
      stay_total_r <= stay_total_nxt;
      staged_ok_r  <= staged_ok_nxt;
      extra_r      <= extra_nxt;
      pool_r       <= pool_nxt;
      np_fit_r     <= np_fit_nxt;
      room_r       <= room_nxt;
      last_cells_r <= last_cells_nxt;
      last_ivc_r   <= last_ivc_nxt;
      hold_need_r  <= hold_need_nxt;
    end
  end

  // Lend less while the two staging banks are uneven. Cells lent and not staged then never
  // exceed twice the free cells of the fuller bank plus one, so a cycle with two arrivals always
  // finds room in both banks.
  always_comb begin
    logic [BANK_CNT_W-1:0] diff;
    diff = i_bank_used[0] > i_bank_used[1] ? i_bank_used[0] - i_bank_used[1] :
        i_bank_used[1] - i_bank_used[0];
    bank_gap = diff > BANK_CNT_W'(1) ? SUM_W'(diff - BANK_CNT_W'(1)) : '0;
  end

  // Find the heads that fit the pool, and the pairs of heads that do not fit together
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (c % NUM_CLASSES == int'(CLS_NP)) fits[c] = np_fit_r[c];
      else fits[c] = ROOM_W'(extra_r[c]) <= room_r;
      fits[c] = fits[c] && queued_r[c] != '0 && SUM_W'(pool_r[c]) + bank_gap <= SUM_W'(STG_CELLS);
      hold_over[c] = ROOM_W'(extra_r[c]) + ROOM_W'(hold_need_r[turn_vc_r]) > room_r;
      for (int d = 0; d < NUM_IVCS; d++) begin
        pair_over[c][d] = ROOM_W'(extra_r[c]) + ROOM_W'(extra_r[d]) > room_r;
      end
    end
  end

  // Find the VCs with a covered P or Cpl head waiting. A head that its partner's credit does not
  // cover is lent only within the bound on what may stay, so it takes no turn and no claim.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_asks[v] = 1'b0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int c;
        c = v * NUM_CLASSES + k;
        if (k != int'(CLS_NP) && queued_r[c] != '0 && covered_r[c]) vc_asks[v] = 1'b1;
      end
    end
  end

  // Keep the turn active between the asks of its VC. A leaf has one ask outstanding per internal
  // VC, so a VC fed from one leaf has nothing queued for a round trip after each grant, and
  // passing the turn then would hand every other grant to the other VC.
  always_comb begin
    turn_active = !turn_done_r && (vc_asks[turn_vc_r] || turn_wait_r < TURN_WAIT_W'(TURN_IDLE));
  end

  // Keep the cells of the last ask of the VC with the turn for TURN_HOLD cycles after its grant.
  // A leaf asks again only a round trip after its grant, and a VC fed from one leaf would
  // otherwise find the remainder taken by the other VC at each ask and fall behind its weight.
  // A VC that asks less often than that has no hold for the rest of each gap, so the other VC
  // still takes what it leaves.
  always_comb begin
    hold_on = !turn_done_r && turn_wait_r < TURN_WAIT_W'(TURN_HOLD)
        && last_cells_r[turn_vc_r] != '0;
    turn_keep = vc_asks[turn_vc_r] || hold_on;
  end

  // While a claim stands, lend of the shared remainder only what the claimant does not need. A
  // large head would otherwise wait for good while smaller heads of other classes take the cells
  // as they come back. Only a class that holds nothing beyond its reserve claims.
  //
  // Likewise lend the VC without the turn only what the VC with the turn needs for its pending
  // ask, or keeps by the hold. Credit then follows the VC weights, as the link does, and the VC
  // with the larger weight keeps enough TLPs staged for its turns on the link. The claimant is
  // exempt, because it took the claim in its own turn and the classes of the VC with the turn
  // wait for it. The least need of the VC with the turn is the head that leaves the most room, so
  // a class is held back when its grant would leave too little for every such head.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic p_or_cpl;
      p_or_cpl = c % NUM_CLASSES != int'(CLS_NP);
      short_head[c] = p_or_cpl && queued_r[c] != '0 && !fits[c] && covered_r[c]
          && held_r[c] <= HELD_W'(ECR_RESERVE);
      long_short[c] = short_head[c] && short_wait_r[c] == WAIT_W'(CLAIM_WAIT);
      claim_holds[c] = p_or_cpl && claim_valid_r && claim_ivc_r != IVC_W'(c)
          && pair_over[c][claim_ivc_r];
      allowed[c] = fits[c] && (covered_r[c] || spare_ok[c]) && !claim_holds[c];
      if (p_or_cpl && 1'(c / NUM_CLASSES) != turn_vc_r && turn_keep
          && !(claim_valid_r && claim_ivc_r == IVC_W'(c)) && crowds[c])
        allowed[c] = 1'b0;
    end
  end

  // Find the classes whose grant would leave too little for every head of the VC with the turn
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      crowds[c] = hold_over[c];
      if (vc_asks[turn_vc_r]) begin
        crowds[c] = 1'b1;
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (k != int'(CLS_NP) && queued_r[int'(turn_vc_r)*NUM_CLASSES+k] != '0
              && covered_r[int'(turn_vc_r)*NUM_CLASSES+k]
              && !pair_over[c][int'(turn_vc_r)*NUM_CLASSES+k])
            crowds[c] = 1'b0;
        end
      end
    end
  end

  // Pass the turn to the other VC when it asks and the VC with the turn has had weight + 1 TLPs,
  // is idle, or has asked for TURN_WAIT cycles without a grant. A turn that has had its TLPs
  // passes as soon as the other VC asks.
  //
  // Count a grant of more than MAX_TLP_CELLS for two TLPs as two. A leaf asks for two TLPs
  // only when a second one waits, so one VC can get twice the TLPs a grant of the other, and
  // counting grants would then split the link by the ask sizes.
  //
  // Charge a VC, up to DEBT_MAX TLPs, for what it is granted beyond weight + 1 in its turn, after
  // its turn is done, or while the other VC holds an active turn, and count the charge into its
  // next turns. A grant that fits beside the needs of the turn would otherwise come on top of the
  // weighted share. A turn that starts with weight + 1 TLPs or more owed ends at once.
  always_comb begin
    turn_grant = 1'b0;
    turn_tlps  = '0;
    other_tlps = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (grant[c] && c % NUM_CLASSES != int'(CLS_NP)) begin
        if (1'(c / NUM_CLASSES) == turn_vc_r) begin
          turn_grant = 1'b1;
          turn_tlps  = turn_share(head_ask_r[c], grant_tlps_r[c]);
        end else begin
          other_tlps = turn_share(head_ask_r[c], grant_tlps_r[c]);
        end
      end
    end
    turn_after = TURN_CNT_W'(turn_count_r) + TURN_CNT_W'(turn_tlps);
    turn_last = turn_grant && !turn_done_r && turn_after > TURN_CNT_W'(i_weight[turn_vc_r]);
    turn_over = turn_after > TURN_CNT_W'(i_weight[turn_vc_r]) + TURN_CNT_W'(1);
    owed = TURN_CNT_W'(turn_debt_r[!turn_vc_r]) + TURN_CNT_W'(other_tlps);
    owed_rest = owed - TURN_CNT_W'(i_weight[!turn_vc_r]) - TURN_CNT_W'(1);
    late = TURN_CNT_W'(turn_debt_r[turn_vc_r]) + TURN_CNT_W'(turn_tlps);
    turn_pass = vc_asks[!turn_vc_r] && (!turn_active || turn_last ||
        turn_wait_r == TURN_WAIT_W'(TURN_WAIT));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_vc_r    <= 1'b0;
      turn_count_r <= '0;
      turn_done_r  <= 1'b0;
      turn_debt_r  <= '0;
      turn_wait_r  <= TURN_WAIT_W'(TURN_IDLE);
    end else if (turn_pass) begin
      turn_vc_r <= !turn_vc_r;
      if (owed > TURN_CNT_W'(i_weight[!turn_vc_r])) begin
        turn_count_r <= '0;
        turn_done_r <= 1'b1;
        turn_debt_r[!turn_vc_r] <= debt_cap(owed_rest);
      end else begin
        turn_count_r <= VC_WEIGHT_W'(owed);
        turn_done_r <= 1'b0;
        turn_debt_r[!turn_vc_r] <= '0;
      end
      if (turn_last) turn_debt_r[turn_vc_r] <= DEBT_W'(turn_over);
      else if (!turn_done_r) turn_debt_r[turn_vc_r] <= '0;
      else if (turn_grant) turn_debt_r[turn_vc_r] <= debt_cap(late);
      turn_wait_r <= '0;
    end else begin
      if (other_tlps != '0 && turn_active) begin
        turn_debt_r[!turn_vc_r] <= debt_cap(owed);
      end
      if (turn_last) begin
        turn_done_r <= 1'b1;
        turn_debt_r[turn_vc_r] <= DEBT_W'(turn_over);
      end else if (turn_grant && !turn_done_r) begin
        turn_count_r <= turn_after[VC_WEIGHT_W-1:0];
      end else if (turn_grant) begin
        turn_debt_r[turn_vc_r] <= debt_cap(late);
      end
      if (turn_grant) turn_wait_r <= '0;
      else if (turn_wait_r != TURN_WAIT_W'(TURN_WAIT)) turn_wait_r <= turn_wait_r + TURN_WAIT_W'(1);
    end
  end

  // Time how long each head has been short. A claim holds off the other P and Cpl classes, so it is
  // taken only by a head that has waited CLAIM_WAIT cycles, not by one that fits a few cycles
  // later as credit comes back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_wait_r <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (!short_head[c]) short_wait_r[c] <= '0;
        else if (short_wait_r[c] != WAIT_W'(CLAIM_WAIT))
          short_wait_r[c] <= short_wait_r[c] + WAIT_W'(1);
      end
    end
  end

  // Take the claim for the next long-waiting head, rotating over the classes, and drop it at its
  // grant or when its partner no longer covers it. While the turn is active, only a class of the
  // VC with the turn claims, so the VC with the smaller weight cannot hold off the other between
  // its turns.
  always_comb begin
    claim_valid_nxt = claim_valid_r;
    claim_ivc_nxt = claim_ivc_r;
    claim_rr_nxt = claim_rr_r;
    if (claim_valid_r && (grant[claim_ivc_r] || !covered_r[claim_ivc_r])) claim_valid_nxt = 1'b0;
    for (int n = NUM_IVCS - 1; n >= 0; n--) begin
      int c;
      c = (int'(claim_rr_r) + n) % NUM_IVCS;
      if (!claim_valid_r && long_short[c] && (1'(c / NUM_CLASSES) == turn_vc_r || !turn_active))
      begin
        claim_valid_nxt = 1'b1;
        claim_ivc_nxt = IVC_W'(c);
        claim_rr_nxt = c == NUM_IVCS - 1 ? '0 : IVC_W'(c + 1);
      end
    end
  end

  // Keep the claimant alone when it fits, else the allowed heads whose class holds the fewest
  // cells. A class that sends slowly, for example the VC with the smaller weight, would otherwise
  // fill the shared remainder with staged TLPs and leave the faster class one TLP at a time.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      least[c] = allowed[c];
      for (int d = 0; d < NUM_IVCS; d++) begin
        if (d != c && allowed[d] && held_r[d] < held_r[c]) least[c] = 1'b0;
      end
    end
    if (claim_valid_r && allowed[claim_ivc_r]) begin
      least = '0;
      least[claim_ivc_r] = 1'b1;
    end
  end

  // Register the fit and the covered TLPs of each head. A grant is made from the state of the
  // cycle before, and never in the cycle after another grant, so every check it uses counts all
  // earlier grants. Credit that came back meanwhile only makes the check stricter than needed,
  // and the partner's credit falls only by the TLPs that leave the lent count with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      least_r      <= '0;
      grant_tlps_r <= '0;
      granted_r    <= 1'b0;
    end else begin
      least_r      <= least;
      grant_tlps_r <= offer_tlps_r;
      granted_r    <= |grant;
    end
  end

  // Grant one head, round robin over internal VCs
  always_comb begin
    logic [NUM_IVCS-1:0] want;
    logic [NUM_IVCS-1:0] upper;
    want   = granted_r ? '0 : least_r;
    upper  = want & ~((NUM_IVCS'(1) << rr_r) - NUM_IVCS'(1));
    grant  = upper != '0 ? upper & (~upper + NUM_IVCS'(1)) : want & (~want + NUM_IVCS'(1));
    rr_nxt = rr_r;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (grant[c]) rr_nxt = c == NUM_IVCS - 1 ? '0 : IVC_W'(c + 1);
    end
  end

  // Time how long each head has waited for its grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (queued_r[c] == '0 || grant[c]) head_wait_r[c] <= '0;
        else if (head_wait_r[c] != RECALL_W'(RECALL_WAIT))
          head_wait_r[c] <= head_wait_r[c] + RECALL_W'(1);
      end
    end
  end

  // Recall the idle balances of this port when a P or Cpl head has waited RECALL_WAIT cycles and
  // either is covered and does not fit, or would be covered by its staged TLPs alone. Balances
  // that the leaves keep without spending them then never hold the cells or the partner's credit
  // that the head needs. The recall goes out in a cycle without a grant, at most once every
  // RECALL_WAIT cycles.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      recall_due[c] = c % NUM_CLASSES != int'(CLS_NP) && queued_r[c] != '0 &&
          head_wait_r[c] == RECALL_W'(RECALL_WAIT) &&
          (covered_r[c] ? !fits[c] : staged_ok_r[c]);
    end
    recall = |recall_due && recall_gap_r == '0 && grant == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recall_gap_r <= '0;
    else if (recall) recall_gap_r <= RECALL_W'(RECALL_WAIT);
    else if (recall_gap_r != '0) recall_gap_r <= recall_gap_r - RECALL_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      lent_tlps_r   <= '0;
      order_r       <= '0;
      queued_r      <= '0;
      pending_r     <= '0;
      rr_r          <= '0;
      claim_valid_r <= 1'b0;
      claim_ivc_r   <= '0;
      claim_rr_r    <= '0;
    end else begin
      held_r        <= held_nxt;
      lent_tlps_r   <= lent_tlps_nxt;
      order_r       <= order_nxt;
      queued_r      <= queued_nxt;
      pending_r     <= pending_nxt;
      rr_r          <= rr_nxt;
      claim_valid_r <= claim_valid_nxt;
      claim_ivc_r   <= claim_ivc_nxt;
      claim_rr_r    <= claim_rr_nxt;
    end
  end

  // Send the grant or the recall
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecg_valid <= 1'b0;
      o_ecg <= '0;
    end else begin
      o_ecg_valid  <= |grant || recall;
      o_ecg.recall <= recall;
      if (recall) begin
        o_ecg.leaf  <= '0;
        o_ecg.ivc   <= '0;
        o_ecg.cells <= '0;
        o_ecg.tlps  <= '0;
      end
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (grant[c]) begin
          o_ecg.leaf  <= head_leaf[c];
          o_ecg.ivc   <= IVC_W'(c);
          o_ecg.cells <= head_ask_r[c];
          o_ecg.tlps  <= grant_tlps_r[c];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Recompute the class state from the lent counts and the partner's credit of the cycle before,
  // as the lender judged it before its state was registered a cycle ahead
  logic [NUM_IVCS-1:0][FC_HDR_W-1:0] hdr_prev_r;
  logic [NUM_IVCS-1:0][FC_DATA_W-1:0] data_prev_r;
  logic [NUM_IVCS-1:0] hdr_inf_prev_r;
  logic [NUM_IVCS-1:0] data_inf_prev_r;
  logic [NUM_IVCS-1:0][31:0] ref_cover;
  logic [NUM_IVCS-1:0][SUM_W-1:0] ref_extra;
  logic [NUM_IVCS-1:0] ref_fits;
  logic [SUM_W-1:0] held_total;
  logic [SUM_W-1:0] shared_used;
  logic [NUM_VCS-1:0][SUM_W-1:0] ref_hold_need;
  logic [SUM_W-1:0] np_held;
  logic [NUM_IVCS-1:0] ref_beyond;
  logic [NUM_IVCS-1:0] ref_stays;
  logic [NUM_IVCS-1:0] ref_safe;
  logic [NUM_IVCS-1:0] ref_spare;
  logic [SUM_W-1:0] ref_stay_total;

  function automatic logic [SUM_W-1:0] over_reserve(logic [SUM_W-1:0] cells);
    return cells > SUM_W'(ECR_RESERVE) ? cells - SUM_W'(ECR_RESERVE) : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    hdr_prev_r <= i_avail_hdr;
    data_prev_r <= i_avail_data;
    hdr_inf_prev_r <= i_hdr_inf;
    data_inf_prev_r <= i_data_inf;
  end

  // Largest k, up to the ask, with T + k <= H and min(2 (L + a), 32 (T + k)) <= D
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      int lent;
      int tlps;
      int cells;
      ref_cover[c] = 0;
      lent = int'(held_r[c]);
      tlps = int'(lent_tlps_r[c]);
      cells = int'(head_ask_r[c]);
      for (int k = 1; k <= int'(head_tlps_r[c]); k++) begin
        int cell_data;
        int tlp_data;
        cell_data = CELL_DATA_MAX * (lent + cells);
        tlp_data  = TLP_DATA_MAX * (tlps + k);
        if ((hdr_inf_prev_r[c] || tlps + k <= int'(hdr_prev_r[c])) &&
            (data_inf_prev_r[c] || (cell_data < tlp_data ? cell_data : tlp_data) <=
             int'(data_prev_r[c])))
          ref_cover[c] = k;
      end
      if (c % NUM_CLASSES == int'(CLS_NP)) ref_cover[c] = int'(head_tlps_r[c]);
    end
  end

  always_comb begin
    held_total = '0;
    shared_used = '0;
    np_held = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      held_total = held_total + SUM_W'(held_r[c]);
      if (c % NUM_CLASSES != int'(CLS_NP))
        shared_used = shared_used + over_reserve(SUM_W'(held_r[c]));
      else np_held = np_held + SUM_W'(held_r[c]);
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [SUM_W-1:0] after;
      after = SUM_W'(held_r[c]) + SUM_W'(head_ask_r[c]);
      ref_extra[c] = over_reserve(after) - over_reserve(SUM_W'(held_r[c]));
      if (c % NUM_CLASSES == int'(CLS_NP)) ref_fits[c] = after <= SUM_W'(ECR_NP_CELLS);
      else ref_fits[c] = shared_used + ref_extra[c] <= SUM_W'(ECR_SHARED);
      ref_fits[c] = ref_fits[c] && queued_r[c] != '0 &&
          held_total + SUM_W'(head_ask_r[c]) + bank_gap <= SUM_W'(STG_CELLS);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      ref_hold_need[v] = over_reserve(SUM_W'(held_r[last_ivc_r[v]]) + SUM_W'(last_cells_r[v])) -
          over_reserve(SUM_W'(held_r[last_ivc_r[v]]));
    end
  end

  // Classes lent beyond their credit, and the heads lent within the bound on what may stay
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      int lent;
      int tlps;
      lent = int'(held_r[c]);
      tlps = int'(lent_tlps_r[c]);
      ref_beyond[c] = c % NUM_CLASSES != int'(CLS_NP) &&
          !((hdr_inf_prev_r[c] || tlps <= int'(hdr_prev_r[c])) &&
            (data_inf_prev_r[c] || CELL_DATA_MAX * lent <= int'(data_prev_r[c]) ||
             TLP_DATA_MAX * tlps <= int'(data_prev_r[c])));
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      ref_stays[v*NUM_CLASSES+int'(CLS_P)] = ref_beyond[v*NUM_CLASSES+int'(CLS_P)];
      ref_stays[v*NUM_CLASSES+int'(CLS_CPL)] = ref_beyond[v*NUM_CLASSES+int'(CLS_CPL)] ||
          ref_beyond[v*NUM_CLASSES+int'(CLS_P)];
      ref_stays[v*NUM_CLASSES+int'(CLS_NP)] = 1'b0;
    end
    ref_stay_total = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (ref_stays[c]) ref_stay_total = ref_stay_total + over_reserve(SUM_W'(held_r[c]));
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [SUM_W-1:0] after;
      int q;
      q = (c / NUM_CLASSES) * NUM_CLASSES + int'(CLS_CPL);
      ref_safe[c] = c % NUM_CLASSES == int'(CLS_NP) ||
          (ref_cover[c] != 0 && !(c % NUM_CLASSES == int'(CLS_CPL) && ref_stays[c]));
      after = ref_stay_total + ref_extra[c] + (ref_stays[c] ? '0 : over_reserve(SUM_W'(held_r[c])));
      if (c % NUM_CLASSES == int'(CLS_P) && !ref_stays[q])
        after = after + over_reserve(SUM_W'(held_r[q]));
      ref_spare[c] = !ref_safe[c] && after <= SUM_W'(STALL_SHARED);
    end
  end

  // The registered class state matches the lent counts and credit it was computed for
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_state_chk
    a_head_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queued_r[c] != '0 |-> head_ask_r[c] == ask_r[c][order_r[c][0]] &&
        head_tlps_r[c] == ask_tlps_r[c][order_r[c][0]] &&
        int'(offer_tlps_r[c]) == (ref_cover[c] != 0 ? ref_cover[c] : 1) &&
        covered_r[c] == ref_safe[c] && spare_ok[c] == ref_spare[c] &&
        SUM_W'(extra_r[c]) == ref_extra[c] &&
        SUM_W'(pool_r[c]) == held_total + SUM_W'(head_ask_r[c]) &&
        fits[c] == ref_fits[c]);
  end
  a_pool_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(room_r) == SUM_W'(ECR_SHARED) - shared_used);
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_hold_chk
    a_hold_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        SUM_W'(hold_need_r[v]) == ref_hold_need[v]);
  end

  // Every request and release belongs to an internal VC that exists
  for (genvar s = 0; s < NUM_LEAVES; s++) begin : g_req_chk
    a_ivc_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid_r[s] |-> req_r[s].ivc < IVC_W'(NUM_IVCS));
    // One request outstanding per leaf and internal VC
    a_one_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid_r[s] && req_r[s].ask |-> !pending_r[req_r[s].ivc][s]);
    a_ask_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid_r[s] && req_r[s].ask |-> req_r[s].cells != '0 &&
        req_r[s].cells <= CELL_CNT_W'(ECR_ASK_MAX) && req_r[s].tlps != '0 &&
        CELL_CNT_W'(req_r[s].tlps) <= req_r[s].cells);
  end

  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_ivc_chk
    // Nothing comes back that was not lent
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        back[c] <= SUM_W'(held_r[c]) + (grant[c] ? SUM_W'(head_ask_r[c]) : '0));
    a_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) QCNT_W'($countones(
        pending_r[c]
    )) == queued_r[c]);
    // No TLP leaves or comes back that was not lent
    if (c % NUM_CLASSES != int'(CLS_NP)) begin : g_tlp_chk
      a_tlp_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          back_tlps[c] <= SUM_W'(lent_tlps_r[c]) + (grant[c] ? SUM_W'(grant_tlps_r[c]) : '0));
      // A P or Cpl grant is covered, and for no more TLPs than asked
      a_grant_covered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          grant[c] |-> grant_tlps_r[c] != '0 && grant_tlps_r[c] <= head_tlps_r[c]);
    end
  end

  // The pool is never overdrawn, and NP never takes from the shared remainder
  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_total <= SUM_W'(STG_CELLS));
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_used <= SUM_W'(ECR_SHARED));
  a_np_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      np_held <= SUM_W'(NUM_VCS * ECR_NP_CELLS));
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_np_chk
    a_np_class_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r[v*NUM_CLASSES+int'(CLS_NP)] <= HELD_W'(ECR_NP_CELLS));
  end
  // The claim belongs to a P or Cpl class with a request pending
  a_claim_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_valid_r |-> queued_r[claim_ivc_r] != '0
      && int'(claim_ivc_r) % NUM_CLASSES != int'(CLS_NP));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  // A grant still fits when it is made
  a_grant_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |grant |-> |(grant & fits));
  // A recall shares no cycle with a grant and comes at most once every RECALL_WAIT cycles
  a_recall_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recall |-> grant == '0);
  a_recall_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recall |=> !recall [* RECALL_WAIT]);
`endif

endmodule
