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
from a flip-flop, except ``s_axis_tready``, which is decoded from
flip-flops alone with no path from any input. Every input is sampled at
the rising edge of ``clk``. A transfer on a valid and ready pair happens at
a rising edge at which both are high. Cycle ``n`` is the clock period that ends with edge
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

A discarded frame counts once in FRAMING and sets IRQ_STATUS.FRAMING, at
the edge after the one that takes the deciding beat. Its window place is
returned. Because framing restarts after every TLAST, the
block re-locks to the upper layer's flits by itself after any fault, and
only the flit in which the fault happened is lost.

Ready and window
~~~~~~~~~~~~~~~~

``s_axis_tready`` is high for the first beat of a frame exactly in the
cycles in which all of these hold, other than the cycle after the edge
that decides a flush:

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

A flit starts only while the block sees the link up. The first beat of a
flit leaves two cycles after the boundary that binds it. If
``phy_link_up`` is low in the cycle of that boundary or in the next one,
no beat of the flit leaves, and ``phy_tx_valid`` stays low for the four
cycles the flit would have taken. Such a flit was bound before the block
reacted to the fall. Without this rule it could leave after a drop of one
or two cycles, ahead of the go-back of the retrain. A data flit that is
not sent this way has still been bound. It keeps its number, stays
unacked and leaves with the go-back after the retrain. The PHY ignores
beats while ``phy_link_up`` is low, so a flit that was on the wire when
the link fell is lost as well, and the go-back covers it.

A received flit is four beats, starting at a beat with
``phy_rx_flit_start`` and ``phy_rx_valid`` high and continuing on the next
three cycles with ``phy_rx_valid`` high. A flit is cut short when, before
its fourth beat, a new flit start arrives, ``phy_rx_valid`` is low for a
cycle, or ``phy_link_up`` is low. A cut flit is dropped and counted in CUT,
and a new flit start that cut it begins a new flit. Beats with
``phy_rx_valid`` high outside a flit, and every beat while
``phy_link_up`` is low, are ignored.

The retrain handshake is the bridge's:

#. The block enters RETRAIN, which stops it starting flits, and once the
   flit on the wire has ended it raises ``phy_retrain_req``.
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
up to 243 zero) has CRC ``0x0868DF1D`` and parity bytes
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

The ranges are judged against the local sender's and receiver's state
four cycles after the flit's last beat, one cycle before the flit passes
or fails. That state only moves forward between flushes, and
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
The header is bound at the boundary. Every data and control flit, new or
replayed, carries as ACK the value E - 1 and as NAK the head of the NAK
queue, both as they stood in the cycle before the boundary, and that NAK
leaves the queue with the flit. A
replayed flit keeps its sequence number and payload and gets a fresh
header, CRC and parity. Beats 0 to 2 carry nothing formed late, and beat
3 carries the header, CRC and parity.

A control flit is due in ACTIVE when either of these holds:

* the ack has changed, or a NAK is waiting, and no data or control flit
  has carried it for ACK_BOUND cycles since that happened;
* no data or control flit has been bound for REFRESH cycles.

Precisely, let ``c0`` be the first cycle in which the ack differs from the
ack of the last data or control flit whose first beat left, or a NAK is
waiting, with no such flit sent since. The control flit's first beat
leaves at least ACK_BOUND cycles after ``c0``, and with nothing else to
send at most ACK_BOUND + 4 cycles after it, or ACK_BOUND + 6 when
ACK_BOUND is 0. The same holds for REFRESH counted from the last data or
control flit bound, from entry to ACTIVE or from a flush, whichever is
latest, with REFRESH + 6 when REFRESH is below 2. INIT and INIT_ACK do not
restart these counts. After reset and after a flush the ack last sent
counts as 1,023, so nothing is pending. A control flit never delays a
ready data flit, but a data flit that becomes ready just after a control
flit took the boundary waits up to three cycles for the next one.

A flit that a link fall mutes (see PHY) has been bound, so it restarts the
REFRESH count, but it has not carried its ack, which stays pending. An ack
also keeps waiting outside ACTIVE while it differs from the one last sent,
so ACK_BOUND is counted from ``c0`` across a retrain, but a wait that only
a NAK began ends when the block leaves ACTIVE. When an ack is still
pending at link-up, the first data or control flit bound after link-up
carries it. Unless link control asks for an INIT_ACK first, that flit's
first beat leaves no later than 8 cycles after the edge that samples
``phy_link_up`` high (the bound of the first replayed flit under Retrain)
or the ACK_BOUND limit above, whichever is later.

Acks
~~~~

