-- go-back-n replay, one data direction with a reverse ack channel

const
  SEQ_N: 8;
  DEPTH: 4;
  MSGS: 12;
  FWD_CAP: 3;
  REV_CAP: 2;

type
  seq_t: 0..SEQ_N-1;
  id_t: 0..MSGS-1;
  count_t: 0..MSGS;
  slot_t: 0..DEPTH-1;
  kind_t: enum { DATA, REPLAY };

  fwd_flit_t: record
    kind: kind_t;
    seq: seq_t;
    id: id_t;
  end;

  rev_flit_t: record
    ack: seq_t;
    nak: boolean;
  end;

var
  -- sender
  tx_active: boolean;
  tx_next: seq_t;
  tx_acked: seq_t;
  tx_replaying: boolean;
  tx_replay_ptr: seq_t;
  tx_buf: array [slot_t] of id_t;

  -- receiver
  rx_active: boolean;
  rx_exp: seq_t;
  rx_nak_sent: boolean;
  rx_nak_pending: boolean;

  -- channels, oldest first
  fwd: array [0..FWD_CAP-1] of fwd_flit_t;
  fwd_len: 0..FWD_CAP;
  rev: array [0..REV_CAP-1] of rev_flit_t;
  rev_len: 0..REV_CAP;

  -- ghost state
  sent: count_t;
  freed: count_t;
  delivered: count_t;
  calm: boolean;

function dist(base: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_N - base) % SEQ_N;
end;

