-- Palau-D2D link protocol

-- Sizes: 3-bit sequence numbers, a ring of 4 and a window of 2 keep the
-- same shape as 1,024, 128 and 96. Credit totals run modulo 2 against an
-- allocation of 1. One class, one cell per data flit.

-- Data flows from A to B only. B sends control flits that carry its acks,
-- NAKs and credit totals, so the transmit fields of B and the receive
-- fields of A stay at their flush values.
const
  SEQ: 8;
  RING: 4;
  WIN: 2;
  MODC: 2;
  ALLOC: 1;
  CAP: 2;
  NTAG: 8;
  THRESH: 1;
  LIMIT: 1;
  RWMAX: 2;
  RTMAX: 2;
  ERRS: 1;

type
  bid_t: enum { A, B };
  seq_t: 0..SEQ-1;
  cred_t: 0..MODC-1;
  tag_t: 0..NTAG-1;
  held_t: 0..ALLOC;
  kind_t: enum { K_DATA, K_CTRL, K_INIT, K_INITACK, K_BAD };
  state_t: enum { DOWN, INIT, ACTIVE, RETRAIN, FAILED };

  -- One flit. gtag and gep are model-only: the sender's session tag and
  -- the sequence epoch, so a stale or aliased flit is caught on accept.
  msg_t: record
    kind: kind_t;
    seq: seq_t;
    ack: seq_t;
    nak: boolean;
    cred: cred_t;
    act: boolean;
    gtag: tag_t;
    gep: boolean;
  end;

  chan_t: record
    n: 0..CAP;
    m: array [0..CAP-1] of msg_t;
  end;

  bridge_t: record
    st: state_t;
    tag: tag_t;
    peer: tag_t;
    known: boolean;
    ack1: boolean;          -- INIT_ACK(active = 1) owed
    req: boolean;           -- phy_retrain_req
    -- transmit
    nxt: seq_t;
    oldest: seq_t;
    rp: seq_t;              -- next flit to transmit, new when rp = nxt
    sep: boolean;           -- epoch of nxt
    ring: array [seq_t] of boolean;   -- epoch of each unacked flit
    s: cred_t;
    r: cred_t;
    rw: 0..RWMAX;
    rt: 0..RTMAX;
    -- receive
    expct: seq_t;
    rep: boolean;
    nakwait: boolean;
    naksend: boolean;
    dirty: boolean;
    held: held_t;
    rel: cred_t;
    fault: boolean;         -- a fault event since the last relink
    hold: boolean;          -- reset hold, received flits ignored
    noted: tag_t;           -- last echo seen in the hold
  end;

var
  br: array [bid_t] of bridge_t;
  ch: array [bid_t] of chan_t;       -- ch[b] carries flits into b
  up: boolean;
  training: boolean;
  pack: array [bid_t] of boolean;    -- phy_retrain_ack
  errs: 0..ERRS;
  resets: 0..1;
  reinits: 0..1;
  drops: 0..1;
  early: 0..1;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function cdist(a: cred_t; b: cred_t): cred_t;
begin
  return (a + MODC - b) % MODC;
end;

procedure note_fault();
begin
  for b: bid_t do
    br[b].fault := true;
  end;
end;

procedure clear_ring(b: bid_t);
begin
  for i: seq_t do
    undefine br[b].ring[i];
  end;
end;

procedure flush(b: bid_t);
begin
  alias x: br[b] do
    x.nxt := 0;
    x.oldest := 0;
    x.rp := 0;
    x.sep := false;
    clear_ring(b);
    x.s := 0;
    x.r := 0;
    x.rw := 0;
    x.rt := 0;
    x.expct := 0;
    x.rep := false;
    x.nakwait := false;
    x.naksend := false;
    x.dirty := false;
    x.held := 0;
    x.rel := 0;
    x.ack1 := false;
  end;
end;

procedure enter_init(b: bid_t);
begin
  br[b].st := INIT;
  br[b].tag := (br[b].tag + 1) % NTAG;
  br[b].known := false;
  undefine br[b].peer;
end;

procedure reset_bridge(b: bid_t);
begin
  alias x: br[b] do
    x.st := DOWN;
    x.tag := 0;
    x.known := false;
    undefine x.peer;
    x.req := false;
    x.fault := false;
    x.hold := true;
    undefine x.noted;
  end;
  flush(b);
end;

procedure enter_retrain(b: bid_t);
begin
  alias x: br[b] do
    x.st := RETRAIN;
    x.rw := 0;
    x.rp := x.oldest;
    if x.oldest = x.nxt then
      x.rt := 0;
    else
      if x.rt < RTMAX then x.rt := x.rt + 1; endif;
    endif;
    if x.rt > LIMIT then
      x.st := FAILED;
    endif;
  end;
