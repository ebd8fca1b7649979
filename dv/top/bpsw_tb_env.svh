// Test environment

class bpsw_env;
  virtual bpsw_dll_if vif;
  int num_ports;
  int ports_per_leaf;
  bpsw_model model;
  bpsw_scoreboard sb;
  bpsw_rx_bfm rx[];
  bpsw_tx_bfm tx[];
  bpsw_completer completer[];

  longint cycle;
  bit rst_n;
  bit link[];
  int link_age[];
  bit optional_ingress[];
  bit busy_tag[bit [25:0]];
  bit [31:0] host_data[bit [25:0]];
  bit [2:0] host_status[bit [25:0]];
  bpsw_expect by_serial[int][$];
  int next_tag[bit [15:0]];
  int next_tag10[bit [15:0]];
  string test_name;
  bit drive_in_reset;
  bit credit_checks = 1;
  bit trace;

  // Egress port that each TLP left by, kept while record_egress is set
  bit record_egress;
  int egress_of_serial[int];

  // Configuration before and after a routing write, while that write is in flight
  bit track_next_write;
  int tracked_serial = -1;
  bpsw_model before_write;
  bpsw_model write_in_flight;
  int either_count;

  // Cover state: headers of TLPs that may leave nullified, streams seen, last TLP out per port
  int nullify_cause[bit [127:0]];
  bit aborted_serial[int];
  bit stream_used[int];

  // Downstream ports that were down or contained when a broadcast entered, by serial
  bit bcast_blocked[int][int];

  // Last change of each port's i_link_up, and the TLPs of the last six cycles, whose header
  // lookup may still fall within four cycles of a change that has not reached the ports yet
  longint link_drive_cycle[];
  bpsw_tlp recent_tlps[$];
  int recent_ports[$];
  longint recent_cycles[$];

  // UR completions of an old link, by requester port, and how many the last link-down dropped
  bpsw_expect old_link_urs[][$];
  int urs_dropped;

  // Entered and delivered TLPs, kept while record_traffic is set
  bit record_traffic;
  bpsw_tlp ingress_record[$];
  bpsw_tlp egress_record[][$];
  bpsw_expect last_out[];
  longint last_eop[];

  // Latency probe: serial of the TLP whose delivery is timed
  int probe_serial = -1;
  longint probe_latency = -1;

  function new(virtual bpsw_dll_if vif, int ports_per_leaf);
    this.vif = vif;
    this.ports_per_leaf = ports_per_leaf;
    num_ports = 4 * ports_per_leaf;
    model = new(num_ports);
    sb = new(num_ports, model);
    rx = new[num_ports];
    tx = new[num_ports];
    completer = new[num_ports];
    link = new[num_ports];
    link_age = new[num_ports];
    link_drive_cycle = new[num_ports];
    optional_ingress = new[num_ports];
    last_out = new[num_ports];
    last_eop = new[num_ports];
    egress_record = new[num_ports];
    old_link_urs = new[num_ports];
    foreach (rx[p]) begin
      rx[p] = new(p, this, vif);
      tx[p] = new(p, this, vif);
      completer[p] = new(p, this);
      link[p] = 1;
      model.port[p].link_up = 1;
      link_drive_cycle[p] = -100;
    end
    rst_n = 0;
    trace = $test$plusargs("trace");
  endfunction

  function void fail(string what);
    sb.fail(what);
  endfunction

  function void pass();
    sb.pass();
  endfunction

  // End the test at once when nothing further can run
  function void give_up(string what);
    fail(what);
    dump_pending(4);
    $display("%s stopped at cycle %0d", test_name, cycle);
    $finish;
  endfunction

  function void check(bit condition, string what);
    if (condition) sb.pass();
    else sb.fail(what);
  endfunction

  // Cycle loop: drive at the falling edge, sample just after
  task run();
    int reset_age;
    bit np_stalled;
    bit pc_stalled;
    forever begin
      @(negedge vif.clk);
      cycle++;
      sb.now = cycle;
      vif.rst_n = rst_n;
      reset_age = rst_n ? 0 : reset_age + 1;
      for (int p = 0; p < num_ports; p++)
        if (vif.link_up[p] !== link[p]) link_changed(p);
      for (int p = 0; p < num_ports; p++) begin
        vif.link_up[p] = link[p];
        link_age[p] = link[p] ? 0 : link_age[p] + 1;
        tx[p].drive(cycle, !rst_n);
        completer[p].step(cycle);
        rx[p].drive(cycle, (rst_n || drive_in_reset) && link[p]);
      end
      #0.1;
      for (int p = 0; p < num_ports; p++) begin
        rx[p].sample(cycle, rst_n && link[p] && link_age[p] == 0 && credit_checks);
        tx[p].sample(cycle, reset_age > 1);
      end
      if (cycle % 16 == 0) sb.credit_waits(tx, np_stalled, pc_stalled);
      if (rst_n && np_stalled && !pc_stalled) advance_stall_clocks();
      if (rst_n) progress_tick();
      if (rst_n && cycle % 16 == 0) sb.progress_waits();
      if (cycle % 64 == 0) sb.check_bound();
    end
  endtask

  // Count a cycle of the stall bound at every idle egress with partner credits
  function void advance_stall_clocks();
    for (int e = 0; e < num_ports; e++) begin
      if (!link[e] || link_age[e] != 0 || !tx[e].idle()) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (tx[e].has_credit(v, CLS_P)) sb.stall_clock[e][v][CLS_P]++;
        if (tx[e].has_credit(v, CLS_CPL)) sb.stall_clock[e][v][CLS_CPL]++;
      end
    end
  endfunction

  // Take this cycle of the progress count: egress links up and idle, with partner P credits
  bit idle_credit[][NUM_VCS];

  function void progress_tick();
    if (idle_credit.size() != num_ports) idle_credit = new[num_ports];
    for (int e = 0; e < num_ports; e++) begin
      bit idle;
      idle = link[e] && link_age[e] == 0 && tx[e].idle();
      for (int v = 0; v < NUM_VCS; v++) idle_credit[e][v] = idle && tx[e].has_credit(v, CLS_P);
    end
    sb.count_idle(idle_credit);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // Queue a TLP at a port
  function void send(int port, bpsw_tlp tlp);
    int v;
    tlp.serial = sb.serial_next++;
    tlp.src_port = port;
    v = model.vc_of(port, tlp.tc);
    rx[port].queue[v][tlp.cls()].push_back(tlp);
  endfunction

  // Predict the outcome of a TLP as its first beat enters
  function void on_ingress(int port, bpsw_tlp tlp);
    bpsw_expect items[$];
    bpsw_expect other_items[$];
    bit relaxed;
    if (trace) $display("[%0d] in  port %0d: %s", cycle, port, tlp.describe());
    if (record_traffic) ingress_record.push_back(tlp);
    if (model.malformed(tlp, port)) begin
      if (tlp.body_dw >= 0 && tlp.body_dw != tlp.payload_dw_field())
        nullify_cause[header_bits(tlp)] = CV_NULLIFY_LENGTH;
      release_tag(tlp);
      if (tlp.no_class() && port != 0 && rst_n) contain_fatal(port);
      return;
    end
    if (!rst_n) return;

    // A contained port discards what it receives, and the order is free around the change
    if (model.port[port].contained && !optional_ingress[port]) begin
      release_tag(tlp);
      return;
    end
    // Open the window of a tracked write at its first beat, with the model on both sides of it
    if (track_next_write && port == 0 && tlp.kind inside {TK_CFGWR0, TK_CFGWR1}) begin
      track_next_write = 0;
      tracked_serial = tlp.serial;
      before_write = model.clone();
      predict(model, tlp, port, items, 1);
      write_in_flight = model.clone();
    end else begin
      predict(model, tlp, port, items, 1);
    end

    // A routing write in flight: either value may route the TLP
    if (write_in_flight != null && !tlp.is_cfg() &&
        !(tlp.is_msg() && tlp.msg_route inside {MRT_LOCAL, MRT_GATHER})) begin
      items = {};
      predict(before_write, tlp, port, items, 0);
      predict(write_in_flight, tlp, port, other_items, 0);
      if (!same_prediction(items, other_items)) begin
        if (items.size() == 0 || other_items.size() == 0) begin
          foreach (items[i]) items[i].optional = 1;
          foreach (other_items[i]) other_items[i].optional = 1;
          relaxed = 1;
        end else begin
          int group;
          group = sb.group_next++;
          foreach (items[i]) begin
            items[i].group = group;
            items[i].side = 0;
          end
          foreach (other_items[i]) begin
            other_items[i].group = group;
            other_items[i].side = 1;
          end
        end
        foreach (other_items[i]) items.push_back(other_items[i]);
        either_count++;
      end
    end
    // Route under both states of an egress link that changed near the lookup
    for (int p = 0; p < num_ports; p++) begin
      bpsw_expect alt[$];
      if (cycle - link_drive_cycle[p] > 2 || !link_matters(tlp, port, p)) continue;
      flipped_prediction(tlp, port, p, alt);
      if (same_prediction(items, alt)) continue;
      either_link(items, alt, tlp, p);
      foreach (alt[i]) items.push_back(alt[i]);
    end
    forget_recent();
    recent_tlps.push_back(tlp);
    recent_ports.push_back(port);
    recent_cycles.push_back(cycle);

    foreach (items[i]) begin
      if (!relaxed && !optional_ingress[port] && !items[i].optional) mark_cover(items[i]);
      sb.pending[items[i].egress].push_back(items[i]);
      by_serial[tlp.serial].push_back(items[i]);
    end
    if (items.size() == 0 && tlp.cls() == CLS_NP) release_tag(tlp);
    if (optional_ingress[port] || relaxed) relax_serial(tlp.serial);
  endfunction

  // A port's i_link_up changes in this cycle. A TLP whose first beat entered up to six cycles
  // ago is looked up within four cycles of the change, so the other link state may route it too.
  function void link_changed(int port);
    link_drive_cycle[port] = cycle;
    forget_recent();
    if (!rst_n) return;
    foreach (recent_tlps[i]) begin
      bpsw_tlp tlp;
      bpsw_expect now_items[$];
      bpsw_expect old_items[$];
      bpsw_expect orig[$];
      tlp = recent_tlps[i];
      if (!link_matters(tlp, recent_ports[i], port)) continue;
      predict(model, tlp, recent_ports[i], now_items, 0);
      flipped_prediction(tlp, recent_ports[i], port, old_items);
      if (same_prediction(now_items, old_items)) continue;
      if (by_serial.exists(tlp.serial)) orig = by_serial[tlp.serial];
      either_link(orig, now_items, tlp, port);
      foreach (now_items[j]) begin
        sb.pending[now_items[j].egress].push_back(now_items[j]);
        by_serial[tlp.serial].push_back(now_items[j]);
      end
    end
  endfunction

  function void forget_recent();
    while (recent_cycles.size() != 0 && cycle - recent_cycles[0] > 6) begin
      void'(recent_tlps.pop_front());
      void'(recent_ports.pop_front());
      void'(recent_cycles.pop_front());
    end
  endfunction

  // Tell whether one port's link state changes the route of a TLP. Broadcasts are left to
  // reopen_broadcasts. The check makes no object, because each new TLP object draws on the
  // random sequence of the test, which must not change where the link state does not matter.
  function bit link_matters(bpsw_tlp tlp, int ingress, int port);
    outcome_e outcome;
    outcome_e flipped;
    int egress;
    int flipped_egress;
    bit to_type0;
    if (tlp.is_msg() && tlp.msg_route == MRT_BCAST) return 0;
    outcome = model.route(tlp, ingress, egress, to_type0);
    model.port[port].link_up = !model.port[port].link_up;
    flipped = model.route(tlp, ingress, flipped_egress, to_type0);
    model.port[port].link_up = !model.port[port].link_up;
    return outcome != flipped || egress != flipped_egress;
  endfunction

  // Predict with one port's link in the other state
  function void flipped_prediction(bpsw_tlp tlp, int ingress, int port, ref bpsw_expect items[$]);
    model.port[port].link_up = !model.port[port].link_up;
    predict(model, tlp, ingress, items, 0);
    model.port[port].link_up = !model.port[port].link_up;
  endfunction

  // Take two predictions of one TLP as alternatives. A forward to a port that is down now is
  // free and its NP may be answered by that port. Two sides that each must arrive form a group,
  // and otherwise every outcome is free.
  function void either_link(ref bpsw_expect orig[$], ref bpsw_expect alt[$], input bpsw_tlp tlp,
                           input int port);
    bit must_orig;
    bit must_alt;
    int group;
    bpsw_expect urs[$];
    must_orig = orig.size() != 0;
    must_alt = alt.size() != 0;
    foreach (alt[i]) begin
      if (alt[i].ingress >= 0 && model.port[alt[i].egress].blocked()) begin
        bpsw_expect ur;
        alt[i].optional = 1;
        ur = blocked_ur(alt[i], alt[i].egress);
        if (ur != null) urs.push_back(ur);
      end
    end
    foreach (urs[i]) alt.push_back(urs[i]);
    foreach (orig[i]) if (orig[i].optional || orig[i].group != 0) must_orig = 0;
    foreach (alt[i]) if (alt[i].optional) must_alt = 0;
    if (must_orig && must_alt) begin
      group = sb.group_next++;
      foreach (orig[i]) begin
        orig[i].group = group;
        orig[i].side = 0;
      end
      foreach (alt[i]) begin
        alt[i].group = group;
        alt[i].side = 1;
      end
    end else begin
      foreach (orig[i]) orig[i].optional = 1;
      foreach (alt[i]) alt[i].optional = 1;
    end
    if (trace)
      $display("[%0d] port %0d link changed near the lookup of #%0d, either state may route it",
               cycle, port, tlp.serial);
  endfunction

  // Expected deliveries of one TLP under one configuration
  function void predict(bpsw_model m, bpsw_tlp tlp, int port, ref bpsw_expect items[$],
                        input bit main);
    outcome_e outcome;
    int egress;
    bit to_type0;
    bpsw_expect item;
    outcome = m.route(tlp, port, egress, to_type0);
    if (optional_ingress[port]) begin
      bit contained;
      contained = m.port[port].contained;
      m.port[port].contained = 0;
      outcome = m.route(tlp, port, egress, to_type0);
      m.port[port].contained = contained;
    end

    // The egress drops a payload above its own Max Payload Size
    if (outcome == OUT_FWD && tlp.has_data() &&
        4 * tlp.length_dw() > m.port[egress].mps_bytes())
      outcome = OUT_DROP;
    case (outcome)
      OUT_FWD: begin
        bpsw_tlp copy;
        copy = tlp.copy();
        if (to_type0) copy.kind = tlp.kind == TK_CFGRD1 ? TK_CFGRD0 : TK_CFGWR0;
        item = sb.make_expect(copy, egress, port, tlp.serial);
        item.cpl_io_cfg = tlp.io_cfg_cpl;
        items.push_back(item);
      end
      OUT_BCAST: begin
        for (int p = 1; p < num_ports; p++) begin
          if (m.port[p].blocked()) begin
            if (main) bcast_blocked[tlp.serial][p] = 1;
            continue;
          end
          items.push_back(sb.make_expect(tlp.copy(), p, port, tlp.serial));
        end
      end
      OUT_LOCAL_CFG: begin
        bpsw_tlp cpl;
        bit [31:0] mask;
        bit contained_before;
        if (!main) return;
        contained_before = m.port[egress].contained;
        cpl = m.local_cfg(tlp, egress, mask);
        item = sb.make_expect(cpl, 0, -1, tlp.serial);
        item.data_mask = mask;
        item.cfg_cpl = 1;
        items.push_back(item);

        if (contained_before != m.port[egress].contained) reopen_broadcasts(egress);

        // Containment lets the port's INTx wires fall, as a link-down does
        if (!contained_before && m.port[egress].contained) begin
          int codes[$];
          m.intx_link_down(egress, codes);
          foreach (codes[i])
            items.push_back(sb.make_expect(m.upstream_message(8'(codes[i]), MRT_LOCAL), 0, -1,
                                           tlp.serial));
        end
      end
      OUT_UR: begin
        if (tlp.cls() == CLS_NP) begin
          item = sb.make_expect(m.ur_completion(tlp, port), port, -1, tlp.serial);
          item.cfg_cpl = port == 0 && tlp.is_cfg();
          item.req_port = port;
          item.req_downs = m.port[port].link_downs;
          items.push_back(item);
        end
      end
      OUT_INTX: begin
        int code;
        if (!main) return;
        code = m.intx_update(port, tlp.msg_code);
        if (code >= 0)
          items.push_back(sb.make_expect(m.upstream_message(8'(code), MRT_LOCAL), 0, -1,
                                         tlp.serial));
      end
      OUT_GATHER: begin
        if (!main) return;
        if (m.gather_update(port))
          items.push_back(sb.make_expect(m.upstream_message(MSG_PME_TO_ACK, MRT_GATHER), 0, -1,
                                         tlp.serial));
      end
      default: ;
    endcase
  endfunction

  // First 128 bits of a TLP as sent, which identify it at a nullified end beat
  static function bit [127:0] header_bits(bpsw_tlp tlp);
    beat_t beats[$];
    int last;
    tlp.to_beats(beats, last);
    return beats[0][127:0];
  endfunction

  function bit p_ahead(bpsw_expect item);
    foreach (sb.pending[item.egress][i]) begin
      bpsw_expect other;
      other = sb.pending[item.egress][i];
      if (other.ingress == item.ingress && other.tlp.tc == item.tlp.tc && !other.optional &&
          other.tlp.cls() == CLS_P && other.serial != item.serial)
        return 1;
    end
    return 0;
  endfunction

  // Note the path rule, rebind occasion and flow entry that a TLP meets as it enters
  function void mark_cover(bpsw_expect item);
    bpsw_tlp tlp;
    bit remote;
    bit behind;
    bit pass_p;
    int stream;
    tlp = item.tlp;
    if (item.ingress < 0 || item.group != 0) return;
    remote = item.ingress / ports_per_leaf != item.egress / ports_per_leaf;
    behind = p_ahead(item);
    pass_p = item.ro_honored && (tlp.is_cpl() || (tlp.cls() == CLS_NP && tlp.has_data()));
    if (behind) begin
      if (!remote) item.path = tlp.cls() != CLS_P && !pass_p ? CV_PATH_LOCAL : -1;
      else if (tlp.cls() != CLS_P) item.path = pass_p ? CV_PATH_PASS_P : CV_PATH_WAIT;
      else if (item.ro_honored) item.path = CV_PATH_RO_P;
      else if (item.ido_honored) item.path = CV_PATH_IDO_P;
      else item.path = CV_PATH_PLAIN_P;
    end

    // A plain remote P that finds its stream empty after earlier traffic may rebind
    stream = (item.ingress * MAX_PORTS + item.egress) * 8 + int'(tlp.tc);
    if (remote && tlp.cls() == CLS_P && !item.ro_honored && !item.ido_honored) begin
      item.rebind_occasion = stream_used.exists(stream) && !behind;
      stream_used[stream] = 1;
    end

    // Two flows of one leaf on one flow-table entry, checked until first seen
    if (remote && tlp.is_cpl() && cover_hits[CV_FLOW_COLLISION] == 0)
      item.flow_collision = shares_flow_entry(item);
  endfunction

  function bit [FLOW_IDX_W-1:0] flow_of(bpsw_expect item);
    return flow_hash(PORT_W'(item.ingress), PORT_W'(item.egress),
                     1'(model.vc_of(item.egress, item.tlp.tc)), item.tlp.req_id, item.tlp.tag);
  endfunction

  function bit shares_flow_entry(bpsw_expect item);
    bit [FLOW_IDX_W-1:0] flow;
    flow = flow_of(item);
    for (int e = 0; e < num_ports; e++) begin
      foreach (sb.pending[e][i]) begin
        bpsw_expect other;
        other = sb.pending[e][i];
        if (other.optional || !other.tlp.is_cpl() || other.ingress < 0) continue;
        if (other.ingress / ports_per_leaf != item.ingress / ports_per_leaf) continue;
        if (other.ingress / ports_per_leaf == e / ports_per_leaf) continue;
        if (other.ingress == item.ingress && e == item.egress &&
            txn_key(other.tlp) == txn_key(item.tlp))
          continue;
        if (flow_of(other) == flow) return 1;
      end
    end
    return 0;
  endfunction

  // Count the cover points of a TLP that left as predicted
  function void cover_delivery(int port, bpsw_expect item, bpsw_tlp tlp, int beats);
    if (item.path >= 0) cover_hit(cover_point_e'(item.path));
    if (item.rebind_occasion) cover_hit(CV_REBIND_IDLE_STREAM);
    if (item.flow_collision) cover_hit(CV_FLOW_COLLISION);
    if (item.tlp.from_switch) begin
      if (item.cfg_cpl && tlp.status != CPL_SC) cover_hit(CV_GEN_CFG_UR);
      else if (item.cfg_cpl) cover_hit(tlp.kind == TK_CPLD ? CV_GEN_CFG_READ : CV_GEN_CFG_WRITE);
      else if (tlp.is_cpl()) cover_hit(CV_GEN_UR);
      else if (tlp.kind == TK_MWR) cover_hit(CV_GEN_MSI);
      else if (tlp.msg_code == MSG_PME_TO_ACK) cover_hit(CV_GEN_PME_TO_ACK);
      else if (tlp.msg_code[7:2] == 6'b001000) cover_hit(CV_GEN_ASSERT_INTX);
      else if (tlp.msg_code[7:2] == 6'b001001) cover_hit(CV_GEN_DEASSERT_INTX);
    end

    // Two multi-beat TLPs of one class from different ports, the second right behind the first
    if (last_out[port] != null && beats > 1 && item.ingress >= 0 &&
        last_out[port].ingress >= 0 && last_out[port].ingress != item.ingress &&
        last_out[port].tlp.cls() == tlp.cls() && last_out[port].tlp.payload_dw() > 4 &&
        model.vc_of(port, last_out[port].tlp.tc) == model.vc_of(port, tlp.tc) &&
        tlp.out_cycle == last_eop[port] + 1)
      cover_hit(cover_point_e'(CV_BACK_TO_BACK_P + tlp.cls()));
    last_out[port] = item;
    last_eop[port] = cycle;
  endfunction

  function bit same_prediction(bpsw_expect a[$], bpsw_expect b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i].egress != b[i].egress || !a[i].tlp.same(b[i].tlp)) return 0;
    return 1;
  endfunction

  // A reserved Fmt and Type contains its port, and its credits come back with the link
  function void contain_fatal(int port);
    $display("[%0d] port %0d received a reserved Fmt/Type and is expected to be contained",
             cycle, port);
    relax_ingress(port);
    block_port(port);
    if (!model.port[port].contained) reopen_broadcasts(port);
    if (!model.port[port].contained && port != 0) begin
      int codes[$];
      model.intx_link_down(port, codes);
      foreach (codes[i])
        void'(sb.expect_at(model.upstream_message(8'(codes[i]), MRT_LOCAL), 0, -1, 0));
    end
    model.port[port].contained = 1;
  endfunction

  // Handle a TLP delivered by the switch
  function void on_egress(int port, bpsw_tlp tlp, int beats);
    bpsw_expect item;
    if (trace) $display("[%0d] out port %0d: %s", cycle, port, tlp.describe());
    if (record_traffic) egress_record[port].push_back(tlp);
    item = sb.deliver(port, tlp);
    if (item != null) cover_delivery(port, item, tlp, beats);
    if (item != null && record_egress) egress_of_serial[item.serial] = port;

    // Close the window when the completion of the tracked write leaves
    if (item != null && item.serial == tracked_serial && item.cfg_cpl) begin
      tracked_serial = -1;
      before_write = null;
      write_in_flight = null;
    end
    if (item != null && by_serial.exists(item.serial)) begin
      foreach (by_serial[item.serial][i]) begin
        if (by_serial[item.serial][i] == item) begin
          by_serial[item.serial].delete(i);
          break;
        end
      end
      if (by_serial[item.serial].size() == 0) begin
        by_serial.delete(item.serial);
        bcast_blocked.delete(item.serial);
      end
    end
    if (item != null && item.serial == probe_serial) probe_latency = tlp.out_cycle - item.in_cycle;
    if (tlp.cls() == CLS_NP && item != null) completer[port].accept(tlp, cycle);
    if (tlp.is_cpl()) begin
      bit [25:0] key;
      key = txn_key(tlp);
      if (port == 0 && tlp.req_id[15:8] == 0) begin
        host_status[key] = tlp.status;
        if (tlp.kind == TK_CPLD && tlp.payload.size() >= 4)
          host_data[key] = {tlp.payload[3], tlp.payload[2], tlp.payload[1], tlp.payload[0]};
        else host_data[key] = 32'h0;
      end
      if (tlp.kind == TK_CPL || int'(tlp.byte_count == 0 ? 4096 : tlp.byte_count) <=
          4 * tlp.payload_dw() - int'(tlp.lower_addr[1:0]))
        busy_tag.delete(key);
    end
  endfunction

  // Name the cause of a nullified TLP from its header
  function void on_nullified(int port, bit [127:0] header);
    sb.nullified++;
    if (nullify_cause.exists(header)) begin
      cover_hit(cover_point_e'(nullify_cause[header]));
      return;
    end
    foreach (sb.pending[port][i]) begin
      bpsw_expect item;
      item = sb.pending[port][i];
      if (item.ingress < 0 || header_bits(item.tlp) != header) continue;
      if (aborted_serial.exists(item.serial)) cover_hit(CV_NULLIFY_LINK_DOWN);
      else if (model.port[item.ingress].contained || optional_ingress[item.ingress])
        cover_hit(CV_NULLIFY_CONTAIN);
      return;
    end
  endfunction

  // Tags: a transaction is keyed by its requester ID and the whole 10-bit tag
  function bit [25:0] txn_key(bpsw_tlp tlp);
    return {tlp.req_id, tlp.tag_hi, tlp.tag};
  endfunction

  function bit [7:0] take_tag(bit [15:0] req_id);
    int tries;
    bit [7:0] tag;
    if (!next_tag.exists(req_id)) next_tag[req_id] = 0;
    for (tries = 0; tries < 256; tries++) begin
      tag = 8'(next_tag[req_id]);
      next_tag[req_id] = (next_tag[req_id] + 1) % 256;
      if (!busy_tag.exists({req_id, 2'b00, tag})) break;
    end
    busy_tag[{req_id, 2'b00, tag}] = 1;
    return tag;
  endfunction

  // Give a request a free 10-bit tag. Step the upper two bits fastest, so that
  // requests in a row carry tags that differ only in bits 9 and 8.
  function void take_tag10(bpsw_tlp tlp);
    int count;
    if (!next_tag10.exists(tlp.req_id)) next_tag10[tlp.req_id] = $urandom_range(1023);
    for (int tries = 0; tries < 1024; tries++) begin
      count = next_tag10[tlp.req_id];
      next_tag10[tlp.req_id] = (count + 1) % 1024;
      tlp.tag_hi = 2'(count);
      tlp.tag = 8'(count >> 2);
      if (!busy_tag.exists(txn_key(tlp))) break;
    end
    busy_tag[txn_key(tlp)] = 1;
  endfunction

  function bit tag_busy(bit [15:0] req_id, bit [7:0] tag, bit [1:0] tag_hi = 2'b00);
    return busy_tag.exists({req_id, tag_hi, tag});
  endfunction

  function void release_tag(bpsw_tlp tlp);
    if (tlp.cls() == CLS_NP) busy_tag.delete(txn_key(tlp));
  endfunction

  // Make every prediction for TLPs from a port optional
  function void relax_ingress(int port);
    for (int e = 0; e < num_ports; e++)
      foreach (sb.pending[e][i]) if (sb.pending[e][i].ingress == port) sb.pending[e][i].optional = 1;
  endfunction

  // Make every prediction for a TLP optional
  function void relax_serial(int serial);
    if (!by_serial.exists(serial)) return;
    foreach (by_serial[serial][i]) by_serial[serial][i].optional = 1;
  endfunction

  // Note what reset meets before the testbench forgets it
  function void note_reset();
    if (sb.outstanding() != 0) cover_hit(CV_RESET_TLPS_INSIDE);
    foreach (rx[p]) if (rx[p].current != null && rst_n) cover_hit(CV_RESET_OPEN_TLP);
  endfunction

  // Reset
  task apply_reset(int cycles);
    note_reset();
    rst_n = 0;
    for (int p = 0; p < num_ports; p++) begin
      rx[p].flush();
      rx[p].restart();
      tx[p].restart();
      completer[p].jobs = {};
      sb.relax_port(p);
    end
    wait_cycles(cycles);
    model.reset();
    busy_tag.delete();
    for (int p = 0; p < num_ports; p++) rx[p].restart_counters();
    rst_n = 1;
  endtask

  // Outstanding credits of every enabled class lie between minimum and ceiling once drained
  task check_credits_restored();
    wait_cycles(64);
    for (int p = 0; p < num_ports; p++) begin
      if (!link[p]) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (v == 1 && !model.port[p].vc1_enabled()) continue;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int hdr;
          int data;
          hdr = (int'(vif.fc_hdr[p][v][c]) - rx[p].consumed_hdr[v][c] + 256) % 256;
          data = (int'(vif.fc_data[p][v][c]) - rx[p].consumed_data[v][c] + 4096) % 4096;
          check(hdr >= minimum_hdr(c) && data >= minimum_data(c) && hdr <= ceiling_hdr(c) &&
                data <= ceiling_data(c), $sformatf(
                "port %0d vc%0d class %0d: %0d/%0d credits outstanding after drain, outside %0d/%0d to %0d/%0d",
                p, v, c, hdr, data, minimum_hdr(c), minimum_data(c), ceiling_hdr(c),
                ceiling_data(c)));
        end
      end
    end
  endtask

  // Advertisement bounds per class of the Interface document
  static function int minimum_hdr(int c);
    return 1;
  endfunction

  static function int minimum_data(int c);
    return c == CLS_NP ? 2 : 32;
  endfunction

  // A VC's NP class may hold all eight NP headers while the other VC holds none. The sum
  // over both VCs is checked against eight on its own.
  static function int ceiling_hdr(int c);
    return c == CLS_NP ? 8 : 48;
  endfunction

  static function int ceiling_data(int c);
    return c == CLS_NP ? 16 : 752;
  endfunction

  // Take a link down and up again
  task set_link(int port, bit up);
    if (!up) begin
      bpsw_tlp open;
      open = rx[port].abort();
      if (open != null) begin
        relax_serial(open.serial);
        aborted_serial[open.serial] = 1;
        cover_hit(CV_RESTART_STORED);
      end
      for (int e = 0; e < num_ports; e++)
        foreach (sb.pending[e][i])
          if (sb.pending[e][i].ingress == port && !sb.pending[e][i].optional)
            cover_hit(CV_RESTART_STORED);
      link[port] = 0;
      model.port[port].link_up = 0;
      tx[port].in_tlp = 0;
      drop_old_link_urs(port);
      block_port(port);
      reopen_broadcasts(port);

      // A gather may now be complete without this port, and its INTx wires fall
      if (model.gather_update(-1))
        void'(sb.expect_at(model.upstream_message(MSG_PME_TO_ACK, MRT_GATHER), 0, -1, 0));
      if (port != 0) begin
        int codes[$];
        model.intx_link_down(port, codes);
        foreach (codes[i])
          void'(sb.expect_at(model.upstream_message(8'(codes[i]), MRT_LOCAL), 0, -1, 0));
      end
    end else begin
      rx[port].restart();
      tx[port].restart();
      link[port] = 1;
      model.port[port].link_up = 1;
      reopen_broadcasts(port);
    end
  endtask

  // A broadcast that found a port down or contained may still send that port a copy, or not,
  // once the port's link or containment has changed while the broadcast is in the switch. The
  // broadcast counts as in the switch while any copy of it is still predicted.
  function void reopen_broadcasts(int port);
    foreach (bcast_blocked[serial]) begin
      bpsw_expect item;
      if (!bcast_blocked[serial].exists(port)) continue;
      bcast_blocked[serial].delete(port);
      if (!by_serial.exists(serial)) continue;
      item = sb.make_expect(by_serial[serial][0].tlp, port, 0, serial);
      item.optional = 1;
      sb.pending[port].push_back(item);
      by_serial[serial].push_back(item);
      if (trace)
        $display("[%0d] port %0d changed while broadcast #%0d is in the switch, its copy is free",
                 cycle, port, serial);
    end
  endfunction

  // Relax what a port that stops taking TLPs held or was sent, with UR allowed for its requests
  function void block_port(int port);
    for (int e = 0; e < num_ports; e++) begin
      foreach (sb.pending[e][i]) begin
        bpsw_expect item;
        item = sb.pending[e][i];
        if (item.ingress == port || e == port) item.optional = 1;
        if (e == port) begin
          bpsw_expect ur;
          ur = blocked_ur(item, port);
          if (ur != null) sb.pending[item.ingress].push_back(ur);
        end
      end
    end
  endfunction

  // Make the free kind 6 UR completion of an NP whose egress port stops taking TLPs, or null
  function bpsw_expect blocked_ur(bpsw_expect item, int port);
    bpsw_expect ur;
    if (item.tlp.cls() != CLS_NP || item.ingress < 0) return null;
    ur = sb.make_expect(model.ur_completion(item.tlp, port), item.ingress, -1, item.serial);
    ur.optional = 1;
    ur.req_port = item.ingress;
    ur.req_downs = item.in_downs;

    // Set aside a kind 6 completion of a request whose own link went down since
    if (model.port[item.ingress].old_link(ur.req_downs)) begin
      set_aside_ur(ur);
      return null;
    end
    return ur;
  endfunction

  // Drop every UR completion still predicted for requests that a port received before its
  // link-down. Such a completion is sent again, optionally, only once the port's 3-bit
  // link-down count has wrapped back to its stamp.
  function void drop_old_link_urs(int port);
    bpsw_expect kept[$];
    model.port[port].link_downs++;
    urs_dropped = 0;
    for (int i = sb.pending[port].size() - 1; i >= 0; i--) begin
      bpsw_expect item;
      item = sb.pending[port][i];
      if (item.req_port != port || !model.port[port].old_link(item.req_downs)) continue;
      sb.pending[port].delete(i);
      set_aside_ur(item);
      urs_dropped++;
    end

    // Bring back those whose stamp the count has reached again
    foreach (old_link_urs[port][i]) begin
      bpsw_expect item;
      item = old_link_urs[port][i];
      if (model.port[port].old_link(item.req_downs)) begin
        kept.push_back(item);
        continue;
      end
      item.optional = 1;
      sb.pending[port].push_back(item);
    end
    old_link_urs[port] = kept;
  endfunction

  function void set_aside_ur(bpsw_expect ur);
    if (trace)
      $display("[%0d] UR completion of the old link of port %0d dropped: %s", cycle, ur.req_port,
               ur.tlp.describe());
    busy_tag.delete(txn_key(ur.tlp));
    old_link_urs[ur.req_port].push_back(ur);
  endfunction

  // Wait until nothing is queued or outstanding
  task drain(int max_cycles, string what);
    longint start;
    start = cycle;
    while (cycle - start < max_cycles) begin
      if (quiet()) begin
        sb.pass();
        $display("[%0d] %s: drained after %0d cycles", cycle, what, cycle - start);
        return;
      end
      wait_cycles(16);
    end
    fail($sformatf("%s: not drained after %0d cycles, %0d TLPs outstanding in the switch, %0d held at partners, %0d completer jobs open",
                   what, max_cycles, sb.outstanding(), held_at_partners(), open_jobs()));
    dump_pending(8);
  endtask

  function bit quiet();
    for (int p = 0; p < num_ports; p++) begin
      if (rx[p].queued() != 0 || !completer[p].idle() || tx[p].in_tlp) return 0;
    end
    return sb.outstanding() == 0;
  endfunction

  function int held_at_partners();
    int count;
    count = 0;
    foreach (rx[p]) count += rx[p].queued();
    return count;
  endfunction

  function int open_jobs();
    int count;
    count = 0;
    foreach (completer[p]) count += completer[p].jobs.size();
    return count;
  endfunction

  function void dump_pending(int per_port);
    for (int e = 0; e < num_ports; e++) begin
      int shown;
      int vcs;
      shown = 0;
      vcs = model.port[e].vc1_enabled() ? 2 : 1;
      foreach (sb.pending[e][i]) begin
        if (sb.pending[e][i].optional || shown >= per_port) continue;
        $display("  pending at port %0d from %0d since %0d: %s", e, sb.pending[e][i].ingress,
                 sb.pending[e][i].in_cycle, sb.pending[e][i].tlp.describe());
        shown++;
      end
      if (shown != 0)
        for (int v = 0; v < vcs; v++)
          for (int c = 0; c < NUM_CLASSES; c++)
            $display("  port %0d partner credits vc%0d class %0d: mode %s, %0d headers free, returns due %0d",
                     e, v, c, tx[e].mode[v][c].name(), tx[e].available_hdr(v, c),
                     tx[e].returns.size());
      if (rx[e].queued() != 0) begin
        $display("  port %0d still has %0d TLPs to send (P %0d NP %0d Cpl %0d)", e, rx[e].queued(),
                 rx[e].queued_class(0), rx[e].queued_class(1), rx[e].queued_class(2));
        rx[e].describe_held(cycle);
      end
      if (!completer[e].idle())
        $display("  port %0d completer: %0d jobs open, %0d completions queued (limit %0d)", e,
                 completer[e].jobs.size(), rx[e].queued_class(CLS_CPL), completer[e].queue_limit);
    end
  endfunction

  // Addresses and IDs set by enumeration
  function bit [7:0] sec_bus_of(int p);
    return p == 0 ? 8'd1 : 8'(4 * p - 2);
  endfunction

  function bit [7:0] sub_bus_of(int p);
    return p == 0 ? 8'(4 * (num_ports - 1) + 1) : 8'(4 * p + 1);
  endfunction

  function bit [63:0] mem32_base(int p);
    return 64'h8000_0000 + (64'(p) << 24);
  endfunction

  function bit [63:0] pf_base(int p);
    return 64'h10_0000_0000 + (64'(p) << 32);
  endfunction

  // Requester ID of a function behind a port
  function bit [15:0] requester(int p);
    if (p == 0) return {8'h00, 5'($urandom_range(3)), 3'($urandom_range(7))};
    return {8'(sec_bus_of(p) + $urandom_range(3)), 5'($urandom_range(31)), 3'($urandom_range(1))};
  endfunction

  // Address that reaches a port from the given source
  function bit [63:0] address_for(int dst, bit addr64, int bytes);
    bit [63:0] base;
    bit [63:0] offset;
    if (dst == 0) base = addr64 ? 64'h2_0000_0000 : 64'h1000_0000;
    else base = addr64 ? pf_base(dst) : mem32_base(dst);
    offset = 64'($urandom_range(32'h00ff_ffff)) & ~64'h3;
    if (int'(offset[11:0]) + bytes > 4096) offset[11:0] = 12'(4096 - bytes) & ~12'h3;
    return base + offset;
  endfunction

  // Memory request from src to dst
  function bpsw_tlp mem_request(tb_kind_e kind, int src, int dst, int dw, bit addr64 = 0);
    bpsw_tlp tlp;
    tlp = new();
    tlp.kind = kind;
    tlp.addr64 = addr64;
    tlp.len_dw = 11'(dw);
    tlp.tc = 0;
    tlp.req_id = requester(src);
    tlp.fill();
    tlp.addr = address_for(dst, addr64, 4 * dw);
    if (kind != TK_MWR) take_tag10(tlp);
    else number_posted(tlp, src);
    return tlp;
  endfunction

  // Posted requests carry a running number per source port in their Tag field, which the switch
  // forwards unchanged and does not interpret. Two writes of equal address and payload then
  // still differ, so the scoreboard sees a swap of them.
  int next_posted_number[int];

  function void number_posted(bpsw_tlp tlp, int src);
    void'($urandom);
    if (!next_posted_number.exists(src)) next_posted_number[src] = 0;
    {tlp.tag_hi, tlp.tag} = 10'(next_posted_number[src]);
    next_posted_number[src]++;
  endfunction

  // Configuration access from the host
  task cfg_access(bit write, bit type1, bit [15:0] target, int offset, bit [31:0] value,
                  bit [3:0] be, output bit [31:0] data, output bit [2:0] status);
    bpsw_tlp tlp;
    bit [25:0] key;
    longint start;
    tlp = new();
    tlp.kind = write ? (type1 ? TK_CFGWR1 : TK_CFGWR0) : (type1 ? TK_CFGRD1 : TK_CFGRD0);
    tlp.len_dw = 1;
    tlp.req_id = 16'h0000;
    tlp.fill();
    tlp.first_be = be;
    tlp.tgt_id = target;
    tlp.reg_num = 10'(offset / 4);
    tlp.tag = take_tag(tlp.req_id);
    for (int b = 0; b < 4; b++) if (write) tlp.payload[b] = value[8*b+:8];
    key = txn_key(tlp);
    host_data.delete(key);
    host_status.delete(key);
    send(0, tlp);
    start = cycle;
    while (!host_status.exists(key)) begin
      if (cycle - start > 4000)
        give_up($sformatf("configuration %s of %04h offset %03h: no completion after 4000 cycles",
                          write ? "write" : "read", target, offset));
      wait_cycles(1);
    end
    data = host_data[key];
    status = host_status[key];
  endtask

  function bit [15:0] function_id(int p);
    return p == 0 ? 16'h0000 : {8'd1, 5'(p - 1), 3'b000};
  endfunction

  task cfg_write(int p, int offset, bit [31:0] value, bit [3:0] be = 4'hf);
    bit [31:0] data;
    bit [2:0] status;
    cfg_access(1, p != 0, function_id(p), offset, value, be, data, status);
    check(status == CPL_SC, $sformatf("configuration write to port %0d offset %03h: status %0d",
                                      p, offset, status));
  endtask

  task cfg_read(int p, int offset, output bit [31:0] data);
    bit [2:0] status;
    cfg_access(0, p != 0, function_id(p), offset, 0, 4'hf, data, status);
    check(status == CPL_SC, $sformatf("configuration read of port %0d offset %03h: status %0d",
                                      p, offset, status));
  endtask

  // Walk the capability lists of the upstream port as software does
  task find_capabilities();
    bit [31:0] data;
    int pointer;
    int guard;
    cfg_read(0, CFG_CAP_PTR, data);
    pointer = data[7:0] & 'hfc;
    guard = 0;
    while (pointer != 0 && guard < 48) begin
      cfg_read(0, pointer, data);
      if (data[7:0] == 8'h10) cap_pcie = pointer;
      pointer = data[15:8] & 'hfc;
      guard++;
    end
    pointer = 'h100;
    guard = 0;
    while (pointer >= 'h100 && guard < 48) begin
      cfg_read(0, pointer, data);
      if (data == 0 || data == 32'hffff_ffff) break;
      if (data[15:0] == 16'h0002 || data[15:0] == 16'h0009) cap_vc = pointer;
      if (data[15:0] == 16'h000b) cap_vendor = pointer;
      pointer = data[31:20] & 'hffc;
      guard++;
    end
    $display("[%0d] capabilities: PCI Express at %03h, VC at %03h, vendor-specific at %03h",
             cycle, cap_pcie, cap_vc, cap_vendor);
  endtask

  // Enumerate: bus numbers, windows and controls of every port
  task enumerate(bit ro_enable = 1, bit ido_enable = 1, int mps_code = 2, bit vc1 = 0);
    bit [31:0] devctl;
    bit [31:0] devctl2;
    bit [31:0] data;
    $display("[%0d] enumeration through port 0", cycle);
    cfg_write(0, CFG_BUS, {8'h0, sub_bus_of(0), sec_bus_of(0), 8'h00});
    cfg_write(0, CFG_MEM, {12'h9ff, 4'h0, 12'h800, 4'h0});
    cfg_write(0, CFG_PF, {12'hfff, 4'h1, 12'h000, 4'h1});
    cfg_write(0, CFG_PF_BASE_HI, 32'h10);
    cfg_write(0, CFG_PF_LIMIT_HI, 32'h10 + 32'(num_ports) - 1);
    cfg_write(0, CFG_COMMAND, 32'h0000_0006, 4'h3);
    find_capabilities();
    devctl = {16'h0, 8'h00, 3'(mps_code), ro_enable, 4'h0};
    devctl2 = {16'h0, 6'h0, ido_enable, ido_enable, 8'h0};
    for (int p = 0; p < num_ports; p++) begin
      if (p != 0) begin
        cfg_write(p, CFG_BUS, {8'h0, sub_bus_of(p), sec_bus_of(p), 8'd1});
        cfg_write(p, CFG_MEM, {12'(mem32_base(p) >> 20) + 12'hf, 4'h0, 12'(mem32_base(p) >> 20),
                               4'h0});
        cfg_write(p, CFG_PF, {12'hfff, 4'h1, 12'h000, 4'h1});
        cfg_write(p, CFG_PF_BASE_HI, 32'(pf_base(p) >> 32));
        cfg_write(p, CFG_PF_LIMIT_HI, 32'(pf_base(p) >> 32));
        cfg_write(p, CFG_COMMAND, 32'h0000_0006, 4'h3);
      end
      cfg_write(p, cap_pcie + 'h08, devctl, 4'h3);
      cfg_write(p, cap_pcie + 'h28, devctl2, 4'h3);

      // Map TC4 to TC7 to VC1 on both ends of every link
      if (vc1) cfg_write(p, CFG_VC1_CTRL, 32'h8000_00f0);
    end

    // Read back what was written
    for (int p = 0; p < num_ports; p++) begin
      cfg_read(p, CFG_BUS, data);
      check(data[23:0] == {sub_bus_of(p), sec_bus_of(p), p == 0 ? 8'h00 : 8'd1},
            $sformatf("port %0d bus numbers read back %06h", p, data[23:0]));
    end
    foreach (completer[p]) completer[p].max_chunk = 128 << mps_code;
    $display("[%0d] enumeration done, %0d ports", cycle, num_ports);
  endtask

  // Utilization of the egress links over a window
  function real utilization(longint bytes_before[], longint window);
    real total;
    total = 0;
    for (int p = 0; p < num_ports; p++) total += real'(tx[p].bytes - bytes_before[p]);
    return total / (26.25 * real'(window) * real'(num_ports));
  endfunction
endclass
