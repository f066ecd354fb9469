-- epochs, mac slots, key switch, setting change and counter exchange of one
-- secure stream on one link stack, one data direction with its ack channel

const
  SEQ_N: 4;
  DEPTH: 2;
  MSGS: 3;
  CRED: 2;
  EPOCH: 3;
  MAC_DIST: 2;
  CTR_MAX: 2;
  KEYS: 3;
  FWD_CAP: 2;
  REV_CAP: 1;
  RETRAINS: 2;
  LINK_RESETS: 1;
  DOMAIN_RESETS: 1;
  FAULTS: 2;

  -- each false restores a rule as first written, to show what it breaks
  CONSUME_OPEN_EPOCH: true;
  KEEP_OLD_SET: true;
  SETTING_BY_SEQ: true;
  DRAIN_AFTER_CHANGE: true;
  KEYS_RESET_WITH_COUNTERS: true;
  END_WHEN_BLOCKED: true;

type
  seq_t: 0..SEQ_N-1;
  entry_t: 0..MSGS-1;
  count_t: 0..MSGS;
  ctr_t: 0..CTR_MAX;
  key_t: 0..KEYS-1;
  keys_t: 0..KEYS;
  set_t: 0..1;
  gep_t: 0..2*MSGS;
  epno_t: 0..3;
  kind_t: enum { F_DATA, F_REPLAY };

  flit_t: record
    kind: kind_t;
    seq: seq_t;
    has_entry: boolean;
    entry: entry_t;
    kset: set_t;
    eend: boolean;
    has_mac: boolean;
    mac_ctr: ctr_t;
    -- ghost
    secure: boolean;
    key: key_t;
    ctr: ctr_t;
    ep: gep_t;
    mac_key: key_t;
    mac_ep: gep_t;
  end;

  pend_t: record
    ctr: ctr_t;
    key: key_t;
    ep: gep_t;
    left: 0..MAC_DIST;
  end;

  await_t: record
    ctr: ctr_t;
    kset: set_t;
    epno: epno_t;
    left: 0..MAC_DIST;
    -- ghost
    ep: gep_t;
  end;

  held_t: record
    entry: entry_t;
    epno: epno_t;
    ok: boolean;
    -- ghost
    ep: gep_t;
  end;

var
  -- sender
  tx_up: boolean;
  tx_next: seq_t;
  tx_acked: seq_t;
  tx_rp: boolean;
  tx_rp_ptr: seq_t;
  tx_buf: array [0..DEPTH-1] of flit_t;
  tx_drain: boolean;
  sent: count_t;
  tx_secure: boolean;
  tx_set: set_t;
  tx_key: array [set_t] of key_t;
  tx_ctr: ctr_t;
  tx_switch: boolean;
  ep_len: 0..EPOCH;
  ep_secure: boolean;
  ep_id: gep_t;
  pend: array [0..1] of pend_t;
  pend_len: 0..2;

  -- receiver
  rx_up: boolean;
  ll_fresh: boolean;
  exchanged: boolean;
  rx_exp: seq_t;
  rx_nak_sent: boolean;
  rx_nak_pending: boolean;
  rx_secure: boolean;
  rx_change: boolean;
  rx_change_secure: boolean;
  rx_change_seq: seq_t;
  rx_set: set_t;
  rx_key: array [set_t] of key_t;
  rx_ctr: ctr_t;
  rx_retire: boolean;
  rx_ep_len: 0..EPOCH;
  rx_ep_secure: boolean;
  rx_ep_kset: set_t;
  rx_epno: epno_t;
  rx_ep_id: gep_t;
  waits: array [0..1] of await_t;
  waits_len: 0..2;
  held: array [0..CRED-1] of held_t;
  held_len: 0..CRED;
  delivered: count_t;

  -- channels, oldest first
  fwd: array [0..FWD_CAP-1] of flit_t;
  fwd_len: 0..FWD_CAP;
  rev: array [0..REV_CAP-1] of record ack: seq_t; nak: boolean; end;
  rev_len: 0..REV_CAP;

  -- software and bounds
  next_key: keys_t;
  sw_stage: 0..2;
  sw_set: set_t;
  retrains: 0..RETRAINS;
  link_resets: 0..LINK_RESETS;
  domain_resets: 0..DOMAIN_RESETS;

  -- ghost state
  used: array [key_t] of array [ctr_t] of boolean;
  checked: array [gep_t] of boolean;

function dist(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_N - base) % SEQ_N;
end;

