Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who
had only the requirements and the plan. Each finding below was worked as a
concrete case through the plan and then fixed in it. The table keeps the
failing case, its severity, the fix and the test or run that covers it.
Top-level tests run as ``+test=NAME``, and unit tests as
``make unit-NAME``. The protocol model runs are described under Protocol
model in the interface specification.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One bridge is reset while its peer is ACTIVE. Its INIT carries
       sequence 0, an all-ones ack and zero credit totals, so the peer's
       range checks discard it and the peer never flushes. The link ends
       in FAILED.
     - high
     - INIT and INIT_ACK are judged by their CRCs and type field only.
       Their sequence, ack and credit fields are never checked against
       the link state.
     - ``reset_a``, ``reset_b``, unit-lnk, unit-rxchk, ``model/link.m``
   * - 2
     - The window limit is set to 128. With 127 flits unacked, two flits
       pass the window check before either commits, and the second
       overwrites the live descriptor 128 numbers back. A later ack frees
       the wrong cells.
     - high
     - WINDOW holds 1 to 96, and writes outside are clamped. The other 32
       ring entries are headroom for flits past the check.
     - ``window_full``, unit-rpl, unit-lnk, ``model/replay.m``
   * - 3
     - A class ends a flit in the middle of a cell with its far-end credit
       spent while the far die holds XOFF. The class must send next but is
       not eligible, so nothing is sent. Taking four cells against one
       credit drives the credit negative.
     - high
     - A class holding the partly sent cell is eligible without credit,
       and a flit takes only new cells that are queued, credited and fit.
       A flit that carries only the rest of a cell is legal.
     - ``xoff_mid_cell``, unit-pack
   * - 4
     - A class with a small allocation has its only credit update on a
       corrupted flit, while other classes keep both credit entries busy
       with changed totals. Its total is never sent again and the class
       starves.
     - high
     - Entry 0 of the credit field walks all eight classes in strict round
       robin, and entry 1 carries changed totals.
     - ``credit_only_flit_lost``, unit-coal
   * - 5
     - A best-effort class holds 928 cells when class 0's MIN is raised to
       1,024. Class 0 issues die credits for cells that do not exist, a
       credited beat finds no cell, and TREADY low stalls every class.
     - high
     - A grant is made only while the committed total (the sum of the
       larger of U and MIN) stays within 2,048.
     - ``be_flood_min``, unit-adm
   * - 6
     - On the receive side every free cell lies in the bank that the
       egress reads in every cycle. A completed cell has nowhere to go,
       the PHY cannot be held off, and accepted cells are lost.
     - high
     - On the receive side the write wins a bank conflict, and the egress
       skips the cycle or serves another class.
     - unit-cell_store, unit-rxbuf, ``xoff_beats``
   * - 7
     - A loaded class needs four cells every four cycles, but a head cache
       of four needs four dependent link reads to refill, so four flits
       take 18 cycles and goodput falls to 83%.
     - high
     - The head cache holds eight cells per class and is refilled by a
       link walk of one read per cycle.
     - ``goodput``, unit-cell_queue
   * - 8
     - A beat waits with TREADY low when XOFF rises, and two more beats
       have been read and their cells freed. They cannot be withdrawn, so
       a bound given in cycles is broken.
     - medium
     - The XOFF bound is in beats. No new cell of the class is scheduled,
       and at most 3 beats already in the pipeline follow (5 since
       finding 21).
     - ``xoff_beats``, unit-rxbuf
   * - 9
     - A control flit requested at the same boundary as a ready data flit
       goes first. The data flit's first beat then leaves at cycle 13, and
       after a retrain the first replayed flit leaves at link-up plus 9.
     - high
     - A ready data flit always takes the boundary and carries the pending
       fields. Control flits go only when no data flit is ready.
     - ``latency``, ``retrain``, unit-pack
   * - 10
     - The free-pool count is pipelined by two cycles, so two best-effort
       classes reserve the maximum packet length in consecutive cycles on
       one stale value and take cells from the lossless minimums.
     - medium
     - The committed total is exact and updated in the same cycle as every
       grant and free, with one grant per cycle.
     - ``be_flood_min``, unit-adm

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - Both bridges are re-inited at nearly the same time. Each answers
       the other's older INIT, each takes the answer as a handshake, and
       the two ends go ACTIVE in different sessions.
     - high
     - Session tags. Every entry to INIT takes a new tag, INIT_ACK echoes
       the peer's tag, and a bridge goes ACTIVE only on an echo of its
       current tag.
     - ``init_overlap``, unit-lnk, ``model/link.m``
   * - 12
     - A bridge that sends no data goes through a few successful retrains
       (each started by the peer). Its retrain count never sees ack
       progress, so it passes the limit and the bridge enters FAILED.
     - medium
     - The retrain count is held at zero while no data flit is unacked.
     - ``retrain_one_way``, unit-lnk, ``model/link.m``
   * - 13
     - After a rewind, duplicates arrive whose class differs from the
       partly received cell. They fail the class check and each requests
       a NAK, which starts another rewind, so the link storms with NAKs.
     - high
     - The sequence number is classified first. The class, EOP and
       allocation checks run only on the expected data flit, so a
       duplicate is dropped without a NAK.
     - ``dup_class_mismatch``, unit-rxchk
   * - 14
     - One class sits under XOFF with a packet open at egress when the
       peer re-inits. The INIT_ACK waits for the abort beat, which waits
       for XOFF, so link bring-up hangs.
     - high
     - INIT_ACK does not wait. Each class keeps an abort-pending bit and
       sends its abort beat when its XOFF falls.
     - ``init_xoff_hang``, unit-rxbuf
   * - 15
     - Idle classes hold die credits up to their caps. MIN of another
       class is raised, but the committed total is already at 2,048, so
       the class gets no grant even within its minimum and starves.
     - medium
     - A grant within MIN needs only the sum of usage, not the committed
       total, to stay within 2,048, so the raised minimum is honoured as
       shared cells drain.
     - ``be_flood_min``, unit-adm
   * - 16
     - A bridge is reset alone. The die still holds credits from before
       the reset and is part-way through packets in both directions, and
       nothing says what becomes of them.
     - medium
     - Specified at the die side: the die zeroes its credits, discards a
       partly received egress packet and resumes ingress at a packet
       start.
     - ``reset_a``, ``reset_b``

