Flit link test plan
===================

The flit link's top-level testbench joins two copies of ``pal_flink``, A
and B, back to back through a PHY and channel model with 48 cycles of
delay in each direction, and loads both directions. It drives the blocks
only at their ports and judges them against a transaction-level reference
model of the link that was written from the flit link's interface
specification (``doc/flink/interface.rst``), never from the RTL. Every
test is one run of the same testbench, chosen with the plusarg
``+test=NAME`` and run on fixed seeds.

Running a test
--------------

``make fltop-NAME`` runs one test on its seeds with the output on the
terminal, and ``make flink-test`` runs every flit link unit and top-level
test. The tests are listed in ``FL_TOP_TESTS`` in ``flink.mk``, and a test
that runs on more than one seed has its seeds in ``FL_SEEDS_<name>``. The
simulator's command line is in ``tools/``.

A test prints its progress with the cycle number, every figure it
measures, the counters of both blocks and the cover points it reached, and
ends with ``PASS`` or ``FAIL``. A failing check prints the cycle, the side
and what the model expected. A watchdog fails a test still running at
cycle 200,000. Add ``+trace`` to print every flit that the model sees sent
or passed, its state changes and its duplicates.

The testbench also builds in Verilator 5.052 (``--binary --timing
--assert``, with zlib linked), which is the simulator for line and branch
coverage. ``make flink-coverage`` runs every unit and top-level test there
on the seeds above, and fails below 90% of the lines or the branches of
``rtl/flink/`` or when a cover point below was never hit. The coverage
guide describes it.

Testbench
---------

The testbench is class-based. Its sources are in ``dv/flink/env`` (the
environment), ``dv/flink/tests`` (one class per test) and ``dv/flink/top``
(the top module and the file list). It reuses the flit link's reference
functions in ``dv/flink/model/pal_fl_ref_pkg.sv``: the GF(2^8) arithmetic,
the Reed-Solomon encoder and decoder, header packing and zlib's ``crc32``
over DPI-C.

All sampling happens in one loop at each rising edge, in a fixed order:
the upper-layer monitors, the PHY and channel, the reference model, then
the drivers, which change the block inputs with nonblocking assignments.
Tests act at falling edges, between the loop's steps.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - ``pal_fl_if``
     - The ports of one block.
   * - ``fl_flit_txn``
     - One upper-layer frame: a flit payload, or a frame with TLAST on the
       wrong beat (1 to 3 or 5 to 7 beats), with random TVALID gaps before
       it and in its middle. Constraint blocks take the gap and bad-frame
       rates from the configuration.
   * - ``fl_chan_err``
     - One channel fault on a whole flit: bytes in distinct interleaves
       (correctable), a burst of chosen length and offset, two bad bytes in
       one interleave redrawn until the code gives up, an impossible header
       with the CRC and parity rewritten so that the flit passes both
       (type 4 to 7, NAK kind 3, a selective NAK of count 0, SEQ or ACK far
       out of range), a dropped flit, or a flit cut after beat 1, 2 or 3.
   * - ``fl_cfg``
     - Offered load per side, error profile and rate per direction, TVALID
       gaps, bad frames, every register setting within the
       specification's ranges and the retrain length. Tests narrow it with
       ``randomize() with`` or set it to the reset values.
   * - Upper-layer driver
     - One per side. Offers frames at the configured load as a beat
       budget, holds TVALID until TREADY, and can keep a frame across a
       reset of its block.
   * - Transmit monitor
     - Applies the specification's framing to the beats taken on
       ``s_axis`` and reports first beats, whole flits and discarded frames
       to the model.
   * - Receive monitor
     - Assembles delivered flits on ``m_axis``, which has no TREADY, and
       checks four consecutive beats, TLAST on the fourth only and bytes
       236 to 255 zero.
   * - APB agent
     - One per side. Runs the setup and access phases, and can place an
       access so that its setup cycle ends at the first edge after a reset.
   * - PHY and channel
     - Delays every beat by 48 cycles, or by a delay that a test sets
       before the first reset. Holds ``phy_link_up`` at both ends,
       raises it after the first reset, and runs the four-phase retrain
       handshake with a training time set per retrain. Drops the link
       without a request for a chosen time. Loses beats in flight while the
       link is down. Damages flits at a random rate by profile, or as
       directed by picks that match a data flit by number, the replay of a
       number, a flit carrying a NAK, or any flit.
   * - Wire checker
     - Part of the PHY model. On every flit a block transmits it checks the
       CRC field with zlib's ``crc32`` and every parity byte with the
       reference Reed-Solomon encoder, the header fields that must be zero
       for the flit's type, and that flits leave as four consecutive beats
       with ``phy_tx_flit_start`` on the first. It applies the receive
       framing to what each port samples and reports whole and cut flits.
   * - Reference model
     - ``fl_model``, described below.
   * - Scoreboard
     - Reads all 17 counters, STATUS, IRQ_STATUS, TAGS, TX_SEQ and RX_SEQ
       of both blocks through APB and compares them with the model, and
       checks that every accepted flit was delivered and acked.
   * - Coverage
     - The cover points below, and covergroups of the receive verdict by
       flit type and corrected bytes, and of the channel faults by kind and
       burst length.

Reference model
---------------

The model holds, for each block, the link state and session tags, the
register settings written to it, the sender's accepted flits, ``oldest``
and ``next``, the receiver's E, D and H and the flits it holds, the
failed-replay and retrain counts, the replay timer, the interrupt status
and the expected value of every counter.

The model also notes, for each block, the cycle c0 from which its ack has
differed from the ack of the last data or control flit that left on the
wire, as the flit boundary rule defines it. A flit that a link fall mutes
never leaves, so it does not clear c0.

