-- deal and merge turns of the bonded build, one data direction over two link stacks

const
  NAW: 3;
  NB: 6;
  RXCAP: 1;
  RP_CAP: 2;
  WIRE_CAP: 2;
  RETRAINS: 2;
  RESETS: 1;

  -- false restarts the turns at link-layer init instead of in the flush handshakes
  RESTART_IN_FLUSH: true;

type
  id_t: 0..NB-1;
  count_t: 0..NB;
  burst_t: 0..NAW;
  stack_t: 0..1;
  module_t: 0..1;
  chan_t: enum { CH_AW, CH_W };
  place_t: enum { P_SPLIT, P_ON0, P_ON1 };
  kind_t: enum { F_IDLE, F_DATA };

  entry_t: record
    ch: chan_t;
    id: id_t;
  end;

  flit_t: record
    kind: kind_t;
    stack: stack_t;
    ch: chan_t;
    id: id_t;
  end;

var
  -- sending die, fabric side
  aw_next: 0..NAW;
  w_next: count_t;
  deal: array [chan_t] of stack_t;
  deal_beats: 0..1;
  sendq: array [stack_t] of array [chan_t] of id_t;

  -- replay lists of the link stacks
  rp: array [stack_t] of array [0..RP_CAP-1] of entry_t;
  rp_len: array [stack_t] of 0..RP_CAP;
  rp_sent: array [stack_t] of 0..RP_CAP;

  -- modules and placement
  wire: array [module_t] of array [0..WIRE_CAP-1] of flit_t;
  wire_len: array [module_t] of 0..WIRE_CAP;
  place: place_t;
  tx_par: stack_t;
  rx_par: stack_t;

  -- receiving die, fabric side
  rxb: array [stack_t] of array [chan_t] of id_t;
  merge: array [chan_t] of stack_t;
  merge_beats: 0..1;
  wr_open: burst_t;

  -- link state
  up: boolean;
  send_flushed: boolean;
  recv_flushed: boolean;
  retrains: 0..RETRAINS;
  resets: 0..RESETS;

  -- ghost state
  expect: array [chan_t] of count_t;
  lost_to: array [chan_t] of count_t;

-- bursts of 2, 3 and 1 beats
function burst_of(b: id_t): burst_t;
begin
  if b < 2 then
    return 0;
  elsif b < 5 then
    return 1;
  else
    return 2;
  end;
end;

function is_last(b: id_t): boolean;
begin
  return b = 1 | b = 4 | b = 5;
end;

function first_beat(k: burst_t): count_t;
begin
  switch k
  case 0: return 0;
  case 1: return 2;
  case 2: return 5;
  else return NB;
  end;
end;

function shared(): boolean;
begin
  return place != P_SPLIT;
end;

function module_of(s: stack_t): module_t;
begin
  switch place
  case P_ON0: return 0;
  case P_ON1: return 1;
  else return s;
  end;
end;

function in_replay(s: stack_t; c: chan_t): 0..RP_CAP;
var n: 0..RP_CAP;
begin
  n := 0;
  for i: 0..RP_CAP-1 do
    if i < rp_len[s] then
      if rp[s][i].ch = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function credit(s: stack_t; c: chan_t): boolean;
begin
  return in_replay(s, c) + (isundefined(rxb[s][c]) ? 0 : 1) < RXCAP;
end;

function can_send_new(s: stack_t; c: chan_t): boolean;
begin
  return rp_sent[s] = rp_len[s] & rp_len[s] < RP_CAP & !isundefined(sendq[s][c]) & credit(s, c);
end;

function has_work(s: stack_t): boolean;
begin
  return rp_sent[s] < rp_len[s] | can_send_new(s, CH_AW) | can_send_new(s, CH_W);
end;

function slot_free(s: stack_t): boolean;
begin
  return wire_len[module_of(s)] < WIRE_CAP & (!shared() | tx_par = s);
end;

function can_accept(): boolean;
begin
  return up | send_flushed;
end;

function on_stack(c: chan_t; e: id_t; s: stack_t): boolean;
begin
  if !isundefined(sendq[s][c]) then
    if sendq[s][c] = e then return true; end;
  end;
  if !isundefined(rxb[s][c]) then
    if rxb[s][c] = e then return true; end;
  end;
  for i: 0..RP_CAP-1 do
    if i < rp_len[s] then
      if rp[s][i].ch = c & rp[s][i].id = e then return true; end;
    end;
  end;
  return false;
end;

function in_flight(c: chan_t; e: id_t): boolean;
begin
  return on_stack(c, e, 0) | on_stack(c, e, 1);
end;

function quiet(c: chan_t): boolean;
begin
  for e: id_t do
    if in_flight(c, e) then return false; end;
  end;
  return true;
end;

