-- sideband requests from die A to die B within one session, with link-domain resets of die A

const
  NUM_N: 4;
  RESETS: 2;

type
  num_t: 0..NUM_N-1;
  reset_t: 0..RESETS;
  bit_t: 0..1;
  code_t: enum { C_LINK, C_VOID };

  -- num and reset name the message that the link side handed, for the checks only
  msg_t: record
    valid: boolean;
    num: num_t;
    reset: reset_t;
  end;

  frame_t: record
    seq: bit_t;
    code: code_t;
    num: num_t;
    reset: reset_t;
  end;

  -- a serial wire holds one frame, which ends at its last rising clock edge
  wire_t: record
    busy: boolean;
    frame: frame_t;
  end;

  request_t: record
    valid: boolean;
    code: code_t;
    num: num_t;
    reset: reset_t;
    sent: boolean;
    on_wire: boolean;
  end;

var
  -- die A, link domain
  resets: reset_t;
  link_next: num_t;
  link_handed: boolean;
  link_busy: boolean;
  link_void_req: boolean;
  link_void_ack: boolean;

  -- mailbox crossing into the sideband domain
  crossing: msg_t;

  -- die A, sideband domain
  sb_void_req: boolean;
  sb_void_ack: boolean;
  held: msg_t;
  out: request_t;
  tx_seq: bit_t;

  wire_ab: wire_t;
  wire_ba: wire_t;

  -- die B
  rx_exp: bit_t;
  stored: boolean;
  stored_frame: frame_t;
  reply: boolean;
  reply_frame: frame_t;
  mailbox: msg_t;

  -- ghost state
  seen_reset: reset_t;
  delivered_any: boolean;
  last_reset: reset_t;
  last_num: num_t;
  calm: boolean;

procedure clear_msg(var m: msg_t);
begin
  m.valid := false;
  undefine m.num;
  undefine m.reset;
end;

procedure clear_out();
begin
  out.valid := false;
  undefine out.code;
  undefine out.num;
  undefine out.reset;
  out.sent := false;
  out.on_wire := false;
end;

procedure clear_wire(var w: wire_t);
begin
  w.busy := false;
  undefine w.frame;
end;

procedure put_wire(var w: wire_t; f: frame_t);
begin
  assert !w.busy "wire overrun";
  w.busy := true;
  w.frame := f;
end;

function link_frame_on_wire(): boolean;
begin
  return wire_ab.busy & wire_ab.frame.code = C_LINK;
end;

function void_work(): boolean;
begin
  return crossing.valid | held.valid | (out.valid & out.code = C_LINK) | link_frame_on_wire();
end;

-- sideband's answer to the void request
--
-- a request whose only frame is cut short may count as sent or not, so void_first checks
-- both the drop and the void
procedure void_link(void_first: boolean);
var first_on_wire: boolean;
begin
  clear_msg(crossing);
  clear_msg(held);

  first_on_wire := false;
  if link_frame_on_wire() then
    clear_wire(wire_ab);
    if out.valid & out.on_wire then
      first_on_wire := !out.sent;
      out.on_wire := false;
    end;
  end;

  if out.valid & out.code = C_LINK then
    if out.sent | (first_on_wire & void_first) then
      out.code := C_VOID;
      out.sent := false;
    else
      clear_out();
    end;
  end;

  if link_void_req then
    seen_reset := resets;
  end;
  sb_void_ack := true;
end;

-- die B's link side takes a message
procedure deliver(f: frame_t);
begin
  assert f.code != C_VOID "void passed to the link side";
  assert f.reset >= seen_reset "message handed before a reset delivered after the sideband saw the reset";
  if delivered_any & f.reset = last_reset then
    assert f.num = (last_num + 1) % NUM_N "message lost, repeated or out of order";
  else
    assert !delivered_any | f.reset > last_reset "message of an earlier reset delivered after a later one";
    assert f.num = 0 "first message after a reset lost";
  end;
  delivered_any := true;
  last_reset := f.reset;
  last_num := f.num;

  mailbox.valid := true;
  mailbox.num := f.num;
  mailbox.reset := f.reset;
end;

procedure b_receive(f: frame_t);
begin
  if f.seq = rx_exp then
    -- new request, dropped unanswered while the consumer is busy
    if f.code = C_LINK & mailbox.valid then
      return;
    end;
    if f.code = C_LINK then
      deliver(f);
    end;
    stored := true;
    stored_frame := f;
    reply := true;
    reply_frame := f;
    rx_exp := 1 - rx_exp;
  elsif stored then
    assert stored_frame.seq = f.seq "stored reply of the other sequence bit";
    reply := true;
    reply_frame := stored_frame;
  end;
end;

procedure a_receive(f: frame_t);
begin
  if out.valid & f.seq = tx_seq
     & (f.code = out.code | (out.code = C_VOID & f.code = C_LINK)) then
    assert f.num = out.num & f.reset = out.reset "reply to another request taken";
    clear_out();
    tx_seq := 1 - tx_seq;
  end;
end;

