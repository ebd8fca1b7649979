-- Plane selection pipeline, cycle level

const
  PIPE: 2;
  NPL: 2;
  LEN0: 3;
  LEN1: 2;
  DEPTH: 5;

type
  port_t: 0..1;
  plane_t: 0..NPL-1;
  stage_t: 1..PIPE;
  cnt_t: 0..DEPTH;
  slot_t: 1..DEPTH;
  kind_t: enum {K_NONE, K_P, K_PRO, K_NP, K_CPL};
  tag_t: enum {TAG_NONE, TAG_BOUND, TAG_OFF_RO};
  new_t: 0..4;
  ackpick_t: 0..4;
  rebind_t: 0..2;

  -- Dispatch on its way from choice to the table write
  disp_t: record
    valid: boolean;
    kind: kind_t;
    plane: plane_t;
    tag: tag_t;
    flow: boolean;
  end;

  -- TLP in the fabric, acked in order per plane and internal VC
  flight_t: record
    port: port_t;
    tag: tag_t;
    flow: boolean;
  end;

  fifo_t: record
    len: cnt_t;
    item: array [slot_t] of flight_t;
  end;

  head_t: record
    kind: kind_t;
    waiting: boolean;
    snap: cnt_t;
  end;

  stream_t: record
    bound: plane_t;
    bdisp: cnt_t;
    back: cnt_t;
    off_ro: cnt_t;
  end;

var
  head: array [port_t] of head_t;
  sent: array [port_t] of cnt_t;
  strm: array [port_t] of stream_t;
  fplane: plane_t;
  fcnt: cnt_t;
  pipe: array [stage_t] of array [port_t] of disp_t;
  pq: array [plane_t] of fifo_t;
  cq: array [plane_t] of fifo_t;

