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

Top-level testbench
-------------------

The top-level testbench (``dv/tm/top/tb.sv``) drives ``pal_tm`` at its own
ports and judges it against a transaction-level reference model written
from the interface specification (Traffic manager interface), never from
the RTL. Every bound checker of ``dv/tm/checkers`` is compiled in. It is
built like the flit link's testbench: plain classes in
``dv/tm/env/pal_tm_env_pkg.sv``, one class per test in
``dv/tm/tests/pal_tm_tests_pkg.sv``, and the test chosen by
``+test=NAME``. ``make tmtop-NAME`` runs one test on its seeds, and ``make
tm-test`` runs every test of ``TM_TOP_TESTS`` with the unit tests.

Environment
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Role
   * - ``tm_pkt``
     - A packet: class, port, length, kind (good, abort, oversize, TKEEP
       fault) and the beat at which a fault or abort falls, as rand fields
       with constraints. Lengths are 1 to MAX_LEN, drawn from 60 to 9,216
       bytes in the target tests. The payload is filled with ``$urandom``
       after the draw, and bulk traffic skips the solver.
   * - ``tm_cfg``
     - Register settings as rand fields, constrained to the register rules
       (lossless MIN of at least one MAX_LEN packet, HEADROOM of at least 9,
       SHARED at the limit the rules leave).
   * - ``tm_source``
     - The ingress source. It interleaves the classes beat by beat (or
       sends one packet at a time), stops a class within 5 beats of
       sampling its XOFF high (or ignores XOFF), sends abort beats, oversize
       packets and TKEEP faults, drives a random TDEST on later beats and a
       random TUSER on beats without TLAST, and can hold its beat through a
       reset.
   * - ``tm_mac``
     - One MAC model a port. TREADY is always high, low, random at a set
       share, or paced at 25 Gb/s of the port's 25.6 Gb/s with 20 bytes of
       preamble and gap after each frame.
   * - ``tm_apb``
     - APB master with setup and access phases. PSLVERR fails the test
       unless the test asks for it. It can start an access whose setup cycle
       ends at the first edge after reset.
   * - ``tm_model``
     - Reference model and scoreboard (below).
   * - ``tm_cov``
     - Covergroups of class, port, size and kind per packet, and of cuts,
       drops, XOFF rises and pauses per class.

