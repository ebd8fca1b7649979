// Reset from unknown state, synthesized top level

`timescale 1ns / 1ps

module tb_bpsw_xreset;
  localparam int NUM_PORTS = 8;
  localparam int CELL_W = 256;
  localparam int DW_CNT_W = 4;
  localparam int NUM_FC = NUM_PORTS * 2 * 3;
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_PORTS-1:0] link_up;
  logic [NUM_PORTS-1:0] tx_ready;
  logic [NUM_FC-1:0] pc_inf;

  logic [NUM_FC*FC_HDR_W-1:0] fc_hdr;
  logic [NUM_FC*FC_DATA_W-1:0] fc_data;
  logic [NUM_PORTS-1:0] tx_valid;
  logic [NUM_PORTS-1:0] tx_sop;
  logic [NUM_PORTS-1:0] tx_eop;
  logic [NUM_PORTS-1:0] tx_nullify;
  logic [NUM_PORTS*CELL_W-1:0] tx_data;
  logic [NUM_PORTS*DW_CNT_W-1:0] tx_dw_cnt;

  int unknown_cycles;
  int first_unknown;

  always #0.833 clk = ~clk;

  bpsw_top_gates u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rx_valid   ('0),
      .i_rx_sop     ('0),
      .i_rx_eop     ('0),
      .i_rx_data    ('0),
      .i_rx_dw_cnt  ('0),
      .o_fc_hdr     (fc_hdr),
      .o_fc_data    (fc_data),
      .o_tx_valid   (tx_valid),
      .o_tx_sop     (tx_sop),
      .o_tx_eop     (tx_eop),
      .o_tx_nullify (tx_nullify),
      .o_tx_data    (tx_data),
      .o_tx_dw_cnt  (tx_dw_cnt),
      .i_tx_ready   (tx_ready),
      .i_pc_hdr     ('0),
      .i_pc_data    ('0),
      .i_pc_hdr_inf (pc_inf),
      .i_pc_data_inf(pc_inf),
      .i_link_up    (link_up)
  );

  // Report the control outputs that are unknown in one cycle
  task automatic check_outputs(input int cycle);
    bit unknown;
    unknown = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ($isunknown({tx_valid[p], tx_sop[p], tx_eop[p], tx_nullify[p]})) begin
        unknown = 1'b1;
        if (unknown_cycles < 4) begin
          $display("xreset: cycle %0d port %0d valid %b sop %b eop %b nullify %b", cycle, p,
                   tx_valid[p], tx_sop[p], tx_eop[p], tx_nullify[p]);
        end
      end
      if ($isunknown(tx_dw_cnt[p*DW_CNT_W+:DW_CNT_W]) && tx_valid[p] !== 1'b0) begin
        unknown = 1'b1;
        if (unknown_cycles < 4) $display("xreset: cycle %0d port %0d dw count unknown", cycle, p);
      end
    end
    for (int f = 0; f < NUM_FC; f++) begin
      if ($isunknown(
              fc_hdr[f*FC_HDR_W+:FC_HDR_W]
          ) || $isunknown(
              fc_data[f*FC_DATA_W+:FC_DATA_W]
          )) begin
        unknown = 1'b1;
        if (unknown_cycles < 4) begin
          $display("xreset: cycle %0d credit limit %0d (port %0d) header %h data %h", cycle, f,
                   f / 6, fc_hdr[f*FC_HDR_W+:FC_HDR_W], fc_data[f*FC_DATA_W+:FC_DATA_W]);
        end
      end
    end
    if (unknown) begin
      if (unknown_cycles == 0) first_unknown = cycle;
      unknown_cycles++;
    end
  endtask

  initial begin
    // Hold reset with every input known and the state unknown
    rst_n = 1'b0;
    link_up = '1;
    tx_ready = '1;
    pc_inf = '1;
    unknown_cycles = 0;
    first_unknown = -1;
    $display("xreset: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    $display("xreset: reset released, checking %0d cycles", CHECK_CYCLES);

    // Check every cycle after reset, the first one included
    for (int c = 0; c < CHECK_CYCLES; c++) begin
      #0.1;
      check_outputs(c);
      if (c % 500 == 499) $display("xreset: %0d cycles checked", c + 1);
      @(negedge clk);
    end

    if (unknown_cycles == 0) begin
      $display("xreset: pass, every control output known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("xreset: FAIL, control outputs unknown in %0d of %0d cycles, first at cycle %0d",
               unknown_cycles, CHECK_CYCLES, first_unknown);
    end
    $finish;
  end

endmodule