Protocol model findings
-----------------------

The Murphi models of the link and of the replay pipeline found these
cases in the plan as fixed above. They are described in full under
Protocol model in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The link drops while one bridge is ACTIVE and the other is still in
       INIT. The INIT side returns with a new tag, learns the old tag from
       the ACTIVE side's INIT_ACK and sends INIT_ACK, which the ACTIVE side
       ignores. With no data to send, the link never comes up.
     - high
     - In ACTIVE, an INIT_ACK whose sender tag differs from the recorded
       peer tag is handled as an INIT.
     - ``model_m1_link_drop``, unit-lnk, ``model/link.m``
   * - 18
     - A bridge is reset shortly after a handshake. Its tags restart, so
       the peer's INIT_ACK, sent to the old incarnation, echoes a tag that
       the new incarnation also uses. The new incarnation goes ACTIVE
       against a peer in a stale session, and an ack frees a cell that
       was never received.
     - high
     - After reset the bridge stays silent for 128 cycles, notes the echo
       of every INIT_ACK it sees and starts its tags past it.
     - ``model_m2_reset_reuse``, unit-lnk, ``model/link.m``
   * - 19
     - The flit that carries an ack is lost and the reverse direction has
       nothing to send. Every replay arrives as a duplicate, which
       changes no ack, so nothing is sent back. With REFRESH above
       REPLAY_TIMER times REPLAY_THRESH the sender retrains until FAILED.
     - medium
     - A duplicate marks the ack as pending, so a control flit carries it
       within COAL_BOUND.
     - ``model_m3_dup_ack``, unit-coal, ``model/link.m``
   * - 20
     - A replayed flit is taken by the packer and then acked before its
       cells are read. The ack walk frees the cells, and the packer reads
       cells that may already hold new data. The receiver drops the flit
       as a duplicate, but the cell ownership rule is broken.
     - medium
     - No change was needed in the RTL as built. The packer reads every
       cell of a taken flit within five cycles of the take, the ack walk
       frees no cell earlier than five cycles after the ack, and a freed
       cell can be written again only two cycles after its free. The
       cell-store checker asserts on every read that the cell is still
       held.
     - ``model_m4_late_ack`` (assertion ``a_read_held`` on in every
       test), ``model/replay.m``

