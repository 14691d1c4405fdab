Traffic manager test plan
=========================

The cell buffer (``pal_tm_buf``) and the queue manager (``pal_tm_qm``) have
testbenches of their own. Each drives one unit alone at its ports, as the
neighbouring units would within the rules of the traffic manager
architecture, and judges it against a transaction-level model written from
the interface specification and the architecture's unit tables
(``doc/tm/interface.rst`` and ``doc/tm/architecture.rst``), never from the
RTL. The bound checker of the unit (``dv/tm/checkers``) is compiled in, so
its assertions run in every test.

Running a test
--------------

``make tmunit-NAME`` runs one unit testbench on its seeds with the output
on the terminal, and ``make tm-test`` runs every traffic manager test. The
tests are listed in ``TM_TESTS`` in ``tm.mk`` and their seeds in
``TM_SEEDS_<name>``. The file list of each is ``dv/tm/unit/NAME/files.f``,
and the simulator's command line is in ``tools/``.

A test prints each phase as it starts and the figures it measures, and ends
with ``PASS`` or with ``$fatal`` and the number of failed checks. Every
failed check counts, and the first eight failures of each kind are printed
with the phase and cycle. A cycle watchdog ends a hung test as a failure.
Add ``+trace`` to the buffer test to print every take and free.

A test listed in ``TM_KNOWN_FAIL`` is a known issue. ``make tm-test`` runs
it and prints a failing run as ``KNOWN FAIL``, which does not fail the
target, but only when the run finished and every kind of failure it
printed matches the test's ``TM_KNOWN_KINDS_<name>``. Any other failure of
that test, a watchdog expiry included, fails the target.

.. list-table::
   :header-rows: 1
   :widths: 14 12 20 54

   * - Test
     - Seeds
     - Runtime (one seed)
     - Result
   * - ``tmunit-buf``
     - 1, 2, 3
     - about 3 s
     - Passes.
   * - ``tmunit-qm``
     - 1, 2, 3
     - about 2 s
     - Passes.

Cell buffer
-----------

The testbench (``dv/tm/unit/buf/tb.sv``) plays the ingress and the read
engine. The ingress stand-in keeps one context per class and the 64 queue
tails, allocates one cell ahead, and writes each beat to the cell taken
for it, so the cell taken in a cycle is written two cycles later at full
rate. It names the written bank one cycle ahead, also for beats that are
then cut. A take is asserted only while a cell is offered, because
admission answers a cut otherwise. Cuts come as admission cuts (the bank
is named and nothing is written) and as abort beats (nothing is named).
The read engine stand-in walks each port's packets one cell at a time with
one read in flight per port, issues up to two reads per cycle on banks
that differ from each other and from the coming write, and leaves the
second slot to the walker while ``tb_walk_urgent`` is high (nine cycles in
ten, the tenth standing for a low port).

The model holds the free bitmap, the free cells of each bank, the reserved
cells of each bank and the bank of the last take, the data and side field
of every written cell, the port reads in flight and the walker's chains.
It applies the takes, writes, releases, enqueues, cuts and frees of a
cycle at its end. In every cycle it checks:

* ``tb_free_cells`` against the model;
* ``tb_alloc_valid`` high exactly while a cell is free;
* the bank of ``tb_alloc_cell`` against the allocator's three rules
  (round robin after the last take's bank, below the cap of 5 reserved
  cells and off the bank written in the cycle, then without the bank
  condition, then past the cap), and its row against the lowest free row
  of that bank. The reset value of the round-robin pointer is not
  specified, so until the first take after a reset any bank that the
  rules allow is accepted;
* every port read returns exactly 2 cycles after its request, on its
  slot, with the written data, side field and tag, and frees its cell
  with the tag's queue, and nothing else returns on ``tb_rd0`` or
  ``tb_rd1``, so no walker read reaches a port;
* every walker read (seen through the bound checker's ``walk_valid`` and
  ``walk_cell``) has no port read or write on its bank, comes with at most
  one port read, and reads the next cell of one of the two oldest chains;
* every walker free is a cell that the walker read 2 cycles before, for
  the owner of its chain, and frees each chain cell exactly once;
* the unwritten last cell of a cut is freed on ``tb_free2`` one cycle
  after the handover, with its queue;
* ``tb_walk_urgent`` against the chains held (at least 8 when high, fewer
  than 10 when low, allowing for the two chains being walked);
* every run of writes to one bank, while some other bank below the cap
  has a free cell, is no longer than the bank's reserved cells at the
  start of the run and no longer than 5.

