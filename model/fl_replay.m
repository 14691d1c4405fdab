-- Flit link selective replay protocol

-- Sizes: a sequence space of 12 with a window of 3 keeps the shape of
-- 1,024 and 128. The receive span is the window, the duplicate span and
-- the receive buffer are twice the window, and both buffer sizes divide
-- the sequence space as 128 and 256 divide 1,024. Data flows from A to B.
-- B answers with control flits that carry its ack and NAKs, and A sends
-- control flits that carry one past its highest transmitted number.
const
  SEQ: 12;
  HALF: 6;
  WIN: 3;
  RXBUF: 6;
  DUP: 6;
  NAKQ: 2;
  RLIM: 2;
  RPLQ: 2;
  CAP: 2;
  NFLIT: 13;

type
  seq_t: 0..SEQ-1;
  id_t: 0..NFLIT-1;
  cnt_t: 1..RLIM;
  kind_t: enum { DATA, CTRL };
  nak_t: enum { NAK_NONE, NAK_SEL, NAK_GB };

  -- A to B. The payload is the flit's place in the upper-layer stream.
  fwd_t: record
    kind: kind_t;
    seq: seq_t;
    id: id_t;
  end;

  -- B to A
  rev_t: record
    ack: seq_t;
    nak: nak_t;
    first: seq_t;
    cnt: cnt_t;
  end;

  range_t: record
    kind: nak_t;
    first: seq_t;
    cnt: cnt_t;
  end;

var
  -- sender A
  sent: 0..NFLIT;
  nxt: seq_t;
  oldest: seq_t;
  rp: seq_t;
  rq: array [0..RPLQ-1] of range_t;
  rqn: 0..RPLQ;
  rbuf: array [0..WIN-1] of id_t;

  -- receiver B
  e: seq_t;
  d: seq_t;
  h: seq_t;
  bm: array [0..WIN-1] of boolean;
  xbuf: array [0..RXBUF-1] of id_t;
  nq: array [0..NAKQ-1] of range_t;
  nqn: 0..NAKQ;
  dirty: boolean;
  dcnt: 0..NFLIT;

  -- channels
  ab: array [0..CAP-1] of fwd_t;
  abn: 0..CAP;
  ba: array [0..CAP-1] of rev_t;
  ban: 0..CAP;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function inc(a: seq_t; n: 0..SEQ): seq_t;
begin
  return (a + n) % SEQ;
end;

-- Sender side

procedure rq_pop();
begin
  for i: 0..RPLQ-2 do
    rq[i] := rq[i+1];
  end;
  undefine rq[RPLQ-1];
  rqn := rqn - 1;
end;

procedure rq_clear();
begin
  undefine rq;
  rqn := 0;
end;

-- Trim the head range against the ack, dropping ranges left empty
procedure rq_trim_head();
var last: seq_t;
begin
  while rqn > 0 do
    last := inc(rq[0].first, rq[0].cnt - 1);
    if dist(last, oldest) >= HALF then
      cover "sender drops a range behind the ack" true;
      rq_pop();
    else
      if dist(rq[0].first, oldest) >= HALF then
        cover "sender trims a range against the ack" true;
        rq[0].cnt := dist(last, oldest) + 1;
        rq[0].first := oldest;
      endif;
      return;
    endif;
  end;
end;

procedure rewind();
begin
  rp := oldest;
  rq_clear();
end;

procedure take_rev(m: rev_t);
var newold: seq_t;
begin
  -- ack within oldest-1 .. highest transmitted
  newold := inc(m.ack, 1);
  assert dist(newold, oldest) <= dist(nxt, oldest)
    "ack beyond the highest transmitted flit or behind the oldest unacked";
  while oldest != newold do
    undefine rbuf[oldest % WIN];
    oldest := inc(oldest, 1);
  end;

  -- an ack that passes a replay position moves it
  if dist(rp, oldest) > dist(nxt, oldest) then
    cover "ack passes the go-back pointer" true;
    rp := oldest;
  endif;
  rq_trim_head();

  switch m.nak
  case NAK_SEL:
    assert dist(m.first, oldest) < HALF
      "selective NAK names a flit at or below its ack";
    assert dist(m.first, oldest) + m.cnt <= dist(nxt, oldest)
      "selective NAK names a flit never transmitted";
    if rqn < RPLQ then
      rq[rqn].kind := NAK_SEL;
      rq[rqn].first := m.first;
      rq[rqn].cnt := m.cnt;
      rqn := rqn + 1;
    else
      -- full range FIFO: a rewind covers the new range
      cover "range FIFO full at the sender" true;
      rewind();
    endif;
  case NAK_GB:
    assert m.first = oldest "go-back NAK does not start one past its ack";
    assert oldest != nxt "go-back NAK with nothing transmitted unacked";
    rewind();
  endswitch;