It is driven by what the monitors see: first beats, whole and discarded
frames, flits at each transmit port, whole and cut flits at each receive
port, deliveries, APB writes, link edges and retrain requests. Each
observation carries its cycle, and the model replays them in cycle order
12 cycles behind the simulation. A received flit is judged at the cycle in
which the specification says it passes or fails (five cycles after its
last beat) against the model's ranges of that cycle, and a retrain request
is placed six cycles before it is seen, where the specification puts the
entry to RETRAIN. The lag lets the model look a few cycles ahead where the
specification leaves a choice to the design, such as the exact cycle in
which a flit passing as the link falls is still used.

From these the model checks:

* every new data flit carries the next accepted payload in order, and
  every replayed flit the payload of its number, never one whose ack was
  used more than five cycles before;
* every unacked flit named by a used selective NAK is replayed within
  1,200 cycles in ACTIVE;
* no first beat is taken outside ACTIVE, past the window, or numbered more
  than 128 ahead of ``oldest``;
* every ack sent lies between the last ack sent and E - 1, every selective
  NAK names numbers above the ack and below H, and every control flit
  carries ``next``;
* INIT and INIT_ACK carry the model's tags (an INIT_ACK bound before a
  flush carries the tags from before it), and a new session starts with
  INIT or INIT_ACK ahead of its first data or control flit;
* an INIT_ACK that the link state rules ask for leaves within 6 cycles of
  the cycle in which the asking flit passes, unless the block leaves INIT
  and ACTIVE first, and no INIT leaves more than 2 cycles after the model
  has recorded a peer tag;
* every delivered flit is the held flit at D and D stays below E, so each
  flit is delivered once and in order, and no flit that failed a check is
  delivered;
* the counters, the link state, the tags, the sequence registers and the
  interrupt status at the end of each test, including the flits that the
  flushes counted lost.

A flush is counted in the cycle after the edge that decided it. At that
point every accepted flit that is not acked, and a frame in progress, count
in TX_LOST, and every held flit not yet delivered counts in RX_LOST. A
delivery that started in the flush cycle is complete and not lost. The
units restart their numbers in the cycle after the flush, so a flit that
passes in the flush cycle or the next is judged against the ranges of the
old session, and a data or control flit that passes in the flush cycle is
dropped. A data or control flit that passes in the cycle that decides the
flush is used, but its ack and NAK are not, because the transmit side
would take them in the flush cycle. Such a NAK counts in neither SNAK_RCVD
nor GNAK_RCVD and starts no go-back, and the flits the ack would release
count in TX_LOST. Only a CTRL.REINIT write in ACTIVE decides a flush in a
cycle in which such a flit can pass, because the flush of a new peer
session is decided by an INIT or INIT_ACK that passes in that cycle, and
only one flit passes in a cycle. An INIT or INIT_ACK that passes in the
flush cycle is used by the link state after the flush, so after
CTRL.REINIT the block in INIT records the peer tag and owes an INIT_ACK. A
frame whose first beat is taken in the flush cycle is taken as the first
of the new session.

A data flit is transmitted from the boundary that binds it, two cycles
before its first beat, but the model sees it only when that beat leaves.
At an entry to RETRAIN it therefore also counts as unacked a data flit
whose first beat leaves up to two cycles after the entry edge, unless it
was bound before a flush. A flit that a fall mutes never leaves, so the
model places its boundary. With nothing transmitted unacked no replay
waits, and a new flit is taken as bound at the first edge after its last
upper beat, in ACTIVE and at least four cycles after the last boundary
seen on the wire, unless an INIT or INIT_ACK is owed. When that edge is
the one that samples the fall or the one before, the flit counts as
unacked at the entry, keeps its number in TX_SEQ.NEXT and leaves with
the go-back as a new flit. A control flit muted in the cycle before the
fall would hold such a flit back, and the model cannot see it, so it
assumes there was none.

An INIT or INIT_ACK that passes in the cycle of a fall of ``phy_link_up``
is ignored in INIT and ACTIVE, because the retrain wins. A CTRL.RETRAIN
write is applied after the flits that pass in its cycle, so their acks
count first, and a retrain request in a cycle that decides a flush is
dropped. A retrain drops an INIT_ACK still owed. A flit that starts up to
two cycles after its block left ACTIVE, or an INIT or INIT_ACK bound
before a link fall, was bound in time and is accepted.

The counters are exact, except in the cases below, where the model allows
a slack and gives it when it reports a mismatch:

* DUP, SNAK_RCVD and GNAK_RCVD, one for each flit that passes within a few
  cycles of a fall of ``phy_link_up`` or a retrain request, which the
  design may or may not use;
* TIMER_REWIND, one each time ack progress falls within four cycles of a
  replay timer expiry;
* REPLAYED, one for each replayed flit bound just before a flush, and one
  at each fall of ``phy_link_up`` in ACTIVE, because a flit bound in the
  cycle of the fall or the next does not leave and is counted again when
  the go-back binds it.

The model places a replay timer expiry within a few cycles, so when it
predicts FAILED from the retrain limit it lets the block send and take
flits for 8 more cycles.

Checks that are always on
-------------------------

In every test and every cycle:

* in reset and at the first edge after it, ``s_axis_tready``,
  ``m_axis_tvalid``, ``phy_tx_valid``, ``phy_retrain_req``, ``pready`` and
  ``irq`` are low, and ``m_axis_tvalid`` is low at that first edge;
* ``pready`` is high out of reset;
* ``phy_retrain_req`` falls in the cycle after ``phy_retrain_ack`` is
  sampled high, and never rises with a flit on the wire;