-- Count pending dispatches in the pipe, forwarded to this cycle's reads
function pend_tag(s: port_t; t: tag_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for k: stage_t do
    if pipe[k][s].valid then
      if pipe[k][s].tag = t then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function pend_flow(): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for k: stage_t do
    for s: port_t do
      if pipe[k][s].valid then
        if pipe[k][s].flow then n := n + 1; endif;
      endif;
    endfor;
  endfor;
  return n;
end;

-- Youngest pending bind wins the forwarded plane
function pend_flow_plane(): plane_t;
var q: plane_t;
begin
  for k: stage_t do
    for s: port_t do
      if pipe[k][s].valid then
        if pipe[k][s].flow then q := pipe[k][s].plane; endif;
      endif;
    endfor;
  endfor;
  return q;
end;

function flow_cnt_read(): cnt_t;
begin
  return fcnt + pend_flow();
end;

function flow_plane_read(): plane_t;
begin
  if pend_flow() > 0 then return pend_flow_plane(); endif;
  return fplane;
end;

function bdisp_read(s: port_t): cnt_t;
begin
  return strm[s].bdisp + pend_tag(s, TAG_BOUND);
end;

function off_read(s: port_t): cnt_t;
begin
  return strm[s].off_ro + pend_tag(s, TAG_OFF_RO);
end;

function snap_read(p: port_t): cnt_t;
begin
  if head[p].waiting then return head[p].snap; endif;
  return bdisp_read(p);
end;

-- Path rule of the head of port p
function may_go(p: port_t): boolean;
begin
  switch head[p].kind
  case K_NONE:
    return false;
  case K_PRO:
    return true;
  case K_P:
    return off_read(p) = 0;
  else
    return strm[p].back >= snap_read(p) & off_read(p) = 0;
  endswitch;
end;

function fixed_plane(p: port_t): boolean;
begin
  return head[p].kind = K_P | (head[p].kind = K_CPL & flow_cnt_read() > 0);
end;

function plane_of(p: port_t): plane_t;
begin
  if head[p].kind = K_P then return strm[p].bound; endif;
  return flow_plane_read();
end;

-- One dispatch per flow entry per cycle
function granted(p: port_t; win: port_t): boolean;
begin
  if !may_go(p) then return false; endif;
  if head[p].kind = K_CPL & head[1 - p].kind = K_CPL & may_go(1 - p) then
    return win = p;
  endif;
  return true;
end;

function rebind_ok(): boolean;
begin
  return bdisp_read(0) = strm[0].back & head[0].kind = K_NONE;
end;

function pick(a: ackpick_t): boolean;
begin
  if a = 0 then return true; endif;
  if a <= NPL then return pq[a - 1].len > 0; endif;
  return cq[a - 1 - NPL].len > 0;
end;

-- Ghost: any TLP of port s in the given class in flight on a plane other than q
function in_flight_off(s: port_t; cpl: boolean; q: plane_t; any_plane: boolean): boolean;
begin
  for k: stage_t do
    if pipe[k][s].valid then
      if (pipe[k][s].kind = K_CPL) = cpl & (pipe[k][s].kind = K_P | pipe[k][s].kind = K_PRO | cpl) then
        if any_plane | pipe[k][s].plane != q then return true; endif;
      endif;
    endif;
  endfor;
  for r: plane_t do
    if any_plane | r != q then
      for i: slot_t do
        if !cpl & i <= pq[r].len then
          if pq[r].item[i].port = s then return true; endif;
        endif;
        if cpl & i <= cq[r].len then
          if cq[r].item[i].port = s then return true; endif;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

procedure push(var f: fifo_t; p: port_t; t: tag_t; fl: boolean);
begin
  if f.len = DEPTH then error "fabric fifo overflow"; endif;
  f.len := f.len + 1;
  f.item[f.len].port := p;
  f.item[f.len].tag := t;
  f.item[f.len].flow := fl;
end;

procedure pop(var f: fifo_t; var x: flight_t);
begin
  x := f.item[1];
  for k: slot_t do
    if k < f.len then f.item[k] := f.item[k + 1]; endif;
  endfor;
  undefine f.item[f.len];
  f.len := f.len - 1;
end;

procedure apply_ack(x: flight_t);
begin
  switch x.tag
  case TAG_BOUND:
    if strm[x.port].back >= strm[x.port].bdisp then error "bound-plane ack count underflow"; endif;
    strm[x.port].back := strm[x.port].back + 1;
  case TAG_OFF_RO:
    if strm[x.port].off_ro = 0 then error "off-bound count underflow"; endif;
    strm[x.port].off_ro := strm[x.port].off_ro - 1;
  else
  endswitch;
  if x.flow then
    if fcnt = 0 then error "flow count underflow"; endif;
    fcnt := fcnt - 1;
    if fcnt = 0 then undefine fplane; endif;
  endif;
end;

startstate "reset"
begin
  for p: port_t do
    undefine head[p];
    head[p].kind := K_NONE;
    head[p].waiting := false;
    sent[p] := 0;
    strm[p].bound := 0;
    strm[p].bdisp := 0;
    strm[p].back := 0;
    strm[p].off_ro := 0;
  endfor;
  undefine fplane;
  fcnt := 0;
  for k: stage_t do
    for p: port_t do
      undefine pipe[k][p];
      pipe[k][p].valid := false;
    endfor;
  endfor;
  for q: plane_t do
    undefine pq[q];
    pq[q].len := 0;
    undefine cq[q];
    cq[q].len := 0;
  endfor;
end;

-- One clock: choice with forwarded reads, table write of the oldest stage, acks, arrivals
ruleset n0: new_t; n1: 0..1; c0: plane_t; c1: plane_t; a1: ackpick_t; a2: ackpick_t;
        rb: rebind_t; win: port_t do
  rule "cycle"
    (n0 = 0 | (head[0].kind = K_NONE & sent[0] < LEN0))
    & (n1 = 0 | (head[1].kind = K_NONE & sent[1] < LEN1))
    & (c0 = 0 | (granted(0, win) & !fixed_plane(0)))
    & (c1 = 0 | (granted(1, win) & !fixed_plane(1)))
    & (a2 = 0 | (a1 > 0 & a2 > a1)) & pick(a1) & pick(a2)
    & (rb = 0 | (rb - 1 != strm[0].bound & rebind_ok()))
    & (win = 0 | (head[0].kind = K_CPL & head[1].kind = K_CPL & may_go(0) & may_go(1)))
  ==>
  var go: array [port_t] of boolean;
  var q: array [port_t] of plane_t;
  var d: array [port_t] of disp_t;
  var x: flight_t;
  begin
    -- Choose
    for p: port_t do
      undefine d[p];
      d[p].valid := false;
      go[p] := granted(p, win);
      if go[p] then
        if fixed_plane(p) then
          q[p] := plane_of(p);
        elsif p = 0 then
          q[p] := c0;
        else
          q[p] := c1;
        endif;
        d[p].valid := true;
        d[p].kind := head[p].kind;
        d[p].plane := q[p];
        d[p].flow := head[p].kind = K_CPL;
        d[p].tag := TAG_NONE;
        if head[p].kind = K_P | head[p].kind = K_PRO then
          if q[p] = strm[p].bound then
            d[p].tag := TAG_BOUND;
          elsif head[p].kind = K_PRO then
            d[p].tag := TAG_OFF_RO;
          else
            error "plain P off the bound plane";
          endif;
        endif;
      endif;
    endfor;

    -- Check pinning and waits against the TLPs really in flight
    for p: port_t do
      if go[p] then
        if head[p].kind = K_CPL then
          if in_flight_off(0, true, q[p], false) | in_flight_off(1, true, q[p], false) then
            error "flow dispatched on another plane while in flight";
          endif;
          if go[1 - p] & head[1 - p].kind = K_CPL & q[1 - p] != q[p] then
            error "two dispatches bound one flow entry to two planes";
          endif;
        endif;
        if head[p].kind = K_P & in_flight_off(p, false, q[p], false) then
          error "P released before the off-plane P it follows were acked";
        endif;
        if (head[p].kind = K_NP | head[p].kind = K_CPL) & in_flight_off(p, false, q[p], true) then
          error "request or completion released before the P ahead were acked";
        endif;
      endif;
    endfor;

    -- Start waiting or leave the head
    for p: port_t do
      if go[p] then
        undefine head[p];
        head[p].kind := K_NONE;
        head[p].waiting := false;
      elsif head[p].kind != K_NONE & !head[p].waiting & !may_go(p) then
        if head[p].kind != K_P then head[p].snap := bdisp_read(p); endif;
        head[p].waiting := true;
      endif;
    endfor;

    -- Rebind the stream
    if rb > 0 then
      strm[0].bound := rb - 1;
      strm[0].bdisp := 0;
      strm[0].back := 0;
    endif;

    -- Apply acks
    if a1 > 0 then
      if a1 <= NPL then pop(pq[a1 - 1], x); else pop(cq[a1 - 1 - NPL], x); endif;
      apply_ack(x);
    endif;
    if a2 > 0 then
      if a2 <= NPL then pop(pq[a2 - 1], x); else pop(cq[a2 - 1 - NPL], x); endif;
      apply_ack(x);
    endif;

    -- Write the oldest stage and send it into the fabric
    for p: port_t do
      if pipe[PIPE][p].valid then
        switch pipe[PIPE][p].tag
        case TAG_BOUND:
          strm[p].bdisp := strm[p].bdisp + 1;
        case TAG_OFF_RO:
          strm[p].off_ro := strm[p].off_ro + 1;
        else
        endswitch;
        if pipe[PIPE][p].flow then
          if fcnt > 0 & fplane != pipe[PIPE][p].plane then error "table write moved a pinned flow"; endif;
          fplane := pipe[PIPE][p].plane;
          fcnt := fcnt + 1;
        endif;
        if pipe[PIPE][p].kind = K_P | pipe[PIPE][p].kind = K_PRO then
          push(pq[pipe[PIPE][p].plane], p, pipe[PIPE][p].tag, false);
        elsif pipe[PIPE][p].kind = K_CPL then
          push(cq[pipe[PIPE][p].plane], p, TAG_NONE, true);
        endif;
      endif;
    endfor;

    -- Shift the pipe
    for k: stage_t do
      if k < PIPE then
        pipe[PIPE - k + 1] := pipe[PIPE - k];
      endif;
    endfor;
    pipe[1] := d;

    -- Settle the bound-plane counts while idle
    for p: port_t do
      if strm[p].bdisp = strm[p].back & !head[p].waiting then
        strm[p].bdisp := 0;
        strm[p].back := 0;
      endif;
    endfor;

    -- Present new TLPs
    if n0 > 0 then
      switch n0
      case 1: head[0].kind := K_P;
      case 2: head[0].kind := K_PRO;
      case 3: head[0].kind := K_NP;
      else head[0].kind := K_CPL;
      endswitch;
      sent[0] := sent[0] + 1;
    endif;
    if n1 > 0 then
      head[1].kind := K_CPL;
      sent[1] := sent[1] + 1;
    endif;
  end;
end;

invariant "waits end once nothing is in flight"
  (forall k: stage_t do forall p: port_t do !pipe[k][p].valid endforall endforall
   & forall r: plane_t do pq[r].len = 0 & cq[r].len = 0 endforall)
  -> forall p: port_t do head[p].kind = K_NONE | may_go(p) endforall;

invariant "idle counts are zero"
  (forall k: stage_t do forall p: port_t do !pipe[k][p].valid endforall endforall
   & forall r: plane_t do pq[r].len = 0 & cq[r].len = 0 endforall)
  -> (fcnt = 0 & forall p: port_t do strm[p].bdisp = strm[p].back & strm[p].off_ro = 0 endforall);
