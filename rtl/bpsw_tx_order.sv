// Tx posted-before rule for NP and Cpl heads

module bpsw_tx_order
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [  TX_LANES-1:0]                 i_arrive,
    input  logic [  TX_LANES-1:0][     IVC_W-1:0] i_arrive_ivc,
    input  logic [  TX_LANES-1:0][STG_ADDR_W-1:0] i_arrive_addr,
    input  logic [  NUM_IVCS-1:0]                 i_depart,
    input  logic [   NUM_VCS-1:0][STG_ADDR_W-1:0] i_p_head,
    input  logic [   NUM_VCS-1:0][STG_ADDR_W-1:0] i_p_tail,
    input  logic [   NUM_VCS-1:0]                 i_p_left,
    input  logic [  NUM_IVCS-1:0]                 i_load,
    input  logic [  NUM_IVCS-1:0]                 i_load_arrive,
    input  logic [  NUM_IVCS-1:0]                 i_load_lane,
    input  logic                                  i_load_pick,
    input  logic [STG_ADDR_W-1:0]                 i_pick_next,
    input  logic [STG_ADDR_W-1:0]                 i_cur_next,
    input  logic [  NUM_IVCS-1:0]                 i_head_next,
    output logic                                  o_next_group,
    output logic [  NUM_IVCS-1:0]                 o_blocked
);

  // A P start cell is marked when an NP (or Cpl) is the first of its class to arrive behind it. That
  // NP starts a group, and every group whose marked P is still queued waits. Groups leave in order,
  // so with M marked P queued and G group starts queued, the head waits exactly when it starts a
  // group and M equals G.
  localparam int KINDS = NUM_CLASSES - 1;
  localparam int MG_W = TX_CNT_W;

  logic [STG_CELLS-1:0] np_mark_r;
  logic [STG_CELLS-1:0] cpl_mark_r;
  logic [STG_CELLS-1:0] group_r;
  logic [NUM_VCS-1:0][KINDS-1:0] head_mark;
  logic [NUM_VCS-1:0][KINDS-1:0] since_r;
  logic [NUM_VCS-1:0][KINDS-1:0] since_nxt;
  logic [NUM_VCS-1:0][KINDS-1:0][MG_W-1:0] marks_r;
  logic [NUM_VCS-1:0][KINDS-1:0][MG_W-1:0] marks_nxt;
  logic [NUM_VCS-1:0][KINDS-1:0][MG_W-1:0] groups_r;
  logic [NUM_VCS-1:0][KINDS-1:0][MG_W-1:0] groups_nxt;
  logic [TX_LANES-1:0] arrive_group;
  logic [TX_LANES-1:0] arrive_mark;
  logic [TX_LANES-1:0][STG_ADDR_W-1:0] mark_addr;
  logic [NUM_IVCS-1:0] head_group_r;
  logic [NUM_IVCS-1:0] head_group_nxt;
  logic [NUM_IVCS-1:0] blocked_nxt;
  logic group_link;

  // Count marks and group starts, lane 0's arrival first. An NP or Cpl starts a group when a P of
  // its VC arrived since the last NP or Cpl and is still queued; the P tail is then marked.
  always_comb begin
    logic [NUM_VCS-1:0] p_left;
    logic [NUM_VCS-1:0][STG_ADDR_W-1:0] p_tail;
    since_nxt = since_r;
    marks_nxt = marks_r;
    groups_nxt = groups_r;
    p_left = i_p_left;
    p_tail = i_p_tail;
    arrive_group = '0;
    arrive_mark = '0;
    mark_addr = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      head_mark[v][0] = np_mark_r[i_p_head[v]];
      head_mark[v][1] = cpl_mark_r[i_p_head[v]];
    end
    for (int l = 0; l < TX_LANES; l++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (i_arrive[l] && i_arrive_ivc[l] == IVC_W'(v * NUM_CLASSES)) begin
          since_nxt[v] = '1;
          p_left[v] = 1'b1;
          p_tail[v] = i_arrive_addr[l];
        end
        for (int k = 0; k < KINDS; k++) begin
          if (i_arrive[l] && i_arrive_ivc[l] == IVC_W'(v * NUM_CLASSES + k + 1)) begin
            arrive_group[l] = since_nxt[v][k] && p_left[v];
            arrive_mark[l] = arrive_group[l];
            mark_addr[l] = p_tail[v];
            since_nxt[v][k] = 1'b0;
            if (arrive_group[l]) begin
              marks_nxt[v][k]  = marks_nxt[v][k] + MG_W'(1);
              groups_nxt[v][k] = groups_nxt[v][k] + MG_W'(1);
            end
          end
        end
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int k = 0; k < KINDS; k++) begin
        logic [IVC_W-1:0] c;
        c = IVC_W'(v * NUM_CLASSES + k + 1);
        if (i_depart[v*NUM_CLASSES] && head_mark[v][k])
          marks_nxt[v][k] = marks_nxt[v][k] - MG_W'(1);
        if (i_depart[c] && head_group_r[c] && !i_head_next[c])
          groups_nxt[v][k] = groups_nxt[v][k] - MG_W'(1);
      end
    end
  end

  // Look up the group flag of the TLP after the one the reader ends, for both cells it can take
  always_comb begin
    group_link = i_load_pick ? group_r[i_pick_next] : group_r[i_cur_next];
  end

  assign o_next_group = group_r[i_cur_next];

  // Track whether each head starts a group, and whether it waits. An arrival adds to both counts
  // alike, so only the departures decide whether they end up equal, and the three possible
  // outcomes are compared from the registers ahead of the choice.
  always_comb begin
    head_group_nxt = head_group_r;
    blocked_nxt = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      int   v;
      int   k;
      logic mark_left;
      logic group_left;
      logic same;
      v = c / NUM_CLASSES;
      k = c % NUM_CLASSES - 1;
      if (c % NUM_CLASSES != int'(CLS_P)) begin
        if (i_load[c])
          head_group_nxt[c] = i_load_arrive[c] ? arrive_group[i_load_lane[c]] : group_link;
        mark_left  = i_depart[v*NUM_CLASSES] && head_mark[v][k];
        group_left = i_depart[c] && head_group_r[c] && !i_head_next[c];
        if (mark_left == group_left) same = marks_r[v][k] == groups_r[v][k];
        else if (mark_left) same = marks_r[v][k] == groups_r[v][k] + MG_W'(1);
        else same = marks_r[v][k] + MG_W'(1) == groups_r[v][k];
        blocked_nxt[c] = head_group_nxt[c] && same;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r      <= '0;
      marks_r      <= '0;
      groups_r     <= '0;
      head_group_r <= '0;
      o_blocked    <= '0;
    end else begin
      since_r      <= since_nxt;
      marks_r      <= marks_nxt;
      groups_r     <= groups_nxt;
      head_group_r <= head_group_nxt;
      o_blocked    <= blocked_nxt;
    end
  end

  // Mark the P tail behind which a group starts, and clear the marks of a new P. Lane 1's writes
  // come last, so a mark that lane 1 sets on lane 0's new P stands.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < TX_LANES; l++) begin
      if (i_arrive[l]) begin
        if (i_arrive_ivc[l] == IVC_W'(CLS_P) || i_arrive_ivc[l] == IVC_W'(NUM_CLASSES + int'(CLS_P)))
        begin
          np_mark_r[i_arrive_addr[l]]  <= 1'b0;
          cpl_mark_r[i_arrive_addr[l]] <= 1'b0;
        end else begin
          group_r[i_arrive_addr[l]] <= arrive_group[l];
          if (arrive_mark[l] && (i_arrive_ivc[l] == IVC_W'(CLS_NP) ||
              i_arrive_ivc[l] == IVC_W'(NUM_CLASSES + int'(CLS_NP))))
            np_mark_r[mark_addr[l]] <= 1'b1;
          if (arrive_mark[l] && (i_arrive_ivc[l] == IVC_W'(CLS_CPL) ||
              i_arrive_ivc[l] == IVC_W'(NUM_CLASSES + int'(CLS_CPL))))
            cpl_mark_r[mark_addr[l]] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_chk
    for (genvar k = 0; k < KINDS; k++) begin : g_kind_chk
      localparam int C = v * NUM_CLASSES + k + 1;
      // Every queued mark belongs to a group still queued
      a_marks_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) marks_r[v][k] <= groups_r[v][k]);
      // An NP or Cpl leaves only when no older P of its VC is queued. One offered before its
      // load never starts a group, so it cannot wait.
      a_depart_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_depart[C] && !i_head_next[C] |-> !o_blocked[C]);
      a_depart_next :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_depart[C] && i_head_next[C] |-> !o_next_group);
    end
  end
`endif

endmodule