* every wire, framing, delivery and model check above.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``smoke``
     - Both directions at half load for 3,000 cycles, drained, counters
       and state.
   * - ``fl_random_init``
     - Both blocks run for 50 cycles from a random register and memory
       state (the simulator's random two-state start, set for this test in
       ``tools/``) with the link down and the bound checkers off, then the
       ``smoke`` test from reset. Start states 1 to 5, 7 and 9 were run and
       pass, and the suite uses 7.
   * - ``regs``
     - Every register's reset value, read-back of every field with its
       width and the WINDOW clamp (0, 129, 0x100, 0x80000001), writes to
       read-only registers ignored without an error, PSLVERR and zero data
       on unmapped and misaligned addresses, counters under correctable
       errors and their clear by a write, and the FRAMING interrupt with
       its write-one-to-clear.
   * - ``goodput``
     - Both directions loaded, no errors, goodput over 20,000 cycles.
   * - ``correctable``
     - Goodput without errors, then with random bytes corrupted in one
       flit of 10 (at most one per interleave), over 20,000 cycles each; no
       flit replayed.
   * - ``uncorrectable``
     - The same with one flit in 100 made uncorrectable in each direction,
       on seeds 1 to 8. The channel draws each flit of each direction on
       its own, with probability 1/100, and damages a drawn flit with two
       bad bytes in one interleave, redrawn until the code gives up. The
       error-free figure is the goodput of the first 20,000-cycle window
       of the same seed, after 1,000 cycles of load, and every seed must
       reach 95% of it in each direction. The test prints the number of
       flits damaged in each direction.
   * - ``latency``
     - Unloaded transmit and receive latency of single flits both ways,
       then with REFRESH at 40 and with ACK_BOUND at 6, each flit placed at
       a swept phase so that a control flit takes the boundary while it
       arrives (the plan review's finding 5).
   * - ``retrain``
     - Forty retrains under load, each 640 cycles after the last link-up.
       Each training length of 1, 2, 3, 4, 5, 8, 9, 16, 100 and 2,000
       cycles is requested by CTRL.RETRAIN on A, on B and on both in the
       same cycle, and made by a link loss of that length. On each side,
       the first data flit after link-up must be the first flit of the
       go-back, from the oldest unacked flit, within 8 cycles of the edge
       that samples ``phy_link_up`` high. A new flit that leaves before it
       fails the test. One line per retrain gives both delays.
   * - ``rpl_corrupt``
     - A dropped flit whose selective replay is made uncorrectable as well;
       it is replayed again and delivered once.
   * - ``nak_lost_wrap``
     - Flit 1022 is dropped and the NAK naming it is lost; the hole timer
       NAKs it again across the sequence wrap, with no timer rewind and no
       go-back.
   * - ``holes3``
     - Three holes in one window, each filled by selective replay, with no
       timer rewind.
   * - ``nakq_overflow``
     - Ten holes against a NAK queue of 8, then a run of 16 missing flits;
       each turns into a go-back NAK.
   * - ``ed_128``
     - A hole held until the window fills, its NAK lost twice; E - D
       reaches 128 when it is filled, and delivery is exact.
   * - ``retrain_mid_replay``
     - Eight flits dropped; the link is lost as their selective replay
       starts.
   * - ``burst_25_26``
     - Eight 25-bit bursts, each corrected, six 26-bit bursts that put
       two bad bytes in one interleave, each rejected and replayed, and
       three flits with two bad bytes in one interleave that the code
       miscorrects, each caught by the CRC.
   * - ``hdr_impossible``
     - Five data flits that pass code and CRC with an impossible header
       (type, NAK kind 3, count 0, SEQ, ACK); each counts HDR_ERR and is
       replayed.
   * - ``tlast_early``, ``tlast_late``
     - Frames with TLAST on beat 1, 2 or 3, or on beat 5, 6 or 7, among
       good flits; FRAMING counts each, the interrupt is set, and the good
       flits around them are delivered exactly.
   * - ``peer_reset``
     - B reset for a random time in mid-traffic; A's lost counts are
       exact and traffic resumes.
   * - ``pause_w1``, ``pause_w128``
     - A 3,000-cycle TVALID pause after beat 1 of a flit with REPLAY_TIMER
       at 400, at WINDOW 1 and 128 (finding 1); no partial flit is
       replayed.
   * - ``peer_reset_inits``
     - One flit from B is lost, so that A holds the flits behind it, and B
       is reset with traffic in flight. Four INITs of B are in flight, A
       flushes once, its TX_LOST and RX_LOST (at least one) match the model
       exactly, and every flit A took before the flush was delivered at B
       or counted lost (finding 2).
   * - ``reset_mid_flit``
     - A reset after beats 0 and 1 of a flit, whose rest then arrives as a
       short frame, then a short and a long frame, each followed by five
       flits that must be delivered exactly (finding 3).
   * - ``nakq_retrain``
     - A at one flit in 16 cycles, B idle with ACK_BOUND at 1,000. A flit
       of A is dropped, B queues its NAK, and CTRL.RETRAIN on B lands two
       cycles after the flit that reveals the hole passes, with B holding
       three unacked flits, for trainings of 1, 2, 3, 4, 8, 16, 30 and 60
       cycles. The same follows a run of 16 dropped flits, which arms a
       go-back NAK, for trainings of 1 and 30 cycles. No flit of B in the
       40 cycles after link-up may carry a NAK, and A must send the first
       dropped flit once more, in its go-back. Then, with ACK_BOUND at 32,
       a link loss of one cycle is placed so that the flit after a dropped
       one passes at B 1, 2 or 3 cycles after link-up, twice each. B must
       NAK the hole within ACK_BOUND + 8 cycles of that pass, ahead of A's
       go-back.
   * - ``retrain_ack_progress``
     - A sends six flits and B, with ACK_BOUND at 20, acks the first three
       in a control flit that passes at A in cycle V. The link falls for 20
       cycles and is first sampled low at V - 1, V, V + 1 or V + 2, twice
       each. With three flits unacked, STATUS.RETRAINS must read 1 after
       link-up, as the model gives. TX_SEQ is printed to show whether the
       ack was used.
   * - ``retrain_ack_short``
     - A 10-cycle channel, RETRAIN_LIMIT and RETRAIN_THRESH at 255 and
       REPLAY_TIMER at 60,000. A sends six flits and B, with ACK_BOUND at
       20, acks the first three in a control flit that passes at A in cycle
       V. The link falls without a request for one cycle, first sampled low
       at V or V + 1, or for two cycles from V, twice each. STATUS.RETRAINS
       must read 1 after link-up, with TX_SEQ.OLDEST showing the ack used.
   * - ``retrain_ack_limit0``
     - As ``retrain_ack_short`` with RETRAIN_LIMIT at 0 and ACK_BOUND at
       40, so that B's control flit acks all six flits. A must return to
       ACTIVE with STATUS.RETRAINS 0 and IRQ_STATUS.FAILED clear, and is
       re-initialized before the next trial when it is not.
   * - ``retrain_ack_request``
     - As ``retrain_ack_short``, but B writes CTRL.RETRAIN for a one-cycle
       training, placed so that A first samples the link low at V or
       V + 1, twice each. The lead of the write is measured first on an
       idle link. STATUS.RETRAINS of A must read 1 after link-up.
   * - ``retrain_resume``
     - Every flit from A uncorrectable until a retrain starts, then clean;
       exactly one retrain, and STATUS.REWINDS and RETRAINS zero after
       recovery (finding 4).
   * - ``one_way_failed``
     - Every flit from A uncorrectable; A makes RETRAIN_LIMIT retrains and
       enters FAILED with its interrupt, and CTRL.REINIT recovers it
       (finding 4). Then a retrain of 3,500 cycles against a
       RETRAIN_TIMEOUT of 3,000 puts both blocks in FAILED, and a re-init
       of both recovers them.
   * - ``reset_a``, ``reset_b``
     - One block reset alone in mid-traffic. An APB write of WINDOW has its
       setup cycle end at the first edge after the reset and must complete
       at the next edge and take effect; a transmit beat is offered and a
       received flit with one bad byte starts at that edge, and neither may
       be taken.
   * - ``fl_model_m1_ack_passes_goback``
     - REPLAY_TIMER at 100, below the round trip, so rewinds race acks; no
       replay of an acked flit, exact delivery.
   * - ``fl_model_m2_ack_passes_range``
     - Dropped flits with REPLAY_TIMER at 130 and ACK_BOUND at 4, so
       selective NAKs meet acks of their replays; no replay of an acked
       flit.
   * - ``fl_model_m3_goback_nothing_missing``
     - Runs of 16 lost flits filled by timer rewinds before the go-back NAK
       leaves; no header error at A.
   * - ``fl_model_m4_lost_nak_no_held_flit``
     - The last three flits of a burst and the flit carrying their NAK are
       lost; they must be resent without a timer rewind.
   * - ``fl_model_p1_bypass_moves_e``, ``fl_model_p2_read_meets_write``,
       ``fl_model_p3_bypass_behind_delivery``
     - 24 holes of one flit filled while in-order flits keep arriving at
       random spacings, at 20%, 90% and 50% load, so that replays meet
       bypasses and deliveries from the buffer; exact delivery and
       ``m_axis`` beat order. The phases are drawn at random, not forced,
       and the ports do not show which phases were reached.
   * - ``fall_nak_ack``
     - Both directions at full load. A block loses one flit of its peer,
       and while its E steps over the flits that the replay releases, the
       first and third new flits after that replay are made uncorrectable,
       so it queues a selective NAK for each, eight cycles apart, with a
       new ack at every boundary. The link then falls for 1, 2 or 3 cycles,
       first sampled low 5 to 12 cycles after the first beat of the flit
       carrying the first NAK, 24 falls in all, on A and on B. A fall 6 or
       7 cycles after it mutes the flit that carries the second NAK, and
       SNAK_SENT must count that flit. This holds only when the block sent
       a flit every four cycles around the first NAK and the flits after
       the two holes left the peer eight cycles apart, and otherwise either
       count is accepted. In every other fall SNAK_SENT grows by the NAKs
       seen on the wire. No flit may start from the cycle after the fall
       to two cycles after link-up, and no NAK of either hole may leave
       after link-up. When E had moved past the last ack sent before the
       fall, the first flit after link-up must carry a newer ack. REPLAYED
       must grow as the model gives, without its slack for a fall.
   * - ``fall_ack_muted``
     - A sends data and B, idle with ACK_BOUND at 20 and REFRESH at 200,
       acks it in control flits alone. In each of 17 trials A sends one
       flit, and the delay from its last beat at B to B's control flit that
       acks it is measured. Three more flits follow, and the link falls for
       1, 2 or 3 cycles, placed against the start S that the same delay
       gives for B's control flit that acks them. A fall first sampled at
       S - 2 or S - 1 (eight trials) mutes that flit, and no flit of B may
       start on the wire until two cycles after link-up. A muted flit cannot be seen, so
       its boundary is inferred from the delay, which the falls from S on
       confirm on the wire. After a muted flit, and after falls at S - 8,
       S - 5 and S - 3, the ack stays pending from the cycle c0 that the
       model gives. B's first flit after link-up must then carry it (or a
       later ack), no earlier than c0 + ACK_BOUND and by c0 + ACK_BOUND + 4
       or 8 cycles after link-up, whichever is later. For falls at S,
       S + 1, S + 3, S + 20 and S + 70 the flit leaves at S and the ack
       counts as carried, so B's next flit must start from REFRESH to
       REFRESH + 4 cycles after link-up. A's TX_SEQ must show the ack used
       once that flit has passed at A. A round trip later, A's REPLAYED
       and B's DUP must each have grown by 3, the go-back of the three
       flits, or by 0 when A used the ack before the fall (S + 70).
   * - ``reinit_peer_init``
     - Both directions at 60% load. A writes CTRL.REINIT, and B's own
       CTRL.REINIT is placed so that its access phase ends from 2 cycles
       before to 2 cycles after the edge at which A's first INIT passes at
       B, in 12 trials with the exact edge four times. Up to that edge B
       must take exactly one new tag. At the exact edge its first INIT or
       INIT_ACK must be INIT_ACK with its new tag, A's tag and the active
       bit clear, within 8 cycles. When the write ends one or two cycles
       before that edge, so that the INIT passes in the flush cycle or the
       cycle after it, the same INIT_ACK must leave within 12 cycles of the
       pass. After each trial both blocks must be ACTIVE with the tags the
       model gives.
   * - ``retrain_after_flush``
     - A 10-cycle channel, RETRAIN_THRESH at 255 and REPLAY_TIMER at
       60,000. B holds six transmitted data flits that are not acked when
       a software re-init of A gives it an INIT with a new tag, which
       passes at B in cycle V and flushes it. B's ``phy_link_up`` then
       falls, first sampled low at V, V + 1 or V + 2, for 1 or 20 cycles,
       with RETRAIN_LIMIT at 0 and at 255 (12 cases). From V + 1 the flush
       leaves nothing unacked (interface specification, Flush and
       Retrain), so B must return to ACTIVE after link-up with
       STATUS.RETRAINS 0, IRQ_STATUS.FAILED clear, TX_LOST 6 higher and
       the RETRAIN counter one higher. At V the fall wins over the INIT
       (Collisions), so B must count no flit lost and show RETRAINS 1, or
       enter FAILED at RETRAIN_LIMIT 0. B is read after link-up and before
       A's next INIT can pass, and the model must agree. A case whose
       flush counts no flit in TX_LOST, or whose fall misses its edge,
       fails the test.
   * - ``retrain_flush_sweep``
     - Both directions at 60% load, RETRAIN_THRESH at 255, REPLAY_TIMER at
       4,000. A is re-initialized by software again and again, and B is
       given a retrain at one of the edges V - 1 to V + 3, where V is the
       cycle in which A's INIT passes at B: a fall of ``phy_link_up``
       first sampled low at that edge, for 1 to 30 cycles, or a
       CTRL.RETRAIN write that takes effect there, with B's RETRAIN_LIMIT
       at 0, 1 or 255. Each of the 30 combinations runs once in each of 20
       rounds, in random order (600 trials). Each trial is judged against
       the model on STATUS.STATE, STATUS.RETRAINS, TX_LOST, RX_LOST,
       IRQ_STATUS.FAILED and the RETRAIN counter, by the Flush, Retrain and
       Collisions rules. At V - 1 and V a fall wins over the INIT, at V the
       flush wins over a CTRL.RETRAIN, and from V + 1 the flush has left
       nothing unacked. The test reports every trial and a table per
       offset, and fails on any mismatch or when an offset is never
       reached.
   * - ``retrain_at_bind``
     - A 10-cycle channel, RETRAIN_THRESH at 255, REPLAY_TIMER at 60,000
       and REFRESH at 50,000, and B sends no data. The cycles from A's
       first upper beat to its first PHY beat are measured three times on
       an idle link and must agree. They are 6, which places the boundary
       B that binds a flit 4 cycles after its first upper beat. From an
       idle ACTIVE with everything acked, A then takes one data flit and
       its ``phy_link_up`` falls for 40 cycles, first sampled low at one
       edge from the one before the first upper beat to B + 4. Each edge
       runs once at RETRAIN_LIMIT 255 and once at 0, in random order (20
       trials). TX_SEQ, STATUS, IRQ_STATUS and the RETRAIN counter are
       read 10 cycles after the fall. TX_SEQ must show the flit bound
       exactly when the fall is sampled at B or later. A bound flit was
       transmitted at the entry (Transmit sequence rules and PHY), so A
       must show RETRAIN with STATUS.RETRAINS 1 at RETRAIN_LIMIT 255, and
       FAILED with IRQ_STATUS.FAILED set and no RETRAIN count at 0
       (Retrain). With no flit bound, A must show RETRAIN with RETRAINS 0
       at both limits. ``phy_retrain_req`` must stay low, and the model
       must give the same state, count and interrupt. After a retrain the
       flit must reach B once and be delivered, A must send no other data
       flit, B no NAK, REPLAYED must grow by one only when the flit's first
       beat had left, and both blocks must end ACTIVE with A's RETRAINS 0.
       A leaves FAILED by CTRL.REINIT. When A and the model disagree on
       the link state, both blocks are restarted before the next trial.
       The test fails unless each limit has a trial at B with the flit
       bound and none of its beats sent and a trial with no flit bound.
       On seeds 1 to 3.
   * - ``flunit-lnk``, flush then retrain
     - Cases of the link control unit test, on its own bench. A new-peer
       INIT passes at V with six flits unacked, and ``phy_link_up`` is low
       from edge V + 1 or V + 2 for 1 or 20 cycles, or a CTRL.RETRAIN
       write takes effect at edge V + 1, with RETRAIN_LIMIT at 0 and at
       255. By the Flush and Retrain rules each must enter RETRAIN, not
       FAILED, and return to ACTIVE with STATUS.RETRAINS 0. A replay
       controller request in the flush cycle, as a go-back in cycle V
       raises it, must be dropped (Collisions): the block stays ACTIVE,
       answers the INIT and counts no retrain.
   * - ``flunit-lnk``, retrain at a take
     - Cases of the link control unit test, on its own bench. The encoder
       takes a new flit (``fe_new_take``) in cycle V, and a retrain starts
       at edge V by a fall of ``phy_link_up`` for 40 cycles, a CTRL.RETRAIN
       write or a replay controller request. Every earlier flit is acked,
       or a control flit that passes in V acks all six earlier flits. The
       replay controller shows the new flit from V + 1 and the ack from
       V + 2. By the Transmit sequence and Retrain rules the new flit is
       unacked at the entry, so at RETRAIN_LIMIT 255 the block must enter
       RETRAIN and return to ACTIVE with STATUS.RETRAINS 1, IRQ_STATUS.FAILED
       clear and the RETRAIN counter one higher, and must raise
       ``phy_retrain_req`` for a write or a request and not for a fall. At
       RETRAIN_LIMIT 0 it must enter FAILED at edge V with RETRAINS 0,
       IRQ_STATUS.FAILED set, no ``phy_retrain_req`` and no RETRAIN count
       (12 cases).
   * - ``random``
     - Random load, TVALID gaps, bad frames, every kind of channel fault,
       retrains by request and by link loss, software re-inits, resets of
       one block and register changes under traffic, for 30,000 cycles,
       then drained; on four seeds.

