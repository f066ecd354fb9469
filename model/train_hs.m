-- training handshake over a lossy sideband, two dies

const
  SESS_N: 2;
  GHOST_N: 2;
  ATTEMPTS: 3;
  STEP_MAX: 5;
  MAP_N: 2;
  PAY_MAX: 63;
  EP_N: 2;
  FAULTS: 1;
  -- counting attempts multiplies the states; it is checked with this set to true and no liveness
  COUNT_ATTEMPTS: false;

type
  die_t: scalarset(2);
  sess_t: 0..SESS_N-1;
  ghost_t: 0..GHOST_N-1;
  bit_t: 0..1;
  pay_t: 0..PAY_MAX;
  step_t: 1..STEP_MAX;
  map_t: 0..MAP_N-1;
  attempt_t: 0..ATTEMPTS;
  ep_t: 0..EP_N-1;

  code_t: enum { C_QUERY, C_INFO, C_HELLO, C_CAPS, C_STEP, C_MAP, C_ECHO, C_RETRAIN, C_FAIL };

  frame_t: record
    ack: boolean;
    seq: bit_t;
    code: code_t;
    pay: pay_t;
    ghost: ghost_t;
  end;

  msg_t: record
    valid: boolean;
    code: code_t;
    pay: pay_t;
    ghost: ghost_t;
  end;

  -- a serial wire without buffering holds one frame at a time
  chan_t: record
    full: boolean;
    frame: frame_t;
  end;

  sb_phase_t: enum { SB_QUIET, SB_QUERY, SB_HELLO, SB_UP };

  sb_t: record
    phase: sb_phase_t;
    tx_sess: sess_t;
    rx_sess: sess_t;
    rx_valid: boolean;
    tx_seq: bit_t;
    exp: bit_t;
    out: msg_t;
    stored: boolean;
    stored_seq: bit_t;
    stored_code: code_t;
    stored_ghost: ghost_t;
    reply: boolean;
    reply_frame: frame_t;
  end;

  ts_t: enum { T_SBUP, T_CAPS, T_PHY, T_EYE, T_EYEW, T_DSKW, T_DSK, T_REP,
               T_AGREE, T_LLINIT, T_MARKW, T_MARK, T_ACTIVE, T_FAILED };

  txm_t: enum { TXM_PRBS, TXM_DESKEW, TXM_FLIT };

  seq_t: record
    st: ts_t;
    attempts: attempt_t;
    fresh: boolean;
    my_ep: ep_t;
    peer_ep: ep_t;
    peer_ep_valid: boolean;
    caps_rx: boolean;
    caps_fresh: boolean;
    caps_ok: boolean;
    caps_seen: 0..EP_N;
    caps_resend: boolean;
    step_rx: array [step_t] of boolean;
    map_rx: boolean;
    map_val: map_t;
    echo_rx: boolean;
    echo_val: map_t;
    echo_sent: boolean;
    my_map: map_t;
    tx_map: map_t;
    tx_map_set: boolean;
    txmode: txm_t;
    rx_enable: boolean;
    marker_seen: boolean;
    final_pend: boolean;
    sq: bit_t;
    send_ghost: ghost_t;
  end;

var
  sb: array [die_t] of sb_t;
  ts: array [die_t] of seq_t;
  chan: array [die_t] of chan_t;
  marker_fly: array [die_t] of boolean;
  faults: 0..FAULTS;

function peer(d: die_t): die_t;
begin
  for e: die_t do
    if e != d then
      return e;
    end;
  end;
  error "no peer";
  return d;
end;

function both_active(): boolean;
begin
  return forall e: die_t do ts[e].st = T_ACTIVE end;
end;

function link_up(d: die_t): boolean;
begin
  return sb[d].phase = SB_UP & sb[d].rx_valid;
end;

function can_send(d: die_t): boolean;
begin
  return !link_up(d) | !sb[d].out.valid;
end;

function training(d: die_t): boolean;
begin
  return ts[d].st != T_ACTIVE & ts[d].st != T_FAILED;
end;

-- channel helpers

procedure push(d: die_t; f: frame_t);
begin
  assert !chan[d].full "channel overflow";
  chan[d].full := true;
  chan[d].frame := f;
end;

procedure pop(d: die_t);
begin
  chan[d].full := false;
  undefine chan[d].frame;
end;

