const
  NF: 5;
  NB: 5;
  SLOTS: 3;
  DEPTH: 2;
  MAX_ERR: 2;
  MAX_POS: 12;

  -- false gives the drop rule that only kills unpacked flits behind a drop
  DROP_ALL_BEHIND: true;

type
  seq_t: 0..NF+2;
  beat_t: 0..NB;
  ctx_t: 0..3;
  pos_t: 0..MAX_POS;
  slot_t: 0..SLOTS-1;
  err_t: 0..MAX_ERR;
  kind_t: enum { K_IDLE, K_DATA, K_REPLAY, K_MARKER };
  tag_t: enum { T_EMPTY, T_HDR, T_BEAT };

  -- speculative or committed copy: write position, context and straddle
  spec_t: record
    wp: pos_t;
    ctx: ctx_t;
    open: boolean;
    half: beat_t;
  end;

  write_t: record
    pos: pos_t;
    first: beat_t;
    second: beat_t;
    ctx: ctx_t;
  end;

  stage_t: record
    valid: boolean;
    crc_ok: boolean;
    kind: kind_t;
    seq: seq_t;
    unpacked: boolean;
    drop: boolean;
    gated: boolean;
    nw: 0..2;
    w: array [0..1] of write_t;
    snap: spec_t;
  end;

  entry_t: record
    unread: boolean;
    first: beat_t;
    second: beat_t;
    ctx: ctx_t;
  end;

var
  -- sender
  s: seq_t;
  nxt: seq_t;
  base: seq_t;
  cview: pos_t;
  nerr: err_t;

  -- retry
  e: seq_t;

  -- receiver
  spec: spec_t;
  com: spec_t;
  commit: pos_t;
  sb: stage_t;
  sc: stage_t;

  -- receive buffer and fabric side
  buf: array [0..DEPTH-1] of entry_t;
  rd: pos_t;

-- message stream
-- f0: H1 B0 B0 | f1: B1 B1 H2 | f2: B2 B2 B3 | f3: B3 H1 B4 | f4: B4 E E
function tag_of(f: seq_t; i: slot_t): tag_t;
begin
  switch f
  case 0: if i = 0 then return T_HDR; else return T_BEAT; endif;
  case 1: if i = 2 then return T_HDR; else return T_BEAT; endif;
  case 2: return T_BEAT;
  case 3: if i = 1 then return T_HDR; else return T_BEAT; endif;
  case 4: if i = 0 then return T_BEAT; else return T_EMPTY; endif;
  else return T_EMPTY;
  endswitch;
end;

function val_of(f: seq_t; i: slot_t): beat_t;
begin
  switch f
  case 0: if i = 0 then return 1; else return 0; endif;
  case 1: if i = 2 then return 2; else return 1; endif;
  case 2: if i = 2 then return 3; else return 2; endif;
  case 3: if i = 0 then return 3; elsif i = 1 then return 1; else return 4; endif;
  case 4: return 4;
  else return 0;
  endswitch;
end;

function ctx_of_beat(b: beat_t): ctx_t;
begin
  switch b
  case 0, 1, 4: return 1;
  else return 2;
  endswitch;
end;

-- credits consumed by flits before f (beats that start in them)
function consumed(f: seq_t): pos_t;
begin
  switch f
  case 0: return 0;
  case 1: return 1;
  case 2: return 2;
  case 3: return 4;
  else return 5;
  endswitch;
end;

function is_data(k: kind_t): boolean;
begin
  return k = K_DATA | k = K_REPLAY;
end;

-- corrupted body: pattern 0 is all empty, 1..8 give each slot a header or a beat
function garbage_tag(p: 0..8; i: slot_t): tag_t;
var d: 0..7;
begin
  if p = 0 then
    return T_EMPTY;
  endif;
  d := p - 1;
  if i = 1 then d := d / 2; elsif i = 2 then d := d / 4; endif;
  if d % 2 = 1 then
    return T_BEAT;
  endif;
  return T_HDR;
end;

procedure reset_all();
begin
  s := 0;
  nxt := 0;
  base := 0;
  cview := 0;
  nerr := 0;
  e := 0;
  spec.wp := 0;
  spec.ctx := 0;
  spec.open := false;
  undefine spec.half;
  com := spec;
  commit := 0;
  undefine sb;
  sb.valid := false;
  sb.unpacked := false;
  undefine sc;
  sc.valid := false;
  sc.unpacked := false;
  for i: 0..DEPTH-1 do
    undefine buf[i];
    buf[i].unread := false;
  endfor;
  rd := 0;
end;

startstate "reset"
begin
  reset_all();
end;

-- act: 0 send next, 1 idle, 2 marker, 3 go back to the last ack and send
-- err: 0 clean, 1 corrupted and not unpackable, 2.. corrupted with header
--      seq equal to the prediction and garbage tag pattern err-2
ruleset act: 0..3; err: 0..10; drain: boolean; ack: boolean; cred: boolean do
rule "link clock"
  (err = 0 | nerr < MAX_ERR)
  & (act != 3 | base < s)
  & (!drain | rd < commit)
  & (!ack | base < e)
  & (!cred | cview < rd)
==>
var
  accept: boolean;
  dropev: boolean;
  pred: seq_t;
  a: stage_t;
  st: spec_t;
  tg: tag_t;
  vl: beat_t;
  fseq: seq_t;
  fkind: kind_t;
  idx: 0..DEPTH-1;
  nb: stage_t;
  nc: stage_t;
