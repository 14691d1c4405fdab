-- Flit link receive sequencer, cycle by cycle

-- Sizes as in the protocol model: a sequence space of 12 with a receive
-- span of 3, the duplicate span and the receive buffer twice the span, a
-- NAK queue of two ranges and selective ranges of up to two flits. The
-- buffer has four single-port banks, one for each beat, of six rows. One
-- rule is one clock cycle. The decoder raises fd_rx_valid at most once in
-- four cycles, with beat 0 of a data flit in the same cycle and beats 1
-- to 3 after it. A buffer read and a bypassed beat both reach m_axis two
-- cycles after they start.
const
  SEQ: 12;
  HALF: 6;
  WIN: 3;
  RXBUF: 6;
  DUP: 6;
  NAKQ: 2;
  RLIM: 2;

type
  seq_t: 0..SEQ-1;
  beat_t: 0..3;
  row_t: 0..RXBUF-1;
  cnt_t: 1..RLIM;
  nak_t: enum { NAK_NONE, NAK_SEL, NAK_GB };
  mode_t: enum { WRITE, BYPASS };

  range_t: record
    kind: nak_t;
    first: seq_t;
    cnt: cnt_t;
  end;

  -- One beat on its way to m_axis
  beatq_t: record
    valid: boolean;
    seq: seq_t;
    beat: beat_t;
  end;

var
  e: seq_t;
  d: seq_t;
  h: seq_t;
  bm: array [0..WIN-1] of boolean;
  bank: array [beat_t] of array [row_t] of seq_t;
  nq: array [0..NAKQ-1] of range_t;
  nqn: 0..NAKQ;

  -- fq_nak_* as presented to the encoder, with fq_ack = E-1
  nak_q: range_t;

  -- beats of the flit taken by the sequencer
  in_act: boolean;
  in_mode: mode_t;
  in_seq: seq_t;
  in_beat: beat_t;
  gap: 0..3;

  -- delivery from the buffer
  rd_act: boolean;
  rd_seq: seq_t;
  rd_beat: beat_t;
  slot: 0..3;
  ram_q: beatq_t;
  byp_q: beatq_t;
  m_q: beatq_t;

  -- m_axis checker
  dexp: seq_t;
  bexp: beat_t;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function inc(a: seq_t; n: 0..SEQ): seq_t;
begin
  return (a + n) % SEQ;
end;

procedure clear_beat(var q: beatq_t);
begin
  undefine q;
  q.valid := false;
end;

procedure set_beat(var q: beatq_t; s: seq_t; b: beat_t);
begin
  q.valid := true;
  q.seq := s;
  q.beat := b;
end;

-- Queue the run f .. f+n-1, or fall back to a go-back NAK
procedure queue_run(f: seq_t; n: 0..SEQ);
begin
  if n = 0 then return; endif;
  if nqn > 0 & nq[0].kind = NAK_GB then return; endif;
  if n > RLIM | nqn = NAKQ then
    cover "NAK queue full" nqn = NAKQ;
    cover "run longer than the range limit" n > RLIM;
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

procedure nq_pop();
var i: 0..NAKQ;
begin
  i := 0;
  while i + 1 < nqn do
    nq[i] := nq[i+1];
    i := i + 1;
  end;
  undefine nq[nqn-1];
  nqn := nqn - 1;
end;

startstate
  e := 0;
  d := 0;
  h := 0;
  for k: 0..WIN-1 do
    bm[k] := false;
  end;
  undefine bank;
  undefine nq;
  nqn := 0;
  undefine nak_q;
  nak_q.kind := NAK_NONE;
  in_act := false;
  undefine in_mode;
  undefine in_seq;
  undefine in_beat;
  gap := 0;
  rd_act := false;
  undefine rd_seq;
  undefine rd_beat;
  slot := 0;
  clear_beat(ram_q);
  clear_beat(byp_q);
  clear_beat(m_q);
  dexp := 0;
  bexp := 0;
