// Baffin-PSW receive credit advertisement

module bpsw_rx_credit
  import bpsw_pkg::*;
  import bpsw_rx_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_link_up,
    input  logic                                                  i_vc1_en,
    input  logic                                                  i_chg_valid,
    input  ivc_t                                                  i_chg_ivc,
    input  logic [  CHARGE_W-1:0]                                 i_chg_data,
    input  logic                                                  i_chg_store,
    input  logic [CELL_CNT_W-1:0]                                 i_chg_cells,
    input  logic                                                  i_rel_valid,
    input  ivc_t                                                  i_rel_ivc,
    input  logic [CELL_CNT_W-1:0]                                 i_rel_cells,
    output logic [   NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] o_fc_hdr,
    output logic [   NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] o_fc_data
);

  // Budgets are counted in half cells. A TLP with d data credits fills at most
  // 1 + ceil(d / 2) cells with its digest, which three half cells per header
  // plus one per data credit always cover.
  localparam int HALF_W = 14;
  localparam int STORED_W = 10;
  localparam int DESC_CNT_W = $clog2(PORT_DESCS + 1);
  localparam int HDR_HALVES = 3;
  localparam int DATA_STEP = 32;
  localparam int PORT_HALVES = 2 * PORT_RES_CELLS;

  function automatic int init_hdr(int vc, int cls);
    return (vc == 0 && cls == int'(CLS_P)) ? 48 : 1;
  endfunction

  function automatic int init_data(int vc, int cls);
    if (vc == 0 && cls == int'(CLS_P)) return 752;
    if (cls == int'(CLS_NP)) return 2;
    return 32;
  endfunction

  function automatic int init_halves(int vc, int cls);
    return HDR_HALVES * init_hdr(vc, cls) + init_data(vc, cls);
  endfunction

  function automatic int sum_init_halves();
    int sum;
    sum = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) sum += init_halves(vc, cls);
    end
    return sum;
  endfunction

  function automatic int sum_init_hdr();
    int sum;
    sum = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) sum += init_hdr(vc, cls);
    end
    return sum;
  endfunction

  // VC0 posted also holds the spare part of the reservation
  function automatic int budget_halves(int vc, int cls);
    if (vc == 0 && cls == int'(CLS_P))
      return init_halves(vc, cls) + PORT_HALVES - sum_init_halves();
    return init_halves(vc, cls);
  endfunction

  function automatic int budget_descs(int vc, int cls);
    if (vc == 0 && cls == int'(CLS_P)) return init_hdr(vc, cls) + PORT_RES_DESCS - sum_init_hdr();
    return init_hdr(vc, cls);
  endfunction

  // Restart at link-down and step after link-up
  logic link_up_r;
  logic restart;
  logic [NUM_VCS-1:0] vc_on_r;
  logic [NUM_VCS-1:0] vc_fit;
  logic [NUM_VCS-1:0] vc_step;
  logic [NUM_VCS-1:0] vc_clear;

  assign restart = link_up_r && !i_link_up;

  always_comb begin
    vc_step[0] = !vc_on_r[0] && link_up_r && vc_fit[0] && (!i_vc1_en || vc_fit[1]);
    vc_step[1] = !vc_on_r[1] && link_up_r && i_vc1_en && vc_fit[1] && (vc_on_r[0] || vc_step[0]);
    vc_clear   = {restart || !i_vc1_en, restart};
  end

  // Run top-ups in rounds of four cycles (measure, size, decide, apply) to keep
  // each adder in its own cycle. Arrivals and releases during a round only add
  // room, and a step or a clear during a round voids it.
  localparam int HDR_STEP = 2;
  localparam logic [1:0] SLOT_DECIDE = 2'd2;
  localparam logic [1:0] SLOT_APPLY = 2'd3;

  logic [1:0] slot_r;
  logic [NUM_VCS-1:0] jump_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= 1'b0;
      slot_r      <= '0;
      vc_on_r     <= 2'b01;
      jump_seen_r <= '0;
    end else begin
      link_up_r   <= i_link_up;
      slot_r      <= slot_r + 1'b1;
      vc_on_r     <= (vc_on_r | vc_step) & ~vc_clear;
      jump_seen_r <= (slot_r == SLOT_APPLY) ? '0 : jump_seen_r | vc_step | vc_clear;
    end
  end

  // One counter set per VC and class
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] class_fit;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][HALF_W-1:0] used_halves;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] used_descs;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] overrun;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      localparam int INIT_HDR = init_hdr(vc, cls);
      localparam int INIT_DATA = init_data(vc, cls);
      localparam int INIT_HALVES = init_halves(vc, cls);
      localparam int BUDGET_HALVES = budget_halves(vc, cls);
      localparam int BUDGET_DESCS = budget_descs(vc, cls);
      localparam logic [FC_HDR_W-1:0] RESET_HDR = (vc == 0) ? FC_HDR_W'(INIT_HDR) : '0;
      localparam logic [FC_DATA_W-1:0] RESET_DATA = (vc == 0) ? FC_DATA_W'(INIT_DATA) : '0;

      logic [FC_HDR_W-1:0] open_hdr_r;
      logic [FC_DATA_W-1:0] open_data_r;
      logic [FC_HDR_W-1:0] limit_hdr_r;
      logic [FC_DATA_W-1:0] limit_data_r;
      logic [STORED_W-1:0] stored_cells_r;
      logic [DESC_CNT_W-1:0] stored_descs_r;
      logic [HALF_W-1:0] used_r;
      logic [HALF_W-1:0] room_r;
      logic [HALF_W-1:0] need_r;
      logic [1:0] hdr_gap_r;
      logic [FC_DATA_W-1:0] data_gap_r;
      logic [1:0] top_hdr_r;
      logic [FC_DATA_W-1:0] top_data_r;

      logic charge;
      logic release_;
      logic [HALF_W-1:0] used;
      logic [1:0] hdr_gap;
      logic [FC_DATA_W-1:0] data_gap;
      logic apply;
      logic [FC_HDR_W-1:0] top_hdr;
      logic [FC_DATA_W-1:0] top_data;
      logic [FC_HDR_W-1:0] open_hdr_nxt;
      logic [FC_DATA_W-1:0] open_data_nxt;
      logic [FC_HDR_W-1:0] limit_hdr_nxt;
      logic [FC_DATA_W-1:0] limit_data_nxt;

      assign charge = i_chg_valid && i_chg_ivc.vc == 1'(vc) && i_chg_ivc.cls == cls_e'(cls);
      assign release_ = i_rel_valid && i_rel_ivc.vc == 1'(vc) && i_rel_ivc.cls == cls_e'(cls);

      // Measure the budget in use
      assign used = HALF_W'(HDR_HALVES) * HALF_W'(open_hdr_r) + HALF_W'(open_data_r) +
          HALF_W'({stored_cells_r, 1'b0});
      assign used_halves[vc][cls] = used;
      assign used_descs[vc][cls] = DESC_CNT_W'(open_hdr_r) + stored_descs_r;
      assign class_fit[vc][cls] =
          HALF_W'({stored_cells_r, 1'b0}) + HALF_W'(INIT_HALVES) <= HALF_W'(BUDGET_HALVES) &&
          32'(stored_descs_r) + INIT_HDR <= BUDGET_DESCS;
      assign overrun[vc][cls] = charge &&
          (!vc_on_r[vc] || open_hdr_r == '0 || FC_DATA_W'(i_chg_data) > open_data_r);

      // Size the gaps to the initial advertisement
      always_comb begin
        int hdr_room;
        hdr_room = INIT_HDR - int'(open_hdr_r);
        if (BUDGET_DESCS - int'(open_hdr_r) - int'(stored_descs_r) < hdr_room) begin
          hdr_room = BUDGET_DESCS - int'(open_hdr_r) - int'(stored_descs_r);
        end
        if (hdr_room < 0) hdr_gap = '0;
        else if (hdr_room > HDR_STEP) hdr_gap = 2'(HDR_STEP);
        else hdr_gap = 2'(hdr_room);
        if (open_data_r >= FC_DATA_W'(INIT_DATA)) data_gap = '0;
        else if (FC_DATA_W'(INIT_DATA) - open_data_r > FC_DATA_W'(DATA_STEP)) begin
          data_gap = FC_DATA_W'(DATA_STEP);
        end else data_gap = FC_DATA_W'(INIT_DATA) - open_data_r;
      end

      always_ff @(posedge i_clk) begin
        used_r <= used;
        room_r <= (used_r > HALF_W'(BUDGET_HALVES)) ? '0 : HALF_W'(BUDGET_HALVES) - used_r;
        hdr_gap_r <= hdr_gap;
        data_gap_r <= data_gap;
        need_r <= HALF_W'(HDR_HALVES) * HALF_W'(hdr_gap) + HALF_W'(data_gap);
      end

      // Decide the top-up within the measured room
      always_ff @(posedge i_clk) begin
        if (slot_r == SLOT_DECIDE) begin
          if (room_r >= HALF_W'(HDR_HALVES) * HALF_W'(hdr_gap_r)) top_hdr_r <= hdr_gap_r;
          else if (room_r >= HALF_W'(HDR_HALVES) && hdr_gap_r != '0) top_hdr_r <= 2'd1;
          else top_hdr_r <= '0;
          top_data_r <= (room_r >= need_r) ? data_gap_r : '0;
        end
      end

      assign apply = slot_r == SLOT_APPLY && vc_on_r[vc] && !jump_seen_r[vc];
      assign top_hdr = apply ? FC_HDR_W'(top_hdr_r) : '0;
      assign top_data = apply ? top_data_r : '0;

      // Advance the counters
      always_comb begin
        open_hdr_nxt   = open_hdr_r + top_hdr;
        open_data_nxt  = open_data_r + top_data;
        limit_hdr_nxt  = limit_hdr_r + top_hdr;
        limit_data_nxt = limit_data_r + top_data;
        if (charge && i_link_up) begin
          open_hdr_nxt = (open_hdr_r == '0) ? '0 : open_hdr_nxt - 1'b1;
          open_data_nxt = (FC_DATA_W'(i_chg_data) > open_data_r) ? '0 :
              open_data_nxt - FC_DATA_W'(i_chg_data);
        end
        if (vc_clear[vc]) begin
          open_hdr_nxt   = '0;
          open_data_nxt  = '0;
          limit_hdr_nxt  = '0;
          limit_data_nxt = '0;
        end else if (vc_step[vc]) begin
          open_hdr_nxt   = FC_HDR_W'(INIT_HDR);
          open_data_nxt  = FC_DATA_W'(INIT_DATA);
          limit_hdr_nxt  = FC_HDR_W'(INIT_HDR);
          limit_data_nxt = FC_DATA_W'(INIT_DATA);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          open_hdr_r <= RESET_HDR;
          open_data_r <= RESET_DATA;
          limit_hdr_r <= RESET_HDR;
          limit_data_r <= RESET_DATA;
          stored_cells_r <= '0;
          stored_descs_r <= '0;
        end else begin
          open_hdr_r <= open_hdr_nxt;
          open_data_r <= open_data_nxt;
          limit_hdr_r <= limit_hdr_nxt;
          limit_data_r <= limit_data_nxt;
          stored_cells_r <= stored_cells_r + ((charge && i_chg_store) ? STORED_W'(i_chg_cells) : '0) -
              (release_ ? STORED_W'(i_rel_cells) : '0);
          stored_descs_r <= stored_descs_r + DESC_CNT_W'(charge && i_chg_store) -
              DESC_CNT_W'(release_);
        end
      end

      assign o_fc_hdr[vc][cls]  = limit_hdr_r;
      assign o_fc_data[vc][cls] = limit_data_r;

`ifndef SYNTHESIS
      // Class stays within its budget
      a_class_budget :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          used <= HALF_W'(BUDGET_HALVES) && 32'(used_descs[vc][cls]) <= BUDGET_DESCS);

      // Limits never run backwards between restarts
      logic [FC_HDR_W-1:0] prev_hdr_r;
      logic [FC_DATA_W-1:0] prev_data_r;
      logic prev_ok_r;

      always_ff @(posedge i_clk) begin
        prev_hdr_r  <= limit_hdr_r;
        prev_data_r <= limit_data_r;
        prev_ok_r   <= i_rst_n && !vc_clear[vc] && !vc_step[vc];
      end

      a_limit_hdr_monotonic :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          prev_ok_r |-> FC_HDR_W'(limit_hdr_r - prev_hdr_r) <= FC_HDR_W'(HDR_STEP));
      a_limit_data_monotonic :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          prev_ok_r |-> FC_DATA_W'(limit_data_r - prev_data_r) <= FC_DATA_W'(DATA_STEP));

      // Outstanding credits stay within half the counter range
      a_open_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(open_hdr_r) <= INIT_HDR && 32'(open_data_r) <= INIT_DATA);

      // Releases match stored TLPs
      a_release_stored :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          release_ |-> stored_descs_r != '0 && STORED_W'(i_rel_cells) <= stored_cells_r);

      // Limits stay at zero while a VC is held
      a_zero_when_off :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !vc_on_r[vc] |-> limit_hdr_r == '0 && limit_data_r == '0);
`endif
    end
  end

  // Step a VC once every class of it fits
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) vc_fit[vc] = &class_fit[vc];
  end

`ifndef SYNTHESIS
  // Advertised and stored together stay within the port reservation
  logic [HALF_W+2:0] port_halves;
  logic [DESC_CNT_W+2:0] port_descs;

  always_comb begin
    port_halves = '0;
    port_descs  = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        port_halves += (HALF_W + 3)'(used_halves[vc][cls]);
        port_descs += (DESC_CNT_W + 3)'(used_descs[vc][cls]);
      end
    end
  end

  a_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(port_halves) <= PORT_HALVES && 32'(port_descs) <= PORT_RES_DESCS);

  // The partner never sends beyond the advertised credits
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_up |-> overrun == '0);

  // The initial advertisement fits in the reservation
  initial begin
    if (sum_init_halves() > PORT_HALVES || sum_init_hdr() > PORT_RES_DESCS) begin
      $fatal(1, "initial advertisement exceeds the port reservation");
    end
  end
`endif

endmodule
