Flit link design review
=======================

The flit link's plan was reviewed before any design work by a reviewer who
had only the requirements and the plan. Each finding was worked as a
concrete case through the plan and then fixed in it. The protocol models
then found seven more faults before the sequencing RTL was written (Flit
link protocol models). The tables keep the failing case, its severity, the
fix and the test or run that covers it. Unit tests run as ``make
flunit-NAME`` and top-level tests as ``make fltop-NAME``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The upper layer sends beats 0 and 1 of flit N and pauses for 3,000
       cycles. N was numbered at its first beat, so the replay timer
       replays N from an entry that holds half of N and half of N-128, and
       the far end takes the splice with a fresh CRC. With the window at
       1, every flit is spliced.
     - high
     - The first beat only reserves a window place, TREADY stays high for
       the rest of the flit, and the flit is numbered and written when its
       fourth beat is taken. Replay, the replay timer and the counts cover
       transmitted flits only.
     - ``flunit-txrpl`` (window 1 and 128), ``fltop-pause_w1``,
       ``fltop-pause_w128``
   * - 2
     - B is reset and sends INIT at cycles 0, 32, 64 and 96 before A's
       INIT_ACK reaches it. A flushes on each and restarts at 0 every
       time, so B delivers flits that A counted lost, and acks release
       flits that B dropped as duplicates.
     - high
     - A block records the peer tag it acted on. An ACTIVE block flushes
       on an INIT with a new tag, and answers an INIT with the tag it
       acted on, arriving within 256 cycles of that flush, with INIT_ACK
       only.
     - ``flunit-lnk``, ``fltop-peer_reset_inits`` (exact lost and
       delivered counts)
   * - 3
     - The block is reset alone after the upper layer sent beats 0 and 1
       of a flit. The upper layer's beat 2 is taken as beat 0, so every
       later flit is a splice of two upper-layer flits.
     - high
     - Framing restarts after every TLAST. A frame with an early TLAST, or
       four beats without one, is discarded through its TLAST and counted
       in FRAMING.
     - ``flunit-tx``, ``fltop-tlast_early``, ``fltop-tlast_late``,
       ``fltop-reset_mid_flit``
   * - 4
     - With RETRAIN_THRESH at 3, four expiries start a retrain. The count
       is still 4 at link-up, the link-up go-back adds one, and a retrain
       is requested again at once, forever. A direction that never
       recovers retrains without end and never reaches FAILED.
     - high
     - The count is cleared when a retrain starts, and the link-up
       go-back is not counted. Retrains without ack progress are counted
       against RETRAIN_LIMIT, past which the link enters FAILED and
       raises the interrupt.
     - ``flunit-rpl``, ``flunit-lnk``, ``fltop-retrain_resume``,
       ``fltop-one_way_failed``
   * - 5
     - The refresh interval expires at cycle 3 while flit N's beats arrive
       at cycles 0 to 3. The control flit holds the encoder through cycle
       6, and with a two-stage beat delay N leaves at cycle 11 against a
       limit of 10.
     - medium
     - Beats 0 to 2 leave undelayed. The payload's share of CRC and parity
       is computed as beats enter and kept with the flit, so only the
       header's share is formed at the boundary.
     - ``flunit-enc``, ``fltop-latency`` (refresh and ack bound expiring
       while the flit arrives)

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The replay timer moves the replay pointer to flit 0, and then the
       ack of flit 0 arrives. The pointer is not moved, so flit 0 is
       replayed from a released entry.
     - high
     - An ack that passes the replay pointer moves it to the new oldest
       unacked flit.
     - ``fltop-fl_model_m1_ack_passes_goback``, ``flunit-rpl``,
       ``model/fl_replay.m``
   * - M2
     - A selective NAK for flit 0 waits at the head of the range FIFO
       while the replay of flit 0 arrives and is acked. The head is
       trimmed only when it reaches the head, so flit 0 is replayed from
       a released entry.
     - high
     - The head range is trimmed against every ack and dropped when
       nothing is left.
     - ``fltop-fl_model_m2_ack_passes_range``, ``flunit-rpl``,
       ``model/fl_replay.m``
   * - M3
     - A go-back NAK is armed for a run of three, and the replay timer
       fills the run before it leaves. It then names one past the
       highest transmitted flit, fails the decoder's range check, and
       the ack it carries is lost with it.
     - medium
     - A go-back NAK is sent only while E is below H, and is dropped when
       E has reached H.
     - ``fltop-fl_model_m3_goback_nothing_missing``, ``flunit-rx``,
       ``model/fl_replay.m``
   * - M4
     - The last flits of a burst and the flit carrying their NAK are
       lost. No later flit is held, so the hole timer does not run, and
       only a counted replay timer rewind recovers.
     - medium
     - The hole timer runs while E is below H, whether or not a later flit
       is held, and NAKs the run up to the first held flit or H.
     - ``fltop-fl_model_m4_lost_nak_no_held_flit``, ``flunit-rx``,
       ``model/fl_replay.m``
   * - P1
     - An in-order flit bypasses the buffer and moves D, while E moves a
       cycle later. D passes E, and the walk reads E-D as 1,023 and stops.
     - high
     - A bypassed flit moves D and E together and sets no bit.
     - ``fltop-fl_model_p1_bypass_moves_e``, ``flunit-rx``,
       ``model/fl_rx_pipe.m``
   * - P2
     - A delivery read starts in the cycle of an arriving flit's beat 0,
       and its four reads meet that flit's four writes bank by bank.
     - high
     - The arriving flit's writes move one cycle later. Neither side waits
       (Buffer schedule in the flit link architecture).
     - ``fltop-fl_model_p2_read_meets_write``, ``flunit-rx``,
       ``model/fl_rx_pipe.m``
   * - P3
     - An in-order flit arrives while the flit before it is still in
       delivery and bypasses the buffer, so two beats meet on ``m_axis``.
     - high
     - A flit bypasses only when no flit is in delivery.
     - ``fltop-fl_model_p3_bypass_behind_delivery``, ``flunit-rx``,
       ``model/fl_rx_pipe.m``

