-- Traffic manager buffer pipeline, cycle by cycle

-- Six cells in three single-port banks of two rows (cell x is row x/3 of
-- bank x%3), two queues with queue q on port q, one ingress class that
-- picks its queue at a packet's first beat, and a cap of one allocated
-- empty cell per bank. One rule is one clock cycle. A beat is registered
-- with its context in cycle t (S1), admitted and given its successor cell
-- in t+1 (S2), and written, with the enqueue of a last beat, in t+2 (S3).
-- A read returns its row LAT cycles after it is issued. The source sends
-- packets of one or two beats, and aborts only after a middle beat.
const
  NB: 3;
  ROWS: 2;
  NCELL: 6;
  CAP: 1;
  NQ: 2;
  NCLASS: 1;
  LAT: 1;
  NTAG: 2;
  MAXP: 3;

type
  cell_t: 0..NCELL-1;
  bank_t: 0..NB-1;
  q_t: 0..NQ-1;
  class_t: 0..NCLASS-1;
  cnt_t: 0..NCELL;
  index_t: 0..NCELL-1;
  tag_t: 0..NTAG-1;
  lat_t: 1..LAT;
  kind_t: enum { NONE, FIRST, ONLY, MIDDLE, LAST, ABORT };
  cstate_t: enum { IDLE, OPEN, DROP };
  pstate_t: enum { PIDLE, WAIT, READ };

  -- Bank row: side field, then the data as a packet tag and beat index
  row_t: record
    next: cell_t;
    eop: boolean;
    q: q_t;
    tag: tag_t;
    index: index_t;
  end;

  queue_t: record
    head: cell_t;
    tail: cell_t;
    pkts: 0..MAXP;
    cells: cnt_t;
  end;

  ctx_t: record
    st: cstate_t;
    q: q_t;
    first: cell_t;
    second: cell_t;
    next: cell_t;
    cnt: cnt_t;
    tag: tag_t;
  end;

  -- Between S1 and S2: the beat and the context it read
  s2_t: record
    valid: boolean;
    c: class_t;
    kind: kind_t;
    q: q_t;
    st: cstate_t;
    cell: cell_t;
    first: cell_t;
    second: cell_t;
    cnt: cnt_t;
    tag: tag_t;
  end;

  -- Between S2 and S3: one bank write, with an enqueue or a discard link
  s3_t: record
    valid: boolean;
    cell: cell_t;
    row: row_t;
    enq: boolean;
    cut: boolean;
    q: q_t;
    cnt: cnt_t;
  end;

  port_t: record
    st: pstate_t;
    cell: cell_t;
    cnt: index_t;
    lat: lat_t;
  end;

  walker_t: record
    busy: boolean;
    lat: lat_t;
  end;

  discard_t: record
    head: cell_t;
    tail: cell_t;
    cells: cnt_t;
  end;

  count_t: array [cell_t] of 0..3;
  flags_t: array [cell_t] of boolean;
  banks_t: array [bank_t] of cnt_t;

var
  ram: array [cell_t] of row_t;
  free: array [cell_t] of boolean;
  rr: bank_t;
  qt: array [q_t] of queue_t;
  ctx: array [class_t] of ctx_t;
  dq: discard_t;
  s2: s2_t;
  s3: s3_t;
  port: array [q_t] of port_t;
  walker: walker_t;

  -- checker state
  src_beats: array [class_t] of 0..2;
  qtag: array [q_t] of tag_t;
  plen: array [q_t] of array [0..MAXP-1] of cnt_t;
  npkt: array [q_t] of 0..MAXP;

function bank(x: cell_t): bank_t;
begin
  return x % NB;
end;

function bit(v: 0..3; p: q_t): boolean;
begin
  if p = 0 then
    return v % 2 = 1;
  else
    return v / 2 = 1;
  endif;
end;

