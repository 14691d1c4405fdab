Flit link interface
===================

``pal_flink`` is a flit-mode link layer for one die-to-die link. An upper
layer hands it flits of 236 payload bytes on a 512-bit AXI4-Stream slave,
and the far block delivers them in order, exactly once, on its
AXI4-Stream master. On the link every flit is 256 bytes and carries a
header, a CRC-32 and a Reed-Solomon code that corrects one bad byte in each
of four interleaves. A flit that still fails is replayed alone, and the
receiver holds the flits behind it until the hole is filled.

This document gives everything that can be seen at the ports and registers
of one block, and the rules that two blocks follow on the link. You can
write a reference model and its tests from it without the RTL. The widths
and constants named here (``PAL_FL_...``) are defined in
``rtl/flink/include/pal_fl_params.vh``, ``pal_fl_flit.vh`` and
``pal_fl_regs.vh``. Sequence numbers are 10 bits and all arithmetic on them
is modulo 1,024. Where this document says that number ``b`` lies ``k``
ahead of ``a``, it means ``(b - a) mod 1024 = k``.

Ports
-----

There is one clock (``clk``, 400 MHz, shared with the PHY's parallel
interface) and one active-low asynchronous reset. Every output is driven
from a flip-flop, and every input is sampled at the rising edge of
``clk``. A transfer on a valid and ready pair happens at a rising edge at
which both are high. Cycle ``n`` is the clock period that ends with edge
``n``, and a signal "in cycle ``n``" is the value sampled at that edge.

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 65

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ``clk``
     - in
     - 1
     - Clock for the whole block and the PHY interface.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Its rising edge must not coincide
       with a rising edge of ``clk``.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Transmit beat valid. A flit is four beats.
   * - ``s_axis_tready``
     - out
     - 1
     - Transmit ready. Low in reset.
   * - ``s_axis_tdata``
     - in
     - 512
     - Beat ``b`` of a flit carries flit bytes ``64b`` to ``64b+63``, byte
       ``i`` of the beat on bits ``[8i+7:8i]``. Bytes 236 to 255 of the
       flit (bits 511:352 of beat 3) are ignored.
   * - ``s_axis_tlast``
     - in
     - 1
     - Marks beat 3 of a flit.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Receive beat valid. There is no TREADY. Low in reset.
   * - ``m_axis_tdata``
     - out
     - 512
     - Delivered beat, laid out as ``s_axis_tdata``. Bytes 236 to 255 of
       the flit are zero.
   * - ``m_axis_tlast``
     - out
     - 1
     - Marks beat 3 of a delivered flit.
   * - ``phy_tx_valid``
     - out
     - 1
     - Transmit beat valid. Low in reset and whenever no flit is sent.
   * - ``phy_tx_flit_start``
     - out
     - 1
     - Marks beat 0 of a flit.
   * - ``phy_tx_data``
     - out
     - 512
     - Flit beat ``b`` carries flit bytes ``64b`` to ``64b+63``, byte ``i``
       of the beat on bits ``[8i+7:8i]``.
   * - ``phy_rx_valid``
     - in
     - 1
     - Receive beat valid.
   * - ``phy_rx_flit_start``
     - in
     - 1
     - Marks beat 0 of a received flit.
   * - ``phy_rx_data``
     - in
     - 512
     - Receive beat, laid out as ``phy_tx_data``.
   * - ``phy_link_up``
     - in
     - 1
     - The PHY carries beats in both directions. A level.
   * - ``phy_retrain_req``
     - out
     - 1
     - Retrain request. Low in reset.
   * - ``phy_retrain_ack``
     - in
     - 1
     - Retrain acknowledge from the PHY.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control.
   * - ``paddr``
     - in
     - 12
     - APB byte address. Registers are 32-bit words on 4-byte boundaries.
   * - ``pwdata``
     - in
     - 32
     - APB write data.
   * - ``prdata``
     - out
     - 32
     - APB read data, valid in the access phase.
   * - ``pready``
     - out
     - 1
     - High in every cycle out of reset, so every access takes two
       cycles. Low in reset.
   * - ``pslverr``
     - out
     - 1
     - Error response, valid in the access phase.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level. Low in reset.

