// Tx posted-ahead count of one NP or Cpl queue

module bpsw_tx_pahead
  import bpsw_pkg::*;
#(
    localparam int CNT_W = $clog2(STG_CELLS + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_p_depart,
    input  logic [CNT_W-1:0] i_p_count,
    input  logic             i_arrive,
    input  logic             i_depart,
    input  logic [CNT_W-1:0] i_queue_count,
    input  logic [CNT_W-1:0] i_next_gap,
    output logic [CNT_W-1:0] o_gap,
    output logic             o_clear
);

  // The head keeps its own count of P ahead. Every later entry keeps the P that arrived between it
  // and the entry before it (its gap). P departures beyond the head are kept as a surplus and taken
  // from the gaps as entries reach the head.
  logic [CNT_W-1:0] head_r;
  logic [CNT_W-1:0] head_nxt;
  logic [CNT_W-1:0] surplus_r;
  logic [CNT_W-1:0] surplus_nxt;
  logic [CNT_W-1:0] tail_r;
  logic [CNT_W-1:0] tail_nxt;

  always_comb begin
    logic [CNT_W-1:0] head_dep;
    logic [CNT_W-1:0] surplus_dep;
    logic [CNT_W-1:0] tail_dep;
    logic [CNT_W-1:0] remaining;
    logic [  CNT_W:0] ahead;
    ahead = '0;
    head_dep = head_r;
    surplus_dep = surplus_r;
    tail_dep = tail_r;
    o_gap = '0;

    // Count down on a P departure
    if (i_p_depart) begin
      if (head_r != '0) head_dep = head_r - CNT_W'(1);
      else if (tail_r != '0) surplus_dep = surplus_r + CNT_W'(1);
      if (tail_r != '0) tail_dep = tail_r - CNT_W'(1);
    end

    // Advance the head
    head_nxt = head_dep;
    surplus_nxt = surplus_dep;
    tail_nxt = tail_dep;
    remaining = i_queue_count;
    if (i_depart) begin
      remaining = i_queue_count - CNT_W'(1);
      if (remaining == '0) begin
        head_nxt = '0;
        surplus_nxt = '0;
        tail_nxt = '0;
      end else begin
        ahead = (CNT_W + 1)'(head_dep) + (CNT_W + 1)'(i_next_gap);
        if (ahead >= (CNT_W + 1)'(surplus_dep)) begin
          head_nxt = CNT_W'(ahead - (CNT_W + 1)'(surplus_dep));
          surplus_nxt = '0;
        end else begin
          head_nxt = '0;
          surplus_nxt = CNT_W'((CNT_W + 1)'(surplus_dep) - ahead);
        end
      end
    end

    // Record a new entry
    if (i_arrive) begin
      if (remaining == '0) begin
        head_nxt = i_p_count;
        surplus_nxt = '0;
      end else begin
        o_gap = i_p_count - tail_nxt;
      end
      tail_nxt = i_p_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      surplus_r <= '0;
      tail_r    <= '0;
    end else begin
      head_r    <= head_nxt;
      surplus_r <= surplus_nxt;
      tail_r    <= tail_nxt;
    end
  end

  assign o_clear = head_r == '0;

`ifndef SYNTHESIS
  a_depart_arrive_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_p_depart && i_depart));
  a_gap_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arrive && i_queue_count != '0 |-> i_p_count >= tail_r - CNT_W'(i_p_depart && tail_r != '0));
  // With one entry the head is also the tail
  a_single_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue_count == CNT_W'(1) |-> head_r == tail_r);
  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r <= tail_r);
  a_surplus_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r != '0 |-> surplus_r == '0);
  a_empty_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue_count == '0 |-> head_r == '0 && tail_r == '0 && surplus_r == '0);
`endif

endmodule
