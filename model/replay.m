-- Palau-D2D replay pipeline, cycle by cycle

-- Sizes: 3-bit sequence numbers, window 2 plus headroom 2 in a ring of 4,
-- three cells of two slots, flits of up to three slots, one class. A flit
-- occupies the wire for FLIT cycles. One rule is one clock cycle.
const
  SEQ: 8;
  RING: 4;
  WIN: 2;
  NCELL: 3;
  FLIT: 2;
  LOSS: 1;

type
  seq_t: 0..SEQ-1;
  ring_t: 0..RING-1;
  cell_t: 0..NCELL-1;
  cstate_t: enum { FREE, QUEUED, CARRY, HELD };
  ver_t: 0..1;

  -- Descriptor: up to two cells, the first slot offset, the slot count
  desc_t: record
    valid: boolean;
    c0: cell_t;
    c1: cell_t;
    ncell: 1..2;
    tailpart: boolean;      -- last cell continues in the next flit
    gid: 0..3;              -- model-only: commit order
  end;

  -- A flit in the pipeline or on the wire
  flit_t: record
    full: boolean;
    seq: seq_t;
    d: desc_t;
    v0: ver_t;              -- model-only: cell versions read
    v1: ver_t;
  end;

var
  cell: array [cell_t] of cstate_t;
  ver: array [cell_t] of ver_t;
  queue: array [0..NCELL-1] of cell_t;
  qlen: 0..NCELL;
  carry: cell_t;            -- undefined when no cell is partly sent
  ring: array [ring_t] of desc_t;
  verring: array [ring_t] of record v0: ver_t; v1: ver_t; end;
  nxt: seq_t;
  oldest: seq_t;
  walk: seq_t;
  rp: seq_t;
  winopen: boolean;         -- registered window check
  p1: flit_t;               -- past the window check
  p2: flit_t;               -- commit stage
  r1: flit_t;               -- replay descriptor read, cells next cycle
  busy: 0..FLIT-1;          -- wire cycles left of the flit being sent
  gnext: 0..3;
  -- receiver
  expct: seq_t;
  gexp: 0..3;
  losses: 0..LOSS;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

procedure clear_flit(var f: flit_t);
begin
  undefine f;
  f.full := false;
end;

-- The receiver takes a flit from the wire, or the channel drops it
procedure deliver(f: flit_t; lose: boolean);
begin
  if lose then
    losses := losses + 1;
  elsif f.seq = expct then
    assert f.d.gid = gexp "accepted flit out of order";
    assert f.v0 = verring[f.seq % RING].v0 "accepted flit has stale cell data";
    if f.d.ncell = 2 then
      assert f.v1 = verring[f.seq % RING].v1 "accepted flit has stale cell data";
    endif;
    expct := (expct + 1) % SEQ;
    gexp := (gexp + 1) % 4;
  endif;
end;

procedure free_cell(c: cell_t);
begin
  assert cell[c] = HELD "cell freed twice or freed while not held";
  cell[c] := FREE;
  ver[c] := 1 - ver[c];
end;

startstate
  for c: cell_t do
    cell[c] := FREE;
    ver[c] := 0;
  end;
  undefine queue;
  qlen := 0;
  undefine carry;
  for i: ring_t do
    undefine ring[i];
    ring[i].valid := false;
  end;
  undefine verring;
  nxt := 0;
  oldest := 0;
  walk := 0;
  rp := 0;
  winopen := true;
  clear_flit(p1);
  clear_flit(p2);
  clear_flit(r1);
  busy := 0;
  gnext := 0;
  expct := 0;
  gexp := 0;
  losses := 0;
end;

-- Inputs of one cycle: a cell arrives, an ack or NAK arrives that covers
-- either everything the receiver has accepted or only the oldest flit, the
-- timer expires, the wire loses the flit sent in this cycle
ruleset ing: boolean; ackin: 0..2; part: boolean; tmo: boolean; lose: boolean do
rule "cycle"
  (ackin != 0 | !part)
  & (!part | oldest != expct)
  & (!tmo | oldest != nxt)
  & (!lose | losses < LOSS)
  & (!ing | qlen < NCELL)
==>
var
  a: seq_t;
  newold: seq_t;
  sent: boolean;
  f: flit_t;
  slots: 0..3;
  wire: boolean;
  take: 0..2;
  k: ring_t;