Review of the landed RTL
------------------------

These findings came from a review of the RTL and its testbench after they
had landed. Each was fixed, and the fix has its own tests.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - One class alone gets 60% of the egress port. At most 3 of its
       beats may be past the egress scheduler, and a place takes five
       cycles to come back, so a die that sends its bulk traffic in one
       class fills the far receive buffer, far-end credit stops and the
       sender stalls at 60% of the link. The goodput target was measured
       only with every class loaded.
     - high
     - The per-class limit of the egress scheduler, which is also the
       XOFF bound, is raised from 3 to 5 beats (``PAL_XOFF_BEATS``), so it
       covers the five-cycle loop. The interface specification gives the
       new bound and the one-beat-per-cycle rate of a class alone.
     - ``goodput_one_class``, ``goodput_one_class_be``,
       ``xoff_one_class``, ``xoff_beats``, unit-rxbuf
   * - 22
     - The top-level testbench was one module of tasks over global arrays,
       with every random choice a ``$urandom_range`` call inside a task
       and no constraint anywhere. A test could not narrow the stimulus
       without assigning globals, the reference model was called from test
       tasks rather than fed by monitors, and the coverage could not be
       crossed with the stimulus that reached it.
     - medium
     - The bench is rebuilt from classes: packet and channel error
       transactions and configuration objects with constraints, a die
       driver and monitor per side, a PHY and channel model and an APB
       agent over virtual interfaces, the reference model and scoreboards
       fed by the monitors, a coverage class, and one class per test. Every
       earlier test and check carried over, and the two-bridge wiring is
       shared with the gate-level reset check.
     - every top-level test, ``random`` on eight seeds, ``gls-reset``
   * - 23
     - The receive buffer's layout missed hold at the fast corner. Its
       input ports were timed as if the flops driving them had no clock
       tree in front of them, so every port path needed hold buffers, and
       the flow's hold repair stopped at its limit on inserted buffers.
     - medium
     - The minimum input delay now includes the neighbouring unit's clock
       insertion delay (``syn/pal_bridge.sdc``). The 2,048-bit register of
       completed cells also stopped shifting: cells stay in place and are
       picked by index, which removes 2,048 direct flop-to-flop paths.
     - ``make pnr-rxbuf``, unit-rxbuf, every top-level test

Retrain timing
--------------

A measurement of the retrain target over training lengths, made outside
the test suite after release, found this case. It was fixed, and the fix
has its own tests.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - A retrain with 8 or fewer cycles of training. The bridge that did
       not ask sees ``phy_link_up`` fall with its packer in mid-flit, and
       enters RETRAIN only once the packer has drained, which can be after
       link-up. Only then does its replay pointer move and the oldest flit
       get fetched, so its first replayed flit left up to 14 cycles after
       link-up (limit 8). With that fixed, one cycle of training still gave
       9 cycles when an ack moved the pointer in the cycle after the fall
       and the flit began mid-cell, because the descriptor was registered
       once more after the ring read.
     - high
     - A fall of ``phy_link_up`` in ACTIVE enters RETRAIN in the next
       cycle, whichever end asked. The packer then clears its fetch, beat
       and hold stages, the cut flits are replayed whole, and the next new
       flit of the carry class reads its carry cell again. The replay
       controller moves its pointer in the cycle of the fall, keeps it on
       a flit committed in that cycle, and presents the descriptor straight
       from the ring's read port.
     - ``retrain`` (a sweep of trainings from 1 to 2,000 cycles, asked
       by either end or both, in traffic and in a replay), unit-lnk,
       unit-pack, unit-rpl, the replay controller's proofs

