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

A test listed in ``KNOWN_FAIL`` (as ``tmunit-<name>`` or ``tmtop-<name>``)
is a known issue. ``make tm-test`` runs it and prints a failing run as
``KNOWN FAIL``, which does not fail the target, but only when the run
finished, every kind of failure it printed matches the test's
``KNOWN_KINDS_<test>``, and every error line of the simulator (a check, an
assertion or bound checker, the verdict) matches its
``KNOWN_ERRORS_<test>``. Any other failure of that test, a watchdog expiry
or a checker that fires for another reason included, fails the target.

.. list-table::
   :header-rows: 1
   :widths: 14 12 20 54

   * - Test
     - Seeds
     - Runtime (one seed)
     - Result
   * - ``tmunit-adm``
     - 1, 2, 3, 4
     - a few seconds
     - Passes.
   * - ``tmunit-in``
     - 1, 2, 3, 4
     - a few seconds
     - Passes.
   * - ``tmunit-buf``
     - 1, 2, 3
     - about 3 s
     - Passes.
   * - ``tmunit-qm``
     - 1, 2, 3
     - about 2 s
     - Passes.
   * - ``tmunit-sch``
     - 1, 2, 3
     - about 5 s
     - Passes.
   * - ``tmunit-out``
     - 1, 2, 3
     - under 1 s
     - Passes.
   * - ``tmunit-out_late``
     - 1
     - under 1 s
     - Fails (known issue, see Known issues).
   * - ``tmunit-sch_dwrr``
     - 9, 10
     - about 3 s
     - Seed 9 passes, seed 10 fails (known issue, see Known issues).

Admission (tmunit-adm)
----------------------