Upper-layer transmit
--------------------

The upper layer sends each flit as four beats with ``s_axis_tlast`` on the
fourth. Beats of one flit need not be on consecutive cycles.

Framing
~~~~~~~

The block counts beats from the first beat after a TLAST, after reset and
after a flush. Together they form a frame. A frame of exactly four beats
with TLAST on the fourth is a flit. Every other frame is discarded:

* a frame whose TLAST comes on beat 0, 1 or 2 is discarded at its TLAST;
* a frame whose fourth beat has no TLAST is discarded, and so is every
  later beat up to and including the next TLAST.

A discarded frame counts once in FRAMING and sets IRQ_STATUS.FRAMING. Its
window place is returned. Because framing restarts after every TLAST, the
block re-locks to the upper layer's flits by itself after any fault, and
only the flit in which the fault happened is lost.

Ready and window
~~~~~~~~~~~~~~~~

``s_axis_tready`` is high for the first beat of a frame only when all of
these hold in that cycle:

* the link is ACTIVE;
* the input buffer has room for a whole flit (it holds two);
* the window is open: the flits transmitted and not yet acked, plus the
  flits accepted whole or in part and not yet transmitted, are fewer than
  WINDOW.

Taking the first beat reserves a window place. ``s_axis_tready`` then
stays high for every later beat of the same frame, whatever the link
state, including the discarded tail of a frame that is too long. A flit
is numbered when its fourth beat is taken, so a partly received flit is
never numbered, replayed or counted as unacked. The sum in the window rule
never exceeds WINDOW, so nothing is ever numbered past the window. When
software lowers WINDOW below the current sum, nothing is dropped, and new
first beats wait until the sum is below the new value.

After a flush in the middle of a frame, the beats already taken are
dropped and counted lost with the flush (one flit), and the rest of that
frame, up to and including its TLAST, is taken with ``s_axis_tready``
high and dropped without counting FRAMING.

Upper-layer receive
-------------------

A flit is delivered as four beats on consecutive cycles with
``m_axis_tvalid`` high and ``m_axis_tlast`` on the fourth. The upper layer
must take every beat, because there is no TREADY. Flits are delivered in
sequence order, each exactly once, and only after the flit has passed every
check. A new flit may start in the cycle after the previous one's last
beat. ``m_axis_tvalid`` is low between flits, and ``m_axis_tdata`` and
``m_axis_tlast`` are don't-care while it is low.

A flit whose first beat has been delivered is always completed, even when a
flush or a retrain comes in the middle. Only a reset of the block can cut a
delivered flit short (see Reset).

PHY
---

The PHY interface has the signals and timing of the bridge's. The block
drives a flit as four beats on consecutive cycles with ``phy_tx_valid``
high and ``phy_tx_flit_start`` high on the first. ``phy_tx_valid`` is low
between flits when nothing is sent. A flit once started always leaves
whole. Flits go out in DOWN, RETRAIN and FAILED never, in INIT only as INIT
and INIT_ACK, and in ACTIVE of every kind.

A flit starts only while the block sees the link up. The block may start a
flit in the two cycles after ``phy_link_up`` falls, before it has reacted.
The PHY ignores beats while ``phy_link_up`` is low, so such a flit, and one
that was on the wire when the link fell, is lost, and the replay after the
retrain covers it.

A received flit is four beats, starting at a beat with
``phy_rx_flit_start`` and ``phy_rx_valid`` high and continuing on the next
three cycles with ``phy_rx_valid`` high. A flit is cut short when, before
its fourth beat, a new flit start arrives, ``phy_rx_valid`` is low for a
cycle, or ``phy_link_up`` is low. A cut flit is dropped and counted in CUT,
and a new flit start that cut it begins a new flit. Beats with
``phy_rx_valid`` high outside a flit, and every beat while
``phy_link_up`` is low, are ignored.

The retrain handshake is the bridge's:

#. The block stops starting flits and, once the flit on the wire has ended,
   raises ``phy_retrain_req``. It enters RETRAIN.
#. The PHY drops ``phy_link_up`` at both ends and raises
   ``phy_retrain_ack`` at the requesting end.