Coalescing, die credit, flush and link control changes
------------------------------------------------------

A reviewer who had only the requirements and the documents worked cases
through four changes: die credits judged at the beat's transfer, the ACK
check during the flush walk, per-class coalescing waits with control
flits back to back, and the link control changes to REWINDS, LINK_DOWN,
INIT withdrawal and REINIT. The findings were then checked against the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - The handshake completes while the transmit flush walk still runs,
       so the bridge is ACTIVE with the old session's numbers in the
       replay controller. The new session's acks and NAKs could move the
       old ring, a control flit could carry the old next number, and a
       link fall could replay an old flit.
     - high
     - None needed in the RTL. The replay controller ignores acks and
       NAKs and moves no pointer while the walk runs, link control keeps
       data and normal control flits back until it ends, and the receive
       check accepts only the all-ones ACK meanwhile.
     - ``flush_ack_range``, unit-rxchk
   * - 26
     - An INIT with a new peer tag arrives in ACTIVE while the flush walk
       runs. The collision table said the bridge is then in INIT.
     - high
     - The RTL handles it as any INIT in ACTIVE, with a new flush and a
       new own tag, and the collision table now says so.
     - unit-lnk, with a CTRL.REINIT write in the same cycle, which the
       walk ignores
   * - 27
     - Several credit totals become due within a few cycles. A flit
       carries one chosen total beside the rotating entry, so the later
       totals leave after COAL_BOUND plus more than 12 cycles.
     - medium
     - Per-class waits, and control flits back to back while a due total
       is left out. Totals that fall due together cannot share one flit,
       so the bound in Coalescing and refresh adds 4 cycles for each
       total that fell due earlier and has not left.
     - ``coal_due``
   * - 28
     - Control flits back to back under a stream of changing totals hold
       off a requested retrain, whose stop waits for an idle packer.
     - medium
     - None needed. A wanted stop drops the transmit enable at once, and
       no normal control flit commits without it (read in the RTL).
     - No test of this load
   * - 29
     - A flush left RETRAINS and REWINDS as they were in the documents,
       so the first link fall of a new session could fail the link.
     - medium
     - The RTL clears both on a flush, and the specification now says so.
     - Read in the RTL, no test
   * - 30
     - A NAK flit judged just after the bridge leaves ACTIVE, or a NAK
       flag carried over a retrain, makes a rewind after link-up, so with
       REPLAY_THRESH 0 the link asks for a retrain again at once.
     - low
     - None (Known issues in the README).
     - No test
   * - 31
     - With the other classes' MIN settings filling the pool, a lossless
       beat without credit waits for a grant that never passes, and every
       later beat waits behind it.
     - low
     - The specification now states that the ingress stays blocked until
       MIN is lowered or the bridge is reset.
     - No test
   * - 32
     - The bridge enters FAILED while a flush runs, and the one REINIT
       that software writes is ignored.
     - low
     - The FAILED section now says that a write during a flush is
       ignored and must be repeated after it.
     - ``reinit_in_flush`` (REINIT ignored during a flush)
   * - 33
     - The documents disagreed on the credit rotation's step, on what
       clears the control flit request, on what restarts REWINDS, and on
       when a credit starts to count against CREDIT_CAP.
     - low
     - The interface specification and architecture now agree with the
       RTL on each.
     - ``coal_due``, ``credit_first_edge``, ``rewinds_retrain``
