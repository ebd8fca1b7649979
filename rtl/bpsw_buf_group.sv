// Packet buffer bank group of one port

module bpsw_buf_group
  import bpsw_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8,
    localparam int GROUP_BANKS = NUM_BANKS / PORTS_PER_LEAF,
    localparam int GROUP_BANK_W = $clog2(GROUP_BANKS),
    localparam int COUNT_W = UNIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write port
    input  logic              i_wr_valid,
    input  logic              i_wr_sop,
    input  logic              i_wr_eop,
    input  logic              i_wr_nullify,
    input  logic [CELL_W-1:0] i_wr_data,
    output logic              o_wr_head_valid,
    output buf_ptr_t          o_wr_head,

    // Read port
    input  logic              i_rd_valid,
    input  buf_ptr_t          i_rd_ptr,
    input  logic              i_rd_skip,
    output logic              o_rd_ready,
    output logic [UNIT_W-1:0] o_rd_link,
    output logic              o_rd_rsp_valid,
    output logic [CELL_W-1:0] o_rd_data,
    output logic              o_rd_nullify,

    // Done cells
    input logic     i_done_valid,
    input buf_ptr_t i_done_ptr,

    output logic [COUNT_W-1:0] o_units_used
);

  // A unit is one row of a bank pair: the low unit bits pick the pair, so
  // consecutive units of a fresh group alternate pairs.
  localparam int PAIRS = GROUP_BANKS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int UNIT_ROW_W = UNIT_W - PAIR_W;
  localparam logic [UNIT_W-1:0] PAD_UNIT = UNIT_W'(GROUP_UNITS - 1);

  typedef logic [GROUP_BANK_W-1:0] gbank_t;

  function automatic gbank_t bank_of(buf_ptr_t ptr);
    return gbank_t'({ptr.unit[PAIR_W-1:0], ptr.cell_idx});
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [UNIT_ROW_W-1:0] unit_row);
    return ROW_W'(unit_row);
  endfunction

  // Register the write port
  logic wr_valid_r;
  logic wr_sop_r;
  logic wr_eop_r;
  logic wr_nullify_r;
  logic [CELL_W-1:0] wr_data_r;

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

  // Writer position
  // A unit is taken when a TLP starts with no open unit, or when a TLP
  // continues past the second cell of a unit, so an idle port holds no
  // empty unit.
  buf_ptr_t pos_r;
  logic pos_ok_r;
  buf_ptr_t wr_ptr;
  logic take;
  logic take_valid;
  logic [UNIT_W-1:0] take_unit;
  logic carry_on;
  logic early_close;

  // A nullified cell moves the writer to a fresh unit, so the next TLP never
  // shares a unit that holds a nullified end. A nullified cell without an end
  // closes the TLP early, and the rest of it reads from the pad unit.
  assign early_close = wr_valid_r && wr_nullify_r && !wr_eop_r;
  assign carry_on = wr_valid_r && pos_r.cell_idx && !wr_eop_r && !wr_nullify_r;
  assign take = (wr_valid_r && !pos_ok_r) || carry_on;
  assign wr_ptr = '{unit: pos_ok_r ? pos_r.unit : take_unit, cell_idx: pos_r.cell_idx};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '{unit: '0, cell_idx: 1'b0};
      pos_ok_r <= 1'b0;
    end else if (wr_valid_r) begin
      if (carry_on) begin
        pos_r <= '{unit: take_unit, cell_idx: 1'b0};
        pos_ok_r <= 1'b1;
      end else if (!wr_ptr.cell_idx && !wr_nullify_r) begin
        pos_r <= '{unit: wr_ptr.unit, cell_idx: 1'b1};
        pos_ok_r <= 1'b1;
      end else begin
        pos_r <= '{unit: wr_ptr.unit, cell_idx: 1'b0};
        pos_ok_r <= 1'b0;
      end
    end
  end

  // Report the start cell
  assign o_wr_head_valid = wr_sop_r;
  assign o_wr_head = wr_ptr;

  // Unit links and free list
  // The nullify mark is kept in the link, which a unit holding a nullified
  // end never needs. Such a unit links to the pad unit when the end is in its
  // second cell and to itself when it is in its first. A unit opened by a
  // cell that is not nullified links to a code that is neither, until the
  // writer moves on. A shared unit whose second TLP closes early links to the
  // pad unit as well, which is why only the second cell reads the pad code.
  logic open_valid;
  logic mark_valid;
  logic link_valid;
  logic [UNIT_W-1:0] link_next;
  logic [UNIT_W-1:0] link_plain;
  logic [UNIT_W-1:0] look_link;

  assign open_valid = wr_valid_r && !wr_ptr.cell_idx;
  assign mark_valid = wr_valid_r && wr_nullify_r;
  assign link_valid = open_valid || carry_on || mark_valid;
  assign link_plain = UNIT_W'(wr_ptr.unit == '0);

  always_comb begin
    if (mark_valid) begin
      link_next = (wr_ptr.cell_idx || early_close) ? PAD_UNIT : wr_ptr.unit;
    end else if (carry_on) begin
      link_next = take_unit;
    end else begin
      link_next = link_plain;
    end
  end

  bpsw_buf_links u_links (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (take),
      .o_take_valid(take_valid),
      .o_take_unit (take_unit),
      .i_open_valid(open_valid),
      .i_open_unit (wr_ptr.unit),
      .i_open_half (wr_nullify_r && wr_eop_r),
      .i_link_valid(link_valid),
      .i_link_unit (wr_ptr.unit),
      .i_link_next (link_next),
      .i_look_unit (i_rd_ptr.unit),
      .o_look_link (look_link),
      .i_done_valid(i_done_valid),
      .i_done_unit (i_done_ptr.unit),
      .o_used      (o_units_used)
  );

  // Accept a read
  // The cell at the writer position is not written yet, and a read on the
  // bank the writer uses this cycle retries. The start cell of a TLP that
  // opens a unit is reported while it is being written.
  gbank_t rd_bank;
  gbank_t wr_bank;
  logic rd_unwritten;
  logic rd_bank_busy;
  logic rd_take;

  assign rd_bank = bank_of(i_rd_ptr);
  assign wr_bank = bank_of(wr_ptr);
  assign rd_unwritten = (pos_ok_r || wr_valid_r) && i_rd_ptr == wr_ptr;
  assign rd_bank_busy = !i_rd_skip && wr_valid_r && rd_bank == wr_bank;
  assign o_rd_ready = i_rst_n && !rd_unwritten && !rd_bank_busy;
  assign rd_take = i_rd_valid && o_rd_ready;

  // Drive the banks
  logic [GROUP_BANKS-1:0] bank_wr_en;
  logic [GROUP_BANKS-1:0] bank_rd_en;
  logic [GROUP_BANKS-1:0][CELL_W-1:0] bank_rd_data;

  always_comb begin
    bank_wr_en = '0;
    bank_rd_en = '0;
    bank_wr_en[wr_bank] = wr_valid_r;
    bank_rd_en[rd_bank] = rd_take && !i_rd_skip;
  end

  for (genvar b = 0; b < GROUP_BANKS; b++) begin : g_bank
    bpsw_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(CELL_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr_en[b] || bank_rd_en[b]),
        .i_we   (bank_wr_en[b]),
        .i_addr (bank_wr_en[b] ? row_of(wr_ptr.unit[UNIT_W-1:PAIR_W]) :
            row_of(i_rd_ptr.unit[UNIT_W-1:PAIR_W])),
        .i_wdata(wr_data_r),
        .o_rdata(bank_rd_data[b])
    );
  end

  // Return the link a cycle after the read
  logic rsp1_valid_r;
  gbank_t rsp1_bank_r;
  buf_ptr_t rsp1_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp1_valid_r <= 1'b0;
    end else begin
      rsp1_valid_r <= rd_take && !i_rd_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      o_rd_link   <= look_link;
      rsp1_bank_r <= rd_bank;
      rsp1_ptr_r  <= i_rd_ptr;
    end
  end

  // Register the cell after the bank mux
  // The SRAM output and the bank mux take most of a cycle, so the read
  // port gets the cell from a register, a cycle later than the link.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_rsp_valid <= 1'b0;
    end else begin
      o_rd_rsp_valid <= rsp1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp1_valid_r) begin
      o_rd_data <= bank_rd_data[rsp1_bank_r];
      o_rd_nullify <= rsp1_ptr_r.cell_idx ? o_rd_link == PAD_UNIT : o_rd_link == rsp1_ptr_r.unit;
    end
  end

