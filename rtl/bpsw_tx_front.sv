// Tx front buffer

module bpsw_tx_front
  import bpsw_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic  [                TX_LANES-1:0] i_valid,
    input  cell_t [                TX_LANES-1:0] i_cell,
    output logic                                 o_valid,
    output cell_t                                o_cell,
    output logic                                 o_lane,
    output logic  [$clog2(TX_FRONT_CELLS+1)-1:0] o_count
);

  localparam int DEPTH = TX_FRONT_CELLS;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  cell_t [  DEPTH-1:0] cell_r;
  cell_t [  DEPTH-1:0] cell_nxt;
  logic  [  DEPTH-1:0] lane_r;
  logic  [  DEPTH-1:0] lane_nxt;
  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] count_nxt;

  // Drop the head, then append lane 0 before lane 1
  always_comb begin
    logic [COUNT_W-1:0] fill;
    cell_nxt = cell_r;
    lane_nxt = lane_r;
    fill = count_r;
    if (count_r != '0) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        cell_nxt[i] = cell_r[i+1];
        lane_nxt[i] = lane_r[i+1];
      end
      fill = count_r - COUNT_W'(1);
    end
    for (int l = 0; l < TX_LANES; l++) begin
      if (i_valid[l] && fill < COUNT_W'(DEPTH)) begin
        cell_nxt[fill[$clog2(DEPTH)-1:0]] = i_cell[l];
        lane_nxt[fill[$clog2(DEPTH)-1:0]] = 1'(l);
      end
      if (i_valid[l]) fill = fill + COUNT_W'(1);
    end
    count_nxt = fill;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r <= cell_nxt;
    lane_r <= lane_nxt;
  end

  assign o_valid = count_r != '0;
  assign o_cell  = cell_r[0];
  assign o_lane  = lane_r[0];
  assign o_count = count_r;

`ifndef SYNTHESIS
  // Lane credits keep the buffer from overflowing
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= COUNT_W'(DEPTH));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
