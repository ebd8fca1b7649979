// Configuration space of all port functions

module bpsw_cfg
  import bpsw_pkg::*;
  import bpsw_cfg_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8,
    parameter logic [15:0] VENDOR_ID = 16'hFFFE,
    parameter logic [15:0] DEVICE_ID = 16'h0032,
    parameter logic [7:0] REVISION_ID = 8'h00,
    localparam int NUM_PORTS = NUM_LEAVES * PORTS_PER_LEAF
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration requests from port 0, with port 0's link-down count at the first beat
    input  logic                  i_req_valid,
    input  logic [    CELL_W-1:0] i_req_data,
    input  logic [LINK_GEN_W-1:0] i_req_link_gen,
    output logic                  o_req_ready,

    // Completions towards port 0
    output logic o_inj_valid,
    output inj_t o_inj,
    input  logic i_inj_ready,

    // Port state
    output port_cfg_t [MAX_PORTS-1:0] o_cfg,
    input logic [MAX_PORTS-1:0] i_link_up,
    input logic [MAX_PORTS-1:0] i_contained,
    output logic [MAX_PORTS-1:0][15:0] o_func_id,

    // Error register access
    output logic                             o_reg_valid,
    output vsec_req_t                        o_reg_req,
    input  logic      [NUM_LEAVES-1:0][31:0] i_reg_rdata
);

  // Three entries keep one request a cycle flowing while the oldest completion waits
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LOCAL_SHIFT = $clog2(PORTS_PER_LEAF);
  localparam int INDEX_W = $clog2(NUM_PORTS);

  typedef struct packed {
    logic [HDR_W-1:0] hdr;
    logic [31:0] data;
    logic with_data;
    logic vc;
    logic ur;
    logic [LINK_GEN_W-1:0] link_gen;
  } cpl_entry_t;

  localparam int ENTRY_W = $bits(cpl_entry_t);

  // Registers of every function
  logic alive_r;
  func_regs_t [NUM_PORTS-1:0] regs_r;
  logic [7:0] up_bus_r;
  logic [4:0] up_dev_r;
  logic [NUM_PORTS-1:0] link_up_r;

  // Stage 1: accepted request
  logic s1_valid_r;
  logic s1_cfg0_r;
  logic s1_cfg1_r;
  logic s1_write_r;
  logic [7:0] s1_bus_r;
  logic [4:0] s1_dev_r;
  logic [2:0] s1_fn_r;
  logic [CFG_ADDR_W-1:0] s1_addr_r;
  logic [3:0] s1_be_r;
  logic [31:0] s1_wdata_r;
  cpl_info_t s1_info_r;
  logic [LINK_GEN_W-1:0] s1_link_gen_r;

  // Stage 2: register read
  logic s2_valid_r;
  logic s2_hit_r;
  logic s2_write_r;
  logic s2_err_reg_r;
  logic [PORT_W-1:0] s2_port_r;
  logic [CFG_ADDR_W-1:0] s2_addr_r;
  cpl_info_t s2_info_r;
  logic [LINK_GEN_W-1:0] s2_link_gen_r;
  func_regs_t s2_regs_r;
  logic s2_link_up_r;

  logic s1_go;
  logic s1_up_hit;
  logic s1_dn_hit;
  logic s1_hit;
  logic [PORT_W-1:0] s1_port;
  logic s1_err_reg;
  logic [VSEC_ADDR_W-1:0] s1_vsec_offset;

  logic [31:0] s2_local_data;
  logic [31:0] s2_data;
  logic [LEAF_W-1:0] s2_leaf;
  logic [15:0] s2_completer;
  cpl_entry_t s2_entry;

  logic out_valid;
  logic out_full;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [ENTRY_W-1:0] out_bits;
  cpl_entry_t out_entry;
  logic [CELL_W-1:0] out_data;

  logic req_with_data;
  logic [4:0] req_typ;

  // Decode the arriving request
  assign req_with_data = i_req_data[30];
  assign req_typ = i_req_data[28:24];

  // Accept while the pipeline has room, never in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  assign o_req_ready = alive_r && (!s1_valid_r || s1_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (o_req_ready) begin
      s1_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_req_ready && i_req_valid) begin
      s1_cfg0_r <= (req_typ == TYP_CFG0);
      s1_cfg1_r <= (req_typ == TYP_CFG1);
      s1_write_r <= req_with_data;
      s1_bus_r <= i_req_data[95:88];
      s1_dev_r <= i_req_data[87:83];
      s1_fn_r <= i_req_data[82:80];
      s1_addr_r <= {i_req_data[75:72], i_req_data[71:66]};
      s1_be_r <= i_req_data[35:32];
      s1_wdata_r <= i_req_data[159:128];
      s1_info_r <= cpl_info(
          i_req_data[23:19], i_req_data[13:12], i_req_data[63:48], i_req_data[47:40]
      );
      s1_link_gen_r <= i_req_link_gen;
    end
  end

  // Find the target function, using bus numbers that include the previous request's write
  assign s1_up_hit = s1_cfg0_r && (s1_fn_r == '0);
  assign s1_dn_hit = s1_cfg1_r && (s1_bus_r == regs_r[0].sec_bus) && (s1_fn_r == '0) &&
      (32'(s1_dev_r) < NUM_PORTS - 1);
  assign s1_hit = s1_up_hit || s1_dn_hit;
  assign s1_port = s1_dn_hit ? PORT_W'(s1_dev_r) + 1'b1 : '0;

  // Advance when the completion queue can take everything in flight
  assign s1_go = s1_valid_r && (32'(out_count) + 32'(s2_valid_r) < OUT_DEPTH);

  // Send error register accesses to the leaves
  // The VSEC spans fewer than 32 dwords, so the offset is taken modulo 32
  assign s1_vsec_offset = s1_addr_r[VSEC_ADDR_W-1:0] - CA_VSEC[VSEC_ADDR_W-1:0];
  assign s1_err_reg = (s1_addr_r >= CA_VSEC + CFG_ADDR_W'(VA_ERR_STATUS)) &&
      (s1_addr_r <= CA_VSEC + CFG_ADDR_W'(VA_IRQ_STATUS));

  assign o_reg_valid = s1_go && s1_hit && s1_err_reg;
  assign o_reg_req.write = s1_write_r;
  assign o_reg_req.port = s1_port;
  assign o_reg_req.addr = s1_vsec_offset;
  assign o_reg_req.be = s1_be_r;
  assign o_reg_req.wdata = s1_wdata_r;

  // Apply writes
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_func
    logic write_here;
    logic [31:0] merged;

    assign write_here = s1_go && s1_hit && s1_write_r && (s1_port == PORT_W'(p));
    assign merged = merge_bytes(rw_dword(regs_r[p], s1_addr_r), s1_wdata_r, s1_be_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        regs_r[p] <= FUNC_REGS_RESET;
      end else if (write_here) begin
        regs_r[p] <= rw_store(regs_r[p], s1_addr_r, merged, p == 0);
      end
    end
  end

  // Capture bus and device numbers at port 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_bus_r <= '0;
      up_dev_r <= '0;
    end else if (s1_go && s1_up_hit && s1_write_r) begin
      up_bus_r <= s1_bus_r;
      up_dev_r <= s1_dev_r;
    end
  end

  // Register link state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= '0;
    end else begin
      link_up_r <= i_link_up[NUM_PORTS-1:0];
    end
  end

  // Stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_go) begin
      s2_hit_r      <= s1_hit;
      s2_write_r    <= s1_write_r;
      s2_err_reg_r  <= s1_err_reg;
      s2_port_r     <= s1_port;
      s2_addr_r     <= s1_addr_r;
      s2_info_r     <= s1_info_r;
      s2_link_gen_r <= s1_link_gen_r;
      s2_regs_r     <= regs_r[s1_port[INDEX_W-1:0]];
      s2_link_up_r  <= link_up_r[s1_port[INDEX_W-1:0]];
    end
  end

  bpsw_cfg_read #(
      .VENDOR_ID  (VENDOR_ID),
      .DEVICE_ID  (DEVICE_ID),
      .REVISION_ID(REVISION_ID)
  ) u_read (
      .i_regs   (s2_regs_r),
      .i_port   (s2_port_r),
      .i_addr   (s2_addr_r),
      .i_link_up(s2_link_up_r),
      .o_data   (s2_local_data)
  );

  // Build the completion
  assign s2_leaf = LEAF_W'(s2_port_r >> LOCAL_SHIFT);
  assign s2_data = s2_err_reg_r ? i_reg_rdata[s2_leaf] : s2_local_data;
  assign s2_completer = s2_hit_r ? o_func_id[s2_port_r] : o_func_id[0];

  assign s2_entry.hdr = cpl_hdr(
      s2_info_r, s2_completer, s2_hit_r ? CPL_SC : CPL_UR, s2_hit_r && !s2_write_r
  );
  assign s2_entry.data = s2_data;
  assign s2_entry.with_data = s2_hit_r && !s2_write_r;
  assign s2_entry.vc = tc_vc(o_cfg[0].vc1_en ? o_cfg[0].vc1_tc_map : '0, s2_info_r.tc);
  assign s2_entry.ur = !s2_hit_r;
  assign s2_entry.link_gen = s2_link_gen_r;

  bpsw_cfg_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s2_valid_r),
      .i_data (s2_entry),
      .i_pop  (o_inj_valid && i_inj_ready),
      .o_valid(out_valid),
      .o_data (out_bits),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign out_entry = cpl_entry_t'(out_bits);

  // Drive the injection port
  assign o_inj_valid = out_valid;
  assign o_inj.dst_port = '0;
  assign o_inj.dst_vc = out_entry.vc;
  assign o_inj.cls = CLS_CPL;
  assign o_inj.dw_cnt = out_entry.with_data ? DW_CNT_ONE_DW : DW_CNT_NO_DATA;
  assign o_inj.data = out_data;

  // Stamp a UR completion with the request's link-down count. Port 0's tx drops
  // it if port 0's link has gone down since the request's first beat.
  always_comb begin
    out_data = {96'h0, out_entry.data, out_entry.hdr};
    if (out_entry.ur) begin
      out_data[STAMP_VALID_BIT] = 1'b1;
      out_data[STAMP_GEN_LSB+:LINK_GEN_W] = out_entry.link_gen;
    end
  end

  // Publish port state and function IDs
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_out
    if (p < NUM_PORTS) begin : g_port
      always_comb begin
        o_cfg[p] = '0;
        o_cfg[p].pri_bus = regs_r[p].pri_bus;
        o_cfg[p].sec_bus = regs_r[p].sec_bus;
        o_cfg[p].sub_bus = regs_r[p].sub_bus;
        o_cfg[p].mem_en = regs_r[p].mem_en;
        o_cfg[p].bus_master = regs_r[p].bus_master;
        o_cfg[p].mem_base = regs_r[p].mem_base;
        o_cfg[p].mem_limit = regs_r[p].mem_limit;
        o_cfg[p].pf_base = {regs_r[p].pf_base_hi, regs_r[p].pf_base_lo};
        o_cfg[p].pf_limit = {regs_r[p].pf_limit_hi, regs_r[p].pf_limit_lo};
        o_cfg[p].mps = regs_r[p].mps;
        o_cfg[p].ro_en = regs_r[p].ro_en;
        o_cfg[p].ido_req_en = regs_r[p].ido_req_en;
        o_cfg[p].ido_cpl_en = regs_r[p].ido_cpl_en;
        o_cfg[p].vc1_tc_map = {regs_r[p].vc1_tc_map, 1'b0};
        o_cfg[p].vc1_en = regs_r[p].vc1_en;
        o_cfg[p].vc0_weight = regs_r[p].vc0_weight;
        o_cfg[p].vc1_weight = regs_r[p].vc1_weight;
        o_cfg[p].p2p_req_redirect = regs_r[p].p2p_req_redirect;
        o_cfg[p].p2p_cpl_redirect = regs_r[p].p2p_cpl_redirect;
        o_cfg[p].src_valid_en = regs_r[p].src_valid_en;
        o_cfg[p].contained = i_contained[p];
        o_cfg[p].link_up = link_up_r[p];
      end

      if (p == 0) begin : g_up_id
        assign o_func_id[p] = {up_bus_r, up_dev_r, 3'd0};
      end else begin : g_dn_id
        assign o_func_id[p] = {regs_r[0].sec_bus, 5'(p - 1), 3'd0};
      end
    end else begin : g_absent
      assign o_cfg[p] = '0;
      assign o_func_id[p] = '0;
    end
  end

  // Inputs of ports that a reduced build does not have
  if (NUM_PORTS < MAX_PORTS) begin : g_reduced
    logic unused_inputs;
    assign unused_inputs = ^{i_link_up[MAX_PORTS-1:NUM_PORTS], i_contained[MAX_PORTS-1:NUM_PORTS]};
  end

`ifndef SYNTHESIS
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_req_ready)
  else $error("bpsw_cfg: request accepted in reset");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req_data
  ))
  else $error("bpsw_cfg: request changed while stalled");

  a_inj_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inj_valid && !i_inj_ready |=> o_inj_valid && $stable(
      o_inj
  ))
  else $error("bpsw_cfg: completion changed while stalled");

  // Count requests in flight to check one completion per request
  int in_flight;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(i_req_valid && o_req_ready) - int'(o_inj_valid && i_inj_ready);
    end
  end

  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight == int'(s1_valid_r) + int'(s2_valid_r) + int'(out_count))
  else $error("bpsw_cfg: completions do not match requests");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !out_full)
  else $error("bpsw_cfg: completion queue overflow");

  a_port_zero_not_redirected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !regs_r[0].p2p_req_redirect && !regs_r[0].p2p_cpl_redirect && !regs_r[0].src_valid_en)
  else $error("bpsw_cfg: downstream-only field set at port 0");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_mps_supported :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) regs_r[p].mps <= MPS_512)
    else $error("bpsw_cfg: unsupported Max Payload Size stored");
  end

  a_reg_access_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reg_valid |-> 32'(o_reg_req.port) < NUM_PORTS)
  else $error("bpsw_cfg: error register access to a missing port");
`endif

endmodule