function chan_has_reply(d: die_t): boolean;
begin
  return chan[d].full & chan[d].frame.ack;
end;

procedure clear_msg(var m: msg_t);
begin
  m.valid := false;
  undefine m.code;
  undefine m.pay;
  undefine m.ghost;
end;


procedure clear_stored(d: die_t);
begin
  sb[d].stored := false;
  undefine sb[d].stored_seq;
  undefine sb[d].stored_code;
  undefine sb[d].stored_ghost;
end;

procedure set_reply(d: die_t; seq: bit_t; code: code_t; pay: pay_t; ghost: ghost_t);
begin
  sb[d].reply := true;
  sb[d].reply_frame.ack := true;
  sb[d].reply_frame.seq := seq;
  sb[d].reply_frame.code := code;
  sb[d].reply_frame.pay := pay;
  sb[d].reply_frame.ghost := ghost;
end;

procedure clear_reply(d: die_t);
begin
  sb[d].reply := false;
  undefine sb[d].reply_frame;
end;

procedure start_query(d: die_t);
begin
  sb[d].phase := SB_QUERY;
  sb[d].out.valid := true;
  sb[d].out.code := C_QUERY;
  sb[d].out.pay := 0;
  sb[d].out.ghost := 0;
  sb[d].tx_seq := 0;
end;

procedure sb_reset(d: die_t);
begin
  sb[d].phase := SB_QUIET;
  sb[d].tx_sess := 0;
  sb[d].rx_sess := 0;
  sb[d].rx_valid := false;
  sb[d].tx_seq := 0;
  sb[d].exp := 0;
  clear_msg(sb[d].out);
  clear_stored(d);
  clear_reply(d);
  -- the sideband half of the outbound crossing drops what it holds
end;

-- sequencer helpers

procedure clear_flags(d: die_t);
begin
  ts[d].caps_rx := false;
  undefine ts[d].caps_fresh;
  ts[d].caps_ok := false;
  ts[d].caps_seen := EP_N;
  ts[d].caps_resend := false;
  for s: step_t do
    ts[d].step_rx[s] := false;
  end;
  ts[d].map_rx := false;
  undefine ts[d].map_val;
  ts[d].echo_rx := false;
  undefine ts[d].echo_val;
  ts[d].echo_sent := false;
end;

procedure clear_attempt(d: die_t);
begin
  clear_flags(d);
  undefine ts[d].my_map;
  undefine ts[d].tx_map;
  ts[d].tx_map_set := false;
  ts[d].txmode := TXM_PRBS;
  ts[d].rx_enable := false;
  ts[d].marker_seen := false;
  -- flits in flight live a few link cycles, far less than any restart
  marker_fly[d] := false;
  marker_fly[peer(d)] := false;
end;

procedure send(d: die_t; code: code_t; value: pay_t);
var pay: pay_t;
begin
  pay := value;
  if code != C_CAPS & code != C_RETRAIN then
    pay := value + 8 * ts[d].my_ep;
  end;
  assert can_send(d) "mailbox busy";
  -- a message handed over while the sideband is down is dropped
  if link_up(d) then
    sb[d].out.valid := true;
    sb[d].out.code := code;
    sb[d].out.pay := pay;
    sb[d].out.ghost := ts[d].send_ghost;
    ts[d].send_ghost := (ts[d].send_ghost + 1) % GHOST_N;
  end;
end;

procedure enter_failed(d: die_t);
begin
  clear_attempt(d);
  ts[d].st := T_FAILED;
  ts[d].final_pend := true;
  -- entering FAILED performs the link-reset completions
  ts[d].sq := 0;
  ts[d].fresh := true;
end;

-- count a failed attempt and go back to the start
procedure restart(d: die_t);
begin
  clear_attempt(d);
  -- what the partner sent for the abandoned pairing is stale from here on
  ts[d].peer_ep_valid := false;
  if COUNT_ATTEMPTS then
    ts[d].attempts := ts[d].attempts + 1;
  end;
  if ts[d].attempts >= ATTEMPTS then
    enter_failed(d);
  else
    ts[d].st := T_SBUP;
  end;
end;

-- a restart of the partner is not counted, and never ends in FAILED
procedure restart_for_partner(d: die_t);
begin
  clear_attempt(d);
  ts[d].st := T_SBUP;
end;

