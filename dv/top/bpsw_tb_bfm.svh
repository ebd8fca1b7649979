// Data link layer models of one port

typedef class bpsw_env;

localparam int HISTORY = 512;

// Reservation of a port in cells, as the Interface document states it
localparam int PORT_RES_CELLS_SPEC = 506;

// PCIe credit gate on cumulative counters
function automatic bit credit_ok(int limit, int consumed, int need, int width);
  int modulus;
  modulus = 1 << width;
  return ((limit - (consumed + need)) % modulus + modulus) % modulus <= modulus / 2;
endfunction

// Receive side: sends TLPs into the switch against its advertised credits
class bpsw_rx_bfm;
  int port;
  bpsw_env env;
  virtual bpsw_dll_if vif;

  bpsw_tlp queue[NUM_VCS][NUM_CLASSES][$];
  bpsw_tlp current;
  beat_t beats[$];
  int beat_index;
  int last_dw_cnt;
  bit have_previous[NUM_VCS];
  bit flagged[NUM_VCS][NUM_CLASSES];
  bit flagged_room;
  bit flagged_np;
  bit flagged_down;
  bit down_zero;
  bit awaiting_step[NUM_VCS];
  bit vc1_was_enabled;
  longint vc1_changed;
  int peak_hdr[NUM_VCS][NUM_CLASSES];
  int peak_data[NUM_VCS][NUM_CLASSES];
  bit [FC_HDR_W-1:0] previous_hdr[NUM_VCS][NUM_CLASSES];
  bit [FC_DATA_W-1:0] previous_data[NUM_VCS][NUM_CLASSES];

  int consumed_hdr[NUM_VCS][NUM_CLASSES];
  int consumed_data[NUM_VCS][NUM_CLASSES];
  bit [FC_HDR_W-1:0] history_hdr[HISTORY][NUM_VCS][NUM_CLASSES];
  bit [FC_DATA_W-1:0] history_data[HISTORY][NUM_VCS][NUM_CLASSES];
  int delay;

  // Limits of the last sample and the cycle since which they hold
  int current_hdr[NUM_VCS][NUM_CLASSES];
  int current_data[NUM_VCS][NUM_CLASSES];
  longint current_since[NUM_VCS][NUM_CLASSES];
  bit flagged_view;

  // First cycle checked after a restart, and the first with nonzero VC0 limits
  longint up_cycle;
  longint step_cycle;
  int idle_percent;
  bit pace;
  int pace_budget;
  int next_class;
  longint sent;
  longint sent_bytes;

  function new(int port, bpsw_env env, virtual bpsw_dll_if vif);
    this.port = port;
    this.env = env;
    this.vif = vif;
    delay = 1;
    restart();
  endfunction

  // Forget credits and history, as after reset or link-up
  function void restart();
    restart_counters();
    foreach (history_hdr[i, v, c]) begin
      history_hdr[i][v][c] = 0;
      history_data[i][v][c] = 0;
    end
    forget_current(0);
    forget_current(1);
    current = null;
    beats = {};
    flagged = '{default: 0};
    flagged_room = 0;
    flagged_np = 0;
    flagged_down = 0;
    down_zero = 0;
    flagged_view = 0;
    up_cycle = -1;
    step_cycle = -1;
  endfunction

  // Forget the current limits of one VC, so that the next sample starts them afresh
  function void forget_current(int v);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      current_hdr[v][c] = -1;
      current_data[v][c] = -1;
    end
  endfunction

  // Credit counters restart with the link or reset, and so does the advertisement
  function void restart_counters();
    foreach (consumed_hdr[v, c]) begin
      consumed_hdr[v][c] = 0;
      consumed_data[v][c] = 0;
    end
    have_previous = '{default: 0};
    awaiting_step = '{default: 1};
    clear_peaks();
  endfunction

  function void clear_peaks();
    peak_hdr = '{default: 0};
    peak_data = '{default: 0};
  endfunction

  function void flush();
    foreach (queue[v, c]) queue[v][c] = {};
  endfunction

  function int queued();
    int count;
    count = current != null;
    foreach (queue[v, c]) count += queue[v][c].size();
    return count;
  endfunction

  function int queued_class(int cls);
    int count;
    count = 0;
    for (int v = 0; v < NUM_VCS; v++) count += queue[v][cls].size();
    return count;
  endfunction

  // Record the advertised limits of this cycle and check them
  function void sample(longint cycle, bit checking);
    int slot;
    int half_cells;
    int np_headers;
    bit vc1_on;
    slot = int'(cycle % HISTORY);
    vc1_on = env.model.port[port].vc1_enabled();

    // Restart the VC1 count when VC1 is enabled, as InitFC does
    if (vc1_on && !vc1_was_enabled) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        consumed_hdr[1][c] = 0;
        consumed_data[1][c] = 0;
        for (int i = 0; i < HISTORY; i++) begin
          history_hdr[i][1][c] = 0;
          history_data[i][1][c] = 0;
        end
      end
      forget_current(1);
      awaiting_step[1] = 1;
    end
    if (vc1_on != vc1_was_enabled) vc1_changed = cycle;
    vc1_was_enabled = vc1_on;

    half_cells = 0;
    np_headers = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      bit any_nonzero;
      any_nonzero = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        any_nonzero |= vif.fc_hdr[port][v][c] != 0 || vif.fc_data[port][v][c] != 0;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit [FC_HDR_W-1:0] hdr;
        bit [FC_DATA_W-1:0] data;
        int out_hdr;
        int out_data;
        hdr = vif.fc_hdr[port][v][c];
        data = vif.fc_data[port][v][c];
        history_hdr[slot][v][c] = hdr;
        history_data[slot][v][c] = data;
        if (int'(hdr) != current_hdr[v][c] || int'(data) != current_data[v][c]) begin
          current_hdr[v][c] = int'(hdr);
          current_data[v][c] = int'(data);
          current_since[v][c] = cycle;
        end
        out_hdr = (int'(hdr) - consumed_hdr[v][c] + 256) % 256;
        out_data = (int'(data) - consumed_data[v][c] + 4096) % 4096;
        if (!checking) continue;
        if (out_hdr > peak_hdr[v][c]) peak_hdr[v][c] = out_hdr;
        if (out_data > peak_data[v][c]) peak_data[v][c] = out_data;
        half_cells += 3 * out_hdr + out_data;
        if (c == CLS_NP) np_headers += out_hdr;
        if (flagged[v][c]) continue;

        // First advertisement after a restart is exactly the minimum
        if (awaiting_step[v] && any_nonzero &&
            (hdr != bpsw_env::minimum_hdr(c) || data != bpsw_env::minimum_data(c))) begin
          flagged[v][c] = 1;
          env.fail($sformatf("port %0d vc%0d class %0d: first advertisement after a restart is %0d/%0d, minimum %0d/%0d",
                             port, v, c, hdr, data, bpsw_env::minimum_hdr(c),
                             bpsw_env::minimum_data(c)));
        end

        // A disabled VC1 advertises nothing
        if (v == 1 && !vc1_on && cycle - vc1_changed > 200 && (hdr != 0 || data != 0)) begin
          flagged[v][c] = 1;
          env.fail($sformatf("port %0d vc1 class %0d: limits %0d/%0d while VC1 is disabled", port, c,
                             hdr, data));
        end

        // Limits only grow, and never past the ceiling outstanding
        if (have_previous[v] && (!credit_ok(hdr, previous_hdr[v][c], 0, FC_HDR_W) ||
                                 !credit_ok(data, previous_data[v][c], 0, FC_DATA_W))) begin
          flagged[v][c] = 1;
          env.fail($sformatf("port %0d vc%0d class %0d: advertised limit fell from %0d/%0d to %0d/%0d",
                             port, v, c, previous_hdr[v][c], previous_data[v][c], hdr, data));
        end
        if (out_hdr > bpsw_env::ceiling_hdr(c) || out_data > bpsw_env::ceiling_data(c)) begin
          flagged[v][c] = 1;
          env.fail($sformatf("port %0d vc%0d class %0d: %0d/%0d credits outstanding, above the ceiling %0d/%0d",
                             port, v, c, out_hdr, out_data, bpsw_env::ceiling_hdr(c),
                             bpsw_env::ceiling_data(c)));
        end
        previous_hdr[v][c] = hdr;
        previous_data[v][c] = data;
      end
      if (checking && up_cycle < 0) up_cycle = cycle;
      if (checking && any_nonzero && v == 0 && step_cycle < 0) step_cycle = cycle;
      if (checking && any_nonzero) begin
        awaiting_step[v] = 0;
        have_previous[v] = 1;
      end
    end
    if (!checking) begin
      have_previous = '{default: 0};

      // Limits drop to zero after a link-down and stay there while it lasts
      if (env.rst_n && !env.link[port] && env.link_age[port] > 0) begin
        bit zero;
        zero = 1;
        foreach (flagged[v, c]) zero &= vif.fc_hdr[port][v][c] == 0 && vif.fc_data[port][v][c] == 0;
        if (zero && !down_zero) begin
          down_zero = 1;
          $display("[%0d] port %0d: limits read zero %0d cycles after the link went down", cycle,
                   port, env.link_age[port]);
        end else if (!zero && down_zero && !flagged_down) begin
          flagged_down = 1;
          env.fail($sformatf("port %0d: limits rose again while the link is down", port));
        end
        if (!zero && !down_zero && env.link_age[port] == 64 && !flagged_down) begin
          flagged_down = 1;
          env.fail($sformatf("port %0d: limits %0d/%0d (VC0 P) 64 cycles after the link went down",
                             port, vif.fc_hdr[port][0][0], vif.fc_data[port][0][0]));
        end
      end
      return;
    end

    // Outstanding credits must fit the reservation even with nothing held
    if (half_cells > 2 * PORT_RES_CELLS_SPEC && !flagged_room) begin
      flagged_room = 1;
      env.fail($sformatf("port %0d: outstanding credits need %0d half cells, above the %0d of the reservation",
                         port, half_cells, 2 * PORT_RES_CELLS_SPEC));
    end
    if (np_headers > 8 && !flagged_np) begin
      flagged_np = 1;
      env.fail($sformatf("port %0d: %0d NP headers outstanding on both VCs, above eight", port,
                         np_headers));
    end
  endfunction

  function bit may_send(bpsw_tlp tlp, int v, int c, longint cycle);
    int slot;
    int hdr_limit;
    int data_limit;
    slot = int'((cycle - delay + 2 * HISTORY) % HISTORY);
    hdr_limit = history_hdr[slot][v][c];
    data_limit = history_data[slot][v][c];
    if (!credit_ok(hdr_limit, consumed_hdr[v][c], 1, FC_HDR_W)) return 0;
    return credit_ok(data_limit, consumed_data[v][c], tlp.data_credits(), FC_DATA_W);
  endfunction

  // Limits seen by a send in this cycle, as hdr/data
  function string delayed_limits(int v, int c, longint cycle);
    int slot;
    slot = int'((cycle - delay + 2 * HISTORY) % HISTORY);
    return $sformatf("%0d/%0d", history_hdr[slot][v][c], history_data[slot][v][c]);
  endfunction

  // Check the TLP against the current limits
  function bit current_room(bpsw_tlp tlp, int v, int c);
    if (current_hdr[v][c] < 0) return 0;
    return credit_ok(current_hdr[v][c], consumed_hdr[v][c], 1, FC_HDR_W) &&
        credit_ok(current_data[v][c], consumed_data[v][c], tlp.data_credits(), FC_DATA_W);
  endfunction

  // Once the current limits have held for the delay, the delayed view must show them too
  function void check_view(longint cycle);
    if (flagged_view) return;
    foreach (queue[v, c]) begin
      bpsw_tlp head;
      if (queue[v][c].size() == 0 || current_hdr[v][c] < 0) continue;
      if (cycle - delay < current_since[v][c]) continue;
      head = queue[v][c][0];
      if (current_room(head, v, c) && !may_send(head, v, c, cycle)) begin
        flagged_view = 1;
        env.fail($sformatf("port %0d vc%0d class %0d: delayed limits %s lag the current %0d/%0d, which hold since cycle %0d, %0d cycles before, with a delay of %0d",
                           port, v, c, delayed_limits(v, c, cycle), current_hdr[v][c],
                           current_data[v][c], current_since[v][c], cycle - current_since[v][c],
                           delay));
      end
    end
  endfunction

  // Print every TLP still waiting to be sent, with the limits it was judged against
  function void describe_held(longint cycle);
    if (current != null)
      $display("    port %0d in the middle of %s", port, current.describe());
    foreach (queue[v, c]) begin
      if (queue[v][c].size() == 0) continue;
      $display("    port %0d vc%0d class %0d: %0d held, consumed %0d/%0d, limits seen %s (%0d cycles old), current %0d/%0d since cycle %0d",
               port, v, c, queue[v][c].size(), consumed_hdr[v][c], consumed_data[v][c],
               delayed_limits(v, c, cycle), delay, current_hdr[v][c], current_data[v][c],
               current_since[v][c]);
      $display("      head needs 1/%0d, sendable against the limits seen %0d, against the current %0d: %s",
               queue[v][c][0].data_credits(), may_send(queue[v][c][0], v, c, cycle),
               current_room(queue[v][c][0], v, c), queue[v][c][0].describe());
      for (int i = 1; i < queue[v][c].size(); i++)
        $display("      then needs 1/%0d: %s", queue[v][c][i].data_credits(),
                 queue[v][c][i].describe());
    end
  endfunction

  // Pick the next TLP, any class with credit, round robin
  function bpsw_tlp pick(longint cycle);
    for (int k = 0; k < NUM_VCS * NUM_CLASSES; k++) begin
      int index;
      int v;
      int c;
      index = (next_class + k) % (NUM_VCS * NUM_CLASSES);
      v = index / NUM_CLASSES;
      c = index % NUM_CLASSES;
      if (queue[v][c].size() == 0) continue;
      if (!may_send(queue[v][c][0], v, c, cycle)) continue;
      next_class = index + 1;
      consumed_hdr[v][c] = (consumed_hdr[v][c] + 1) % (1 << FC_HDR_W);
      consumed_data[v][c] = (consumed_data[v][c] + queue[v][c][0].data_credits()) % (1 << FC_DATA_W);
      return queue[v][c].pop_front();
    end
    return null;
  endfunction

  // Drive one cycle
  function void drive(longint cycle, bit enable);
    vif.rx_valid[port] = 0;
    vif.rx_sop[port] = 0;
    vif.rx_eop[port] = 0;
    vif.rx_dw_cnt[port] = 4'd8;
    vif.rx_data[port] = '0;
    if (pace_budget < 1216) pace_budget += 105;
    if (current == null) begin
      if (!enable) return;
      check_view(cycle);
      if (idle_percent > 0 && $urandom_range(99) < idle_percent) return;
      if (pace && pace_budget < 4 * 272) return;
      current = pick(cycle);
      if (current == null) return;
      pace_budget -= 4 * (16 + 4 * current.payload_dw());
      sent_bytes += 16 + 4 * current.payload_dw();
      current.to_beats(beats, last_dw_cnt);
      beat_index = 0;
      current.in_cycle = cycle;
      env.on_ingress(port, current);
      sent++;
    end
    vif.rx_valid[port] = 1;
    vif.rx_sop[port] = beat_index == 0;
    vif.rx_data[port] = beats[beat_index];
    if (beat_index == beats.size() - 1) begin
      vif.rx_eop[port] = 1;
      vif.rx_dw_cnt[port] = 4'(last_dw_cnt);
      current = null;
    end
    beat_index++;
  endfunction

  // Stop in the middle of a TLP, as a link that goes down does
  function bpsw_tlp abort();
    bpsw_tlp open;
    open = current;
    current = null;
    return open;
  endfunction
endclass

// Partner credit mode
typedef enum int {
  PC_FINITE,
  PC_INFINITE,
  PC_HOLD,
  PC_HOLD_DATA
} pc_mode_e;

typedef struct {
  longint when;
  int vc;
  int cls;
  int hdr;
  int data;
} credit_return_t;

// Transmit side: accepts beats at link rate and advertises partner credits
class bpsw_tx_bfm;
  int port;
  bpsw_env env;
  virtual bpsw_dll_if vif;

  // Link rate in quarter bytes: 26.25 bytes a cycle
  int budget;
  int rate = 105;
  bit full_rate;

  pc_mode_e mode[NUM_VCS][NUM_CLASSES];
  int init_hdr[NUM_VCS][NUM_CLASSES];
  int init_data[NUM_VCS][NUM_CLASSES];
  int limit_hdr[NUM_VCS][NUM_CLASSES];
  int limit_data[NUM_VCS][NUM_CLASSES];
  int consumed_hdr[NUM_VCS][NUM_CLASSES];
  int consumed_data[NUM_VCS][NUM_CLASSES];
  credit_return_t returns[$];
  credit_return_t held[$];
  int return_delay = 40;
  bit vc1_was_enabled;

  bit in_tlp;
  beat_t beats[$];
  longint sop_cycle;
  int charge_vc;
  int charge_cls;
  int charge_data;

  // Statistics
  longint bytes;
  longint bytes_vc[NUM_VCS];
  longint tlps;
  longint nullified;
  longint nullified_cls[NUM_CLASSES];
  longint tlps_cls[NUM_CLASSES];
  int msg_count[bit [7:0]];

  function new(int port, bpsw_env env, virtual bpsw_dll_if vif);
    this.port = port;
    this.env = env;
    this.vif = vif;
    foreach (mode[v, c]) begin
      mode[v][c] = PC_FINITE;
      init_hdr[v][c] = 32;
      init_data[v][c] = 512;
    end
    restart();
  endfunction

  // Start flow control again from the initial limits
  function void restart();
    foreach (mode[v, c]) begin
      consumed_hdr[v][c] = 0;
      consumed_data[v][c] = 0;
      limit_hdr[v][c] = init_hdr[v][c] % (1 << FC_HDR_W);
      limit_data[v][c] = init_data[v][c] % (1 << FC_DATA_W);
    end
    returns = {};
    held = {};
    in_tlp = 0;
    beats = {};
    budget = 128;
  endfunction

  function void set_mode(int v, int c, pc_mode_e new_mode);
    mode[v][c] = new_mode;
    if (!(new_mode inside {PC_HOLD, PC_HOLD_DATA})) begin
      foreach (held[i]) begin
        held[i].when = 0;
        returns.push_back(held[i]);
      end
      held = {};
    end
  endfunction

  function void set_all(pc_mode_e new_mode);
    foreach (mode[v, c]) set_mode(v, c, new_mode);
  endfunction

  // Drive ready and credits for this cycle
  function void drive(longint cycle, bit in_reset);
    credit_return_t keep[$];
    bit vc1_on;

    // Enabling VC1 restarts its flow control from the initial limits
    vc1_on = env.model.port[port].vc1_enabled();
    if (vc1_on && !vc1_was_enabled) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        consumed_hdr[1][c] = 0;
        consumed_data[1][c] = 0;
        limit_hdr[1][c] = init_hdr[1][c] % (1 << FC_HDR_W);
        limit_data[1][c] = init_data[1][c] % (1 << FC_DATA_W);
      end
      returns = returns.find(item) with (item.vc != 1);
      held = held.find(item) with (item.vc != 1);
    end
    vc1_was_enabled = vc1_on;
    foreach (returns[i]) begin
      if (returns[i].when <= cycle) begin
        int v;
        int c;
        v = returns[i].vc;
        c = returns[i].cls;
        if (mode[v][c] == PC_HOLD) held.push_back(returns[i]);
        else if (mode[v][c] == PC_HOLD_DATA) begin
          credit_return_t data_part;
          data_part = returns[i];
          data_part.hdr = 0;
          held.push_back(data_part);
          limit_hdr[v][c] = (limit_hdr[v][c] + returns[i].hdr) % (1 << FC_HDR_W);
        end else begin
          limit_hdr[v][c] = (limit_hdr[v][c] + returns[i].hdr) % (1 << FC_HDR_W);
          limit_data[v][c] = (limit_data[v][c] + returns[i].data) % (1 << FC_DATA_W);
        end
      end else keep.push_back(returns[i]);
    end
    returns = keep;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        vif.pc_hdr[port][v][c] = FC_HDR_W'(limit_hdr[v][c]);
        vif.pc_data[port][v][c] = FC_DATA_W'(limit_data[v][c]);
        vif.pc_hdr_inf[port][v][c] = mode[v][c] == PC_INFINITE;
        vif.pc_data_inf[port][v][c] = mode[v][c] == PC_INFINITE;
      end
    end
    if (full_rate) budget = 128;
    else begin
      // Cap at two beats; a cap of one beat would drop the remainder and halve the rate
      budget += rate;
      if (budget > 256) budget = 256;
    end
    vif.tx_ready[port] = !in_reset && env.link[port] && budget >= 128;
  endfunction

  // Take the beat of this cycle, if any
  function void sample(longint cycle, bit in_reset);
    beat_t data;
    int dw_cnt;
    if (in_reset) begin
      if (vif.tx_valid[port] === 1'b1) env.fail($sformatf("port %0d: o_tx_valid during reset", port));
      return;
    end
    if (!env.link[port]) begin
      if (env.link_age[port] > 1 && vif.tx_valid[port] === 1'b1)
        env.fail($sformatf("port %0d: o_tx_valid while the link is down", port));
      in_tlp = 0;
      return;
    end
    if (in_tlp && vif.tx_valid[port] !== 1'b1)
      cover_hit(cover_point_e'(CV_GAP_VC0_P + NUM_CLASSES * charge_vc + charge_cls));
    if (vif.tx_valid[port] !== 1'b1 || vif.tx_ready[port] !== 1'b1) return;
    data = vif.tx_data[port];
    dw_cnt = vif.tx_eop[port] ? int'(vif.tx_dw_cnt[port]) : 8;
    if (vif.tx_eop[port] && (dw_cnt < 1 || dw_cnt > 8)) begin
      env.fail($sformatf("port %0d: end beat with dw_cnt %0d", port, dw_cnt));
      dw_cnt = 8;
    end
    budget -= 4 * 4 * dw_cnt;
    bytes += 4 * dw_cnt;
    if (vif.tx_nullify[port] && !vif.tx_eop[port])
      env.fail($sformatf("port %0d: nullify without eop", port));
    if (vif.tx_sop[port]) begin
      if (in_tlp) env.fail($sformatf("port %0d: start beat inside a TLP", port));
      in_tlp = 1;
      beats = {};
      sop_cycle = cycle;
      start_charge(data);
    end else if (!in_tlp) begin
      env.fail($sformatf("port %0d: beat outside a TLP", port));
      return;
    end
    bytes_vc[charge_vc] += 4 * dw_cnt;
    beats.push_back(data);
    if (beats.size() > MAX_TLP_CELLS) begin
      env.fail($sformatf("port %0d: TLP longer than %0d beats", port, MAX_TLP_CELLS));
      in_tlp = 0;
      return;
    end
    if (vif.tx_eop[port]) begin
      bpsw_tlp tlp;
      in_tlp = 0;
      if (vif.tx_nullify[port]) begin
        nullified++;
        nullified_cls[charge_cls]++;
        env.on_nullified(port, beats[0][127:0]);
        return;
      end
      commit_charge(cycle);
      tlp = new();
      tlp.from_beats(beats, dw_cnt);
      tlp.out_cycle = sop_cycle;
      if (tlp.is_msg()) begin
        if (msg_count.exists(tlp.msg_code)) msg_count[tlp.msg_code]++;
        else msg_count[tlp.msg_code] = 1;
      end
      tlps++;
      tlps_cls[charge_cls]++;
      env.on_egress(port, tlp, beats.size());
    end
  endfunction

  // Check partner credits when a TLP starts
  function void start_charge(beat_t data);
    bpsw_tlp head;
    beat_t one[$];
    one.push_back(data);
    head = new();
    head.from_beats(one, 8);
    charge_cls = head.cls();
    charge_vc = env.model.vc_of(port, head.tc);
    charge_data = head.has_data() ? (head.length_dw() + 3) / 4 : 0;
    if (mode[charge_vc][charge_cls] == PC_INFINITE) return;
    if (!credit_ok(limit_hdr[charge_vc][charge_cls], consumed_hdr[charge_vc][charge_cls], 1,
                   FC_HDR_W) ||
        !credit_ok(limit_data[charge_vc][charge_cls], consumed_data[charge_vc][charge_cls],
                   charge_data, FC_DATA_W))
      env.fail($sformatf("port %0d: TLP sent beyond partner credits (vc%0d class %0d): %s", port,
                         charge_vc, charge_cls, head.describe()));
  endfunction

  // Consume credits of a completed TLP and return them later
  function void commit_charge(longint cycle);
    credit_return_t item;
    int v;
    int c;
    v = charge_vc;
    c = charge_cls;
    if (mode[v][c] == PC_INFINITE) return;
    consumed_hdr[v][c] = (consumed_hdr[v][c] + 1) % (1 << FC_HDR_W);
    consumed_data[v][c] = (consumed_data[v][c] + charge_data) % (1 << FC_DATA_W);
    item.when = cycle + return_delay;
    item.vc = v;
    item.cls = c;
    item.hdr = 1;
    item.data = charge_data;
    returns.push_back(item);
  endfunction

  function int msgs_seen(bit [7:0] code);
    return msg_count.exists(code) ? msg_count[code] : 0;
  endfunction

  function int intx_seen();
    int total;
    total = 0;
    for (int code = 'h20; code < 'h28; code++) total += msgs_seen(8'(code));
    return total;
  endfunction

  // Raise a limit by hand
  function void grant(int v, int c, int hdr, int data);
    limit_hdr[v][c] = (limit_hdr[v][c] + hdr) % (1 << FC_HDR_W);
    limit_data[v][c] = (limit_data[v][c] + data) % (1 << FC_DATA_W);
  endfunction

  function int available_hdr(int v, int c);
    return (limit_hdr[v][c] - consumed_hdr[v][c] + (1 << FC_HDR_W)) % (1 << FC_HDR_W);
  endfunction

  function int available_data(int v, int c);
    return (limit_data[v][c] - consumed_data[v][c] + (1 << FC_DATA_W)) % (1 << FC_DATA_W);
  endfunction

  // Credits for a TLP of the class with the largest payload (32 data credits)
  function bit has_credit(int v, int c);
    if (mode[v][c] == PC_INFINITE) return 1;
    return available_hdr(v, c) >= 1 && available_data(v, c) >= (c == CLS_NP ? 1 : 32);
  endfunction

  // Link idle: ready for a beat and none in progress
  function bit idle();
    return vif.tx_ready[port] === 1'b1 && vif.tx_valid[port] !== 1'b1 && !in_tlp;
  endfunction
endclass

// Device or host behind a port: answers the non-posted requests it receives
typedef struct {
  bpsw_tlp req;
  int done_bytes;
  int total_bytes;
  longint ready;
} read_job_t;

class bpsw_completer;
  int port;
  bpsw_env env;
  read_job_t jobs[$];
  int latency_min = 8;
  int latency_max = 60;
  int max_chunk = 128;
  int queue_limit = 4;
  bit silent;

  // Draw nothing at random: fixed latency, oldest ready job first, payload from the request
  bit repeatable;

  function new(int port, bpsw_env env);
    this.port = port;
    this.env = env;
  endfunction

  function void accept(bpsw_tlp req, longint cycle);
    read_job_t job;
    if (silent) return;
    job.req = req;
    job.done_bytes = 0;
    job.ready = cycle + (repeatable ? latency_min : $urandom_range(latency_max, latency_min));
    case (req.kind)
      TK_MRD: job.total_bytes = bpsw_model::byte_span(req);
      TK_FETCHADD, TK_SWAP: job.total_bytes = 4 * req.length_dw();
      TK_CAS: job.total_bytes = 2 * req.length_dw();
      TK_IORD, TK_CFGRD0, TK_CFGRD1: job.total_bytes = 4;
      default: job.total_bytes = 0;
    endcase
    jobs.push_back(job);
  endfunction

  function bit [15:0] completer_id(bpsw_tlp req);
    if (req.is_cfg()) return req.tgt_id;
    if (port == 0) return 16'h0000;
    return {env.model.port[port].sec_bus(), 8'h00};
  endfunction

  // Emit at most one completion a cycle, picking among ready jobs
  function void step(longint cycle);
    int ready_jobs[$];
    int pick;
    bpsw_tlp cpl;
    int chunk;
    int start;
    if (jobs.size() == 0) return;
    if (env.rx[port].queued_class(CLS_CPL) >= queue_limit) return;
    foreach (jobs[i]) if (jobs[i].ready <= cycle) ready_jobs.push_back(i);
    if (ready_jobs.size() == 0) return;
    pick = repeatable ? ready_jobs[0] : ready_jobs[$urandom_range(ready_jobs.size() - 1)];
    cpl = new();
    cpl.tc = jobs[pick].req.tc;
    cpl.ro = jobs[pick].req.ro;
    cpl.ns = jobs[pick].req.ns;
    cpl.ido = jobs[pick].req.ido;
    cpl.req_id = jobs[pick].req.req_id;
    cpl.tag = jobs[pick].req.tag;
    cpl.tag_hi = jobs[pick].req.tag_hi;
    cpl.cpl_id = completer_id(jobs[pick].req);
    cpl.status = CPL_SC;
    cpl.io_cfg_cpl = jobs[pick].req.kind inside {TK_IORD, TK_IOWR, TK_CFGRD0, TK_CFGWR0,
                                                  TK_CFGRD1, TK_CFGWR1};
    if (jobs[pick].total_bytes == 0) begin
      cpl.kind = TK_CPL;
      cpl.len_dw = 0;
      cpl.byte_count = 4;
      cpl.lower_addr = 0;
      jobs.delete(pick);
    end else if (jobs[pick].req.kind != TK_MRD) begin
      cpl.kind = TK_CPLD;
      cpl.len_dw = 11'(jobs[pick].total_bytes / 4);
      cpl.byte_count = 12'(jobs[pick].total_bytes);
      cpl.lower_addr = 0;
      jobs.delete(pick);
    end else begin
      start = int'(jobs[pick].req.addr[11:0]) + jobs[pick].done_bytes;
      chunk = 64 - (start % 64);
      while (!repeatable && chunk + 64 <= max_chunk && $urandom_range(1)) chunk += 64;
      if (chunk > jobs[pick].total_bytes - jobs[pick].done_bytes)
        chunk = jobs[pick].total_bytes - jobs[pick].done_bytes;
      cpl.kind = TK_CPLD;
      cpl.len_dw = 11'((start % 4 + chunk + 3) / 4);
      cpl.byte_count = 12'(jobs[pick].total_bytes - jobs[pick].done_bytes);
      cpl.lower_addr = 7'(start);
      jobs[pick].done_bytes += chunk;
      jobs[pick].ready = cycle + (repeatable ? 2 : $urandom_range(6));
      if (jobs[pick].done_bytes >= jobs[pick].total_bytes) jobs.delete(pick);
    end
    cpl.fill();
    if (repeatable)
      foreach (cpl.payload[i]) cpl.payload[i] = 8'(i + cpl.byte_count + {cpl.tag_hi, cpl.tag});
    env.send(port, cpl);
  endfunction

  function bit idle();
    return jobs.size() == 0;
  endfunction
endclass