Figures
-------

Each figure is printed by its test with its target, and a missed target
fails the test. The measured values are from seed 1 on the first wired
``pal_flink``, for A to B and B to A where they differ.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - Figure
     - Target
     - Measured
     - Make target
   * - Payload goodput, both directions loaded, 20,000 cycles
     - at least 91%
     - 92.19%, both ways
     - ``make fltop-goodput``
   * - Goodput with correctable errors in one flit of 10, against the
       error-free figure of the same run
     - at least 99%
     - 100%, both ways, no flit replayed
     - ``make fltop-correctable``
   * - Goodput with one flit in 100 uncorrectable, against the error-free
       figure of the same run, each of seeds 1 to 8
     - at least 95%
     - 97.34% to 98.96% (see What was run)
     - ``make fltop-uncorrectable``
   * - Transmit latency, first upper beat to first PHY beat, unloaded
     - at most 10 cycles
     - 9 (8 with no control flit at the boundary)
     - ``make fltop-latency``
   * - Receive latency, last PHY beat to first delivered beat, unloaded
     - at most 12 cycles
     - 7
     - ``make fltop-latency``
   * - First flit of the go-back after link-up, 40 retrains of 1 to
       2,000 cycles
     - at most 8 cycles, no new flit ahead of it
     - 5, no new flit ahead of it
     - ``make fltop-retrain``