`ifndef SYNTHESIS
  // Track the TLP open at the write port
  logic in_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_tlp_r <= 1'b0;
    else if (i_wr_valid) in_tlp_r <= !i_wr_eop && !i_wr_nullify;
  end

  localparam int ROWS_USED = GROUP_UNITS / PAIRS;

  initial begin
    a_group_shape :
    assert (PAIRS >= 1 && GROUP_BANKS % 2 == 0 && ROWS_USED <= BANK_ROWS && UNIT_ROW_W >= 1);
  end

  // Write port protocol
  a_sop_outside_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && i_wr_sop |-> !in_tlp_r);
  a_cell_inside_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !i_wr_sop |-> in_tlp_r);
  a_single_not_nullified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && i_wr_nullify && i_wr_eop |-> !i_wr_sop);

  // The writer always finds a unit, and a TLP starts every unit it opens
  a_unit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> take_valid);
  a_open_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r && !pos_ok_r |-> wr_sop_r && !pos_r.cell_idx);
  a_pos_not_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> wr_ptr.unit != PAD_UNIT);

  // Track every cell as written and done, so no cell is read unwritten or done twice
  logic [GROUP_UNITS-1:0][UNIT_CELLS-1:0] cell_done_r;
  logic [GROUP_UNITS-1:0][UNIT_CELLS-1:0] cell_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_done_r <= '0;
      cell_written_r <= '0;
    end else begin
      if (i_done_valid && i_done_ptr.unit != PAD_UNIT) begin
        cell_done_r[i_done_ptr.unit][i_done_ptr.cell_idx] <= 1'b1;
      end
      if (open_valid) begin
        cell_done_r[wr_ptr.unit] <= {wr_nullify_r && wr_eop_r, 1'b0};
        cell_written_r[wr_ptr.unit] <= 2'b01;
      end else if (wr_valid_r) begin
        cell_written_r[wr_ptr.unit][1] <= 1'b1;
      end
      if (early_close && !wr_ptr.cell_idx) cell_written_r[wr_ptr.unit][1] <= 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && i_done_ptr.unit != PAD_UNIT |->
      !cell_done_r[i_done_ptr.unit][i_done_ptr.cell_idx] &&
      cell_written_r[i_done_ptr.unit][i_done_ptr.cell_idx]);
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take && i_rd_ptr.unit != PAD_UNIT |->
      cell_written_r[i_rd_ptr.unit][i_rd_ptr.cell_idx] &&
      !cell_done_r[i_rd_ptr.unit][i_rd_ptr.cell_idx]);

  // Read handshake and response timing
  a_link_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take && !i_rd_skip |-> ##BUF_RD_LAT o_rd_rsp_valid);
  a_no_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> $past(
      rd_take && !i_rd_skip, BUF_RD_LAT
  ));
  a_one_bank_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_wr_en & bank_rd_en) == '0);
  a_latencies :
  assert property (@(posedge i_clk) BUF_RD_LAT == 2 && BUF_LINK_LAT == 1 && BUF_HEAD_LAT == 1);
`endif

endmodule
