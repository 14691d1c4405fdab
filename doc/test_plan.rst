Test plan
=========

The top-level testbench joins two bridges, A and B, back to back through a
channel model with 16 cycles of delay in each direction. It drives them
only at their ports and judges them against a transaction-level model of
the link that was written from the interface specification
(``doc/interface.rst``), never from the RTL. The testbench is built from
SystemVerilog classes over virtual interfaces. Every test is a class, chosen
with the plusarg ``+test=NAME`` and run with a fixed seed.

Running a test
--------------

Compile ``dv/top/files.f`` with ``dv/c/pal_dpi.c``, link zlib, name ``tb``
as the top and pass ``+test=NAME``. ``make top-NAME`` does this with the
seeds of the Makefile, and the simulator's own command line is given in
``tools/``. A test prints its progress with the cycle number, ends with a
line ``NAME: PASS`` or ``NAME: FAIL`` and calls ``$fatal`` on failure. A
watchdog ends a test that is still running at cycle 400,000 as a failure.
Add ``+trace`` to print every flit sent and received, the receiver model's
verdict on it and every egress beat.

The same files build in Verilator 5.052 with ``--binary --timing
--assert`` (link zlib with ``-LDFLAGS -lz``), which is how ``make
coverage-NAME`` runs them. Verilator stops a test at its first ``$error``,
so a failing test there shows only its first failure. Verilator keeps one
copy of the state of ``$past``, ``$rose``, ``$stable`` and ``|=>`` for all
instances of a generate loop, so the per-side assertions in ``tb.sv``
compare the sampled ports with registered copies of the previous cycle
instead. The bench state that the assertions read (expected cells, XOFF
beat counts, die credits) is copied at the falling edge, so both
simulators sample it the same way.

``random_init`` starts both bridges out of reset from a random register
and memory state (the simulator's random two-state start, set for this
test in ``tools/tools.mk``), runs them for 50 cycles with the bound
checkers off and then resets them. The PHY model ignores a retrain request
until the first reset, because before it the request is random state.
Under Verilator the start state is zero unless ``--x-initial unique`` and
``+verilator+rand+reset+2`` are given, which the coverage runs do not.

Running the whole set
~~~~~~~~~~~~~~~~~~~~~

CI runs ``make lint test elab coverage formal mutants``. Every simulator
run of ``make test``, every coverage build and run, every proof file and
every mutant is a job of one make pool, so the goals overlap and no core
waits while one slow job of a goal finishes. The pool holds as many jobs
as ``nproc`` reports (``JOBS``), unless you give make ``-j`` yourself. A
failed job does not stop the others. ``make test`` prints one line for
each run and ends with ``N passed, N failed``, and every other goal
prints its own verdict. ``.ci/run`` runs make with ``-k``, so that every
goal reports after a failure, and repeats the verdicts at the end of its
log. To time every pooled job, set ``TIME_JOB`` to a command prefix, for
example ``TIME_JOB='/usr/bin/time -a -o times.txt -f "%e %U %S %C"'``.

The whole run must stay under 30 minutes on 8 cores and under 90 minutes
of processor time, so that it stays under 45 minutes and 150 minutes when
a third block adds its own tests. The processor time is the sum of user
and system time of every job.

The figures below are processor time (user and system) summed over the
jobs of each part, and wall time, on a machine with 8 cores that other
work shared at a load average of 15 to 44. The serial flow took 44
minutes on 8 cores and about 112 minutes of processor time in its last CI
run, which is not repeated here. Its parts were measured one at a time
with three jobs (``JOBS=3``). The pooled flow was measured in one run of
``make lint test elab coverage formal mutants`` in a clean clone with 8
jobs and ``TIME_JOB`` set, so its parts overlap and only the whole run has
a wall time. That run had not finished its coverage runs, proofs and
mutants when the figures below were taken, so the table holds no total
for those parts. A later clean run of ``.ci/run`` with all three blocks,
on an otherwise quiet machine with 8 cores, took 23 minutes 25 seconds of
wall time and 132 minutes of processor time: under the wall time aimed
at and over the processor time.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Part (make target)
     - Serial flow
     - Pooled flow
     - Change
   * - Simulator runs (``test``), 124 runs
     - 26.2 min, 12.2 min wall with 3 jobs
     - 14.3 min
     - One build thread a run
   * - Lint (``lint``)
     - 1.2 min, 4.5 min wall
     - not timed apart
     - None
   * - Design read (``elab``)
     - under 0.1 min, 0.2 min wall
     - not timed apart
     - None
   * - Coverage build of ``dv/flink/top``
     - 4.3 min, 10.2 min wall
     - 3.0 min
     - Two C++ groups at -O1
   * - Coverage build of ``dv/top``
     - not measured
     - 5.8 min
     - Two C++ groups at -O1
   * - Coverage builds of the 15 bridge unit testbenches
     - not measured
     - 19.2 min
     - Two C++ groups at -O1
   * - Coverage build of ``dv/flink/unit/dec``, alone
     - 8.7 min at -Os
     - 5.6 min at -O1
     - Two C++ groups at -O1

Under Verilator a bridge ``random`` run took 50 to 58 seconds of
processor time and ``errors`` 58 seconds, the longest runs seen.

A block joins the set in its own make include, as ``flink.mk`` does. It
appends its runs, named kind-name-seed, to ``TEST_RUNS``, defines
``bench_list_KIND`` (the file list) and, for a top-level testbench,
``bench_args_KIND`` (the plusargs) for each kind of run, makes
``coverage`` depend on its own coverage target and adds its top-level
build to ``COV_FIRST``, and makes ``mutants`` depend on its own mutant
target, whose prerequisites ``mutant_results`` lists from its table. Its
table and tests are named in ``scripts/mutants.py``.

Testbench
---------

The files are laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/top/tb.sv``
     - Clock, interfaces, the two bridges, the bench-level assertions and
       the main sequence: build the environment, make the test named by
       ``+test``, reset, run the test body under the watchdog, report.
   * - ``dv/top/pal_bridge_pair.sv``
     - The two bridges and their port arrays. The gate-level reset check
       (``dv/gls/reset_x.sv``) uses the same module.
   * - ``dv/top/pal_tb_if.sv``
     - Interfaces per bridge: die side (reset, ingress, die credits,
       egress, XOFF), PHY side and APB with the interrupt, and one for the
       clock and cycle count.
   * - ``dv/env/``
     - Package ``pal_env_pkg``: transactions, configurations, components,
       coverage and the environment, one include file each.
   * - ``dv/tests/``
     - Package ``pal_tests_pkg``: the base test, one class per test and
       ``pal_make_test``, which makes a test from its name.
   * - ``dv/model/pal_link_pkg.sv``
     - Link model. Encodes and decodes flits, computes both CRCs with zlib
       over DPI-C, follows each side's link state and session tags, and
       runs the receive checks in the specified order on every flit that
       reaches a receive port. It keeps the sender's ledger (cells sent
       and last total received per class), the sender's oldest and next
       numbers, and the cells each receiver accepted, class by class.
   * - ``dv/top/pal_top_pkg.sv``
     - Scoreboard. Tracks every packet from ingress to the far egress, per
       direction and class. Each cell carries its class, packet number,
       cell number and random bytes.

