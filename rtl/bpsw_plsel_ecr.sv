// Egress credit balances of one leaf

module bpsw_plsel_ecr
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
#(
    parameter int LEAF_ID = 0,
    parameter int PORTS_PER_LEAF = 8,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF,
    localparam int PPL = PORTS_PER_LEAF
) (
    input logic i_clk,
    input logic i_rst_n,

    // Credit check of the requests in the decision stage
    input  logic    [PPL-1:0]                i_chk_valid,
    input  ps_req_t [PPL-1:0]                i_chk_req,
    // A reduced build uses the low index bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [PPL-1:0][ECR_IDX_W-1:0] i_chk_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [PPL-1:0]                o_crd_ok,
    output logic    [PPL-1:0]                o_can_ask,

    // Outcome of the decision stage
    input logic [PPL-1:0] i_want,
    input logic [PPL-1:0] i_short,
    input logic [PPL-1:0] i_cand,
    input logic [PPL-1:0] i_spend,
    input logic [PPL-1:0] i_ask,
    input logic [$clog2(PPL)-1:0] i_rr,
    output logic [PPL-1:0] o_ask_sent,

    // Request network, one channel per destination leaf
    output logic     [NUM_LEAVES-1:0] o_ecr_valid,
    output ecr_req_t [NUM_LEAVES-1:0] o_ecr,

    // Grants from every tx port
    input logic       [NUM_PORTS-1:0] i_ecg_valid,
    input ecr_grant_t [NUM_PORTS-1:0] i_ecg
);

  localparam int LOCAL_BITS = $clog2(PPL);
  localparam int ENTRIES = NUM_PORTS * NUM_IVCS;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int CHAN_ENTRIES = PPL * NUM_IVCS;
  localparam int CHAN_W = $clog2(CHAN_ENTRIES);
  localparam int TICK_W = $clog2(ECR_IDLE_CYCLES);

  ecr_entry_t tbl_r[ENTRIES];
  // Entries with the pending changes applied
  ecr_entry_t tbl_now[ENTRIES];

  // Spend, ask or end of a hold that each port made in the last cycle. It
  // reaches tbl_r a cycle late, to keep the decision stage apart from the
  // table update, so every read of an entry in the decision stage takes the
  // pending change over tbl_r. A spend or ask holds the entry's new balance,
  // count, state and owner, and the end of a hold only its state, because a
  // release may take the balance in between. At most one port changes an entry in one cycle, because only
  // one request spends from an entry, only the holder ends a hold, and no
  // port asks for an entry that another port spends from or holds.
  logic [PPL-1:0] pend_valid_r;
  logic [PPL-1:0] pend_fresh_r;
  logic [PPL-1:0][ENTRY_W-1:0] pend_entry_r;
  logic [PPL-1:0][CELL_CNT_W-1:0] pend_bal_r;
  logic [PPL-1:0][ECR_TLP_W-1:0] pend_tlps_r;
  logic [PPL-1:0] pend_has_tlp_r;
  ecr_state_e [PPL-1:0] pend_state_r;
  logic [PPL-1:0][LOCAL_W-1:0] pend_owner_r;

  // Entries as the decision stage sees them, with the pending changes
  logic [PPL-1:0][CELL_CNT_W-1:0] view_bal;
  logic [PPL-1:0][ECR_TLP_W-1:0] view_tlps;
  logic [PPL-1:0] view_has_tlp;
  ecr_state_e [PPL-1:0] view_state;
  logic [PPL-1:0][LOCAL_W-1:0] view_owner;
  logic [PPL-1:0][CELL_CNT_W-1:0] new_bal;
  logic [PPL-1:0][ECR_TLP_W-1:0] new_tlps;
  ecr_state_e [PPL-1:0] new_state;
  logic [NUM_LEAVES-1:0] release_pending;

  // Recalls of every tx port, and the entries that eligible TLPs ask for
  logic [NUM_PORTS-1:0] recall;
  logic [ENTRIES-1:0] wanted;

  // Release sweep and idle tick
  logic [NUM_LEAVES-1:0][CHAN_W-1:0] sweep_r;
  logic [NUM_LEAVES-1:0] release_first_r;
  logic [TICK_W-1:0] tick_r;
  logic tick;

  // Entry each port waits to ask for, or last asked for or spent from while
  // waiting (served). A waiting port asks before ports that do not wait, and a
  // served port asks again only when no other port waits, so the ports that
  // want one entry take turns. When the last waiting port asks, the ports served
  // for that entry are due to wait again at their next short request, which
  // starts the next round.
  logic [PPL-1:0] rec_valid_r;
  logic [PPL-1:0] rec_served_r;
  logic [PPL-1:0] rec_again_r;
  logic [PPL-1:0] round_end;
  logic [PPL-1:0] rec_old_r;
  logic [PPL-1:0][ENTRY_W-1:0] rec_entry_r;
  logic [PPL-1:0] rec_same;
  logic [PPL-1:0] rec_mine;
  logic [PPL-1:0] rec_others;
  logic [PPL-1:0] rec_take;
  logic [PPL-1:0] own_pending;

  // Short request of the port that holds the entry's grant. It ends the hold,
  // because while another port waits for the entry neither port may ask.
  logic [PPL-1:0] hold_end;

  // Another TLP of the port that asked for the entry while the port's own ask
  // was outstanding or held, and its cells
  logic [PPL-1:0][DESC_IDX_W-1:0] ask_desc_r;
  logic [PPL-1:0] more_r;
  logic [PPL-1:0][DESC_IDX_W-1:0] more_desc_r;
  logic [PPL-1:0][CELL_CNT_W-1:0] more_cells_r;
  logic [PPL-1:0] more_take;
  logic [PPL-1:0] pair_ask;
  logic [PPL-1:0][CELL_CNT_W-1:0] ask_size;
  logic [PPL-1:0][ECR_TLP_W-1:0] ask_tlps;

  // Ask of each port that covered a second TLP. Its grant stays held for the
  // port until the port has spent twice, so other ports of the leaf cannot take
  // the second TLP's cells and leave it asking again. A port has at most one
  // such ask at a time.
  logic [PPL-1:0] pair_r;
  logic [PPL-1:0][ENTRY_W-1:0] pair_entry_r;
  logic [PPL-1:0] pair_free;
  logic [PPL-1:0] pair_drop;
  logic [PPL-1:0] keep_held;

  // Channel choice
  logic [PPL-1:0][LEAF_W-1:0] chk_leaf;
  logic [PPL-1:0][ENTRY_W-1:0] chk_entry;
  logic [PPL-1:0] ask_win;
  logic [NUM_LEAVES-1:0] ask_any;
  logic [NUM_LEAVES-1:0][ENTRY_W-1:0] sweep_idx;
  logic [NUM_LEAVES-1:0] release_holds;
  logic [NUM_LEAVES-1:0] release_odd;
  logic [NUM_LEAVES-1:0] release_ready;
  logic [NUM_LEAVES-1:0] release_fire;
  logic [NUM_LEAVES-1:0] release_touched;

  // Entries whose count allows a spend. The flag is found before the read, so
  // that the count check of a request waits for no compare after it.
  logic [ENTRIES-1:0] entry_has_tlp;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) entry_has_tlp[e] = tbl_r[e].tlps != '0;
  end

  // Read every checked entry, and take a pending change of it instead
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      chk_entry[p]    = ENTRY_W'(i_chk_idx[p]);
      view_bal[p]     = tbl_r[chk_entry[p]].bal;
      view_tlps[p]    = tbl_r[chk_entry[p]].tlps;
      view_has_tlp[p] = entry_has_tlp[chk_entry[p]];
      view_state[p]   = tbl_r[chk_entry[p]].state;
      view_owner[p]   = tbl_r[chk_entry[p]].owner;
      for (int q = 0; q < PPL; q++) begin
        if (pend_valid_r[q] && pend_entry_r[q] == chk_entry[p]) begin
          view_state[p] = pend_state_r[q];
          if (pend_fresh_r[q]) begin
            view_bal[p]     = pend_bal_r[q];
            view_tlps[p]    = pend_tlps_r[q];
            view_has_tlp[p] = pend_has_tlp_r[q];
            view_owner[p]   = pend_owner_r[q];
          end
        end
      end
    end
  end

  // Size every ask, at least the minimum grant of the class. A second TLP that
  // waits behind the asking one is covered too while both fit in ECR_ASK_MAX,
  // because one ask per TLP caps a flow of 9-cell TLPs at 9 cells per round trip.
  // The count covers the asked TLPs and one TLP for each cell above theirs, so
  // that every way of spending the cells stays within it.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      logic [CELL_CNT_W-1:0] least;
      logic [  CELL_CNT_W:0] both;
      logic [CELL_CNT_W-1:0] cells;
      logic [ ECR_TLP_W-1:0] spare;
      least = (i_chk_req[p].cls == CLS_NP) ? CELL_CNT_W'(ECR_ASK_MIN_NP)
          : CELL_CNT_W'(ECR_ASK_MIN);
      both = {1'b0, i_chk_req[p].cells} + {1'b0, more_cells_r[p]};
      pair_free[p] = !pair_r[p] || pair_entry_r[p] == chk_entry[p];
      pair_ask[p] = more_r[p] && rec_same[p] && more_desc_r[p] != i_chk_req[p].desc
          && i_chk_req[p].cls != CLS_NP && both <= (CELL_CNT_W + 1)'(ECR_ASK_MAX) && pair_free[p];
      cells = pair_ask[p] ? CELL_CNT_W'(both) : i_chk_req[p].cells;
      ask_size[p] = (cells > least) ? cells : least;
      spare = ECR_TLP_W'(least - cells);
      ask_tlps[p] = (pair_ask[p] ? ECR_TLP_W'(2) : ECR_TLP_W'(1)) + ((cells > least) ? '0 : spare);
    end
  end

  // Check the balance of every request
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      logic mine;
      chk_leaf[p] = LEAF_W'(i_chk_req[p].dst_port >> LOCAL_BITS);
      mine = view_state[p] == ECR_IDLE || (view_state[p] == ECR_HELD && int'(view_owner[p]) == p);
      o_crd_ok[p] = i_chk_valid[p] && mine && view_bal[p] >= i_chk_req[p].cells && view_has_tlp[p];
      rec_same[p] = rec_valid_r[p] && rec_entry_r[p] == chk_entry[p];
      rec_mine[p] = rec_same[p] && !rec_served_r[p];
      rec_others[p] = 1'b0;
      for (int q = 0; q < PPL; q++) begin
        if (q != p && rec_valid_r[q] && !rec_served_r[q] && rec_entry_r[q] == chk_entry[p])
          rec_others[p] = 1'b1;
      end
      o_can_ask[p] = i_chk_valid[p] && mine && (rec_mine[p] || !rec_others[p]);
    end
  end

  // Record only a wait on another port, and keep a waiting record until it is served
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      own_pending[p] = view_state[p] != ECR_IDLE && int'(view_owner[p]) == p;
      hold_end[p] = i_short[p] && view_state[p] == ECR_HELD && int'(view_owner[p]) == p;
      rec_take[p] = i_short[p] && !own_pending[p]
          && !(rec_valid_r[p] && !rec_served_r[p] && !rec_same[p]);
      round_end[p] = o_ask_sent[p] && !rec_others[p];
      more_take[p] = i_chk_valid[p] && !i_spend[p] && own_pending[p] && rec_same[p]
          && i_chk_req[p].desc != ask_desc_r[p];
      keep_held[p] = pair_r[p] && pair_entry_r[p] == chk_entry[p]
          && view_bal[p] != i_chk_req[p].cells && view_tlps[p] != ECR_TLP_W'(1);
    end
  end

  // Pick one ask per channel, the first from the decision stage's first
  // port, with every port compared with every other at once. The distances
  // from that port are unsigned, so that the order starts at i_rr.
  always_comb begin
    ask_any = '0;
    for (int p = 0; p < PPL; p++) begin
      logic [LOCAL_BITS-1:0] p_dist;
      p_dist = LOCAL_BITS'(p) - i_rr;
      ask_win[p] = i_ask[p];
      for (int q = 0; q < PPL; q++) begin
        logic [LOCAL_BITS-1:0] q_dist;
        q_dist = LOCAL_BITS'(q) - i_rr;
        if (q != p && q_dist < p_dist && i_ask[q] && chk_leaf[q] == chk_leaf[p]) ask_win[p] = 1'b0;
      end
      if (i_ask[p]) ask_any[chk_leaf[p]] = 1'b1;
    end
  end

  // Release at the sweep position when the entry has gone stale, or when it
  // holds cells without a count or a count without cells, which no TLP can
  // spend. A release yields to an ask on its channel every other time, and
  // skips an entry that a request may spend from or asks on in the same cycle.
  // An entry with a spend or ask still pending is not ready.
  always_comb begin
    for (int d = 0; d < NUM_LEAVES; d++) begin
      sweep_idx[d] = ENTRY_W'(d * CHAN_ENTRIES + int'(sweep_r[d]));
      release_pending[d] = 1'b0;
      for (int q = 0; q < PPL; q++) begin
        if (pend_valid_r[q] && pend_fresh_r[q] && pend_entry_r[q] == sweep_idx[d])
          release_pending[d] = 1'b1;
      end
      release_holds[d] = tbl_r[sweep_idx[d]].bal != '0 || tbl_r[sweep_idx[d]].tlps != '0;
      release_odd[d] = (tbl_r[sweep_idx[d]].bal == '0) != (tbl_r[sweep_idx[d]].tlps == '0);
      release_ready[d] = ((tbl_r[sweep_idx[d]].stale && release_holds[d]) || release_odd[d])
          && tbl_r[sweep_idx[d]].state != ECR_OUT && !release_pending[d];
      release_touched[d] = 1'b0;
      for (int p = 0; p < PPL; p++) begin
        if ((i_cand[p] || i_ask[p]) && chk_entry[p] == sweep_idx[d]) release_touched[d] = 1'b1;
      end
      release_fire[d] = release_ready[d] && !release_touched[d]
          && (!ask_any[d] || release_first_r[d]);
    end
    for (int p = 0; p < PPL; p++) begin
      o_ask_sent[p] = ask_win[p] && !release_fire[chk_leaf[p]];
    end
  end

  assign tick = tick_r == '1;

  // Record the waits and turns. A record that is not renewed for a whole
  // tick period is dropped, so a port that stops asking holds off the others
  // for at most two periods.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r  <= '0;
      rec_served_r <= '0;
      rec_old_r    <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        if (o_ask_sent[p]) begin
          rec_valid_r[p]  <= 1'b1;
          rec_served_r[p] <= 1'b1;
          rec_old_r[p]    <= 1'b0;
        end else if (i_spend[p] && rec_mine[p]) begin
          rec_served_r[p] <= 1'b1;
          rec_old_r[p]    <= 1'b0;
        end else if (rec_take[p]) begin
          rec_valid_r[p] <= 1'b1;
          rec_old_r[p]   <= 1'b0;
          if (!(rec_same[p] && rec_served_r[p] && !rec_again_r[p])) rec_served_r[p] <= 1'b0;
        end else if (tick) begin
          if (rec_old_r[p]) rec_valid_r[p] <= 1'b0;
          rec_old_r[p] <= 1'b1;
        end
      end
    end
  end

  // Mark the served ports of an entry due to wait again when its round ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_again_r <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        if (o_ask_sent[p] || rec_take[p]) rec_again_r[p] <= 1'b0;
        for (int q = 0; q < PPL; q++) begin
          if (q != p && round_end[q] && rec_valid_r[p] && rec_served_r[p]
              && rec_entry_r[p] == chk_entry[q])
            rec_again_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      if (o_ask_sent[p] || rec_take[p]) rec_entry_r[p] <= chk_entry[p];
    end
  end

  // Note a second TLP behind the port's own ask, for the next ask of that
  // entry, and forget it once that TLP is granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      more_r <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        if (o_ask_sent[p] || (rec_take[p] && !rec_same[p])
            || (i_spend[p] && i_chk_req[p].desc == more_desc_r[p]))
          more_r[p] <= 1'b0;
        else if (more_take[p]) more_r[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      if (o_ask_sent[p]) ask_desc_r[p] <= i_chk_req[p].desc;
      if (more_take[p]) begin
        more_desc_r[p]  <= i_chk_req[p].desc;
        more_cells_r[p] <= i_chk_req[p].cells;
      end
    end
  end

  // Forget a paired ask at the port's first spend of its entry, at the end of
  // its hold, or when the entry is released or asked for again
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      pair_drop[p] = (i_spend[p] || hold_end[p]) && pair_entry_r[p] == chk_entry[p];
      for (int q = 0; q < PPL; q++) begin
        if (o_ask_sent[q] && pair_entry_r[p] == chk_entry[q]) pair_drop[p] = 1'b1;
      end
      for (int d = 0; d < NUM_LEAVES; d++) begin
        if (release_fire[d] && pair_entry_r[p] == sweep_idx[d]) pair_drop[p] = 1'b1;
      end
    end
  end

  // Hold a paired grant for the asking port until its first spend
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= '0;
    end else begin
      for (int p = 0; p < PPL; p++) begin
        if (o_ask_sent[p] && pair_ask[p]) pair_r[p] <= 1'b1;
        else if (pair_drop[p]) pair_r[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      if (o_ask_sent[p] && pair_ask[p]) pair_entry_r[p] <= chk_entry[p];
    end
  end

  // Advance the sweep and the idle tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      release_first_r <= '0;
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + TICK_W'(1);
      for (int d = 0; d < NUM_LEAVES; d++) begin
        if (!release_ready[d] || release_fire[d]) begin
          sweep_r[d] <= (int'(sweep_r[d]) == CHAN_ENTRIES - 1) ? '0 : sweep_r[d] + CHAN_W'(1);
        end
        if (release_ready[d] && ask_any[d]) release_first_r[d] <= !release_first_r[d];
      end
    end
  end

  // Send the asks and releases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecr_valid <= '0;
    end else begin
      for (int d = 0; d < NUM_LEAVES; d++) begin
        o_ecr_valid[d] <= release_fire[d] || ask_any[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_LEAVES; d++) begin
      o_ecr[d].dst_local <= LOCAL_W'(sweep_r[d] / CHAN_W'(NUM_IVCS));
      o_ecr[d].ivc <= IVC_W'(sweep_r[d] % CHAN_W'(NUM_IVCS));
      o_ecr[d].ask <= 1'b0;
      o_ecr[d].give <= ECR_W'(tbl_r[sweep_idx[d]].bal);
      o_ecr[d].give_tlps <= tbl_r[sweep_idx[d]].tlps;
      o_ecr[d].cells <= '0;
      o_ecr[d].tlps <= '0;
      if (!release_fire[d]) begin
        for (int p = 0; p < PPL; p++) begin
          if (ask_win[p] && int'(chk_leaf[p]) == d) begin
            ivc_t ivc;
            ivc.vc  = i_chk_req[p].dst_vc;
            ivc.cls = i_chk_req[p].cls;
            o_ecr[d].dst_local <= LOCAL_W'(i_chk_req[p].dst_port[LOCAL_BITS-1:0]);
            o_ecr[d].ivc <= ivc_index(ivc);
            o_ecr[d].ask <= 1'b1;
            o_ecr[d].give <= ECR_W'(view_bal[p]);
            o_ecr[d].give_tlps <= view_tlps[p];
            o_ecr[d].cells <= ask_size[p];
            o_ecr[d].tlps <= ask_tlps[p];
          end
        end
      end
    end
  end

  // Work out the change each port makes, for the next cycle
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      new_bal[p]   = view_bal[p];
      new_tlps[p]  = view_tlps[p];
      new_state[p] = view_state[p];
      if (hold_end[p]) new_state[p] = ECR_IDLE;
      if (i_spend[p]) begin
        new_bal[p]   = view_bal[p] - i_chk_req[p].cells;
        new_tlps[p]  = view_tlps[p] - ECR_TLP_W'(1);
        new_state[p] = (view_state[p] == ECR_HELD && keep_held[p]) ? ECR_HELD : ECR_IDLE;
      end
      if (o_ask_sent[p]) begin
        new_bal[p]   = '0;
        new_tlps[p]  = '0;
        new_state[p] = ECR_OUT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= i_spend | o_ask_sent | hold_end;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PPL; p++) begin
      pend_fresh_r[p]   <= i_spend[p] || o_ask_sent[p];
      pend_entry_r[p]   <= chk_entry[p];
      pend_bal_r[p]     <= new_bal[p];
      pend_tlps_r[p]    <= new_tlps[p];
      pend_has_tlp_r[p] <= new_tlps[p] != '0;
      pend_state_r[p]   <= new_state[p];
      pend_owner_r[p]   <= o_ask_sent[p] ? LOCAL_W'(p) : view_owner[p];
    end
  end

  // Take the recalls of every tx port
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) recall[e] = i_ecg_valid[e] && i_ecg[e].recall;
  end

  // Apply the change of the last cycle to every entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tbl_now[e] = tbl_r[e];
      for (int p = 0; p < PPL; p++) begin
        if (pend_valid_r[p] && int'(pend_entry_r[p]) == e) begin
          tbl_now[e].state = pend_state_r[p];
          if (pend_fresh_r[p]) begin
            tbl_now[e].bal   = pend_bal_r[p];
            tbl_now[e].tlps  = pend_tlps_r[p];
            tbl_now[e].owner = pend_owner_r[p];
            tbl_now[e].stale = 1'b0;
          end
        end
      end
    end
  end

  // Find the entries that an eligible TLP asks for. A held grant counts only
  // its owner's TLPs, so it is released if the owner stops asking while other
  // ports wait for the entry.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      wanted[e] = 1'b0;
      for (int p = 0; p < PPL; p++) begin
        if (i_want[p] && int'(chk_entry[p]) == e
            && (tbl_now[e].state != ECR_HELD || int'(tbl_now[e].owner) == p))
          wanted[e] = 1'b1;
      end
    end
  end

  // Update the balances
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int PORT = e / NUM_IVCS;
    localparam int IVC = e % NUM_IVCS;
    localparam int CHAN = e / CHAN_ENTRIES;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tbl_r[e] <= '0;
      end else begin
        ecr_entry_t entry;
        entry = tbl_now[e];

        // Mark the entry in use while an eligible TLP asks for it
        if (wanted[e]) entry.used = 1'b1;

        // Apply the grants and releases
        if (i_ecg_valid[PORT] && !i_ecg[PORT].recall && i_ecg[PORT].leaf == LEAF_W'(LEAF_ID)
            && i_ecg[PORT].ivc == IVC_W'(IVC)) begin
          entry.bal   = entry.bal + i_ecg[PORT].cells;
          entry.tlps  = entry.tlps + i_ecg[PORT].tlps;
          entry.state = ECR_HELD;
          entry.used  = 1'b1;
          entry.stale = 1'b0;
        end
        if (release_fire[CHAN] && int'(sweep_idx[CHAN]) == e) begin
          entry.bal   = '0;
          entry.tlps  = '0;
          entry.state = ECR_IDLE;
          entry.stale = 1'b0;
        end

        // Mark an unspent balance stale after a whole tick period without use,
        // and at a recall of its tx port when it was not used since the last
        // tick or recall. A balance in use keeps serving its TLPs.
        if (tick) entry.stale = (entry.bal != '0 || entry.tlps != '0) && !entry.used;
        if (recall[PORT] && (entry.bal != '0 || entry.tlps != '0) && !entry.used
            && entry.state != ECR_OUT)
          entry.stale = 1'b1;
        if (tick || recall[PORT]) entry.used = 1'b0;
        tbl_r[e] <= entry;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < NUM_LEAVES; d++) begin : g_chan_check
    a_release_gives :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ecr_valid[d] && !o_ecr[d].ask |-> o_ecr[d].give != '0 || o_ecr[d].give_tlps != '0);
    a_ask_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ecr_valid[d] && o_ecr[d].ask |-> o_ecr[d].cells >= CELL_CNT_W'(ECR_ASK_MIN_NP));
    a_ask_tlps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ecr_valid[d] && o_ecr[d].ask
        |-> o_ecr[d].tlps != '0 && o_ecr[d].tlps <= ECR_TLP_W'(ECR_ASK_MIN));
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_grant_check
    // A grant answers an outstanding ask
    a_grant_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ecg_valid[e] && !i_ecg[e].recall && i_ecg[e].leaf == LEAF_W'(LEAF_ID)
        |-> tbl_now[e*NUM_IVCS+int'(i_ecg[e].ivc)].state == ECR_OUT);
    a_grant_tlps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ecg_valid[e] && !i_ecg[e].recall && i_ecg[e].leaf == LEAF_W'(LEAF_ID)
        |-> i_ecg[e].tlps != '0 && int'(i_ecg[e].tlps)
        + int'(tbl_now[e*NUM_IVCS+int'(i_ecg[e].ivc)].tlps) <= ECR_ASK_MIN);
    // A recall carries no credit
    a_recall_bare :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        recall[e] |-> i_ecg[e].cells == '0 && i_ecg[e].tlps == '0);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_check
    a_tlps_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tbl_r[e].tlps <= ECR_TLP_W'(ECR_ASK_MIN));
    // A recall leaves every entry of its port that holds credit and was not in
    // use stale, and clears the use marks of the port
    a_recall_stale :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        recall[e/NUM_IVCS] && !tbl_now[e].used && !wanted[e]
        |=> (tbl_now[e].bal == '0 && tbl_now[e].tlps == '0) || tbl_now[e].state == ECR_OUT
        || tbl_now[e].stale);
    a_recall_unmarks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) recall[e/NUM_IVCS] |=> !tbl_r[e].used);
  end

  // Only one port changes an entry in a cycle
  for (genvar p = 0; p < PPL; p++) begin : g_pend_check
    for (genvar q = p + 1; q < PPL; q++) begin : g_other
      a_pend_one :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          pend_valid_r[p] && pend_valid_r[q] |-> pend_entry_r[p] != pend_entry_r[q]);
    end
  end

  for (genvar p = 0; p < PPL; p++) begin : g_port_check
    a_spend_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend[p] |-> o_crd_ok[p]);
    a_ask_short :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ask[p] |-> o_can_ask[p] && !o_crd_ok[p] && !i_spend[p]);
    a_short_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_end[p] |-> ##2 tbl_r[$past(chk_entry[p], 2)].state != ECR_HELD);
  end
`endif

endmodule