Acks are cumulative. A used ack ``a`` moves ``oldest`` to ``a + 1`` when
that is ahead of ``oldest``, which releases the flits it passes and counts
as ack progress. An ack that does not move ``oldest`` changes nothing. The
transmit side uses a passing flit's ack and NAK one cycle after the flit
passes.

Selective replay
~~~~~~~~~~~~~~~~

A used selective NAK names a range (first and count). The sender queues it
in a FIFO of 8 ranges (``PAL_FL_RPLQ_DEPTH``) and counts SNAK_RCVD. The
range at the head is trimmed against ``oldest`` when it reaches the head
and again before each of its flits is sent, and it is dropped when nothing
is left. Its flits are replayed in order, one per boundary, ahead of new
flits. A range queued in an empty FIFO is replayed from at most the second
boundary after the cycle of its use. A selective NAK that finds the FIFO
full is turned into a go-back.

Go-back
~~~~~~~

A go-back moves the replay pointer to ``oldest`` and replays every flit
from ``oldest`` to ``next - 1`` in order, one per boundary, ahead of new
flits. It empties the selective FIFO, because the go-back covers it. A go-
back starts on:

* a used go-back NAK (counts GNAK_RCVD);
* expiry of the replay timer (counts TIMER_REWIND);
* a selective NAK that finds the FIFO full;
* the start of a retrain, in the cycle the block enters RETRAIN.

A go-back takes effect at the first boundary after the cycle in which it
starts, so a go-back NAK takes effect at the first boundary after the
cycle in which it is used. The go-back of a retrain waits through the training, because no
flit is bound outside ACTIVE. After link-up, the first flit the block sends
is therefore the oldest unacked flit, bound at the first boundary in
ACTIVE, and the go-back runs to its end before a new flit that waits in
the input buffer leaves. With nothing unacked, new flits leave from the
first boundary.

A go-back with nothing unacked moves nothing. While a go-back runs, the
replay pointer moves up to ``oldest`` whenever an ack passes it, and a
selective NAK that arrives is queued and served after the go-back has
ended. A new go-back while one runs restarts it from ``oldest``.

A data flit counts REPLAYED when its first beat leaves on the PHY and a
flit with the same number has left before, since reset or the last flush.
A flit whose first beat leaves in the cycle after a flush is judged
against the numbers from before the flush. A new flit that was muted at a
link fall (see PHY) has never left, so its first copy in the go-back is
not counted.

Replay timer and failed replays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay timer runs in ACTIVE while some transmitted flit is unacked. It
restarts from zero on ack progress, on every go-back and on entry to ACTIVE,
and it stops, without running, outside ACTIVE. When it expires it starts
a go-back. A timer restarted in cycle R expires in cycle R + its bound
(REPLAY_TIMER, NAK_RETRY), in every running cycle when the bound is 0 or
1, and at once when the bound is lowered below the running count. A used go-back NAK and an expiry in the same cycle make one
go-back, counted in GNAK_RCVD only.

Every go-back with something unacked, except the one at the start of a
retrain, adds one to the failed-replay count (STATUS.REWINDS, stops at
255). The count is cleared by ack progress and when a retrain starts, and
it is held at zero while nothing transmitted is unacked, so a block that
only receives never retrains by count. When the count exceeds
RETRAIN_THRESH, the block requests a retrain. It enters RETRAIN at most
two cycles after the go-back that takes the count above RETRAIN_THRESH.

Receive sequence rules
----------------------

The transmit and receive rules below were model-checked at a small size,
as described in Flit link protocol models.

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
with NAK_FIRST = E and NAK_CNT = 0, and disarms. When E has reached H by
then, nothing is known missing, and the go-back is disarmed without being
sent.

The NAK at the head of the queue is trimmed against E before it is sent:
numbers below E are removed, and a range with nothing left is dropped. A
NAK therefore never names a number at or below the ack that travels with
it. The head leaves the queue with the flit it is bound into, and each
sent NAK counts SNAK_SENT or GNAK_SENT.

Hole timer
~~~~~~~~~~

The hole timer counts every cycle in ACTIVE while E is missing below H,
whether or not a later flit is held. It restarts from zero whenever E
moves and on entry to ACTIVE, and its bound is NAK_RETRY. When it fires,
its run, from E up to the first held flit or up to H when none is held, is
queued as a missing run under the rules above (a selective NAK of up to 15
numbers, or else a go-back) if the NAK queue is empty after that cycle's
take, and given up otherwise. It restarts either way. In the cycle after a flit is classified it waits one
cycle, so the queue takes one push a cycle. This recovers a lost NAK or a
lost replay without a go-back, also when the last flits of a burst and the
flit carrying their NAK were lost.

