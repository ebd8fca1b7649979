// Tx lane credit return

module bpsw_tx_lcrd
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic  [                TX_LANES-1:0]               i_valid,
    input  cell_t [                TX_LANES-1:0]               i_cell,
    input  logic  [$clog2(TX_FRONT_CELLS+1)-1:0]               i_front_count,
    input  logic                                               i_free_valid,
    input  logic  [                   IVC_W-1:0]               i_free_ivc,
    output logic  [                TX_LANES-1:0][NUM_IVCS-1:0] o_crd
);

  // Staging split: per class OWN cells and one guard cell, the rest shared
  localparam int OWN = 3;
  localparam int SHARED = STG_CELLS - NUM_IVCS * (OWN + 1);
  localparam int CNT_W = $clog2(STG_CELLS + 1);

  // An NP class takes at most NP_SHARED shared cells, so it never holds more than NP_STG_CELLS
  localparam int NP_SHARED = NP_STG_CELLS - OWN - 1;

  // Outstanding targets
  localparam int TARGET_IDLE = 2;
  localparam int TARGET_OPEN = 8;
  localparam int TARGET_AUX = 2;
  localparam int AUX_LIMIT = TX_FRONT_CELLS - 1;
  localparam int INIT_PER_CLASS = TX_LANE_CRD_INIT + TX_LANE1_CRD_INIT;
  localparam int INIT_OWN = INIT_PER_CLASS < OWN ? INIT_PER_CLASS : OWN;
  localparam int INIT_SHARED = INIT_PER_CLASS - INIT_OWN;
  localparam int NUM_CANDS = TX_LANES * NUM_IVCS;
  localparam int CAND_W = $clog2(NUM_CANDS);
  localparam int OUT_W = $clog2(TARGET_OPEN + 1);
  localparam int LANE_W = $clog2(NUM_IVCS * TARGET_OPEN + TX_FRONT_CELLS + 2);

  logic [TX_LANES-1:0][NUM_IVCS-1:0][OUT_W-1:0] out_r;
  logic [TX_LANES-1:0][NUM_IVCS-1:0][OUT_W-1:0] out_nxt;
  logic [TX_LANES-1:0][NUM_IVCS-1:0] open_r;
  logic [TX_LANES-1:0][NUM_IVCS-1:0] open_nxt;
  logic [NUM_IVCS-1:0] older_r;
  logic [NUM_IVCS-1:0] older_nxt;
  logic [NUM_IVCS-1:0][CNT_W-1:0] own_r;
  logic [NUM_IVCS-1:0][CNT_W-1:0] own_nxt;
  logic [NUM_IVCS-1:0][CNT_W-1:0] shr_r;
  logic [NUM_IVCS-1:0][CNT_W-1:0] shr_nxt;
  logic [CNT_W-1:0] shr_total_r;
  logic [CNT_W-1:0] shr_total_nxt;
  logic [NUM_IVCS-1:0] guard_r;
  logic [NUM_IVCS-1:0] guard_nxt;
  logic [CAND_W-1:0] rr_r;
  logic [CAND_W-1:0] rr_nxt;
  logic [TX_LANES-1:0][NUM_IVCS-1:0] crd_nxt;
  logic guard_grant_r;

  logic [NUM_IVCS-1:0] granted;
  logic [NUM_IVCS-1:0] own_below;
  logic [NUM_IVCS-1:0] take_own;
  logic [NUM_IVCS-1:0] take_shared;
  logic [NUM_IVCS-1:0] take_guard;
  logic [NUM_IVCS-1:0] guard_held;
  logic [NUM_IVCS-1:0] oldest_lane;
  logic [NUM_IVCS-1:0] has_open;
  logic [NUM_IVCS-1:0] room;
  logic [NUM_IVCS-1:0] guard_want;
  logic [NUM_CANDS-1:0] normal_want;
  logic [NUM_CANDS-1:0] normal_first;
  logic [NUM_IVCS-1:0] guard_first;
  logic [LANE_W-1:0] aux_total;
  logic [LANE_W-1:0] aux_parked;
  logic aux_ok;
  logic grant_guard;

  // Split the grant of the last cycle, which the cell counters take in this cycle. The grant is
  // counted a cycle late to keep the counter adds off the arbitration path, so every room check
  // below treats it as already used.
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      granted[c] = o_crd[0][c] | o_crd[1][c];
      own_below[c] = own_r[c] < CNT_W'(OWN);
      take_guard[c] = granted[c] && guard_grant_r;
      take_own[c] = granted[c] && !guard_grant_r && own_below[c];
      take_shared[c] = granted[c] && !guard_grant_r && !own_below[c];
      guard_held[c] = guard_r[c] || take_guard[c];
    end
  end

  // Find the oldest open packet and the room of each class
  always_comb begin
    logic shared_free;
    shared_free = |take_shared ? shr_total_r < CNT_W'(SHARED - 1) : shr_total_r < CNT_W'(SHARED);
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic own_free;
      logic np_free;
      has_open[c] = open_r[0][c] | open_r[1][c];
      oldest_lane[c] = (open_r[0][c] & open_r[1][c]) ? older_r[c] : open_r[1][c];
      own_free = take_own[c] ? own_r[c] < CNT_W'(OWN - 1) : own_below[c];
      np_free = take_shared[c] ? shr_r[c] < CNT_W'(NP_SHARED - 1) : shr_r[c] < CNT_W'(NP_SHARED);
      room[c] = own_free || (shared_free && (c % NUM_CLASSES != int'(CLS_NP) || np_free));
    end
  end

  // Sum the auxiliary lane credits
  always_comb begin
    aux_total  = '0;
    aux_parked = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      aux_total = aux_total + LANE_W'(out_r[1][c]);
      if (!open_r[1][c]) aux_parked = aux_parked + LANE_W'(out_r[1][c]);
    end
  end

  // Bound lane 1 credits and front cells so two lanes at once cannot overflow the front buffer.
  // A lane 0 cell is assumed to arrive in every cycle, so the grant does not wait on the input.
  always_comb begin
    logic [LANE_W:0] load;
    load = (LANE_W + 1)'(aux_total) + (LANE_W + 1)'(i_front_count) + (LANE_W + 1)'(1);
    if (i_front_count != '0) load = load - (LANE_W + 1)'(1);
    aux_ok = load <= (LANE_W + 1)'(AUX_LIMIT - 1);
  end

  // Find classes whose oldest open packet needs the guard cell
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      guard_want[c] = has_open[c] && !room[c] && !guard_held[c] &&
          out_r[oldest_lane[c]][c] == '0 && (!oldest_lane[c] || aux_ok);
    end
  end

  // Find lanes below their outstanding target
  always_comb begin
    for (int c = 0; c < NUM_IVCS; c++) begin
      normal_want[c] = room[c] && out_r[0][c] < OUT_W'(open_r[0][c] ? TARGET_OPEN : TARGET_IDLE);
      normal_want[NUM_IVCS+c] = room[c] && aux_ok &&
          (open_r[1][c] ? out_r[1][c] < OUT_W'(TARGET_AUX) : aux_parked == '0);
    end
  end

  // Pick one grant a cycle, guard first, then the first wanted lane and class at or after the
  // round-robin pointer. The choice stays one-hot so the counters never decode an index.
  always_comb begin
    logic [NUM_CANDS-1:0] upper;
    upper = normal_want & ~((NUM_CANDS'(1) << rr_r) - NUM_CANDS'(1));
    normal_first = upper != '0 ? upper & (~upper + NUM_CANDS'(1)) :
        normal_want & (~normal_want + NUM_CANDS'(1));
    guard_first = guard_want & (~guard_want + NUM_IVCS'(1));
    grant_guard = |guard_want;
    crd_nxt = '0;
    if (grant_guard) begin
      for (int c = 0; c < NUM_IVCS; c++) crd_nxt[oldest_lane[c]][c] = guard_first[c];
    end else begin
      crd_nxt = normal_first;
    end
  end

  // Move the round-robin pointer past a normal grant
  always_comb begin
    rr_nxt = rr_r;
    if (!grant_guard) begin
      for (int i = 0; i < NUM_CANDS; i++) begin
        if (normal_first[i]) rr_nxt = i == NUM_CANDS - 1 ? '0 : CAND_W'(i + 1);
      end
    end
  end

  // Track open packets and outstanding credits
  always_comb begin
    logic [IVC_W-1:0] ivc;
    ivc = '0;
    out_nxt = out_r;
    open_nxt = open_r;
    older_nxt = older_r;
    for (int l = 0; l < TX_LANES; l++) begin
      if (i_valid[l]) begin
        ivc = ivc_index(i_cell[l].ivc);
        out_nxt[l][ivc] = out_nxt[l][ivc] - OUT_W'(1);
        if (i_cell[l].sop && !i_cell[l].eop) begin
          open_nxt[l][ivc] = 1'b1;
          if (open_r[1-l][ivc]) older_nxt[ivc] = 1'(1 - l);
          else if (l == 1 && open_nxt[0][ivc]) older_nxt[ivc] = 1'b0;
          else older_nxt[ivc] = 1'(l);
        end
        if (i_cell[l].eop) open_nxt[l][ivc] = 1'b0;
      end
    end
    for (int l = 0; l < TX_LANES; l++) begin
      for (int c = 0; c < NUM_IVCS; c++) begin
        out_nxt[l][c] = out_nxt[l][c] + OUT_W'(crd_nxt[l][c]);
      end
    end
  end

  // Count the last grant, then the freed cell, guard first
  always_comb begin
    logic [NUM_IVCS-1:0] free_guard;
    logic [NUM_IVCS-1:0] free_shared;
    logic [NUM_IVCS-1:0] free_own;
    for (int c = 0; c < NUM_IVCS; c++) begin
      logic freed;
      freed = i_free_valid && i_free_ivc == IVC_W'(c);
      free_guard[c] = freed && guard_held[c];
      free_shared[c] = freed && !guard_held[c] && (shr_r[c] != '0 || take_shared[c]);
      free_own[c] = freed && !guard_held[c] && !(shr_r[c] != '0 || take_shared[c]);
      guard_nxt[c] = guard_held[c] && !free_guard[c];
      own_nxt[c] = own_r[c] + CNT_W'(take_own[c]) - CNT_W'(free_own[c]);
      shr_nxt[c] = shr_r[c] + CNT_W'(take_shared[c]) - CNT_W'(free_shared[c]);
    end
    shr_total_nxt = shr_total_r + CNT_W'(|take_shared) - CNT_W'(|free_shared);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r[0]      <= {NUM_IVCS{OUT_W'(TX_LANE_CRD_INIT)}};
      out_r[1]      <= {NUM_IVCS{OUT_W'(TX_LANE1_CRD_INIT)}};
      open_r        <= '0;
      older_r       <= '0;
      own_r         <= {NUM_IVCS{CNT_W'(INIT_OWN)}};
      shr_r         <= {NUM_IVCS{CNT_W'(INIT_SHARED)}};
      shr_total_r   <= CNT_W'(NUM_IVCS * INIT_SHARED);
      guard_r       <= '0;
      rr_r          <= '0;
      o_crd         <= '0;
      guard_grant_r <= 1'b0;
    end else begin
      out_r         <= out_nxt;
      open_r        <= open_nxt;
      older_r       <= older_nxt;
      own_r         <= own_nxt;
      shr_r         <= shr_nxt;
      shr_total_r   <= shr_total_nxt;
      guard_r       <= guard_nxt;
      rr_r          <= rr_nxt;
      o_crd         <= crd_nxt;
      guard_grant_r <= grant_guard;
    end
  end

`ifndef SYNTHESIS
  logic [CNT_W+3:0] used_total;
  always_comb begin
    used_total = '0;
    for (int c = 0; c < NUM_IVCS; c++) begin
      used_total = used_total + (CNT_W + 4)'(own_r[c]) + (CNT_W + 4)'(shr_r[c]) +
          (CNT_W + 4)'(guard_r[c]);
    end
  end

  for (genvar l = 0; l < TX_LANES; l++) begin : g_lane_chk
    // A cell arrives only against a credit
    a_credit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[l] |-> out_r[l][ivc_index(
        i_cell[l].ivc
    )] != '0);
  end

  for (genvar c = 0; c < NUM_IVCS; c++) begin : g_class_chk
    a_own_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) own_r[c] <= CNT_W'(OWN));
    // A class never frees more cells than it was granted
    a_free_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free_valid && i_free_ivc == IVC_W'(c) |->
        own_r[c] != '0 || shr_r[c] != '0 || guard_r[c]);
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_np_chk
    localparam int NP = v * NUM_CLASSES + int'(CLS_NP);
    a_np_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (CNT_W + 1)'(own_r[NP]) + (CNT_W + 1)'(shr_r[NP]) + (CNT_W + 1)'(guard_r[NP]) <=
        (CNT_W + 1)'(NP_STG_CELLS));
  end

  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shr_total_r <= CNT_W'(SHARED));
  a_staging_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_total <= (CNT_W + 4)'(STG_CELLS));
  a_aux_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      LANE_W'(aux_total) + LANE_W'(i_front_count) <= LANE_W'(TX_FRONT_CELLS));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_crd));
`endif

endmodule