Components
~~~~~~~~~~

The environment (``pal_env``) builds one of each component below per
bridge, and one PHY and channel model between them. At each rising edge it
runs the die side of each bridge in a fixed order: reset agent, monitor,
driver, APB agent. The PHY and channel model runs as a thread of its own.
The monitors and the channel feed the link model, the scoreboards and the
coverage. Tests call neither the model nor the scoreboards, apart from
reading their counts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - What it does
   * - ``pal_die_driver``
     - The die's source and sink. It keeps the die credits it was given
       and starts a packet of a class when the class is chosen, drawing a
       ``pal_packet_item``. Lossless classes 0 to 5 send only against
       credits unless the traffic configuration says otherwise. Which
       class presents a beat, whether a started packet continues in a
       cycle, and ``m_axis_tready`` are drawn per cycle with ``$urandom``.
       It drives ``m_xoff`` as held by the test or toggled at random by the
       sink configuration. After a bridge reset the die zeroes its
       credits, drops its open ingress packets and discards its open
       egress packets, as the specification requires.
   * - ``pal_die_monitor``
     - Watches die credits, ingress, egress and XOFF. It hands every
       ingress beat and egress beat to the scoreboard of its direction,
       compares each egress cell with the cells the receiver model
       accepted, counts beats taken without an outstanding credit, and
       checks the credited hold-off and the XOFF beat bound.
   * - ``pal_reset_agent``
     - Holds a bridge in reset for a number of cycles, releases it between
       clock edges and marks the first cycle after, in which the driver
       and the APB agent place their accesses.
   * - ``pal_apb_agent``
     - Runs setup and access phases from a queue, checks ``pslverr``
       against the expected response and offers register reads, writes,
       counter reads and the link state.
   * - ``pal_phy_channel``
     - Holds ``phy_link_up`` at both ends and delays every beat by 16
       cycles. On ``phy_retrain_req`` it drops the link at both ends,
       raises ``phy_retrain_ack`` at the requester, keeps it high for a
       training time of up to 2,000 cycles and then raises the link again.
       Tests can also drop the link without a request. It assembles the
       flits at both ports, hands them to the link model, and applies the
       damage orders and the random bit errors. Beats in flight are lost
       while ``phy_link_up`` is low.
   * - ``pal_coverage``
     - The covergroups below and the count of each cover point.

Transactions
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Random fields and constraints
   * - ``pal_packet_item``
     - ``cls``, ``len`` (1 to the class's maximum from the traffic
       configuration), ``gap`` (idle cycles the class leaves after the
       packet, up to the configured maximum) and ``oversize``, which holds
       exactly when a best-effort packet is longer than BE_MAX. The driver
       pins ``cls`` with an inline constraint. ``post_randomize`` sizes the
       payload and fills each cell with its tag and random bytes.
   * - ``pal_chan_error``
     - ``kind`` (single bit flip of a picked flit, burst of 8 bit flips on
       each of the next flits, dropped flit, header type, ACK, credit
       field beyond the allocation, class or EOP mask rewritten with both
       CRCs recomputed), the sending ``side``, which flits it picks, how
       many (or every match until disarmed) and the arguments of the pick
       (sequence range, credit class, active bit of an INIT_ACK).
       Constraints tie each header kind to a pick that reaches its check.

Configurations
~~~~~~~~~~~~~~

Each configuration object is randomized once per test or per phase, and a
test narrows it with ``randomize() with``. Soft constraints hold the reset
values or the idle profile, so a test names only what it changes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Fields
   * - ``pal_traffic_cfg``
     - Per class: offered load in percent and maximum packet length; the
       largest gap after a packet; lossless classes sent without credit.
       A draw changes only the classes it frees, and the credit behaviour
       only when asked.
   * - ``pal_sink_cfg``
     - ``m_axis_tready`` percentage, XOFF held at a mask or toggled on a
       set of classes every ``period_min`` to ``period_max`` cycles.
   * - ``pal_error_cfg``
     - Random bit errors in one direction, one flit in ``flip_rate``.
   * - ``pal_reg_cfg``
     - Every writable register within its legal range: BE_MAX, WINDOW,
       the timers, REPLAY_THRESH, RETRAIN_LIMIT, RETRAIN_TIMEOUT,
       IRQ_ENABLE and per class MIN, ALPHA, CREDIT_CAP, QUANTUM, RX_ALLOC
       (summing to at most 1,024) and CREDIT_LIMIT. ``apply_regs`` writes
       the fields that changed, lowering receive allocations before it
       raises any, and updates the model's copies of CREDIT_LIMIT,
       RETRAIN_LIMIT, RETRAIN_TIMEOUT and the scoreboard's BE_MAX.
   * - ``pal_random_phase``
     - Damage kind, burst side and whether the phase retunes registers
       (one phase in four), for ``random``.

The ``dist`` constraints of the traffic, sink and error configurations
sit in a block ``c_spread`` that is off unless the random test turns it
on for a free draw. Verilator picks a ``dist`` bucket before it solves, so
a ``dist`` next to a pinned value can make the draw fail there.

Verilator solves ``randomize()`` with an SMT solver, at a few milliseconds
a call, so the bench randomizes configurations, packets and damage orders
and keeps per-beat choices on ``$urandom``. The Makefile exports
``VERILATOR_SOLVER`` as Yices (``yices-smt2 --incremental``), which took
1.9 s for 300 packet draws in a stand-alone check where z3, Verilator's
default, took 16.1 s on the same loaded machine. A missing solver makes
every draw fail, and the test with it.

Covergroups
~~~~~~~~~~~

``pal_coverage`` holds three covergroups. ``cg_events`` has one bin per
cover point of the table below, named exactly as there, because the
coverage flow finds the points by name. ``cg_packets`` crosses the class
of each ingress packet with its length (1, 2 to 4, 5 to 9, 10 or more
cells) and is sampled by the die monitor at TLAST. ``cg_errors`` crosses
the kind of each damage the channel applies with the link state of the
receiving side in the model, and is sampled by the channel. The two
crosses are reported at the end of a test as the number of their bins
reached, and no test requires them.

Test classes
~~~~~~~~~~~~

Every test extends ``pal_test_base``, which holds the environment, the
cover points the test must reach (``need``), whether the link is brought
up before the body (``needs_link``) and the helpers the tests share. To add
a test, write a class with a constructor and a ``body`` task, add its name
to ``pal_make_test`` and to ``TOP_TESTS`` in the Makefile.

Checks that are always on
-------------------------

* Every flit sent by either bridge has CRC0 and CRC1 equal to zlib's
  ``crc32`` and a possible type field. INIT and INIT_ACK carry the session
  tags and zero fields as specified.
* A new data flit continues its class's slot stream, and no other class
  starts a new flit while one class holds a partly sent cell. A replayed
  flit has the class, slot count, EOP mask and payload of the original.
* Far-end credit: for every class, cells sent minus the last total
  received never exceeds the credit limit (``a_farend_credit``). The
  unacked count never exceeds WINDOW plus the 32 flits of headroom.