end;

-- Inputs of one cycle: a data flit (arrive 1) or a control flit (arrive 2)
-- with number E-DUP+pick or E+pick, the encoder taking the presented NAK,
-- and the hole timer expiring
ruleset arrive: 0..2; pick: 0..DUP+WIN-1; take: boolean; hole: boolean do
rule "cycle"
  (arrive = 0 | gap = 0)
  & (arrive != 0 | pick = 0)
  & (arrive != 2 | (pick <= WIN & pick >= dist(h, e)))
  & (!take | nak_q.kind != NAK_NONE)
  & (!hole | (arrive = 0 & nqn = 0 & !bm[0] & e != h))
==>
var
  e0: seq_t;
  d0: seq_t;
  h0: seq_t;
  slot0: 0..3;
  bm0: array [0..WIN-1] of boolean;
  s: seq_t;
  off: seq_t;
  walked: boolean;
  bypass: boolean;
  newbit: boolean;
  nbit: 0..WIN-1;
  start: boolean;
  wr: boolean;
  rd: boolean;
  last: seq_t;
begin
  e0 := e;
  d0 := d;
  h0 := h;
  bm0 := bm;
  slot0 := slot;
  newbit := false;
  bypass := false;
  undefine nbit;

  -- Check the beat on m_axis
  if m_q.valid then
    assert m_q.seq = dexp & m_q.beat = bexp "m_axis beat out of order";
    if bexp = 3 then
      bexp := 0;
      dexp := inc(dexp, 1);
    else
      bexp := bexp + 1;
    endif;
  else
    assert bexp = 0 "m_axis beats of a flit not on consecutive cycles";
  endif;

  -- Move beats toward m_axis
  assert !(ram_q.valid & byp_q.valid) "m_axis collision";
  if ram_q.valid then
    m_q := ram_q;
  elsif byp_q.valid then
    m_q := byp_q;
  else
    clear_beat(m_q);
  endif;
  clear_beat(ram_q);
  clear_beat(byp_q);

  -- Pop the NAK the encoder took, ahead of this cycle's pushes
  if take then
    assert nqn > 0 "NAK taken from an empty queue";
    nq_pop();
  endif;

  -- Classify a flit from the decoder
  if gap > 0 then gap := gap - 1; endif;
  if slot > 0 then slot := slot - 1; endif;
  if arrive = 1 then
    s := inc(dist(e0, DUP), pick);
    off := dist(s, e0);
    gap := 3;
    if off < WIN & !bm0[off] then
      in_act := true;
      in_seq := s;
      in_beat := 0;
      if off = 0 & d0 = e0 & slot0 = 0 then
        -- A bypassed flit moves D and E together, because a bit set for
        -- it would let D pass E until the walk steps over it. While a
        -- flit is still in delivery the in-order flit is written
        -- instead, since its beats would meet that flit's on m_axis.
        cover "in-order flit bypasses the buffer" true;
        in_mode := BYPASS;
        bypass := true;
        d := inc(d0, 1);
        slot := 3;
      else
        cover "in-order flit written behind a flit in delivery"
          off = 0 & d0 = e0;
        in_mode := WRITE;
        newbit := true;
        nbit := off;
      endif;
      if off >= dist(h0, e0) then
        queue_run(h0, off - dist(h0, e0));
        h := inc(s, 1);
      endif;
    endif;
  elsif arrive = 2 then
    s := inc(e0, pick);
    gap := 3;
    if pick > dist(h0, e0) then
      queue_run(h0, pick - dist(h0, e0));
      h := s;
    endif;
  endif;

  -- Start a delivery from the buffer. A start slips by one cycle when a
  -- flit arrives, because its reads would then meet that flit's writes
  -- bank by bank.
  start := !rd_act & d0 != e0 & slot0 = 0 & arrive = 0;
  cover "delivery start slips behind an arrival"
    !rd_act & d0 != e0 & slot0 = 0 & !start;
  if start then
    rd_act := true;
    rd_seq := d0;
    rd_beat := 0;
    d := inc(d0, 1);
    slot := 3;
  endif;

  -- Buffer banks: one access per bank per cycle
  wr := in_act & in_mode = WRITE;
  rd := rd_act;
  if wr & rd then
    assert in_beat != rd_beat "bank written and read in one cycle";
  endif;
  if wr then
    assert isundefined(bank[in_beat][in_seq % RXBUF]) "live receive entry overwritten";
    bank[in_beat][in_seq % RXBUF] := in_seq;
  endif;
  if in_act & in_mode = BYPASS then
    set_beat(byp_q, in_seq, in_beat);
  endif;
  if rd then
    assert !isundefined(bank[rd_beat][rd_seq % RXBUF]) "delivery reads a free entry";
    assert bank[rd_beat][rd_seq % RXBUF] = rd_seq "delivery reads another flit's entry";
    undefine bank[rd_beat][rd_seq % RXBUF];
    set_beat(ram_q, rd_seq, rd_beat);
  endif;
  if in_act then
    if in_beat = 3 then
      in_act := false;
      undefine in_mode;
      undefine in_seq;
      undefine in_beat;
    else
      in_beat := in_beat + 1;
    endif;
  endif;
  if rd_act then
    if rd_beat = 3 then
      rd_act := false;
      undefine rd_seq;
      undefine rd_beat;
    else
      rd_beat := rd_beat + 1;
    endif;
  endif;

  -- Step E over one held flit while the buffer has room behind it
  walked := bm0[0] & dist(e0, d0) < RXBUF - WIN;
  if walked | bypass then
    for k: 0..WIN-2 do
      bm[k] := bm0[k+1];
    end;
    bm[WIN-1] := false;
    e := inc(e0, 1);
  endif;
  if newbit then
    if walked then
      bm[nbit - 1] := true;
    else
      bm[nbit] := true;
    endif;
  endif;

  -- Hole timer: the run from E to the first held flit, or to H
  if hole then
    for k: 1..WIN do
      if (k = dist(h0, e0) | (k < WIN & bm0[k])) & nqn = 0 then
        cover "hole timer queues a run of two" k = 2;
        queue_run(e0, k);
      endif;
    end;
  endif;

  -- Present the head trimmed against the new E, dropping a head left
  -- empty
  undefine nak_q;
  nak_q.kind := NAK_NONE;
  if nqn > 0 then
    if nq[0].kind = NAK_GB then
      if e != h then
        nak_q.kind := NAK_GB;
        nak_q.first := e;
        nak_q.cnt := 1;
      else
        cover "go-back NAK dropped at E = H" true;
        nq_pop();
      endif;
    else
      last := inc(nq[0].first, nq[0].cnt - 1);
      if dist(last, e) < HALF then
        nak_q := nq[0];
        if dist(nq[0].first, e) >= HALF then
          cover "NAK trimmed against E" true;
          nak_q.first := e;
          nak_q.cnt := dist(last, e) + 1;
        endif;
      else
        nq_pop();
      endif;
    endif;
  endif;
  if nak_q.kind != NAK_NONE then
    assert dist(nak_q.first, e) < HALF "NAK names a flit at or below its ack";
    assert dist(nak_q.first, e) + nak_q.cnt <= dist(h, e)
      "NAK names a flit beyond the highest seen";
  endif;
end;
end;

invariant "E, D and H in range"
  dist(e, d) <= RXBUF - WIN
  & dist(h, e) <= WIN
  & forall k: 0..WIN-1 do !bm[k] | k < dist(h, e) endforall;

-- Delivery keeps pace with arrivals, so the hold never engages here
invariant "E never held at the buffer limit"
  !bm[0] | dist(e, d) < RXBUF - WIN;

liveness "every held flit delivered"
  d = e & e = h & !in_act & !rd_act & !m_q.valid & !ram_q.valid
  & !byp_q.valid;
