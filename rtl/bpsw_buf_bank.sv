// Packet buffer bank

module bpsw_buf_bank
  import bpsw_pkg::*;
#(
    parameter int LINK_W = 9,
    parameter bit RESERVE_FIRST_ROW = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cell write
    input logic              i_wr_en,
    input logic [ ROW_W-1:0] i_wr_row,
    input logic [CELL_W-1:0] i_wr_data,
    input logic [LINK_W-1:0] i_wr_link,

    // Cell read, data one cycle later
    input  logic              i_rd_en,
    input  logic [ ROW_W-1:0] i_rd_row,
    output logic [CELL_W-1:0] o_rd_data,

    // Link lookup
    input  logic [ ROW_W-1:0] i_look_row,
    output logic [LINK_W-1:0] o_look_link,

    // Row allocation
    output logic             o_avail,
    output logic [ROW_W-1:0] o_pop_row,
    input  logic             i_pop,

    // Row release
    input logic             i_push,
    input logic [ROW_W-1:0] i_push_row
);

  localparam int FRESH_W = ROW_W + 1;

  logic [LINK_W-1:0] link_r[BANK_ROWS];

  logic list_r;
  logic list_nxt;
  logic [ROW_W-1:0] head_r;
  logic [ROW_W-1:0] head_nxt;
  logic [FRESH_W-1:0] fresh_r;
  logic [FRESH_W-1:0] fresh_nxt;
  logic [LINK_W-1:0] head_link;
  logic [LINK_W-1:0] push_link;

  // Data array
  bpsw_ram_1p #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CELL_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_wr_en || i_rd_en),
      .i_we   (i_wr_en),
      .i_addr (i_wr_en ? i_wr_row : i_rd_row),
      .i_wdata(i_wr_data),
      .o_rdata(o_rd_data)
  );

  // Look up links
  assign o_look_link = link_r[i_look_row];

  // Offer a row
  // Rows at and above fresh_r have not been used since reset, so the link
  // array needs no reset.
  assign head_link = link_r[head_r];
  assign o_avail = list_r || !fresh_r[FRESH_W-1];
  assign o_pop_row = list_r ? head_r : fresh_r[ROW_W-1:0];

  // Pop and push the free list
  // A free row's link entry holds the next free row and a flag that one follows.
  always_comb begin
    head_nxt  = head_r;
    list_nxt  = list_r;
    fresh_nxt = fresh_r;
    push_link = LINK_W'({list_r, head_r});
    if (i_pop) begin
      if (list_r) begin
        head_nxt  = head_link[ROW_W-1:0];
        list_nxt  = head_link[ROW_W];
        push_link = LINK_W'(head_link[ROW_W:0]);
      end else begin
        fresh_nxt = fresh_r + FRESH_W'(1);
      end
    end
    if (i_push) begin
      head_nxt = i_push_row;
      list_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_r  <= 1'b0;
      head_r  <= '0;
      fresh_r <= FRESH_W'(RESERVE_FIRST_ROW);
    end else begin
      list_r  <= list_nxt;
      head_r  <= head_nxt;
      fresh_r <= fresh_nxt;
    end
  end

  // Write links
  always_ff @(posedge i_clk) begin
    if (i_wr_en) link_r[i_wr_row] <= i_wr_link;
    if (i_push) link_r[i_push_row] <= push_link;
  end

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en));
  a_pop_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_avail);
  a_link_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && i_push |-> i_wr_row != i_push_row);
  a_fresh_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_r <= FRESH_W'(BANK_ROWS));
  if (RESERVE_FIRST_ROW) begin : g_reserved
    a_reserved_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_push_row != '0);
  end
  a_push_not_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> FRESH_W'(i_push_row) < fresh_r);
`endif

endmodule
