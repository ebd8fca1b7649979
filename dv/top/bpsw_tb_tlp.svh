// TLP item

typedef enum int {
  TK_MRD,
  TK_MWR,
  TK_IORD,
  TK_IOWR,
  TK_CFGRD0,
  TK_CFGWR0,
  TK_CFGRD1,
  TK_CFGWR1,
  TK_MSG,
  TK_MSGD,
  TK_CPL,
  TK_CPLD,
  TK_FETCHADD,
  TK_SWAP,
  TK_CAS,
  TK_UNKNOWN
} tb_kind_e;

typedef bit [255:0] beat_t;

class bpsw_tlp;

  // Header fields
  rand tb_kind_e kind;
  rand bit addr64;
  rand bit [2:0] tc;
  rand bit ro;
  bit ns;
  rand bit ido;
  rand bit ep;
  bit td;
  bit [10:0] len_dw;
  bit [15:0] req_id;
  bit [7:0] tag;
  bit [1:0] tag_hi;
  bit th;
  bit ln;
  bit [1:0] at;
  bit [1:0] ph;
  bit [3:0] first_be;
  bit [3:0] last_be;
  bit [63:0] addr;
  bit [15:0] tgt_id;
  bit [9:0] reg_num;
  rand bit [2:0] msg_route;
  bit [7:0] msg_code;
  bit [31:0] msg_dw2;
  bit [31:0] msg_dw3;
  bit [15:0] cpl_id;
  bit [2:0] status;
  bit bcm;
  bit [11:0] byte_count;
  bit [6:0] lower_addr;
  bit [7:0] payload[];

  // Length of the body, kept apart from the length field so malformed TLPs can be built
  int body_dw = -1;

  // Fmt forced on the wire, for headers whose format the type does not allow
  int fmt_override = -1;

  // Header sent as given, for prefixes and reserved formats; a raw TLP has the kind TK_UNKNOWN
  // and is charged to raw_class by the partner, or has no class when raw_class is negative
  bit raw;
  bit [31:0] raw_dw[4];
  int raw_class = -1;

  // Bookkeeping
  int serial;
  int src_port = -1;
  longint in_cycle;
  longint out_cycle;
  bit from_switch;
  bit io_cfg_cpl;

  // Header choices; sizes follow the kind in post_randomize
  int unsigned max_payload_dw = 128;
  constraint c_kind_dist {
    kind dist {
      TK_MRD := 20,
      TK_MWR := 30,
      TK_IORD := 2,
      TK_IOWR := 2,
      TK_MSG := 3,
      TK_MSGD := 3,
      TK_FETCHADD := 2,
      TK_SWAP := 2,
      TK_CAS := 2
    };
  }
  constraint c_attr {
    tc dist {0 := 6, [1 : 7] := 2};
    ido dist {0 := 3, 1 := 1};
    ep dist {0 := 30, 1 := 1};
  }
  constraint c_msg {msg_route inside {MRT_TO_RC, MRT_BY_ID, MRT_LOCAL};}

  // Pick the length for the kind, then fill
  function void post_randomize();
    case (kind)
      TK_MWR, TK_MSGD: len_dw = 11'(random_length(max_payload_dw));
      TK_MRD: len_dw = 11'(random_length(1024));
      TK_FETCHADD, TK_SWAP: len_dw = 11'($urandom_range(1, 2));
      TK_CAS: len_dw = 11'(2 << $urandom_range(2));
      TK_MSG, TK_CPL: len_dw = 0;
      default: len_dw = 1;
    endcase
    if (kind inside {TK_IORD, TK_IOWR, TK_CFGRD0, TK_CFGWR0, TK_CFGRD1, TK_CFGWR1}) begin
      tc = 0;
      ro = 0;
      ns = 0;
      ido = 0;
    end
    fill();
  endfunction

  // Mostly short, some long, a few at the limit
  static function int random_length(int limit);
    int pick;
    pick = $urandom_range(99);
    if (pick < 50) return $urandom_range(1, limit < 16 ? limit : 16);
    if (pick < 90) return $urandom_range(1, limit);
    return limit;
  endfunction

  // Size and fill the payload with a recognizable pattern
  function void fill();
    int bytes;
    bytes = has_data() ? int'(len_dw) * 4 : 0;
    payload = new[bytes];
    for (int i = 0; i < bytes; i++) payload[i] = 8'($urandom);
    first_be = 4'hf;
    last_be = (len_dw > 1 && is_mem_req()) ? 4'hf : 4'h0;
    if (kind inside {TK_IORD, TK_IOWR, TK_CFGRD0, TK_CFGWR0, TK_CFGRD1, TK_CFGWR1}) last_be = 4'h0;
    if (kind inside {TK_FETCHADD, TK_SWAP, TK_CAS}) begin
      first_be = 4'hf;
      last_be = 4'h0;
    end
    if (kind == TK_MSG || kind == TK_MSGD) begin
      msg_code = 8'h7f;
      msg_dw3 = 32'($urandom);
    end
  endfunction

  function bit has_data();
    return kind inside {TK_MWR, TK_IOWR, TK_CFGWR0, TK_CFGWR1, TK_MSGD, TK_CPLD, TK_FETCHADD,
                        TK_SWAP, TK_CAS};
  endfunction

  function bit is_mem_req();
    return kind inside {TK_MRD, TK_MWR, TK_FETCHADD, TK_SWAP, TK_CAS};
  endfunction

  function bit is_cfg();
    return kind inside {TK_CFGRD0, TK_CFGWR0, TK_CFGRD1, TK_CFGWR1};
  endfunction

  function bit is_cpl();
    return kind inside {TK_CPL, TK_CPLD};
  endfunction

  function bit is_msg();
    return kind inside {TK_MSG, TK_MSGD};
  endfunction

  function bit is_atomic();
    return kind inside {TK_FETCHADD, TK_SWAP, TK_CAS};
  endfunction

  function cls_e cls();
    if (raw && raw_class >= 0) return cls_e'(raw_class);
    if (kind inside {TK_MWR, TK_MSG, TK_MSGD}) return CLS_P;
    if (is_cpl()) return CLS_CPL;
    return CLS_NP;
  endfunction

  // Reserved Fmt and Type, or two or more prefixes
  function bit no_class();
    return kind == TK_UNKNOWN && !(raw && raw_class >= 0);
  endfunction

  function bit four_dw();
    if (is_msg()) return 1;
    if (is_mem_req()) return addr64;
    return 0;
  endfunction

  // Length field value in DW, 1024 coded as 0
  function int length_dw();
    if (len_dw[9:0] == 0 && (has_data() || kind == TK_MRD)) return 1024;
    return int'(len_dw[9:0]);
  endfunction

  function int payload_dw();
    if (body_dw >= 0) return body_dw;
    return has_data() ? int'(len_dw) : 0;
  endfunction

  // Credits in PCIe units
  // Credits follow the Length field, also for a TLP built with a length fault
  function int data_credits();
    return (payload_dw_field() + 3) / 4;
  endfunction

  function int beats();
    return (16 + 4 * payload_dw() + 31) / 32;
  endfunction

  // Header DWs in diagram bit order, DW3 zero for a 3-DW header
  function void header(output bit [31:0] dw[4]);
    bit [2:0] fmt;
    bit [4:0] typ;
    if (raw) begin
      dw = raw_dw;
      return;
    end
    fmt = {1'b0, has_data(), four_dw()};
    if (fmt_override >= 0) fmt = 3'(fmt_override);
    case (kind)
      TK_MRD, TK_MWR: typ = TYP_MEM;
      TK_IORD, TK_IOWR: typ = TYP_IO;
      TK_CFGRD0, TK_CFGWR0: typ = TYP_CFG0;
      TK_CFGRD1, TK_CFGWR1: typ = TYP_CFG1;
      TK_MSG, TK_MSGD: typ = {TYP_MSG_HI, msg_route};
      TK_CPL, TK_CPLD: typ = TYP_CPL;
      TK_FETCHADD: typ = TYP_FETCH_ADD;
      TK_SWAP: typ = TYP_SWAP;
      TK_CAS: typ = TYP_CAS;
      default: typ = 5'b11111;
    endcase
    dw[0] = {fmt, typ, tag_hi[1], tc, tag_hi[0], ido, ln, th, td, ep, ro, ns, at, len_dw[9:0]};
    dw[3] = 0;
    if (is_cpl()) begin
      dw[1] = {cpl_id, status, bcm, byte_count};
      dw[2] = {req_id, tag, 1'b0, lower_addr};
    end else if (is_msg()) begin
      dw[1] = {req_id, tag, msg_code};
      dw[2] = msg_dw2;
      dw[3] = msg_dw3;
    end else begin
      dw[1] = {req_id, tag, last_be, first_be};
      if (is_cfg()) dw[2] = {tgt_id, 4'b0, reg_num, 2'b00};
      else if (four_dw()) begin
        dw[2] = addr[63:32];
        dw[3] = {addr[31:2], ph};
      end else dw[2] = {addr[31:2], ph};
    end
  endfunction

  // Pack into DLL beats
  function void to_beats(output beat_t beat_list[$], output int last_dw_cnt);
    bit [31:0] dw[4];
    int nbeats;
    int total_bytes;
    header(dw);
    nbeats = beats();
    total_bytes = 16 + 4 * payload_dw();
    beat_list = {};
    for (int b = 0; b < nbeats; b++) beat_list.push_back('0);
    beat_list[0][127:0] = {dw[3], dw[2], dw[1], dw[0]};
    for (int i = 0; i < 4 * payload_dw(); i++) begin
      int pos;
      bit [7:0] value;
      pos = 16 + i;
      value = (i < payload.size()) ? payload[i] : 8'hee;
      beat_list[pos/32][8*(pos%32)+:8] = value;
    end
    last_dw_cnt = (total_bytes - 32 * (nbeats - 1)) / 4;
  endfunction

  // Rebuild from DLL beats
  function void from_beats(beat_t beat_list[$], int last_dw_cnt);
    bit [31:0] dw[4];
    bit [2:0] fmt;
    bit [4:0] typ;
    int total_dw;
    {dw[3], dw[2], dw[1], dw[0]} = beat_list[0][127:0];
    fmt = dw[0][31:29];
    typ = dw[0][28:24];
    tc = dw[0][22:20];
    tag_hi = {dw[0][23], dw[0][19]};
    ido = dw[0][18];
    ln = dw[0][17];
    th = dw[0][16];
    at = dw[0][11:10];
    td = dw[0][15];
    ep = dw[0][14];
    ro = dw[0][13];
    ns = dw[0][12];
    len_dw = {1'b0, dw[0][9:0]};
    addr64 = fmt[0];
    casez ({fmt, typ})
      {3'b000, TYP_MEM}, {3'b001, TYP_MEM} : kind = TK_MRD;
      {3'b010, TYP_MEM}, {3'b011, TYP_MEM} : kind = TK_MWR;
      {3'b00?, TYP_IO} : kind = TK_IORD;
      {3'b01?, TYP_IO} : kind = TK_IOWR;
      {3'b00?, TYP_CFG0} : kind = TK_CFGRD0;
      {3'b01?, TYP_CFG0} : kind = TK_CFGWR0;
      {3'b00?, TYP_CFG1} : kind = TK_CFGRD1;
      {3'b01?, TYP_CFG1} : kind = TK_CFGWR1;
      {3'b00?, 5'b10???} : kind = TK_MSG;
      {3'b01?, 5'b10???} : kind = TK_MSGD;
      {3'b00?, TYP_CPL} : kind = TK_CPL;
      {3'b01?, TYP_CPL} : kind = TK_CPLD;
      {3'b01?, TYP_FETCH_ADD} : kind = TK_FETCHADD;
      {3'b01?, TYP_SWAP} : kind = TK_SWAP;
      {3'b01?, TYP_CAS} : kind = TK_CAS;
      default: kind = TK_UNKNOWN;
    endcase
    if (len_dw == 0 && (has_data() || kind == TK_MRD)) len_dw = 1024;
    if (fmt != {1'b0, has_data(), four_dw()}) fmt_override = fmt;
    msg_route = typ[2:0];
    if (is_cpl()) begin
      {cpl_id, status, bcm, byte_count} = dw[1];
      req_id = dw[2][31:16];
      tag = dw[2][15:8];
      lower_addr = dw[2][6:0];
    end else if (is_msg()) begin
      {req_id, tag, msg_code} = dw[1];
      msg_dw2 = dw[2];
      msg_dw3 = dw[3];
    end else begin
      {req_id, tag, last_be, first_be} = dw[1];
      if (is_cfg()) begin
        tgt_id = dw[2][31:16];
        reg_num = dw[2][11:2];
      end else if (fmt[0]) begin
        addr = {dw[2], dw[3][31:2], 2'b00};
        ph = dw[3][1:0];
      end else begin
        addr = {32'b0, dw[2][31:2], 2'b00};
        ph = dw[2][1:0];
      end
    end
    total_dw = 8 * (beat_list.size() - 1) + last_dw_cnt;
    body_dw = total_dw - 4;
    if (body_dw < 0) body_dw = 0;
    payload = new[4 * body_dw];
    for (int i = 0; i < 4 * body_dw; i++) begin
      int pos;
      pos = 16 + i;
      payload[i] = beat_list[pos/32][8*(pos%32)+:8];
    end
    if (body_dw == payload_dw_field()) body_dw = -1;
  endfunction

  function int payload_dw_field();
    return has_data() ? int'(len_dw) : 0;
  endfunction

  function bpsw_tlp copy();
    bpsw_tlp other;
    other = new();
    other.kind = kind;
    other.addr64 = addr64;
    other.tc = tc;
    other.ro = ro;
    other.ns = ns;
    other.ido = ido;
    other.ep = ep;
    other.td = td;
    other.len_dw = len_dw;
    other.req_id = req_id;
    other.tag = tag;
    other.tag_hi = tag_hi;
    other.th = th;
    other.ln = ln;
    other.at = at;
    other.ph = ph;
    other.first_be = first_be;
    other.last_be = last_be;
    other.addr = addr;
    other.tgt_id = tgt_id;
    other.reg_num = reg_num;
    other.msg_route = msg_route;
    other.msg_code = msg_code;
    other.msg_dw2 = msg_dw2;
    other.msg_dw3 = msg_dw3;
    other.cpl_id = cpl_id;
    other.status = status;
    other.bcm = bcm;
    other.byte_count = byte_count;
    other.lower_addr = lower_addr;
    other.payload = payload;
    other.body_dw = body_dw;
    other.fmt_override = fmt_override;
    other.raw = raw;
    other.raw_dw = raw_dw;
    other.raw_class = raw_class;
    other.serial = serial;
    other.src_port = src_port;
    other.in_cycle = in_cycle;
    other.from_switch = from_switch;
    other.io_cfg_cpl = io_cfg_cpl;
    return other;
  endfunction

  // Compare header and payload
  // Compare header and payload, the first payload DW under a mask
  function bit same(bpsw_tlp other, bit [31:0] first_mask = 32'hffff_ffff);
    bit [31:0] mine[4];
    bit [31:0] theirs[4];
    header(mine);
    other.header(theirs);
    if (mine != theirs) return 0;
    if (payload_dw() != other.payload_dw()) return 0;
    for (int i = 0; i < 4 * payload_dw(); i++) begin
      bit [7:0] a;
      bit [7:0] b;
      bit [7:0] mask;
      a = (i < payload.size()) ? payload[i] : 8'hee;
      b = (i < other.payload.size()) ? other.payload[i] : 8'hee;
      mask = (i < 4) ? first_mask[8*i+:8] : 8'hff;
      if ((a & mask) != (b & mask)) return 0;
    end
    return 1;
  endfunction

  function string describe();
    bit [31:0] dw[4];
    header(dw);
    return $sformatf("#%0d %s tc%0d%s%s len%0d rid %04h tag %03h [%08h %08h %08h %08h]", serial,
                     kind.name(), tc, ro ? " RO" : "", ido ? " IDO" : "", length_dw(), req_id,
                     {tag_hi, tag},
                     dw[0], dw[1], dw[2], dw[3]);
  endfunction

endclass