NAK_RETRY should be above the NAK round trip and below REPLAY_TIMER. The
round trip runs from the cycle in which the hole timer starts to the cycle
in which the replayed flit is classified. With a one-way delay of ``d``
cycles, from the edge that samples ``phy_tx_data`` at one block to the edge
that samples ``phy_rx_data`` at the other, it is at most 2d + 32 cycles,
and four cycles longer for each NAK or replayed flit queued ahead of it. A
lost NAK or replay holds E for NAK_RETRY and one more round trip, while the
sender's window and the receive backlog fill, so NAK_RETRY should not be
far above the round trip either. The reset value of 200 is above the round
trip of 128 cycles at a delay of 48 cycles, with room for 18 NAKs or
replays queued ahead. On a longer channel, raise NAK_RETRY above 2d + 32
with the same margin. A hole timer that fires before the replay arrives
repeats the NAK, and the flits it names are then sent twice.

Delivery
~~~~~~~~

The flits from D to E - 1 are delivered in order, as four beats on
consecutive cycles, and D steps past each flit when its first beat leaves.
Delivery goes on in every link state, and only a flush or a reset stops
it. A flit in delivery never waits, and neither does a flit arriving
from the PHY, whatever their timing on the receive buffer's banks.

An in-order flit bypasses the receive buffer when it finds D equal to E
and no flit in delivery, that is, when the last delivery or bypass started
four or more cycles before. A bypassed flit moves D and E together in the
cycle it is classified, is not written to the buffer and sets no bit.
Otherwise it is stored and delivered from the buffer.
Delivery runs at the link's flit rate, so the backlog that a hole leaves
persists under full load. It is bounded by the window, and it lets delivery
go on through the next hole.

At link-up after a retrain the receiver empties its NAK queue and disarms
a go-back NAK, because the sender goes back by itself, and it keeps E, D,
H and the bitmap.

Link states
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Behaviour
   * - DOWN
     - Entered at reset. Nothing is sent and received flits are not used.
       Goes to INIT when ``phy_link_up`` is high and the reset hold has
       ended.
   * - INIT
     - Session handshake (below). Only INIT and INIT_ACK are sent, and
       data and control flits are dropped unused. Goes to DOWN when
       ``phy_link_up`` falls, and to ACTIVE on an INIT_ACK that echoes the
       own tag.
   * - ACTIVE
     - Traffic. Goes to RETRAIN on a retrain request or a fall of
       ``phy_link_up``, or to FAILED when that retrain would pass
       RETRAIN_LIMIT. A peer that starts a new session makes the block
       flush and answer, and the block stays ACTIVE. A software re-init
       flushes and goes to INIT.
   * - RETRAIN
     - Link down for training. Returns to ACTIVE when ``phy_link_up``
       rises after the handshake. Goes to FAILED when the retrain lasts
       longer than RETRAIN_TIMEOUT.
   * - FAILED
     - Nothing is sent and received flits are not used. Left only by a
       software re-init.

Link bring-up
~~~~~~~~~~~~~

Every block has a 10-bit session tag. It grows by one, modulo 1,024, on
every entry to INIT (from DOWN or on a software re-init) and on every
flush for a new peer session in ACTIVE. A block also records the peer's
tag once it learns it, and forgets it on every entry to INIT.

After reset the tag is 0, and the block stays silent for 256 cycles (the
reset hold), from edge E1 to edge E1 + 255 (see Reset). It uses no
received flit during the hold, except that it notes the ECHO field of
every INIT_ACK that passes the code and the CRC. It then enters INIT as
usual when ``phy_link_up`` is high, at edge E1 + 256 at the earliest, and
its first tag is the last echo noted plus one, or 1 when none was seen.
TAGS.LOCAL reads 0 until then. The peer may still echo a tag of the block
from before the reset, and without the hold a new tag could equal it, so
that an answer meant for the old session would be taken as a handshake of
the new one. The hold must outlast a round trip plus one INIT period. 256
cycles cover a one-way delay of up to 112 cycles from one block's
``phy_tx_data`` to the other's ``phy_rx_data``, with both pipelines added.
A software re-init during the hold flushes and leaves the block in DOWN
until the hold has ended.

