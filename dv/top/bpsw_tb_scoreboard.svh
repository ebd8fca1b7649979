// Scoreboard and ordering checker

typedef class bpsw_tx_bfm;

class bpsw_scoreboard;
  int num_ports;
  bpsw_model model;
  bpsw_expect pending[][$];
  int passed;
  int failed;
  int max_messages = 40;
  int messages;

  // Two equal predictions of one stream that the ordering table keeps in order, with another
  // TLP of the stream between them, cannot be told apart at the port. Such a swap would go
  // unseen, so it is counted. The tests number their posted requests to avoid it.
  int ambiguous;
  longint now;

  // Posted bound behind stalled non-posted requests. The age bound counts every
  // cycle since entry and is set only by tests that keep the egress below its
  // link rate. The stall bound runs in every test and counts only the cycles in
  // which an NP request waits for partner credits, no P or Cpl waits for them,
  // and the egress link idles with partner credits of the TLP's class.
  int posted_bound;
  int stall_bound = 2000;
  bit p_throttled[];
  longint stall_clock[][NUM_VCS][NUM_CLASSES];
  longint longest_stall;

  // The progress count also runs in every test. It counts, for each posted TLP, the cycles in
  // which its egress link is up, idle and has partner credits of its VC for a 512-byte P, from
  // the first step of 16 cycles that starts with no older P of its stream and fewer than eight
  // older TLPs of its ingress port, VC and class in the switch. The older TLPs only ever leave,
  // so a TLP once counted stays counted. TLPs relaxed to optional are taken as gone.
  longint idle_credit_cycles[][NUM_VCS];
  longint longest_progress_wait;
  int progress_flags;

  // A probe scoreboard of a self-test keeps its failures out of the log and the test's count
  bit probe;
  string caught[$];

  // Statistics; ordering_checks counts earlier TLPs still pending when a later one left
  int delivered;
  int delivered_port[];
  int nullified;
  int ordering_checks;
  int ordering_checks_vc1;
  int serial_next = 1;

  function new(int num_ports, bpsw_model model);
    this.num_ports = num_ports;
    this.model = model;
    pending = new[num_ports];
    p_throttled = new[num_ports];
    stall_clock = new[num_ports];
    delivered_port = new[num_ports];
    idle_credit_cycles = new[num_ports];
  endfunction

  function void pass();
    passed++;
  endfunction

  function void fail(string what);
    if (probe) begin
      caught.push_back(what);
      return;
    end
    failed++;
    if (messages < max_messages) $display("[%0d] FAIL %s", now, what);
    else if (messages == max_messages) $display("[%0d] further failures not printed", now);
    messages++;
  endfunction

  // Record one predicted delivery
  function bpsw_expect expect_at(bpsw_tlp tlp, int egress, int ingress, int serial);
    bpsw_expect item;
    item = make_expect(tlp, egress, ingress, serial);
    pending[egress].push_back(item);
    return item;
  endfunction

  function bpsw_expect make_expect(bpsw_tlp tlp, int egress, int ingress, int serial);
    bpsw_expect item;
    item = new();
    item.tlp = tlp;
    item.egress = egress;
    item.ingress = ingress;
    item.serial = serial;
    item.in_cycle = now;
    item.vc = model.vc_of(egress, tlp.tc);
    item.stall_start = stall_clock[egress][item.vc][tlp.cls()];
    if (ingress >= 0) begin
      item.in_vc = model.vc_of(ingress, tlp.tc);
      item.in_downs = model.port[ingress].link_downs;
      item.ro_honored = tlp.ro && model.port[ingress].ro_en();
      item.ido_honored = tlp.ido &&
          (tlp.is_cpl() ? model.port[ingress].ido_cpl_en() : model.port[ingress].ido_req_en());
    end
    return item;
  endfunction

  // Entry of the ordering table that forbids a later TLP passing an earlier one, or ""
  function string forbidden(bpsw_expect later, bpsw_expect earlier);
    bpsw_tlp y;
    bpsw_tlp x;
    bit ido_diff;
    y = later.tlp;
    x = earlier.tlp;
    if (x.cls() == CLS_P) begin
      if (y.is_cpl()) ido_diff = later.ido_honored && y.cpl_id != x.req_id;
      else ido_diff = later.ido_honored && y.req_id != x.req_id;
      case (y.cls())
        CLS_P: if (!later.ro_honored && !ido_diff) return "A2a";
        CLS_NP: begin
          if (!y.has_data()) begin
            if (!ido_diff) return "B2a";
          end else if (!later.ro_honored && !ido_diff) return "C2a";
        end
        default: if (!later.cpl_io_cfg && !later.ro_honored && !ido_diff) return "D2a";
      endcase
      return "";
    end
    if (x.is_cpl() && y.is_cpl() && same_txn(x, y)) return "D5b";
    return "";
  endfunction

  // Ordering table cell that a later and an earlier TLP meet in, as its kept point
  function cover_point_e cell_of(bpsw_expect later, bpsw_expect earlier);
    bpsw_tlp y;
    bpsw_tlp x;
    bit relaxed;
    y = later.tlp;
    x = earlier.tlp;
    if (y.is_cpl()) relaxed = later.ido_honored && y.cpl_id != x.req_id;
    else relaxed = later.ido_honored && y.req_id != x.req_id;
    relaxed |= later.ro_honored;
    if (x.cls() == CLS_P) begin
      if (y.cls() == CLS_P) return relaxed ? CV_A2B_KEPT : CV_A2A_KEPT;
      if (y.cls() == CLS_NP && !y.has_data()) return CV_B2A_KEPT;
      if (y.cls() == CLS_NP) return relaxed ? CV_C2B_KEPT : CV_C2A_KEPT;
      return relaxed || later.cpl_io_cfg ? CV_D2B_KEPT : CV_D2A_KEPT;
    end
    if (x.is_cpl()) begin
      if (y.cls() == CLS_P) return CV_A5_KEPT;
      if (y.cls() == CLS_NP) return y.has_data() ? CV_C5_KEPT : CV_B5_KEPT;
      return same_txn(x, y) ? CV_D5B_KEPT : CV_D5A_KEPT;
    end
    if (x.has_data()) begin
      if (y.cls() == CLS_P) return CV_A4_KEPT;
      if (y.cls() == CLS_NP) return y.has_data() ? CV_C4_KEPT : CV_B4_KEPT;
      return CV_D4_KEPT;
    end
    if (y.cls() == CLS_P) return CV_A3_KEPT;
    if (y.cls() == CLS_NP) return y.has_data() ? CV_C3_KEPT : CV_B3_KEPT;
    return CV_D3_KEPT;
  endfunction

  // Cells where the table never lets the later TLP pass have no passed point
  static function bit never_passes(cover_point_e kept);
    return kept inside {CV_A2A_KEPT, CV_B2A_KEPT, CV_C2A_KEPT, CV_D2A_KEPT, CV_D5B_KEPT};
  endfunction

  // Count the cells met by a TLP leaving while others of its stream are still pending
  function void cover_cells(int egress, int found, bpsw_expect item);
    foreach (pending[egress][i]) begin
      bpsw_expect other;
      cover_point_e kept;
      other = pending[egress][i];
      if (i == found || other.ingress != item.ingress || other.tlp.tc != item.tlp.tc) continue;
      if (other.optional || other.group != 0 || other.serial == item.serial) continue;
      if (i < found) begin
        kept = cell_of(item, other);
        if (!never_passes(kept)) cover_hit(cover_point_e'(kept + 1));
      end else begin
        cover_hit(cell_of(other, item));
      end
    end
  endfunction

  // Match a TLP seen at an egress port
  function bpsw_expect deliver(int egress, bpsw_tlp tlp);
    int found;
    bpsw_expect item;
    found = -1;
    foreach (pending[egress][i]) begin
      bpsw_expect candidate;
      candidate = pending[egress][i];
      if (candidate.tlp.same(tlp, candidate.data_mask)) begin
        found = i;
        break;
      end
    end

    // Look for a second equal prediction of the same stream
    if (found >= 0) begin
      for (int i = found + 1; i < pending[egress].size(); i++) begin
        bpsw_expect candidate;
        candidate = pending[egress][i];
        if (candidate.ingress != pending[egress][found].ingress || !quick_equal(candidate.tlp, tlp))
          continue;
        if (candidate.tlp.same(tlp, candidate.data_mask) && fixed_between(egress, found, i))
          ambiguous++;
      end
    end
    if (found < 0) begin
      fail($sformatf("port %0d delivered a TLP that was not expected there (or twice): %s", egress,
                     tlp.describe()));
      return null;
    end
    item = pending[egress][found];
    if (item.group != 0) begin
      choose(item);
      foreach (pending[egress][i]) if (pending[egress][i] == item) found = i;
    end
    delivered++;
    delivered_port[egress]++;
    pass();

    // Configuration completions of one tag keep their order
    if (item.cfg_cpl) begin
      for (int i = 0; i < found; i++) begin
        bpsw_tlp other;
        other = pending[egress][i].tlp;
        if (pending[egress][i].cfg_cpl && !pending[egress][i].optional &&
            same_txn(other, item.tlp))
          fail($sformatf("configuration completion %s left before %s of the same tag",
                         item.tlp.describe(), other.describe()));
      end
      pass();
    end

    // Check order against earlier TLPs of the same ingress and TC. Arrival order is the order
    // of the first beats, which is the order of the pending list. The partner model picks
    // among its class queues, so the serial numbers of two classes need not follow it.
    if (!probe && item.ingress >= 0 && !item.optional && item.group == 0)
      cover_cells(egress, found, item);
    if (item.ingress >= 0) begin
      for (int i = 0; i < found; i++) begin
        bpsw_expect earlier;
        string entry;
        earlier = pending[egress][i];
        if (earlier.ingress != item.ingress || earlier.tlp.tc != item.tlp.tc) continue;
        if (earlier.serial == item.serial || earlier.optional || earlier.group != 0) continue;
        entry = forbidden(item, earlier);
        ordering_checks++;
        if (model.vc_of(egress, item.tlp.tc) == 1) ordering_checks_vc1++;
        if (entry != "")
          fail($sformatf("%s: port %0d -> %0d tc%0d: %s passed %s", entry, item.ingress, egress,
                         item.tlp.tc, item.tlp.describe(), earlier.tlp.describe()));
      end
      pass();
    end
    pending[egress].delete(found);
    return item;
  endfunction

  function bit fixed_between(int egress, int first, int second);
    bpsw_expect a;
    bpsw_expect b;
    a = pending[egress][first];
    b = pending[egress][second];
    if (a.optional || b.optional || a.group != 0 || b.group != 0 || a.ingress < 0) return 0;
    if (a.ingress != b.ingress || a.tlp.tc != b.tlp.tc || forbidden(b, a) == "") return 0;
    for (int i = first + 1; i < second; i++) begin
      bpsw_expect other;
      other = pending[egress][i];
      if (other.ingress == a.ingress && other.tlp.tc == a.tlp.tc && !other.optional) return 1;
    end
    return 0;
  endfunction

  static function bit quick_equal(bpsw_tlp a, bpsw_tlp b);
    return a.kind == b.kind && a.len_dw == b.len_dw && a.tc == b.tc && a.req_id == b.req_id &&
        a.tag == b.tag && a.tag_hi == b.tag_hi && a.addr == b.addr;
  endfunction

  // Take one cycle of every egress: idle, up and with partner P credits of a VC
  function void count_idle(bit idle_credit[][NUM_VCS]);
    for (int e = 0; e < num_ports; e++)
      for (int v = 0; v < NUM_VCS; v++)
        if (idle_credit[e][v] && !p_throttled[e]) idle_credit_cycles[e][v]++;
  endfunction

  // Add the idle cycles of the last step to every counted posted TLP, then open the count of
  // those with no older P of their stream and fewer than eight older TLPs of their queue
  function void progress_waits();
    bpsw_expect queue[][NUM_VCS][$];
    bpsw_expect ingress_order[$];
    queue = new[num_ports];
    for (int e = 0; e < num_ports; e++) begin
      foreach (pending[e][i]) begin
        bpsw_expect item;
        item = pending[e][i];
        if (item.optional || item.group != 0 || item.ingress < 0 || item.tlp.cls() != CLS_P)
          continue;
        if (item.progress_open) begin
          item.progress_wait += idle_credit_cycles[e][item.vc];
          if (item.progress_wait > longest_progress_wait)
            longest_progress_wait = item.progress_wait;
          if (stall_bound > 0 && item.progress_wait > stall_bound && !item.progress_flagged) begin
            item.progress_flagged = 1;
            progress_flags++;
            fail($sformatf("posted TLP still in the switch after %0d cycles counted while port %0d idled with partner P credits of VC%0d, with no older P of its stream and fewer than 8 older TLPs of its queue in the switch (bound %0d), port %0d -> %0d, entered at cycle %0d: %s",
                           item.progress_wait, e, item.vc, stall_bound, item.ingress, e,
                           item.in_cycle, item.tlp.describe()));
          end
        end else queue[item.ingress][item.in_vc].push_back(item);
      end
    end
    foreach (idle_credit_cycles[e, v]) idle_credit_cycles[e][v] = 0;

    // Open the waiting ones by their place among the older P of their ingress port
    for (int p = 0; p < num_ports; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (queue[p][v].size() == 0) continue;
        for (int e = 0; e < num_ports; e++) begin
          foreach (pending[e][i]) begin
            bpsw_expect item;
            item = pending[e][i];
            if (item.optional || item.group != 0 || item.ingress != p ||
                item.tlp.cls() != CLS_P)
              continue;
            ingress_order.push_back(item);
          end
        end
        foreach (queue[p][v][k]) begin
          bpsw_expect item;
          int older[int];
          bit stream_ahead;
          item = queue[p][v][k];
          stream_ahead = 0;
          foreach (ingress_order[j]) begin
            bpsw_expect other;
            other = ingress_order[j];
            if (other.in_cycle >= item.in_cycle || other.serial == item.serial) continue;
            if (other.egress == item.egress && other.vc == item.vc) stream_ahead = 1;
            if (other.in_vc == v) older[other.serial] = 1;
          end
          if (!stream_ahead && older.num() < 8) item.progress_open = 1;
        end
        ingress_order = {};
      end
    end
  endfunction

  // Open the stress count of every TLP that no older TLP of its ingress port holds back
  function void open_stress_counts();
    bpsw_expect by_port[][$];
    by_port = new[num_ports];
    for (int e = 0; e < num_ports; e++) begin
      foreach (pending[e][i]) begin
        bpsw_expect item;
        item = pending[e][i];
        if (item.optional || item.group != 0 || item.ingress < 0) continue;
        by_port[item.ingress].push_back(item);
      end
    end

    foreach (by_port[p]) begin
      foreach (by_port[p][k]) begin
        bpsw_expect item;
        item = by_port[p][k];
        if (item.stress_open || !stress_clear(item, by_port[p])) continue;
        item.stress_open = 1;
        item.stress_open_cycle = now;
      end
    end
  endfunction

  // No older TLP that it may not pass, and fewer than eight older ones of its queue
  function bit stress_clear(bpsw_expect item, bpsw_expect others[$]);
    int older[int];
    foreach (others[j]) begin
      bpsw_expect other;
      other = others[j];
      if (other.in_cycle >= item.in_cycle || other.serial == item.serial) continue;
      if (holds_back(item, other)) return 0;
      if (other.in_vc == item.in_vc && other.tlp.cls() == item.tlp.cls()) older[other.serial] = 1;
    end
    return older.num() < 8;
  endfunction

  // Ordering table between two TLPs of one ingress port, with a broadcast in every stream
  function bit holds_back(bpsw_expect later, bpsw_expect earlier);
    if (is_bcast(earlier)) return later.tlp.cls() == CLS_P || applied_wait(later, earlier);
    if (is_bcast(later)) return earlier.tlp.cls() == CLS_P;
    if (earlier.egress != later.egress || earlier.vc != later.vc) return 0;
    return applied_wait(later, earlier);
  endfunction

  // The table as the switch applies it, stricter than forbidden(). IDO relaxes only P behind
  // P, RO lets a Cpl or an NP with data pass P, and a read never passes P.
  function bit applied_wait(bpsw_expect later, bpsw_expect earlier);
    bpsw_tlp y;
    bpsw_tlp x;
    y = later.tlp;
    x = earlier.tlp;
    if (x.cls() == CLS_P) begin
      case (y.cls())
        CLS_P: return !later.ro_honored && !(later.ido_honored && y.req_id != x.req_id);
        CLS_NP: return !(later.ro_honored && y.has_data());
        default: return !later.ro_honored;
      endcase
    end
    return x.is_cpl() && y.is_cpl() && same_txn(x, y);
  endfunction

  static function bit is_bcast(bpsw_expect item);
    return item.ingress == 0 && item.tlp.is_msg() && item.tlp.msg_route == MRT_BCAST;
  endfunction

  // Settle a group of alternatives on the side that arrived
  int group_next = 1;
  int group_choice[int];

  function void choose(bpsw_expect item);
    if (group_choice.exists(item.group)) begin
      if (group_choice[item.group] != item.side)
        fail($sformatf("both outcomes of one TLP arrived: %s", item.tlp.describe()));
      return;
    end
    group_choice[item.group] = item.side;
    for (int e = 0; e < num_ports; e++) begin
      for (int i = pending[e].size() - 1; i >= 0; i--) begin
        if (pending[e][i].group == item.group && pending[e][i].side != item.side)
          pending[e].delete(i);
      end
    end
  endfunction

  // Completions of one transaction: requester ID and the whole 10-bit tag
  static function bit same_txn(bpsw_tlp a, bpsw_tlp b);
    return a.req_id == b.req_id && a.tag == b.tag && a.tag_hi == b.tag_hi;
  endfunction

  // Scan for posted TLPs and completions held beyond either bound
  function void check_bound();
    for (int e = 0; e < num_ports; e++) begin
      if (p_throttled[e]) continue;
      foreach (pending[e][i]) begin
        bpsw_expect item;
        longint stalled;
        item = pending[e][i];
        if (item.optional || item.bound_flagged || item.group != 0 || item.tlp.cls() == CLS_NP)
          continue;
        stalled = stall_clock[e][item.vc][item.tlp.cls()] - item.stall_start;
        if (stalled > longest_stall) longest_stall = stalled;
        if (stall_bound > 0 && stalled > stall_bound) begin
          item.bound_flagged = 1;
          fail($sformatf("posted TLP or completion held %0d idle cycles with partner credits behind stalled NP requests (bound %0d) at port %0d -> %0d: %s",
                         stalled, stall_bound, item.ingress, e, item.tlp.describe()));
        end else if (posted_bound > 0 && now - item.in_cycle > posted_bound) begin
          item.bound_flagged = 1;
          fail($sformatf("posted TLP or completion held %0d cycles (bound %0d) at port %0d -> %0d: %s",
                         now - item.in_cycle, posted_bound, item.ingress, e, item.tlp.describe()));
        end
      end
    end
  endfunction

  // Which classes wait for partner credits: NP anywhere, and P or Cpl anywhere
  function void credit_waits(bpsw_tx_bfm tx[], output bit np_stalled, output bit pc_stalled);
    np_stalled = 0;
    pc_stalled = 0;
    for (int e = 0; e < num_ports; e++) begin
      foreach (pending[e][i]) begin
        bpsw_expect item;
        item = pending[e][i];
        if (item.optional) continue;
        if (!tx[e].has_credit(item.vc, item.tlp.cls())) begin
          if (item.tlp.cls() == CLS_NP) np_stalled = 1;
          else if (!p_throttled[e]) pc_stalled = 1;
        end
      end
    end
  endfunction

  // Mark everything headed for a port as optional
  function void relax_port(int egress);
    foreach (pending[egress][i]) pending[egress][i].optional = 1;
  endfunction

  function int outstanding();
    int count;
    count = 0;
    for (int e = 0; e < num_ports; e++)
      foreach (pending[e][i]) if (!pending[e][i].optional) count++;
    return count;
  endfunction

  function int outstanding_at(int egress);
    int count;
    count = 0;
    foreach (pending[egress][i]) if (!pending[egress][i].optional) count++;
    return count;
  endfunction

  // Report what never arrived
  function void final_check();
    int lost;
    lost = 0;
    for (int e = 0; e < num_ports; e++) begin
      foreach (pending[e][i]) begin
        if (pending[e][i].optional) continue;
        lost++;
        if (pending[e][i].group != 0 && !group_choice.exists(pending[e][i].group))
          fail($sformatf("neither outcome arrived: port %0d -> %0d: %s", pending[e][i].ingress, e,
                         pending[e][i].tlp.describe()));
        else
          fail($sformatf("lost: port %0d -> %0d: %s", pending[e][i].ingress, e,
                         pending[e][i].tlp.describe()));
      end
      pending[e].delete();
    end
    if (lost == 0) pass();
  endfunction
endclass