Every phase ends by finishing the open packets and reading every queue
empty, and then checks that the walker holds no chain and that 4,032 cells
are free.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Phase
     - What it does
     - Covers
   * - ``reset``
     - Free count and first offer (row 4) out of reset.
     - Reset state of the bitmaps and reserved cells.
   * - ``full_rate``
     - A beat every cycle, all classes interleaved, packets of 1 to 12
       cells, reads at up to two per cycle, 4,000 cycles.
     - Full-rate write with two reads per cycle.
   * - ``cap_lineup``
     - Steers new tails into bank 5, then bank 12, until the bank holds 5
       reserved cells, then writes one-cell packets to those 5 queues on
       consecutive cycles. The run must be exactly 5.
     - Plan review finding 2 (every tail lined up in one bank), the cap.
   * - ``capped_only``
     - Holds 5 tails in bank 5 and fills the buffer with 144-cell
       packets, so that only the capped bank has free cells and the
       allocator must take past the cap. Prints the takes past the cap
       and the longest write run in that state, which has no bound.
     - Plan review finding 2, the case where only banks at the cap have
       free cells.
   * - ``one_cell``
     - With the buffer full, one read returns. The freed cell must not be
       offered before the second cycle after its free and must be offered
       then.
     - A free and a take of one cell (Collisions).
   * - ``walker_load``
     - Builds a backlog, then cuts packets while both read slots are in
       use, until 10 chains wait, then honours ``tb_walk_urgent``.
     - Cut chains under load, walker urgency.
   * - ``walker_every_packet``
     - Three-beat packets at the full ingress rate, every one cut at its
       last beat (by admission or by an abort beat), reads at up to two
       per cycle. Prints the most chains held at once.
     - Cuts at the full ingress rate and the walker's chain FIFO, which
       the bound checker asserts never overflows.
   * - ``three_way``
     - Cuts at a high rate, one port read per cycle aimed at the bank of
       the oldest chain's next cell. Counts the cycles in which the reads
       and the write covered every bank the walker could use.
     - Two reads and the write on one bank (plan corner case), the
       walker kept off the banks in use.
   * - ``random_0`` to ``random_3``
     - Random rates, lengths up to 144 cells, cuts, aborts and class mixes
       drawn from the seed.
     - Random traffic on fixed seeds.
   * - ``reset_mid_traffic``
     - A reset under load, then traffic again.
     - Reset in mid-traffic.

Queue manager
-------------

The testbench (``dv/tm/unit/qm/tb.sv``) plays the ingress's enqueue and
the buffer's read returns. An enqueue of n cells is followed by at least
n - 1 idle cycles, because the ingress writes one cell per cycle. Each of
the eight ports reads the head packet of one of its queues one cell per
return, with at least three cycles between its returns, so two returns of
one cycle always belong to two queues. Each packet's last cell carries the
queue's next tail as NEXT, as the ingress writes it.

The model holds each queue's head, packets, cells and bytes. In every
cycle it checks, for all 64 queues, ``tq_ready``, ``tq_ready2`` and
``tq_head`` against the counts after every earlier cycle's events (an
enqueue or a last return in cycle n shows in cycle n + 1). It checks the
occupancy window against the queue that ``tr_queue_sel`` held in the cycle
before, which is chosen at random in every cycle. The specification does
not say whether the window shows that queue's counts at the start of the
cycle before or at the start of its own cycle, so each cycle may match
either, but the test fails if the unit mixes the two readings. It prints
how often each reading did not match (the unit keeps to the counts of the
cycle before).

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Phase
     - What it does
     - Covers
   * - ``one_beat_back_to_back``
     - Six one-cell packets on queue 29 on consecutive cycles with reads
       held, then reads and enqueues on that queue together.
     - Plan review finding 1, back-to-back one-beat packets on one queue.
   * - ``refill_in_return_cycle``
     - Six times, a packet of 1 to 3 cells on queue 45 is read while the
       next one is enqueued in the cycle of its last return. The test
       counts these meetings and fails without one.
     - A packet enqueued while the queue's only packet is being read
       (Collisions, an enqueue and a last return on one queue).
   * - ``random``
     - Four draws of length, enqueue rate and read rate on all 64 queues,
       5,000 cycles each.
     - Head advance from the returned NEXT, counts, random traffic.
   * - ``reset_mid_traffic``
     - A reset under load, then traffic again.
     - Reset in mid-traffic.

Proofs
------

The cell buffer and the queue manager are proved together by SymbiYosys in
``formal/tm_buf``, at a size where the pipeline's requests collide within
a few cycles. The proof reads the RTL unchanged, with the two include files
``pal_tm_params.vh`` and ``pal_tm_cell.vh`` replaced by the reduced copies
in ``formal/tm_buf/include``. Every RTL file of the two units builds at
that size without a warning.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Size
     - Value
   * - Cells
     - 8, in 2 banks of 4 rows
   * - Queues
     - 2, their tails and heads at cells 0 and 1 out of reset
   * - Reserved cap per bank
     - 2
   * - Walker chain FIFO
     - 2 chains
   * - Cell data
     - 3 bits, which carry the packet's tag

