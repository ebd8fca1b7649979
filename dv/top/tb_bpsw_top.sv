// Baffin-PSW top-level testbench

module tb_bpsw_top;
  import bpsw_pkg::*;
  import bpsw_tb_pkg::*;

  parameter int PORTS_PER_LEAF = 8;
  parameter int NUM_PLANES = 8;
  localparam int NUM_PORTS = 4 * PORTS_PER_LEAF;

  logic clk = 1'b0;
  longint unsigned cycles;
  longint unsigned max_cycles;

  // Clock near 600 MHz
  always #0.833 clk = ~clk;

  bpsw_dll_if dll (.clk(clk));

  bpsw_top #(
      .PORTS_PER_LEAF(PORTS_PER_LEAF),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(dll.rst_n),
      .i_rx_valid(dll.rx_valid[NUM_PORTS-1:0]),
      .i_rx_sop(dll.rx_sop[NUM_PORTS-1:0]),
      .i_rx_eop(dll.rx_eop[NUM_PORTS-1:0]),
      .i_rx_data(dll.rx_data[NUM_PORTS-1:0]),
      .i_rx_dw_cnt(dll.rx_dw_cnt[NUM_PORTS-1:0]),
      .o_fc_hdr(dll.fc_hdr[NUM_PORTS-1:0]),
      .o_fc_data(dll.fc_data[NUM_PORTS-1:0]),
      .o_tx_valid(dll.tx_valid[NUM_PORTS-1:0]),
      .o_tx_sop(dll.tx_sop[NUM_PORTS-1:0]),
      .o_tx_eop(dll.tx_eop[NUM_PORTS-1:0]),
      .o_tx_nullify(dll.tx_nullify[NUM_PORTS-1:0]),
      .o_tx_data(dll.tx_data[NUM_PORTS-1:0]),
      .o_tx_dw_cnt(dll.tx_dw_cnt[NUM_PORTS-1:0]),
      .i_tx_ready(dll.tx_ready[NUM_PORTS-1:0]),
      .i_pc_hdr(dll.pc_hdr[NUM_PORTS-1:0]),
      .i_pc_data(dll.pc_data[NUM_PORTS-1:0]),
      .i_pc_hdr_inf(dll.pc_hdr_inf[NUM_PORTS-1:0]),
      .i_pc_data_inf(dll.pc_data_inf[NUM_PORTS-1:0]),
      .i_link_up(dll.link_up[NUM_PORTS-1:0])
  );

  bpsw_tb_cover u_cover (.clk(clk));

  bpsw_env env;

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (max_cycles != 0 && cycles > max_cycles) begin
      if (env != null) begin
        env.fail($sformatf("watchdog: %0d cycles without finishing", cycles));
        env.dump_pending(4);
      end
      $fatal(1, "watchdog: %0d cycles without finishing", cycles);
    end
  end

  // Print the summary last, after the simulator's own finish message
  final begin
    if (env != null) $display("%0d passed, %0d failed", env.sb.passed, env.sb.failed);
  end

  initial begin
    bpsw_tests tests;
    string name;
    int seed;
    cycles = 0;
    if (!$value$plusargs("test=%s", name)) name = "top_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    dll.rst_n = 1'b0;
    dll.rx_valid = '0;
    dll.rx_sop = '0;
    dll.rx_eop = '0;
    dll.rx_data = '0;
    dll.rx_dw_cnt = '0;
    dll.tx_ready = '0;
    dll.pc_hdr = '0;
    dll.pc_data = '0;
    dll.pc_hdr_inf = '0;
    dll.pc_data_inf = '0;
    dll.link_up = '0;
    $display("%s: %0d ports, %0d planes, seed %0d", name, NUM_PORTS, NUM_PLANES, seed);
    env = new(dll, PORTS_PER_LEAF);
    env.test_name = name;
    tests = new(env);
    fork
      env.run();
    join_none
    tests.run(name);
    $display("%s finished at cycle %0d", name, env.cycle);
    $finish;
  end
endmodule