In INIT a block sends a flit every 32 cycles: INIT while it does not know
the peer's tag, and INIT_ACK (own tag, echo the peer tag, active bit 0)
once it does. It asks for the first one at the edge that enters INIT, and
for the next ones at every 32nd edge after that while it stays in INIT.
It answers a newly learnt or changed peer tag at the next flit boundary,
and it never sends INIT with a tag after an INIT_ACK with that tag.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Received
     - State
     - Action
   * - INIT(t)
     - INIT
     - Record peer = t, and send INIT_ACK when t was not known. Nothing is
       flushed.
   * - INIT(t)
     - ACTIVE
     - When t equals the recorded peer tag and arrives inside the repeat
       window (below), it repeats the INIT already acted on: answer with
       INIT_ACK(own, t, 1) and flush nothing. Otherwise the peer has
       started a new session: flush, renew the own tag, record peer = t,
       stay ACTIVE and send INIT_ACK(own, t, 1) at the next boundary,
       ahead of every flit of the new session.
   * - INIT_ACK(t, e, a)
     - INIT
     - When e equals the own tag: record peer = t, enter ACTIVE, and when
       a = 0 send one INIT_ACK(own, t, 1). When e differs: record peer = t
       and keep sending INIT_ACK, because the peer knows only an older
       tag.
   * - INIT_ACK(t, e, a)
     - ACTIVE
     - When t differs from the recorded peer tag, the peer has started a
       new session: flush, renew the own tag, record peer = t, stay ACTIVE
       and send INIT_ACK(own, t, 1). Otherwise, when e equals the own tag
       and a = 0, answer with INIT_ACK(own, t, 1). Ignore every other
       INIT_ACK.
   * - INIT or INIT_ACK
     - DOWN, RETRAIN, FAILED
     - Ignored.

A block enters ACTIVE from INIT only on an INIT_ACK that echoes its
current tag, never on a data or control flit. The INIT_ACK that puts a
block in ACTIVE is an answer to its current tag, so two overlapping
re-inits cannot leave the two ends in different sessions.

A peer repeats its INIT every 32 cycles until it learns the block's tag,
so on a long channel several INITs of one peer session are in flight when
the first arrives. With a one-way delay of 60 cycles, a peer that was
reset sends INIT at cycles 0, 32, 64 and 96 before the first answer can
reach it. The first of these flushes an ACTIVE block, which answers at
once and starts its new session. The others are repeats, and each is
answered and flushes nothing, so the block never counts lost a flit of
the new session that the peer will deliver, and no stale ack releases a
flit that the peer dropped.

The repeat window lasts 256 cycles from the flush that acted on a peer
tag. Every INIT of one peer session reaches the block within a round trip
plus an INIT period of the first, which the reset hold bounds at 256
cycles, so every repeat falls inside the window. A peer reset that keeps
its old tag (both ends of a first session after power-up have tag 1, and
a peer reset while ACTIVE sees no echo in its hold) sends its INIT only
after a hold of its own, so that INIT falls outside the window and
flushes. An ACTIVE block that entered ACTIVE from INIT has no window
open, because every INIT of the peer's session reaches it before the
INIT_ACK that completes the handshake, and the link keeps flits in order.
Every INIT it receives in ACTIVE is therefore a new peer session.

Flush
~~~~~

A flush is a single event. It happens on a new peer session in ACTIVE (an
INIT or INIT_ACK as in the table above), after which the block stays
ACTIVE, and on a software re-init from any state, after which the block
enters INIT when ``phy_link_up`` is high and the reset hold has ended, or
DOWN otherwise. ``fk_flush`` is high in the cycle after the edge that
decided it, and the lost flits are counted in that cycle.

* Transmit: every transmitted flit that is not acked, and every flit
  accepted whole or in part from the upper layer and not yet transmitted,
  is dropped and counted in TX_LOST. The selective FIFO is emptied, the
  timers restart, the failed-replay count is cleared and numbering
  restarts at 0. A flit already bound at a boundary still leaves whole,
  with its old number. The rest of a frame cut by the flush is dropped
  through its TLAST without counting FRAMING.
* Receive: every flit held and not yet delivered is dropped and counted
  in RX_LOST. E, D and H become 0, the bitmap and NAK queue are emptied,
  a go-back NAK is disarmed and the hole timer restarts. A flit whose
  first beat has been delivered is completed and not counted.
* Link: STATUS.RETRAINS is cleared. A retrain entered at the edge that
  ends the cycle in which ``fk_flush`` is high finds no transmitted flit
  unacked, so it makes STATUS.RETRAINS zero and does not enter FAILED by
  RETRAIN_LIMIT.
* IRQ_STATUS.LOST is set when the flush counts at least one flit in
  TX_LOST or RX_LOST.