function oldest(c: chan_t): id_t;
begin
  for e: id_t do
    if in_flight(c, e) then return e; end;
  end;
  error "no entry in flight";
  return 0;
end;

function done(): boolean;
begin
  return up & aw_next = NAW & w_next = NB & quiet(CH_AW) & quiet(CH_W)
         & wire_len[0] = 0 & wire_len[1] = 0;
end;

procedure push_flit(s: stack_t; c: chan_t; e: id_t);
var m: module_t;
begin
  m := module_of(s);
  wire[m][wire_len[m]].kind := F_DATA;
  wire[m][wire_len[m]].stack := s;
  wire[m][wire_len[m]].ch := c;
  wire[m][wire_len[m]].id := e;
  wire_len[m] := wire_len[m] + 1;
  if shared() then
    tx_par := 1 - tx_par;
  end;
end;

procedure clear_wires();
begin
  undefine wire;
  for m: module_t do
    wire_len[m] := 0;
  end;
end;

procedure set_place(p: place_t);
begin
  place := p;
  if p = P_SPLIT then
    undefine tx_par;
    undefine rx_par;
  else
    tx_par := 0;
    rx_par := 0;
  end;
end;

procedure restart_deal();
begin
  for c: chan_t do
    deal[c] := 0;
  end;
  deal_beats := 0;
end;

procedure restart_merge();
begin
  for c: chan_t do
    merge[c] := 0;
  end;
  merge_beats := 0;
end;

-- a gap may only hold entries accepted before the last send-queue flush
procedure check_order(c: chan_t; e: id_t);
begin
  if e < expect[c] then
    error "entry delivered out of order or twice";
  end;
  if e > expect[c] & e > lost_to[c] then
    error "entry passes one accepted after the flush";
  end;
  expect[c] := e + 1;
end;

procedure reset_all();
begin
  aw_next := 0;
  w_next := 0;
  restart_deal();
  undefine sendq;
  undefine rp;
  for s: stack_t do
    rp_len[s] := 0;
    rp_sent[s] := 0;
  end;
  clear_wires();
  set_place(P_SPLIT);
  undefine rxb;
  restart_merge();
  wr_open := 0;
  up := true;
  send_flushed := false;
  recv_flushed := false;
  retrains := 0;
  resets := 0;
  for c: chan_t do
    expect[c] := 0;
    lost_to[c] := 0;
  end;
end;

startstate "reset"
begin
  reset_all();
end;

-- fabric side of the sending die

rule "accept AW"
  can_accept() & aw_next < NAW & isundefined(sendq[deal[CH_AW]][CH_AW])
==>
begin
  sendq[deal[CH_AW]][CH_AW] := aw_next;
  aw_next := aw_next + 1;
  deal[CH_AW] := 1 - deal[CH_AW];
end;

rule "accept W beat"
  can_accept() & w_next < NB & isundefined(sendq[deal[CH_W]][CH_W]) & burst_of(w_next) < aw_next
==>
begin
  sendq[deal[CH_W]][CH_W] := w_next;
  if is_last(w_next) | deal_beats = 1 then
    deal[CH_W] := 1 - deal[CH_W];
    deal_beats := 0;
  else
    deal_beats := 1;
  end;
  w_next := w_next + 1;
end;

-- link stacks

ruleset s: stack_t; c: chan_t do
  rule "stack sends new entry"
    up & can_send_new(s, c) & slot_free(s)
  ==>
  begin
    rp[s][rp_len[s]].ch := c;
    rp[s][rp_len[s]].id := sendq[s][c];
    rp_len[s] := rp_len[s] + 1;
    rp_sent[s] := rp_sent[s] + 1;
    push_flit(s, c, sendq[s][c]);
    undefine sendq[s][c];
  end;
end;

ruleset s: stack_t do
  rule "stack replays entry"
    up & rp_sent[s] < rp_len[s] & slot_free(s)
  ==>
  begin
    push_flit(s, rp[s][rp_sent[s]].ch, rp[s][rp_sent[s]].id);
    rp_sent[s] := rp_sent[s] + 1;
  end;
end;

-- a stack with nothing to send still uses its slot on a shared module
rule "idle flit in the slot"
  up & shared() & !has_work(tx_par) & has_work(1 - tx_par) & wire_len[module_of(0)] < WIRE_CAP
==>
var m: module_t;
begin
  m := module_of(0);
  wire[m][wire_len[m]].kind := F_IDLE;
  wire_len[m] := wire_len[m] + 1;
  tx_par := 1 - tx_par;
end;