begin
  -- predicted sequence from the registered E
  pred := e;
  if sb.valid & sb.unpacked then pred := pred + 1; endif;
  if sc.valid & sc.unpacked then pred := pred + 1; endif;

  -- end of pipeline: the accept rule of retry
  accept := sc.valid & sc.crc_ok & !sc.drop & is_data(sc.kind) & sc.seq = e;
  dropev := sc.valid & sc.unpacked & !accept;

  cover "duplicates ahead of E" sc.valid & sc.kind = K_REPLAY & sc.seq + 2 = e
    & sb.valid & sb.kind = K_REPLAY & sb.seq + 1 = e & act = 0 & s = e;
  cover "bad flit unpacked ahead of good E" dropev & !sc.crc_ok
    & sb.valid & sb.crc_ok & sb.seq = e & !sb.unpacked;

  if accept then
    assert sc.unpacked "accepted flit was never unpacked";
    assert !sc.gated "accepted flit met the free-space gate";
    for p: 0..MAX_POS do
      if p >= commit & p < sc.snap.wp then
        buf[p % DEPTH].unread := true;
      endif;
    endfor;
    commit := sc.snap.wp;
    com := sc.snap;
    e := e + 1;
  endif;

  -- stage b writes, gated by free space against the read pointer
  nb := sb;
  if sb.valid & sb.unpacked then
    for k: 0..1 do
      if k < sb.nw then
        if sb.w[k].pos - rd < DEPTH then
          idx := sb.w[k].pos % DEPTH;
          assert !buf[idx].unread "write landed on an unread entry";
          buf[idx].first := sb.w[k].first;
          buf[idx].second := sb.w[k].second;
          buf[idx].ctx := sb.w[k].ctx;
        else
          nb.gated := true;
        endif;
      endif;
    endfor;
  endif;
  undefine nb.w;
  nb.nw := 0;

  -- sender and channel
  if act = 3 then
    s := base;
  endif;
  if act = 0 | act = 3 then
    if s < nxt then
      fkind := K_REPLAY;
      fseq := s;
      s := s + 1;
    elsif nxt < NF & consumed(nxt + 1) - cview <= DEPTH then
      fkind := K_DATA;
      fseq := nxt;
      nxt := nxt + 1;
      s := s + 1;
    else
      fkind := K_IDLE;
      fseq := 0;
    endif;
  elsif act = 1 then
    fkind := K_IDLE;
    fseq := 0;
  else
    fkind := K_MARKER;
    fseq := 0;
  endif;
  if ack then
    base := e;
  endif;
  if cred then
    cview := rd;
  endif;

  -- arrival: speculative unpack

  undefine a;
  a.valid := true;
  a.drop := false;
  a.gated := false;
  a.nw := 0;
  if err = 0 then
    a.crc_ok := true;
    a.kind := fkind;
    a.seq := fseq;
  elsif err = 1 then
    nerr := nerr + 1;
    a.crc_ok := false;
    a.kind := K_IDLE;
    a.seq := 0;
  else
    nerr := nerr + 1;
    a.crc_ok := false;
    a.kind := K_DATA;
    a.seq := pred;
  endif;
  a.unpacked := is_data(a.kind) & a.seq = pred;

  st := spec;
  if a.unpacked then
    for i: 0..SLOTS-1 do
      if err = 0 then
        tg := tag_of(fseq, i);
        vl := val_of(fseq, i);
      else
        tg := garbage_tag(err - 2, i);
        vl := NB;
      endif;
      if tg = T_HDR then
        if err = 0 then st.ctx := vl; else st.ctx := 3; endif;
      elsif tg = T_BEAT then
        if st.open then
          a.w[a.nw].pos := st.wp;
          a.w[a.nw].first := st.half;
          a.w[a.nw].second := vl;
          a.w[a.nw].ctx := st.ctx;
          a.nw := a.nw + 1;
          assert st.wp < MAX_POS "position range";
          st.wp := st.wp + 1;
          st.open := false;
          undefine st.half;
        else
          st.open := true;
          st.half := vl;
        endif;
      endif;
    endfor;
    a.snap := st;
  endif;

  -- advance, or reload and kill what is behind a dropped unpacked flit
  nc := nb;
  if dropev then
    spec := com;
    if DROP_ALL_BEHIND | nc.unpacked then
      nc.drop := true;
    endif;
    nc.unpacked := false;
    if DROP_ALL_BEHIND | a.unpacked then
      a.drop := true;
    endif;
    a.unpacked := false;
    undefine a.w;
    a.nw := 0;
  elsif a.unpacked then
    spec := a.snap;
  endif;
  if !nc.unpacked then undefine nc.snap; endif;
  if !a.unpacked then undefine a.snap; endif;
  sc := nc;
  sb := a;

  -- fabric side reads one committed entry
  if drain then
    idx := rd % DEPTH;
    assert buf[idx].unread "read of an entry that was never committed";
    assert buf[idx].first = rd & buf[idx].second = rd & buf[idx].ctx = ctx_of_beat(rd)
      "wrong beat or context delivered";
    buf[idx].unread := false;
    undefine buf[idx].first;
    undefine buf[idx].second;
    undefine buf[idx].ctx;
    rd := rd + 1;
  endif;
end;
end;

rule "restart after the stream is read"
  rd = NB & sb.valid & !sb.unpacked & sc.valid & !sc.unpacked
==>
begin
  reset_all();
end;

invariant "commit within the stream" commit <= NB;
invariant "commit never passes the buffer" commit - rd <= DEPTH;
invariant "read behind commit" rd <= commit;
invariant "accepted count matches" e <= NF;
liveness "stream delivered" rd = NB;
