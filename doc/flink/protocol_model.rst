Flit link protocol models
=========================

The selective replay protocol and the receive sequencer's pipeline are
model-checked with rumur. ``model/fl_replay.m`` holds the protocol as
messages between a sender and a receiver over lossy channels.
``model/fl_rx_pipe.m`` holds the receive sequencer one clock cycle at a
time, with its bitmap, receive buffer banks, NAK queue, walk, bypass and
delivery. Both models are small, so they search every reachable state.
The faults they found are listed under Findings, each with the rule the
specification needs and the top-level test that reproduces it. The
committed models contain those rules and pass.

Running the models
------------------

``make model`` translates every ``model/*.m`` with rumur, compiles the C
with ``-O2 -mcx16`` and runs it with a limit of five minutes. It stops at
the first model that reports an error or runs out of time. A cover
property that is never reached counts as an error in rumur, so a change
that stops a model from reaching one of its cases fails too. The target is
not part of CI. If rumur is missing, install its Debian package
(``apt-get install rumur``).

The figures below are from one run of ``make model`` on a shared machine
with 8 hardware threads and a load average near 28, as rumur reports them.
Expect the times to vary with the load. The same target also runs the
bridge's two models.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Model
     - States
     - Rules fired
     - Time (s)
   * - ``fl_replay``
     - 1,843,048
     - 12,124,081
     - 60
   * - ``fl_rx_pipe``
     - 26,724
     - 122,460
     - 2

Protocol model
--------------

``model/fl_replay.m`` holds a sender (A), a receiver (B) and a channel of
two flits in each direction. Data flows from A to B. B answers with
control flits that carry its ack and the next NAK, and A sends control
flits that carry one past its highest transmitted number. One rule is one
event. The sizes keep the shape of the full design.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Parameter
     - Model
     - Full size
   * - Sequence space
     - 12
     - 1,024
   * - Window and receive span (W)
     - 3
     - 128
   * - Duplicate span behind E
     - 6
     - 256
   * - Receive buffer
     - 6
     - 256
   * - E-D limit
     - 3
     - 128
   * - NAK queue
     - 2
     - 8
   * - Longest selective range
     - 2
     - 15
   * - Sender's range FIFO
     - 2
     - 8
   * - Flits from the upper layer
     - 13
     - unbounded

A sequence space of 12 is a multiple of both buffer sizes, as 1,024 is of
128 and 256, and it leaves numbers 3 to 5 ahead of E as an impossible
range between the receive span and the duplicate span. The 13 flits wrap
it once.

A sends a new flit only while nothing is due for replay and fewer than W
flits are unacked. A go-back rewind moves the replay pointer to the oldest
unacked flit and empties the range FIFO. It happens on a go-back NAK, on
expiry of the replay timer, on a selective NAK that finds the range FIFO
full, and at link-up after a retrain. A go-back replay goes ahead of the
range FIFO, and the range FIFO ahead of new flits. B classifies each flit
by its offset from E, sets its bit, advances H, queues missing runs, falls
back to a go-back NAK when the queue is full or a run is longer than the
range limit, and trims each range against E when it binds it into a
control flit. E steps over held flits while E-D is below the limit, and
delivery takes the flit at D whenever D is below E.

Either channel may lose any flit, data or control, and with it the ack
and NAK it carries. The replay timer may expire whenever a transmitted
flit is unacked. The hole timer may expire while E is missing below H,
the NAK queue is empty and both channels are empty, because NAK_RETRY
outlasts a round trip. A retrain may happen at any time. It empties both
channels and B's NAK queue and rewinds A.

The model checks the following:

- Delivery. Every data flit carries its place in the upper-layer stream,
  and every delivered flit must match a count of the flits delivered so
  far, so a lost, repeated or reordered flit fails.
- Ownership. A new flit never overwrites an unacked replay entry, and a
  replay reads only a live entry of its own number. A stored flit never
  overwrites a live receive entry, and delivery reads only its own entry.
  Every unacked flit keeps its replay entry, and an ack never covers a
  flit that B has not taken in order.
- Ranges. No data flit arrives at or beyond E+W, no duplicate comes from
  more than W behind E, and no control flit is beyond E+W or behind H.
- Headers that the decoder would reject. An ack is never outside the
  oldest unacked number minus one to the highest transmitted number. A
  selective NAK never names a flit at or below the ack it travels with,
  nor one never transmitted. A go-back NAK always starts one past its ack
  and is never sent with nothing transmitted unacked.
- Progress. rumur's deadlock check finds a state with no rule enabled,
  and the liveness property "every flit delivered and acked" requires a
  path to the end from every reachable state.

Control flits that would change nothing at the far end are left out. A
sends one only while B's H is behind A's next number, and B refreshes its
ack only while A's oldest unacked number is behind E. This keeps the state
space small, and it means that a stuck state has no rule enabled, so the
deadlock check sees it. At the end of the stream A may still send control
flits, so the final state is not taken for a deadlock.

Receive pipeline model
----------------------

The classification of a flit reads E, H and the bitmap and writes the
bitmap, H and the NAK queue at the end of the same cycle. Flits come at
most one in four cycles, so classification never meets its own writes.
The rest of the sequencer does not work in one cycle. The walk moves E one
flit a cycle after the bit is written, delivery reads D and E in one cycle
and the buffer in the next three, and the bypass moves D in the
classification cycle. ``model/fl_rx_pipe.m`` therefore holds the sequencer
cycle by cycle, with the sizes of the protocol model, four single-port
banks of six rows, and only the stalls and bypasses listed below. Its
timing follows Receive timing in the flit link architecture.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - ``fd_rx_valid``, classification, beat 0 on ``fd_beat_*``
     - V
   * - Beat b written to bank b
     - V+b
   * - Bit, H and NAK queue written
     - end of V
   * - E steps over one set bit
     - each cycle, first in V+1
   * - Delivery start (D advances), read of bank b
     - R, R+b
   * - Beat b of a delivered flit on ``m_axis``
     - R+b+2
   * - Beat b of a bypassed flit on ``m_axis``
     - V+b+2
   * - Next delivery start or bypass
     - R+4 (or V+4) or later
   * - ``fq_nak_*`` trimmed against the new E, and ``fq_ack`` = E-1
     - registered every cycle

In each cycle the model may take a data flit numbered from E-6 to E+2 or
a control flit numbered from H to E+3, at most one in four cycles. These
cover the ranges that the protocol model shows reachable. The encoder may take
the presented NAK in any cycle, and the hole timer may expire in a cycle
without a flit.

The model checks the following:

- ``m_axis``. The four beats of a flit leave on consecutive cycles, in
  order, with the data of that flit, flits leave in sequence order, and no
  two beats meet in one cycle.
- Banks. Each bank has one access a cycle. A write never overwrites a live
  entry, and a read never finds a free entry or another flit's.
- State. D never passes E, E-D stays within the limit, H stays within
  E+W, and no bit is set at or above H.
- NAKs. The presented NAK never names a flit at or below the ack
  presented with it, nor one at or above H.
- Progress. From every reachable state, a path delivers every held flit
  and empties the pipeline (liveness).

Findings
--------

The models found seven faults in the plan. Each is fixed in the committed
models the way the specification should fix it, and each needs the
top-level test named below. M1 to M4 come from the protocol model and P1
to P3 from the pipeline model. The traces use the model's numbers.

M1. An ack passes the go-back pointer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sends flit 0. The replay timer expires and the replay pointer moves to
0. B takes flit 0 and acks it. The ack releases flit 0 at A, but the
pointer is not moved, so A replays flit 0 from a released replay entry,
which a new flit may already have overwritten.

The specification must say that an ack which passes the replay pointer
moves it to the new oldest unacked flit.

Test: ``fl_model_m1_ack_passes_goback``. Set REPLAY_TIMER short enough to
expire while the ack of the oldest flit is in flight, and check that no
replay reads a released entry and that delivery is exact.

M2. An ack passes the head of the range FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sends flits 0 and 1. The replay timer rewinds A, flit 0 is lost, and
its replay follows flit 1. B takes flit 1 and sends a selective NAK for 0,
which A queues. The range is at the head and nothing is acked, so
trimming leaves it whole. B then takes the replay of flit 0 and acks 1.
The ack releases flits 0 and 1, but the head range was trimmed only when
it reached the head, so A replays flit 0 from a released entry.

The specification must say that the head range is trimmed against every
ack, not only when it reaches the head, and dropped when nothing is left.

Test: ``fl_model_m2_ack_passes_range``. Lose a flit, then let the replay
that fills it arrive and be acked while the selective NAK for it is at
the head of the range FIFO.

M3. A go-back NAK with nothing left to resend
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flits 0, 1 and 2 are lost. A's control flit carries 3, so B finds a run
of three, longer than the range limit, and queues a go-back NAK. Before it
is sent, A's replay timer resends flits 0 to 2, and B takes them, so E
reaches 3. The go-back NAK then leaves with first number 3 and ack 2. At
A, 3 is one past the highest transmitted number, so the decoder's NAK
range check fails the flit, and the ack it carries is lost with it.

The specification must say that a go-back NAK starts at E, one past the
ack it travels with, and is sent only while E is below H. A go-back NAK
that finds E equal to H is dropped from the queue.

Test: ``fl_model_m3_goback_nothing_missing``. Lose more than 15
consecutive flits, let a timer rewind fill them before the go-back NAK
leaves, and check that no header error is counted.

M4. A lost NAK for a run found by a control flit is never retried
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flits 0, 1 and 2 are lost. B finds them missing at A's control flit that
carries 3 and queues a NAK, and the flit that carries the NAK is lost. B
holds no later flit, so the hole timer does not run, and later control
flits carry 3, which is not beyond H, so they raise nothing. Only the
replay timer recovers, by a rewind that counts toward RETRAIN_THRESH.
With the replay timer and retrain taken out, the model reaches a
deadlock here.

The specification must say that the hole timer runs while E is missing
and below H, whether or not a later flit is held. At NAK_RETRY it queues a
selective NAK from E up to the first held flit, or up to H when none is
held, and a go-back NAK when that run is longer than 15.

Test: ``fl_model_m4_lost_nak_no_held_flit``. Lose the last flits of a
burst and then the flit that carries their NAK, with REPLAY_TIMER far
above NAK_RETRY, and check that the flits are resent without a timer
rewind. With this rule, one run of the model with the replay timer and
retrain taken out and 7 upper-layer flits found no error in 138,703
states.

P1. The bypass lets D pass E
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

D and E are 0, and flit 0 arrives in order. It bypasses the buffer, its
bit is set and D becomes 1, while E stays 0 until the walk steps over the
bit a cycle later. In that cycle delivery sees D differ from E and may
read flit 1, which has not arrived. The walk, which holds E while E-D
reaches the limit, reads E-D as 1,023 (11 in the model) and never steps
over the bit, so the sequencer stops.

The specification must say that a bypassed flit advances D and E together
in its classification cycle and that its bit is not set.

Test: ``fl_model_p1_bypass_moves_e``. Send in-order flits with nothing
waiting, then fill a hole, and check exact delivery.

P2. A delivery read meets an arriving flit's writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flits 1 and 2 are held behind missing flit 0. Flit 0 arrives and bypasses,
and E walks over 1 and 2. Four cycles after the bypass, the delivery of
flit 1 starts in the cycle in which flit 3 arrives. The read of beat 0 of
flit 1 and the write of beat 0 of flit 3 both need bank 0, and beats 1 to
3 meet in banks 1 to 3 in the next three cycles. With one single-port
bank for each beat, a read started in the cycle of an arriving flit's
beat 0 meets all four of its writes, and it meets none of them in any
other cycle.

The specification must say that a delivery does not start in a cycle in
which ``fd_rx_valid`` is high. It starts a cycle later, and its reads then
trail the writes bank by bank. A flit already in delivery never waits.

Test: ``fl_model_p2_read_meets_write``. Fill a hole while traffic
continues, with the arrival phase swept over the four cycles of a
delivery, and check exact delivery.

P3. A bypass overlaps the flit in delivery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Flit 1 is held behind missing flit 0. Flit 0 bypasses, and E walks over
flit 1. Four cycles later the delivery of flit 1 starts from the buffer
and D reaches E. Flit 2 arrives in order in the next cycle and finds D
equal to E, so it bypasses too. Its beat 0 reaches ``m_axis`` in the same
cycle as beat 1 of flit 1.

The specification must say that an in-order flit bypasses the buffer only
when D equals E and no flit is in delivery, that is, when the last
delivery or bypass started four or more cycles before. Otherwise it is
written and delivered from the buffer.

Test: ``fl_model_p3_bypass_behind_delivery``. Fill a hole of one flit and
send the next flit in order one to three cycles after the held flit's
delivery starts, and check ``m_axis`` beat by beat.

Other results
-------------

These hold in the models and need no change to the plan.

- The E-D hold never engages in the pipeline model (the invariant "E
  never held at the buffer limit"). Delivery starts a flit every four or
  five cycles and flits arrive no faster, so E-D grows only while the
  walk steps over flits that a filled hole released. At full size, a
  filled hole of 127 flits releases 128, the walk takes 128 cycles and
  about 32 deliveries start meanwhile, so E-D peaks near 96. The protocol
  model, in which delivery may lag without bound, reaches the hold and
  checks that no receive entry is overwritten while E is held. Keep the hold, and exclude its
  branch from coverage with this reason.
- A duplicate never comes from more than one window behind E, so the
  duplicate span of 256 leaves a margin of 128. The decoder checks a flit
  against an E that is a few cycles old. E only moves forward, and the ack
  that let a flit be sent left the receiver a round trip earlier, so a
  flit that passes the decoder always falls in the sequencer's receive
  span or duplicate span.
- A control flit never carries a number behind H or beyond E+W, and an
  ack or NAK that B sends always passes A's range checks once M3 is fixed.

Decisions in the models
-----------------------

The plan leaves these open, and the models decide them as follows. The
specification should state each one.

- A selective NAK that finds the sender's range FIFO full causes a go-back
  rewind, which covers the new range.
- A go-back replay goes ahead of the range FIFO. A selective NAK received
  during a go-back replay is queued and served after it, trimmed against
  the ack.
- A go-back NAK carries E as its first number and a count of 1. The
  sender checks the first number and ignores the count.
- A control flit carries the next NAK just as a data flit does, so a NAK
  leaves with whichever flit B sends next. In the model that is always a
  control flit, since B sends no data. A's control flits carry no NAK,
  since A receives no data.
- A control flit whose number is behind H cannot occur, and the models
  treat one as an error. The receiver should ignore it.
- While a go-back NAK is queued, new runs are not queued, because the
  go-back covers them.
- The hole timer's NAK covers the run from E to the first held flit, not E
  alone. The timer queues it only while the NAK queue is empty, and in a
  cycle with a classification it waits a cycle, so the queue takes one
  push a cycle.
- In the NAK queue, the NAK taken by the encoder is popped before the
  pushes of the same cycle, so a full queue with a take accepts a push.
  One head left empty by trimming is dropped each cycle.
- A bypassed flit is not written to the receive buffer.
- Duplicates do not mark the ack as pending. A lost ack is repeated by the
  next control flit or refresh.

What the models leave out
-------------------------

The protocol model leaves out:

- Data from B to A. Acks and NAKs therefore ride only on B's control
  flits, and A's receive side is not modelled. A data flit's ack and NAK
  are used exactly as a control flit's, so A sees the same.
- The transmit input buffer and the WINDOW register. A numbers a flit when
  it sends it, and the window is always the full W.
- Corruption other than loss. A flit that fails the code, the CRC or the
  header checks requests nothing, so it is the same as a lost flit.
- Timer values. Both timers are events guarded by their conditions, and
  the hole timer expires only with both channels empty.
- The failed-replay count, RETRAIN_THRESH, RETRAIN_LIMIT, FAILED, INIT
  and flush. A retrain is one step.
- Control flits that change nothing at the far end, and an upper layer of
  more than 13 flits.

The pipeline model leaves out:

- The decoder and the far end. Flit numbers are drawn from the ranges
  that the protocol model shows reachable, relative to the current E. The
  decoder's checks and the age of the E it checks against are not
  modelled.
- The encoder's boundaries. It may take a NAK in any cycle, more often
  than it can.
- Flush, reset, ``fq_held`` and the counters.
- RAM detail. A bank does one read or one write a cycle, and read data
  appears the cycle after the read.

Either model runs past five minutes if its sizes grow much. An earlier
version of the protocol model, in which the hole timer could expire with
flits in the channels, reached 13,134,365 states in 643 s and was cut down
to the version above.