The harness (``formal/tm_buf/pal_tm_buf_fv.sv``) drives both units as the
ingress and the read engine would, with inputs chosen by the solver. The
ingress stand-in keeps the tail table and one open packet. A beat names
its bank in stage 2, takes the offered cell unless it is cut, and writes
its cell in stage 3 with NEXT set to the cell it took. A last beat moves
the tail and enqueues with the old tail as head. A beat that is cut, or
finds no offered cell, hands an open packet's chain to the walker. The
read engine stand-in has one reader per queue with one read in flight. It
reads the queue's head when the queue is ready and then each NEXT until
EOP, on either read slot, with the two reads of a cycle on distinct banks
away from the write. Cuts wait while the walker's FIFO could fill, because
two chains is far below the design's depth.

The harness keeps the owner of every cell (free, reserved, in the open
packet, queued, being read, with the walker), its side field and its
packet's tag. Run ``sby -f --prefix build/formal/tm_buf
formal/tm_buf/tm_buf.sby``, or ``make formal`` for all proofs.

.. list-table::
   :header-rows: 1
   :widths: 12 48 14 26

   * - Task
     - Proved
     - Depth
     - Run time
   * - ``cells``
     - A take finds a free cell, a write a reserved one, a port read a
       queued one, the walker only cut cells. Every free is of a cell
       being read or with the walker, and the frees of a cycle are of
       distinct cells. The bitmaps (with the frees registered the cycle
       before) hold exactly the free cells, each bank's reserved count
       equals its reserved cells, and ``tb_free_cells`` equals the free
       cells.
     - 13 cycles (bounded)
     - about 3 minutes (``abc bmc3``)
   * - ``order``
     - A port read returns two cycles after its request, on its slot,
       with its tag, and returns the side field written for its cell.
       Every cell returned for a queue carries the tag of the queue's
       oldest packet still to leave, so packets leave whole and in
       enqueue order.
     - 15 cycles (bounded)
     - about 2.5 minutes (``abc bmc3``)
   * - ``reach``
     - Covers that the depths above reach a walker free, a full buffer
       (``tb_alloc_valid`` low), a cell taken again after its free, a
       queue's second packet leaving and two returns in one cycle. All
       are reached by step 10.
     - 13 cycles (cover)
     - a few seconds (``smtbmc yices``)

The three tasks run at once, and the file passes in about three minutes
on the shared machine. Each of the deliberate test bugs below was applied
to a copy of the RTL, and the proof failed as shown.

.. list-table::
   :header-rows: 1
   :widths: 22 40 22 16

   * - File
     - Deliberate test bug
     - Failing assertion
     - Step
   * - ``pal_tm_qm.v``
     - The head moves to the NEXT of read 0 also for a return on read 1.
     - ``a_order0``
     - 9
   * - ``pal_cell_bitmap.v``
     - The third free of a cycle is dropped.
     - ``a_map``
     - 6
   * - ``pal_tm_buf.v``
     - A cut does not release its last cell's reservation.
     - ``a_reserved``
     - 5
   * - ``pal_tm_buf_walk.v``
     - A walking slot keeps its cell after a return.
     - ``a_walk_owned``
     - 11

The same properties run in simulation as concurrent assertions of the
bound checkers. ``pal_tm_buf_chk`` follows each cell's owner from the
buffer's own ports (free, reserved, written, being read, returning) and
checks the reserved counts and the returned side fields. It allows a
head to be read in the cycle of its own enqueue, because the buffer's
testbench reads that early, a cycle before ``tq_ready`` could show the
packet. ``pal_tm_qm_chk`` checks the order by the shape of each packet, its cell
count and last-cell bytes, because the queue manager does not see the
data.

Not proved:

* Any trace longer than the stated depths. PDR was run on both tasks and
  had closed neither after five minutes.
* The walker's FIFO depth, because the harness holds cuts while it could
  fill.
* More than one open packet, more than one reader per queue, and the
  forwards of the ingress and the scheduler, which the stand-ins replace.
* Progress: that every cut chain and every queued packet is eventually
  freed.
* The allocator's bank choice, the cap rules and the write-run bound.

Known issues
------------

* Both testbenches build under Verilator 5.052 (``--binary --timing
  --assert``) with their bound checkers, and seed 1 of each was run there
  with the same results as in the simulator. ``make coverage`` does not
  run them yet, because its script knows only the bridge's and the flit
  link's testbenches.
* Neither unit test makes an access in the first cycle after a reset,
  because neither neighbour of these units can (the ingress takes no beat
  at the first edge after reset). Traffic starts again in the second
  cycle. The top-level reset tests cover the first cycle.
* The unit tests check the write-run bound in the buffer alone. The no-gap
  rule at the ports, which rests on it, needs the top-level test of the
  same pattern.