Review of the built units
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - REFRESH and REPLAY_TIMER both reset to 1,024. The flit that carries
       the last ack of a burst is lost on a quiet link, and every replay
       arrives as a duplicate, which changes no ack, so the sender's timer
       can expire again before a refresh repeats the ack.
     - low
     - REFRESH resets to 256, below REPLAY_TIMER.
     - ``fltop-regs`` checks the reset value. No test loses the last ack
       of a quiet link.
   * - R2
     - A NAK that the receive sequencer withdrew before it was sent made
       no control flit due, and a flush in ACTIVE restarted the refresh
       count although the specification did not say so (two surviving
       mutants of the encoder).
     - low
     - The specification restarts the refresh count at a flush and keeps
       the ACK_BOUND count from the first cycle anything was pending.
     - ``flunit-enc``
   * - R3
     - After a retrain under load, a new flit ready at the first boundary
       in ACTIVE left ahead of the go-back, 3 cycles after link-up, and
       the first replayed flit followed at 7, because the go-back started
       in the first ACTIVE cycle and its flit was presented a cycle later.
       After a link drop of one cycle, a new flit bound just before the
       block saw the fall also left after link-up, ahead of the go-back.
     - medium
     - The go-back starts when the retrain starts, so its first flit is
       presented through training and takes the first boundary in ACTIVE.
       The encoder sends no beat of a flit bound in or just before a cycle
       with the link down.
     - ``flunit-rpl``, ``flunit-txrpl`` (retrains of 1, 2, 37 and 2,000
       cycles with flits waiting), ``flunit-enc`` (link drops),
       ``fltop-retrain``