The testbench drives ``pal_tm_adm`` as the ingress, the buffer and the
registers would. A request of a class is presented only after the
answer to the class's previous request is known, as the ingress's context
forward does. Frees are drawn only from cells that the unit has charged to
a queue, up to three a cycle. The source stops a class within the XOFF
bound of the interface (at most 5 beats after the edge that samples
``xoff`` high, plus the ingress's own stage), and by default it uses all
of that bound.

The reference model keeps MU, SU and HU of each lossless class, QM and QS
of each lossy queue, SHARED_USED and XOFF. Its counts are exact. An answer
is accepted when the rules of Admission and accounting give it for any
threshold built from FREE_SHARED of the answer's cycle or the two before,
with the settings of that cycle or the one before. Where the rules allow
more than one outcome (a charge to the shared pool or to headroom, a free
applied before or after the cycle's charge, XOFF cleared or held), the
model keeps each possible next state and takes the one that the unit's
``ta_shared_used``, ``ta_class_cells``, ``ta_class_headroom`` and
``ta_xoff`` show in the next cycle. Every cycle those four outputs and
the ``xoff`` pin must match one of the model's states exactly.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Phase
     - Stimulus and checks
     - Covers
   * - Reset and first cycle
     - Reset, then a request in the first cycle after it. Answers, counts
       and XOFF low in reset.
     - Reset rules
   * - Settling, ALPHA codes 4, 6, 7 and 9
     - One lossy queue of class 6 sends 144-cell packets with no frees.
       Its shared use must end between ALPHA/(1+ALPHA) of SHARED less one
       cell and that figure plus 146 cells (one maximum packet and the two
       cycles of threshold age).
     - Settling target
   * - Jumbo stopped by XOFF
     - ALPHA code 0, HEADROOM 9, lossy classes congesting four ports.
       Class 0 holds one 144-cell packet, then sends a 144-cell packet
       that XOFF stops in its middle. After 300 cycles the held packet is
       freed. XOFF must stay high after the headroom empties until the
       class's shared use is zero, and the jumbo packet must complete with
       no cut and no drop.
     - Finding 3
   * - XON held
     - Class 1 crosses into headroom behind a lossy flood with its port
       paused (no frees). The flood stops and drains, so the threshold
       rises past the class's use. XOFF must stay high while HU is not
       zero, drop only when HU is zero and SU is XON_DELTA below the
       threshold, and the next crossing must find its headroom.
     - Finding 4
   * - Cuts
     - A lossy cut with the pool used up in the middle of a packet (SHARED
       300, eight queues of class 7). An overrun by a source that ignores
       XOFF. Charges while ``tb_alloc_valid`` is low.
     - Cuts
   * - Three frees and a charge
     - Three frees of one class in the cycle of that class's answer, for a
       lossless and a lossy class, at least 50 such cycles.
     - Collisions
   * - ENABLE low
     - Every first beat is dropped while packets in progress go on being
       charged.
     - CTRL.ENABLE
   * - Random, and thresholds rewritten
     - Random traffic, frees, allocator gaps and register settings, with
       ALPHA, MIN, HEADROOM, XON_DELTA and SHARED rewritten every 100
       cycles in two of the three runs.
     - Settings under traffic
   * - Resets under traffic
     - Four resets in the middle of random traffic with a small pool.
     - Reset rules

The checker asserts that a drop answers only a first beat and never a
lossless packet while ENABLE is high, and the testbench counts the same.

Ingress (tmunit-in)
-------------------

The testbench drives ``s_axis`` as a source that interleaves the classes
beat by beat, answers every request from a random policy (take, drop or
cut) in the next cycle, and offers a random cell from a free-list model
in every cycle. Cells come back to the free list some cycles after their
packet is enqueued or cut, as the ports and the walker would return them.

The reference model keeps one context per class (idle, open or
discarding, with its queue, byte count, latched MAX_LEN, first, second
and next cells and cell count) and the tail of every queue. Each beat is
classified against its context in stage 1 and settled with its answer in
stage 2, after the class's previous beat. The testbench checks, in the
cycle the architecture gives for each:

* the request (valid, first, queue with TDEST of the first beat);
* the take and the bank to be written;
* the write (cell, data, side field with NEXT, EOP and BYTES, release);
* the enqueue (queue, head, cells, bytes from TKEEP);
* the cut chain (first, last, cells, queue), with the first cell left as
  the queue's tail.

The event outputs are matched in order within 6 cycles, because the
specification gives no cycle for them.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Phase
     - Stimulus and checks
     - Covers
   * - Reset and first cycle
     - A beat presented at the first edge after reset is not taken, and
       its context discards it through TLAST.
     - Finding 5
   * - Interleaved, all taken
     - A beat in every cycle, all classes interleaved, 1 to 2,000 bytes.
     - Ingress rate
   * - 64-byte packets
     - One 64-byte packet per cycle, every class. At least one enqueue
       per cycle.
     - Ingress rate
   * - Back-to-back one-beat packets
     - Class 3 to port 5, one beat per cycle. At least 400 first beats
       must take the tail allocated in the cycle before.
     - Finding 1
   * - Drops and admission cuts
     - Drops and cuts at first beats and cuts at later beats, with
       LOSSLESS 0x3F and 0x0F, so both lossy cuts and overruns are seen.
     - Cuts
   * - Aborts and TKEEP faults
     - Abort beats at first beats, in the middle and with no packet open,
       and each kind of TKEEP fault.
     - Cuts
   * - MAX_LEN
     - Packets that grow past MAX_LEN 1,000, first beats past MAX_LEN 40,
       and packets of 8,000 to 9,400 bytes at MAX_LEN 9,216. MAX_LEN is
       changed while packets are open, which must keep their latched
       value.
     - Cuts
   * - Reset of every class mid-packet
     - Four resets while every class is in the middle of a packet and the
       source holds a beat through the reset. Every class must count
       exactly one reset discard.
     - Finding 5
   * - Random
     - Every cause at random, with MAX_LEN 2,500 and source gaps.
     - All

The context forward (model finding T1) is exercised by every beat that
follows a beat of its own packet in the cycle before, and the test
requires at least 1,000 of them. It also requires at least 20 beats that
follow a dropped or cut beat of their class in the cycle before. Such a
beat must not ask admission, so ``ti_adm_valid_s1`` depends on
``ta_ans_s2`` of the same cycle.

Choices where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests accept either outcome, or make the choice below, where the
interface specification does not decide.

* The count outputs of admission show the counts after the charge and
  frees of the cycle before.
* A free and a charge on one class in one cycle may be applied in either
  order.
* A reset discard ended by an abort beat may or may not count in
  RESET_DROP.
* A beat with both a TKEEP fault and an oversize length is counted as a
  TKEEP fault. The sources make this case rare.
* MAX_LEN is changed only with no first beat in the pipeline, because the
  cycle in which a context latches it is not stated.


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
* every write puts its side field into row ``n[11:4]`` of the side macro
  of bank ``n[3:0]`` as a 32-bit word whose bits 31:19 are zero, and
  writes no other side macro. No read returns bits 31:19, so the test
  reads the macros' write pins;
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

Scheduler and port outputs
--------------------------

The read engine's throughput and the no-gap rule depend on both
``pal_tm_sch`` and ``pal_tm_out``, so ``dv/tm/unit/sch/tb.sv`` wires the two
units together as the block does, and stands in for the cell buffer and
the queue manager. You can therefore read its throughput and gap figures
as those of the real read path, with only the buffer's banks modelled.
The port outputs are also tested alone (next section), where the read
delays can be set exactly.

The buffer and queue model holds every cell's queue, packet, position,
next cell and end-of-packet bit, the free cells of each bank, and per
queue the head, the empty tail cell and the packets held. A packet is
enqueued as one chain from the queue's tail cell with a new empty tail,
as the ingress builds it. ``tq_ready``, ``tq_ready2`` and ``tq_head`` are
registered from the model, so an enqueue or an end-of-packet return in
cycle n shows in cycle n + 1. Every read returns its cell's data, side
field and tag exactly two cycles after its request, and the cell is freed
then. ``ti_wr_bank_s2`` is driven separately from the enqueues, with a
write on every cycle in round-robin bank order unless a phase says
otherwise, because packets are enqueued faster than one ingress could
write them in order to keep every queue backlogged.

In every cycle the testbench checks the following:

* every read is of a cell that holds a packet, of the queue named in its
  tag, and is the next cell of its port's packet, or the head cell of a
  queue with a packet when the port starts one;
* the two reads of a cycle are on different banks (the bound checker
  checks the write bank, the two ports and the return timing);
* every beat on every port belongs to the next packet of its queue, with
  the right bytes, TKEEP and TLAST;
* TVALID never drops inside a packet;
* ``ts_qcfg_rate`` and ``ts_qcfg_burst`` read back each queue shaper
  setting after it is written;
* at the end of each phase, with the sources stopped and pause released,
  every packet enqueued has been sent.

The units are reset between phases, so that deficits and buckets start
from their reset values. The figures below are from seeds 1 to 3.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Phase
     - Stimulus and check
     - Measured (``make tmunit-sch``)
   * - thru64, thru65, thrumix
     - Requirement: each port sends on at least 99% of the cycles on
       which its TREADY is high and it has work, over 20,000 cycles.
       Every queue of every port is kept at 3 packets of 64 bytes, 65
       bytes, or 60 to 1,518 bytes with 5% of 9,216 bytes. A cycle counts
       as one with work when TREADY is high and one of the port's queues
       holds a packet or TVALID is high. Pause and shaping are off.
     - Lowest port 100.00% (64 bytes), 99.99% (65 bytes) and 100.00%
       (mixed) on every seed.
   * - aligned
     - Review finding 2. Port 0 reads four 9,216-byte packets while the
       other seven ports send 65-byte packets. The write bank is held on
       the bank of port 0's next cell for runs of 5 writes
       (``PAL_TM_WRITE_RUN``), one run after another on different banks,
       which is what the aligned tails give with the allocator's cap. The
       no-gap check runs on every port.
     - No gap on any port. Longest wait on port 0 from a return to its
       next read 18 to 24 cycles, waits for FIFO room included.
   * - aligned_all
     - The same write runs, aimed at port 0, while all eight ports start
       9,216-byte packets together, so that every port is low at once.
     - No gap on any port. Longest wait on port 0 11 to 13 cycles.
   * - dwrr
     - Requirement: each class's share of a port's bytes is within 2% of
       its quantum's share over 20,000 cycles, with mixed sizes. Every
       class on every port is backlogged with 60 to 1,518-byte packets,
       QUANTUM[c] = 256 (c + 1), so classes 0 to 3 have quanta below the
       largest packet. The check takes 2% as 2 percentage points of the
       port's bytes.
     - Largest difference 1.52 to 1.89 points, on class 7 (below its
       share) on every seed. Class 7 is below its share by 1.0 point on
       average over 64 port windows (seeds 1 to 8), which an independent
       model of the specification's DWRR rules does not show. Run alone
       (``tmunit-sch_dwrr``) on seeds 9 to 24, the phase fails on 6 of 16
       seeds, by up to 2.31 points (see Known issues).
   * - dwrr_jumbo
     - Plan corner case: a DWRR quantum smaller than a jumbo packet.
       Ports 0 and 1, packets of 4,000 to 9,216 bytes, QUANTUM[c] = 128
       (c + 1). Over 20,000 cycles a port sends only about 17 such packets,
       so the 2% target cannot be resolved. Each class is checked to be
       within one jumbo packet and one quantum of its share.
     - Every class within the bound. Largest difference 2.95 to 5.56
       points.
   * - sp
     - Strict priority, highest class first. Classes 7 and 6 are strict,
       class 7 is shaped to 2,048 (6.4 Gb/s) on every port, and every
       class is backlogged with 60 to 300-byte packets. Classes 0 to 5
       must send nothing, and class 7 must run within 1% of its rate.
     - Classes 0 to 5 send nothing, class 7 is within 0.7% of its rate.
       Each port is busy on 98.0% to 98.2% of the cycles. The
       specification sets no throughput target with shaping on, so this
       figure is printed and not checked.
   * - shaper
     - Requirement: a shaped queue and a shaped port run within 1% of
       their set rate over 20,000 cycles after the burst. Queue 29 (port
       3, class 5, strict) has RATE 4,096 and BURST 4,096, and port 2 has
       the same. Packets are 60 to 300 bytes, and the window starts 3,000
       cycles after the rates are set.
     - Queue 29 at 99.82% to 99.96% and port 2 at 100.07% to 100.18% of
       its rate.
   * - negative
     - Plan corner case: a shaper driven negative by a jumbo. Queue 49 has
       RATE 2,048 and BURST 2,048 and sends four 9,216-byte packets. A
       model of its bucket, refilled every 64 cycles and charged at each
       return, must have been above zero within the 16 cycles before every
       start, and each packet after the first must start soon after the
       bucket turns positive.
     - All four packets start, each within 8 cycles of its bucket turning
       positive.
   * - pause
     - Requirement: no packet of a class starts on a port later than 32
       cycles after that class's pause is sampled high there, plus one
       cycle for each cycle with TREADY low. Every pause bit toggles at
       random while every queue is backlogged, first with random TREADY
       and mixed sizes, then with 64-byte packets and TREADY paced as a
       25GbE MAC. A packet starts when its first beat is presented.
       Plan corner case: pause raised in the cycle its class is chosen.
       The phase counts packets whose first read came within 3 cycles of
       their pause rising, and the end-of-phase check shows that each was
       sent whole.
     - Latest start 19 cycles after the pause was sampled. 366 to 417
       packets started with their pause raised just before their commit.
   * - rewrite
     - Plan corner case: quanta and rates rewritten under traffic. Every
       100 to 600 cycles, 30 times, the quanta, the SP mask, every port's
       rate and burst and one queue's rate and burst are rewritten, with
       random TREADY and random write runs. The scoreboard, the no-gap
       check and the drain check run throughout. Thresholds belong to
       admission and are covered by its own test.
     - Every packet sent whole and in order.

Port outputs alone
------------------

``dv/tm/unit/out/tb.sv`` drives ``pal_tm_out`` alone. A stand-in for the
read engine commits each port's next packet while ``to_choose`` is high,
from the cycle after its last read returned, and grants one read at a
time per port while ``to_room`` is high, at most two per cycle, serving
the ports that have waited longest first. Each request is on
``ts_rd*_valid`` the cycle after its grant and returns on ``tb_rd*`` two
cycles later with the cell's data and side field. Bytes past the end of a
last cell, and the data, side field and tag of a cycle with no return,
are random.

The testbench checks every beat's bytes, TKEEP and TLAST against the
packet, that a beat not taken stays unchanged with TVALID high, that TVALID
never drops inside a packet, and that ``to_ev_last`` and ``to_ev_bytes``
add up to the packets and bytes sent. It checks the flags against the
cells and beats each port holds, with these tolerances:

* ``to_room`` high only while the port holds fewer than 4 cells counting
  its read in flight, and low only while it holds at least 3;
* ``to_choose`` high only while it holds fewer than 3 cells, and low only
  while it holds at least 2;
* ``to_low`` high only while it holds at most 17 beats, and low inside a
  packet, while cells of that packet are still to come, only with at
  least 14 beats held.

A cell whose last beat waits in the output register may already have left
the port's count. The specification does not say whether a packet whose
last cell is held is still "in progress" for ``to_low``, so ``to_low`` is
not checked then.

The TREADY patterns are always ready, a 25GbE MAC (a credit of 7.8125
bytes per cycle, 8 bytes per beat and 20 more per frame for preamble and
gap) and random at 50%. Each phase assigns one pattern to ports 0 to 2,
one to ports 3 to 5 and one to ports 6 and 7, and the phases together give
every group every pattern.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Phase
     - Stimulus
     - Measured (``make tmunit-out``)
   * - sizes, paced
     - 1 to 9,216 bytes (30% up to 130 bytes), reads at once.
     - No gap. Longest wait for a read 3 cycles.
   * - short, short65
     - 300 packets per port of 64 or 65 bytes.
     - No gap.
   * - delays, delays_paced
     - Each read waits 0 cycles (70%), 1 to 3 (20%) or 4 to 5 (10%) for
       writes to its bank, and then for the other ports.
     - No gap. Longest wait 5 cycles.
   * - second_late, third_late, short_late
     - One packet on port 0 with one read at the worst delay W = 9
       (the second or third read of a 1,024-byte packet, or the second of
       a 65-byte packet).
     - No gap.

``tmunit-out_late`` delays both the third and the fourth read of a
1,024-byte packet on port 0 by W = 9, and TVALID drops for 3 cycles inside
the packet (see Known issues).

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
* ``tmunit-sch_dwrr`` fails its DWRR share check. On the RTL of its first
  run, seed 9 gave class 7 of port 2 20.08% of the port's bytes against
  its quantum's 22.22%. After the read engine's next read moved a cycle
  later, seed 9 passes and seed 10 fails (class 7 of port 3 is 2.20 points off), so the
  test runs both seeds. It runs the sch testbench's dwrr, dwrr_jumbo and
  sp phases alone
  (``SCH_PHASES=4``) and is listed in ``KNOWN_FAIL`` with the kind
  ``dwrr share``. ``tmunit-sch`` passes on its seeds, but leaves class 7,
  the class with the largest quantum, 1.0 point below its share on
  average, and its Verilator build fails the same check on seed 1 (2.08
  points). An independent model of the interface's DWRR rules, with the
  same packet sizes and with the last cell's charge seen late, stays
  within about 1 point with no bias.
* ``tmunit-out_late`` fails its no-gap check. Interface, Buffer and port
  timing gives W = 9 for any read of a low port, and its start rule is
  shown for a delay of W on the third cell only. With W on two reads in a
  row, the fourth cell is held in cycle s + 27 and is due in s + 25. The
  specification is silent on consecutive delays. The test is listed in
  ``KNOWN_FAIL`` with the kind ``no gap``. With ``pal_tm_sch``
  in the loop, the aligned phases did not produce such a pair of delays.

Both testbenches build with Verilator 5.052 (``--binary --timing
--assert``). Its run of ``tmunit-out`` passes, and its run of
``tmunit-sch`` stops at the DWRR failure above, so its later phases were
not run under Verilator.

What is not tested here
-----------------------

* Walker reads and ``tb_walk_urgent`` are not exercised: the urgent input
  is held low.
* A reset in the middle of traffic is not applied to these units. Resets
  between phases are applied only with the units idle.
* The exact cycle of each DWRR and strict-priority choice is not modelled.
  The checks are on byte shares, on which class is served, and on the
  order within each queue.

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
     - worst 12 cycles on seeds 1 to 6 (at most 12); before the deficit
       of an empty class was cleared, 14 on seed 3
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
     - worst port 100% at 64 bytes, 94.11% at 65 bytes (missed),
       99.80% mixed (at least 99%)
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
  eight ports, 94.11% at worst against 99% (seed 1). The test reports
  this miss under the failure kind ``65-byte target``, and it is listed in
  ``KNOWN_FAIL`` with a pattern that accepts that kind alone, so any
  other failure of the run, including a miss at 64 bytes or mixed sizes,
  fails ``tm-test``.
* ``latency`` missed its target on seeds 3 to 6 (13 and 14 cycles): each
  slow packet followed a long packet of the same class on the same port,
  whose negative DWRR deficit took extra cycles of refill before the
  choice. The specification now clears the deficit of a class with no
  complete packet, whatever its sign, and the test passes on seeds 1 to 6
  with a worst of 12 cycles.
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
  ``port_rate`` misses at 65 bytes, and ``latency`` measured 13 cycles
  there before the deficit change, which was not run again under
  Verilator. ``make coverage`` does not run the top-level testbench yet.
* The tests do not reach: a pause raised in the cycle its class is
  chosen, as a directed case (``pause`` reaches it only at random); the
  shared pool empty in the middle of a lossy packet; rewrites of MIN,
  ALPHA, SHARED or MAX_LEN under traffic.
* ``xon_headroom`` checks the outcome (no overrun, nothing lost), not the
  cycle at which XOFF falls against the headroom count.
