// Ordering queue of one VC and class

module bpsw_ordq_queue
  import bpsw_pkg::*;
  import bpsw_ordq_pkg::*;
#(
    parameter cls_e CLS = CLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    // New entry
    input logic                        i_push,
    input logic       [DESC_IDX_W-1:0] i_push_idx,
    input ord_entry_t                  i_push_entry,

    // Overflow list, linked through the descriptor store
    output logic                        o_link_we,
    output logic       [DESC_IDX_W-1:0] o_link_idx,
    output logic       [DESC_IDX_W-1:0] o_link_val,
    output logic       [DESC_IDX_W-1:0] o_list_head,
    input  ord_entry_t                  i_head_entry,
    input  logic       [DESC_IDX_W-1:0] i_head_next,

    // Departure of one entry
    input  logic                  i_remove,
    input  logic [DESC_IDX_W-1:0] i_remove_idx,
    output logic [     WIN_W-1:0] o_remove_pos,

    // Request and answer marks
    input logic                  i_pick,
    input logic                  i_deny,
    input logic [DESC_IDX_W-1:0] i_deny_idx,
    input logic                  i_grant,
    input logic [DESC_IDX_W-1:0] i_grant_idx,
    input logic                  i_retry_clear,

    // Eligibility terms
    input logic [PORT_DESCS-1:0]               i_pown_zero,
    input logic [  NUM_IVCS-1:0]               i_ivc_free,
    input logic                                i_walk_cfg_ok,

    // Oldest entry that may ask plsel, and oldest entry to discard or deliver locally
    output logic     o_cand_valid,
    output oq_slot_t o_cand,
    output logic     o_take_valid,
    output oq_slot_t o_take,

    output logic [AHEAD_W-1:0] o_count
);

  oq_slot_t [SCHED_WINDOW-1:0] win_r;
  oq_slot_t [SCHED_WINDOW-1:0] win_nxt;
  logic [WIN_W:0] win_cnt_r;
  logic [WIN_W:0] win_cnt_nxt;
  logic [DESC_IDX_W-1:0] head_r;
  logic [DESC_IDX_W-1:0] head_nxt;
  logic [DESC_IDX_W-1:0] tail_r;
  logic [DESC_IDX_W-1:0] tail_nxt;
  logic [AHEAD_W-1:0] list_len_r;
  logic [AHEAD_W-1:0] list_len_nxt;

  // Eligibility is worked out both without and with a pick of the candidate
  // in this cycle, and the pick only selects between the two at the end.
  logic [SCHED_WINDOW-1:0] slot_valid;
  logic [SCHED_WINDOW-1:0] cand_hit;
  logic [1:0][SCHED_WINDOW-1:0] in_flight;
  logic [SCHED_WINDOW-1:0] order_base;
  logic [SCHED_WINDOW-1:0][SCHED_WINDOW-1:0] wait_older;
  logic [SCHED_WINDOW-1:0][SCHED_WINDOW-1:0] hold_younger;
  logic [1:0][SCHED_WINDOW-1:0] ask_ok;
  logic [SCHED_WINDOW-1:0] take_ok;
  logic [SCHED_WINDOW-1:0] remove_hit;

  logic [1:0] cand_found;
  oq_slot_t [1:0] cand_best;
  logic cand_valid_nxt;
  oq_slot_t cand_nxt;
  logic take_valid_nxt;
  oq_slot_t take_nxt;
  logic cand_valid_r;
  oq_slot_t cand_r;
  logic take_valid_r;
  oq_slot_t take_r;

  function automatic logic local_take(disp_e disp);
    return disp == DISP_DISCARD || disp == DISP_CFG;
  endfunction

  function automatic logic same_stream(logic [PORT_W-1:0] port_a, logic vc_a,
                                       logic [PORT_W-1:0] port_b, logic vc_b);
    return port_a == port_b && vc_a == vc_b;
  endfunction

  // Decode the window
  always_comb begin
    for (int s = 0; s < SCHED_WINDOW; s++) begin
      slot_valid[s] = (WIN_W + 1)'(s) < win_cnt_r;
      remove_hit[s] = slot_valid[s] && win_r[s].idx == i_remove_idx;
      cand_hit[s] = slot_valid[s] && cand_valid_r && win_r[s].idx == cand_r.idx;
      in_flight[0][s] = win_r[s].pending && !(i_deny && win_r[s].idx == i_deny_idx);
      in_flight[1][s] = in_flight[0][s] || cand_hit[s];
    end
    o_remove_pos = '0;
    for (int s = SCHED_WINDOW - 1; s >= 0; s--) begin
      if (remove_hit[s]) o_remove_pos = WIN_W'(s);
    end
  end

  // Check each window entry against the other entries of its stream. What
  // depends on the entries in flight is kept apart, as masks over the window.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int s = 0; s < SCHED_WINDOW; s++) begin
      oq_key_t mine;
      mine = win_r[s].key;
      order_base[s] = 1'b1;
      wait_older[s] = '0;
      hold_younger[s] = '0;
      if (CLS == CLS_P) begin
        for (int k = 0; k < s; k++) begin
          oq_key_t older;
          logic may_pass;
          logic blocks;
          older = win_r[k].key;
          may_pass = (mine.disp != DISP_BCAST) && older.disp != DISP_BCAST &&
              (code_ro(mine.code) || (code_ido(mine.code) && older.flow_idx != mine.flow_idx));
          blocks = !local_take(older.disp) && (older.disp == DISP_BCAST
              || mine.disp == DISP_BCAST || same_stream(
              older.dst_port, older.dst_vc, mine.dst_port, mine.dst_vc
          )) && (mine.disp == DISP_BCAST || !may_pass);

          // Let a P follow an older P of its stream that is already at plane
          // selection. Plane selection refuses it if that older P is refused.
          if (blocks && (mine.disp == DISP_BCAST || older.disp == DISP_BCAST)) order_base[s] = 1'b0;
          else if (blocks) wait_older[s][k] = 1'b1;
        end

        // Hold a P while a younger P of its stream is at plane selection. The
        // requests of one stream then go out oldest first, which the refusal
        // chain of plane selection relies on.
        for (int k = s + 1; k < SCHED_WINDOW; k++) begin
          oq_key_t younger;
          younger = win_r[k].key;
          hold_younger[s][k] = slot_valid[k] && mine.disp != DISP_BCAST
              && younger.disp != DISP_BCAST && same_stream(
              younger.dst_port, younger.dst_vc, mine.dst_port, mine.dst_vc
          );
        end
      end else begin
        if (!code_pass_p(mine.code) && !i_pown_zero[win_r[s].idx]) order_base[s] = 1'b0;
        if (CLS == CLS_CPL) begin
          for (int k = 0; k < s; k++) begin
            oq_key_t older;
            older = win_r[k].key;
            if (!local_take(
                    older.disp
                ) && same_stream(
                    older.dst_port, older.dst_vc, mine.dst_port, mine.dst_vc
                ) && older.flow_idx == mine.flow_idx)
              order_base[s] = 1'b0;
          end
        end
      end
    end
  end

  // Combine with the entries in flight and the read-port room
  always_comb begin
    for (int s = 0; s < SCHED_WINDOW; s++) begin
      oq_key_t mine;
      ivc_t ivc;
      logic [IVC_W-1:0] ivc_idx;
      logic base_ok;
      mine = win_r[s].key;
      ivc.vc = mine.dst_vc;
      ivc.cls = CLS;
      ivc_idx = ivc_index(ivc);
      take_ok[s] = slot_valid[s]
          && (mine.disp == DISP_DISCARD || (mine.disp == DISP_CFG && i_walk_cfg_ok));
      // The scheduler checks the room of a broadcast per copy
      base_ok = slot_valid[s] && !local_take(mine.disp) && order_base[s]
          && (mine.disp == DISP_BCAST || i_ivc_free[ivc_idx]);
      for (int b = 0; b < 2; b++) begin
        ask_ok[b][s] = base_ok && !in_flight[b][s] && (wait_older[s] & ~in_flight[b]) == '0
            && (hold_younger[s] & in_flight[b]) == '0;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the oldest eligible entry, fresh entries before retried ones
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic found_fresh;
      logic found_retry;
      oq_slot_t fresh;
      oq_slot_t retried;
      found_fresh = 1'b0;
      found_retry = 1'b0;
      fresh = '0;
      retried = '0;
      for (int s = SCHED_WINDOW - 1; s >= 0; s--) begin
        if (ask_ok[b][s] && !win_r[s].retry) begin
          found_fresh = 1'b1;
          fresh = win_r[s];
        end
        if (ask_ok[b][s] && win_r[s].retry) begin
          found_retry = 1'b1;
          retried = win_r[s];
        end
      end
      cand_found[b] = found_fresh || found_retry;
      cand_best[b]  = found_fresh ? fresh : retried;
    end

    // Apply this cycle's pick last
    cand_valid_nxt = cand_found[i_pick];
    cand_nxt = cand_best[i_pick];

    take_valid_nxt = 1'b0;
    take_nxt = '0;
    for (int s = SCHED_WINDOW - 1; s >= 0; s--) begin
      if (take_ok[s]) begin
        take_valid_nxt = 1'b1;
        take_nxt = win_r[s];
      end
    end
  end

  // Update the window and the overflow list
  always_comb begin
    logic [WIN_W:0] cnt;
    logic [AHEAD_W-1:0] len;
    oq_slot_t fill;
    fill = '0;
    win_nxt = win_r;
    cnt = win_cnt_r;
    len = list_len_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    o_link_we = 1'b0;
    o_link_idx = tail_r;
    o_link_val = i_push_idx;

    // Mark requests and answers
    for (int s = 0; s < SCHED_WINDOW; s++) begin
      if (i_retry_clear) win_nxt[s].retry = 1'b0;
      if (i_pick && cand_hit[s]) win_nxt[s].pending = 1'b1;
      if (i_deny && win_r[s].idx == i_deny_idx) begin
        win_nxt[s].pending = 1'b0;
        win_nxt[s].retry   = 1'b1;
      end
      if (i_grant && win_r[s].idx == i_grant_idx) win_nxt[s].pending = 1'b0;
    end

    // Close the gap of a departing entry
    if (i_remove && remove_hit != '0) begin
      for (int s = 0; s < SCHED_WINDOW - 1; s++) begin
        if (WIN_W'(s) >= o_remove_pos) win_nxt[s] = win_nxt[s+1];
      end
      cnt = cnt - (WIN_W + 1)'(1);
    end

    // Refill from the list
    if (len != '0 && cnt < (WIN_W + 1)'(SCHED_WINDOW)) begin
      fill.idx = head_r;
      fill.seq = i_head_entry.seq;
      fill.key = key_of(i_head_entry);
      fill.retry = 1'b0;
      fill.pending = 1'b0;
      win_nxt[cnt[WIN_W-1:0]] = fill;
      cnt = cnt + (WIN_W + 1)'(1);
      len = len - AHEAD_W'(1);
      head_nxt = i_head_next;
    end

    // Place a new entry
    if (i_push) begin
      if (len == '0 && cnt < (WIN_W + 1)'(SCHED_WINDOW)) begin
        fill.idx = i_push_idx;
        fill.seq = i_push_entry.seq;
        fill.key = key_of(i_push_entry);
        fill.retry = 1'b0;
        fill.pending = 1'b0;
        win_nxt[cnt[WIN_W-1:0]] = fill;
        cnt = cnt + (WIN_W + 1)'(1);
      end else begin
        if (len == '0) begin
          head_nxt = i_push_idx;
        end else begin
          o_link_we = 1'b1;
        end
        tail_nxt = i_push_idx;
        len = len + AHEAD_W'(1);
      end
    end

    win_cnt_nxt  = cnt;
    list_len_nxt = len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_cnt_r <= '0;
      list_len_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      cand_valid_r <= 1'b0;
      take_valid_r <= 1'b0;
    end else begin
      win_cnt_r <= win_cnt_nxt;
      list_len_r <= list_len_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      cand_valid_r <= cand_valid_nxt;
      take_valid_r <= take_valid_nxt;
    end
  end

  // Window contents are qualified by the count. The candidate and take entries
  // are zero while not valid, so that nothing downstream sees unreset window
  // slots, and the count is reset, so they are zero from the second reset cycle.
  always_ff @(posedge i_clk) begin
    win_r  <= win_nxt;
    cand_r <= cand_nxt;
    take_r <= take_nxt;
  end

  assign o_list_head = head_r;
  assign o_cand_valid = cand_valid_r;
  assign o_cand = cand_r;
  assign o_take_valid = take_valid_r;
  assign o_take = take_r;
  assign o_count = AHEAD_W'(win_cnt_r) + list_len_r;

`ifndef SYNTHESIS
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= AHEAD_W'(PORT_DESCS));
  a_list_behind_full_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_len_r != '0 |-> win_cnt_r == (WIN_W + 1)'(SCHED_WINDOW));
  a_remove_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_remove |-> remove_hit != '0);
  a_remove_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(remove_hit));
  a_remove_not_pending_ask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_remove && i_pick |-> cand_r.idx != i_remove_idx);
  a_pick_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |-> cand_valid_r && $onehot(cand_hit) && (cand_hit & in_flight[0]) == '0);
`endif

endmodule
