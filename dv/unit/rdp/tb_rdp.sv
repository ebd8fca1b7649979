// Read port and leaf testbench

module tb_rdp;
  import bpsw_pkg::*;
  import bpsw_fab_pkg::*;
  import tb_fab_pkg::*;

  parameter int LEAF_ID = 0;
  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;
  // A second read-port set and leaf, fed the same inputs with other don't-care fields
  parameter bit TWIN = 0;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int NPL = NUM_PLANES;
  localparam int NUM_LANES = PPL * TX_LANES;
  localparam int NUM_OUT = NUM_LANES + NPL;
  localparam int NUM_TGT = PPL + NPL;
  localparam int RING = 64;
  localparam int QD = RDP_WAIT_DEPTH + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Read ports, ordering side
  logic [PPL-1:0] start_valid;
  rdp_pkt_t [PPL-1:0] start;
  logic [PPL-1:0][NUM_IVCS-1:0][RDP_ROOM_W-1:0] ivc_room;
  logic [PPL-1:0] walk_valid;
  buf_ptr_t [PPL-1:0] walk_head;
  logic [PPL-1:0][CELL_CNT_W-1:0] walk_cells;
  logic [PPL-1:0] walk_cfg;
  rel_t [PPL-1:0] walk_rel;
  logic [PPL-1:0][LINK_GEN_W-1:0] walk_link_gen;
  logic [PPL-1:0] walk_idle;
  logic [PPL-1:0] walk_cfg_ok;
  logic [PPL-1:0] bcast_idle;
  logic [PPL-1:0] loc_valid;
  logic [PPL-1:0][CELL_W-1:0] loc_data;
  logic [PPL-1:0][LINK_GEN_W-1:0] loc_link_gen;
  logic [PPL-1:0] loc_ready;
  logic [PPL-1:0] rel_valid;
  rel_t [PPL-1:0] rel;
  logic [PPL-1:0][DESC_IDX_W-1:0] start_desc;
  logic [PPL-1:0][DESC_IDX_W-1:0] desc_idx;
  buf_ptr_t [PPL-1:0] desc_head;
  logic [PPL-1:0][CELL_CNT_W-1:0] desc_cells;
  logic [PPL-1:0][DESC_IDX_W-1:0] show_desc;
  logic [PPL-1:0] show_cfg_t0;
  logic [PPL-1:0] show_inj;
  logic [PPL-1:0][LINK_GEN_W-1:0] show_link_gen;
  logic [PPL-1:0][DESC_IDX_W-1:0] rsp_desc;
  logic [PPL-1:0] rsp_vc;
  logic [PPL-1:0] rsp_inj;
  logic [PPL-1:0] free_valid;
  logic [PPL-1:0][DESC_IDX_W-1:0] free_desc;
  logic [PPL-1:0] bcast_free_valid;
  logic [PPL-1:0][DESC_IDX_W-1:0] bcast_free_desc;

  // Read ports, buffer side
  logic [PPL-1:0] rd_valid;
  buf_ptr_t [PPL-1:0] rd_ptr;
  logic [PPL-1:0] rd_skip;
  logic [PPL-1:0] rd_ready;
  logic [PPL-1:0][UNIT_W-1:0] rd_link;
  logic [PPL-1:0] rd_rsp_valid;
  logic [PPL-1:0][CELL_W-1:0] rd_data;
  logic [PPL-1:0] rd_nullify;
  logic [PPL-1:0] done_valid;
  buf_ptr_t [PPL-1:0] done_ptr;

  // Leaf
  logic [PPL-1:0] rp_valid;
  cell_t [PPL-1:0] rp_cell;
  logic [PPL-1:0] rp_rsp_valid;
  logic [PPL-1:0] rp_rsp_grant;
  logic [PPL-1:0][NUM_IVCS-1:0] rp_open;
  logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] rp_crd;
  fab_start_t [NUM_TGT-1:0][NUM_IVCS-1:0] start_stat;
  logic [PPL-1:0] loc_ack_valid;
  ack_t [PPL-1:0] loc_ack;
  logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
  logic [NPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
  logic [NPL-1:0] up_valid;
  cell_t [NPL-1:0] up_cell;
  logic [NPL-1:0][NUM_IVCS-1:0] up_crd;
  logic [NPL-1:0] dn_valid;
  cell_t [NPL-1:0] dn_cell;
  logic [NPL-1:0][NUM_IVCS-1:0] dn_crd;
  logic [PPL-1:0][TX_LANES-1:0] tx_valid;
  cell_t [PPL-1:0][TX_LANES-1:0] tx_cell;
  logic [PPL-1:0][TX_LANES-1:0] tx_crd;

  for (genvar i = 0; i < PPL; i++) begin : g_rdp
    bpsw_ordq_rdp #(
        .PORT_ID       (LEAF_ID * PPL + i),
        .PORTS_PER_LEAF(PPL),
        .NUM_PLANES    (NPL)
    ) dut_rdp (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_start_valid   (start_valid[i]),
        .i_start         (start_in[0][i]),
        .i_start_desc    (start_desc_in[0][i]),
        .o_ivc_room      (ivc_room[i]),
        .o_desc_idx      (desc_idx[i]),
        .i_desc_head     (desc_head[i]),
        .i_desc_cells    (desc_cells[i]),
        .o_show_desc     (show_desc[i]),
        .i_show_cfg_t0   (show_cfg_t0[i]),
        .i_show_inj      (show_inj[i]),
        .i_show_link_gen (show_link_gen[i]),
        .o_rsp_desc      (rsp_desc[i]),
        .i_rsp_vc        (rsp_vc[i]),
        .i_rsp_inj       (rsp_inj[i]),
        .o_free_valid    (free_valid[i]),
        .o_free_desc     (free_desc[i]),
        .o_bcast_free_valid(bcast_free_valid[i]),
        .o_bcast_free_desc (bcast_free_desc[i]),
        .i_walk_valid    (walk_valid[i]),
        .i_walk_head     (walk_head_in[0][i]),
        .i_walk_cells    (walk_cells_in[0][i]),
        .i_walk_cfg      (walk_cfg_in[0][i]),
        .i_walk_rel      (walk_rel_in[0][i]),
        .i_walk_link_gen (walk_link_gen_in[0][i]),
        .o_walk_idle     (walk_idle[i]),
        .o_walk_cfg_ok   (walk_cfg_ok[i]),
        .o_bcast_idle    (bcast_idle[i]),
        .o_rd_valid      (rd_valid[i]),
        .o_rd_ptr        (rd_ptr[i]),
        .o_rd_skip       (rd_skip[i]),
        .i_rd_ready      (rd_ready[i]),
        .i_rd_link       (rd_link[i]),
        .i_rd_rsp_valid  (rd_rsp_valid[i]),
        .i_rd_data       (rd_data[i]),
        .i_rd_nullify    (rd_nullify[i]),
        .o_done_valid    (done_valid[i]),
        .o_done_ptr      (done_ptr[i]),
        .o_cell_valid    (rp_valid[i]),
        .o_cell          (rp_cell[i]),
        .i_cell_rsp_valid(rp_rsp_valid[i]),
        .i_cell_rsp_grant(rp_rsp_grant[i]),
        .i_lane_open     (rp_open[i]),
        .i_lane_crd      (rp_crd[i]),
        .i_start_stat    (start_stat),
        .o_loc_valid     (loc_valid[i]),
        .o_loc_data      (loc_data[i]),
        .o_loc_link_gen  (loc_link_gen[i]),
        .i_loc_ready     (loc_ready[i]),
        .o_rel_valid     (rel_valid[i]),
        .o_rel           (rel[i])
    );
  end

  bpsw_leaf #(
      .LEAF_ID       (LEAF_ID),
      .PORTS_PER_LEAF(PPL),
      .NUM_PLANES    (NPL)
  ) dut_leaf (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rp_valid     (rp_valid),
      .i_rp_cell      (rp_cell),
      .o_rp_rsp_valid (rp_rsp_valid),
      .o_rp_rsp_grant (rp_rsp_grant),
      .o_rp_open      (rp_open),
      .o_rp_crd       (rp_crd),
      .o_start        (start_stat),
      .o_loc_ack_valid(loc_ack_valid),
      .o_loc_ack      (loc_ack),
      .o_tx_crd_avail (tx_crd_avail),
      .o_up_crd_avail (up_crd_avail),
      .o_up_valid     (up_valid),
      .o_up_cell      (up_cell),
      .i_up_crd       (up_crd),
      .i_dn_valid     (dn_valid),
      .i_dn_cell      (dn_cell),
      .o_dn_crd       (dn_crd),
      .o_tx_valid     (tx_valid),
      .o_tx_cell      (tx_cell),
      .i_tx_crd       (tx_crd)
  );

  // Don't-care fields of the hand-over and walk inputs while their valid is
  // low, from generators of their own so that the stimulus stays the same
  logic [63:0] junk_state[2];
  rdp_pkt_t [1:0][PPL-1:0] start_junk;
  logic [1:0][PPL-1:0][DESC_IDX_W-1:0] desc_junk;
  logic [1:0][PPL-1:0][63:0] walk_junk;
  bit junk_on = 1'b0;

  function automatic logic [63:0] junk_next(int copy);
    logic [63:0] x;
    x = junk_state[copy];
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    junk_state[copy] = x;
    return x;
  endfunction

  task automatic draw_junk();
    for (int copy = 0; copy < 2; copy++) begin
      for (int i = 0; i < PPL; i++) begin
        logic [$bits(rdp_pkt_t)-1:0] bits;
        for (int b = 0; b < $bits(rdp_pkt_t); b += 64) bits[b+:64] = junk_next(copy);
        start_junk[copy][i] = bits;
        desc_junk[copy][i] = DESC_IDX_W'(junk_next(copy));
        walk_junk[copy][i] = junk_next(copy);
      end
    end
  endtask

  // Inputs of each copy: the bench's fields while valid, else the copy's own junk
  rdp_pkt_t [1:0][PPL-1:0] start_in;
  logic [1:0][PPL-1:0][DESC_IDX_W-1:0] start_desc_in;
  buf_ptr_t [1:0][PPL-1:0] walk_head_in;
  logic [1:0][PPL-1:0][CELL_CNT_W-1:0] walk_cells_in;
  logic [1:0][PPL-1:0] walk_cfg_in;
  rel_t [1:0][PPL-1:0] walk_rel_in;
  logic [1:0][PPL-1:0][LINK_GEN_W-1:0] walk_link_gen_in;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      for (int i = 0; i < PPL; i++) begin
        bit junk;
        logic [63:0] w;
        junk = junk_on && !start_valid[i];
        start_in[copy][i] = junk ? start_junk[copy][i] : start[i];
        start_desc_in[copy][i] = junk ? desc_junk[copy][i] : start_desc[i];
        junk = junk_on && !walk_valid[i];
        w = walk_junk[copy][i];
        walk_head_in[copy][i] = junk ? buf_ptr_t'(w) : walk_head[i];
        walk_cells_in[copy][i] = junk ? CELL_CNT_W'(w >> 16) : walk_cells[i];
        walk_cfg_in[copy][i] = junk ? w[31] : walk_cfg[i];
        walk_rel_in[copy][i] = junk ? rel_t'(w >> 32) : walk_rel[i];
        walk_link_gen_in[copy][i] = junk ? LINK_GEN_W'(w >> 56) : walk_link_gen[i];
      end
    end
  end

  if (TWIN) begin : g_twin
    logic [PPL-1:0][NUM_IVCS-1:0][RDP_ROOM_W-1:0] ivc_room;
    logic [PPL-1:0] walk_idle;
    logic [PPL-1:0] walk_cfg_ok;
    logic [PPL-1:0] bcast_idle;
    logic [PPL-1:0] loc_valid;
    logic [PPL-1:0][CELL_W-1:0] loc_data;
    logic [PPL-1:0][LINK_GEN_W-1:0] loc_link_gen;
    logic [PPL-1:0] rel_valid;
    rel_t [PPL-1:0] rel;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PPL-1:0][DESC_IDX_W-1:0] desc_idx;
    logic [PPL-1:0][DESC_IDX_W-1:0] show_desc;
    logic [PPL-1:0][DESC_IDX_W-1:0] rsp_desc;
    fab_start_t [NUM_TGT-1:0][NUM_IVCS-1:0] start_stat;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PPL-1:0] free_valid;
    logic [PPL-1:0][DESC_IDX_W-1:0] free_desc;
    logic [PPL-1:0] bcast_free_valid;
    logic [PPL-1:0][DESC_IDX_W-1:0] bcast_free_desc;
    logic [PPL-1:0] rd_valid;
    buf_ptr_t [PPL-1:0] rd_ptr;
    logic [PPL-1:0] rd_skip;
    logic [PPL-1:0] done_valid;
    buf_ptr_t [PPL-1:0] done_ptr;
    logic [PPL-1:0] rp_valid;
    cell_t [PPL-1:0] rp_cell;
    logic [PPL-1:0] rp_rsp_valid;
    logic [PPL-1:0] rp_rsp_grant;
    logic [PPL-1:0][NUM_IVCS-1:0] rp_open;
    logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] rp_crd;
    logic [PPL-1:0] loc_ack_valid;
    ack_t [PPL-1:0] loc_ack;
    logic [PPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] tx_crd_avail;
    logic [NPL-1:0][NUM_IVCS-1:0][FAB_CRD_W-1:0] up_crd_avail;
    logic [NPL-1:0] up_valid;
    cell_t [NPL-1:0] up_cell;
    logic [NPL-1:0][NUM_IVCS-1:0] dn_crd;
    logic [PPL-1:0][TX_LANES-1:0] tx_valid;
    cell_t [PPL-1:0][TX_LANES-1:0] tx_cell;

    for (genvar i = 0; i < PPL; i++) begin : g_rdp
      bpsw_ordq_rdp #(
          .PORT_ID       (LEAF_ID * PPL + i),
          .PORTS_PER_LEAF(PPL),
          .NUM_PLANES    (NPL)
      ) twin_rdp (
          .i_clk             (clk),
          .i_rst_n           (rst_n),
          .i_start_valid     (start_valid[i]),
          .i_start           (start_in[1][i]),
          .i_start_desc      (start_desc_in[1][i]),
          .o_ivc_room        (ivc_room[i]),
          .o_desc_idx        (desc_idx[i]),
          .i_desc_head       (desc_head[i]),
          .i_desc_cells      (desc_cells[i]),
          .o_show_desc       (show_desc[i]),
          .i_show_cfg_t0     (show_cfg_t0[i]),
          .i_show_inj        (show_inj[i]),
          .i_show_link_gen   (show_link_gen[i]),
          .o_rsp_desc        (rsp_desc[i]),
          .i_rsp_vc          (rsp_vc[i]),
          .i_rsp_inj         (rsp_inj[i]),
          .o_free_valid      (free_valid[i]),
          .o_free_desc       (free_desc[i]),
          .o_bcast_free_valid(bcast_free_valid[i]),
          .o_bcast_free_desc (bcast_free_desc[i]),
          .i_walk_valid      (walk_valid[i]),
          .i_walk_head       (walk_head_in[1][i]),
          .i_walk_cells      (walk_cells_in[1][i]),
          .i_walk_cfg        (walk_cfg_in[1][i]),
          .i_walk_rel        (walk_rel_in[1][i]),
          .i_walk_link_gen   (walk_link_gen_in[1][i]),
          .o_walk_idle       (walk_idle[i]),
          .o_walk_cfg_ok     (walk_cfg_ok[i]),
          .o_bcast_idle      (bcast_idle[i]),
          .o_rd_valid        (rd_valid[i]),
          .o_rd_ptr          (rd_ptr[i]),
          .o_rd_skip         (rd_skip[i]),
          .i_rd_ready        (tb_rdp.rd_ready[i]),
          .i_rd_link         (rd_link[i]),
          .i_rd_rsp_valid    (rd_rsp_valid[i]),
          .i_rd_data         (rd_data[i]),
          .i_rd_nullify      (rd_nullify[i]),
          .o_done_valid      (done_valid[i]),
          .o_done_ptr        (done_ptr[i]),
          .o_cell_valid      (rp_valid[i]),
          .o_cell            (rp_cell[i]),
          .i_cell_rsp_valid  (rp_rsp_valid[i]),
          .i_cell_rsp_grant  (rp_rsp_grant[i]),
          .i_lane_open       (rp_open[i]),
          .i_lane_crd        (rp_crd[i]),
          .i_start_stat      (start_stat),
          .o_loc_valid       (loc_valid[i]),
          .o_loc_data        (loc_data[i]),
          .o_loc_link_gen    (loc_link_gen[i]),
          .i_loc_ready       (loc_ready[i]),
          .o_rel_valid       (rel_valid[i]),
          .o_rel             (rel[i])
      );
    end

    bpsw_leaf #(
        .LEAF_ID       (LEAF_ID),
        .PORTS_PER_LEAF(PPL),
        .NUM_PLANES    (NPL)
    ) twin_leaf (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_rp_valid     (rp_valid),
        .i_rp_cell      (rp_cell),
        .o_rp_rsp_valid (rp_rsp_valid),
        .o_rp_rsp_grant (rp_rsp_grant),
        .o_rp_open      (rp_open),
        .o_rp_crd       (rp_crd),
        .o_start        (start_stat),
        .o_loc_ack_valid(loc_ack_valid),
        .o_loc_ack      (loc_ack),
        .o_tx_crd_avail (tx_crd_avail),
        .o_up_crd_avail (up_crd_avail),
        .o_up_valid     (up_valid),
        .o_up_cell      (up_cell),
        .i_up_crd       (up_crd),
        .i_dn_valid     (dn_valid),
        .i_dn_cell      (dn_cell),
        .o_dn_crd       (dn_crd),
        .o_tx_valid     (tx_valid),
        .o_tx_cell      (tx_cell),
        .i_tx_crd       (tx_crd)
    );

    // Compare every output of the two copies, payloads only while valid
    function automatic bit differ(logic [PPL-1:0] valid_a, logic [PPL-1:0] valid_b, int i,
                                  logic [CELL_W+63:0] data_a, logic [CELL_W+63:0] data_b);
      return valid_a[i] !== valid_b[i] || (valid_a[i] && data_a !== data_b);
    endfunction

    int twin_cycles = 0;

    always @(posedge clk) begin
      if (rst_n) begin
        string what;
        what = "";
        for (int i = 0; i < PPL; i++) begin
          if (differ(tb_rdp.rd_valid, rd_valid, i, {tb_rdp.rd_skip[i], tb_rdp.rd_ptr[i]},
                     {rd_skip[i], rd_ptr[i]}))
            what = $sformatf("read request of port %0d", i);
          if (differ(tb_rdp.done_valid, done_valid, i, tb_rdp.done_ptr[i], done_ptr[i]))
            what = $sformatf("done report of port %0d", i);
          if (differ(tb_rdp.rp_valid, rp_valid, i, tb_rdp.rp_cell[i], rp_cell[i]))
            what = $sformatf("cell of read port %0d", i);
          if (differ(tb_rdp.loc_valid, loc_valid, i, {tb_rdp.loc_link_gen[i], tb_rdp.loc_data[i]},
                     {loc_link_gen[i], loc_data[i]}))
            what = $sformatf("local cell of port %0d", i);
          if (differ(tb_rdp.rel_valid, rel_valid, i, tb_rdp.rel[i], rel[i]))
            what = $sformatf("release of port %0d", i);
          if (differ(tb_rdp.free_valid, free_valid, i, tb_rdp.free_desc[i], free_desc[i]))
            what = $sformatf("descriptor free of port %0d", i);
          if (differ(tb_rdp.bcast_free_valid, bcast_free_valid, i, tb_rdp.bcast_free_desc[i],
                     bcast_free_desc[i]))
            what = $sformatf("broadcast free of port %0d", i);
          if (differ(tb_rdp.loc_ack_valid, loc_ack_valid, i, tb_rdp.loc_ack[i], loc_ack[i]))
            what = $sformatf("local ack of port %0d", i);
          if (differ(tb_rdp.rp_rsp_valid, rp_rsp_valid, i, tb_rdp.rp_rsp_grant[i], rp_rsp_grant[i]))
            what = $sformatf("leaf answer to port %0d", i);
          if (tb_rdp.ivc_room[i] !== ivc_room[i] || tb_rdp.walk_idle[i] !== walk_idle[i]
              || tb_rdp.walk_cfg_ok[i] !== walk_cfg_ok[i] || tb_rdp.bcast_idle[i] !== bcast_idle[i])
            what = $sformatf("room or idle flags of port %0d", i);
          if (tb_rdp.rp_open[i] !== rp_open[i] || tb_rdp.rp_crd[i] !== rp_crd[i]
              || tb_rdp.tx_crd_avail[i] !== tx_crd_avail[i])
            what = $sformatf("lane state of port %0d", i);
          for (int l = 0; l < TX_LANES; l++) begin
            if (tb_rdp.tx_valid[i][l] !== tx_valid[i][l]
                || (tx_valid[i][l] && tb_rdp.tx_cell[i][l] !== tx_cell[i][l]))
              what = $sformatf("tx lane %0d of port %0d", l, i);
          end
        end
        for (int k = 0; k < NPL; k++) begin
          if (tb_rdp.up_valid[k] !== up_valid[k] || (up_valid[k] && tb_rdp.up_cell[k] !== up_cell[k])
              || tb_rdp.up_crd_avail[k] !== up_crd_avail[k] || tb_rdp.dn_crd[k] !== dn_crd[k])
            what = $sformatf("uplink %0d", k);
        end
        // Once the copies part, the second no longer gets the answers it asked for
        if (what != "") $fatal(1, "cycle %0d: copies differ at the %s", cycle, what);
        twin_cycles++;
      end
    end

    final $display("copies agreed on %0d cycles out of reset", twin_cycles);
  end

  // Options
  string mode = "random";
  int seed = 1;
  int gen_cycles = 20000;
  int load = 30;
  int conflict_pct = 5;
  int write_pct = 90;
  int reset_at = -1;
  int cycle = 0;
  bit gen_on = 1'b1;
  bit drain = 1'b0;
  bit loc_hold = 1'b0;

  // Results
  int passed = 0;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Buffer model, one group per read port
  typedef enum int {
    CELL_FREE,
    CELL_LIVE,
    CELL_DONE
  } cell_state_e;

  logic [CELL_W-1:0] mem_data[PPL][GROUP_UNITS][2];
  bit mem_written[PPL][GROUP_UNITS][2];
  cell_state_e mem_state[PPL][GROUP_UNITS][2];
  bit mem_bcast[PPL][GROUP_UNITS][2];
  int unsigned mem_owner[PPL][GROUP_UNITS][2];
  logic [UNIT_W-1:0] mem_link[PPL][GROUP_UNITS];
  bit mem_nullify[PPL][GROUP_UNITS];
  int free_units[PPL][$];
  bit half_valid[PPL];
  int half_unit[PPL];

  // Pipelines of the buffer read port
  bit link_due[PPL];
  logic [UNIT_W-1:0] link_val[PPL];
  bit rsp_due1[PPL];
  bit rsp_due2[PPL];
  buf_ptr_t rsp_ptr1[PPL];
  buf_ptr_t rsp_ptr2[PPL];
  int done_count = 0;
  int reads = 0;
  int bank_refusals = 0;
  int unwritten_refusals = 0;

  // Packets
  typedef struct {
    int port;
    int cells;
    ivc_t ivc;
    int out;
    int dst;
    int plane;
    buf_ptr_t head;
    buf_ptr_t ptrs[$];
    bit bcast;
    int copies;
    int copies_done;
    bit nullify;
    int dw;
    rel_t rel;
    int desc;
    int kind;  // 0 forward, 1 discard, 2 configuration, 3 broadcast
    cell_sb_t sb;
    int written;
    int start_cycle;
    int end_cycle;
  } pkt_t;

  pkt_t pkts[int unsigned];

  // Descriptor store of each ordering side, read by the read port. A freed
  // descriptor reads as garbage, so a read after the free shows in the data.
  int unsigned desc_owner[PPL][PORT_DESCS];
  buf_ptr_t desc_head_m[PPL][PORT_DESCS];
  logic [CELL_CNT_W-1:0] desc_cells_m[PPL][PORT_DESCS];
  logic desc_cfg_t0_m[PPL][PORT_DESCS];
  logic desc_vc_m[PPL][PORT_DESCS];
  logic desc_inj_m[PPL][PORT_DESCS];
  logic [LINK_GEN_W-1:0] desc_link_gen_m[PPL][PORT_DESCS];
  int descs_freed = 0;

  always_comb begin
    for (int i = 0; i < PPL; i++) begin
      desc_head[i]  = desc_head_m[i][int'(desc_idx[i])];
      desc_cells[i] = desc_cells_m[i][int'(desc_idx[i])];
      show_cfg_t0[i] = desc_cfg_t0_m[i][int'(show_desc[i])];
      show_inj[i] = desc_inj_m[i][int'(show_desc[i])];
      show_link_gen[i] = desc_link_gen_m[i][int'(show_desc[i])];
      rsp_vc[i] = desc_vc_m[i][int'(rsp_desc[i])];
      rsp_inj[i] = desc_inj_m[i][int'(rsp_desc[i])];
    end
  end

  // Take a free descriptor for a packet, or -1 when none is free
  function automatic int alloc_desc(int port, int unsigned id);
    int free[$];
    int d;
    for (int k = 0; k < PORT_DESCS; k++) if (desc_owner[port][k] == 0) free.push_back(k);
    if (free.size() == 0) return -1;
    d = free[$urandom_range(free.size() - 1)];
    desc_owner[port][d] = id;
    desc_head_m[port][d] = pkts[id].head;
    desc_cells_m[port][d] = CELL_CNT_W'(pkts[id].cells);
    desc_cfg_t0_m[port][d] = pkts[id].sb.cfg_t0;
    desc_vc_m[port][d] = pkts[id].rel.vc;
    desc_inj_m[port][d] = pkts[id].rel.inj;
    desc_link_gen_m[port][d] = pkts[id].sb.link_gen;
    return d;
  endfunction

  function automatic void release_desc(int port, int d);
    desc_owner[port][d] = 0;
    desc_head_m[port][d] = buf_ptr_t'($urandom);
    desc_cells_m[port][d] = CELL_CNT_W'($urandom);
    desc_cfg_t0_m[port][d] = 1'($urandom);
    desc_vc_m[port][d] = 1'($urandom);
    desc_inj_m[port][d] = 1'($urandom);
    desc_link_gen_m[port][d] = LINK_GEN_W'($urandom);
  endfunction

  function automatic void clear_descs();
    for (int i = 0; i < PPL; i++)
      for (int d = 0; d < PORT_DESCS; d++) release_desc(i, d);
  endfunction

  function automatic int descs_held();
    int n = 0;
    for (int i = 0; i < PPL; i++)
      for (int d = 0; d < PORT_DESCS; d++) if (desc_owner[i][d] != 0) n++;
    return n;
  endfunction
  int unsigned next_id = 1;
  int unsigned write_q[PPL][$];
  int unsigned hand_q[PPL][$];
  int hand_copy[PPL][$];
  int unsigned walk_q[PPL][$];
  int unsigned order_q[PPL][NUM_IVCS][$];
  int passed_count[int unsigned];
  int max_passed = 0;
  int passes = 0;

  // Lookahead cases: a held head and the packet behind it
  int unsigned pass_head = 0;
  int unsigned pass_later = 0;
  int unsigned named_head = 0;
  int unsigned named_later = 0;
  bit named_seen = 1'b0;
  int named_cases = 0;
  int named_jitter = 0;

  // Stall cases: a head stalled behind another input's packet, a packet to
  // another egress port behind it, and one to the head's egress port last
  int unsigned stall_blocker = 0;
  int unsigned stall_head = 0;
  int unsigned stall_later = 0;
  int unsigned stall_same = 0;
  bit stall_round_reset = 1'b0;
  int stall_rounds = 0;

  int rel_expect[int];
  int generated = 0;
  int retired = 0;
  int delivered = 0;
  bit bcast_busy = 1'b0;
  bit [PPL-1:0] bcast_idle_was = '1;
  int bcast_started = 0;
  int bcast_back_to_back = 0;
  int unsigned cfg_expect[$];

  // Output assembly
  int unsigned asm_id[NUM_OUT][NUM_IVCS];
  int asm_idx[NUM_OUT][NUM_IVCS];
  bit asm_open[NUM_OUT][NUM_IVCS];

  // Receivers: tx lanes and spine inputs
  int rx_occ[NUM_OUT][NUM_IVCS];
  int rx_q[NUM_OUT][$];
  int rx_q_v[NUM_OUT][$];
  int rx_q_t[NUM_OUT][$];
  bit crd_pulse[NUM_OUT][NUM_IVCS][RING];
  int tx_out[NUM_LANES];
  bit frozen_ivc[NUM_OUT][NUM_IVCS];
  int rx_hold[NUM_OUT];
  int rx_rate[NUM_OUT];
  int tx_lat = 3;

  // Local acks seen and expected, by ack fields
  int ack_seen[int];
  int ack_want[int];

  // Measurements
  int win_start = -1;
  int win_end = -1;
  int win_cells[PPL][NUM_IVCS];
  int refusals[PPL];
  int grants[PPL];

  function automatic int rel_key(rel_t r);
    return int'(r);
  endfunction

  function automatic ivc_t ivc_of(int v);
    return ivc_t'({1'(v / NUM_CLASSES), 2'(v % NUM_CLASSES)});
  endfunction

  // Header DW0 of a TLP of n cells with data, and its last cell's DW count
  function automatic logic [31:0] header_dw0(int n, output int dw);
    int len;
    tlp_dw0_t d;
    d = '0;
    if (n == 1 && $urandom_range(1) == 0) begin
      d.fmt = FMT_4DW;
      dw = 4;
      return 32'(d);
    end
    len = 8 * n - 4 - $urandom_range(7);
    if (len < 1) len = 1;
    d.fmt = FMT_4DW_DATA;
    d.length = 10'(len);
    dw = ((4 + len - 1) % 8) + 1;
    return 32'(d);
  endfunction

  // Allocate and describe a packet, and queue it for the writer
  function automatic int unsigned new_packet(int port, int cells, int v, int out, int kind);
    pkt_t p;
    int unsigned id;
    int need;
    buf_ptr_t ptr;
    logic [31:0] dw0;
    int dw;
    need = cells - (half_valid[port] ? 1 : 0);
    need = (need + 1) / 2;
    if (need > free_units[port].size()) return 0;
    id = next_id++;
    p.port = port;
    p.cells = cells;
    p.ivc = ivc_of(v);
    p.out = out;
    p.plane = (out >= PPL) ? out - PPL : $urandom_range(NPL - 1);
    p.dst = (out < PPL) ? LEAF_ID * PPL + out
        : ((LEAF_ID + 1 + $urandom_range(NUM_LEAVES - 2)) % NUM_LEAVES) * PPL + $urandom_range(PPL - 1);
    p.bcast = (kind == 3);
    p.copies = 0;
    p.copies_done = 0;
    p.desc = -1;
    p.kind = kind;
    // Single-cell TLPs are checked in full before they are queued, so they never nullify
    p.nullify = (cells > 1) && ($urandom_range(15) == 0);
    p.written = 0;
    p.start_cycle = -1;
    p.end_cycle = -1;
    p.sb = cell_sb_t'(mix32(id * 5 + 1));
    p.sb.dst_port = PORT_W'(p.dst);
    p.sb.src_port = PORT_W'(LEAF_ID * PPL + port);
    p.sb.plane = PLANE_W'(p.plane);
    p.sb.ack_req = $urandom_range(1);
    p.sb.inj = $urandom_range(1);
    p.sb.link_gen = LINK_GEN_W'($urandom_range((1 << LINK_GEN_W) - 1));
    p.rel.vc = p.ivc.vc;
    p.rel.cls = p.ivc.cls;
    p.rel.cells = CELL_CNT_W'(cells);
    p.rel.inj = p.sb.inj;

    // Take units, filling the spare cell of the previous packet first
    p.ptrs = {};
    for (int k = 0; k < cells; k++) begin
      if (half_valid[port]) begin
        ptr = '{unit: UNIT_W'(half_unit[port]), cell_idx: 1'b1};
        half_valid[port] = 1'b0;
      end else begin
        int u;
        u = free_units[port].pop_front();
        if (p.ptrs.size() != 0) mem_link[port][p.ptrs[$].unit] = UNIT_W'(u);
        ptr = '{unit: UNIT_W'(u), cell_idx: 1'b0};
        mem_nullify[port][u] = 1'b0;
        half_valid[port] = 1'b1;
        half_unit[port] = u;
      end
      if (p.ptrs.size() != 0 && ptr.cell_idx == 1'b1 && p.ptrs[$].cell_idx == 1'b1) begin
        fail("buffer model ordering");
      end
      p.ptrs.push_back(ptr);
      if (mem_state[port][ptr.unit][ptr.cell_idx] != CELL_FREE) fail("buffer model reuse");
      mem_state[port][ptr.unit][ptr.cell_idx] = CELL_LIVE;
      mem_written[port][ptr.unit][ptr.cell_idx] = 1'b0;
      mem_bcast[port][ptr.unit][ptr.cell_idx] = p.bcast;
      mem_owner[port][ptr.unit][ptr.cell_idx] = id;
    end
    if (p.ptrs[$].cell_idx == 1'b1) half_valid[port] = 1'b0;
    p.head = p.ptrs[0];

    // Fill the cells; the packet id and cell index ride in words 1 and 2
    dw0 = header_dw0(cells, dw);
    p.dw = dw;
    for (int k = 0; k < cells; k++) begin
      logic [CELL_W-1:0] d;
      for (int w = 0; w < CELL_DWS; w++) d[32*w+:32] = mix32(id * 977 + k * 31 + w);
      if (k == 0) d[31:0] = dw0;
      d[63:32] = id;
      d[95:64] = k;
      mem_data[port][p.ptrs[k].unit][p.ptrs[k].cell_idx] = d;
    end
    if (p.nullify) mem_nullify[port][p.ptrs[$].unit] = 1'b1;
    pkts[id] = p;
    write_q[port].push_back(id);
    generated++;
    return id;
  endfunction

  // Expected cell on a leaf output
  function automatic cell_t expect_cell(int unsigned id, int k);
    pkt_t p;
    cell_t c;
    p = pkts[id];
    c.sop = (k == 0);
    c.eop = (k == p.cells - 1);
    c.ivc = p.ivc;
    c.dw_cnt = c.eop ? DW_CNT_W'(p.dw) : DW_CNT_W'(8);
    c.nullify = c.eop && p.nullify;
    c.sb = p.sb;
    c.data = mem_data[p.port][p.ptrs[k].unit][p.ptrs[k].cell_idx];
    return c;
  endfunction

  // Hand a packet to the read port as one rdp_pkt_t
  function automatic rdp_pkt_t hand(int unsigned id, int out, bit last);
    rdp_pkt_t r;
    pkt_t p;
    p = pkts[id];
    r = '0;
    r.head = p.head;
    r.cells = CELL_CNT_W'(p.cells);
    r.ivc = p.ivc;
    r.out = LEAF_OUT_W'(out);
    r.dst_port = p.sb.dst_port;
    r.plane = p.sb.plane;
    r.cfg_t0 = p.sb.cfg_t0;
    r.ack_req = p.sb.ack_req;
    r.tag = p.sb.tag;
    r.bcast = p.bcast;
    r.bcast_last = last;
    r.rel = p.rel;
    r.link_gen = p.sb.link_gen;
    return r;
  endfunction

  // Buffer read port model: answers, links and done reports of this cycle
  task automatic buffer_outputs();
    for (int i = 0; i < PPL; i++) begin
      rd_link[i] = link_due[i] ? link_val[i] : UNIT_W'($urandom);
      rd_rsp_valid[i] = rsp_due2[i];
      rd_data[i] = CELL_W'({8{$urandom}});
      rd_nullify[i] = $urandom_range(1);
      if (rsp_due2[i]) begin
        rd_data[i] = mem_data[i][rsp_ptr2[i].unit][rsp_ptr2[i].cell_idx];
        rd_nullify[i] = mem_nullify[i][rsp_ptr2[i].unit];
        if (mem_state[i][rsp_ptr2[i].unit][rsp_ptr2[i].cell_idx] != CELL_LIVE) begin
          fail($sformatf("port %0d: data of cell %0h answered after it was freed", i, rsp_ptr2[i]));
        end
      end
    end
  endtask

  // Take the done reports of this cycle
  task automatic buffer_done();
    for (int i = 0; i < PPL; i++) begin
      if (done_valid[i]) begin
        buf_ptr_t d;
        int unsigned owner;
        d = done_ptr[i];
        done_count++;
        owner = mem_owner[i][d.unit][d.cell_idx];
        if (mem_state[i][d.unit][d.cell_idx] != CELL_LIVE) begin
          fail($sformatf("port %0d: done for cell %0h that is not live", i, d));
        end else if (pkts.exists(owner) && pkts[owner].bcast
                     && pkts[owner].copies_done != pkts[owner].copies) begin
          fail($sformatf("port %0d: broadcast cell %0h done with %0d of %0d copies delivered", i,
                         d, pkts[owner].copies_done, pkts[owner].copies));
        end
        mem_state[i][d.unit][d.cell_idx] = CELL_DONE;
        if (mem_state[i][d.unit][0] == CELL_DONE && mem_state[i][d.unit][1] == CELL_DONE) begin
          mem_state[i][d.unit][0] = CELL_FREE;
          mem_state[i][d.unit][1] = CELL_FREE;
          free_units[i].push_back(int'(d.unit));
        end
      end
    end
  endtask

  // Record the reads accepted in this cycle
  task automatic buffer_accept();
    for (int i = 0; i < PPL; i++) begin
      rsp_due2[i] = rsp_due1[i];
      rsp_ptr2[i] = rsp_ptr1[i];
      rsp_due1[i] = 1'b0;
      link_due[i] = 1'b0;
      if (rd_valid[i] && rd_ready[i]) begin
        reads++;
        link_due[i] = 1'b1;
        link_val[i] = mem_link[i][rd_ptr[i].unit];
        if (mem_state[i][rd_ptr[i].unit][rd_ptr[i].cell_idx] != CELL_LIVE) begin
          fail($sformatf("port %0d: read of cell %0h that is not live", i, rd_ptr[i]));
        end
        if (!rd_skip[i]) begin
          rsp_due1[i] = 1'b1;
          rsp_ptr1[i] = rd_ptr[i];
        end
      end
    end
  endtask

  // Decide readiness for the reads offered in this cycle
  task automatic buffer_ready();
    for (int i = 0; i < PPL; i++) begin
      rd_ready[i] = 1'b0;
      if (rd_valid[i]) begin
        if (!mem_written[i][rd_ptr[i].unit][rd_ptr[i].cell_idx]) begin
          unwritten_refusals++;
        end else if (!rd_skip[i] && $urandom_range(99) < conflict_pct) begin
          bank_refusals++;
        end else begin
          rd_ready[i] = 1'b1;
        end
      end
    end
  endtask

  // Writers: one cell a cycle per port, in arrival order
  task automatic writers();
    for (int i = 0; i < PPL; i++) begin
      if (write_q[i].size() != 0 && (drain || mode != "random" || $urandom_range(99) < write_pct)) begin
        int unsigned id;
        buf_ptr_t ptr;
        id = write_q[i][0];
        ptr = pkts[id].ptrs[pkts[id].written];
        mem_written[i][ptr.unit][ptr.cell_idx] = 1'b1;
        pkts[id].written++;
        if (pkts[id].written == 1) begin
          if (pkts[id].kind == 1 || pkts[id].kind == 2) begin
            // Discards and configuration requests are walked once written in full
          end else begin
            hand_q[i].push_back(id);
          end
        end
        if (pkts[id].written == pkts[id].cells) begin
          void'(write_q[i].pop_front());
          if (pkts[id].kind == 1 || pkts[id].kind == 2) walk_q[i].push_back(id);
        end
      end
    end
  endtask

  // Find a broadcast whose copies are partly handed over
  function automatic bit bcast_handing(int port);
    foreach (hand_q[port][k]) begin
      if (pkts[hand_q[port][k]].bcast && pkts[hand_q[port][k]].copies != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ordering side: hand packets over while the read port has room
  task automatic ordering_side();
    for (int i = 0; i < PPL; i++) begin
      start_valid[i] = 1'b0;
      start[i] = '0;
      start_desc[i] = '0;
      walk_valid[i] = 1'b0;
      walk_head[i] = '0;
      walk_cells[i] = '0;
      walk_cfg[i] = 1'b0;
      walk_rel[i] = '0;
      walk_link_gen[i] = '0;
      loc_ready[i] = (drain || ($urandom_range(99) < 60)) && !(i == 0 && loc_hold);
      for (int n = 0; n < hand_q[i].size(); n++) begin
        int unsigned id;
        int v;
        bit earlier;
        id = hand_q[i][n];
        v = int'(ivc_index(pkts[id].ivc));
        earlier = 1'b0;
        for (int m = 0; m < n; m++) if (int'(ivc_index(pkts[hand_q[i][m]].ivc)) == v) earlier = 1'b1;
        // Start a broadcast only when the read port is idle and no other one is half handed over
        if (pkts[id].bcast && pkts[id].copies == 0 && !(bcast_idle[i] && !bcast_handing(i))) earlier = 1'b1;
        if (!earlier && ivc_room[i][v] != '0 && pkts[id].desc < 0) pkts[id].desc = alloc_desc(i, id);
        if (!earlier && ivc_room[i][v] != '0 && pkts[id].desc >= 0) begin
          start_valid[i] = 1'b1;
          start_desc[i] = DESC_IDX_W'(pkts[id].desc);
          if (pkts[id].bcast) begin
            int copy;
            copy = pkts[id].copies;
            if (copy == 0) begin
              bcast_started++;
              if (!bcast_idle_was[i]) bcast_back_to_back++;
            end
            pkts[id].copies++;
            start[i] = hand(id, copy, pkts[id].copies == PPL);
            start[i].dst_port = PORT_W'(LEAF_ID * PPL + copy);
            order_q[i][v].push_back(id * 64 + copy);
            if (pkts[id].copies == PPL) hand_q[i].delete(n);
          end else begin
            start[i] = hand(id, pkts[id].out, 1'b0);
            order_q[i][v].push_back(id * 64 + pkts[id].out);
            hand_q[i].delete(n);
          end
          break;
        end
      end
      bcast_idle_was[i] = bcast_idle[i];

      // Take the oldest discard, or the oldest walk when a configuration cell may follow
      if (walk_q[i].size() != 0 && walk_idle[i] && (drain || $urandom_range(3) == 0)) begin
        int pos;
        pos = -1;
        foreach (walk_q[i][n]) begin
          if (pos < 0 && (pkts[walk_q[i][n]].kind != 2 || walk_cfg_ok[i])) pos = n;
        end
        if (pos >= 0) begin
          int unsigned id;
          id = walk_q[i][pos];
          walk_q[i].delete(pos);
          walk_valid[i] = 1'b1;
          walk_head[i] = pkts[id].head;
          walk_cells[i] = CELL_CNT_W'(pkts[id].cells);
          walk_cfg[i] = (pkts[id].kind == 2);
          walk_rel[i] = pkts[id].rel;
          walk_link_gen[i] = pkts[id].sb.link_gen;
          if (pkts[id].kind == 2) cfg_expect.push_back(id);
          rel_expect[rel_key(pkts[id].rel)]++;
          retired++;
        end
      end
    end
  endtask

  // Egress port of a hand-over entry
  function automatic int key_port(int unsigned key);
    int unsigned id;
    id = key / 64;
    return pkts[id].bcast ? LEAF_ID * PPL + int'(key % 64) : pkts[id].dst;
  endfunction

  // A start may pass earlier packets of its internal VC only if they go to other
  // egress ports
  task automatic check_start_order(int src, int v, int unsigned key);
    int pos;
    pos = -1;
    foreach (order_q[src][v][n]) if (pos < 0 && order_q[src][v][n] == key) pos = n;
    if (pos < 0) begin
      fail($sformatf("packet %0d of port %0d VC %0d started but never handed over", key / 64, src, v));
      return;
    end
    for (int n = 0; n < pos; n++) begin
      int unsigned earlier;
      earlier = order_q[src][v][n];
      if (key_port(earlier) == key_port(key)) begin
        fail($sformatf("packet %0d of port %0d VC %0d passed packet %0d to the same egress port %0d",
                       key / 64, src, v, earlier / 64, key_port(key)));
      end
      if (passed_count.exists(earlier)) passed_count[earlier]++;
      else passed_count[earlier] = 1;
      if (passed_count[earlier] > max_passed) max_passed = passed_count[earlier];
    end
    if (pos != 0) passes++;
    order_q[src][v].delete(pos);
  endtask

  // Check one cell seen on a leaf output
  task automatic receive(int o, cell_t c);
    int v;
    int unsigned id;
    int k;
    int src;
    v = int'(ivc_index(c.ivc));
    id = c.data[63:32];
    k = c.data[95:64];
    if (!pkts.exists(id)) begin
      fail($sformatf("output %0d: unknown packet %0d", o, id));
      return;
    end
    src = pkts[id].port;
    if (c.sop) begin
      int key;
      int copy;
      if (asm_open[o][v]) fail($sformatf("output %0d VC %0d: start inside packet %0d", o, v, asm_id[o][v]));
      copy = pkts[id].bcast ? int'(c.sb.dst_port) % PPL : pkts[id].out;
      key = id * 64 + copy;
      check_start_order(src, v, key);
      if (pkts[id].start_cycle < 0) pkts[id].start_cycle = cycle;
      if (id == named_later && named_seen && pkts[named_head].start_cycle < 0) begin
        fail($sformatf("packet %0d opened while the lane of head %0d named port 0 next owner", id,
                       named_head));
      end
      if ((o < NUM_LANES) ? (o / TX_LANES != copy) : (o - NUM_LANES != pkts[id].plane || copy < PPL)) begin
        fail($sformatf("packet %0d on wrong output %0d", id, o));
      end
      if (o < NUM_LANES && c.sb.ack_req) begin
        ack_t a;
        a.src_port = c.sb.src_port;
        a.dst_port = c.sb.dst_port;
        a.vc = c.ivc.vc;
        a.cls = c.ivc.cls;
        a.plane = '0;
        a.tag = c.sb.tag;
        ack_want[int'(a)]++;
      end
      asm_open[o][v] = 1'b1;
      asm_id[o][v] = id;
      asm_idx[o][v] = 0;
    end else if (!asm_open[o][v] || asm_id[o][v] != id) begin
      fail($sformatf("output %0d VC %0d: cell of packet %0d inside %0d", o, v, id, asm_id[o][v]));
      return;
    end
    if (k != asm_idx[o][v]) begin
      fail($sformatf("packet %0d: cell %0d arrived as cell %0d", id, k, asm_idx[o][v]));
    end else begin
      cell_t e;
      e = expect_cell(id, k);
      if (pkts[id].bcast) e.sb.dst_port = c.sb.dst_port;
      if (c.sb.inj != e.sb.inj || c.sb.link_gen != e.sb.link_gen) begin
        fail($sformatf("packet %0d: cell %0d inj %0d link_gen %0d, granted with %0d and %0d", id, k,
                       c.sb.inj, c.sb.link_gen, e.sb.inj, e.sb.link_gen));
      end
      if (c != e) begin
        fail($sformatf("packet %0d: cell %0d corrupted: sop %0d/%0d eop %0d/%0d dw %0d/%0d null %0d/%0d sb %0h/%0h data %0d",
             id, k, c.sop, e.sop, c.eop, e.eop, c.dw_cnt, e.dw_cnt, c.nullify, e.nullify, c.sb, e.sb, c.data == e.data));
      end
      else passed++;
    end
    asm_idx[o][v]++;
    if (win_start >= 0 && cycle >= win_start && cycle < win_end) win_cells[src][v]++;
    if (c.eop) begin
      asm_open[o][v] = 1'b0;
      pkts[id].end_cycle = cycle;
      delivered++;
      if (pkts[id].bcast) begin
        pkts[id].copies_done++;
        if (pkts[id].copies_done == PPL) begin
          rel_expect[rel_key(pkts[id].rel)]++;
          retired++;
        end
      end else begin
        rel_expect[rel_key(pkts[id].rel)]++;
        retired++;
      end
    end
  endtask

  // Receivers: tx lanes return credit after a delay, spine inputs model a ten-cell buffer
  task automatic rx_arrive(int o, cell_t c);
    int v;
    v = int'(ivc_index(c.ivc));
    rx_occ[o][v]++;
    if (o < NUM_LANES) begin
      if (tx_out[o] == 0) fail($sformatf("tx lane %0d VC %0d cell without credit", o, v));
      tx_out[o]--;
    end else begin
      if (!(rx_occ[o][v] <= FAB_VC_MAX)) fail($sformatf("uplink %0d VC %0d over its cells", o, v));
      if (shared_used(rx_occ[o]) > FAB_BUF_CELLS - NUM_IVCS) fail($sformatf("uplink %0d shared overrun", o));
    end
    rx_q[o].push_back(id_of(c));
    rx_q_v[o].push_back(v);
    rx_q_t[o].push_back(cycle + ((o < NUM_LANES) ? tx_lat : 1));
  endtask

  function automatic int id_of(cell_t c);
    return int'(c.data[63:32]);
  endfunction

  task automatic rx_drain();
    for (int o = 0; o < NUM_OUT; o++) begin
      if (mode == "random" && !drain) begin
        if (rx_hold[o] > 0) rx_hold[o]--;
        else if ($urandom_range(2999) == 0) rx_hold[o] = 20 + $urandom_range(300);
      end else begin
        rx_hold[o] = 0;
      end
      if (rx_hold[o] > 0) continue;
      if (!drain && $urandom_range(99) >= rx_rate[o]) continue;
      for (int k = 0; k < rx_q[o].size(); k++) begin
        int v;
        v = rx_q_v[o][k];
        if (rx_q_t[o][k] > cycle) break;
        if (frozen_ivc[o][v] && !drain) continue;
        rx_q[o].delete(k);
        rx_q_v[o].delete(k);
        rx_q_t[o].delete(k);
        rx_occ[o][v]--;
        crd_pulse[o][v][(cycle+1)%RING] = 1'b1;
        break;
      end
    end
  endtask

  // Drive credit returns of this cycle
  task automatic drive_credit();
    tx_crd = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int v = 0; v < NUM_IVCS; v++) begin
        bit p;
        p = crd_pulse[o][v][cycle%RING];
        crd_pulse[o][v][cycle%RING] = 1'b0;
        if (o < NUM_LANES) begin
          // Tx lane credit is one count for every VC
          if (p) tx_crd[o/TX_LANES][o%TX_LANES] = 1'b1;
          if (p) tx_out[o]++;
        end else begin
          up_crd[o-NUM_LANES][v] = p;
        end
      end
    end
  endtask

  // Count leaf answers and check local acks
  task automatic watch_leaf();
    for (int i = 0; i < PPL; i++) begin
      if (rp_rsp_valid[i]) begin
        if (rp_rsp_grant[i]) grants[i]++;
        else refusals[i]++;
      end
      if (loc_ack_valid[i]) begin
        check(loc_ack[i].src_port == PORT_W'(LEAF_ID * PPL + i), "local ack from the wrong input");
        ack_seen[int'(loc_ack[i])]++;
      end
      if (free_valid[i]) begin
        int unsigned id;
        id = desc_owner[i][int'(free_desc[i])];
        check(id != 0 && !pkts[id].bcast,
              $sformatf("port %0d: descriptor %0d freed, which holds %s", i, free_desc[i],
                        id == 0 ? "nothing" : "a broadcast"));
        release_desc(i, int'(free_desc[i]));
        descs_freed++;
      end
      if (bcast_free_valid[i]) begin
        int unsigned id;
        id = desc_owner[i][int'(bcast_free_desc[i])];
        check(id != 0 && pkts[id].bcast && pkts[id].copies == PPL,
              $sformatf("port %0d: broadcast descriptor %0d freed before its last copy was handed over",
                        i, bcast_free_desc[i]));
        release_desc(i, int'(bcast_free_desc[i]));
        descs_freed++;
      end
      if (rel_valid[i]) begin
        int key;
        key = rel_key(rel[i]);
        if (!rel_expect.exists(key) || rel_expect[key] == 0) begin
          fail($sformatf("port %0d: release %0h not expected", i, key));
        end else begin
          rel_expect[key]--;
          passed++;
        end
      end
    end
  endtask

  // Check configuration cells handed over in this cycle
  task automatic watch_local();
    for (int i = 0; i < PPL; i++) begin
      if (loc_valid[i] && loc_ready[i]) begin
        if (cfg_expect.size() == 0) begin
          fail($sformatf("port %0d: configuration cell not expected", i));
        end else begin
          int unsigned id;
          pkt_t p;
          id = cfg_expect.pop_front();
          p = pkts[id];
          check(loc_data[i] == mem_data[p.port][p.head.unit][p.head.cell_idx],
                $sformatf("configuration request %0d delivered with the wrong cell", id));
          check(loc_link_gen[i] == p.sb.link_gen,
                $sformatf("configuration request %0d delivered with link_gen %0d, walked with %0d", id,
                          loc_link_gen[i], p.sb.link_gen));
        end
      end
    end
  endtask

  // Packet sources
  function automatic int random_cells(int v);
    if (v % NUM_CLASSES == int'(CLS_NP)) return 1 + $urandom_range(1);
    if ($urandom_range(3) == 0) return MAX_TLP_CELLS;
    return 1 + $urandom_range(MAX_TLP_CELLS - 1);
  endfunction

  task automatic generate_random();
    for (int i = 0; i < PPL; i++) begin
      if (write_q[i].size() < 2 && hand_q[i].size() < 4 && $urandom_range(99) < load) begin
        int v;
        int kind;
        int out;
        int r;
        v = $urandom_range(NUM_IVCS - 1);
        r = $urandom_range(99);
        kind = (r < 6) ? 1 : (r < 9 && i == 0) ? 2 : (r < 10 && i == 0 && !bcast_busy) ? 3 : 0;
        out = $urandom_range(NUM_TGT - 1);
        if (kind == 3) begin
          v = $urandom_range(1) * NUM_CLASSES;
          if (new_packet(i, 1 + $urandom_range(1), v, 0, 3) != 0) bcast_busy = 1'b1;
        end else begin
          void'(new_packet(i, (kind == 2) ? 1 : random_cells(v), v, out, kind));
        end
      end
    end
  endtask

  // Rate flow: one VC of read port 0 to uplink 0, back to back
  task automatic generate_rate();
    if (write_q[0].size() < 3 && hand_q[0].size() < 3) begin
      void'(new_packet(0, MAX_TLP_CELLS, 0, PPL, 0));
    end
  endtask

  // Stall flows: every VC of read port 0 to its own target; one VC's credit is frozen
  task automatic generate_stall();
    for (int v = 0; v < NUM_IVCS; v++) begin
      int queued;
      queued = 0;
      foreach (hand_q[0][k]) if (int'(ivc_index(pkts[hand_q[0][k]].ivc)) == v) queued++;
      foreach (write_q[0][k]) if (int'(ivc_index(pkts[write_q[0][k]].ivc)) == v) queued++;
      if (queued < 1) void'(new_packet(0, MAX_TLP_CELLS, v, stall_target(v), 0));
    end
  endtask

  function automatic int stall_target(int v);
    return (NPL >= NUM_IVCS) ? PPL + v : v % PPL;
  endfunction

  // Broadcast with one copy held, racing a discard walk and replays
  task automatic generate_race();
    if (cycle == 20) begin
      frozen_ivc[1*TX_LANES][NUM_CLASSES] = 1'b1;
      frozen_ivc[1*TX_LANES+1][NUM_CLASSES] = 1'b1;
    end
    if (cycle == 30) begin
      // Fill the VC1 P lanes of port 1 so its broadcast copy is refused
      for (int k = 1; k < 3; k++) void'(new_packet(k, MAX_TLP_CELLS, NUM_CLASSES, 1, 0));
    end
    if (cycle == 60) begin
      void'(new_packet(0, 2, NUM_CLASSES, 0, 3));
      bcast_busy = 1'b1;
    end
    if (cycle == 62) void'(new_packet(0, 5, 0, 2, 1));
    if (cycle == 64) void'(new_packet(0, 1, 0, 0, 2));
    if (cycle > 64 && cycle < 1500 && $urandom_range(99) < 30) begin
      int v;
      v = $urandom_range(NUM_IVCS - 1);
      if (hand_q[0].size() < 3) void'(new_packet(0, random_cells(v), v, $urandom_range(NUM_TGT - 1), 0));
    end
    if (cycle == 1500) begin
      check(bcast_busy, "broadcast freed while a copy was held");
      frozen_ivc[1*TX_LANES][NUM_CLASSES] = 1'b0;
      frozen_ivc[1*TX_LANES+1][NUM_CLASSES] = 1'b0;
    end
  endtask

  // Head to a port whose lanes other inputs hold, with a packet to another port behind it
  task automatic generate_pass();
    if (cycle == 20) begin
      frozen_ivc[1*TX_LANES][0]   = 1'b1;
      frozen_ivc[1*TX_LANES+1][0] = 1'b1;
    end
    if (cycle == 30) begin
      for (int k = 2; k < 4; k++) void'(new_packet(k, MAX_TLP_CELLS, 0, 1, 0));
    end
    if (cycle == 300) begin
      pass_head  = new_packet(0, 4, 0, 1, 0);
      pass_later = new_packet(0, 4, 0, 2, 0);
    end
    if (cycle == 1500) begin
      bit held;
      held = 1'b1;
      for (int l = 0; l < TX_LANES; l++) begin
        int o;
        o = 1 * TX_LANES + l;
        if (!asm_open[o][0] || pkts[asm_id[o][0]].port == 0) held = 1'b0;
      end
      $display("cycle %0d: lanes of port 1 held by other inputs %0b, head started %0b, later started %0b",
               cycle, held, pkts[pass_head].start_cycle >= 0, pkts[pass_later].start_cycle >= 0);
      check(held, "the lanes of port 1 were not held by other inputs");
      check(pkts[pass_head].start_cycle < 0, "the head started on a held lane");
      check(pkts[pass_later].start_cycle >= 0, "the packet behind a held head did not open");
      frozen_ivc[1*TX_LANES][0]   = 1'b0;
      frozen_ivc[1*TX_LANES+1][0] = 1'b0;
    end
  endtask

  // Port 0 and port 3 race for uplink 0 while its credit is held, with a packet
  // to a local port behind port 0's head. Each time the lane names port 0 next
  // owner, the later packet must wait for the head.
  task automatic generate_named();
    int phase;
    phase = cycle % 400;
    if (cycle < 100 || cycle >= gen_cycles - 400) return;
    if (phase == 0) begin
      frozen_ivc[NUM_LANES][0] = 1'b1;
      void'(new_packet(3, MAX_TLP_CELLS, 0, PPL, 0));
      named_jitter = $urandom_range(4);
      named_seen = 1'b0;
    end
    if (phase == named_jitter) begin
      named_head  = new_packet(0, 3, 0, PPL, 0);
      named_later = new_packet(0, 3, 0, 2, 0);
    end
    if (phase == 250) frozen_ivc[NUM_LANES][0] = 1'b0;
  endtask

  // Port 1 holds uplink 0 with a packet stalled at zero credit. Port 0 queues a
  // head to uplink 0, a packet to local port 1, and one to the head's egress
  // port over uplink 1, which is free. The packet to port 1 must complete while
  // the head waits, and the one to the head's egress port must stay behind it.
  // Odd rounds queue that one right behind the head, so the packet to port 1
  // must pass both. Each round is checked unless a reset fell in it.
  task automatic generate_stall_pass();
    int phase;
    bit odd;
    phase = (cycle - 100) % 600;
    odd = ((cycle - 100) / 600) % 2 == 1;
    if (cycle < 100 || cycle >= gen_cycles - 600) return;
    if (phase == 0) begin
      stall_round_reset = 1'b0;
      frozen_ivc[NUM_LANES][0] = 1'b1;
      stall_blocker = new_packet(1, MAX_TLP_CELLS, 0, PPL, 0);
    end
    if (phase == 40) begin
      stall_head = new_packet(0, 1 + $urandom_range(MAX_TLP_CELLS - 1), 0, PPL, 0);
      if (odd) stall_same = new_packet(0, 1 + $urandom_range(3), 0, PPL + 1, 0);
      stall_later = new_packet(0, 1 + $urandom_range(MAX_TLP_CELLS - 1), 0, 1, 0);
      if (!odd) stall_same = new_packet(0, 1 + $urandom_range(3), 0, PPL + 1, 0);
      if (stall_same != 0 && stall_head != 0) begin
        pkts[stall_same].dst = pkts[stall_head].dst;
        pkts[stall_same].sb.dst_port = pkts[stall_head].sb.dst_port;
      end
    end
    if (phase == 400) begin
      if (!stall_round_reset) begin
        bit held;
        held = asm_open[NUM_LANES][0] && asm_id[NUM_LANES][0] == stall_blocker;
        $display("cycle %0d: uplink 0 held by port 1 %0b, head started %0b, later ended %0b, same-port packet started %0b",
                 cycle, held, pkts[stall_head].start_cycle >= 0, pkts[stall_later].end_cycle >= 0,
                 pkts[stall_same].start_cycle >= 0);
        check(held, "uplink 0 was not held by port 1");
        check(pkts[stall_head].start_cycle < 0, "the head started on a held lane");
        check(pkts[stall_later].end_cycle >= 0, "the packet behind a stalled head did not complete");
        check(pkts[stall_same].start_cycle < 0, "a packet to the stalled head's egress port started");
        stall_rounds++;
      end
      frozen_ivc[NUM_LANES][0] = 1'b0;
    end
  endtask

  // Note when uplink 0 names port 0 next owner for the waiting head
  task automatic watch_named();
    if (named_head == 0 || pkts[named_head].start_cycle >= 0) return;
    if (start_stat[PPL][0].named && start_stat[PPL][0].next == '0 && !named_seen) begin
      named_seen = 1'b1;
      named_cases++;
    end
  endtask

  // Broadcasts queued behind one another on port 0, beside random traffic
  task automatic generate_bcast_queue();
    int queued;
    generate_random();
    queued = 0;
    foreach (hand_q[0][k]) if (pkts[hand_q[0][k]].bcast) queued++;
    foreach (write_q[0][k]) if (pkts[write_q[0][k]].bcast) queued++;
    if (queued < 2) void'(new_packet(0, 1 + $urandom_range(2), $urandom_range(1) * NUM_CLASSES, 0, 3));
  endtask

  // Discard walk followed at once by a configuration request on port 0
  task automatic generate_cfg_walk();
    if (cycle == 10) void'(new_packet(0, 7, 0, 1, 1));
    if (cycle == 11) void'(new_packet(0, 1, 0, 0, 2));
    if (cycle == 40) void'(new_packet(0, 4, 0, 1, 1));
    if (cycle == 41) void'(new_packet(0, 1, 0, 0, 2));
  endtask

  // Two configuration requests while the configuration unit takes nothing, then a broadcast
  task automatic generate_cfg_bcast();
    if (cycle == 5) loc_hold = 1'b1;
    if (cycle == 10 || cycle == 11) void'(new_packet(0, 1, 0, 0, 2));
    if (cycle == 60) begin
      void'(new_packet(0, 2, 0, 0, 3));
      bcast_busy = 1'b1;
    end
    if (cycle == 1500) begin
      $display("cycle %0d: broadcast %s, walker %s", cycle, bcast_idle[0] ? "freed" : "not freed",
               walk_idle[0] ? "idle" : "busy");
      check(bcast_idle[0], "broadcast not freed while a configuration cell waited");
      loc_hold = 1'b0;
    end
  endtask

  // Reset in traffic: nothing leaves the read ports or the leaf while in reset, then
  // every model starts over from an empty buffer
  task automatic reset_in_traffic();
    $display("cycle %0d: reset in traffic, %0d packets dropped", cycle, generated - retired);
    stall_round_reset = 1'b1;
    rst_n = 1'b0;
    start_valid = '0;
    walk_valid = '0;
    up_crd = '0;
    tx_crd = '0;
    rd_rsp_valid = '0;
    rd_ready = '0;
    repeat (4) begin
      @(negedge clk);
      cycle++;
      check(rp_valid == '0 && done_valid == '0 && rel_valid == '0 && loc_valid == '0
            && rp_rsp_valid == '0 && loc_ack_valid == '0, "output valid in reset");
      check(up_valid == '0 && tx_valid == '0 && rd_valid == '0, "cell or read sent in reset");
    end
    rst_n = 1'b1;
    for (int i = 0; i < PPL; i++) begin
      free_units[i] = {};
      for (int u = 0; u < GROUP_UNITS; u++) begin
        free_units[i].push_back(u);
        mem_state[i][u][0] = CELL_FREE;
        mem_state[i][u][1] = CELL_FREE;
      end
      half_valid[i] = 1'b0;
      link_due[i] = 1'b0;
      rsp_due1[i] = 1'b0;
      rsp_due2[i] = 1'b0;
      write_q[i] = {};
      hand_q[i] = {};
      walk_q[i] = {};
      for (int v = 0; v < NUM_IVCS; v++) order_q[i][v] = {};
    end
    rel_expect.delete();
    clear_descs();
    ack_seen.delete();
    ack_want.delete();
    cfg_expect = {};
    bcast_busy = 1'b0;
    generated = retired;
    for (int o = 0; o < NUM_OUT; o++) begin
      rx_q[o] = {};
      rx_q_v[o] = {};
      rx_q_t[o] = {};
      for (int v = 0; v < NUM_IVCS; v++) begin
        rx_occ[o][v] = 0;
        asm_open[o][v] = 1'b0;
        for (int r = 0; r < RING; r++) crd_pulse[o][v][r] = 1'b0;
      end
    end
    for (int o = 0; o < NUM_LANES; o++) tx_out[o] = TX_LANE_CRD_INIT;
  endtask

  function automatic bit all_idle();
    if (retired != generated) return 0;
    for (int i = 0; i < PPL; i++) begin
      if (write_q[i].size() != 0 || hand_q[i].size() != 0 || walk_q[i].size() != 0) return 0;
      if (!walk_idle[i]) return 0;
    end
    foreach (rel_expect[k]) if (rel_expect[k] != 0) return 0;
    if (cfg_expect.size() != 0) return 0;
    if (descs_held() != 0) return 0;
    return 1;
  endfunction

  // One cycle, run at the falling edge
  task automatic step();
    // Outputs of this cycle
    for (int p = 0; p < PPL; p++) begin
      for (int l = 0; l < TX_LANES; l++) begin
        if (tx_valid[p][l]) begin
          receive(p * TX_LANES + l, tx_cell[p][l]);
          rx_arrive(p * TX_LANES + l, tx_cell[p][l]);
        end
      end
    end
    for (int k = 0; k < NPL; k++) begin
      if (up_valid[k]) begin
        receive(NUM_LANES + k, up_cell[k]);
        rx_arrive(NUM_LANES + k, up_cell[k]);
      end
    end
    watch_leaf();
    watch_named();
    buffer_done();

    // Free the broadcast tracker once its release is seen
    if (bcast_busy) begin
      bit open;
      open = 1'b0;
      foreach (pkts[id]) if (pkts[id].bcast && (pkts[id].copies_done != PPL || !walk_idle[0])) open = 1'b1;
      if (!open && walk_q[0].size() == 0) bcast_busy = 1'b0;
    end

    // Credit and stimulus for the next cycle
    rx_drain();
    drive_credit();
    if (gen_on) begin
      if (mode == "rate") generate_rate();
      else if (mode == "stall") generate_stall();
      else if (mode == "race") generate_race();
      else if (mode == "cfgwalk") generate_cfg_walk();
      else if (mode == "cfgbcast") generate_cfg_bcast();
      else if (mode == "bcastq") generate_bcast_queue();
      else if (mode == "pass") generate_pass();
      else if (mode == "named") generate_named();
      else if (mode == "stallpass") generate_stall_pass();
      else generate_random();
    end
    writers();
    ordering_side();
    draw_junk();
    buffer_outputs();
    #1;
    buffer_ready();
    #1;
    watch_local();
    buffer_accept();
  endtask

  initial begin
    int drain_start;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", gen_cycles));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("load=%d", load));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($urandom(seed));
    junk_on = TWIN || $test$plusargs("junk");
    junk_state[0] = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    junk_state[1] = 64'hC2B2_AE3D_27D4_EB4F ^ 64'(seed);
    draw_junk();
    if (mode == "rate" || mode == "stall") conflict_pct = 0;
    if (mode == "race") gen_cycles = 2000;
    if (mode == "cfgwalk") gen_cycles = 200;
    if (mode == "cfgbcast") gen_cycles = 2000;
    if (mode == "pass") gen_cycles = 2000;
    if (mode == "named") gen_cycles = 20000;
    if (mode == "stallpass" && gen_cycles < 1300) gen_cycles = 1300;
    if ((mode == "pass" || mode == "named") && PPL < 4) $fatal(1, "mode %s needs four ports a leaf", mode);
    if (mode == "stall") gen_cycles = 13000;
    $display("tb_rdp: leaf %0d, %0d ports, %0d planes, seed %0d, mode %s, %0d cycles", LEAF_ID, PPL, NPL,
             seed, mode, gen_cycles);
    clear_descs();

    for (int i = 0; i < PPL; i++) begin
      free_units[i] = {};
      for (int u = 0; u < GROUP_UNITS; u++) begin
        free_units[i].push_back(u);
        mem_state[i][u][0] = CELL_FREE;
        mem_state[i][u][1] = CELL_FREE;
      end
      half_valid[i] = 1'b0;
      link_due[i] = 1'b0;
      rsp_due1[i] = 1'b0;
      rsp_due2[i] = 1'b0;
    end
    for (int o = 0; o < NUM_OUT; o++) begin
      rx_rate[o] = (mode == "random") ? 40 + $urandom_range(60) : 100;
      for (int v = 0; v < NUM_IVCS; v++) frozen_ivc[o][v] = 1'b0;
    end
    for (int o = 0; o < NUM_LANES; o++) tx_out[o] = TX_LANE_CRD_INIT;
    if (mode == "rate") begin
      win_start = 500;
      win_end = 500 + 4000;
      gen_cycles = win_end + 100;
    end
    if (mode == "stall") begin
      win_start = 2500;
      win_end = 12500;
    end

    start_valid = '0;
    start = '0;
    walk_valid = '0;
    walk_head = '0;
    walk_cells = '0;
    walk_cfg = '0;
    walk_rel = '0;
    loc_ready = '0;
    rd_ready = '0;
    rd_link = '0;
    rd_rsp_valid = '0;
    rd_data = '0;
    rd_nullify = '0;
    up_crd = '0;
    dn_valid = '0;
    dn_cell = '0;
    tx_crd = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (cycle < gen_cycles) begin
      @(negedge clk);
      if (cycle == reset_at) reset_in_traffic();
      if (mode == "stall" && cycle == 2000) begin
        $display("cycle %0d: VC 2 of read port 0 held at zero credit", cycle);
        frozen_ivc[(stall_target(2) < PPL) ? stall_target(2) * TX_LANES : NUM_LANES + stall_target(2) - PPL][2] = 1'b1;
        frozen_ivc[(stall_target(2) < PPL) ? stall_target(2) * TX_LANES + 1 : NUM_LANES + stall_target(2) - PPL][2] = 1'b1;
      end
      step();
      cycle++;
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d packets, %0d delivered, %0d retired, %0d errors", cycle, generated,
                 delivered, retired, errors);
      end
    end

    // Drain
    gen_on = 1'b0;
    drain = 1'b1;
    drain_start = cycle;
    $display("cycle %0d: draining", cycle);
    while (!all_idle()) begin
      @(negedge clk);
      step();
      cycle++;
      if (cycle - drain_start > 20000) begin
        errors++;
        $display("ERROR watchdog: %0d of %0d packets retired", retired, generated);
        break;
      end
    end
    repeat (10) begin
      @(negedge clk);
      step();
      cycle++;
    end

    // Every cell must be done exactly once and every unit free again
    for (int i = 0; i < PPL; i++) begin
      check(free_units[i].size() + (half_valid[i] ? 1 : 0) == GROUP_UNITS,
            $sformatf("port %0d: %0d units free of %0d", i, free_units[i].size(), GROUP_UNITS));
    end
    foreach (rel_expect[k]) check(rel_expect[k] == 0, $sformatf("release %0h missing", k));
    check(descs_held() == 0, $sformatf("%0d descriptors never freed", descs_held()));
    foreach (ack_want[k]) begin
      check(ack_seen.exists(k) && ack_seen[k] == ack_want[k], $sformatf("local ack %0h missing", k));
    end
    foreach (ack_seen[k]) check(ack_want.exists(k), $sformatf("local ack %0h not expected", k));
    check(retired == generated, $sformatf("%0d of %0d packets retired", retired, generated));

    // Report rates
    begin
      int total;
      total = 0;
      for (int i = 0; i < PPL; i++) total += grants[i];
      $display("reads %0d, cells granted %0d, refused %0d, unwritten refusals %0d, bank refusals %0d",
               reads, total, refusals.sum(), unwritten_refusals, bank_refusals);
      $display("descriptors freed by the read ports %0d", descs_freed);
    end
    // A slow writer must make readers wait for unwritten cells, replays included
    if (write_pct < 60) begin
      $display("cut-through: %0d reads refused for unwritten cells", unwritten_refusals);
      check(unwritten_refusals > 1000, "readers seldom waited on the writer");
    end
    if (mode == "rate") begin
      real rate;
      rate = real'(win_cells[0][0]) / real'(win_end - win_start);
      $display("rate: read port 0 VC 0 to uplink 0: %0.3f cells a cycle (need 0.950)", rate);
      check(rate >= 0.95, "one flow on one uplink below 0.95 cells a cycle");
    end
    if (mode == "stall") begin
      real rate;
      int others;
      others = 0;
      for (int v = 0; v < NUM_IVCS; v++) if (v != 2) others += win_cells[0][v];
      rate = real'(others) / real'(win_end - win_start);
      $display("stall: other five VCs of read port 0: %0.3f cells a cycle, held VC %0d cells, refusals %0d",
               rate, win_cells[0][2], refusals[0]);
      check(win_cells[0][2] == 0, "held VC moved cells while at zero credit");
      check(rate >= 0.95, "other VCs below 0.95 cells a cycle while one VC is held");
    end
    $display("broadcasts %0d, started in the cycle the read port turned idle %0d", bcast_started,
             bcast_back_to_back);
    $display("starts that passed an earlier packet %0d, most passes of one packet %0d", passes,
             max_passed);
    $display("heads named next owner while a later packet waited %0d", named_cases);
    if (mode == "named") check(named_cases >= 3, "too few heads named next owner while a later packet waited");
    if (mode == "stallpass") begin
      $display("stall rounds checked %0d", stall_rounds);
      check(stall_rounds >= (gen_cycles - 700) / 600 - ((reset_at >= 0) ? 1 : 0),
            "too few stall rounds checked");
    end
    if (mode == "bcastq") check(bcast_back_to_back >= 20, "too few broadcasts started right behind another");
    $display("%0d packets, %0d done reports", generated, done_count);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, errors);

  // Stop a hung run
  initial begin
    #(10 * 200000);
    errors++;
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