* Credit entry 0 walks the classes in strict round robin from class 0
  after reset and after every flush, both entries are valid in every
  normal flit, and a released total never runs more than 8 cells ahead of
  the cells delivered at that egress.
* Every lossless cell is delivered exactly once and in order within its
  class (``a_lossless_order`` and the scoreboard). A best-effort packet
  is delivered whole or not at all. Packets may be lost only when they
  were in flight at a flush or reset, and then only as a prefix closed by
  an abort beat. An abort beat has TLAST, zero data and an open packet of
  its class behind it.
* Every egress cell equals, in order, the cells the receiver model
  accepted for that class.
* A NAK requested by the receiver model leaves within 600 cycles.
* Die credits held by the die never exceed CREDIT_CAP
  (``a_die_credit``), and no credit names class 6 or 7.
* At most ``PAL_XOFF_BEATS`` (5) beats of a class transfer at edges after
  its ``m_xoff`` is sampled high (``a_xoff_beats``).
* No port takes or offers a transfer in reset or at the first edge after
  it (``a_reset_quiet``). The egress holds its beat under backpressure,
  each flit is four consecutive beats, the retrain request is held until
  acknowledged and falls after it (or after its first cycle, when the
  link was already down in it), and ``pready`` is high out of reset.
* A credited lossless beat is never held off for 2,000 cycles.
* No flit leaves a bridge in the first 125 cycles after its reset. The
  first INIT after a reset carries the echo of the last INIT_ACK that
  reached the bridge during its reset hold, plus one (1 when none did). An
  INIT_ACK arriving within 3 cycles of the end of the hold may be counted
  either way.
* A bridge in INIT never completes its handshake on an INIT_ACK whose echo
  the peer sent before it had heard that tag from the bridge since the
  bridge's last reset.
