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
    output logic    [PPL-1:0]                o_crd_ok,
    output logic    [PPL-1:0]                o_can_ask,
    output logic    [PPL-1:0][ECR_IDX_W-1:0] o_chk_idx,

    // Outcome of the decision stage
    input logic [PPL-1:0] i_want,
    input logic [PPL-1:0] i_short,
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
  logic [NUM_LEAVES-1:0] release_ready;
  logic [NUM_LEAVES-1:0] release_fire;
  logic [NUM_LEAVES-1:0] release_touched;

  function automatic logic [ECR_IDX_W-1:0] entry_of(logic [PORT_W-1:0] port, logic vc, cls_e cls);
    ivc_t ivc;
    ivc.vc  = vc;
    ivc.cls = cls;
    return ECR_IDX_W'(int'(port) * NUM_IVCS + int'(ivc_index(ivc)));
  endfunction

  // Size every ask, at least the minimum grant of the class. A second TLP that
  // waits behind the asking one is covered too while both fit in ECR_ASK_MAX,
  // because one ask per TLP caps a flow of 9-cell TLPs at 9 cells per round trip.
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      logic [CELL_CNT_W-1:0] least;
      logic [CELL_CNT_W:0] both;
      logic [CELL_CNT_W-1:0] cells;
      least = (i_chk_req[p].cls == CLS_NP) ? CELL_CNT_W'(ECR_ASK_MIN_NP)
          : CELL_CNT_W'(ECR_ASK_MIN);
      both = {1'b0, i_chk_req[p].cells} + {1'b0, more_cells_r[p]};
      pair_free[p] = !pair_r[p] || pair_entry_r[p] == chk_entry[p];
      pair_ask[p] = more_r[p] && rec_same[p] && more_desc_r[p] != i_chk_req[p].desc
          && i_chk_req[p].cls != CLS_NP && both <= (CELL_CNT_W + 1)'(ECR_ASK_MAX) && pair_free[p];
      cells = pair_ask[p] ? CELL_CNT_W'(both) : i_chk_req[p].cells;
      ask_size[p] = (cells > least) ? cells : least;
    end
  end

  // Check the balance of every request
  always_comb begin
    for (int p = 0; p < PPL; p++) begin
      logic mine;
      chk_entry[p] =
          ENTRY_W'(entry_of(i_chk_req[p].dst_port, i_chk_req[p].dst_vc, i_chk_req[p].cls));
      o_chk_idx[p] = ECR_IDX_W'(chk_entry[p]);
      chk_leaf[p] = LEAF_W'(i_chk_req[p].dst_port >> LOCAL_BITS);
      mine = tbl_r[chk_entry[p]].state == ECR_IDLE
          || (tbl_r[chk_entry[p]].state == ECR_HELD && int'(tbl_r[chk_entry[p]].owner) == p);
      o_crd_ok[p] = i_chk_valid[p] && mine && tbl_r[chk_entry[p]].bal >= i_chk_req[p].cells;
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
      own_pending[p] = tbl_r[chk_entry[p]].state != ECR_IDLE && int'(tbl_r[chk_entry[p]].owner) == p;
      hold_end[p] = i_short[p] && tbl_r[chk_entry[p]].state == ECR_HELD
          && int'(tbl_r[chk_entry[p]].owner) == p;
      rec_take[p] = i_short[p] && !own_pending[p]
          && !(rec_valid_r[p] && !rec_served_r[p] && !rec_same[p]);
      round_end[p] = o_ask_sent[p] && !rec_others[p];
      more_take[p] = i_chk_valid[p] && !i_spend[p] && own_pending[p] && rec_same[p]
          && i_chk_req[p].desc != ask_desc_r[p];
      keep_held[p] = pair_r[p] && pair_entry_r[p] == chk_entry[p]
          && tbl_r[chk_entry[p]].bal != i_chk_req[p].cells;
    end
  end

  // Pick one ask per channel, rotating from the decision stage's first port
  always_comb begin
    ask_win = '0;
    ask_any = '0;
    for (int n = 0; n < PPL; n++) begin
      int p;
      p = (int'(i_rr) + n) % PPL;
      if (i_ask[p] && !ask_any[chk_leaf[p]]) begin
        ask_win[p] = 1'b1;
        ask_any[chk_leaf[p]] = 1'b1;
      end
    end
  end

  // Release at the sweep position when the entry has gone stale. A release
  // yields to an ask on its channel every other time, and skips an entry that a
  // request spends or asks on in the same cycle.
  always_comb begin
    for (int d = 0; d < NUM_LEAVES; d++) begin
      sweep_idx[d] = ENTRY_W'(d * CHAN_ENTRIES + int'(sweep_r[d]));
      release_ready[d] = tbl_r[sweep_idx[d]].stale && tbl_r[sweep_idx[d]].bal != '0
          && tbl_r[sweep_idx[d]].state != ECR_OUT;
      release_touched[d] = 1'b0;
      for (int p = 0; p < PPL; p++) begin
        if ((i_spend[p] || i_ask[p]) && chk_entry[p] == sweep_idx[d]) release_touched[d] = 1'b1;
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
      o_ecr[d].cells <= '0;
      if (!release_fire[d]) begin
        for (int p = 0; p < PPL; p++) begin
          if (ask_win[p] && int'(chk_leaf[p]) == d) begin
            ivc_t ivc;
            ivc.vc  = i_chk_req[p].dst_vc;
            ivc.cls = i_chk_req[p].cls;
            o_ecr[d].dst_local <= LOCAL_W'(i_chk_req[p].dst_port[LOCAL_BITS-1:0]);
            o_ecr[d].ivc <= ivc_index(ivc);
            o_ecr[d].ask <= 1'b1;
            o_ecr[d].give <= ECR_W'(tbl_r[chk_entry[p]].bal);
            o_ecr[d].cells <= ask_size[p];
          end
        end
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
        entry = tbl_r[e];

        // Mark the entry in use while an eligible TLP asks for it. A held grant
        // counts only its owner's TLPs, so it is released if the owner stops
        // asking while other ports wait for the entry.
        for (int p = 0; p < PPL; p++) begin
          if (i_want[p] && int'(chk_entry[p]) == e
              && (entry.state != ECR_HELD || int'(entry.owner) == p))
            entry.used = 1'b1;
        end

        // Give a held balance to every port, unless its holder asks again
        for (int p = 0; p < PPL; p++) begin
          if (hold_end[p] && int'(chk_entry[p]) == e) entry.state = ECR_IDLE;
        end

        // Apply the spends, asks, grants and releases
        for (int p = 0; p < PPL; p++) begin
          if (i_spend[p] && int'(chk_entry[p]) == e) begin
            entry.bal   = entry.bal - i_chk_req[p].cells;
            entry.state = (entry.state == ECR_HELD && keep_held[p]) ? ECR_HELD : ECR_IDLE;
            entry.stale = 1'b0;
          end
          if (o_ask_sent[p] && int'(chk_entry[p]) == e) begin
            entry.bal   = '0;
            entry.state = ECR_OUT;
            entry.owner = LOCAL_W'(p);
            entry.stale = 1'b0;
          end
        end
        if (i_ecg_valid[PORT] && i_ecg[PORT].leaf == LEAF_W'(LEAF_ID)
            && i_ecg[PORT].ivc == IVC_W'(IVC)) begin
          entry.bal   = entry.bal + i_ecg[PORT].cells;
          entry.state = ECR_HELD;
          entry.used  = 1'b1;
          entry.stale = 1'b0;
        end
        if (release_fire[CHAN] && int'(sweep_idx[CHAN]) == e) begin
          entry.bal   = '0;
          entry.state = ECR_IDLE;
          entry.stale = 1'b0;
        end

        // Mark an unspent balance stale after a whole tick period without use
        if (tick) begin
          entry.stale = entry.bal != '0 && !entry.used;
          entry.used  = 1'b0;
        end
        tbl_r[e] <= entry;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < NUM_LEAVES; d++) begin : g_chan_check
    a_release_gives :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ecr_valid[d] && !o_ecr[d].ask |-> o_ecr[d].give != '0);
    a_ask_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ecr_valid[d] && o_ecr[d].ask |-> o_ecr[d].cells >= CELL_CNT_W'(ECR_ASK_MIN_NP));
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_grant_check
    // A grant answers an outstanding ask
    a_grant_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ecg_valid[e] && i_ecg[e].leaf == LEAF_W'(LEAF_ID)
        |-> tbl_r[e*NUM_IVCS+int'(i_ecg[e].ivc)].state == ECR_OUT);
  end

  for (genvar p = 0; p < PPL; p++) begin : g_port_check
    a_spend_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend[p] |-> o_crd_ok[p]);
    a_ask_short :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ask[p] |-> o_can_ask[p] && !o_crd_ok[p] && !i_spend[p]);
    a_short_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_end[p] |=> tbl_r[$past(chk_entry[p])].state != ECR_HELD);
  end
`endif

endmodule