procedure begin_training(d: die_t);
begin
  ts[d].final_pend := false;
  clear_attempt(d);
  ts[d].peer_ep_valid := false;
  ts[d].attempts := 0;
  ts[d].st := T_SBUP;
end;

-- the epoch belongs to the sideband domain, so a link-domain reset keeps it
procedure seq_reset(d: die_t);
begin
  begin_training(d);
  ts[d].fresh := true;
  ts[d].sq := 0;
  ts[d].peer_ep := 0;
  ts[d].peer_ep_valid := false;
  ts[d].send_ghost := 0;
end;

function caps_pay(d: die_t): pay_t;
begin
  return (ts[d].fresh ? 1 : 0) + 2 * ts[d].my_ep
         + (ts[d].peer_ep_valid ? 8 * ts[d].peer_ep + 32 : 0);
end;

procedure take_caps(d: die_t; pay: pay_t);
begin
  ts[d].caps_rx := true;
  ts[d].caps_fresh := (pay % 2 = 1);
  ts[d].caps_seen := pay >= 32 ? (pay / 8) % 4 : EP_N;
  ts[d].caps_ok := ts[d].caps_seen = ts[d].my_ep & ts[d].st = T_CAPS;
end;

-- the link side consumes one mailbox entry
procedure seq_receive(d: die_t; is_new: boolean; rx_code: code_t; rx_pay: pay_t);
var code: code_t; pay: pay_t; new_ep: boolean; tagged: boolean; current: boolean;
begin
  if is_new then
    -- partner restarted its sideband; what it sent before is void
    if training(d) then
      if ts[d].st = T_SBUP | ts[d].st = T_CAPS then
        clear_flags(d);
        ts[d].st := T_SBUP;
      else
        restart(d);
      end;
    end;
    ts[d].peer_ep_valid := false;
    return;
  end;

  code := rx_code;
  pay := rx_pay;
  tagged := code != C_CAPS & code != C_RETRAIN;
  if tagged then
    current := ts[d].peer_ep_valid & pay / 8 = ts[d].peer_ep;
    pay := pay % 8;
  end;

  switch code
  case C_CAPS:
    new_ep := !ts[d].peer_ep_valid | (pay / 2) % 4 != ts[d].peer_ep;
    if ts[d].st = T_SBUP | ts[d].st = T_CAPS then
      if new_ep then
        clear_flags(d);
      end;
      take_caps(d, pay);
      if new_ep & ts[d].st = T_CAPS then
        ts[d].caps_resend := true;
      end;
    elsif ts[d].st = T_ACTIVE then
      begin_training(d);
      take_caps(d, pay);
    elsif ts[d].st = T_FAILED then
      begin_training(d);
      ts[d].fresh := true;
      take_caps(d, pay);
    else
      -- the partner sends no CAPS once this die has left T_CAPS, so this is a restart,
      -- whatever its epoch
      restart_for_partner(d);
      take_caps(d, pay);
    end;
    ts[d].peer_ep := (pay / 2) % 4;
    ts[d].peer_ep_valid := true;

  case C_RETRAIN:
    if ts[d].st = T_ACTIVE then
      begin_training(d);
    end;

  case C_FAIL:
    if pay = 2 then
      if ts[d].st != T_FAILED then
        enter_failed(d);
        ts[d].final_pend := false;
      end;
    elsif !current | ts[d].st = T_FAILED then
      -- stale, from the previous attempt
    elsif ts[d].st = T_ACTIVE then
      begin_training(d);
    else
      restart(d);
    end;

  case C_STEP:
    if current & ts[d].st != T_FAILED then
      switch pay
      case 1:
        assert ts[d].st = T_SBUP | ts[d].st = T_CAPS | ts[d].st = T_PHY "unexpected STEP 1";
      case 2:
        assert ts[d].st = T_PHY | ts[d].st = T_EYE | ts[d].st = T_EYEW "unexpected STEP 2";
      case 3:
        assert ts[d].st = T_EYEW | ts[d].st = T_DSKW "unexpected STEP 3";
      case 4:
        assert ts[d].st = T_DSKW | ts[d].st = T_DSK | ts[d].st = T_REP | ts[d].st = T_AGREE "unexpected STEP 4";
      case 5:
        assert ts[d].st = T_AGREE | ts[d].st = T_LLINIT | ts[d].st = T_MARKW "unexpected STEP 5";
      else
        error "bad step number";
      end;
      assert !ts[d].step_rx[pay] "second copy of a step";
      ts[d].step_rx[pay] := true;
    end;

  case C_MAP:
    if current & ts[d].st != T_FAILED then
      assert ts[d].st = T_DSKW | ts[d].st = T_DSK | ts[d].st = T_REP | ts[d].st = T_AGREE "unexpected MAP";
      assert !ts[d].map_rx "second MAP";
      ts[d].map_rx := true;
      ts[d].map_val := pay;
    end;

  case C_ECHO:
    if current & ts[d].st != T_FAILED then
      assert ts[d].st = T_AGREE "unexpected MAP_ECHO";
      assert !ts[d].echo_rx "second MAP_ECHO";
      ts[d].echo_rx := true;
      ts[d].echo_val := pay;
    end;

  else
    error "link-management code reached the sequencer";
  end;