* No bridge sends an INIT after a normal flit or an active INIT_ACK of the
  same ACTIVE spell.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks beyond those always on
   * - ``smoke``
     - Register reset values, clamps, the RX_ALLOC refusal and unmapped
       addresses on both bridges, then light traffic on all classes both
       ways for 3,000 cycles.
     - Counters CRC_ERR, HDR_ERR, DUP and SEQ_ERR equal the model's.
   * - ``goodput``
     - All classes loaded both ways, no errors, 2,000 cycles to settle.
     - Payload goodput at B's egress over 20,000 cycles is at least 92% of
       64 bytes per cycle.
   * - ``goodput_one_class``
     - Lossless class 3 alone both ways, packets of 1 to 8 cells, every
       register at reset, 2,000 cycles to settle.
     - Payload goodput of class 3 at B's egress over 20,000 cycles is at
       least 92% of 64 bytes per cycle, and no other class leaves. Prints
       the peak far-end credit in use at A. Counters as in ``smoke``.
   * - ``goodput_one_class_be``
     - As ``goodput_one_class`` with best-effort class 6 and packets of 1
       to BE_MAX (32) cells.
     - As ``goodput_one_class``. Packets refused at admission count only
       against the goodput.
   * - ``latency``
     - Sixteen single-cell packets on an idle link, the last eight with
       REFRESH 37 and COAL_BOUND 3 so that control flits meet data flits.
     - Ingress beat to A's ``phy_tx_flit_start`` at most 12 cycles. The
       edge that samples the last PHY beat at B to B's egress beat at most
       14 cycles.
   * - ``errors``
     - As ``goodput``, then a flit error rate of 1 in 100 in both
       directions.
     - Goodput with errors over 20,000 cycles is at least 75% of the
       error-free figure measured in the same run. Counters equal the
       model's.
   * - ``retrain``
     - Sixty software retrains with both directions loaded and 400 cycles
       of traffic after each. Each training length of 1, 2, 3, 4, 5, 8, 9,
       16, 100 and 2,000 cycles is requested on A, on B and on both in the
       same cycle, first in mid-traffic and then in mid-replay. For a
       replay, one data flit is corrupted each way and the request is
       written once both sides replay.
     - At both bridges in every retrain, the first data flit after link-up
       is the replay from the oldest unacked flit, and it leaves within 8
       cycles of the edge that samples ``phy_link_up`` high. Each retrain
       is one retrain of the PHY and adds one to RETRAIN at both bridges.
       In mid-replay both sides are replaying when the PHY sees the
       request. No lossless loss. The test prints one line per retrain,
       the worst figure of each bridge per training length and the worst
       of each bridge overall.
   * - ``random``
     - Twelve phases. Each draws the traffic, sink and error
       configurations of both sides with their ``dist`` spread (loads,
       packet lengths up to 32 cells, gaps, backpressure, a held XOFF
       mask, bit errors in half the draws), one damage order in turn
       (burst, header type, ACK, class, EOP mask, credit beyond the
       allocation) and, in one phase in four, QUANTUM and ALPHA of A and
       REPLAY_TIMER of B within their ranges.
     - Each header check is reached.
   * - ``reset_a``, ``reset_b``
     - One bridge held in reset for 20 cycles in mid-traffic. In the first
       cycle after the reset an APB read, an ingress beat and
       ``m_axis_tready`` are applied.
     - The read returns WINDOW's reset value. Both bridges return to
       ACTIVE and the peer sets PEER_INIT. Loss only as allowed.
   * - ``credit_only_flit_lost``
     - Class 5 with RX_ALLOC and CREDIT_LIMIT 3, classes 0 to 3 loaded
       from A, B loaded back. Six times, the B flit that carries a changed
       class 5 total is corrupted.
     - Class 5 keeps delivering within 400 cycles of each loss.
   * - ``nak_lost_wrap``
     - REPLAY_TIMER 300. A flit numbered 1018 to 1023 is corrupted and
       B's NAK is dropped.
     - A's TIMER_REPLAY counter is not zero. No lossless loss.
   * - ``retrain_mid_replay``
     - A corrupted flit starts a replay, then a software retrain (first
       time) and a link loss (second time) hit the replay.
     - No lossless loss.
   * - ``be_flood_min``
     - Best-effort flood on classes 6 and 7 with XOFF at B on 0, 6 and 7,
       then class 0 released, then class 0's MIN raised to 1,024.
     - Class 0 delivers during the flood and after the raise. No credited
       beat is held off.
   * - ``credit_beyond_alloc``
     - Class 0 held by XOFF at B until A's far-end credit is spent, then
       five B flits carry a class 0 total 2,000 beyond the ledger.
     - A's HDR_ERR equals the model's, and A sends no class 0 cell
       beyond its credit.
   * - ``window_full``
     - Every normal flit from B dropped for 1,000 cycles, then WINDOW
       written with 200, 97, 0 and 20 and the drop repeated.
     - A reaches 96 unacked flits. WINDOW reads 96, 96, 1 and 20. With
       WINDOW 20 the unacked count stays within the window and headroom.
   * - ``xoff_mid_cell``
     - Class 0 with RX_ALLOC and CREDIT_LIMIT 4, held by XOFF at B.
     - Other classes deliver at least 1,000 beats in 3,000 cycles while
       class 0 is out of credit with a partly sent cell.
   * - ``xoff_beats``
     - XOFF toggled at random every 10 to 40 cycles, 200 times on every
       class at B and on classes 0 to 3 at A, with TREADY at 50% at B and
       60% at A.
     - The XOFF beat bound.
   * - ``xoff_one_class``
     - Lossless class 2 alone both ways, then best-effort class 7 alone,
       with TREADY at 90% on both sides and 40 XOFF episodes of 1 to 81
       cycles on the loaded class, two at B for each one at A.
     - The XOFF beat bound and the scoreboard. Prints the most beats that
       followed a sampled XOFF and the longest run of the class's beats on
       consecutive cycles.
   * - ``init_overlap``
     - Software re-init of A, then of B 36 cycles later.
     - Both return to ACTIVE. Loss only as allowed.
   * - ``init_xoff_hang``
     - A long class 2 packet held mid-packet at B's egress by XOFF, then A
       reset.
     - Both return to ACTIVE, classes 0 and 1 deliver while class 2 is
       held, and the held packet is closed by an abort beat once XOFF
       falls.
   * - ``retrain_one_way``
     - Traffic only from B to A, five software retrains of A with
       RETRAIN_LIMIT 4.
     - A stays ACTIVE and IRQ_STATUS.FAILED stays clear.
   * - ``dup_class_mismatch``
     - Three link losses of 100 cycles under load with packets of 1 to 3
       cells, so acks are lost and A replays flits that B has accepted.
     - At most 2 NAKs from B per loss, DUP above zero, goodput over the
       4,000 cycles after each loss at least 92%.
   * - ``oversize``
     - BE_MAX 4 at A and 1 at B, best-effort packets of up to 10 cells
       both ways with light lossless traffic.
     - Each long packet arrives as its first BE_MAX cells with TLAST on
       the last of them. OVERSIZE equals the scoreboard's count, BE_DROP
       is zero, receive counters equal the model's.
   * - ``credit_err``
     - Link down, CREDIT_CAP[0] of A set to 0, then class 0 sent at full
       rate without credit until the ingress holds. Then link up, the cap
       restored and traffic both ways.
     - A stores class 0 cells until a further cell would take the
       committed total past 2,048 (the other classes keep the larger of
       their outstanding credits and MIN), then holds the beat. CREDIT_ERR
       equals the uncredited beats taken, IRQ_STATUS.CREDIT_ERR is set,
       every cell is delivered.
   * - ``lost_cells``
     - WINDOW 24 at A and 8 at B, A loaded with packets of up to 24 cells.
       Every normal flit from B is dropped for 300 cycles, then A is
       re-inited by software.
     - LOST_CELLS of each bridge equals the cells of its unacked flits
       and the rest of each packet whose start was sent. B sends abort
       beats, IRQ_STATUS.LOST is set, every class restarts at a packet
       boundary and whole queued packets are delivered.
   * - ``failed``
     - A with RETRAIN_LIMIT 2, REPLAY_TIMER 100, REPLAY_THRESH 1 and
       WINDOW 8, every normal flit from B dropped. After a re-init,
       RETRAIN_TIMEOUT 300 and a software retrain with 700 cycles of
       training. IRQ_ENABLE.FAILED set.
     - STATUS reads FAILED each time, RETRAIN reads 2 at the first (the
       request for a third retrain fails the link without a retrain),
       ``irq`` is high, a write of one clears IRQ_STATUS.FAILED and
       ``irq``, FAILED holds for 300 cycles, and a software re-init brings
       both bridges back to ACTIVE with traffic. LOST_CELLS as in
       ``lost_cells``.
   * - ``regs``
     - Every register on both bridges with the link down, then link up,
       a link loss, a counter cleared six times under load, and two
       resets of A with an access in the first cycle after each.
     - Reset values, read-back, clamps, truncation, the RX_ALLOC refusal,
       writes to read-only registers, PSLVERR and zero data on ten
       unmapped or misaligned addresses, LINK_DOWN with ``irq`` and its
       clear, FLIT_SENT after a clear within one of the flits seen, a
       first-cycle read of reset WINDOW and a first-cycle write of
       BE_MAX that holds.
   * - ``random_init``
     - Both bridges run 50 cycles from their start state without reset,
       then are reset and brought up with traffic.
     - Every register at its reset value, traffic and counters as in
       ``smoke``.
   * - ``model_m1_link_drop``
     - Six bring-ups with nothing queued. One side's passive INIT_ACKs are
       dropped, so that side goes ACTIVE while the other stays in INIT
       until the active answer arrives. ``phy_link_up`` falls for 3 to 8
       cycles 0, 5 or 10 cycles after that answer is sent, so the answer is
       lost. Both sides take each role.
     - Both sides ACTIVE within 256 cycles (eight INIT periods) of link-up.
       TAGS at each end holds the other end's own tag as PEER with
       PEER_VALID set. Traffic both ways afterwards, every lossless cell
       delivered once, HDR_ERR equal to the model's.
   * - ``model_m2_reset_reuse``
     - Six bring-ups with A loaded and B idle. A is reset 0 to 40 cycles
       after it enters ACTIVE, with B held in INIT (A's INIT_ACKs dropped)
       or ACTIVE. In the last two, A is re-inited by software 8 cycles
       after its first INIT.
     - A's first INIT after the reset carries a tag above every echo that
       reached A since the reset, and the re-init adds one to it. Both
       sides ACTIVE, TAGS as in ``model_m1_link_drop``, LOST_CELLS of both
       equal the model's, no lossless loss beyond the reset and flush rules.
   * - ``model_m3_dup_ack``
     - REFRESH 65535 on both sides, REPLAY_TIMER 300 on A, B idle. Three
       times, A sends two short packets and every normal flit from B is
       corrupted until A's replay timer fires.
     - A's flits are acked within REPLAY_TIMER + COAL_BOUND + one round
       trip (40 cycles) + 12 cycles + 4 cycles per replayed flit of the
       last corrupted flit, with duplicates at B. RETRAIN is zero and both
       sides stay ACTIVE.
   * - ``model_m4_late_ack``
     - A loaded, B lightly loaded with COAL_BOUND 4, A with REPLAY_THRESH
       255 and REPLAY_TIMER 32, 48, 80 and 128 in turn. In each phase,
       every normal flit from B is dropped eight times for 40 to 160 cycles
       and then let through.
     - The bound checkers stay silent, among them ``a_read_held`` on every
       read of the transmit store. Every lossless cell is delivered once,
       counters as in ``smoke``.
   * - ``rewinds_retrain``
     - A with REPLAY_TIMER 80 and REPLAY_THRESH 2 sends class 2 cells, and
       every normal flit from B is dropped. Training takes 10 cycles.
     - STATUS.REWINDS of A reads 0 after the first retrain. The second
       retrain comes after exactly REPLAY_THRESH + 1 further rewinds in
       REWIND, and no earlier than that many REPLAY_TIMER periods after
       link-up.
   * - ``credit_first_edge``
     - Link down. A one-cell class 1 packet is offered at A from the first
       edge after a reset, and it transfers before the first class 1
       credit is sampled.
     - CREDIT_ERR equals the beats the die monitor saw taken without an
       outstanding credit (one), IRQ_STATUS.CREDIT_ERR is set, and every
       lossless class holds exactly CREDIT_CAP (64) credits 600 cycles
       later.
   * - ``link_down_irq``
     - IRQ_ENABLE 0x1F on an idle link. Software retrains by A, by B and
       by both in one cycle, with training of 1, 10 and 40 cycles. Then
       both bridges restarted with a 40-cycle channel, and the link dropped
       for 30 cycles while both are in INIT.
     - After a retrain, IRQ_STATUS.LINK_DOWN is set only at a bridge that
       did not request it. After the fall in INIT it is set at both.
   * - ``init_in_active``
     - Both directions at 60% load. Forty software re-inits of A, each
       after one-way delays of 15 to 17 cycles are drawn for each
       direction.
     - ``a_ctrl_init_only_in_init`` holds, A sends no INIT after a flit
       that only ACTIVE sends, and both bridges return to ACTIVE with
       matching TAGS after each re-init.
   * - ``flush_ack_range``
     - A 13-cycle channel, both directions at 60% load. A is reset for
       100 cycles, so that B's flush of 96 unacked flits still runs when
       the handshake completes.
     - STATUS of B reads FLUSH and ACTIVE together at least once. From
       the NAK for the flit that the reset cut short onwards, B's HDR_ERR
       and NAK_SENT do not change and A's REWIND stays 0. HDR_ERR equals
       the model's.
   * - ``reinit_in_flush``
     - A's window filled by dropping B's normal flits, then a software
       re-init of A. Later the same with a software re-init of B, so that
       A flushes on B's INIT. Each time CTRL.REINIT of A is written again
       once STATUS.FLUSH of A reads 1.
     - STATUS.FLUSH still reads 1 after the second write, TAGS.OWN of A
       grows by exactly one, and the INITs carry the tags the model
       expects.
   * - ``coal_due``
     - B idle but for control flits. One cell in each of classes 0 to 3
       is held at B by XOFF, then the four classes are released within
       six cycles. COAL_BOUND of B is 39, 48 and 64 in turn.
     - Each new released total leaves in a flit of B within COAL_BOUND +
       12 cycles of the egress beat of its cell.
   * - ``fall_fields``
     - RETRAIN_LIMIT 255 and COAL_BOUND 32 on both bridges. Under full
       load both ways, ``phy_link_up`` falls for 1, 2 and 3 cycles, 4 to
       7 cycles after a first beat of A and of B, so that a fall lands
       on each beat of the next flit. Then, on a link idle but for
       control flits, one cell in each of classes 0 to 3 is held at B
       with REFRESH 40, so that every total goes out, and released
       within six cycles with REFRESH 65535. The link falls for 1 to 3
       cycles from 2 cycles before to 5 cycles after the edge at which
       B's first control flit started in a run without a fall.
     - At least one fall lands on a first beat. Entry 0 of every whole
       data or normal control flit at both transmit ports follows the
       round robin counted over the flits whose first beat was sampled
       with ``phy_link_up`` high. On the idle link, every total that B
       had released and not sent in a whole flit before the fall leaves
       within COAL_BOUND + 12 cycles of link-up. These totals are not
       timed when a flit of B was cut after its first beat, because the
       interface does not say whether such a flit carried them.
   * - ``reinit_at_init``
     - Both directions at 60% load with the 16-cycle channel. Eight
       software re-inits of A. At each, CTRL.REINIT of B is written so
       that it takes effect 0 to 7 cycles after the edge at which B
       samples the last beat of A's INIT.
     - TAGS.OWN of each bridge grows by one. B's may grow by two when B
       took the INIT in ACTIVE (IRQ_STATUS.PEER_INIT) and the write came
       after that flush had ended, and the other checks are then not
       made. TAGS of B, read 13 cycles after that beat, holds A's tag
       with PEER_VALID. Every INIT or INIT_ACK that B starts more than
       12 cycles after that beat is INIT_ACK with B's new tag and A's
       tag, except the first flit after a write that took effect before
       B used the INIT, which is formed on entry to INIT. The first
       INIT_ACK that echoes A's tag starts within 44
       cycles of it. The offsets must include a write that takes effect
       before B uses the INIT and one after, and the test names the
       offset at which the two meet.
   * - ``admission_edges``
     - A alone, with CREDIT_LIMIT 8 for class 5 and 16 for classes 6 and 7,
       and B's XOFF holding classes so that their cells stay in A's store.
       Class 0 up to a MIN of 70 and of 1,500 with the MIN of the other
       classes filling the pool, then one free cell, then MIN written
       3,000. Class 1 at its threshold for ALPHA 0 to 7 in a room of
       1,530 cells, with one free cell more and one fewer at each. Classes
       2, 3 and 4 at once with ALPHA 1, 4 and 6. Classes 2 and 3 above a
       MIN of 100, then freed through it while classes 4 (ALPHA 7) and 5
       (ALPHA 0) wait for credits. MIN of class 2 written 6 cells above
       and below its usage while its cells are freed. Best-effort packets
       one at a time until classes 6 and 7 are dropped, and after their
       cells are freed, class 7 below a MIN of 20 with 11 and 12 free
       cells, and BE_MAX 8. Class 5 beats without credit below its MIN,
       at its MIN with no free cell and one, and past its alpha threshold.
       Then the reset values under mixed load.
     - A ledger of each class's usage, kept from A's die ports and the acks
       the model sees arrive at A, and the admission rule of the interface
       specification. Every die credit must pass the rule, and at rest no
       class may be owed one. Credits held at each boundary equal the
       expected figure (MIN, MIN + 1, the alpha threshold, the sum of
       usage at 2,048, the free pool taken by a probe class with MIN 0 and
       ALPHA 7). CREDIT_ERR, BE_DROP and OVERSIZE at every rest, the beats
       without credit that wait, IRQ_STATUS.CREDIT_ERR, and the
       best-effort packets B delivers against those the rule admits.
   * - ``retrain_at_commit``
     - A idle and ACTIVE with every flit acked, REFRESH 65535 on both
       bridges. A one-cell class 0 packet enters A, and ``phy_link_up``
       falls at both ends so that it is first sampled at each edge from 2
       before the cell's ingress edge to 2 after the edge of its flit's
       first PHY beat, which a run without a fall measures first. The
       link rises 40 cycles later. Three sweeps: RETRAIN_LIMIT 255 and
       then 0 with RETRAIN_TIMEOUT 30, each trial ending in FAILED and a
       CTRL.REINIT, and RETRAIN_LIMIT 255 with link-up.
     - No ``phy_retrain_req``. Ten cycles after the fall, with the flit
       unacked at the entry, RETRAINS reads 1 at RETRAIN_LIMIT 255, and at
       RETRAIN_LIMIT 0 the bridge is FAILED with IRQ_STATUS.FAILED set and
       RETRAIN unchanged. With nothing unacked, the bridge is in RETRAIN
       with RETRAINS 0 at both limits. RETRAIN grows by one for every
       retrain. The flit was unacked at the entry when its first beat was
       sent before the fall, or when the flush finds it numbered, because
       no data flit takes a number in RETRAIN or FAILED. It was not when
       its cell entered at or after the fall, or when the flush finds it
       without a number. The link-up sweep has no flush, so there a flit
       with no beat sent counts as unacked from the edge, counted back from
       its first PHY beat, at which the flush sweeps first find it
       numbered. The flush adds 1 to LOST_CELLS when the flit was unacked
       at the entry and 0 otherwise, and sets IRQ_STATUS.LOST when it adds
       one, and B receives the cell only when it was not lost. After
       link-up B receives it once. Every sweep must hold falls of all
       three kinds. Each flush sweep must reach the fall that first finds
       the flit numbered with no beat sent, one edge after a fall that
       finds no number, and both flush sweeps must find it at the same
       distance from the first beat.

Egress cases of the receive buffer unit test
--------------------------------------------

``make unit-rxbuf`` drives ``pal_rxbuf`` alone with accepted flits and
judges every egress beat with its own model of the egress rules of the
interface specification. The cases below cover the rate of one class and
the XOFF bound.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Case
     - Stimulus
     - Checks
   * - One class at full rate
     - Flits of 15 slots of class 2 every four cycles, TREADY high, for
       2,000 cycles.
     - The class never holds more than 16 cells, and its beats stay
       within 16 cells of the cells that arrived.
   * - One class backlog at one beat per cycle
     - 100 cells of one class held by XOFF, then XOFF low with TREADY at
       100% (three classes) and 60% (three classes). No flits arrive.
     - From the first beat until the backlog is gone, every cycle with
       TREADY high carries a beat of the class.
   * - XOFF rising on every pipeline position
     - Class 5 with a backlog, XOFF low for 1 to 10 cycles and then high,
       once with TREADY high and once with TREADY low for the 12 cycles
       after the rise.
     - At most five beats follow each rise, and five follow at least
       once. Cell order and the counts of held cells.
   * - Flush with beats in flight
     - Class 3 with a backlog, a flush 0 to 9 cycles after XOFF falls,
       TREADY at 100% and 70%.
     - Abort beats and the cells that may still leave obey the flush
       rules, and a new backlog of the class then leaves at one beat per
       cycle.

Collision cases of the link control unit test
---------------------------------------------

``make unit-lnk`` also writes CTRL.REINIT of bridge A so that the write
takes effect in the cycle in which A uses an INIT or INIT_ACK from its
peer. Bridge B is held in reset, and the testbench delivers that flit to A
itself and checks that the two meet at one edge. Each case ends with the
testbench answering A's next flit as a peer in INIT would, and A must then
enter ACTIVE with the tag of the flit as its peer tag.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Case
     - Stimulus
     - Checks
   * - INIT in ACTIVE
     - INIT(672).
     - One flush, TAGS.OWN grows by one, TAGS.PEER 672 with PEER_VALID,
       IRQ_STATUS.PEER_INIT set, and A's next flit is INIT_ACK(own, 672,
       0).
   * - INIT_ACK with a new sender tag in ACTIVE
     - INIT_ACK(673, own, 0).
     - As for an INIT, with peer 673.
   * - INIT in INIT
     - INIT(240), 10 cycles after a first write of CTRL.REINIT.
     - One flush, TAGS.OWN grows by one, TAGS.PEER 240 with PEER_VALID,
       and A's next flit is INIT_ACK(own, 240, 0).
   * - INIT_ACK in INIT that echoes the tag from before the write
     - INIT_ACK(241, own, 0), 10 cycles after a first write of
       CTRL.REINIT.
     - A stays in INIT. One flush, TAGS.OWN grows by one, TAGS.PEER 241
       with PEER_VALID, and A's next flit is INIT_ACK(own, 241, 0).
   * - INIT in INIT during the flush walk
     - STATUS.FLUSH held high for 60 cycles after every flush. INIT(341).
     - The write is ignored: no flush and the same own tag. TAGS.PEER 341
       with PEER_VALID, and A's next flit, within 40 cycles, is
       INIT_ACK(own, 341, 0).
   * - INIT in ACTIVE during the flush walk
     - As above, with A taken to ACTIVE while STATUS.FLUSH is high.
       INIT(343).
     - The write is ignored and the INIT is handled as in ACTIVE: one
       flush, TAGS.OWN grows by one, TAGS.PEER 343 with PEER_VALID,
       IRQ_STATUS.PEER_INIT set, and A's next flit is INIT_ACK(own, 343,
       0).
   * - INIT in FAILED
     - A in FAILED after a retrain request with RETRAIN_LIMIT 0. INIT(344).
     - FAILED ignores the INIT: one flush, TAGS.OWN grows by one,
       PEER_VALID is 0, and A's next flit is INIT(own).