#. The block drops ``phy_retrain_req`` in the cycle after it samples
   ``phy_retrain_ack`` high.
#. The PHY drops ``phy_retrain_ack`` when training ends, and raises
   ``phy_link_up`` at both ends no earlier than that.

``phy_link_up`` falls no later than ``phy_retrain_ack`` rises. It must
rise and fall at both ends in the same cycle, or at least so that no beat
reaches an end before that end has seen ``phy_link_up`` high. A block in
ACTIVE that sees ``phy_link_up`` fall without having asked enters RETRAIN
the same way, without a request. Either end may request, and a request
from each end at once is one retrain.

Flit format
-----------

A flit is 256 bytes sent as four consecutive beats. Multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Field
   * - 0 to 235
     - Payload. Zero in every flit but a data flit.
   * - 236 to 243
     - Header, a 64-bit word
   * - 244 to 247
     - CRC, zlib ``crc32`` of bytes 0 to 243
   * - 248 to 255
     - Reed-Solomon parity, bytes ``248+k`` and ``252+k`` for interleave
       ``k``

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - SEQ
     - Data flit: its sequence number. Control flit: one past the highest
       number the sender has ever transmitted. INIT_ACK: bit 0 is the
       sender-active bit and bits 9:1 are zero. INIT: zero.
   * - 19:10
     - ACK
     - Data and control flits: the last data flit the sender received in
       order, E - 1 (1,023 when none has been received since reset or
       flush). INIT and INIT_ACK: zero.
   * - 22:20
     - TYPE
     - 0 data, 1 control, 2 INIT, 3 INIT_ACK. Values 4 to 7 are
       impossible.
   * - 24:23
     - NAK
     - 0 none, 1 selective, 2 go-back. Value 3 is impossible. Zero in INIT
       and INIT_ACK.
   * - 34:25
     - NAK_FIRST
     - Selective: the first number asked for. Go-back: ACK + 1. Zero with
       no NAK.
   * - 38:35
     - NAK_CNT
     - Selective: how many consecutive numbers are asked for, 1 to 15.
       Zero with a go-back or no NAK.
   * - 48:39
     - TAG
     - INIT and INIT_ACK: the sender's session tag. Zero otherwise.
   * - 58:49
     - ECHO
     - INIT_ACK: the peer tag being echoed. Zero otherwise.
   * - 63:59
     - Reserved
     - Sent as zero, ignored on receipt.

A receiver ignores every field that the table says is zero for the flit's
type, and never judges a flit by it, except for the NAK kind of data and
control flits, whose value 3 is impossible.

Flit kinds
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Contents
   * - Data
     - A payload from the upper layer, its sequence number, the sender's
       ack and the next NAK the sender has queued. Numbered from 0 after
       every flush.
   * - Control
     - No payload. It consumes no sequence number and is never replayed.
       It carries the ack and the next queued NAK like a data flit, and SEQ
       tells the receiver that every lower number has been sent at least
       once.
   * - INIT
     - The sender's session tag.
   * - INIT_ACK
     - The sender's session tag, the peer tag it echoes and the
       sender-active bit.

Worked example
~~~~~~~~~~~~~~

A data flit with SEQ 5, ACK 3, a selective NAK of first 7 and count 2,
and payload byte ``i`` equal to ``i`` for ``i`` from 0 to 235.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Header
     - ``0x000000100E800C05`` (bytes 236 to 243:
       ``05 0c 80 0e 10 00 00 00``)
   * - CRC
     - ``0xA1060307`` (bytes 244 to 247: ``07 03 06 a1``)
   * - Parity
     - bytes 248 to 255: ``3e 8b cc 0f c0 69 a4 4f``

An INIT flit with tag 1 (header ``0x0000008000200000``, every other byte
up to 243 zero) has CRC ``0x08DF681D`` and parity bytes
``80 7c 45 18 1d a3 0d 10``. These CRC values are zlib's ``crc32``.

CRC
~~~

The CRC is the CRC-32 of zlib (reflected polynomial ``0xEDB88320``, preset
all ones, final inversion), the value that Python's ``zlib.crc32``
returns, over bytes 0 to 243. It is stored little-endian in bytes 244 to
247. The receiver checks it on the flit after correction.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