-- Side field of x, with the write of S3 this cycle taken as done
function nxt(x: cell_t): cell_t;
begin
  if s3.valid & s3.cell = x then
    return s3.row.next;
  endif;
  assert !isundefined(ram[x].next) "chain runs through an unwritten cell";
  return ram[x].next;
end;

procedure mark(var own: count_t; x: cell_t);
begin
  if own[x] < 3 then
    own[x] := own[x] + 1;
  endif;
end;

-- Walk every table and chain. Each cell must be found exactly once.
procedure walk(var own: count_t);
var
  x: cell_t;
  eops: cnt_t;
  held: boolean;
begin
  for y: cell_t do
    own[y] := 0;
    if free[y] then
      mark(own, y);
    endif;
  end;

  -- Queued cells, a packet waiting for its enqueue, the open packet
  for q: q_t do
    x := qt[q].head;
    eops := 0;
    for i: 1..NCELL do
      if i <= qt[q].cells then
        mark(own, x);
        if !isundefined(ram[x].eop) & ram[x].eop then
          eops := eops + 1;
        endif;
        x := nxt(x);
      endif;
    end;
    assert x = qt[q].tail "queue chain does not end at its tail";
    assert eops = qt[q].pkts "queue packet count differs from its chain";
    assert qt[q].pkts = npkt[q] "queue packet count differs from the packets enqueued";
    if s3.valid & s3.enq & s3.q = q then
      for i: 1..NCELL do
        if i <= s3.cnt then
          mark(own, x);
          x := nxt(x);
        endif;
      end;
    endif;
    held := false;
    for c: class_t do
      if ctx[c].st = OPEN & ctx[c].q = q then
        assert ctx[c].first = x "open packet does not start at its queue's tail";
        held := true;
        for i: 1..NCELL do
          if i <= ctx[c].cnt then
            mark(own, x);
            x := nxt(x);
          endif;
        end;
        assert x = ctx[c].next "open packet chain does not end at its next cell";
      endif;
    end;
    mark(own, x);
  end;

  -- Discard chain, with the link that S3 writes this cycle
  x := dq.head;
  for i: 1..NCELL do
    if i <= dq.cells then
      mark(own, x);
      x := nxt(x);
    endif;
  end;
  if s3.valid & s3.cut then
    assert x = s3.cell "discard chain does not end at the linked cell";
    for i: 1..NCELL do
      if i <= s3.cnt then
        mark(own, x);
        x := nxt(x);
      endif;
    end;
  endif;
  assert x = dq.tail "discard chain does not end at its tail";
  mark(own, x);
end;

function cells_held_once(): boolean;
var
  own: count_t;
begin
  walk(own);
  for y: cell_t do
    if own[y] != 1 then
      return false;
    endif;
  end;
  return true;
end;

-- Keep only the side fields of cells handed to the walker, which reads
-- nothing else
procedure strip(first: cell_t; n: cnt_t);
var
  x: cell_t;
begin
  x := first;
  for i: 1..NCELL do
    if i <= n then
      undefine ram[x].eop;
      undefine ram[x].q;
      undefine ram[x].tag;
      undefine ram[x].index;
      if i < n then
        x := ram[x].next;
      endif;
    endif;
  end;
end;

-- Number the packets of queue p from its oldest, which is tag 0. Run
-- when its oldest packet leaves.
procedure retag(p: q_t; var s2o: s2_t; var s3o: s3_t);
begin
  for y: cell_t do
    if !isundefined(ram[y].q) then
      if ram[y].q = p then
        ram[y].tag := (ram[y].tag + NTAG - 1) % NTAG;
      endif;
    endif;
  end;
  if s3o.valid & !s3o.cut then
    if s3o.row.q = p then
      s3o.row.tag := (s3o.row.tag + NTAG - 1) % NTAG;
    endif;
  endif;
  if s2o.valid & s2o.st = OPEN then
    if s2o.q = p then
      s2o.tag := (s2o.tag + NTAG - 1) % NTAG;
    endif;
  endif;
  for c: class_t do
    if ctx[c].st = OPEN & ctx[c].q = p then
      ctx[c].tag := (ctx[c].tag + NTAG - 1) % NTAG;
    endif;
  end;
  qtag[p] := (qtag[p] + NTAG - 1) % NTAG;