Gate-level runs
---------------

The synthesized netlist of ``pal_flink`` is simulated with the ASAP7 cell
models of the kit (``platforms/asap7/verilog/stdcell`` under
``FLOW_HOME``, the typical-corner models, read where they lie) and the
project's own macro models. The cells run without their specify blocks,
so they carry no delays and no timing checks. The simulation is
four-state with no initial value, so every flop and macro word starts
unknown (X).

.. code-block:: sh

   make flink-gls          # both runs below
   make flink-gls-test     # one top-level test on the netlist (FL_GLS_TEST, default smoke)
   make flink-gls-reset    # reset from X, every control output checked

``make gls`` runs both of them ahead of the bridge's gate-level runs.
The netlist is the one that ``make flink-synth`` writes to
``build/syn/pal_flink/pal_flink.v``. It is reused unless a file under
``rtl/flink`` or ``rtl/common``, the file list, the constraints or the
synthesis script is newer, and it is then synthesized again with the same
settings. Logs are written to ``build/gls/flink/``.

The top-level run takes the testbench of ``dv/flink/top`` with the netlist
in place of the RTL (``dv/flink/gls/files.f``). The bound checkers are left
out, because they name signals inside the design. The run passes when the
test prints ``PASS`` and the simulator exits without error.

The reset run (``dv/flink/gls/reset_x.sv``) joins two netlists through a
channel of 4 cycles and drives every input known from time 0. It holds
``rst_n`` low for 8 cycles, keeps the link down for 300 cycles after the
release, then raises ``phy_link_up``, reads STATUS over APB until both
blocks are ACTIVE and sends 8 flits each way. Every cycle from the release
to the end is checked at the falling clock edge, and the run fails on an X
or Z on any of these outputs of either block:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Outputs
   * - Upper layer
     - ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``
   * - PHY
     - ``phy_tx_valid``, ``phy_tx_flit_start``, ``phy_retrain_req``
   * - APB and interrupt
     - ``pready``, ``pslverr``, ``irq``

