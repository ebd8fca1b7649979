// Tx output beat queue

module bpsw_tx_ofifo #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic [      1:0] o_count
);

  localparam int DEPTH = 2;

  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [DEPTH-1:0][WIDTH-1:0] data_nxt;
  logic [1:0] count_r;
  logic [1:0] count_nxt;

  // Shift on pop so entry 0 drives the port
  always_comb begin
    logic [1:0] fill;
    data_nxt = data_r;
    fill = count_r;
    if (i_pop) begin
      data_nxt[0] = data_r[1];
      fill = count_r - 2'd1;
    end
    if (i_push) begin
      data_nxt[fill[0]] = i_data;
      fill = fill + 2'd1;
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
    data_r <= data_nxt;
  end

  assign o_valid = count_r != '0;
  assign o_data  = data_r[0];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && !i_pop && count_r == 2'd2));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
`endif

endmodule
