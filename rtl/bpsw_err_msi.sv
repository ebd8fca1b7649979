// Switch interrupt and MSI write

module bpsw_err_msi
  import bpsw_pkg::*;
  import bpsw_cfg_pkg::*;
#(
    parameter int NUM_PORTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access addressed to port 0
    input  logic                   i_reg_valid,
    input  logic                   i_reg_write,
    input  logic [VSEC_ADDR_W-1:0] i_reg_addr,
    input  logic [            3:0] i_reg_be,
    input  logic [           31:0] i_reg_wdata,
    output logic [           31:0] o_reg_rdata,

    input logic [MAX_PORTS-1:0] i_irq_port,
    input logic i_bus_master,
    input logic [15:0] i_func_id,

    output logic o_msi_valid,
    output inj_t o_msi_inj,
    input  logic i_msi_ready
);

  logic enable_r;
  logic [31:2] addr_lo_r;
  logic [31:0] addr_hi_r;
  logic [31:0] data_r;

  logic level;
  logic level_r;
  logic rise;
  logic pending_r;
  logic [15:0] sent_id_r;
  logic [31:2] sent_addr_lo_r;
  logic [31:0] sent_addr_hi_r;
  logic [31:0] sent_data_r;

  logic reg_write;
  logic [31:0] merged;
  logic [NUM_PORTS-1:0] irq_status;
  tlp_dw0_t dw0;
  logic [31:0] dw1;
  logic [HDR_W-1:0] hdr;

  assign irq_status = i_irq_port[NUM_PORTS-1:0];

  // Write MSI registers
  assign reg_write  = i_reg_valid && i_reg_write;

  always_comb begin
    merged = '0;
    case (i_reg_addr)
      VA_MSI_CTRL: merged = merge_bytes({31'h0, enable_r}, i_reg_wdata, i_reg_be);
      VA_MSI_ADDR_LO: merged = merge_bytes({addr_lo_r, 2'b00}, i_reg_wdata, i_reg_be);
      VA_MSI_ADDR_HI: merged = merge_bytes(addr_hi_r, i_reg_wdata, i_reg_be);
      VA_MSI_DATA: merged = merge_bytes(data_r, i_reg_wdata, i_reg_be);
      default: merged = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      addr_lo_r <= '0;
      addr_hi_r <= '0;
      data_r    <= '0;
    end else if (reg_write) begin
      case (i_reg_addr)
        VA_MSI_CTRL: enable_r <= merged[0];
        VA_MSI_ADDR_LO: addr_lo_r <= merged[31:2];
        VA_MSI_ADDR_HI: addr_hi_r <= merged;
        VA_MSI_DATA: data_r <= merged;
        default: ;
      endcase
    end
  end

  // Read MSI registers
  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_addr)
      VA_MSI_CTRL: o_reg_rdata[0] = enable_r;
      VA_MSI_ADDR_LO: o_reg_rdata = {addr_lo_r, 2'b00};
      VA_MSI_ADDR_HI: o_reg_rdata = addr_hi_r;
      VA_MSI_DATA: o_reg_rdata = data_r;
      VA_IRQ_STATUS: o_reg_rdata = 32'(irq_status);
      default: o_reg_rdata = '0;
    endcase
  end

  // Raise one MSI per rise of the interrupt condition
  assign level = enable_r && i_bus_master && (|irq_status);
  assign rise  = level && !level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r   <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      level_r <= level;
      if (rise) begin
        pending_r <= 1'b1;
      end else if (o_msi_valid && i_msi_ready) begin
        pending_r <= 1'b0;
      end
    end
  end

  // Freeze the write's fields while it waits; a rise merged into a pending MSI keeps them
  always_ff @(posedge i_clk) begin
    if (rise && (!pending_r || i_msi_ready)) begin
      sent_id_r <= i_func_id;
      sent_addr_lo_r <= addr_lo_r;
      sent_addr_hi_r <= addr_hi_r;
      sent_data_r <= data_r;
    end
  end

  // Build the memory write
  always_comb begin
    dw0 = '0;
    dw0.fmt = (sent_addr_hi_r == '0) ? FMT_3DW_DATA : FMT_4DW_DATA;
    dw0.typ = TYP_MEM;
    dw0.length = 10'd1;
  end

  assign dw1 = {sent_id_r, 8'h00, 4'h0, 4'hF};
  assign hdr = (sent_addr_hi_r == '0) ? {32'h0, sent_addr_lo_r, 2'b00, dw1, dw0} :
      {sent_addr_lo_r, 2'b00, sent_addr_hi_r, dw1, dw0};

  assign o_msi_valid = pending_r;
  assign o_msi_inj.dst_port = '0;
  assign o_msi_inj.dst_vc = 1'b0;
  assign o_msi_inj.cls = CLS_P;
  assign o_msi_inj.dw_cnt = DW_CNT_ONE_DW;
  assign o_msi_inj.data = {96'h0, sent_data_r, hdr};

  // Inputs of ports that a reduced build does not have
  if (NUM_PORTS < MAX_PORTS) begin : g_reduced
    logic unused_inputs;
    assign unused_inputs = ^i_irq_port[MAX_PORTS-1:NUM_PORTS];
  end

`ifndef SYNTHESIS
  a_msi_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msi_valid && !i_msi_ready |=> o_msi_valid && $stable(
      o_msi_inj
  ))
  else $error("bpsw_err_msi: MSI changed while stalled");

  a_msi_needs_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_r ##1 pending_r |-> $past(rise))
  else $error("bpsw_err_msi: MSI raised without a rise of the condition");

  a_rise_sends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise |=> pending_r)
  else $error("bpsw_err_msi: rise of the condition lost");
`endif

endmodule
