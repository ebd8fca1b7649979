// Packet buffer unit links and free list

module bpsw_buf_links
  import bpsw_pkg::*;
#(
    localparam int COUNT_W = UNIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input  logic              i_take,
    output logic              o_take_valid,
    output logic [UNIT_W-1:0] o_take_unit,

    // Writer updates
    input logic              i_open_valid,
    input logic [UNIT_W-1:0] i_open_unit,
    input logic              i_open_half,
    input logic              i_link_valid,
    input logic [UNIT_W-1:0] i_link_unit,
    input logic [UNIT_W-1:0] i_link_next,

    // Read lookup
    input  logic [UNIT_W-1:0] i_look_unit,
    output logic [UNIT_W-1:0] o_look_link,

    // Done cells
    input logic              i_done_valid,
    input logic [UNIT_W-1:0] i_done_unit,

    output logic [COUNT_W-1:0] o_used
);

  // The last unit code is the pad unit. It is never allocated and links to
  // itself, so a TLP closed early is completed by pointing its last unit at it.
  localparam int NUM_UNITS = GROUP_UNITS - 1;
  localparam logic [UNIT_W-1:0] PAD_UNIT = UNIT_W'(GROUP_UNITS - 1);


  logic [NUM_UNITS-1:0][UNIT_W-1:0] link_r;
  logic [NUM_UNITS-1:0] half_r;

  logic done_valid_r;
  logic [UNIT_W-1:0] done_unit_r;
  logic free_now;
  logic [UNIT_W-1:0] head_r;
  logic [COUNT_W-1:0] list_cnt_r;
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] used_r;
  logic list_pop;
  logic list_push;
  logic fresh_pop;
  logic [UNIT_W-1:0] head_link;

  // Register the done cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_unit_r  <= '0;
    end else begin
      done_valid_r <= i_done_valid && i_done_unit != PAD_UNIT;
      done_unit_r  <= i_done_unit;
    end
  end

  // Free a unit at its second done cell
  assign free_now = done_valid_r && half_r[done_unit_r];

  // Offer the list head, or a fresh unit once the list is empty
  // The offer comes from registers only. A unit freed in the cycle of a take
  // goes onto the list behind the head taken. Rows at and above fresh_r have
  // not been used since reset, so the arrays need no reset.
  assign head_link = link_r[head_r];

  always_comb begin
    list_pop = 1'b0;
    fresh_pop = 1'b0;
    if (list_cnt_r != '0) begin
      o_take_valid = 1'b1;
      o_take_unit = head_r;
      list_pop = i_take;
    end else begin
      o_take_valid = fresh_r < COUNT_W'(NUM_UNITS);
      o_take_unit = UNIT_W'(fresh_r);
      fresh_pop = i_take;
    end
  end

  assign list_push = free_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      list_cnt_r <= '0;
      fresh_r <= '0;
      used_r <= '0;
    end else begin
      if (list_push) head_r <= done_unit_r;
      else if (list_pop) head_r <= head_link;
      list_cnt_r <= list_cnt_r + COUNT_W'(list_push) - COUNT_W'(list_pop);
      fresh_r <= fresh_r + COUNT_W'(fresh_pop);
      used_r <= used_r + COUNT_W'(i_take) - COUNT_W'(free_now);
    end
  end

  assign o_used = used_r;

  // Update the per-unit arrays
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    always_ff @(posedge i_clk) begin
      if (list_push && done_unit_r == UNIT_W'(u)) link_r[u] <= list_pop ? head_link : head_r;
      else if (i_link_valid && i_link_unit == UNIT_W'(u)) link_r[u] <= i_link_next;

      if (i_open_valid && i_open_unit == UNIT_W'(u)) half_r[u] <= i_open_half;
      else if (done_valid_r && done_unit_r == UNIT_W'(u)) half_r[u] <= 1'b1;
    end
  end

  // Look up the unit read
  assign o_look_link = (i_look_unit == PAD_UNIT) ? PAD_UNIT : link_r[i_look_unit];

`ifndef SYNTHESIS
  // Track which units are held
  logic [NUM_UNITS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (free_now) held_r[done_unit_r] <= 1'b0;
      if (i_take && o_take_valid) held_r[o_take_unit] <= 1'b1;
    end
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_take_valid);
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !held_r[o_take_unit]);
  a_take_not_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_take_unit != PAD_UNIT);
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid_r |-> held_r[done_unit_r]);
  a_open_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> i_open_unit != PAD_UNIT &&
      (held_r[i_open_unit] || (i_take && o_take_unit == i_open_unit)));
  a_link_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_valid |-> i_link_unit != PAD_UNIT &&
      (held_r[i_link_unit] || (i_take && o_take_unit == i_link_unit)));
  a_open_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_open_valid && done_valid_r && i_open_unit == done_unit_r));
  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) == $countones(held_r) && 32'(used_r) <= NUM_UNITS);
  a_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(list_cnt_r) + 32'(used_r) == 32'(fresh_r) && fresh_r <= COUNT_W'(NUM_UNITS));
`endif

endmodule