A flit counted lost may still have been delivered at the far end before
its ack came back, but no flit is ever delivered twice. The flits of the
peer's old session reach the block before the peer's INIT, because the
link keeps flits in order. The peer sends no data or control flit of its
new session before it has the block's INIT_ACK, and that INIT_ACK leaves
ahead of every flit of the block's new session.

Retrain
~~~~~~~

In ACTIVE a retrain starts when the failed-replay count exceeds
RETRAIN_THRESH, when software writes CTRL.RETRAIN, or when
``phy_link_up`` falls. The handshake is given under PHY. The block enters
RETRAIN at the edge that samples the request or the low ``phy_link_up``,
and from then on starts no flit. When it asked for the retrain and
``phy_link_up`` has stayed high, it raises ``phy_retrain_req`` in its
sixth cycle in RETRAIN, after the last flit it bound in ACTIVE has left.
When ``phy_link_up`` falls first, it raises no request. On entry to
RETRAIN:

* STATUS.RETRAINS grows by one, unless no transmitted flit is unacked, in
  which case it becomes zero;
* the RETRAIN counter counts one, at the end of the first cycle in
  RETRAIN;
* the failed-replay count is cleared.

When a retrain would take STATUS.RETRAINS above RETRAIN_LIMIT, the block
enters FAILED from ACTIVE instead, raises no ``phy_retrain_req`` and does
not count RETRAIN. A retrain that lasts more than RETRAIN_TIMEOUT cycles
from entry to the rise of ``phy_link_up`` also enters FAILED: the block
enters FAILED at the end of its cycle RETRAIN_TIMEOUT + 1 in RETRAIN,
unless it returns to ACTIVE at that edge. Either way IRQ_STATUS.FAILED is
set. STATUS.RETRAINS is cleared by ack progress and by a flush. With the
reset values, four retrains without ack progress are made and the request
for a fifth fails the link.

The block returns to ACTIVE at the first edge that samples
``phy_link_up`` high, ``phy_retrain_req`` low and ``phy_retrain_ack`` low
after it has seen ``phy_link_up`` low in RETRAIN. The sender has gone back
to ``oldest`` at the start of the retrain, without counting a failed
replay, and has emptied its selective FIFO, so its first flit after
link-up is the oldest unacked one. The receiver empties its NAK queue and
keeps E, D, H and its bitmap, and the replay and hole timers restart. The
first replayed flit leaves within 8 cycles of the edge that samples
``phy_link_up`` high.
Flits in the input buffer stay there, and delivery goes on during the
retrain.

FAILED
~~~~~~

A failed block sends nothing and uses no received flit, and
``s_axis_tready`` stays low for first beats. A ``phy_retrain_req`` still
high when the block fails stays high until the PHY acknowledges it. A
write of CTRL.REINIT flushes and enters INIT when ``phy_link_up`` is high,
or DOWN when it is low.

Reset
-----

``rst_n`` low resets the whole block at once. While it is low, and at the
first rising edge of ``clk`` at which it is high, no port accepts or
offers a transfer: ``s_axis_tready``, ``m_axis_tvalid``, ``phy_tx_valid``,
``phy_retrain_req``, ``pready`` and ``irq`` are low, and the receive side
takes no beat. Call that first edge E1.

After reset the link is DOWN with tag 0 and no peer tag, every sequence
number is 0, the ack is 1,023, every buffer and queue is empty, every
register holds its reset value and every counter is zero.

An access in the first cycle after reset sees that state:

* an APB access whose setup cycle ends at E1 completes at the next edge,
  reads reset values, and a write in it takes effect;
* ``s_axis_tready`` stays low until the link is ACTIVE;
* received flits are used for nothing but the echo noting of the reset
  hold, and with ``phy_link_up`` high the link enters INIT at edge
  E1 + 256 and asks for its first INIT at that edge.

Reset of one block
~~~~~~~~~~~~~~~~~~

When block A is reset while its peer B is ACTIVE, the following happens.

#. A stops sending at once, so a flit A had on the wire is cut short and
   B drops it as cut. B sees no flits, its replay timer expires, and B may
   request retrains. If A stays in reset long enough for B to exceed
   RETRAIN_LIMIT, B enters FAILED and needs a software re-init.
#. After the reset hold A enters INIT and sends INIT, every 32 cycles
   until B's answer reaches it.
#. B, ACTIVE, takes the first INIT as a new peer session and flushes, even
   when A's new tag equals its old one, because that INIT arrives outside
   B's repeat window. B's unacked flits and its input buffer count in
   TX_LOST, and A's flits that B held undelivered count in RX_LOST. B
   stays ACTIVE and answers, and A's later INITs are only answered.