begin
  -- The wire takes a new flit only when the last one has gone
  wire := busy = 0;
  if busy > 0 then busy := busy - 1; endif;
  sent := false;

  -- Ingress: allocate a free cell and queue it
  if ing then
    for c: cell_t do
      if !sent & cell[c] = FREE then
        cell[c] := QUEUED;
        queue[qlen] := c;
        qlen := qlen + 1;
        sent := true;
      endif;
    end;
  endif;
  sent := false;

  -- Replay stage 2: read the cells of the descriptor taken last cycle and
  -- send the flit
  if r1.full & wire then
    assert cell[r1.d.c0] != FREE "replayed flit reads a freed cell";
    r1.v0 := ver[r1.d.c0];
    if r1.d.ncell = 2 then
      assert cell[r1.d.c1] != FREE "replayed flit reads a freed cell";
      r1.v1 := ver[r1.d.c1];
    endif;
    deliver(r1, lose);
    clear_flit(r1);
    busy := FLIT - 1;
    sent := true;
  endif;

  -- Commit: write the descriptor, take the number, send the flit
  if p2.full & !sent & wire then
    k := nxt % RING;
    assert !ring[k].valid "commit overwrites a live descriptor";
    p2.seq := nxt;
    p2.d.gid := gnext;
    ring[k] := p2.d;
    verring[k].v0 := p2.v0;
    if p2.d.ncell = 2 then verring[k].v1 := p2.v1; endif;
    deliver(p2, lose);
    gnext := (gnext + 1) % 4;
    if rp = nxt then rp := (nxt + 1) % SEQ; endif;
    nxt := (nxt + 1) % SEQ;
    clear_flit(p2);
    busy := FLIT - 1;
    sent := true;
  endif;

  -- Pipeline: a flit past the window check moves to the commit stage
  if !p2.full & p1.full then
    p2 := p1;
    clear_flit(p1);
  endif;

  -- Window check and flit build, while no replay is pending
  if !p1.full & winopen & rp = nxt & !r1.full & (qlen > 0 | !isundefined(carry)) then
    undefine f;
    f.full := true;
    slots := 0;
    take := 0;
    if !isundefined(carry) then
      f.d.c0 := carry;
      f.v0 := ver[carry];
      cell[carry] := HELD;
      undefine carry;
      slots := 1;
      take := 1;
    endif;
    -- whole cells from the queue, the last one may be cut
    while slots < 3 & qlen > 0 & take < 2 do
      if take = 0 then
        f.d.c0 := queue[0];
        f.v0 := ver[queue[0]];
      else
        f.d.c1 := queue[0];
        f.v1 := ver[queue[0]];
      endif;
      cell[queue[0]] := HELD;
      if slots = 2 then
        carry := queue[0];
        slots := 3;
      else
        slots := slots + 2;
      endif;
      for i: 0..NCELL-2 do
        if i + 1 < qlen then
          queue[i] := queue[i+1];
        else
          undefine queue[i];
        endif;
      end;
      undefine queue[NCELL-1];
      qlen := qlen - 1;
      take := take + 1;
    end;
    f.d.ncell := take;
    f.d.tailpart := !isundefined(carry);
    f.d.valid := true;
    p1 := f;
  endif;

  -- Ack walk: free one descriptor a cycle behind oldest; a cell goes with
  -- the flit that holds its last slot
  -- The walk holds at a replayed flit the packer has taken until its
  -- cells are read
  if walk != oldest & !(r1.full & r1.seq = walk) then
    k := walk % RING;
    assert ring[k].valid "ack walk frees a free descriptor";
    assert dist(expct, walk) != 0 & dist(expct, walk) <= SEQ / 2
      "cell freed before its flit was accepted";
    if !(ring[k].ncell = 1 & ring[k].tailpart) then
      free_cell(ring[k].c0);
    endif;
    if ring[k].ncell = 2 & !ring[k].tailpart then
      free_cell(ring[k].c1);
    endif;
    undefine ring[k];
    ring[k].valid := false;
    undefine verring[k];
    walk := (walk + 1) % SEQ;
  endif;

  -- Ack, then rewind on NAK or timer; an ack passing the replay pointer
  -- moves it
  if ackin != 0 then
    if part then a := oldest; else a := (expct + SEQ - 1) % SEQ; endif;
    newold := (a + 1) % SEQ;
    if dist(newold, oldest) <= dist(nxt, oldest) & newold != oldest then
      if dist(rp, oldest) < dist(newold, oldest) then rp := newold; endif;
      oldest := newold;
    endif;
  endif;
  if (ackin = 2 | tmo) & oldest != nxt then
    rp := oldest;
  endif;

  -- Replay stage 1: take the descriptor at the replay pointer
  if rp != nxt & !r1.full then
    k := rp % RING;
    assert ring[k].valid "replay of a freed descriptor";
    undefine r1;
    r1.full := true;
    r1.seq := rp;
    r1.d := ring[k];
    rp := (rp + 1) % SEQ;
  endif;

  -- Registered window check from the committed state
  winopen := dist(nxt, oldest) < WIN;
end;
end;

invariant "flits past the check fit the headroom"
  dist(nxt, oldest) + (p1.full ? 1 : 0) + (p2.full ? 1 : 0) <= RING;

invariant "replay pointer within the unacked range"
  dist(rp, oldest) <= dist(nxt, oldest);

invariant "walk trails oldest"
  dist(oldest, walk) <= RING;

invariant "a taken replay flit holds its cells"
  !r1.full
  | (cell[r1.d.c0] != FREE & (r1.d.ncell = 1 | cell[r1.d.c1] != FREE));

invariant "every held cell is owned"
  forall c: cell_t do
    cell[c] != HELD
    | (exists i: ring_t do
         ring[i].valid & (ring[i].c0 = c | (ring[i].ncell = 2 & ring[i].c1 = c))
       endexists)
    | p1.full & (p1.d.c0 = c | (p1.d.ncell = 2 & p1.d.c1 = c))
    | p2.full & (p2.d.c0 = c | (p2.d.ncell = 2 & p2.d.c1 = c))
    | (!isundefined(carry) & carry = c)
  endforall;
