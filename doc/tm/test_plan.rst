Traffic manager test plan
=========================

The traffic manager is verified by unit testbenches of its hardest units
and by a top-level testbench. A unit testbench drives its unit at the
ports listed in the traffic manager architecture (Unit ports), plays the
neighbouring units as they behave there, and judges every output against
a transaction-level model written from the traffic manager interface
specification. The bound checkers of ``dv/tm/checkers`` are compiled into
every run, so their assertions hold throughout.

You run a unit test as ``make tmunit-NAME``, which runs it on every seed
in ``TM_SEEDS_NAME`` of ``tm.mk``, and every listed test as ``make
tm-test``. A test prints each phase as it starts and its counts as it
ends, finishes with ``PASS: ...`` or stops with ``$fatal``, and a cycle
watchdog ends a hung test as a failure. The testbenches also build in
Verilator 5.052 with ``--binary --timing --assert``.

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