end;

-- sideband receive of one frame
procedure sb_receive(d: die_t; f: frame_t);
var hello_sess: sess_t; need: boolean;
begin
  if !f.ack then
    switch f.code
    case C_QUERY:
      if sb[d].rx_valid then
        set_reply(d, 0, C_INFO, sb[d].rx_sess + 4, 0);
      else
        set_reply(d, 0, C_INFO, sb[d].rx_sess, 0);
      end;

    case C_HELLO:
      hello_sess := f.pay % 4;
      need := f.pay >= 4;
      if !sb[d].rx_valid | hello_sess != sb[d].rx_sess then
        sb[d].rx_sess := hello_sess;
        sb[d].rx_valid := true;
        sb[d].exp := 0;
        clear_stored(d);
        seq_receive(d, true, C_HELLO, 0);
        if need & sb[d].phase = SB_UP then
          clear_msg(sb[d].out);
          start_query(d);
        end;
      end;
      set_reply(d, 0, C_HELLO, hello_sess, 0);

    case C_INFO:
      error "INFO sent as a request";

    else
      if !sb[d].rx_valid then
        -- no session of the partner yet
      elsif f.seq = sb[d].exp then
        if true then
          seq_receive(d, false, f.code, f.pay);
          sb[d].stored := true;
          sb[d].stored_seq := f.seq;
          sb[d].stored_code := f.code;
          sb[d].stored_ghost := f.ghost;
          set_reply(d, f.seq, f.code, 0, f.ghost);
          sb[d].exp := 1 - sb[d].exp;
        end;
      else
        if sb[d].stored then
          assert sb[d].stored_seq = f.seq "stored reply of the wrong sequence bit";
          set_reply(d, sb[d].stored_seq, sb[d].stored_code, 0, sb[d].stored_ghost);
        end;
      end;
    end;
  else
    if sb[d].out.valid then
      if sb[d].out.code = C_QUERY then
        if f.code = C_INFO then
          sb[d].tx_sess := (f.pay % 4 + 1) % SESS_N;
          sb[d].phase := SB_HELLO;
          sb[d].out.code := C_HELLO;
          sb[d].out.pay := sb[d].tx_sess + (sb[d].rx_valid ? 0 : 4);
        end;
      elsif sb[d].out.code = C_HELLO then
        if f.code = C_HELLO & f.pay = sb[d].tx_sess then
          sb[d].phase := SB_UP;
          clear_msg(sb[d].out);
          sb[d].tx_seq := 0;
        end;
      else
        if f.code = sb[d].out.code & f.seq = sb[d].tx_seq then
          assert f.ghost = sb[d].out.ghost "stale reply taken";
          clear_msg(sb[d].out);
          sb[d].tx_seq := 1 - sb[d].tx_seq;
        end;
      end;
    end;
  end;
end;

-- sideband engine rules