Retrain entry cases of the link control unit test
-------------------------------------------------

``make unit-lnk`` also starts retrains of bridge A in the cycle in which
the packer commits a data flit, with nothing else unacked. The testbench
drives ``pk_commit_valid`` high for that cycle and raises ``rp_unacked``
from the next one, as the replay controller does, and checks that the
start fell in the commit cycle. Each start runs at RETRAIN_LIMIT 255 and
at 0, and STATUS, IRQ_STATUS and the RETRAIN counter are read 10 cycles
after the commit. Within the limit, STATUS.RETRAINS must still read 1
after link-up and return to 0 on ack progress. After FAILED, a write of
CTRL.REINIT must bring both bridges back to one session.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Case
     - Stimulus
     - Checks
   * - Link fall, RETRAIN_LIMIT 255
     - ``phy_link_up`` falls at both ends in the commit cycle and rises
       about 50 cycles later.
     - STATE RETRAIN, RETRAINS 1, IRQ_STATUS.FAILED clear, the RETRAIN
       counter one higher, and ``phy_retrain_req`` never raised.
   * - Link fall, RETRAIN_LIMIT 0
     - As above.
     - STATE FAILED, RETRAINS 0, IRQ_STATUS.FAILED set, the RETRAIN
       counter unchanged, and ``phy_retrain_req`` never raised.
   * - CTRL.RETRAIN, RETRAIN_LIMIT 255
     - The write takes effect in the commit cycle. ``pk_tx_idle`` is low
       for four cycles from the commit.
     - STATE RETRAIN, RETRAINS 1, IRQ_STATUS.FAILED clear, the RETRAIN
       counter one higher, and ``phy_retrain_req`` raised.
   * - CTRL.RETRAIN, RETRAIN_LIMIT 0
     - As above.
     - STATE FAILED, RETRAINS 0, IRQ_STATUS.FAILED set, the RETRAIN
       counter unchanged, and ``phy_retrain_req`` never raised.
   * - Replay request, RETRAIN_LIMIT 255
     - ``rp_retrain_req`` rises in the commit cycle and falls 10 cycles
       later. ``pk_tx_idle`` as above.
     - As for CTRL.RETRAIN at 255.
   * - Replay request, RETRAIN_LIMIT 0
     - As above.
     - As for CTRL.RETRAIN at 0.