The data buses (``m_axis_tdata``, ``phy_tx_data``, ``prdata``) are counted
and not checked, because the data paths are not reset. The run also fails
if the blocks are not ACTIVE within 2,000 cycles, if a delivered beat
differs from the one sent, or if a beat is missing at the end. A flop cell
and both macro models with their clocks held low must read X at time 0,
so a run that starts from known values fails.

The reset check was seen to fail on a copy of the netlist in which the
reset pin of the ``phy_retrain_req`` flop was tied high. Both blocks
reported an unknown ``phy_retrain_req`` in all 780 checked cycles.

Results on the netlist of the RTL in this tree (94,232 cells, 15,362
registers, 14 macros), seed 1:

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Figure
     - Value
     - Make target
   * - Top-level test ``smoke``
     - PASS, 375 data flits each way
     - ``make flink-gls-test``
   * - Top-level tests ``correctable``, ``uncorrectable``, ``retrain``
       and ``reset_a``
     - PASS
     - ``make flink-gls-test FL_GLS_TEST=<name>``
   * - Top-level test ``peer_reset_inits``, with flushes that count 64
       flits in TX_LOST and 9 in RX_LOST at block A
     - PASS
     - ``make flink-gls-test FL_GLS_TEST=peer_reset_inits``
   * - Control outputs unknown in reset
     - None, from the first sampled cycle
     - ``make flink-gls-reset``
   * - Cycles checked after the release
     - 780
     - ``make flink-gls-reset``
   * - Cycles with an unknown control output
     - 0 on either block
     - ``make flink-gls-reset``
   * - Both blocks ACTIVE
     - About 40 cycles after link up
     - ``make flink-gls-reset``
   * - Beats delivered
     - 32 of 32 each way
     - ``make flink-gls-reset``
   * - ``phy_tx_data`` unknown
     - 303 cycles, until the link is up
     - ``make flink-gls-reset``
   * - ``m_axis_tdata`` unknown
     - 369 cycles, until the first delivery
     - ``make flink-gls-reset``
   * - ``prdata`` unknown
     - 0 cycles
     - ``make flink-gls-reset``