ruleset d: die_t do

  -- quiet after reset: every reply to the previous incarnation has arrived or been lost
  rule "sb leave quiet"
    sb[d].phase = SB_QUIET & !chan[d].full & !chan_has_reply(peer(d)) & !sb[peer(d)].reply
  ==>
  begin
    start_query(d);
  end;

  rule "sb send request"
    sb[d].out.valid & !chan[d].full & !sb[d].reply
  ==>
  var f: frame_t;
  begin
    f.ack := false;
    f.seq := (sb[d].out.code = C_QUERY | sb[d].out.code = C_HELLO) ? 0 : sb[d].tx_seq;
    f.code := sb[d].out.code;
    f.pay := sb[d].out.pay;
    if sb[d].out.code = C_HELLO then
      -- the need flag follows the current receive session on every copy
      f.pay := sb[d].tx_sess + (sb[d].rx_valid ? 0 : 4);
    end;
    f.ghost := sb[d].out.ghost;
    push(d, f);
  end;

  rule "sb send reply"
    sb[d].reply & !chan[d].full
  ==>
  begin
    push(d, sb[d].reply_frame);
    clear_reply(d);
  end;

  -- channel from d to its peer

  rule "channel deliver"
    chan[d].full
  ==>
  var f: frame_t;
  begin
    f := chan[d].frame;
    pop(d);
    sb_receive(peer(d), f);
  end;

  rule "channel drop or corrupt"
    chan[d].full
  ==>
  begin
    pop(d);
  end;

  -- resets

  rule "full reset"
    true
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    sb_reset(d);
    ts[d].my_ep := 0;
    seq_reset(d);
  end;

  rule "sideband-only reset"
    true
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    sb_reset(d);
    ts[d].my_ep := 0;
  end;

  rule "link-domain reset"
    true
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    seq_reset(d);
  end;

end;

-- sequencer rules

ruleset d: die_t do

  rule "seq sideband lost"
    training(d) & ts[d].st != T_SBUP & !link_up(d)
  ==>
  begin
    if ts[d].st = T_CAPS then
      clear_flags(d);
      ts[d].st := T_SBUP;
    else
      restart(d);
    end;
  end;

  rule "seq timeout or unit failure"
    training(d) & can_send(d)
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    if ts[d].attempts + 1 < ATTEMPTS then
      send(d, C_FAIL, 1);
    end;
    restart(d);
  end;

  -- a lost marker can only end in the marker wait timing out, whatever the fault budget
  rule "seq marker timeout"
    ts[d].st = T_MARK & !ts[d].marker_seen & !marker_fly[peer(d)] & can_send(d)
    & (ts[peer(d)].st = T_MARK | ts[peer(d)].st = T_ACTIVE)
  ==>
  begin
    if ts[d].attempts + 1 < ATTEMPTS then
      send(d, C_FAIL, 1);
    end;
    restart(d);
  end;

  rule "seq final fail"
    ts[d].st = T_FAILED & ts[d].final_pend & can_send(d)
  ==>
  begin
    send(d, C_FAIL, 2);
    ts[d].final_pend := false;
  end;

  rule "seq caps"
    ts[d].st = T_SBUP & link_up(d) & can_send(d)
  ==>
  begin
    ts[d].my_ep := (ts[d].my_ep + 1) % EP_N;
    ts[d].caps_ok := ts[d].caps_rx & ts[d].caps_seen = ts[d].my_ep;
    send(d, C_CAPS, caps_pay(d));
    ts[d].st := T_CAPS;
  end;

  rule "seq caps again"
    ts[d].st = T_CAPS & ts[d].caps_resend & can_send(d)
  ==>
  begin
    send(d, C_CAPS, caps_pay(d));
    ts[d].caps_resend := false;
  end;

  rule "seq phy at rate"
    ts[d].st = T_CAPS & ts[d].caps_rx & ts[d].caps_ok & !ts[d].caps_resend & can_send(d)
  ==>
  begin
    if ts[d].caps_fresh then
      ts[d].fresh := true;
    end;
    ts[d].caps_rx := false;
    undefine ts[d].caps_fresh;
    ts[d].caps_ok := false;
    send(d, C_STEP, 1);
    ts[d].st := T_PHY;
  end;

  -- clock calibration and the eye sweep take no time here
  rule "seq clock cal and eye sweep"
    ts[d].st = T_PHY & ts[d].step_rx[1] & can_send(d)
  ==>
  begin
    ts[d].step_rx[1] := false;
    send(d, C_STEP, 2);
    ts[d].st := T_EYEW;
  end;

  rule "seq deskew pattern on"
    ts[d].st = T_EYEW & ts[d].step_rx[2] & can_send(d)
  ==>
  begin
    ts[d].step_rx[2] := false;
    ts[d].txmode := TXM_DESKEW;
    send(d, C_STEP, 3);
    ts[d].st := T_DSKW;
  end;

  rule "seq deskew start"
    ts[d].st = T_DSKW & ts[d].step_rx[3]
  ==>
  begin
    ts[d].step_rx[3] := false;
    ts[d].st := T_DSK;
  end;

  ruleset m: map_t do
    rule "seq deskew done"
      ts[d].st = T_DSK & can_send(d)
    ==>
    begin
      ts[d].my_map := m;
      send(d, C_STEP, 4);
      ts[d].st := T_REP;
    end;
  end;

  rule "seq send map"
    ts[d].st = T_REP & can_send(d)
  ==>
  begin
    send(d, C_MAP, ts[d].my_map);
    ts[d].st := T_AGREE;
  end;

  rule "seq pattern off"
    ts[d].st = T_AGREE & ts[d].step_rx[4] & ts[d].txmode = TXM_DESKEW
  ==>
  begin
    ts[d].txmode := TXM_PRBS;
  end;

  rule "seq echo"
    ts[d].st = T_AGREE & ts[d].map_rx & !ts[d].echo_sent & can_send(d)
  ==>
  begin
    ts[d].tx_map := ts[d].map_val;
    ts[d].tx_map_set := true;
    send(d, C_ECHO, ts[d].map_val);
    ts[d].echo_sent := true;
  end;

  rule "seq agreed"
    ts[d].st = T_AGREE & ts[d].step_rx[4] & ts[d].txmode != TXM_DESKEW & ts[d].echo_sent & ts[d].echo_rx
  ==>
  begin
    if ts[d].echo_val = ts[d].my_map then
      ts[d].step_rx[4] := false;
      ts[d].map_rx := false;
      undefine ts[d].map_val;
      ts[d].echo_rx := false;
      undefine ts[d].echo_val;
      ts[d].echo_sent := false;
      ts[d].st := T_LLINIT;
    else
      error "echo differs from the map sent";
    end;
  end;

  rule "seq link-layer init"
    ts[d].st = T_LLINIT & can_send(d)
  ==>
  begin
    if ts[d].fresh then
      ts[d].sq := 0;
    end;
    ts[d].txmode := TXM_FLIT;
    ts[d].rx_enable := true;
    send(d, C_STEP, 5);
    ts[d].st := T_MARKW;
  end;

  rule "seq send marker"
    ts[d].st = T_MARKW & ts[d].step_rx[5]
  ==>
  begin
    ts[d].step_rx[5] := false;
    marker_fly[d] := true;
    ts[d].st := T_MARK;
  end;

  rule "marker arrives"
    marker_fly[d] & ts[peer(d)].rx_enable
  ==>
  begin
    marker_fly[d] := false;
    ts[peer(d)].marker_seen := true;
  end;

  rule "marker lost"
    marker_fly[d]
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    marker_fly[d] := false;
  end;

  rule "seq active"
    ts[d].st = T_MARK & ts[d].marker_seen
  ==>
  begin
    ts[d].st := T_ACTIVE;
    ts[d].fresh := false;
  end;

  rule "seq local retrain"
    ts[d].st = T_ACTIVE & can_send(d)
    & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    send(d, C_RETRAIN, 0);
    begin_training(d);
  end;

