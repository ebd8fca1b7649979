// Packet buffer unit testbench

`timescale 1ns / 1ps

module bpsw_buf_tb;
  import bpsw_pkg::*;

  parameter int PORTS_PER_LEAF = 8;

  localparam int PPL = PORTS_PER_LEAF;
  localparam int COUNT_W = UNIT_W + 1;
  localparam int PAD = GROUP_UNITS - 1;
  localparam int WRITER_UNITS = 1;
  localparam int ALLOC_UNITS = GROUP_UNITS - 1;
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
    int written;
    bit nullify;
    bit early;
    mode_e mode;
    int gap;
    int read_delay;
    logic [CELL_W-1:0] data[MAX_TLP_CELLS];
    longint in_cycle[MAX_TLP_CELLS];
    int driven;
    bit head_known;
    buf_ptr_t head;
    buf_ptr_t ptr[MAX_TLP_CELLS];
    int done_cells;
  endclass

  // DUT connections
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PPL-1:0] wr_valid, wr_sop, wr_eop, wr_nullify;
  logic [PPL-1:0][CELL_W-1:0] wr_data;
  logic [PPL-1:0] wr_head_valid;
  buf_ptr_t [PPL-1:0] wr_head;
  logic [PPL-1:0] rd_valid, rd_skip, rd_ready, rd_rsp_valid, rd_nullify;
  buf_ptr_t [PPL-1:0] rd_ptr;
  logic [PPL-1:0][UNIT_W-1:0] rd_link;
  logic [PPL-1:0][CELL_W-1:0] rd_data;
  logic [PPL-1:0] done_valid;
  buf_ptr_t [PPL-1:0] done_ptr;
  logic [PPL-1:0][COUNT_W-1:0] units_used;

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
      .i_rd_ptr       (rd_ptr),
      .i_rd_skip      (rd_skip),
      .o_rd_ready     (rd_ready),
      .o_rd_link      (rd_link),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_data      (rd_data),
      .o_rd_nullify   (rd_nullify),
      .i_done_valid   (done_valid),
      .i_done_ptr     (done_ptr),
      .o_units_used   (units_used)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int next_id = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Stimulus knobs
  bit gen_random = 1'b0;
  int fixed_len = 0;
  int max_len = MAX_TLP_CELLS;
  int max_gap = 6;
  int idle_pct = 10;
  int read_delay_max = 40;
  int delay_pct = 33;
  int skip_pct = 15;
  int twice_pct = 10;
  int replay_pct = 5;
  int nullify_pct = 4;
  int early_pct = 4;
  int done_delay_max = 30;
  int done_pct = 100;
  bit done_in_order = 1'b0;
  bit done_newest_first = 1'b0;
  bit measure = 1'b0;
  bit gate_units = 1'b1;

  // Writer model
  tlp_c write_queue[PPL][$];
  tlp_c write_cur[PPL];
  int write_idx[PPL];
  int write_gap[PPL];
  tlp_c head_wait[PPL][$];
  tlp_c all_tlps[$];
  int live_cells[PPL];

  // Reader model
  tlp_c read_queue[PPL][$];
  tlp_c read_cur[PPL];
  int read_idx[PPL];
  int read_pass[PPL];
  buf_ptr_t read_ptr[PPL];
  bit read_need_link[PPL];
  bit link_due[PPL];
  bit rsp_due[PPL][2];
  tlp_c rsp_tlp[PPL][2];
  int rsp_idx[PPL][2];

  // Cells waiting to be reported done
  typedef struct {
    buf_ptr_t ptr;
    longint due;
    tlp_c tlp;
  } done_t;
  done_t done_pool[PPL][$];

  // Owner of every live cell, by port and pointer
  int owner[PPL][int];

  // Statistics
  longint stat_requests = 0;
  longint stat_bank_refusals = 0;
  longint stat_unwritten_refusals = 0;
  longint stat_cut_through = 0;
  longint stat_pad_reads = 0;
  longint stat_shared_units = 0;
  longint stat_shared_early = 0;
  longint stat_null_first_cell = 0;
  longint stat_shared_plain_end = 0;
  int stat_peak_units[PPL];

  function automatic tlp_c new_tlp(int port, int len, bit nullify, bit early, mode_e mode, int gap);
    tlp_c t = new();
    t.id = next_id++;
    t.port = port;
    t.len = len;
    t.nullify = nullify;
    t.early = early;
    t.written = early ? $urandom_range(len - 1, 1) : len;
    t.mode = mode;
    t.gap = gap;
    t.read_delay = ($urandom_range(99) < delay_pct) ? $urandom_range(read_delay_max) : 0;
    for (int i = 0; i < len; i++) begin
      t.data[i] = {$urandom(), $urandom(), $urandom(), $urandom(),
                   $urandom(), $urandom(), $urandom(), $urandom()};
    end
    all_tlps.push_back(t);
    return t;
  endfunction

  function automatic tlp_c random_tlp(int port);
    int len = (fixed_len != 0) ? fixed_len : $urandom_range(max_len, 1);
    int r = $urandom_range(99);
    mode_e mode = (r < skip_pct) ? MODE_SKIP : (r < skip_pct + twice_pct) ? MODE_TWICE : MODE_READ;
    bit early = len >= 2 && $urandom_range(99) < early_pct;
    bit nullify = !early && len >= 2 && $urandom_range(99) < nullify_pct;
    return new_tlp(port, len, nullify, early, mode, $urandom_range(max_gap));
  endfunction

  function automatic int key_of(buf_ptr_t ptr);
    return int'(ptr);
  endfunction

  // Take link and data responses of earlier reads
  function automatic void take_responses();
    for (int k = 0; k < PPL; k++) begin
      // Data of reads accepted two cycles ago
      check(rd_rsp_valid[k] == rsp_due[k][1], $sformatf(
            "port %0d response valid %0b, expected %0b", k, rd_rsp_valid[k], rsp_due[k][1]));
      if (rsp_due[k][1] && rd_rsp_valid[k]) begin
        tlp_c t = rsp_tlp[k][1];
        int i = rsp_idx[k][1];
        if (i < t.written) begin
          check(rd_data[k] === t.data[i], $sformatf(
                "port %0d tlp %0d cell %0d data mismatch", k, t.id, i));
        end
        if (i == t.len - 1) begin
          check(rd_nullify[k] === (t.nullify || t.early), $sformatf(
                "port %0d tlp %0d end nullify %0b", k, t.id, rd_nullify[k]));
        end
      end
      rsp_due[k][1] = rsp_due[k][0];
      rsp_tlp[k][1] = rsp_tlp[k][0];
      rsp_idx[k][1] = rsp_idx[k][0];
      rsp_due[k][0] = 1'b0;

      // Link of the read accepted last cycle
      if (link_due[k] && read_need_link[k]) begin
        read_ptr[k] = '{unit: rd_link[k], cell_idx: 1'b0};
        read_need_link[k] = 1'b0;
      end
      link_due[k] = 1'b0;
    end
  endfunction

  // Collect start-cell pointers
  function automatic void take_heads();
    for (int k = 0; k < PPL; k++) begin
      if (wr_head_valid[k]) begin
        check(head_wait[k].size() != 0, $sformatf("port %0d head without start cell", k));
        if (head_wait[k].size() != 0) begin
          tlp_c t = head_wait[k].pop_front();
          check(t.in_cycle[0] == cycle - BUF_HEAD_LAT, $sformatf(
                "port %0d head latency %0d", k, cycle - t.in_cycle[0]));
          check(wr_head[k].unit != UNIT_W'(PAD), $sformatf("port %0d head in the pad unit", k));
          t.head = wr_head[k];
          t.head_known = 1'b1;
          if (wr_head[k].cell_idx) stat_shared_units++;
          if (wr_head[k].cell_idx && t.early && t.written == 1) stat_shared_early++;
          read_queue[k].push_back(t);
        end
      end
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
          // Start only when the worst case of the new TLP still fits
          if (write_queue[k].size() != 0 && (!gate_units ||
              int'(units_used[k]) + (write_queue[k][0].len + 3) / 2 + 2 <= ALLOC_UNITS)) begin
            write_cur[k] = write_queue[k].pop_front();
            write_idx[k] = 0;
            head_wait[k].push_back(write_cur[k]);
          end
        end
      end
      if (write_cur[k] != null) begin
        tlp_c t = write_cur[k];
        int i = write_idx[k];
        bit last = (i == t.written - 1);
        wr_valid[k] = 1'b1;
        wr_sop[k] = (i == 0);
        wr_eop[k] = last && !t.early;
        wr_nullify[k] = last && (t.nullify || t.early);
        wr_data[k] = t.data[i];
        t.in_cycle[i] = cycle;
        t.driven = i + 1;
        live_cells[k]++;
        write_idx[k]++;
        if (last) begin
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
      rd_skip[k] = 1'b0;
      rd_ptr[k] = 'x;
      if (read_cur[k] == null && read_queue[k].size() != 0) begin
        tlp_c t = read_queue[k][0];
        if (cycle >= t.in_cycle[0] + longint'(t.read_delay)) begin
          void'(read_queue[k].pop_front());
          read_cur[k] = t;
          read_idx[k] = 0;
          read_pass[k] = 0;
          read_ptr[k] = t.head;
          read_need_link[k] = 1'b0;
        end
      end
      if (read_cur[k] == null || read_need_link[k]) continue;
      if ($urandom_range(99) < idle_pct) continue;
      rd_valid[k] = 1'b1;
      rd_ptr[k] = read_ptr[k];
      rd_skip[k] = read_cur[k].mode == MODE_SKIP;
    end
  endfunction

  // Drive one done cell per port, in random order among those due
  function automatic void drive_dones();
    for (int k = 0; k < PPL; k++) begin
      int pick = -1;
      done_valid[k] = 1'b0;
      done_ptr[k] = 'x;
      if ($urandom_range(99) >= done_pct) continue;
      for (int n = 0; n < done_pool[k].size(); n++) begin
        if (done_pool[k][n].due <= cycle && (pick < 0 || done_newest_first
            || $urandom_range(1) == 0)) begin
          pick = n;
          if (done_in_order) break;
        end
      end
      if (pick < 0) continue;
      begin
        done_t d = done_pool[k][pick];
        done_pool[k].delete(pick);
        done_valid[k] = 1'b1;
        done_ptr[k] = d.ptr;
        if (d.ptr.unit != UNIT_W'(PAD)) owner[k].delete(key_of(d.ptr));
        d.tlp.done_cells++;
        live_cells[k]--;
      end
    end
  endfunction

  // Record accepted reads
  function automatic void sample_ready();
    for (int k = 0; k < PPL; k++) begin
      if (!rd_valid[k]) continue;
      begin
        tlp_c t = read_cur[k];
        int i = read_idx[k];
        bit written = (i >= t.written) || (i < t.driven && t.in_cycle[i] <= cycle - 2);
        bit final_pass = t.mode != MODE_TWICE || read_pass[k] == 1;
        if (measure) stat_requests++;
        if (!rd_ready[k]) begin
          if (!written) stat_unwritten_refusals++;
          else if (measure) stat_bank_refusals++;
          continue;
        end
        check(written, $sformatf("port %0d tlp %0d cell %0d read before it was written", k, t.id,
                                 i));
        if (t.driven < t.written) stat_cut_through++;
        if (rd_ptr[k].unit == UNIT_W'(PAD)) begin
          stat_pad_reads++;
          check(i > 0 && (t.early || t.nullify), $sformatf(
                "port %0d tlp %0d cell %0d read from the pad unit", k, t.id, i));
        end else begin
          int key = key_of(rd_ptr[k]);
          int who = t.id * 32 + i;
          if (owner[k].exists(key) && owner[k][key] != who) begin
            check(0, $sformatf("port %0d tlp %0d cell %0d at %0h, which holds tlp %0d cell %0d", k,
                               t.id, i, key, owner[k][key] / 32, owner[k][key] % 32));
          end
          owner[k][key] = who;
        end
        t.ptr[i] = rd_ptr[k];
        link_due[k] = 1'b1;
        if (!rd_skip[k]) begin
          rsp_due[k][0] = 1'b1;
          rsp_tlp[k][0] = t;
          rsp_idx[k][0] = i;
        end

        // Replay the cell now and then, as a refused cell is read again
        if (!rd_skip[k] && $urandom_range(99) < replay_pct) continue;
        if (final_pass) begin
          done_pool[k].push_back('{rd_ptr[k], cycle + $urandom_range(done_delay_max), t});
        end
        if (i == t.len - 1 && !rd_ptr[k].cell_idx && rd_ptr[k].unit != UNIT_W'(PAD)) begin
          if (t.nullify) stat_null_first_cell++;
          else if (!t.early) stat_shared_plain_end++;
        end
        if (i == t.len - 1) begin
          if (!final_pass) begin
            read_pass[k] = 1;
            read_idx[k] = 0;
            read_ptr[k] = t.head;
          end else begin
            read_cur[k] = null;
          end
        end else begin
          read_idx[k]++;
          if (rd_ptr[k].cell_idx) begin
            read_need_link[k] = 1'b1;
          end else begin
            read_ptr[k].cell_idx = 1'b1;
          end
        end
      end
    end
  endfunction

  // Units held stay within what the live cells can explain
  function automatic void check_units();
    for (int k = 0; k < PPL; k++) begin
      if (int'(units_used[k]) > stat_peak_units[k]) stat_peak_units[k] = int'(units_used[k]);
      check(int'(units_used[k]) <= ALLOC_UNITS, $sformatf("port %0d holds %0d units", k,
                                                          units_used[k]));
    end
  endfunction

  // Cycle engine
  initial begin
    wr_valid = '0;
    rd_valid = '0;
    done_valid = '0;
    for (int k = 0; k < PPL; k++) begin
      write_cur[k] = null;
      read_cur[k] = null;
      write_gap[k] = 0;
      live_cells[k] = 0;
      stat_peak_units[k] = 0;
      link_due[k] = 0;
      rsp_due[k] = '{0, 0};
    end
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
        take_responses();
        take_heads();
        check_units();
        drive_writers();
        drive_readers();
        drive_dones();
        #1;
        sample_ready();
      end
    end
  end

  task automatic step(int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  function automatic bit traffic_done();
    for (int k = 0; k < PPL; k++) begin
      if (write_queue[k].size() != 0 || write_cur[k] != null || head_wait[k].size() != 0) return 0;
      if (read_queue[k].size() != 0 || read_cur[k] != null || done_pool[k].size() != 0) return 0;
      if (rsp_due[k][0] || rsp_due[k][1]) return 0;
    end
    return 1;
  endfunction

  task automatic wait_done(string what);
    longint start = cycle;
    while (!traffic_done() && cycle < start + 50_000) step(1);
    check(traffic_done(), $sformatf("%s did not drain", what));
    step(4);
    $display("cycle %0d: %s drained", cycle, what);
  endtask

  // Every cell is done and every unit back on the free list
  task automatic final_checks();
    for (int k = 0; k < PPL; k++) begin
      check(int'(units_used[k]) <= WRITER_UNITS, $sformatf(
            "port %0d holds %0d units at the end, at most the writer's open unit expected", k,
            units_used[k]));
      check(owner[k].size() == 0, $sformatf("port %0d: %0d cells never done", k, owner[k].size()));
    end
    foreach (all_tlps[n]) begin
      tlp_c t = all_tlps[n];
      check(t.done_cells == t.len, $sformatf(
            "port %0d tlp %0d has %0d of %0d cells done", t.port, t.id, t.done_cells, t.len));
    end
    $display("%0d TLPs written and freed, %0d started in a shared unit, %0d pad reads, %0d cut-through reads",
             all_tlps.size(), stat_shared_units, stat_pad_reads, stat_cut_through);
  endtask

  // Random traffic with every reader mode, early closes and random done order
  task automatic test_random(int cycles);
    gen_random = 1'b1;
    for (int c = 0; c < cycles; c += 2000) begin
      step(2000);
      $display("cycle %0d: %0d passed, %0d failed, %0d TLPs", cycle, passed, failed,
               all_tlps.size());
    end
    gen_random = 1'b0;
    wait_done("random traffic");
  endtask

  // Fill every group to its last unit with single cells, free half in both
  // orders, refill, then drain
  task automatic test_fill();
    int per_port;
    gen_random = 1'b0;
    idle_pct = 0;
    replay_pct = 0;
    done_pct = 0;
    gate_units = 1'b0;
    per_port = 2 * ALLOC_UNITS;
    for (int k = 0; k < PPL; k++) begin
      for (int n = 0; n < per_port; n++) write_queue[k].push_back(new_tlp(k, 1, 0, 0, MODE_READ, 0));
    end
    while (1) begin
      bit busy = 0;
      for (int k = 0; k < PPL; k++) busy |= write_queue[k].size() != 0 || read_queue[k].size() != 0
          || read_cur[k] != null;
      if (!busy) break;
      step(1);
    end
    step(4);
    for (int k = 0; k < PPL; k++) begin
      check(int'(units_used[k]) == ALLOC_UNITS, $sformatf(
            "port %0d holds %0d units when full, expected %0d", k, units_used[k], ALLOC_UNITS));
    end
    $display("cycle %0d: every group full with %0d single-cell TLPs a port", cycle, per_port);

    // Free the second cells of every unit first on even ports, the first cells first on odd ones
    for (int k = 0; k < PPL; k++) begin
      done_t keep[$];
      foreach (done_pool[k][n]) begin
        if (done_pool[k][n].ptr.cell_idx == 1'(k % 2)) keep.push_back(done_pool[k][n]);
        else keep.push_front(done_pool[k][n]);
      end
      done_pool[k] = keep;
    end
    done_in_order = 1'b1;
    done_pct = 100;
    wait_done("fill and free");
    done_in_order = 1'b0;
  endtask

  // Eight writers at line rate and eight readers following them
  task automatic test_linerate(int cycles);
    real rate;
    fixed_len = 9;
    max_gap = 2;
    idle_pct = 0;
    read_delay_max = 24;
    delay_pct = 100;
    skip_pct = 0;
    twice_pct = 0;
    replay_pct = 0;
    nullify_pct = 0;
    early_pct = 0;
    done_delay_max = 8;
    gen_random = 1'b1;
    step(500);
    measure = 1'b1;
    step(cycles);
    measure = 1'b0;
    gen_random = 1'b0;
    wait_done("line rate");
    rate = (stat_requests == 0) ? 1.0 : real'(stat_bank_refusals) / real'(stat_requests);
    $display("read stall rate (bank conflicts with the writer): %0d of %0d requests, %.4f",
             stat_bank_refusals, stat_requests, rate);
    check(stat_requests > longint'(cycles) * PPL / 2, "readers issued too few requests");
    check(stat_cut_through > 0, "no cell was read in cut-through");
    check(rate < 0.20, $sformatf("read stall rate %.4f is not below the 0.20 margin", rate));
  endtask

  // Short TLPs, so most units are shared by two, with many nullified ends and
  // early closes. Dones come in random order, then newest first.
  task automatic test_shared(int cycles);
    tlp_c t;
    for (int k = 0; k < PPL; k++) begin
      // Shared unit whose second TLP closes early in its first cell
      write_queue[k].push_back(new_tlp(k, 1, 0, 0, MODE_READ, 0));
      t = new_tlp(k, 3, 0, 1, MODE_READ, 0);
      t.written = 1;
      write_queue[k].push_back(t);

      // Nullified end in the first cell of a unit
      write_queue[k].push_back(new_tlp(k, 3, 1, 0, MODE_READ, 0));

      // Shared unit whose second TLP is walked, then read twice
      write_queue[k].push_back(new_tlp(k, 3, 0, 0, MODE_READ, 0));
      write_queue[k].push_back(new_tlp(k, 2, 1, 0, MODE_SKIP, 0));
      write_queue[k].push_back(new_tlp(k, 1, 0, 0, MODE_TWICE, 0));
    end
    max_len = 4;
    nullify_pct = 20;
    early_pct = 20;
    gen_random = 1'b1;
    for (int c = 0; c < cycles; c += 2000) begin
      done_newest_first = c >= cycles / 2;
      step(2000);
      $display("cycle %0d: %0d passed, %0d failed, %0d TLPs, dones %s", cycle, passed, failed,
               all_tlps.size(), done_newest_first ? "newest first" : "random");
    end
    gen_random = 1'b0;
    wait_done("shared units");
    done_newest_first = 1'b0;
    $display("%0d shared units closed early, %0d nullified ends in a first cell, %0d plain ends in a first cell",
             stat_shared_early, stat_null_first_cell, stat_shared_plain_end);
    check(stat_shared_early >= longint'(PPL), "too few shared units whose second TLP closes early");
    check(stat_null_first_cell >= longint'(PPL), "too few nullified ends in a first cell");
    check(stat_shared_plain_end >= longint'(PPL), "too few plain ends in a first cell");
  endtask

  // Reset in the middle of traffic, then write in the first cycle after it
  task automatic test_reset(int cycles);
    gen_random = 1'b1;
    for (int round = 0; round < 3; round++) begin
      step(cycles / 4 + $urandom_range(500));
      $display("cycle %0d: reset in traffic, %0d passed, %0d failed", cycle, passed, failed);
      rst_n = 1'b0;
      for (int k = 0; k < PPL; k++) begin
        write_queue[k].delete();
        head_wait[k].delete();
        read_queue[k].delete();
        done_pool[k].delete();
        owner[k].delete();
        write_cur[k] = null;
        read_cur[k] = null;
        write_gap[k] = 0;
        link_due[k] = 0;
        rsp_due[k] = '{0, 0};
      end
      all_tlps.delete();
      wr_valid = '0;
      rd_valid = '0;
      done_valid = '0;
      step(3);
      rst_n <= 1'b1;
      @(negedge clk);
      #2;
      check(wr_valid != '0, "no write in the first cycle after reset");
      step(1);
    end
    step(cycles / 4);
    gen_random = 1'b0;
    wait_done("reset");
  endtask

  initial begin
    string test;
    int cycles;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("buf test %s, %0d ports per leaf", test, PPL);
    step(3);
    rst_n <= 1'b1;
    step(2);
    case (test)
      "random": test_random(cycles);
      "fill": test_fill();
      "linerate": test_linerate(cycles);
      "reset": test_reset(cycles);
      "shared": test_shared(cycles);
      default: $fatal(1, "unknown test %s", test);
    endcase
    final_checks();
    if (failed != 0) $display("FAIL buf %s", test);
    else $display("PASS buf %s", test);
    $finish;
  end

  // Print the summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