The gate-level runs do not cover delays from layout (no SDF), the routed
netlists of the units, seeds other than 1 and tests other than those
above. A reset of one block in mid-traffic ran on the netlist only as
``reset_a`` (block A), and ``reset_b`` was not run there.

What was run
------------

On the RTL in this tree, ``make flink-test`` passed all 87 runs of the
flit link: every unit test on its seeds, the top-level tests on seed 1,
``retrain_at_bind`` on seeds 1 to 3, ``uncorrectable`` on seeds 1 to 8
and ``random`` on seeds 1 to 4. The cover points reached are given in
the coverage guide.

On the RTL in this tree, ``retrain_after_flush``, ``retrain_flush_sweep``
and ``flunit-lnk`` pass on seeds 1 to 3 under the simulator. On the RTL
before link control took nothing as unacked in the flush cycle and
dropped a replay request there, with the same testbench, all three fail
on seed 1: ``retrain_after_flush`` in the 4 of its 12 cases whose fall
is first sampled at V + 1, ``retrain_flush_sweep`` in all 120 of its 600
trials at V + 1, and ``flunit-lnk`` in every new case at V + 1.

On the RTL in this tree, ``flunit-lnk`` passes on seeds 1 to 3 under the
simulator and under Verilator (``make flink-coverage-lnk``). On the RTL
before link control counted a flit taken at the edge of a retrain start,
with the same testbench, all 12 cases of a retrain at a take fail on
seeds 1 to 3: STATUS.RETRAINS reads 0 instead of 1 at RETRAIN_LIMIT 255,
and at RETRAIN_LIMIT 0 the block enters RETRAIN instead of FAILED. That
run kept the port ``fe_new_take`` and left it unused.

On the RTL in this tree, ``nakq_retrain`` and ``retrain_ack_progress``
pass on seeds 1 to 3, under the simulator and under Verilator. Both fail on
the RTL before the link-up NAK drop and the early ack check, in 12 of the 16
trials and in 4 of the 8 trials.

On the RTL in this tree, ``fall_nak_ack`` and ``reinit_peer_init`` pass
on seeds 1 to 3 under the simulator. In ``fall_nak_ack`` six falls mute
the flit that carries the second NAK, and SNAK_SENT counts each of them.
In ``reinit_peer_init`` the INIT passes in the flush cycle in two trials,
and B's INIT_ACK leaves 3 cycles after the pass in both.

``fall_ack_muted`` passes on seeds 1 to 3 on the RTL in this tree. On the
RTL before the encoder kept a muted flit's ack pending, it failed in 12 of
its 17 trials: after each of the eight falls that mute the control flit,
B's first flit after link-up left 201 cycles after link-up, with REFRESH,
and after each of the four falls before the boundary it left 21 cycles
after link-up, later than its bound.

On the RTL in this tree, ``retrain_at_bind`` passes on seeds 1 to 3,
under the simulator and under Verilator (``make
flink-coverage-retrain_at_bind``). On the RTL before link control counted
a flit taken at the edge of a retrain start, with the same testbench, it
fails on seeds 1 to 3 in its two trials at B and in no other. At
RETRAIN_LIMIT 255, STATUS.RETRAINS reads 0 with the flit unacked (TX_SEQ
0x00050004 on seed 1). At RETRAIN_LIMIT 0, A enters RETRAIN instead of
FAILED, leaves IRQ_STATUS.FAILED clear and counts one RETRAIN. A seed
takes about 2 seconds of wall time.

``retrain_flush_sweep`` and ``reinit_peer_init`` pass on seed 1 under
the simulator and in ``make flink-coverage``, with TX_LOST exact at every
flush. Under the simulator, a model that applies the ack of a flit
passing in the cycle of a CTRL.REINIT write fails both on A's TX_LOST, by
19 flits and by one.

``make flink-test`` runs ``uncorrectable`` on seeds 1 to 8, about 12
seconds of wall time each, and every seed meets the target. Over seeds 1
to 64, run once outside CI by setting ``FL_SEEDS_uncorrectable``, no seed
missed. The lowest ratio was 96.90% (seed 51, A to B), and the mean was
98.32% A to B and 98.40% B to A. The lower of the two directions on each
of seeds 1 to 8 is given below, with the flits damaged in the measured
window in each direction.

.. list-table::
   :header-rows: 1
   :widths: 12 30 28 30

   * - Seed
     - Lower ratio
     - Other direction
     - Damaged, A to B and B to A
   * - 1
     - 98.50%, B to A
     - 98.84%
     - 58 and 40
   * - 2
     - 97.62%, B to A
     - 98.48%
     - 45 and 43
   * - 3
     - 97.56%, B to A
     - 97.82%
     - 54 and 54
   * - 4
     - 98.40%, B to A
     - 98.94%
     - 52 and 59
   * - 5
     - 98.02%, A to B
     - 98.96%
     - 51 and 52
   * - 6
     - 98.12%, A to B
     - 98.70%
     - 48 and 57
   * - 7
     - 97.34%, B to A
     - 98.02%
     - 53 and 41
   * - 8
     - 98.08%, B to A
     - 98.46%
     - 65 and 55

The error-free figure is 92.19% each way on every seed. Replays take about
1% of the flit slots. A hole whose NAK or replay is lost holds E for
NAK_RETRY and one more round trip, about 330 cycles, and delivery stops
once the receive backlog is used up. Delivery runs at the link's flit
rate, so the backlog that such a stall leaves is still undelivered when
the window ends, and on the lowest seeds it takes most of the rest of the
loss.

