// Tx origins of queued NPs

module bpsw_tx_srcq
  import bpsw_pkg::*;
  import bpsw_tx_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic       [TX_LANES-1:0] i_push,
    input  np_origin_t [TX_LANES-1:0] i_src,
    input  logic                      i_pop,
    output np_origin_t                o_src
);

  localparam int DEPTH = NP_STG_CELLS;
  localparam int PTR_W = $clog2(DEPTH);

  np_origin_t src_r[DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push[0]) + PTR_W'(i_push[1]);
      if (i_pop) rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      count_r <= count_r + (PTR_W + 1)'(i_push[0]) + (PTR_W + 1)'(i_push[1]) - (PTR_W + 1)'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push[0]) src_r[wr_ptr_r] <= i_src[0];
    if (i_push[1]) src_r[wr_ptr_r+PTR_W'(i_push[0])] <= i_src[1];
  end

  assign o_src = src_r[rd_ptr_r];

`ifndef SYNTHESIS
  // The NP credit allotment bounds the queued NPs of a class
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (PTR_W + 2)'(count_r) + (PTR_W + 2)'(i_push[0]) + (PTR_W + 2)'(i_push[1]) -
      (PTR_W + 2)'(i_pop) <= (PTR_W + 2)'(DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
`endif

endmodule