end;

-- Allocated empty cells of bank b: tails no open packet has taken, the
-- open packets' next cells and the discard tail
function empty_in(b: bank_t): cnt_t;
var
  n: cnt_t;
  x: cell_t;
  taken: boolean;
begin
  n := 0;
  for q: q_t do
    if s3.valid & s3.enq & s3.q = q then
      x := s3.row.next;
    else
      x := qt[q].tail;
    endif;
    taken := false;
    for c: class_t do
      if ctx[c].st = OPEN & ctx[c].q = q then
        taken := true;
      endif;
    end;
    if !taken & bank(x) = b then
      n := n + 1;
    endif;
  end;
  for c: class_t do
    if ctx[c].st = OPEN & bank(ctx[c].next) = b then
      n := n + 1;
    endif;
  end;
  if bank(dq.tail) = b then
    n := n + 1;
  endif;
  return n;
end;

-- Port 1 is served whenever its bank is free, so only port 0 waits on
-- its FIFO
function ready1(go: 0..3): boolean;
begin
  if port[1].st != WAIT | bit(go, 1) then
    return true;
  endif;
  if s3.valid then
    if bank(port[1].cell) = bank(s3.cell) then
      return true;
    endif;
  endif;
  return bit(go, 0) & bank(port[0].cell) = bank(port[1].cell);
end;

procedure clear_s2();
begin
  undefine s2;
  s2.valid := false;
end;

procedure clear_s3();
begin
  undefine s3;
  s3.valid := false;
end;

procedure clear_ctx(c: class_t; st: cstate_t);
begin
  undefine ctx[c];
  ctx[c].st := st;
end;

procedure clear_port(p: q_t);
begin
  undefine port[p];
  port[p].st := PIDLE;
end;

startstate
  undefine ram;
  for y: cell_t do
    free[y] := y > NQ;
  end;
  rr := 0;
  for q: q_t do
    qt[q].head := q;
    qt[q].tail := q;
    qt[q].pkts := 0;
    qt[q].cells := 0;
    clear_port(q);
    qtag[q] := 0;
    undefine plen[q];
    npkt[q] := 0;
  end;
  for c: class_t do
    clear_ctx(c, IDLE);
    src_beats[c] := 0;
  end;
  dq.head := NQ;
  dq.tail := NQ;
  dq.cells := 0;
  clear_s2();
  clear_s3();
  undefine walker;
  walker.busy := false;
end;

-- Inputs of one cycle: a beat of class c (kind k, queue qs at a first
-- beat) and the waiting ports that the read engine serves (bits of go).
-- Admission drops a first beat when no cell can be allocated, which takes
-- the same path as a lossy drop by threshold. An idle port chooses as
-- soon as its queue holds a packet.
ruleset c: class_t; k: kind_t; qs: q_t; go: 0..3 do
rule "cycle"
  (k = NONE -> (c = 0 & qs = 0))
  & ((k = FIRST | k = ONLY) -> (src_beats[c] = 0 & qs % NCLASS = c))
  & ((k != FIRST & k != ONLY) -> qs = 0)
  & (k = ABORT -> src_beats[c] = 2)
  & (k = LAST -> src_beats[c] = 1)
  & (k = MIDDLE -> src_beats[c] = 1)
  & (forall p: q_t do
       bit(go, p) -> port[p].st = WAIT
     endforall)
  & (ready1(go))
  & (go != 3 | bank(port[0].cell) != bank(port[1].cell))
  & (forall p: q_t do
       (bit(go, p) & s3.valid) -> bank(port[p].cell) != bank(s3.cell)
     endforall)
