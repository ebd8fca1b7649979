// Transaction-level reference model

// Configuration space offsets
localparam int CFG_ID = 'h00;
localparam int CFG_COMMAND = 'h04;
localparam int CFG_BUS = 'h18;
localparam int CFG_MEM = 'h20;
localparam int CFG_PF = 'h24;
localparam int CFG_PF_BASE_HI = 'h28;
localparam int CFG_PF_LIMIT_HI = 'h2c;
localparam int CFG_CAP_PTR = 'h34;
localparam int CFG_DEVCTL = 'h48;
localparam int CFG_LINKSTA = 'h50;
localparam int CFG_DEVCTL2 = 'h68;
localparam int CFG_VC0_CTRL = 'h114;
localparam int CFG_VC1_CTRL = 'h120;
localparam int CFG_VSEC_ROUTE = 'h148;
localparam int CFG_VSEC_WEIGHT = 'h14c;
localparam int CFG_VSEC_STATUS = 'h150;
localparam int CFG_VSEC_CONTAIN = 'h158;
localparam int CFG_VSEC_CONTAINED = 'h15c;

// Message codes
localparam bit [7:0] MSG_PME_TURN_OFF = 8'h19;
localparam bit [7:0] MSG_PME_TO_ACK = 8'h1b;

// Block identity defaults
localparam bit [15:0] VENDOR_ID = 16'hfffe;
localparam bit [15:0] DEVICE_ID = 16'h0032;
localparam bit [7:0] REVISION_ID = 8'h00;

// Capability offsets found by the capability walk
int cap_pcie = 'h40;
int cap_vc = 'h100;
int cap_vendor = 'h140;

// Register description: read-only value, writable mask, reset of the writable bits
typedef struct {
  bit [31:0] ro;
  bit [31:0] rw;
  bit [31:0] reset;
  bit [31:0] unknown;
} reg_desc_t;

