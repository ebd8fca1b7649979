// Top-level tests

class bpsw_tests;
  bpsw_env env;
  int num_ports;
  int ppl;
  bit stop_load;
  longint trickle_bytes;

  function new(bpsw_env env);
    this.env = env;
    num_ports = env.num_ports;
    ppl = env.ports_per_leaf;
  endfunction

  function int leaf_of(int p);
    return p / ppl;
  endfunction

  // Any port other than the given one, optionally on another leaf
  function int other_port(int src, bit other_leaf = 0);
    int dst;
    do dst = $urandom_range(num_ports - 1);
    while (dst == src || (other_leaf && leaf_of(dst) == leaf_of(src)));
    return dst;
  endfunction

  task start(int reset_cycles = 20);
    $display("[%0d] reset", env.cycle);
    env.apply_reset(reset_cycles);
    env.wait_cycles(10);
  endtask

  // Wait while a port has many TLPs queued
  task throttle(int port, int depth);
    longint start;
    start = env.cycle;
    while (env.rx[port].queued() > depth) begin
      if (env.cycle - start > 50000)
        env.give_up($sformatf("port %0d: queued TLPs not taken for 50000 cycles", port));
      env.wait_cycles(1);
    end
  endtask

  // Wait while a port has many TLPs of one class queued
  task throttle_class(int port, int cls, int depth);
    longint start;
    start = env.cycle;
    while (env.rx[port].queued_class(cls) > depth) begin
      if (env.cycle - start > 50000)
        env.give_up($sformatf("port %0d: queued class %0d TLPs not taken for 50000 cycles", port,
                              cls));
      env.wait_cycles(1);
    end
  endtask

  // Random TLP from src, addressed to dst where it has one
  function bpsw_tlp random_tlp(int src, int dst, bit allow_io = 1);
    bpsw_tlp tlp;
    tlp = new();
    tlp.max_payload_dw = env.model.port[src].mps_bytes() / 4;
    if (!tlp.randomize()) env.fail("randomize failed");
    if (!allow_io && tlp.kind inside {TK_IORD, TK_IOWR}) begin
      tlp.kind = TK_MRD;
      tlp.fill();
    end
    tlp.req_id = env.requester(src);
    if (tlp.cls() == CLS_P) env.number_posted(tlp, src);
    else {tlp.tag_hi, tlp.tag} = 10'($urandom);
    case (tlp.kind)
      TK_MRD, TK_MWR: tlp.addr = env.address_for(dst, tlp.addr64, 4 * tlp.length_dw());
      TK_FETCHADD, TK_SWAP, TK_CAS: tlp.addr = env.address_for(dst, tlp.addr64, 64) & ~64'h3f;
      TK_IORD, TK_IOWR: tlp.addr = {32'h0, 16'h1000, 16'($urandom) & 16'hfffc};
      TK_MSG, TK_MSGD: begin
        if (tlp.msg_route == MRT_BY_ID) tlp.msg_dw2 = {env.sec_bus_of(dst), 8'h00, 16'h0000};
        if (dst == 0 && tlp.msg_route == MRT_BY_ID) tlp.msg_route = MRT_TO_RC;
        if (src == 0 && tlp.msg_route == MRT_TO_RC) tlp.msg_route = MRT_LOCAL;
      end
      default: ;
    endcase
    if (tlp.cls() == CLS_NP) env.take_tag10(tlp);
    return tlp;
  endfunction

  // One posted write of a given size
  function bpsw_tlp write(int src, int dst, int dw, bit ro = 0, bit ido = 0, bit addr64 = 0);
    bpsw_tlp tlp;
    tlp = env.mem_request(TK_MWR, src, dst, dw, addr64);
    tlp.ro = ro;
    tlp.ido = ido;
    return tlp;
  endfunction

  function bpsw_tlp read(int src, int dst, int dw, bit ido = 0);
    bpsw_tlp tlp;
    tlp = env.mem_request(TK_MRD, src, dst, dw);
    tlp.ido = ido;
    return tlp;
  endfunction

  task run(string name);
    case (name)
      "top_smoke": smoke();
      "top_bringup": bringup();
      "top_random": random_traffic(0);
      "top_random_vc1": random_traffic(1);
      "top_reset_mid_traffic": reset_mid_traffic();
      "top_link_down_mid_tlp": link_down_mid_tlp();
      "top_ord_ro_burst": ord_ro_burst();
      "top_ord_multi_cpl": ord_multi_cpl();
      "top_np_credit_zero": np_credit_zero(0);
      "top_ido_two_req": ido_two_req();
      "top_seq_wrap": seq_wrap();
      "top_bcast": bcast();
      "top_cfg_cpl_starved": cfg_cpl_starved();
      "top_fill_credits": fill_credits();
      "top_nullify_credits": nullify_credits();
      "top_cas128_first": cas128_first();
      "top_link_cycle": link_cycle();
      "top_perf_latency": perf_latency();
      "top_perf_uniform": perf_load(0);
      "top_perf_perm": perf_load(1);
      "top_hdr_vectors": hdr_vectors();
      "top_malformed": malformed();
      "top_contain_reads_out": contain_reads_out();
      "top_ur_msi_under_load": ur_msi_under_load();
      "top_cfg_space": cfg_space();
      "top_vc0_stall_vc1_flow": vc0_stall_vc1_flow();
      "top_tc_vc_map": tc_vc_map();
      "top_window_rewrite_reads": window_rewrite_reads();
      "top_ord_local_read_after_write": read_after_held_writes(1, 0);
      "top_ord_read_after_waiting_write": read_after_held_writes(0, 1);
      "top_ord_ido_same_requester": ido_same_requester();
      "top_ord_flow_hash_collision": flow_hash_collision();
      "top_ord_rebind_pending_write": rebind_pending_write();
      "top_poisoned": poisoned();
      "top_contain_mid_tlp": contain_mid_tlp();
      "top_reset_first_cycle": reset_first_cycle();
      "top_ord_local_np_zero": np_credit_zero(1);
      "top_bcast_vc1_held": bcast_vc1_held();
      "top_pme_gather": pme_gather();
      "top_intx_collapse": intx_collapse();
      "top_mse_bme_toggle": mse_bme_toggle();
      "top_reserved_type": reserved_type();
      "top_ord_atomic_mix": ord_atomic_mix();
      "top_bcast_vc_off": bcast_vc_off();
      "top_intx_contained": intx_contained();
      "top_vc1_enable_np_ceiling": vc1_enable_np_ceiling();
      "top_ord_ro_atomic_pass": ro_atomic_pass();
      "top_ord_cpl_then_atomic": cpl_then_atomic();
      "top_ord_b4_pass": b4_pass();
      "top_p2p_redirect": p2p_redirect();
      "top_src_valid": source_validation();
      "top_vc_weights": vc_weights();
      "top_contained_np_injection": contained_np_injection();
      "top_bcast_cfg_wait": bcast_cfg_wait();
      "top_ecr_port0_hold": ecr_port0_hold();
      "top_ecr_mixed_sizes": ecr_mixed_sizes();
      "top_ecr_cut_short": ecr_cut_short();
      "top_ecr_np_zero": ecr_np_zero();
      "top_plsel_wait_slots": plsel_wait_slots();
      "top_plsel_conflict_room": plsel_conflict_room(1);
      "top_plsel_conflict_control": plsel_conflict_room(0);
      "top_linkup_ur_held": linkup_ur_held();
      "top_sb_swap_check": sb_swap_check();
      "top_sb_progress_check": sb_progress_check();
      "top_sb_stress_open_check": sb_stress_open_check();
      "top_stress": stress();
      "top_ecr_cpl_held_writes": ecr_cpl_held_writes();
      "top_ecr_cpl_held_two_vcs": ecr_cpl_held_two_vcs(0);
      "top_ecr_cpl_data_held_two_vcs": ecr_cpl_held_two_vcs(1);
      "top_vc_weights_remote_2_0": vc_weights_remote(2, 0);
      "top_vc_weights_remote_3_1": vc_weights_remote(3, 1);
      "top_vc_weights_remote_light": vc_weights_remote_light(0);
      "top_vc_weights_remote_idle": vc_weights_remote_light(1);
      "top_ecr_held_wait": ecr_held_wait();
      "top_ecr_small_window_cpl_stall": ecr_small_window(0, 0, 16, 256);
      "top_ecr_small_window_cpl_data_stall": ecr_small_window(0, 1, 16, 256);
      "top_ecr_small_window_p_stall": ecr_small_window(1, 0, 16, 256);
      "top_ecr_small_window_p_data_stall": ecr_small_window(1, 1, 16, 256);
      "top_ecr_window4_cpl_stall": ecr_small_window(0, 0, 4, 64);
      "top_ecr_window1_cpl_stall": ecr_small_window(0, 0, 1, 32);
      "top_ecr_vc1_window4_p_stall": ecr_small_window(1, 0, 4, 64);
      "top_ecr_vc1_window1_p_stall": ecr_small_window(1, 0, 1, 32);
      "top_ur_link_stamp": ur_link_stamp();
      "top_ur_kind6_stamp": ur_kind6_stamp();
      "top_ur_kind6_stamp_egress_first": ur_kind6_stamp_egress_first();
      "top_cfg_ur_stamp": cfg_ur_stamp();
      "top_reserved_fmt": reserved_fmt();
      "top_reset_repeat": reset_repeat();
      "top_ecr_spend_race": ecr_spend_race();
      "top_ecr_trickle_race": ecr_trickle_race();
      "top_ord_stream_planes": ord_stream_planes();
      "top_rdp_queue_full": rdp_queue_full();
      "top_ecr_converge_small_window": ecr_converge_small_window();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
    if (env.quiet()) env.check_credits_restored();
    env.sb.final_check();
    if ($test$plusargs("perf_probe")) show_hazards();
    $display("[%0d] posted bound: longest wait behind stalled NP requests %0d idle cycles, longest progress count %0d idle cycles with P credits (bound %0d)",
             env.cycle, env.sb.longest_stall, env.sb.longest_progress_wait, env.sb.stall_bound);
    $display("[%0d] equal predictions of one stream with another TLP between them: %0d", env.cycle,
             env.sb.ambiguous);
    env.check(env.sb.ambiguous == 0, $sformatf(
              "%0d deliveries matched one of two equal predictions that the ordering table keeps in order",
              env.sb.ambiguous));
  endtask

  // One write and one read across leaves
  task smoke();
    int src;
    int dst;
    start();
    env.enumerate();
    src = 1;
    dst = ppl + 1;
    $display("[%0d] write and read from port %0d to port %0d", env.cycle, src, dst);
    env.send(src, write(src, dst, 16));
    env.send(src, read(src, dst, 16));
    env.drain(5000, "smoke");
  endtask

  // Every pair of leaves and within a leaf
  task bringup();
    int reps[$];
    start();
    env.enumerate();
    for (int l = 0; l < 4; l++) begin
      reps.push_back(l * ppl);
      reps.push_back(l * ppl + ppl - 1);
    end
    foreach (reps[i]) begin
      foreach (reps[j]) begin
        int src;
        int dst;
        src = reps[i];
        dst = reps[j];
        if (src == dst) continue;
        env.send(src, write(src, dst, 1 + $urandom_range(127), 0, 0, $urandom_range(1)));
        env.send(src, read(src, dst, 1 + $urandom_range(255)));
      end
      $display("[%0d] traffic from port %0d queued", env.cycle, reps[i]);
      throttle(reps[i], 16);
    end
    env.drain(40000, "bringup");
  endtask

  // Random mixed traffic with throttled partners, optionally on few streams of both VCs
  task random_traffic(bit streams);
    int total;
    int partner[][2];
    foreach (env.rx[p]) begin
      env.rx[p].delay = 1 + $urandom_range(479);
      env.rx[p].idle_percent = $urandom_range(30);
      env.tx[p].return_delay = 10 + $urandom_range(200);
      env.tx[p].init_hdr[0][0] = 4 + $urandom_range(28);
      env.tx[p].init_data[0][0] = 32 + $urandom_range(480);
    end
    start();
    env.enumerate(1, 1, 2, 1);

    // Map the odd TCs to VC1 and give every port two destinations, one of them on another leaf
    if (streams) begin
      partner = new[num_ports];
      for (int p = 0; p < num_ports; p++) begin
        env.cfg_write(p, CFG_VC1_CTRL, 32'h8000_00aa);
        partner[p][0] = (p + ppl) % num_ports;
        partner[p][1] = leaf_of(p) * ppl + (p + 1) % ppl;
      end
      $display("[%0d] TC1, TC3, TC5 and TC7 on VC1, two destinations and four TCs a port",
               env.cycle);
    end

    // Number of TLPs, from +tlps if given
    if (!$value$plusargs("tlps=%d", total)) total = 200 * num_ports;
    $display("[%0d] %0d random TLPs to send", env.cycle, total);
    for (int n = 0; n < total; n++) begin
      int src;
      int dst;
      src = $urandom_range(num_ports - 1);
      if (streams) begin
        bpsw_tlp tlp;
        dst = partner[src][$urandom_range(1)];
        tlp = random_tlp(src, dst);
        if (!(tlp.kind inside {TK_IORD, TK_IOWR})) tlp.tc = 3'($urandom_range(3));
        env.send(src, tlp);
      end else begin
        dst = other_port(src);
        env.send(src, random_tlp(src, dst));
      end
      if (n % 8 == 7) begin
        throttle(src, 24);
        env.wait_cycles(1);
      end
      if (n % 512 == 511) $display("[%0d] %0d random TLPs queued", env.cycle, n + 1);

      // Mix in configuration reads and broadcasts from port 0
      if (n % 193 == 0) begin
        bpsw_tlp tlp;
        tlp = new();
        tlp.kind = TK_CFGRD1;
        tlp.len_dw = 1;
        tlp.fill();
        tlp.req_id = 16'h0000;
        tlp.tag = env.take_tag(16'h0000);
        tlp.tgt_id = env.function_id(1 + $urandom_range(num_ports - 2));
        tlp.reg_num = 10'($urandom_range('h18c / 4));
        env.send(0, tlp);
        tlp = new();
        tlp.kind = TK_MSGD;
        tlp.len_dw = 11'(1 + $urandom_range(15));
        tlp.fill();
        tlp.msg_route = MRT_BCAST;
        tlp.tc = 3'($urandom_range(7));
        env.send(0, tlp);
      end
      if (n % 997 == 0) begin
        int port;
        port = $urandom_range(num_ports - 1);
        env.tx[port].set_mode(0, $urandom_range(2), PC_HOLD);
        fork
          begin
            env.wait_cycles(300 + $urandom_range(1500));
            env.tx[port].set_all(PC_FINITE);
          end
        join_none
      end
    end
    env.drain(100000, "random");
    $display("[%0d] delivered %0d, passes examined %0d, %0d of them on VC1", env.cycle,
             env.sb.delivered, env.sb.ordering_checks, env.sb.ordering_checks_vc1);
    env.check(env.sb.ordering_checks_vc1 != 0, "no pass on VC1 was examined");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it ends
  task reset_mid_traffic();
    bpsw_tlp probe;
    bit [25:0] key;
    start();
    env.enumerate();
    for (int n = 0; n < 40 * num_ports; n++) begin
      int src;
      src = $urandom_range(1, num_ports - 1);
      env.send(src, write(src, other_port(src), 1 + $urandom_range(127)));
    end
    env.wait_cycles(300);
    $display("[%0d] reset asserted with %0d TLPs outstanding", env.cycle, env.sb.outstanding());
    env.note_reset();
    env.rst_n = 0;
    foreach (env.rx[p]) begin
      env.rx[p].flush();
      void'(env.rx[p].abort());
      env.rx[p].delay = 1;
    end
    for (int p = 0; p < num_ports; p++) begin
      env.tx[p].restart();
      env.completer[p].jobs = {};
      env.sb.relax_port(p);
    end

    // Beats presented during reset must be discarded
    env.drive_in_reset = 1;
    for (int n = 0; n < 4; n++) env.send(1, write(1, 2, 16));
    env.wait_cycles(30);
    env.drive_in_reset = 0;
    foreach (env.rx[p]) begin
      env.rx[p].flush();
      void'(env.rx[p].abort());
      env.rx[p].restart_counters();
    end
    env.model.reset();
    env.busy_tag.delete();

    // Queue a configuration read so it is the first beat after reset
    probe = new();
    probe.kind = TK_CFGRD0;
    probe.len_dw = 1;
    probe.fill();
    probe.req_id = 16'h0000;
    probe.tag = env.take_tag(16'h0000);
    probe.tgt_id = 16'h0000;
    probe.reg_num = 0;
    env.send(0, probe);
    key = env.txn_key(probe);
    env.rst_n = 1;
    env.wait_cycles(2);
    $display("[%0d] reset released, probe entered at cycle %0d", env.cycle, probe.in_cycle);
    env.drain(4000, "first access after reset");
    env.check(env.host_status.exists(key) && env.host_status[key] == CPL_SC,
              "configuration read in the first cycle after reset was not completed");
    env.enumerate();
    for (int n = 0; n < 20 * num_ports; n++) begin
      int src;
      src = $urandom_range(num_ports - 1);
      env.send(src, write(src, other_port(src), 1 + $urandom_range(63)));
      if (n % 4 == 0) env.send(src, read(src, other_port(src), 1 + $urandom_range(63)));
    end
    env.drain(40000, "traffic after reset");
  endtask

  // Link down in the middle of a cut-through write
  task link_down_mid_tlp();
    int src;
    int dst;
    int credit_before;
    start();
    env.enumerate();
    src = 1;
    dst = 2 * ppl + 1;
    for (int round = 0; round < 4; round++) begin
      bpsw_tlp big;
      big = write(src, dst, 128, 0, 0, 1);
      env.send(src, big);
      while (env.rx[src].current != big) env.wait_cycles(1);
      env.wait_cycles(3 + round);
      $display("[%0d] round %0d: link of port %0d down in mid-TLP", env.cycle, round, src);
      env.set_link(src, 0);
      env.wait_cycles(50);

      // Keep traffic on the same path while the link is down
      for (int n = 0; n < 20; n++) env.send(ppl, write(ppl, dst, 128, 0, 0, 1));
      env.drain(20000, "traffic beside the downed port");
      env.set_link(src, 1);
      env.wait_cycles(20);

      // Credits must be whole again: send well over one advertisement
      for (int n = 0; n < 120; n++) env.send(src, write(src, other_port(src, 1), 128, 0, 0, 1));
      env.drain(40000, "traffic after link-up");
    end
    env.check(env.tx[dst].nullified <= 4, "more nullified TLPs than aborted ones");
    $display("[%0d] nullified at port %0d: %0d", env.cycle, dst, env.tx[dst].nullified);
  endtask

  // Non-RO write and a read after a burst of sprayed RO writes
  task ord_ro_burst();
    start();
    env.enumerate(1, 0);
    for (int round = 0; round < 40; round++) begin
      int src;
      int dst;
      src = $urandom_range(num_ports - 1);
      dst = other_port(src, 1);

      // Congest planes with traffic from the rest of the leaf
      for (int k = 0; k < ppl; k++) begin
        int other;
        other = leaf_of(src) * ppl + k;
        if (other == src) continue;
        for (int n = 0; n < 6; n++) env.send(other, write(other, other_port(other, 1), 128));
      end
      for (int n = 0; n < 24; n++) env.send(src, write(src, dst, 1 + $urandom_range(127), 1));
      env.send(src, write(src, dst, 1 + $urandom_range(15)));
      env.send(src, read(src, dst, 1 + $urandom_range(15)));
      env.send(src, write(src, dst, 4, 1));
      env.send(src, write(src, dst, 4));
      if (round % 8 == 7) $display("[%0d] round %0d queued", env.cycle, round + 1);
      throttle(src, 8);
    end
    env.drain(60000, "RO bursts");
    $display("[%0d] passes examined %0d", env.cycle, env.sb.ordering_checks);
  endtask

  // One read answered by many completions, interleaved with other tags
  task ord_multi_cpl();
    start();
    env.enumerate();
    foreach (env.completer[p]) begin
      env.completer[p].max_chunk = 64;
      env.completer[p].queue_limit = 16;
    end
    for (int round = 0; round < 12; round++) begin
      int dst;
      dst = other_port(0);
      for (int n = 0; n < 6; n++) begin
        bpsw_tlp rd;
        rd = read(0, dst, n == 0 ? 1024 : 8 + $urandom_range(120));
        env.send(0, rd);
        env.send(0, write(0, dst, 1 + $urandom_range(31)));
      end
      for (int n = 0; n < 4; n++) begin
        int src;
        src = other_port(0);
        env.send(src, read(src, 0, 64 + $urandom_range(192)));
      end
      throttle(0, 8);
    end
    env.drain(80000, "multi-completion reads");
  endtask

  // Egress NP credits held at zero for thousands of cycles, on another leaf or the same one
  task np_credit_zero(bit local_dst);
    int src;
    int dst;
    int reads;
    src = local_dst ? ppl : 1;
    dst = ppl + 1;
    env.tx[dst].init_hdr[0][CLS_NP] = 0;
    start();
    env.enumerate();
    env.sb.posted_bound = 2000;

    // Keep the egress below its link rate, so that only a stall can break the bound
    foreach (env.rx[p]) env.rx[p].pace = 1;
    $display("[%0d] NP header credits of port %0d held at zero, requests from port %0d", env.cycle,
             dst, src);

    // Reads that stall on the egress, then posted traffic behind them
    reads = 0;
    for (int n = 0; n < 16; n++) begin
      int other;
      env.send(src, read(src, dst, 1 + $urandom_range(15)));
      other = other_port(dst);
      env.send(other, read(other, dst, 4));
      reads += 2;
    end
    for (int n = 0; n < 600; n++) begin
      int other;
      env.send(src, write(src, dst, 1 + $urandom_range(63)));
      env.send(src, write(src, other_port(src), 1 + $urandom_range(127)));
      if (n % 2 == 0) begin
        other = other_port(src);
        env.send(other, write(other, dst, 16));
      end
      throttle_class(src, CLS_P, 8);
      if (n % 100 == 99) $display("[%0d] %0d rounds queued", env.cycle, n + 1);
    end
    env.wait_cycles(4000);
    env.check(env.tx[dst].tlps_cls[CLS_NP] == 0, "NP TLPs left a port with no NP header credits");
    env.check(env.sb.outstanding_at(dst) <= reads, $sformatf(
              "port %0d: %0d TLPs outstanding while only %0d reads should wait for NP credits",
              dst, env.sb.outstanding_at(dst), reads));
    $display("[%0d] releasing NP credits of port %0d", env.cycle, dst);
    env.tx[dst].grant(0, CLS_NP, 32, 0);
    env.drain(60000, "NP credit release");
  endtask

  // IDO writes from two requesters over one port pair
  task ido_two_req();
    int src;
    int dst;
    bit [15:0] requester[2];
    start();
    env.enumerate(0, 1);
    src = 1;
    dst = 2 * ppl + 1;
    requester[0] = {env.sec_bus_of(src), 8'h00};
    requester[1] = {env.sec_bus_of(src) + 8'd1, 8'h08};
    for (int n = 0; n < 600; n++) begin
      bpsw_tlp tlp;
      int who;
      who = $urandom_range(1);
      tlp = write(src, dst, 1 + $urandom_range(127), 0, $urandom_range(3) != 0);
      tlp.req_id = requester[who];
      env.send(src, tlp);
      if (n % 50 == 0) begin
        bpsw_tlp rd;
        rd = read(src, dst, 4, 1);
        env.send(src, rd);
      end
      if (n % 4 == 0) begin
        int other;
        other = leaf_of(src) * ppl + (src + 1) % ppl;
        env.send(other, write(other, other_port(other, 1), 128));
      end
      throttle(src, 12);
    end
    env.drain(60000, "IDO writes");
    $display("[%0d] passes examined %0d", env.cycle, env.sb.ordering_checks);
  endtask

  // P credits of one egress held while many TLPs pass to other ports
  task seq_wrap();
    int src;
    int dst;
    src = 1;
    dst = 3 * ppl + 1;
    env.tx[dst].init_hdr[0][CLS_P] = 0;
    start();
    env.enumerate();
    env.send(src, write(src, dst, 8));
    for (int n = 0; n < 300; n++) begin
      int other;
      do other = other_port(src); while (other == dst);
      if (n % 3 == 0) env.send(src, read(src, other, 4));
      else env.send(src, write(src, other, 1 + $urandom_range(31)));
      throttle(src, 12);
    end
    env.send(src, read(src, dst, 4));
    env.send(src, write(src, dst, 4));
    env.wait_cycles(3000);
    env.check(env.sb.outstanding_at(dst) == 3, $sformatf(
              "port %0d: %0d TLPs outstanding while its P credits are held (expected the write, the read behind it and the last write)",
              dst, env.sb.outstanding_at(dst)));
    $display("[%0d] releasing P credits of port %0d", env.cycle, dst);
    env.tx[dst].grant(0, CLS_P, 32, 0);
    env.drain(40000, "held write and read");
  endtask

  // Broadcast from port 0 followed at once by writes from port 0
  task bcast();
    start();
    env.enumerate();
    for (int round = 0; round < 24; round++) begin
      bpsw_tlp msg;
      msg = new();
      msg.kind = round % 2 ? TK_MSGD : TK_MSG;
      msg.len_dw = round % 2 ? 11'(1 + $urandom_range(31)) : 0;
      msg.fill();
      msg.msg_route = MRT_BCAST;
      msg.req_id = 16'h0000;
      env.send(0, msg);
      for (int n = 0; n < 8; n++) env.send(0, write(0, other_port(0), 1 + $urandom_range(63)));
      throttle(0, 4);
    end
    env.drain(60000, "broadcasts");
  endtask

  // Configuration reads while the Cpl credits of port 0 are all outstanding
  task cfg_cpl_starved();
    bit [31:0] data;
    env.tx[0].init_hdr[0][CLS_CPL] = 8;
    start();
    env.enumerate();
    env.tx[0].set_mode(0, CLS_CPL, PC_HOLD);
    for (int n = 0; n < 48; n++) begin
      int dst;
      dst = other_port(0);
      env.send(0, read(0, dst, 4));
    end
    env.wait_cycles(1500);
    $display("[%0d] port 0 Cpl credits available: %0d headers", env.cycle,
             env.tx[0].available_hdr(0, CLS_CPL));
    for (int n = 0; n < 8; n++) begin
      bpsw_tlp cfg;
      cfg = new();
      cfg.kind = TK_CFGRD1;
      cfg.len_dw = 1;
      cfg.fill();
      cfg.req_id = 16'h0000;
      cfg.tag = env.take_tag(16'h0000);
      cfg.tgt_id = env.function_id(1 + n % (num_ports - 1));
      cfg.reg_num = 10'(CFG_BUS / 4);
      env.send(0, cfg);

      // An unroutable read as well, answered with UR
      env.send(0, env.mem_request(TK_MRD, 0, 0, 1));
    end
    env.wait_cycles(1500);
    $display("[%0d] releasing Cpl credits of port 0", env.cycle);
    env.tx[0].set_mode(0, CLS_CPL, PC_FINITE);
    env.drain(40000, "starved completions");
  endtask

  // Fill every class's advertised credits on all ports of a leaf
  task fill_credits();
    int leaf;
    int first;
    start();
    env.enumerate(1, 1, 2, 1);
    leaf = 1;
    first = leaf * ppl;
    for (int k = 0; k < ppl; k++) env.rx[first + k].delay = 1;

    // Let posted credit alone climb to its ceiling on every port of the leaf, nothing stored
    $display("[%0d] posted writes from ports %0d to %0d, then idle", env.cycle, first,
             first + ppl - 1);
    for (int k = 0; k < ppl; k++) begin
      env.rx[first + k].clear_peaks();
      for (int n = 0; n < 4; n++)
        env.send(first + k, write(first + k, other_port(first + k, 1), 64, 0, 0, 1));
    end
    env.wait_cycles(400);
    for (int k = 0; k < ppl; k++) begin
      int src;
      src = first + k;
      $display("[%0d] port %0d: posted credit outstanding reached %0d/%0d", env.cycle, src,
               env.rx[src].peak_hdr[0][CLS_P], env.rx[src].peak_data[0][CLS_P]);
      env.check(env.rx[src].peak_hdr[0][CLS_P] >= bpsw_env::ceiling_hdr(CLS_P) &&
                env.rx[src].peak_data[0][CLS_P] >= bpsw_env::ceiling_data(CLS_P), $sformatf(
                "port %0d: posted credit of an active class peaked at %0d/%0d, below its ceiling %0d/%0d",
                src, env.rx[src].peak_hdr[0][CLS_P], env.rx[src].peak_data[0][CLS_P],
                bpsw_env::ceiling_hdr(CLS_P), bpsw_env::ceiling_data(CLS_P)));
    end

    // Every class of both VCs active at once, the partner taking every credit given
    $display("[%0d] all six classes from every port of leaf %0d, egress held", env.cycle, leaf);
    foreach (env.tx[p]) env.tx[p].set_all(PC_HOLD);
    foreach (env.completer[p]) env.completer[p].silent = 1;
    for (int k = 0; k < ppl; k++) begin
      int src;
      src = first + k;
      env.rx[src].clear_peaks();
      for (int n = 0; n < 80; n++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          int dst;
          bpsw_tlp tlp;
          bit [2:0] tc;
          tc = v ? 3'(4 + $urandom_range(3)) : 3'($urandom_range(3));
          dst = other_port(src, 1);
          tlp = write(src, dst, n % 3 == 0 ? 1 : 64, 0, 0, 1);
          tlp.tc = tc;
          env.send(src, tlp);
          tlp = read(src, dst, 16);
          tlp.tc = tc;
          env.send(src, tlp);
          tlp = new();
          tlp.kind = TK_CPLD;
          tlp.len_dw = n % 3 == 1 ? 1 : 64;
          tlp.fill();
          tlp.tc = tc;
          tlp.cpl_id = {env.sec_bus_of(src), 8'h00};
          tlp.req_id = env.requester(dst);
          tlp.tag = 8'($urandom);
          tlp.byte_count = 12'(4 * tlp.len_dw);
          env.send(src, tlp);
        end
      end
    end
    wait_stalled(first, 1000);
    for (int k = 0; k < ppl; k++) begin
      int src;
      src = first + k;
      $display("[%0d] port %0d sent %0d TLPs, %0d still queued; peak outstanding VC0 %0d/%0d %0d/%0d %0d/%0d, VC1 %0d/%0d %0d/%0d %0d/%0d",
               env.cycle, src, env.rx[src].sent, env.rx[src].queued(),
               env.rx[src].peak_hdr[0][0], env.rx[src].peak_data[0][0],
               env.rx[src].peak_hdr[0][1], env.rx[src].peak_data[0][1],
               env.rx[src].peak_hdr[0][2], env.rx[src].peak_data[0][2],
               env.rx[src].peak_hdr[1][0], env.rx[src].peak_data[1][0],
               env.rx[src].peak_hdr[1][1], env.rx[src].peak_data[1][1],
               env.rx[src].peak_hdr[1][2], env.rx[src].peak_data[1][2]);
    end
    $display("[%0d] releasing egress credits and completers", env.cycle);
    foreach (env.tx[p]) env.tx[p].set_all(PC_FINITE);
    foreach (env.completer[p]) env.completer[p].silent = 0;
    env.drain(120000, "filled credits");
    env.check_credits_restored();
  endtask

  // Wait until the ports of a leaf have sent nothing for a while
  task wait_stalled(int first, int quiet_cycles);
    longint last_sent;
    longint still;
    longint start;
    last_sent = -1;
    still = 0;
    start = env.cycle;
    while (still < quiet_cycles) begin
      longint total;
      total = 0;
      for (int k = 0; k < ppl; k++) total += env.rx[first + k].sent;
      if (total == last_sent) still += 16;
      else still = 0;
      last_sent = total;
      if (env.cycle - start > 60000) begin
        env.fail("ports kept sending for 60000 cycles with every egress held");
        return;
      end
      env.wait_cycles(16);
    end
    $display("[%0d] leaf stalled after %0d cycles", env.cycle, env.cycle - start);
  endtask

  // Nullified TLPs to one egress must not leak its posted credits
  task nullify_credits();
    int src;
    int dst;
    src = 1;
    dst = ppl + 1;
    env.tx[dst].init_hdr[0][CLS_P] = 8;
    env.tx[dst].init_data[0][CLS_P] = 160;
    start();
    env.enumerate();
    for (int n = 0; n < 200; n++) begin
      bpsw_tlp bad;
      bad = write(src, dst, 128, 0, 0, 1);
      bad.body_dw = 96 + $urandom_range(31);
      env.send(src, bad);
      if (n % 4 == 0) env.send(src, write(src, dst, 4));
      throttle(src, 6);
    end
    env.drain(60000, "nullified writes");
    $display("[%0d] port %0d: %0d nullified, %0d delivered", env.cycle, dst,
             env.tx[dst].nullified, env.tx[dst].tlps);
    for (int n = 0; n < 100; n++) env.send(src, write(src, dst, 128, 0, 0, 1));
    env.drain(60000, "writes after the nullified ones");
  endtask

  // A 128-bit CAS as the first NP after link-up
  task cas128_first();
    int src;
    int dst;
    start();
    env.enumerate();
    src = 2;
    dst = ppl + 2;
    env.set_link(src, 0);
    env.wait_cycles(200);
    env.set_link(src, 1);
    env.wait_cycles(5);
    begin
      bpsw_tlp cas;
      cas = env.mem_request(TK_CAS, src, dst, 8);
      cas.addr = cas.addr & ~64'h3f;
      env.send(src, cas);
    end
    env.drain(5000, "CAS after link-up");
    for (int n = 0; n < 30; n++) begin
      bpsw_tlp cas;
      cas = env.mem_request(TK_CAS, src, other_port(src), 8);
      cas.addr = cas.addr & ~64'h3f;
      env.send(src, cas);
    end
    env.drain(20000, "CAS stream");
  endtask

  // Link down and up with stored traffic
  task link_cycle();
    int dst;
    start();
    env.enumerate();
    dst = ppl + 1;
    for (int round = 0; round < 3; round++) begin
      env.tx[dst].set_all(PC_HOLD);
      for (int n = 0; n < 40; n++) begin
        int src;
        src = other_port(dst);
        env.send(src, write(src, dst, 1 + $urandom_range(63)));
        if (n % 4 == 0) env.send(src, read(src, dst, 4));
      end
      env.wait_cycles(1000);
      $display("[%0d] round %0d: link of port %0d down with stored traffic", env.cycle, round, dst);
      env.set_link(dst, 0);
      env.wait_cycles(500);
      env.tx[dst].set_all(PC_FINITE);
      env.set_link(dst, 1);
      env.wait_cycles(50);
      env.drain(20000, "stored traffic after link-up");
      for (int n = 0; n < 100; n++) begin
        int src;
        src = other_port(dst);
        env.send(src, write(src, dst, 1 + $urandom_range(127)));
        env.send(dst, write(dst, src, 1 + $urandom_range(127)));
        if (n % 8 == 0) env.send(dst, read(dst, src, 8));
      end
      env.drain(40000, "traffic through the restarted link");
    end
  endtask

  // Zero-load latency across leaves
  task perf_latency();
    longint worst;
    foreach (env.tx[p]) env.tx[p].set_all(PC_INFINITE);
    start();
    env.enumerate();
    worst = 0;
    for (int n = 0; n < 8; n++) begin
      bpsw_tlp tlp;
      int src;
      int dst;
      src = (n % 4) * ppl + 1;
      dst = ((n % 4 + 1 + n / 4) % 4) * ppl + 1;
      env.drain(2000, "idle before probe");
      env.wait_cycles(200);
      tlp = write(src, dst, n % 2 ? 64 : 1);
      env.probe_latency = -1;
      env.probe_serial = env.sb.serial_next;
      env.send(src, tlp);
      env.drain(2000, "probe");
      $display("[%0d] port %0d -> %0d: %0d cycles", env.cycle, src, dst, env.probe_latency);
      if (env.probe_latency < 0) env.fail("latency probe was not delivered");
      if (env.probe_latency > worst) worst = env.probe_latency;
    end
    $display("zero-load latency across leaves: %0d cycles (target at most 36)", worst);
    env.check(worst <= 36 && worst > 0, $sformatf("latency %0d cycles misses the target of 36",
                                                  worst));
  endtask

  // Egress utilization with 256-byte posted writes
  task perf_load(bit permutation);
    longint bytes_before[];
    longint window;
    longint warm;
    longint window_start;
    longint window_stop;
    longint load_start;
    longint sent_before[];
    real offered;
    real measured;
    real target;
    foreach (env.tx[p]) env.tx[p].set_all(PC_INFINITE);
    start();
    env.enumerate();
    foreach (env.rx[p]) begin
      env.rx[p].delay = 480;
      env.rx[p].pace = 1;
    end
    target = permutation ? 0.85 : 0.92;
    warm = 4000;
    window = 20000;
    bytes_before = new[num_ports];
    sent_before = new[num_ports];

    // A window given on the command line is shared with the per-hop probe
    if ($value$plusargs("perf_start=%d", window_start) &&
        $value$plusargs("perf_stop=%d", window_stop)) begin
      if (window_stop - window_start != window)
        env.fail($sformatf("measurement window %0d to %0d is not %0d cycles", window_start,
                           window_stop, window));
    end else begin
      window_start = -1;
    end

    // Start the load so that the warm-up ends where the window begins
    if (window_start >= 0) begin
      if (env.cycle > window_start - warm)
        env.fail($sformatf("set-up ends at cycle %0d, too late for a %0d-cycle warm-up before cycle %0d",
                           env.cycle, warm, window_start));
      while (env.cycle < window_start - warm) env.wait_cycles(1);
    end
    stop_load = 0;
    fork
      begin
        while (!stop_load) begin
          for (int p = 0; p < num_ports; p++) begin
            while (env.rx[p].queued() < 6) begin
              int dst;
              dst = permutation ? (p + ppl) % num_ports : other_port(p);
              env.send(p, write(p, dst, 64, 0, 0, 1));
            end
          end
          env.wait_cycles(4);
        end
      end
    join_none
    load_start = env.cycle;
    env.wait_cycles(int'(warm));
    while (window_start >= 0 && env.cycle < window_start) env.wait_cycles(1);
    foreach (env.tx[p]) bytes_before[p] = env.tx[p].bytes;
    foreach (env.rx[p]) sent_before[p] = env.rx[p].sent_bytes;
    $display("[%0d] warm-up of %0d cycles done, measuring over %0d cycles", env.cycle,
             env.cycle - load_start, window);
    for (int k = 0; k < 10; k++) begin
      env.wait_cycles(int'(window / 10));
      $display("[%0d] %0d%% of the window, utilization so far %0.1f%%", env.cycle, 10 * (k + 1),
               100.0 * env.utilization(bytes_before, (k + 1) * window / 10));
    end
    measured = env.utilization(bytes_before, window);
    stop_load = 1;
    offered = 0;
    foreach (env.rx[p]) offered += real'(env.rx[p].sent_bytes - sent_before[p]);
    offered = offered / (26.25 * real'(window) * real'(num_ports));
    $display("ingress load offered over the window: %0.1f%% of link rate", 100.0 * offered);
    $display("%s egress utilization: %0.1f%% (target at least %0.0f%%)",
             permutation ? "permutation" : "uniform random", 100.0 * measured, 100.0 * target);
    env.check(measured >= target, "utilization misses the target");
    foreach (env.rx[p]) env.rx[p].flush();
    env.drain(40000, "load drain");
  endtask

  // Writes held at a port with no P credits, then a read and passing writes behind them
  task read_after_held_writes(bit local_dst, bit with_passers);
    int src;
    int dst;
    src = 1;
    dst = local_dst ? (src / ppl) * ppl + (src % ppl + 1) % ppl : 2 * ppl + 1;
    env.tx[dst].init_hdr[0][CLS_P] = 0;
    env.tx[dst].set_mode(0, CLS_P, PC_HOLD);
    start();
    env.enumerate(1, 1);
    for (int round = 0; round < 6; round++) begin
      bpsw_tlp held[$];
      int data;
      $display("[%0d] round %0d: writes from port %0d held at port %0d", env.cycle, round, src, dst);
      for (int n = 0; n < 12; n++) held.push_back(write(src, dst, 64, 0, 0, 1));
      foreach (held[i]) env.send(src, held[i]);
      env.wait_cycles(400);
      env.send(src, read(src, dst, 4));
      if (with_passers) begin
        bpsw_tlp tlp;
        tlp = write(src, dst, 8, 0, 1);
        tlp.req_id = tlp.req_id ^ 16'h0008;
        held.push_back(tlp);
        env.send(src, tlp);
        for (int n = 0; n < 4; n++) begin
          tlp = write(src, dst, 8, 1);
          held.push_back(tlp);
          env.send(src, tlp);
        end
      end
      env.wait_cycles(1500);
      env.check(env.sb.outstanding_at(dst) == held.size() + 1, $sformatf(
                "port %0d: %0d TLPs outstanding while its P credits are zero, expected %0d", dst,
                env.sb.outstanding_at(dst), held.size() + 1));

      // Grant exactly what the held writes need, so the next round starts at zero again
      data = 0;
      foreach (held[i]) data += held[i].data_credits();
      env.tx[dst].grant(0, CLS_P, held.size(), data);
      env.drain(20000, "held writes and the read behind them");
    end
  endtask

  // A write then an IDO write of the same requester while planes are busy
  task ido_same_requester();
    int src;
    int dst;
    start();
    env.enumerate(1, 1);
    src = 1;
    dst = 3 * ppl + 1;
    for (int round = 0; round < 60; round++) begin
      bpsw_tlp first;
      bpsw_tlp second;
      for (int k = 0; k < ppl; k++) begin
        int other;
        other = leaf_of(src) * ppl + k;
        if (other == src) continue;
        for (int n = 0; n < 3; n++) env.send(other, write(other, other_port(other, 1), 128));
      end
      first = write(src, dst, 1 + $urandom_range(127));
      second = write(src, dst, 1 + $urandom_range(7), 0, 1);
      second.req_id = first.req_id;
      env.send(src, first);
      env.send(src, second);
      if (round % 3 == 0) env.send(src, write(src, dst, 4, 1, 0));
      throttle(src, 4);
    end
    env.drain(40000, "IDO writes of one requester");
  endtask

  // Completions of two ports that share a flow table entry
  task flow_hash_collision();
    int dst;
    int src_a;
    int src_b;
    start();
    env.enumerate();
    foreach (env.completer[p]) begin
      env.completer[p].max_chunk = 64;
      env.completer[p].latency_min = 2;
      env.completer[p].latency_max = 6;
    end
    dst = 2 * ppl + 1;
    src_a = 1;
    src_b = ppl > 2 ? 2 : 0;
    for (int round = 0; round < 40; round++) begin
      bpsw_tlp read_a;
      bpsw_tlp read_b;
      bit [6:0] hash_a;
      read_a = read(dst, src_a, 64);
      hash_a = flow_hash(PORT_W'(src_a), PORT_W'(dst), 1'b0, read_a.req_id, read_a.tag);
      read_b = read(dst, src_b, 64);
      env.busy_tag.delete(env.txn_key(read_b));
      read_b.tag_hi = 0;

      // Pick a tag whose completion flow shares the entry of the first read
      for (int t = 0; t < 256; t++) begin
        if (env.tag_busy(read_b.req_id, 8'(t))) continue;
        if (flow_hash(PORT_W'(src_b), PORT_W'(dst), 1'b0, read_b.req_id, 8'(t)) == hash_a) begin
          read_b.tag = 8'(t);
          break;
        end
      end
      env.busy_tag[env.txn_key(read_b)] = 1;
      env.send(dst, read_a);
      env.send(dst, read_b);
      throttle(dst, 2);
    end
    env.drain(40000, "colliding completion flows");
  endtask

  // Two plain writes of an idle stream a few cycles apart under changing load
  task rebind_pending_write();
    int src;
    int dst;
    start();
    env.enumerate();
    src = 1;
    dst = 2 * ppl + 1;
    for (int round = 0; round < 80; round++) begin
      if (round % 2 == 0) begin
        for (int k = 0; k < ppl; k++) begin
          int other;
          other = leaf_of(src) * ppl + k;
          if (other == src) continue;
          for (int n = 0; n < 2; n++) env.send(other, write(other, other_port(other, 1), 128));
        end
      end
      env.send(src, write(src, dst, 1 + $urandom_range(63)));
      env.wait_cycles($urandom_range(1, 8));
      env.send(src, write(src, dst, 1 + $urandom_range(63)));
      env.drain(20000, "write pair");
    end
  endtask

  // VC1 keeps flowing while VC0 posted credits of the egress are zero
  task vc0_stall_vc1_flow();
    int src;
    int dst;
    int held;
    src = 1;
    dst = 2 * ppl + 1;
    env.tx[dst].init_hdr[0][CLS_P] = 0;
    start();
    env.enumerate(1, 1, 2, 1);
    held = 0;

    // Few enough VC0 writes that the ingress credits of VC0 never run out
    for (int n = 0; n < 16; n++) begin
      bpsw_tlp tlp;
      tlp = write(src, dst, 1 + $urandom_range(15));
      tlp.tc = 3'($urandom_range(3));
      env.send(src, tlp);
      held++;
    end
    for (int n = 0; n < 200; n++) begin
      bpsw_tlp tlp;
      tlp = write(src, dst, 1 + $urandom_range(63));
      tlp.tc = 3'(4 + $urandom_range(3));
      env.send(src, tlp);
      while (env.rx[src].queue[1][CLS_P].size() > 8) env.wait_cycles(1);
    end
    env.wait_cycles(3000);
    env.check(env.sb.outstanding_at(dst) == held, $sformatf(
              "port %0d: %0d TLPs outstanding with VC0 posted credits at zero, expected the %0d VC0 writes",
              dst, env.sb.outstanding_at(dst), held));
    env.tx[dst].grant(0, CLS_P, 128, 0);
    env.drain(40000, "VC0 writes after the release");
  endtask

  // Traffic of every TC before and after the TC/VC map changes
  task tc_vc_map();
    start();
    env.enumerate(1, 1, 2, 1);
    for (int phase = 0; phase < 3; phase++) begin
      $display("[%0d] phase %0d: VC1 map %02h", env.cycle, phase,
               env.model.port[1].vc1_map() << 1);
      for (int n = 0; n < 30 * num_ports / 8; n++) begin
        int src;
        int dst;
        bpsw_tlp tlp;
        src = $urandom_range(num_ports - 1);
        dst = other_port(src);
        tlp = write(src, dst, 1 + $urandom_range(31));
        tlp.tc = 3'(n % 8);
        env.send(src, tlp);
        tlp = read(src, dst, 1 + $urandom_range(31));
        tlp.tc = 3'(n % 8);
        env.send(src, tlp);
      end
      env.drain(40000, "traffic on both VCs");
      env.check_credits_restored();

      // Change the map only while nothing is in flight, keeping VC1 enabled
      for (int p = 0; p < num_ports; p++)
        env.cfg_write(p, CFG_VC1_CTRL, phase == 0 ? 32'h8000_000a : 32'h8000_00fe);
    end
  endtask

  // Reads outstanding while the window they came through is rewritten
  task window_rewrite_reads();
    int dst;
    bpsw_tlp reads[$];
    start();
    env.enumerate();
    dst = 2 * ppl + 1;
    env.completer[dst].latency_min = 1500;
    env.completer[dst].latency_max = 2500;
    for (int n = 0; n < 8; n++) env.send(0, read(0, dst, 16));
    for (int n = 0; n < 8; n++) begin
      int src;
      src = other_port(dst);
      env.send(src, read(src, dst, 16));
    end
    env.wait_cycles(600);

    // Move the window of the port by 16 MiB while its reads are outstanding
    $display("[%0d] moving the 32-bit window of port %0d", env.cycle, dst);
    env.cfg_write(dst, CFG_MEM, {12'(env.mem32_base(dst) >> 20) + 12'h1f, 4'h0,
                                 12'(env.mem32_base(dst) >> 20) + 12'h10, 4'h0});
    env.completer[dst].latency_min = 8;
    env.completer[dst].latency_max = 60;
    for (int n = 0; n < 4; n++) begin
      bpsw_tlp tlp;
      tlp = read(0, dst, 4);
      env.send(0, tlp);
      tlp = read(0, dst, 4);
      tlp.addr = tlp.addr + 64'h0100_0000;
      env.send(0, tlp);
    end
    env.drain(20000, "reads across the window change");
  endtask

  // Read every register of some functions and write the ones that do not route
  task cfg_space();
    int ports[$];
    bit [31:0] data;
    start();
    $display("[%0d] reset values", env.cycle);
    ports = '{0, 1, num_ports - 1};
    foreach (ports[i])
      for (int offset = 0; offset < 'h190; offset += 4) begin
        if (ports[i] != 0 && env.model.port[0].sec_bus() == 0) begin
          env.cfg_write(0, CFG_BUS, {8'h0, 8'hff, 8'h01, 8'h00});
        end
        env.cfg_read(ports[i], offset, data);
      end
    env.enumerate();
    $display("[%0d] writes and reads after enumeration", env.cycle);
    foreach (ports[i]) begin
      int p;
      p = ports[i];
      env.cfg_write(p, 'h0c, 32'hffff_ffff);
      env.cfg_write(p, 'h3c, 32'hffff_ffff);
      env.cfg_write(p, 'h04, 32'hffff_fff9, 4'hf);
      env.cfg_write(p, CFG_DEVCTL, 32'h0000_00e0, 4'h1);
      env.cfg_write(p, CFG_LINKSTA, 32'hffff_ffff);
      env.cfg_write(p, CFG_VSEC_WEIGHT, 32'hffff_ffff);
      env.cfg_write(p, 'h154, 32'h0000_007f);
      env.cfg_write(p, 'h178, 32'hffff_ffff);
      env.cfg_write(p, 'h17c, 32'hffff_ffff);
      env.cfg_write(p, 'h180, 32'h1234_5678, 4'h5);
      env.cfg_write(p, 'h184, 32'h9abc_def0, 4'h0);
      env.cfg_write(p, 'h00, 32'h0);
      for (int offset = 0; offset < 'h190; offset += 4) env.cfg_read(p, offset, data);
    end
    env.drain(4000, "configuration space");
  endtask

  // Containment while the port has reads outstanding in both directions
  task contain_reads_out();
    int port;
    bit [31:0] data;
    start();
    env.enumerate();
    port = 2 * ppl + 1;
    env.completer[0].latency_min = 800;
    env.completer[0].latency_max = 1200;
    env.completer[port].latency_min = 800;
    env.completer[port].latency_max = 1200;
    for (int n = 0; n < 6; n++) begin
      env.send(port, read(port, 0, 16));
      env.send(0, read(0, port, 16));
    end
    env.wait_cycles(400);
    $display("[%0d] containing port %0d with reads outstanding", env.cycle, port);
    env.optional_ingress[port] = 1;
    env.block_port(port);
    env.cfg_write(port, CFG_VSEC_CONTAIN, 32'h8000_0000, 4'h8);
    env.block_port(port);
    env.optional_ingress[port] = 0;
    env.completer[port].silent = 1;
    env.wait_cycles(2500);
    env.completer[port].jobs = {};
    env.rx[port].flush();
    env.drain(20000, "completions around the containment");

    // Release and run reads both ways again
    env.cfg_write(port, CFG_VSEC_STATUS, 32'h7f);
    env.cfg_write(port, CFG_VSEC_CONTAINED, 32'h1);
    env.cfg_read(port, CFG_VSEC_CONTAINED, data);
    env.check(!data[0], "Contained still reads 1 after the release");
    env.completer[0].latency_max = 60;
    env.completer[port].latency_max = 60;
    env.completer[port].silent = 0;
    env.wait_cycles(50);
    for (int n = 0; n < 10; n++) begin
      env.send(port, read(port, 0, 16));
      env.send(0, read(0, port, 16));
    end
    env.drain(20000, "reads after the release");
  endtask

  // Expected MSI write of the switch
  function void expect_msi(bit [63:0] address, bit [31:0] data);
    bpsw_tlp msi;
    msi = new();
    msi.kind = TK_MWR;
    msi.addr64 = address[63:32] != 0;
    msi.addr = address;
    msi.len_dw = 1;
    msi.req_id = env.model.port_id(0);
    msi.tag = 0;
    msi.first_be = 4'hf;
    msi.last_be = 4'h0;
    msi.payload = new[4];
    for (int b = 0; b < 4; b++) msi.payload[b] = data[8*b+:8];
    msi.from_switch = 1;
    void'(env.sb.expect_at(msi, 0, -1, 0));
  endfunction

  // UR completions and MSI writes while other traffic runs
  task ur_msi_under_load();
    bit [63:0] address;
    bit [31:0] value;
    bit [31:0] data;
    start();
    env.enumerate();
    address = 64'h0000_0000_fee0_0000;
    value = 32'h0000_4321;
    env.cfg_write(0, 'h17c, address[31:0]);
    env.cfg_write(0, 'h180, address[63:32]);
    env.cfg_write(0, 'h184, value);
    env.cfg_write(0, 'h178, 32'h1);
    stop_load = 0;
    fork
      begin
        while (!stop_load) begin
          int src;
          src = $urandom_range(1, num_ports - 1);
          env.send(src, write(src, other_port(src), 1 + $urandom_range(63)));
          env.send(src, read(src, other_port(src), 1 + $urandom_range(15)));
          env.wait_cycles(4);
        end
      end
    join_none
    for (int round = 0; round < 6; round++) begin
      int port;
      bpsw_tlp bad;
      port = 1 + round % (num_ports - 1);

      // A read of its own window is unsupported at the port and raises the interrupt
      bad = env.mem_request(TK_MRD, port, port, 4);
      expect_msi(address, value);
      env.send(port, bad);
      env.wait_cycles(1500);
      env.cfg_read(0, 'h188, data);
      env.check(data == (32'h1 << port), $sformatf(
                "round %0d: Interrupt Status %08h, expected only port %0d", round, data, port));
      env.cfg_write(port, CFG_VSEC_STATUS, 32'h7f);
      env.cfg_write(port, 'h160, 32'h1);
      env.cfg_read(0, 'h188, data);
      env.check(data == 0, $sformatf("round %0d: Interrupt Status %08h after clearing", round,
                                     data));
    end
    stop_load = 1;
    env.drain(40000, "UR and MSI under load");
  endtask

  // Read the error status, log and counters of a port and clear them
  task error_state(int p, output bit [31:0] status, output bit [31:0] log[5],
                   output bit [31:0] counts);
    env.cfg_read(p, CFG_VSEC_STATUS, status);
    env.cfg_read(p, 'h160, log[0]);
    for (int i = 1; i < 5; i++) env.cfg_read(p, 'h160 + 4 * i, log[i]);
    env.cfg_read(p, 'h174, counts);
    env.cfg_write(p, CFG_VSEC_STATUS, 32'h17f);
    env.cfg_write(p, 'h160, 32'h1);
    env.cfg_write(p, 'h174, 32'hffff_ffff);
  endtask

  // Send one TLP and check that it is dropped and logged as the given event
  task expect_event(int p, bpsw_tlp tlp, int kind, string what);
    bit [31:0] status;
    bit [31:0] log[5];
    bit [31:0] counts;
    bit [31:0] dw[4];
    tlp.header(dw);
    env.send(p, tlp);
    env.drain(4000, what);
    error_state(p, status, log, counts);
    env.check(status[kind] && log[0][0] && int'(log[0][6:4]) == kind &&
              log[1] == dw[0] && log[2] == dw[1] && log[3] == dw[2] && log[4] == dw[3] &&
              counts[15:0] == 1, $sformatf(
              "%s at port %0d: status %02h, log valid %0d kind %0d [%08h %08h %08h %08h], count %0d; expected kind %0d with [%08h %08h %08h %08h]",
              what, p, status, log[0][0], log[0][6:4], log[1], log[2], log[3], log[4],
              counts[15:0], kind, dw[0], dw[1], dw[2], dw[3]));
    $display("[%0d] %s: checked", env.cycle, what);
  endtask

  // Malformed TLPs are dropped and logged at their ingress
  task malformed();
    bpsw_tlp tlp;
    int src;
    int dst;
    start();
    env.enumerate();
    src = 1;
    dst = 2 * ppl + 1;

    tlp = env.mem_request(TK_IORD, src, dst, 1);
    tlp.fmt_override = 3'b001;
    expect_event(src, tlp, 0, "I/O read with a 4-DW header");

    tlp = env.mem_request(TK_MSG, src, 0, 1);
    tlp.len_dw = 0;
    tlp.fill();
    tlp.msg_route = MRT_TO_RC;
    tlp.fmt_override = 3'b000;
    expect_event(src, tlp, 0, "message with a 3-DW header");

    tlp = write(src, dst, 64);
    tlp.body_dw = 40;
    expect_event(src, tlp, 0, "write shorter than its Length");

    tlp = write(src, dst, 4);
    tlp.body_dw = 12;
    expect_event(src, tlp, 0, "write longer than its Length");

    tlp = read(src, dst, 64);
    tlp.addr[11:0] = 12'hf80;
    expect_event(src, tlp, 0, "read across a 4 KiB boundary");

    tlp = read(src, dst, 1);
    tlp.last_be = 4'hf;
    expect_event(src, tlp, 0, "one-DW read with a Last DW BE");

    tlp = read(src, dst, 4);
    tlp.first_be = 4'h5;
    expect_event(src, tlp, 0, "read with non-contiguous byte enables");

    tlp = env.mem_request(TK_CAS, src, dst, 3);
    tlp.addr = tlp.addr & ~64'h3f;
    expect_event(src, tlp, 0, "CAS with a three-DW operand");

    tlp = env.mem_request(TK_MSG, src, 0, 1);
    tlp.len_dw = 0;
    tlp.fill();
    tlp.msg_code = 8'h20;
    tlp.msg_route = MRT_TO_RC;
    expect_event(src, tlp, 0, "INTx message not routed locally");

    tlp = env.mem_request(TK_MSGD, src, 0, 2);
    tlp.msg_route = MRT_BCAST;
    expect_event(src, tlp, 0, "broadcast from a downstream port");

    // Payload above the ingress Max Payload Size
    env.cfg_write(src, CFG_DEVCTL, 32'h0000_0000, 4'h1);
    tlp = write(src, dst, 64);
    expect_event(src, tlp, 0, "write above Max Payload Size");
    env.cfg_write(src, CFG_DEVCTL, 32'h0000_0050, 4'h1);

    // Traffic must still flow afterwards
    for (int n = 0; n < 40; n++) env.send(src, write(src, other_port(src), 1 + $urandom_range(127)));
    env.drain(20000, "writes after malformed TLPs");
  endtask

  // Poisoned TLPs are forwarded unchanged and counted
  task poisoned();
    bit [31:0] status;
    bit [31:0] log[5];
    bit [31:0] counts;
    int src;
    start();
    env.enumerate();
    src = ppl + 1;
    for (int n = 0; n < 12; n++) begin
      bpsw_tlp tlp;
      tlp = write(src, other_port(src), 1 + $urandom_range(31));
      tlp.ep = 1;
      env.send(src, tlp);
      tlp = read(src, other_port(src), 4);
      env.send(src, tlp);
    end
    env.drain(20000, "poisoned writes");
    error_state(src, status, log, counts);
    env.check(status[3] && counts[31:16] == 12 && counts[15:0] == 12, $sformatf(
              "port %0d after 12 poisoned writes: status %02h, poisoned count %0d, event count %0d",
              src, status, counts[31:16], counts[15:0]));
  endtask

  // Containment triggered while the port is sending
  task contain_mid_tlp();
    int src;
    int dst;
    bit [31:0] data;
    start();
    env.enumerate();
    src = ppl + 1;
    dst = 2 * ppl + 1;
    for (int n = 0; n < 30; n++) env.send(src, write(src, dst, 128, 0, 0, 1));
    env.wait_cycles(100);
    $display("[%0d] containing port %0d while it sends", env.cycle, src);
    env.optional_ingress[src] = 1;
    env.block_port(src);
    env.cfg_write(src, CFG_VSEC_CONTAIN, 32'h8000_0000, 4'h8);
    env.block_port(src);
    env.optional_ingress[src] = 0;
    env.cfg_read(src, CFG_VSEC_CONTAINED, data);
    env.check(data[0], "Contained does not read 1 after Contain");

    // TLPs for the contained port: posted dropped, non-posted answered with UR
    for (int n = 0; n < 10; n++) begin
      int other;
      other = other_port(src);
      env.send(other, write(other, src, 8));
      env.send(other, read(other, src, 8));
    end
    env.drain(20000, "traffic to the contained port");
    env.rx[src].flush();

    // Release and check traffic both ways
    env.cfg_write(src, CFG_VSEC_STATUS, 32'h7f);
    env.cfg_write(src, CFG_VSEC_CONTAINED, 32'h1);
    env.wait_cycles(50);
    for (int n = 0; n < 20; n++) begin
      int other;
      other = other_port(src);
      env.send(src, write(src, other, 1 + $urandom_range(127)));
      env.send(other, write(other, src, 1 + $urandom_range(127)));
      env.send(other, read(other, src, 8));
    end
    env.drain(40000, "traffic after the release");
  endtask

  // Reset alone, then traffic on every port in the first cycle after it
  task reset_first_cycle();
    bpsw_tlp probe;
    bit [25:0] key;
    longint release_cycle;
    start();
    env.enumerate();
    env.drain(2000, "idle before reset");
    env.note_reset();
    env.rst_n = 0;
    foreach (env.rx[p]) env.rx[p].delay = 1;
    env.wait_cycles(4);
    env.model.reset();
    env.busy_tag.delete();
    foreach (env.rx[p]) env.rx[p].restart_counters();
    foreach (env.tx[p]) env.tx[p].restart();
    probe = new();
    probe.kind = TK_CFGRD0;
    probe.len_dw = 1;
    probe.fill();
    probe.req_id = 16'h0000;
    probe.tag = env.take_tag(16'h0000);
    probe.tgt_id = 16'h0000;
    probe.reg_num = 10'(CFG_DEVCTL / 4);
    env.send(0, probe);
    key = env.txn_key(probe);

    // Downstream writes find Bus Master Enable clear and are dropped
    for (int p = 1; p < num_ports; p++) env.send(p, write(p, 0, 4));
    release_cycle = env.cycle + 1;
    env.rst_n = 1;
    env.wait_cycles(2);
    env.check(probe.in_cycle == release_cycle, $sformatf(
              "configuration read left the DLL at cycle %0d, not in the first cycle after reset (%0d)",
              probe.in_cycle, release_cycle));
    env.drain(4000, "first cycle after reset");
    env.check(env.host_status.exists(key) && env.host_status[key] == CPL_SC,
              "configuration read in the first cycle after reset was not completed");
    for (int p = 1; p < num_ports; p++) begin
      bit [31:0] status;
      bit [31:0] log[5];
      bit [31:0] counts;
      if (p == 1) env.enumerate();
      error_state(p, status, log, counts);
      env.check(status[2] && counts[15:0] == 1, $sformatf(
                "port %0d: write dropped after reset logged status %02h, count %0d", p, status,
                counts[15:0]));
    end
  endtask

  // Replay header vectors
  task hdr_vectors();
    string path;
    int fd;
    string line;
    int count;
    start();
    env.enumerate(0, 0);
    foreach (env.completer[p]) env.completer[p].silent = 1;
    path = "dv/tests/cases/hdr_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      env.fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fgets(line, fd)) begin
      int src;
      int dst;
      int payload_dw;
      bit [31:0] req[4];
      bit [31:0] exp[4];
      bpsw_tlp tlp;
      bpsw_tlp expected;
      beat_t one[$];
      int fields;
      if (line.len() < 2 || line.getc(0) == "#") continue;
      fields = $sscanf(line, "%d %d %d %h %h %h %h %h %h %h %h", src, dst, payload_dw, req[0],
                       req[1], req[2], req[3], exp[0], exp[1], exp[2], exp[3]);
      if (fields != 11) begin
        env.fail($sformatf("cannot parse vector line: %s", line));
        continue;
      end
      one.push_back({128'h0, req[3], req[2], req[1], req[0]});
      tlp = new();
      tlp.from_beats(one, 4);
      tlp.body_dw = -1;
      if (tlp.payload_dw() != payload_dw) begin
        env.fail($sformatf("vector line disagrees with its own Length: %s", line));
        continue;
      end
      tlp.payload = new[4 * payload_dw];
      foreach (tlp.payload[i]) tlp.payload[i] = 8'(i * 7 + count);
      expected = new();
      one[0] = {128'h0, exp[3], exp[2], exp[1], exp[0]};
      expected.from_beats(one, 4);
      if (expected.has_data()) begin
        expected.body_dw = -1;
        expected.payload = tlp.payload;
      end
      check_vector(src, dst, tlp, expected);
      count++;
    end
    $fclose(fd);
    env.drain(20000, "header vectors");
    $display("[%0d] %0d vectors replayed", env.cycle, count);
  endtask

  // Send one vector and compare the model's prediction with the vector
  task check_vector(int src, int dst, bpsw_tlp tlp, bpsw_tlp expected);
    outcome_e outcome;
    int egress;
    bit to_type0;
    bpsw_tlp predicted;
    outcome = env.model.route(tlp, src, egress, to_type0);
    if (dst >= 0) begin
      predicted = tlp.copy();
      if (to_type0) predicted.kind = tlp.kind == TK_CFGRD1 ? TK_CFGRD0 : TK_CFGWR0;
      env.check(outcome == OUT_FWD && egress == dst && predicted.same(expected),
                $sformatf("vector %s: model routes to %0d (%s), vector says %0d", tlp.describe(),
                          egress, outcome.name(), dst));
    end else begin
      predicted = env.model.ur_completion(tlp, src);
      env.check(outcome == OUT_UR && predicted.same(expected), $sformatf(
                "vector %s: model predicts %s %s, vector expects %s", tlp.describe(),
                outcome.name(), predicted.describe(), expected.describe()));
    end
    env.send(src, tlp);
    throttle(src, 4);
  endtask

  // Broadcast whose copy to the one port mapping its TC to VC1 waits on zero credit
  task bcast_vc1_held();
    int held;
    held = ppl + 1;
    env.tx[held].init_hdr[1][CLS_P] = 0;
    env.tx[held].init_data[1][CLS_P] = 0;
    start();
    env.enumerate();
    env.cfg_write(held, CFG_VC1_CTRL, 32'h8000_00f0);
    env.tx[held].set_mode(1, CLS_P, PC_HOLD);
    env.sb.posted_bound = 2000;
    env.sb.p_throttled[held] = 1;
    for (int round = 0; round < 8; round++) begin
      bpsw_tlp msg;
      msg = new();
      msg.kind = TK_MSGD;
      msg.len_dw = 11'(1 + $urandom_range(63));
      msg.fill();
      msg.msg_route = MRT_BCAST;
      msg.req_id = 16'h0000;
      msg.tc = 3'(4 + $urandom_range(3));
      $display("[%0d] round %0d: broadcast on TC%0d, held at port %0d", env.cycle, round, msg.tc,
               held);
      env.send(0, msg);

      // Writes behind it reuse the units that the VC0 copies free
      for (int n = 0; n < 24; n++) begin
        bpsw_tlp tlp;
        int dst;
        dst = other_port(0);
        tlp = write(0, dst, 16 + $urandom_range(112));
        tlp.tc = dst == held ? 3'($urandom_range(3)) : 3'($urandom_range(7));
        env.send(0, tlp);
        throttle(0, 8);
      end
      env.wait_cycles(2500);
      env.check(env.sb.outstanding_at(held) == 1, $sformatf(
                "port %0d: %0d TLPs outstanding with VC1 posted credit at zero, expected the broadcast copy",
                held, env.sb.outstanding_at(held)));
      for (int p = 1; p < num_ports; p++) begin
        if (p == held) continue;
        env.check(env.sb.outstanding_at(p) == 0, $sformatf(
                  "port %0d: %0d TLPs outstanding while only port %0d is held", p,
                  env.sb.outstanding_at(p), held));
      end

      // Release exactly the held copy, which must still carry its own payload
      env.tx[held].grant(1, CLS_P, 1, msg.data_credits());
      env.drain(20000, "held broadcast copy");
    end
  endtask

  // Downstream message of the power-management handshake
  function bpsw_tlp pm_message(int src, bit [7:0] code, bit [2:0] routing);
    bpsw_tlp msg;
    msg = new();
    msg.kind = TK_MSG;
    msg.len_dw = 0;
    msg.fill();
    msg.msg_route = routing;
    msg.msg_code = code;
    msg.msg_dw3 = 0;
    msg.req_id = src == 0 ? 16'h0000 : {env.sec_bus_of(src), 8'h00};
    return msg;
  endfunction

  // PME_Turn_Off, then PME_TO_Ack from every port in random order with one link lost midway
  task pme_gather();
    start();
    env.enumerate();
    for (int round = 0; round < 3; round++) begin
      int order[$];
      int lost;
      int gathered_before;
      gathered_before = env.tx[0].msgs_seen(MSG_PME_TO_ACK);
      $display("[%0d] round %0d: PME_Turn_Off broadcast", env.cycle, round);
      env.send(0, pm_message(0, MSG_PME_TURN_OFF, MRT_BCAST));
      env.drain(5000, "PME_Turn_Off copies");
      for (int p = 1; p < num_ports; p++) order.push_back(p);
      order.shuffle();
      lost = order[$urandom_range(order.size() / 2, order.size() - 1)];
      foreach (order[i]) begin
        if (i == order.size() / 2) begin
          $display("[%0d] link of port %0d down before its ack", env.cycle, lost);
          env.set_link(lost, 0);
        end
        if (order[i] == lost) continue;
        env.send(order[i], pm_message(order[i], MSG_PME_TO_ACK, MRT_GATHER));
        env.wait_cycles($urandom_range(0, 120));
      end
      env.drain(5000, "gathered PME_TO_Ack");
      env.check(env.tx[0].msgs_seen(MSG_PME_TO_ACK) == gathered_before + 1, $sformatf(
                "round %0d: %0d PME_TO_Ack messages left port 0, expected one", round,
                env.tx[0].msgs_seen(MSG_PME_TO_ACK) - gathered_before));
      env.set_link(lost, 1);
      env.wait_cycles(100);
    end

    // Ordinary traffic still runs
    for (int n = 0; n < 10 * num_ports; n++) begin
      int src;
      src = $urandom_range(num_ports - 1);
      env.send(src, write(src, other_port(src), 1 + $urandom_range(63)));
    end
    env.drain(20000, "traffic after the gathers");
  endtask

  // Two ports four devices apart assert and deassert the same INTx lines
  task intx_collapse();
    int ports[2];
    bit asserted[2][4];
    start();
    env.enumerate();
    ports[0] = 1;
    ports[1] = 5;
    asserted = '{default: 0};
    for (int step = 0; step < 60; step++) begin
      int who;
      int line;
      bit assert_it;
      bpsw_tlp msg;
      who = $urandom_range(1);
      line = step < 8 ? step % 4 : $urandom_range(3);
      assert_it = step < 8 ? 1 : $urandom_range(1);
      msg = pm_message(ports[who], 8'(assert_it ? 8'h20 + line : 8'h24 + line), MRT_LOCAL);
      asserted[who][line] = assert_it;
      env.send(ports[who], msg);

      // Space the messages so that their order at the switch is the order sent
      env.wait_cycles(60 + $urandom_range(100));
      if (step % 20 == 19) $display("[%0d] %0d INTx messages sent", env.cycle, step + 1);
    end
    for (int who = 0; who < 2; who++) begin
      for (int line = 0; line < 4; line++) begin
        if (!asserted[who][line]) continue;
        env.send(ports[who], pm_message(ports[who], 8'(8'h24 + line), MRT_LOCAL));
        env.wait_cycles(80);
      end
    end
    env.drain(5000, "INTx messages");
    $display("[%0d] %0d INTx messages left port 0", env.cycle, env.tx[0].intx_seen());
  endtask

  // Memory Space Enable and Bus Master Enable toggled with traffic in flight
  task mse_bme_toggle();
    bit [31:0] command[];
    start();
    env.enumerate();
    command = new[num_ports];
    foreach (command[p]) command[p] = 32'h6;
    stop_load = 0;
    fork
      begin
        while (!stop_load) begin
          int src;
          int dst;
          src = $urandom_range(num_ports - 1);
          dst = other_port(src);
          env.send(src, write(src, dst, 1 + $urandom_range(31)));
          env.send(src, read(src, dst, 1 + $urandom_range(15)));
          env.wait_cycles(3);
        end
      end
    join_none
    for (int round = 0; round < 24; round++) begin
      int p;
      bit [31:0] value;
      p = round % 4 == 3 ? 0 : $urandom_range(1, num_ports - 1);
      value = command[p] ^ ($urandom_range(1) ? 32'h2 : 32'h4);
      $display("[%0d] round %0d: port %0d Command %0h -> %0h", env.cycle, round, p, command[p],
               value);
      env.track_next_write = 1;
      env.cfg_write(p, CFG_COMMAND, value, 4'h3);
      env.check(env.write_in_flight == null, "Command write completed but its window is still open");
      command[p] = value;
      env.wait_cycles(200 + $urandom_range(400));
    end
    stop_load = 1;
    env.drain(40000, "traffic across the enable changes");
    for (int p = 0; p < num_ports; p++) if (command[p] != 32'h6) env.cfg_write(p, CFG_COMMAND, 6, 4'h3);
    for (int n = 0; n < 10 * num_ports; n++) begin
      int src;
      src = $urandom_range(num_ports - 1);
      env.send(src, read(src, other_port(src), 4));
    end
    env.drain(20000, "reads with every enable set");
    $display("[%0d] %0d TLPs met a Command write in flight", env.cycle, env.either_count);
  endtask

  // A reserved Fmt/Type contains its port; credits come back after the link retrains
  task reserved_type();
    int src;
    bit [31:0] data;
    bpsw_tlp bad;
    start();
    env.enumerate();
    src = ppl + 1;
    for (int n = 0; n < 20; n++) begin
      env.send(src, write(src, other_port(src), 1 + $urandom_range(63)));
      env.send(src, read(src, other_port(src), 4));
    end
    env.drain(20000, "traffic before the reserved type");
    bad = new();
    bad.kind = TK_UNKNOWN;
    bad.len_dw = 1;
    bad.req_id = {env.sec_bus_of(src), 8'h00};
    $display("[%0d] port %0d sends a TLP with a reserved Fmt/Type", env.cycle, src);
    env.send(src, bad);
    env.wait_cycles(300);
    env.cfg_read(src, CFG_VSEC_CONTAINED, data);
    env.check(data[0], $sformatf("port %0d: Contained reads %0d after a reserved Fmt/Type", src,
                                 data[0]));
    env.cfg_read(src, CFG_VSEC_STATUS, data);
    env.check(data[8], $sformatf("port %0d: Error Status %03h after a reserved Fmt/Type, kind 8 not set",
                                 src, data[8:0]));

    // Requests for the contained port are answered with UR
    for (int n = 0; n < 8; n++) begin
      int other;
      other = other_port(src);
      env.send(other, read(other, src, 4));
    end
    env.drain(20000, "requests for the contained port");

    // Retrain the link, release the port and run more than one advertisement through it
    $display("[%0d] retraining the link of port %0d", env.cycle, src);
    env.set_link(src, 0);
    env.wait_cycles(100);
    env.set_link(src, 1);
    env.wait_cycles(50);
    env.cfg_write(src, CFG_VSEC_STATUS, 32'h1ff);
    env.cfg_write(src, 'h160, 32'h1);
    env.cfg_write(src, CFG_VSEC_CONTAINED, 32'h1);
    env.wait_cycles(50);
    for (int n = 0; n < 120; n++) begin
      int dst;
      dst = other_port(src);
      env.send(src, write(src, dst, 128, 0, 0, 1));
      if (n % 4 == 0) env.send(src, read(src, dst, 16));
    end
    env.drain(40000, "traffic after the retrain");
  endtask

  // AtomicOp of a random kind and operand size, on a 64-byte boundary
  function bpsw_tlp atomic(int src, int dst);
    bpsw_tlp tlp;
    tb_kind_e kind;
    int dw;
    case ($urandom_range(3))
      0: kind = TK_FETCHADD;
      1: kind = TK_SWAP;
      default: kind = TK_CAS;
    endcase
    dw = kind == TK_CAS ? 2 << $urandom_range(2) : $urandom_range(1, 2);
    tlp = env.mem_request(kind, src, dst, dw);
    tlp.addr = tlp.addr & ~64'h3f;
    return tlp;
  endfunction

  // AtomicOps and reads of one stream on congested planes, then two-beat CAS from many ports
  task ord_atomic_mix();
    int src;
    int held;
    int senders[$];
    int count;
    int entered;
    src = 1;
    held = 3 * ppl;
    env.tx[held].init_hdr[0][CLS_NP] = 0;
    env.tx[held].set_mode(0, CLS_NP, PC_HOLD);
    start();
    env.enumerate();

    // Interleave AtomicOps and reads to one egress while the leaf loads both planes
    for (int round = 0; round < 60; round++) begin
      int dst;
      do dst = other_port(src, 1); while (dst == held);
      for (int k = 0; k < ppl; k++) begin
        int other;
        other = leaf_of(src) * ppl + k;
        if (other == src) continue;
        for (int n = 0; n < 3; n++) env.send(other, write(other, other_port(other, 1), 128));
      end
      for (int n = 0; n < 6; n++) begin
        if ($urandom_range(1)) begin
          env.send(src, atomic(src, dst));
          env.send(src, read(src, dst, 1 + $urandom_range(15)));
        end else begin
          env.send(src, read(src, dst, 1 + $urandom_range(15)));
          env.send(src, atomic(src, dst));
        end
      end
      throttle(src, 4);
      if (round % 20 == 19) $display("[%0d] round %0d of AtomicOps and reads queued", env.cycle,
                                     round + 1);
    end
    env.drain(60000, "AtomicOps and reads");
    $display("[%0d] passes examined %0d, B4 passed %0d, C3 passed %0d", env.cycle,
             env.sb.ordering_checks, cover_hits[CV_B4_PASSED], cover_hits[CV_C3_PASSED]);

    // Queue 128-bit CAS from every other leaf at a port with no NP header credit
    for (int p = 0; p < num_ports; p++) if (leaf_of(p) != leaf_of(held)) senders.push_back(p);
    for (int round = 0; round < 3; round++) begin
      longint np_before;
      $display("[%0d] round %0d: 128-bit CAS from %0d ports held at port %0d", env.cycle, round,
               senders.size(), held);
      np_before = env.tx[held].tlps_cls[CLS_NP];
      count = 0;
      for (int n = 0; n < 3; n++) begin
        foreach (senders[i]) begin
          bpsw_tlp cas;
          cas = env.mem_request(TK_CAS, senders[i], held, 8);
          cas.addr = cas.addr & ~64'h3f;
          env.send(senders[i], cas);
          count++;
        end
      end
      env.wait_cycles(3000);

      // Count only the CAS that entered, since a sender's advertisement need not cover all three
      entered = count;
      foreach (senders[i]) entered -= env.rx[senders[i]].queued_class(CLS_NP);
      $display("[%0d] %0d of %0d CAS entered the switch", env.cycle, entered, count);
      env.check(env.tx[held].tlps_cls[CLS_NP] == np_before,
                $sformatf("port %0d: %0d NP left with no NP header credit", held,
                          env.tx[held].tlps_cls[CLS_NP] - np_before));
      env.check(env.sb.outstanding_at(held) == entered, $sformatf(
                "port %0d: %0d TLPs outstanding, expected the %0d CAS that entered", held,
                env.sb.outstanding_at(held), entered));

      // Release them at once so that they leave back to back
      env.tx[held].grant(0, CLS_NP, count, 2 * count);
      env.drain(20000, "released CAS");
      $display("[%0d] %0d CAS left port %0d, back to back from different ports %0d times so far",
               env.cycle, env.tx[held].tlps_cls[CLS_NP] - np_before, held,
               cover_hits[CV_BACK_TO_BACK_NP]);
    end
  endtask

  // Broadcasts and forwarded TLPs on TCs that one port maps to its disabled VC1
  task bcast_vc_off();
    int off;
    off = ppl + 1;
    env.tx[off].init_hdr[0][CLS_P] = 0;
    env.tx[off].init_data[0][CLS_P] = 0;
    start();
    env.enumerate();

    // Map TC4 to TC7 to VC1 of one port and leave VC1 disabled
    env.cfg_write(off, CFG_VC1_CTRL, 32'h0000_00f0);
    env.tx[off].set_mode(0, CLS_P, PC_HOLD);
    for (int round = 0; round < 6; round++) begin
      bpsw_tlp msg;
      bpsw_tlp tlp;
      int data;
      int held;
      msg = new();
      msg.kind = round % 2 ? TK_MSG : TK_MSGD;
      msg.len_dw = round % 2 ? 0 : 11'(1 + $urandom_range(31));
      msg.fill();
      msg.msg_route = MRT_BCAST;
      msg.req_id = 16'h0000;
      msg.tc = 3'(4 + $urandom_range(3));
      $display("[%0d] round %0d: broadcast on TC%0d, port %0d maps it to its disabled VC1",
               env.cycle, round, msg.tc, off);
      env.send(0, msg);
      data = msg.data_credits();
      held = 1;

      // A TC0 write waits with the copy, while the moved TCs have no route to the port
      tlp = write(0, off, 8);
      env.send(0, tlp);
      data += tlp.data_credits();
      held++;
      tlp = write(0, off, 1 + $urandom_range(31));
      tlp.tc = msg.tc;
      env.send(0, tlp);
      tlp = read(0, off, 4);
      tlp.tc = 3'(4 + $urandom_range(3));
      env.send(0, tlp);

      // The copy goes on VC0, so only VC0 P credit releases it
      env.wait_cycles(2500);
      env.check(env.sb.outstanding_at(off) == held, $sformatf(
                "port %0d: %0d TLPs outstanding with VC0 posted credit at zero, expected the broadcast copy and the TC0 write",
                off, env.sb.outstanding_at(off)));
      for (int p = 0; p < num_ports; p++) begin
        if (p == off) continue;
        env.check(env.sb.outstanding_at(p) == 0, $sformatf(
                  "port %0d: %0d TLPs outstanding while only port %0d is held", p,
                  env.sb.outstanding_at(p), off));
      end
      env.tx[off].grant(0, CLS_P, held, data);
      env.drain(20000, "broadcast copy on VC0");
    end
  endtask

  // Count INTx messages that leave port 0 over a quiet spell
  task expect_intx_count(int count_before, int added, string what);
    env.drain(5000, what);
    env.wait_cycles(500);
    env.check(env.tx[0].intx_seen() == count_before + added, $sformatf(
              "%s: %0d INTx messages left port 0, expected %0d", what,
              env.tx[0].intx_seen() - count_before, added));
  endtask

  // Assert one INTx wire of a port, contain the port and send the Deassert
  task contain_with_wire(int port, int pin);
    bit [31:0] data;
    int count_before;
    count_before = env.tx[0].intx_seen();
    env.send(port, pm_message(port, 8'(8'h20 + pin), MRT_LOCAL));
    expect_intx_count(count_before, 1, "Assert_INTx before containment");
    $display("[%0d] containing port %0d with INT%c asserted", env.cycle, port, 8'(8'h41 + pin));
    count_before = env.tx[0].intx_seen();
    env.cfg_write(port, CFG_VSEC_CONTAIN, 32'h8000_0000, 4'h8);
    env.cfg_read(port, CFG_VSEC_CONTAINED, data);
    env.check(data[0], $sformatf("port %0d: Contained reads 0 after Contain", port));
    expect_intx_count(count_before, 1, "containment with the wire asserted");
    count_before = env.tx[0].intx_seen();
    env.send(port, pm_message(port, 8'(8'h24 + pin), MRT_LOCAL));
    expect_intx_count(count_before, 0, "Deassert_INTx of a contained port");
  endtask

  task release_port(int port);
    env.cfg_write(port, CFG_VSEC_STATUS, 32'h1ff);
    env.cfg_write(port, 'h160, 32'h1);
    env.cfg_write(port, CFG_VSEC_CONTAINED, 32'h1);
  endtask

  // Containment lets a port's INTx wires fall, and a contained port's INTx messages are discarded
  task intx_contained();
    int port;
    int other;
    int count_before;
    start();
    env.enumerate();
    port = 1;
    other = 5 % num_ports;
    for (int pin = 0; pin < 4; pin++) begin
      contain_with_wire(port, pin);

      // Another port's pin on the same line now drives it alone
      count_before = env.tx[0].intx_seen();
      env.send(other, pm_message(other, 8'(8'h20 + pin), MRT_LOCAL));
      env.wait_cycles(200);
      env.send(other, pm_message(other, 8'(8'h24 + pin), MRT_LOCAL));
      expect_intx_count(count_before, 2, "INTx of another port on a line freed by containment");

      // Neither a release and a new Deassert nor a link-down sends anything more
      count_before = env.tx[0].intx_seen();
      if (pin % 2 == 0) begin
        $display("[%0d] releasing port %0d, then Deassert_INTx", env.cycle, port);
        release_port(port);
        expect_intx_count(count_before, 0, "release after the wire fell");
        env.send(port, pm_message(port, 8'(8'h24 + pin), MRT_LOCAL));
        expect_intx_count(count_before, 0, "Deassert_INTx after the release");
      end else begin
        $display("[%0d] link of port %0d down while contained", env.cycle, port);
        env.set_link(port, 0);
        expect_intx_count(count_before, 0, "link-down of a contained port");
        env.set_link(port, 1);
        env.wait_cycles(100);
        release_port(port);
      end
    end

    // Ordinary traffic through the released port
    for (int n = 0; n < 20; n++) begin
      env.send(port, write(port, other_port(port), 1 + $urandom_range(63)));
      env.send(other, read(other, port, 4));
    end
    env.drain(20000, "traffic after the releases");
  endtask

  // Outstanding NP headers of one VC of a port's advertisement
  function int np_outstanding(int port, int vc);
    return (int'(env.vif.fc_hdr[port][vc][CLS_NP]) - env.rx[port].consumed_hdr[vc][CLS_NP] + 256) %
        256;
  endfunction

  // VC1 enabled while the VC0 NP class of the port holds its ceiling
  task vc1_enable_np_ceiling();
    int port;
    int dst;
    longint write_cycle;
    longint start_cycle;
    bit stepped;
    port = 1;
    dst = 2 * ppl + 1;
    start();
    env.enumerate();

    // Keep VC0 NP active until its advertisement reaches its ceiling
    start_cycle = env.cycle;
    while (np_outstanding(port, 0) < bpsw_env::ceiling_hdr(CLS_NP) &&
           env.cycle - start_cycle < 4000) begin
      if (env.rx[port].queued() == 0) env.send(port, read(port, dst, 1));
      env.wait_cycles(40);
    end
    env.drain(4000, "reads before VC1 is enabled");
    env.wait_cycles(200);
    $display("[%0d] port %0d VC0 NP headers outstanding: %0d", env.cycle, port,
             np_outstanding(port, 0));
    env.check(np_outstanding(port, 0) == bpsw_env::ceiling_hdr(CLS_NP), $sformatf(
              "port %0d: VC0 NP advertisement holds %0d headers after reads, expected its ceiling of %0d",
              port, np_outstanding(port, 0), bpsw_env::ceiling_hdr(CLS_NP)));

    // Enable VC1 and check that it stays at zero while VC0 holds all eight NP headers
    write_cycle = env.cycle;
    env.cfg_write(port, CFG_VC1_CTRL, 32'h8000_00f0);
    $display("[%0d] VC1 enabled on port %0d", env.cycle, port);
    start_cycle = env.cycle;
    while (env.cycle - start_cycle < 500) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.check(env.vif.fc_hdr[port][1][c] == 0 && env.vif.fc_data[port][1][c] == 0, $sformatf(
                  "port %0d: VC1 class %0d at %0d/%0d while VC0 NP holds %0d headers", port, c,
                  env.vif.fc_hdr[port][1][c], env.vif.fc_data[port][1][c],
                  np_outstanding(port, 0)));
      end
      env.wait_cycles(1);
    end

    // Send one VC0 read; VC1 must step within 48 cycles of its first beat. The cycle
    // taken is the one in which the link model has taken the read, at or after its
    // first beat, for a single-beat TLP at most one cycle late.
    env.send(port, read(port, dst, 1));
    start_cycle = env.cycle;
    while (env.rx[port].queued() != 0 && env.cycle - start_cycle < 4000) env.wait_cycles(1);
    start_cycle = env.cycle;
    stepped = 0;
    while (!stepped && env.cycle - start_cycle < 1000) begin
      stepped = 1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (env.vif.fc_hdr[port][1][c] < bpsw_env::minimum_hdr(c) ||
            env.vif.fc_data[port][1][c] < bpsw_env::minimum_data(c)) stepped = 0;
      end
      if (!stepped) env.wait_cycles(1);
    end
    env.check(stepped && env.cycle - start_cycle <= 48, $sformatf(
              "port %0d: VC1 limits at %0d/%0d NP %0d cycles after a VC0 read was sent, beside VC0 NP at %0d",
              port, env.vif.fc_hdr[port][1][CLS_NP], env.vif.fc_data[port][1][CLS_NP],
              env.cycle - start_cycle, np_outstanding(port, 0)));
    env.check(np_outstanding(port, 0) <= bpsw_env::ceiling_hdr(CLS_NP) - 1, $sformatf(
              "port %0d: VC0 NP holds %0d headers after VC1 stepped", port, np_outstanding(port, 0)));
    $display("[%0d] VC1 of port %0d at its minimum %0d cycles after the configuration write began",
             env.cycle, port, env.cycle - write_cycle);

    // Both VCs carry traffic afterwards
    for (int n = 0; n < 40; n++) begin
      bpsw_tlp tlp;
      int other;
      other = other_port(port);
      tlp = n % 2 ? read(port, other, 1 + $urandom_range(15)) : write(port, other, 1 + $urandom_range(63));
      tlp.tc = 3'($urandom_range(7));
      env.send(port, tlp);
      tlp = n % 2 ? read(other, port, 1 + $urandom_range(15)) : write(other, port, 1 + $urandom_range(63));
      tlp.tc = 3'($urandom_range(7));
      env.send(other, tlp);
    end
    env.drain(40000, "traffic on both VCs");
  endtask

  // Wait until a port has put every queued TLP on its link
  task wait_sent(int port);
    longint start;
    start = env.cycle;
    while (env.rx[port].queued() != 0) begin
      if (env.cycle - start > 20000)
        env.give_up($sformatf("port %0d: queued TLPs not taken for 20000 cycles", port));
      env.wait_cycles(1);
    end
  endtask

  function int pending_at(int egress, int serial);
    foreach (env.sb.pending[egress][i])
      if (env.sb.pending[egress][i].serial == serial && !env.sb.pending[egress][i].optional)
        return 1;
    return 0;
  endfunction

  // AtomicOps with and without RO behind writes that the egress holds on P credit
  task ro_atomic_pass();
    int src;
    int dst;
    int passed_before;
    bit read_in;
    src = 1;
    dst = 2 * ppl + 1;
    env.tx[dst].init_hdr[0][CLS_P] = 0;
    env.tx[dst].set_mode(0, CLS_P, PC_HOLD);
    start();
    env.enumerate(1, 0);
    for (int round = 0; round < 6; round++) begin
      bpsw_tlp held[$];
      bpsw_tlp tlp;
      bpsw_tlp relaxed;
      int data;
      passed_before = cover_hits[CV_C2B_PASSED];

      // Queue more writes than staging and the fabric hold, so the ack limit keeps the rest in ordq
      $display("[%0d] round %0d: 24 writes from port %0d held at port %0d", env.cycle, round, src,
               dst);
      for (int n = 0; n < 24; n++) held.push_back(write(src, dst, 64, 0, 0, 1));
      foreach (held[i]) env.send(src, held[i]);
      wait_sent(src);
      env.wait_cycles(400);

      // Send an RO AtomicOp, which may pass them (C2b), then one without RO and a read (C2a, B2a)
      relaxed = atomic(src, dst);
      relaxed.ro = 1;
      env.send(src, relaxed);
      wait_sent(src);
      tlp = atomic(src, dst);
      env.send(src, tlp);
      wait_sent(src);

      // The read may wait for an NP header until the writes leave, because the stored AtomicOp
      // covers the class minimum and the port's reservation can be full (Interface, Credit
      // advertisement)
      env.send(src, read(src, dst, 1 + $urandom_range(15)));
      env.wait_cycles(1000);
      read_in = env.rx[src].queued() == 0;
      if (!read_in)
        $display("[%0d] round %0d: the read waits at port %0d for an NP header", env.cycle, round,
                 src);
      env.check(env.sb.outstanding_at(dst) - pending_at(dst, relaxed.serial) ==
                held.size() + 1 + int'(read_in), $sformatf(
                "port %0d: %0d TLPs outstanding with its P credits at zero, expected the %0d writes, the plain AtomicOp and %0s (and the RO AtomicOp if still held)",
                dst, env.sb.outstanding_at(dst), held.size(),
                read_in ? "the read" : "not the read"));

      // Release exactly the held writes, so that the next round starts at zero again
      data = 0;
      foreach (held[i]) data += held[i].data_credits();
      env.tx[dst].grant(0, CLS_P, held.size(), data);
      env.drain(20000, "held writes and the AtomicOps behind them");
      $display("[%0d] round %0d: the RO AtomicOp passed %0d writes", env.cycle, round,
               cover_hits[CV_C2B_PASSED] - passed_before);
      env.check(cover_hits[CV_C2B_PASSED] != passed_before, $sformatf(
                "round %0d: the RO AtomicOp left behind every write that entered before it",
                round));
    end
  endtask

  // Completions that leave ahead of later AtomicOps held on the egress NP credit
  task cpl_then_atomic();
    int kept_before;
    int sent[NUM_VCS];
    int data[NUM_VCS];
    int rounds;
    for (int v = 0; v < NUM_VCS; v++) begin
      env.tx[0].init_hdr[v][CLS_NP] = 0;
      env.tx[0].set_mode(v, CLS_NP, PC_HOLD);
    end
    start();
    env.enumerate(1, 1, 2, 1);
    kept_before = cover_hits[CV_C5_KEPT];
    sent = '{default: 0};
    data = '{default: 0};
    rounds = 0;

    // Send a completion and then an AtomicOp from every downstream port, on VC0 and on VC1
    for (int src = 1; src < num_ports; src++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        bpsw_tlp cpl;
        bpsw_tlp tlp;
        bit [2:0] tc;
        tc = v ? 3'(4 + $urandom_range(3)) : 3'($urandom_range(3));
        cpl = new();
        cpl.kind = TK_CPLD;
        cpl.len_dw = 11'(1 + $urandom_range(31));
        cpl.fill();
        cpl.tc = tc;
        cpl.cpl_id = {env.sec_bus_of(src), 8'h00};
        cpl.req_id = env.requester(0);
        cpl.tag = 8'($urandom);
        cpl.byte_count = 12'(4 * cpl.len_dw);
        env.send(src, cpl);
        wait_sent(src);
        tlp = atomic(src, 0);
        tlp.tc = tc;
        env.send(src, tlp);
        sent[v]++;
        data[v] += tlp.data_credits();
        rounds++;
      end
      wait_sent(src);
      $display("[%0d] port %0d: completions and AtomicOps sent on both VCs", env.cycle, src);
    end
    env.wait_cycles(1500);
    env.check(env.sb.outstanding_at(0) == rounds, $sformatf(
              "port 0: %0d TLPs outstanding with its NP credits at zero, expected the %0d AtomicOps",
              env.sb.outstanding_at(0), rounds));
    $display("[%0d] %0d completions left ahead of a later AtomicOp of their stream", env.cycle,
             cover_hits[CV_C5_KEPT] - kept_before);
    env.check(cover_hits[CV_C5_KEPT] - kept_before >= rounds, $sformatf(
              "only %0d of %0d completions left ahead of the AtomicOp sent after them",
              cover_hits[CV_C5_KEPT] - kept_before, rounds));
    $display("[%0d] releasing NP credits of port 0", env.cycle);
    for (int v = 0; v < NUM_VCS; v++) env.tx[0].grant(v, CLS_NP, sent[v], data[v]);
    env.drain(20000, "AtomicOps behind completions");
  endtask

  // Reads that may leave ahead of an AtomicOp sent before them on one stream
  task b4_pass();
    int src;
    int dst;
    int rounds;
    int passed_before;
    int kept_before;
    src = 1;
    dst = 2 * ppl + 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 64;
    start();
    env.enumerate();
    env.sb.posted_bound = 2000;
    passed_before = cover_hits[CV_B4_PASSED];
    kept_before = cover_hits[CV_B4_KEPT];
    $display("[%0d] %0d rounds of writes, then AtomicOps and reads, from port %0d to port %0d",
             env.cycle, rounds, src, dst);
    for (int round = 0; round < rounds; round++) begin
      int round_hits;
      round_hits = cover_hits[CV_B4_PASSED];

      // Put writes in flight, so that the requests behind them wait for their acks
      for (int n = 0; n <= round % 4; n++)
        env.send(src, write(src, dst, 1 + $urandom_range(63)));
      wait_sent(src);
      env.wait_cycles(round % 5);

      // Send AtomicOps without RO, each followed by a read of the same stream
      for (int n = 0; n <= round % 4; n++) begin
        env.send(src, atomic(src, dst));
        env.send(src, read(src, dst, 1 + $urandom_range(15)));
      end
      wait_sent(src);
      env.drain(20000, $sformatf("round %0d", round));
      if (cover_hits[CV_B4_PASSED] != round_hits)
        $display("[%0d] round %0d: a read left ahead of an earlier AtomicOp", env.cycle, round);
      if (round % 16 == 15)
        $display("[%0d] %0d rounds done, read ahead %0d times, behind %0d times", env.cycle,
                 round + 1, cover_hits[CV_B4_PASSED] - passed_before,
                 cover_hits[CV_B4_KEPT] - kept_before);
    end
    env.check(cover_hits[CV_B4_PASSED] != passed_before, $sformatf(
              "no read left ahead of an earlier AtomicOp in %0d rounds (B4 passed not hit)",
              rounds));
  endtask

  // Write the routing register of a downstream port, tracking TLPs looked up around it
  task set_route(int port, bit [2:0] bits);
    env.track_next_write = 1;
    env.cfg_write(port, CFG_VSEC_ROUTE, 32'(bits));
  endtask

  // Count the TLPs that reach port 0 while one step runs
  task expect_at_port0(longint mark, int count, string what);
    env.check(env.tx[0].tlps - mark == count, $sformatf(
              "%s: %0d TLPs reached port 0, expected %0d", what, env.tx[0].tlps - mark, count));
  endtask

  // P2P request and completion redirect off and on, then a stream across the change
  task p2p_redirect();
    int src;
    int dst;
    int stream[$];
    int first_redirected;
    bit order_kept;
    start();
    env.enumerate();
    src = 1;
    dst = 2 * ppl + 1;
    for (int mode = 0; mode < 4; mode++) begin
      longint mark;
      int to_port0;

      // Request redirect on the requester's port, completion redirect on the completer's
      set_route(src, {2'b00, mode[0]});
      set_route(dst, {1'b0, mode[1], 1'b0});
      $display("[%0d] request redirect %0d at port %0d, completion redirect %0d at port %0d",
               env.cycle, mode[0], src, mode[1], dst);
      mark = env.tx[0].tlps;
      env.send(src, write(src, dst, 16));
      env.send(src, read(src, dst, 1));
      env.drain(8000, $sformatf("peer-to-peer write and read, mode %0d", mode));

      // A redirected request reaches port 0, and so does a redirected completion
      to_port0 = mode[0] ? 2 : (mode[1] ? 1 : 0);
      expect_at_port0(mark, to_port0, $sformatf("mode %0d", mode));
    end
    set_route(src, 3'b000);
    set_route(dst, 3'b000);

    // A stream of writes across the change of request redirect
    env.record_egress = 1;
    fork
      for (int n = 0; n < 48; n++) begin
        bpsw_tlp tlp;
        tlp = write(src, dst, 1 + $urandom_range(31));
        env.send(src, tlp);
        stream.push_back(tlp.serial);
        env.wait_cycles(12);
      end
      begin
        env.wait_cycles(200);
        $display("[%0d] request redirect on at port %0d with a stream in flight", env.cycle, src);
        set_route(src, 3'b001);
      end
    join
    env.drain(20000, "stream across the redirect change");

    // Every write after the first redirected one is redirected too
    first_redirected = -1;
    order_kept = 1;
    foreach (stream[i]) begin
      if (!env.egress_of_serial.exists(stream[i])) begin
        env.fail($sformatf("stream write %0d was not delivered", i));
        continue;
      end
      if (env.egress_of_serial[stream[i]] == 0 && first_redirected < 0) first_redirected = i;
      if (first_redirected >= 0 && env.egress_of_serial[stream[i]] != 0) order_kept = 0;
    end
    $display("[%0d] stream: writes 0 to %0d went to port %0d, the rest to port 0", env.cycle,
             first_redirected - 1, dst);
    env.check(first_redirected > 0, "the stream was not split by the redirect change");
    env.check(order_kept, "a write looked up after a redirected one went to the peer port");
    env.record_egress = 0;
    set_route(src, 3'b000);
    env.send(src, write(src, dst, 8));
    env.drain(4000, "write after redirect off");
  endtask

  // Background traffic between other ports, sent in one batch
  task batch_between(int avoid, int count);
    for (int n = 0; n < count; n++) begin
      int a;
      int b;
      do a = $urandom_range(num_ports - 1);
      while (a == avoid);
      do b = other_port(a);
      while (b == avoid);
      env.send(a, write(a, b, 1 + $urandom_range(63)));
      env.send(a, read(a, b, 1 + $urandom_range(15)));
    end
  endtask

  // Source validation: requests with a requester ID outside the port's bus range
  task source_validation();
    int port;
    int dst;
    bpsw_tlp tlp;
    bit [7:0] outside[2];
    bit [31:0] status;
    start();
    env.enumerate();
    port = ppl + 1;
    dst = 2 * ppl + 1;
    outside[0] = env.sec_bus_of(port) - 1;
    outside[1] = env.sub_bus_of(port) + 1;
    env.cfg_write(port, CFG_VSEC_ROUTE, 32'h4);
    $display("[%0d] source validation on at port %0d (buses %0d to %0d)", env.cycle, port,
             env.sec_bus_of(port), env.sub_bus_of(port));
    foreach (outside[i]) begin
      batch_between(port, 8);
      tlp = write(port, dst, 16);
      tlp.req_id = {outside[i], 8'h08};
      expect_event(port, tlp, 5, $sformatf("posted request from bus %0d", outside[i]));
      batch_between(port, 8);
      tlp = read(port, dst, 4);
      env.release_tag(tlp);
      tlp.req_id = {outside[i], 8'h10};
      env.take_tag10(tlp);
      expect_event(port, tlp, 5, $sformatf("read from bus %0d answered with UR", outside[i]));
    end

    // Requests from inside the range still go through
    for (int n = 0; n < 8; n++) begin
      env.send(port, write(port, dst, 1 + $urandom_range(63)));
      env.send(port, read(port, dst, 4));
    end
    env.drain(8000, "requests from inside the bus range");

    // Other ports saw no event
    for (int p = 0; p < num_ports; p++) begin
      if (p == port) continue;
      env.cfg_read(p, CFG_VSEC_STATUS, status);
      env.check(status[8:0] == 0, $sformatf("port %0d: Error Status %03h", p, status[8:0]));
    end

    // With validation off the same requester ID is forwarded
    env.cfg_write(port, CFG_VSEC_ROUTE, 32'h0);
    tlp = write(port, dst, 16);
    tlp.req_id = {outside[0], 8'h08};
    env.send(port, tlp);
    env.drain(4000, "request from outside the range with validation off");
  endtask

  // Start with infinite partner credits, VC1 enabled on every port and sources paced at link rate
  task vc_weight_start();
    foreach (env.tx[p]) env.tx[p].set_all(PC_INFINITE);
    start();
    env.enumerate(1, 1, 2, 1);
    foreach (env.rx[p]) env.rx[p].pace = 1;
  endtask

  // Write the VC weight fields of a port and read them back
  task set_vc_weights(int dst, int vc0_weight, int vc1_weight);
    bit [31:0] value;
    bit [31:0] data;
    value = {20'h0, 4'(vc1_weight), 4'h0, 4'(vc0_weight)};
    env.cfg_write(dst, CFG_VSEC_WEIGHT, value);
    env.cfg_read(dst, CFG_VSEC_WEIGHT, data);
    env.check(data == value, $sformatf("VC weights read back %08h after writing %08h", data,
                                       value));
  endtask

  // Keep two sources per VC writing 256-byte TLPs to one egress
  task vc_load(int dst, int sources[$], bit vc1_traffic, int vc1_tc, bit vc0_light);
    while (!stop_load) begin
      foreach (sources[i]) begin
        int src;
        src = sources[i];
        if (i >= 2 && !vc1_traffic) continue;
        if (i < 2 && vc0_light) continue;
        while (env.rx[src].queued() < 6) begin
          bpsw_tlp tlp;
          tlp = write(src, dst, 64);
          tlp.tc = i < 2 ? 3'd0 : 3'(vc1_tc);
          env.send(src, tlp);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  // Offer one 256-byte VC0 write every gap cycles from one source
  task vc_trickle(int src, int dst, int gap);
    while (!stop_load) begin
      env.send(src, write(src, dst, 64));
      trickle_bytes += 16 + 4 * 64;
      for (int c = 0; c < gap && !stop_load; c++) env.wait_cycles(1);
    end
  endtask

  // Share of each VC in the egress bytes over a window. A nonzero gap makes
  // sources[0] a light VC0 source that offers one write every gap cycles.
  task vc_window(int dst, int sources[$], bit vc1_traffic, int vc1_tc, int gap,
                 output real share0, output real rate, output longint vc1_bytes,
                 output longint vc0_bytes, output longint vc0_offered);
    longint mark[NUM_VCS];
    longint offered_mark;
    longint total;
    int window;
    int least[NUM_VCS];
    int most[NUM_VCS];
    window = 4000;
    stop_load = 0;
    trickle_bytes = 0;
    fork
      vc_load(dst, sources, vc1_traffic, vc1_tc, gap > 0);
    join_none
    if (gap > 0)
      fork
        vc_trickle(sources[0], dst, gap);
      join_none
    env.wait_cycles(1500);
    foreach (mark[v]) mark[v] = env.tx[dst].bytes_vc[v];
    offered_mark = trickle_bytes;
    least = '{1000, 1000};
    most = '{0, 0};

    // Sample how many TLPs of each VC wait in the switch for the egress
    for (int k = 0; k < window / 50; k++) begin
      int count[NUM_VCS];
      env.wait_cycles(50);
      count = '{0, 0};
      foreach (env.sb.pending[dst][i])
        if (!env.sb.pending[dst][i].optional) count[env.sb.pending[dst][i].vc]++;
      foreach (count[v]) begin
        if (count[v] < least[v]) least[v] = count[v];
        if (count[v] > most[v]) most[v] = count[v];
      end
    end
    $display("[%0d] TLPs in the switch for port %0d over the window: VC0 %0d to %0d, VC1 %0d to %0d",
             env.cycle, dst, least[0], most[0], least[1], most[1]);
    total = 0;
    foreach (mark[v]) total += env.tx[dst].bytes_vc[v] - mark[v];
    vc0_bytes = env.tx[dst].bytes_vc[0] - mark[0];
    vc1_bytes = env.tx[dst].bytes_vc[1] - mark[1];
    vc0_offered = trickle_bytes - offered_mark;
    share0 = total == 0 ? 0.0 : real'(vc0_bytes) / real'(total);
    rate = real'(total) / (26.25 * real'(window));
    stop_load = 1;
    env.drain(40000, "VC weight window");
  endtask

  // Weighted VC arbitration at one egress with both VCs saturated
  task vc_weights();
    int dst;
    int sources[$];
    int weights[3][2];
    real expected[3];
    real share0;
    real rate;
    real both_rate;
    longint vc1_bytes;
    longint vc0_bytes;
    longint vc0_offered;
    real tolerance;
    vc_weight_start();
    dst = 2 * ppl + 1;
    sources = '{1, ppl, ppl + 1, 3 * ppl};
    tolerance = 0.05;

    // VC0 sends weight + 1 TLPs a round, so fields 2 and 0 give 3:1
    weights = '{'{2, 0}, '{1, 1}, '{0, 2}};
    expected = '{0.75, 0.5, 1.0};
    for (int k = 0; k < 3; k++) begin
      bit vc1_traffic;
      vc1_traffic = k < 2;
      set_vc_weights(dst, weights[k][0], weights[k][1]);
      vc_window(dst, sources, vc1_traffic, 4, 0, share0, rate, vc1_bytes, vc0_bytes, vc0_offered);
      $display("[%0d] weights VC0 %0d VC1 %0d, VC1 traffic %0d: VC0 share %0.3f (expected %0.3f +- %0.2f), egress at %0.1f%% of link rate",
               env.cycle, weights[k][0] + 1, weights[k][1] + 1, vc1_traffic, share0, expected[k],
               tolerance, 100.0 * rate);
      env.check(share0 >= expected[k] - tolerance && share0 <= expected[k] + tolerance,
                $sformatf("weights %0d:%0d: VC0 share %0.3f, expected %0.3f", weights[k][0] + 1,
                          weights[k][1] + 1, share0, expected[k]));
      if (k == 0) both_rate = rate;
      if (!vc1_traffic) begin
        env.check(vc1_bytes == 0, $sformatf("VC1 sent %0d bytes with no traffic", vc1_bytes));
        env.check(rate >= 0.9 * both_rate, $sformatf(
                  "VC0 alone reached %0.1f%% of link rate against %0.1f%% with both VCs",
                  100.0 * rate, 100.0 * both_rate));
      end
    end
  endtask

  // Required UR completions for the reads routed to a port that is about to be contained
  function void expect_drain_ur(int port, ref bpsw_expect urs[$]);
    foreach (env.sb.pending[port][i]) begin
      bpsw_expect item;
      item = env.sb.pending[port][i];
      if (item.optional || item.ingress < 0 || item.tlp.cls() != CLS_NP) continue;
      urs.push_back(env.sb.expect_at(env.model.ur_completion(item.tlp, port), item.ingress, -1,
                                     item.serial));
      item.optional = 1;
    end
  endfunction

  function bit still_pending(bpsw_expect item);
    foreach (env.sb.pending[item.egress][i]) if (env.sb.pending[item.egress][i] == item) return 1;
    return 0;
  endfunction

  // A contained port drains its reads with UR while its own ingress and partner are stuck
  task contained_np_injection();
    int port;
    int stuck;
    int waiting;
    bpsw_expect urs[$];
    port = 2 * ppl + 1;
    stuck = ppl + 1;
    env.tx[port].init_hdr[0][CLS_NP] = 0;
    start();
    env.enumerate();

    // Fill the port's own ingress with writes and reads to a port whose partner holds P and NP
    env.tx[stuck].set_mode(0, CLS_P, PC_HOLD);
    env.tx[stuck].set_mode(0, CLS_NP, PC_HOLD);
    for (int n = 0; n < 48; n++) begin
      env.send(port, write(port, stuck, 128));
      if (n % 4 == 0) env.send(port, read(port, stuck, 16));
    end

    // Reads to the port from every other port wait on its NP credits
    for (int p = 0; p < num_ports; p++) begin
      if (p == port || p == stuck) continue;
      env.send(p, read(p, port, 1 + $urandom_range(15)));
    end
    env.wait_cycles(2000);
    env.tx[port].set_all(PC_HOLD);
    $display("[%0d] containing port %0d: %0d of its TLPs still queued at its partner", env.cycle,
             port, env.rx[port].queued());

    // Contain with the reads held: each must come back as UR from the port
    expect_drain_ur(port, urs);
    env.optional_ingress[port] = 1;
    env.block_port(port);
    env.cfg_write(port, CFG_VSEC_CONTAIN, 32'h8000_0000, 4'h8);
    env.block_port(port);
    env.optional_ingress[port] = 0;
    env.rx[port].flush();
    $display("[%0d] %0d reads to answer with UR", env.cycle, urs.size());
    env.check(urs.size() != 0, "no read waited at the port before containment");
    env.wait_cycles(3000);
    waiting = 0;
    foreach (urs[i]) if (still_pending(urs[i])) waiting++;
    env.check(waiting == 0, $sformatf(
              "%0d of %0d UR completions of the contained port still held after 3000 cycles",
              waiting, urs.size()));

    // Release everything and check the port works again
    env.tx[stuck].set_all(PC_FINITE);
    env.tx[port].set_all(PC_FINITE);
    env.tx[port].grant(0, CLS_NP, 16, 0);
    env.drain(40000, "traffic to the stuck port");
    release_port(port);
    env.wait_cycles(50);
    for (int n = 0; n < 8; n++) begin
      env.send(port, read(port, 0, 4));
      env.send(0, read(0, port, 4));
    end
    env.drain(20000, "reads after the release");
  endtask

  // Broadcasts from port 0 while configuration requests wait for the configuration unit
  task bcast_cfg_wait();
    env.tx[0].init_hdr[0][CLS_CPL] = 4;
    start();
    env.enumerate();
    for (int round = 0; round < 6; round++) begin
      env.tx[0].set_mode(0, CLS_CPL, PC_HOLD);
      for (int n = 0; n < 12; n++) begin
        bpsw_tlp cfg;
        cfg = new();
        cfg.kind = TK_CFGRD1;
        cfg.len_dw = 1;
        cfg.fill();
        cfg.req_id = 16'h0000;
        cfg.tag = env.take_tag(16'h0000);
        cfg.tgt_id = env.function_id(1 + $urandom_range(num_ports - 2));
        cfg.reg_num = 10'(CFG_BUS / 4);
        env.send(0, cfg);
        if (n % 3 == round % 3) begin
          bpsw_tlp msg;
          msg = new();
          msg.kind = n % 2 ? TK_MSGD : TK_MSG;
          msg.len_dw = n % 2 ? 11'(1 + $urandom_range(15)) : 0;
          msg.fill();
          msg.msg_route = MRT_BCAST;
          msg.req_id = 16'h0000;
          env.send(0, msg);
        end
      end
      env.wait_cycles(800 + 200 * round);
      $display("[%0d] round %0d: releasing Cpl credits of port 0", env.cycle, round);
      env.tx[0].set_mode(0, CLS_CPL, PC_FINITE);
      env.drain(20000, $sformatf("broadcasts and configuration reads, round %0d", round));
      if (!env.quiet()) env.give_up($sformatf("port 0 stopped in round %0d", round));
    end
  endtask

  // Partner of a downstream port other than port 0, on the next leaf
  function int ring_partner(int p);
    return 1 + (p - 1 + ppl) % (num_ports - 1);
  endfunction

  // Bytes that left the downstream ports on VC1
  function longint ring_bytes();
    longint total;
    total = 0;
    for (int p = 1; p < num_ports; p++) total += env.tx[p].bytes_vc[1];
    return total;
  endfunction

  // Port 0's partner withholds P credits while every other port writes to it
  task ecr_port0_hold();
    int waiting;
    int to_port0;
    longint mark;
    real baseline;
    real held;
    start();
    env.enumerate(1, 1, 2, 1);
    stop_load = 0;

    // Traffic between the other ports on VC1, a 256-byte write every 40 cycles a port
    fork
      while (!stop_load) begin
        for (int p = 1; p < num_ports; p++) begin
          bpsw_tlp tlp;
          tlp = write(p, ring_partner(p), 64);
          tlp.tc = 4;
          env.send(p, tlp);
        end
        env.wait_cycles(40);
      end
    join_none
    env.wait_cycles(1000);
    mark = ring_bytes();
    env.wait_cycles(2000);
    baseline = real'(ring_bytes() - mark) / 2000.0;

    // Eight 512-byte writes to port 0 from every other port while its partner holds P. They
    // stay far below the ingress storage, so that only cells parked in the fabric can slow
    // the other traffic.
    env.tx[0].set_mode(0, CLS_P, PC_HOLD);
    for (int n = 0; n < 8; n++)
      for (int p = 1; p < num_ports; p++) env.send(p, write(p, 0, 128));
    $display("[%0d] port 0 P credits held, 8 writes to port 0 from each of %0d ports", env.cycle,
             num_ports - 1);
    env.wait_cycles(1000);
    mark = ring_bytes();
    env.wait_cycles(2000);
    held = real'(ring_bytes() - mark) / 2000.0;
    waiting = 0;
    for (int p = 1; p < num_ports; p++) waiting += env.rx[p].queue[1][CLS_P].size();
    to_port0 = 0;
    for (int p = 1; p < num_ports; p++) to_port0 += env.rx[p].queue[0][CLS_P].size();
    $display("[%0d] waiting at their partners: %0d VC1 writes between other ports, %0d writes to port 0",
             env.cycle, waiting, to_port0);
    $display("[%0d] traffic between other ports: %0.2f bytes a cycle before, %0.2f while port 0 is held (at least 90%% required)",
             env.cycle, baseline, held);
    env.check(held >= 0.9 * baseline, $sformatf(
              "traffic between other ports fell to %0.2f bytes a cycle from %0.2f", held,
              baseline));
    stop_load = 1;
    $display("[%0d] releasing P credits of port 0", env.cycle);
    env.tx[0].set_mode(0, CLS_P, PC_FINITE);
    env.drain(80000, "writes to port 0 after the release");
  endtask

  // One egress receiving 1-cell and 512-byte writes from every leaf
  task ecr_mixed_sizes();
    int dst;
    start();
    env.enumerate();
    dst = ppl + 1;

    // First a 1-cell write from each port, then 512-byte writes behind them
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < num_ports; p++) begin
        if (p == dst) continue;
        env.send(p, write(p, dst, 1));
        if (round % 2 == 0) env.send(p, write(p, dst, 128));
        else env.send(p, write(p, dst, $urandom_range(1) ? 1 : 128));
      end
      $display("[%0d] round %0d of mixed writes to port %0d queued", env.cycle, round, dst);
      env.wait_cycles(200);
    end
    env.drain(60000, "mixed 1-cell and 512-byte writes");
  endtask

  // Link-down and malformed TLPs cut short, then 512-byte writes to the same egress
  task ecr_cut_short();
    int src;
    int dst;
    longint mark;
    longint start_cycle;
    real rate;
    start();
    env.enumerate();
    src = 1;
    dst = 2 * ppl + 1;
    for (int round = 0; round < 3; round++) begin
      bpsw_tlp big;
      big = write(src, dst, 128);
      env.send(src, big);
      while (env.rx[src].current != big) env.wait_cycles(1);
      env.wait_cycles(4 + 3 * round);
      $display("[%0d] round %0d: link of port %0d down in a 512-byte write", env.cycle, round,
               src);
      env.set_link(src, 0);
      env.wait_cycles(50);
      env.set_link(src, 1);
      env.wait_cycles(20);
    end
    for (int n = 0; n < 24; n++) begin
      bpsw_tlp bad;
      bad = write(ppl, dst, 128);
      bad.body_dw = 24 + $urandom_range(100);
      env.send(ppl, bad);
    end
    env.drain(20000, "TLPs cut short");

    // The egress must still take full-size writes at its link rate
    mark = env.tx[dst].bytes;
    start_cycle = env.cycle;
    for (int n = 0; n < 40; n++) begin
      env.send(src, write(src, dst, 128));
      env.send(ppl, write(ppl, dst, 128));
      env.send(3 * ppl, write(3 * ppl, dst, 128));
    end
    env.drain(40000, "512-byte writes after the cut-short TLPs");
    rate = real'(env.tx[dst].bytes - mark) / (26.25 * real'(env.cycle - start_cycle));
    $display("[%0d] port %0d ran at %0.1f%% of link rate for the writes", env.cycle, dst,
             100.0 * rate);
    env.check(rate >= 0.5, $sformatf("port %0d ran at %0.1f%% of link rate", dst, 100.0 * rate));
  endtask

  // NP credits of one egress at zero while 512-byte completions and writes reach it on both VCs
  task ecr_np_zero();
    int dst;
    int reads;
    dst = ppl + 1;
    env.tx[dst].init_hdr[0][CLS_NP] = 0;
    env.tx[dst].init_hdr[1][CLS_NP] = 0;
    start();
    env.enumerate(1, 1, 2, 1);
    env.sb.posted_bound = 2000;
    foreach (env.completer[p]) env.completer[p].max_chunk = 512;

    // Reads to the egress from every leaf stall on its NP credits
    reads = 0;
    for (int p = 0; p < num_ports; p++) begin
      bpsw_tlp tlp;
      if (p == dst) continue;
      tlp = read(p, dst, 4);
      tlp.tc = p % 2 ? 3'd4 : 3'd0;
      env.send(p, tlp);
      reads++;
    end
    $display("[%0d] %0d reads held at port %0d with no NP credits", env.cycle, reads, dst);

    // Below the link rate: a 512-byte write and a 512-byte read answered to the egress every 64 cycles
    for (int n = 0; n < 80; n++) begin
      bpsw_tlp tlp;
      int src;
      src = other_port(dst, n % 2);
      tlp = write(src, dst, 128);
      tlp.tc = n % 2 ? 3'd4 : 3'd0;
      env.send(src, tlp);
      tlp = read(dst, src, 128);
      tlp.tc = n % 3 ? 3'd0 : 3'd4;
      env.send(dst, tlp);
      env.wait_cycles(64);
      if (n % 20 == 19) $display("[%0d] %0d writes and reads sent", env.cycle, n + 1);
    end
    env.wait_cycles(2000);
    env.check(env.tx[dst].tlps_cls[CLS_NP] == 0, "NP TLPs left a port with no NP header credits");
    env.check(env.sb.outstanding_at(dst) <= reads, $sformatf(
              "port %0d: %0d TLPs outstanding while only %0d reads should wait for NP credits",
              dst, env.sb.outstanding_at(dst), reads));
    $display("[%0d] releasing NP credits of port %0d", env.cycle, dst);
    env.tx[dst].grant(0, CLS_NP, 32, 0);
    env.tx[dst].grant(1, CLS_NP, 32, 0);
    env.drain(40000, "NP credit release");
  endtask

  // Four reads of one port wait for NP credit at four egress ports while a read to a fifth
  // egress, behind a write stream that never runs dry, must still complete. The fifth read
  // crosses the fabric twice (36 cycles each), waits for at most ACK_DEPTH (7) write acks
  // (one crossing), one egress credit ask (8), the staged writes ahead of it at its egress
  // (36 cells, 44 cycles) and its completer (60), about 240 cycles in all. The bound allows
  // four times that, and the stream runs on for twice the bound.
  task plsel_wait_slots();
    int src;
    int remote[$];
    int held[4];
    int fifth;
    int read_bound;
    int fill_reads;
    bpsw_tlp reads[4];
    bpsw_tlp probe;
    longint asked;
    longint entered;
    longint finished;
    int writes_pending;
    src = 1;
    read_bound = 1000;
    fill_reads = 12;
    for (int p = 0; p < num_ports; p++) if (leaf_of(p) != leaf_of(src)) remote.push_back(p);
    foreach (held[k]) held[k] = remote[k * remote.size() / 5];
    fifth = remote[4 * remote.size() / 5];
    foreach (held[k]) env.tx[held[k]].init_hdr[0][CLS_NP] = 0;
    start();
    env.enumerate();
    env.sb.posted_bound = 2000;
    $display("[%0d] NP header credits of ports %0d, %0d, %0d and %0d held at zero, fifth egress %0d, reads from port %0d",
             env.cycle, held[0], held[1], held[2], held[3], fifth, src);

    // Fill the NP allotment of every held egress from ports of the other leaves
    foreach (held[k]) begin
      int others[$];
      foreach (remote[i]) if (remote[i] != held[k] && remote[i] != fifth) others.push_back(remote[i]);
      for (int n = 0; n < fill_reads; n++) begin
        int other;
        other = others[(n + k) % others.size()];
        env.send(other, read(other, held[k], 1));
      end
    end

    // Wait past the release of idle balances, so that every NP cell lent is spent
    env.wait_cycles(1500);
    foreach (held[k])
      env.check(env.tx[held[k]].tlps_cls[CLS_NP] == 0, $sformatf(
                "port %0d sent an NP TLP with no NP header credits", held[k]));
    $display("[%0d] %0d reads queued at each held egress", env.cycle, fill_reads);

    // Send a write and a read on each held stream, so that every read first waits for its write
    foreach (held[k]) begin
      env.send(src, write(src, held[k], 16));
      wait_sent(src);
      reads[k] = read(src, held[k], 1);
      env.send(src, reads[k]);
      wait_sent(src);
    end

    // Hold the four reads for thousands of cycles
    env.wait_cycles(2000);
    foreach (held[k]) begin
      env.check(pending_at(held[k], reads[k].serial) == 1, $sformatf(
                "read from port %0d to port %0d left with no NP header credits: %s", src, held[k],
                reads[k].describe()));
      env.check(env.tx[held[k]].tlps_cls[CLS_NP] == 0, $sformatf(
                "port %0d sent an NP TLP with no NP header credits", held[k]));
    end
    $display("[%0d] four reads of port %0d held for 2000 cycles, starting the fifth stream",
             env.cycle, src);

    // Keep 64-byte writes to the fifth egress in flight, one every eight cycles
    stop_load = 0;
    fork
      while (!stop_load) begin
        if (env.rx[src].queued_class(CLS_P) < 4) env.send(src, write(src, fifth, 16));
        env.wait_cycles(8);
      end
    join_none
    env.wait_cycles(400);
    asked = env.cycle;

    // Send the fifth read and time it from its first beat to its completion
    probe = read(src, fifth, 1);
    env.send(src, probe);
    while (probe.in_cycle == 0) begin
      if (env.cycle - asked > 4000) env.give_up("fifth read not sent for 4000 cycles");
      env.wait_cycles(1);
    end
    entered = probe.in_cycle;
    while (env.tag_busy(probe.req_id, probe.tag, probe.tag_hi) &&
           env.cycle - entered <= 2 * read_bound)
      env.wait_cycles(1);
    finished = env.cycle;
    writes_pending = 0;
    foreach (env.sb.pending[fifth][i])
      if (env.sb.pending[fifth][i].ingress == src && env.sb.pending[fifth][i].tlp.cls() == CLS_P)
        writes_pending++;
    $display("[%0d] fifth read entered at cycle %0d and %s after %0d cycles (bound %0d), %0d writes of its stream in the switch",
             env.cycle, entered,
             env.tag_busy(probe.req_id, probe.tag, probe.tag_hi) ? "was still open" : "completed",
             finished - entered, read_bound, writes_pending);
    env.check(!env.tag_busy(probe.req_id, probe.tag, probe.tag_hi) &&
              finished - entered <= read_bound, $sformatf(
              "read to port %0d with four wait slots of port %0d held: no completion within %0d cycles: %s",
              fifth, src, read_bound, probe.describe()));

    // Run the stream on past twice the bound, then stop it
    while (env.cycle - entered < 2 * read_bound) env.wait_cycles(16);
    stop_load = 1;
    foreach (held[k])
      env.check(pending_at(held[k], reads[k].serial) == 1, $sformatf(
                "read from port %0d to port %0d left with no NP header credits: %s", src, held[k],
                reads[k].describe()));

    // Return the NP credits and let every read complete
    $display("[%0d] releasing NP credits of the held egress ports", env.cycle);
    foreach (held[k]) env.tx[held[k]].grant(0, CLS_NP, 32, 0);
    env.drain(40000, "held reads after the NP credit release");
    foreach (reads[k])
      env.check(!env.tag_busy(reads[k].req_id, reads[k].tag, reads[k].tag_hi), $sformatf(
                "read from port %0d to port %0d got no completion after the release: %s", src,
                held[k], reads[k].describe()));
  endtask

  // Give a read a free tag whose completion flow lies in the given flow entry, or outside it
  function void tag_for_entry(bpsw_tlp tlp, int completer, int requester_port,
                              bit [FLOW_IDX_W-1:0] entry, bit in_entry);
    int first;
    env.busy_tag.delete(env.txn_key(tlp));
    first = $urandom_range(1023);
    for (int n = 0; n < 1024; n++) begin
      bit [9:0] tag;
      bit match;
      tag = 10'(first + n);
      match = flow_hash(PORT_W'(completer), PORT_W'(requester_port), 1'b0, tlp.req_id,
                        tag[7:0]) == entry;
      if (match != in_entry || env.tag_busy(tlp.req_id, tag[7:0], tag[9:8])) continue;
      {tlp.tag_hi, tlp.tag} = tag;
      env.busy_tag[env.txn_key(tlp)] = 1;
      return;
    end
    env.give_up($sformatf("no free tag of requester %04h for flow entry %0d", tlp.req_id, entry));
  endfunction

  // Completions of one leaf keep one flow entry at its limit while another port of the leaf
  // sends completions of other entries to one of the same egress ports. A completion of the
  // other port crosses the fabric (36 cycles), may ask for egress credit (8) and waits for at
  // most ACK_DEPTH (7) acks of its leaf to that egress (one more crossing), about 80 cycles.
  // The bound allows six times that. Without shared_dst the busy port's completions to the
  // shared egress lie outside the full entry, which is the control case.
  task plsel_conflict_room(bit shared_dst);
    int busy_port;
    int free_port;
    int dst;
    int fill_dsts[$];
    int fill_srcs[$];
    bit [FLOW_IDX_W-1:0] entry;
    int age_bound;
    int window;
    int free_sent;
    int free_done;
    int samples;
    int pressed;
    longint oldest_age;
    longint mark;
    bpsw_tlp free_reads[$];
    busy_port = ppl;
    free_port = ppl + 1;
    dst = 2 * ppl;
    fill_dsts = {2 * ppl + 1, 3 * ppl, 3 * ppl + 1, 1};
    fill_srcs.push_back(busy_port);
    for (int k = ppl + 2; k < 2 * ppl; k++) fill_srcs.push_back(k);
    entry = 7'd70;
    age_bound = 500;
    window = 6000;

    // Let the ports that fill the entry take reads faster than the completers answer them
    foreach (fill_srcs[s]) env.tx[fill_srcs[s]].init_hdr[0][CLS_NP] = 120;
    start();
    env.enumerate();
    foreach (env.completer[p]) begin
      env.completer[p].latency_min = 2;
      env.completer[p].latency_max = 6;
      env.completer[p].queue_limit = 8;
    end
    $display("[%0d] flow entry %0d filled from %0d ports of leaf %0d, completions of port %0d to port %0d outside it",
             env.cycle, entry, fill_srcs.size(), leaf_of(busy_port), free_port, dst);
    $display("[%0d] completions of port %0d to port %0d %s the entry", env.cycle, busy_port, dst,
             shared_dst ? "in" : "outside");

    // Send reads to the ports that fill the entry from four egress ports and the shared one
    stop_load = 0;
    fork
      while (!stop_load) begin
        foreach (fill_dsts[i]) add_entry_read(fill_dsts[i], fill_srcs, entry, 1);
        add_entry_read(dst, fill_srcs, entry, shared_dst);
        env.wait_cycles(1);
      end
    join_none

    // Reads of the egress port to the other port, one every eight cycles, never in the entry
    fork
      while (!stop_load) begin
        bpsw_tlp tlp;
        tlp = env.mem_request(TK_MRD, dst, free_port, 1);
        tag_for_entry(tlp, free_port, dst, entry, 0);
        free_reads.push_back(tlp);
        env.send(dst, tlp);
        env.wait_cycles(8);
      end
    join_none
    env.wait_cycles(1000);

    // Sample the age of the other port's completions inside the switch over the window
    mark = env.cycle;
    oldest_age = 0;
    samples = 0;
    pressed = 0;
    free_sent = free_reads.size();
    while (env.cycle - mark < window) begin
      bit waiting;
      foreach (env.sb.pending[dst][i]) begin
        bpsw_expect item;
        item = env.sb.pending[dst][i];
        if (item.optional || item.ingress != free_port) continue;
        if (env.cycle - item.in_cycle > oldest_age) oldest_age = env.cycle - item.in_cycle;
      end

      // Count the samples in which a completion of the full entry has waited past two crossings
      waiting = 0;
      foreach (fill_srcs[s])
        for (int e = 0; e < num_ports; e++)
          foreach (env.sb.pending[e][i])
            if (env.sb.pending[e][i].ingress == fill_srcs[s] && !env.sb.pending[e][i].optional &&
                env.cycle - env.sb.pending[e][i].in_cycle > 72)
              waiting = 1;
      samples++;
      pressed += waiting;
      env.wait_cycles(8);
    end
    free_done = 0;
    for (int i = free_sent; i < free_reads.size(); i++)
      free_done += !env.tag_busy(free_reads[i].req_id, free_reads[i].tag, free_reads[i].tag_hi);
    $display("[%0d] over %0d cycles: completions of port %0d to port %0d waited at most %0d cycles (bound %0d), %0d of %0d reads completed",
             env.cycle, window, free_port, dst, oldest_age, age_bound, free_done,
             free_reads.size() - free_sent);
    $display("[%0d] completions of flow entry %0d waited past 72 cycles in %0d of %0d samples",
             env.cycle, entry, pressed, samples);
    env.check(pressed * 2 >= samples, $sformatf(
              "flow entry %0d was under pressure in only %0d of %0d samples", entry, pressed,
              samples));
    env.check(oldest_age <= age_bound, $sformatf(
              "completion of port %0d to port %0d waited %0d cycles beside a full flow entry (bound %0d)",
              free_port, dst, oldest_age, age_bound));
    env.check(free_done * 10 >= (free_reads.size() - free_sent) * 9, $sformatf(
              "only %0d of %0d reads of port %0d to port %0d completed in the window", free_done,
              free_reads.size() - free_sent, dst, free_port));
    stop_load = 1;
    env.drain(40000, "completions after the flow entry load");
  endtask

  // Keep up to 24 reads open from one requester to the ports that fill the flow entry
  function void add_entry_read(int requester_port, int fill_srcs[$], bit [FLOW_IDX_W-1:0] entry,
                               bit in_entry);
    int target;
    int open;
    bpsw_tlp tlp;
    if (env.rx[requester_port].queued_class(CLS_NP) >= 2) return;
    target = fill_srcs[$urandom_range(fill_srcs.size() - 1)];
    open = env.completer[target].jobs.size() + env.rx[target].queued_class(CLS_CPL);
    if (open >= 24) return;
    tlp = env.mem_request(TK_MRD, requester_port, target, 1);
    tag_for_entry(tlp, target, requester_port, entry, in_entry);
    env.send(requester_port, tlp);
  endfunction

  // Writes and reads among the ports other than two, until stop_load is set
  int background_sent;

  task background_load(int skip_a, int skip_b, int gap);
    stop_load = 0;
    background_sent = 0;
    fork
      begin
        while (!stop_load) begin
          int src;
          int dst;
          do src = $urandom_range(num_ports - 1); while (src == skip_a || src == skip_b);
          do dst = $urandom_range(num_ports - 1);
          while (dst == src || dst == skip_a || dst == skip_b);
          env.send(src, write(src, dst, 1 + $urandom_range(63)));
          if ($urandom_range(3) == 0) env.send(src, read(src, dst, 1 + $urandom_range(31)));
          background_sent++;
          throttle(src, 8);
          env.wait_cycles(gap);
        end
      end
    join_none
  endtask

  // TLPs that left the ports other than two
  function longint delivered_besides(int skip_a, int skip_b);
    longint total;
    total = 0;
    for (int p = 0; p < num_ports; p++)
      if (p != skip_a && p != skip_b) total += env.sb.delivered_port[p];
    return total;
  endfunction

  // Wait until a port's partner has sent nothing for a while with requests still queued
  task wait_port_stalled(int port, int quiet_cycles, string what);
    longint last_sent;
    longint still;
    longint start;
    last_sent = -1;
    still = 0;
    start = env.cycle;
    while (still < quiet_cycles) begin
      if (env.rx[port].sent == last_sent) still += 16;
      else still = 0;
      last_sent = env.rx[port].sent;
      if (env.cycle - start > 40000) begin
        env.fail($sformatf("%s: port %0d kept sending for 40000 cycles", what, port));
        return;
      end
      env.wait_cycles(16);
    end
    env.check(env.rx[port].queued() != 0, $sformatf(
              "%s: port %0d sent every queued request, so the switch never refused one", what,
              port));
  endtask

  // UR completions still predicted for requests of a port
  function int ur_pending(int port, bit serials[int]);
    int count;
    count = 0;
    foreach (env.sb.pending[port][i]) begin
      bpsw_expect item;
      item = env.sb.pending[port][i];
      if (item.ingress < 0 && item.tlp.is_cpl() && item.tlp.status == CPL_UR &&
          serials.exists(item.serial))
        count++;
    end
    return count;
  endfunction

  // Take a link down for some cycles, with a write from another port entering in the first
  // cycle of the link-up, and return the cycles from the link-up to the step of the limits
  task cycle_link(int port, int sender, int down_cycles, output longint delay);
    bpsw_tlp probe;
    longint up;
    longint start;
    int dropped;

    // Bring the link up at one phase of the 16-cycle top-up rounds in every call
    while ((env.cycle + 1 + down_cycles) % 16 != 0) env.wait_cycles(1);
    env.set_link(port, 0);

    // The model drops the completions of the old link
    dropped = env.urs_dropped;
    env.wait_cycles(down_cycles);
    probe = write(sender, port, 16);
    env.send(sender, probe);
    up = env.cycle + 1;
    env.set_link(port, 1);
    start = env.cycle;
    while (env.rx[port].step_cycle < 0 && env.cycle - start < 1000) env.wait_cycles(1);
    env.check(env.rx[port].step_cycle >= 0, $sformatf(
              "port %0d: limits still zero 1000 cycles after the link-up with %0d UR completions dropped",
              port, dropped));
    env.check(env.rx[port].up_cycle == up, $sformatf(
              "port %0d: link-up seen by the receive model at cycle %0d, not %0d", port,
              env.rx[port].up_cycle, up));
    env.wait_cycles(2);
    env.check(probe.in_cycle == up, $sformatf(
              "write from port %0d entered at cycle %0d, not in the first cycle of the link-up (%0d)",
              sender, probe.in_cycle, up));
    delay = env.rx[port].step_cycle < 0 ? -1 : env.rx[port].step_cycle - env.rx[port].up_cycle;
    $display("[%0d] port %0d down for %0d cycles with %0d UR completions dropped: limits stepped %0d cycles after the link-up",
             env.cycle, port, down_cycles, dropped, delay);
  endtask

  // A link taken down while UR completions of its port are held
  task linkup_ur_held();
    int port;
    int sender;
    int held;
    bit serials[int];
    longint delay_plain_short;
    longint delay_plain_long;
    longint delay_held_short;
    longint delay_held_long;
    longint delivered_before;
    port = ppl + 1;
    sender = 3 * ppl;
    env.tx[port].init_hdr[0][CLS_CPL] = 0;
    env.tx[port].init_data[0][CLS_CPL] = 0;
    start();
    env.enumerate();
    env.tx[port].set_mode(0, CLS_CPL, PC_HOLD);
    background_load(port, sender, num_ports > 8 ? 2 : 8);
    env.wait_cycles(1000);

    // Link-downs of one and of 400 cycles with nothing held
    $display("[%0d] port %0d: link-downs with no UR completion held", env.cycle, port);
    cycle_link(port, sender, 1, delay_plain_short);
    env.wait_cycles(500);
    cycle_link(port, sender, 400, delay_plain_long);
    env.wait_cycles(500);

    // Requests to the port's own window are answered with UR, which wait for Cpl credit
    for (int n = 0; n < 200; n++) begin
      bpsw_tlp tlp;
      tlp = env.mem_request(TK_MRD, port, port, 1);
      env.send(port, tlp);
      serials[tlp.serial] = 1;
    end
    for (int round = 0; round < 2; round++) begin
      int down;
      longint delay;
      down = round == 0 ? 1 : 400;
      wait_port_stalled(port, 600, $sformatf("round %0d", round));
      held = ur_pending(port, serials);
      $display("[%0d] round %0d: port %0d holds %0d UR completions, %0d requests wait at its partner",
               env.cycle, round, port, held, env.rx[port].queued());
      env.check(held >= 8, $sformatf(
                "round %0d: only %0d UR completions of port %0d held before the link-down", round,
                held, port));
      delivered_before = delivered_besides(port, sender);
      cycle_link(port, sender, down, delay);
      if (round == 0) delay_held_short = delay;
      else delay_held_long = delay;
      env.wait_cycles(1000);
      $display("[%0d] round %0d: %0d TLPs of other ports delivered in the 1000 cycles after the link-up",
               env.cycle, round, delivered_besides(port, sender) - delivered_before);

      // Credit for 16 completions on the new link, after which the rest are held again
      env.tx[port].grant(0, CLS_CPL, 16, 0);
    end

    // The limits may step no later while held completions are dropped than with none held
    if (delay_held_short >= 0)
      env.check(delay_held_short > 1, $sformatf(
                "port %0d: limits nonzero %0d cycles after a one-cycle link-down with UR completions held",
                port, delay_held_short));
    if (delay_held_long >= 0)
      env.check(delay_held_long <= delay_plain_long, $sformatf(
              "port %0d: limits stepped %0d cycles after a 400-cycle link-down with UR completions held, %0d with none held",
              port, delay_held_long, delay_plain_long));
    $display("[%0d] step after link-up: %0d and %0d cycles with nothing held (down 1 and 400 cycles), %0d and %0d with UR completions held",
             env.cycle, delay_plain_short, delay_plain_long, delay_held_short, delay_held_long);

    // Release the completions and check that the port carries traffic both ways
    stop_load = 1;
    env.tx[port].set_mode(0, CLS_CPL, PC_FINITE);
    env.tx[port].grant(0, CLS_CPL, 64, 1024);
    env.drain(40000, "UR completions on the new link");
    for (int n = 0; n < 40; n++) begin
      int other;
      other = other_port(port);
      env.send(other, write(other, port, 1 + $urandom_range(63)));
      env.send(port, write(port, other, 1 + $urandom_range(63)));
      if (n % 4 == 0) env.send(port, read(port, other, 8));
    end
    env.drain(40000, "traffic through the port after the link-ups");
    $display("[%0d] %0d background rounds sent", env.cycle, background_sent);
  endtask

  // Scoreboard self-test: a swap of two writes of one stream with equal address and payload
  task sb_swap_check();
    bpsw_scoreboard probe;
    bpsw_tlp first;
    bpsw_tlp middle;
    bpsw_tlp twin;
    int src;
    int dst;
    start();
    env.enumerate();
    src = 1;
    dst = ppl + 1;
    for (int variant = 0; variant < 3; variant++) begin
      probe = new(num_ports, env.model);
      probe.probe = 1;
      first = write(src, dst, 16);
      middle = write(src, dst, 4);
      twin = first.copy();

      // Without the running number the twin cannot be told from the first write
      if (variant != 2) env.number_posted(twin, src);
      first.serial = 1;
      middle.serial = 2;
      twin.serial = 3;
      probe.now = 100;
      void'(probe.expect_at(first.copy(), dst, src, 1));
      probe.now = 110;
      void'(probe.expect_at(middle.copy(), dst, src, 2));
      probe.now = 120;
      void'(probe.expect_at(twin.copy(), dst, src, 3));
      probe.now = 200;
      if (variant == 0) begin
        void'(probe.deliver(dst, first.copy()));
        void'(probe.deliver(dst, middle.copy()));
        void'(probe.deliver(dst, twin.copy()));
      end else begin
        void'(probe.deliver(dst, twin.copy()));
        void'(probe.deliver(dst, middle.copy()));
        void'(probe.deliver(dst, first.copy()));
      end
      probe.final_check();
      foreach (probe.caught[i]) $display("[%0d] variant %0d, the probe reports: %s", env.cycle,
                                         variant, probe.caught[i]);
      case (variant)
        0: env.check(probe.caught.size() == 0 && probe.ambiguous == 0, $sformatf(
                     "writes in order: the probe reported %0d failures", probe.caught.size()));
        1: begin
          bit all_a2a;
          all_a2a = 1;
          foreach (probe.caught[i]) all_a2a &= probe.caught[i].substr(0, 3) == "A2a:";
          env.check(probe.caught.size() == 3 && all_a2a, $sformatf(
                    "numbered twin delivered first: the probe reported %0d failures, not three A2a",
                    probe.caught.size()));
        end
        default: env.check(probe.caught.size() == 0 && probe.ambiguous == 1, $sformatf(
                           "unnumbered twin: %0d failures and %0d ambiguous matches, expected 0 and 1",
                           probe.caught.size(), probe.ambiguous));
      endcase
    end

    // The same pattern through the switch, where the order must hold
    for (int n = 0; n < 64; n++) begin
      first = write(src, dst, 16);
      twin = first.copy();
      env.number_posted(twin, src);
      env.send(src, first);
      env.send(src, write(src, dst, 1 + $urandom_range(7)));
      env.send(src, twin);
      throttle(src, 8);
    end
    env.drain(20000, "numbered twins");
    env.check(env.sb.ambiguous == 0, $sformatf("%0d ambiguous matches with numbered writes",
                                               env.sb.ambiguous));
  endtask

  // Scoreboard self-test: a posted stream held behind a stalled read while its egress is busy
  task sb_progress_check();
    bpsw_scoreboard probe;
    bit idle_credit[][NUM_VCS];
    int src;
    int held_dst;
    int dst;
    int other;
    string names[6];
    start();
    env.enumerate();
    src = 1;
    held_dst = ppl + 1;
    dst = 2 * ppl + 1;
    other = 3 * ppl + 1;
    idle_credit = new[num_ports];
    names = '{"write at an idle egress with credits", "egress idle without P credits",
              "egress busy with another port's writes", "older P of the stream ahead",
              "eight older P of the port to a held egress", "seven older P of the port to a held egress"};

    // Variants 0, 3 and 5 must be flagged once, the others never
    for (int variant = 0; variant < 6; variant++) begin
      bpsw_tlp held_write;
      bpsw_expect held;
      bpsw_expect ahead;
      int ahead_count;
      int due;
      probe = new(num_ports, env.model);
      probe.probe = 1;
      probe.now = 10;
      ahead = null;
      ahead_count = variant == 4 ? 8 : variant == 5 ? 7 : 0;
      for (int n = 0; n < ahead_count; n++)
        void'(probe.expect_at(write(src, held_dst, 16), held_dst, src, 1 + n));
      if (variant == 3) ahead = probe.expect_at(write(src, dst, 16), dst, src, 1);
      probe.now = 30;
      held_write = write(src, dst, 16);
      held = probe.expect_at(held_write, dst, src, 20);

      // Step the probe over 2,560 cycles with the ports' idle and credit state of the variant
      for (int step = 0; step < 160; step++) begin
        for (int cycle = 0; cycle < 16; cycle++) begin
          probe.now = 40 + 16 * step + cycle;
          foreach (idle_credit[e, v]) idle_credit[e][v] = 1;
          idle_credit[held_dst][0] = 0;
          if (variant == 1 || (variant == 2 && cycle % 8 != 0)) idle_credit[dst][0] = 0;
          probe.count_idle(idle_credit);
        end
        if (variant == 2) begin
          bpsw_tlp busy;
          busy = write(other, dst, 8);
          void'(probe.expect_at(busy, dst, other, 100 + step));
          void'(probe.deliver(dst, busy.copy()));
        end
        probe.progress_waits();
      end
      foreach (probe.caught[i]) $display("[%0d] variant %0d, the probe reports: %s", env.cycle,
                                         variant, probe.caught[i]);
      $display("[%0d] variant %0d (%s): held write counted %0d cycles, longest count %0d",
               env.cycle, variant, names[variant], held.progress_wait,
               probe.longest_progress_wait);
      due = variant inside {0, 3, 5};
      env.check(probe.caught.size() == due && probe.progress_flags == due, $sformatf(
                "variant %0d (%s): the probe reported %0d failures, expected %0d", variant,
                names[variant], probe.caught.size(), due));
      if (variant == 3)
        env.check(ahead.progress_flagged && held.progress_wait == 0, $sformatf(
                  "older P of the stream ahead: older write flagged %0d, later write counted %0d cycles",
                  ahead.progress_flagged, held.progress_wait));
      else if (due)
        env.check(held.progress_flagged, $sformatf("variant %0d: held write not flagged",
                                                   variant));
    end
  endtask

  // Scoreboard self-test: which older TLPs keep the stress count of a TLP closed
  task sb_stress_open_check();
    bpsw_scoreboard probe;
    int src;
    int dst;
    int other;
    string names[10];
    start();
    env.enumerate();
    src = 1;
    dst = ppl + 1;
    other = 2 * ppl + 1;
    names = '{"completion alone", "older write of its stream", "RO completion behind a write of its stream",
              "older write of its port to another egress", "eight older completions of its port and VC",
              "seven older completions of its port and VC", "completion of port 0 behind a broadcast",
              "RO write of port 0 behind a broadcast", "eight older writes of its port and VC",
              "IDO completion behind a write of another requester"};

    // Variants 1, 4, 6, 7 and 9 stay closed until the older TLPs leave, the others open at once
    for (int variant = 0; variant < 10; variant++) begin
      bpsw_expect held;
      bpsw_expect ahead[$];
      bpsw_tlp tlp;
      int ingress;
      bit due;
      probe = new(num_ports, env.model);
      probe.probe = 1;
      ingress = variant inside {6, 7} ? 0 : src;

      // Place the older TLPs of the variant
      probe.now = 10;
      case (variant)
        1, 2, 9: ahead.push_back(probe.expect_at(write(src, dst, 16), dst, src, 1));
        3: ahead.push_back(probe.expect_at(write(src, other, 16), other, src, 1));
        4, 5:
        for (int n = 0; n < (variant == 4 ? 8 : 7); n++)
          ahead.push_back(probe.expect_at(completion_to(src, other, 16), other, src, 1 + n));
        6, 7: begin
          tlp = new();
          tlp.kind = TK_MSGD;
          tlp.len_dw = 4;
          tlp.fill();
          tlp.msg_route = MRT_BCAST;
          tlp.tc = 0;
          for (int p = 1; p < num_ports; p++)
            if (p != dst) ahead.push_back(probe.expect_at(tlp.copy(), p, 0, 1));
        end
        8:
        for (int n = 0; n < 8; n++)
          ahead.push_back(probe.expect_at(write(src, other, 16), other, src, 1 + n));
        default: ;
      endcase

      // Place the TLP under test and open the counts
      probe.now = 30;
      if (variant == 7) tlp = write(0, dst, 16, 1);
      else tlp = completion_to(ingress, dst, 16);
      tlp.tc = 0;
      held = probe.expect_at(tlp, dst, ingress, 20);
      if (variant inside {2, 7}) held.ro_honored = 1;

      // IDO of a completion may pass the P of another requester by the table, not in the switch
      if (variant == 9) begin
        held.tlp.ido = 1;
        held.ido_honored = 1;
        held.tlp.req_id = ahead[0].tlp.req_id + 1;
      end
      probe.open_stress_counts();
      due = !(variant inside {1, 4, 6, 7, 9});
      $display("[%0d] variant %0d (%s): %0d older TLPs, count %s", env.cycle, variant,
               names[variant], ahead.size(), held.stress_open ? "open" : "closed");
      env.check(held.stress_open == due, $sformatf("variant %0d (%s): count %s, expected %s",
                                                   variant, names[variant],
                                                   held.stress_open ? "open" : "closed",
                                                   due ? "open" : "closed"));

      // Let the older TLPs leave one by one and check when the count opens
      if (!due) begin
        probe.now = 50;
        foreach (ahead[i]) begin
          void'(probe.deliver(ahead[i].egress, ahead[i].tlp.copy()));
          probe.open_stress_counts();
          if (held.stress_open) begin
            $display("[%0d] variant %0d: count opened after %0d of %0d older TLPs left",
                     env.cycle, variant, i + 1, ahead.size());
            env.check(i == (variant == 4 ? 0 : ahead.size() - 1), $sformatf(
                      "variant %0d: count opened after %0d of %0d older TLPs left", variant,
                      i + 1, ahead.size()));
            break;
          end
        end
        env.check(held.stress_open, $sformatf("variant %0d: count still closed with no older TLP left",
                                              variant));
        env.check(held.stress_open_cycle == 50, $sformatf("variant %0d: count opened at cycle %0d",
                                                          variant, held.stress_open_cycle));
      end
      foreach (probe.caught[i]) $display("[%0d] variant %0d, the probe reports: %s", env.cycle,
                                         variant, probe.caught[i]);
      env.check(probe.caught.size() == 0, $sformatf("variant %0d: the probe reported %0d failures",
                                                     variant, probe.caught.size()));
    end
  endtask

  // Completion with data from a port to a requester behind another port
  function bpsw_tlp completion_to(int src, int dst, int dw, bit [2:0] tc = 3'd0);
    bpsw_tlp cpl;
    cpl = new();
    cpl.kind = TK_CPLD;
    cpl.len_dw = 11'(dw);
    cpl.fill();
    cpl.tc = tc;
    cpl.cpl_id = {env.sec_bus_of(src), 8'h00};
    cpl.req_id = env.requester(dst);
    cpl.tag = 8'($urandom);
    cpl.byte_count = 12'(4 * dw);
    return cpl;
  endfunction

  // TLPs of a class still expected at an egress port
  function int pending_class(int egress, int cls);
    int count;
    count = 0;
    foreach (env.sb.pending[egress][i])
      if (!env.sb.pending[egress][i].optional && env.sb.pending[egress][i].tlp.cls() == cls)
        count++;
    return count;
  endfunction

  // Posted writes to a port whose partner holds its completion credits
  task ecr_cpl_held_writes();
    int dst;
    int sources[4];
    int writes_left;
    longint writes_sent;
    dst = num_ports - 1;
    sources = '{1, ppl, 2 * ppl, 2 * ppl + 1};
    start();
    env.enumerate();
    env.tx[dst].set_mode(0, CLS_CPL, PC_HOLD);
    $display("[%0d] VC0 completion credits of port %0d held, 12 completions of 128 DW from ports %0d, %0d, %0d and %0d",
             env.cycle, dst, sources[0], sources[1], sources[2], sources[3]);

    // Completions that fill the partner's Cpl credits, then writes behind them
    for (int n = 0; n < 12; n++)
      foreach (sources[i]) env.send(sources[i], completion_to(sources[i], dst, 128));
    env.wait_cycles(600);
    $display("[%0d] 8 writes of 128 DW from each port, %0d completions still in the switch",
             env.cycle, pending_class(dst, CLS_CPL));
    for (int n = 0; n < 8; n++)
      foreach (sources[i]) env.send(sources[i], write(sources[i], dst, 128));
    writes_sent = env.cycle;

    // The writes must leave while the completions wait
    writes_left = pending_class(dst, CLS_P);
    while (env.cycle - writes_sent < 6000) begin
      env.wait_cycles(100);
      writes_left = 0;
      foreach (sources[i]) writes_left += env.rx[sources[i]].queued_class(CLS_P);
      writes_left += pending_class(dst, CLS_P);
      if (writes_left == 0) break;
    end
    $display("[%0d] %0d writes not yet out of port %0d, %0d completions waiting, longest progress count %0d",
             env.cycle, writes_left, dst, pending_class(dst, CLS_CPL),
             env.sb.longest_progress_wait);
    env.check(writes_left == 0, $sformatf(
              "port %0d: %0d of 32 writes still held 6000 cycles after they were queued, behind completions without partner credits",
              dst, writes_left));
    env.check(pending_class(dst, CLS_CPL) != 0,
              "no completion waited, so the partner's Cpl credits were not held");

    // Return the completion credits and drain
    $display("[%0d] returning the Cpl credits of port %0d", env.cycle, dst);
    env.tx[dst].set_mode(0, CLS_CPL, PC_FINITE);
    env.drain(40000, "completions after the credit return");
  endtask

  // Note each write's prediction as it enters and the cycle in which it leaves
  function int note_writes(bpsw_tlp sent[4][8], ref bpsw_expect entered[4][8],
                           ref longint left_at[4][8]);
    int left;
    left = 0;
    foreach (sent[i, n]) begin
      int serial;
      serial = sent[i][n].serial;
      if (entered[i][n] == null) begin
        if (env.by_serial.exists(serial)) entered[i][n] = env.by_serial[serial][0];
      end else if (left_at[i][n] < 0 && !env.by_serial.exists(serial)) begin
        left_at[i][n] = env.cycle;
        left++;
      end
    end
    return left;
  endfunction

  // Posted writes to a port whose partner holds the completion credits of both VCs, or only
  // their data credits
  task ecr_cpl_held_two_vcs(bit data_only);
    int dst;
    int sources[4];
    bpsw_tlp sent[4][8];
    bpsw_expect entered[4][8];
    longint left_at[4][8];
    int matched[4][8];
    int order[4][$];
    int delivered;
    int cpl_waiting[NUM_VCS];
    longint cpl_before;
    longint writes_sent;
    longint last_delivery;
    longint release_cycle;
    longint next_report;
    longint longest;
    longint longest_inside;
    pc_mode_e hold;
    string held_what;
    dst = num_ports - 1;
    sources = '{1, ppl, 2 * ppl, 2 * ppl + 1};
    hold = data_only ? PC_HOLD_DATA : PC_HOLD;
    held_what = data_only ? "data credits" : "header and data credits";
    start();
    env.enumerate(1, 1, 2, 1);
    for (int v = 0; v < NUM_VCS; v++) env.tx[dst].set_mode(v, CLS_CPL, hold);
    $display("[%0d] Cpl %s of both VCs held at port %0d, 12 rounds of two 128 DW completions (TC0, TC5) from ports %0d, %0d, %0d and %0d",
             env.cycle, held_what, dst, sources[0], sources[1], sources[2], sources[3]);

    // Send completions that fill the partner's Cpl credits of both VCs
    cpl_before = env.tx[dst].tlps_cls[CLS_CPL];
    for (int n = 0; n < 12; n++) begin
      foreach (sources[i]) begin
        env.send(sources[i], completion_to(sources[i], dst, 128));
        env.send(sources[i], completion_to(sources[i], dst, 128, 3'd5));
      end
    end
    env.wait_cycles(800);
    for (int v = 0; v < NUM_VCS; v++) begin
      cpl_waiting[v] = 0;
      foreach (env.sb.pending[dst][i])
        if (!env.sb.pending[dst][i].optional && env.sb.pending[dst][i].tlp.is_cpl() &&
            env.sb.pending[dst][i].vc == v)
          cpl_waiting[v]++;
    end
    $display("[%0d] %0d completions delivered at port %0d, %0d of VC0 and %0d of VC1 in the switch",
             env.cycle, env.tx[dst].tlps_cls[CLS_CPL] - cpl_before, dst, cpl_waiting[0],
             cpl_waiting[1]);

    // Queue 8 writes of 128 DW on TC0 at each source and record what the egress port delivers
    env.egress_record[dst] = {};
    env.record_traffic = 1;
    for (int n = 0; n < 8; n++) begin
      foreach (sources[i]) begin
        sent[i][n] = write(sources[i], dst, 128);
        entered[i][n] = null;
        left_at[i][n] = -1;
        matched[i][n] = 0;
        env.send(sources[i], sent[i][n]);
      end
    end
    writes_sent = env.cycle;
    last_delivery = env.cycle;
    next_report = env.cycle + 1000;
    $display("[%0d] 32 writes queued at the sources", env.cycle);

    // Wait until every write is out, 4,000 cycles pass without a delivery, or 20,000 cycles
    delivered = 0;
    while (delivered < 32 && env.cycle - last_delivery < 4000 &&
           env.cycle - writes_sent < 20000) begin
      int left;
      env.wait_cycles(1);
      left = note_writes(sent, entered, left_at);
      if (left != 0) last_delivery = env.cycle;
      delivered += left;
      if (env.cycle >= next_report) begin
        longest = 0;
        foreach (entered[i, n])
          if (entered[i][n] != null && left_at[i][n] < 0 && entered[i][n].progress_wait > longest)
            longest = entered[i][n].progress_wait;
        $display("[%0d] %0d of 32 writes delivered at port %0d, longest progress count of those in the switch %0d",
                 env.cycle, delivered, dst, longest);
        next_report += 1000;
      end
    end
    $display("[%0d] %0d of 32 writes delivered %0d cycles after they were queued", env.cycle,
             delivered, env.cycle - writes_sent);
    env.check(delivered == 32, $sformatf(
              "port %0d: %0d of 32 writes still held %0d cycles after they were queued, while completions of both VCs waited for the partner's Cpl %s",
              dst, 32 - delivered, env.cycle - writes_sent, held_what));

    // Check that completions of both VCs were waiting
    for (int v = 0; v < NUM_VCS; v++) begin
      cpl_waiting[v] = 0;
      foreach (env.sb.pending[dst][i])
        if (!env.sb.pending[dst][i].optional && env.sb.pending[dst][i].tlp.is_cpl() &&
            env.sb.pending[dst][i].vc == v)
          cpl_waiting[v]++;
      env.check(cpl_waiting[v] != 0, $sformatf(
                "no VC%0d completion waited, so the partner's hold did not take", v));
      env.check(env.tx[dst].available_data(v, CLS_CPL) < 32, $sformatf(
                "VC%0d: the partner still has %0d Cpl data credits", v,
                env.tx[dst].available_data(v, CLS_CPL)));
      if (data_only)
        env.check(env.tx[dst].available_hdr(v, CLS_CPL) == 32, $sformatf(
                  "VC%0d: %0d Cpl header credits available, expected all 32 returned", v,
                  env.tx[dst].available_hdr(v, CLS_CPL)));
    end
    $display("[%0d] %0d VC0 and %0d VC1 completions waiting, returning the Cpl credits of port %0d",
             env.cycle, cpl_waiting[0], cpl_waiting[1], dst);

    // Return the completion credits and drain, still noting the writes
    for (int v = 0; v < NUM_VCS; v++) env.tx[dst].set_mode(v, CLS_CPL, PC_FINITE);
    release_cycle = env.cycle;
    while (!env.quiet() && env.cycle - release_cycle < 40000) begin
      env.wait_cycles(1);
      void'(note_writes(sent, entered, left_at));
    end
    if (env.quiet())
      $display("[%0d] drained %0d cycles after the credit return", env.cycle,
               env.cycle - release_cycle);
    else env.drain(16, "completions after the credit return");
    env.record_traffic = 0;
    env.check(env.tx[dst].tlps_cls[CLS_CPL] - cpl_before == 96 &&
              pending_class(dst, CLS_CPL) == 0, $sformatf(
              "port %0d delivered %0d of 96 completions, %0d still expected", dst,
              env.tx[dst].tlps_cls[CLS_CPL] - cpl_before, pending_class(dst, CLS_CPL)));

    // Match every delivered write against the model's prediction, in the order of each source
    foreach (env.egress_record[dst][k]) begin
      bpsw_tlp out;
      bit found;
      out = env.egress_record[dst][k];
      if (out.kind != TK_MWR) continue;
      found = 0;
      foreach (entered[i, n]) begin
        if (found || entered[i][n] == null) continue;
        if (!entered[i][n].tlp.same(out, entered[i][n].data_mask)) continue;
        found = 1;
        matched[i][n]++;
        order[i].push_back(n);
      end
      env.check(found, $sformatf("port %0d delivered a write that matches no prediction: %s", dst,
                                 out.describe()));
    end
    foreach (sources[i]) begin
      string seen;
      seen = "";
      foreach (order[i][k]) seen = {seen, $sformatf(" %0d", order[i][k])};
      $display("[%0d] writes of port %0d in delivery order:%s", env.cycle, sources[i], seen);
      env.check(order[i].size() == 8, $sformatf("port %0d: %0d of its 8 writes delivered",
                                                 sources[i], order[i].size()));
      foreach (order[i][k])
        env.check(order[i][k] == k, $sformatf("port %0d: write %0d delivered in place %0d",
                                              sources[i], order[i][k], k));
    end

    // Check each write against the posted bound of the Interface document (Ordering), which
    // the scoreboard counts only in cycles in which the egress idles with partner P credits
    longest = 0;
    longest_inside = 0;
    foreach (entered[i, n]) begin
      if (entered[i][n] != null && left_at[i][n] - entered[i][n].in_cycle > longest_inside)
        longest_inside = left_at[i][n] - entered[i][n].in_cycle;
      env.check(entered[i][n] != null && matched[i][n] == 1, $sformatf(
                "port %0d write %0d: entered %0d, delivered %0d times", sources[i], n,
                entered[i][n] != null, matched[i][n]));
      if (entered[i][n] == null) continue;
      if (entered[i][n].progress_wait > longest) longest = entered[i][n].progress_wait;
      env.check(entered[i][n].progress_wait <= env.sb.stall_bound, $sformatf(
                "port %0d write %0d: counted %0d cycles with port %0d idle and holding P credits, bound %0d",
                sources[i], n, entered[i][n].progress_wait, dst, env.sb.stall_bound));
    end
    $display("[%0d] longest count of a write %0d cycles (bound %0d), longest time in the switch %0d cycles",
             env.cycle, longest, env.sb.stall_bound, longest_inside);
  endtask

  // Credit return delay of an egress partner drawn afresh every cycle, so that each TLP's
  // credits come back 2 to 40 cycles after it
  bit return_jitter_stop;
  int return_jitter_low;
  int return_jitter_high;

  task return_jitter(int port);
    return_jitter_stop = 0;
    return_jitter_low = 1000;
    return_jitter_high = 0;
    fork
      while (!return_jitter_stop) begin
        env.tx[port].return_delay = $urandom_range(2, 40);
        if (env.tx[port].return_delay < return_jitter_low)
          return_jitter_low = env.tx[port].return_delay;
        if (env.tx[port].return_delay > return_jitter_high)
          return_jitter_high = env.tx[port].return_delay;
        env.wait_cycles(1);
      end
    join_none
  endtask

  // TLPs of one VC and class that a port's partner has counted since its link came up
  function int partner_count(int port, int v, int c);
    return env.tx[port].consumed_hdr[v][c];
  endfunction

  // TLPs of one VC and class still expected at an egress port
  function int pending_vc_class(int egress, int v, int c);
    int count;
    count = 0;
    foreach (env.sb.pending[egress][i])
      if (!env.sb.pending[egress][i].optional && env.sb.pending[egress][i].vc == v &&
          env.sb.pending[egress][i].tlp.cls() == c)
        count++;
    return count;
  endfunction

  // Posted writes of a class with a small partner window past stalled classes of the same
  // egress port. With p_stall clear the partner holds the Cpl credits of both VCs and the
  // writes go on TC0 (VC0 P has the window). With p_stall set it holds VC0 P, behind which 12
  // writes of each source wait, and the writes go on TC5 (VC1 P has the window).
  task ecr_small_window(bit p_stall, bit data_only, int window_hdr, int window_data);
    int dst;
    int sources[4];
    int window_vc;
    int held_cls;
    int held_vcs[$];
    int held_sent[NUM_VCS];
    int held_total;
    int held_room;
    bit [2:0] write_tc;
    bpsw_tlp sent[4][8];
    bpsw_expect entered[4][8];
    longint left_at[4][8];
    int matched[4][8];
    int order[4][$];
    int delivered;
    longint writes_sent;
    longint last_delivery;
    longint release_cycle;
    longint next_report;
    longint longest;
    longint longest_inside;
    pc_mode_e hold;
    string held_what;
    string held_name;
    dst = num_ports - 1;
    sources = '{1, ppl, 2 * ppl, 2 * ppl + 1};
    window_vc = p_stall ? 1 : 0;
    write_tc = p_stall ? 3'd5 : 3'd0;
    held_cls = p_stall ? CLS_P : CLS_CPL;
    if (p_stall) held_vcs = '{0};
    else held_vcs = '{0, 1};
    held_name = p_stall ? "VC0 P" : "Cpl of both VCs";
    hold = data_only ? PC_HOLD_DATA : PC_HOLD;
    held_what = data_only ? "data credits" : "header and data credits";
    start();
    env.enumerate(1, 1, 2, 1);

    // Give the partner its windows and present them from a restart of the link
    foreach (env.tx[dst].init_hdr[v, c]) begin
      env.tx[dst].init_hdr[v][c] = 32;
      env.tx[dst].init_data[v][c] = 512;
    end
    env.tx[dst].init_hdr[window_vc][CLS_P] = window_hdr;
    env.tx[dst].init_data[window_vc][CLS_P] = window_data;
    $display("[%0d] restarting the link of port %0d with a VC%0d P window of %0d/%0d, 32/512 for the other classes",
             env.cycle, dst, window_vc, window_hdr, window_data);
    env.set_link(dst, 0);
    env.wait_cycles(200);
    env.set_link(dst, 1);
    env.wait_cycles(300);
    env.check(env.tx[dst].available_hdr(window_vc, CLS_P) == window_hdr &&
              env.tx[dst].available_data(window_vc, CLS_P) == window_data, $sformatf(
              "port %0d: partner shows %0d/%0d VC%0d P credits after the link-up, set %0d/%0d",
              dst, env.tx[dst].available_hdr(window_vc, CLS_P),
              env.tx[dst].available_data(window_vc, CLS_P), window_vc, window_hdr, window_data));
    return_jitter(dst);

    // Hold the stalled classes, then load them from the four sources
    foreach (held_vcs[k]) env.tx[dst].set_mode(held_vcs[k], held_cls, hold);
    foreach (held_vcs[k]) held_sent[held_vcs[k]] = partner_count(dst, held_vcs[k], held_cls);
    held_room = 16;
    if (p_stall) begin
      $display("[%0d] %s %s held at port %0d, 12 writes of 128 DW on TC0 from ports %0d, %0d, %0d and %0d",
               env.cycle, held_name, held_what, dst, sources[0], sources[1], sources[2],
               sources[3]);
      for (int n = 0; n < 12; n++)
        foreach (sources[i]) env.send(sources[i], write(sources[i], dst, 128));
      held_total = 48;
    end else begin
      $display("[%0d] %s %s held at port %0d, 12 rounds of two 128 DW completions (TC0, TC5) from ports %0d, %0d, %0d and %0d",
               env.cycle, held_name, held_what, dst, sources[0], sources[1], sources[2],
               sources[3]);
      for (int n = 0; n < 12; n++) begin
        foreach (sources[i]) begin
          env.send(sources[i], completion_to(sources[i], dst, 128));
          env.send(sources[i], completion_to(sources[i], dst, 128, 3'd5));
        end
      end
      held_total = 96;
    end
    env.wait_cycles(800);
    foreach (held_vcs[k])
      $display("[%0d] VC%0d class %0d: %0d delivered at port %0d on the initial credit, %0d in the switch",
               env.cycle, held_vcs[k], held_cls,
               (partner_count(dst, held_vcs[k], held_cls) - held_sent[held_vcs[k]] + 256) % 256,
               dst, pending_vc_class(dst, held_vcs[k], held_cls));

    // Queue 8 writes of 128 DW at each source and record what the egress port delivers
    env.egress_record[dst] = {};
    env.record_traffic = 1;
    for (int n = 0; n < 8; n++) begin
      foreach (sources[i]) begin
        sent[i][n] = write(sources[i], dst, 128);
        sent[i][n].tc = write_tc;
        entered[i][n] = null;
        left_at[i][n] = -1;
        matched[i][n] = 0;
        env.send(sources[i], sent[i][n]);
      end
    end
    writes_sent = env.cycle;
    last_delivery = env.cycle;
    next_report = env.cycle + 1000;
    $display("[%0d] 32 writes on TC%0d queued at the sources", env.cycle, write_tc);

    // Wait until every write is out, 4,000 cycles pass without a delivery, or 20,000 cycles
    delivered = 0;
    while (delivered < 32 && env.cycle - last_delivery < 4000 &&
           env.cycle - writes_sent < 20000) begin
      int left;
      env.wait_cycles(1);
      left = note_writes(sent, entered, left_at);
      if (left != 0) last_delivery = env.cycle;
      delivered += left;
      if (env.cycle >= next_report) begin
        longest = 0;
        foreach (entered[i, n])
          if (entered[i][n] != null && left_at[i][n] < 0 && entered[i][n].progress_wait > longest)
            longest = entered[i][n].progress_wait;
        $display("[%0d] %0d of 32 writes delivered at port %0d, longest progress count of those in the switch %0d",
                 env.cycle, delivered, dst, longest);
        next_report += 1000;
      end
    end
    $display("[%0d] %0d of 32 writes delivered %0d cycles after they were queued", env.cycle,
             delivered, env.cycle - writes_sent);
    env.check(delivered == 32, $sformatf(
              "port %0d: %0d of 32 TC%0d writes still held %0d cycles after they were queued, with a VC%0d P window of %0d/%0d while %s waited for the partner's %s",
              dst, 32 - delivered, write_tc, env.cycle - writes_sent, window_vc, window_hdr,
              window_data, held_name, held_what));

    // The held classes must have waited, having sent no more than their initial credit
    foreach (held_vcs[k]) begin
      int v;
      int out;
      int waiting;
      v = held_vcs[k];
      out = (partner_count(dst, v, held_cls) - held_sent[v] + 256) % 256;
      waiting = pending_vc_class(dst, v, held_cls);
      $display("[%0d] VC%0d class %0d while held: %0d delivered, %0d waiting, partner has %0d/%0d",
               env.cycle, v, held_cls, out, waiting, env.tx[dst].available_hdr(v, held_cls),
               env.tx[dst].available_data(v, held_cls));
      env.check(waiting != 0, $sformatf(
                "VC%0d class %0d: nothing waited at port %0d, so the partner's hold did not take", v,
                held_cls, dst));
      env.check(out <= held_room, $sformatf(
                "VC%0d class %0d: %0d TLPs of 128 DW delivered while the partner held its %s, room for %0d",
                v, held_cls, out, held_what, held_room));
      if (data_only)
        env.check(env.tx[dst].available_hdr(v, held_cls) == 32, $sformatf(
                  "VC%0d class %0d: %0d header credits available, expected all 32 returned", v,
                  held_cls, env.tx[dst].available_hdr(v, held_cls)));
    end

    // Resume the held classes and drain, still noting the writes
    $display("[%0d] returning the %s of %s at port %0d", env.cycle, held_what, held_name, dst);
    foreach (held_vcs[k]) env.tx[dst].set_mode(held_vcs[k], held_cls, PC_FINITE);
    release_cycle = env.cycle;
    while (!env.quiet() && env.cycle - release_cycle < 40000) begin
      env.wait_cycles(1);
      void'(note_writes(sent, entered, left_at));
    end
    if (env.quiet())
      $display("[%0d] drained %0d cycles after the credit return", env.cycle,
               env.cycle - release_cycle);
    else env.drain(16, "held classes after the credit return");
    env.record_traffic = 0;
    return_jitter_stop = 1;
    $display("[%0d] credit return delays at port %0d drawn from %0d to %0d cycles", env.cycle, dst,
             return_jitter_low, return_jitter_high);
    begin
      int out;
      int waiting;
      out = 0;
      waiting = 0;
      foreach (held_vcs[k]) begin
        out += (partner_count(dst, held_vcs[k], held_cls) - held_sent[held_vcs[k]] + 256) % 256;
        waiting += pending_vc_class(dst, held_vcs[k], held_cls);
      end
      env.check(out == held_total && waiting == 0, $sformatf(
                "port %0d delivered %0d of %0d TLPs of the held classes, %0d still expected", dst,
                out, held_total, waiting));
    end

    // Match every delivered write against the prediction, in the order of each source
    foreach (env.egress_record[dst][k]) begin
      bpsw_tlp out;
      bit found;
      out = env.egress_record[dst][k];
      if (out.kind != TK_MWR || out.tc != write_tc) continue;
      found = 0;
      foreach (entered[i, n]) begin
        if (found || entered[i][n] == null) continue;
        if (!entered[i][n].tlp.same(out, entered[i][n].data_mask)) continue;
        found = 1;
        matched[i][n]++;
        order[i].push_back(n);
      end
      env.check(found, $sformatf("port %0d delivered a TC%0d write that matches no prediction: %s",
                                 dst, write_tc, out.describe()));
    end
    foreach (sources[i]) begin
      env.check(order[i].size() == 8, $sformatf("port %0d: %0d of its 8 writes delivered",
                                                 sources[i], order[i].size()));
      foreach (order[i][k])
        env.check(order[i][k] == k, $sformatf("port %0d: write %0d delivered in place %0d",
                                              sources[i], order[i][k], k));
    end

    // Check each write against the posted bound
    longest = 0;
    longest_inside = 0;
    foreach (entered[i, n]) begin
      env.check(entered[i][n] != null && matched[i][n] == 1, $sformatf(
                "port %0d write %0d: entered %0d, delivered %0d times", sources[i], n,
                entered[i][n] != null, matched[i][n]));
      if (entered[i][n] == null) continue;
      if (left_at[i][n] - entered[i][n].in_cycle > longest_inside)
        longest_inside = left_at[i][n] - entered[i][n].in_cycle;
      if (entered[i][n].progress_wait > longest) longest = entered[i][n].progress_wait;
      env.check(entered[i][n].progress_wait <= env.sb.stall_bound, $sformatf(
                "port %0d write %0d: counted %0d cycles with port %0d idle and holding VC%0d P credits, bound %0d",
                sources[i], n, entered[i][n].progress_wait, dst, window_vc, env.sb.stall_bound));
    end
    $display("[%0d] longest count of a write %0d cycles (bound %0d), longest time in the switch %0d cycles",
             env.cycle, longest, env.sb.stall_bound, longest_inside);
  endtask

  // Weighted VC share at an egress port, with each VC in turn fed only from other leaves
  task vc_weights_remote(int vc0_weight, int vc1_weight);
    int dst;
    int sources[3][$];
    string what[3];
    real expected;
    real tolerance;
    vc_weight_start();
    dst = num_ports - 1;
    expected = real'(vc0_weight + 1) / real'(vc0_weight + vc1_weight + 2);
    tolerance = 0.05;
    set_vc_weights(dst, vc0_weight, vc1_weight);

    // Pick the sources, VC0 first; the egress leaf's source is the port beside the egress port
    sources[0] = '{0, 1, ppl, ppl + 1};
    sources[1] = '{dst - 1, dst - 1, ppl, ppl + 1};
    sources[2] = '{0, 1, dst - 1, dst - 1};
    what[0] = "both VCs from other leaves";
    what[1] = $sformatf("VC0 from port %0d on the egress leaf, VC1 from other leaves", dst - 1);
    what[2] = $sformatf("VC1 from port %0d on the egress leaf, VC0 from other leaves", dst - 1);

    for (int k = 0; k < 3; k++) begin
      real share0;
      real rate;
      longint vc1_bytes;
      longint vc0_bytes;
      longint vc0_offered;
      $display("[%0d] port %0d, weight fields %0d,%0d: %s", env.cycle, dst, vc0_weight,
               vc1_weight, what[k]);
      vc_window(dst, sources[k], 1, 5, 0, share0, rate, vc1_bytes, vc0_bytes, vc0_offered);
      $display("[%0d] %s: VC0 share %0.3f (expected %0.3f +- %0.2f), egress at %0.1f%% of link rate",
               env.cycle, what[k], share0, expected, tolerance, 100.0 * rate);
      env.check(share0 >= expected - tolerance && share0 <= expected + tolerance, $sformatf(
                "weight fields %0d,%0d, %s: VC0 share %0.3f, expected %0.3f", vc0_weight,
                vc1_weight, what[k], share0, expected));
      env.check(rate >= 0.95, $sformatf(
                "weight fields %0d,%0d, %s: egress at %0.1f%% of link rate with both VCs saturated",
                vc0_weight, vc1_weight, what[k], 100.0 * rate));
    end
  endtask

  // One VC light or idle at an egress port whose sources are all on other leaves
  task vc_weights_remote_light(bit idle);
    int dst;
    int sources[$];
    int gap;
    real share0;
    real rate;
    longint vc1_bytes;
    longint vc0_bytes;
    longint vc0_offered;
    vc_weight_start();
    dst = num_ports - 1;
    gap = idle ? 0 : 30;
    if (idle) set_vc_weights(dst, 0, 15);
    else set_vc_weights(dst, 2, 0);

    // Run the window, VC0 from port 1 alone or from ports 0 and 1, VC1 from PPL and PPL + 1
    sources = idle ? '{0, 1, ppl, ppl + 1} : '{1, 1, ppl, ppl + 1};
    if (idle)
      $display("[%0d] port %0d, weight fields 0,15: VC0 from ports 0 and 1 at link rate, VC1 idle",
               env.cycle, dst);
    else
      $display("[%0d] port %0d, weight fields 2,0: VC0 from port 1, one write every %0d cycles, VC1 from ports %0d and %0d at link rate",
               env.cycle, dst, gap, ppl, ppl + 1);
    vc_window(dst, sources, !idle, 5, gap, share0, rate, vc1_bytes, vc0_bytes, vc0_offered);
    $display("[%0d] VC0 %0d bytes, VC1 %0d bytes, VC0 share %0.3f, egress at %0.1f%% of link rate",
             env.cycle, vc0_bytes, vc1_bytes, share0, 100.0 * rate);
    env.check(rate >= 0.95, $sformatf("egress at %0.1f%% of link rate, expected at least 95%%",
                                      100.0 * rate));

    // Check that the idle VC takes nothing
    if (idle) begin
      env.check(vc1_bytes == 0, $sformatf("VC1 sent %0d bytes with no traffic", vc1_bytes));
      return;
    end

    // Check that the light VC0 leaves with what it offered, give or take the two TLPs
    // that can straddle each end of the window
    $display("[%0d] VC0 offered %0d bytes over the window and carried %0d", env.cycle,
             vc0_offered, vc0_bytes);
    env.check(vc0_offered > 0 && vc0_bytes >= vc0_offered - 2 * (16 + 4 * 64), $sformatf(
              "light VC0 carried %0d of the %0d bytes offered over the window", vc0_bytes,
              vc0_offered));
  endtask

  // Make each read held at a port come back either from the port or as its UR
  function int reads_either_ur(int port);
    int count;
    count = 0;
    foreach (env.sb.pending[port][i]) begin
      bpsw_expect item;
      bpsw_expect ur;
      item = env.sb.pending[port][i];
      if (item.optional || item.ingress < 0 || item.group != 0 || item.tlp.cls() != CLS_NP)
        continue;
      item.group = env.sb.group_next++;
      item.side = 0;
      ur = env.sb.expect_at(env.model.ur_completion(item.tlp, port), item.ingress, -1,
                            item.serial);
      ur.group = item.group;
      ur.side = 1;
      count++;
    end
    return count;
  endfunction

  // One round of a read, a write and a completion from each source, and a write from port 0
  task held_wait_round(int dst, int sources[$]);
    foreach (sources[i]) begin
      env.send(sources[i], read(sources[i], dst, 1 + $urandom_range(15)));
      env.send(sources[i], write(sources[i], dst, 1 + $urandom_range(63)));
      env.send(sources[i], completion_to(sources[i], dst, 4));
    end
    env.send(0, write(0, dst, 1 + $urandom_range(63)));
  endtask

  // Every source's queue at its partner sent, or give up after a while
  task wait_sources_sent(int sources[$], int max_cycles);
    longint start;
    int queued;
    start = env.cycle;
    do begin
      env.wait_cycles(16);
      queued = env.rx[0].queued();
      foreach (sources[i]) queued += env.rx[sources[i]].queued();
    end while (queued != 0 && env.cycle - start < max_cycles);
    if (queued != 0)
      $display("[%0d] %0d TLPs of the sources still at their partners", env.cycle, queued);
  endtask

  // NP credits held at an egress port under mixed traffic, then containment, release and a
  // link cycle of that port
  task ecr_held_wait();
    int dst;
    int sources[$];
    int reads;
    int left;
    bit [31:0] data;
    dst = num_ports - 1;
    sources = '{1, ppl, ppl + 1};
    start();
    env.enumerate();
    env.tx[dst].set_mode(0, CLS_NP, PC_HOLD);
    while (env.cycle < 600) env.wait_cycles(1);
    $display("[%0d] NP credits of port %0d held; 16 rounds from ports %0d, %0d, %0d and writes from port 0",
             env.cycle, dst, sources[0], sources[1], sources[2]);
    for (int n = 0; n < 16; n++) begin
      held_wait_round(dst, sources);
      env.wait_cycles(8);
    end
    wait_sources_sent(sources, 4000);
    env.wait_cycles(1000);

    // Writes and completions pass the held reads
    left = pending_class(dst, CLS_P) + pending_class(dst, CLS_CPL);
    $display("[%0d] port %0d: %0d reads waiting for NP credits, %0d writes and completions not out",
             env.cycle, dst, pending_class(dst, CLS_NP), left);
    env.check(left == 0, $sformatf(
              "port %0d: %0d writes and completions still in the switch with only NP credits held",
              dst, left));

    // Contain the port: every read held for it must come back as UR or leave
    env.optional_ingress[dst] = 1;
    env.completer[dst].silent = 1;
    foreach (env.sb.pending[dst][i])
      if (env.sb.pending[dst][i].tlp.cls() != CLS_NP) env.sb.pending[dst][i].optional = 1;
    reads = reads_either_ur(dst);
    $display("[%0d] containing port %0d, %0d reads to answer with UR", env.cycle, dst, reads);
    env.cfg_write(dst, CFG_VSEC_CONTAIN, 32'h8000_0000, 4'h8);
    env.cfg_read(dst, CFG_VSEC_CONTAINED, data);
    env.check(data[0], $sformatf("port %0d: Contained reads 0 after Contain", dst));
    env.wait_cycles(1600);
    env.completer[dst].jobs = {};
    env.rx[dst].flush();
    env.drain(20000, "reads of the contained port");

    // Release, return the NP credits and send to the port again
    $display("[%0d] releasing port %0d and returning its NP credits", env.cycle, dst);
    release_port(dst);
    env.cfg_read(dst, CFG_VSEC_CONTAINED, data);
    env.check(!data[0], "Contained still reads 1 after the release");
    env.optional_ingress[dst] = 0;
    env.completer[dst].silent = 0;
    env.tx[dst].set_mode(0, CLS_NP, PC_FINITE);
    env.wait_cycles(50);
    for (int n = 0; n < 4; n++) held_wait_round(dst, sources);
    env.drain(40000, "traffic after the release");

    // Link-down and link-up of the port, then traffic again
    $display("[%0d] link of port %0d down for 1500 cycles", env.cycle, dst);
    env.set_link(dst, 0);
    env.wait_cycles(1500);
    env.set_link(dst, 1);
    env.wait_cycles(200);
    for (int n = 0; n < 4; n++) held_wait_round(dst, sources);
    env.drain(40000, "traffic after the link-up");
  endtask

  // Stress state: last stall or link-down end per egress, and ports kept out
  longint stress_release[];
  bit stress_excluded[];
  int stress_open_bound = 2000;
  int stress_age_bound = 20000;
  int stress_seed;
  longint stress_longest_open;
  longint stress_longest_age;
  string stress_longest_what;
  int stress_stalls_made;
  int stress_np_long;
  int stress_links_cycled;
  bit stress_links_busy;

  // Random port other than the given one, outside the ports kept out of the load
  function int stress_port(int avoid);
    int p;
    do p = $urandom_range(num_ports - 1);
    while (p == avoid || stress_excluded[p]);
    return p;
  endfunction

  // Mixed TLP: random kinds, with extra 512-byte and 1-DW writes and 4 KiB reads on any TC
  function bpsw_tlp stress_tlp(int src, int dst);
    bpsw_tlp tlp;
    int pick;
    pick = $urandom_range(99);
    if (pick < 12) tlp = write(src, dst, 128, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    else if (pick < 24) tlp = write(src, dst, 1, $urandom_range(1), $urandom_range(1));
    else if (pick < 28) tlp = read(src, dst, 1024, $urandom_range(1));
    else tlp = random_tlp(src, dst);
    if (pick < 28) begin
      tlp.tc = 3'($urandom_range(7));
      tlp.ro = pick < 24 ? tlp.ro : 1'($urandom_range(1));
    end
    return tlp;
  endfunction

  // Hold one partner credit class at a random port for a random span, again and again
  task stress_stalls();
    while (!stop_load) begin
      int e;
      int v;
      int c;
      int span;
      env.wait_cycles(100 + $urandom_range(900));
      e = $urandom_range(num_ports - 1);
      v = $urandom_range(NUM_VCS - 1);
      c = $urandom_range(NUM_CLASSES - 1);
      if (stop_load || stress_excluded[e] || env.tx[e].mode[v][c] == PC_HOLD) continue;

      // NP is held for long spans a third of the time, so its credits sit at zero
      if (c == CLS_NP && $urandom_range(2) == 0) begin
        span = 3000 + $urandom_range(7000);
        stress_np_long++;
      end else begin
        span = 50 + $urandom_range(2950);
      end
      $display("[%0d] stress: port %0d vc%0d class %0d partner credits held for %0d cycles",
               env.cycle, e, v, c, span);
      env.tx[e].set_mode(v, c, PC_HOLD);
      stress_stalls_made++;
      fork
        begin
          automatic int port = e;
          automatic int vc = v;
          automatic int cls = c;
          automatic int cycles = span;
          env.wait_cycles(cycles);
          if (env.tx[port].mode[vc][cls] == PC_HOLD) begin
            env.tx[port].set_mode(vc, cls, PC_FINITE);
            stress_release[port] = env.cycle;
          end
        end
      join_none
    end
  endtask

  // Take a downstream port's link down and up in mid-traffic, twice
  task stress_links();
    stress_links_busy = 1;
    env.wait_cycles(1000 + $urandom_range(2000));
    while (!stop_load && stress_links_cycled < 2) begin
      int port;
      int down;
      port = 1 + $urandom_range(num_ports - 2);
      down = 100 + $urandom_range(1500);

      // Keep the port out of new stalls and off the load as a source while it cycles
      stress_excluded[port] = 1;
      env.wait_cycles(20 + $urandom_range(200));
      $display("[%0d] stress: link of port %0d down for %0d cycles", env.cycle, port, down);
      env.set_link(port, 0);
      env.wait_cycles(down);
      env.set_link(port, 1);
      stress_release[port] = env.cycle;
      stress_links_cycled++;
      env.wait_cycles(300);
      stress_excluded[port] = 0;
      env.wait_cycles(3000 + $urandom_range(5000));
    end
    stress_links_busy = 0;
  endtask

  // Progress of every TLP in the switch, in steps of 4 cycles. The open count of a TLP starts at
  // the first step in which no older TLP of its stream that the ordering table forbids it to pass
  // is in the switch (a broadcast of port 0 counts as a P of every stream of the port) and fewer
  // than eight older TLPs of its ingress port, ingress VC and class are. Older TLPs only leave,
  // so an open count stays open.
  task stress_monitor();
    forever begin
      env.wait_cycles(4);
      if (!env.rst_n) continue;
      env.sb.open_stress_counts();
      for (int e = 0; e < num_ports; e++) begin
        bit up;
        bit idle;
        bit held;
        bit open[NUM_VCS];
        up = env.link[e] && env.link_age[e] == 0;
        idle = env.tx[e].idle();
        held = 0;
        foreach (env.tx[e].mode[v, c]) if (env.tx[e].mode[v][c] == PC_HOLD) held = 1;

        // A VC is open when its link is up and the partner holds credits of all three classes
        for (int v = 0; v < NUM_VCS; v++) begin
          open[v] = up;
          for (int c = 0; c < NUM_CLASSES; c++)
            if (env.tx[e].mode[v][c] == PC_HOLD || !env.tx[e].has_credit(v, c)) open[v] = 0;
        end
        foreach (env.sb.pending[e][i]) begin
          bpsw_expect item;
          longint since;
          longint age;
          item = env.sb.pending[e][i];
          if (item.optional || item.group != 0 || item.ingress < 0 || item.stress_flagged) continue;
          if (item.stress_open && open[item.vc] && idle) item.open_wait += 4;
          age = 0;
          if (!held && up) begin
            since = item.in_cycle > stress_release[e] ? item.in_cycle : stress_release[e];
            age = env.cycle - since;
          end
          if (item.open_wait > stress_longest_open) begin
            stress_longest_open = item.open_wait;
            stress_longest_what = $sformatf("port %0d -> %0d vc%0d class %0d: %s", item.ingress, e,
                                            item.vc, item.tlp.cls(), item.tlp.describe());
          end
          if (age > stress_longest_age) stress_longest_age = age;
          if (item.open_wait > stress_open_bound || age > stress_age_bound) begin
            item.stress_flagged = 1;
            env.fail($sformatf("stress seed %0d cycle %0d: port %0d -> %0d vc%0d class %0d, expected delivery of %s (entered at cycle %0d, count open from cycle %0d, egress free of stalls since cycle %0d), seen nothing after %0d cycles, %0d of them counted with the egress idle and its VC holding credits (bounds %0d and %0d)",
                               stress_seed, env.cycle, item.ingress, e, item.vc, item.tlp.cls(),
                               item.tlp.describe(), item.in_cycle,
                               item.stress_open ? item.stress_open_cycle : -1, stress_release[e],
                               age, item.open_wait, stress_age_bound, stress_open_bound));
          end
        end
      end
    end
  endtask

  // Mixed random traffic under random partner stalls, link cycles and VC weights
  task stress();
    int total;
    if (!$value$plusargs("seed=%d", stress_seed)) stress_seed = 1;
    stress_release = new[num_ports];
    stress_excluded = new[num_ports];

    // Randomize partner credits, credit return delays and sending gaps
    foreach (env.rx[p]) begin
      env.rx[p].delay = 1 + $urandom_range(479);
      env.rx[p].idle_percent = $urandom_range(40);
      env.tx[p].return_delay = 10 + $urandom_range(200);
      for (int v = 0; v < NUM_VCS; v++) begin
        env.tx[p].init_hdr[v][CLS_P] = 4 + $urandom_range(28);
        env.tx[p].init_data[v][CLS_P] = 32 + $urandom_range(480);
        env.tx[p].init_hdr[v][CLS_NP] = 1 + $urandom_range(15);
        env.tx[p].init_data[v][CLS_NP] = 4 + $urandom_range(60);
        env.tx[p].init_hdr[v][CLS_CPL] = 4 + $urandom_range(28);
        env.tx[p].init_data[v][CLS_CPL] = 32 + $urandom_range(480);
      end
    end
    start();
    env.enumerate(1, 1, 2, 1);

    // Set VC weights other than 1:1 at half the ports
    for (int p = 0; p < num_ports; p++) begin
      bit [31:0] value;
      if ($urandom_range(1)) continue;
      value = {20'h0, 4'($urandom_range(7)), 4'h0, 4'($urandom_range(7))};
      env.cfg_write(p, CFG_VSEC_WEIGHT, value);
      $display("[%0d] stress: port %0d VC weight fields %0d and %0d", env.cycle, p, value[3:0],
               value[11:8]);
    end

    // Start the stalls, the link cycles and the progress monitor beside the load
    stop_load = 0;
    fork
      stress_stalls();
      stress_links();
      stress_monitor();
    join_none
    if (!$value$plusargs("tlps=%d", total)) total = 150 * num_ports;
    $display("[%0d] stress: %0d TLPs to send", env.cycle, total);
    for (int n = 0; n < total; n++) begin
      int src;
      int dst;
      src = stress_port(-1);
      dst = stress_port(src);
      env.send(src, stress_tlp(src, dst));
      if (n % 8 == 7) begin
        throttle(src, 24);
        env.wait_cycles(1);
      end
      if (n % 512 == 511) $display("[%0d] stress: %0d TLPs queued", env.cycle, n + 1);

      // Mix in configuration reads and broadcasts from port 0
      if (n % 193 == 0) begin
        bpsw_tlp tlp;
        tlp = new();
        tlp.kind = TK_CFGRD1;
        tlp.len_dw = 1;
        tlp.fill();
        tlp.req_id = 16'h0000;
        tlp.tag = env.take_tag(16'h0000);
        tlp.tgt_id = env.function_id(1 + $urandom_range(num_ports - 2));
        tlp.reg_num = 10'($urandom_range('h18c / 4));
        env.send(0, tlp);
        tlp = new();
        tlp.kind = TK_MSGD;
        tlp.len_dw = 11'(1 + $urandom_range(15));
        tlp.fill();
        tlp.msg_route = MRT_BCAST;
        tlp.tc = 3'($urandom_range(7));
        env.send(0, tlp);
      end
    end

    // Keep the stalls going until the partners have sent every queued TLP
    begin
      longint queued_end;
      queued_end = env.cycle;
      while (env.held_at_partners() != 0 && env.cycle - queued_end < 50000) env.wait_cycles(16);
      $display("[%0d] stress: partners sent their queued TLPs after %0d cycles", env.cycle,
               env.cycle - queued_end);
    end

    // Stop the load, end every stall and check that the switch drains
    stop_load = 1;
    $display("[%0d] stress: load stopped", env.cycle);
    while (stress_links_busy) env.wait_cycles(16);
    foreach (env.tx[p]) begin
      for (int v = 0; v < NUM_VCS; v++)
        for (int c = 0; c < NUM_CLASSES; c++)
          if (env.tx[p].mode[v][c] == PC_HOLD) begin
            env.tx[p].set_mode(v, c, PC_FINITE);
            stress_release[p] = env.cycle;
          end
    end
    $display("[%0d] stress: every stall ended", env.cycle);
    env.drain(80000, "stress");
    $display("[%0d] stress: %0d stalls (%0d long NP), %0d link cycles, delivered %0d, passes examined %0d, %0d of them on VC1",
             env.cycle, stress_stalls_made, stress_np_long, stress_links_cycled, env.sb.delivered,
             env.sb.ordering_checks, env.sb.ordering_checks_vc1);
    $display("[%0d] stress: longest wait with the egress idle and open %0d cycles (bound %0d), longest after the egress stall ended %0d cycles (bound %0d)",
             env.cycle, stress_longest_open, stress_open_bound, stress_longest_age,
             stress_age_bound);
    $display("[%0d] stress: longest wait with the egress idle and open was %s", env.cycle,
             stress_longest_what);
    env.check(env.sb.ordering_checks_vc1 != 0, "no pass on VC1 was examined");
    env.check(stress_stalls_made != 0 && stress_links_cycled != 0, $sformatf(
              "stress stimulus incomplete: %0d stalls, %0d link cycles", stress_stalls_made,
              stress_links_cycled));
  endtask

  // Limits of every VC and class of a port
  function void read_limits(int port, output int hdr[NUM_VCS][NUM_CLASSES],
                            output int data[NUM_VCS][NUM_CLASSES]);
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hdr[v][c] = int'(env.vif.fc_hdr[port][v][c]);
        data[v][c] = int'(env.vif.fc_data[port][v][c]);
      end
    end
  endfunction

  // Wait until a queued TLP has entered the switch
  task wait_entered(bpsw_tlp tlp, string what);
    longint start;
    start = env.cycle;
    while (tlp.in_cycle == 0) begin
      if (env.cycle - start > 4000) env.give_up($sformatf("%s: not sent for 4000 cycles", what));
      env.wait_cycles(1);
    end
  endtask

  // One-beat I/O read, which no port routes
  function bpsw_tlp io_read(int src);
    bpsw_tlp tlp;
    tlp = new();
    tlp.kind = TK_IORD;
    tlp.len_dw = 1;
    tlp.fill();
    tlp.req_id = env.requester(src);
    tlp.addr = {32'h0, 16'h1000, 16'($urandom) & 16'hfffc};
    env.take_tag10(tlp);
    return tlp;
  endfunction

  // Writes and reads both ways through a port
  task traffic_through(int port, int count, string what);
    for (int n = 0; n < count; n++) begin
      int other;
      other = other_port(port);
      env.send(other, write(other, port, 1 + $urandom_range(63)));
      env.send(port, write(port, other, 1 + $urandom_range(63)));
      if (n % 2 == 0) env.send(port, read(port, other, 1 + $urandom_range(15)));
    end
    env.drain(20000, what);
  endtask

  // A UR completion for a request received just before a short link-down stays off the new link
  task ur_link_stamp();
    int port;
    int down_after[19];
    int down_for[19];
    int seen_old;
    port = 2;
    down_after = '{1, 1, 1, 1, 2, 2, 2, 3, 3, 4, 1, 5, 6, 8, 8, 12, 1, 16, 20};
    down_for = '{1, 2, 3, 4, 1, 2, 3, 1, 2, 1, 8, 5, 2, 1, 8, 3, 100, 1, 20};
    start();
    env.enumerate();
    env.record_traffic = 1;
    seen_old = 0;
    foreach (down_after[k]) begin
      bpsw_tlp request;
      bpsw_tlp ur;
      longint fall;
      longint up;
      longint start_cycle;
      int on_new_link;
      int on_old_link;
      string what;
      string outcome;
      what = $sformatf("d/n %0d/%0d", down_after[k], down_for[k]);

      // Send the I/O read alone and take the link down d cycles after its beat
      request = io_read(port);
      ur = env.model.ur_completion(request, port);
      foreach (env.egress_record[p]) env.egress_record[p] = {};
      env.send(port, request);
      wait_entered(request, what);
      while (env.cycle + 1 < request.in_cycle + down_after[k]) env.wait_cycles(1);
      fall = env.cycle + 1;
      env.set_link(port, 0);
      env.check(fall == request.in_cycle + down_after[k], $sformatf(
                "%s: link of port %0d falls at cycle %0d, not %0d cycles after the beat at %0d",
                what, port, fall, down_after[k], request.in_cycle));

      // The completion may have left on the old link, and the model drops it from the new one
      env.wait_cycles(down_for[k]);
      up = env.cycle + 1;
      env.set_link(port, 1);
      env.check(up == fall + down_for[k], $sformatf(
                "%s: link of port %0d rises at cycle %0d, not %0d cycles after its fall at %0d",
                what, port, up, down_for[k], fall));

      // The limits step to the minimum after the link-up, which the receive model checks
      start_cycle = env.cycle;
      while (env.rx[port].step_cycle < 0 && env.cycle - start_cycle < 1000) env.wait_cycles(1);
      env.check(env.rx[port].step_cycle >= 0, $sformatf(
                "%s: limits of port %0d still zero 1000 cycles after the link-up", what, port));
      env.check(env.rx[port].up_cycle == up, $sformatf(
                "%s: link-up of port %0d seen by the receive model at cycle %0d, not %0d", what,
                port, env.rx[port].up_cycle, up));
      for (int c = 0; c < NUM_CLASSES; c++)
        env.check(env.vif.fc_hdr[port][1][c] == 0 && env.vif.fc_data[port][1][c] == 0,
                  $sformatf("%s: port %0d VC1 class %0d limits nonzero with VC1 disabled", what,
                            port, c));
      env.wait_cycles(200);

      // Count the UR completions of the request on either side of the link-down
      on_new_link = 0;
      on_old_link = 0;
      foreach (env.egress_record[port][i]) begin
        bpsw_tlp out;
        out = env.egress_record[port][i];
        if (!out.is_cpl() || out.status != CPL_UR || out.req_id != ur.req_id ||
            out.tag != ur.tag || out.tag_hi != ur.tag_hi)
          continue;
        if (out.out_cycle >= up) on_new_link++;
        else on_old_link++;
      end
      seen_old += on_old_link;
      outcome = "dropped";
      if (on_old_link != 0) outcome = "sent on the old link";
      if (on_new_link != 0) outcome = "sent on the new link";
      $display("[%0d] %s: link of port %0d down at %0d, up at %0d, limits stepped %0d cycles after the link-up, UR completion %s",
               env.cycle, what, port, fall, up,
               env.rx[port].step_cycle < 0 ? -1 : env.rx[port].step_cycle - up, outcome);
      env.check(on_new_link == 0, $sformatf(
                "%s: port %0d sent the UR completion (Completer ID %04h, requester %04h, tag %03h) of an I/O read whose beat entered at cycle %0d, on the new link after a link-down from cycle %0d to %0d",
                what, port, ur.cpl_id, ur.req_id, {ur.tag_hi, ur.tag}, request.in_cycle, fall,
                up));

      // Traffic flows on the new link
      traffic_through(port, 6, $sformatf("%s: traffic after the link-up", what));
    end
    env.record_traffic = 0;
    $display("[%0d] %0d of %0d UR completions left on the old link", env.cycle, seen_old,
             $size(down_after));
  endtask

  // UR completions that left a port for the given reads, before and from a cycle
  function void count_urs(int port, bpsw_tlp reads[$], longint cut, output int on_old,
                          output int on_new);
    on_old = 0;
    on_new = 0;
    foreach (env.egress_record[port][i]) begin
      bpsw_tlp out;
      out = env.egress_record[port][i];
      if (!out.is_cpl() || out.status != CPL_UR) continue;
      foreach (reads[r]) begin
        if (!bpsw_scoreboard::same_txn(out, reads[r])) continue;
        if (out.out_cycle < cut) on_old++;
        else on_new++;
      end
    end
  endfunction

  // Reads of a port that still wait at an egress port
  function void waiting_reads(int egress, int ingress, ref bpsw_tlp reads[$]);
    foreach (env.sb.pending[egress][i]) begin
      bpsw_expect item;
      item = env.sb.pending[egress][i];
      if (item.ingress == ingress && !item.optional && item.tlp.cls() == CLS_NP)
        reads.push_back(item.tlp);
    end
  endfunction

  // The partner of the egress holds its NP credits, so none of these reads can have left. Their
  // kind 6 UR completions must therefore all arrive, not only may.
  function int require_kind6(int port, bpsw_tlp reads[$]);
    int count;
    count = 0;
    foreach (env.sb.pending[port][i]) begin
      bpsw_expect item;
      item = env.sb.pending[port][i];
      if (item.ingress >= 0 || !item.tlp.is_cpl() || item.tlp.status != CPL_UR) continue;
      foreach (reads[r]) begin
        if (reads[r].serial != item.serial) continue;
        item.optional = 0;
        count++;
      end
    end
    return count;
  endfunction

  // Short link-down of a port, then wait for its limits to step and 100 cycles more
  task short_link_down(int port, int down_for, output longint fall, output longint up);
    longint start_cycle;
    fall = env.cycle + 1;
    env.set_link(port, 0);
    env.wait_cycles(down_for);
    up = env.cycle + 1;
    env.set_link(port, 1);
    start_cycle = env.cycle;
    while (env.rx[port].step_cycle < 0 && env.cycle - start_cycle < 1000) env.wait_cycles(1);
    env.check(env.rx[port].step_cycle >= 0, $sformatf(
              "port %0d: limits still zero 1000 cycles after a link-up at cycle %0d", port, up));
    $display("[%0d] port %0d down at %0d, up at %0d, limits stepped at %0d", env.cycle, port,
             fall, up, env.rx[port].step_cycle);
    env.wait_cycles(100);
  endtask

  // Kind 6 UR completions of reads that a port received before its own short link-down stay
  // off the new link when the egress that held the reads goes down later
  task ur_kind6_stamp();
    int egress;
    int requester;
    int bystander;
    int egress_credits;
    bit [15:0] requester_id;
    bpsw_tlp reads[$];
    bpsw_tlp bystander_waiting[$];
    longint fall;
    longint up;
    longint egress_fall;
    longint egress_up;
    int made;
    int old_link;
    int new_link;
    int bystander_before;
    int bystander_after;
    egress = num_ports - 1;
    requester = 1;
    bystander = 2;
    egress_credits = 16;
    env.tx[egress].init_hdr[0][CLS_NP] = egress_credits;
    start();
    env.enumerate();
    env.record_traffic = 1;

    // Use up the NP credits of the egress with reads from the bystander
    env.tx[egress].set_mode(0, CLS_NP, PC_HOLD);
    for (int n = 0; n < 20; n++) env.send(bystander, read(bystander, egress, 1));
    env.wait_cycles(600);
    waiting_reads(egress, bystander, bystander_waiting);
    $display("[%0d] port %0d: partner NP credits %0d, %0d reads of port %0d waiting", env.cycle,
             egress, env.tx[egress].available_hdr(0, CLS_NP), bystander_waiting.size(),
             bystander);
    env.check(env.tx[egress].available_hdr(0, CLS_NP) == 0 &&
              bystander_waiting.size() == 20 - egress_credits, $sformatf(
              "port %0d: %0d partner NP credits left and %0d reads of port %0d waiting, expected none and %0d",
              egress, env.tx[egress].available_hdr(0, CLS_NP), bystander_waiting.size(),
              bystander, 20 - egress_credits));

    // Four reads of the requester, tags 0 to 3, wait behind them
    requester_id = env.requester(requester);
    for (int n = 0; n < 4; n++) begin
      bpsw_tlp tlp;
      tlp = read(requester, egress, 1);
      env.release_tag(tlp);
      tlp.req_id = requester_id;
      tlp.tag_hi = 0;
      tlp.tag = 8'(n);
      env.busy_tag[env.txn_key(tlp)] = 1;
      env.send(requester, tlp);
      reads.push_back(tlp);
    end
    foreach (reads[n]) wait_entered(reads[n], $sformatf("read %0d of port %0d", n, requester));
    env.wait_cycles(300);
    $display("[%0d] %0d reads of port %0d (requester %04h) waiting at port %0d", env.cycle,
             pending_from(egress, requester), requester, requester_id, egress);
    env.check(pending_from(egress, requester) == 4, $sformatf(
              "port %0d: %0d reads of port %0d waiting for NP credit, expected 4", egress,
              pending_from(egress, requester), requester));

    // Short link-down of the requester
    short_link_down(requester, 4, fall, up);

    // Link-down of the egress answers the waiting reads
    egress_fall = env.cycle + 1;
    env.set_link(egress, 0);
    made = require_kind6(bystander, bystander_waiting);
    $display("[%0d] port %0d down: %0d kind 6 UR completions required at port %0d, none at port %0d",
             env.cycle, egress, made, bystander, requester);
    env.check(made == bystander_waiting.size(), $sformatf(
              "model predicts %0d kind 6 UR completions for the %0d reads of port %0d held at port %0d",
              made, bystander_waiting.size(), bystander, egress));
    env.wait_cycles(200);
    env.tx[egress].set_mode(0, CLS_NP, PC_FINITE);
    egress_up = env.cycle + 1;
    env.set_link(egress, 1);
    env.drain(20000, "UR completions of the egress link-down");
    env.wait_cycles(500);

    // None of the requester's reads is answered on its new link
    count_urs(requester, reads, fall, old_link, new_link);
    count_urs(bystander, bystander_waiting, egress_fall, bystander_before, bystander_after);
    $display("[%0d] UR completions at port %0d: %0d before its link-down, %0d after; at port %0d: %0d",
             env.cycle, requester, old_link, new_link, bystander, bystander_after);
    env.check(old_link + new_link == 0, $sformatf(
              "port %0d sent %0d UR completions (requester %04h, tags 0 to 3) for reads it received before its link-down at cycle %0d, after port %0d went down from cycle %0d to %0d",
              requester, old_link + new_link, requester_id, fall, egress, egress_fall, egress_up));
    env.check(bystander_after == bystander_waiting.size() && bystander_before == 0, $sformatf(
              "port %0d sent %0d UR completions for its %0d reads held at port %0d, %0d of them before the link-down",
              bystander, bystander_after + bystander_before, bystander_waiting.size(), egress,
              bystander_before));

    // Traffic flows through both ports again
    env.record_traffic = 0;
    traffic_through(requester, 4, "traffic through the requester");
    traffic_through(egress, 4, "traffic through the egress");
  endtask

  // One round of waiting reads answered by an egress link-down, with the requester's own link
  // going down after a gap, or not at all when the gap is negative. Returns the cycles from the
  // egress link-down to the first UR completion out of the requester.
  task kind6_round(int egress, int requester, int bystander, int gap, bit staged,
                   output int arrival, inout int totals[2]);
    bpsw_tlp reads[$];
    bpsw_tlp bystander_reads[$];
    longint egress_fall;
    longint fall;
    longint up;
    longint first_out;
    int made;
    int old_link;
    int new_link;
    int bystander_before;
    int bystander_after;
    string what;
    what = gap < 0 ? $sformatf("port %0d, no link-down", requester) :
        $sformatf("port %0d, gap %0d%s", requester, gap, staged ? ", staged" : "");

    // Restart the requester's flow control, which leaves its partner Cpl limit at zero
    if (staged) short_link_down(requester, 4, fall, up);

    // Reads of the requester and the bystander wait for NP credit at the egress
    for (int n = 0; n < 4; n++) reads.push_back(read(requester, egress, 1));
    for (int n = 0; n < 2; n++) bystander_reads.push_back(read(bystander, egress, 1));
    foreach (reads[n]) env.send(requester, reads[n]);
    foreach (bystander_reads[n]) env.send(bystander, bystander_reads[n]);
    foreach (reads[n]) wait_entered(reads[n], what);
    foreach (bystander_reads[n]) wait_entered(bystander_reads[n], what);
    if (!staged) env.tx[requester].grant(0, CLS_CPL, 8, 0);
    env.wait_cycles(200);
    env.check(pending_from(egress, requester) == 4 && pending_from(egress, bystander) == 2,
              $sformatf("%s: %0d and %0d reads of ports %0d and %0d waiting at port %0d, expected 4 and 2",
                        what, pending_from(egress, requester), pending_from(egress, bystander),
                        requester, bystander, egress));

    // Egress down, then the requester after the gap
    egress_fall = env.cycle + 1;
    env.set_link(egress, 0);
    made = require_kind6(bystander, bystander_reads);
    if (gap < 0) made += require_kind6(requester, reads);
    env.check(made == (gap < 0 ? 6 : 2), $sformatf(
              "%s: model predicts %0d kind 6 UR completions to require, expected %0d", what, made,
              gap < 0 ? 6 : 2));
    fall = -1;
    up = -1;
    if (gap >= 0) begin
      while (env.cycle + 1 < egress_fall + gap) env.wait_cycles(1);
      short_link_down(requester, 4, fall, up);

      // Give the new link Cpl credits, so a completion of the old link could leave on it
      env.tx[requester].grant(0, CLS_CPL, 8, 0);
    end
    while (env.cycle + 1 < egress_fall + 200) env.wait_cycles(1);
    env.set_link(egress, 1);
    env.wait_cycles(300);

    // Count what left the requester on either side of its link-down
    count_urs(requester, reads, gap < 0 ? env.cycle + 1 : fall, old_link, new_link);
    count_urs(bystander, bystander_reads, egress_fall, bystander_before, bystander_after);
    first_out = -1;
    foreach (env.egress_record[requester][i]) begin
      bpsw_tlp out;
      out = env.egress_record[requester][i];
      if (first_out < 0 && out.is_cpl() && out.status == CPL_UR) first_out = out.out_cycle;
    end
    arrival = first_out < 0 ? -1 : int'(first_out - egress_fall);
    if (gap >= 0) begin
      totals[0] += old_link;
      totals[1] += new_link;
    end
    $display("[%0d] %s: egress down at %0d, requester down at %0d and up at %0d, first UR completion out %0d cycles after the egress link-down, %0d on the old link, %0d on the new, %0d at port %0d",
             env.cycle, what, egress_fall, fall, up, arrival, old_link, new_link,
             bystander_after, bystander);
    if (gap < 0)
      env.check(old_link == 4, $sformatf(
                "%s: port %0d sent %0d UR completions for its 4 reads held at port %0d", what,
                requester, old_link, egress));
    else
      env.check(new_link == 0, $sformatf(
                "%s: port %0d sent %0d kind 6 UR completions (Completer ID of port %0d) on its new link from cycle %0d, for reads it received before its link-down at cycle %0d; the egress went down at cycle %0d",
                what, requester, new_link, egress, up, fall, egress_fall));
    env.check(bystander_after == 2 && bystander_before == 0, $sformatf(
              "%s: port %0d sent %0d UR completions for its 2 reads held at port %0d, %0d before the link-down",
              what, bystander, bystander_after + bystander_before, egress, bystander_before));
    env.drain(20000, what);
    foreach (env.egress_record[p]) env.egress_record[p] = {};
  endtask

  // Link-down of the egress first, then a short link-down of the requester while the kind 6
  // UR completion is queued, on its way or staged
  task ur_kind6_stamp_egress_first();
    int egress;
    int bystander;
    int requesters[2];
    int totals[2];
    egress = num_ports - 1;
    bystander = 2;

    // One requester on another leaf and one on the leaf of the egress
    requesters = '{1, egress - 1};
    env.tx[egress].init_hdr[0][CLS_NP] = 0;
    foreach (requesters[r]) env.tx[requesters[r]].init_hdr[0][CLS_CPL] = 0;
    start();
    env.enumerate();
    env.record_traffic = 1;
    env.tx[egress].set_mode(0, CLS_NP, PC_HOLD);
    foreach (requesters[r]) env.tx[requesters[r]].set_mode(0, CLS_CPL, PC_HOLD);
    totals = '{0, 0};
    foreach (requesters[r]) begin
      int arrival;
      int gaps[10];
      bit staged[10];
      int unused;

      // Time the first UR completion at the requester with no link-down of its own
      kind6_round(egress, requesters[r], bystander, -1, 0, arrival, totals);
      if (arrival < 0) arrival = 100;

      // Gaps of 1 and 2 cycles and half the arrival time find the completion still queued at
      // the egress, 24 to 4 cycles before the arrival on its way through the fabric, and the
      // arrival itself at the requester's transmit side. The last two hold the requester's Cpl
      // credits, so the completion waits staged there when the link goes down.
      gaps = '{1, 2, arrival / 2, arrival - 24, arrival - 16, arrival - 8, arrival - 4, arrival,
               arrival + 40, arrival + 300};
      staged = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
      foreach (gaps[g])
        kind6_round(egress, requesters[r], bystander, gaps[g] < 1 ? 1 : gaps[g], staged[g],
                    unused, totals);
    end
    $display("[%0d] UR completions of the requesters after their link-downs: %0d on the old link, %0d on the new",
             env.cycle, totals[0], totals[1]);

    // Traffic flows once the partners return their credits
    env.record_traffic = 0;
    env.tx[egress].set_mode(0, CLS_NP, PC_FINITE);
    foreach (requesters[r]) begin
      env.tx[requesters[r]].set_mode(0, CLS_CPL, PC_FINITE);
      env.tx[requesters[r]].grant(0, CLS_CPL, 32, 512);
    end
    env.tx[egress].grant(0, CLS_NP, 16, 32);
    traffic_through(requesters[0], 4, "traffic through the requester");
    traffic_through(egress, 4, "traffic through the egress");
  endtask

  // Configuration request of port 0 that reaches no function: Type 0 with a nonzero Function
  // Number, or Type 1 to port 0's secondary bus naming no port's device or a nonzero function
  function bpsw_tlp cfg_to_nothing(int shape);
    bpsw_tlp cfg;
    bit [7:0] bus;
    cfg = new();
    cfg.kind = shape == 0 ? TK_CFGRD0 : (shape == 3 ? TK_CFGWR1 : TK_CFGRD1);
    cfg.len_dw = 1;
    cfg.fill();
    cfg.req_id = 16'h0000;
    cfg.tag = env.take_tag(16'h0000);
    bus = env.model.port[0].sec_bus();
    case (shape)
      0: cfg.tgt_id = {8'h00, 5'($urandom_range(31)), 3'(1 + $urandom_range(6))};
      1: cfg.tgt_id = {bus, 5'(num_ports - 1 + $urandom_range(32 - num_ports)), 3'b000};
      2: cfg.tgt_id = {bus, 5'($urandom_range(num_ports - 2)), 3'(1 + $urandom_range(6))};
      default: cfg.tgt_id = {bus, 5'(31), 3'($urandom_range(7))};
    endcase
    cfg.reg_num = 10'(CFG_BUS / 4);
    if (cfg.kind == TK_CFGWR1) for (int b = 0; b < 4; b++) cfg.payload[b] = 8'($urandom);
    return cfg;
  endfunction

  // UR completions out of port 0 for the given requests, before and from a cycle
  function void count_cfg_urs(bpsw_tlp requests[$], longint cut, output int on_old,
                              output int on_new, output longint first_out);
    on_old = 0;
    on_new = 0;
    first_out = -1;
    foreach (env.egress_record[0][i]) begin
      bpsw_tlp out;
      out = env.egress_record[0][i];
      if (!out.is_cpl() || out.status != CPL_UR) continue;
      foreach (requests[r]) begin
        if (!bpsw_scoreboard::same_txn(out, requests[r])) continue;
        if (first_out < 0) first_out = out.out_cycle;
        if (out.out_cycle < cut) on_old++;
        else on_new++;
      end
    end
  endfunction

  // One round of configuration requests to no function and a link-down of port 0. Without a
  // hold, the link falls gap cycles after the first request's beat, or not at all when the gap is
  // negative. With the Cpl credits of port 0 held, it falls 600 cycles after that beat, while the
  // first completions are staged at port 0 and the later ones wait behind them. Requests still at
  // the partner then enter on the new link and must be answered.
  task cfg_ur_round(int count, int gap, int down_for, bit held, output int arrival);
    bpsw_tlp requests[$];
    bpsw_tlp old_requests[$];
    bpsw_tlp new_requests[$];
    longint fall;
    longint up;
    longint first_out;
    longint start_cycle;
    int old_before;
    int old_after;
    int new_before;
    int new_after;
    int free_np;
    int waiting;
    bit [31:0] data;
    bit [2:0] status;
    string what;
    what = $sformatf("%0d requests, Cpl %s", count, held ? "held" : "free");
    if (gap < 0) what = {what, ", no link-down"};
    else what = {what, $sformatf(", link down %0d cycles after the beat for %0d", gap, down_for)};
    foreach (env.egress_record[p]) env.egress_record[p] = {};

    // Restart the flow control of port 0, which leaves its partner Cpl limit at zero
    if (held) begin
      env.tx[0].set_mode(0, CLS_CPL, PC_HOLD);
      short_link_down(0, 4, fall, up);
    end

    // Send the requests and take the link down
    for (int n = 0; n < count; n++) requests.push_back(cfg_to_nothing(n % 4));
    foreach (requests[n]) env.send(0, requests[n]);
    wait_entered(requests[0], what);
    fall = -1;
    up = -1;
    if (gap >= 0) begin
      while (env.cycle + 1 < requests[0].in_cycle + gap) env.wait_cycles(1);
      free_np = np_outstanding(0, 0);
      waiting = env.rx[0].queued();
      fall = env.cycle + 1;
      env.set_link(0, 0);
      env.wait_cycles(down_for);
      up = env.cycle + 1;
      env.set_link(0, 1);
      start_cycle = env.cycle;
      while (env.rx[0].step_cycle < 0 && env.cycle - start_cycle < 1000) env.wait_cycles(1);
      env.check(env.rx[0].step_cycle >= 0, $sformatf(
                "%s: limits of port 0 still zero 1000 cycles after the link-up at cycle %0d",
                what, up));

      // Give the new link Cpl credits, so that a completion of the old link could leave on it
      env.tx[0].set_mode(0, CLS_CPL, PC_FINITE);
      env.tx[0].grant(0, CLS_CPL, 16, 64);
    end
    env.wait_cycles(400);

    // Sort the requests by the link that they entered on
    foreach (requests[n]) begin
      if (fall >= 0 && requests[n].in_cycle != 0 && requests[n].in_cycle < fall)
        old_requests.push_back(requests[n]);
      else new_requests.push_back(requests[n]);
    end
    env.drain(20000, what);
    count_cfg_urs(requests, up, old_before, old_after, first_out);
    arrival = first_out < 0 ? -1 : int'(first_out - requests[0].in_cycle);
    count_cfg_urs(old_requests, up, old_before, old_after, first_out);
    count_cfg_urs(new_requests, up, new_before, new_after, first_out);
    $display("[%0d] %s: port 0 down at %0d and up at %0d, %0d requests still at the partner and %0d NP header credits free at the fall, %0d requests on the old link (%0d UR completions on it, %0d on the new), %0d on the new link answered %0d times, first UR completion %0d cycles after the first beat",
             env.cycle, what, fall, up, waiting, free_np, old_requests.size(), old_before,
             old_after, new_requests.size(), new_after, arrival);
    env.check(old_after == 0, $sformatf(
              "%s: port 0 sent %0d UR completions (requester 0000) on its new link from cycle %0d, for configuration requests to no function that it received before its link-down at cycle %0d",
              what, old_after, up, fall));
    if (held)
      env.check(old_before == 0, $sformatf(
                "%s: %0d UR completions left port 0 while its partner held Cpl credits at zero",
                what, old_before));
    if (gap < 0)
      env.check(new_before + new_after == count, $sformatf(
                "%s: port 0 sent %0d UR completions for %0d configuration requests", what,
                new_before + new_after, count));
    else
      env.check(new_after == new_requests.size(), $sformatf(
                "%s: port 0 sent %0d UR completions for the %0d configuration requests that entered on its new link",
                what, new_after, new_requests.size()));

    // Requests of the new link are still served
    if (gap >= 0) begin
      env.cfg_access(0, 0, 16'h0001, CFG_BUS, 0, 4'hf, data, status);
      env.check(status == CPL_UR, $sformatf(
                "%s: configuration read of function 1 of port 0 after the link-up completed with status %0d, not UR",
                what, status));
      env.cfg_read(1, CFG_BUS, data);
      env.check(data[23:0] == {env.sub_bus_of(1), env.sec_bus_of(1), 8'd1}, $sformatf(
                "%s: bus numbers of port 1 read %06h after the link-up of port 0", what,
                data[23:0]));
    end
  endtask

  // UR completions of configuration requests held in the switch across a link-down of port 0
  task cfg_ur_stamp();
    int arrival;
    int unused;
    int gaps[$];
    int downs[$];
    start();
    env.enumerate();
    env.tx[0].init_hdr[0][CLS_CPL] = 0;
    env.tx[0].init_data[0][CLS_CPL] = 0;
    env.record_traffic = 1;

    // Time the UR completion with no link-down
    cfg_ur_round(1, -1, 0, 0, arrival);
    if (arrival < 0) arrival = 60;
    $display("[%0d] UR completion of a configuration request leaves port 0 %0d cycles after its beat",
             env.cycle, arrival);

    // From the request ahead of the configuration unit to its completion at the transmit side
    gaps = '{1, 2, 3, 4, 6, 8, 12, 16, arrival / 2, arrival - 12, arrival - 8, arrival - 4,
             arrival - 2, arrival - 1, arrival};
    downs = '{1, 4, 2, 8, 1, 20, 4, 1, 4, 1, 4, 2, 1, 4, 100};
    foreach (gaps[g]) cfg_ur_round(1, gaps[g] < 1 ? 1 : gaps[g], downs[g], 0, unused);

    // Completions staged at port 0 and behind those
    cfg_ur_round(4, 600, 1, 1, unused);
    cfg_ur_round(4, 600, 4, 1, unused);
    cfg_ur_round(4, 600, 40, 1, unused);
    cfg_ur_round(48, 600, 1, 1, unused);
    cfg_ur_round(48, 600, 4, 1, unused);
    env.record_traffic = 0;

    // Traffic through port 0 drains on the new link
    env.tx[0].grant(0, CLS_CPL, 32, 512);
    traffic_through(0, 4, "traffic through port 0");
  endtask

  // Non-optional TLPs of one ingress port still predicted at an egress port
  function int pending_from(int egress, int ingress);
    int count;
    count = 0;
    foreach (env.sb.pending[egress][i])
      if (env.sb.pending[egress][i].ingress == ingress && !env.sb.pending[egress][i].optional)
        count++;
    return count;
  endfunction

  // Raw TLP with the given header DWs, charged to a class by the partner or to none
  function bpsw_tlp raw_tlp(bit [31:0] dw0, bit [31:0] dw1, bit [31:0] dw2, bit [31:0] dw3,
                            int raw_class);
    bpsw_tlp tlp;
    tlp = new();
    tlp.kind = TK_UNKNOWN;
    tlp.raw = 1;
    tlp.raw_dw = '{dw0, dw1, dw2, dw3};
    tlp.raw_class = raw_class;
    return tlp;
  endfunction

  // Bring the VC0 NP advertisement of a port to its ceiling, then let every class go idle
  task np_to_ceiling(int port);
    longint start_cycle;
    start_cycle = env.cycle;
    while (np_outstanding(port, 0) < bpsw_env::ceiling_hdr(CLS_NP) &&
           env.cycle - start_cycle < 4000) begin
      if (env.rx[port].queued() == 0) begin
        if (port == 0) begin
          bpsw_tlp cfg;
          cfg = new();
          cfg.kind = TK_CFGRD0;
          cfg.len_dw = 1;
          cfg.fill();
          cfg.req_id = 16'h0000;
          cfg.tag = env.take_tag(16'h0000);
          cfg.tgt_id = 16'h0000;
          cfg.reg_num = 0;
          env.send(0, cfg);
        end else begin
          env.send(port, read(port, other_port(port), 1));
        end
      end
      env.wait_cycles(20);
    end
    env.drain(4000, $sformatf("reads of port %0d", port));
    env.wait_cycles(600);
    $display("[%0d] port %0d VC0 NP outstanding %0d/%0d", env.cycle, port,
             np_outstanding(port, 0),
             (int'(env.vif.fc_data[port][0][CLS_NP]) - env.rx[port].consumed_data[0][CLS_NP] +
              4096) % 4096);
    env.check(np_outstanding(port, 0) == bpsw_env::ceiling_hdr(CLS_NP), $sformatf(
              "port %0d: VC0 NP holds %0d headers after reads, expected its ceiling of %0d", port,
              np_outstanding(port, 0), bpsw_env::ceiling_hdr(CLS_NP)));
  endtask

  // Send one raw TLP at a port and compare every limit before and after it
  task send_raw(int port, bpsw_tlp tlp, int np_step, string what);
    int hdr_before[NUM_VCS][NUM_CLASSES];
    int data_before[NUM_VCS][NUM_CLASSES];
    int hdr_after[NUM_VCS][NUM_CLASSES];
    int data_after[NUM_VCS][NUM_CLASSES];
    read_limits(port, hdr_before, data_before);
    env.send(port, tlp);
    wait_entered(tlp, what);

    // Take back the partner's charge of a TLP without class, so its count stays the switch's
    if (tlp.no_class())
      env.rx[port].consumed_hdr[0][CLS_NP] = (env.rx[port].consumed_hdr[0][CLS_NP] + 255) % 256;
    env.wait_cycles(300);
    read_limits(port, hdr_after, data_after);
    $display("[%0d] %s at port %0d: VC0 limits P %0d/%0d NP %0d/%0d Cpl %0d/%0d, before %0d/%0d %0d/%0d %0d/%0d",
             env.cycle, what, port, hdr_after[0][0], data_after[0][0], hdr_after[0][1],
             data_after[0][1], hdr_after[0][2], data_after[0][2], hdr_before[0][0],
             data_before[0][0], hdr_before[0][1], data_before[0][1], hdr_before[0][2],
             data_before[0][2]);
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int step;
        step = (v == 0 && c == CLS_NP) ? np_step : 0;
        env.check(hdr_after[v][c] == (hdr_before[v][c] + step) % 256 &&
                  data_after[v][c] == data_before[v][c], $sformatf(
                  "%s at port %0d: vc%0d class %0d limits went from %0d/%0d to %0d/%0d, expected a header step of %0d and no data step",
                  what, port, v, c, hdr_before[v][c], data_before[v][c], hdr_after[v][c],
                  data_after[v][c], step));
      end
    end
  endtask

  // Read and clear the error state of a port, and check its event and logged header
  task expect_raw_event(int port, bpsw_tlp tlp, int kind, string what);
    bit [31:0] status;
    bit [31:0] log[5];
    bit [31:0] counts;
    error_state(port, status, log, counts);
    env.check(status[8:0] == 9'(1 << kind) && log[0][0] && int'(log[0][7:4]) == kind &&
              counts[15:0] == 1, $sformatf(
              "%s at port %0d: Error Status %03h, log valid %0d kind %0d, count %0d; expected kind %0d alone",
              what, port, status[8:0], log[0][0], log[0][7:4], counts[15:0], kind));
    if (kind == 8)
      env.check(log[1] == tlp.raw_dw[0] && log[2] == tlp.raw_dw[1] && log[3] == tlp.raw_dw[2] &&
                log[4] == tlp.raw_dw[3], $sformatf(
                "%s at port %0d: header log [%08h %08h %08h %08h], expected [%08h %08h %08h %08h]",
                what, port, log[1], log[2], log[3], log[4], tlp.raw_dw[0], tlp.raw_dw[1],
                tlp.raw_dw[2], tlp.raw_dw[3]));
  endtask

  // Reserved Fmt 101, 110 and 111 have no class, while Fmt 100 is one prefix on a read
  task reserved_fmt();
    int port;
    bit [31:0] data;
    bit [2:0] formats[3];
    formats = '{3'b101, 3'b110, 3'b111};
    start();
    env.enumerate();

    // Port 0 only logs them
    foreach (formats[i]) begin
      bpsw_tlp bad;
      string what;
      what = $sformatf("Fmt %03b Type 00000", formats[i]);
      np_to_ceiling(0);
      bad = raw_tlp({formats[i], 29'h0000_0001}, 32'h0100_0000, 32'h0, 32'h0, -1);
      send_raw(0, bad, 0, what);
      expect_raw_event(0, bad, 8, what);
    end

    // One prefix ahead of a one-DW read is charged to NP and logged as malformed
    begin
      bpsw_tlp prefixed;
      np_to_ceiling(0);
      prefixed = raw_tlp(32'h8e00_0000, 32'h0000_0001, 32'h0000_000f, 32'h8000_0000, CLS_NP);
      send_raw(0, prefixed, 1, "one prefix ahead of a read");
      expect_raw_event(0, prefixed, 0, "one prefix ahead of a read");
    end

    // A downstream port is contained by each, and is retrained and released after it
    port = ppl + 1;
    foreach (formats[i]) begin
      bpsw_tlp bad;
      string what;
      what = $sformatf("Fmt %03b Type 00000", formats[i]);
      np_to_ceiling(port);
      bad = raw_tlp({formats[i], 29'h0000_0001}, 32'h0100_0000, 32'h0, 32'h0, -1);
      send_raw(port, bad, 0, what);
      env.cfg_read(port, CFG_VSEC_CONTAINED, data);
      env.check(data[0], $sformatf("%s: port %0d not contained", what, port));
      expect_raw_event(port, bad, 8, what);
      env.set_link(port, 0);
      env.wait_cycles(100);
      env.set_link(port, 1);
      env.wait_cycles(50);
      release_port(port);
      env.wait_cycles(50);
      traffic_through(port, 20, $sformatf("%s: traffic after the release", what));
    end
  endtask

  // Schedule of the repeated runs: TLPs and their offsets from the start of the load
  bpsw_tlp repeat_tlps[$];
  int repeat_ports[$];
  longint repeat_offsets[$];

  // Random TLPs of every kind at 40% of each link for a number of cycles
  function void make_repeat_schedule(int cycles);
    for (int p = 0; p < num_ports; p++) begin
      real offset;
      offset = $urandom_range(15);
      while (offset < cycles) begin
        bpsw_tlp tlp;
        tlp = random_tlp(p, other_port(p));
        repeat_tlps.push_back(tlp);
        repeat_ports.push_back(p);
        repeat_offsets.push_back(longint'(offset));
        offset += real'(16 + 4 * tlp.payload_dw()) / (0.4 * 26.25);

        // Configuration reads and broadcasts from port 0 now and then
        if (p == 0 && $urandom_range(7) == 0) begin
          tlp = new();
          tlp.kind = TK_CFGRD1;
          tlp.len_dw = 1;
          tlp.fill();
          tlp.req_id = 16'h0000;
          tlp.tag = env.take_tag(16'h0000);
          tlp.tgt_id = env.function_id(1 + $urandom_range(num_ports - 2));
          tlp.reg_num = 10'($urandom_range('h18c / 4));
          repeat_tlps.push_back(tlp);
          repeat_ports.push_back(0);
          repeat_offsets.push_back(longint'(offset));
          tlp = new();
          tlp.kind = TK_MSGD;
          tlp.len_dw = 11'(1 + $urandom_range(15));
          tlp.fill();
          tlp.msg_route = MRT_BCAST;
          tlp.tc = 3'($urandom_range(7));
          repeat_tlps.push_back(tlp);
          repeat_ports.push_back(0);
          repeat_offsets.push_back(longint'(offset));
          offset += 2 * 20 / (0.4 * 26.25);
        end
      end
    end
  endfunction

  // Reset, configure and apply the schedule, recording inputs, deliveries and limits
  longint repeat_load_start;
  int repeat_limits[][$];
  bit repeat_recording;

  task record_limits();
    while (repeat_recording) begin
      for (int p = 0; p < num_ports; p++) begin
        int sum;
        sum = 0;
        for (int v = 0; v < NUM_VCS; v++)
          for (int c = 0; c < NUM_CLASSES; c++)
            sum = sum * 33 + 4096 * int'(env.vif.fc_hdr[p][v][c]) + int'(env.vif.fc_data[p][v][c]);
        repeat_limits[p].push_back(sum);
      end
      env.wait_cycles(1);
    end
  endtask

  task stop_recording();
    repeat_recording = 0;
    env.record_traffic = 0;
    env.wait_cycles(1);
  endtask

  task repeat_run(int run, longint load_offset, output longint base);
    int by_offset[longint][$];
    longint last;
    env.next_tag.delete();
    foreach (env.rx[p]) env.rx[p].next_class = 0;
    env.ingress_record = {};
    foreach (env.egress_record[p]) env.egress_record[p] = {};
    foreach (repeat_limits[p]) repeat_limits[p] = {};
    $display("[%0d] run %0d: reset", env.cycle, run);
    env.apply_reset(20);
    base = env.cycle;
    env.record_traffic = 1;
    repeat_recording = 1;
    fork
      record_limits();
    join_none
    env.wait_cycles(10);
    env.enumerate();
    if (load_offset < 0) begin
      stop_recording();
      return;
    end
    env.check(env.cycle - base <= load_offset, $sformatf(
              "run %0d: enumeration ended %0d cycles after the reset, later than %0d", run,
              env.cycle - base, load_offset));
    while (env.cycle - base < load_offset) env.wait_cycles(1);
    $display("[%0d] run %0d: load of %0d TLPs starts %0d cycles after the reset", env.cycle, run,
             repeat_tlps.size(), env.cycle - base);

    // Queue each TLP at its cycle, in schedule order within a cycle
    last = 0;
    foreach (repeat_tlps[i]) begin
      by_offset[repeat_offsets[i]].push_back(i);
      if (repeat_offsets[i] > last) last = repeat_offsets[i];
    end
    for (longint t = 0; t <= last; t++) begin
      if (!by_offset.exists(t)) continue;
      while (env.cycle - base < load_offset + t) env.wait_cycles(1);
      foreach (by_offset[t][k])
        env.send(repeat_ports[by_offset[t][k]], repeat_tlps[by_offset[t][k]].copy());
    end
    env.drain(100000, $sformatf("run %0d", run));
    env.wait_cycles(100);
    stop_recording();
  endtask

  // Two runs after a reset with the same inputs at the same cycles deliver alike
  task reset_repeat();
    longint base;
    longint load_offset;
    int cycles;
    bpsw_tlp inputs[2][$];
    bpsw_tlp outputs[2][][$];
    int limits[2][][$];
    longint bases[2];
    int differ;
    longint input_cycle;
    longint output_cycle;
    if (!$value$plusargs("load_cycles=%d", cycles)) cycles = 800;
    foreach (env.completer[p]) begin
      env.completer[p].repeatable = 1;
      env.completer[p].latency_min = 20;
    end
    foreach (env.rx[p]) env.rx[p].idle_percent = 0;
    repeat_limits = new[num_ports];

    // Configure once to learn the sizes and the time enumeration takes
    repeat_run(0, -1, base);
    load_offset = env.cycle - base + 64;
    make_repeat_schedule(cycles);
    $display("[%0d] %0d TLPs scheduled over %0d cycles at 40%% of each link", env.cycle,
             repeat_tlps.size(), cycles);

    // Two runs from reset, recorded
    for (int run = 0; run < 2; run++) begin
      repeat_run(run + 1, load_offset, bases[run]);
      inputs[run] = env.ingress_record;
      outputs[run] = new[num_ports];
      limits[run] = new[num_ports];
      for (int p = 0; p < num_ports; p++) begin
        outputs[run][p] = env.egress_record[p];
        limits[run][p] = repeat_limits[p];
      end
      $display("[%0d] run %0d: %0d TLPs entered, %0d delivered", env.cycle, run + 1,
               inputs[run].size(), count_records(outputs[run]));
    end

    // Inputs: the same TLPs entered at the same ports and cycles
    differ = -1;
    for (int i = 0; i < inputs[0].size() && i < inputs[1].size(); i++) begin
      bpsw_tlp a;
      bpsw_tlp b;
      a = inputs[0][i];
      b = inputs[1][i];
      if (a.src_port != b.src_port || a.in_cycle - bases[0] != b.in_cycle - bases[1] ||
          !a.same(b)) begin
        differ = i;
        break;
      end
    end
    if (differ < 0 && inputs[0].size() != inputs[1].size())
      differ = inputs[0].size() < inputs[1].size() ? inputs[0].size() : inputs[1].size();
    input_cycle = -1;
    if (differ >= 0) begin
      input_cycle = differ < inputs[0].size() ? inputs[0][differ].in_cycle - bases[0] :
          inputs[1][differ].in_cycle - bases[1];
      $display("[%0d] inputs differ from entry %0d on, cycle %0d after the reset", env.cycle,
               differ, input_cycle);
    end else begin
      $display("[%0d] inputs: %0d TLPs entered alike in both runs", env.cycle, inputs[0].size());
    end

    // Deliveries and limits per port
    output_cycle = -1;
    for (int p = 0; p < num_ports; p++) begin
      int first;
      int late;
      int limit_cycle;

      // Same TLPs in the same order, then at the same cycles
      first = -1;
      late = -1;
      for (int i = 0; i < outputs[0][p].size() && i < outputs[1][p].size(); i++) begin
        bpsw_tlp a;
        bpsw_tlp b;
        a = outputs[0][p][i];
        b = outputs[1][p][i];
        if (late < 0 && a.out_cycle - bases[0] != b.out_cycle - bases[1]) late = i;
        if (!a.same(b)) begin
          first = i;
          break;
        end
      end
      if (first < 0 && outputs[0][p].size() != outputs[1][p].size())
        first = outputs[0][p].size() < outputs[1][p].size() ? outputs[0][p].size() :
            outputs[1][p].size();
      env.check(first < 0, $sformatf(
                "port %0d: deliveries after the two resets differ in order or content from the %0d-th on (%0d and %0d delivered): run 1 %s, run 2 %s",
                p, first + 1, outputs[0][p].size(), outputs[1][p].size(),
                describe_at(outputs[0][p], first, bases[0]),
                describe_at(outputs[1][p], first, bases[1])));
      env.check(late < 0, $sformatf(
                "port %0d: the %0d-th delivery after the two resets leaves at different cycles: run 1 %s, run 2 %s",
                p, late + 1, describe_at(outputs[0][p], late, bases[0]),
                describe_at(outputs[1][p], late, bases[1])));
      if (late >= 0 && (first < 0 || late < first)) first = late;
      if (first >= 0) begin
        longint at;
        at = -1;
        if (first < outputs[0][p].size()) at = outputs[0][p][first].out_cycle - bases[0];
        if (first < outputs[1][p].size() &&
            (at < 0 || outputs[1][p][first].out_cycle - bases[1] < at))
          at = outputs[1][p][first].out_cycle - bases[1];
        if (output_cycle < 0 || at < output_cycle) output_cycle = at;
      end
      limit_cycle = -1;
      for (int i = 0; i < limits[0][p].size() && i < limits[1][p].size(); i++) begin
        if (limits[0][p][i] != limits[1][p][i]) begin
          limit_cycle = i;
          break;
        end
      end
      env.check(limit_cycle < 0, $sformatf(
                "port %0d: limits after the two resets differ from cycle %0d after the reset on",
                p, limit_cycle));
      if (limit_cycle >= 0 && (output_cycle < 0 || limit_cycle < output_cycle))
        output_cycle = limit_cycle;
    end

    // Inputs follow the outputs through credits and completions, never ahead of them
    env.check(input_cycle < 0 || (output_cycle >= 0 && output_cycle <= input_cycle), $sformatf(
              "inputs of the two runs differ from cycle %0d after the reset, before any delivery or limit differs, so the runs are not comparable",
              input_cycle));
    $display("[%0d] run 1 delivered %0d TLPs with signature %08h, run 2 %0d with signature %08h",
             env.cycle, count_records(outputs[0]), signature(outputs[0], bases[0]),
             count_records(outputs[1]), signature(outputs[1], bases[1]));
  endtask

  // Hash of every delivery, its port, cycle and header
  function bit [31:0] signature(bpsw_tlp records[][$], longint base);
    bit [31:0] hash;
    hash = 0;
    foreach (records[p]) begin
      foreach (records[p][i]) begin
        bit [31:0] dw[4];
        records[p][i].header(dw);
        hash = hash * 31 + 32'(p) + 32'(records[p][i].out_cycle - base);
        foreach (dw[j]) hash = hash * 31 + dw[j];
      end
    end
    return hash;
  endfunction

  function int count_records(bpsw_tlp records[][$]);
    int total;
    total = 0;
    foreach (records[p]) total += records[p].size();
    return total;
  endfunction

  function string describe_at(bpsw_tlp records[$], int index, longint base);
    if (index < 0 || index >= records.size()) return "nothing";
    return $sformatf("at cycle %0d %s", records[index].out_cycle - base,
                     records[index].describe());
  endfunction
  // Print the pipeline hazards that the fabric probe has counted since reset
  function void show_hazards();
    for (int k = 0; k < HZ_COUNT; k++)
      $display("[%0d] hazard %s: %0d", env.cycle, hazard_e'(k), hazard_hits[k]);
  endfunction

  // A test that aims at a hazard must have met it, or its checks prove nothing about it
  function void check_hazard(hazard_e point, longint unsigned minimum);
    env.check(hazard_hits[point] >= minimum, $sformatf(
              "hazard %s met %0d times, fewer than the %0d the test aims at", point,
              hazard_hits[point], minimum));
  endfunction

  // The hazard counts and the egress credit checks run in the fabric probe
  function void need_probe();
    if (!$test$plusargs("perf_probe"))
      env.fail("this test needs +perf_probe for its hazard counts and egress credit checks");
  endfunction

  // One burst of TC0 TLPs from a port to an egress: mostly single-cell writes, reads and
  // completions, some of 2 to 4 cells and a few of 9 to 17, so that a leaf's balance is short
  // of a TLP while other ports spend from it
  task spend_burst(int src, int dst, int count);
    for (int n = 0; n < count; n++) begin
      bpsw_tlp tlp;
      int pick;
      pick = $urandom_range(99);
      if (pick < 35) tlp = write(src, dst, 1);
      else if (pick < 50) tlp = read(src, dst, 1);
      else if (pick < 60) tlp = completion_to(src, dst, 1);
      else if (pick < 75) tlp = write(src, dst, 8 + $urandom_range(16));
      else if (pick < 85) tlp = completion_to(src, dst, 8 + $urandom_range(16));
      else tlp = write(src, dst, 64 + $urandom_range(64));
      env.send(src, tlp);
    end
  endtask

  // Bursts from one port until a cycle, with short gaps or gaps around the release period of an
  // unused egress credit balance (256 to 512 cycles)
  task spend_race_source(int src, int dst, longint stop_cycle);
    while (env.cycle < stop_cycle) begin
      spend_burst(src, dst, 2 + $urandom_range(10));
      throttle(src, 16);
      if ($urandom_range(9) < 7) env.wait_cycles($urandom_range(30));
      else env.wait_cycles(240 + $urandom_range(320));
    end
  endtask

  // A 1-DW write, read and completion on TC5 from one port every gap to gap + 30 cycles, so that each
  // VC1 entry of its leaf goes unused for a release period and its next request falls at a
  // random phase of the release sweep
  task release_trickle(int src, int dst, int gap, longint stop_cycle);
    while (env.cycle < stop_cycle) begin
      bpsw_tlp tlp;
      tlp = write(src, dst, 1);
      tlp.tc = 3'd5;
      env.send(src, tlp);
      tlp = read(src, dst, 1);
      tlp.tc = 3'd5;
      env.send(src, tlp);
      tlp = completion_to(src, dst, 1, 3'd5);
      env.send(src, tlp);
      env.wait_cycles(gap + $urandom_range(30));
    end
  endtask

  // Bursts of mostly single-cell TC0 TLPs from every other port to one egress port, so that one
  // egress credit entry of a leaf is spent in consecutive cycles, in the cycles of a grant to it
  // and just before its balance is given back by an ask. One port of each leaf also sends TC5
  // TLPs at intervals a little over two release periods, so that requests meet the release of
  // their entry. The partner's P and Cpl windows of 8 headers and 64 data credits, returned 2
  // to 40 cycles after each TLP, keep staging and the lender's pool busy, so that cells come
  // back in the cycles of grants and an overspent balance overruns staging.
  task ecr_spend_race();
    int dst;
    int gap;
    longint stop_cycle;
    need_probe();
    dst = ppl + 1;

    // Take the trickle's gap from +trickle_gap, where 0 sends no trickle
    if (!$value$plusargs("trickle_gap=%d", gap)) gap = 500;
    for (int v = 0; v < NUM_VCS; v++) begin
      env.tx[dst].init_hdr[v][CLS_P] = 8;
      env.tx[dst].init_data[v][CLS_P] = 64;
      env.tx[dst].init_hdr[v][CLS_CPL] = 8;
      env.tx[dst].init_data[v][CLS_CPL] = 64;
      env.tx[dst].init_hdr[v][CLS_NP] = 4;
      env.tx[dst].init_data[v][CLS_NP] = 8;
    end
    start();
    env.enumerate(1, 1, 2, 1);
    return_jitter(dst);
    stop_cycle = env.cycle + 50000;
    $display("[%0d] bursts from every other port to port %0d until cycle %0d", env.cycle, dst,
             stop_cycle);
    for (int p = 0; p < num_ports; p++) begin
      if (p == dst) continue;
      fork
        automatic int src = p;
        spend_race_source(src, dst, stop_cycle);
      join_none
      if (gap > 0 && (p % ppl == ppl - 1 || (p == dst - 1 && dst % ppl == ppl - 1))) begin
        fork
          automatic int src = p;
          release_trickle(src, dst, gap, stop_cycle);
        join_none
      end
    end
    while (env.cycle < stop_cycle) begin
      env.wait_cycles(10000);
      $display("[%0d] %0d TLPs delivered at port %0d, %0d outstanding, %0d requests at a release",
               env.cycle, env.sb.delivered_port[dst], dst, env.sb.outstanding_at(dst),
               hazard_hits[HZ_RELEASE_AT_REQUEST]);
    end
    env.wait_cycles(600);
    env.drain(40000, "bursts to one egress");
    return_jitter_stop = 1;
    check_hazard(HZ_SPEND_BACK_TO_BACK, 300);
    check_hazard(HZ_SPEND_AT_GRANT, 250);
    check_hazard(HZ_GIVE_AFTER_SPEND, 50);
    if (gap > 0) check_hazard(HZ_RELEASE_AT_REQUEST, 5);
    check_hazard(HZ_RETURN_AT_GRANT, 300);
  endtask

  // Length of a sparse-load TLP: 1 to 4 DW, 9 to 24 DW or 64 to 128 DW
  function int sparse_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) return 1 + $urandom_range(3);
    if (pick < 90) return 9 + $urandom_range(15);
    return 64 + $urandom_range(64);
  endfunction

  // Bursts of 1 to 6 TC0 TLPs from one port every 40 to 160 cycles until a cycle: 60% writes,
  // 20% reads and 20% completions
  task sparse_burst_source(int src, int dst, longint stop_cycle);
    while (env.cycle < stop_cycle) begin
      int count;
      count = 1 + $urandom_range(5);
      for (int n = 0; n < count; n++) begin
        bpsw_tlp tlp;
        int pick;
        pick = $urandom_range(99);
        if (pick < 60) tlp = write(src, dst, sparse_length());
        else if (pick < 80) tlp = read(src, dst, sparse_length());
        else tlp = completion_to(src, dst, sparse_length());
        env.send(src, tlp);
      end
      env.wait_cycles(40 + $urandom_range(120));
    end
  endtask

  // TC0 bursts to port PPL + 1 from the first two ports of every leaf, beside a TC5 trickle of a
  // 1-DW write, read and completion every 500 to 530 cycles from ports 1, PPL, 2 * PPL and
  // 3 * PPL. The partner offers VC0 P and VC0 Cpl 8 headers and 64 data credits and returns
  // every TLP's credits 2 to 40 cycles after it. The scoreboard's progress count is the judge:
  // every write must leave within the posted bound while the VC1 classes hardly send.
  task ecr_trickle_race();
    int dst;
    int gap;
    int traffic_cycles;
    int sources[$];
    int trickle[$];
    longint vc1_bytes;
    longint stop_cycle;
    dst = ppl + 1;

    // Take the run length from +traffic_cycles and the trickle's gap from +trickle_gap (0: none)
    if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 14000;
    if (!$value$plusargs("trickle_gap=%d", gap)) gap = 500;
    for (int p = 0; p < num_ports; p++) if (p % ppl < 2 && p != dst) sources.push_back(p);
    trickle = '{1, ppl, 2 * ppl, 3 * ppl};
    env.tx[dst].init_hdr[0][CLS_P] = 8;
    env.tx[dst].init_data[0][CLS_P] = 64;
    env.tx[dst].init_hdr[0][CLS_CPL] = 8;
    env.tx[dst].init_data[0][CLS_CPL] = 64;
    start();
    env.enumerate(1, 1, 2, 1);
    return_jitter(dst);

    // Start the bursts and the trickle
    vc1_bytes = env.tx[dst].bytes_vc[1];
    stop_cycle = env.cycle + traffic_cycles;
    $display("[%0d] TC0 bursts from %0d ports to port %0d until cycle %0d, TC5 trickle every %0d to %0d cycles from ports %0d, %0d, %0d and %0d",
             env.cycle, sources.size(), dst, stop_cycle, gap, gap + 30, trickle[0], trickle[1],
             trickle[2], trickle[3]);
    foreach (sources[k]) begin
      fork
        automatic int src = sources[k];
        sparse_burst_source(src, dst, stop_cycle);
      join_none
    end
    if (gap > 0) begin
      foreach (trickle[k]) begin
        fork
          automatic int src = trickle[k];
          release_trickle(src, dst, gap, stop_cycle);
        join_none
      end
    end

    // Report progress until the traffic stops, then drain
    while (env.cycle < stop_cycle) begin
      env.wait_cycles(2000);
      $display("[%0d] %0d TLPs delivered at port %0d, %0d outstanding, longest progress count %0d (bound %0d)",
               env.cycle, env.sb.delivered_port[dst], dst, env.sb.outstanding_at(dst),
               env.sb.longest_progress_wait, env.sb.stall_bound);
    end
    env.wait_cycles(600);
    env.drain(40000, "bursts and trickle to one egress");
    return_jitter_stop = 1;

    // Check that the trickle arrived on VC1 and that no posted TLP outstayed the bound
    vc1_bytes = env.tx[dst].bytes_vc[1] - vc1_bytes;
    $display("[%0d] %0d TLPs delivered at port %0d, %0d bytes on VC1, longest progress count %0d (bound %0d)",
             env.cycle, env.sb.delivered_port[dst], dst, vc1_bytes, env.sb.longest_progress_wait,
             env.sb.stall_bound);
    if (gap > 0) env.check(vc1_bytes > 0, $sformatf("port %0d: no TC5 TLP delivered on VC1", dst));
    env.check(env.sb.longest_progress_wait <= env.sb.stall_bound, $sformatf(
              "a posted TLP counted %0d cycles with its egress port idle and holding P credits, bound %0d",
              env.sb.longest_progress_wait, env.sb.stall_bound));
  endtask

  // A random run of single-cell TLPs of one stream: plain, RO and IDO writes of two requesters,
  // reads, and completions of two transactions, some with RO, in byte count order
  task stream_run(int src, int dst, bit [2:0] tc, int count, int round);
    bit [15:0] requester[2];
    bit [7:0] txn_tag[2];
    int txn_left[2];
    requester[0] = env.requester(src);
    requester[1] = {env.sec_bus_of(src) + 8'd1, 8'h08};
    for (int k = 0; k < 2; k++) begin
      txn_tag[k] = 8'(4 * round + 2 * src + k);
      txn_left[k] = 4 * (8 + $urandom_range(24));
    end
    for (int n = 0; n < count; n++) begin
      bpsw_tlp tlp;
      int pick;
      pick = $urandom_range(99);
      if (pick < 25) tlp = write(src, dst, 1 + $urandom_range(3));
      else if (pick < 50) tlp = write(src, dst, 1 + $urandom_range(3), 1);
      else if (pick < 70) begin
        tlp = write(src, dst, 1 + $urandom_range(3), 0, 1);
        tlp.req_id = requester[$urandom_range(1)];
      end else if (pick < 80) tlp = read(src, dst, 1);
      else begin
        int k;
        int dw;
        k = $urandom_range(1);
        if (txn_left[k] == 0) k = 1 - k;
        if (txn_left[k] == 0) begin
          tlp = write(src, dst, 1);
        end else begin
          dw = 1 + $urandom_range(3);
          if (4 * dw > txn_left[k]) dw = txn_left[k] / 4;
          tlp = completion_to(src, dst, dw);
          tlp.tag = txn_tag[k];
          tlp.byte_count = 12'(txn_left[k]);
          tlp.ro = $urandom_range(1);
          txn_left[k] -= 4 * dw;
        end
      end
      tlp.tc = tc;
      env.send(src, tlp);
    end
  endtask

  // 512-byte writes from a port to the ports of a leaf other than one, until told to stop
  task plane_load(int src, int dst_leaf, int avoid);
    while (!stop_load) begin
      int dst;
      do dst = dst_leaf * ppl + $urandom_range(ppl - 1);
      while (dst == avoid && ppl > 1);
      if (dst != avoid && dst != src) env.send(src, write(src, dst, 128));
      throttle(src, 4);
      env.wait_cycles($urandom_range(8));
    end
  endtask

  // Two streams to one egress port send runs of single-cell TLPs of every path rule at line
  // rate, while the rest of their leaves load the planes toward the egress leaf unevenly, so
  // that decisions of one stream in consecutive cycles take different planes and each must see
  // the one before it
  task ord_stream_planes();
    int dst;
    int sources[2];
    int loaders[$];
    need_probe();
    dst = 2 * ppl + 1;
    sources = '{1, 3 * ppl + 1};
    start();
    env.enumerate(1, 1, 2, 1);
    stop_load = 0;
    foreach (sources[k]) begin
      int base;
      base = leaf_of(sources[k]) * ppl;
      for (int q = base; q < base + ppl; q++) if (q != sources[k]) loaders.push_back(q);
    end
    foreach (loaders[k]) begin
      fork
        automatic int src = loaders[k];
        plane_load(src, leaf_of(dst), dst);
      join_none
    end
    $display("[%0d] streams from ports %0d and %0d to port %0d, planes loaded from %0d ports",
             env.cycle, sources[0], sources[1], dst, loaders.size());
    for (int round = 0; round < 64; round++) begin
      foreach (sources[k]) stream_run(sources[k], dst, round % 4 == 3 ? 3'd5 : 3'd0,
                                      24 + $urandom_range(16), round);
      foreach (sources[k]) throttle(sources[k], 12);
      if (round % 8 == 7)
        $display("[%0d] round %0d: %0d pairs checked, %0d consecutive decisions of one stream, %0d on another plane",
                 env.cycle, round + 1, env.sb.ordering_checks, hazard_hits[HZ_STREAM_BACK_TO_BACK],
                 hazard_hits[HZ_STREAM_PLANE_SWITCH]);
    end
    stop_load = 1;
    env.drain(60000, "single-cell streams across planes");
    $display("[%0d] passes examined %0d", env.cycle, env.sb.ordering_checks);
    check_hazard(HZ_STREAM_BACK_TO_BACK, 600);
    check_hazard(HZ_STREAM_PLANE_SWITCH, 120);
  endtask

  // A port sends single-cell writes, and a few 1-DW reads, at line rate in turn to egress
  // ports on every leaf, while two other ports send 512-byte writes to each of those egress
  // ports. Start cells then wait for held lanes and are refused, so the read port's queue of
  // granted packets fills while the buffer answers its reads.
  task rdp_queue_full();
    int src;
    int targets[$];
    need_probe();
    src = 1;
    targets = '{0, ppl + 1, 2 * ppl, 3 * ppl + 1};
    start();
    env.enumerate(1, 1, 2, 0);
    stop_load = 0;
    foreach (targets[k]) begin
      for (int n = 0; n < 3; n++) begin
        int other;
        do other = $urandom_range(num_ports - 1);
        while (other == src || other == targets[k] || leaf_of(other) == leaf_of(targets[k]));
        fork
          automatic int from = other;
          automatic int to = targets[k];
          while (!stop_load) begin
            env.send(from, write(from, to, 128));
            throttle(from, 4);
          end
        join_none
      end
    end
    $display("[%0d] port %0d sends single-cell writes to ports %0d, %0d, %0d and %0d", env.cycle,
             src, targets[0], targets[1], targets[2], targets[3]);
    for (int n = 0; n < 6000; n++) begin
      int dst;
      dst = targets[n % targets.size()];
      if ($urandom_range(19) == 0) env.send(src, read(src, dst, 1));
      else env.send(src, write(src, dst, 1 + $urandom_range(3)));
      throttle(src, 24);
      if (n % 1000 == 999)
        $display("[%0d] %0d writes queued, %0d reads while a read-port queue was full, %0d refusals",
                 env.cycle, n + 1, hazard_hits[HZ_READ_AT_FULL], hazard_hits[HZ_REFUSE_AT_FULL]);
    end
    stop_load = 1;
    env.drain(60000, "single-cell writes behind held lanes");
    check_hazard(HZ_READ_AT_FULL, 600);
  endtask

  // Every other port sends mixed TLPs of both VCs to one egress port at once, in rounds, while
  // its partner offers small windows in every class (P and Cpl 4 headers and 64 data credits,
  // NP 2 and 8) and returns each TLP's credits 2 to 40 cycles after it. Partway through, the
  // partner also holds VC0 Cpl and then VC1 NP for a while.
  task ecr_converge_small_window();
    int dst;
    int sent;
    need_probe();
    dst = num_ports - 1;
    for (int v = 0; v < NUM_VCS; v++) begin
      env.tx[dst].init_hdr[v][CLS_P] = 4;
      env.tx[dst].init_data[v][CLS_P] = 64;
      env.tx[dst].init_hdr[v][CLS_CPL] = 4;
      env.tx[dst].init_data[v][CLS_CPL] = 64;
      env.tx[dst].init_hdr[v][CLS_NP] = 2;
      env.tx[dst].init_data[v][CLS_NP] = 8;
    end
    start();
    env.enumerate(1, 1, 2, 1);
    return_jitter(dst);
    sent = 0;
    for (int round = 0; round < 24; round++) begin
      for (int p = 0; p < num_ports; p++) begin
        if (p == dst) continue;
        for (int n = 0; n < 8; n++) begin
          bpsw_tlp tlp;
          int pick;
          pick = $urandom_range(99);
          if (pick < 25) tlp = write(p, dst, 1 + $urandom_range(3), $urandom_range(3) == 0);
          else if (pick < 50) tlp = write(p, dst, 64 + $urandom_range(64));
          else if (pick < 65) tlp = read(p, dst, 1 + $urandom_range(15));
          else if (pick < 80) tlp = completion_to(p, dst, 1 + $urandom_range(7));
          else tlp = completion_to(p, dst, 64 + $urandom_range(64));
          tlp.tc = $urandom_range(1) ? 3'd5 : 3'd0;
          env.send(p, tlp);
          sent++;
        end
      end
      if (round % 8 == 4) begin
        $display("[%0d] partner of port %0d holds VC0 Cpl credits for 600 cycles", env.cycle, dst);
        env.tx[dst].set_mode(0, CLS_CPL, PC_HOLD);
        env.wait_cycles(600);
        env.tx[dst].set_mode(0, CLS_CPL, PC_FINITE);
      end else if (round % 8 == 0) begin
        $display("[%0d] partner of port %0d holds VC1 NP credits for 1,000 cycles", env.cycle, dst);
        env.tx[dst].set_mode(1, CLS_NP, PC_HOLD);
        env.wait_cycles(1000);
        env.tx[dst].set_mode(1, CLS_NP, PC_FINITE);
      end else begin
        env.wait_cycles(400);
      end
      $display("[%0d] round %0d: %0d TLPs sent to port %0d, %0d delivered there, %0d outstanding",
               env.cycle, round + 1, sent, dst, env.sb.delivered_port[dst],
               env.sb.outstanding_at(dst));
    end
    env.drain(80000, "converging TLPs with small partner windows");
    return_jitter_stop = 1;
    check_hazard(HZ_POOL_CONTENDED, 1000);
  endtask
endclass