A requested retrain waits two cycles with ``lk_tx_en`` low before it
enters RETRAIN, so the flit committed with the request already shows in
``rp_unacked`` at the entry. Only the link fall enters at the edge that
ends the commit cycle. On the RTL before link control counted the commit
(with ``pk_commit_valid`` added as an unused port), the two link-fall
cases fail on seeds 1 to 3 with this testbench, and the four requested
cases pass.

Cover points
------------

``cg_events`` has one bin per cover point, named as in the table. The
monitors and the channel sample the points they can see at the ports, and
a test samples the points that mark a state of its own scenario (for
example ``CP_BE_FLOOD_AT_MIN``). Each test prints the points reached at
the end, and fails when it does not reach the points listed for it.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Cover point
     - Reached when
     - Required by
   * - ``CP_CRC_ERR``, ``CP_SEQ_AHEAD``, ``CP_REWIND``
     - A receiver sees a CRC failure, an ahead flit, and a sender rewinds.
     - ``errors``
   * - ``CP_HDR_TYPE``, ``CP_HDR_ACK``, ``CP_HDR_CREDIT``,
       ``CP_HDR_CLASS``, ``CP_HDR_EOP``
     - The model rejects a flit at each header check.
     - ``random`` (``CP_HDR_CREDIT`` also ``credit_beyond_alloc``)
   * - ``CP_SEQ_WRAP``, ``CP_NAK_LOST``, ``CP_TIMER_REPLAY``
     - Flit 1023 is sent, a NAK is dropped, TIMER_REPLAY counts.
     - ``nak_lost_wrap``
   * - ``CP_RETRAIN``, ``CP_RETRAIN_IN_REPLAY``
     - The PHY starts training, while the sender is replaying.
     - ``retrain``, ``retrain_mid_replay``, ``retrain_one_way``
   * - ``CP_PEER_FLUSH``, ``CP_RESET_FIRST_CYCLE``, ``CP_ABORT_BEAT``
     - An ACTIVE bridge takes an INIT, ports are used at the first cycle
       after a reset, an abort beat leaves.
     - ``reset_a``, ``reset_b``, ``init_overlap``, ``init_xoff_hang``
   * - ``CP_CREDIT_ONLY_LOST``, ``CP_CREDIT_STARVED``
     - The only flit carrying a class's new total is corrupted, and the
       class has spent its far-end credit.
     - ``credit_only_flit_lost``, ``credit_beyond_alloc``
   * - ``CP_BE_FLOOD_AT_MIN``, ``CP_MIN_RAISED``
     - A best-effort flood with class 0 held, MIN raised during it.
     - ``be_flood_min``
   * - ``CP_WINDOW_FULL``, ``CP_WINDOW_CLAMP``
     - 96 flits unacked, a clamped register write.
     - ``window_full``
   * - ``CP_XOFF_MID_CELL``, ``CP_XOFF_BACKPRESSURE``
     - A class holds a partly sent cell with no far-end credit, a beat of
       a class waits under TREADY low with its XOFF high.
     - ``xoff_mid_cell``, ``xoff_beats``
   * - ``CP_XOFF_BOUND_REACHED``, ``CP_CLASS_STREAK``
     - Exactly ``PAL_XOFF_BEATS`` beats follow a sampled XOFF, and one
       class leaves 16 beats or more on consecutive cycles at one egress.
     - ``xoff_one_class``
   * - ``CP_INIT_OVERLAP``, ``CP_ONE_WAY_RETRAINS``
     - Two re-inits 36 cycles apart, five retrains with one-way traffic.
     - ``init_overlap``, ``retrain_one_way``
   * - ``CP_LINK_LOSS``, ``CP_DUP``, ``CP_DUP_OTHER_CLASS``
     - A link loss without request, a duplicate dropped, a duplicate of
       another class than the partly received cell.
     - ``dup_class_mismatch``
   * - ``CP_OVERSIZE``
     - A best-effort packet is cut at BE_MAX.
     - ``oversize``
   * - ``CP_CREDIT_ERR``, ``CP_CREDIT_ERR_HELD``
     - An uncredited beat is taken, one is held for 100 cycles.
     - ``credit_err``
   * - ``CP_LOST_CELLS``, ``CP_LOST_OPEN_PACKET``
     - LOST_CELLS counts, a flush cuts a packet whose start was sent.
     - ``lost_cells``
   * - ``CP_FAILED_COUNT``, ``CP_FAILED_TIMEOUT``, ``CP_FAILED_IRQ``,
       ``CP_FAILED_REINIT``
     - FAILED by retrain count and by time-out, its interrupt, the
       re-init that leaves it.
     - ``failed``
   * - ``CP_REG_FIRST_WRITE``, ``CP_COUNTER_CLEAR_BUSY``
     - A write in the first cycle after reset, a counter cleared while it
       counts.
     - ``regs``
   * - ``CP_RANDOM_INIT``
     - The bridges ran before their first reset.
     - ``random_init``
   * - ``CP_BRINGUP_LINK_DROP``
     - The link falls with one side ACTIVE and the other in INIT.
     - ``model_m1_link_drop``
   * - ``CP_RESET_PEER_INIT``, ``CP_HOLD_ECHO``,
       ``CP_REINIT_AFTER_RESET``
     - A is reset with B in INIT, A's first INIT after a reset carries a
       tag above 1, A is re-inited right after its first INIT.
     - ``model_m2_reset_reuse``
   * - ``CP_DUP_ACK``
     - A lost ack comes back after duplicates, with REFRESH at 65535.
     - ``model_m3_dup_ack``
   * - ``CP_ACK_IN_REPLAY``, ``CP_ACK_PASSES_REPLAY``
     - An ack advances while the sender replays, and moves past the
       replay pointer.
     - ``model_m4_late_ack``
   * - ``CP_BE_DROP``, ``CP_REWIND_AT_WRAP``, ``CP_HDR_ALLOC``
     - BE_DROP counts, a rewind whose replay crosses sequence 1023, the
       model rejects a flit at the receive allocation check.
     - Reported only.