The flit is split into four interleaves. Byte ``i`` belongs to interleave
``i mod 4`` at position ``j = i div 4`` (0 to 63). Each interleave is a
Reed-Solomon codeword over GF(2^8) with the field polynomial
x^8 + x^4 + x^3 + x^2 + 1 (``0x11D``) and alpha = ``0x02``, shortened to 64
symbols of which 2 are parity.

The byte at position ``j`` is the coefficient of x^(63-j) in the codeword
polynomial c(x). Positions 0 to 61 (flit bytes 0 to 247) are the message
m(x), and the code is systematic:

    c(x) = m(x) x^2 + (m(x) x^2 mod g(x)),  g(x) = (x + 1)(x + alpha) = x^2 + 3x + 2

So the parity of interleave ``k`` is the remainder r1 x + r0, with r1 at
position 62 (flit byte ``248+k``) and r0 at position 63 (flit byte
``252+k``). The parity covers the header and the CRC.

The receiver computes two syndromes per interleave, S0 = c(1) (the XOR of
the 64 bytes) and S1 = c(alpha). Then, per interleave:

* S0 = 0 and S1 = 0: no error.
* S0 and S1 both non-zero, and S1 / S0 = alpha^p for a ``p`` from 0 to 63:
  one byte in error, at position ``63 - p``, with error value S0. The byte
  is corrected by XOR with S0.
* Anything else (one syndrome zero and the other not, or ``p`` from 64 to
  254): uncorrectable.

A flit with any uncorrectable interleave is uncorrectable. So one bad byte
in each interleave is corrected anywhere in the flit, including in the
header, CRC and parity bytes, and every burst of up to 25 bits is
corrected, where a burst is a run of bit positions in the flit taken as
one 2,048-bit vector with byte ``i`` on bits ``[8i+7:8i]``. Heavier errors
are either found uncorrectable or miscorrected, and the CRC on the
corrected bytes catches a miscorrection.

Receive checks
--------------

The checks below run on every whole flit, in this order, and the first
failure decides. They do not depend on the link state. A flit that fails
is discarded and counted, and it requests nothing, because its sequence
number cannot be trusted.

#. Code. An uncorrectable flit fails and counts UNCORR.
#. Correction count. A flit that passes step 1 adds the number of bytes
   corrected (0 to 4) to CORR_BYTES, and one to CORR_FLITS when that
   number is not zero, whatever the steps below decide.
#. CRC of the corrected bytes 0 to 243. A failure counts CRC_ERR.
#. Header. An impossible header fails and counts HDR_ERR (the rules are
   below).

A flit that passes every step is used as its type says. The ack and NAK of
every passing data or control flit are used, whether its payload is kept
or not, but only in ACTIVE. Outside ACTIVE data and control flits are
dropped without being used, and INIT and INIT_ACK go to link control in
INIT and ACTIVE only.

Impossible headers
~~~~~~~~~~~~~~~~~~

INIT and INIT_ACK are judged by code, CRC and TYPE alone, because a peer
that has just been reset holds none of the numbers that the range checks
expect. A header is impossible when:

* TYPE is 4 to 7;
* in a data or control flit, NAK is 3;
* in a data or control flit with a selective NAK, NAK_CNT is 0;
* in a data or control flit, ACK or a number named by a selective NAK lies
  outside the local sender's range (below);
* in a data flit, SEQ lies outside the receive range (below);
* in a control flit, SEQ lies more than 128 ahead of E.

The local sender's range runs from ``oldest - 1`` to ``next - 1``, where
``oldest`` is the local sender's oldest unacked number and ``next`` is one
past its highest transmitted number. ACK ``a`` is in range when
``(a - oldest + 1) mod 1024 <= (next - oldest) mod 1024``. A selective NAK
with first ``f`` and count ``n`` is in range when
``(f - oldest + 1) mod 1024 + n - 1 <= (next - oldest) mod 1024``. With
nothing transmitted and unacked, only ``next - 1`` is in range.