==>
var
  ae: banks_t;
  qt0: array [q_t] of queue_t;
  ctx0: array [class_t] of ctx_t;
  s2o: s2_t;
  s3o: s3_t;
  freed: flags_t;
  used: array [bank_t] of boolean;
  x: cell_t;
  q: q_t;
  b: bank_t;
  rd: row_t;
  ret_eop: array [q_t] of boolean;
  ret_next: array [q_t] of cell_t;
  need: boolean;
  found: boolean;
  alloc: cell_t;
  cut: boolean;
  s2_enq: boolean;
  s2_alloc: cell_t;
  pk: 0..MAXP;
  cl: class_t;
  tlast: boolean;
  hk: kind_t;
  wbusy: boolean;
begin
  -- Snapshot the start of the cycle
  for bb: bank_t do
    ae[bb] := empty_in(bb);
    used[bb] := false;
  end;
  for y: cell_t do
    freed[y] := false;
  end;
  qt0 := qt;
  ctx0 := ctx;
  s2o := s2;
  s3o := s3;
  wbusy := walker.busy;
  undefine s2_alloc;
  s2_enq := false;

  -- Read returns: check the row, advance the head, free the cell
  for p: q_t do
    ret_eop[p] := false;
    undefine ret_next[p];
    if port[p].st = READ then
      if port[p].lat = 1 then
        x := port[p].cell;
        rd := ram[x];
        assert !isundefined(rd.next) "port reads an unwritten cell";
        assert rd.q = p & rd.tag = 0 & rd.index = port[p].cnt
          "port reads another packet's data";
        assert npkt[p] > 0 "port reads a queue with no packet";
        assert rd.eop = (port[p].cnt + 1 = plen[p][0]) "packet length differs";
        freed[x] := true;
        qt[p].head := rd.next;
        qt[p].cells := qt[p].cells - 1;
        ret_next[p] := rd.next;
        if rd.eop then
          ret_eop[p] := true;
          qt[p].pkts := qt[p].pkts - 1;
          for i: 0..MAXP-2 do
            if isundefined(plen[p][i+1]) then
              undefine plen[p][i];
            else
              plen[p][i] := plen[p][i+1];
            endif;
          end;
          undefine plen[p][MAXP-1];
          npkt[p] := npkt[p] - 1;
          retag(p, s2o, s3o);
          clear_port(p);
        else
          port[p].st := WAIT;
          port[p].cell := rd.next;
          port[p].cnt := port[p].cnt + 1;
          undefine port[p].lat;
        endif;
      else
        port[p].lat := port[p].lat - 1;
      endif;
    endif;
  end;
  if walker.busy then
    if walker.lat = 1 then
      x := dq.head;
      assert !isundefined(ram[x].next) "walker reads an unwritten cell";
      freed[x] := true;
      dq.head := ram[x].next;
      dq.cells := dq.cells - 1;
      undefine walker;
      walker.busy := false;
    else
      walker.lat := walker.lat - 1;
    endif;
  endif;

  -- Port choice. A choice in the cycle of the packet's last return takes
  -- the returned side field as the head and the decremented packet count.
  for p: q_t do
    if port[p].st = PIDLE then
      if ret_eop[p] then
        pk := qt0[p].pkts - 1;
      else
        pk := qt0[p].pkts;
      endif;
      if pk > 0 then
        cover "port chooses in the cycle of its last return" ret_eop[p];
        port[p].st := WAIT;
        if ret_eop[p] then
          port[p].cell := ret_next[p];
        else
          port[p].cell := qt0[p].head;
        endif;
        port[p].cnt := 0;
      endif;
    endif;
  end;

  -- Read issue, to banks apart from each other and from the S3 write
  if s3o.valid then
    used[bank(s3o.cell)] := true;
  endif;
  for p: q_t do
    if bit(go, p) then
      used[bank(port[p].cell)] := true;
      port[p].st := READ;
      port[p].lat := LAT;
    endif;
  end;
  cover "two port reads in one cycle with a write" go = 3 & s3o.valid;

  -- The walker takes a read slot that the ports leave
  if !wbusy & dq.cells > 0 & go != 3 then
    if !used[bank(dq.head)] then
      cover "walker reads beside a port read" go != 0;
      walker.busy := true;
      walker.lat := LAT;
    else
      cover "walker waits for a bank" true;
    endif;
  endif;

  -- S3: write the row, enqueue at a last beat or extend the discard chain
  if s3o.valid then
    x := s3o.cell;
    assert !free[x] "write to a free cell";
    assert isundefined(ram[x].next) "cell written twice";
    ram[x] := s3o.row;
    if s3o.enq then
      q := s3o.q;
      qt[q].tail := s3o.row.next;
      qt[q].pkts := qt[q].pkts + 1;
      qt[q].cells := qt[q].cells + s3o.cnt;
      plen[q][npkt[q]] := s3o.cnt;
      npkt[q] := npkt[q] + 1;
    endif;
    if s3o.cut then
      dq.cells := dq.cells + s3o.cnt;
    endif;
  endif;
  clear_s3();

  -- S2: admission, one allocation, context update. The context read in
  -- S1 tells a first beat from a later one.
  if s2o.valid then
    tlast := s2o.kind = ONLY | s2o.kind = LAST | s2o.kind = ABORT;
    switch s2o.st
    case IDLE:
      if s2o.kind = ABORT then
        hk := ABORT;
      elsif tlast then
        hk := ONLY;
      else
        hk := FIRST;
      endif;
    case OPEN:
      if s2o.kind = ABORT then
        hk := ABORT;
      elsif tlast then
        hk := LAST;
      else
        hk := MIDDLE;
      endif;
    case DROP:
      if tlast then
        hk := LAST;
      else
        hk := MIDDLE;
      endif;
    endswitch;
    need := hk = FIRST | hk = ONLY | (hk = MIDDLE | hk = LAST) & s2o.st = OPEN;
    found := false;
    undefine alloc;
    if need then
      for i: 0..NB-1 do
        b := (rr + i) % NB;
        if !found & ae[b] < CAP then
          for r: 0..ROWS-1 do
            if !found & free[r * NB + b] then
              found := true;
              alloc := r * NB + b;
            endif;
          end;
        endif;
      end;
      if !found then
        -- Only banks at the cap have free cells: take one anyway, because
        -- refusing would cut a packet while the buffer has room.
        for i: 0..NB-1 do
          b := (rr + i) % NB;
          for r: 0..ROWS-1 do
            if !found & free[r * NB + b] then
              cover "allocation from a bank at the cap" true;
              found := true;
              alloc := r * NB + b;
            endif;
          end;
        end;
      endif;
      if found then
        free[alloc] := false;
        rr := (bank(alloc) + 1) % NB;
      endif;
    endif;

    cut := false;
    cl := s2o.c;
    switch hk
    case FIRST, ONLY:
      if !found then
        cover "first beat dropped" true;
        if hk = FIRST then
          clear_ctx(cl, DROP);
        endif;
      else
        s3.valid := true;
        s3.cell := s2o.cell;
        s3.row.next := alloc;
        s3.row.eop := hk = ONLY;
        s3.row.q := s2o.q;
        s3.row.tag := qtag[s2o.q];
        s3.row.index := 0;
        s3.enq := hk = ONLY;
        s3.cut := false;
        s3.q := s2o.q;
        s3.cnt := 1;
        if hk = ONLY then
          s2_enq := true;
          s2_alloc := alloc;
          qtag[s2o.q] := (qtag[s2o.q] + 1) % NTAG;
        else
          ctx[cl].st := OPEN;
          ctx[cl].q := s2o.q;
          ctx[cl].first := s2o.cell;
          undefine ctx[cl].second;
          ctx[cl].next := alloc;
          ctx[cl].cnt := 1;
          ctx[cl].tag := qtag[s2o.q];
        endif;
      endif;
    case MIDDLE, LAST, ABORT:
      if s2o.st != OPEN then
        if hk != MIDDLE then
          clear_ctx(cl, IDLE);
        endif;
      elsif s2o.st = OPEN then
        if hk = ABORT | !found then
          cut := true;
        else
          s3.valid := true;
          s3.cell := s2o.cell;
          s3.row.next := alloc;
          s3.row.eop := hk = LAST;
          s3.row.q := s2o.q;
          s3.row.tag := s2o.tag;
          s3.row.index := s2o.cnt;
          s3.enq := hk = LAST;
          s3.cut := false;
          s3.q := s2o.q;
          s3.cnt := s2o.cnt + 1;
          if hk = LAST then
            s2_enq := true;
            s2_alloc := alloc;
            qtag[s2o.q] := (qtag[s2o.q] + 1) % NTAG;
            clear_ctx(cl, IDLE);
          else
            ctx[cl].st := OPEN;
            ctx[cl].q := s2o.q;
            ctx[cl].first := s2o.first;
            if s2o.cnt = 1 then
              ctx[cl].second := s2o.cell;
            else
              ctx[cl].second := s2o.second;
            endif;
            ctx[cl].next := alloc;
            ctx[cl].cnt := s2o.cnt + 1;
            ctx[cl].tag := s2o.tag;
          endif;
        endif;
      endif;
    else
    endswitch;

    -- A cut packet's first cell stays as its queue's tail. The beat's
    -- write slot links the discard tail to the packet's second cell (or to
    -- its empty next cell), and that next cell becomes the discard tail.
    if cut then
      cover "cut with a second cell" s2o.cnt >= 2;
      if s2o.cnt >= 2 then
        strip(s2o.second, s2o.cnt - 1);
      endif;
      cover "cut by a full buffer" hk != ABORT;
      undefine ram[s2o.first];
      s3.valid := true;
      s3.cell := dq.tail;
      undefine s3.row;
      if s2o.cnt >= 2 then
        s3.row.next := s2o.second;
      else
        s3.row.next := s2o.cell;
      endif;
      s3.enq := false;
      s3.cut := true;
      undefine s3.q;
      s3.cnt := s2o.cnt;
      dq.tail := s2o.cell;
      if hk = MIDDLE then
        clear_ctx(cl, DROP);
      else
        clear_ctx(cl, IDLE);
      endif;
    endif;
  endif;
  clear_s2();

  -- S1: register the beat with its context. The context comes as S2
  -- leaves it this cycle, because a beat of the same class in S2 writes it
  -- only at the end of the cycle. A first beat takes the new tail of a last
  -- beat of its queue in S2 or S3.
  if k != NONE then
    s2.valid := true;
    s2.c := c;
    s2.kind := k;
    s2.st := ctx[c].st;
    if ctx[c].st = IDLE then
      s2.q := qs;
      if s2_enq & s2o.q = qs then
        cover "first beat takes the tail allocated in S2" true;
        s2.cell := s2_alloc;
      elsif s3o.valid & s3o.enq & s3o.q = qs then
        cover "first beat takes the tail allocated in S3" true;
        s2.cell := s3o.row.next;
      else
        s2.cell := qt0[qs].tail;
      endif;
      s2.cnt := 0;
    elsif ctx[c].st = OPEN then
      s2.q := ctx[c].q;
      s2.cell := ctx[c].next;
      s2.first := ctx[c].first;
      if ctx[c].cnt >= 2 then
        s2.second := ctx[c].second;
      endif;
      s2.cnt := ctx[c].cnt;
      s2.tag := ctx[c].tag;
    endif;
    if k = FIRST | k = MIDDLE then
      src_beats[c] := src_beats[c] + 1;
    else
      src_beats[c] := 0;
    endif;
  endif;

  -- Free the returned cells
  for y: cell_t do
    if freed[y] then
      assert !free[y] "cell freed twice";
      free[y] := true;
      undefine ram[y];
    endif;
  end;
end;
end;

invariant "every cell held exactly once"
  cells_held_once();