#. A enters ACTIVE on B's INIT_ACK, and both blocks carry traffic again,
   numbered from 0.

The upper layer of A sees the reset as follows, and must act on it:

* a flit that A was delivering on ``m_axis`` ends without its TLAST, and
  the upper layer discards it;
* ``s_axis_tready`` is low from the reset until A is ACTIVE again;
* if the upper layer was in the middle of a flit, it may send the rest of
  that flit after the reset. A takes those beats as a short frame,
  discards them and counts FRAMING, and takes the next flit whole;
* every flit handed to A before the reset is delivered at B at most once,
  and A keeps no record of which. The upper layer resends what it needs
  by its own protocol.

Latency
-------

With the link ACTIVE, the window open, the input buffer empty and nothing
else to send but control flits, the first PHY beat of a flit leaves at
most 10 cycles after its first upper beat, when the upper layer sends the
four beats on consecutive cycles. The count runs from the edge at which
beat 0 transfers on ``s_axis`` to the edge at which ``phy_tx_flit_start``
of that flit is sampled. The bound holds when a control flit takes the
boundary while the flit arrives.

With nothing waiting for delivery, the first beat of a data flit that
passes its checks in order is delivered at most 12 cycles after its last
PHY beat, counted from the edge that samples the last beat on
``phy_rx_data`` to the edge at which its first ``m_axis`` beat is
sampled.

After a retrain of up to 2,000 cycles, the first replayed flit leaves
within 8 cycles of the edge that samples ``phy_link_up`` high.

Registers
---------

The register block is an APB slave with a 12-bit byte address and 32-bit
data. ``pready`` is high in every cycle out of reset, so an access takes
a setup cycle and one access cycle. An address that is not in the tables
below, including one with ``paddr[1:0]`` not zero, returns ``pslverr``
high and read data zero, and a write to it changes nothing. A write to a
read-only register or field is ignored without an error. Bits not named
in a register read as zero.

A write takes effect at the clock edge that ends its access phase, and
the hardware uses the new value from the next cycle on. The replay timer
and the hole timer expire as given under Replay timer and failed replays.
A read returns the value at
the start or at the end of the setup cycle, which is free, so a register
that hardware changes in that cycle may read either way.

Control and settings
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 18 10 8 40

   * - Address
     - Name
     - Fields
     - Reset
     - Access
     - Notes
   * - 0x000
     - CTRL
     - 0 REINIT, 1 RETRAIN
     - 0
     - W, reads 0
     - Write one to start. REINIT flushes and restarts link bring-up from
       any state and is the only way out of FAILED. RETRAIN requests a
       retrain and acts only in ACTIVE. When both are written at once,
       REINIT wins. The state changes at the edge that ends the access
       phase, and the flush follows in the next cycle.
   * - 0x004
     - STATUS
     - 2:0 STATE, 4 LINK_UP, 5 RETRAIN_REQ, 15:8 REWINDS,
       23:16 RETRAINS
     - 0
     - RO
     - STATE is 0 DOWN, 1 INIT, 2 ACTIVE, 3 RETRAIN, 4 FAILED. LINK_UP and
       RETRAIN_REQ mirror ``phy_link_up`` and ``phy_retrain_req``.
       REWINDS is the failed-replay count and RETRAINS the retrains since
       the last ack progress or flush. Both stop at 255.
   * - 0x008
     - IRQ_STATUS
     - 0 FAILED, 1 LOST, 2 FRAMING
     - 0
     - W1C
     - Set by hardware events (see Interrupt). Write one to clear a bit.
   * - 0x00C
     - IRQ_ENABLE
     - 2:0, as IRQ_STATUS
     - 0
     - RW
     -
   * - 0x010
     - WINDOW
     - 7:0
     - 128
     - RW
     - Window in flits. A written value of 0 becomes 1, and one above 128
       becomes 128.
   * - 0x014
     - REPLAY_TIMER
     - 15:0
     - 1024
     - RW
     - Replay timer in cycles.
   * - 0x018
     - NAK_RETRY
     - 15:0
     - 200
     - RW
     - Hole timer bound in cycles. It should be above the NAK round trip
       and below REPLAY_TIMER (see Hole timer).
   * - 0x01C
     - ACK_BOUND
     - 15:0
     - 32
     - RW
     - Cycles an ack change or a NAK may wait for a flit before a control
       flit carries it.
   * - 0x020
     - REFRESH
     - 15:0
     - 256
     - RW
     - Cycles without a data or control flit after which a control flit
       is sent. It should be below REPLAY_TIMER, so a lost ack is repeated
       before the sender's replay timer expires, because a duplicate does
       not make the ack pending.
   * - 0x024
     - RETRAIN_THRESH
     - 7:0
     - 8
     - RW
     - A retrain is requested when REWINDS exceeds this value.
   * - 0x028
     - RETRAIN_LIMIT
     - 7:0
     - 4
     - RW
     - FAILED is entered when a retrain would take RETRAINS above this
       value.
   * - 0x02C
     - RETRAIN_TIMEOUT
     - 19:0
     - 8192
     - RW
     - FAILED is entered when a retrain lasts longer than this many
       cycles.
   * - 0x030
     - TAGS
     - 9:0 LOCAL, 25:16 PEER, 31 PEER_VALID
     - 0
     - RO
     - Own session tag, the peer's tag last recorded, and whether a peer
       tag has been recorded since the own tag last changed.
   * - 0x034
     - TX_SEQ
     - 9:0 OLDEST, 25:16 NEXT
     - 0
     - RO
     - The sender's ``oldest`` and ``next``.
   * - 0x038
     - RX_SEQ
     - 9:0 EXPECTED, 25:16 DELIVER
     - 0
     - RO
     - The receiver's E and D.