// Mirror of one port function
class bpsw_port_state;
  int port;
  bit [31:0] regs[int];
  bit link_up;
  bit contained;

  // Link-downs of the port, which a request takes at its first beat as its UR completion's stamp
  int link_downs;

  function new(int port);
    this.port = port;
  endfunction

  // Register map of the Configuration registers document
  function reg_desc_t describe_reg(int offset);
    reg_desc_t d;
    bit downstream;
    downstream = port != 0;
    d.ro = 0;
    d.rw = 0;
    d.reset = 0;
    d.unknown = 0;
    case (offset)
      'h00: d.ro = {DEVICE_ID, VENDOR_ID};
      'h04: begin
        d.ro = 32'h0010_0000;
        d.rw = 32'h0000_0146;
      end
      'h08: d.ro = {24'h060400, REVISION_ID};
      'h0c: begin
        d.ro = 32'h0001_0000;
        d.rw = 32'h0000_00ff;
      end
      'h18: d.rw = 32'h00ff_ffff;
      'h20: begin
        d.rw = 32'hfff0_fff0;
        d.reset = 32'h0000_fff0;
      end
      'h24: begin
        d.ro = 32'h0001_0001;
        d.rw = 32'hfff0_fff0;
        d.reset = 32'h0000_fff0;
      end
      'h28: begin
        d.rw = 32'hffff_ffff;
        d.reset = 32'hffff_ffff;
      end
      'h2c: d.rw = 32'hffff_ffff;
      'h34: d.ro = 32'h40;
      'h3c: d.rw = 32'h0003_00ff;
      'h40: d.ro = downstream ? 32'h0062_0010 : 32'h0052_0010;
      'h44: d.ro = 32'h0000_8002;
      'h48: begin
        d.rw = 32'h0000_78ff;
        d.reset = 32'h0000_2810;
      end
      'h4c: d.ro = {8'(port), 24'h10_0045};
      'h50: begin
        d.ro = 32'h0045_0000 | (link_up ? 32'h2000_0000 : 32'h0);
        d.rw = 32'h0000_00c0;
      end
      'h64: d.ro = 32'h0011_0000;
      'h68: d.rw = 32'h0000_0300;
      'h6c: d.ro = 32'h0000_003e;
      'h70: d.ro = 32'h0000_0005;
      'h100: d.ro = 32'h1401_0002;
      'h104: d.ro = 32'h0000_0011;
      'h108: d.ro = 32'h0000_0001;
      'h110: d.ro = 32'h0000_0001;
      'h114: d.ro = {1'b1, 4'b0, 3'd0, 16'h0, ~vc1_map(), 1'b1};
      'h11c: d.ro = 32'h0000_0001;
      'h120: begin
        d.ro = 32'h0100_0000;
        d.rw = 32'h8000_00fe;
      end
      'h140: d.ro = 32'h0001_000b;
      'h144: d.ro = 32'h04c1_0001;
      'h148: d.rw = downstream ? 32'h0000_0007 : 32'h0;
      'h14c: d.rw = 32'h0000_0f0f;
      'h150: d.unknown = 32'h0000_01ff;
      'h154: d.rw = 32'h0000_007f;
      'h158: d.rw = downstream ? 32'h0000_003f : 32'h0;
      'h15c: d.ro = {31'b0, contained};
      'h160, 'h164, 'h168, 'h16c, 'h170, 'h174: d.unknown = 32'hffff_ffff;
      'h178: d.rw = downstream ? 32'h0 : 32'h0000_0001;
      'h17c: d.rw = downstream ? 32'h0 : 32'hffff_fffc;
      'h180, 'h184: d.rw = downstream ? 32'h0 : 32'hffff_ffff;
      'h188: d.unknown = downstream ? 32'h0 : 32'hffff_ffff;
      default: ;
    endcase
    return d;
  endfunction

  function void reset();
    regs.delete();
    contained = 0;
  endfunction

  function bpsw_port_state clone();
    bpsw_port_state other;
    other = new(port);
    other.regs = regs;
    other.link_up = link_up;
    other.contained = contained;
    other.link_downs = link_downs;
    return other;
  endfunction

  // Writable bits as stored
  function bit [31:0] stored(int offset);
    reg_desc_t d;
    d = describe_reg(offset);
    return regs.exists(offset) ? regs[offset] : d.reset;
  endfunction

  function bit [31:0] read(int offset);
    reg_desc_t d;
    d = describe_reg(offset);
    return d.ro | (stored(offset) & d.rw);
  endfunction

  // Bits whose read value the model cannot predict
  function bit [31:0] unknown_mask(int offset);
    reg_desc_t d;
    d = describe_reg(offset);
    return d.unknown;
  endfunction

  // Apply a configuration write with byte enables
  function void write(int offset, bit [3:0] be, bit [31:0] value);
    bit [31:0] mask;
    bit [31:0] old;
    reg_desc_t d;
    d = describe_reg(offset);
    for (int b = 0; b < 4; b++) mask[8*b+:8] = be[b] ? 8'hff : 8'h00;
    old = stored(offset);

    // Max Payload Size keeps its value on a code above 512 bytes
    if (offset == CFG_DEVCTL && be[0] && value[7:5] > 3'd2) value[7:5] = old[7:5];
    regs[offset] = (old & ~(mask & d.rw)) | (value & mask & d.rw);

    // Contain and release
    if (offset == CFG_VSEC_CONTAIN && be[3] && value[31] && port != 0) contained = 1;
    if (offset == CFG_VSEC_CONTAINED && be[0] && value[0]) contained = 0;
  endfunction

  function bit [7:1] vc1_map();
    bit [31:0] vc1;
    vc1 = stored(CFG_VC1_CTRL);
    return vc1[31] ? vc1[7:1] : 7'h0;
  endfunction

  function bit mem_en();
    return read(CFG_COMMAND)[1];
  endfunction

  function bit bus_master();
    return read(CFG_COMMAND)[2];
  endfunction

  function bit [7:0] sec_bus();
    return read(CFG_BUS)[15:8];
  endfunction

  function bit [7:0] sub_bus();
    return read(CFG_BUS)[23:16];
  endfunction

  function bit in_mem_window(bit [63:0] addr);
    bit [11:0] base;
    bit [11:0] limit;
    base = read(CFG_MEM)[15:4];
    limit = read(CFG_MEM)[31:20];
    if (addr[63:32] != 0 || base > limit) return 0;
    return addr[31:20] >= base && addr[31:20] <= limit;
  endfunction

  function bit in_pf_window(bit [63:0] addr);
    bit [43:0] base;
    bit [43:0] limit;
    base = {read(CFG_PF_BASE_HI), read(CFG_PF)[15:4]};
    limit = {read(CFG_PF_LIMIT_HI), read(CFG_PF)[31:20]};
    if (base > limit) return 0;
    return addr[63:20] >= base && addr[63:20] <= limit;
  endfunction

  // Windows decode whatever the Command register holds
  function bit in_window(bit [63:0] addr);
    return in_mem_window(addr) || in_pf_window(addr);
  endfunction

  function bit in_bus_range(bit [7:0] bus);
    return bus >= sec_bus() && bus <= sub_bus() && sec_bus() <= sub_bus();
  endfunction

  function int mps_bytes();
    return 128 << read(CFG_DEVCTL)[7:5];
  endfunction

  function bit ro_en();
    return read(CFG_DEVCTL)[4];
  endfunction

  function bit ido_req_en();
    return read(CFG_DEVCTL2)[8];
  endfunction

  function bit ido_cpl_en();
    return read(CFG_DEVCTL2)[9];
  endfunction

  function bit req_redirect();
    return read(CFG_VSEC_ROUTE)[0];
  endfunction

  function bit cpl_redirect();
    return read(CFG_VSEC_ROUTE)[1];
  endfunction

  function bit src_valid();
    return read(CFG_VSEC_ROUTE)[2];
  endfunction

  function bit vc1_enabled();
    return stored(CFG_VC1_CTRL)[31];
  endfunction

  function int vc_of_tc(bit [2:0] tc);
    bit [7:1] map;
    if (tc == 0) return 0;
    map = vc1_map();
    return map[tc] ? 1 : 0;
  endfunction

  // Contained or link down
  function bit blocked();
    return contained || !link_up;
  endfunction

  // A UR completion stamped with an older link is dropped, until the 3-bit count wraps
  function bit old_link(int stamp);
    return link_downs - stamp inside {[1 : 7]};
  endfunction
endclass

// One predicted delivery
class bpsw_expect;
  bpsw_tlp tlp;
  int egress;
  int ingress;
  int serial;
  longint in_cycle;
  int vc;
  int in_vc;
  int in_downs;
  longint stall_start;
  longint progress_wait;
  bit progress_open;
  bit progress_flagged;
  longint open_wait;
  bit stress_open;
  longint stress_open_cycle;
  bit stress_flagged;
  bit optional;
  bit cpl_io_cfg;
  bit ro_honored;
  bit ido_honored;
  bit bound_flagged;
  bit cfg_cpl;
  bit [31:0] data_mask = 32'hffff_ffff;

  // Port and link-down count of the request that a UR completion answers
  int req_port = -1;
  int req_downs;

  // Alternative outcomes: one side of the group must arrive, the other never
  int group;
  int side;

  // Cover points settled when the TLP leaves
  int path = -1;
  bit rebind_occasion;
  bit flow_collision;
endclass

typedef enum int {
  OUT_FWD,
  OUT_BCAST,
  OUT_LOCAL_CFG,
  OUT_UR,
  OUT_DROP,
  OUT_INTX,
  OUT_GATHER
} outcome_e;

class bpsw_model;
  int num_ports;
  bpsw_port_state port[];
  bit [7:0] up_bus;
  bit [4:0] up_dev;

  function new(int num_ports);
    this.num_ports = num_ports;
    port = new[num_ports];
    foreach (port[p]) port[p] = new(p);
    reset();
  endfunction

  // Return every function to its reset state
  function void reset();
    foreach (port[p]) port[p].reset();
    up_bus = 0;
    up_dev = 0;
    intx_reset();
    gather_reset();
  endfunction

  // Copy of the configuration, for the other side of a write in flight
  function bpsw_model clone();
    bpsw_model other;
    other = new(num_ports);
    foreach (port[p]) other.port[p] = port[p].clone();
    other.up_bus = up_bus;
    other.up_dev = up_dev;
    return other;
  endfunction

  // INTx wires of the upstream port: the OR of every downstream port's wire after the swizzle
  bit intx_wire[MAX_PORTS][4];
  bit intx_up[4];

  function void intx_reset();
    intx_wire = '{default: 0};
    intx_up = '{default: 0};
  endfunction

  function int intx_line(int ingress, bit [1:0] line);
    return (int'(line) + ingress - 1) % 4;
  endfunction

  // Take an INTx message; returns the upstream message code to send, or -1
  function int intx_update(int ingress, bit [7:0] code);
    int line;
    bit any;
    line = intx_line(ingress, code[1:0]);
    intx_wire[ingress][line] = !code[2];
    any = 0;
    foreach (intx_wire[p]) any |= intx_wire[p][line];
    if (any == intx_up[line]) return -1;
    intx_up[line] = any;
    return any ? 32'h20 + line : 32'h24 + line;
  endfunction

  // PME_TO_Ack gather over the downstream ports whose links were up when it opened
  bit gather_open;
  bit gather_counts[int];

  function void gather_reset();
    gather_open = 0;
    gather_counts.delete();
  endfunction

  // Take an ack, or a link-down with 'ingress' below 0; returns 1 when the gather completes
  function bit gather_update(int ingress);
    if (ingress > 0 && !gather_open) begin
      gather_open = 1;
      for (int p = 1; p < num_ports; p++) if (port[p].link_up) gather_counts[p] = 1;
    end
    if (!gather_open) return 0;
    if (ingress > 0 && gather_counts.exists(ingress)) gather_counts.delete(ingress);
    for (int p = 1; p < num_ports; p++)
      if (!port[p].link_up && gather_counts.exists(p)) gather_counts.delete(p);
    if (gather_counts.size() != 0) return 0;
    gather_open = 0;
    return 1;
  endfunction

  // Wires of a port whose link goes down fall; collect the upstream codes to send
  function void intx_link_down(int ingress, ref int codes[$]);
    for (int w = 0; w < 4; w++) begin
      int code;
      code = intx_update(ingress, 8'(8'h24 + w));
      if (code >= 0) codes.push_back(code);
    end
  endfunction

  function bit [15:0] port_id(int p);
    if (p == 0) return {up_bus, up_dev, 3'b000};
    return {port[0].sec_bus(), 5'(p - 1), 3'b000};
  endfunction

  // Downstream port whose windows hold the address, or -1
  function int mem_target(bit [63:0] addr);
    for (int p = 1; p < num_ports; p++) if (port[p].in_window(addr)) return p;
    return -1;
  endfunction

  function int bus_target(bit [7:0] bus);
    for (int p = 1; p < num_ports; p++) if (port[p].in_bus_range(bus)) return p;
    return -1;
  endfunction

  function int vc_of(int p, bit [2:0] tc);
    return port[p].vc_of_tc(tc);
  endfunction

  // Route a memory-addressed request or message
  function outcome_e route_mem(bpsw_tlp tlp, int ingress, output int egress);
    int target;
    bit gated;
    gated = !tlp.is_msg();
    target = mem_target(tlp.addr);
    egress = -1;

    // Find the egress by the windows alone
    if (ingress == 0) begin
      if (target < 0) return OUT_UR;
    end else begin
      if (target == ingress) return OUT_UR;
      if (target < 0 && port[0].in_window(tlp.addr)) return OUT_UR;
      if (target < 0 || port[ingress].req_redirect()) target = 0;
    end

    // Apply the enables of the bridges the request crosses
    if (gated && !enables_pass(ingress, target)) return OUT_UR;
    egress = target;
    return OUT_FWD;
  endfunction

  // Memory Space Enable gates primary to secondary, Bus Master Enable the reverse
  function bit enables_pass(int ingress, int egress);
    if (ingress == 0) return port[0].mem_en() && port[egress].mem_en();
    if (egress == 0) return port[ingress].bus_master() && port[0].bus_master();
    return port[ingress].bus_master() && port[egress].mem_en();
  endfunction

  // Route by the bus number of an ID
  function outcome_e route_id(bit [7:0] bus, int ingress, bit is_cpl, output int egress);
    int target;
    target = bus_target(bus);
    egress = -1;
    if (ingress == 0) begin
      if (target < 0) return OUT_UR;
      egress = target;
      return OUT_FWD;
    end
    if (port[ingress].in_bus_range(bus)) return OUT_UR;
    if (target > 0) begin
      egress = (is_cpl && port[ingress].cpl_redirect()) ? 0 : target;
      return OUT_FWD;
    end
    if (port[0].in_bus_range(bus)) return OUT_UR;
    egress = 0;
    return OUT_FWD;
  endfunction

  // Route a configuration request from port 0
  function outcome_e route_cfg(bpsw_tlp tlp, int ingress, output int egress, output bit to_type0);
    bit [7:0] bus;
    bit [4:0] dev;
    bit [2:0] fn;
    int target;
    {bus, dev, fn} = tlp.tgt_id;
    egress = -1;
    to_type0 = 0;
    if (ingress != 0) return OUT_UR;
    if (tlp.kind inside {TK_CFGRD0, TK_CFGWR0}) begin
      if (fn != 0) return OUT_UR;
      egress = 0;
      return OUT_LOCAL_CFG;
    end
    if (bus == port[0].sec_bus()) begin
      if (fn != 0 || int'(dev) + 1 >= num_ports) return OUT_UR;
      egress = int'(dev) + 1;
      return OUT_LOCAL_CFG;
    end
    if (bus <= port[0].sec_bus() || bus > port[0].sub_bus()) return OUT_UR;
    target = bus_target(bus);
    if (target < 0) return OUT_UR;
    if (bus == port[target].sec_bus()) begin
      if (dev != 0) return OUT_UR;
      to_type0 = 1;
    end
    egress = target;
    return OUT_FWD;
  endfunction

  // Decide what becomes of a TLP arriving at a port
  function outcome_e route(bpsw_tlp tlp, int ingress, output int egress, output bit to_type0);
    outcome_e outcome;
    egress = -1;
    to_type0 = 0;

    // Source validation of requests from a downstream port
    if (ingress != 0 && !tlp.is_cpl() && port[ingress].src_valid() &&
        !port[ingress].in_bus_range(tlp.req_id[15:8]))
      return OUT_UR;
    case (tlp.kind)
      TK_MRD, TK_MWR, TK_FETCHADD, TK_SWAP, TK_CAS: outcome = route_mem(tlp, ingress, egress);
      TK_IORD, TK_IOWR: outcome = OUT_UR;
      TK_CFGRD0, TK_CFGWR0, TK_CFGRD1, TK_CFGWR1:
      return route_cfg(tlp, ingress, egress, to_type0);
      TK_CPL, TK_CPLD: outcome = route_id(tlp.req_id[15:8], ingress, 1, egress);
      TK_MSG, TK_MSGD: begin
        case (tlp.msg_route)
          MRT_TO_RC: begin
            if (ingress == 0) return OUT_DROP;
            egress = 0;
            outcome = OUT_FWD;
          end
          MRT_GATHER: begin
            if (ingress == 0) return OUT_DROP;
            if (tlp.msg_code == MSG_PME_TO_ACK) return OUT_GATHER;
            egress = 0;
            outcome = OUT_FWD;
          end
          MRT_BY_ADDR: outcome = route_mem(tlp, ingress, egress);
          MRT_BY_ID: outcome = route_id(tlp.msg_dw2[31:24], ingress, 0, egress);
          MRT_BCAST: return (ingress == 0) ? OUT_BCAST : OUT_DROP;
          MRT_LOCAL: begin
            if (!is_intx(tlp) || ingress == 0) return OUT_DROP;
            return OUT_INTX;
          end
          default: return OUT_DROP;
        endcase
      end
      default: return OUT_DROP;
    endcase

    // A contained or downed egress takes no new TLPs, nor one for its disabled VC1
    if (outcome == OUT_FWD && (port[egress].blocked() || tc_disabled(tlp, egress)))
      outcome = OUT_UR;
    return outcome;
  endfunction

  // A TC in VC1's map while VC1 is disabled belongs to no enabled VC
  function bit tc_disabled(bpsw_tlp tlp, int ingress);
    bit [31:0] vc1;
    vc1 = port[ingress].stored(CFG_VC1_CTRL);
    return tlp.tc != 0 && !vc1[31] && vc1[tlp.tc];
  endfunction

  static function bit is_intx(bpsw_tlp tlp);
    return tlp.is_msg() && tlp.msg_code[7:3] == 5'b00100;
  endfunction

  // Malformed checks of the Interface document
  function bit malformed(bpsw_tlp tlp, int ingress);
    if (tlp.kind == TK_UNKNOWN) return 1;
    if (tlp.fmt_override >= 0) return 1;
    if (tlp.body_dw >= 0 && tlp.body_dw != tlp.payload_dw_field()) return 1;
    if (tlp.has_data() && tlp.length_dw() * 4 > port[ingress].mps_bytes()) return 1;
    if (tlp.is_mem_req() && (int'(tlp.addr[11:0]) + 4 * tlp.length_dw()) > 4096) return 1;
    if (tlp.kind inside {TK_IORD, TK_IOWR, TK_CFGRD0, TK_CFGWR0, TK_CFGRD1, TK_CFGWR1}) begin
      if (tlp.length_dw() != 1 || tlp.last_be != 0) return 1;
    end
    if (tlp.kind inside {TK_MRD, TK_MWR}) begin
      if (tlp.length_dw() == 1 && tlp.last_be != 0) return 1;
      if (tlp.length_dw() > 1 && (tlp.first_be == 0 || tlp.last_be == 0)) return 1;
      if (tlp.length_dw() >= 3 && (!(tlp.first_be inside {4'hf, 4'he, 4'hc, 4'h8}) ||
                                   !(tlp.last_be inside {4'hf, 4'h7, 4'h3, 4'h1})))
        return 1;
    end
    if (tlp.kind inside {TK_FETCHADD, TK_SWAP} && !(tlp.length_dw() inside {1, 2})) return 1;
    if (tlp.kind == TK_CAS && !(tlp.length_dw() inside {2, 4, 8})) return 1;
    if (is_intx(tlp) && tlp.msg_route != MRT_LOCAL) return 1;
    if (tlp.is_msg() && tlp.msg_route == MRT_BCAST && ingress != 0) return 1;
    if (tc_disabled(tlp, ingress)) return 1;
    return 0;
  endfunction

  // Serve a configuration request and build its completion
  function bpsw_tlp local_cfg(bpsw_tlp req, int function_port, output bit [31:0] mask);
    bpsw_tlp cpl;
    int offset;
    offset = 4 * int'(req.reg_num);
    mask = 32'h0;
    if (req.kind inside {TK_CFGWR0, TK_CFGWR1}) begin
      bit [31:0] value;
      value = {req.payload[3], req.payload[2], req.payload[1], req.payload[0]};
      if (req.kind == TK_CFGWR0 && function_port == 0) begin
        up_bus = req.tgt_id[15:8];
        up_dev = req.tgt_id[7:3];
      end
      port[function_port].write(offset, req.first_be, value);
    end
    cpl = new();
    cpl.kind = req.kind inside {TK_CFGRD0, TK_CFGRD1} ? TK_CPLD : TK_CPL;
    cpl.len_dw = cpl.kind == TK_CPLD ? 1 : 0;
    cpl.tc = req.tc;
    cpl.ro = req.ro;
    cpl.ns = req.ns;
    cpl.cpl_id = port_id(function_port);
    cpl.req_id = req.req_id;
    cpl.tag = req.tag;
    cpl.tag_hi = req.tag_hi;
    cpl.status = CPL_SC;
    cpl.byte_count = 4;
    cpl.lower_addr = 0;
    cpl.from_switch = 1;
    if (cpl.kind == TK_CPLD) begin
      bit [31:0] value;
      value = port[function_port].read(offset);
      mask = ~port[function_port].unknown_mask(offset);
      cpl.payload = new[4];
      for (int b = 0; b < 4; b++) cpl.payload[b] = value[8*b+:8];
    end
    return cpl;
  endfunction

  // Message that the upstream port sends for collapsed INTx or a gathered PME_TO_Ack
  function bpsw_tlp upstream_message(bit [7:0] code, bit [2:0] routing);
    bpsw_tlp msg;
    msg = new();
    msg.kind = TK_MSG;
    msg.len_dw = 0;
    msg.msg_route = routing;
    msg.msg_code = code;
    msg.req_id = port_id(0);
    msg.from_switch = 1;
    return msg;
  endfunction

  // Unsupported Request completion
  function bpsw_tlp ur_completion(bpsw_tlp req, int completer_port);
    bpsw_tlp cpl;
    cpl = new();
    cpl.kind = TK_CPL;
    cpl.len_dw = 0;
    cpl.tc = req.tc;
    cpl.ro = req.ro;
    cpl.ns = req.ns;
    cpl.ido = 0;
    cpl.cpl_id = port_id(completer_port);
    cpl.req_id = req.req_id;
    cpl.tag = req.tag;
    cpl.tag_hi = req.tag_hi;
    cpl.status = CPL_UR;
    cpl.byte_count = 4;
    cpl.lower_addr = 0;
    cpl.from_switch = 1;
    return cpl;
  endfunction

  // Bytes covered by the byte enables of a memory read
  static function int byte_span(bpsw_tlp req);
    int len;
    int first_skip;
    int last_skip;
    len = req.length_dw();
    first_skip = 0;
    last_skip = 0;
    if (len == 1) begin
      int lo;
      int hi;
      if (req.first_be == 0) return 1;
      lo = 0;
      while (!req.first_be[lo]) lo++;
      hi = 3;
      while (!req.first_be[hi]) hi--;
      return hi - lo + 1;
    end
    if (req.first_be != 0) while (!req.first_be[first_skip]) first_skip++;
    if (req.last_be != 0) while (!req.last_be[3-last_skip]) last_skip++;
    return 4 * len - first_skip - last_skip;
  endfunction
endclass