Status
------

On the RTL in this tree, ``make test`` ran the unit tests of the bridge and
the flit link and the 44 top-level tests of the bridge, with ``random`` on
seeds 1 to 8 (``SEEDS_random`` in the Makefile) and every other test on
seed 1. Every bridge run passed. The figures below come from the runs of
``make top-NAME`` with the target named.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Goodput at B's egress
     - 92%
     - 93.70%
     - ``top-goodput``
   * - Goodput at B's egress, lossless class 3 alone
     - 92%
     - 93.75%
     - ``top-goodput_one_class``
   * - Goodput at B's egress, best-effort class 6 alone
     - 92%
     - 93.75%
     - ``top-goodput_one_class_be``
   * - Worst ingress to PHY latency
     - 12 cycles
     - 10 cycles
     - ``top-latency``
   * - Worst PHY to egress latency
     - 14 cycles
     - 9 cycles
     - ``top-latency``
   * - Goodput at 1 flit error in 100, of the error-free figure
     - 75%
     - 83.3%
     - ``top-errors``
   * - First replayed flit after link-up, worst of the 60 retrains (A, B)
     - 8 cycles
     - 8, 8 cycles (at 1 cycle of training)
     - ``top-retrain``

The tests ``rewinds_retrain``, ``credit_first_edge``,
``link_down_irq``, ``init_in_active``, ``flush_ack_range``,
``reinit_in_flush``, ``coal_due``, ``fall_fields`` and ``reinit_at_init``
each fail on the RTL before the fix of the fault they cover, and pass on
the RTL in this tree. ``fall_fields`` failed in 36 rotation checks and 8
of its 43 timed totals before the credit fields were taken at the PHY's
acceptance of the first beat, and ``reinit_at_init`` failed at the offset
at which the re-init meets the INIT before the peer tag was recorded
there. ``coal_due``
checks the tighter bound of COAL_BOUND + 12 cycles for every total and
passes with one cycle to spare at COAL_BOUND 48.