The clamp of WINDOW compares the whole 32-bit written value. Every other
field keeps the low bits of the written value that fit its width.

Counters
~~~~~~~~

Counter ``i`` is a 32-bit register at 0x100 + 4i, reset to zero. It
counts up by the number of events in a cycle and wraps modulo 2^32. A
write of any value clears it. When a write and an increment fall in the
same cycle, the counter holds that increment afterwards. The counters of
the receive checks count in every link state.

.. list-table::
   :header-rows: 1
   :widths: 8 6 18 68

   * - Address
     - Index
     - Name
     - Counts
   * - 0x100
     - 0
     - CORR_BYTES
     - Bytes corrected in flits that passed the code, up to 4 a flit.
   * - 0x104
     - 1
     - CORR_FLITS
     - Flits that passed the code with at least one byte corrected.
   * - 0x108
     - 2
     - UNCORR
     - Uncorrectable flits.
   * - 0x10C
     - 3
     - CRC_ERR
     - Flits that failed the CRC after correction.
   * - 0x110
     - 4
     - HDR_ERR
     - Flits with an impossible header.
   * - 0x114
     - 5
     - CUT
     - Received flits cut short.
   * - 0x118
     - 6
     - DUP
     - Duplicate data flits dropped.
   * - 0x11C
     - 7
     - SNAK_SENT
     - Flits sent with a selective NAK, counted at the boundary that binds
       the flit, also when a link fall then mutes it.
   * - 0x120
     - 8
     - GNAK_SENT
     - Flits sent with a go-back NAK, counted as SNAK_SENT.
   * - 0x124
     - 9
     - SNAK_RCVD
     - Selective NAKs used.
   * - 0x128
     - 10
     - GNAK_RCVD
     - Go-back NAKs used.
   * - 0x12C
     - 11
     - REPLAYED
     - Flits replayed, selective and go-back.
   * - 0x130
     - 12
     - TIMER_REWIND
     - Go-backs started by the replay timer.
   * - 0x134
     - 13
     - RETRAIN
     - Entries to RETRAIN.
   * - 0x138
     - 14
     - TX_LOST
     - Flits dropped on the transmit side by a flush.
   * - 0x13C
     - 15
     - RX_LOST
     - Held flits dropped undelivered by a flush.
   * - 0x140
     - 16
     - FRAMING
     - Upper-layer frames discarded.

Interrupt
~~~~~~~~~

``irq`` is driven from a flip-flop and is high in exactly the cycles in
which some bit is set in both IRQ_STATUS and IRQ_ENABLE. A status bit is
set at the edge that ends the cycle of its event, so ``irq`` rises in the
next cycle when the bit is enabled, and it follows a write of IRQ_ENABLE
or IRQ_STATUS from the cycle after the access. The status bits are set by
these events:

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Bit
     - Name
     - Set when
   * - 0
     - FAILED
     - The link enters FAILED (set at the end of its first cycle in
       FAILED).
   * - 1
     - LOST
     - A flush counts at least one flit in TX_LOST or RX_LOST (set at the
       end of the cycle of the flush).
   * - 2
     - FRAMING
     - An upper-layer frame is discarded.

A hardware set wins over a write-one-to-clear of the same bit in the same
cycle.

Collisions
----------