Every unit testbench and the top-level testbench build in Verilator 5.052
with every bound checker, and ``make flink-coverage`` ran every unit and
top-level run there. ``tlast_early`` and ``reset_mid_flit`` failed in that
run on a draw of ``bad_frame`` and passed after its frame mix was turned
off. The figures are in the coverage guide. There are no formal proofs or
mutant runs of the whole block.

Before the block was wired, the testbench was checked against a
behavioural stand-in written from the specification outside the
repository. Faults planted in copies of that stand-in (a wrong CRC bit, a
missing DUP count, a replay from the wrong entry, a lost count one high, a
skipped delivery and a window one too wide) were each caught by the test
run against it.

Limits of the testbench
-----------------------

No test puts a NAK, selective or go-back, in a flit that passes in the
cycle that decides a flush. The model drops such a NAK uncounted, but no
test checks the block against it, and the plan has no cover point for it.
On the seeds of ``make flink-test`` only data flits pass in that cycle,
18 in ``retrain_flush_sweep`` and one in ``reinit_peer_init``, each at
A's CTRL.REINIT write and with an ack that would release one or two flits
(``CP_FLUSH_ACK_DROPPED``). ``random`` writes CTRL.REINIT under channel
faults, but on seeds 1 to 20 no data or control flit passed in the cycle
of a write in ACTIVE. Seeds 5 to 20 were run once outside CI.

Notes on the specification
--------------------------

The specification does not state whether a first beat taken in the flush
cycle of a new peer session belongs to the old session (and counts in
TX_LOST) or to the new one. This case is not a failure, and the model
accepts both readings. It takes such a beat as the new session's first
flit.

Cover points
------------

The testbench samples one covergroup with a bin for each cover point and
prints the points each test reached.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Event
     - Test
   * - ``CP_SEQ_WRAP``
     - Data flit 1023 sent
     - ``goodput``
   * - ``CP_CORRECTED``, ``CP_CORRECTED_4``
     - A flit passes with bytes corrected, with four corrected
     - ``correctable``
   * - ``CP_BURST_25``, ``CP_BURST_26_REJECTED``
     - A 25-bit burst corrected, a 26-bit burst rejected
     - ``burst_25_26``
   * - ``CP_UNCORR``, ``CP_CRC_ERR``, ``CP_HDR_ERR``
     - A flit fails the code, the CRC after correction, the header checks
     - ``uncorrectable``, ``random``, ``hdr_impossible``
   * - ``CP_CUT``, ``CP_DROP``
     - A received flit cut short, a flit dropped in the channel
     - ``retrain``, ``holes3``
   * - ``CP_DUP``
     - A duplicate passes
     - ``retrain``
   * - ``CP_SNAK_SENT``, ``CP_SNAK_RANGE``, ``CP_GNAK_SENT``
     - A selective NAK, one of more than one flit, a go-back NAK sent
     - ``holes3``, ``retrain_mid_replay``, ``nakq_overflow``
   * - ``CP_HOLE_TIMER``, ``CP_HOLE_TIMER_WRAP``
     - A selective NAK sent again for the same number, at the wrap
     - ``nak_lost_wrap``
   * - ``CP_REPLAY_SELECTIVE``, ``CP_REPLAY_CORRUPTED``
     - A selective replay, a replay damaged in the channel
     - ``rpl_corrupt``
   * - ``CP_GOBACK``, ``CP_TIMER_REWIND``
     - A go-back, one started by the replay timer
     - ``nakq_overflow``, ``one_way_failed``
   * - ``CP_THREE_HOLES``, ``CP_NAKQ_OVERFLOW``, ``CP_ED_128``
     - Three holes between E and H, a go-back from a full NAK queue, E - D
       at 128
     - ``holes3``, ``nakq_overflow``, ``ed_128``
   * - ``CP_RETRAIN``, ``CP_RETRAIN_MID_REPLAY``, ``CP_LINK_LOSS``
     - A retrain, one during a selective replay, a link loss without a
       request
     - ``retrain``, ``retrain_mid_replay``
   * - ``CP_FAILED``, ``CP_FAILED_TIMEOUT``
     - FAILED by the retrain limit, by the retrain time-out
     - ``one_way_failed``
   * - ``CP_FLUSH_PEER_INIT``, ``CP_FLUSH_REINIT``, ``CP_INIT_REPEATED``
     - A flush for a new peer session, one by software, a repeated INIT
       answered without a flush
     - ``peer_reset_inits``, ``one_way_failed``
   * - ``CP_LOST_TX``, ``CP_LOST_RX``, ``CP_FRAME_FLUSHED``
     - A flush that counts transmit or receive losses, one that cuts a
       frame
     - ``peer_reset_inits``
   * - ``CP_FRAME_EARLY``, ``CP_FRAME_LATE``, ``CP_TVALID_PAUSE``
     - Frames with TLAST early or late, a long TVALID pause in a flit
     - ``tlast_early``, ``tlast_late``, ``pause_w1``
   * - ``CP_WINDOW_FULL``, ``CP_WINDOW_ONE``
     - A first beat that fills the window, WINDOW at 1
     - ``pause_w1``
   * - ``CP_RESET_FIRST_CYCLE``
     - Accesses in the first cycle after a reset
     - ``reset_a``
   * - ``CP_CTRL_IN_ARRIVAL``
     - A control flit takes the boundary while a data flit arrives
     - ``latency``
   * - ``CP_REG_UNDER_TRAFFIC``
     - A register written under traffic
     - ``random``
   * - ``CP_FLUSH_ACK_DROPPED``
     - A flit passes in the cycle of a CTRL.REINIT write in ACTIVE with an
       ack that would release flits, and the ack is dropped for the flush
     - ``retrain_flush_sweep``, ``reinit_peer_init``
