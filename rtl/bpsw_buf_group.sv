// Packet buffer bank group of one port

module bpsw_buf_group
  import bpsw_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8,
    parameter int PORT_INDEX = 0,
    localparam int GROUP_BANKS = NUM_BANKS / PORTS_PER_LEAF,
    localparam int GROUP_BANK_W = $clog2(GROUP_BANKS),
    localparam int LINK_W = GROUP_BANK_W + ROW_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write port
    input  logic                   i_wr_valid,
    input  logic                   i_wr_sop,
    input  logic                   i_wr_eop,
    input  logic                   i_wr_nullify,
    input  logic [     CELL_W-1:0] i_wr_data,
    output logic                   o_wr_head_valid,
    output logic [CELL_ADDR_W-1:0] o_wr_head,

    // Read port
    input  logic                   i_rd_valid,
    input  logic [CELL_ADDR_W-1:0] i_rd_addr,
    input  logic                   i_rd_free,
    input  logic                   i_rd_skip,
    output logic                   o_rd_ready,
    output logic                   o_rd_rsp_valid,
    output logic [     CELL_W-1:0] o_rd_data,
    output logic [CELL_ADDR_W-1:0] o_rd_next,
    output logic                   o_rd_eop,
    output logic                   o_rd_nullify,

    output logic [BUF_OCC_W-1:0] o_occ
);

  localparam int PORT_W_LOCAL = CELL_ADDR_W - LINK_W;
  localparam int RES_CELLS = PORT_RES_CELLS + INJ_RES_CELLS;

  // Row 0 of the first bank is never allocated. An end cell links to itself,
  // or to this cell when the TLP is nullified, so no flag array is needed.
  localparam logic [LINK_W-1:0] NULLIFY_LINK = '0;

  typedef logic [GROUP_BANK_W-1:0] gbank_t;
  typedef logic [LINK_W-1:0] link_t;

  // Bank signals
  logic [GROUP_BANKS-1:0] bank_wr_en;
  logic [GROUP_BANKS-1:0] bank_rd_en;
  logic [GROUP_BANKS-1:0][CELL_W-1:0] bank_rd_data;
  link_t [GROUP_BANKS-1:0] bank_look_link;
  logic [GROUP_BANKS-1:0] bank_avail;
  logic [GROUP_BANKS-1:0][ROW_W-1:0] bank_pop_row;
  logic [GROUP_BANKS-1:0] bank_pop;
  logic [GROUP_BANKS-1:0] bank_push;

  // Writer state
  logic wr_valid_r;
  logic wr_sop_r;
  logic wr_eop_r;
  logic wr_nullify_r;
  logic [CELL_W-1:0] wr_data_r;
  logic pend_valid_r;
  logic pend_valid_nxt;
  link_t pend_r;
  link_t pend_nxt;
  logic need_cell;
  logic pend_load;
  logic take_release;
  link_t new_cell;
  gbank_t pend_bank;
  gbank_t pref_bank;
  gbank_t pop_bank;
  logic pop_found;
  link_t wr_link;

  // Reader state
  link_t rd_local;
  gbank_t rd_bank;
  logic rd_hit_pend;
  logic rd_bank_busy;
  logic rd_take;
  logic rsp_valid_r;
  gbank_t rsp_bank_r;
  link_t rsp_cell_r;
  link_t rsp_link_r;
  link_t rd_link;
  logic rsp_eop_r;
  logic rsp_nullify_r;
  logic rsp_free_r;
  logic [BUF_OCC_W-1:0] occ_r;

  // Register the write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_sop_r <= 1'b0;
      wr_eop_r <= 1'b0;
      wr_nullify_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
      wr_sop_r <= i_wr_valid && i_wr_sop;
      wr_eop_r <= i_wr_valid && i_wr_eop;
      wr_nullify_r <= i_wr_valid && i_wr_nullify;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) wr_data_r <= i_wr_data;
  end

  // Choose the bank of the next cell
  // The writer holds one allocated cell (pend_r) for its next write, so the
  // link of each cell is known when the cell is written. The next bank in the
  // group is preferred, and any bank with a free row is taken otherwise.
  assign pend_bank = pend_r[LINK_W-1-:GROUP_BANK_W];
  assign pref_bank = pend_bank + gbank_t'(1);

  always_comb begin
    pop_found = 1'b0;
    pop_bank  = pref_bank;
    for (int i = 0; i < GROUP_BANKS; i++) begin
      if (!pop_found && bank_avail[gbank_t'(pref_bank+gbank_t'(i))]) begin
        pop_found = 1'b1;
        pop_bank  = gbank_t'(pref_bank + gbank_t'(i));
      end
    end
  end

  // Refill the pending cell
  // When every row of the group is held, the pending cell stays empty until a
  // cell is released, and that cell is taken directly instead of being pushed.
  assign need_cell = wr_valid_r || !pend_valid_r;
  assign take_release = need_cell && !pop_found && rsp_free_r;
  assign new_cell = pop_found ? link_t'({pop_bank, bank_pop_row[pop_bank]}) : rsp_cell_r;
  assign pend_load = need_cell && (pop_found || rsp_free_r);
  assign pend_nxt = pend_load ? new_cell : pend_r;
  assign pend_valid_nxt = pend_load || (pend_valid_r && !wr_valid_r);

  always_comb begin
    bank_pop = '0;
    bank_pop[pop_bank] = need_cell && pop_found;
  end

  // Link the cell written
  always_comb begin
    if (!wr_eop_r) wr_link = pend_nxt;
    else if (wr_nullify_r) wr_link = NULLIFY_LINK;
    else wr_link = pend_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
      pend_r <= pend_nxt;
    end
  end

  // Report the start cell
  assign o_wr_head_valid = wr_sop_r;
  assign o_wr_head = {PORT_W_LOCAL'(PORT_INDEX), pend_r};

  // Accept a read
  // A read of the pending cell waits until the writer has written it, and a
  // read on the bank the writer uses this cycle retries.
  assign rd_local = i_rd_addr[LINK_W-1:0];
  assign rd_bank = rd_local[LINK_W-1-:GROUP_BANK_W];
  assign rd_hit_pend = pend_valid_r && rd_local == pend_r;
  assign rd_bank_busy = !i_rd_skip && wr_valid_r && rd_bank == pend_bank;
  assign o_rd_ready = i_rst_n && !rd_hit_pend && !rd_bank_busy;
  assign rd_take = i_rd_valid && o_rd_ready;

  // Drive the banks
  always_comb begin
    bank_wr_en = '0;
    bank_rd_en = '0;
    bank_push = '0;
    bank_wr_en[pend_bank] = wr_valid_r;
    bank_rd_en[rd_bank] = rd_take && !i_rd_skip;
    bank_push[rsp_bank_r] = rsp_free_r && !take_release;
  end

  for (genvar b = 0; b < GROUP_BANKS; b++) begin : g_bank
    bpsw_buf_bank #(
        .LINK_W(LINK_W),
        .RESERVE_FIRST_ROW(b == 0)
    ) u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_wr_en    (bank_wr_en[b]),
        .i_wr_row   (pend_r[ROW_W-1:0]),
        .i_wr_data  (wr_data_r),
        .i_wr_link  (wr_link),
        .i_rd_en    (bank_rd_en[b]),
        .i_rd_row   (rd_local[ROW_W-1:0]),
        .o_rd_data  (bank_rd_data[b]),
        .i_look_row (rd_local[ROW_W-1:0]),
        .o_look_link(bank_look_link[b]),
        .o_avail    (bank_avail[b]),
        .o_pop_row  (bank_pop_row[b]),
        .i_pop      (bank_pop[b]),
        .i_push     (bank_push[b]),
        .i_push_row (rsp_cell_r[ROW_W-1:0])
    );
  end

  // Register the link of the cell read
  assign rd_link = bank_look_link[rd_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_free_r  <= 1'b0;
      rsp_bank_r  <= '0;
      rsp_cell_r  <= '0;
    end else begin
      rsp_valid_r <= rd_take;
      rsp_free_r  <= rd_take && i_rd_free;
      if (rd_take) begin
        rsp_bank_r <= rd_bank;
        rsp_cell_r <= rd_local;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rsp_link_r <= rd_link;
      rsp_eop_r <= rd_link == rd_local || rd_link == NULLIFY_LINK;
      rsp_nullify_r <= rd_link == NULLIFY_LINK;
    end
  end

  // Return the cell
  assign o_rd_rsp_valid = rsp_valid_r;
  assign o_rd_data = bank_rd_data[rsp_bank_r];
  assign o_rd_next = {PORT_W_LOCAL'(PORT_INDEX), rsp_link_r};
  assign o_rd_eop = rsp_eop_r;
  assign o_rd_nullify = rsp_nullify_r;

  // Count cells held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) occ_r <= '0;
    else occ_r <= occ_r + BUF_OCC_W'(wr_valid_r) - BUF_OCC_W'(rsp_free_r);
  end

  assign o_occ = occ_r;

`ifndef SYNTHESIS
  // Track every cell as free, pending, held or being released
  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_PEND,
    CELL_HELD,
    CELL_GOING
  } cell_state_e;

  localparam int GROUP_CELLS = GROUP_BANKS * BANK_ROWS;

  cell_state_e cell_state_r[GROUP_CELLS];
  logic in_tlp_r;
  link_t pop_cell;

  assign pop_cell = link_t'({pop_bank, bank_pop_row[pop_bank]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < GROUP_CELLS; c++) cell_state_r[c] <= CELL_FREE;
      in_tlp_r <= 1'b0;
    end else begin
      if (rsp_free_r) cell_state_r[rsp_cell_r] <= CELL_FREE;
      if (rd_take && i_rd_free) cell_state_r[rd_local] <= CELL_GOING;
      if (wr_valid_r) cell_state_r[pend_r] <= CELL_HELD;
      if (pend_load) cell_state_r[new_cell] <= CELL_PEND;
      if (i_wr_valid) in_tlp_r <= !i_wr_eop;
    end
  end

  // Write port protocol
  a_sop_outside_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && i_wr_sop |-> !in_tlp_r);
  a_cell_inside_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !i_wr_sop |-> in_tlp_r);
  a_nullify_on_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && i_wr_nullify |-> i_wr_eop);

  // Every write finds a free row and never reuses one
  a_write_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> pend_valid_r);
  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r && !wr_eop_r |-> pend_valid_nxt);
  a_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> cell_state_r[pend_r] == CELL_PEND);
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      need_cell && pop_found |-> cell_state_r[pop_cell] == CELL_FREE);
  a_release_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_release |-> cell_state_r[rsp_cell_r] == CELL_GOING);
  a_sentinel_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r |-> pend_r != NULLIFY_LINK);

  // Reads and frees touch held cells only
  a_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd_addr[CELL_ADDR_W-1:LINK_W] == PORT_W_LOCAL'(PORT_INDEX));
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take |-> cell_state_r[rd_local] == CELL_HELD);
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_free_r |-> cell_state_r[rsp_cell_r] == CELL_GOING);
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |-> !(pend_valid_r && rd_local == pend_r));

  // Read handshake and response
  a_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |=> o_rd_rsp_valid);
  a_no_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_take |=> !o_rd_rsp_valid);
  a_rsp_nullify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid && o_rd_nullify |-> o_rd_eop);

  // Occupancy stays within the reservation
  a_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= BUF_OCC_W'(RES_CELLS));
  a_occ_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_free_r |-> occ_r != '0);
`endif

endmodule