startstate "reset"
begin
  resets := 0;
  link_next := 0;
  link_handed := false;
  link_busy := false;
  link_void_req := false;
  link_void_ack := false;
  clear_msg(crossing);
  sb_void_req := false;
  sb_void_ack := false;
  clear_msg(held);
  clear_out();
  tx_seq := 0;
  clear_wire(wire_ab);
  clear_wire(wire_ba);
  rx_exp := 0;
  stored := false;
  undefine stored_frame;
  reply := false;
  undefine reply_frame;
  clear_msg(mailbox);
  seen_reset := 0;
  delivered_any := false;
  undefine last_reset;
  undefine last_num;
  calm := false;
end;

-- die A, link domain

rule "link side hands a message"
  !link_void_req & !link_void_ack & !link_busy
==>
begin
  assert !crossing.valid "crossing overwritten";
  crossing.valid := true;
  crossing.num := link_next;
  crossing.reset := resets;
  link_next := (link_next + 1) % NUM_N;
  link_handed := true;
  link_busy := true;
end;

rule "link-domain reset"
  !calm & resets < RESETS
==>
begin
  resets := resets + 1;
  link_next := 0;
  link_handed := false;
  link_busy := false;
  link_void_req := true;
  link_void_ack := false;
end;

rule "link side samples the void answer"
  link_void_ack != sb_void_ack
==>
begin
  link_void_ack := sb_void_ack;
  if link_void_ack then
    link_void_req := false;
  end;
end;

-- die A, sideband domain

ruleset void_first: boolean do

  rule "sideband sees the void request"
    link_void_req & !sb_void_req
  ==>
  begin
    sb_void_req := true;
    void_link(void_first);
  end;

  rule "sideband voids while it sees the request"
    sb_void_req & (void_work() | (link_void_req & seen_reset != resets))
  ==>
  begin
    void_link(void_first);
  end;

end;

rule "sideband sees the void request withdrawn"
  !link_void_req & sb_void_req
==>
begin
  sb_void_req := false;
  sb_void_ack := false;
end;

-- the crossing's return handshake is taken to settle within the void handshake
rule "sideband takes the message"
  crossing.valid & !held.valid & !sb_void_req
==>
begin
  held := crossing;
  clear_msg(crossing);
  link_busy := false;
end;

rule "sideband makes it the outstanding request"
  held.valid & !out.valid & !sb_void_req
==>
begin
  out.valid := true;
  out.code := C_LINK;
  out.num := held.num;
  out.reset := held.reset;
  out.sent := false;
  out.on_wire := false;
  clear_msg(held);
end;

-- first copy, and any retransmission after a timeout
rule "sideband sends the request"
  out.valid & !wire_ab.busy & (out.code = C_VOID | !sb_void_req)
==>
var f: frame_t;
begin
  f.seq := tx_seq;
  f.code := out.code;
  f.num := out.num;
  f.reset := out.reset;
  put_wire(wire_ab, f);
  out.on_wire := true;
end;

-- wires, in order, each frame delivered or lost

ruleset lost: boolean do

  rule "frame from A ends"
    wire_ab.busy & (!lost | !calm)
  ==>
  var f: frame_t;
  begin
    f := wire_ab.frame;
    clear_wire(wire_ab);
    if out.valid & out.on_wire then
      out.sent := true;
      out.on_wire := false;
    end;
    if !lost then
      b_receive(f);
    end;
  end;

  rule "frame from B ends"
    wire_ba.busy & (!lost | !calm)
  ==>
  var f: frame_t;
  begin
    f := wire_ba.frame;
    clear_wire(wire_ba);
    if !lost then
      a_receive(f);
    end;
  end;

end;

-- die B

rule "B sends the reply"
  reply & !wire_ba.busy
==>
begin
  put_wire(wire_ba, reply_frame);
  reply := false;
  undefine reply_frame;
end;

rule "B link side takes its message"
  mailbox.valid
==>
begin
  clear_msg(mailbox);
end;

rule "losses and resets stop"
  !calm
==>
begin
  calm := true;
end;

invariant "sequence bits agree while nothing is outstanding"
  !out.valid -> tx_seq = rx_exp;

invariant "a void stands only for a request handed before a reset"
  (out.valid & out.code = C_VOID) -> out.reset < resets;

invariant "the sideband holds nothing handed before the reset it saw"
  (crossing.valid -> crossing.reset >= seen_reset)
  & (held.valid -> held.reset >= seen_reset)
  & ((out.valid & out.code = C_LINK) -> out.reset >= seen_reset)
  & (link_frame_on_wire() -> wire_ab.frame.reset >= seen_reset);

invariant "nothing of an earlier reset is left once the link side may hand again"
  (!link_void_req & !link_void_ack) ->
    ((crossing.valid -> crossing.reset = resets)
     & (held.valid -> held.reset = resets)
     & ((out.valid & out.code = C_LINK) -> out.reset = resets)
     & (link_frame_on_wire() -> wire_ab.frame.reset = resets));

liveness "every message handed since the last reset is delivered"
  calm & !link_void_req & !link_void_ack & !link_busy
  & !crossing.valid & !held.valid & !out.valid
  & (link_handed -> (delivered_any & last_reset = resets & last_num = (link_next + NUM_N - 1) % NUM_N));
