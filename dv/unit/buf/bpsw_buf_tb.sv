// Packet buffer unit testbench

`timescale 1ns / 1ps

module bpsw_buf_tb;
  import bpsw_pkg::*;

  parameter int PORTS_PER_LEAF = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int RES_CELLS = PORT_RES_CELLS + INJ_RES_CELLS;
  localparam int HIST = 8;
  localparam longint WATCHDOG_CYCLES = 400_000;

  typedef enum int {
    MODE_READ,
    MODE_SKIP,
    MODE_TWICE
  } mode_e;

  class tlp_c;
    int id;
    int port;
    int len;
    int gap;
    bit nullify;
    int read_delay;
    mode_e mode;
    logic [CELL_W-1:0] data[MAX_TLP_CELLS];
    longint in_cycle[MAX_TLP_CELLS];
    int driven;
    logic [CELL_ADDR_W-1:0] head;
    logic [CELL_ADDR_W-1:0] addr[MAX_TLP_CELLS];
    bit freed;
  endclass

  // DUT connections
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PPL-1:0] wr_valid;
  logic [PPL-1:0] wr_sop;
  logic [PPL-1:0] wr_eop;
  logic [PPL-1:0] wr_nullify;
  logic [PPL-1:0][CELL_W-1:0] wr_data;
  logic [PPL-1:0] wr_head_valid;
  logic [PPL-1:0][CELL_ADDR_W-1:0] wr_head;
  logic [PPL-1:0] rd_valid;
  logic [PPL-1:0][CELL_ADDR_W-1:0] rd_addr;
  logic [PPL-1:0] rd_free;
  logic [PPL-1:0] rd_skip;
  logic [PPL-1:0] rd_ready;
  logic [PPL-1:0] rd_rsp_valid;
  logic [PPL-1:0][CELL_W-1:0] rd_data;
  logic [PPL-1:0][CELL_ADDR_W-1:0] rd_next;
  logic [PPL-1:0] rd_eop;
  logic [PPL-1:0] rd_nullify;
  logic [PPL-1:0][BUF_OCC_W-1:0] occ;

  bpsw_buf #(
      .PORTS_PER_LEAF(PPL)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_sop       (wr_sop),
      .i_wr_eop       (wr_eop),
      .i_wr_nullify   (wr_nullify),
      .i_wr_data      (wr_data),
      .o_wr_head_valid(wr_head_valid),
      .o_wr_head      (wr_head),
      .i_rd_valid     (rd_valid),
      .i_rd_addr      (rd_addr),
      .i_rd_free      (rd_free),
      .i_rd_skip      (rd_skip),
      .o_rd_ready     (rd_ready),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_data      (rd_data),
      .o_rd_next      (rd_next),
      .o_rd_eop       (rd_eop),
      .o_rd_nullify   (rd_nullify),
      .o_occ          (occ)
  );

  always #5 clk = ~clk;

  // Scoreboard counters
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int next_id = 0;

  // Writer model
  tlp_c write_queue[PPL][$];
  tlp_c write_cur[PPL];
  int write_idx[PPL];
  int write_gap[PPL];
  tlp_c head_wait[PPL][$];
  int held[PPL];
  longint cum_written[PPL][HIST];
  longint cum_freed[PPL][HIST];
  longint total_written[PPL];
  longint total_freed[PPL];

  // Reader model
  tlp_c read_queue[PPL][$];
  tlp_c read_cur[PPL];
  int read_idx[PPL];
  int read_pass[PPL];
  logic [CELL_ADDR_W-1:0] read_addr[PPL];
  int read_pause[PPL];
  bit out_valid[PPL];
  tlp_c out_tlp[PPL];
  int out_idx[PPL];
  bit out_skip[PPL];
  int owner[int];
  tlp_c all_tlps[$];

  // Stimulus knobs
  bit gen_random = 1'b0;
  bit auto_read = 1'b0;
  int max_gap = 6;
  int fixed_len = 0;
  int idle_pct = 10;
  int long_pause_permille = 2;
  int read_delay_max = 0;
  int skip_pct = 15;
  int twice_pct = 15;
  int nullify_pct = 5;
  bit measure = 1'b0;
  bit expect_cut_through = 1'b1;
  longint reset_cycle = 0;

  // Statistics
  longint stat_requests = 0;
  longint stat_refused = 0;
  longint stat_refused_unwritten = 0;
  longint stat_measured_unwritten = 0;
  longint stat_cells_read = 0;
  longint stat_cut_through = 0;
  int stat_max_held[PPL];

  function automatic string held_list();
    string text = "";
    for (int k = 0; k < PPL; k++) text = {text, $sformatf(" %0d", held[k])};
    return text;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic tlp_c new_tlp(int port, int len, int gap, bit nullify, mode_e mode);
    tlp_c t = new();
    t.id   = next_id++;
    t.port = port;
    all_tlps.push_back(t);
    t.len = len;
    t.gap = gap;
    t.nullify = nullify;
    t.mode = mode;
    t.read_delay = ($urandom_range(3) != 0) ? 0 : $urandom_range(read_delay_max);
    for (int i = 0; i < len; i++) begin
      t.data[i] = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
    end
    return t;
  endfunction

  function automatic mode_e random_mode();
    int r = $urandom_range(99);
    if (r < skip_pct) return MODE_SKIP;
    if (r < skip_pct + twice_pct) return MODE_TWICE;
    return MODE_READ;
  endfunction

  function automatic tlp_c random_tlp(int port);
    int len = (fixed_len != 0) ? fixed_len : $urandom_range(MAX_TLP_CELLS, 1);
    int gap = $urandom_range(max_gap);
    bit nullify = $urandom_range(99) < nullify_pct;
    return new_tlp(port, len, gap, nullify, random_mode());
  endfunction

  // Check read responses
  function automatic void take_responses();
    for (int k = 0; k < PPL; k++) begin
      if (!out_valid[k]) begin
        check(!rd_rsp_valid[k], $sformatf("port %0d response without request", k));
        continue;
      end
      check(rd_rsp_valid[k], $sformatf("port %0d response missing", k));
      begin
        tlp_c t = out_tlp[k];
        int   i = out_idx[k];
        bit   last = (i == t.len - 1);
        if (!out_skip[k]) begin
          check(rd_data[k] === t.data[i], $sformatf(
                "port %0d tlp %0d cell %0d data mismatch", k, t.id, i));
        end
        check(rd_eop[k] === last, $sformatf(
              "port %0d tlp %0d cell %0d eop %0b", k, t.id, i, rd_eop[k]));
        check(rd_nullify[k] === (last && t.nullify), $sformatf(
              "port %0d tlp %0d cell %0d nullify %0b", k, t.id, i, rd_nullify[k]));
        if (!last) begin
          read_addr[k] = rd_next[k];
          read_idx[k]++;
        end else if (t.mode == MODE_TWICE && read_pass[k] == 0) begin
          read_pass[k] = 1;
          read_idx[k]  = 0;
          read_addr[k] = t.head;
        end else begin
          read_cur[k] = null;
        end
      end
      out_valid[k] = 1'b0;
    end
  endfunction

  // Collect start-cell addresses
  function automatic void take_heads();
    for (int k = 0; k < PPL; k++) begin
      if (wr_head_valid[k]) begin
        check(head_wait[k].size() != 0, $sformatf("port %0d head without start cell", k));
        if (head_wait[k].size() != 0) begin
          tlp_c t = head_wait[k].pop_front();
          int   key = int'(wr_head[k]);
          check(t.in_cycle[0] == cycle - BUF_HEAD_LAT, $sformatf(
                "port %0d head latency %0d", k, cycle - t.in_cycle[0]));
          check(!owner.exists(key), $sformatf("port %0d head %0h already in use", k, key));
          owner[key] = t.id * 32;
          t.head = wr_head[k];
          if (auto_read) read_queue[k].push_back(t);
        end
      end else if (head_wait[k].size() != 0) begin
        check(head_wait[k][0].in_cycle[0] > cycle - BUF_HEAD_LAT, $sformatf(
              "port %0d head missing", k));
      end
    end
  endfunction

  // Compare occupancy with the model
  function automatic void check_occupancy();
    if (cycle < reset_cycle + 3) return;
    for (int k = 0; k < PPL; k++) begin
      longint expect_occ = cum_written[k][(cycle-2)%HIST] - cum_freed[k][(cycle-2)%HIST];
      check(longint'(occ[k]) == expect_occ, $sformatf(
            "port %0d occupancy %0d, model %0d", k, occ[k], expect_occ));
    end
  endfunction

  // Drive the write ports
  function automatic void drive_writers();
    for (int k = 0; k < PPL; k++) begin
      wr_valid[k] = 1'b0;
      wr_sop[k] = 1'b0;
      wr_eop[k] = 1'b0;
      wr_nullify[k] = 1'b0;
      wr_data[k] = 'x;
      if (write_cur[k] == null) begin
        if (write_gap[k] > 0) begin
          write_gap[k]--;
        end else begin
          if (write_queue[k].size() == 0 && gen_random) write_queue[k].push_back(random_tlp(k));
          if (write_queue[k].size() != 0 && held[k] + write_queue[k][0].len <= RES_CELLS) begin
            write_cur[k] = write_queue[k].pop_front();
            write_idx[k] = 0;
            head_wait[k].push_back(write_cur[k]);
          end
        end
      end
      if (write_cur[k] != null) begin
        tlp_c t = write_cur[k];
        int   i = write_idx[k];
        wr_valid[k] = 1'b1;
        wr_sop[k] = (i == 0);
        wr_eop[k] = (i == t.len - 1);
        wr_nullify[k] = (i == t.len - 1) && t.nullify;
        wr_data[k] = t.data[i];
        t.in_cycle[i] = cycle;
        t.driven = i + 1;
        held[k]++;
        total_written[k]++;
        if (held[k] > stat_max_held[k]) stat_max_held[k] = held[k];
        check(held[k] <= RES_CELLS, $sformatf("port %0d model beyond reservation", k));
        write_idx[k]++;
        if (write_idx[k] == t.len) begin
          write_cur[k] = null;
          write_gap[k] = t.gap;
        end
      end
    end
  endfunction

  // Drive the read ports
  function automatic void drive_readers();
    for (int k = 0; k < PPL; k++) begin
      rd_valid[k] = 1'b0;
      rd_free[k]  = 1'b0;
      rd_skip[k]  = 1'b0;
      rd_addr[k]  = 'x;
      if (read_pause[k] > 0) begin
        read_pause[k]--;
        continue;
      end
      if (read_cur[k] == null && read_queue[k].size() != 0) begin
        tlp_c t = read_queue[k][0];
        if (cycle >= t.in_cycle[0] + longint'(t.read_delay)) begin
          void'(read_queue[k].pop_front());
          read_cur[k]  = t;
          read_idx[k]  = 0;
          read_pass[k] = 0;
          read_addr[k] = t.head;
        end
      end
      if (read_cur[k] == null || out_valid[k]) continue;
      if ($urandom_range(99) < idle_pct) continue;
      if ($urandom_range(999) < long_pause_permille) begin
        read_pause[k] = $urandom_range(600, 100);
        continue;
      end
      begin
        tlp_c t = read_cur[k];
        bit   last_pass = (t.mode != MODE_TWICE) || (read_pass[k] == 1);
        rd_valid[k] = 1'b1;
        rd_addr[k]  = read_addr[k];
        rd_skip[k]  = (t.mode == MODE_SKIP);
        rd_free[k]  = last_pass;
      end
    end
  endfunction

  // Record accepted reads
  function automatic void sample_ready();
    for (int k = 0; k < PPL; k++) begin
      if (!rd_valid[k]) continue;
      begin
        tlp_c t = read_cur[k];
        int   i = read_idx[k];
        bit   written = (i < t.driven) && (t.in_cycle[i] <= cycle - 2);
        if (measure) stat_requests++;
        if (!rd_ready[k]) begin
          if (measure) stat_refused++;
          if (!written) stat_refused_unwritten++;
          if (measure && !written) stat_measured_unwritten++;
          continue;
        end
        check(written, $sformatf("port %0d tlp %0d cell %0d read before it was written", k, t.id, i
              ));
        begin
          int key = int'(rd_addr[k]);
          check(!owner.exists(key) || owner[key] == t.id * 32 + i, $sformatf(
                "port %0d cell %0h holds two cells", k, key));
          owner[key] = t.id * 32 + i;
          t.addr[i]  = rd_addr[k];
          if (rd_free[k]) owner.delete(key);
        end
        if (measure) stat_cells_read++;
        if (t.driven < t.len) stat_cut_through++;
        out_valid[k] = 1'b1;
        out_tlp[k]   = t;
        out_idx[k]   = i;
        out_skip[k]  = rd_skip[k];
        if (rd_free[k]) begin
          held[k]--;
          total_freed[k]++;
          if (i == t.len - 1) begin
            check(!t.freed, $sformatf("port %0d tlp %0d freed twice", k, t.id));
            t.freed = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void record_history();
    for (int k = 0; k < PPL; k++) begin
      cum_written[k][cycle%HIST] = total_written[k];
      cum_freed[k][cycle%HIST]   = total_freed[k];
    end
  endfunction

  // Cycle engine
  initial begin
    wr_valid = '0;
    rd_valid = '0;
    for (int k = 0; k < PPL; k++) begin
      write_cur[k] = null;
      read_cur[k] = null;
      write_gap[k] = 0;
      read_pause[k] = 0;
      out_valid[k] = 1'b0;
      held[k] = 0;
      total_written[k] = 0;
      total_freed[k] = 0;
      stat_max_held[k] = 0;
      for (int h = 0; h < HIST; h++) begin
        cum_written[k][h] = 0;
        cum_freed[k][h]   = 0;
      end
    end
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
        take_responses();
        take_heads();
        check_occupancy();
        drive_writers();
        drive_readers();
        #1;
        sample_ready();
        record_history();
      end
    end
  end

  // Test control runs between the rising and falling edges
  task automatic step(int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  function automatic bit traffic_done();
    for (int k = 0; k < PPL; k++) begin
      if (write_queue[k].size() != 0 || write_cur[k] != null || head_wait[k].size() != 0)
        return 1'b0;
      if (read_queue[k].size() != 0 || read_cur[k] != null || out_valid[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done(string what);
    while (!traffic_done()) step(1);
    step(4);
    $display("cycle %0d: %s done", cycle, what);
  endtask

  task automatic final_checks();
    $display("%0d cells read in cut-through, %0d refusals of unwritten cells", stat_cut_through,
             stat_refused_unwritten);
    if (expect_cut_through) check(stat_cut_through > 0, "no cell was read in cut-through");
    for (int k = 0; k < PPL; k++) begin
      check(occ[k] == '0, $sformatf("port %0d occupancy %0d at the end", k, occ[k]));
      check(held[k] == 0, $sformatf("port %0d model holds %0d at the end", k, held[k]));
    end
    check(owner.size() == 0, $sformatf("%0d cells never freed", owner.size()));
    foreach (all_tlps[n]) begin
      check(all_tlps[n].freed, $sformatf(
            "port %0d tlp %0d never freed", all_tlps[n].port, all_tlps[n].id));
    end
    $display("%0d TLPs written and freed", all_tlps.size());
  endtask

  // Random traffic with every reader mode
  task automatic test_random(int cycles);
    read_delay_max = 60;
    gen_random = 1'b1;
    auto_read = 1'b1;
    for (int c = 0; c < cycles; c += 1000) begin
      step(1000);
      $display("cycle %0d: %0d passed, %0d failed, occupancy%s", cycle, passed, failed,
               held_list());
    end
    gen_random = 1'b0;
    long_pause_permille = 0;
    wait_done("random drain");
    for (int k = 0; k < PPL; k++)
      $display("port %0d peak model occupancy %0d", k, stat_max_held[k]);
  endtask

  // Clear the model when the buffer is reset
  function automatic void clear_model();
    for (int k = 0; k < PPL; k++) begin
      write_queue[k].delete();
      head_wait[k].delete();
      read_queue[k].delete();
      write_cur[k] = null;
      read_cur[k] = null;
      write_gap[k] = 0;
      read_pause[k] = 0;
      out_valid[k] = 1'b0;
      held[k] = 0;
      total_written[k] = 0;
      total_freed[k] = 0;
      for (int h = 0; h < HIST; h++) begin
        cum_written[k][h] = 0;
        cum_freed[k][h]   = 0;
      end
    end
    owner.delete();
    all_tlps.delete();
    wr_valid = '0;
    rd_valid = '0;
  endfunction

  // Reset in the middle of traffic, then write in the first cycle after it
  task automatic test_reset(int cycles);
    read_delay_max = 30;
    gen_random = 1'b1;
    auto_read = 1'b1;
    for (int round = 0; round < 3; round++) begin
      step(cycles / 4 + $urandom_range(500));
      $display("cycle %0d: reset in traffic, occupancy%s, %0d passed, %0d failed", cycle,
               held_list(), passed, failed);
      rst_n = 1'b0;
      clear_model();
      step(3);
      rst_n <= 1'b1;
      reset_cycle = cycle;
      @(negedge clk);
      #2;
      check(wr_valid != '0, "no write in the first cycle after reset");
      step(1);
    end
    step(cycles / 4);
    gen_random = 1'b0;
    long_pause_permille = 0;
    wait_done("reset drain");
  endtask

  // Pick held single-cell TLPs that lie in the lowest banks
  tlp_c pool[PPL][$];
  tlp_c late[PPL][$];

  function automatic void free_low_banks(int k, int count);
    for (int n = 0; n < count && pool[k].size() != 0; n++) begin
      int low = 0;
      for (int j = 1; j < pool[k].size(); j++) begin
        if (pool[k][j].head < pool[k][low].head) low = j;
      end
      read_queue[k].push_back(pool[k][low]);
      pool[k].delete(low);
    end
  endfunction

  // Fragmented free rows, then 17-cell TLPs
  task automatic test_frag();
    int banks[int];
    gen_random = 1'b0;
    auto_read = 1'b0;
    idle_pct = 0;
    long_pause_permille = 0;
    expect_cut_through = 1'b0;

    // Fill every port to its reservation with single cells
    for (int k = 0; k < PPL; k++) begin
      for (int n = 0; n < RES_CELLS; n++) begin
        tlp_c t = new_tlp(k, 1, 0, 1'b0, MODE_READ);
        write_queue[k].push_back(t);
        pool[k].push_back(t);
      end
    end
    wait_done("fill");
    for (int k = 0; k < PPL; k++) begin
      check(held[k] == RES_CELLS && occ[k] == BUF_OCC_W'(RES_CELLS), $sformatf(
            "port %0d not full after fill", k));
    end

    // Free 18 cells in the lowest banks, then send 17 + 1 cells
    for (int k = 0; k < PPL; k++) free_low_banks(k, 18);
    banks.delete();
    for (int k = 0; k < PPL; k++)
      foreach (read_queue[k][n]) banks[int'(read_queue[k][n].head)/BANK_ROWS] = 1;
    $display("cycle %0d: freeing 18 cells per port in %0d banks", cycle, banks.size());
    wait_done("free round 1");
    for (int k = 0; k < PPL; k++) begin
      tlp_c a = new_tlp(k, MAX_TLP_CELLS, 0, 1'b0, MODE_READ);
      tlp_c b = new_tlp(k, 1, 0, 1'b1, MODE_SKIP);
      write_queue[k].push_back(a);
      write_queue[k].push_back(b);
      late[k].push_back(a);
      late[k].push_back(b);
    end
    step(MAX_TLP_CELLS + 4);
    wait_done("write round 1");
    for (int k = 0; k < PPL; k++) begin
      check(held[k] == RES_CELLS, $sformatf("port %0d model %0d after round 1", k, held[k]));
    end

    // Free 34 more cells in the lowest banks
    for (int k = 0; k < PPL; k++) free_low_banks(k, 34);
    wait_done("free round 2");

    // Send two 17-cell TLPs back to back and read them twice in cut-through
    auto_read = 1'b1;
    for (int k = 0; k < PPL; k++) begin
      write_queue[k].push_back(new_tlp(k, MAX_TLP_CELLS, 0, 1'b0, MODE_TWICE));
      write_queue[k].push_back(new_tlp(k, MAX_TLP_CELLS, 0, 1'b1, MODE_TWICE));
    end
    wait_done("write round 2 with cut-through reads");
    auto_read = 1'b0;

    // Drain the rest, half by skip walks
    for (int k = 0; k < PPL; k++) begin
      foreach (pool[k][j]) begin
        pool[k][j].mode = (j % 2 == 0) ? MODE_SKIP : MODE_READ;
        read_queue[k].push_back(pool[k][j]);
      end
      foreach (late[k][j]) read_queue[k].push_back(late[k][j]);
    end
    wait_done("drain");
    for (int k = 0; k < PPL; k++) begin
      string where = "";
      int last_bank = -1;
      for (int i = 0; i < MAX_TLP_CELLS; i++) begin
        int bank = int'(late[k][0].addr[i]) / BANK_ROWS;
        if (bank != last_bank) where = {where, $sformatf(" %0d", bank)};
        last_bank = bank;
      end
      $display("port %0d 17-cell TLP after 18 frees went to banks%s", k, where);
    end
  endtask

  // Line rate on every port: 256-byte writes, readers close behind
  task automatic test_line_rate(int cycles);
    gen_random = 1'b1;
    auto_read = 1'b1;
    fixed_len = 9;
    max_gap = 4;
    idle_pct = 5;
    long_pause_permille = 0;
    read_delay_max = 40;
    skip_pct = 0;
    twice_pct = 0;
    nullify_pct = 0;
    step(2000);
    measure = 1'b1;
    for (int c = 0; c < cycles; c += 2000) begin
      step(2000);
      $display("cycle %0d: %0d requests, %0d refused", cycle, stat_requests, stat_refused);
    end
    measure = 1'b0;
    gen_random = 1'b0;
    wait_done("line-rate drain");
    $display("read requests %0d, refused %0d (%0d on unwritten cells, %0d on bank conflicts)",
             stat_requests, stat_refused, stat_measured_unwritten,
             stat_refused - stat_measured_unwritten);
    $display("read stall rate %0.4f, bank-conflict stall rate %0.4f",
             real'(stat_refused) / real'(stat_requests),
             real'(stat_refused - stat_measured_unwritten) / real'(stat_requests));
    $display("cells read %0d (%0.3f per port per cycle)", stat_cells_read,
             real'(stat_cells_read) / real'(PPL * cycles));
    check(stat_requests > 0, "no read requests measured");
  endtask

  // Reset and run
  initial begin
    string test;
    int cycles;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("bpsw_buf test %s, %0d ports per leaf", test, PPL);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    step(1);
    case (test)
      "random": test_random(cycles);
      "frag": test_frag();
      "linerate": test_line_rate(cycles);
      "reset": test_reset(cycles);
      default: $fatal(1, "unknown test %s", test);
    endcase
    final_checks();
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