Reference model and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows each class context: it discards the first packet of
every class after a reset and counts it in RESET_DROP, answers each first
beat by the admission rules, and applies the cuts of Cuts with their
counters. A lossless packet is always taken. A lossy first beat is judged
against a range of queue and pool use, because frees happen inside the
block. A cell counts as freed once its first word is seen at a port, and
up to 5 more cells a port may have been read and freed without being seen
(4 in the port's FIFO and one read returning before the answer). Cells of
cut packets may or may not have been freed by the discard walker. The
threshold takes 6 cells of slack for its age. A lossy first beat must be
taken where even the highest use allows it, must be dropped where even
the lowest use refuses it, and may go either way in between. A packet
that may go either way is settled when it or a later packet of its queue
is seen at a port, and otherwise counts as dropped at the end.

Every packet seen at a port is matched by its first word against the
oldest packets of the port's eight queues and then checked word by word
(data, TKEEP, TLAST and port). A packet that must be sent blocks its
queue, so a packet that overtakes it, or one that matches no queue, fails
the test. Other checks run on every cycle: ``s_axis_tready`` high out of
reset from the second edge on, every output low in reset and at the
first edge after it, XOFF low for lossy classes, TVALID never low inside
a packet, a beat held by TREADY low unchanged, and no packet of a paused
class started more than 32 cycles after its pause was sampled (plus each
cycle with TREADY low). At the end the test drains the block, fails on any
packet that was taken and not sent, and reads over APB TAKEN and DROPPED
of every class, SENT_PKTS and SENT_BYTES of every port, the five cut
counters and RESET_DROP, IRQ_STATUS with the ``irq`` pin and its clearing,
and POOL and CLASS_USE, which must show an empty buffer (FREE 4,032) once
the walker has finished.

A test prints each phase and its figures, and ends with ``PASS`` or with
the number of failed checks and their kinds. A cycle watchdog (400,000
cycles) ends a hung test as a failure.

Tests
~~~~~

Figures are from seed 1 (``latency`` on seeds 1 to 3, ``random`` on 1
to 6) in the simulator.
Each test runs in under a minute there. The whole of ``make tm-test``,
unit tests included, took 1 minute 38 seconds on one job.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - What it does and checks
     - Figure (target)
   * - ``smoke``
     - 300 packets of random class, port and size (60 to 9,216 bytes), all
       ports ready, with the scoreboard and the counters.
     - 300 packets sent and matched
   * - ``latency``
     - One packet at a time into an idle block, four each of 11 sizes from
       60 to 9,216 bytes, on random classes and ports. Latency runs from
       the edge of the last ingress beat to the first edge with TVALID high
       at the port.
     - worst 12 cycles on seeds 1 and 2, 14 on seed 3 (at most 12,
       missed)
   * - ``ingress_rate``
     - 20,000 cycles with all eight classes interleaved beat by beat at
       64 bytes, then 20,000 at 60 to 9,216 bytes. Counts the cycles with
       ``s_axis_tready`` high.
     - 100% of cycles in both phases, 19,999 beats taken in each (100%)
   * - ``port_rate``
     - At 64, 65 and mixed sizes: TREADY held low while the source fills
       the buffer for 2,400 cycles, then all TREADY high for 20,000
       cycles. A cycle counts when TREADY is high and the port is inside a
       packet or holds one whose last ingress beat is at least 11 cycles
       old. Prints the share of each port.
     - worst port 100% at 64 bytes, 94.24% at 65 bytes (missed),
       99.79% mixed (at least 99%)
   * - ``incast``
     - Every class to port 0 at the full ingress rate for 6,000 cycles,
       MAX_LEN 2,048, SHARED 600. No lossless packet may be dropped or cut,
       and CLASS_USE of each lossless class, polled over APB, must stay
       within MIN + SHARED + HEADROOM with at most HEADROOM headroom cells.
     - no lossless loss, lossy drops only
   * - ``dwrr``
     - All classes lossy (so XOFF never empties a queue), quanta 1,024 to
       4,096 bytes, every class backlogged on port 0 at 60 to 1,518 bytes.
       Share of port 0 bytes over 20,000 cycles against the quantum share.
     - largest error 1.10 points (at most 2)
   * - ``shaper``
     - Queue 10 shaped to RATE 2,048 and port 2 to 4,096, both backlogged
       with 60 to 256-byte packets. Bytes over 20,000 cycles after 4,000
       cycles of backlog.
     - queue 0.01%, port 0.20% off the set rate (at most 1%)
   * - ``pause``
     - 15,000 cycles of small packets to every port while pause bits
       toggle at random. The scoreboard checks the 32-cycle bound at every
       packet start.
     - 487 pauses raised, no late start
   * - ``lossy_settle``
     - Class 6 floods queue 30 with port 3 stopped, at ALPHA codes 6, 5
       and 7. CLASS_USE less MIN against ALPHA/(1+ALPHA) of SHARED.
     - off by 95, 28 and 4 cells (at most 144, one MAX_LEN packet)
   * - ``reset_mid``
     - Twice: a reset while every class is inside a packet of 4 to 8 KB,
       the source holding its beat through reset (presented at the first
       edge), and an APB read of SHARED whose setup cycle ends at that
       edge. Then 200 packets more.
     - read returns 2,808, RESET_DROP 8
   * - ``back_to_back``
     - 3,000 one-beat packets back to back on queue 43, then 3,000 on
       random queues.
     - 6,000 packets sent and matched
   * - ``xoff_ignored``
     - 700 packets of class 0 to port 0, held by TREADY low, from a source
       that ignores XOFF. Overruns must be cut, counted exactly once each
       (OVERRUN equals the lossless packets never sent) and raise the
       interrupt.
     - 552 overruns
   * - ``abort``, ``oversize``, ``keep_fault``
     - 400 small packets, a third of them with an abort beat, past MAX_LEN
       (1,518) or with a TKEEP fault, at any beat including the first.
       Counters exact, IRQ_STATUS and ``irq`` as the causes.
     - 98 aborts, 124 oversize, 131 TKEEP faults
   * - ``random``
     - A random legal configuration, random TREADY modes and source load,
       6% packets with an abort, oversize or TKEEP fault in every class,
       pause toggles and rewrites of QUANTUM, PORT_RATE and SP under
       traffic, 15,000 cycles. Seeds 1 to 6.
     - scoreboard and counters only
   * - ``tails_one_bank``
     - Plan review finding 2, three times: a jumbo packet for port 0, one
       1,024-byte packet for each of the 64 queues sent whole, then 64
       one-beat packets, one a queue, on consecutive cycles while port 0
       is still inside its jumbo packet. The no-gap check runs on every
       port. Whether the tails share a bank is not seen at the ports.
     - no gap, 387 packets matched
   * - ``jumbo_xoff``
     - Plan review finding 3: lossy classes flood stopped port 1, class 0
       (ALPHA code 0) fills its 144-cell minimum with complete packets on
       stopped port 0, then sends a 9,216-byte packet. XOFF must stop it
       inside the packet, and once port 0 runs the packet must finish and
       be sent.
     - stopped inside the packet, all 17 class 0 packets sent
   * - ``xon_headroom``
     - Plan review finding 4, three times: class 0 to port 1 with its pause
       held, a lossy flood on port 2 shaped to RATE 1,024, then the flood
       stops and port 2 drains unshaped, so the threshold rises while
       class 0 holds headroom. OVERRUN must stay zero and no class 0
       packet may be lost.
     - XOFF rose once and stayed high, no overrun

Known issues and limits of the top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``port_rate`` misses its target at 65 bytes: backlogged ports leave
  gaps of 1 to 6 cycles between packets once the read engine serves all
  eight ports, 94.24% at worst against 99%. It is listed in
  ``TM_KNOWN_FAIL`` with the failure kind ``target``.
* ``latency`` misses its target on seed 3 (14 cycles) and on seeds 4 to
  6 in a probe (13 and 14). Each slow packet follows a long packet of the
  same class on the same port, whose negative DWRR deficit takes extra
  cycles of refill before the choice. It is listed in ``TM_KNOWN_FAIL``
  with the failure kind ``target``, with seeds 1 to 3 in ``tm-test``.
* The port-rate measure counts a queued packet from 11 cycles after its
  last ingress beat, the specification's unloaded latency, because the
  moment a queue holds a complete packet is not seen at the ports.
  Counted from the last beat, an idle port's start-up alone gives about
  76% at 65 bytes, where ingress carries only half the ports' rate.
* ``dwrr`` uses 60 to 1,518-byte packets. With jumbo packets one packet
  is 5.8% of the 160 KB a port sends in 20,000 cycles, so the 2% target
  cannot be told apart from packet granularity. A run with 60 to 9,216
  bytes gave 3.07 points.
* Under sustained congestion most lossy first beats fall in the range
  where either answer is allowed (1,540 of 1,803 in ``dwrr``, 505 of 525
  in ``incast``), so the model checks those drops only loosely. Drops
  are then checked by the counters (TAKEN + DROPPED equals the first beats
  answered) and by queue order.
* No test empties the shared pool in the middle of a lossy packet, because
  the model cannot tell which lossy packets a LOSSY_CUT took. LOSSY_CUT is
  checked to be zero in every test. A fault on a lossy packet whose
  admission may have gone either way widens its cut counter's expected
  range by one.
* ``xoff_ignored`` checks that the number of lossless packets never sent
  equals OVERRUN, not which packets were cut.
* ``incast`` bounds lossless CLASS_USE by MIN + SHARED + HEADROOM, not by
  the threshold of the moment, and does not bound lossy use.
* The testbench builds under Verilator 5.052 (``--binary --timing
  --assert``) with every bound checker, and each of the 19 tests was run
  there once on seed 1. All pass except the two known issues:
  ``port_rate`` misses at 65 bytes, and ``latency`` draws other packets
  there and measures 13 cycles for an 8,191-byte packet behind a long
  packet of its class on its port. ``make coverage`` does not run the
  top-level testbench yet.
* The tests do not reach: a pause raised in the cycle its class is
  chosen, as a directed case (``pause`` reaches it only at random); the
  shared pool empty in the middle of a lossy packet; rewrites of MIN,
  ALPHA, SHARED or MAX_LEN under traffic.
* ``xon_headroom`` checks the outcome (no overrun, nothing lost), not the
  cycle at which XOFF falls against the headroom count.