function inc(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_N;
end;

-- entries held, from the sequence registers alone
function window(): seq_t;
begin
  return dist(inc(tx_acked), tx_next);
end;

procedure fwd_push(kind: kind_t; seq: seq_t; id: id_t);
begin
  fwd[fwd_len].kind := kind;
  fwd[fwd_len].seq := seq;
  fwd[fwd_len].id := id;
  fwd_len := fwd_len + 1;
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
  for i: 0..REV_CAP-2 do
    rev[i] := rev[i + 1];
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
  tx_replaying := false;
  undefine tx_replay_ptr;
end;

procedure start_replay(from: seq_t);
begin
  if from = tx_next then
    stop_replay();
  else
    tx_replaying := true;
    tx_replay_ptr := from;
  end;
end;

-- receiver side of a bad crc or an unexpected sequence number
procedure nak_event();
begin
  if !rx_nak_sent then
    rx_nak_sent := true;
    rx_nak_pending := true;
  end;
end;

procedure reset_all();
begin
  tx_active := true;
  tx_next := 0;
  tx_acked := SEQ_N - 1;
  stop_replay();
  undefine tx_buf;
  rx_active := true;
  rx_exp := 0;
  rx_nak_sent := false;
  rx_nak_pending := false;
  flush();
  sent := 0;
  freed := 0;
  delivered := 0;
end;

startstate "reset"
begin
  reset_all();
  calm := false;
end;

-- sender

rule "pack new flit"
  tx_active & !tx_replaying & sent < MSGS & window() < DEPTH & fwd_len < FWD_CAP
==>
begin
  assert isundefined(tx_buf[tx_next % DEPTH]) "pack overwrites a live entry";
  tx_buf[tx_next % DEPTH] := sent;
  fwd_push(DATA, tx_next, sent);
  tx_next := inc(tx_next);
  sent := sent + 1;
end;

rule "send replay flit"
  tx_active & tx_replaying & fwd_len < FWD_CAP
==>
var slot: slot_t;
begin
  slot := tx_replay_ptr % DEPTH;
  assert dist(tx_acked, tx_replay_ptr) >= 1 & dist(tx_acked, tx_replay_ptr) <= sent - freed "replay outside the window";
  assert !isundefined(tx_buf[slot]) "replay reads a free entry";
  fwd_push(REPLAY, tx_replay_ptr, tx_buf[slot]);
  if inc(tx_replay_ptr) = tx_next then
    stop_replay();
  else
    tx_replay_ptr := inc(tx_replay_ptr);
  end;
end;

rule "replay timer expires"
  tx_active & window() > 0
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

  -- free up to the ack
  for i: 1..DEPTH do
    if i <= step then
      assert tx_buf[(tx_acked + i) % DEPTH] < delivered "entry freed before its ack";
      undefine tx_buf[(tx_acked + i) % DEPTH];
      freed := freed + 1;
    end;
  end;

  -- a replay pointer overtaken by the ack skips ahead
  ptr_step := DEPTH + 1;
  if tx_replaying then
    ptr_step := dist(tx_acked, tx_replay_ptr);
  end;
  tx_acked := ack;

  if nak | ptr_step <= step then
    start_replay(inc(ack));
  end;
end;

-- receiver

rule "receive good flit"
  fwd_len > 0
==>
var flit: fwd_flit_t;
    ahead: seq_t;
begin
  flit := fwd[0];
  fwd_pop();
  ahead := dist(rx_exp, flit.seq);
  if ahead = 0 then
    assert flit.id = delivered "delivery out of order or duplicated";
    delivered := delivered + 1;
    rx_exp := inc(rx_exp);
    rx_nak_sent := false;
  elsif ahead >= SEQ_N - DEPTH then
    assert flit.id + SEQ_N - ahead = delivered "duplicate does not match its delivery";
  elsif ahead < DEPTH then
    nak_event();
  else
    error "sequence number outside both windows";
  end;
end;

rule "receive corrupted flit"
  !calm & fwd_len > 0
==>
begin
  fwd_pop();
  nak_event();
end;

rule "drop flit silently"
  !calm & fwd_len > 0
==>
begin
  fwd_pop();
end;

rule "corrupted idle flit"
  !calm & rx_active
==>
begin
  nak_event();
end;

rule "send ack flit"
  rx_active & rev_len < REV_CAP
==>
begin
  rev[rev_len].ack := (rx_exp + SEQ_N - 1) % SEQ_N;
  rev[rev_len].nak := rx_nak_pending;
  rev_len := rev_len + 1;
  rx_nak_pending := false;
end;

rule "lose ack flit"
  !calm & rev_len > 0
==>
begin
  rev_pop();
end;

-- training and resets

rule "retrain"
  !calm & tx_active & rx_active
==>
begin
  tx_active := false;
  rx_active := false;
  stop_replay();
  flush();
end;

rule "resume sender"
  !tx_active
==>
begin
  tx_active := true;
  start_replay(inc(tx_acked));
end;

rule "resume receiver"
  !rx_active
==>
begin
  rx_active := true;
  rx_nak_sent := false;
  rx_nak_pending := false;
end;

rule "link reset"
  !calm & (sent > 0 | !tx_active | !rx_active)
==>
begin
  reset_all();
end;

rule "channel stops losing"
  !calm
==>
begin
  calm := true;
end;

-- properties

invariant "window within depth"
  sent - freed <= DEPTH & dist(tx_acked, tx_next) = (sent - freed + 1) % SEQ_N;

invariant "sequence registers match counts"
  tx_next = sent % SEQ_N & rx_exp = delivered % SEQ_N & tx_acked = (freed + SEQ_N - 1) % SEQ_N;

invariant "freed only after delivery"
  freed <= delivered & delivered <= sent;

invariant "live entries exactly the window"
  forall i: 1..DEPTH do
    (i <= sent - freed) = !isundefined(tx_buf[(tx_acked + i) % DEPTH])
  end;

invariant "live entries hold their flit"
  forall i: 1..DEPTH do
    i <= sent - freed -> tx_buf[(tx_acked + i) % DEPTH] = freed + i - 1
  end;

invariant "replay pointer inside the window"
  tx_replaying -> (dist(tx_acked, tx_replay_ptr) >= 1 & dist(tx_acked, tx_replay_ptr) <= sent - freed);

liveness "drains once the channel stops losing"
  calm & tx_active & rx_active & sent = MSGS & delivered = MSGS & freed = MSGS;