ruleset m: module_t do
  rule "module delivers flit"
    wire_len[m] > 0
  ==>
  var f: flit_t;
      s: stack_t;
  begin
    f := wire[m][0];
    for i: 0..WIRE_CAP-2 do
      wire[m][i] := wire[m][i + 1];
    end;
    undefine wire[m][WIRE_CAP-1];
    wire_len[m] := wire_len[m] - 1;

    if !up then
      error "flit on a module while the link is down";
    end;
    if shared() then
      if m != module_of(0) then
        error "flit on the module that carries no stack";
      end;
      s := rx_par;
      rx_par := 1 - rx_par;
    else
      s := m;
    end;

    if f.kind = F_IDLE then
      if !shared() then
        error "idle flit on a module of its own";
      end;
    else
      if f.stack != s then
        error "flit taken by the other stack";
      end;
      if rp_len[s] = 0 then
        error "flit that the stack never sent";
      end;
      if rp[s][0].ch != f.ch | rp[s][0].id != f.id then
        error "stack delivers out of order";
      end;
      if !isundefined(rxb[s][f.ch]) then
        error "receive buffer overrun";
      end;
      rxb[s][f.ch] := f.id;
      for i: 0..RP_CAP-2 do
        rp[s][i] := rp[s][i + 1];
      end;
      undefine rp[s][RP_CAP-1];
      rp_len[s] := rp_len[s] - 1;
      rp_sent[s] := rp_sent[s] - 1;
    end;
  end;
end;

-- fabric side of the receiving die

rule "merge AW"
  !isundefined(rxb[merge[CH_AW]][CH_AW])
==>
var e: id_t;
begin
  e := rxb[merge[CH_AW]][CH_AW];
  undefine rxb[merge[CH_AW]][CH_AW];
  if e > expect[CH_AW] then
    wr_open := e;
  end;
  check_order(CH_AW, e);
  merge[CH_AW] := 1 - merge[CH_AW];
end;

rule "merge W beat"
  !isundefined(rxb[merge[CH_W]][CH_W]) & wr_open < expect[CH_AW]
==>
var e: id_t;
begin
  e := rxb[merge[CH_W]][CH_W];
  undefine rxb[merge[CH_W]][CH_W];
  check_order(CH_W, e);
  if burst_of(e) != wr_open then
    error "W beat joins another burst";
  end;
  if is_last(e) then
    wr_open := wr_open + 1;
  end;
  if is_last(e) | merge_beats = 1 then
    merge[CH_W] := 1 - merge[CH_W];
    merge_beats := 0;
  else
    merge_beats := 1;
  end;
end;

-- retrain and link reset

ruleset p: place_t do
  rule "retrain"
    up & retrains < RETRAINS
  ==>
  begin
    clear_wires();
    for s: stack_t do
      rp_sent[s] := 0;
    end;
    set_place(p);
    retrains := retrains + 1;
  end;
end;

rule "link reset"
  up & resets < RESETS
==>
begin
  up := false;
  resets := resets + 1;
  clear_wires();
  undefine rp;
  for s: stack_t do
    rp_len[s] := 0;
    rp_sent[s] := 0;
  end;
  undefine tx_par;
  undefine rx_par;
end;

-- the W beats still owed for accepted writes are taken and dropped
rule "send queues flushed"
  !up & !send_flushed
==>
begin
  undefine sendq;
  lost_to[CH_AW] := aw_next;
  w_next := first_beat(aw_next);
  lost_to[CH_W] := w_next;
  if RESTART_IN_FLUSH then
    restart_deal();
  end;
  send_flushed := true;
end;

rule "receive buffers flushed"
  !up & !recv_flushed
==>
begin
  undefine rxb;
  wr_open := expect[CH_AW];
  if RESTART_IN_FLUSH then
    restart_merge();
  end;
  recv_flushed := true;
end;

ruleset p: place_t do
  rule "link-layer init"
    !up & send_flushed & recv_flushed
  ==>
  begin
    if !RESTART_IN_FLUSH then
      restart_deal();
      restart_merge();
    end;
    set_place(p);
    send_flushed := false;
    recv_flushed := false;
    up := true;
  end;
end;

rule "restart after every entry is delivered"
  done()
==>
begin
  reset_all();
end;

-- properties

invariant "quiet channel has its turns aligned"
  up -> forall c: chan_t do
    quiet(c) -> (deal[c] = merge[c] & (c = CH_W -> deal_beats = merge_beats))
  end;

invariant "oldest entry sits on the merge turn's stack"
  up -> forall c: chan_t do
    !quiet(c) -> on_stack(c, oldest(c), merge[c])
  end;

invariant "open writes follow their requests"
  wr_open <= expect[CH_AW];

invariant "credit covers the receive buffers"
  forall s: stack_t do forall c: chan_t do
    in_replay(s, c) + (isundefined(rxb[s][c]) ? 0 : 1) <= RXCAP
  end end;

liveness "every accepted entry is delivered"
  done();