The latency test waits a random 200 to 349 cycles before each of its
sixteen cells, so its worst case depends on the seed and the stimulus.

``retrain_at_commit`` passes on seeds 1 to 3 in the simulator (``make
top-retrain_at_commit SEEDS="1 2 3"``) and in the coverage build (``make
coverage-retrain_at_commit SEEDS="1 2 3"``). The flit's first PHY beat
comes 10 cycles after the ingress edge. In both flush sweeps the flush
first finds the flit numbered when the fall is first sampled 5 edges
after the ingress edge, 5 edges before the first beat, and from there on
the entry counts it in all three sweeps. Of the 45 trials of a seed, 24
have the flit unacked at the entry. On the RTL before link control
counted a flit committed in the cycle of the entry, the test fails on
each of the three seeds at that fall and nowhere else, once in each
sweep:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Sweep
     - Values at the fall 5 edges after the ingress edge
   * - RETRAIN_LIMIT 255, RETRAIN_TIMEOUT 30
     - STATUS.STATE 3, RETRAINS 0 (expected 1), LOST_CELLS +1
   * - RETRAIN_LIMIT 0, RETRAIN_TIMEOUT 30
     - STATUS.STATE 3 (expected 4), RETRAINS 0, IRQ_STATUS.FAILED 0,
       RETRAIN +1, LOST_CELLS +1
   * - RETRAIN_LIMIT 255, link-up
     - STATUS.STATE 3, RETRAINS 0 (expected 1)

Every top-level test ran in Verilator in ``make coverage``
(``doc/coverage.rst``). ``make gls-reset`` and ``make gls-test``
(``smoke``) ran on the synthesized netlist, as the synthesis guide says.

Limits of the testbench
-----------------------

The model sees the link only at the ports, so some checks carry a margin
or are not made:

* The receive allocation check (step 6) assumes that up to
  ``PAL_XOFF_BEATS`` (5) cells of a class may have been read from the
  receive store without leaving the egress port, as the interface
  specification allows. It rejects a flit only when it overflows the allocation
  with that margin. Normal traffic never reaches the check, and no test
  programs CREDIT_LIMIT above the peer's RX_ALLOC to reach it.
* The model enters FAILED on a retrain entry past RETRAIN_LIMIT that it
  sees as a rise of ``phy_retrain_req`` or a fall of ``phy_link_up``, or
  when a retrain outlasts RETRAIN_TIMEOUT. When the bridge fails the link
  without a visible entry, the model accepts FAILED only if it counted
  exactly RETRAIN_LIMIT retrains without ack progress.
* After a flush or reset the receiver model's comparison of egress cells
  is suspended for 300 cycles, because cells already in the egress
  pipeline may still leave. The scoreboard keeps checking them.
* A released total may run up to 8 cells ahead of the cells delivered.
* After a software re-init the model learns the new session tag from the
  next INIT flit instead of predicting it.
* At a flush the scoreboard lets a packet be lost only when one of its
  cells was put on the link before the flush, or when it is among the
  next 16 cells of its class, which the packer may have taken without
  sending. A bridge reset lets every packet that entered that bridge be
  lost.
* LOST_CELLS is predicted exactly only where no flit can be in the packer
  at the flush (``lost_cells``, and A at the first flush in ``failed``),
  because flits taken but not yet sent are not seen at the ports. After
  the retrain time-out in ``failed`` the check allows up to 19 cells above
  the prediction: two committed but unsent flits of four new cells, the
  partly sent cell, and the rest of two packets of up to six cells that
  those flits started, which the flush drops too.
* Counters are compared with the model in ``smoke``, ``goodput``,
  ``errors``, ``credit_beyond_alloc``, ``oversize``, ``credit_err``,
  ``lost_cells`` (HDR_ERR only), ``random_init`` and ``admission_edges``.
* The admission ledger of ``admission_edges`` applies a free when the model
  sees its ack arrive, before the bridge does, and counts a beat without
  credit only once CREDIT_ERR shows it admitted. A die credit therefore
  passes when the rule grants it on a pool that is at least as large as
  the bridge's. It also passes under any setting that a register write
  replaced in the 6 cycles before, and without the reservation of a
  best-effort packet whose first beat arrived in the 8 cycles before,
  because the bridge takes both later. Only the checks at rest are exact.
  Best-effort grants and beats without credit are predicted exactly only
  because the test offers them one at a time at rest, with every other
  class capped. The rule that a class takes no grant in the two cycles of
  its MIN change is not checked at the top level.
* ``a_read_held`` and the other bound checkers report through the
  simulator's error count, not the testbench's, so a test that trips one
  still prints its PASS line but exits with an error and counts as failed
  in ``make test``.
* The model sees an ack at the receive port a few cycles before the
  bridge applies it, so ``CP_ACK_PASSES_REPLAY`` marks an ack that passes
  the last replayed flit seen at the port, not the bridge's own replay
  pointer. For the same reason ``retrain`` accepts, as the first flit
  after link-up, a replayed flit up to 128 numbers behind the model's
  oldest unacked flit, which the packer took before the ack reached the
  bridge. Only a flit ahead of that oldest fails the check.
* The receiver model takes a beat in the cycle the channel drives it, so
  a flit whose first beat meets a fall of ``phy_link_up`` that the test
  forces counts as cut in the model, while the bridge ignores the beat
  because it samples the link low. CRC_ERR, DUP and SEQ_ERR are therefore
  not compared in ``model_m1_link_drop``.
* ``model_m2_reset_reuse`` keeps B idle, because B's LOST_CELLS can be
  predicted exactly only when no flit of B's can be in its packer at the
  flush.
* The die credit check compares the credits the die holds with CREDIT_CAP
  at its reset value, or a higher value once a configuration writes one,
  because a lowered cap leaves the credits already issued outstanding.
* WINDOW and RX_ALLOC are not copied into the model when they are written.
  ``window_full`` sets the model's window once the flits sent under the
  old one are acked.
* Under Verilator the packet draws are less varied than in the simulator.
  In a stand-alone check of 300 draws of a length from 1 to 8 with the same
  constraints, Verilator returned 8 in 150 of them, with z3 and with Yices
  alike.
* The crosses of ``cg_packets`` and ``cg_errors`` are reported and not
  required by any test.
* Line and branch coverage is collected outside this testbench.
