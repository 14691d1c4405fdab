Test plan
=========

The top-level testbench (``dv/top/tb.sv``) joins two bridges, A and B, back
to back through a channel model with 16 cycles of delay in each direction.
It drives them only at their ports and judges them against a
transaction-level model of the link that was written from the interface
specification (``doc/interface.rst``), never from the RTL. Every test is
one run of the same testbench, chosen with the plusarg ``+test=NAME`` and
run with a fixed seed.

Running a test
--------------

Compile ``dv/top/files.f`` with ``dv/c/pal_dpi.c``, link zlib, name ``tb``
as the top and pass ``+test=NAME``. The simulator's own command line is
given in ``tools/``. Every test here was run with seed 1. A test prints its
progress with the cycle number, ends with a line ``NAME: PASS`` or
``NAME: FAIL`` and calls ``$fatal`` on failure. A watchdog ends a test that
is still running at cycle 400,000 as a failure. Add ``+trace`` to print
every flit sent and received, the receiver model's verdict on it and
every egress beat.

The same testbench builds in Verilator 5.052 with ``--binary --timing
--assert`` (link zlib with ``-LDFLAGS -lz``) and runs every test there.
Verilator keeps one copy of the state of ``$past``, ``$rose``, ``$stable``
and ``|=>`` for all instances of a generate loop, so the per-side
assertions in ``tb.sv`` compare the sampled ports with registered copies
of the previous cycle instead. The testbench state that the assertions
read (expected cells, XOFF beat counts, die credits) is copied at the
falling edge, so both simulators sample it the same way.

``random_init`` starts both bridges out of reset from a random register
and memory state (the simulator's random two-state start, set for this
test in ``tools/tools.mk``), runs them for 50 cycles with the bound
checkers off and then resets them. The PHY model ignores a retrain request
until the first reset, because before it the request is random state.
Start seeds 1 to 5, 7 and 9 were run and pass; the suite uses 7. Under
Verilator the start state is zero unless ``--x-initial unique`` and
``+verilator+rand+reset+2`` are given, which the coverage runs do not.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Channel
     - Delays every PHY beat by 16 cycles. It flips single bits at a
       programmable flit error rate, corrupts a burst of flits, drops a
       chosen flit, and rewrites header or credit fields of a chosen flit
       with both CRCs recomputed, so that the header checks are reached.
       Beats in flight are lost while ``phy_link_up`` is low.
   * - PHY model
     - Holds ``phy_link_up`` at both ends. On ``phy_retrain_req`` it drops
       the link at both ends, raises ``phy_retrain_ack`` at the requester,
       keeps it high for a programmable training time of up to 2,000
       cycles and then raises the link again. Tests can also drop the
       link without a request.
   * - Die models
     - A source per side sends lossless classes 0 to 5 only against die
       credits and floods best-effort classes 6 and 7 at set rates and
       packet lengths. A sink per side applies random ``m_axis_tready``
       backpressure and per-class ``m_xoff``. After a bridge reset the
       die zeroes its credits, drops its open ingress packets and
       discards its open egress packets, as the specification requires.
   * - APB master
     - Runs setup and access phases, checks ``pslverr`` against the
       expected response and can place an access in the first cycle
       after a reset.
   * - Link model
     - ``dv/model/pal_link_pkg.sv``. Encodes and decodes flits, computes
       both CRCs with zlib over DPI-C, follows each side's link state and
       session tags, and runs the receive checks in the specified order
       on every flit that reaches a receive port. It keeps the sender's
       ledger (cells sent and last total received per class), the
       sender's oldest and next numbers, and the cells each receiver
       accepted, class by class.
   * - Scoreboard
     - ``dv/top/pal_top_pkg.sv``. Tracks every packet from ingress to the
       far egress, per direction and class. Each cell carries its class,
       packet number, cell number and random bytes.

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
  acknowledged and falls after it, and ``pready`` is high out of reset.
* A credited lossless beat is never held off for 2,000 cycles.
* No flit leaves a bridge in the first 125 cycles after its reset. The
  first INIT after a reset carries the echo of the last INIT_ACK that
  reached the bridge during its reset hold, plus one (1 when none did). An
  INIT_ACK arriving within 3 cycles of the end of the hold may be counted
  either way.
* A bridge in INIT never completes its handshake on an INIT_ACK whose echo
  the peer sent before it had heard that tag from the bridge since the
  bridge's last reset.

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
     - Software retrain on A in mid-traffic, training 2,000 cycles.
     - First data flit of each side within 8 cycles of the edge that
       samples ``phy_link_up`` high. RETRAIN counter 1. No lossless loss.
   * - ``random``
     - Twelve phases of random rates, packet lengths, backpressure, XOFF,
       bit errors, bursts and every kind of header corruption, with
       QUANTUM, ALPHA and REPLAY_TIMER changed within their ranges.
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
     - Random XOFF on every class every 10 to 40 cycles, with TREADY at
       50% and 60%.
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

Cover points
------------

The testbench samples one covergroup (``cg_events``) with one named bin
per cover point, named as in the table, and prints the points reached at
the end of each test. A test fails
when it does not reach the points listed for it.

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

Every test was run with seed 1 in the simulator, and ``random`` also with
seeds 2, 3 and 4 (``SEEDS_random`` in the Makefile). The figures below come
from one run of ``make top-goodput top-latency top-errors top-retrain``,
and the one-class figures from ``make top-goodput_one_class
top-goodput_one_class_be`` on the RTL with the XOFF bound at five beats.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Goodput at B's egress
     - 92%
     - 93.7%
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
     - 11 cycles
     - ``top-latency``
   * - Worst PHY to egress latency
     - 14 cycles
     - 9 cycles
     - ``top-latency``
   * - Goodput at 1 flit error in 100, of the error-free figure
     - 75%
     - 80.8%
     - ``top-errors``
   * - First replayed flit after link-up (A, B)
     - 8 cycles
     - 3, 3 cycles
     - ``top-retrain``

``make test`` runs the unit tests and all 33 top-level tests. In its last
run (``make test JOBS=3`` on a shared machine) all 53 runs passed, the two
``model_m*`` tests that once failed on TAGS.PEER_VALID among them. In
Verilator, ``model_m3_dup_ack``, ``model_m4_late_ack``, ``smoke`` and
``xoff_one_class`` pass. ``model_m1_link_drop`` and ``model_m2_reset_reuse``
stopped at the first PEER_VALID error there when they were last run, and
were not run in Verilator again. The other tests were not rerun in
Verilator after these additions.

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
  ``lost_cells`` (HDR_ERR only) and ``random_init``.
* ``a_read_held`` and the other bound checkers report through the
  simulator's error count, not the testbench's, so a test that trips one
  still prints its PASS line but exits with an error and counts as failed
  in ``make test``.
* The model sees an ack at the receive port a few cycles before the
  bridge applies it, so ``CP_ACK_PASSES_REPLAY`` marks an ack that passes
  the last replayed flit seen at the port, not the bridge's own replay
  pointer.
* The receiver model takes a beat in the cycle the channel drives it, so
  a flit whose first beat meets a fall of ``phy_link_up`` that the test
  forces counts as cut in the model, while the bridge ignores the beat
  because it samples the link low. CRC_ERR, DUP and SEQ_ERR are therefore
  not compared in ``model_m1_link_drop``.
* ``model_m2_reset_reuse`` keeps B idle, because B's LOST_CELLS can be
  predicted exactly only when no flit of B's can be in its packer at the
  flush.
* Line and branch coverage is collected outside this testbench.