Where two requests meet on one resource in one cycle, the outcome is as
follows. Where the order is free, a test must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Ack and NAK in one flit
     - The ack is applied first, then the NAK. A selective range is
       trimmed against the new ``oldest``, and a go-back starts from it.
       Ack progress clears the failed-replay count before the go-back
       counts, so the count is 1 afterwards.
   * - A selective NAK for a range partly acked
     - Only the unacked part is replayed. A range wholly acked is dropped
       and replays nothing.
   * - Go-back while a selective replay runs
     - A flit already bound is sent. The selective FIFO is emptied and
       the go-back replays from ``oldest``.
   * - Selective NAK while a go-back runs
     - Queued, and served after the go-back, trimmed against ``oldest``
       then.
   * - Go-back NAK and replay timer expiry
     - One go-back, counted in GNAK_RCVD.
   * - Ack progress and replay timer expiry
     - The ack wins. The timer restarts and there is no go-back.
   * - Ack passing the replay pointer
     - The pointer moves up to ``oldest``. A replayed flit already bound
       is sent.
   * - A flit's ack or NAK and the boundary right after the flit passes
     - The boundary does not see them yet. The flit bound there can still
       be a new flit, a new flit ahead of the next queued selective range,
       or a replay of a flit that the ack releases, which the far end
       stores or drops as a duplicate.
   * - Retrain during a replay
     - The flit on the wire finishes or is lost with the link. When the
       retrain starts, the sender goes back to ``oldest`` without counting
       it and empties the selective FIFO. After link-up the go-back takes
       the first boundary.
   * - Link-up fall and retrain request
     - One retrain.
   * - Flush with flits in the input buffer
     - Each whole or partial flit counts one in TX_LOST. The rest of a
       partial frame is dropped through its TLAST without FRAMING.
   * - Flush with a flit in mid-delivery
     - The flit is delivered whole and not counted lost. Every other held
       flit counts one in RX_LOST.
   * - Flush with a flit bound on transmit
     - The flit leaves whole.
   * - Flush and a data or control flit that passes its checks in the
       same cycle
     - The flit is dropped and not counted lost.
   * - Flush and an INIT or INIT_ACK that passes its checks in the same
       cycle
     - The flit is used as in any other cycle.
   * - Flush and an ack or NAK in one cycle
     - The ack and NAK of a flit that passes in the cycle that decides
       the flush are not applied. The NAK counts neither SNAK_RCVD nor
       GNAK_RCVD, and the flits the ack would release count in TX_LOST.
   * - Peer INIT or INIT_ACK and software re-init in one cycle, in INIT
       or ACTIVE
     - One flush and one new own tag. The flit is judged in INIT with the
       new own tag, so the peer tag is recorded and the block sends
       INIT_ACK. An INIT_ACK, which echoes the old own tag, does not
       complete the handshake.
   * - Software re-init and retrain request
     - The re-init wins.
   * - A new peer session and a retrain request in one cycle, or a
       go-back in that cycle that takes the failed-replay count above
       RETRAIN_THRESH
     - The flush wins and the request is dropped.
   * - Fall of ``phy_link_up`` and a received INIT or INIT_ACK in one
       cycle
     - The retrain wins and the flit is ignored. A peer in INIT renews its
       tag when the link falls, so it sends a new INIT after the retrain.
   * - Ack progress and the start of a retrain, from a flit that passes
       in the cycle that starts the retrain or in the cycle before
     - The ack is applied first and clears STATUS.RETRAINS. The retrain
       then counts one, or leaves zero when the ack releases every
       transmitted flit, and RETRAIN_LIMIT is judged on that count. A
       retrain after this one counts on from it.
   * - A data or control flit that passes in the cycle whose edge leaves
       ACTIVE
     - The flit is used, except its ack and NAK when that edge decides a
       flush.
   * - An INIT_ACK owed when a retrain starts
     - It is dropped. The peer, which renews its tag when the link falls,
       sends a new INIT after the retrain.
   * - Return of ``phy_link_up`` and the retrain time-out in one cycle
     - The block returns to ACTIVE.
   * - Missing run or hole timer and a full NAK queue whose head leaves
       in the same cycle
     - The order is free. The run is either queued or turns into a
       go-back.
   * - A missing run and the hole timer's run in one cycle
     - The missing run is queued first.
   * - APB write and hardware increment of a counter
     - The counter holds the increment after the write.
   * - APB write-one-to-clear and hardware set of an interrupt bit
     - The bit stays set.
   * - APB write and hardware use of a register
     - The hardware uses the new value from the next cycle on.
   * - New flit start during a received flit
     - The old flit is cut short and dropped (CUT). The new one is
       received.