function inc(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_N;
end;

function faults(): 0..RETRAINS+LINK_RESETS+DOMAIN_RESETS;
begin
  return retrains + link_resets + domain_resets;
end;

-- keys kept back for a reset of the link domain that may still come
function spare_keys(): 0..DOMAIN_RESETS;
begin
  if faults() < FAULTS then
    return DOMAIN_RESETS - domain_resets;
  else
    return 0;
  end;
end;

-- whether a message is eligible for the flit after one more entry
function more_after(): boolean;
begin
  if END_WHEN_BLOCKED then
    return sent + 1 < MSGS & sent + 1 - delivered < CRED;
  else
    return sent + 1 < MSGS;
  end;
end;

function window(): seq_t;
begin
  return dist(inc(tx_acked), tx_next);
end;

procedure fwd_pop();
begin
  for i: 0..FWD_CAP-2 do
    fwd[i] := fwd[i + 1];
  end;
  undefine fwd[FWD_CAP-1];
  fwd_len := fwd_len - 1;
end;

procedure rev_pop();
begin
  if REV_CAP > 1 then
    for i: 0..REV_CAP-1 do
      if i < REV_CAP-1 then
        rev[i] := rev[i + 1];
      end;
    end;
  end;
  undefine rev[REV_CAP-1];
  rev_len := rev_len - 1;
end;

procedure flush();
begin
  undefine fwd;
  fwd_len := 0;
  undefine rev;
  rev_len := 0;
end;

procedure stop_replay();
begin
  tx_rp := false;
  undefine tx_rp_ptr;
end;

procedure start_replay(from: seq_t);
begin
  if from = tx_next then
    stop_replay();
  else
    tx_rp := true;
    tx_rp_ptr := from;
  end;
end;

procedure nak_event();
begin
  if !rx_nak_sent then
    rx_nak_sent := true;
    rx_nak_pending := true;
  end;
end;

procedure pend_pop();
begin
  pend[0] := pend[1];
  undefine pend[1];
  pend_len := pend_len - 1;
end;

procedure waits_pop();
begin
  waits[0] := waits[1];
  undefine waits[1];
  waits_len := waits_len - 1;
end;

-- a changed setting applies from the switch flit on
procedure rx_apply_change();
begin
  if rx_change & rx_exp = rx_change_seq then
    rx_secure := rx_change_secure;
    rx_change := false;
    undefine rx_change_secure;
    undefine rx_change_seq;
  end;
end;

-- the receive side leaves its old set once no epoch waits on it
procedure rx_retire_old();
var old: set_t;
begin
  old := 1 - rx_set;
  if rx_retire then
    if !KEEP_OLD_SET | forall i: 0..1 do i < waits_len -> waits[i].kset != old end then
      undefine rx_key[old];
      rx_retire := false;
    end;
  end;
end;

procedure mark_ok(n: epno_t; e: gep_t);
begin
  checked[e] := true;
  for i: 0..CRED-1 do
    if i < held_len then
      if held[i].epno = n then
        held[i].ok := true;
      end;
    end;
  end;
end;

-- link-layer state of both dies goes, the crypto state stays
procedure link_reset();
begin
  tx_up := false;
  rx_up := false;
  ll_fresh := true;
  exchanged := false;
  flush();
  tx_next := 0;
  tx_acked := SEQ_N - 1;
  stop_replay();
  undefine tx_buf;
  tx_drain := false;
  if ep_secure & CONSUME_OPEN_EPOCH then
    tx_ctr := tx_ctr + 1;
  end;
  if ep_len > 0 then
    ep_id := ep_id + 1;
  end;
  ep_len := 0;
  ep_secure := false;
  undefine pend;
  pend_len := 0;

  rx_exp := 0;
  rx_nak_sent := false;
  rx_nak_pending := false;
  rx_change := false;
  undefine rx_change_secure;
  undefine rx_change_seq;
  rx_ep_len := 0;
  rx_ep_secure := false;
  undefine rx_ep_kset;
  undefine rx_ep_id;
  undefine waits;
  waits_len := 0;
  undefine held;
  held_len := 0;
  delivered := sent;
end;

startstate "reset"
begin
  tx_up := true;
  tx_next := 0;
  tx_acked := SEQ_N - 1;
  stop_replay();
  undefine tx_buf;
  tx_drain := false;
  sent := 0;
  tx_secure := true;
  tx_set := 0;
  undefine tx_key;
  tx_key[0] := 0;
  tx_ctr := 0;
  tx_switch := false;
  ep_len := 0;
  ep_secure := false;
  ep_id := 0;
  undefine pend;
  pend_len := 0;

  rx_up := true;
  ll_fresh := false;
  exchanged := false;
  rx_exp := 0;
  rx_nak_sent := false;
  rx_nak_pending := false;
  rx_secure := true;
  rx_change := false;
  undefine rx_change_secure;
  undefine rx_change_seq;
  rx_set := 0;
  undefine rx_key;
  rx_key[0] := 0;
  rx_ctr := 0;
  rx_retire := false;
  rx_ep_len := 0;
  rx_ep_secure := false;
  undefine rx_ep_kset;
  rx_epno := 0;
  undefine rx_ep_id;
  undefine waits;
  waits_len := 0;
  undefine held;
  held_len := 0;
  delivered := 0;

  flush();
  next_key := 1;
  sw_stage := 0;
  undefine sw_set;
  retrains := 0;
  link_resets := 0;
  domain_resets := 0;
  for k: key_t do
    for c: ctr_t do
      used[k][c] := false;
    end;
  end;
  for e: gep_t do
    checked[e] := false;
  end;
end;

-- sender

ruleset with_mac: boolean; early_end: boolean; has_entry: boolean do
rule "pack data flit"
  tx_up & !tx_rp & window() < DEPTH & fwd_len < FWD_CAP
  & (!tx_drain | window() = 0)
  & (has_entry -> (sent < MSGS & sent - delivered < CRED))
  & (!has_entry -> (with_mac & !early_end & !(sent < MSGS & sent - delivered < CRED)))
  & (with_mac -> pend_len > 0)
  & ((has_entry & !more_after()) -> early_end)
  & ((pend_len > 0 & pend[0].left = 1) -> with_mac)
  & ((has_entry & tx_secure & !ep_secure & !(ep_len = 0 & tx_switch))
     -> (!isundefined(tx_key[tx_set]) & tx_ctr < CTR_MAX))
  & ((has_entry & tx_secure & ep_len = 0 & tx_switch) -> !isundefined(tx_key[1 - tx_set]))
==>
var f: flit_t;
    slot: 0..DEPTH-1;
begin
  tx_drain := false;

  -- key switch at the epoch boundary
  if has_entry & ep_len = 0 & tx_switch & !isundefined(tx_key[1 - tx_set]) then
    undefine tx_key[tx_set];
    tx_set := 1 - tx_set;
    tx_ctr := 0;
    tx_switch := false;
  end;

  undefine f;
  f.kind := F_DATA;
  f.seq := tx_next;
  f.has_entry := has_entry;
  f.kset := 0;
  f.eend := false;
  f.has_mac := with_mac;
  f.secure := tx_secure;
  if with_mac then
    f.mac_ctr := pend[0].ctr;
    f.mac_key := pend[0].key;
    f.mac_ep := pend[0].ep;
    pend_pop();
  end;
  for i: 0..1 do
    if i < pend_len then
      pend[i].left := pend[i].left - 1;
    end;
  end;

  if has_entry then
    f.entry := sent;
    sent := sent + 1;
    f.ep := ep_id;
    if tx_secure then
      if !ep_secure then
        assert !used[tx_key[tx_set]][tx_ctr] "counter used twice under one key";
        used[tx_key[tx_set]][tx_ctr] := true;
        ep_secure := true;
      end;
      f.kset := tx_set;
      f.key := tx_key[tx_set];
      f.ctr := tx_ctr;
    end;
    ep_len := ep_len + 1;
    if ep_len = EPOCH | early_end then
      f.eend := true;
      if ep_secure then
        pend[pend_len].ctr := tx_ctr;
        pend[pend_len].key := tx_key[tx_set];
        pend[pend_len].ep := ep_id;
        pend[pend_len].left := MAC_DIST;
        pend_len := pend_len + 1;
        tx_ctr := tx_ctr + 1;
      end;
      ep_len := 0;
      ep_secure := false;
      ep_id := ep_id + 1;
    end;
  end;

  slot := tx_next % DEPTH;
  assert isundefined(tx_buf[slot].seq) "pack overwrites a live entry";
  tx_buf[slot] := f;
  fwd[fwd_len] := f;
  fwd_len := fwd_len + 1;
  tx_next := inc(tx_next);
end;
end;

rule "send replay flit"
  tx_up & tx_rp & fwd_len < FWD_CAP
==>
var f: flit_t;
begin
  f := tx_buf[tx_rp_ptr % DEPTH];
  assert !isundefined(f.seq) "replay reads a free entry";
  f.kind := F_REPLAY;
  fwd[fwd_len] := f;
  fwd_len := fwd_len + 1;
  if inc(tx_rp_ptr) = tx_next then
    stop_replay();
  else
    tx_rp_ptr := inc(tx_rp_ptr);
  end;
end;

rule "replay timer expires"
  tx_up & window() > 0
==>
begin
  start_replay(inc(tx_acked));
end;

rule "take ack and nak"
  rev_len > 0
==>
var ack: seq_t;
    nak: boolean;
    step: seq_t;
    ptr_step: 0..SEQ_N;
begin
  ack := rev[0].ack;
  nak := rev[0].nak;
  rev_pop();
  step := dist(tx_acked, ack);
  if step > window() then
    error "ack outside the window";
  end;
  for i: 1..DEPTH do
    if i <= step then
      undefine tx_buf[(tx_acked + i) % DEPTH];
    end;
  end;
  ptr_step := DEPTH + 1;
  if tx_rp then
    ptr_step := dist(tx_acked, tx_rp_ptr);
  end;
  tx_acked := ack;
  if tx_up & (nak | ptr_step <= step) then
    start_replay(inc(ack));
  end;
end;

-- receiver

procedure accept(f: flit_t);
var secure: boolean;
    a: await_t;
begin
  rx_nak_sent := false;

  -- mac slots of an epoch that ended earlier
  for i: 0..1 do
    if i < waits_len then
      waits[i].left := waits[i].left - 1;
    end;
  end;
  if f.has_mac then
    if waits_len = 0 then
      error "unexpected mac slot";
    end;
    a := waits[0];
    if f.mac_ctr != a.ctr then
      error "mac slot names another counter";
    end;
    if isundefined(rx_key[a.kset]) then
      error "mac checked with an empty key set";
    end;
    if rx_key[a.kset] != f.mac_key | f.mac_ep != a.ep then
      error "mac mismatch";
    end;
    waits_pop();
    mark_ok(a.epno, a.ep);
    rx_retire_old();
  end;
  if waits_len > 0 then
    if waits[0].left = 0 then
      error "missing mac slot";
    end;
  end;

  if f.has_entry then
    secure := rx_secure;
    assert secure = f.secure "receiver takes another secure setting than the sender";
    if rx_ep_len = 0 then
      rx_ep_id := f.ep;
    end;
    assert f.ep = rx_ep_id "receiver splits epochs elsewhere than the sender";
    if secure then
      if !rx_ep_secure then
        if f.kset != rx_set then
          if isundefined(rx_key[f.kset]) then
            error "key-set bit names an empty set";
          end;
          rx_set := f.kset;
          rx_ctr := 0;
          rx_retire := true;
          rx_retire_old();
        end;
        rx_ep_secure := true;
        rx_ep_kset := f.kset;
      end;
      if f.kset != rx_ep_kset then
        error "key set changes inside an epoch";
      end;
      assert !isundefined(rx_key[rx_set]) "secure flit with no receive key";
      assert rx_key[rx_set] = f.key & rx_ctr = f.ctr "receiver uses another key or counter than the sender";
    end;

    held[held_len].entry := f.entry;
    held[held_len].epno := rx_epno;
    held[held_len].ok := false;
    held[held_len].ep := f.ep;
    held_len := held_len + 1;
    rx_ep_len := rx_ep_len + 1;

    if f.eend then
      if rx_ep_secure then
        waits[waits_len].ctr := rx_ctr;
        waits[waits_len].kset := rx_set;
        waits[waits_len].epno := rx_epno;
        waits[waits_len].left := MAC_DIST;
        waits[waits_len].ep := f.ep;
        waits_len := waits_len + 1;
        rx_ctr := rx_ctr + 1;
      else
        mark_ok(rx_epno, f.ep);
      end;
      rx_epno := (rx_epno + 1) % 4;
      rx_ep_len := 0;
      rx_ep_secure := false;
      undefine rx_ep_kset;
      undefine rx_ep_id;
    elsif rx_ep_len = EPOCH then
      error "epoch longer than EPOCH";
    end;
  end;

  rx_exp := inc(rx_exp);
  rx_apply_change();
end;

rule "receive good flit"
  fwd_len > 0
==>
var f: flit_t;
    ahead: seq_t;
begin
  f := fwd[0];
  fwd_pop();
  if rx_up then
    ahead := dist(rx_exp, f.seq);
    if ahead = 0 then
      accept(f);
    elsif ahead >= SEQ_N - DEPTH then
      -- duplicate
    elsif ahead < DEPTH then
      nak_event();
    else
      error "sequence number outside both windows";
    end;
  end;
end;

rule "receive corrupted flit"
  fwd_len > 0
==>
begin
  fwd_pop();
  if rx_up then
    nak_event();
  end;
end;

rule "send ack flit"
  rx_up & rev_len < REV_CAP
==>
begin
  rev[rev_len].ack := (rx_exp + SEQ_N - 1) % SEQ_N;
  rev[rev_len].nak := rx_nak_pending;
  rev_len := rev_len + 1;
  rx_nak_pending := false;
end;

rule "lose ack flit"
  rev_len > 0
==>
begin
  rev_pop();
end;

-- one flit per link clock through the release queue
rule "commit entry"
  held_len > 0 & held[0].ok
==>
begin
  assert checked[held[0].ep] "entry committed before its epoch's macs check";
  assert held[0].entry = delivered "entry committed out of order";
  delivered := delivered + 1;
  for i: 0..CRED-2 do
    held[i] := held[i + 1];
  end;
  undefine held[CRED-1];
  held_len := held_len - 1;
end;

-- software loads the receiver's idle set, then the sender's, and asks for the switch

rule "load receive key"
  sw_stage = 0 & next_key < KEYS - spare_keys() & !tx_switch
  & isundefined(rx_key[1 - tx_set]) & isundefined(tx_key[1 - tx_set])
  & !isundefined(tx_key[tx_set])
==>
begin
  sw_set := 1 - tx_set;
  rx_key[sw_set] := next_key;
  sw_stage := 1;
end;

rule "load transmit key"
  sw_stage = 1
==>
begin
  if isundefined(tx_key[sw_set]) then
    tx_key[sw_set] := next_key;
    sw_stage := 2;
  else
    sw_stage := 0;
    undefine sw_set;
  end;
  next_key := next_key + 1;
end;

rule "request key switch"
  sw_stage = 2
==>
begin
  if !isundefined(tx_key[1 - tx_set]) then
    tx_switch := true;
  end;
  sw_stage := 0;
  undefine sw_set;
end;

-- training

ruleset secure: boolean do
rule "retrain"
  retrains < RETRAINS & faults() < FAULTS & tx_up & rx_up
==>
begin
  retrains := retrains + 1;
  tx_up := false;
  rx_up := false;
  flush();
  stop_replay();
  if secure != tx_secure then
    tx_secure := secure;
    tx_drain := DRAIN_AFTER_CHANGE;
    if SETTING_BY_SEQ then
      rx_change := true;
      rx_change_secure := secure;
      rx_change_seq := tx_next;
      rx_apply_change();
    else
      rx_secure := secure;
    end;
  end;
end;
end;

rule "resume after retrain"
  !tx_up & !rx_up & !ll_fresh
==>
begin
  tx_up := true;
  start_replay(inc(tx_acked));
  rx_up := true;
  rx_nak_sent := false;
  rx_nak_pending := false;
end;

-- the receiver takes the sender's key set and next counter
rule "counter exchange"
  ll_fresh & !exchanged
==>
begin
  exchanged := true;
  if isundefined(tx_key[tx_set]) then
    undefine rx_key;
  elsif tx_set != rx_set | rx_retire then
    undefine rx_key[1 - tx_set];
  end;
  rx_retire := false;
  rx_set := tx_set;
  rx_ctr := tx_ctr;
end;

rule "link-layer init"
  ll_fresh & exchanged
  & (tx_secure -> (!isundefined(tx_key[tx_set]) & !isundefined(rx_key[tx_set])))
==>
begin
  ll_fresh := false;
  exchanged := false;
  tx_up := true;
  rx_up := true;
  rx_secure := tx_secure;
end;

rule "load fresh keys after a reset"
  ll_fresh & exchanged & next_key < KEYS
  & isundefined(tx_key[tx_set]) & isundefined(rx_key[tx_set])
==>
begin
  rx_key[tx_set] := next_key;
  tx_key[tx_set] := next_key;
  next_key := next_key + 1;
end;

rule "link reset"
  link_resets < LINK_RESETS & faults() < FAULTS
==>
begin
  link_resets := link_resets + 1;
  link_reset();
end;

rule "link-domain reset of the sender"
  domain_resets < DOMAIN_RESETS & faults() < FAULTS
==>
begin
  domain_resets := domain_resets + 1;
  link_reset();
  tx_ctr := 0;
  tx_set := 0;
  tx_switch := false;
  if KEYS_RESET_WITH_COUNTERS then
    undefine tx_key;
  end;
  sw_stage := 0;
  undefine sw_set;
end;

liveness "every entry is delivered"
  (sent = MSGS & delivered = MSGS) | next_key = KEYS;