end;

procedure push_ab(m: fwd_t);
begin
  assert abn < CAP "channel overflow";
  ab[abn] := m;
  abn := abn + 1;
end;

procedure send_data(s: seq_t);
var m: fwd_t;
begin
  assert !isundefined(rbuf[s % WIN]) "replay reads a released entry";
  assert rbuf[s % WIN] % SEQ = s "replay reads another flit's entry";
  assert dist(s, oldest) < dist(nxt, oldest) "replay of a flit not unacked";
  undefine m;
  m.kind := DATA;
  m.seq := s;
  m.id := rbuf[s % WIN];
  push_ab(m);
end;

-- Receiver side

procedure nq_pop();
begin
  for i: 0..NAKQ-2 do
    nq[i] := nq[i+1];
  end;
  undefine nq[NAKQ-1];
  nqn := nqn - 1;
end;

-- Queue the run f .. f+n-1, or fall back to a go-back NAK
procedure queue_run(f: seq_t; n: 0..SEQ);
begin
  if n = 0 then return; endif;
  if nqn > 0 & nq[0].kind = NAK_GB then return; endif;
  if n > RLIM | nqn = NAKQ then
    cover "run longer than the range limit" n > RLIM;
    cover "NAK queue full" nqn = NAKQ;
    undefine nq;
    nq[0].kind := NAK_GB;
    nqn := 1;
  else
    nq[nqn].kind := NAK_SEL;
    nq[nqn].first := f;
    nq[nqn].cnt := n;
    nqn := nqn + 1;
  endif;
end;

-- Step E over held flits while the buffer has room behind it
procedure walk();
begin
  while bm[0] & dist(e, d) < RXBUF - WIN do
    for k: 0..WIN-2 do
      bm[k] := bm[k+1];
    end;
    bm[WIN-1] := false;
    e := inc(e, 1);
    dirty := true;
  end;
  cover "E held at the buffer limit" bm[0];
end;

procedure take_fwd(m: fwd_t);
var off: seq_t;
begin
  off := dist(m.seq, e);
  if m.kind = DATA then
    assert off < WIN | off >= SEQ - DUP "data flit at or beyond E+W";
    assert off < WIN | off >= SEQ - WIN "duplicate more than W behind E";
    cover "duplicate in the receive span" off < WIN & bm[off];
    cover "duplicate behind E" off >= WIN;
    if off < WIN & !bm[off] then
      assert isundefined(xbuf[m.seq % RXBUF]) "live receive entry overwritten";
      xbuf[m.seq % RXBUF] := m.id;
      bm[off] := true;
      if off >= dist(h, e) then
        queue_run(h, off - dist(h, e));
        h := inc(m.seq, 1);
      endif;
      walk();
    endif;
  else
    assert off <= WIN "control flit beyond E+W";
    assert off >= dist(h, e) "control flit behind H";
    if off > dist(h, e) then
      cover "control flit finds a missing run" true;
      queue_run(h, off - dist(h, e));
      h := m.seq;
    endif;
  endif;
end;

-- Next NAK, trimmed against E
procedure bind_nak(var m: rev_t);
var last: seq_t;
begin
  m.nak := NAK_NONE;
  while nqn > 0 & m.nak = NAK_NONE do
    if nq[0].kind = NAK_GB then
      -- nothing is known missing once E reaches H
      if e != h then
        m.nak := NAK_GB;
        m.first := e;
        m.cnt := 1;
      else
        cover "go-back NAK dropped at E = H" true;
      endif;
    else
      last := inc(nq[0].first, nq[0].cnt - 1);
      if dist(last, e) < HALF then
        m.nak := NAK_SEL;
        if dist(nq[0].first, e) < HALF then
          m.first := nq[0].first;
          m.cnt := nq[0].cnt;
        else
          cover "receiver trims a range against E" true;
          m.first := e;
          m.cnt := dist(last, e) + 1;
        endif;
      else
        cover "receiver drops a range behind E" true;
      endif;
    endif;
    nq_pop();
  end;
end;

procedure send_rev();
var m: rev_t;
begin
  undefine m;
  m.ack := dist(e, 1);
  bind_nak(m);
  assert ban < CAP "channel overflow";
  ba[ban] := m;
  ban := ban + 1;
  dirty := false;
end;

startstate
  sent := 0;
  nxt := 0;
  oldest := 0;
  rp := 0;
  undefine rq;
  rqn := 0;
  undefine rbuf;
  e := 0;
  d := 0;
  h := 0;
  for k: 0..WIN-1 do
    bm[k] := false;
  end;
  undefine xbuf;
  undefine nq;
  nqn := 0;
  dirty := false;
  dcnt := 0;
  undefine ab;
  abn := 0;
  undefine ba;
  ban := 0;