end;

-- link-layer traffic advances both sequence states together
rule "traffic"
  both_active()
==>
begin
  for e: die_t do
    ts[e].sq := 1 - ts[e].sq;
  end;
end;

startstate
begin
  for d: die_t do
    sb_reset(d);
    ts[d].my_ep := 0;
    seq_reset(d);
    chan[d].full := false;
    undefine chan[d].frame;
    marker_fly[d] := false;
  end;
  faults := 0;
end;

invariant "same lane maps when both active"
  both_active() ->
    forall e: die_t do ts[e].tx_map_set & ts[e].tx_map = ts[peer(e)].my_map end;

invariant "link-layer state consistent when both active"
  both_active() -> forall e: die_t do ts[e].sq = ts[peer(e)].sq end;

invariant "deskew pattern on while correlating"
  forall d: die_t do
    (ts[d].st = T_DSK & !ts[peer(d)].step_rx[4] &
     (ts[peer(d)].st = T_DSKW | ts[peer(d)].st = T_DSK | ts[peer(d)].st = T_REP | ts[peer(d)].st = T_AGREE))
      -> ts[peer(d)].txmode = TXM_DESKEW
  end;

invariant "fewer faults than attempts never end in FAILED"
  forall d: die_t do ts[d].st != T_FAILED end;

liveness "both dies reach ACTIVE"
  both_active();
