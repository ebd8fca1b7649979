// Tx ack queue

module bpsw_tx_ackq
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic    [            TX_LANES-1:0] i_push,
    input  tx_ack_t [            TX_LANES-1:0] i_ack,
    output logic                               o_ack_valid,
    output ack_t                               o_ack,
    output logic    [$clog2(ACKQ_DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = $clog2(ACKQ_DEPTH);
  localparam int COUNT_W = $clog2(ACKQ_DEPTH + 1);

  tx_ack_t entry_r[ACKQ_DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic pop;

  assign pop = count_r != '0;

  // Append lane 0 before lane 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push[0]) + PTR_W'(i_push[1]);
      if (pop) rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      count_r <= count_r + COUNT_W'(i_push[0]) + COUNT_W'(i_push[1]) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push[0]) entry_r[wr_ptr_r] <= i_ack[0];
    if (i_push[1]) entry_r[wr_ptr_r+PTR_W'(i_push[0])] <= i_ack[1];
  end

  // Send the oldest ack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack_valid <= 1'b0;
      o_ack <= '0;
    end else begin
      o_ack_valid <= pop;
      o_ack.src_port <= entry_r[rd_ptr_r].src_port;
      o_ack.dst_port <= PORT_W'(PORT_ID);
      o_ack.vc <= entry_r[rd_ptr_r].vc;
      o_ack.cls <= entry_r[rd_ptr_r].cls;
      o_ack.plane <= entry_r[rd_ptr_r].plane;
      o_ack.tag <= entry_r[rd_ptr_r].tag;
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Lane credits are withheld early enough that the queue never overflows
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(i_push[0]) + (COUNT_W + 1)'(i_push[1]) -
      (COUNT_W + 1)'(pop) <= (COUNT_W + 1)'(ACKQ_DEPTH));
`endif

endmodule