end;

-- Sender A

rule "send new flit"
  sent < NFLIT & dist(nxt, oldest) < WIN & rp = nxt & rqn = 0 & abn < CAP
==>
  assert isundefined(rbuf[nxt % WIN]) "unacked replay entry overwritten";
  rbuf[nxt % WIN] := sent;
  nxt := inc(nxt, 1);
  rp := nxt;
  sent := sent + 1;
  send_data(dist(nxt, 1));
end;

rule "send go-back replay"
  rp != nxt & abn < CAP
==>
  send_data(rp);
  rp := inc(rp, 1);
end;

rule "send selective replay"
  rp = nxt & rqn > 0 & abn < CAP
==>
  send_data(rq[0].first);
  if rq[0].cnt = 1 then
    rq_pop();
    rq_trim_head();
  else
    rq[0].first := inc(rq[0].first, 1);
    rq[0].cnt := rq[0].cnt - 1;
  endif;
end;

-- Control flits that would change nothing at the far end are left out,
-- except at the end of the stream so that the final state is not stuck
rule "send control from A"
  rp = nxt & rqn = 0 & abn = 0
  & (nxt != h | (sent = NFLIT & oldest = nxt))
==>
  undefine ab[0];
  ab[0].kind := CTRL;
  ab[0].seq := nxt;
  abn := 1;
end;

rule "replay timer expires"
  oldest != nxt
==>
  rewind();
end;

rule "A takes a flit"
  ban > 0
==>
  take_rev(ba[0]);
  for i: 0..CAP-2 do
    ba[i] := ba[i+1];
  end;
  undefine ba[CAP-1];
  ban := ban - 1;
end;

-- Receiver B

rule "B takes a flit"
  abn > 0
==>
  take_fwd(ab[0]);
  for i: 0..CAP-2 do
    ab[i] := ab[i+1];
  end;
  undefine ab[CAP-1];
  abn := abn - 1;
end;

rule "deliver"
  d != e
==>
  assert !isundefined(xbuf[d % RXBUF]) "delivery reads a free entry";
  assert xbuf[d % RXBUF] = dcnt "delivered out of order or twice";
  undefine xbuf[d % RXBUF];
  d := inc(d, 1);
  dcnt := dcnt + 1;
  cover "delivery wraps the sequence space" dcnt = SEQ + 1;
  walk();
end;

-- An ack change or a NAK is sent while the channel has room, and a
-- refresh only while A's view of the ack is out of date
rule "send control from B"
  ban < CAP & (dirty | nqn > 0 | (ban = 0 & e != oldest))
==>
  send_rev();
end;

-- The timer runs while E is missing below H, so that it also recovers a
-- lost NAK for a run that a control flit found. It expires only with both
-- channels empty, because NAK_RETRY outlasts a round trip.
rule "hole timer expires"
  !bm[0] & nqn = 0 & e != h & abn = 0 & ban = 0
==>
  -- the run from E to the first held flit, or to H
  for k: 1..WIN do
    if (k = dist(h, e) | (k < WIN & bm[k])) & nqn = 0 then
      cover "hole timer queues a run of two" k = 2;
      cover "hole timer finds no held flit" k = dist(h, e);
      queue_run(e, k);
    endif;
  end;
end;

-- Channels and retrain

rule "lose a flit to B"
  abn > 0
==>
  for i: 0..CAP-2 do
    ab[i] := ab[i+1];
  end;
  undefine ab[CAP-1];
  abn := abn - 1;
end;

rule "lose a flit to A"
  ban > 0
==>
  for i: 0..CAP-2 do
    ba[i] := ba[i+1];
  end;
  undefine ba[CAP-1];
  ban := ban - 1;
end;

rule "retrain"
  abn > 0 | ban > 0 | nqn > 0 | oldest != nxt
==>
  undefine ab;
  abn := 0;
  undefine ba;
  ban := 0;
  undefine nq;
  nqn := 0;
  rewind();
end;

-- Properties

invariant "window"
  dist(nxt, oldest) <= WIN
  & dist(rp, oldest) <= dist(nxt, oldest);

invariant "every unacked flit has its replay entry"
  forall s: seq_t do
    dist(s, oldest) >= dist(nxt, oldest)
    | (!isundefined(rbuf[s % WIN]) & rbuf[s % WIN] % SEQ = s)
  endforall;

invariant "an ack never covers a flit B has not taken in order"
  dist(e, oldest) <= dist(nxt, oldest)
  & dist(h, e) <= WIN
  & dist(e, d) <= RXBUF - WIN;

invariant "delivered count follows D"
  dcnt % SEQ = d & sent % SEQ = nxt;

liveness "every flit delivered and acked"
  sent = NFLIT & dcnt = NFLIT & oldest = nxt;