The receive range of a data flit with number S is the 128 numbers from E
(the receiver's next expected number) up, and the 256 numbers below E:
``(S - E) mod 1024`` is below 128 or at least 768.

The ranges are judged against the local sender's and receiver's state at
the time of the check. That state only moves forward between flushes, and
acks leave with the receiver's own E, so a flit that a correct peer sent is
always in range.

Decoder timing
~~~~~~~~~~~~~~

A flit passes its checks five cycles after its last beat, and an in-order
data flit that finds nothing waiting for delivery leaves on ``m_axis`` two
cycles after that, so its first delivered beat is seven cycles after its
last PHY beat (see Latency).

Transmit sequence rules
-----------------------

The sender keeps three numbers: ``oldest``, the oldest transmitted flit not
yet acked; ``next``, one past the highest number ever transmitted; and the
number the next new flit will get. All three are 0 after reset and after
every flush. A flit is transmitted when it is chosen at a flit boundary,
and it is unacked from then until an ack passes it. At most 128 flits are
numbered and not acked, and at most WINDOW, so every unacked flit stays in
the replay buffer until it is acked.

Flit boundary
~~~~~~~~~~~~~

The transmitter decides at each flit boundary which flit to send. A
boundary comes at the earliest four cycles after the previous one. At each
boundary it takes the first of these that is ready:

#. an INIT or INIT_ACK that link control asks for;
#. a replayed flit;
#. a new data flit whose four beats are all in the input buffer;
#. a control flit that is due.

In INIT only the first kind is sent, and in DOWN, RETRAIN and FAILED none.
The header is bound at the boundary, from the state of that cycle: every
data and control flit, new or replayed, carries the freshest ack (E - 1)
and the next queued NAK, which leaves the NAK queue with that flit. A
replayed flit keeps its sequence number and payload and gets a fresh
header, CRC and parity. Beats 0 to 2 carry nothing formed late, and beat
3 carries the header, CRC and parity.

A control flit is due in ACTIVE when either of these holds:

* the ack has changed, or a NAK is waiting, and no data or control flit
  has been bound for ACK_BOUND cycles since that happened;
* no data or control flit has been bound for REFRESH cycles.

Precisely, let ``c0`` be the first cycle in which the ack differs from the
ack of the last data or control flit bound, or a NAK is waiting, with no
such flit bound since. The control flit's first beat leaves at least
ACK_BOUND cycles after ``c0``, and with nothing else to send at most
ACK_BOUND + 4 cycles after it. The same holds for REFRESH counted from the
last data or control flit bound (or from entry to ACTIVE). INIT and
INIT_ACK do not restart these counts. A control flit never delays a ready
data flit, but a data flit that becomes ready just after a control flit
took the boundary waits up to three cycles for the next one.

Acks
~~~~

Acks are cumulative. A used ack ``a`` moves ``oldest`` to ``a + 1`` when
that is ahead of ``oldest``, which releases the flits it passes and counts
as ack progress. An ack that does not move ``oldest`` changes nothing.

Selective replay
~~~~~~~~~~~~~~~~

A used selective NAK names a range (first and count). The sender queues it
in a FIFO of 8 ranges (``PAL_FL_RPLQ_DEPTH``) and counts SNAK_RCVD. The
range at the head is trimmed against ``oldest`` when it reaches the head
and again before each of its flits is sent, and it is dropped when nothing
is left. Its flits are replayed in order, one per boundary, ahead of new
flits. A selective NAK that finds the FIFO full is turned into a go-back.

Go-back
~~~~~~~

A go-back moves the replay pointer to ``oldest`` and replays every flit
from ``oldest`` to ``next - 1`` in order, one per boundary, ahead of new
flits. It empties the selective FIFO, because the go-back covers it. A go-
back starts on:

* a used go-back NAK (counts GNAK_RCVD);
* expiry of the replay timer (counts TIMER_REWIND);
* a selective NAK that finds the FIFO full;
* link-up after a retrain.

A go-back with nothing unacked moves nothing. While a go-back runs, the
replay pointer moves up to ``oldest`` whenever an ack passes it, and a
selective NAK that arrives is queued and served after the go-back has
ended. A new go-back while one runs restarts it from ``oldest``. Every
replayed flit, selective or go-back, counts REPLAYED when it is bound.

Replay timer and failed replays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay timer runs in ACTIVE while some transmitted flit is unacked. It
restarts from zero on ack progress, on every go-back and on entry to ACTIVE,
and it stops, without running, outside ACTIVE. When it has run
REPLAY_TIMER cycles since its last restart it expires and starts a
go-back. A used go-back NAK and an expiry in the same cycle make one
go-back, counted in GNAK_RCVD only.

Every go-back with something unacked, except the one at link-up after a
retrain, adds one to the failed-replay count (STATUS.REWINDS, stops at
255). The count is cleared by ack progress and when a retrain starts, and
it is held at zero while nothing transmitted is unacked, so a block that
only receives never retrains by count. When the count exceeds
RETRAIN_THRESH, the block requests a retrain.

Receive sequence rules
----------------------

The receiver keeps E, the next number expected in order; D, the next
number to deliver; H, one past the highest number seen, as an offset from
E of 0 to 128; and a bitmap of the flits held from E to E + 127. After
reset and after every flush E = D = H = 0 and the bitmap is empty. Only
data and control flits that passed every check are classified, and only in
ACTIVE.

Data flits
~~~~~~~~~~

For a data flit with number S, the offset ``o = (S - E) mod 1024``
decides:

* ``o`` below 128 with the flit's bit clear: the flit is stored and its
  bit set. When S is at or beyond H, the numbers from H to S - 1 are newly
  missing and H becomes S + 1.
* ``o`` below 128 with its bit set, or ``o`` at least 768: a duplicate. It
  is dropped without a NAK and counts DUP.

Every other offset failed the decoder's receive range.

E then steps over set bits, one per cycle, clearing each, and the ack is
E - 1. E does not step while ``E - D`` is 128, so at most 256 flits are
ever between D and E + 127, and the receive buffer of 256 flits never
overwrites a live flit. Duplicates and flits that fill holes do not move
H.

Control flits
~~~~~~~~~~~~~

A control flit with number S lies 0 to 128 ahead of E. When S is beyond
H, the numbers from H to S - 1 are newly missing and H becomes S, so a lost
last flit is found at the next control flit. Otherwise it changes nothing
in the receive state.

Missing ranges and NAKs
~~~~~~~~~~~~~~~~~~~~~~~

Newly missing numbers form one run. A run of 1 to 15 numbers is queued as
one selective NAK (first H, count the run) in the NAK queue, which holds 8
ranges (``PAL_FL_NAKQ_DEPTH``). When a run is longer than 15 numbers, or
the queue is full, the receiver drops every queued range and arms a
go-back NAK instead. While a go-back NAK is armed, newly missing runs are
not queued, because the go-back covers them, and the hole timer still
runs. The armed go-back leaves with the next data or control flit bound,
with NAK_FIRST = E and NAK_CNT = 0, and disarms.

The NAK at the head of the queue is trimmed against E before it is sent:
numbers below E are removed, and a range with nothing left is dropped. A
NAK therefore never names a number at or below the ack that travels with
it. The head leaves the queue with the flit it is bound into, and each
sent NAK counts SNAK_SENT or GNAK_SENT.

Hole timer
~~~~~~~~~~

While H is ahead of E (E is known to be missing), a hole timer runs in
ACTIVE. It restarts from zero whenever E moves, when it fires, and on
entry to ACTIVE. When it has run NAK_RETRY cycles it fires and queues a
selective NAK for E alone (count 1), under the same queue rules as a
missing run. This recovers a lost NAK or a lost replay without a go-back.
NAK_RETRY should be above the NAK round trip and below REPLAY_TIMER.

Delivery
~~~~~~~~

The flits from D to E - 1 are delivered in order, as four beats on
consecutive cycles, and D steps past each flit when its first beat leaves.
Delivery goes on in every link state, and only a flush or a reset stops
it. An in-order flit that finds D equal to E bypasses the receive buffer.
Delivery runs at the link's flit rate, so the backlog that a hole leaves
persists under full load. It is bounded by the window, and it lets delivery
go on through the next hole.

At link-up after a retrain the receiver empties its NAK queue and disarms
a go-back NAK, because the sender goes back by itself, and it keeps E, D,
H and the bitmap.
