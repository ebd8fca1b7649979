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
    input  logic       [ STG_BANKS-1:0][ BANK_CNT_W-1:0] i_bank_used,
    input  logic       [  NUM_IVCS-1:0][      ECR_W-1:0] i_cover,
    input  logic       [  NUM_IVCS-1:0][      ECR_W-1:0] i_clear,
    input  logic       [   NUM_VCS-1:0][VC_WEIGHT_W-1:0] i_weight,
    input  logic       [   NUM_VCS-1:0]                  i_vc_up,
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
  localparam int STALL_SHARED = ECR_SHARED - (ECR_ASK_MAX - ECR_RESERVE);
  localparam int TURN_IDLE = 48;
  localparam int TURN_HOLD = 16;
  localparam int TURN_WAIT = 128;
  localparam int TURN_WAIT_W = $clog2(TURN_WAIT + 1);
  localparam int TURN_CNT_W = VC_WEIGHT_W + 1;
  localparam int DEBT_MAX = 3;
  localparam int DEBT_W = $clog2(DEBT_MAX + 1);

  // Part of a count past a threshold, at most a limit: max(0, min(span, limit))
  function automatic logic [HELD_W-1:0] clip(logic signed [SPAN_W-1:0] span,
                                             logic [HELD_W-1:0] limit);
    if (span < 0) return '0;
    if (span > $signed({2'b00, limit})) return limit;
    return HELD_W'(span);
  endfunction

  // TLPs that a grant counts for in the lending turn
  // Least of the class values, compared in pairs so that the depth grows with the log of the
  // class count. Unused leaves of the tree hold the largest value.
  localparam int LEAST_LEAVES = 1 << $clog2(NUM_IVCS);

  function automatic logic [HELD_W-1:0] least_of(logic [NUM_IVCS-1:0][HELD_W-1:0] value);
    logic [HELD_W-1:0] level[LEAST_LEAVES];
    for (int i = 0; i < LEAST_LEAVES; i++) level[i] = i < NUM_IVCS ? value[i] : '1;
    for (int width = LEAST_LEAVES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i+1] < level[2*i] ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  function automatic logic [1:0] ask_tlps(logic [CELL_CNT_W-1:0] cells);
    return cells > CELL_CNT_W'(MAX_TLP_CELLS) ? 2'd2 : 2'd1;
  endfunction

  // Debt kept for a VC's next turns
  function automatic logic [DEBT_W-1:0] debt_cap(logic [TURN_CNT_W-1:0] tlps);
    return tlps > TURN_CNT_W'(DEBT_MAX) ? DEBT_W'(DEBT_MAX) : DEBT_W'(tlps);
  endfunction

  // Requests of this cycle, registered, and the cells they and the reader gave back
  logic [NUM_LEAVES-1:0] req_valid_r;
  ecr_req_t [NUM_LEAVES-1:0] req_r;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned;
  logic [NUM_IVCS-1:0][SUM_W-1:0] returned_r;

  // Cells of each internal VC lent and not yet back: held by a leaf, in flight or staged
  logic [NUM_IVCS-1:0][HELD_W-1:0] held_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] held_nxt;

  // Pending requests per internal VC: source leaves in arrival order and the cells each asks
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] order_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] order_nxt;
  logic [NUM_IVCS-1:0][QCNT_W-1:0] queued_r;
  logic [NUM_IVCS-1:0][QCNT_W-1:0] queued_nxt;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][CELL_CNT_W-1:0] ask_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0][CELL_CNT_W-1:0] ask_nxt;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] head_ask_r;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] head_ask_nxt;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0] pending_r;
  logic [NUM_IVCS-1:0][NUM_LEAVES-1:0] pending_nxt;

  // Class state of the next cycle, from the next lent counts, heads and covers
  logic [NUM_IVCS-1:0][ECR_W-1:0] cover_r;
  logic [NUM_IVCS-1:0] guarded_r;
  logic [NUM_IVCS-1:0] guarded_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] clear_cover;
  logic [NUM_IVCS-1:0] own_covered;
  logic [NUM_IVCS-1:0] beyond_cover;
  logic [NUM_IVCS-1:0][HELD_W-1:0] unc_full;
  logic [NUM_IVCS-1:0][HELD_W-1:0] unc_clear;
  logic [NUM_IVCS-1:0][HELD_W-1:0] rise_full;
  logic [NUM_IVCS-1:0][HELD_W-1:0] rise_clear;
  logic [NUM_IVCS-1:0][HELD_W-1:0] cpl_uncover;
  logic [NUM_IVCS-1:0][HELD_W-1:0] over_nxt;

  // Registered class state: uncovered part, its rise at a grant of the head, the head's use of
  // the shared remainder, and what the pool holds with the head granted
  logic [NUM_IVCS-1:0][HELD_W-1:0] unc_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] unc_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] rise_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] rise_nxt;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] extra_r;
  logic [NUM_IVCS-1:0][CELL_CNT_W-1:0] extra_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] pool_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] pool_nxt;
  logic [NUM_IVCS-1:0] np_fit_r;
  logic [NUM_IVCS-1:0] np_fit_nxt;
  logic [NUM_IVCS-1:0][HELD_W-1:0] spared_r;
  logic [NUM_IVCS-1:0][HELD_W-1:0] spared_nxt;
  logic [NUM_IVCS-1:0] shielded_r;
  logic [NUM_IVCS-1:0] shielded_nxt;
  logic [SUM_W-1:0] unc_total_r;
  logic [SUM_W-1:0] unc_total_nxt;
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

  // Claim on uncovered room, held by a class that only the joint bound holds back
  logic room_valid_r;
  logic room_valid_nxt;
  logic [IVC_W-1:0] room_ivc_r;
  logic [IVC_W-1:0] room_ivc_nxt;
  logic [IVC_W-1:0] room_rr_r;
  logic [IVC_W-1:0] room_rr_nxt;
  logic [NUM_IVCS-1:0] joint_held;
  logic [NUM_IVCS-1:0][WAIT_W-1:0] joint_wait_r;
  logic [NUM_IVCS-1:0] long_joint;

  // Classes that one claim holds back, and a claim taken in this cycle
  logic [NUM_IVCS-1:0] room_holds;
  logic [NUM_IVCS-1:0] claim_holds;
  logic claim_take;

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
  logic [NUM_IVCS-1:0] raises;
  logic [NUM_IVCS-1:0] own_over;
  logic [NUM_IVCS-1:0] joint_over;
  logic [NUM_IVCS-1:0] capped;
  logic [NUM_IVCS-1:0][NUM_IVCS-1:0] pair_over;
  logic [NUM_IVCS-1:0] hold_over;
  logic [NUM_IVCS-1:0] least_r;
  logic [NUM_IVCS-1:0] least;
  logic granted_r;
  logic [NUM_IVCS-1:0][LEAF_W-1:0] head_leaf;
  logic [NUM_IVCS-1:0] grant;
  logic [IVC_W-1:0] rr_r;
  logic [IVC_W-1:0] rr_nxt;
  logic [SUM_W-1:0] bank_gap;
  logic [NUM_IVCS-1:0][SUM_W-1:0] back;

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

  // Add up the cells given back by the leaves and freed from staging, a cycle ahead of the lent
  // count that takes them
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      returned[c] = SUM_W'(i_free_valid && i_free_ivc == IVC_W'(c));
      for (int s = 0; s < NUM_LEAVES; s++) begin
        if (i_ecr_valid[s] && i_ecr[s].dst_local == LOCAL_W'(LOCAL) && i_ecr[s].ivc == IVC_W'(c))
          returned[c] = returned[c] + SUM_W'(i_ecr[s].give);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) returned_r <= '0;
    else returned_r <= returned;
  end

  // Update the credit held
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      back[c] = returned_r[c];
      for (int l = 0; l < TX_LANES; l++) begin
        if (i_cut_valid[l] && i_cut_ivc[l] == IVC_W'(c)) back[c] = back[c] + SUM_W'(i_cut_cells[l]);
      end
      held_nxt[c] = HELD_W'(SUM_W'(held_r[c]) + (grant[c] ? SUM_W'(head_ask_r[c]) : '0) - back[c]);
    end
  end

  // Queue new requests in leaf order behind those pending, and remove a granted head
  always_comb begin
    order_nxt   = order_r;
    queued_nxt  = queued_r;
    pending_nxt = pending_r;
    ask_nxt     = ask_r;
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
        end
      end
      head_ask_nxt[c] = ask_nxt[c][order_nxt[c][0]];
    end
  end

  always_ff @(posedge i_clk) begin
    ask_r      <= ask_nxt;
    head_ask_r <= head_ask_nxt;
  end

  // Guard a P or Cpl class once its partner's credit has covered the remainder that an
  // ECR_ASK_MAX ask needs, until its VC goes down. Only such a class can count on its own grant
  // adding nothing uncovered, so guarding a class with less credit would hold back the others
  // without letting that class through.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      guarded_nxt[c] = guarded_r[c];
      if (!i_vc_up[c/NUM_CLASSES]) guarded_nxt[c] = 1'b0;
      else if (c % NUM_CLASSES != int'(CLS_NP) && cover_r[c] >= ECR_W'(ECR_ASK_MAX - ECR_RESERVE))
        guarded_nxt[c] = 1'b1;
    end
  end

  // Work out the class state of the next cycle. The flow-control gate gives the cover a cycle
  // ahead, so the state is registered with the lent count it describes and the choice below
  // starts from flops. The staged completions of i_clear are those of this cycle, so the next
  // cycle counts them a cycle late: a completion that has left since is counted until its cell
  // comes back to the lent count, and one that was staged ahead of a newly arrived P still leaves
  // ahead of it.
  //
  // The uncovered part of a class is its count beyond the reserve, less the cells that the
  // partner's credit surely lets leave, and its rise is what a grant of the head adds to it. The
  // completions of a VC wait behind its P, so while that P class holds cells its credit may not
  // let leave, only staged completions with no P ahead count as covered.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic signed [SPAN_W-1:0] held;
      logic signed [SPAN_W-1:0] ask;
      held = $signed(SPAN_W'(held_nxt[c]));
      ask = $signed(SPAN_W'(head_ask_nxt[c]));
      clear_cover[c] = i_clear[c] < i_cover[c] ? i_clear[c] : i_cover[c];
      own_covered[c] = held_nxt[c] <= i_cover[c];
      beyond_cover[c] = held + ask > $signed(SPAN_W'(i_cover[c]));
      over_nxt[c] = clip(held - SPAN_W'(ECR_RESERVE), '1);
      unc_full[c] = clip(held - SPAN_W'(ECR_RESERVE) - $signed(SPAN_W'(i_cover[c])), '1);
      unc_clear[c] = clip(held - SPAN_W'(ECR_RESERVE) - $signed(SPAN_W'(clear_cover[c])), '1);
      rise_full[c] = clip(held + ask - SPAN_W'(ECR_RESERVE) - $signed(SPAN_W'(i_cover[c])),
                          HELD_W'(head_ask_nxt[c]));
      rise_clear[c] = clip(held + ask - SPAN_W'(ECR_RESERVE) - $signed(SPAN_W'(clear_cover[c])),
                           HELD_W'(head_ask_nxt[c]));
      extra_nxt[c] = CELL_CNT_W'(clip(held + ask - SPAN_W'(ECR_RESERVE), HELD_W'(head_ask_nxt[c])));
      np_fit_nxt[c] = held + ask <= SPAN_W'(ECR_NP_CELLS);

      // Completion cells that a P grant beyond its cover uncovers: those counted as covered by
      // the completion class's own cover and not by its staged cells alone
      cpl_uncover[c] = clip(held - SPAN_W'(ECR_RESERVE) - $signed(SPAN_W'(clear_cover[c])),
                            HELD_W'(i_cover[c] - clear_cover[c]));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      int cpl;
      cpl = c - c % NUM_CLASSES + int'(CLS_CPL);
      unc_nxt[c]  = '0;
      rise_nxt[c] = '0;
      if (c % NUM_CLASSES == int'(CLS_P)) begin
        unc_nxt[c]  = unc_full[c];
        rise_nxt[c] = rise_full[c];
        // A P grant beyond the cover of its class is charged with the completions it uncovers
        if (own_covered[c] && beyond_cover[c]) rise_nxt[c] = rise_full[c] + cpl_uncover[cpl];
      end else if (c % NUM_CLASSES == int'(CLS_CPL)) begin
        unc_nxt[c]  = own_covered[c-int'(CLS_CPL)+int'(CLS_P)] ? unc_full[c] : unc_clear[c];
        rise_nxt[c] = own_covered[c-int'(CLS_CPL)+int'(CLS_P)] ? rise_full[c] : rise_clear[c];
      end
    end
  end

  // Sum the uncovered parts and the use of the shared remainder, find for every class the least
  // uncovered part among the other guarded classes, and the pool with each head granted
  always_comb begin
    logic [SUM_W-1:0] shared;
    logic [SUM_W-1:0] held_total;
    unc_total_nxt = '0;
    shared = '0;
    held_total = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      held_total = held_total + SUM_W'(held_nxt[c]);
      if (c % NUM_CLASSES != int'(CLS_NP)) begin
        unc_total_nxt = unc_total_nxt + SUM_W'(unc_nxt[c]);
        shared = shared + SUM_W'(over_nxt[c]);
      end
    end
    room_nxt = ROOM_W'(SUM_W'(ECR_SHARED) - shared);
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [NUM_IVCS-1:0][HELD_W-1:0] others;
      pool_nxt[c] = HELD_W'(held_total + SUM_W'(head_ask_nxt[c]));
      shielded_nxt[c] = 1'b0;
      for (int d = 0; d < NUM_IVCS; d++) begin
        others[d] = '1;
        if (d != c && guarded_nxt[d]) begin
          shielded_nxt[c] = 1'b1;
          others[d] = unc_nxt[d];
        end
      end
      spared_nxt[c] = least_of(others);
    end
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
          $signed(SPAN_W'(held_nxt[last_ivc_nxt[v]])) + $signed(SPAN_W'(last_cells_nxt[v])) -
          SPAN_W'(ECR_RESERVE), HELD_W'(last_cells_nxt[v])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_r      <= '0;
      guarded_r    <= '0;
      unc_r        <= '0;
      rise_r       <= '0;
      extra_r      <= '0;
      pool_r       <= '0;
      np_fit_r     <= '0;
      spared_r     <= '0;
      shielded_r   <= '0;
      unc_total_r  <= '0;
      room_r       <= ROOM_W'(ECR_SHARED);
      last_cells_r <= '0;
      last_ivc_r   <= '0;
      hold_need_r  <= '0;
    end else begin
      cover_r      <= i_cover;
      guarded_r    <= guarded_nxt;
      unc_r        <= unc_nxt;
      rise_r       <= rise_nxt;
      extra_r      <= extra_nxt;
      pool_r       <= pool_nxt;
      np_fit_r     <= np_fit_nxt;
      spared_r     <= spared_nxt;
      shielded_r   <= shielded_nxt;
      unc_total_r  <= unc_total_nxt;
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

  // Find the heads that the free credit covers, and those that the stall bounds hold back.
  //
  // Keep the uncovered part of a class within what the largest ask leaves over, and the uncovered
  // parts of all other classes within the same bound for every guarded class. The partner can
  // stop returning credit at any time, and lent credit never comes back early, so classes that
  // stall would otherwise keep the cells that another class needs for a whole TLP. The bound for
  // a guarded class leaves out its own part, because that class sends what it holds while it
  // waits. A grant that adds nothing uncovered is never held back. This stays out of the fit,
  // because the partner's credit can fall between a registered fit and its grant.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      if (c % NUM_CLASSES == int'(CLS_NP)) fits[c] = np_fit_r[c];
      else fits[c] = ROOM_W'(extra_r[c]) <= room_r;
      fits[c] = fits[c] && queued_r[c] != '0 &&
          SUM_W'(pool_r[c]) + bank_gap <= SUM_W'(STG_CELLS);
      raises[c] = rise_r[c] != '0;
      own_over[c] = SUM_W'(unc_r[c]) + SUM_W'(rise_r[c]) > SUM_W'(STALL_SHARED);
      joint_over[c] = shielded_r[c] &&
          unc_total_r - SUM_W'(spared_r[c]) + SUM_W'(rise_r[c]) > SUM_W'(STALL_SHARED);
      capped[c] = raises[c] && (own_over[c] || joint_over[c]);
      hold_over[c] = ROOM_W'(extra_r[c]) + ROOM_W'(hold_need_r[turn_vc_r]) > room_r;
      for (int d = 0; d < NUM_IVCS; d++) begin
        pair_over[c][d] = ROOM_W'(extra_r[c]) + ROOM_W'(extra_r[d]) > room_r;
      end
    end
  end

  // Find the VCs with a P or Cpl head waiting
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_asks[v] = 1'b0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int c;
        c = v * NUM_CLASSES + k;
        if (k != int'(CLS_NP) && queued_r[c] != '0 && !capped[c]) vc_asks[v] = 1'b1;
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
  // as they come back. Only a class that holds nothing beyond its reserve claims, so a class that
  // stalls at its link never claims cells that it holds itself.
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
      short_head[c] = p_or_cpl && queued_r[c] != '0 && !fits[c] && !capped[c]
          && held_r[c] <= HELD_W'(ECR_RESERVE);
      long_short[c] = short_head[c] && short_wait_r[c] == WAIT_W'(CLAIM_WAIT);
      joint_held[c] = p_or_cpl && queued_r[c] != '0 && capped[c] && !own_over[c];
      long_joint[c] = joint_held[c] && joint_wait_r[c] == WAIT_W'(CLAIM_WAIT);
      room_holds[c] = room_valid_r && room_ivc_r != IVC_W'(c) && raises[c];
      claim_holds[c] = p_or_cpl && claim_valid_r && claim_ivc_r != IVC_W'(c)
          && pair_over[c][claim_ivc_r];
      allowed[c] = fits[c] && !capped[c] && !room_holds[c] && !claim_holds[c];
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
              && !capped[int'(turn_vc_r)*NUM_CLASSES+k]
              && !pair_over[c][int'(turn_vc_r)*NUM_CLASSES+k])
            crowds[c] = 1'b0;
        end
      end
    end
  end

  // Pass the turn to the other VC when it asks and the VC with the turn has had weight + 1 TLPs,
  // is idle, or has asked for TURN_WAIT cycles without a grant. A turn that has had its TLPs
  // passes as soon as the other VC asks. The longer wait bounds the hold on the other VC when the
  // cells that the turn needs are stuck at the link.
  //
  // Count an ask of more than MAX_TLP_CELLS as two TLPs. A leaf asks for two TLPs only when a
  // second one waits, so one VC can get twice the TLPs a grant of the other, and counting grants
  // would then split the link by the ask sizes.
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
          turn_tlps  = ask_tlps(head_ask_r[c]);
        end else begin
          other_tlps = ask_tlps(head_ask_r[c]);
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

  // Time how long each head has been held back by the joint bound alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      joint_wait_r <= '0;
    end else begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (!joint_held[c]) joint_wait_r[c] <= '0;
        else if (joint_wait_r[c] != WAIT_W'(CLAIM_WAIT))
          joint_wait_r[c] <= joint_wait_r[c] + WAIT_W'(1);
      end
    end
  end

  // Let a head that the joint bound has held back for CLAIM_WAIT cycles claim the uncovered room,
  // rotating over the classes, and drop the claim at its grant or when its own bound holds it
  // back. While the claim stands, no other class is granted more uncovered cells. A class whose
  // partner's window is small would otherwise refill the room with small asks as its cells leave,
  // and a large ask of another class would wait for good.
  //
  // A class that the claim on the remainder holds back does not take the room, and the room is
  // not taken in a cycle in which that claim is taken. When the two claimants come to hold each
  // other back, the room is dropped. They could otherwise both wait for as long as a stalled class
  // keeps part of the remainder.
  always_comb begin
    room_valid_nxt = room_valid_r;
    room_ivc_nxt = room_ivc_r;
    room_rr_nxt = room_rr_r;
    if (room_valid_r && (grant[room_ivc_r] || queued_r[room_ivc_r] == '0
        || own_over[room_ivc_r]
        || (claim_holds[room_ivc_r] && room_holds[claim_ivc_r])))
      room_valid_nxt = 1'b0;
    for (int n = NUM_IVCS - 1; n >= 0; n--) begin
      int c;
      c = (int'(room_rr_r) + n) % NUM_IVCS;
      if (!room_valid_r && !claim_take && long_joint[c] && !claim_holds[c] && !grant[c]) begin
        room_valid_nxt = 1'b1;
        room_ivc_nxt = IVC_W'(c);
        room_rr_nxt = c == NUM_IVCS - 1 ? '0 : IVC_W'(c + 1);
      end
    end
  end

  // Take the claim for the next long-waiting head, rotating over the classes, and drop it at its
  // grant. While the turn is active, only a class of the VC with the turn claims, so the VC with
  // the smaller weight cannot hold off the other between its turns.
  //
  // Likewise a class that the room claim holds back does not take this claim.
  always_comb begin
    claim_valid_nxt = claim_valid_r;
    claim_ivc_nxt = claim_ivc_r;
    claim_rr_nxt = claim_rr_r;
    claim_take = 1'b0;
    if (claim_valid_r && (grant[claim_ivc_r] || capped[claim_ivc_r])) claim_valid_nxt = 1'b0;
    for (int n = NUM_IVCS - 1; n >= 0; n--) begin
      int c;
      c = (int'(claim_rr_r) + n) % NUM_IVCS;
      if (!claim_valid_r && long_short[c] && !room_holds[c]
          && (1'(c / NUM_CLASSES) == turn_vc_r || !turn_active))
      begin
        claim_take = 1'b1;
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

  // Register the fit of each head. A grant is made from the fits of the cycle before, and never
  // in the cycle after another grant, so every fit it uses counts all earlier grants. Credit that
  // came back meanwhile only makes the check stricter than needed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      least_r   <= '0;
      granted_r <= 1'b0;
    end else begin
      least_r   <= least;
      granted_r <= |grant;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      order_r       <= '0;
      queued_r      <= '0;
      pending_r     <= '0;
      rr_r          <= '0;
      claim_valid_r <= 1'b0;
      claim_ivc_r   <= '0;
      claim_rr_r    <= '0;
      room_valid_r  <= 1'b0;
      room_ivc_r    <= '0;
      room_rr_r     <= '0;
    end else begin
      held_r        <= held_nxt;
      order_r       <= order_nxt;
      queued_r      <= queued_nxt;
      pending_r     <= pending_nxt;
      rr_r          <= rr_nxt;
      claim_valid_r <= claim_valid_nxt;
      claim_ivc_r   <= claim_ivc_nxt;
      claim_rr_r    <= claim_rr_nxt;
      room_valid_r  <= room_valid_nxt;
      room_ivc_r    <= room_ivc_nxt;
      room_rr_r     <= room_rr_nxt;
    end
  end

  // Send the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecg_valid <= 1'b0;
      o_ecg <= '0;
    end else begin
      o_ecg_valid <= |grant;
      for (int c = 0; c < NUM_IVCS; c++) begin
        if (grant[c]) begin
          o_ecg.leaf  <= head_leaf[c];
          o_ecg.ivc   <= IVC_W'(c);
          o_ecg.cells <= head_ask_r[c];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Recompute the class state from the lent counts, as the lender judged it before its state was
  // registered a cycle ahead, with the staged completions of the cycle before
  function automatic logic [SUM_W-1:0] over_reserve(logic [SUM_W-1:0] cells);
    return cells > SUM_W'(ECR_RESERVE) ? cells - SUM_W'(ECR_RESERVE) : '0;
  endfunction

  logic [NUM_IVCS-1:0][ECR_W-1:0] clear_prev_r;
  logic [NUM_IVCS-1:0][SUM_W-1:0] cover_cells;
  logic [NUM_IVCS-1:0][SUM_W-1:0] ref_clear_cover;
  logic [NUM_IVCS-1:0] ref_p_covered;
  logic [NUM_IVCS-1:0][SUM_W-1:0] ref_uncovered;
  logic [NUM_IVCS-1:0][SUM_W-1:0] ref_after_unc;
  logic [NUM_IVCS-1:0][SUM_W-1:0] ref_extra;
  logic [NUM_IVCS-1:0] ref_fits;
  logic [NUM_IVCS-1:0] ref_capped;
  logic [SUM_W-1:0] held_total;
  logic [SUM_W-1:0] shared_used;
  logic [SUM_W-1:0] ref_unc_total;
  logic [NUM_VCS-1:0][SUM_W-1:0] ref_hold_need;
  logic [SUM_W-1:0] np_held;

  always_ff @(posedge i_clk) begin
    clear_prev_r <= i_clear;
  end

  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      int p;
      p = c - c % NUM_CLASSES + int'(CLS_P);
      ref_p_covered[c] = held_r[p] <= cover_r[p];
      ref_clear_cover[c] = clear_prev_r[c] < cover_r[c] ? SUM_W'(clear_prev_r[c]) :
          SUM_W'(cover_r[c]);
      cover_cells[c] = SUM_W'(cover_r[c]);
      if (c % NUM_CLASSES == int'(CLS_CPL) && !ref_p_covered[c]) cover_cells[c] = ref_clear_cover[c];
    end
    held_total = '0;
    shared_used = '0;
    ref_unc_total = '0;
    np_held = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [SUM_W-1:0] over;
      over = over_reserve(SUM_W'(held_r[c]));
      ref_uncovered[c] = '0;
      held_total = held_total + SUM_W'(held_r[c]);
      if (c % NUM_CLASSES != int'(CLS_NP)) begin
        shared_used = shared_used + over;
        if (over > cover_cells[c]) ref_uncovered[c] = over - cover_cells[c];
      end else begin
        np_held = np_held + SUM_W'(held_r[c]);
      end
      ref_unc_total = ref_unc_total + ref_uncovered[c];
    end
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic [SUM_W-1:0] after;
      logic [SUM_W-1:0] over_after;
      logic [SUM_W-1:0] over_cpl;
      logic [SUM_W-1:0] spared;
      logic joint;
      int cpl;
      after = SUM_W'(held_r[c]) + SUM_W'(head_ask_r[c]);
      over_after = over_reserve(after);
      ref_extra[c] = over_after - over_reserve(SUM_W'(held_r[c]));
      if (c % NUM_CLASSES == int'(CLS_NP)) ref_fits[c] = after <= SUM_W'(ECR_NP_CELLS);
      else ref_fits[c] = shared_used + ref_extra[c] <= SUM_W'(ECR_SHARED);
      ref_fits[c] = ref_fits[c] && queued_r[c] != '0 &&
          held_total + SUM_W'(head_ask_r[c]) + bank_gap <= SUM_W'(STG_CELLS);
      ref_after_unc[c] = '0;
      if (c % NUM_CLASSES != int'(CLS_NP) && over_after > cover_cells[c])
        ref_after_unc[c] = over_after - cover_cells[c];
      cpl = c - c % NUM_CLASSES + int'(CLS_CPL);
      over_cpl = over_reserve(SUM_W'(held_r[cpl]));
      if (c % NUM_CLASSES == int'(CLS_P) && ref_p_covered[c] && after > SUM_W'(cover_r[c])
          && over_cpl > ref_clear_cover[cpl])
        ref_after_unc[c] = ref_after_unc[c] + over_cpl - ref_clear_cover[cpl] - ref_uncovered[cpl];
      spared = '1;
      joint = 1'b0;
      for (int d = 0; d < NUM_IVCS; d++) begin
        if (d != c && guarded_r[d] && ref_uncovered[d] < spared) spared = ref_uncovered[d];
        if (d != c && guarded_r[d]) joint = 1'b1;
      end
      joint = joint && ref_unc_total - ref_uncovered[c] - spared + ref_after_unc[c] >
          SUM_W'(STALL_SHARED);
      ref_capped[c] = ref_after_unc[c] > ref_uncovered[c] &&
          (ref_after_unc[c] > SUM_W'(STALL_SHARED) || joint);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      ref_hold_need[v] = over_reserve(SUM_W'(held_r[last_ivc_r[v]]) + SUM_W'(last_cells_r[v])) -
          over_reserve(SUM_W'(held_r[last_ivc_r[v]]));
    end
  end

  // The registered class state matches the lent counts it was computed for
  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_state_chk
    a_class_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) SUM_W'(unc_r[c]) == ref_uncovered[c]);
    // The state of a head is known once it is queued
    a_head_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queued_r[c] != '0 |-> head_ask_r[c] == ask_r[c][order_r[c][0]] &&
        SUM_W'(rise_r[c]) == ref_after_unc[c] - ref_uncovered[c] &&
        SUM_W'(extra_r[c]) == ref_extra[c] &&
        SUM_W'(pool_r[c]) == held_total + SUM_W'(head_ask_r[c]) &&
        fits[c] == ref_fits[c] && capped[c] == ref_capped[c]);
  end
  a_pool_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unc_total_r == ref_unc_total && SUM_W'(room_r) == SUM_W'(ECR_SHARED) - shared_used);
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
        req_r[s].cells <= CELL_CNT_W'(ECR_ASK_MAX));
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
  // The room claim belongs to a P or Cpl class with a request pending
  a_room_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_valid_r |-> queued_r[room_ivc_r] != '0
      && int'(room_ivc_r) % NUM_CLASSES != int'(CLS_NP));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  // A grant still fits when it is made
  a_grant_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |grant |-> |(grant & fits));
`endif

endmodule