end;

procedure relink(b: bid_t);
begin
  br[b].st := ACTIVE;
  br[b].nakwait := false;
  br[b].fault := false;
end;

procedure push(o: bid_t; m: msg_t);
begin
  assert ch[o].n < CAP "channel overflow";
  ch[o].m[ch[o].n] := m;
  ch[o].n := ch[o].n + 1;
end;

procedure clear_chan(o: bid_t);
begin
  ch[o].n := 0;
  for i: 0..CAP-1 do
    undefine ch[o].m[i];
  end;
end;

procedure pop(o: bid_t);
begin
  for i: 0..CAP-2 do
    ch[o].m[i] := ch[o].m[i+1];
  end;
  undefine ch[o].m[CAP-1];
  ch[o].n := ch[o].n - 1;
end;

-- Send a normal flit (data or control) from b to o
procedure send_normal(b: bid_t; o: bid_t; k: kind_t; sq: seq_t; ep: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.seq := sq;
  m.ack := (br[b].expct + SEQ - 1) % SEQ;
  m.nak := br[b].naksend;
  m.cred := br[b].rel;
  if k = K_DATA then
    m.gtag := br[b].tag;
    m.gep := ep;
  endif;
  br[b].naksend := false;
  br[b].dirty := false;
  push(o, m);
end;

procedure send_link(b: bid_t; o: bid_t; k: kind_t; act: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.seq := br[b].tag;
  if k = K_INITACK then
    m.ack := br[b].peer;
    m.act := act;
  endif;
  push(o, m);
end;

procedure nak_request(b: bid_t);
begin
  if !br[b].nakwait then
    br[b].nakwait := true;
    br[b].naksend := true;
  endif;
end;

-- Ack and NAK fields of a checked flit, at the sender side of b
procedure take_ack(b: bid_t; o: bid_t; a: seq_t; nak: boolean);
var newold: seq_t;
begin
  alias x: br[b] do
    newold := (a + 1) % SEQ;
    if newold != x.oldest then
      -- acked flits must have been accepted by this session's peer
      if br[o].st = ACTIVE & br[o].known & br[o].peer = x.tag & x.peer = br[o].tag then
        assert dist(br[o].expct, x.oldest) >= dist(newold, x.oldest)
          "ack of a flit the peer never accepted";
      endif;
      -- an ack that passes the replay pointer moves it
      if dist(x.rp, x.oldest) < dist(newold, x.oldest) then
        x.rp := newold;
      endif;
      while x.oldest != newold do
        assert !isundefined(x.ring[x.oldest]) "cell freed twice";
        undefine x.ring[x.oldest];
        x.oldest := (x.oldest + 1) % SEQ;
      end;
      x.rw := 0;
      x.rt := 0;
    endif;
    if nak & x.oldest != x.nxt then
      x.rp := x.oldest;
      if x.rw < RWMAX then x.rw := x.rw + 1; endif;
    endif;
  end;
end;

procedure receive(b: bid_t; o: bid_t; m: msg_t);
var d: seq_t;
begin
  alias x: br[b] do
    if x.hold then
      if m.kind = K_INITACK then x.noted := m.ack; endif;
      return;
    endif;
    switch m.kind
    case K_BAD:
      -- only B receives data, so only B sends NAKs
      if x.st = ACTIVE & b = B then nak_request(b); endif;

    case K_INIT:
      if x.st = ACTIVE then
        flush(b);
        enter_init(b);
        x.peer := m.seq;
        x.known := true;
      elsif x.st = INIT then
        x.peer := m.seq;
        x.known := true;
      endif;

    case K_INITACK:
      if x.st = INIT then
        x.peer := m.seq;
        x.known := true;
        if m.ack = x.tag then
          x.st := ACTIVE;
          x.fault := false;
          if !m.act then x.ack1 := true; endif;
        endif;
      elsif x.st = ACTIVE then
        -- A new peer tag means the peer lost its session: handle as INIT
        if m.seq != x.peer then
          flush(b);
          enter_init(b);
          x.peer := m.seq;
          x.known := true;
        elsif m.ack = x.tag & !m.act then
          x.ack1 := true;
        endif;
      endif;

    case K_DATA, K_CTRL:
      if x.st = ACTIVE then
        -- field ranges: a good flit must always pass them
        assert dist(m.ack, (x.oldest + SEQ - 1) % SEQ) <= dist(x.nxt, x.oldest)
          "good flit fails the ack range check";
        assert cdist(m.cred, x.r) <= cdist(x.s, x.r)
          "good flit fails the credit range check";
        d := dist(m.seq, x.expct);
        if m.kind = K_DATA then
          assert d < WIN | d >= SEQ - WIN "data flit outside the window";
          if d = 0 then
            assert x.held < ALLOC "receive allocation overflow";
            assert m.gtag = x.peer & m.gep = x.rep "accepted flit is not the next one sent";
            x.held := x.held + 1;
            x.expct := (x.expct + 1) % SEQ;
            if x.expct = 0 then x.rep := !x.rep; endif;
            x.nakwait := false;
            x.dirty := true;
          elsif d < SEQ - RING then
            nak_request(b);
          else
            -- a duplicate means the peer missed the ack, so owe it again
            x.dirty := true;
          endif;
        else
          assert d <= WIN | d >= SEQ - WIN "control flit outside the window";
          if d != 0 & d < SEQ - RING then
            nak_request(b);
          endif;
        endif;
        take_ack(b, o, m.ack, m.nak);
        x.r := m.cred;
      endif;
    endswitch;
  end;
end;

startstate
  for b: bid_t do
    undefine br[b];
    reset_bridge(b);
    br[b].hold := false;
    clear_chan(b);
    pack[b] := false;
  end;
  up := false;
  training := true;
  errs := 0;
  resets := 0;
  reinits := 0;
  drops := 0;
  early := 0;
end;

ruleset b: bid_t; o: bid_t do

  -- Link handshake flits
  rule "send INIT"
    b != o & up & br[b].st = INIT & !br[b].known & ch[o].n < CAP
  ==>
    send_link(b, o, K_INIT, false);
  end;

  rule "send INIT_ACK"
    b != o & up & br[b].st = INIT & br[b].known & ch[o].n < CAP
  ==>
    send_link(b, o, K_INITACK, false);
  end;

  rule "send INIT_ACK active"
    b != o & up & br[b].st = ACTIVE & br[b].ack1 & ch[o].n < CAP
  ==>
    send_link(b, o, K_INITACK, true);
    br[b].ack1 := false;
  end;

  -- Data flits; a pending rewind-threshold retrain stops them
  rule "send new data"
    b = A & o = B & up & br[b].st = ACTIVE & !br[b].ack1 & br[b].rw <= THRESH
    & br[b].rp = br[b].nxt & dist(br[b].nxt, br[b].oldest) < WIN
    & cdist(br[b].s, br[b].r) < ALLOC & ch[o].n < CAP
  ==>
    alias x: br[b] do
      x.ring[x.nxt] := x.sep;
      send_normal(b, o, K_DATA, x.nxt, x.sep);
      x.nxt := (x.nxt + 1) % SEQ;
      if x.nxt = 0 then x.sep := !x.sep; endif;
      x.rp := x.nxt;
      x.s := (x.s + 1) % MODC;
    end;
  end;

  rule "send replay"
    b = A & o = B & up & br[b].st = ACTIVE & !br[b].ack1 & br[b].rw <= THRESH
    & br[b].rp != br[b].nxt & ch[o].n < CAP
  ==>
    alias x: br[b] do
      assert !isundefined(x.ring[x.rp]) "replay of a freed flit";
      send_normal(b, o, K_DATA, x.rp, x.ring[x.rp]);
      x.rp := (x.rp + 1) % SEQ;
    end;
  end;

  -- Control flits go only when no replay is ready. An idle control flit
  -- stands for the refresh flit and is sent only while the peer's view of
  -- the ack, credit total or next sequence number is out of date, because
  -- otherwise it changes nothing at the peer.
  rule "send control"
    b != o & up & br[b].st = ACTIVE & !br[b].ack1 & br[b].rw <= THRESH
    & br[b].rp = br[b].nxt & ch[o].n < CAP
    & (br[b].naksend | br[b].dirty
       | (ch[o].n = 0 & (br[b].expct != br[o].oldest | br[b].rel != br[o].r
                         | br[b].rp != br[o].expct)))
  ==>
    send_normal(b, o, K_CTRL, br[b].rp, false);
  end;

  rule "receive"
    b != o & ch[b].n > 0
  ==>
    receive(b, o, ch[b].m[0]);
    pop(b);
  end;

  -- Fire the replay timer only when nothing that could ack is in flight
  -- and every flit and owed answer has gone, because the timer outlasts
  -- a round trip
  rule "replay timer"
    b != o & br[b].st = ACTIVE & br[b].oldest != br[b].nxt
    & br[b].rp = br[b].nxt & br[o].rp = br[o].nxt
    & ch[o].n = 0 & ch[b].n = 0 & !br[o].dirty & !br[o].naksend
    & (br[o].st = ACTIVE | br[o].st = FAILED) & !br[o].ack1
  ==>
    br[b].rp := br[b].oldest;
    if br[b].rw < RWMAX then br[b].rw := br[b].rw + 1; endif;
  end;

  rule "replay timer early"
    b != o & early = 0 & br[b].st = ACTIVE & br[b].oldest != br[b].nxt
  ==>
    early := 1;
    note_fault();
    br[b].rp := br[b].oldest;
    if br[b].rw < RWMAX then br[b].rw := br[b].rw + 1; endif;
  end;

  rule "threshold retrain"
    b != o & up & br[b].st = ACTIVE & br[b].rw > THRESH
  ==>
    assert br[b].fault | br[o].st != ACTIVE
      "retrain without a fault since the last relink";
    br[b].req := true;
    enter_retrain(b);
  end;

  rule "drop request on ack"
    b != o & br[b].req & pack[b]
  ==>
    br[b].req := false;
  end;

  rule "egress drain"
    b != o & br[b].held > 0
  ==>
    br[b].held := br[b].held - 1;
    br[b].rel := (br[b].rel + 1) % MODC;
    br[b].dirty := true;
  end;

  rule "software re-init"
    b != o & (reinits = 0 | br[b].st = FAILED)
  ==>
    if br[b].st != FAILED then reinits := 1; endif;
    note_fault();
    flush(b);
    if up then
      enter_init(b);
    else
      br[b].st := DOWN;
      br[b].known := false;
      undefine br[b].peer;
    endif;
  end;

  rule "bridge reset"
    b != o & resets = 0
  ==>
    resets := 1;
    note_fault();
    reset_bridge(b);
    clear_chan(b);
  end;

  -- The hold outlasts a round trip and an INIT period: every flit of the
  -- old incarnation has arrived, the answers to it have been ignored, and
  -- a peer waiting in INIT has shown the old tag it would echo
  rule "reset hold ends"
    b != o & br[b].hold & ch[o].n = 0 & !br[o].ack1
    & (!(br[o].st = INIT & br[o].known)
       | (!isundefined(br[b].noted) & br[b].noted = br[o].peer))
  ==>
    br[b].hold := false;
    if !isundefined(br[b].noted) then
      br[b].tag := br[b].noted;
      undefine br[b].noted;
    endif;
    clear_chan(b);
    if up then enter_init(b); endif;
  end;

  rule "corrupt flit"
    b != o & ch[b].n > 0 & errs < ERRS
  ==>
    errs := errs + 1;
    note_fault();
    undefine ch[b].m[0];
    ch[b].m[0].kind := K_BAD;
  end;

end;

-- PHY: link-up changes reach both ends in one cycle
rule "phy link down"
  up & (exists b: bid_t do br[b].req endexists | drops = 0)
==>
  if !(exists b: bid_t do br[b].req endexists) then
    drops := 1;
    note_fault();
  endif;
  up := false;
  training := true;
  for b: bid_t do
    clear_chan(b);
    pack[b] := br[b].req;
    if br[b].st = ACTIVE then
      enter_retrain(b);
    elsif br[b].st = INIT then
      br[b].st := DOWN;
      br[b].known := false;
      undefine br[b].peer;
    endif;
  end;
end;

rule "phy training done"
  training & !(exists b: bid_t do br[b].req endexists)
==>
  training := false;
  up := true;
  for b: bid_t do
    pack[b] := false;
    if br[b].st = RETRAIN then
      relink(b);
    elsif br[b].st = DOWN & !br[b].hold then
      enter_init(b);
    endif;
  end;
end;

rule "phy ack late request"
  training & (exists b: bid_t do br[b].req & !pack[b] endexists)
==>
  for b: bid_t do
    if br[b].req then pack[b] := true; endif;
  end;
end;

invariant "far-end credit within the allocation"
  forall b: bid_t do
    br[b].st != ACTIVE | cdist(br[b].s, br[b].r) <= ALLOC
  endforall;

invariant "window"
  forall b: bid_t do
    dist(br[b].nxt, br[b].oldest) <= WIN
    & dist(br[b].rp, br[b].oldest) <= dist(br[b].nxt, br[b].oldest)
  endforall;

invariant "every unacked flit has a descriptor"
  forall b: bid_t do
    forall i: seq_t do
      (dist(i, br[b].oldest) < dist(br[b].nxt, br[b].oldest))
        = !isundefined(br[b].ring[i])
    endforall
  endforall;

invariant "no unacked flit in DOWN or INIT"
  forall b: bid_t do
    (br[b].st != DOWN & br[b].st != INIT) | br[b].oldest = br[b].nxt
  endforall;

liveness "both ends reach one session with nothing unacked"
  forall b: bid_t do
    br[b].st = ACTIVE & br[b].known & br[b].oldest = br[b].nxt
    & (forall o: bid_t do b = o | br[b].peer = br[o].tag endforall)
  endforall;
