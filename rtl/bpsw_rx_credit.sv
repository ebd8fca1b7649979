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
    input  logic                                                  i_np_enq,
    input  logic                                                  i_ur_hold,
    input  logic                                                  i_ur_done,
    input  logic [   UNIT_W:0]                                    i_units,
    input  logic [CELL_CNT_W-1:0]                                 i_put_cells,
    input  logic [CELL_CNT_W-1:0]                                 i_out_cells,
    output logic [   NUM_VCS-1:0][NUM_CLASSES-1:0][ FC_HDR_W-1:0] o_fc_hdr,
    output logic [   NUM_VCS-1:0][NUM_CLASSES-1:0][FC_DATA_W-1:0] o_fc_data
);

  // Budgets are counted in half cells, three for each header and one for each
  // data credit. A TLP with d data credits fills at most 1 + ceil(d / 2)
  // cells with its digest, which this always covers. A stored TLP of c cells
  // stays on the header side with three half cells and on the data side with
  // 2c - 3, so a charge never adds to either side. Each side of a class
  // counts at least its minimum, which the class wins back once its own TLPs
  // leave.
  //
  // The buffer shares a unit between consecutive TLPs. In arrival order that
  // costs at most two cells a port, which sit in the injection reserve's
  // spare cells. A unit whose other TLP left first stays held, so the cells
  // stranded that way are measured from the buffer and kept from the free
  // room until their units are freed.
  localparam int HALF_W = 14;
  localparam int SUM_W = HALF_W + 3;
  localparam int EXTRA_W = 11;
  localparam int DESC_CNT_W = $clog2(PORT_DESCS + 1);
  localparam int DESC_SUM_W = DESC_CNT_W + 3;
  localparam int HDR_HALVES = 3;
  localparam int PORT_HALVES = 2 * PORT_RES_CELLS;
  localparam int ROUND_HALVES = 2 * UNIT_CELLS;
  localparam int CELLS_W = UNIT_W + 2;
  localparam int UR_CNT_W = $clog2(UR_QUEUE_DEPTH + 1);

  // Top-up rounds, steps and the activity window of one 800 ns loop
  localparam int ROUND_W = 4;
  localparam logic [ROUND_W-1:0] SLOT_DECIDE = 4'd14;
  localparam logic [ROUND_W-1:0] SLOT_APPLY = 4'd15;
  localparam int HDR_STEP = 16;
  localparam int DATA_STEP = 128;
  localparam int HDR_GAP_W = $clog2(HDR_STEP + 1);
  localparam int DATA_GAP_W = $clog2(DATA_STEP + 1);
  localparam int NUM_SCALES = 5;
  localparam int ACTIVE_CYCLES = 480;
  localparam int ACTIVE_W = $clog2(ACTIVE_CYCLES + 1);
  localparam int WANT_CNT_W = $clog2(NUM_IVCS + 1);
  localparam int SHIFT_W = 2;
  localparam int MIN_HDR = 1;

  function automatic int min_data(int cls);
    return (cls == int'(CLS_NP)) ? 2 : 32;
  endfunction

  function automatic int ceil_hdr(int cls);
    return (cls == int'(CLS_NP)) ? UR_QUEUE_DEPTH - MIN_HDR : 48;
  endfunction

  // VC0 NP may take the whole UR queue while VC1 is disabled
  localparam int NP_SOLE_HDR = UR_QUEUE_DEPTH;

  function automatic int ceil_data(int cls);
    return (cls == int'(CLS_NP)) ? 2 * UR_QUEUE_DEPTH : 752;
  endfunction

  // Round each scaled header part up. Truncated, a sixteenth of a 15-header
  // excess is zero, and a class whose restore took the sixteenth header
  // would grow data credits that it cannot use while its headers stay at
  // the minimum.
  function automatic logic [HDR_GAP_W-1:0] hdr_part(logic [HDR_GAP_W-1:0] excess, int scale);
    logic [HDR_GAP_W-1:0] below;
    below = excess & HDR_GAP_W'((1 << scale) - 1);
    return (excess >> scale) + HDR_GAP_W'(below != '0);
  endfunction

  function automatic int min_halves(int cls);
    return HDR_HALVES * MIN_HDR + min_data(cls);
  endfunction

  // Room above the P and Cpl minimums with NP at its UR limit, and the
  // ceiling of each of n active P and Cpl classes that share it
  localparam int SHARE_DESCS = PORT_RES_DESCS - UR_QUEUE_DEPTH - 2 * NUM_VCS * MIN_HDR;
  localparam int NP_FULL_HALVES =
      HDR_HALVES * UR_QUEUE_DEPTH + NUM_VCS * ceil_data(int'(CLS_NP));
  localparam int SHARE_HALVES =
      PORT_HALVES - NP_FULL_HALVES - 2 * NUM_VCS * min_halves(int'(CLS_P));
  localparam int BUSY_MAX = 2 * NUM_VCS;
  localparam int BUSY_W = $clog2(BUSY_MAX + 1);

  function automatic int share_hdr(int count);
    return (count < 2) ? ceil_hdr(int'(CLS_P)) : MIN_HDR + SHARE_DESCS / count;
  endfunction

  function automatic int share_data(int count);
    return (count < 2) ? ceil_data(int'(CLS_P)) :
        min_data(int'(CLS_P)) + SHARE_HALVES / count - HDR_HALVES * (SHARE_DESCS / count);
  endfunction

  function automatic int sum_min_halves();
    int sum;
    sum = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) sum += NUM_VCS * min_halves(cls);
    return sum;
  endfunction

  // Hold a class's committed room in the width of the port reservation and
  // saturate it, because a class past the reservation leaves no free room
  // whatever its value. The need of a class is at most its minimum.
  localparam int COMMIT_W = $clog2(PORT_HALVES + 1);
  localparam int NEED_W = $clog2(min_halves(int'(CLS_P)) + 1);

  // Restart at link-down and step after link-up
  logic link_up_r;
  logic restart;
  logic step_slot;
  logic [NUM_VCS-1:0] vc_on_r;
  logic [NUM_VCS-1:0] vc_step;
  logic [NUM_VCS-1:0] vc_clear;
  logic [NUM_VCS-1:0] fit_r;
  logic fit_both_r;

  assign restart = link_up_r && !i_link_up;

  // Steps take the apply slot of a round, so no top-up lands with them
  always_comb begin
    vc_step[0] = step_slot && !vc_on_r[0] && link_up_r && (i_vc1_en ? fit_both_r : fit_r[0]);
    vc_step[1] = step_slot && !vc_on_r[1] && link_up_r && i_vc1_en &&
        (vc_on_r[0] ? fit_r[1] : vc_step[0]);
    vc_clear = {restart || !i_vc1_en, restart};
  end

  // Run rounds of sixteen cycles. Every stage below holds one adder, and the
  // decision uses measurements taken after the previous apply. Charges,
  // releases, UR answers and clears in between only add room.
  logic [ROUND_W-1:0] slot_r;
  logic np_turn_r;

  assign step_slot = slot_r == SLOT_APPLY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
      slot_r    <= '0;
      np_turn_r <= 1'b0;
      vc_on_r   <= 2'b01;
    end else begin
      link_up_r <= i_link_up;
      slot_r    <= slot_r + 1'b1;
      vc_on_r   <= (vc_on_r | vc_step) & ~vc_clear;
      if (slot_r == SLOT_APPLY) begin
        np_turn_r <= !np_turn_r;
      end
    end
  end

  // Count blocks of 256 cycles for the use of each class
  localparam int BLOCK_W = 8;
  localparam int USE_HDR_W = 8;
  localparam int USE_DATA_W = FC_DATA_W;

  logic [BLOCK_W-1:0] block_r;
  logic block_end;

  assign block_end = block_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      block_r <= block_r + 1'b1;
    end
  end

  // Count NP requests until they are routed, and UR answers until injected
  logic [UR_CNT_W-1:0] pending_r;
  logic [UR_CNT_W-1:0] held_r;
  logic np_charge;

  assign np_charge = i_chg_valid && i_chg_store && i_chg_ivc.cls == CLS_NP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      held_r <= '0;
    end else begin
      pending_r <= pending_r + UR_CNT_W'(np_charge) - UR_CNT_W'(i_np_enq);
      held_r <= held_r + UR_CNT_W'(i_ur_hold) - UR_CNT_W'(i_ur_done);
    end
  end

  // Half cells of a stored TLP beyond the three its header credit covers
  logic [EXTRA_W-1:0] chg_extra;
  logic [EXTRA_W-1:0] rel_extra;

  assign chg_extra = (i_chg_cells > CELL_CNT_W'(1)) ?
      EXTRA_W'({i_chg_cells, 1'b0}) - EXTRA_W'(HDR_HALVES) : '0;
  assign rel_extra = (i_rel_cells > CELL_CNT_W'(1)) ?
      EXTRA_W'({i_rel_cells, 1'b0}) - EXTRA_W'(HDR_HALVES) : '0;

`ifndef SYNTHESIS
  localparam int STORED_W = 10;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] held_descs;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][HALF_W-1:0] used_halves;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][HALF_W-1:0] commit_now;
`endif

  // Per-class measurements for the port sums
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][FC_HDR_W-1:0] open_hdr;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][COMMIT_W-1:0] commit_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] commit_descs_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][NEED_W-1:0] need_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] need_descs_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] overrun;

  // Measure the cells stranded in held units
  // Cells are counted as they are written, and the cells of a TLP closed
  // early when it closes, so a TLP still arriving never hides stranded cells.
  logic [CELLS_W-1:0] port_cells_r;
  logic [CELLS_W+1:0] unit_halves_r;
  logic [CELLS_W+1:0] cell_halves_r;
  logic [CELLS_W+1:0] stranded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_cells_r <= '0;
    end else begin
      port_cells_r <= port_cells_r + CELLS_W'(i_put_cells) - CELLS_W'(i_out_cells);
    end
  end

  always_ff @(posedge i_clk) begin
    unit_halves_r <= (CELLS_W + 2)'({i_units, 2'b00});
    cell_halves_r <= (CELLS_W + 2)'({port_cells_r, 1'b0}) + (CELLS_W + 2)'(ROUND_HALVES);
    stranded_r <= (unit_halves_r > cell_halves_r) ? unit_halves_r - cell_halves_r : '0;
  end

  // Port free room and the shares of one round
  logic [SUM_W-1:0] free_halves_r;
  logic [DESC_SUM_W-1:0] free_descs_r;
  logic [UR_CNT_W-1:0] ur_room_r;
  logic [NUM_VCS-1:0][UR_CNT_W-1:0] ur_share_r;
  logic [NUM_VCS-1:0][UR_CNT_W-1:0] spare_share_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] want_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] share_want_r;
  logic [SHIFT_W-1:0] share_shift_r;

  // Lower the P and Cpl targets while several of those classes are active.
  // Credit given to a class cannot be taken back once it goes idle, so none
  // may collect more than its share, or much more than it recently used,
  // while the others also want room.
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] busy;
  logic [BUSY_MAX:0][FC_HDR_W-1:0] share_hdr_table;
  logic [BUSY_MAX:0][FC_DATA_W-1:0] share_data_table;
  logic [BUSY_W-1:0] busy_count_r;
  logic shared_r;
  logic [FC_HDR_W-1:0] share_hdr_r;
  logic [FC_DATA_W-1:0] share_data_r;

  for (genvar n = 0; n <= BUSY_MAX; n++) begin : g_share
    assign share_hdr_table[n]  = FC_HDR_W'(share_hdr(n));
    assign share_data_table[n] = FC_DATA_W'(share_data(n));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_count_r <= '0;
      shared_r <= 1'b0;
      share_hdr_r <= FC_HDR_W'(ceil_hdr(int'(CLS_P)));
      share_data_r <= FC_DATA_W'(ceil_data(int'(CLS_P)));
    end else begin
      busy_count_r <= BUSY_W'($countones(
          {busy[1][CLS_CPL], busy[1][CLS_P], busy[0][CLS_CPL], busy[0][CLS_P]}
      ));
      shared_r <= busy_count_r > BUSY_W'(1);
      share_hdr_r <= share_hdr_table[busy_count_r];
      share_data_r <= share_data_table[busy_count_r];
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      localparam int MIN_DATA = min_data(cls);
      localparam int CEIL_HDR = ceil_hdr(cls);
      localparam int CEIL_DATA = ceil_data(cls);
      localparam logic [FC_HDR_W-1:0] RESET_HDR = (vc == 0) ? FC_HDR_W'(MIN_HDR) : '0;
      localparam logic [FC_DATA_W-1:0] RESET_DATA = (vc == 0) ? FC_DATA_W'(MIN_DATA) : '0;

      logic [FC_HDR_W-1:0] open_hdr_r;
      logic [FC_DATA_W-1:0] open_data_r;
      logic [FC_HDR_W-1:0] limit_hdr_r;
      logic [FC_DATA_W-1:0] limit_data_r;
      logic [DESC_CNT_W-1:0] stored_descs_r;
      logic [EXTRA_W-1:0] stored_extra_r;
      logic [ACTIVE_W-1:0] active_r;

      logic charge;
      logic release_;
      logic active;
      logic [FC_HDR_W-1:0] target_hdr;
      logic [FC_DATA_W-1:0] target_data;

      assign charge = i_chg_valid && i_chg_ivc.vc == 1'(vc) && i_chg_ivc.cls == cls_e'(cls);
      assign release_ = i_rel_valid && i_rel_ivc.vc == 1'(vc) && i_rel_ivc.cls == cls_e'(cls);
      assign active = active_r != '0;
      assign busy[vc][cls] = active && vc_on_r[vc];

      if (cls == int'(CLS_NP)) begin : g_np_target
        logic [FC_HDR_W-1:0] ceil_now;

        assign ceil_now = (vc == 0 && !i_vc1_en) ? FC_HDR_W'(NP_SOLE_HDR) : FC_HDR_W'(CEIL_HDR);
        assign target_hdr  = active ? ceil_now : FC_HDR_W'(MIN_HDR);
        assign target_data = active ? FC_DATA_W'(CEIL_DATA) : FC_DATA_W'(MIN_DATA);
      end else begin : g_share_target
        // Count what the class received in this block and the one before
        logic [ USE_HDR_W-1:0] use_hdr_r;
        logic [USE_DATA_W-1:0] use_data_r;
        logic [ USE_HDR_W-1:0] last_hdr_r;
        logic [USE_DATA_W-1:0] last_data_r;
        logic [   USE_HDR_W:0] use_hdr_sum;
        logic [  USE_DATA_W:0] use_data_sum;
        logic [ USE_HDR_W-1:0] use_hdr_nxt;
        logic [USE_DATA_W-1:0] use_data_nxt;
        logic                  used;

        assign used = charge && i_link_up;
        assign use_hdr_sum = (USE_HDR_W + 1)'(use_hdr_r) + (USE_HDR_W + 1)'(used);
        assign use_data_sum = (USE_DATA_W + 1)'(use_data_r) +
            (USE_DATA_W + 1)'(used ? i_chg_data : '0);
        assign use_hdr_nxt = use_hdr_sum[USE_HDR_W] ? '1 : use_hdr_sum[USE_HDR_W-1:0];
        assign use_data_nxt = use_data_sum[USE_DATA_W] ? '1 : use_data_sum[USE_DATA_W-1:0];

        always_ff @(posedge i_clk) begin
          if (!i_rst_n || vc_clear[vc]) begin
            use_hdr_r   <= '0;
            use_data_r  <= '0;
            last_hdr_r  <= '0;
            last_data_r <= '0;
          end else if (block_end) begin
            use_hdr_r   <= '0;
            use_data_r  <= '0;
            last_hdr_r  <= use_hdr_nxt;
            last_data_r <= use_data_nxt;
          end else begin
            use_hdr_r  <= use_hdr_nxt;
            use_data_r <= use_data_nxt;
          end
        end

        // Aim at twice that use above the minimum, within the share
        localparam int DEMAND_HDR_W = USE_HDR_W + 2;
        localparam int DEMAND_DATA_W = USE_DATA_W + 2;

        logic [ DEMAND_HDR_W-1:0] demand_hdr;
        logic [DEMAND_DATA_W-1:0] demand_data;
        logic [     FC_HDR_W-1:0] target_hdr_r;
        logic [    FC_DATA_W-1:0] target_data_r;

        assign demand_hdr = DEMAND_HDR_W'(MIN_HDR) +
            ((DEMAND_HDR_W'(use_hdr_r) + DEMAND_HDR_W'(last_hdr_r)) << 1);
        assign demand_data = DEMAND_DATA_W'(MIN_DATA) +
            ((DEMAND_DATA_W'(use_data_r) + DEMAND_DATA_W'(last_data_r)) << 1);

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            target_hdr_r  <= FC_HDR_W'(MIN_HDR);
            target_data_r <= FC_DATA_W'(MIN_DATA);
          end else begin
            target_hdr_r  <= FC_HDR_W'(MIN_HDR);
            target_data_r <= FC_DATA_W'(MIN_DATA);
            if (active) begin
              target_hdr_r  <= share_hdr_r;
              target_data_r <= share_data_r;
              if (shared_r && demand_hdr < DEMAND_HDR_W'(share_hdr_r)) begin
                target_hdr_r <= FC_HDR_W'(demand_hdr);
              end
              if (shared_r && demand_data < DEMAND_DATA_W'(share_data_r)) begin
                target_data_r <= FC_DATA_W'(demand_data);
              end
            end
          end
        end

        assign target_hdr  = target_hdr_r;
        assign target_data = target_data_r;
      end

      assign open_hdr[vc][cls] = open_hdr_r;
      assign overrun[vc][cls] = charge &&
          (!vc_on_r[vc] || open_hdr_r == '0 || FC_DATA_W'(i_chg_data) > open_data_r);

      // Measure the headers and data held, outstanding or stored, and the gaps
      logic [DESC_CNT_W-1:0] hdr_held_r;
      logic [HALF_W-1:0] data_held_r;
      logic [FC_HDR_W:0] hdr_diff_r;
      logic [FC_DATA_W:0] data_diff_r;

      always_ff @(posedge i_clk) begin
        hdr_held_r  <= DESC_CNT_W'(open_hdr_r) + stored_descs_r;
        data_held_r <= HALF_W'(open_data_r) + HALF_W'(stored_extra_r);
        hdr_diff_r  <= {1'b0, target_hdr} - {1'b0, open_hdr_r};
        data_diff_r <= {1'b0, target_data} - {1'b0, open_data_r};
      end

      // Raise each kind to its minimum, note the slack below it, clip the gaps
      logic [DESC_CNT_W-1:0] hdr_slack_r;
      logic [HALF_W-1:0] data_commit_r;
      logic [HALF_W-1:0] data_slack_r;
      logic [HALF_W-1:0] data_need_r;
      logic [HDR_GAP_W-1:0] hdr_gap_r;
      logic [DATA_GAP_W-1:0] data_gap_r;

      always_ff @(posedge i_clk) begin
        if (hdr_held_r < DESC_CNT_W'(MIN_HDR)) begin
          commit_descs_r[vc][cls] <= DESC_CNT_W'(MIN_HDR);
          hdr_slack_r <= DESC_CNT_W'(MIN_HDR) - hdr_held_r;
          need_descs_r[vc][cls] <= hdr_held_r;
        end else begin
          commit_descs_r[vc][cls] <= hdr_held_r;
          hdr_slack_r <= '0;
          need_descs_r[vc][cls] <= DESC_CNT_W'(MIN_HDR);
        end
        if (data_held_r < HALF_W'(MIN_DATA)) begin
          data_commit_r <= HALF_W'(MIN_DATA);
          data_slack_r  <= HALF_W'(MIN_DATA) - data_held_r;
          data_need_r   <= data_held_r;
        end else begin
          data_commit_r <= data_held_r;
          data_slack_r  <= '0;
          data_need_r   <= HALF_W'(MIN_DATA);
        end
        if (hdr_diff_r[FC_HDR_W]) hdr_gap_r <= '0;
        else if (hdr_diff_r > (FC_HDR_W + 1)'(HDR_STEP)) hdr_gap_r <= HDR_GAP_W'(HDR_STEP);
        else hdr_gap_r <= HDR_GAP_W'(hdr_diff_r);
        if (data_diff_r[FC_DATA_W]) data_gap_r <= '0;
        else if (data_diff_r > (FC_DATA_W + 1)'(DATA_STEP)) data_gap_r <= DATA_GAP_W'(DATA_STEP);
        else data_gap_r <= DATA_GAP_W'(data_diff_r);
      end

      // Weigh the headers, and split each gap into a restore and an excess
      logic [HALF_W-1:0] hdr_commit_halves_r;
      logic [HALF_W-1:0] hdr_need_halves_r;
      logic [HALF_W-1:0] data_commit_d_r;
      logic [HALF_W-1:0] data_need_d_r;
      logic [HDR_GAP_W-1:0] hdr_restore_r;
      logic [DATA_GAP_W-1:0] data_restore_r;
      logic [HDR_GAP_W-1:0] hdr_gap_d_r;
      logic [DATA_GAP_W-1:0] data_gap_d_r;

      always_ff @(posedge i_clk) begin
        hdr_commit_halves_r <= HALF_W'(HDR_HALVES) * HALF_W'(commit_descs_r[vc][cls]);
        hdr_need_halves_r <= HALF_W'(HDR_HALVES) * HALF_W'(need_descs_r[vc][cls]);
        data_commit_d_r <= data_commit_r;
        data_need_d_r <= data_need_r;
        hdr_restore_r <= (32'(hdr_slack_r) < 32'(hdr_gap_r)) ? HDR_GAP_W'(hdr_slack_r) : hdr_gap_r;
        data_restore_r <= (32'(data_slack_r) < 32'(data_gap_r)) ? DATA_GAP_W'(data_slack_r) :
            data_gap_r;
        hdr_gap_d_r <= hdr_gap_r;
        data_gap_d_r <= data_gap_r;
      end

      logic [ HDR_GAP_W-1:0] hdr_excess_r;
      logic [DATA_GAP_W-1:0] data_excess_r;
      logic [ HDR_GAP_W-1:0] hdr_restore_d_r;
      logic [DATA_GAP_W-1:0] data_restore_d_r;
      logic [    HALF_W-1:0] commit_sum;
      logic [    HALF_W-1:0] need_sum;

      assign commit_sum = hdr_commit_halves_r + data_commit_d_r;
      assign need_sum   = hdr_need_halves_r + data_need_d_r;

      always_ff @(posedge i_clk) begin
        commit_r[vc][cls] <= (commit_sum > HALF_W'({COMMIT_W{1'b1}})) ? '1 : COMMIT_W'(commit_sum);
        need_r[vc][cls] <= NEED_W'(need_sum);
        hdr_excess_r <= hdr_gap_d_r - hdr_restore_r;
        data_excess_r <= data_gap_d_r - data_restore_r;
        hdr_restore_d_r <= hdr_restore_r;
        data_restore_d_r <= data_restore_r;
        want_r[vc][cls] <= hdr_gap_d_r != hdr_restore_r || data_gap_d_r != data_restore_r;
      end

      // Cost each halved part of the excess in half cells
      logic [NUM_SCALES-1:0][HALF_W-1:0] part_hdr_halves_r;
      logic [HDR_GAP_W-1:0] hdr_excess_d_r;
      logic [DATA_GAP_W-1:0] data_excess_d_r;
      logic [HDR_GAP_W-1:0] hdr_restore_2_r;
      logic [DATA_GAP_W-1:0] data_restore_2_r;

      always_ff @(posedge i_clk) begin
        for (int k = 0; k < NUM_SCALES; k++) begin
          part_hdr_halves_r[k] <= HALF_W'(HDR_HALVES) * HALF_W'(hdr_part(hdr_excess_r, k));
        end
        hdr_excess_d_r   <= hdr_excess_r;
        data_excess_d_r  <= data_excess_r;
        hdr_restore_2_r  <= hdr_restore_d_r;
        data_restore_2_r <= data_restore_d_r;
      end

      logic [NUM_SCALES-1:0][HALF_W-1:0] part_cost_r;
      logic [HDR_GAP_W-1:0] hdr_excess_2_r;
      logic [DATA_GAP_W-1:0] data_excess_2_r;
      logic [HDR_GAP_W-1:0] hdr_restore_3_r;
      logic [DATA_GAP_W-1:0] data_restore_3_r;

      always_ff @(posedge i_clk) begin
        for (int k = 0; k < NUM_SCALES; k++) begin
          part_cost_r[k] <= part_hdr_halves_r[k] + HALF_W'(data_excess_d_r >> k);
        end
        hdr_excess_2_r   <= hdr_excess_d_r;
        data_excess_2_r  <= data_excess_d_r;
        hdr_restore_3_r  <= hdr_restore_2_r;
        data_restore_3_r <= data_restore_2_r;
      end

      // Measure the data that the outstanding headers could still carry, at
      // one TLP of the largest size the minimum admits per header
      localparam int CARRY_W = FC_DATA_W + 2;

      logic [CARRY_W-1:0] carry_full;
      logic [DATA_GAP_W-1:0] carry_r;

      assign carry_full = CARRY_W'(open_hdr_r) * CARRY_W'(MIN_DATA);

      always_ff @(posedge i_clk) begin
        if (carry_full <= CARRY_W'(open_data_r)) carry_r <= '0;
        else if (carry_full - CARRY_W'(open_data_r) > CARRY_W'(DATA_STEP)) begin
          carry_r <= DATA_GAP_W'(DATA_STEP);
        end else begin
          carry_r <= DATA_GAP_W'(carry_full - CARRY_W'(open_data_r));
        end
      end

      // Take the largest part of the excess that fits this class's share.
      // Halving headers and data together keeps the mix of the traffic that
      // opened the gap. With no part that fits with its header, data alone
      // is taken, up to what the outstanding headers can carry. A class can
      // hold many headers and little data, and once every descriptor is
      // taken it would otherwise get no data again.
      logic [HALF_W-1:0] share;
      logic [DESC_CNT_W-1:0] share_descs;
      logic [HDR_GAP_W-1:0] hdr_fit;
      logic [DATA_GAP_W-1:0] data_fit;
      logic [DATA_GAP_W-1:0] data_only;

      always_comb begin
        if (share_want_r[vc][cls]) begin
          share = HALF_W'(free_halves_r >> share_shift_r);
          share_descs = DESC_CNT_W'(free_descs_r >> share_shift_r);
        end else begin
          share = '0;
          share_descs = '0;
        end
        hdr_fit   = '0;
        data_fit  = '0;
        data_only = '0;
        for (int k = NUM_SCALES - 1; k >= 0; k--) begin
          if (part_cost_r[k] <= share && 32'(hdr_part(hdr_excess_2_r, k)) <= 32'(share_descs)) begin
            hdr_fit  = hdr_part(hdr_excess_2_r, k);
            data_fit = data_excess_2_r >> k;
          end
          if (HALF_W'(data_excess_2_r >> k) <= share && (data_excess_2_r >> k) <= carry_r) begin
            data_only = data_excess_2_r >> k;
          end
        end
        if (hdr_fit == '0 && data_fit == '0) data_fit = data_only;
      end

      logic [ HDR_GAP_W-1:0] hdr_fit_r;
      logic [DATA_GAP_W-1:0] data_fit_r;
      logic [ HDR_GAP_W-1:0] hdr_restore_4_r;
      logic [DATA_GAP_W-1:0] data_restore_4_r;

      always_ff @(posedge i_clk) begin
        hdr_fit_r <= hdr_fit;
        data_fit_r <= data_fit;
        hdr_restore_4_r <= hdr_restore_3_r;
        data_restore_4_r <= data_restore_3_r;
      end

      // An NP top-up above the minimum stays within the spare room
      logic [HDR_GAP_W-1:0] hdr_fit_spare;

      assign hdr_fit_spare = (cls == int'(CLS_NP) && 32'(spare_share_r[vc]) < 32'(hdr_fit_r)) ?
          HDR_GAP_W'(spare_share_r[vc]) : hdr_fit_r;

      // Add the restore, then decide within the UR limit for NP
      logic [ HDR_GAP_W:0] hdr_grant_r;
      logic [DATA_GAP_W:0] data_grant_r;
      logic [ HDR_GAP_W:0] hdr_cap;
      logic [ HDR_GAP_W:0] top_hdr_r;
      logic [DATA_GAP_W:0] top_data_r;

      always_ff @(posedge i_clk) begin
        hdr_grant_r  <= (HDR_GAP_W + 1)'(hdr_restore_4_r) + (HDR_GAP_W + 1)'(hdr_fit_spare);
        data_grant_r <= (DATA_GAP_W + 1)'(data_restore_4_r) + (DATA_GAP_W + 1)'(data_fit_r);
      end

      always_comb begin
        hdr_cap = hdr_grant_r;
        if (cls == int'(CLS_NP) && 32'(ur_share_r[vc]) < 32'(hdr_cap)) begin
          hdr_cap = (HDR_GAP_W + 1)'(ur_share_r[vc]);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          top_hdr_r  <= '0;
          top_data_r <= '0;
        end else if (slot_r == SLOT_DECIDE) begin
          top_hdr_r  <= hdr_cap;
          top_data_r <= data_grant_r;
        end
      end

      logic apply;
      logic vc1_waits;
      logic [FC_HDR_W-1:0] top_hdr;
      logic [FC_DATA_W-1:0] top_data;

      // Hold VC0 NP top-ups while VC1 waits for its step. The spare room
      // sees VC1 Enable a few cycles late, so a decided top-up could
      // otherwise take the header that VC1 steps with.
      assign vc1_waits = vc == 0 && cls == int'(CLS_NP) && i_vc1_en && !vc_on_r[1];
      assign apply = slot_r == SLOT_APPLY && vc_on_r[vc] && vc_step == '0 && !vc1_waits;
      assign top_hdr = apply ? FC_HDR_W'(top_hdr_r) : '0;
      assign top_data = apply ? FC_DATA_W'(top_data_r) : '0;

      // Advance the counters
      logic [ FC_HDR_W-1:0] open_hdr_nxt;
      logic [FC_DATA_W-1:0] open_data_nxt;
      logic [ FC_HDR_W-1:0] limit_hdr_nxt;
      logic [FC_DATA_W-1:0] limit_data_nxt;
      logic [ ACTIVE_W-1:0] active_nxt;

      always_comb begin
        open_hdr_nxt   = open_hdr_r + top_hdr;
        open_data_nxt  = open_data_r + top_data;
        limit_hdr_nxt  = limit_hdr_r + top_hdr;
        limit_data_nxt = limit_data_r + top_data;
        active_nxt     = active ? active_r - 1'b1 : '0;
        if (charge && i_link_up) begin
          open_hdr_nxt = (open_hdr_r == '0) ? '0 : open_hdr_nxt - 1'b1;
          open_data_nxt = (FC_DATA_W'(i_chg_data) > open_data_r) ? '0 :
              open_data_nxt - FC_DATA_W'(i_chg_data);
          active_nxt = ACTIVE_W'(ACTIVE_CYCLES);
        end
        if (vc_clear[vc]) begin
          open_hdr_nxt   = '0;
          open_data_nxt  = '0;
          limit_hdr_nxt  = '0;
          limit_data_nxt = '0;
          active_nxt     = '0;
        end else if (vc_step[vc]) begin
          open_hdr_nxt   = FC_HDR_W'(MIN_HDR);
          open_data_nxt  = FC_DATA_W'(MIN_DATA);
          limit_hdr_nxt  = FC_HDR_W'(MIN_HDR);
          limit_data_nxt = FC_DATA_W'(MIN_DATA);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          open_hdr_r <= RESET_HDR;
          open_data_r <= RESET_DATA;
          limit_hdr_r <= RESET_HDR;
          limit_data_r <= RESET_DATA;
          stored_descs_r <= '0;
          stored_extra_r <= '0;
          active_r <= '0;
        end else begin
          open_hdr_r <= open_hdr_nxt;
          open_data_r <= open_data_nxt;
          limit_hdr_r <= limit_hdr_nxt;
          limit_data_r <= limit_data_nxt;
          stored_descs_r <= stored_descs_r + DESC_CNT_W'(charge && i_chg_store) -
              DESC_CNT_W'(release_);
          stored_extra_r <= stored_extra_r + ((charge && i_chg_store) ? chg_extra : '0) -
              (release_ ? rel_extra : '0);
          active_r <= active_nxt;
        end
      end

      assign o_fc_hdr[vc][cls]  = limit_hdr_r;
      assign o_fc_data[vc][cls] = limit_data_r;

`ifndef SYNTHESIS
      // Cells actually stored, for the reservation check
      logic [STORED_W-1:0] stored_cells_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stored_cells_r <= '0;
        end else begin
          stored_cells_r <= stored_cells_r +
              ((charge && i_chg_store) ? STORED_W'(i_chg_cells) : '0) -
              (release_ ? STORED_W'(i_rel_cells) : '0);
        end
      end

      assign held_descs[vc][cls] = DESC_CNT_W'(open_hdr_r) + stored_descs_r;
      assign used_halves[vc][cls] = HALF_W'(HDR_HALVES) * HALF_W'(open_hdr_r) +
          HALF_W'(open_data_r) + HALF_W'({stored_cells_r, 1'b0});
      assign commit_now[vc][cls] = HALF_W'(HDR_HALVES) *
          ((held_descs[vc][cls] < DESC_CNT_W'(MIN_HDR)) ? HALF_W'(MIN_HDR) :
          HALF_W'(held_descs[vc][cls])) +
          ((HALF_W'(open_data_r) + HALF_W'(stored_extra_r) < HALF_W'(MIN_DATA)) ?
          HALF_W'(MIN_DATA) : HALF_W'(open_data_r) + HALF_W'(stored_extra_r));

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

      // The need of a class never passes its minimum
      a_need_width :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(need_sum) <= HDR_HALVES * MIN_HDR + MIN_DATA);

      // Outstanding credits stay within the ceiling, far below half the counter range
      localparam int CEIL_ANY_HDR = (vc == 0 && cls == int'(CLS_NP)) ? NP_SOLE_HDR : CEIL_HDR;

      a_open_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(open_hdr_r) <= CEIL_ANY_HDR && 32'(open_data_r) <= CEIL_DATA);

      // Releases match stored TLPs
      a_release_stored :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          release_ |-> stored_descs_r != '0 && STORED_W'(i_rel_cells) <= stored_cells_r &&
          rel_extra <= stored_extra_r);

      // Limits stay at zero while a VC is held
      a_zero_when_off :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !vc_on_r[vc] |-> limit_hdr_r == '0 && limit_data_r == '0);
`endif
    end
  end

  // Sum the port's committed room in pairs, one adder a stage
  logic [NUM_CLASSES-1:0][SUM_W-1:0] pair_commit_r;
  logic [NUM_CLASSES-1:0][DESC_SUM_W-1:0] pair_commit_descs_r;
  logic [NUM_VCS-1:0][SUM_W-1:0] vc_need_part_r;
  logic [NUM_VCS-1:0][DESC_SUM_W-1:0] vc_need_descs_part_r;

  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      pair_commit_r[cls] <= SUM_W'(commit_r[0][cls]) + SUM_W'(commit_r[1][cls]);
      pair_commit_descs_r[cls] <= DESC_SUM_W'(commit_descs_r[0][cls]) +
          DESC_SUM_W'(commit_descs_r[1][cls]);
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      vc_need_part_r[vc] <= SUM_W'(need_r[vc][0]) + SUM_W'(need_r[vc][1]);
      vc_need_descs_part_r[vc] <= DESC_SUM_W'(need_descs_r[vc][0]) +
          DESC_SUM_W'(need_descs_r[vc][1]);
    end
  end

  logic [SUM_W-1:0] commit_low_r;
  logic [SUM_W-1:0] commit_cpl_r;
  logic [DESC_SUM_W-1:0] commit_descs_low_r;
  logic [DESC_SUM_W-1:0] commit_descs_cpl_r;
  logic [NUM_VCS-1:0][SUM_W-1:0] vc_need_r;
  logic [NUM_VCS-1:0][DESC_SUM_W-1:0] vc_need_descs_r;

  always_ff @(posedge i_clk) begin
    commit_low_r <= pair_commit_r[CLS_P] + pair_commit_r[CLS_NP];
    commit_cpl_r <= pair_commit_r[CLS_CPL] + SUM_W'(stranded_r);
    commit_descs_low_r <= pair_commit_descs_r[CLS_P] + pair_commit_descs_r[CLS_NP];
    commit_descs_cpl_r <= pair_commit_descs_r[CLS_CPL];
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      vc_need_r[vc] <= vc_need_part_r[vc] + SUM_W'(need_r[vc][CLS_CPL]);
      vc_need_descs_r[vc] <= vc_need_descs_part_r[vc] + DESC_SUM_W'(need_descs_r[vc][CLS_CPL]);
    end
  end

  logic [SUM_W-1:0] commit_total_r;
  logic [DESC_SUM_W-1:0] commit_descs_total_r;
  logic [SUM_W-1:0] need_both_r;
  logic [DESC_SUM_W-1:0] need_descs_both_r;

  always_ff @(posedge i_clk) begin
    commit_total_r <= commit_low_r + commit_cpl_r;
    commit_descs_total_r <= commit_descs_low_r + commit_descs_cpl_r;
    need_both_r <= vc_need_r[0] + vc_need_r[1];
    need_descs_both_r <= vc_need_descs_r[0] + vc_need_descs_r[1];
  end

  always_ff @(posedge i_clk) begin
    free_halves_r <= (commit_total_r > SUM_W'(PORT_HALVES)) ? '0 :
        SUM_W'(PORT_HALVES) - commit_total_r;
    free_descs_r <= (commit_descs_total_r > DESC_SUM_W'(PORT_RES_DESCS)) ? '0 :
        DESC_SUM_W'(PORT_RES_DESCS) - commit_descs_total_r;
  end

  // Split the free room evenly among the classes that want more, rounding
  // their count up to a power of two so the split is a shift
  logic [WANT_CNT_W-1:0] want_count_r;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] want_d_r;

  always_ff @(posedge i_clk) begin
    want_count_r <= WANT_CNT_W'($countones(want_r));
    want_d_r <= want_r;
    share_want_r <= want_d_r;
    if (want_count_r <= WANT_CNT_W'(1)) share_shift_r <= 2'd0;
    else if (want_count_r == WANT_CNT_W'(2)) share_shift_r <= 2'd1;
    else if (want_count_r <= WANT_CNT_W'(4)) share_shift_r <= 2'd2;
    else share_shift_r <= 2'd3;
  end

  // Leave the NP header room of the UR queue, split between the VCs
  logic [  FC_HDR_W:0] np_open_r;
  logic [  UR_CNT_W:0] ur_wait_r;
  logic [FC_HDR_W+1:0] ur_used_r;

  always_ff @(posedge i_clk) begin
    np_open_r <= (FC_HDR_W + 1)'(open_hdr[0][CLS_NP]) + (FC_HDR_W + 1)'(open_hdr[1][CLS_NP]);
    ur_wait_r <= (UR_CNT_W + 1)'(pending_r) + (UR_CNT_W + 1)'(held_r);
    ur_used_r <= (FC_HDR_W + 2)'(np_open_r) + (FC_HDR_W + 2)'(ur_wait_r);
    ur_room_r <= (ur_used_r > (FC_HDR_W + 2)'(UR_QUEUE_DEPTH)) ? '0 :
        UR_CNT_W'((FC_HDR_W + 2)'(UR_QUEUE_DEPTH) - ur_used_r);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      ur_share_r[vc] <= (np_turn_r == 1'(vc)) ? UR_CNT_W'(({1'b0, ur_room_r} + 1'b1) >> 1) :
          ur_room_r >> 1;
    end
    if (!vc_on_r[1]) ur_share_r[0] <= ur_room_r;
  end

  // Count each enabled VC's NP class as holding at least its minimum header.
  // Top-ups above the minimum are cut to the room that leaves, so once VC1 is
  // enabled VC0 no longer takes the header that VC1 steps with, and either
  // VC gets back to its minimum once its own NPs leave. A disabled VC1 keeps
  // nothing, so VC0 can then hold all eight headers.
  logic [NUM_VCS-1:0] np_keep;
  logic [NUM_VCS-1:0][FC_HDR_W-1:0] np_floor;
  logic [FC_HDR_W:0] np_kept_r;
  logic [FC_HDR_W+1:0] spare_used_r;
  logic [UR_CNT_W-1:0] spare_room_r;

  assign np_keep = {i_vc1_en, 1'b1};

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      np_floor[vc] = (np_keep[vc] && open_hdr[vc][CLS_NP] < FC_HDR_W'(MIN_HDR)) ?
          FC_HDR_W'(MIN_HDR) : open_hdr[vc][CLS_NP];
    end
  end

  always_ff @(posedge i_clk) begin
    np_kept_r <= (FC_HDR_W + 1)'(np_floor[0]) + (FC_HDR_W + 1)'(np_floor[1]);
    spare_used_r <= (FC_HDR_W + 2)'(np_kept_r) + (FC_HDR_W + 2)'(ur_wait_r);
    spare_room_r <= (spare_used_r > (FC_HDR_W + 2)'(UR_QUEUE_DEPTH)) ? '0 :
        UR_CNT_W'((FC_HDR_W + 2)'(UR_QUEUE_DEPTH) - spare_used_r);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      spare_share_r[vc] <= (np_turn_r == 1'(vc)) ?
          UR_CNT_W'(({1'b0, spare_room_r} + 1'b1) >> 1) : spare_room_r >> 1;
    end
    if (!vc_on_r[1]) spare_share_r[0] <= spare_room_r;
  end

  // Check that a step of the VCs fits the free room
  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      fit_r[vc] <= free_halves_r >= vc_need_r[vc] && free_descs_r >= vc_need_descs_r[vc] &&
          ur_room_r >= UR_CNT_W'(1);
    end
    fit_both_r <= free_halves_r >= need_both_r && free_descs_r >= need_descs_both_r &&
        ur_room_r >= UR_CNT_W'(NUM_VCS);
  end

`ifndef SYNTHESIS
  // Advertised and stored together stay within the port reservation, and
  // every class keeps room for its minimum
  logic [SUM_W-1:0] port_halves;
  logic [DESC_SUM_W-1:0] port_descs;
  logic [SUM_W-1:0] port_commit;
  logic [DESC_SUM_W-1:0] port_commit_descs;

  always_comb begin
    port_halves = '0;
    port_descs = '0;
    port_commit = '0;
    port_commit_descs = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        port_halves += SUM_W'(used_halves[vc][cls]);
        port_descs += DESC_SUM_W'(held_descs[vc][cls]);
        port_commit += SUM_W'(commit_now[vc][cls]);
        port_commit_descs += (held_descs[vc][cls] < DESC_CNT_W'(MIN_HDR)) ?
            DESC_SUM_W'(MIN_HDR) : DESC_SUM_W'(held_descs[vc][cls]);
      end
    end
  end

  a_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(port_halves) <= PORT_HALVES && 32'(port_descs) <= PORT_RES_DESCS);
  a_minimum_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(port_commit) <= PORT_HALVES && 32'(port_commit_descs) <= PORT_RES_DESCS);

  // UR answers held and NP headers outstanding stay within the UR queue
  a_ur_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) <= UR_QUEUE_DEPTH);
  a_ur_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(open_hdr[0][CLS_NP]) + 32'(open_hdr[1][CLS_NP]) + 32'(pending_r) + 32'(held_r) <=
      UR_QUEUE_DEPTH);

  // With VC1 on, neither NP class holds the other's minimum header
  a_np_minimum_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vc_on_r[1] |-> 32'(open_hdr[0][CLS_NP]) <= UR_QUEUE_DEPTH - MIN_HDR &&
      32'(open_hdr[1][CLS_NP]) <= UR_QUEUE_DEPTH - MIN_HDR);

  // Every routed NP was charged, and every completion done was held
  a_np_enq_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_enq |-> pending_r != '0);
  a_ur_hold_on_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ur_hold |-> i_np_enq);
  a_ur_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ur_done |-> held_r != '0);

  // The partner never sends beyond the advertised credits
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_up |-> overrun == '0);

  // The minimum advertisement of both VCs fits in the reservation
  initial begin
    if (sum_min_halves() > PORT_HALVES || NUM_IVCS * MIN_HDR > PORT_RES_DESCS) begin
      $fatal(1, "minimum advertisement exceeds the port reservation");
    end
  end
`endif

endmodule
